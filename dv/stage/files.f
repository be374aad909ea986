-f rtl/common.f
-f rtl/lane_dp.f
-f rtl/lane.f
-f rtl/lane_chk.f
dv/stage/lane_model_pkg.sv
dv/stage/lane_bench.sv
dv/stage/tb_lane.sv
dv/stage/tb_lane4.sv
