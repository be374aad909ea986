# The original and the mutated ppu_dprs_int_sum. The mutant runs the zero
# test of the timestamp slice over one more bit, which lies past the end of
# its 48-bit vector, and a select past the end reads as unknown and never
# clears the flag. The unit holds no state, so one step proves it. The
# runner fills in {gold} (the tree) and {gate} (the mutant's copy).
[gold]
read_slang {gold}/rtl/ppu_dprs_int_sum.sv --top ppu_dprs_int_sum
prep -flatten -top ppu_dprs_int_sum

[gate]
read_slang {gate}/rtl/ppu_dprs_int_sum.sv --top ppu_dprs_int_sum
prep -flatten -top ppu_dprs_int_sum

[strategy sat]
use sat
depth 1
