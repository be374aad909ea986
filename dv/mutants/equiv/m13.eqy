# The original and the mutated ppu_benes at the sizes of its only instance, in
# ppu_xtr (N=64, W=8, 11 columns over two pipeline stages, so six a stage).
# The runner fills in {gold} (the tree) and {gate} (the mutant's copy).
[gold]
read_slang {gold}/rtl/ppu_benes.sv {gold}/rtl/ppu_benes_col.sv --top ppu_benes -G N=64 -G W=8 -G COLS_PER_STAGE=6
prep -flatten -top ppu_benes

[gate]
read_slang {gate}/rtl/ppu_benes.sv {gate}/rtl/ppu_benes_col.sv --top ppu_benes -G N=64 -G W=8 -G COLS_PER_STAGE=6
prep -flatten -top ppu_benes

# One partition: per-bit partitions take far longer on this network.
[partition *]
merge *

[strategy sat]
use sat
depth 5
