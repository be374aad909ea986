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
    parameter int PAIRS = 3,
    parameter int RECORDS = 8,
    parameter int STORE = 32,
    parameter int JOBS = 16,
    parameter int SEQUENCE_W = 16,
    parameter int COUNT_W = 20,  // packets between lane entry and pairing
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
    output logic     [                EGRESS_SEGS-1:0][            15:0] tx_ptp_sum,
    input  logic                                                         tx_ready,

    // EVENTS
    output logic [   EGRESS_COUNT_W-1:0] pkts_out,
    output logic                         mismatch,
    output logic [         FINISH_W-1:0] finished,   // packets sent or discarded
    output logic [                  7:0] jobs_made,  // kept packets paired, wrapping
    output logic [                  7:0] jobs_sent,  // kept packets sent, wrapping
    output logic [$clog2(PAIRS + 1)-1:0] drops,
    output logic [$clog2(PAIRS + 1)-1:0] dp_err
);

  localparam int SHIFT_W = $clog2(SEGMENT_BYTES);
  localparam int DELTA_W = ((OFFSET_W > HEADER_LEN_W) ? OFFSET_W : HEADER_LEN_W) + 1;
  localparam int SEGMENT_DELTA_W = DELTA_W - SHIFT_W;
  localparam int JOB_W = $clog2(JOBS);
  localparam int STORE_ADDR_W = $clog2(STORE);
  localparam int GROUP_W = $clog2(PAIRS + 1);
  localparam int RANK_W = $clog2(READ_SEGS + 1);
  localparam int CHUNKS = HEADER_BYTES / SEGMENT_BYTES;  // egress segments a header region can fill
  localparam int SEGMENT_W = SEGMENT_BYTES * 8;

  // PAIRING AND INPUT SPLIT
  logic [SEQUENCE_W-1:0] wr_q;  // segments written to the store
  logic [SEQUENCE_W-1:0] release_seg_q;  // oldest segment still needed
  logic [JOB_W:0] release_job_q;  // oldest job still needed
  logic [JOB_W:0] job_tail;
  logic [PAIRS-1:0] alloc_valid;
  logic [PAIRS-1:0] fill_valid;
  logic [PAIRS-1:0][JOB_W-1:0] fill_job;
  logic [PAIRS-1:0][TAG_W-1:0] fill_tag;
  logic [PAIRS-1:0][HEADER_LEN_W-1:0] fill_hlen_new;
  logic [PAIRS-1:0][SHIFT_W-1:0] fill_shift;
  logic [PAIRS-1:0][HEADER_BYTES*8-1:0] fill_hdr;
  logic [READ_SEGS-1:0] step_wr;
  logic [READ_SEGS-1:0] step_new;
  logic [READ_SEGS-1:0] step_eop;
  logic [READ_SEGS-1:0][GROUP_W-1:0] step_job;
  logic [READ_SEGS-1:0] step_spill;
  logic [READ_SEGS-1:0][BYTE_COUNT_W-1:0] step_last;
  logic [READ_SEGS-1:0] step_err;
  logic [READ_SEGS-1:0][SEGMENT_DELTA_W-1:0] step_seg_delta;
  logic [READ_SEGS*SEGMENT_BYTES*8-1:0] step_data;
  logic [JOB_W:0] step_job_tail;
  logic [JOB_W:0] step_job_next;
  logic ev_mismatch;
  logic [GROUP_W-1:0] ev_finish;

  // The PTP job of a packet travels with its port
  logic [1:0][TAG_W-1:0] rec_tag;
  assign rec_tag = {rec_ptp[1], rec_port[1], rec_ptp[0], rec_port[0]};

  ppu_dprs_pair #(
      .READ_SEGS(READ_SEGS), .SEGMENT_BYTES(SEGMENT_BYTES), .HEADER_BYTES(HEADER_BYTES),
      .OFFSET_W(OFFSET_W), .HEADER_LEN_W(HEADER_LEN_W), .PAIRS(PAIRS), .RECORDS(RECORDS),
      .STORE(STORE), .JOBS(JOBS), .SEQUENCE_W(SEQUENCE_W), .COUNT_W(COUNT_W), .TAG_W(TAG_W)
  ) u_pair (
      .clk           (clk),
      .rst_n         (rst_n),
      .pbr_valid     (pbr_valid),
      .pbr_sop       (pbr_sop),
      .pbr_eop       (pbr_eop),
      .pbr_bytes     (pbr_bytes),
      .pbr_err       (pbr_err),
      .pbr_id        (pbr_id),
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
      .rec_hlen_old  (rec_hlen_old),
      .rec_hlen_new  (rec_hlen_new),
      .rec_hdr       (rec_hdr),
      .rec_ready     (rec_ready),
      .store_wr      (wr_q),
      .store_rd      (release_seg_q),
      .job_release   (release_job_q),
      .job_tail      (job_tail),
      .alloc_valid   (alloc_valid),
      .fill_valid    (fill_valid),
      .fill_job      (fill_job),
      .fill_port     (fill_tag),
      .fill_hlen_new (fill_hlen_new),
      .fill_shift    (fill_shift),
      .fill_hdr      (fill_hdr),
      .step_wr       (step_wr),
      .step_new      (step_new),
      .step_eop      (step_eop),
      .step_job      (step_job),
      .step_spill    (step_spill),
      .step_last     (step_last),
      .step_err      (step_err),
      .step_seg_delta(step_seg_delta),
      .step_data     (step_data),
      .step_job_tail (step_job_tail),
      .step_job_next (step_job_next),
      .ev_mismatch   (ev_mismatch),
      .ev_finish     (ev_finish),
      .ev_drops      (drops),
      .ev_dp_err     (dp_err)
  );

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

  // Step write positions
  logic [READ_SEGS-1:0][SEQUENCE_W-1:0] wr_pos;
  logic [READ_SEGS-1:0][JOB_W:0] wr_job;
  logic [RANK_W-1:0] wr_n;

  always_comb begin
    wr_n = '0;
    for (int s = 0; s < READ_SEGS; s++) begin
      wr_pos[s] = wr_q + SEQUENCE_W'(wr_n);
      wr_job[s] = step_job_tail + (JOB_W + 1)'(step_job[s]) - (JOB_W + 1)'(1);
      wr_n += RANK_W'(step_wr[s]);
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
        store_sel[e][s] = step_wr[s] && (wr_pos[s][STORE_ADDR_W-1:0] == STORE_ADDR_W'(e));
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
      if (step_wr[s]) store_data_q[s] <= step_data[s*SEGMENT_W+:SEGMENT_W];
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < STORE; e++) begin
      for (int s = 0; s < READ_SEGS; s++) begin
        if (store_sel_q[e][s]) store_q[e] <= store_data_q[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < PAIRS; i++) begin
      if (fill_valid[i]) begin
        job_tag[fill_job[i]]      <= fill_tag[i];
        job_hlen_new[fill_job[i]] <= fill_hlen_new[i];
        job_shift[fill_job[i]]    <= fill_shift[i];
        job_hdr[fill_job[i]]      <= fill_hdr[i];
      end
    end
    for (int s = 0; s < READ_SEGS; s++) begin
      if (step_wr[s] && step_new[s]) begin
        job_base[JOB_W'(wr_job[s])]  <= wr_pos[s];
        job_start[JOB_W'(wr_job[s])] <= wr_pos[s] + SEQUENCE_W'(signed'(step_seg_delta[s]));
      end
      if (step_wr[s] && step_eop[s]) begin
        job_end[JOB_W'(wr_job[s])]  <= wr_pos[s] + SEQUENCE_W'(step_spill[s]);
        job_last[JOB_W'(wr_job[s])] <= step_last[s];
        job_err[JOB_W'(wr_job[s])]  <= step_err[s];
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
      job_visible_q <= step_job_next;
      for (int i = 0; i < PAIRS; i++) begin
        if (alloc_valid[i]) job_full_q[JOB_W'(job_tail+(JOB_W+1)'(i))] <= 1'b0;
      end
      for (int s = 0; s < READ_SEGS; s++) begin
        if (step_wr[s] && step_eop[s]) job_full_q[JOB_W'(wr_job[s])] <= 1'b1;
      end
    end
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

  logic advance;
  logic [JOB_W:0] head_q;
  logic started_q;
  logic [SEQUENCE_W-1:0] chunk_q;
  logic [SEQUENCE_W-1:0] seg_q;
  logic [SEQUENCE_W-1:0] win_wr_q;

  logic [JOB_W:0] visible_n;
  logic [WINDOW_JOBS-1:0][JOB_W-1:0] win_job;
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

  always_comb begin
    visible_n = job_visible_q - head_q;
    for (int k = 0; k < WINDOW_JOBS; k++) begin
      win_job[k] = JOB_W'(head_q + (JOB_W + 1)'(k));
      win_present[k] = (visible_n > (JOB_W + 1)'(k));
      win_full[k] = job_full_q[win_job[k]];
      win_shift[k] = (job_shift[win_job[k]] != '0);
      win_start[k] = job_start[win_job[k]];
      win_base[k] = job_base[win_job[k]];
      win_end[k] = REMAINING_W'(job_end[win_job[k]]);
      // An open job sends only chunks whose segments are written, and a
      // shifted chunk also reads the segment after its own.
      if (win_full[k]) begin
        win_limit[k] = win_end[k] - REMAINING_W'(win_start[k]);
      end else begin
        win_limit[k] = REMAINING_W'(wr_q) + ~REMAINING_W'(win_start[k]) + REMAINING_W'(!win_shift[k]);
      end
      win_above[k] = above(win_limit[k]);
    end

    // Chunks left of the head job after those already sent
    if (!started_q) begin
      head_remaining = win_limit[0];
    end else if (win_full[0]) begin
      head_remaining = win_end[0] - REMAINING_W'(seg_q);
    end else begin
      head_remaining = REMAINING_W'(wr_q) + ~REMAINING_W'(seg_q) + REMAINING_W'(!win_shift[0]);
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
      win_wr_q <= wr_q;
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

  // STORE READ AND FUNNEL
  logic [EGRESS_SEGS-1:0][   SEGMENT_W-1:0] body;
  logic [EGRESS_SEGS-1:0][   SEGMENT_W-1:0] head_bytes;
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
        .pair ({store_q[plan_seg[s]+STORE_ADDR_W'(1)], store_q[plan_seg[s]]}),
        .shift(job_shift[plan_job[s]]),
        .seg  (body[s])
    );
  end

  always_comb begin
    for (int s = 0; s < EGRESS_SEGS; s++) begin
      low_chunk[s] = (plan_chunk[s] < SEQUENCE_W'(CHUNKS));
      chunk_base[s] = (HEADER_LEN_W + 1)'(plan_chunk[s][$clog2(CHUNKS+1)-1:0]) *
          (HEADER_LEN_W + 1)'(SEGMENT_BYTES);
      head_left[s] = (HEADER_LEN_W + 1)'(job_hlen_new[plan_job[s]]) - chunk_base[s];
      head_bytes[s] = '0;
      head_n[s] = '0;
      for (int c = 0; c < CHUNKS; c++) begin
        if (low_chunk[s] && plan_chunk[s] == SEQUENCE_W'(c))
          head_bytes[s] = job_hdr[plan_job[s]][c*SEGMENT_W+:SEGMENT_W];
      end
      if (low_chunk[s] && !head_left[s][HEADER_LEN_W]) begin
        head_n[s] = (head_left[s] >= (HEADER_LEN_W + 1)'(SEGMENT_BYTES)) ? BYTE_COUNT_W'(SEGMENT_BYTES) : BYTE_COUNT_W'(head_left[s]);
      end
      if (!plan_last[s]) begin
        data_n[s] = BYTE_COUNT_W'(SEGMENT_BYTES);
      end else if (plan_blank[s]) begin
        data_n[s] = '0;
      end else begin
        data_n[s] = job_last[plan_job[s]];
      end
      out_bytes[s] = data_n[s];
      if (plan_last[s] && plan_chunk[s] == '0 && data_n[s] < BYTE_COUNT_W'(MIN_BYTES))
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
      funnel_valid <= plan_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      funnel_body   <= body;
      funnel_head   <= head_bytes;
      funnel_head_n <= head_n;
      funnel_data_n <= data_n;
      funnel_bytes  <= out_bytes;
      for (int s = 0; s < EGRESS_SEGS; s++) begin
        funnel_sop[s]  <= (plan_chunk[s] == '0);
        funnel_eop[s]  <= plan_last[s];
        funnel_err[s]  <= plan_last[s] && job_err[plan_job[s]];
        funnel_port[s] <= job_tag[plan_job[s]][PORT_W-1:0];
        funnel_ptp[s]  <= job_tag[plan_job[s]][TAG_W-1:PORT_W];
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
    logic [EGRESS_SEGS-1:0][15:0]             ptp_sum;
  } beat_t;

  // PTP WIRE OFFSET
  // Each SOP's base takes the wire time of the bytes ahead of it in the beat,
  // 24 bytes of overhead included for every packet that ends there, so the
  // egress register is left with only the time of the take.
  localparam int AHEAD_W = $clog2(EGRESS_SEGS * (SEGMENT_BYTES + 24) + 1);
  localparam int PRODUCT_W = AHEAD_W + PTP_BT_W;

  function automatic logic [15:0] word_sum(logic [TS_W-1:0] value);
    logic [17:0] total;
    logic [16:0] once;
    total = 18'(value[15:0]) + 18'(value[31:16]) + 18'(value[47:32]) + 18'(value[63:48]);
    once  = 17'(total[15:0]) + 17'(total[17:16]);
    return once[15:0] + 16'(once[16]);
  endfunction

  logic [EGRESS_SEGS-1:0][  AHEAD_W-1:0] plan_ahead;
  logic [EGRESS_SEGS-1:0][  AHEAD_W-1:0] wire_ahead;
  logic [EGRESS_SEGS-1:0][PRODUCT_W-1:0] wire_time;
  logic [EGRESS_SEGS-1:0][     TS_W-1:0] wire_base;

  // The bytes ahead are counted from the plan and registered with the
  // funnel, to keep the count off the multiply and the base add.
  always_comb begin
    automatic logic [AHEAD_W-1:0] ahead = '0;
    for (int s = 0; s < EGRESS_SEGS; s++) begin
      plan_ahead[s] = ahead;
      if (plan_valid[s]) begin
        ahead += plan_last[s] ? AHEAD_W'(out_bytes[s]) + AHEAD_W'(24) : AHEAD_W'(SEGMENT_BYTES);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) wire_ahead <= plan_ahead;
  end

  always_comb begin
    for (int s = 0; s < EGRESS_SEGS; s++) begin
      wire_time[s] = PRODUCT_W'(wire_ahead[s]) * PRODUCT_W'(funnel_ptp[s].byte_time);
      wire_base[s] = funnel_ptp[s].base + TS_W'(wire_time[s] >> 16);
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
      merged.ptp[s].base = wire_base[s];
      merged.ptp[s].en   = funnel_valid[s] && funnel_sop[s] && funnel_ptp[s].en;
      merged.ptp[s].miss = funnel_valid[s] && funnel_sop[s] && funnel_ptp[s].miss;
      merged.ptp_sum[s]  = '0;
    end
  end

  // BEAT REGISTER
  // The word sum of each wire base is taken a cycle after the multiply and
  // the base add, because the three do not fit one cycle.
  logic  beat_valid_q;
  beat_t beat_q;
  beat_t timed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else if (advance) begin
      beat_valid_q <= |funnel_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && (|funnel_valid)) beat_q <= merged;
  end

  always_comb begin
    timed = beat_q;
    for (int s = 0; s < EGRESS_SEGS; s++) timed.ptp_sum[s] = word_sum(beat_q.ptp[s].base);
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
      .ready    (tx_ready)
  );

  always_comb begin
    tx_valid   = skid_valid ? skid_beat.valid : '0;
    tx_sop     = skid_beat.sop;
    tx_eop     = skid_beat.eop;
    tx_bytes   = skid_beat.bytes;
    tx_err     = skid_beat.err;
    tx_port    = skid_beat.port;
    tx_data    = skid_beat.data;
    tx_ptp     = skid_beat.ptp;
    tx_ptp_sum = skid_beat.ptp_sum;
  end

  // EVENT COUNTS
  // A packet finishes when its last segment is taken or when pairing
  // discards its buffer packet. A discard can overtake kept packets still
  // on their way out, so the job counts tell when those have left too.
  logic [7:0] jobs_made_q;
  logic [7:0] jobs_sent_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_made_q <= '0;
      jobs_sent_q <= '0;
    end else begin
      jobs_made_q <= jobs_made_q + 8'($countones(alloc_valid));
      jobs_sent_q <= jobs_sent_q + (tx_ready ? 8'($countones(tx_valid & tx_eop)) : 8'd0);
    end
  end

  assign jobs_made = jobs_made_q;
  assign jobs_sent = jobs_sent_q;

  always_comb begin
    pkts_out = '0;
    finished = FINISH_W'(ev_finish);
    if (tx_ready) begin
      for (int s = 0; s < EGRESS_SEGS; s++) begin
        pkts_out = pkts_out + EGRESS_COUNT_W'(tx_valid[s] && tx_sop[s]);
        finished = finished + FINISH_W'(tx_valid[s] && tx_eop[s]);
      end
    end
    mismatch = ev_mismatch;
  end

endmodule
