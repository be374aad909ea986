rtl/ppu_phv_chk.sv
rtl/ppu_phv_bind.sv
