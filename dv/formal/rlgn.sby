[tasks]
packets
bytes
reach

[options]
packets: mode bmc
bytes: mode bmc
reach: mode cover
depth 10
timeout 600

[engines]
packets: abc bmc3
bytes: abc bmc3
reach: smtbmc yices

[script]
packets: read_slang --top rlgn_formal ppu_pkg.sv ppu_dprs_fnl.sv ppu_dprs_pair.sv ppu_dprs_rlgn_skid.sv ppu_dprs_rlgn_core.sv rlgn_formal.sv
reach: read_slang --top rlgn_formal -DRLGN_COVER ppu_pkg.sv ppu_dprs_fnl.sv ppu_dprs_pair.sv ppu_dprs_rlgn_skid.sv ppu_dprs_rlgn_core.sv rlgn_formal.sv
bytes: read_slang --top rlgn_formal -DRLGN_BYTES ppu_pkg.sv ppu_dprs_fnl.sv ppu_dprs_pair.sv ppu_dprs_rlgn_skid.sv ppu_dprs_rlgn_core.sv rlgn_formal.sv
prep -top rlgn_formal
flatten
opt -full
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/ppu_pkg.sv
../../rtl/ppu_dprs_fnl.sv
../../rtl/ppu_dprs_pair.sv
../../rtl/ppu_dprs_rlgn_skid.sv
../../rtl/ppu_dprs_rlgn_core.sv
rlgn_formal.sv
