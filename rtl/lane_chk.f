rtl/ppu_lane_chk.sv
