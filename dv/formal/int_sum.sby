[tasks]
fold
step
link
residue
ts_direct
lat_direct
csum_direct
fields
csum_none
csum_lat
csum_ts
csum_both
reach

# No harness holds state, so one step covers every input and each proof is
# complete at depth 1.
[options]
fold: mode prove
step: mode prove
link: mode prove
residue: mode prove
ts_direct: mode prove
lat_direct: mode prove
csum_direct: mode prove
fields: mode prove
csum_none: mode prove
csum_lat: mode prove
csum_ts: mode prove
csum_both: mode prove
reach: mode cover
depth 1
timeout 480

[engines]
fold: smtbmc bitwuzla
step: smtbmc yices
link: smtbmc yices
residue: smtbmc bitwuzla
ts_direct: smtbmc yices
lat_direct: smtbmc yices
csum_direct: smtbmc yices
fields: smtbmc bitwuzla
csum_none: smtbmc bitwuzla
csum_lat: smtbmc bitwuzla
csum_ts: smtbmc bitwuzla
csum_both: smtbmc bitwuzla
reach: smtbmc yices

[script]
fold: read_slang --top int_sum_fold_law int_sum_formal.sv
step: read_slang --top int_sum_step_law int_sum_formal.sv
link: read_slang --top int_sum_link_law int_sum_formal.sv
residue: read_slang --top int_sum_residue_law int_sum_formal.sv
ts_direct: read_slang --top int_sum_formal -DINT_SUM_TS ppu_dprs_int_sum.sv int_sum_formal.sv
lat_direct: read_slang --top int_sum_formal -DINT_SUM_LAT ppu_dprs_int_sum.sv int_sum_formal.sv
csum_direct: read_slang --top int_sum_formal -DINT_SUM_CSUM ppu_dprs_int_sum.sv int_sum_formal.sv
fields: read_slang --top int_sum_formal ppu_dprs_int_sum.sv int_sum_formal.sv
csum_none: read_slang --top int_sum_formal -DINT_SUM_EN=0 ppu_dprs_int_sum.sv int_sum_formal.sv
csum_lat: read_slang --top int_sum_formal -DINT_SUM_EN=1 ppu_dprs_int_sum.sv int_sum_formal.sv
csum_ts: read_slang --top int_sum_formal -DINT_SUM_EN=2 ppu_dprs_int_sum.sv int_sum_formal.sv
csum_both: read_slang --top int_sum_formal -DINT_SUM_EN=3 ppu_dprs_int_sum.sv int_sum_formal.sv
reach: read_slang --top int_sum_formal -DINT_SUM_COVER ppu_dprs_int_sum.sv int_sum_formal.sv
fold: prep -top int_sum_fold_law
step: prep -top int_sum_step_law
link: prep -top int_sum_link_law
residue: prep -top int_sum_residue_law
ts_direct: prep -top int_sum_formal
lat_direct: prep -top int_sum_formal
csum_direct: prep -top int_sum_formal
fields: prep -top int_sum_formal
csum_none: prep -top int_sum_formal
csum_lat: prep -top int_sum_formal
csum_ts: prep -top int_sum_formal
csum_both: prep -top int_sum_formal
reach: prep -top int_sum_formal

[files]
../../rtl/ppu_dprs_int_sum.sv
int_sum_formal.sv
