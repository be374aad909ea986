-f rtl/common.f
-f rtl/lane_dp.f
-f rtl/lane_dp_chk.f
dv/phv/phv_model_pkg.sv
dv/phv/tb_phv.sv
