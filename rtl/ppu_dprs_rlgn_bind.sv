// Binds the checkers that read internal signals of the realigner core and its units, skid buffer, pairing and egress register.
bind ppu_dprs_rlgn_skid ppu_dprs_rlgn_skid_chk u_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .full (full),
    .valid(valid),
    .ready(ready),
    .count(count_q)
);

// The remaining count reach and the plan reads span the job table of the
// store and the plan state, so this checker sits in the core.
bind ppu_dprs_rlgn_core ppu_dprs_rlgn_core_chk #(
    .EGRESS_SEGS  (EGRESS_SEGS),
    .SEGMENT_BYTES(SEGMENT_BYTES),
    .HEADER_BYTES (HEADER_BYTES),
    .STORE        (STORE),
    .JOBS         (JOBS),
    .SEQUENCE_W   (SEQUENCE_W),
    .PAIRS        (PAIRS),
    .RING         (RING)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .head       (window.head),
    .visible    (window.visible),
    .started    (u_plan.started_q),
    .seg        (u_plan.seg_q),
    .wr         (window.wr),
    .job_full   (u_store.job_full_q),
    .job_start  (u_store.job_start),
    .job_end    (u_store.job_end),
    .job_shift  (u_store.job_shift),
    .job_tail   (fill.job_tail),
    .release_job(window.release_job),
    .plan_valid (plan.valid),
    .plan_job   (plan.job),
    .plan_last  (plan.last),
    .tx_valid   (tx_valid),
    .tx_sop     (tx_sop),
    .tx_ptp     (tx_ptp),
    .tx_final   (tx_final),
    .tx_ready   (tx_ready),
    .alloc_valid(fill.alloc_valid),
    .alloc_last (alloc_last),
    .jobs_made  (jobs_made_q),
    .jobs_sent  (jobs_sent_q),
    .finals_made(finals_made),
    .finals_sent(finals_sent)
);

bind ppu_dprs_rlgn_plan ppu_dprs_rlgn_plan_chk #(
    .EGRESS_SEGS(EGRESS_SEGS),
    .STORE      (STORE),
    .JOBS       (JOBS),
    .SEQUENCE_W (SEQUENCE_W)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .head       (head_q),
    .visible    (window.visible),
    .started    (started_q),
    .wr         (window.wr),
    .release_seg(release_seg_q),
    .release_job(release_job_q),
    .plan_valid (plan_valid),
    .plan_job   (plan_job)
);

bind ppu_dprs_pair ppu_dprs_pair_chk #(
    .READ_SEGS(READ_SEGS),
    .PAIRS    (PAIRS),
    .GROUP_W  (GROUP_W),
    .COUNT_W  (COUNT_W)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rec_valid   (rec_valid),
    .rec_id      (rec_id),
    .rec_drop    (rec_drop),
    .rec_err     (rec_err),
    .rec_bank    (rec_bank),
    .rec_mark    (rec_mark),
    .rec_ready   (rec_ready),
    .pbr_valid   (pbr_valid),
    .pbr_sop     (pbr_sop),
    .pbr_id      (pbr_id),
    .pbr_last    (pbr_last),
    .pbr_ready   (pbr_ready),
    .entered     (entered),
    .entered_bank(entered_bank),
    .force_on    (force_on),
    .fill_valid  (fill_valid),
    .alloc_valid (alloc_valid),
    .ev_mismatch (ev_mismatch),
    .ev_finish   (ev_finish),
    .ev_drops    (ev_drops),
    .ev_dp_err   (ev_dp_err),
    .wait_count  (u_bank.wait_q),
    .old_count   (u_bank.old_q),
    .bank_turn   (u_bank.bank_turn),
    .taken_n     (u_bank.taken_n),
    .groups_taken(groups_taken),
    .record_pop_n(record_pop_n),
    .mark_head   (mark_head),
    .slow_rec    (slow_rec),
    .buf_bank    (buf_bank),
    .fast_ok     (fast_ok[PAIRS:1]),
    .rec_here    (rec_here),
    .rec_bank_at (rec_bank_at),
    .rec_marked  (rec_marked),
    .group_final (group_final),
    .group_keep  (group_keep[PAIRS:1])
);

bind ppu_dprs_ptp ppu_dprs_ptp_chk #(
    .SEGMENTS     (SEGMENTS),
    .SEGMENT_BYTES(SEGMENT_BYTES),
    .PORT_W       (ppu_pkg::PORT_W)
) u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .tx_valid  (tx_valid),
    .tx_sop    (tx_sop),
    .tx_eop    (tx_eop),
    .tx_bytes  (tx_bytes),
    .tx_err    (tx_err),
    .tx_port   (tx_port),
    .tx_data   (tx_data),
    .tx_ready  (tx_ready),
    .tx_live   (live_q),
    .stamp     (stamp),
    .ptp_missed(ptp_missed),
    .int_missed(int_missed)
);

bind ppu_dprs_ptp ppu_dprs_ptp_sums_chk #(
    .SEGMENTS(SEGMENTS)
) u_sums_chk (
    .clk  (clk),
    .rst_n(rst_n)
);
