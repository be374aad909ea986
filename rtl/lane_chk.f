rtl/ppu_lane_chk.sv
rtl/ppu_lane_bind.sv
