// Pairs header records with buffer packets by ID and passes on the kept segments.
module ppu_dprs_pair
  import ppu_pkg::*;
#(
    parameter int READ_SEGS = RD_SEGS,
    parameter int SEGMENT_BYTES = SEG_BYTES,
    parameter int HEADER_BYTES = PHV_BYTES,
    parameter int OFFSET_W = OFF_W,
    parameter int HEADER_LEN_W = HLEN_W,
    parameter int PAIRS = 3,  // buffer packets paired a cycle
    parameter int RECORDS = 8,  // record queue depth
    parameter int STORE = 32,  // segment store depth
    parameter int JOBS = 16,
    parameter int SEQUENCE_W = 16,  // segment sequence number
    localparam int BYTE_COUNT_W = $clog2(SEGMENT_BYTES + 1),
    localparam int SHIFT_W = $clog2(SEGMENT_BYTES),
    localparam int DELTA_W = ((OFFSET_W > HEADER_LEN_W) ? OFFSET_W : HEADER_LEN_W) + 1,
    localparam int SEGMENT_DELTA_W = DELTA_W - SHIFT_W,
    localparam int JOB_W = $clog2(JOBS),
    localparam int GROUP_W = $clog2(PAIRS + 1)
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

    // HEADER RECORDS
    input  logic [1:0]                     rec_valid,
    input  logic [1:0][          ID_W-1:0] rec_id,
    input  logic [1:0][        PORT_W-1:0] rec_port,
    input  logic [1:0]                     rec_drop,
    input  logic [1:0]                     rec_err,       // any deparse error
    input  logic [1:0]                     rec_bank,
    input  logic [1:0][      OFFSET_W-1:0] rec_hlen_old,
    input  logic [1:0][  HEADER_LEN_W-1:0] rec_hlen_new,
    input  logic [1:0][HEADER_BYTES*8-1:0] rec_hdr,
    output logic                           rec_ready,

    // ROOM BEHIND
    input logic [SEQUENCE_W-1:0] store_wr,
    input logic [SEQUENCE_W-1:0] store_rd,
    input logic [JOB_W:0] job_rel,

    // JOB ALLOCATION
    output logic [  JOB_W:0] job_tail,
    output logic [PAIRS-1:0] alloc_valid,

    // JOB FILL, A CYCLE AFTER ALLOCATION
    output logic [PAIRS-1:0]                     fill_valid,
    output logic [PAIRS-1:0][         JOB_W-1:0] fill_job,
    output logic [PAIRS-1:0][        PORT_W-1:0] fill_port,
    output logic [PAIRS-1:0]                     fill_bank,
    output logic [PAIRS-1:0][  HEADER_LEN_W-1:0] fill_hlen_new,
    output logic [PAIRS-1:0][       SHIFT_W-1:0] fill_shift,
    output logic [PAIRS-1:0][HEADER_BYTES*8-1:0] fill_hdr,

    // STEP INTO THE SEGMENT STORE
    output logic [READ_SEGS-1:0] step_wr,
    output logic [READ_SEGS-1:0] step_new,
    output logic [READ_SEGS-1:0] step_eop,
    output logic [READ_SEGS-1:0][GROUP_W-1:0] step_job,  // kept SOPs of the step up to here
    output logic [READ_SEGS-1:0] step_gt,
    output logic [READ_SEGS-1:0][BYTE_COUNT_W-1:0] step_last,
    output logic [READ_SEGS-1:0] step_err,
    output logic [READ_SEGS-1:0][SEGMENT_DELTA_W-1:0] step_qd,
    output logic [READ_SEGS*SEGMENT_BYTES*8-1:0] step_data,
    output logic [JOB_W:0] step_jt,
    output logic [JOB_W:0] step_jv,

    // EVENTS
    output logic                    ev_mismatch,
    output logic [1:0][GROUP_W-1:0] ev_discard    // matched records discarded, per bank
);

  localparam int BEAT_QUEUE_DEPTH = 2;
  localparam int RECORD_PTR_W = $clog2(RECORDS);
  localparam int RECORD_COUNT_W = $clog2(RECORDS + 1);
  localparam int RANK_W = $clog2(READ_SEGS + 1);
  localparam int STORE_W = $clog2(STORE + 1);

  function automatic logic [RECORD_PTR_W-1:0] rec_add(logic [RECORD_PTR_W-1:0] ptr, int step);
    int sum;
    sum = int'(ptr) + step;
    if (sum >= RECORDS) sum -= RECORDS;
    return RECORD_PTR_W'(sum);
  endfunction

  // BEAT QUEUE
  logic [BEAT_QUEUE_DEPTH-1:0][                READ_SEGS-1:0]                   bq_valid;
  logic [BEAT_QUEUE_DEPTH-1:0][                READ_SEGS-1:0]                   bq_sop;
  logic [BEAT_QUEUE_DEPTH-1:0][                READ_SEGS-1:0]                   bq_eop;
  logic [BEAT_QUEUE_DEPTH-1:0][                READ_SEGS-1:0][BYTE_COUNT_W-1:0] bq_bytes;
  logic [BEAT_QUEUE_DEPTH-1:0][                READ_SEGS-1:0]                   bq_err;
  logic [BEAT_QUEUE_DEPTH-1:0][                READ_SEGS-1:0][        ID_W-1:0] bq_id;
  logic [BEAT_QUEUE_DEPTH-1:0][READ_SEGS*SEGMENT_BYTES*8-1:0]                   bq_data;
  logic                                                                         bq_wp;
  logic                                                                         bq_rp;
  logic [                 1:0]                                                  bq_count;
  logic                                                                         bq_push;
  logic                                                                         bq_pop;
  logic [                 1:0]                                                  bq_count_next;
  logic                                                                         pbr_ready_q;

  assign pbr_ready     = pbr_ready_q;
  assign bq_push       = pbr_ready_q && (|pbr_valid);
  assign bq_count_next = bq_count + 2'(bq_push) - 2'(bq_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bq_wp       <= 1'b0;
      bq_rp       <= 1'b0;
      bq_count    <= '0;
      pbr_ready_q <= 1'b0;
    end else begin
      bq_count    <= bq_count_next;
      pbr_ready_q <= (bq_count_next < 2'(BEAT_QUEUE_DEPTH));
      if (bq_push) bq_wp <= ~bq_wp;
      if (bq_pop) bq_rp <= ~bq_rp;
    end
  end

  always_ff @(posedge clk) begin
    if (bq_push) begin
      bq_valid[bq_wp] <= pbr_valid;
      bq_sop[bq_wp]   <= pbr_sop;
      bq_eop[bq_wp]   <= pbr_eop;
      bq_bytes[bq_wp] <= pbr_bytes;
      bq_err[bq_wp]   <= pbr_err;
      bq_id[bq_wp]    <= pbr_id;
      bq_data[bq_wp]  <= pbr_data;
    end
  end

  // RECORD QUEUE
  // The payload offset and the new header length are reduced at the write to
  // the body shift (qd segments and r bytes), so the pairing cycle has no
  // subtract on them.
  logic [           ID_W-1:0]                     rq_id         [RECORDS];
  logic [         PORT_W-1:0]                     rq_port       [RECORDS];
  logic                                           rq_keep       [RECORDS];
  logic                                           rq_bank       [RECORDS];
  logic [   HEADER_LEN_W-1:0]                     rq_hlen_new   [RECORDS];
  logic [        SHIFT_W-1:0]                     rq_shift      [RECORDS];
  logic [SEGMENT_DELTA_W-1:0]                     rq_qd         [RECORDS];
  logic [        RECORDS-1:0][HEADER_BYTES*8-1:0] rq_hdr;
  logic [   RECORD_PTR_W-1:0]                     rq_wp;
  logic [   RECORD_PTR_W-1:0]                     rq_rp;
  logic [ RECORD_COUNT_W-1:0]                     rq_count;
  logic                                           rq_push;
  logic [                1:0]                     rq_push_n;
  logic [        GROUP_W-1:0]                     rq_pop_n;
  logic [ RECORD_COUNT_W-1:0]                     rq_count_next;
  logic                                           rec_ready_q;
  logic [                1:0][       DELTA_W-1:0] rec_delta;

  assign rec_ready     = rec_ready_q;
  assign rq_push       = rec_ready_q && rec_valid[0];
  assign rq_push_n     = rq_push ? (rec_valid[1] ? 2'd2 : 2'd1) : 2'd0;
  assign rq_count_next = rq_count + RECORD_COUNT_W'(rq_push_n) - RECORD_COUNT_W'(rq_pop_n);

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      rec_delta[i] = DELTA_W'(rec_hlen_old[i]) - DELTA_W'(rec_hlen_new[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rq_wp       <= '0;
      rq_rp       <= '0;
      rq_count    <= '0;
      rec_ready_q <= 1'b0;
    end else begin
      rq_count    <= rq_count_next;
      rec_ready_q <= (rq_count_next <= RECORD_COUNT_W'(RECORDS - 2));
      rq_wp       <= rec_add(rq_wp, int'(rq_push_n));
      rq_rp       <= rec_add(rq_rp, int'(rq_pop_n));
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      if (rq_push && (i == 0 || rec_valid[1])) begin
        rq_id[rec_add(rq_wp, i)]       <= rec_id[i];
        rq_port[rec_add(rq_wp, i)]     <= rec_port[i];
        rq_keep[rec_add(rq_wp, i)]     <= !(rec_drop[i] || rec_err[i]);
        rq_bank[rec_add(rq_wp, i)]     <= rec_bank[i];
        rq_hlen_new[rec_add(rq_wp, i)] <= rec_hlen_new[i];
        rq_shift[rec_add(rq_wp, i)]    <= rec_delta[i][SHIFT_W-1:0];
        rq_qd[rec_add(rq_wp, i)]       <= rec_delta[i][DELTA_W-1:SHIFT_W];
        rq_hdr[rec_add(rq_wp, i)]      <= rec_hdr[i];
      end
    end
  end

  // ROOM
  logic [       JOB_W:0] job_tail_q;
  logic [       JOB_W:0] job_used;
  logic [SEQUENCE_W-1:0] store_used;
  logic [   STORE_W+1:0] store_busy;
  logic [    RANK_W-1:0] step_pending;
  logic                  room_ok;

  always_comb begin
    step_pending = '0;
    for (int s = 0; s < READ_SEGS; s++) step_pending += RANK_W'(step_wr[s]);
    job_used   = job_tail_q - job_rel;
    store_used = store_wr - store_rd;
    // The read pointer can run ahead of the writes while a packet's skipped
    // bytes are still arriving, so a negative distance means an empty store.
    if (store_used[SEQUENCE_W-1]) begin
      store_busy = '0;
    end else if (store_used > SEQUENCE_W'(STORE)) begin
      store_busy = (STORE_W + 2)'(STORE);
    end else begin
      store_busy = (STORE_W + 2)'(store_used);
    end
    store_busy = store_busy + (STORE_W + 2)'(step_pending);
    room_ok = (store_busy + (STORE_W+2)'(READ_SEGS) <= (STORE_W+2)'(STORE)) &&
              (int'(job_used) + PAIRS <= JOBS);
  end

  // HEAD BEAT SPLIT INTO PACKETS
  logic [READ_SEGS-1:0]                   done_q;
  logic [READ_SEGS-1:0]                   pend;
  logic [READ_SEGS-1:0]                   pend_sop;
  logic [READ_SEGS-1:0][      RANK_W-1:0] rank;
  logic [READ_SEGS-1:0]                   head_valid;
  logic [READ_SEGS-1:0]                   head_eop;
  logic [READ_SEGS-1:0][BYTE_COUNT_W-1:0] head_bytes;
  logic [READ_SEGS-1:0]                   head_err;
  logic [READ_SEGS-1:0][        ID_W-1:0] head_id;

  always_comb begin
    head_valid = (bq_count != '0) ? bq_valid[bq_rp] : '0;
    head_eop   = bq_eop[bq_rp];
    head_bytes = bq_bytes[bq_rp];
    head_err   = bq_err[bq_rp];
    head_id    = bq_id[bq_rp];
    pend       = head_valid & ~done_q;
    pend_sop   = pend & bq_sop[bq_rp];
    for (int s = 0; s < READ_SEGS; s++) begin
      rank[s] = '0;
      for (int t = 0; t <= s; t++) rank[s] += RANK_W'(pend_sop[t]);
    end
  end

  // PAIRING
  // Group g of the beat is the packet that starts at its g-th pending SOP,
  // group 0 the packet still open from earlier segments. Group g pairs with
  // record g-1 of the queue, and the first group whose IDs differ ends the
  // fast path for this cycle.
  logic [      PAIRS:1][   RECORD_PTR_W-1:0] rec_at;
  logic [      PAIRS:1]                      group_open;
  logic [      PAIRS:1][           ID_W-1:0] group_id;
  logic [      PAIRS:1]                      group_eq;
  logic [      PAIRS:0]                      fast_ok;
  logic [      PAIRS:0][        GROUP_W-1:0] kept_upto;
  logic [     ID_W-1:0]                      id_diff;
  logic                                      slow;
  logic                                      slow_buf;
  logic                                      slow_rec;
  logic                                      open_keep_q;
  logic [  SHIFT_W-1:0]                      open_shift_q;
  logic [      PAIRS:0]                      group_keep;
  logic [      PAIRS:0][        SHIFT_W-1:0] group_shift;
  logic [      PAIRS:0][SEGMENT_DELTA_W-1:0] group_qd;
  logic [  GROUP_W-1:0]                      fast_n;
  logic [READ_SEGS-1:0]                      proc;
  logic [READ_SEGS-1:0]                      keep_seg;

  assign fast_ok[0]     = 1'b1;
  assign kept_upto[0]   = '0;
  assign group_shift[0] = open_shift_q;
  assign group_qd[0]    = '0;

  for (genvar g = 1; g <= PAIRS; g++) begin : g_group
    always_comb begin
      rec_at[g]     = rec_add(rq_rp, g - 1);
      group_open[g] = 1'b0;
      group_id[g]   = '0;
      for (int s = 0; s < READ_SEGS; s++) begin
        if (pend_sop[s] && rank[s] == RANK_W'(g)) begin
          group_open[g] = 1'b1;
          group_id[g]   = head_id[s];
        end
      end
      group_eq[g]    = group_open[g] && (rq_count >= RECORD_COUNT_W'(g)) && (rq_id[rec_at[g]] == group_id[g]);
      group_shift[g] = rq_shift[rec_at[g]];
      group_qd[g] = rq_qd[rec_at[g]];
    end

    assign fast_ok[g]   = fast_ok[g-1] && group_eq[g];
    assign kept_upto[g] = kept_upto[g-1] + GROUP_W'(rq_keep[rec_at[g]]);
  end

  always_comb begin
    fast_n = '0;
    for (int g = 1; g <= PAIRS; g++) fast_n += GROUP_W'(fast_ok[g]);

    // Resynchronisation on the first group only
    id_diff       = rq_id[rec_at[1]] - group_id[1];
    slow          = group_open[1] && (rq_count != '0) && !group_eq[1];
    slow_buf      = slow && !id_diff[ID_W-1];
    slow_rec      = slow && id_diff[ID_W-1];
    group_keep[0] = open_keep_q;
    for (int g = 1; g <= PAIRS; g++) group_keep[g] = rq_keep[rec_at[g]];
    if (slow_buf) group_keep[1] = 1'b0;

    for (int s = 0; s < READ_SEGS; s++) begin
      proc[s] = 1'b0;
      if (rank[s] == '0) begin
        proc[s] = 1'b1;
      end else if (int'(rank[s]) <= PAIRS) begin
        proc[s] = fast_ok[GROUP_W'(rank[s])] || (slow_buf && rank[s] == RANK_W'(1));
      end
      proc[s]     = proc[s] && pend[s] && room_ok;
      keep_seg[s] = 1'b0;
      if (int'(rank[s]) <= PAIRS) keep_seg[s] = proc[s] && group_keep[GROUP_W'(rank[s])];
    end
  end

  // RECORD POPS AND DISCARD EVENTS
  logic [GROUP_W-1:0]              alloc_n;
  logic                            any_group;
  logic [GROUP_W-1:0]              last_group;
  logic [        1:0][GROUP_W-1:0] discard_n;

  always_comb begin
    rq_pop_n   = '0;
    alloc_n    = '0;
    discard_n  = '0;
    last_group = '0;
    if (room_ok) begin
      if (slow_rec) begin
        rq_pop_n = GROUP_W'(1);
        discard_n[rq_bank[rec_at[1]]] = GROUP_W'(1);
      end else if (slow_buf) begin
        last_group = GROUP_W'(1);
      end else begin
        rq_pop_n   = fast_n;
        alloc_n    = kept_upto[fast_n];
        last_group = fast_n;
        for (int g = 1; g <= PAIRS; g++) begin
          if (fast_ok[g] && !group_keep[g]) begin
            discard_n[rq_bank[rec_at[g]]] += GROUP_W'(1);
          end
        end
      end
    end
    any_group = (last_group != '0);
  end

  // JOB ALLOCATION
  logic [PAIRS-1:0][RECORD_PTR_W-1:0] alloc_rec;

  always_comb begin
    for (int i = 0; i < PAIRS; i++) begin
      alloc_valid[i] = (GROUP_W'(i) < alloc_n);
      alloc_rec[i]   = '0;
      for (int g = 1; g <= PAIRS; g++) begin
        if (group_keep[g] && kept_upto[g] == GROUP_W'(i + 1)) alloc_rec[i] = rec_at[g];
      end
    end
  end

  assign job_tail = job_tail_q;

  // JOB FILL
  // A job takes its record fields one cycle after its allocation, read from
  // the record queue by a registered slot index, to keep the wide writes off
  // the pairing decision. The slot still holds the record then, because a
  // push that its pop allows is written one cycle later.
  logic [PAIRS-1:0]                   fill_valid_q;
  logic [PAIRS-1:0][RECORD_PTR_W-1:0] fill_rec_q;
  logic [PAIRS-1:0][       JOB_W-1:0] fill_job_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_q <= '0;
    end else begin
      fill_valid_q <= alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    fill_rec_q <= alloc_rec;
    for (int i = 0; i < PAIRS; i++) fill_job_q[i] <= JOB_W'(job_tail_q + (JOB_W + 1)'(i));
  end

  always_comb begin
    fill_valid = fill_valid_q;
    fill_job   = fill_job_q;
    for (int i = 0; i < PAIRS; i++) begin
      fill_port[i]     = rq_port[fill_rec_q[i]];
      fill_bank[i]     = rq_bank[fill_rec_q[i]];
      fill_hlen_new[i] = rq_hlen_new[fill_rec_q[i]];
      fill_shift[i]    = rq_shift[fill_rec_q[i]];
      fill_hdr[i]      = rq_hdr[fill_rec_q[i]];
    end
  end

  // HEAD BEAT PROGRESS
  logic [READ_SEGS-1:0] done_next;

  always_comb begin
    done_next = done_q | proc;
    bq_pop    = (bq_count != '0) && ((done_next & head_valid) == head_valid);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q       <= '0;
      job_tail_q   <= '0;
      open_keep_q  <= 1'b0;
      open_shift_q <= '0;
    end else begin
      done_q     <= bq_pop ? '0 : done_next;
      job_tail_q <= job_tail_q + (JOB_W + 1)'(alloc_n);
      if (any_group) begin
        open_keep_q  <= group_keep[last_group];
        open_shift_q <= group_shift[last_group];
      end
    end
  end

  // STEP REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_wr     <= '0;
      step_jt     <= '0;
      step_jv     <= '0;
      ev_mismatch <= 1'b0;
      ev_discard  <= '0;
    end else begin
      step_wr     <= keep_seg;
      step_jt     <= job_tail_q;
      step_jv     <= job_tail_q + (JOB_W + 1)'(alloc_n);
      ev_mismatch <= room_ok && slow;
      ev_discard  <= discard_n;
    end
  end

  logic [READ_SEGS-1:0][SHIFT_W-1:0] seg_shift;
  logic [READ_SEGS-1:0][BYTE_COUNT_W-1:0] seg_last;
  logic [READ_SEGS-1:0][GROUP_W-1:0] seg_job;
  logic [READ_SEGS-1:0][SEGMENT_DELTA_W-1:0] seg_qd;
  logic [READ_SEGS-1:0][BYTE_COUNT_W-1:0] seg_tail;

  // Bytes of the packet's last egress segment, from its bytes at EOP and the
  // shift of its group
  always_comb begin
    for (int s = 0; s < READ_SEGS; s++) begin
      seg_shift[s] = '0;
      seg_job[s]   = '0;
      seg_qd[s]    = '0;
      if (int'(rank[s]) <= PAIRS) begin
        seg_shift[s] = group_shift[GROUP_W'(rank[s])];
        seg_job[s]   = kept_upto[GROUP_W'(rank[s])];
        seg_qd[s]    = group_qd[GROUP_W'(rank[s])];
      end
      seg_tail[s] = head_bytes[s] - BYTE_COUNT_W'(seg_shift[s]) - BYTE_COUNT_W'(1);
      seg_last[s] = BYTE_COUNT_W'(seg_tail[s][SHIFT_W-1:0]) + BYTE_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    step_data <= bq_data[bq_rp];
    step_new  <= keep_seg & pend_sop;
    step_eop  <= head_eop;
    step_err  <= head_err;
    step_job  <= seg_job;
    step_qd   <= seg_qd;
    step_last <= seg_last;
    for (int s = 0; s < READ_SEGS; s++) begin
      step_gt[s] <= (head_bytes[s] > BYTE_COUNT_W'(seg_shift[s]));
    end
  end

endmodule
