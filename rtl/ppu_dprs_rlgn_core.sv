// Realigner datapath with flat ports and scalable segment counts and widths.
module ppu_dprs_rlgn_core
  import ppu_pkg::*;
#(
  parameter int RD        = RD_SEGS,     // buffer read segments a beat
  parameter int EG        = SEGS,        // egress segments a beat
  parameter int SB        = SEG_BYTES,   // bytes a segment
  parameter int HB        = PHV_BYTES,   // header region bytes
  parameter int OW        = OFF_W,
  parameter int NW        = HLEN_W,
  parameter int MIN_BYTES = 60,          // shorter packets are padded
  parameter int PAIRS     = 3,
  parameter int RECS      = 8,
  parameter int STORE     = 32,
  parameter int JOBS      = 16,
  parameter int AW        = 16,
  localparam int CW       = $clog2(SB + 1),
  localparam int EC_W     = $clog2(EG + 1),
  localparam int BD_W     = $clog2(EG + PAIRS + 1)
) (
  input  logic                         clk,
  input  logic                         rst_n,

  // BUFFER READ
  input  logic [RD-1:0]                pbr_valid,
  input  logic [RD-1:0]                pbr_sop,
  input  logic [RD-1:0]                pbr_eop,
  input  logic [RD-1:0][CW-1:0]        pbr_bytes,
  input  logic [RD-1:0]                pbr_err,
  input  logic [RD-1:0][ID_W-1:0]      pbr_id,
  input  logic [RD*SB*8-1:0]           pbr_data,
  output logic                         pbr_ready,

  // HEADER RECORDS
  input  logic [1:0]                   rec_valid,
  input  logic [1:0][ID_W-1:0]         rec_id,
  input  logic [1:0][PORT_W-1:0]       rec_port,
  input  logic [1:0]                   rec_drop,
  input  logic [1:0]                   rec_err,
  input  logic [1:0]                   rec_bank,
  input  logic [1:0][OW-1:0]           rec_hlen_old,
  input  logic [1:0][NW-1:0]           rec_hlen_new,
  input  logic [1:0][HB*8-1:0]         rec_hdr,
  output logic                         rec_ready,

  // EGRESS
  output logic [EG-1:0]                tx_valid,
  output logic [EG-1:0]                tx_sop,
  output logic [EG-1:0]                tx_eop,
  output logic [EG-1:0][CW-1:0]        tx_bytes,
  output logic [EG-1:0]                tx_err,
  output logic [EG-1:0][PORT_W-1:0]    tx_port,
  output logic [EG*SB*8-1:0]           tx_data,
  input  logic                         tx_ready,

  // EVENTS
  output logic [EC_W-1:0]              pkts_out,
  output logic                         mismatch,
  output logic [1:0][BD_W-1:0]         bank_done
);

  localparam int BW      = $clog2(SB);
  localparam int DLW     = ((OW > NW) ? OW : NW) + 1;
  localparam int QW      = DLW - BW;
  localparam int JW      = $clog2(JOBS);
  localparam int DW      = $clog2(STORE);
  localparam int GW      = $clog2(PAIRS + 1);
  localparam int RANK_W  = $clog2(RD + 1);
  localparam int TAKE_W  = $clog2(EG + 2);
  localparam int CHUNKS  = HB / SB;          // egress segments a header region can fill
  localparam int SEG_W_L = SB * 8;

  // PAIRING AND INPUT SPLIT
  logic [AW-1:0]                  wr_q;          // segments written to the store
  logic [AW-1:0]                  rel_seg_q;     // oldest segment still needed
  logic [JW:0]                    rel_job_q;     // oldest job still needed
  logic [JW:0]                    job_tail;
  logic [PAIRS-1:0]               alloc_valid;
  logic [PAIRS-1:0][PORT_W-1:0]   alloc_port;
  logic [PAIRS-1:0]               alloc_bank;
  logic [PAIRS-1:0][NW-1:0]       alloc_hlen_new;
  logic [PAIRS-1:0][BW-1:0]       alloc_shift;
  logic [PAIRS-1:0][HB*8-1:0]     alloc_hdr;
  logic [RD-1:0]                  step_wr;
  logic [RD-1:0]                  step_new;
  logic [RD-1:0]                  step_eop;
  logic [RD-1:0][GW-1:0]          step_job;
  logic [RD-1:0]                  step_gt;
  logic [RD-1:0][CW-1:0]          step_last;
  logic [RD-1:0]                  step_err;
  logic [RD-1:0][QW-1:0]          step_qd;
  logic [RD*SB*8-1:0]             step_data;
  logic [JW:0]                    step_jt;
  logic [JW:0]                    step_jv;
  logic                           ev_mismatch;
  logic [1:0][GW-1:0]             ev_discard;

  ppu_dprs_pair #(
    .RD    (RD),
    .SB    (SB),
    .HB    (HB),
    .OW    (OW),
    .NW    (NW),
    .PAIRS (PAIRS),
    .RECS  (RECS),
    .STORE (STORE),
    .JOBS  (JOBS),
    .AW    (AW)
  ) u_pair (
    .clk            (clk),
    .rst_n          (rst_n),
    .pbr_valid      (pbr_valid),
    .pbr_sop        (pbr_sop),
    .pbr_eop        (pbr_eop),
    .pbr_bytes      (pbr_bytes),
    .pbr_err        (pbr_err),
    .pbr_id         (pbr_id),
    .pbr_data       (pbr_data),
    .pbr_ready      (pbr_ready),
    .rec_valid      (rec_valid),
    .rec_id         (rec_id),
    .rec_port       (rec_port),
    .rec_drop       (rec_drop),
    .rec_err        (rec_err),
    .rec_bank       (rec_bank),
    .rec_hlen_old   (rec_hlen_old),
    .rec_hlen_new   (rec_hlen_new),
    .rec_hdr        (rec_hdr),
    .rec_ready      (rec_ready),
    .store_wr       (wr_q),
    .store_rd       (rel_seg_q),
    .job_rel        (rel_job_q),
    .job_tail       (job_tail),
    .alloc_valid    (alloc_valid),
    .alloc_port     (alloc_port),
    .alloc_bank     (alloc_bank),
    .alloc_hlen_new (alloc_hlen_new),
    .alloc_shift    (alloc_shift),
    .alloc_hdr      (alloc_hdr),
    .step_wr        (step_wr),
    .step_new       (step_new),
    .step_eop       (step_eop),
    .step_job       (step_job),
    .step_gt        (step_gt),
    .step_last      (step_last),
    .step_err       (step_err),
    .step_qd        (step_qd),
    .step_data      (step_data),
    .step_jt        (step_jt),
    .step_jv        (step_jv),
    .ev_mismatch    (ev_mismatch),
    .ev_discard     (ev_discard)
  );

  // SEGMENT STORE AND JOB TABLE
  // Flops, not RAM, because every cycle reads eight segments and four regions
  logic [STORE-1:0][SEG_W_L-1:0] store_q;

  logic [PORT_W-1:0]  job_port [JOBS];
  logic               job_bank [JOBS];
  logic [NW-1:0]      job_hlen_new [JOBS];
  logic [BW-1:0]      job_shift [JOBS];
  logic [JOBS-1:0][HB*8-1:0] job_hdr;
  logic [AW-1:0]      job_base [JOBS];       // first segment of the packet
  logic [AW-1:0]      job_start [JOBS];      // segment under egress chunk 0
  logic [AW-1:0]      job_end [JOBS];        // chunk count bound once the EOP is in
  logic [CW-1:0]      job_last [JOBS];       // bytes of the last chunk
  logic               job_err [JOBS];
  logic [JOBS-1:0]    job_full_q;            // EOP written
  logic [JW:0]        job_vis_q;             // jobs whose first segment is written

  // Step write positions
  logic [RD-1:0][AW-1:0]     wr_pos;
  logic [RD-1:0][JW:0]       wr_job;
  logic [RANK_W-1:0]         wr_n;

  always_comb begin
    wr_n = '0;
    for (int s = 0; s < RD; s++) begin
      wr_pos[s]  = wr_q + AW'(wr_n);
      wr_job[s]  = step_jt + (JW+1)'(step_job[s]) - (JW+1)'(1);
      wr_n      += RANK_W'(step_wr[s]);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < RD; s++) begin
      if (step_wr[s]) store_q[wr_pos[s][DW-1:0]] <= step_data[s*SEG_W_L +: SEG_W_L];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < PAIRS; i++) begin
      if (alloc_valid[i]) begin
        job_port[JW'(job_tail + (JW+1)'(i))]     <= alloc_port[i];
        job_bank[JW'(job_tail + (JW+1)'(i))]     <= alloc_bank[i];
        job_hlen_new[JW'(job_tail + (JW+1)'(i))] <= alloc_hlen_new[i];
        job_shift[JW'(job_tail + (JW+1)'(i))]    <= alloc_shift[i];
        job_hdr[JW'(job_tail + (JW+1)'(i))]      <= alloc_hdr[i];
      end
    end
    for (int s = 0; s < RD; s++) begin
      if (step_wr[s] && step_new[s]) begin
        job_base[JW'(wr_job[s])]  <= wr_pos[s];
        job_start[JW'(wr_job[s])] <= wr_pos[s] + AW'(signed'(step_qd[s]));
      end
      if (step_wr[s] && step_eop[s]) begin
        job_end[JW'(wr_job[s])]  <= wr_pos[s] + AW'(step_gt[s]);
        job_last[JW'(wr_job[s])] <= step_last[s];
        job_err[JW'(wr_job[s])]  <= step_err[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_q       <= '0;
      job_vis_q  <= '0;
      job_full_q <= '0;
    end else begin
      wr_q      <= wr_q + AW'(wr_n);
      job_vis_q <= step_jv;
      for (int i = 0; i < PAIRS; i++) begin
        if (alloc_valid[i]) job_full_q[JW'(job_tail + (JW+1)'(i))] <= 1'b0;
      end
      for (int s = 0; s < RD; s++) begin
        if (step_wr[s] && step_eop[s]) job_full_q[JW'(wr_job[s])] <= 1'b1;
      end
    end
  end

  // EGRESS PLAN
  // Chunk k of a packet is egress segment k. It takes header bytes from the
  // region and body bytes from store segments start+k and start+k+1, so a
  // packet has one shift for all of its chunks.
  logic              adv;
  logic [JW:0]       head_q;
  logic              started_q;
  logic [AW-1:0]     chunk_q;
  logic [AW-1:0]     seg_q;

  logic [EG-1:0][JW:0]       look_job;
  logic [EG-1:0]             look_pres;
  logic [EG-1:0]             look_full;
  logic [EG-1:0][AW-1:0]     look_seg;
  logic [EG-1:0][AW-1:0]     look_rem;
  logic [EG-1:0][TAKE_W-1:0]  look_cnt;
  logic [EG-1:0]             look_blank;
  logic [AW-1:0]             head_avail;
  logic [EG-1:0][TAKE_W-1:0]  take;
  logic [EG-1:0][TAKE_W-1:0]  first;
  logic [EG-1:0]             fin;
  logic [EC_W-1:0]           fin_n;
  logic [JW:0]               vis_n;

  always_comb begin
    vis_n = job_vis_q - head_q;
    for (int j = 0; j < EG; j++) begin
      look_job[j]   = head_q + (JW+1)'(j);
      look_pres[j]  = (vis_n > (JW+1)'(j));
      look_full[j]  = job_full_q[JW'(look_job[j])];
      look_seg[j]   = (j == 0 && started_q) ? seg_q : job_start[JW'(look_job[j])];
      look_rem[j]   = job_end[JW'(look_job[j])] - look_seg[j];
      look_blank[j] = look_rem[j][AW-1] || (look_rem[j] == '0);
      if (look_full[j]) begin
        if (look_blank[j] || look_rem[j] == AW'(1)) begin
          look_cnt[j] = TAKE_W'(1);
        end else if (look_rem[j] > AW'(EG)) begin
          look_cnt[j] = TAKE_W'(EG + 1);
        end else begin
          look_cnt[j] = TAKE_W'(look_rem[j]);
        end
      end else begin
        look_cnt[j] = '0;
      end
    end

    // A head packet without its EOP sends the chunks whose segments are in
    head_avail = wr_q - look_seg[0] - AW'(job_shift[JW'(look_job[0])] != '0);
    if (!look_full[0]) begin
      if (head_avail[AW-1]) begin
        look_cnt[0] = '0;
      end else if (head_avail > AW'(EG)) begin
        look_cnt[0] = TAKE_W'(EG);
      end else begin
        look_cnt[0] = TAKE_W'(head_avail);
      end
    end
  end

  // Slots go to the packets in order, and a packet follows only one that ends
  always_comb begin
    automatic int left = EG;
    automatic logic go = 1'b1;
    fin_n = '0;
    for (int j = 0; j < EG; j++) begin
      first[j] = TAKE_W'(EG - left);
      take[j]  = '0;
      fin[j]   = 1'b0;
      if (go && look_pres[j] && look_cnt[j] != '0) begin
        take[j] = (int'(look_cnt[j]) < left) ? look_cnt[j] : TAKE_W'(left);
        fin[j]  = look_full[j] && (int'(look_cnt[j]) <= left);
      end
      left  = left - int'(take[j]);
      go    = fin[j];
      fin_n = fin_n + EC_W'(fin[j]);
    end
  end

  logic [EG-1:0]            slot_valid;
  logic [EG-1:0][JW-1:0]    slot_job;
  logic [EG-1:0][AW-1:0]    slot_chunk;
  logic [EG-1:0][AW-1:0]    slot_seg;
  logic [EG-1:0]            slot_last;
  logic [EG-1:0]            slot_blank;

  always_comb begin
    for (int s = 0; s < EG; s++) begin
      slot_valid[s] = 1'b0;
      slot_job[s]   = '0;
      slot_chunk[s] = '0;
      slot_seg[s]   = '0;
      slot_last[s]  = 1'b0;
      slot_blank[s] = 1'b0;
      for (int j = 0; j < EG; j++) begin
        if (s >= int'(first[j]) && s < int'(first[j]) + int'(take[j])) begin
          slot_valid[s] = 1'b1;
          slot_job[s]   = JW'(look_job[j]);
          slot_chunk[s] = ((j == 0) ? chunk_q : '0) + AW'(s - int'(first[j]));
          slot_seg[s]   = look_seg[j] + AW'(s - int'(first[j]));
          slot_last[s]  = fin[j] && (s == int'(first[j]) + int'(take[j]) - 1);
          slot_blank[s] = fin[j] && look_blank[j];
        end
      end
    end
  end

  // Oldest store segment and job that the plan can still read
  logic [AW-1:0] head_base;
  logic [AW-1:0] head_skip;
  logic [AW-1:0] rel_seg_now;

  always_comb begin
    head_base = job_base[JW'(head_q)];
    head_skip = seg_q - head_base;
    if (!look_pres[0]) begin
      rel_seg_now = wr_q;
    end else if (started_q && !head_skip[AW-1]) begin
      rel_seg_now = seg_q;
    end else begin
      rel_seg_now = head_base;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q    <= '0;
      started_q <= 1'b0;
      chunk_q   <= '0;
      seg_q     <= '0;
      rel_seg_q <= '0;
      rel_job_q <= '0;
    end else if (adv) begin
      rel_seg_q <= rel_seg_now;
      rel_job_q <= head_q;
      head_q    <= head_q + (JW+1)'(fin_n);
      if (fin_n == '0) begin
        if (take[0] != '0) begin
          started_q <= 1'b1;
          chunk_q   <= chunk_q + AW'(take[0]);
          seg_q     <= look_seg[0] + AW'(take[0]);
        end
      end else begin
        started_q <= 1'b0;
        chunk_q   <= '0;
        for (int j = 1; j < EG; j++) begin
          if (fin_n == EC_W'(j) && take[j] != '0) begin
            started_q <= 1'b1;
            chunk_q   <= AW'(take[j]);
            seg_q     <= look_seg[j] + AW'(take[j]);
          end
        end
      end
    end
  end

  // PLAN REGISTER
  logic [EG-1:0]            p_valid;
  logic [EG-1:0][JW-1:0]    p_job;
  logic [EG-1:0][AW-1:0]    p_chunk;
  logic [EG-1:0][DW-1:0]    p_seg;
  logic [EG-1:0]            p_last;
  logic [EG-1:0]            p_blank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_valid <= '0;
    end else if (adv) begin
      p_valid <= slot_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      p_job   <= slot_job;
      p_chunk <= slot_chunk;
      for (int s = 0; s < EG; s++) p_seg[s] <= slot_seg[s][DW-1:0];
      p_last  <= slot_last;
      p_blank <= slot_blank;
    end
  end

  // STORE READ AND FUNNEL
  logic [EG-1:0][SEG_W_L-1:0] body;
  logic [EG-1:0][SEG_W_L-1:0] head_bytes;
  logic [EG-1:0][CW-1:0]      head_n;
  logic [EG-1:0][CW-1:0]      data_n;
  logic [EG-1:0][CW-1:0]      out_bytes;
  logic [EG-1:0][NW:0]        chunk_base;
  logic [EG-1:0][NW:0]        head_left;
  logic [EG-1:0]              low_chunk;

  for (genvar s = 0; s < EG; s++) begin : g_fnl
    ppu_dprs_fnl #(
      .SB (SB)
    ) u_fnl (
      .pair  ({store_q[p_seg[s] + DW'(1)], store_q[p_seg[s]]}),
      .shift (job_shift[p_job[s]]),
      .seg   (body[s])
    );
  end

  always_comb begin
    for (int s = 0; s < EG; s++) begin
      low_chunk[s]  = (p_chunk[s] < AW'(CHUNKS));
      chunk_base[s] = (NW+1)'(p_chunk[s][$clog2(CHUNKS+1)-1:0]) * (NW+1)'(SB);
      head_left[s]  = (NW+1)'(job_hlen_new[p_job[s]]) - chunk_base[s];
      head_bytes[s] = '0;
      head_n[s]     = '0;
      for (int c = 0; c < CHUNKS; c++) begin
        if (low_chunk[s] && p_chunk[s] == AW'(c)) head_bytes[s] = job_hdr[p_job[s]][c*SEG_W_L +: SEG_W_L];
      end
      if (low_chunk[s] && !head_left[s][NW]) begin
        head_n[s] = (head_left[s] >= (NW+1)'(SB)) ? CW'(SB) : CW'(head_left[s]);
      end
      if (!p_last[s]) begin
        data_n[s] = CW'(SB);
      end else if (p_blank[s]) begin
        data_n[s] = '0;
      end else begin
        data_n[s] = job_last[p_job[s]];
      end
      out_bytes[s] = data_n[s];
      if (p_last[s] && p_chunk[s] == '0 && data_n[s] < CW'(MIN_BYTES)) out_bytes[s] = CW'(MIN_BYTES);
    end
  end

  // FUNNEL REGISTER
  logic [EG-1:0]              f_valid;
  logic [EG-1:0]              f_sop;
  logic [EG-1:0]              f_eop;
  logic [EG-1:0][CW-1:0]      f_bytes;
  logic [EG-1:0]              f_err;
  logic [EG-1:0][PORT_W-1:0]  f_port;
  logic [EG-1:0]              f_bank;
  logic [EG-1:0][SEG_W_L-1:0] f_body;
  logic [EG-1:0][SEG_W_L-1:0] f_head;
  logic [EG-1:0][CW-1:0]      f_head_n;
  logic [EG-1:0][CW-1:0]      f_data_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f_valid <= '0;
    end else if (adv) begin
      f_valid <= p_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      f_body   <= body;
      f_head   <= head_bytes;
      f_head_n <= head_n;
      f_data_n <= data_n;
      f_bytes  <= out_bytes;
      for (int s = 0; s < EG; s++) begin
        f_sop[s]  <= (p_chunk[s] == '0);
        f_eop[s]  <= p_last[s];
        f_err[s]  <= p_last[s] && job_err[p_job[s]];
        f_port[s] <= job_port[p_job[s]];
        f_bank[s] <= job_bank[p_job[s]];
      end
    end
  end

  // BYTE SELECT
  logic [EG-1:0][SEG_W_L-1:0] merged;

  always_comb begin
    for (int s = 0; s < EG; s++) begin
      for (int b = 0; b < SB; b++) begin
        if (CW'(b) < f_head_n[s]) begin
          merged[s][8*b +: 8] = f_head[s][8*b +: 8];
        end else if (CW'(b) < f_data_n[s]) begin
          merged[s][8*b +: 8] = f_body[s][8*b +: 8];
        end else begin
          merged[s][8*b +: 8] = 8'h00;
        end
      end
    end
  end

  // EGRESS REGISTER
  logic [EG-1:0] t_bank;

  assign adv = !(|tx_valid) || tx_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_valid <= '0;
    end else if (adv) begin
      tx_valid <= f_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      tx_sop   <= f_sop & f_valid;
      tx_eop   <= f_eop & f_valid;
      tx_bytes <= f_bytes;
      tx_err   <= f_err;
      for (int s = 0; s < EG; s++) begin
        tx_port[s] <= f_sop[s] ? f_port[s] : '0;
      end
      t_bank   <= f_bank;
      tx_data  <= merged;
    end
  end

  // EVENT COUNTS
  always_comb begin
    pkts_out  = '0;
    bank_done = '0;
    for (int b = 0; b < 2; b++) bank_done[b] = BD_W'(ev_discard[b]);
    if (tx_ready) begin
      for (int s = 0; s < EG; s++) begin
        pkts_out = pkts_out + EC_W'(tx_valid[s] && tx_sop[s]);
        if (tx_valid[s] && tx_eop[s]) bank_done[t_bank[s]] = bank_done[t_bank[s]] + BD_W'(1);
      end
    end
    mismatch = ev_mismatch;
  end

endmodule
