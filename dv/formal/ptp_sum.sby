[tasks]
fold
step
link
residue
direct
equal
reach

# No harness holds state, so one step covers every input and each proof is
# complete at depth 1.
[options]
fold: mode prove
step: mode prove
link: mode prove
residue: mode prove
direct: mode prove
equal: mode prove
reach: mode cover
depth 1
timeout 480

[engines]
fold: smtbmc bitwuzla
step: smtbmc yices
link: smtbmc yices
residue: smtbmc bitwuzla
direct: smtbmc yices
equal: smtbmc yices
reach: smtbmc yices

[script]
fold: read_slang --top ptp_sum_fold_law ptp_sum_formal.sv
step: read_slang --top ptp_sum_step_law ptp_sum_formal.sv
link: read_slang --top ptp_sum_link_law ptp_sum_formal.sv
residue: read_slang --top ptp_sum_residue_law ptp_sum_formal.sv
direct: read_slang --top ptp_sum_formal -DPTP_SUM_LAWS ppu_dprs_ptp_sum.sv ptp_sum_formal.sv
equal: read_slang --top ptp_sum_formal ppu_dprs_ptp_sum.sv ptp_sum_formal.sv
reach: read_slang --top ptp_sum_formal -DPTP_SUM_COVER ppu_dprs_ptp_sum.sv ptp_sum_formal.sv
fold: prep -top ptp_sum_fold_law
step: prep -top ptp_sum_step_law
link: prep -top ptp_sum_link_law
residue: prep -top ptp_sum_residue_law
direct: prep -top ptp_sum_formal
equal: prep -top ptp_sum_formal
reach: prep -top ptp_sum_formal

[files]
../../rtl/ppu_dprs_ptp_sum.sv
ptp_sum_formal.sv
