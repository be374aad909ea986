// Realigner datapath with flat ports and scalable segment counts and widths.
module ppu_dprs_rlgn_core
  import ppu_pkg::*;
#(
    parameter int READ_SEGS = RD_SEGS,  // buffer read segments a beat
    parameter int EGRESS_SEGS = SEGS,  // egress segments a beat
    parameter int SEGMENT_BYTES = SEG_BYTES,  // bytes a segment
    parameter int HEADER_BYTES = PHV_BYTES,  // header region bytes
    parameter int OFFSET_W = OFF_W,
    parameter int HEADER_LEN_W = HLEN_W,
    parameter int MIN_BYTES = 60,  // shorter packets are padded
    parameter int PAIRS = RLGN_PAIRS,
    parameter int RECORDS = RLGN_RECORDS,
    parameter int STORE = RLGN_STORE,
    parameter int JOBS = RLGN_JOBS,
    parameter int SEQUENCE_W = RLGN_SEQUENCE_W,
    parameter int COUNT_W = RLGN_COUNT_W,  // packets between lane entry and pairing
    localparam int BYTE_COUNT_W = $clog2(SEGMENT_BYTES + 1),
    localparam int EGRESS_COUNT_W = $clog2(EGRESS_SEGS + 1),
    localparam int FINISH_W = $clog2(EGRESS_SEGS + PAIRS + 1),
    localparam int TAG_W = PTP_JOB_W + PORT_W  // what travels with a packet to the egress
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
    input  logic     [1:0]                     rec_valid,
    input  logic     [1:0][          ID_W-1:0] rec_id,
    input  logic     [1:0][        PORT_W-1:0] rec_port,
    input  logic     [1:0]                     rec_drop,
    input  logic     [1:0]                     rec_err,
    input  logic     [1:0]                     rec_bank,
    input  logic     [1:0]                     rec_mark,
    input  logic     [1:0][      OFFSET_W-1:0] rec_hlen_old,
    input  logic     [1:0][  HEADER_LEN_W-1:0] rec_hlen_new,
    input  logic     [1:0][HEADER_BYTES*8-1:0] rec_hdr,
    input  ptp_job_t [1:0]                     rec_ptp,
    output logic                               rec_ready,

    // EGRESS
    output logic     [                EGRESS_SEGS-1:0]                   tx_valid,
    output logic     [                EGRESS_SEGS-1:0]                   tx_sop,
    output logic     [                EGRESS_SEGS-1:0]                   tx_eop,
    output logic     [                EGRESS_SEGS-1:0][BYTE_COUNT_W-1:0] tx_bytes,
    output logic     [                EGRESS_SEGS-1:0]                   tx_err,
    output logic     [                EGRESS_SEGS-1:0][      PORT_W-1:0] tx_port,
    output logic     [EGRESS_SEGS*SEGMENT_BYTES*8-1:0]                   tx_data,
    output ptp_job_t [                EGRESS_SEGS-1:0]                   tx_ptp,
    output job_sum_t [                EGRESS_SEGS-1:0]                   tx_job_sum,
    output logic     [                EGRESS_SEGS-1:0]                   tx_final,  // EOP of a packet's last copy
    input  logic                                                         tx_ready,

    // EVENTS
    output logic [   EGRESS_COUNT_W-1:0] pkts_out,
    output logic                         mismatch,
    output logic [         FINISH_W-1:0] finished,     // packets whose last offer was sent or discarded
    output logic [                  7:0] finals_made,  // kept copies of last offers paired, wrapping
    output logic [                  7:0] finals_sent,  // kept copies of last offers sent, wrapping
    output logic [$clog2(PAIRS + 1)-1:0] drops,
    output logic [$clog2(PAIRS + 1)-1:0] dp_err
);

  // UNIT LINKS
  ppu_dprs_rlgn_fill_if #(
      .READ_SEGS    (READ_SEGS),
      .SEGMENT_BYTES(SEGMENT_BYTES),
      .HEADER_BYTES (HEADER_BYTES),
      .OFFSET_W     (OFFSET_W),
      .HEADER_LEN_W (HEADER_LEN_W),
      .PAIRS        (PAIRS),
      .JOBS         (JOBS),
      .TAG_W        (TAG_W)
  ) fill ();

  ppu_dprs_rlgn_window_if #(
      .EGRESS_SEGS  (EGRESS_SEGS),
      .SEGMENT_BYTES(SEGMENT_BYTES),
      .HEADER_BYTES (HEADER_BYTES),
      .STORE        (STORE),
      .JOBS         (JOBS),
      .SEQUENCE_W   (SEQUENCE_W)
  ) window ();

  ppu_dprs_rlgn_plan_if #(
      .EGRESS_SEGS  (EGRESS_SEGS),
      .SEGMENT_BYTES(SEGMENT_BYTES),
      .HEADER_BYTES (HEADER_BYTES),
      .HEADER_LEN_W (HEADER_LEN_W),
      .STORE        (STORE),
      .JOBS         (JOBS),
      .SEQUENCE_W   (SEQUENCE_W),
      .TAG_W        (TAG_W)
  ) plan ();

  ppu_dprs_rlgn_egress_if #(
      .EGRESS_SEGS  (EGRESS_SEGS),
      .SEGMENT_BYTES(SEGMENT_BYTES)
  ) egress ();

  logic ev_mismatch;
  logic [$clog2(PAIRS + 1)-1:0] ev_finish;
  logic [PAIRS-1:0] alloc_last;
  logic advance;

  // PAIRING
  // The PTP job of a packet travels with its port
  logic [1:0][TAG_W-1:0] rec_tag;
  assign rec_tag = {rec_ptp[1], rec_port[1], rec_ptp[0], rec_port[0]};

  ppu_dprs_pair #(
      .READ_SEGS    (READ_SEGS),
      .SEGMENT_BYTES(SEGMENT_BYTES),
      .HEADER_BYTES (HEADER_BYTES),
      .OFFSET_W     (OFFSET_W),
      .HEADER_LEN_W (HEADER_LEN_W),
      .PAIRS        (PAIRS),
      .RECORDS      (RECORDS),
      .STORE        (STORE),
      .JOBS         (JOBS),
      .SEQUENCE_W   (SEQUENCE_W),
      .COUNT_W      (COUNT_W),
      .TAG_W        (TAG_W)
  ) u_pair (
      .clk           (clk),
      .rst_n         (rst_n),
      .pbr_valid     (pbr_valid),
      .pbr_sop       (pbr_sop),
      .pbr_eop       (pbr_eop),
      .pbr_bytes     (pbr_bytes),
      .pbr_err       (pbr_err),
      .pbr_id        (pbr_id),
      .pbr_last      (pbr_last),
      .pbr_data      (pbr_data),
      .pbr_ready     (pbr_ready),
      .entered       (entered),
      .entered_bank  (entered_bank),
      .force_on      (force_on),
      .old_waiting   (old_waiting),
      .rec_valid     (rec_valid),
      .rec_id        (rec_id),
      .rec_port      (rec_tag),
      .rec_drop      (rec_drop),
      .rec_err       (rec_err),
      .rec_bank      (rec_bank),
      .rec_mark      (rec_mark),
      .rec_hlen_old  (rec_hlen_old),
      .rec_hlen_new  (rec_hlen_new),
      .rec_hdr       (rec_hdr),
      .rec_ready     (rec_ready),
      .store_wr      (window.wr),
      .store_rd      (window.release_seg),
      .job_release   (window.release_job),
      .job_tail      (fill.job_tail),
      .alloc_valid   (fill.alloc_valid),
      .alloc_last    (alloc_last),
      .fill_valid    (fill.fill_valid),
      .fill_job      (fill.fill_job),
      .fill_port     (fill.fill_tag),
      .fill_hlen_new (fill.fill_hlen_new),
      .fill_shift    (fill.fill_shift),
      .fill_hdr      (fill.fill_hdr),
      .step_wr       (fill.step_wr),
      .step_new      (fill.step_new),
      .step_eop      (fill.step_eop),
      .step_job      (fill.step_job),
      .step_spill    (fill.step_spill),
      .step_last     (fill.step_last),
      .step_err      (fill.step_err),
      .step_seg_delta(fill.step_seg_delta),
      .step_data     (fill.step_data),
      .step_job_tail (fill.step_job_tail),
      .step_job_next (fill.step_job_next),
      .ev_mismatch   (ev_mismatch),
      .ev_finish     (ev_finish),
      .ev_drops      (drops),
      .ev_dp_err     (dp_err)
  );

  // STORE, PLAN AND OUTPUT
  ppu_dprs_rlgn_store u_store (
      .clk   (clk),
      .rst_n (rst_n),
      .fill  (fill),
      .window(window),
      .plan  (plan)
  );

  ppu_dprs_rlgn_plan u_plan (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance(advance),
      .window (window),
      .plan   (plan)
  );

  ppu_dprs_rlgn_output #(
      .MIN_BYTES(MIN_BYTES)
  ) u_output (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance(advance),
      .plan   (plan),
      .tx     (egress)
  );

  // EGRESS
  always_comb begin
    tx_valid     = egress.valid;
    tx_sop       = egress.sop;
    tx_eop       = egress.eop;
    tx_bytes     = egress.bytes;
    tx_err       = egress.err;
    tx_port      = egress.port;
    tx_data      = egress.data;
    tx_ptp       = egress.ptp;
    tx_job_sum   = egress.job_sum;
    egress.ready = tx_ready;
  end

  // EVENT COUNTS
  // A packet finishes when the last segment of the copy from its last offer
  // is taken, or when pairing discards its last offer. A discard can
  // overtake kept copies still on their way out, so the counts of copies
  // from last offers tell when those have left too.
  //
  // Copies leave in the order their jobs were made, so a ring indexed by the
  // job count keeps, for every copy on its way out, whether it finishes its
  // packet. A job slot can be reused before its copy has left the output
  // stages, which is why the ring is not kept in the job table.
  localparam int RING = 64;  // above the jobs between allocation and take
  localparam int RING_W = $clog2(RING);

  logic [7:0] jobs_made_q;
  logic [7:0] jobs_sent_q;
  logic [7:0] finals_made_q;
  logic [7:0] finals_sent_q;
  logic [RING-1:0] job_final_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_made_q   <= '0;
      jobs_sent_q   <= '0;
      finals_made_q <= '0;
      finals_sent_q <= '0;
    end else begin
      jobs_made_q   <= jobs_made_q + 8'($countones(fill.alloc_valid));
      jobs_sent_q   <= jobs_sent_q + (tx_ready ? 8'($countones(tx_valid & tx_eop)) : 8'd0);
      finals_made_q <= finals_made_q + 8'($countones(fill.alloc_valid & alloc_last));
      finals_sent_q <= finals_sent_q + (tx_ready ? 8'($countones(tx_final)) : 8'd0);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < PAIRS; i++) begin
      if (fill.alloc_valid[i]) job_final_q[RING_W'(jobs_made_q)+RING_W'(i)] <= alloc_last[i];
    end
  end

  assign finals_made = finals_made_q;
  assign finals_sent = finals_sent_q;

  always_comb begin
    automatic logic [RING_W-1:0] at = RING_W'(jobs_sent_q);
    for (int s = 0; s < EGRESS_SEGS; s++) begin
      tx_final[s] = tx_valid[s] && tx_eop[s] && job_final_q[at];
      if (tx_valid[s] && tx_eop[s]) at = at + RING_W'(1);
    end
  end

  always_comb begin
    pkts_out = '0;
    finished = FINISH_W'(ev_finish);
    if (tx_ready) begin
      for (int s = 0; s < EGRESS_SEGS; s++) begin
        pkts_out = pkts_out + EGRESS_COUNT_W'(tx_valid[s] && tx_sop[s]);
        finished = finished + FINISH_W'(tx_final[s]);
      end
    end
    mismatch = ev_mismatch;
  end

endmodule
