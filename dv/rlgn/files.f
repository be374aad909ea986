-f rtl/common.f
-f rtl/rlgn.f
-f rtl/rlgn_chk.f
rtl/ppu_dprs_bank.sv
rtl/ppu_dprs_bank_chk.sv
rtl/ppu_dprs_bank_bind.sv
dv/rlgn/tb_rlgn.sv
dv/rlgn/tb_rlgn_first_alloc.sv
