-f rtl/common.f
rtl/ppu_benes_col.sv
-f rtl/dprs.f
-f rtl/dprs_chk.f
dv/dprs_hdr/tb_dprs_hdr.sv
