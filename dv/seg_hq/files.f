-f rtl/common.f
-f rtl/ingress.f
-f rtl/ingress_chk.f
dv/seg_hq/seg_hq_tb_pkg.sv
dv/seg_hq/tb_seg_hq.sv
