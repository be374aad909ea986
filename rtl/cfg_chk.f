rtl/ppu_cfg_chk.sv
rtl/ppu_cfg_bind.sv
