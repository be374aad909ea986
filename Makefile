SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

TOP      := ppu_top
RTL_LIST := rtl/ppu.f
BUILD    := build
JOBS     ?= $(shell nproc)
TESTS    ?=

include tools/tools.mk

export TEST_BUILD_CMD TEST_RUN_CMD TEST_CXX_INCLUDE TEST_RANDINIT
export TEST_CXX_COMPILE TEST_CXX_LINK TEST_CXX_LIBRARY

# C++ objects and libraries of the tests, shared by make test, make regress
# and the copies of make mutants
export TEST_CXX_CACHE := $(abspath $(BUILD))/cxx

# A check whose tool is missing fails instead of being skipped.
require_tools = for tool in $(1); do \
    command -v $$tool >/dev/null || { echo "$$tool not found on PATH" >&2; exit 1; }; done

.PHONY: help lint lint-verilator lint-slang test regress elab check-tools clean rtl-list checker-lists

help:
	@echo "make lint         lint the design ($(RTL_LIST), top $(TOP)) with Verilator and slang,"
	@echo "                  then the simulation build, the design with every rtl/*_chk.f"
	@echo "make test         run the CI seeds of dv/tests.list (ci= of each line) under SIM=$(SIM)"
	@echo "                  (TESTS=\"a b\" or \"a:1,2\" runs those tests instead, JOBS=N)"
	@echo "make regress      run every test of dv/tests.list that make test leaves out on a seed,"
	@echo "                  on every seed, under SIM=$(SIM): run by hand and before a release"
	@echo "make elab         read the whole design in synthesis and refuse latches, loops,"
	@echo "                  undriven and multiply driven nets"
	@echo "make coverage     line, branch and cover-point coverage under Verilator"
	@echo "make formal       the SymbiYosys proofs of dv/formal"
	@echo "make mutants      run the RTL mutants of dv/mutants/mutants.tsv against their tests"
	@echo "make load         the 20,000-packet throughput runs of dv/top/load.list"
	@echo "make synth        synthesize $(TOP) at the slow corner against syn/ppu.sdc into"
	@echo "                  $(BUILD)/syn/$(TOP)/"
	@echo "make synth-unit   synthesize one unit (UNIT=<module>, FILES=\"<lists>\" unless"
	@echo "                  syn/units.mk lists it) into $(BUILD)/syn/<module>/, with the"
	@echo "                  worst path to each endpoint pattern of PATHS=\"<patterns>\""
	@echo "make pnr          lay out and prove equal every unit of syn/pnr/units.mk"
	@echo "                  (make pnr-unit UNIT=<module> for one)"
	@echo "make gates        gate-level smoke test and reset from an unknown state"
	@echo "make check-tools  check that every tool of these targets is on PATH"
	@echo "make clean        remove $(BUILD)/"

rtl-list:
	@test -f $(RTL_LIST) || { echo "$(RTL_LIST) missing" >&2; exit 1; }

# LINT
# The simulation build is the design with every checker list bound in.
CHECKER_LISTS := $(sort $(wildcard rtl/*_chk.f))
SIM_LISTS     := $(RTL_LIST) $(CHECKER_LISTS)

LINT_STEPS := lint-verilator-rtl lint-verilator-sim lint-slang-rtl lint-slang-sim
.PHONY: $(LINT_STEPS)

# Each step runs on one core and Verilator takes about a minute, so the
# steps run side by side, each printing its output when it ends.
lint: rtl-list checker-lists
	@$(call require_tools,$(VERILATOR) $(SLANG))
	@$(MAKE) --no-print-directory -j $(JOBS) --output-sync=target $(LINT_STEPS)

lint-verilator: lint-verilator-rtl lint-verilator-sim
lint-slang: lint-slang-rtl lint-slang-sim

checker-lists:
	@test -n "$(CHECKER_LISTS)" || { echo "no rtl/*_chk.f checker lists" >&2; exit 1; }

lint-verilator-rtl lint-verilator-sim: rtl-list checker-lists
	@$(call require_tools,$(VERILATOR))
	$(call LINT_VERILATOR_CMD,$(if $(filter %-rtl,$@),$(RTL_LIST),$(SIM_LISTS)))

lint-slang-rtl lint-slang-sim: rtl-list checker-lists
	@$(call require_tools,$(SLANG))
	$(call LINT_SLANG_CMD,$(if $(filter %-rtl,$@),$(RTL_LIST),$(SIM_LISTS)))

include tools/gates.mk

# TEST
# make test runs the seeds that CI runs under the simulator, make regress the
# rest of dv/tests.list on every seed, through the same runner. Tests marked
# ci=coverage run in CI under Verilator in make coverage, where each run is
# judged as a test too (dv/coverage.mk). A full make test also runs the
# self-tests of the INT egress stack check and the multicast copy check.
# The multicast self-test takes about 30 s on one core, so it runs beside
# the tests and its log is printed after theirs.
test:
	@$(call require_tools,$(TEST_TOOLS) python3)
ifeq ($(TESTS),)
	@mkdir -p $(BUILD)/test
	python3 dv/gen/check_int.py --selftest
	python3 dv/gen/check_mc.py --selftest > $(BUILD)/test/check_mc_selftest.log 2>&1 & selftest=$$!; \
	    trap 'kill $$selftest 2>/dev/null' INT TERM; \
	    runs=0; python3 dv/run_tests.py -j $(JOBS) --set ci || runs=$$?; \
	    checks=0; wait $$selftest || checks=$$?; \
	    echo "python3 dv/gen/check_mc.py --selftest"; cat $(BUILD)/test/check_mc_selftest.log; \
	    [ $$checks -eq 0 ] || echo "multicast copy check self-test failed (exit $$checks)" >&2; \
	    [ $$runs -eq 0 ] && [ $$checks -eq 0 ]
else
	python3 dv/run_tests.py -j $(JOBS) --set ci $(TESTS)
endif

regress:
	@$(call require_tools,$(TEST_TOOLS) python3)
	python3 dv/run_tests.py -j $(JOBS) --set regress --build $(BUILD)/regress $(TESTS)

include dv/top/load.mk

# ELABORATION
elab: rtl-list
	@$(call require_tools,$(ELAB_TOOLS))
	@mkdir -p $(BUILD)
	$(ELAB_CMD) 2>&1 | tee $(BUILD)/elab.log

include dv/formal/formal.mk

# SYNTHESIS
include syn/units.mk

.PHONY: synth synth-unit

UNIT  ?=
FILES ?= $(UNIT_FILES_$(UNIT))
PATHS ?= $(UNIT_PATHS_$(or $(UNIT),$(TOP)))

synth: rtl-list
	@$(call require_tools,$(SYN_TOOLS))
	@mkdir -p $(BUILD)/syn/$(TOP)
	$(call SYN_CMD,$(TOP),$(RTL_LIST),$(BUILD)/syn/$(TOP),$(PATHS)) 2>&1 | tee $(BUILD)/syn/$(TOP)/syn.log

synth-unit:
	@test -n "$(UNIT)" || { echo "UNIT=<module> is required" >&2; exit 1; }
	@test -n "$(FILES)" || { echo "no file lists for $(UNIT): give FILES=\"<lists>\"" >&2; exit 1; }
	@$(call require_tools,$(SYN_TOOLS))
	@mkdir -p $(BUILD)/syn/$(UNIT)
	$(call SYN_CMD,$(UNIT),$(FILES),$(BUILD)/syn/$(UNIT),$(PATHS)) 2>&1 | tee $(BUILD)/syn/$(UNIT)/syn.log

include dv/mutants/mutants.mk

check-tools:
	@$(call require_tools,$(LINT_TOOLS) $(ELAB_TOOLS) $(TEST_TOOLS) python3)
	@echo "all tools found"

include tools/pnr.mk
include tools/equiv.mk

include dv/coverage.mk

clean:
	rm -rf $(BUILD)
