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
  lane_in_t  [1:0] win      [STAGES+1];
  rec_t      [1:0] rec      [STAGES+1];
  logic      [1:0] fix      [STAGES+1];
  fill_t           fill     [STAGES+1];
  kctl_t     [1:0] kctl     [STAGES+1];
  csum_run_t [1:0] csum     [STAGES+1];
  logic      [1:0] v4_bad   [STAGES+1];
  xres_t     [1:0] res      [  STAGES];
  par_evt_t        stage_evt[  STAGES];

  // LANE ENTRY
  ppu_parser_entry u_entry (
      .clk  (clk),
      .rst_n(rst_n),
      .lanes(lanes),
      .win  (win[0]),
      .rec  (rec[0]),
      .kctl (kctl[0])
  );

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
      ppu_parser_dly #(
          .DELAY(DELAY)
      ) u_dly (
          .clk    (clk),
          .rst_n  (rst_n),
          .res_in (res[s]),
          .res_out(res_end[s])
      );
    end
  end

  // LANE END
  lane_in_t  [1:0]            end_win;
  parse_t    [1:0]            end_parse;
  csum_run_t [1:0]            end_csum;
  logic      [1:0][OFF_W-1:0] end_pay;

  ppu_parser_end #(
      .STAGE_COUNT(STAGES)
  ) u_end (
      .clk      (clk),
      .rst_n    (rst_n),
      .win_in   (win[STAGES]),
      .rec_in   (rec[STAGES]),
      .fix_in   (fix[STAGES]),
      .fill_in  (fill[STAGES]),
      .csum_in  (csum[STAGES]),
      .v4_bad_in(v4_bad[STAGES]),
      .win_out  (end_win),
      .parse_out(end_parse),
      .csum_out (end_csum),
      .pay_off  (end_pay)
  );

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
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
