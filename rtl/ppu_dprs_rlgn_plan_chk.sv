// Assertions on the job window and plan register of the realigner, bound into ppu_dprs_rlgn_plan.
module ppu_dprs_rlgn_plan_chk #(
    parameter int EGRESS_SEGS = 4,
    parameter int STORE = 32,
    parameter int JOBS = 16,
    parameter int SEQUENCE_W = 16,
    localparam int JOB_W = $clog2(JOBS)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [                     JOB_W:0] head,
    input logic [                     JOB_W:0] visible,
    input logic                                  started,
    input logic [                SEQUENCE_W-1:0] wr,
    input logic [                SEQUENCE_W-1:0] release_seg,
    input logic [                     JOB_W:0] release_job,
    input logic [               EGRESS_SEGS-1:0] plan_valid,
    input logic [EGRESS_SEGS-1:0][    JOB_W-1:0] plan_job
);

  // WINDOW
  // The head never passes a job whose first segment is not written, and a
  // started head job is one of those.
  logic [JOB_W:0] jobs_ahead;  // visible jobs from the head on
  logic [JOB_W:0] jobs_held;  // visible jobs not yet released

  assign jobs_ahead = visible - head;
  assign jobs_held  = visible - release_job;

  a_head_visible :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_ahead <= (JOB_W + 1)'(JOBS));

  a_started_present :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> visible != head);

  // STORE ROOM
  // No segment is written over one that the plan can still read.
  logic [SEQUENCE_W-1:0] segs_held;

  assign segs_held = wr - release_seg;

  a_store_room :
  assert property (@(posedge clk) disable iff (!rst_n) segs_held <= SEQUENCE_W'(STORE));

  // PLAN READ
  // Every planned slot names a job between the released ones and the last
  // visible one, so the store reads fields of a present job.
  for (genvar s = 0; s < EGRESS_SEGS; s++) begin : g_plan_job
    logic [JOB_W-1:0] ahead;

    assign ahead = plan_job[s] - JOB_W'(release_job);

    a_plan_job_present :
    assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid[s] |-> (JOB_W + 1)'(ahead) < jobs_held);
  end

endmodule
