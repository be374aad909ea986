# The original and the mutated ppu_benes at the sizes of its only instance, in
# ppu_xtr (PORTS=64, 11 columns over two pipeline stages, so six a stage), with
# one bit a port. Every bit of a port takes the same switch setting, so the
# 8-bit network is eight copies of this one, and the 1-bit proof needs a
# sixth of the memory. The runner fills in {gold} (the tree) and {gate} (the
# mutant's copy).
[gold]
read_slang {gold}/rtl/ppu_benes.sv {gold}/rtl/ppu_benes_col.sv --top ppu_benes -G PORTS=64 -G WIDTH=1 -G COLS_PER_STAGE=6
prep -flatten -top ppu_benes

[gate]
read_slang {gate}/rtl/ppu_benes.sv {gate}/rtl/ppu_benes_col.sv --top ppu_benes -G PORTS=64 -G WIDTH=1 -G COLS_PER_STAGE=6
prep -flatten -top ppu_benes

# One partition: per-bit partitions take far longer on this network.
[partition *]
merge *

[strategy sat]
use sat
depth 5
