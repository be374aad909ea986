# GATE-LEVEL CHECKS
# Outside the per-landing CI. The netlist of the top runs in Poppy with the
# PDK's cell models, without timing (-nospecify) and from an unknown state.
# At the full stage count it is the netlist of make synth. A lower
# GATES_STAGES gets a synthesis of its own, and the fixed parse graph of
# top_smoke reaches stage 10, so it needs at least 11 stages.
# The netlist at 12 stages needs more than 4 GB in the simulator.
GATES_FULL_STAGES := $(shell sed -n 's/^ *localparam int STAGES = \([0-9]*\);.*/\1/p' rtl/ppu_pkg.sv)
$(if $(GATES_FULL_STAGES),,$(error no STAGES in rtl/ppu_pkg.sv))
GATES_STAGES   ?= $(GATES_FULL_STAGES)
GATES_SEEDS    ?= 1 2
GATES_THREADS  ?= 2
GATES_TIMEOUT  ?= 7200
GATES_BUILD    ?= $(BUILD)/gates
GATES_SYN_DIR   = $(GATES_BUILD)/syn_$(GATES_STAGES)
ifeq ($(GATES_STAGES),$(GATES_FULL_STAGES))
GATES_NETLIST   = $(BUILD)/syn/$(TOP)/$(TOP).v
else
GATES_NETLIST   = $(GATES_SYN_DIR)/$(TOP).v
endif
GATES_SIM_NET   = $(GATES_SYN_DIR)/$(TOP)_netlist.v
GATES_CELLS    ?= $(sort $(wildcard $(SYN_PLATFORM_DIR)/verilog/stdcell/*_$(SYN_VT)_*.v)) \
    $(SYN_PLATFORM_DIR)/verilog/stdcell/empty.v
GATES_MACRO_MODELS = $(foreach lib,$(SYN_MACROS),rtl/ram/$(basename $(notdir $(lib))).sv)
GATES_CXX       = $(sort $(wildcard dv/top/*.cpp dv/lib/*.cpp))
GATES_RESET_CYCLES ?= 8
GATES_CHECK_CYCLES ?= 300

# Gate-level runs: the netlist, its cell models, the RAM models and the
# wrapper that stands in for the RTL top.
GATES_SIM_FILES = -F $(CURDIR)/dv/gates/netlist.f \
    $(abspath $(GATES_MACRO_MODELS) $(GATES_SIM_NET) $(GATES_CELLS))
GATES_POPPY = $(POPPY) sim -nospecify --timescale 1ns/1ps --threads $(GATES_THREADS) \
    --build-threads $(GATES_THREADS) -G STAGES=$(GATES_STAGES) \
    +define+GATES_STAGES=$(GATES_STAGES) +incdir+$(abspath $(GATES_SYN_DIR))

.PHONY: gates gates-syn gates-smoke gates-smoke-rtl gates-reset gates-reset-rtl

gates: gates-smoke gates-reset gates-reset-rtl

# SYNTHESIS AT GATES_STAGES
# The RAM models are read too, and the macro libraries take their place.
gates-syn: $(GATES_SIM_NET)

ifeq ($(GATES_STAGES),$(GATES_FULL_STAGES))
$(GATES_NETLIST):
	@echo "$@ missing: run make synth first" >&2; exit 1
else
$(GATES_NETLIST): $(wildcard rtl/*.sv rtl/*.f rtl/ram/*.sv) $(SYN_SDC)
	@$(call require_tools,$(GATESYN) python3)
	@mkdir -p $(GATES_SYN_DIR)
	/usr/bin/time -v -o $(GATES_SYN_DIR)/time.txt \
	$(GATESYN) --top $(TOP) -G STAGES=$(GATES_STAGES) \
	    $(addprefix --lib ,$(SYN_LIBS) $(SYN_MACROS)) --sdc $(SYN_SDC) \
	    $(foreach pattern,$(SYN_DONT_USE),--dont-use '$(pattern)') --same-polarity \
	    --threads $(GATES_THREADS) --effort $(SYN_EFFORT) \
	    --stat $(GATES_SYN_DIR)/cells.txt -o $@.part -f $(RTL_LIST) \
	    2>&1 | tee $(GATES_SYN_DIR)/syn.log
	mv $@.part $@
endif

$(GATES_SIM_NET): $(GATES_NETLIST) dv/gates/prepare_netlist.py
	@mkdir -p $(GATES_SYN_DIR)
	python3 dv/gates/prepare_netlist.py $< --top $(TOP) --rename $(TOP)_netlist \
	    --out $@ --probe $(GATES_SYN_DIR)/lane_probe.svh

# TOP-LEVEL SMOKE TEST
# As top_smoke in dv/tests.list, with the same generator step and seeds.
# Called as $(call GATES_SMOKE,run name,simulator command with its sources).
define GATES_SMOKE
	@$(call require_tools,$(POPPY) python3)
	@status=0; for seed in $(GATES_SEEDS); do code=0; \
	    run=$(GATES_BUILD)/$(1)_$$seed; rm -rf $$run; mkdir -p $$run; \
	    ( cd $$run && python3 $(CURDIR)/dv/gen/gen_packets.py --seed $$seed --count 120 --out . \
	        > pre.log 2>&1 ) || { echo "FAIL $$run: generator"; status=1; continue; }; \
	    ( cd $$run && TEST_SEED=$$seed /usr/bin/time -v -o time.txt timeout $(GATES_TIMEOUT) \
	        $(2) $(abspath $(GATES_CXX)) --c-include $(CURDIR)/dv/top --c-include $(CURDIR)/dv/lib \
	        --top tb_top --seed $$seed +test=smoke > sim.log 2>&1 ) || code=$$?; \
	    python3 dv/gates/judge.py $$run/sim.log $$code || status=1; \
	done; exit $$status
endef

gates-smoke: $(GATES_SIM_NET)
	$(call GATES_SMOKE,smoke_$(GATES_STAGES),$(GATES_POPPY) $(GATES_SIM_FILES) -F $(CURDIR)/dv/gates/smoke.f)

# The RTL at the same stage count, with the checkers of dv/top bound
gates-smoke-rtl:
	@mkdir -p $(GATES_BUILD)
	python3 dv/gates/flatten_list.py dv/top/files.f > $(GATES_BUILD)/rtl_files.f
	$(call GATES_SMOKE,smoke_rtl_$(GATES_STAGES),$(POPPY) sim -G STAGES=$(GATES_STAGES) \
	    -f $(abspath $(GATES_BUILD))/rtl_files.f)

# RESET FROM AN UNKNOWN STATE
gates-reset: $(GATES_SIM_NET)
	@$(call require_tools,$(POPPY) python3)
	@run=$(GATES_BUILD)/reset_x_$(GATES_STAGES); rm -rf $$run; mkdir -p $$run; code=0; \
	( cd $$run && /usr/bin/time -v -o time.txt timeout $(GATES_TIMEOUT) \
	    $(GATES_POPPY) $(GATES_SIM_FILES) $(CURDIR)/dv/gates/tb_reset_x.sv --top tb_reset_x --seed 1 \
	    +reset_cycles=$(GATES_RESET_CYCLES) +check_cycles=$(GATES_CHECK_CYCLES) > sim.log 2>&1 ) || code=$$?; \
	python3 dv/gates/judge.py $$run/sim.log $$code

gates-reset-rtl:
	@$(call require_tools,$(POPPY) python3)
	@run=$(GATES_BUILD)/reset_x_rtl; rm -rf $$run; mkdir -p $$run; code=0; \
	timeout $(GATES_TIMEOUT) $(POPPY) sim -f $(RTL_LIST) dv/gates/tb_reset_x.sv --top tb_reset_x --seed 1 \
	    +reset_cycles=$(GATES_RESET_CYCLES) +check_cycles=$(GATES_CHECK_CYCLES) > $$run/sim.log 2>&1 || code=$$?; \
	python3 dv/gates/judge.py $$run/sim.log $$code
