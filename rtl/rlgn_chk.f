rtl/ppu_dprs_rlgn_chk.sv
rtl/ppu_dprs_rlgn_bind.sv
