// Lane end behind the last stage, with the final parse state and payload offset.
module ppu_parser_end
  import ppu_pkg::*;
  import ppu_lane_pkg::*;
#(
    parameter int STAGE_COUNT = STAGES  // stages built, the stop stage of no accept
) (
    input logic clk,
    input logic rst_n,

    // FROM THE LAST STAGE
    input lane_in_t  [LANES-1:0] win_in,    // c0
    input rec_t      [LANES-1:0] rec_in,    // c0
    input logic      [LANES-1:0] fix_in,    // c0
    input fill_t                 fill_in,   // c0, lane 0
    input csum_run_t [LANES-1:0] csum_in,   // c2
    input logic      [LANES-1:0] v4_bad_in, // c2

    // LANE END
    output lane_in_t  [LANES-1:0]            win_out,    // c3
    output parse_t    [LANES-1:0]            parse_out,  // c3
    output csum_run_t [LANES-1:0]            csum_out,   // c3
    output logic      [LANES-1:0][OFF_W-1:0] pay_off     // c3
);

  // WINDOW TAIL
  lane_in_t [LANES-1:0] tail_win1;
  lane_in_t [LANES-1:0] tail_win2;
  lane_in_t [LANES-1:0] tail_win1_d;

  always_comb begin
    slot_t fill_slot;
    fill_slot      = slot_t'(win_in[0].data[SLOT_W-1:0]);
    fill_slot.wact = fill_in.wact;
    tail_win1_d    = win_in;
    if (fill_in.valid) tail_win1_d[0].data[SLOT_W-1:0] = fill_slot;
  end

  always_ff @(posedge clk) begin
    tail_win1 <= tail_win1_d;
    tail_win2 <= tail_win1;
    win_out   <= tail_win2;
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        {tail_win1[lane].slot, tail_win1[lane].pkt} <= 2'b00;
        {tail_win2[lane].slot, tail_win2[lane].pkt} <= 2'b00;
        {win_out[lane].slot, win_out[lane].pkt}     <= 2'b00;
      end
    end
  end

  // PARSE STATE TAIL
  // Last stage's bad wide action, its checksum flag, and no accept at all
  parse_t [LANES-1:0] tail_parse1;
  parse_t [LANES-1:0] tail_parse2;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_end
    parse_t final_parse;

    always_ff @(posedge clk) begin
      tail_parse1[lane] <= rec_in[lane].parse;
      if (fix_in[lane]) begin
        tail_parse1[lane].done       <= 1'b1;
        tail_parse1[lane].stop_stage <= rec_in[lane].undo.stop_stage;
        tail_parse1[lane].flags      <= rec_in[lane].undo.flags;
        tail_parse1[lane].code       <= rec_in[lane].undo.code;
        tail_parse1[lane].mark_set   <= rec_in[lane].undo.mark_set;
        tail_parse1[lane].mark       <= rec_in[lane].undo.mark;
        tail_parse1[lane].off        <= rec_in[lane].undo.off;
      end
      tail_parse2[lane] <= tail_parse1[lane];
    end

    always_comb begin
      final_parse = tail_parse2[lane];
      if (v4_bad_in[lane]) begin
        final_parse.flags[ERR_CSUM-1] = 1'b1;
        if (final_parse.code == ERR_NONE) final_parse.code = ERR_CSUM;
      end
      if (!final_parse.done) begin
        final_parse.flags[ERR_DEPTH-1] = 1'b1;
        final_parse.stop_stage         = STAGE_W'(STAGE_COUNT);
        if (final_parse.code == ERR_NONE) final_parse.code = ERR_DEPTH;
      end
    end

    always_ff @(posedge clk) begin
      parse_out[lane] <= final_parse;
      csum_out[lane] <= csum_in[lane];
      pay_off[lane]   <= (final_parse.mark_set && final_parse.mark < MARK_W'(final_parse.off)) ?
                         final_parse.mark[OFF_W-1:0] : final_parse.off;
    end
  end

endmodule
