# COVERAGE
# Line and branch coverage of rtl/ and the test plan's cover points, over
# one seed of the top-level tests under Verilator. Each run is judged as a
# test as well, and these are the CI runs of the tests marked ci=coverage in
# dv/tests.list (coverage.py fails when one of those is missing here). The
# unit tests run under the simulator in make test: a coverage build of each
# unit bench costs 5 to 17 CPU minutes, against the one top-level build
# that all these runs share. The longest runs come first (CPU seconds under
# Verilator, 2026-12-21: bank_c1_short 398, top_soak 188, bank_switch_line64
# 143, top_dp_latency 102, the rest 10 to 86). The PTP and INT tests and the
# switch end test came later, and top_ptp_hold and top_int_hold run here as
# well as under the simulator in make test, for their cover points.
COVERAGE_RUNS ?= bank_c1_short:1 top_soak:1 bank_switch_line64:1 top_ptp_edit:1 top_ptp_arith:1 \
    top_ptp_rate:1 top_dp_latency:1 bank_reset:1 top_ptp_beat:1 top_ptp_mix:1 bank_switch_end:1 \
    top_ptp_regs:1 top_ptp_reset:1 top_ptp_latency:1 top_ptp_hold:1 \
    bank_load_line64:1 top_cfg:1 bank_regs:1 bank_c3:1 bank_c2:1 bank_hq:1 bank_returns:1 \
    top_uniform_short:1 top_collide_wait:1 top_remove_uniform:1 top_corner:1 top_edit_tunnel:1 \
    top_insert_uniform:1 top_reset:1 top_collide_bank:1 top_ingress:1 \
    top_collide_parity_short:1 top_collide_parity_wide:1 top_collide_parity_prio:1 \
    top_smoke:1 top_collide_regs:1 \
    top_insert_small:1 top_remove_small:1 top_collide_drop:1 top_mismatch:1 top_edit:1 \
    top_errors:1 top_errors_bounds:1 \
    top_int_mix:1 top_int_i2:1 top_int_bitmap:1 top_int_edit:1 top_int_beat:1 top_int_rate:1 \
    top_int_latency:1 top_int_regs:1 top_int_hold:1 top_int_arith:1 \
    top_mc_mix:1 top_mc_rate:1 top_mc_latency:1 top_mc_time:1 top_mc_ptp:1
COVERAGE_RUNS += top_mc_malformed:1 top_mc_bank:1 top_mc_reset:1 top_mc_m2:1 top_mc_m3:1 top_mc_m4:1 \
    top_mc_scapy:1 top_mc_scapy_tunnel:1 bank_force_engines:1 bank_switch_discard:1
# Runs at a time: a top-level run holds about 0.4 GB, and the builds are
# held to memory by TEST_BUILD_JOBS and TEST_BUILDS (tools/tools.mk)
COVERAGE_JOBS ?= $(call fit_jobs,$(NPROC),0,400)
# The top-level coverage build takes about 1,600 CPU seconds, so on two
# cores it passes the runner's default limit of 1,800 s for a build
COVERAGE_BUILD_TIMEOUT ?= 3600

.PHONY: coverage coverage-run

coverage:
	@$(MAKE) --no-print-directory coverage-run SIM=verilator \
	    TEST_VERILATOR_FLAGS="$(COVERAGE_VERILATOR_FLAGS)"

coverage-run:
	@$(call require_tools,$(TEST_TOOLS) $(VERILATOR_COVERAGE) python3)
	VERILATOR_COVERAGE=$(VERILATOR_COVERAGE) TEST_BUILD_TIMEOUT=$(COVERAGE_BUILD_TIMEOUT) \
	    python3 dv/coverage.py -j $(COVERAGE_JOBS) \
	    --build $(BUILD)/coverage $(COVERAGE_RUNS)
