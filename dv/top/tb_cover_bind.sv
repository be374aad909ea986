// Binds the cover modules into the design of the top-level testbench.
bind ppu_top tb_cover u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .rx_valid        (rx_valid),
    .rx_sop          (rx_sop),
    .rx_eop          (rx_eop),
    .rx_err          (rx_err),
    .tx_valid        (tx_valid),
    .tx_eop          (tx_eop),
    .tx_err          (tx_err),
    .tx_ready        (tx_ready),
    .phv_valid       (phv_valid),
    .phv_meta        (phv_meta),
    .slot_issue      (slots.issue),
    .slot            (slots.slot),
    .lanes           (lanes.lane),
    .bank_pending    (dcfg.pending),
    .bank_active     (dcfg.active),
    .bank_force      (dcfg.force_req),
    .rtn_valid       (rtn_valid),
    .rtn_ready       (rtn_ready),
    .rtn_meta        (rtn_meta),
    .axi_aw_taken    (s_axi_awvalid && s_axi_awready),
    .axi_awaddr      (s_axi_awaddr),
    .axi_w_taken     (s_axi_wvalid && s_axi_wready),
    .axi_wdata       (s_axi_wdata),
    .axi_b_taken     (s_axi_bvalid && s_axi_bready),
    .axi_bresp       (s_axi_bresp),
    .ev_pkts_in      (events.pkts_in),
    .ev_bus_idle_data(events.bus_idle_data),
    .ev_bus_sop_open (events.bus_sop_open),
    .ev_bus_eop_idle (events.bus_eop_idle),
    .ev_hq_overflow  (events.hq_overflow),
    .ev_tbl_parity   (events.tbl_parity != '0),
    .ev_phvs_out     (events.phvs_out),
    .ev_err_class    (events.err_class),
    .ev_pkts_out     (events.pkts_out),
    .ev_dp_err       (events.dp_err),
    .ev_mau_mismatch (events.mau_mismatch),
    .ev_drops        (events.drops)
);

bind ppu_csum_upd tb_cover_csum u_cover (
    .clk        (clk),
    .patch_act  (patch_act),
    .patch_value(patch_value),
    .l4_udp     (info_q[6].l4_udp)
);

bind ppu_top tb_cover_ptp u_cover_ptp (
    .clk      (clk),
    .rst_n    (rst_n),
    .rtn_valid(rtn_valid),
    .rtn_ready(rtn_ready),
    .rtn_meta (rtn_meta)
);

bind ppu_top tb_cover_int u_cover_int (
    .clk      (clk),
    .rst_n    (rst_n),
    .rtn_valid(rtn_valid),
    .rtn_ready(rtn_ready),
    .rtn_meta (rtn_meta)
);
