// Egress plan of the realigner: job window, plan positions and state, and the plan register.
module ppu_dprs_rlgn_plan
  import ppu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,  // the pipeline behind the plan moves

    ppu_dprs_rlgn_window_if.plan window,
    ppu_dprs_rlgn_plan_if.src    plan
);

  localparam int EGRESS_SEGS = window.EGRESS_SEGS;
  localparam int SEGMENT_BYTES = window.SEGMENT_BYTES;
  localparam int HEADER_BYTES = window.HEADER_BYTES;
  localparam int STORE = window.STORE;
  localparam int JOBS = window.JOBS;
  localparam int SEQUENCE_W = window.SEQUENCE_W;

  localparam int EGRESS_COUNT_W = $clog2(EGRESS_SEGS + 1);
  localparam int JOB_W = $clog2(JOBS);
  localparam int STORE_ADDR_W = $clog2(STORE);
  localparam int CHUNKS = HEADER_BYTES / SEGMENT_BYTES;  // egress segments a header region can fill

  if (plan.EGRESS_SEGS != EGRESS_SEGS || plan.STORE != STORE || plan.JOBS != JOBS ||
      plan.SEQUENCE_W != SEQUENCE_W) begin : g_sizes_differ
    $error("realigner plan interfaces differ in size");
  end

  // EGRESS WINDOW
  // Chunk k of a packet is egress segment k. It takes header bytes from the
  // region and body bytes from store segments start+k and start+k+1, so a
  // packet has one shift for all of its chunks.
  //
  // The plan of a beat works only from registered positions (the head job
  // and the jobs behind it), which the cycle before loads from this window
  // of the job table. The write pointer is copied with the job fields, so a
  // job still open in the copy never sends a chunk past its end.
  //
  // A job in the window has its segments in the store or on their way, so
  // its remaining chunk count lies within a store length and a header
  // region of zero. The counts are taken from the low REMAINING_W bits of the
  // segment numbers, which keeps the subtracts short.
  localparam int WINDOW_JOBS = 2 * EGRESS_SEGS;
  localparam int ABOVE_W = 2 * EGRESS_SEGS + 1;
  localparam int REMAINING_W = $clog2(STORE + CHUNKS + 2) + 1;

  // Bit c is set when a remaining chunk count is above c
  function automatic logic [ABOVE_W-1:0] above(logic [REMAINING_W-1:0] remaining);
    for (int c = 0; c < ABOVE_W; c++) begin
      above[c] = !remaining[REMAINING_W-1] && (remaining > REMAINING_W'(c));
    end
  endfunction

  // Count thermometer of a job once a more of its chunks are sent. Bit i is
  // set when it can send more than i chunks in one beat. A complete job sends
  // at least one, the blank chunk of an empty packet included, and only a
  // complete job that cannot end in this beat sets the top bit.
  function automatic logic [EGRESS_SEGS:0] count_therm(logic full, logic [ABOVE_W-1:0] above_bits,
                                                       int a);
    for (int i = 0; i <= EGRESS_SEGS; i++) count_therm[i] = above_bits[i+a];
    count_therm[0] = count_therm[0] || full;
    count_therm[EGRESS_SEGS] = count_therm[EGRESS_SEGS] && full;
  endfunction

  logic [JOB_W:0] head_q;
  logic started_q;
  logic [SEQUENCE_W-1:0] chunk_q;
  logic [SEQUENCE_W-1:0] seg_q;
  logic [SEQUENCE_W-1:0] win_wr_q;

  logic [JOB_W:0] visible_n;
  logic [WINDOW_JOBS-1:0] win_present;
  logic [WINDOW_JOBS-1:0] win_full;
  logic [WINDOW_JOBS-1:0] win_shift;  // body shift not zero
  logic [WINDOW_JOBS-1:0][SEQUENCE_W-1:0] win_start;
  logic [WINDOW_JOBS-1:0][SEQUENCE_W-1:0] win_base;
  logic [WINDOW_JOBS-1:0][REMAINING_W-1:0] win_end;
  logic [ WINDOW_JOBS-1:0][  REMAINING_W-1:0] win_limit;  // chunks of the packet, or chunks whose segments are in
  logic [WINDOW_JOBS-1:0][ABOVE_W-1:0] win_above;
  logic [REMAINING_W-1:0] head_remaining;
  logic [ABOVE_W-1:0] head_above;

  // The store reads the window at the head
  assign window.head = head_q;
  assign win_full    = window.full;
  assign win_shift   = window.shift;
  assign win_start   = window.start;
  assign win_base    = window.base;
  assign win_end     = window.bound;

  always_comb begin
    visible_n = window.visible - head_q;
    for (int k = 0; k < WINDOW_JOBS; k++) begin
      win_present[k] = (visible_n > (JOB_W + 1)'(k));
      // An open job sends only chunks whose segments are written, and a
      // shifted chunk also reads the segment after its own.
      if (win_full[k]) begin
        win_limit[k] = win_end[k] - REMAINING_W'(win_start[k]);
      end else begin
        win_limit[k] = REMAINING_W'(window.wr) + ~REMAINING_W'(win_start[k]) + REMAINING_W'(!win_shift[k]);
      end
      win_above[k] = above(win_limit[k]);
    end

    // Chunks left of the head job after those already sent
    if (!started_q) begin
      head_remaining = win_limit[0];
    end else if (win_full[0]) begin
      head_remaining = win_end[0] - REMAINING_W'(seg_q);
    end else begin
      head_remaining = REMAINING_W'(window.wr) + ~REMAINING_W'(seg_q) + REMAINING_W'(!win_shift[0]);
    end
    head_above = above(head_remaining);
  end

  // PLAN POSITIONS
  logic [EGRESS_SEGS-1:0] pos_present_q;
  logic [EGRESS_SEGS-1:0] pos_full_q;
  logic [EGRESS_SEGS-1:0] pos_blank_q;
  logic [EGRESS_SEGS-1:0][EGRESS_SEGS:0] pos_count_q;
  logic [EGRESS_SEGS-1:0][SEQUENCE_W-1:0] pos_start_q;
  logic [SEQUENCE_W-1:0] head_base_q;

  // EGRESS PLAN
  // Slots go to the packets in order, and a packet follows only one that
  // ends. Counts and free slots are thermometers, so each step of the chain
  // is a few gates.
  logic [    EGRESS_SEGS:0][EGRESS_SEGS-1:0] left;  // left[j][i]: more than i slots free ahead of position j
  logic [EGRESS_SEGS-1:0] eligible;
  logic [EGRESS_SEGS-1:0] finish;
  logic [EGRESS_SEGS-1:0][EGRESS_SEGS-1:0] count_oh;  // counts below EGRESS_SEGS, one-hot
  logic [EGRESS_SEGS-1:0][EGRESS_SEGS-1:0] take_therm;
  logic [EGRESS_SEGS-1:0][EGRESS_SEGS:0] take_oh;
  logic [EGRESS_SEGS:0] finish_oh;
  logic [EGRESS_COUNT_W-1:0] finish_n;

  always_comb begin
    automatic logic go = 1'b1;
    automatic logic [EGRESS_SEGS-1:0] free = '1;
    finish_n = '0;
    for (int j = 0; j < EGRESS_SEGS; j++) begin
      left[j] = free;
      eligible[j] = go && pos_present_q[j] && pos_count_q[j][0] && (j == 0 || pos_full_q[j]);

      count_oh[j][0] = !pos_count_q[j][0];
      for (int a = 1; a < EGRESS_SEGS; a++) begin
        count_oh[j][a] = pos_count_q[j][a-1] && !pos_count_q[j][a];
      end

      for (int i = 0; i < EGRESS_SEGS; i++) begin
        take_therm[j][i] = eligible[j] && pos_count_q[j][i] && left[j][i];
        free[i] = 1'b0;
        for (int a = 0; i + a < EGRESS_SEGS; a++) begin
          free[i] = free[i] || (count_oh[j][a] && left[j][i+a]);
        end
        if (!eligible[j]) free[i] = left[j][i];
      end

      finish[j]     = eligible[j] && pos_full_q[j] && ((pos_count_q[j] & ~{1'b0, left[j]}) == '0);
      go            = finish[j];
      finish_n      = finish_n + EGRESS_COUNT_W'(finish[j]);

      take_oh[j][0] = !take_therm[j][0];
      for (int a = 1; a < EGRESS_SEGS; a++) take_oh[j][a] = take_therm[j][a-1] && !take_therm[j][a];
      take_oh[j][EGRESS_SEGS] = take_therm[j][EGRESS_SEGS-1];
    end

    left[EGRESS_SEGS] = free;

    finish_oh[0] = !finish[0];
    for (int f = 1; f < EGRESS_SEGS; f++) finish_oh[f] = finish[f-1] && !finish[f];
    finish_oh[EGRESS_SEGS] = finish[EGRESS_SEGS-1];
  end

  // SLOTS
  logic [  EGRESS_SEGS:0][ EGRESS_SEGS-1:0]      own;  // own[s][j]: slot s goes to position j
  logic [EGRESS_SEGS-1:0][ EGRESS_SEGS-1:0][1:0] offset;  // slots of position j ahead of slot s
  logic [ SEQUENCE_W-1:0]                        head_seg;
  logic [  EGRESS_SEGS:0][  SEQUENCE_W-1:0]      chunk_step;
  logic [  EGRESS_SEGS:0][  SEQUENCE_W-1:0]      seg_step;
  logic [EGRESS_SEGS-1:0]                        slot_valid;
  logic [EGRESS_SEGS-1:0][       JOB_W-1:0]      slot_job;
  logic [EGRESS_SEGS-1:0][  SEQUENCE_W-1:0]      slot_chunk;
  logic [EGRESS_SEGS-1:0][STORE_ADDR_W-1:0]      slot_seg;
  logic [EGRESS_SEGS-1:0]                        slot_last;
  logic [EGRESS_SEGS-1:0]                        slot_blank;

  // Chunk and segment after each take are added ahead, off the slot chain
  always_comb begin
    head_seg = started_q ? seg_q : pos_start_q[0];
    for (int a = 0; a <= EGRESS_SEGS; a++) begin
      chunk_step[a] = chunk_q + SEQUENCE_W'(a);
      seg_step[a]   = head_seg + SEQUENCE_W'(a);
    end
  end

  always_comb begin
    automatic logic [1:0] ahead;
    own[EGRESS_SEGS] = '0;
    for (int s = 0; s < EGRESS_SEGS; s++) begin
      for (int j = 0; j < EGRESS_SEGS; j++) begin
        own[s][j] = left[j][EGRESS_SEGS-1-s] && !left[j+1][EGRESS_SEGS-1-s];
      end
    end
    for (int j = 0; j < EGRESS_SEGS; j++) begin
      ahead = '0;
      for (int s = 0; s < EGRESS_SEGS; s++) begin
        offset[s][j] = ahead;
        ahead        = ahead + 2'(own[s][j]);
      end
    end

    for (int s = 0; s < EGRESS_SEGS; s++) begin
      slot_valid[s] = |own[s];
      slot_job[s]   = '0;
      slot_chunk[s] = '0;
      slot_seg[s]   = '0;
      slot_last[s]  = 1'b0;
      slot_blank[s] = 1'b0;
      for (int j = 0; j < EGRESS_SEGS; j++) begin
        if (own[s][j]) begin
          slot_job[s] = JOB_W'(head_q + (JOB_W + 1)'(j));
          if (j == 0) begin
            slot_chunk[s] = chunk_step[s];
            slot_seg[s]   = STORE_ADDR_W'(seg_step[s]);
          end else begin
            slot_chunk[s] = SEQUENCE_W'(offset[s][j]);
            slot_seg[s]   = STORE_ADDR_W'(pos_start_q[j]) + STORE_ADDR_W'(offset[s][j]);
          end
          slot_last[s]  = finish[j] && !own[s+1][j];
          slot_blank[s] = finish[j] && pos_blank_q[j];
        end
      end
    end
  end

  // NEXT POSITIONS
  // The jobs that finish in this beat leave the positions. The new head
  // takes its count after the chunks it sends in this beat.
  logic [  EGRESS_SEGS:0]                 move_oh;
  logic [  EGRESS_SEGS:0]                 head_take_oh;
  logic [EGRESS_SEGS-1:0]                 pos_present;
  logic [EGRESS_SEGS-1:0]                 pos_full;
  logic [EGRESS_SEGS-1:0]                 pos_blank;
  logic [EGRESS_SEGS-1:0][ EGRESS_SEGS:0] pos_count;
  logic [EGRESS_SEGS-1:0][SEQUENCE_W-1:0] pos_start;
  logic [ SEQUENCE_W-1:0]                 head_base;

  always_comb begin
    move_oh      = advance ? finish_oh : (EGRESS_SEGS + 1)'(1);
    head_take_oh = advance ? take_oh[0] : (EGRESS_SEGS + 1)'(1);
    pos_present  = '0;
    pos_full     = '0;
    pos_blank    = '0;
    pos_count    = '0;
    pos_start    = '0;
    head_base    = '0;
    for (int f = 0; f <= EGRESS_SEGS; f++) begin
      if (move_oh[f]) begin
        for (int j = 0; j < EGRESS_SEGS; j++) begin
          pos_present[j] = win_present[f+j];
          pos_full[j] = win_full[f+j];
          pos_start[j] = win_start[f+j];
          pos_count[j] = count_therm(win_full[f+j], win_above[f+j], 0);
          pos_blank[j] = !win_above[f+j][0];
        end
        head_base = win_base[f];
      end
    end

    for (int a = 0; a <= EGRESS_SEGS; a++) begin
      if (move_oh[0] && head_take_oh[a]) begin
        pos_count[0] = count_therm(win_full[0], head_above, a);
        pos_blank[0] = !head_above[a];
      end
    end
    for (int f = 1; f < EGRESS_SEGS; f++) begin
      for (int a = 0; a <= EGRESS_SEGS - f; a++) begin
        if (move_oh[f] && take_oh[f][a]) begin
          pos_count[0] = count_therm(win_full[f], win_above[f], a);
          pos_blank[0] = !win_above[f][a];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pos_present_q <= '0;
      win_wr_q <= '0;
    end else begin
      pos_present_q <= pos_present;
      win_wr_q <= window.wr;
    end
  end

  always_ff @(posedge clk) begin
    pos_full_q  <= pos_full;
    pos_blank_q <= pos_blank;
    pos_count_q <= pos_count;
    pos_start_q <= pos_start;
    head_base_q <= head_base;
  end

  // PLAN STATE
  // Oldest store segment and job that the plan can still read
  logic [SEQUENCE_W-1:0] release_seg_q;
  logic [JOB_W:0] release_job_q;
  logic [SEQUENCE_W-1:0] head_skip;
  logic [SEQUENCE_W-1:0] release_seg_now;

  always_comb begin
    head_skip = head_seg - head_base_q;
    if (!pos_present_q[0]) begin
      release_seg_now = win_wr_q;
    end else if (started_q && !head_skip[SEQUENCE_W-1]) begin
      release_seg_now = head_seg;
    end else begin
      release_seg_now = head_base_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q        <= '0;
      started_q     <= 1'b0;
      chunk_q       <= '0;
      seg_q         <= '0;
      release_seg_q <= '0;
      release_job_q <= '0;
    end else if (advance) begin
      release_seg_q <= release_seg_now;
      release_job_q <= head_q;
      head_q    <= head_q + (JOB_W+1)'(finish_n);
      if (finish_oh[0]) begin
        for (int a = 1; a <= EGRESS_SEGS; a++) begin
          if (take_oh[0][a]) begin
            started_q <= 1'b1;
            chunk_q   <= chunk_step[a];
            seg_q     <= seg_step[a];
          end
        end
      end else begin
        started_q <= 1'b0;
        chunk_q   <= '0;
        for (int f = 1; f < EGRESS_SEGS; f++) begin
          for (int a = 1; a <= EGRESS_SEGS - f; a++) begin
            if (finish_oh[f] && take_oh[f][a]) begin
              started_q <= 1'b1;
              chunk_q   <= SEQUENCE_W'(a);
              seg_q     <= pos_start_q[f] + SEQUENCE_W'(a);
            end
          end
        end
      end
    end
  end

  // PLAN REGISTER
  logic [EGRESS_SEGS-1:0]                   plan_valid;
  logic [EGRESS_SEGS-1:0][       JOB_W-1:0] plan_job;
  logic [EGRESS_SEGS-1:0][  SEQUENCE_W-1:0] plan_chunk;
  logic [EGRESS_SEGS-1:0][STORE_ADDR_W-1:0] plan_seg;
  logic [EGRESS_SEGS-1:0]                   plan_last;
  logic [EGRESS_SEGS-1:0]                   plan_blank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_valid <= '0;
    end else if (advance) begin
      plan_valid <= slot_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      plan_job   <= slot_job;
      plan_chunk <= slot_chunk;
      plan_seg   <= slot_seg;
      plan_last  <= slot_last;
      plan_blank <= slot_blank;
    end
  end

  assign window.release_seg = release_seg_q;
  assign window.release_job = release_job_q;
  assign plan.valid         = plan_valid;
  assign plan.job           = plan_job;
  assign plan.chunk         = plan_chunk;
  assign plan.seg           = plan_seg;
  assign plan.last          = plan_last;
  assign plan.blank         = plan_blank;

endmodule
