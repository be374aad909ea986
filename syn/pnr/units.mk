# Units laid out one by one (make pnr), smallest first. The deparser's header
# engine (some 474,000 cells) and the realigner core (some 887,000) are beyond
# the layout run, so their sub-units are laid out in their place: the
# compaction network and the checksum update of the engine, and the pairing
# stage of the realigner.
PNR_UNITS ?= ppu_cfg ppu_seg ppu_stage ppu_phv ppu_hq ppu_dprs_pair ppu_dprs_cmp ppu_csum_upd

UNIT_FILES_ppu_dprs_pair ?= rtl/common.f rtl/rlgn.f
UNIT_FILES_ppu_dprs_cmp  ?= rtl/common.f rtl/lane_dp.f rtl/dprs.f
UNIT_FILES_ppu_csum_upd  ?= rtl/common.f rtl/lane_dp.f rtl/dprs.f
