rtl/ppu_benes_col.sv
rtl/ppu_benes.sv
