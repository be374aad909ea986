-f rtl/common.f
rtl/ppu_dprs_ptp_sum.sv
rtl/ppu_dprs_int_sum.sv
rtl/ppu_dprs_ptp.sv
rtl/ppu_dprs_rlgn.sv
rtl/ppu_dprs_rlgn_chk.sv
rtl/ppu_dprs_bank.sv
rtl/ppu_dprs_rlgn_port_bind.sv
dv/gates/gates_ppu_dprs_rlgn_core.sv
dv/rlgn/tb_rlgn.sv
