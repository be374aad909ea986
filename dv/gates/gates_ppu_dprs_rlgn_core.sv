// Realigner core netlist under the RTL name, with unknown-value monitors on its outputs.
module ppu_dprs_rlgn_core
  import ppu_pkg::*;
#(
    parameter  int READ_SEGS      = RD_SEGS,
    parameter  int EGRESS_SEGS    = SEGS,
    parameter  int SEGMENT_BYTES  = SEG_BYTES,
    parameter  int HEADER_BYTES   = PHV_BYTES,
    parameter  int OFFSET_W       = OFF_W,
    parameter  int HEADER_LEN_W   = HLEN_W,
    parameter  int MIN_BYTES      = 60,
    parameter  int PAIRS          = RLGN_PAIRS,
    parameter  int RECORDS        = RLGN_RECORDS,
    parameter  int STORE          = RLGN_STORE,
    parameter  int JOBS           = RLGN_JOBS,
    parameter  int SEQUENCE_W     = RLGN_SEQUENCE_W,
    parameter  int COUNT_W        = RLGN_COUNT_W,
    localparam int BYTE_COUNT_W   = $clog2(SEGMENT_BYTES + 1),
    localparam int EGRESS_COUNT_W = $clog2(EGRESS_SEGS + 1),
    localparam int FINISH_W       = $clog2(EGRESS_SEGS + PAIRS + 1)
) (
    input logic clk,
    input logic rst_n,

    // BUFFER READ
    input  logic [                READ_SEGS-1:0]                   pbr_valid,
    input  logic [                READ_SEGS-1:0]                   pbr_sop,
    input  logic [                READ_SEGS-1:0]                   pbr_eop,
    input  logic [                READ_SEGS-1:0][BYTE_COUNT_W-1:0] pbr_bytes,
    input  logic [                READ_SEGS-1:0]                   pbr_err,
    input  logic [                READ_SEGS-1:0][        ID_W-1:0] pbr_id,
    input  logic [                READ_SEGS-1:0]                   pbr_last,
    input  logic [READ_SEGS*SEGMENT_BYTES*8-1:0]                   pbr_data,
    output logic                                                   pbr_ready,

    // BANK OF THE BUFFER PACKETS
    input  logic [1:0] entered,
    input  logic       entered_bank,
    input  logic       force_on,
    output logic       old_waiting,

    // HEADER RECORDS
    input  logic [1:0]                     rec_valid,
    input  logic [1:0][          ID_W-1:0] rec_id,
    input  logic [1:0][        PORT_W-1:0] rec_port,
    input  logic [1:0]                     rec_drop,
    input  logic [1:0]                     rec_err,
    input  logic [1:0]                     rec_bank,
    input  logic [1:0]                     rec_mark,
    input  logic [1:0][      OFFSET_W-1:0] rec_hlen_old,
    input  logic [1:0][  HEADER_LEN_W-1:0] rec_hlen_new,
    input  logic [1:0][HEADER_BYTES*8-1:0] rec_hdr,
    input  ptp_job_t [1:0]                 rec_ptp,
    output logic                           rec_ready,

    // EGRESS
    output logic [                EGRESS_SEGS-1:0]                   tx_valid,
    output logic [                EGRESS_SEGS-1:0]                   tx_sop,
    output logic [                EGRESS_SEGS-1:0]                   tx_eop,
    output logic [                EGRESS_SEGS-1:0][BYTE_COUNT_W-1:0] tx_bytes,
    output logic [                EGRESS_SEGS-1:0]                   tx_err,
    output logic [                EGRESS_SEGS-1:0][      PORT_W-1:0] tx_port,
    output logic [EGRESS_SEGS*SEGMENT_BYTES*8-1:0]                   tx_data,
    output ptp_job_t [EGRESS_SEGS-1:0]                               tx_ptp,
    output job_sum_t [EGRESS_SEGS-1:0]                               tx_job_sum,
    output logic [                EGRESS_SEGS-1:0]                   tx_final,
    input  logic                                                     tx_ready,

    // EVENTS
    output logic [EGRESS_COUNT_W-1:0]                  pkts_out,
    output logic                                       mismatch,
    output logic [FINISH_W-1:0]                       finished,
    output logic [7:0]                                finals_made,
    output logic [7:0]                                finals_sent,
    output logic [$clog2(PAIRS + 1)-1:0]               drops,
    output logic [$clog2(PAIRS + 1)-1:0]               dp_err
);

  localparam int SEGMENT_W = SEGMENT_BYTES * 8;

  // BUILT SIZE
  // Synthesis ran with the default parameters only.
  initial begin
    if (READ_SEGS != RD_SEGS || EGRESS_SEGS != SEGS || SEGMENT_BYTES != SEG_BYTES ||
        HEADER_BYTES != PHV_BYTES || OFFSET_W != OFF_W || HEADER_LEN_W != HLEN_W ||
        MIN_BYTES != 60 || PAIRS != RLGN_PAIRS || RECORDS != RLGN_RECORDS ||
        STORE != RLGN_STORE || JOBS != RLGN_JOBS || SEQUENCE_W != RLGN_SEQUENCE_W ||
        COUNT_W != RLGN_COUNT_W) begin
      $fatal(1, "realigner core netlist built with the default parameters only");
    end
  end

  // NETLIST
  ppu_dprs_rlgn_core_netlist u_netlist (
      .clk         (clk),
      .rst_n       (rst_n),
      .pbr_valid   (pbr_valid),
      .pbr_sop     (pbr_sop),
      .pbr_eop     (pbr_eop),
      .pbr_bytes   (pbr_bytes),
      .pbr_err     (pbr_err),
      .pbr_id      (pbr_id),
      .pbr_last    (pbr_last),
      .pbr_data    (pbr_data),
      .pbr_ready   (pbr_ready),
      .rec_valid   (rec_valid),
      .rec_id      (rec_id),
      .rec_port    (rec_port),
      .rec_drop    (rec_drop),
      .rec_err     (rec_err),
      .rec_bank    (rec_bank),
      .rec_mark    (rec_mark),
      .rec_hlen_old(rec_hlen_old),
      .rec_hlen_new(rec_hlen_new),
      .rec_hdr     (rec_hdr),
      .rec_ptp     (rec_ptp),
      .rec_ready   (rec_ready),
      .tx_valid    (tx_valid),
      .tx_sop      (tx_sop),
      .tx_eop      (tx_eop),
      .tx_bytes    (tx_bytes),
      .tx_err      (tx_err),
      .tx_port     (tx_port),
      .tx_data     (tx_data),
      .tx_ptp      (tx_ptp),
      .tx_job_sum  (tx_job_sum),
      .tx_final    (tx_final),
      .tx_ready    (tx_ready),
      .pkts_out    (pkts_out),
      .mismatch    (mismatch),
      .entered     (entered),
      .entered_bank(entered_bank),
      .force_on    (force_on),
      .old_waiting (old_waiting),
      .finished    (finished),
      .finals_made (finals_made),
      .finals_sent (finals_sent),
      .drops       (drops),
      .dp_err      (dp_err)
  );

  // UNKNOWN VALUES
  // Handshakes and events must be known on every cycle out of reset, and
  // every field of a valid egress segment, data bytes past the count included.
  localparam int REPORTS = 20;

  int reports = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if ($isunknown({pbr_ready, rec_ready, tx_valid, tx_final, pkts_out, mismatch, finished, finals_made, finals_sent, old_waiting, drops, dp_err})) begin
        if (reports < REPORTS) begin
          $error("unknown realigner handshake or event: pbr_ready %b rec_ready %b tx_valid %b tx_final %b pkts_out %b mismatch %b finished %b finals %b %b old_waiting %b drops %b dp_err %b",
                 pbr_ready, rec_ready, tx_valid, tx_final, pkts_out, mismatch, finished, finals_made, finals_sent, old_waiting, drops, dp_err);
        end
        reports++;
      end
      for (int s = 0; s < EGRESS_SEGS; s++) begin
        if (tx_valid[s] === 1'b1 && $isunknown({tx_sop[s], tx_eop[s], tx_bytes[s], tx_err[s], tx_port[s],
                                                 tx_data[s*SEGMENT_W+:SEGMENT_W]})) begin
          if (reports < REPORTS) begin
            $error("unknown field on egress segment %0d: sop %b eop %b bytes %0d err %b port %0d, %0d data bits unknown",
                   s, tx_sop[s], tx_eop[s], tx_bytes[s], tx_err[s], tx_port[s],
                   unknown_bits(tx_data[s*SEGMENT_W+:SEGMENT_W]));
          end
          reports++;
        end
      end
    end
  end

  function automatic int unknown_bits(logic [SEGMENT_W-1:0] value);
    int count = 0;
    for (int b = 0; b < SEGMENT_W; b++) count += int'($isunknown(value[b]));
    return count;
  endfunction

  final begin
    if (reports > REPORTS) $display("%0d unknown-value reports in all", reports);
  end

  // UNKNOWN-VALUE TRACE
`ifdef GATES_XTRACE
  `include "xtrace.svh"
`endif

endmodule
