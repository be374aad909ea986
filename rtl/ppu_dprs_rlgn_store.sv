// Segment store and job table of the realigner, with their write stage and the reads of the plan.
module ppu_dprs_rlgn_store
  import ppu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ppu_dprs_rlgn_fill_if.dst     fill,
    ppu_dprs_rlgn_window_if.store window,
    ppu_dprs_rlgn_plan_if.store   plan
);

  localparam int READ_SEGS = fill.READ_SEGS;
  localparam int SEGMENT_BYTES = fill.SEGMENT_BYTES;
  localparam int HEADER_BYTES = fill.HEADER_BYTES;
  localparam int HEADER_LEN_W = fill.HEADER_LEN_W;
  localparam int PAIRS = fill.PAIRS;
  localparam int JOBS = fill.JOBS;
  localparam int TAG_W = fill.TAG_W;
  localparam int EGRESS_SEGS = window.EGRESS_SEGS;
  localparam int STORE = window.STORE;
  localparam int SEQUENCE_W = window.SEQUENCE_W;

  localparam int BYTE_COUNT_W = $clog2(SEGMENT_BYTES + 1);
  localparam int SHIFT_W = $clog2(SEGMENT_BYTES);
  localparam int JOB_W = $clog2(JOBS);
  localparam int STORE_ADDR_W = $clog2(STORE);
  localparam int RANK_W = $clog2(READ_SEGS + 1);
  localparam int CHUNKS = HEADER_BYTES / SEGMENT_BYTES;  // egress segments a header region can fill
  localparam int SEGMENT_W = SEGMENT_BYTES * 8;
  localparam int WINDOW_JOBS = 2 * EGRESS_SEGS;
  localparam int REMAINING_W = $clog2(STORE + CHUNKS + 2) + 1;

  if (window.SEGMENT_BYTES != SEGMENT_BYTES || window.HEADER_BYTES != HEADER_BYTES ||
      window.JOBS != JOBS || plan.EGRESS_SEGS != EGRESS_SEGS ||
      plan.SEGMENT_BYTES != SEGMENT_BYTES || plan.HEADER_BYTES != HEADER_BYTES ||
      plan.HEADER_LEN_W != HEADER_LEN_W ||
      plan.STORE != STORE || plan.JOBS != JOBS || plan.SEQUENCE_W != SEQUENCE_W ||
      plan.TAG_W != TAG_W) begin : g_sizes_differ
    $error("realigner store interfaces differ in size");
  end

  // SEGMENT STORE AND JOB TABLE
  // Flops, not RAM, because every cycle reads eight segments and four regions
  logic [STORE-1:0][SEGMENT_W-1:0] store_q;

  logic [TAG_W-1:0] job_tag[JOBS];
  logic [HEADER_LEN_W-1:0] job_hlen_new[JOBS];
  logic [SHIFT_W-1:0] job_shift[JOBS];
  logic [JOBS-1:0][HEADER_BYTES*8-1:0] job_hdr;
  logic [SEQUENCE_W-1:0] job_base[JOBS];  // first segment of the packet
  logic [SEQUENCE_W-1:0] job_start[JOBS];  // segment under egress chunk 0
  logic [SEQUENCE_W-1:0] job_end[JOBS];  // chunk count bound once the EOP is in
  logic [BYTE_COUNT_W-1:0] job_last[JOBS];  // bytes of the last chunk
  logic job_err[JOBS];
  logic [JOBS-1:0] job_full_q;  // EOP written
  logic [JOB_W:0] job_visible_q;  // jobs whose first segment is written
  logic [SEQUENCE_W-1:0] wr_q;  // segments written to the store

  // Step write positions
  logic [READ_SEGS-1:0][SEQUENCE_W-1:0] wr_pos;
  logic [READ_SEGS-1:0][JOB_W:0] wr_job;
  logic [RANK_W-1:0] wr_n;

  always_comb begin
    wr_n = '0;
    for (int s = 0; s < READ_SEGS; s++) begin
      wr_pos[s] = wr_q + SEQUENCE_W'(wr_n);
      wr_job[s] = fill.step_job_tail + (JOB_W + 1)'(fill.step_job[s]) - (JOB_W + 1)'(1);
      wr_n += RANK_W'(fill.step_wr[s]);
    end
  end

  // STORE WRITE STAGE
  // The store is written a cycle after the step, from registered selects and
  // data, to keep the rank adders and select decode off the store enables.
  // The funnel reads a segment three cycles after its step at the earliest,
  // behind the position and plan registers, so no reader sees the delay.
  logic [STORE-1:0][READ_SEGS-1:0] store_sel;
  logic [STORE-1:0][READ_SEGS-1:0] store_sel_q;  // entry e takes segment s
  logic [READ_SEGS-1:0][SEGMENT_W-1:0] store_data_q;

  always_comb begin
    for (int e = 0; e < STORE; e++) begin
      for (int s = 0; s < READ_SEGS; s++) begin
        store_sel[e][s] = fill.step_wr[s] && (wr_pos[s][STORE_ADDR_W-1:0] == STORE_ADDR_W'(e));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_sel_q <= '0;
    end else begin
      store_sel_q <= store_sel;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < READ_SEGS; s++) begin
      if (fill.step_wr[s]) store_data_q[s] <= fill.step_data[s*SEGMENT_W+:SEGMENT_W];
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < STORE; e++) begin
      for (int s = 0; s < READ_SEGS; s++) begin
        if (store_sel_q[e][s]) store_q[e] <= store_data_q[s];
      end
    end
  end

  // JOB WRITE
  always_ff @(posedge clk) begin
    for (int i = 0; i < PAIRS; i++) begin
      if (fill.fill_valid[i]) begin
        job_tag[fill.fill_job[i]]      <= fill.fill_tag[i];
        job_hlen_new[fill.fill_job[i]] <= fill.fill_hlen_new[i];
        job_shift[fill.fill_job[i]]    <= fill.fill_shift[i];
        job_hdr[fill.fill_job[i]]      <= fill.fill_hdr[i];
      end
    end
    for (int s = 0; s < READ_SEGS; s++) begin
      if (fill.step_wr[s] && fill.step_new[s]) begin
        job_base[JOB_W'(wr_job[s])]  <= wr_pos[s];
        job_start[JOB_W'(wr_job[s])] <= wr_pos[s] + SEQUENCE_W'(signed'(fill.step_seg_delta[s]));
      end
      if (fill.step_wr[s] && fill.step_eop[s]) begin
        job_end[JOB_W'(wr_job[s])]  <= wr_pos[s] + SEQUENCE_W'(fill.step_spill[s]);
        job_last[JOB_W'(wr_job[s])] <= fill.step_last[s];
        job_err[JOB_W'(wr_job[s])]  <= fill.step_err[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_q          <= '0;
      job_visible_q <= '0;
      job_full_q    <= '0;
    end else begin
      wr_q          <= wr_q + SEQUENCE_W'(wr_n);
      job_visible_q <= fill.step_job_next;
      for (int i = 0; i < PAIRS; i++) begin
        if (fill.alloc_valid[i]) job_full_q[JOB_W'(fill.job_tail+(JOB_W+1)'(i))] <= 1'b0;
      end
      for (int s = 0; s < READ_SEGS; s++) begin
        if (fill.step_wr[s] && fill.step_eop[s]) job_full_q[JOB_W'(wr_job[s])] <= 1'b1;
      end
    end
  end

  // WINDOW READ
  // Window job k is the k-th job from the plan's head.
  logic [WINDOW_JOBS-1:0][JOB_W-1:0] win_job;

  assign window.visible = job_visible_q;
  assign window.wr      = wr_q;

  always_comb begin
    for (int k = 0; k < WINDOW_JOBS; k++) begin
      win_job[k] = JOB_W'(window.head + (JOB_W + 1)'(k));
      window.full[k] = job_full_q[win_job[k]];
      window.shift[k] = (job_shift[win_job[k]] != '0);
      window.start[k] = job_start[win_job[k]];
      window.base[k] = job_base[win_job[k]];
      window.bound[k] = REMAINING_W'(job_end[win_job[k]]);
    end
  end

  // PLAN READ
  always_comb begin
    for (int s = 0; s < EGRESS_SEGS; s++) begin
      plan.pair[s] = {store_q[plan.seg[s]+STORE_ADDR_W'(1)], store_q[plan.seg[s]]};
      plan.shift[s] = job_shift[plan.job[s]];
      plan.hlen_new[s] = job_hlen_new[plan.job[s]];
      plan.hdr[s] = '0;
      for (int c = 0; c < CHUNKS; c++) begin
        if (plan.chunk[s] == SEQUENCE_W'(c))
          plan.hdr[s] = job_hdr[plan.job[s]][c*SEGMENT_W+:SEGMENT_W];
      end
      plan.last_bytes[s] = job_last[plan.job[s]];
      plan.err[s] = job_err[plan.job[s]];
      plan.tag[s] = job_tag[plan.job[s]];
    end
  end

endmodule
