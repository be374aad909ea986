# TOOL PROGRAMS
VERILATOR ?= verilator
SLANG     ?= slang
GATESYN   ?= gatesyn
POPPY     ?= poppy

SIM ?= poppy

LINT_TOOLS = $(VERILATOR) $(SLANG)
ELAB_TOOLS = $(GATESYN)

# LINT
# A plain '0 into a struct wider than 8192 bits trips WIDTHCONCAT, so the
# replication limit is raised above the widest record in ppu_pkg.
LINT_VERILATOR_CMD = $(VERILATOR) --lint-only -Wall --replication-limit 65536 \
    rtl/lint.vlt --top-module $(TOP) -f $(RTL_LIST)
LINT_SLANG_CMD = $(SLANG) -Wextra -Werror --top $(TOP) -f $(RTL_LIST)

# ELABORATION
# Clock gate cells are kept as black boxes, listed in ELAB_BLACKBOX.
ELAB_BLACKBOX ?=
ELAB_CMD = $(GATESYN) lint --top $(TOP) --rules chip --no-latches \
    $(addprefix --blackbox ,$(ELAB_BLACKBOX)) -f $(RTL_LIST)

# SIMULATION
# The test runner fills in the fields in braces for every run.
ifeq ($(SIM),poppy)
TEST_TOOLS       = $(POPPY)
TEST_BUILD_CMD   =
TEST_RUN_CMD     = $(POPPY) sim -f {files} {cxx} {cxx_includes} --top {top} --seed {seed} {randinit} {plusargs}
TEST_CXX_INCLUDE = --c-include {dir}
# A module name that matches nothing is ignored here, so the runner checks it.
TEST_RANDINIT    = --two-state=random:{seed} --two-state-module {module}
else ifeq ($(SIM),verilator)
TEST_TOOLS       = $(VERILATOR)
TEST_BUILD_CMD   = $(VERILATOR) --binary --timing --assert -Wno-fatal --x-initial unique \
    --top {top} -f {files} {cxx} {cxx_includes} -Mdir {build_dir} -j 2 $(TEST_VERILATOR_FLAGS)
TEST_RUN_CMD     = {build_dir}/V{top} +verilator+seed+{seed} {randinit} {plusargs}
TEST_CXX_INCLUDE = -CFLAGS -I{dir}
# Random reset values cover the whole design, whatever module is named.
TEST_RANDINIT    = +verilator+rand+reset+2
else
$(error SIM must be poppy or verilator, not "$(SIM)")
endif

# Line and branch coverage builds add --coverage-line --coverage-user here.
TEST_VERILATOR_FLAGS ?=
