[tasks]
order
slot_data
reach

[options]
order: mode prove
order: depth 4
slot_data: mode prove
slot_data: depth 2
reach: mode cover
reach: depth 12
timeout 480

[engines]
order: abc pdr
slot_data: smtbmc yices
reach: smtbmc bitwuzla

[script]
order: read_slang --top hq_formal ppu_pkg.sv ppu_win_if.sv ppu_slot_if.sv ppu_lane_if.sv ppu_evt_if.sv ppu_dcfg_if.sv ppu_hq.sv hq_formal.sv
slot_data: read_slang --top hq_formal -DHQ_SLOT_DATA ppu_pkg.sv ppu_win_if.sv ppu_slot_if.sv ppu_lane_if.sv ppu_evt_if.sv ppu_dcfg_if.sv ppu_hq.sv hq_formal.sv
reach: read_slang --top hq_formal -DHQ_COVER ppu_pkg.sv ppu_win_if.sv ppu_slot_if.sv ppu_lane_if.sv ppu_evt_if.sv ppu_dcfg_if.sv ppu_hq.sv hq_formal.sv
prep -top hq_formal

[files]
../../rtl/ppu_pkg.sv
../../rtl/ppu_win_if.sv
../../rtl/ppu_slot_if.sv
../../rtl/ppu_lane_if.sv
../../rtl/ppu_evt_if.sv
../../rtl/ppu_dcfg_if.sv
../../rtl/ppu_hq.sv
hq_formal.sv
