rtl/ppu_bank_chk.sv
rtl/ppu_bank_bind.sv
