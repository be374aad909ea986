rtl/ppu_seg_chk.sv
rtl/ppu_hq_chk.sv
rtl/ppu_hq_bind.sv
