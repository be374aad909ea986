// Job fields and segment steps from the realigner's pairing stage into its store.
interface ppu_dprs_rlgn_fill_if #(
    parameter int READ_SEGS = ppu_pkg::RD_SEGS,
    parameter int SEGMENT_BYTES = ppu_pkg::SEG_BYTES,
    parameter int HEADER_BYTES = ppu_pkg::PHV_BYTES,
    parameter int OFFSET_W = ppu_pkg::OFF_W,
    parameter int HEADER_LEN_W = ppu_pkg::HLEN_W,
    parameter int PAIRS = ppu_pkg::RLGN_PAIRS,
    parameter int JOBS = ppu_pkg::RLGN_JOBS,
    parameter int TAG_W = ppu_pkg::PTP_JOB_W + ppu_pkg::PORT_W  // PTP job and egress port
);
  localparam int BYTE_COUNT_W = $clog2(SEGMENT_BYTES + 1);
  localparam int SHIFT_W = $clog2(SEGMENT_BYTES);
  localparam int DELTA_W = ((OFFSET_W > HEADER_LEN_W) ? OFFSET_W : HEADER_LEN_W) + 1;
  localparam int SEGMENT_DELTA_W = DELTA_W - SHIFT_W;
  localparam int JOB_W = $clog2(JOBS);
  localparam int GROUP_W = $clog2(PAIRS + 1);

  // JOB ALLOCATION AND FILL
  logic [    PAIRS-1:0]                     alloc_valid;
  logic [      JOB_W:0]                     job_tail;  // next job to allocate
  logic [    PAIRS-1:0]                     fill_valid;  // a cycle after allocation
  logic [    PAIRS-1:0][         JOB_W-1:0] fill_job;
  logic [    PAIRS-1:0][         TAG_W-1:0] fill_tag;
  logic [    PAIRS-1:0][  HEADER_LEN_W-1:0] fill_hlen_new;
  logic [    PAIRS-1:0][       SHIFT_W-1:0] fill_shift;
  logic [    PAIRS-1:0][HEADER_BYTES*8-1:0] fill_hdr;

  // SEGMENT STEP
  logic [READ_SEGS-1:0]                     step_wr;
  logic [READ_SEGS-1:0]                     step_new;  // first segment of a job
  logic [READ_SEGS-1:0]                     step_eop;
  logic [READ_SEGS-1:0][       GROUP_W-1:0] step_job;  // kept SOPs of the step up to here
  logic [READ_SEGS-1:0]                     step_spill;
  logic [READ_SEGS-1:0][  BYTE_COUNT_W-1:0] step_last;
  logic [READ_SEGS-1:0]                     step_err;
  logic [READ_SEGS-1:0][SEGMENT_DELTA_W-1:0] step_seg_delta;
  logic [READ_SEGS*SEGMENT_BYTES*8-1:0]     step_data;
  logic [      JOB_W:0]                     step_job_tail;
  logic [      JOB_W:0]                     step_job_next;

  modport src(
      output alloc_valid, job_tail, fill_valid, fill_job, fill_tag, fill_hlen_new, fill_shift,
      fill_hdr, step_wr, step_new, step_eop, step_job, step_spill, step_last, step_err,
      step_seg_delta, step_data, step_job_tail, step_job_next
  );

  modport dst(
      input alloc_valid, job_tail, fill_valid, fill_job, fill_tag, fill_hlen_new, fill_shift,
      fill_hdr, step_wr, step_new, step_eop, step_job, step_spill, step_last, step_err,
      step_seg_delta, step_data, step_job_tail, step_job_next
  );

  modport mon(
      input alloc_valid, job_tail, fill_valid, fill_job, fill_tag, fill_hlen_new, fill_shift,
      fill_hdr, step_wr, step_new, step_eop, step_job, step_spill, step_last, step_err,
      step_seg_delta, step_data, step_job_tail, step_job_next
  );
endinterface
