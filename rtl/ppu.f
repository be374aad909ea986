-f rtl/common.f
-f rtl/ingress.f
-f rtl/lane_dp.f
-f rtl/lane.f
-f rtl/cfg.f
-f rtl/rlgn.f
-f rtl/dprs.f
rtl/ppu_top.sv
