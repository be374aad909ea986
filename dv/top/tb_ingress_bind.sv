// RECEIVER CHECKER
// The header queue checker reads the queue count inside ppu_hq, so it is
// bound into ppu_hq by rtl/ppu_hq_bind.sv instead of here.
bind ppu_top ppu_seg_chk u_seg_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .rx_valid    (rx.valid),
  .rx_sop      (rx.sop),
  .rx_eop      (rx.eop),
  .rx_bytes    (rx.bytes),
  .rx_err      (rx.err),
  .rx_data     (rx.data),
  .rx_ready    (rx.ready),
  .win_valid   (windows.valid),
  .win_win     (windows.win),
  .win_room    (windows.room),
  .pbw_valid   (pbw.valid),
  .pbw_sop     (pbw.sop),
  .pbw_eop     (pbw.eop),
  .pbw_bytes   (pbw.bytes),
  .pbw_err     (pbw.err),
  .pbw_tag     (pbw.tag),
  .pbw_discard (pbw.discard),
  .pbw_data    (pbw.data)
);
