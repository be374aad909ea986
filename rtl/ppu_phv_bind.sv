// Binds the PHV output checker into every ppu_phv.
bind ppu_phv ppu_phv_chk u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .phv_valid (phv.valid),
    .id0       (phv.meta[0].id),
    .id1       (phv.meta[1].id),
    .ptp       ({phv.meta[1].ptp, phv.meta[0].ptp}),
    .int_md    ({phv.meta[1].int_md, phv.meta[0].int_md}),
    .lane0_slot(lane_out.lane[0].slot),
    .lane0_op  (ppu_pkg::slot_op_e'(lane_out.lane[0].data[$bits(ppu_pkg::slot_op_e)-1:0])),
    .rdbk_valid(rdbk.valid)
);
