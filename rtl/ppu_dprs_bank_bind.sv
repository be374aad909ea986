// Binding of the bank state checker into ppu_dprs_bank.
bind ppu_dprs_bank ppu_dprs_bank_chk #(
    .COUNT_W (COUNT_W),
    .FINISH_W(FINISH_W)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .lane_pkt    ({lanes.lane[1].pkt, lanes.lane[0].pkt}),
    .lane_bank   ({lanes.lane[1].bank, lanes.lane[0].bank}),
    .switch_req  (dcfg.switch_req),
    .force_req   (dcfg.force_req),
    .entered     (entered_q),
    .entered_bank(entered_bank_q),
    .finished    (finished_q),
    .inflight    (inflight_q),
    .old         (old_q),
    .counting    (counting_q),
    .settled     (settled),
    .pending     (pending_q),
    .switch_done (done_q),
    .aged        (aged_q),
    .force_on    (force_q)
);
