# Units laid out one by one (make pnr). The realigner core (some 887,000
# cells) is beyond the layout run, so its pairing stage is laid out in its
# place. The compaction network and the checksum update of the header engine
# are also laid out alone, with their inputs at the port budget.
PNR_UNITS ?= ppu_cfg ppu_seg ppu_stage ppu_phv ppu_hq ppu_dprs_pair ppu_dprs_cmp ppu_csum_upd \
    ppu_dprs_eng ppu_dprs_ptp

UNIT_FILES_ppu_dprs_pair ?= rtl/common.f rtl/rlgn.f
UNIT_FILES_ppu_dprs_cmp  ?= rtl/common.f rtl/lane_dp.f rtl/dprs.f
UNIT_FILES_ppu_csum_upd  ?= rtl/common.f rtl/lane_dp.f rtl/dprs.f
UNIT_FILES_ppu_dprs_eng  ?= rtl/common.f rtl/lane_dp.f rtl/dprs.f
UNIT_FILES_ppu_dprs_ptp  ?= rtl/common.f rtl/rlgn.f
