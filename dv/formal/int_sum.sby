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
csum_both_00
csum_both_01
csum_both_02
csum_both_03
csum_both_04
csum_both_05
csum_both_06
csum_both_07
csum_both_08
csum_both_09
csum_both_10
csum_both_11
csum_both_12
csum_both_13
csum_both_14
csum_both_15
csum_both_neg
csum_both_sat
split
reach

# No harness holds state, so one step covers every input and each proof is
# complete at depth 1. The checksum with both fields written is split into
# cases that each run one solver (bmc), and split proves that the cases
# cover every input. Cases 00 to 15 hold R in range and are numbered by the
# carries {ts low, lat low, ts top, lat top}.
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
csum_both_00: mode bmc
csum_both_01: mode bmc
csum_both_02: mode bmc
csum_both_03: mode bmc
csum_both_04: mode bmc
csum_both_05: mode bmc
csum_both_06: mode bmc
csum_both_07: mode bmc
csum_both_08: mode bmc
csum_both_09: mode bmc
csum_both_10: mode bmc
csum_both_11: mode bmc
csum_both_12: mode bmc
csum_both_13: mode bmc
csum_both_14: mode bmc
csum_both_15: mode bmc
csum_both_neg: mode bmc
csum_both_sat: mode bmc
split: mode prove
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
csum_both_00: smtbmc bitwuzla
csum_both_01: smtbmc bitwuzla
csum_both_02: smtbmc bitwuzla
csum_both_03: smtbmc bitwuzla
csum_both_04: smtbmc bitwuzla
csum_both_05: smtbmc bitwuzla
csum_both_06: smtbmc bitwuzla
csum_both_07: smtbmc bitwuzla
csum_both_08: smtbmc bitwuzla
csum_both_09: smtbmc bitwuzla
csum_both_10: smtbmc bitwuzla
csum_both_11: smtbmc bitwuzla
csum_both_12: smtbmc bitwuzla
csum_both_13: smtbmc bitwuzla
csum_both_14: smtbmc bitwuzla
csum_both_15: smtbmc bitwuzla
csum_both_neg: smtbmc bitwuzla
csum_both_sat: smtbmc bitwuzla
split: smtbmc yices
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
csum_both_00: read_slang --top int_sum_formal -DINT_SUM_EN=3 -DINT_SUM_CASE=0 ppu_dprs_int_sum.sv int_sum_formal.sv
csum_both_01: read_slang --top int_sum_formal -DINT_SUM_EN=3 -DINT_SUM_CASE=1 ppu_dprs_int_sum.sv int_sum_formal.sv
csum_both_02: read_slang --top int_sum_formal -DINT_SUM_EN=3 -DINT_SUM_CASE=2 ppu_dprs_int_sum.sv int_sum_formal.sv
csum_both_03: read_slang --top int_sum_formal -DINT_SUM_EN=3 -DINT_SUM_CASE=3 ppu_dprs_int_sum.sv int_sum_formal.sv
csum_both_04: read_slang --top int_sum_formal -DINT_SUM_EN=3 -DINT_SUM_CASE=4 ppu_dprs_int_sum.sv int_sum_formal.sv
csum_both_05: read_slang --top int_sum_formal -DINT_SUM_EN=3 -DINT_SUM_CASE=5 ppu_dprs_int_sum.sv int_sum_formal.sv
csum_both_06: read_slang --top int_sum_formal -DINT_SUM_EN=3 -DINT_SUM_CASE=6 ppu_dprs_int_sum.sv int_sum_formal.sv
csum_both_07: read_slang --top int_sum_formal -DINT_SUM_EN=3 -DINT_SUM_CASE=7 ppu_dprs_int_sum.sv int_sum_formal.sv
csum_both_08: read_slang --top int_sum_formal -DINT_SUM_EN=3 -DINT_SUM_CASE=8 ppu_dprs_int_sum.sv int_sum_formal.sv
csum_both_09: read_slang --top int_sum_formal -DINT_SUM_EN=3 -DINT_SUM_CASE=9 ppu_dprs_int_sum.sv int_sum_formal.sv
csum_both_10: read_slang --top int_sum_formal -DINT_SUM_EN=3 -DINT_SUM_CASE=10 ppu_dprs_int_sum.sv int_sum_formal.sv
csum_both_11: read_slang --top int_sum_formal -DINT_SUM_EN=3 -DINT_SUM_CASE=11 ppu_dprs_int_sum.sv int_sum_formal.sv
csum_both_12: read_slang --top int_sum_formal -DINT_SUM_EN=3 -DINT_SUM_CASE=12 ppu_dprs_int_sum.sv int_sum_formal.sv
csum_both_13: read_slang --top int_sum_formal -DINT_SUM_EN=3 -DINT_SUM_CASE=13 ppu_dprs_int_sum.sv int_sum_formal.sv
csum_both_14: read_slang --top int_sum_formal -DINT_SUM_EN=3 -DINT_SUM_CASE=14 ppu_dprs_int_sum.sv int_sum_formal.sv
csum_both_15: read_slang --top int_sum_formal -DINT_SUM_EN=3 -DINT_SUM_CASE=15 ppu_dprs_int_sum.sv int_sum_formal.sv
csum_both_neg: read_slang --top int_sum_formal -DINT_SUM_EN=3 -DINT_SUM_CASE=16 ppu_dprs_int_sum.sv int_sum_formal.sv
csum_both_sat: read_slang --top int_sum_formal -DINT_SUM_EN=3 -DINT_SUM_CASE=17 ppu_dprs_int_sum.sv int_sum_formal.sv
split: read_slang --top int_sum_formal -DINT_SUM_SPLIT ppu_dprs_int_sum.sv int_sum_formal.sv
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
csum_both_00: prep -top int_sum_formal
csum_both_01: prep -top int_sum_formal
csum_both_02: prep -top int_sum_formal
csum_both_03: prep -top int_sum_formal
csum_both_04: prep -top int_sum_formal
csum_both_05: prep -top int_sum_formal
csum_both_06: prep -top int_sum_formal
csum_both_07: prep -top int_sum_formal
csum_both_08: prep -top int_sum_formal
csum_both_09: prep -top int_sum_formal
csum_both_10: prep -top int_sum_formal
csum_both_11: prep -top int_sum_formal
csum_both_12: prep -top int_sum_formal
csum_both_13: prep -top int_sum_formal
csum_both_14: prep -top int_sum_formal
csum_both_15: prep -top int_sum_formal
csum_both_neg: prep -top int_sum_formal
csum_both_sat: prep -top int_sum_formal
split: prep -top int_sum_formal
reach: prep -top int_sum_formal

[files]
../../rtl/ppu_dprs_int_sum.sv
int_sum_formal.sv
