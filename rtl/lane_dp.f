rtl/ppu_benes_col.sv
rtl/ppu_benes.sv
rtl/ppu_xtr.sv
rtl/ppu_csum_parse.sv
rtl/ppu_csum_l4.sv
rtl/ppu_phv_lane.sv
rtl/ppu_phv.sv
