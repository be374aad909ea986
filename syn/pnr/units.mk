# Units laid out one by one (make pnr), smallest first. The realigner core,
# some 887,000 cells, is beyond the layout run, so its pairing stage is laid
# out in its place.
PNR_UNITS ?= ppu_cfg ppu_seg ppu_stage ppu_phv ppu_hq ppu_dprs_pair ppu_dprs_eng

UNIT_FILES_ppu_dprs_pair ?= rtl/common.f rtl/rlgn.f
