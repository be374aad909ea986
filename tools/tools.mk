# TOOL PROGRAMS
VERILATOR ?= verilator
SLANG     ?= slang
GATESYN   ?= gatesyn
POPPY     ?= poppy

SIM ?= poppy
TEST_CXX ?= c++

# JOB COUNTS
# Every runner takes its job count from the cores this process may use
# (nproc honours taskset and CPU sets), never a fixed number, and the large
# model builds also from the memory available when make starts.
NPROC         := $(shell nproc)
MEM_AVAIL_MB  := $(shell awk '/^MemAvailable:/ { print int($$2 / 1024) }' /proc/meminfo)
# $(call fit_jobs,jobs wanted,MB kept aside,MB a job): the jobs wanted, or as
# many as the memory holds, and at least one
fit_jobs = $(shell want=$(1); fit=$$(( ($(MEM_AVAIL_MB) - $(2)) / $(3) )); \
    [ $$fit -lt $$want ] && want=$$fit; [ $$want -lt 1 ] && want=1; echo $$want)

# The runner reads known issues of one simulator by this name
export TEST_SIM = $(SIM)

# Top-level parameters of a test (param=NAME=VALUE in dv/tests.list)
export TEST_PARAM
export TEST_CHECK_LINE TEST_CHECK_STOP

LINT_TOOLS = $(VERILATOR) $(SLANG)
ELAB_TOOLS = $(GATESYN)

# LINT
# Called as $(call LINT_VERILATOR_CMD,file lists), and likewise for slang.
# A plain '0 into a struct wider than 8192 bits trips WIDTHCONCAT, so the
# replication limit is raised above the widest record in ppu_pkg.
LINT_VERILATOR_CMD = $(VERILATOR) --lint-only -Wall --replication-limit 65536 \
    rtl/lint.vlt --top-module $(TOP) $(addprefix -f ,$(1))
LINT_SLANG_CMD = $(SLANG) -Wextra -Werror --top $(TOP) $(addprefix -f ,$(1))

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
TEST_RUN_CMD     = $(POPPY) sim -f {files} {harness} --top {top} {params} --seed {seed} {randinit} {plusargs}
TEST_PARAM       = -G{name}={value}
# The runner compiles the C++ of a test once, with the flags poppy sim
# would use on every run, and each run loads the library (README.rst).
TEST_CXX_INCLUDE = -I{dir}
TEST_DPI_INCLUDE := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd
TEST_CXX_COMPILE = $(TEST_CXX) -w -O1 -fPIC -I$(TEST_DPI_INCLUDE) {cxx_includes} -c {source} -o {object}
TEST_CXX_LINK    = $(TEST_CXX) -shared -o {library} {objects}
TEST_CXX_LIBRARY = -sv_lib {library}
# A module name that matches nothing is ignored here, so the runner checks it.
TEST_RANDINIT    = --two-state=random:{seed} --two-state-module {module}
# How a failed check of the test reads in the log: an $error report, or a
# failed immediate or concurrent assertion (Python regular expressions)
TEST_CHECK_LINE  = ^ERROR: \S+:\d+: (?!\[)|^ERROR: \S+:\d+: \[\w+\] (?:immediate |concurrent )?assertion failed\b
TEST_CHECK_STOP  =
else ifeq ($(SIM),verilator)
TEST_TOOLS       = $(VERILATOR)
TEST_BUILD_CMD   = $(VERILATOR) --binary --timing --assert -Wno-fatal --x-initial unique \
    --top {top} {params} -f {files} {cxx} {cxx_includes} -Mdir {build_dir} -j $(TEST_BUILD_JOBS) \
    --output-split $(TEST_SPLIT) --output-split-cfuncs $(TEST_SPLIT_CFUNCS) --output-groups 0 \
    -MAKEFLAGS OPT_FAST=$(TEST_CXX_OPT) -MAKEFLAGS OPT_GLOBAL=$(TEST_CXX_OPT) \
    -MAKEFLAGS OPT_SLOW=$(TEST_CXX_OPT_SLOW) \
    -MAKEFLAGS --eval=V{top}_{top}__0.o:CXXFLAGS+=$(TEST_CXX_OPT_TB) \
    -MAKEFLAGS --eval=V{top}_{top}__0.o:VK_PCH_I_FAST= $(TEST_VERILATOR_FLAGS)
TEST_RUN_CMD     = {build_dir}/V{top} +verilator+seed+{seed} {randinit} {plusargs}
TEST_CXX_INCLUDE = -CFLAGS -I{dir}
TEST_CXX_COMPILE =
TEST_CXX_LINK    =
TEST_CXX_LIBRARY =
TEST_PARAM       = -G{name}={value}
# Random reset values cover the whole design, whatever module is named.
TEST_RANDINIT    = +verilator+rand+reset+2
# A failed check ends the run with the stop line after it
TEST_CHECK_LINE  = ^(?:\[\d+\] )?%Error: \S+:\d+: Assertion failed in
TEST_CHECK_STOP  = ^%Error: \S+:\d+: Verilog \$$stop$$
else
$(error SIM must be poppy or verilator, not "$(SIM)")
endif

# Line and branch coverage builds add --coverage-line --coverage-user here.
TEST_VERILATOR_FLAGS ?=

# COVERAGE
VERILATOR_COVERAGE       ?= verilator_coverage
COVERAGE_VERILATOR_FLAGS ?= --coverage-line --coverage-user

# The model is split into small C++ files, each compiled on its own and in
# parallel, the code that runs every cycle at -O1 and the set-up code at -O0.
# The set-up code of a coverage build registers every point of every
# instance, and gcc spends most of the build optimising it. Never
# -march=native, which gcc 12 miscompiles on some hosts.
# A coverage build of the top level holds about 1.7 GB in Verilator itself
# while its compile jobs run, and a compile job 0.2 to 0.8 GB, counted here
# at 0.6 GB (and one file, the testbench's initial process, 1.6 GB and about
# 9 CPU minutes at -O1).
# TEST_BUILD_JOBS compile jobs run in each build, and the runner starts at
# most TEST_BUILDS builds at a time, so the builds fit in memory.
# Each is worked out once, when make starts.
TEST_BUILD_JOBS   ?= $(call fit_jobs,$(NPROC),2500,600)
TEST_BUILD_JOBS   := $(TEST_BUILD_JOBS)
TEST_BUILDS       ?= $(call fit_jobs,$(NPROC),0,$(shell echo $$(( 2500 + 600 * $(TEST_BUILD_JOBS) ))))
TEST_BUILDS       := $(TEST_BUILDS)
export TEST_BUILDS
TEST_SPLIT        ?= 20000
TEST_SPLIT_CFUNCS ?= 2000
TEST_CXX_OPT      ?= -O1
TEST_CXX_OPT_SLOW ?= -O0
# The first file of the top module, V<top>_<top>__0.cpp, holds the
# testbench's initial processes, which Verilator cannot split: in the
# top-level coverage build one 11 MB function that takes gcc 520 CPU seconds
# at -O1 and 44 at -O0, with no change in the run times (2026-12-21). It is
# compiled at TEST_CXX_OPT_TB, without the precompiled header of the -O1
# files.
TEST_CXX_OPT_TB   ?= -O0

# SYNTHESIS
# Slow corner (SS, 0.63 V, 100 C) of the PDK's RVT cells, in the file order
# of the platform's config.mk, with the RAM macros as black boxes.
FLOW_HOME         ?= /opt/orfs/flow
SYN_PLATFORM_DIR  ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR       ?= $(SYN_PLATFORM_DIR)/lib/NLDM
SYN_VT            ?= RVT
SYN_CORNER        ?= SS
SYN_LIBS          ?= $(SYN_LIB_DIR)/asap7sc7p5t_AO_$(SYN_VT)_$(SYN_CORNER)_nldm_211120.lib.gz \
    $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_$(SYN_VT)_$(SYN_CORNER)_nldm_220122.lib.gz \
    $(SYN_LIB_DIR)/asap7sc7p5t_OA_$(SYN_VT)_$(SYN_CORNER)_nldm_211120.lib.gz \
    $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_$(SYN_VT)_$(SYN_CORNER)_nldm_220123.lib \
    $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_$(SYN_VT)_$(SYN_CORNER)_nldm_211120.lib.gz
SYN_MACROS        ?= $(SYN_LIB_DIR)/fakeram7_64x256.lib \
    $(SYN_LIB_DIR)/fakeregfile_64x64.lib \
    $(SYN_LIB_DIR)/fakeregfile_128x64.lib
# Cells the platform keeps out of the flow, scan flops and clock gates among them.
SYN_DONT_USE      ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_SDC           ?= syn/ppu.sdc
SYN_THREADS       ?= 8
SYN_EFFORT        ?= medium
# Share of the period that synthesis builds for. 2,700 ps of 3,000 keeps
# 150 ps for the layout and covers the ideal-clock report's fan-out wires.
SYN_AIM           ?= 0.90
SYN_DEFINES       ?=

SYN_TOOLS = $(GATESYN)

# Called as $(call SYN_CMD,top,file lists,output folder,endpoint patterns).
SYN_CMD = $(GATESYN) tools/syn.tcl -top $(1) $(addprefix -f ,$(2)) -out $(3) -sdc $(SYN_SDC) \
    $(addprefix -lib ,$(SYN_LIBS)) $(addprefix -macro ,$(SYN_MACROS)) \
    $(foreach pattern,$(SYN_DONT_USE),-dont_use '$(pattern)') \
    $(addprefix -define ,$(SYN_DEFINES)) -threads $(SYN_THREADS) -effort $(SYN_EFFORT) -aim $(SYN_AIM) \
    $(foreach pattern,$(4),-report_to '$(pattern)')
