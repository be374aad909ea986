# The original and the mutated ppu_dprs_rlgn behind plain ports, side by
# side in a miter from a common reset that compares every output, proved by
# k-induction. The core and the egress register (u_ptp) are cut out as black
# boxes, so each copy keeps only held_final_q as state. The mutant drops
# tx.valid[s] from the take count, which is redundant while held_final_q[s]
# implies tx.valid[s]. Both registers reset together and load on the same
# ready, from the core's tx_final and tx_valid, and the core sets a final
# only on a valid segment.
#
# Both copies read the core's outputs from shared free inputs, with that rule
# assumed. The same task proves the rule on ppu_dprs_rlgn_core at the
# realigner's sizes with every register and memory read cut to a free value,
# so it holds in any state. Both copies also read one shared egress register
# for the valid and ready path. It is built with 8-byte segments because its
# byte lanes take minutes to elaborate at 64 bytes, and its valid and ready
# logic reads neither the segment size nor the header length. The runner
# fills in {gold} (the tree) and {gate} (the mutant's copy).
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --dir-prefix {gold}/ -f {gold}/rtl/rlgn.f {gold}/rtl/ppu_pkg.sv {gold}/rtl/ppu_sbus_if.sv {gold}/rtl/ppu_hdr_if.sv {gold}/dv/mutants/equiv/ppu_dprs_rlgn_ports.sv --top ppu_dprs_rlgn_ports --blackboxed-module ppu_dprs_rlgn_core --blackboxed-module ppu_dprs_ptp
flatten
expose -evert t:ppu_dprs_rlgn_core t:ppu_dprs_ptp
cd ppu_dprs_rlgn_ports
rename u_rlgn.u_core.tx_valid core_valid
rename u_rlgn.u_core.tx_final core_final
rename u_rlgn.u_core.finished core_finished
rename u_rlgn.u_ptp.in_valid egress_in_valid
rename u_rlgn.u_ptp.in_ready egress_ready
rename u_rlgn.u_ptp.tx_valid egress_valid
cd ..
rename ppu_dprs_rlgn_ports gold
design -stash gold
read_slang --dir-prefix {gate}/ -f {gate}/rtl/rlgn.f {gate}/rtl/ppu_pkg.sv {gate}/rtl/ppu_sbus_if.sv {gate}/rtl/ppu_hdr_if.sv {gate}/dv/mutants/equiv/ppu_dprs_rlgn_ports.sv --top ppu_dprs_rlgn_ports --blackboxed-module ppu_dprs_rlgn_core --blackboxed-module ppu_dprs_ptp
flatten
expose -evert t:ppu_dprs_rlgn_core t:ppu_dprs_ptp
cd ppu_dprs_rlgn_ports
rename u_rlgn.u_core.tx_valid core_valid
rename u_rlgn.u_core.tx_final core_final
rename u_rlgn.u_core.finished core_finished
rename u_rlgn.u_ptp.in_valid egress_in_valid
rename u_rlgn.u_ptp.in_ready egress_ready
rename u_rlgn.u_ptp.tx_valid egress_valid
cd ..
rename ppu_dprs_rlgn_ports gate
design -stash gate
read_slang --dir-prefix {gold}/ -f {gold}/rtl/rlgn.f {gold}/rtl/ppu_pkg.sv --top ppu_dprs_rlgn_core
flatten
cutpoint t:$*dff* t:$memrd*
rename ppu_dprs_rlgn_core core
design -stash core
read_slang {gold}/rtl/ppu_pkg.sv {gold}/rtl/ppu_dprs_ptp_sum.sv {gold}/rtl/ppu_dprs_int_sum.sv {gold}/rtl/ppu_dprs_ptp.sv --top ppu_dprs_ptp -G SEGMENT_BYTES=8 --unroll-limit 100000
flatten
rename ppu_dprs_ptp egress
design -stash egress
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_outputs gold gate equal
design -copy-from core -as core core
design -copy-from egress -as egress egress
read_verilog -sv -formal {gold}/dv/mutants/equiv/m62_miter.sv
hierarchy -top m62_miter
proc
flatten
setundef -undriven -anyseq
prep -top m62_miter
