// Binds the header queue checker into ppu_hq.
bind ppu_hq ppu_hq_chk #(
    .DEPTH(DEPTH)
) u_hq_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .win_valid  (win.valid),
    .win_win    (win.win),
    .win_room   (win.room),
    .slot_req   (slot.req),
    .slot_slot  (slot.slot),
    .slot_issue (slot.issue),
    .switch_req (dcfg.switch_req),
    .lane       (lanes.lane),
    .hq_overflow(evt.hq_overflow),
    .count_q    (count_q)
);
