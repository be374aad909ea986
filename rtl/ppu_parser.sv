// Two parse lanes of STAGES stages, with lane entry and lane end.
module ppu_parser
  import ppu_pkg::*;
  import ppu_lane_pkg::*;
#(
    parameter int STAGES = ppu_pkg::STAGES
) (
    input logic               clk,
    input logic               rst_n,
          ppu_lane_if.dst     lanes,
          ppu_lane_out_if.src lane_out,
          ppu_evt_if.lane     evt
);

  // STAGE CONNECTIONS
  // Index s is the input of stage s, index STAGES the lane end.
  lane_in_t  [      1:0] win         [STAGES+1];
  rec_t      [      1:0] rec         [STAGES+1];
  logic      [      1:0] fix         [STAGES+1];
  fill_t                 fill        [STAGES+1];
  kctl_t     [      1:0] kctl        [STAGES+1];
  csum_run_t [      1:0] csum        [STAGES+1];
  logic      [      1:0] v4_bad      [STAGES+1];
  xres_t     [      1:0] res         [  STAGES];
  par_evt_t              stage_evt   [  STAGES];

  // LANE ENTRY
  start_t    [BANKS-1:0] start_q;
  slot_t                 entry_slot;
  lane_in_t              entry_lane0;
  kctl_t     [      1:0] entry_kctl;

  assign entry_slot = slot_t'(lanes.lane[0].data[SLOT_W-1:0]);

  // The start entry changes between two lane entries, so every packet takes
  // all of it from one side of the commit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= '0;
    end else if (lanes.lane[0].slot && entry_slot.op == SLOT_COMMIT &&
                 entry_slot.tbl == TBL_START) begin
      start_q[entry_slot.bank] <= entry_slot.start;
    end
  end

  always_comb begin
    slot_t fill_slot;
    entry_lane0     = lanes.lane[0];
    fill_slot       = entry_slot;
    fill_slot.start = start_q[entry_slot.bank];
    if (entry_lane0.slot && entry_slot.op == SLOT_READBACK && entry_slot.tbl == TBL_START) begin
      entry_lane0.data[SLOT_W-1:0] = fill_slot;
    end
  end

  always_ff @(posedge clk) begin
    win[0][0] <= entry_lane0;
    win[0][1] <= lanes.lane[1];
    for (int lane = 0; lane < 2; lane++) begin
      rec[0][lane]             <= '0;
      rec[0][lane].parse.state <= start_q[lanes.lane[lane].bank].state;
      entry_kctl[lane]         <= start_q[lanes.lane[lane].bank].kctl;
    end
    kctl[0] <= entry_kctl;
    if (!rst_n) begin
      for (int lane = 0; lane < 2; lane++) begin
        {win[0][lane].slot, win[0][lane].pkt} <= 2'b00;
      end
    end
  end

  assign fix[0]    = '0;
  assign fill[0]   = '0;
  assign csum[0]   = '0;
  assign v4_bad[0] = '0;

  // STAGES
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    ppu_stage #(
        .STAGE_ID(s)
    ) u_stage (
        .clk       (clk),
        .rst_n     (rst_n),
        .win_in    (win[s]),
        .rec_in    (rec[s]),
        .fix_in    (fix[s]),
        .fill_in   (fill[s]),
        .kctl_in   (kctl[s]),
        .csum_in   (csum[s]),
        .v4_bad_in (v4_bad[s]),
        .win_out   (win[s+1]),
        .rec_out   (rec[s+1]),
        .fix_out   (fix[s+1]),
        .fill_out  (fill[s+1]),
        .kctl_out  (kctl[s+1]),
        .csum_out  (csum[s+1]),
        .v4_bad_out(v4_bad[s+1]),
        .res       (res[s]),
        .evt       (stage_evt[s])
    );
  end

  // RESULT DELAY
  // Stage s finishes its extraction 4 x (STAGES - 1 - s) cycles before the
  // lane end.
  xres_t [1:0] res_end[ppu_pkg::STAGES];

  for (genvar s = 0; s < ppu_pkg::STAGES; s++) begin : g_res
    localparam int DELAY = 4 * (STAGES - 1 - s);

    if (s >= STAGES) begin : g_unbuilt
      assign res_end[s] = '0;
    end else if (DELAY == 0) begin : g_direct
      assign res_end[s] = res[s];
    end else begin : g_delay
      xres_t [1:0] pipe[DELAY];

      always_ff @(posedge clk) begin
        pipe[0] <= res[s];
        for (int i = 1; i < DELAY; i++) begin
          pipe[i] <= pipe[i-1];
        end
        if (!rst_n) begin
          for (int i = 0; i < DELAY; i++) begin
            pipe[i][0].valid <= 1'b0;
            pipe[i][1].valid <= 1'b0;
          end
        end
      end

      assign res_end[s] = pipe[DELAY-1];
    end
  end

  // LANE END
  lane_in_t [1:0] tail_win1, tail_win2, end_win;
  parse_t [1:0] tail_parse1, tail_parse2, end_parse;
  csum_run_t [1:0]            end_csum;
  logic      [1:0][OFF_W-1:0] end_pay;

  lane_in_t  [1:0]            tail_win1_d;

  always_comb begin
    slot_t fill_slot;
    fill_slot      = slot_t'(win[STAGES][0].data[SLOT_W-1:0]);
    fill_slot.wact = fill[STAGES].wact;
    tail_win1_d    = win[STAGES];
    if (fill[STAGES].valid) tail_win1_d[0].data[SLOT_W-1:0] = fill_slot;
  end

  always_ff @(posedge clk) begin
    tail_win1 <= tail_win1_d;
    tail_win2 <= tail_win1;
    end_win   <= tail_win2;
    if (!rst_n) begin
      for (int lane = 0; lane < 2; lane++) begin
        {tail_win1[lane].slot, tail_win1[lane].pkt} <= 2'b00;
        {tail_win2[lane].slot, tail_win2[lane].pkt} <= 2'b00;
        {end_win[lane].slot, end_win[lane].pkt}     <= 2'b00;
      end
    end
  end

  // Last stage's bad wide action, its checksum flag, and no accept at all
  for (genvar lane = 0; lane < 2; lane++) begin : g_end
    parse_t final_parse;

    always_ff @(posedge clk) begin
      tail_parse1[lane] <= rec[STAGES][lane].parse;
      if (fix[STAGES][lane]) begin
        tail_parse1[lane].done       <= 1'b1;
        tail_parse1[lane].stop_stage <= rec[STAGES][lane].undo.stop_stage;
        tail_parse1[lane].flags      <= rec[STAGES][lane].undo.flags;
        tail_parse1[lane].code       <= rec[STAGES][lane].undo.code;
        tail_parse1[lane].mark_set   <= rec[STAGES][lane].undo.mark_set;
        tail_parse1[lane].mark       <= rec[STAGES][lane].undo.mark;
        tail_parse1[lane].off        <= rec[STAGES][lane].undo.off;
      end
      tail_parse2[lane] <= tail_parse1[lane];
    end

    always_comb begin
      final_parse = tail_parse2[lane];
      if (v4_bad[STAGES][lane]) begin
        final_parse.flags[ERR_CSUM-1] = 1'b1;
        if (final_parse.code == ERR_NONE) final_parse.code = ERR_CSUM;
      end
      if (!final_parse.done) begin
        final_parse.flags[ERR_DEPTH-1] = 1'b1;
        final_parse.stop_stage         = STAGE_W'(STAGES);
        if (final_parse.code == ERR_NONE) final_parse.code = ERR_DEPTH;
      end
    end

    always_ff @(posedge clk) begin
      end_parse[lane] <= final_parse;
      end_csum[lane] <= csum[STAGES][lane];
      end_pay[lane]   <= (final_parse.mark_set && final_parse.mark < MARK_W'(final_parse.off)) ?
                         final_parse.mark[OFF_W-1:0] : final_parse.off;
    end

    always_comb begin
      lane_out.lane[lane].pkt        = end_win[lane].pkt;
      lane_out.lane[lane].slot       = end_win[lane].slot;
      lane_out.lane[lane].meta       = end_win[lane].meta;
      lane_out.lane[lane].bank       = end_win[lane].bank;
      lane_out.lane[lane].data       = end_win[lane].data;
      lane_out.lane[lane].err_code   = end_parse[lane].code;
      lane_out.lane[lane].err_flags  = end_parse[lane].flags;
      lane_out.lane[lane].stop_stage = end_parse[lane].stop_stage;
      lane_out.lane[lane].pay_off    = end_pay[lane];
      lane_out.lane[lane].csum       = end_csum[lane];
      for (int s = 0; s < ppu_pkg::STAGES; s++) begin
        lane_out.lane[lane].res[s] = res_end[s][lane];
      end
    end
  end

  // PARITY EVENTS
  // Detections of all stages are summed, and the lowest stage among them
  // is reported.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt.tbl_parity <= '0;
      evt.par_stage  <= '0;
      evt.par_table  <= PT_TCAM;
      evt.par_index  <= '0;
      evt.par_bank   <= 1'b0;
    end else begin
      logic [5:0] total;
      logic       found;
      total = '0;
      found = 1'b0;
      for (int s = 0; s < STAGES; s++) begin
        total = total + 6'(stage_evt[s].count);
        if (!found && stage_evt[s].count != '0) begin
          found = 1'b1;
          evt.par_stage <= STAGE_W'(s);
          evt.par_table <= stage_evt[s].table_id;
          evt.par_index <= stage_evt[s].index;
          evt.par_bank  <= stage_evt[s].bank;
        end
      end
      evt.tbl_parity <= total;
    end
  end

endmodule
