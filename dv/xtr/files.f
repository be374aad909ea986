-f rtl/common.f
-f rtl/lane_dp.f
dv/xtr/xtr_model_pkg.sv
dv/xtr/benes_check.sv
dv/xtr/tb_benes.sv
dv/xtr/tb_xtr.sv
dv/xtr/tb_csum_parse.sv
