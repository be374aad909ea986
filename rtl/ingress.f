rtl/ppu_seg.sv
rtl/ppu_hq.sv
