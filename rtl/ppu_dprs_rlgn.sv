// Deparser realigner bound to the record, buffer read and egress interfaces.
module ppu_dprs_rlgn
  import ppu_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
           ppu_hdr_if.dst        hdr,
           ppu_sbus_if.dst       pbr,
           ppu_sbus_if.src       tx,
    input  logic           [1:0] entered,       // lane entries
    input  logic                 entered_bank,  // their bank
    input  logic                 force_on,      // forced switch end
    output logic           [2:0] finished,      // packets sent or discarded
    output logic           [7:0] jobs_made,     // kept packets paired
    output logic           [7:0] jobs_sent,     // kept packets sent
    output logic                 old_waiting,   // old buffer packets not yet paired
    output logic           [2:0] pkts_out,
    output logic           [1:0] mismatch,
    output logic           [1:0] drops,
    output logic           [1:0] dp_err
);

  // Only a packet held in one egress segment is padded, so the minimum length must fit a segment
  localparam int MIN_BYTES = 60;

  if (MIN_BYTES > SEG_BYTES) begin : g_min_fits_segment
    $error(
        "minimum length of %0d bytes does not fit a %0d-byte egress segment", MIN_BYTES, SEG_BYTES
    );
  end

  // RECORD FIELDS
  logic [1:0][  ID_W-1:0] rec_id;
  logic [1:0][PORT_W-1:0] rec_port;
  logic [1:0]             rec_drop;
  logic [1:0]             rec_err;
  logic [1:0]             rec_bank;
  logic [1:0][ OFF_W-1:0] rec_hlen_old;
  logic [1:0][HLEN_W-1:0] rec_hlen_new;
  logic [1:0][ PHV_W-1:0] rec_hdr;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      rec_id[i]       = hdr.rec[i].id;
      rec_port[i]     = hdr.rec[i].egr_port;
      rec_drop[i]     = hdr.rec[i].drop;
      rec_err[i]      = (hdr.rec[i].err != DPE_NONE);
      rec_bank[i]     = hdr.rec[i].bank;
      rec_hlen_old[i] = hdr.rec[i].hlen_old;
      rec_hlen_new[i] = hdr.rec[i].hlen_new;
      rec_hdr[i]      = hdr.rec[i].hdr;
    end
  end

  // CORE
  logic [tx.SEGMENTS-1:0][PORT_W-1:0] tx_port;
  logic                               mismatch_one;

  ppu_dprs_rlgn_core #(
      .READ_SEGS(pbr.SEGMENTS),
      .EGRESS_SEGS(tx.SEGMENTS),
      .SEGMENT_BYTES(SEG_BYTES),
      .MIN_BYTES(MIN_BYTES),
      .HEADER_BYTES(PHV_BYTES),
      .OFFSET_W(OFF_W),
      .HEADER_LEN_W(HLEN_W)
  ) u_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .pbr_valid   (pbr.valid),
      .pbr_sop     (pbr.sop),
      .pbr_eop     (pbr.eop),
      .pbr_bytes   (pbr.bytes),
      .pbr_err     (pbr.err),
      .pbr_id      (pbr.tag),
      .pbr_data    (pbr.data),
      .pbr_ready   (pbr.ready),
      .entered     (entered),
      .entered_bank(entered_bank),
      .force_on    (force_on),
      .rec_valid   (hdr.valid),
      .rec_id      (rec_id),
      .rec_port    (rec_port),
      .rec_drop    (rec_drop),
      .rec_err     (rec_err),
      .rec_bank    (rec_bank),
      .rec_hlen_old(rec_hlen_old),
      .rec_hlen_new(rec_hlen_new),
      .rec_hdr     (rec_hdr),
      .rec_ready   (hdr.ready),
      .tx_valid    (tx.valid),
      .tx_sop      (tx.sop),
      .tx_eop      (tx.eop),
      .tx_bytes    (tx.bytes),
      .tx_err      (tx.err),
      .tx_port     (tx_port),
      .tx_data     (tx.data),
      .tx_ready    (tx.ready),
      .pkts_out    (pkts_out),
      .mismatch    (mismatch_one),
      .finished    (finished),
      .jobs_made   (jobs_made),
      .jobs_sent   (jobs_sent),
      .old_waiting (old_waiting),
      .drops       (drops),
      .dp_err      (dp_err)
  );

  // EGRESS TAGS
  always_comb begin
    for (int s = 0; s < tx.SEGMENTS; s++) tx.tag[s] = ID_W'(tx_port[s]);
    tx.discard = '0;
    mismatch   = {1'b0, mismatch_one};
  end

endmodule
