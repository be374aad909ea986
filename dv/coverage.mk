# COVERAGE
# Line and branch coverage of rtl/ and the test plan's cover points, over
# the unit tests and the top-level tests under Verilator. One seed a test
# keeps the run near ten minutes on eight cores. The top-level model takes
# longest to build, so a top-level test comes first and its build starts at
# once.
COVERAGE_RUNS ?= bank_c1_short:1 top_smoke:1 benes:1 xtr:1 csum_parse:1 phv:1 seg_hq:1 cfg:1 rlgn:1 \
    rlgn_randinit:5 lane:1 lane4:1 dprs_hdr:1 top_line64:1 top_edit:1 top_cfg:1 top_reset:1 \
    top_errors:1 top_edit_tunnel:1 top_ingress:1 top_corner:1 top_errors_bounds:1 \
    top_uniform_short:1 top_insert_small:1 top_insert_uniform:1 top_remove_small:1 \
    top_remove_uniform:1 top_dp_latency:1 top_mismatch:1 bank_c2:1 bank_c3:1 bank_returns:1 \
    bank_regs:1 bank_reset:1
COVERAGE_JOBS ?= 3

.PHONY: coverage coverage-run

coverage:
	@$(MAKE) --no-print-directory coverage-run SIM=verilator \
	    TEST_VERILATOR_FLAGS="$(COVERAGE_VERILATOR_FLAGS)"

coverage-run:
	@$(call require_tools,$(TEST_TOOLS) $(VERILATOR_COVERAGE) python3)
	VERILATOR_COVERAGE=$(VERILATOR_COVERAGE) python3 dv/coverage.py -j $(COVERAGE_JOBS) \
	    --build $(BUILD)/coverage $(COVERAGE_RUNS)
