rtl/ppu_dprs_chk.sv
rtl/ppu_dprs_bind.sv
