rtl/ppu_dprs_rlgn_chk.sv
rtl/ppu_dprs_rlgn_core_chk.sv
rtl/ppu_dprs_rlgn_plan_chk.sv
rtl/ppu_dprs_rlgn_skid_chk.sv
rtl/ppu_dprs_ptp_chk.sv
rtl/ppu_dprs_ptp_sum_chk.sv
rtl/ppu_dprs_int_sum_chk.sv
rtl/ppu_dprs_ptp_sums_chk.sv
rtl/ppu_dprs_pair_chk.sv
rtl/ppu_dprs_rlgn_port_bind.sv
rtl/ppu_dprs_rlgn_bind.sv
