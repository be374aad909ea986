// Assertions across the units of the realigner core, bound into ppu_dprs_rlgn_core.
module ppu_dprs_rlgn_core_chk #(
    parameter int EGRESS_SEGS = 4,
    parameter int SEGMENT_BYTES = 64,
    parameter int HEADER_BYTES = 512,
    parameter int STORE = 32,
    parameter int JOBS = 16,
    parameter int SEQUENCE_W = 16,
    parameter int PAIRS = 3,
    parameter int RING = 64,  // copies the finish ring can hold
    localparam int JOB_W = $clog2(JOBS),
    localparam int SHIFT_W = $clog2(SEGMENT_BYTES),
    localparam int REMAINING_W = $clog2(STORE + HEADER_BYTES / SEGMENT_BYTES + 2) + 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [       JOB_W:0] head,
    input logic [       JOB_W:0] visible,
    input logic                  started,
    input logic [SEQUENCE_W-1:0] seg,
    input logic [SEQUENCE_W-1:0] wr,
    input logic [      JOBS-1:0] job_full,
    input logic [SEQUENCE_W-1:0] job_start[JOBS],
    input logic [SEQUENCE_W-1:0] job_end  [JOBS],
    input logic [   SHIFT_W-1:0] job_shift[JOBS],
    input logic [       JOB_W:0] job_tail,
    input logic [       JOB_W:0] release_job,
    input logic [EGRESS_SEGS-1:0] plan_valid,
    input logic [EGRESS_SEGS-1:0][JOB_W-1:0] plan_job,
    input logic [EGRESS_SEGS-1:0] plan_last,
    input logic [EGRESS_SEGS-1:0] tx_valid,
    input logic [EGRESS_SEGS-1:0] tx_sop,
    input ppu_pkg::ptp_job_t [EGRESS_SEGS-1:0] tx_ptp,
    input logic [EGRESS_SEGS-1:0] tx_final,
    input logic tx_ready,
    input logic [PAIRS-1:0] alloc_valid,
    input logic [PAIRS-1:0] alloc_last,
    input logic [7:0] jobs_made,
    input logic [7:0] jobs_sent,
    input logic [7:0] finals_made,
    input logic [7:0] finals_sent
);

  // PTP MARKS
  // A time job or a miss is marked only on the valid segment where its packet
  // starts, because the egress register counts and stamps from that segment.
  for (genvar s = 0; s < EGRESS_SEGS; s++) begin : g_ptp_mark
    a_ptp_mark_at_sop :
    assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid[s] && (tx_ptp[s].en || tx_ptp[s].miss || tx_ptp[s].int_miss) |-> tx_sop[s]);
  end

  // REMAINING COUNT REACH
  // The plan takes remaining chunk counts from the low REMAINING_W bits of segment
  // numbers. Every count it can use must fit there at full width.
  logic reach_ok;

  always_comb begin
    reach_ok = 1'b1;
    for (int k = 0; k < 2 * EGRESS_SEGS; k++) begin
      automatic logic [JOB_W-1:0] job = JOB_W'(head + (JOB_W + 1)'(k));
      automatic logic [SEQUENCE_W-1:0] base = (k == 0 && started) ? seg : job_start[job];
      automatic logic [SEQUENCE_W-1:0] rem;
      automatic logic [JOB_W:0] ahead = visible - head;
      if (job_full[job]) begin
        rem = job_end[job] - base;
      end else begin
        rem = wr - base - SEQUENCE_W'(job_shift[job] != '0);
      end
      if (int'(ahead) > k) begin
        if ($signed(rem) >= 2 ** (REMAINING_W - 1) || $signed(rem) < -(2 ** (REMAINING_W - 1)))
          reach_ok = 1'b0;
      end
    end
  end

  a_rem_reach :
  assert property (@(posedge clk) disable iff (!rst_n) reach_ok);

  // JOB TABLE ROOM
  // Pairing allocates a job only while the table holds fewer than JOBS jobs
  // that the plan may still read.
  logic [JOB_W:0] jobs_held;

  assign jobs_held = job_tail - release_job;

  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_held <= (JOB_W + 1)'(JOBS));

  // PLAN READ
  // The last chunk of a packet is planned only once its EOP is in the store,
  // and the job stays complete until the plan has read it.
  for (genvar s = 0; s < EGRESS_SEGS; s++) begin : g_plan_read
    a_plan_last_full :
    assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid[s] && plan_last[s] |-> job_full[plan_job[s]]);
  end

  // FINISH RING
  // Every copy between its allocation and its take keeps its finish flag in
  // the ring, so the copies on their way out never outnumber it.
  logic [7:0] copies_out;

  assign copies_out = jobs_made - jobs_sent;

  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n) int'(copies_out) < RING);

  // FINAL COUNTS
  // Only copies of last offers are counted, as they are allocated and as
  // their finishing EOPs are taken.
  logic [7:0] finals_made_q;
  logic [7:0] finals_sent_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finals_made_q <= '0;
      finals_sent_q <= '0;
    end else begin
      finals_made_q <= finals_made_q + 8'($countones(alloc_valid & alloc_last));
      if (tx_ready) finals_sent_q <= finals_sent_q + 8'($countones(tx_final));
    end
  end

  a_finals_made :
  assert property (@(posedge clk) disable iff (!rst_n) finals_made == finals_made_q);

  a_finals_sent :
  assert property (@(posedge clk) disable iff (!rst_n) finals_sent == finals_sent_q);

endmodule
