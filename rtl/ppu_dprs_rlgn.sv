// Deparser realigner bound to the record, buffer read and egress interfaces.
module ppu_dprs_rlgn
  import ppu_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic           [TS_W-1:0] ts,
           ppu_hdr_if.dst             hdr,
           ppu_sbus_if.dst            pbr,
           ppu_sbus_if.src            tx,
    input  logic           [     1:0] entered,       // lane entries
    input  logic                      entered_bank,  // their bank
    input  logic                      force_on,      // forced switch end
    output logic           [     2:0] finished,      // packets whose last offer was sent or discarded
    output logic           [     7:0] finals_made,   // kept copies of last offers paired
    output logic           [     7:0] finals_sent,   // kept copies of last offers sent
    output logic                      old_waiting,   // old packets whose last offer is not yet paired
    output logic           [     2:0] pkts_out,
    output logic           [     1:0] mismatch,
    output logic           [     1:0] drops,
    output logic           [     1:0] dp_err,
    output logic           [     2:0] ptp_missed,
    output logic           [     2:0] int_missed
);

  // Only a packet held in one egress segment is padded, so the minimum length must fit a segment
  localparam int MIN_BYTES = 60;

  if (MIN_BYTES > SEG_BYTES) begin : g_min_fits_segment
    $error(
        "minimum length of %0d bytes does not fit a %0d-byte egress segment", MIN_BYTES, SEG_BYTES
    );
  end

  // RECORD FIELDS
  logic     [1:0][  ID_W-1:0] rec_id;
  logic     [1:0][PORT_W-1:0] rec_port;
  logic     [1:0]             rec_drop;
  logic     [1:0]             rec_err;
  logic     [1:0]             rec_bank;
  logic     [1:0]             rec_mark;
  logic     [1:0][ OFF_W-1:0] rec_hlen_old;
  logic     [1:0][HLEN_W-1:0] rec_hlen_new;
  logic     [1:0][ PHV_W-1:0] rec_hdr;
  ptp_job_t [1:0]             rec_ptp;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      rec_id[i]       = hdr.rec[i].id;
      rec_port[i]     = hdr.rec[i].egr_port;
      rec_drop[i]     = hdr.rec[i].drop;
      rec_err[i]      = (hdr.rec[i].err != DPE_NONE);
      rec_bank[i]     = hdr.rec[i].bank;
      rec_mark[i]     = hdr.rec[i].nooffer;
      rec_hlen_old[i] = hdr.rec[i].hlen_old;
      rec_hlen_new[i] = hdr.rec[i].hlen_new;
      rec_hdr[i]      = hdr.rec[i].hdr;
      rec_ptp[i]      = hdr.rec[i].ptp;
    end
  end

  // CORE
  localparam int EGRESS_SEGS = tx.SEGMENTS;

  logic [EGRESS_SEGS-1:0] beat_valid;
  logic [EGRESS_SEGS-1:0] beat_sop;
  logic [EGRESS_SEGS-1:0] beat_eop;
  logic [EGRESS_SEGS-1:0][SEG_CNT_W-1:0] beat_bytes;
  logic [EGRESS_SEGS-1:0] beat_err;
  logic [EGRESS_SEGS-1:0][PORT_W-1:0] beat_port;
  logic [EGRESS_SEGS*SEG_W-1:0] beat_data;
  ptp_job_t [EGRESS_SEGS-1:0] beat_ptp;
  job_sum_t [EGRESS_SEGS-1:0] beat_job_sum;
  logic [EGRESS_SEGS-1:0] beat_final;
  logic beat_ready;
  logic [EGRESS_SEGS-1:0][PORT_W-1:0] tx_port;
  logic [2:0] unused_pkts_out;  // counted at the skid buffer, not at the take
  logic [2:0] core_finished;
  logic [7:0] core_finals_sent;
  logic mismatch_one;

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
      .pbr_last    (pbr.last),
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
      .rec_mark    (rec_mark),
      .rec_hlen_old(rec_hlen_old),
      .rec_hlen_new(rec_hlen_new),
      .rec_hdr     (rec_hdr),
      .rec_ptp     (rec_ptp),
      .rec_ready   (hdr.ready),
      .tx_valid    (beat_valid),
      .tx_sop      (beat_sop),
      .tx_eop      (beat_eop),
      .tx_bytes    (beat_bytes),
      .tx_err      (beat_err),
      .tx_port     (beat_port),
      .tx_data     (beat_data),
      .tx_ptp      (beat_ptp),
      .tx_job_sum  (beat_job_sum),
      .tx_final    (beat_final),
      .tx_ready    (beat_ready),
      .pkts_out    (unused_pkts_out),
      .mismatch    (mismatch_one),
      .finished    (core_finished),
      .finals_made (finals_made),
      .finals_sent (core_finals_sent),
      .old_waiting (old_waiting),
      .drops       (drops),
      .dp_err      (dp_err)
  );

  // EGRESS REGISTER
  ppu_dprs_ptp #(
      .SEGMENTS     (EGRESS_SEGS),
      .SEGMENT_BYTES(SEG_BYTES),
      .HEADER_LEN_W (HLEN_W)
  ) u_ptp (
      .clk       (clk),
      .rst_n     (rst_n),
      .ts        (ts),
      .in_valid  (beat_valid),
      .in_sop    (beat_sop),
      .in_eop    (beat_eop),
      .in_bytes  (beat_bytes),
      .in_err    (beat_err),
      .in_port   (beat_port),
      .in_data   (beat_data),
      .in_ptp    (beat_ptp),
      .in_job_sum(beat_job_sum),
      .in_ready  (beat_ready),
      .tx_valid  (tx.valid),
      .tx_sop    (tx.sop),
      .tx_eop    (tx.eop),
      .tx_bytes  (tx.bytes),
      .tx_err    (tx.err),
      .tx_port   (tx_port),
      .tx_data   (tx.data),
      .tx_ready  (tx.ready),
      .ptp_missed(ptp_missed),
      .int_missed(int_missed)
  );

  // EVENTS AT THE TAKE
  // The core counts a beat when it leaves the skid buffer. Packets count
  // when taken on tx, so the beat held in the egress register is moved from
  // the core's counts to the take. The finishing EOPs of the held beat are
  // kept here beside the egress register, which loads whenever it is ready.
  logic [EGRESS_SEGS-1:0] held_final_q;
  logic [            2:0] moved_ends;
  logic [            2:0] taken_ends;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_final_q <= '0;
    end else if (beat_ready) begin
      held_final_q <= beat_final;
    end
  end

  always_comb begin
    moved_ends = '0;
    taken_ends = '0;
    pkts_out   = '0;
    for (int s = 0; s < EGRESS_SEGS; s++) begin
      moved_ends = moved_ends + 3'(beat_ready && beat_final[s]);
      taken_ends = taken_ends + 3'(tx.ready && tx.valid[s] && held_final_q[s]);
      pkts_out   = pkts_out + 3'(tx.ready && tx.valid[s] && tx.sop[s]);
    end
    finished    = core_finished - moved_ends + taken_ends;
    finals_sent = core_finals_sent - 8'($countones(tx.valid & held_final_q));
  end

  // EGRESS TAGS
  always_comb begin
    for (int s = 0; s < EGRESS_SEGS; s++) tx.tag[s] = ID_W'(tx_port[s]);
    tx.discard = '0;
    tx.last    = '0;
    mismatch   = {1'b0, mismatch_one};
  end

endmodule
