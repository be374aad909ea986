// Egress beats of the realigner: funnels, byte select, time job wire offset, beat register and skid buffer.
module ppu_dprs_rlgn_output
  import ppu_pkg::*;
#(
    parameter int MIN_BYTES = 60  // shorter packets are padded
) (
    input  logic clk,
    input  logic rst_n,
    output logic advance,  // the skid buffer has room, so the pipeline moves

    ppu_dprs_rlgn_plan_if.dst   plan,
    ppu_dprs_rlgn_egress_if.src tx
);

  localparam int EGRESS_SEGS = plan.EGRESS_SEGS;
  localparam int SEGMENT_BYTES = plan.SEGMENT_BYTES;
  localparam int HEADER_BYTES = plan.HEADER_BYTES;
  localparam int HEADER_LEN_W = plan.HEADER_LEN_W;
  localparam int SEQUENCE_W = plan.SEQUENCE_W;
  localparam int TAG_W = plan.TAG_W;

  localparam int BYTE_COUNT_W = $clog2(SEGMENT_BYTES + 1);
  localparam int SEGMENT_W = SEGMENT_BYTES * 8;
  localparam int CHUNKS = HEADER_BYTES / SEGMENT_BYTES;  // egress segments a header region can fill

  if (tx.EGRESS_SEGS != EGRESS_SEGS || tx.SEGMENT_BYTES != SEGMENT_BYTES) begin : g_sizes_differ
    $error("realigner output interfaces differ in size");
  end

  // FUNNEL AND HEAD BYTES
  logic [EGRESS_SEGS-1:0][   SEGMENT_W-1:0] body;
  logic [EGRESS_SEGS-1:0][BYTE_COUNT_W-1:0] head_n;
  logic [EGRESS_SEGS-1:0][BYTE_COUNT_W-1:0] data_n;
  logic [EGRESS_SEGS-1:0][BYTE_COUNT_W-1:0] out_bytes;
  logic [EGRESS_SEGS-1:0][  HEADER_LEN_W:0] chunk_base;
  logic [EGRESS_SEGS-1:0][  HEADER_LEN_W:0] head_left;
  logic [EGRESS_SEGS-1:0]                   low_chunk;

  for (genvar s = 0; s < EGRESS_SEGS; s++) begin : g_fnl
    ppu_dprs_fnl #(
        .SEGMENT_BYTES(SEGMENT_BYTES)
    ) u_fnl (
        .pair (plan.pair[s]),
        .shift(plan.shift[s]),
        .seg  (body[s])
    );
  end

  always_comb begin
    for (int s = 0; s < EGRESS_SEGS; s++) begin
      low_chunk[s] = (plan.chunk[s] < SEQUENCE_W'(CHUNKS));
      chunk_base[s] = (HEADER_LEN_W + 1)'(plan.chunk[s][$clog2(CHUNKS+1)-1:0]) *
          (HEADER_LEN_W + 1)'(SEGMENT_BYTES);
      head_left[s] = (HEADER_LEN_W + 1)'(plan.hlen_new[s]) - chunk_base[s];
      head_n[s] = '0;
      if (low_chunk[s] && !head_left[s][HEADER_LEN_W]) begin
        head_n[s] = (head_left[s] >= (HEADER_LEN_W + 1)'(SEGMENT_BYTES)) ? BYTE_COUNT_W'(SEGMENT_BYTES) : BYTE_COUNT_W'(head_left[s]);
      end
      if (!plan.last[s]) begin
        data_n[s] = BYTE_COUNT_W'(SEGMENT_BYTES);
      end else if (plan.blank[s]) begin
        data_n[s] = '0;
      end else begin
        data_n[s] = plan.last_bytes[s];
      end
      out_bytes[s] = data_n[s];
      if (plan.last[s] && plan.chunk[s] == '0 && data_n[s] < BYTE_COUNT_W'(MIN_BYTES))
        out_bytes[s] = BYTE_COUNT_W'(MIN_BYTES);
    end
  end

  // FUNNEL REGISTER
  logic     [EGRESS_SEGS-1:0]                   funnel_valid;
  logic     [EGRESS_SEGS-1:0]                   funnel_sop;
  logic     [EGRESS_SEGS-1:0]                   funnel_eop;
  logic     [EGRESS_SEGS-1:0][BYTE_COUNT_W-1:0] funnel_bytes;
  logic     [EGRESS_SEGS-1:0]                   funnel_err;
  logic     [EGRESS_SEGS-1:0][      PORT_W-1:0] funnel_port;
  ptp_job_t [EGRESS_SEGS-1:0]                   funnel_ptp;
  logic     [EGRESS_SEGS-1:0][   SEGMENT_W-1:0] funnel_body;
  logic     [EGRESS_SEGS-1:0][   SEGMENT_W-1:0] funnel_head;
  logic     [EGRESS_SEGS-1:0][BYTE_COUNT_W-1:0] funnel_head_n;
  logic     [EGRESS_SEGS-1:0][BYTE_COUNT_W-1:0] funnel_data_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      funnel_valid <= '0;
    end else if (advance) begin
      funnel_valid <= plan.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      funnel_body   <= body;
      funnel_head   <= plan.hdr;
      funnel_head_n <= head_n;
      funnel_data_n <= data_n;
      funnel_bytes  <= out_bytes;
      for (int s = 0; s < EGRESS_SEGS; s++) begin
        funnel_sop[s]  <= (plan.chunk[s] == '0);
        funnel_eop[s]  <= plan.last[s];
        funnel_err[s]  <= plan.last[s] && plan.err[s];
        funnel_port[s] <= plan.tag[s][PORT_W-1:0];
        funnel_ptp[s]  <= plan.tag[s][TAG_W-1:PORT_W];
      end
    end
  end

  // BYTE SELECT
  typedef struct packed {
    logic [EGRESS_SEGS-1:0]                   valid;
    logic [EGRESS_SEGS-1:0]                   sop;
    logic [EGRESS_SEGS-1:0]                   eop;
    logic [EGRESS_SEGS-1:0][BYTE_COUNT_W-1:0] bytes;
    logic [EGRESS_SEGS-1:0]                   err;
    logic [EGRESS_SEGS-1:0][PORT_W-1:0]       port;
    logic [EGRESS_SEGS-1:0][SEGMENT_W-1:0]    data;
    ptp_job_t [EGRESS_SEGS-1:0]               ptp;
    job_sum_t [EGRESS_SEGS-1:0]               job_sum;
  } beat_t;

  // WIRE OFFSET
  // Each SOP's bases take the wire time of the bytes ahead of it in the beat,
  // 24 bytes of overhead included for every packet that ends there, so the
  // egress register is left with only the time of the take.
  localparam int AHEAD_W = $clog2(EGRESS_SEGS * (SEGMENT_BYTES + 24) + 1);
  localparam int PRODUCT_W = AHEAD_W + PTP_BT_W;
  localparam int OFFSET_W = PRODUCT_W - 16;  // the product in the units of the time

  logic [EGRESS_SEGS-1:0][  AHEAD_W-1:0] plan_ahead;
  logic [EGRESS_SEGS-1:0][  AHEAD_W-1:0] wire_ahead;
  logic [EGRESS_SEGS-1:0][PRODUCT_W-1:0] wire_time;
  logic [EGRESS_SEGS-1:0][ OFFSET_W-1:0] wire_offset;

  // The bytes ahead are counted from the plan and registered with the
  // funnel, to keep the count off the multiply.
  always_comb begin
    automatic logic [AHEAD_W-1:0] ahead = '0;
    for (int s = 0; s < EGRESS_SEGS; s++) begin
      plan_ahead[s] = ahead;
      if (plan.valid[s]) begin
        ahead += plan.last[s] ? AHEAD_W'(out_bytes[s]) + AHEAD_W'(24) : AHEAD_W'(SEGMENT_BYTES);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) wire_ahead <= plan_ahead;
  end

  always_comb begin
    for (int s = 0; s < EGRESS_SEGS; s++) begin
      wire_time[s]   = PRODUCT_W'(wire_ahead[s]) * PRODUCT_W'(funnel_ptp[s].byte_time);
      wire_offset[s] = OFFSET_W'(wire_time[s] >> 16);
    end
  end

  beat_t merged;

  always_comb begin
    merged.valid = funnel_valid;
    merged.sop   = funnel_sop & funnel_valid;
    merged.eop   = funnel_eop & funnel_valid;
    merged.bytes = funnel_bytes;
    merged.err   = funnel_err;
    for (int s = 0; s < EGRESS_SEGS; s++) begin
      merged.port[s] = funnel_sop[s] ? funnel_port[s] : '0;
      for (int b = 0; b < SEGMENT_BYTES; b++) begin
        if (BYTE_COUNT_W'(b) < funnel_head_n[s]) begin
          merged.data[s][8*b+:8] = funnel_head[s][8*b+:8];
        end else if (BYTE_COUNT_W'(b) < funnel_data_n[s]) begin
          merged.data[s][8*b+:8] = funnel_body[s][8*b+:8];
        end else begin
          merged.data[s][8*b+:8] = 8'h00;
        end
      end
      merged.ptp[s]      = funnel_ptp[s];
      merged.ptp[s].en   = funnel_valid[s] && funnel_sop[s] && funnel_ptp[s].en;
      merged.ptp[s].miss = funnel_valid[s] && funnel_sop[s] && funnel_ptp[s].miss;
      merged.ptp[s].int_miss = 1'b0;
      if (funnel_valid[s] && funnel_sop[s] && funnel_ptp[s].int_miss) merged.ptp[s].int_miss = 1'b1;
      merged.job_sum[s]  = '0;
    end
  end

  // BEAT REGISTER
  // The product is registered with the beat, and the wire offset is added
  // to the bases a cycle later, ahead of their word sums, because the
  // multiply, the base adds and the word sums do not fit one cycle.
  logic                                  beat_valid_q;
  beat_t                                 beat_q;
  logic  [EGRESS_SEGS-1:0][OFFSET_W-1:0] wire_offset_q;
  beat_t                                 timed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else if (advance) begin
      beat_valid_q <= |funnel_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && (|funnel_valid)) begin
      beat_q        <= merged;
      wire_offset_q <= wire_offset;
    end
  end

  // An INT timestamp and latency drop their low word, so their sums leave it out
  always_comb begin
    timed = beat_q;
    for (int s = 0; s < EGRESS_SEGS; s++) begin
      timed.ptp[s].base     = beat_q.ptp[s].base + TS_W'(wire_offset_q[s]);
      timed.ptp[s].lat_base = beat_q.ptp[s].lat_base + TS_W'(wire_offset_q[s]);
      if (beat_q.ptp[s].kind == JOB_INT) begin
        timed.job_sum[s].base = time_word_sum(timed.ptp[s].base, 1, 3);
        timed.job_sum[s].lat  = time_word_sum(timed.ptp[s].lat_base, 1, 2);
      end else begin
        timed.job_sum[s].base = ptp_word_sum(timed.ptp[s].base);
        timed.job_sum[s].lat  = '0;
      end
    end
  end

  // EGRESS SKID
  // The pipeline moves whenever the skid buffer has room for a beat, so
  // tx_ready reaches only the skid pointers and never the stage enables.
  logic  skid_full;
  logic  skid_valid;
  beat_t skid_beat;

  assign advance = !skid_full;

  ppu_dprs_rlgn_skid #(
      .WIDTH($bits(beat_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (advance && beat_valid_q),
      .push_data(timed),
      .full     (skid_full),
      .valid    (skid_valid),
      .data     (skid_beat),
      .ready    (tx.ready)
  );

  always_comb begin
    tx.valid   = skid_valid ? skid_beat.valid : '0;
    tx.sop     = skid_beat.sop;
    tx.eop     = skid_beat.eop;
    tx.bytes   = skid_beat.bytes;
    tx.err     = skid_beat.err;
    tx.port    = skid_beat.port;
    tx.data    = skid_beat.data;
    tx.ptp     = skid_beat.ptp;
    tx.job_sum = skid_beat.job_sum;
  end

endmodule
