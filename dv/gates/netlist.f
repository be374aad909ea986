../../rtl/ppu_pkg.sv
../../rtl/ppu_lane_if.sv
gates_ppu_top.sv
