// Realigner plan register and the job fields and store segments the store reads at it.
interface ppu_dprs_rlgn_plan_if #(
    parameter int EGRESS_SEGS = ppu_pkg::SEGS,
    parameter int SEGMENT_BYTES = ppu_pkg::SEG_BYTES,
    parameter int HEADER_BYTES = ppu_pkg::PHV_BYTES,
    parameter int HEADER_LEN_W = ppu_pkg::HLEN_W,
    parameter int STORE = ppu_pkg::RLGN_STORE,
    parameter int JOBS = ppu_pkg::RLGN_JOBS,
    parameter int SEQUENCE_W = ppu_pkg::RLGN_SEQUENCE_W,
    parameter int TAG_W = ppu_pkg::PTP_JOB_W + ppu_pkg::PORT_W  // PTP job and egress port
);
  localparam int BYTE_COUNT_W = $clog2(SEGMENT_BYTES + 1);
  localparam int SHIFT_W = $clog2(SEGMENT_BYTES);
  localparam int SEGMENT_W = SEGMENT_BYTES * 8;
  localparam int JOB_W = $clog2(JOBS);
  localparam int STORE_ADDR_W = $clog2(STORE);

  // PLAN REGISTER, EGRESS SEGMENT s
  logic [EGRESS_SEGS-1:0]                   valid;
  logic [EGRESS_SEGS-1:0][       JOB_W-1:0] job;
  logic [EGRESS_SEGS-1:0][  SEQUENCE_W-1:0] chunk;
  logic [EGRESS_SEGS-1:0][STORE_ADDR_W-1:0] seg;  // store segment under the chunk
  logic [EGRESS_SEGS-1:0]                   last;
  logic [EGRESS_SEGS-1:0]                   blank;  // empty packet

  // READ AT THE PLAN
  logic [EGRESS_SEGS-1:0][ 2*SEGMENT_W-1:0] pair;  // segments seg and seg + 1
  logic [EGRESS_SEGS-1:0][     SHIFT_W-1:0] shift;
  logic [EGRESS_SEGS-1:0][HEADER_LEN_W-1:0] hlen_new;
  logic [EGRESS_SEGS-1:0][   SEGMENT_W-1:0] hdr;  // header region chunk, zero past the region
  logic [EGRESS_SEGS-1:0][BYTE_COUNT_W-1:0] last_bytes;
  logic [EGRESS_SEGS-1:0]                   err;
  logic [EGRESS_SEGS-1:0][       TAG_W-1:0] tag;

  modport src(output valid, job, chunk, seg, last, blank);

  modport store(input job, chunk, seg, output pair, shift, hlen_new, hdr, last_bytes, err, tag);

  modport dst(
      input valid, chunk, last, blank, pair, shift, hlen_new, hdr, last_bytes, err, tag
  );

  modport mon(
      input valid, job, chunk, seg, last, blank, pair, shift, hlen_new, hdr, last_bytes, err, tag
  );
endinterface
