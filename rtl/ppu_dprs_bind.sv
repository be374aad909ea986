// Binding of the deparser checker into the header unit.
bind ppu_dprs_hdr ppu_dprs_chk #(
    .DEPTH(DEPTH),
    .OCCUPANCY_W(OCCUPANCY_W)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .rtn_valid(rtn.valid),
    .rtn_ready(rtn.ready),
    .rtn_data (rtn.data),
    .rtn_meta (rtn.meta),
    .hdr_valid(hdr.valid),
    .hdr_ready(hdr.ready),
    .hdr_rec  (hdr.rec),
    .count    (count),
    .in_flight(in_flight)
);

// Binding of the slot offset and time job checker into the checksum unit of each header engine.
bind ppu_dprs_eng_csum ppu_dprs_eng_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid       (carry[4].valid),
    .prefix      (rgn.prefix),
    .len         (rgn.len),
    .out_valid   (out_valid),
    .out_ptp_flag(carry[LATENCY].ptp),
    .out_int_md  (carry[LATENCY].int_md),
    .out_drop    (out_drop),
    .out_err     (out_err),
    .out_hlen_new(out_hlen_new),
    .job         (out_ptp)
);
