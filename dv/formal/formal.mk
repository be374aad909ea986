# FORMAL
# Each entry is FILE.sby:TASK or a FILE.ys of structural checks. A task
# passes only when sby reports PASS, a script only when Yosys exits cleanly.
FORMAL_DIR   := dv/formal
# The long realigner and pairing checks go first, so that they start together.
FORMAL_TASKS := $(FORMAL_DIR)/pair.sby:order $(FORMAL_DIR)/pair.sby:sops \
    $(FORMAL_DIR)/pair.sby:events $(FORMAL_DIR)/pair.sby:bank \
    $(FORMAL_DIR)/rlgn.sby:bytes $(FORMAL_DIR)/rlgn.sby:packets \
    $(FORMAL_DIR)/pair.sby:reach \
    $(FORMAL_DIR)/hq.sby:order $(FORMAL_DIR)/hq.sby:slot_data \
    $(FORMAL_DIR)/hq.sby:reach $(FORMAL_DIR)/rlgn.sby:reach \
    $(FORMAL_DIR)/cfg.sby:handshake $(FORMAL_DIR)/cfg.sby:progress \
    $(FORMAL_DIR)/cfg.sby:reach $(FORMAL_DIR)/cfg_paths.ys \
    $(FORMAL_DIR)/ptp_sum.sby:fold $(FORMAL_DIR)/ptp_sum.sby:step \
    $(FORMAL_DIR)/ptp_sum.sby:link $(FORMAL_DIR)/ptp_sum.sby:residue \
    $(FORMAL_DIR)/ptp_sum.sby:equal $(FORMAL_DIR)/ptp_sum.sby:reach
FORMAL_JOBS  ?= $(JOBS)
FORMAL_TOOLS  = sby yosys yosys-abc yices-smt2 bitwuzla python3

.PHONY: formal

formal:
	@$(call require_tools,$(FORMAL_TOOLS))
	@yosys -p 'help read_slang' >/dev/null 2>&1 || { echo "yosys has no read_slang" >&2; exit 1; }
	@mkdir -p $(BUILD)/formal
	python3 $(FORMAL_DIR)/run_formal.py -j $(FORMAL_JOBS) --out $(BUILD)/formal $(FORMAL_TASKS)
