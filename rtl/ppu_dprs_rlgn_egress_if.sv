// Egress beats of the realigner core, before the egress register.
interface ppu_dprs_rlgn_egress_if #(
    parameter int EGRESS_SEGS = ppu_pkg::SEGS,
    parameter int SEGMENT_BYTES = ppu_pkg::SEG_BYTES
);
  import ppu_pkg::*;

  localparam int BYTE_COUNT_W = $clog2(SEGMENT_BYTES + 1);

  logic     [                EGRESS_SEGS-1:0]                   valid;
  logic     [                EGRESS_SEGS-1:0]                   sop;
  logic     [                EGRESS_SEGS-1:0]                   eop;
  logic     [                EGRESS_SEGS-1:0][BYTE_COUNT_W-1:0] bytes;
  logic     [                EGRESS_SEGS-1:0]                   err;
  logic     [                EGRESS_SEGS-1:0][      PORT_W-1:0] port;
  logic     [EGRESS_SEGS*SEGMENT_BYTES*8-1:0]                   data;
  ptp_job_t [                EGRESS_SEGS-1:0]                   ptp;  // bases with the wire time ahead
  job_sum_t [                EGRESS_SEGS-1:0]                   job_sum;  // word sums of the bases
  logic                                                         ready;

  modport src(output valid, sop, eop, bytes, err, port, data, ptp, job_sum, input ready);

  modport dst(input valid, sop, eop, bytes, err, port, data, ptp, job_sum, output ready);

  modport mon(input valid, sop, eop, bytes, err, port, data, ptp, job_sum, ready);
endinterface
