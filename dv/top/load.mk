# LOAD
# The long throughput runs, 20,000 packets on each seed, are kept out of the
# per-landing test list and run before a release.
.PHONY: load

LOAD_LIST ?= dv/top/load.list

load:
	@$(call require_tools,$(TEST_TOOLS) python3)
	python3 dv/run_tests.py -j $(JOBS) --list $(LOAD_LIST) --build $(BUILD)/load $(TESTS)
