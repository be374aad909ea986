rtl/ppu_cfg_evt.sv
rtl/ppu_cfg_cmd.sv
rtl/ppu_cfg.sv
