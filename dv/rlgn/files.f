-f rtl/common.f
-f rtl/rlgn.f
-f rtl/rlgn_chk.f
dv/rlgn/tb_rlgn.sv
