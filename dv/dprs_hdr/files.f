-f rtl/common.f
rtl/ppu_benes_col.sv
rtl/ram/fakeregfile_64x64.sv
rtl/ram/fakeregfile_128x64.sv
rtl/ppu_ram_1r1w.sv
-f rtl/dprs.f
-f rtl/dprs_chk.f
dv/dprs_hdr/tb_dprs_hdr.sv
