// Job window of the realigner between its store, its egress plan and the pairing stage.
interface ppu_dprs_rlgn_window_if #(
    parameter int EGRESS_SEGS = ppu_pkg::SEGS,
    parameter int SEGMENT_BYTES = ppu_pkg::SEG_BYTES,
    parameter int HEADER_BYTES = ppu_pkg::PHV_BYTES,
    parameter int STORE = ppu_pkg::RLGN_STORE,
    parameter int JOBS = ppu_pkg::RLGN_JOBS,
    parameter int SEQUENCE_W = ppu_pkg::RLGN_SEQUENCE_W
);
  localparam int JOB_W = $clog2(JOBS);
  localparam int CHUNKS = HEADER_BYTES / SEGMENT_BYTES;
  localparam int WINDOW_JOBS = 2 * EGRESS_SEGS;
  localparam int REMAINING_W = $clog2(STORE + CHUNKS + 2) + 1;

  // PLAN SIDE
  logic [JOB_W:0] head;  // oldest job the plan still sends, window job 0
  logic [SEQUENCE_W-1:0] release_seg;  // oldest store segment still needed
  logic [JOB_W:0] release_job;  // oldest job still needed

  // STORE SIDE
  logic [JOB_W:0] visible;  // jobs whose first segment is written
  logic [SEQUENCE_W-1:0] wr;  // segments written to the store
  logic [WINDOW_JOBS-1:0] full;  // EOP written
  logic [WINDOW_JOBS-1:0] shift;  // body shift not zero
  logic [WINDOW_JOBS-1:0][SEQUENCE_W-1:0] start;  // segment under egress chunk 0
  logic [WINDOW_JOBS-1:0][SEQUENCE_W-1:0] base;  // first segment of the packet
  logic [WINDOW_JOBS-1:0][REMAINING_W-1:0] bound;  // low bits of the chunk count bound

  modport plan(
      output head, release_seg, release_job,
      input visible, wr, full, shift, start, base, bound
  );

  modport store(
      input head,
      output visible, wr, full, shift, start, base, bound
  );

  modport mon(input head, release_seg, release_job, visible, wr, full, shift, start, base, bound);
endinterface
