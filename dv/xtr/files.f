-f rtl/common.f
-f rtl/lane_dp.f
dv/xtr/benes_check.sv
dv/xtr/tb_benes.sv
