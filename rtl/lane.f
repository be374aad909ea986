rtl/ppu_lane_pkg.sv
rtl/ram/fakeram7_64x256.sv
rtl/ram/fakeregfile_64x64.sv
rtl/ram/fakeregfile_128x64.sv
rtl/ppu_ram_sp.sv
rtl/ppu_ram_1r1w.sv
rtl/ppu_align.sv
rtl/ppu_key.sv
rtl/ppu_tcam.sv
rtl/ppu_len.sv
rtl/ppu_stage.sv
rtl/ppu_parser_entry.sv
rtl/ppu_parser_dly.sv
rtl/ppu_parser_end.sv
rtl/ppu_parser.sv
