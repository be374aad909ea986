// Deparser realigner behind plain ports, with its held finals and take count brought out.
module ppu_dprs_rlgn_ports
  import ppu_pkg::*;
#(
    localparam int READ_SEGS = RD_SEGS,
    localparam int EGRESS_SEGS = SEGS
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic [           TS_W-1:0]                  ts,
    input  logic [                1:0]                  hdr_valid,
    input  hdr_rec_t [            1:0]                  hdr_rec,
    output logic                                        hdr_ready,
    input  logic [      READ_SEGS-1:0]                  pbr_valid,
    input  logic [      READ_SEGS-1:0]                  pbr_sop,
    input  logic [      READ_SEGS-1:0]                  pbr_eop,
    input  logic [      READ_SEGS-1:0][SEG_CNT_W-1:0]   pbr_bytes,
    input  logic [      READ_SEGS-1:0]                  pbr_err,
    input  logic [      READ_SEGS-1:0][     ID_W-1:0]   pbr_tag,
    input  logic [      READ_SEGS-1:0]                  pbr_discard,
    input  logic [      READ_SEGS-1:0]                  pbr_last,
    input  logic [READ_SEGS*SEG_W-1:0]                  pbr_data,
    output logic                                        pbr_ready,
    output logic [    EGRESS_SEGS-1:0]                  tx_valid,
    output logic [    EGRESS_SEGS-1:0]                  tx_sop,
    output logic [    EGRESS_SEGS-1:0]                  tx_eop,
    output logic [    EGRESS_SEGS-1:0][SEG_CNT_W-1:0]   tx_bytes,
    output logic [    EGRESS_SEGS-1:0]                  tx_err,
    output logic [    EGRESS_SEGS-1:0][     ID_W-1:0]   tx_tag,
    output logic [    EGRESS_SEGS-1:0]                  tx_discard,
    output logic [    EGRESS_SEGS-1:0]                  tx_last,
    output logic [EGRESS_SEGS*SEG_W-1:0]                tx_data,
    input  logic                                        tx_ready,
    input  logic [                1:0]                  entered,
    input  logic                                        entered_bank,
    input  logic                                        force_on,
    output logic [                2:0]                  finished,
    output logic [                7:0]                  finals_made,
    output logic [                7:0]                  finals_sent,
    output logic                                        old_waiting,
    output logic [                2:0]                  pkts_out,
    output logic [                1:0]                  mismatch,
    output logic [                1:0]                  drops,
    output logic [                1:0]                  dp_err,
    output logic [                2:0]                  ptp_missed,
    output logic [                2:0]                  int_missed,

    // REGISTERS AND TAKE COUNTS
    output logic [EGRESS_SEGS-1:0] held_final,
    output logic [            2:0] taken_ends
);

  ppu_hdr_if hdr ();
  ppu_sbus_if #(.SEGMENTS(READ_SEGS)) pbr ();
  ppu_sbus_if #(.SEGMENTS(EGRESS_SEGS)) tx ();

  assign hdr.valid   = hdr_valid;
  assign hdr.rec     = hdr_rec;
  assign hdr_ready   = hdr.ready;
  assign pbr.valid   = pbr_valid;
  assign pbr.sop     = pbr_sop;
  assign pbr.eop     = pbr_eop;
  assign pbr.bytes   = pbr_bytes;
  assign pbr.err     = pbr_err;
  assign pbr.tag     = pbr_tag;
  assign pbr.discard = pbr_discard;
  assign pbr.last    = pbr_last;
  assign pbr.data    = pbr_data;
  assign pbr_ready   = pbr.ready;
  assign tx_valid    = tx.valid;
  assign tx_sop      = tx.sop;
  assign tx_eop      = tx.eop;
  assign tx_bytes    = tx.bytes;
  assign tx_err      = tx.err;
  assign tx_tag      = tx.tag;
  assign tx_discard  = tx.discard;
  assign tx_last     = tx.last;
  assign tx_data     = tx.data;
  assign tx.ready    = tx_ready;

  ppu_dprs_rlgn u_rlgn (
      .clk         (clk),
      .rst_n       (rst_n),
      .ts          (ts),
      .hdr         (hdr.dst),
      .pbr         (pbr.dst),
      .tx          (tx.src),
      .entered     (entered),
      .entered_bank(entered_bank),
      .force_on    (force_on),
      .finished    (finished),
      .finals_made (finals_made),
      .finals_sent (finals_sent),
      .old_waiting (old_waiting),
      .pkts_out    (pkts_out),
      .mismatch    (mismatch),
      .drops       (drops),
      .dp_err      (dp_err),
      .ptp_missed  (ptp_missed),
      .int_missed  (int_missed)
  );

  assign held_final = u_rlgn.held_final_q;
  assign taken_ends = u_rlgn.taken_ends;

endmodule
