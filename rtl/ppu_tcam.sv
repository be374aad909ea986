// Parse-graph match of one stage, shared by both lanes.
module ppu_tcam
  import ppu_pkg::*;
  import ppu_lane_pkg::*;
#(
    parameter int STAGE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // MAINTENANCE SLOT (lane 0)
    input  logic       slot_c2_valid,
    input  slot_cmd_t  slot_c2,
    input  tcam_word_t slot_tcam,      // c2
    input  logic       slot_c3_valid,
    input  slot_cmd_t  slot_c3,
    input  sact_body_t slot_sact,      // c3
    output tcam_t      rb_tcam,        // c2
    output sact_t      rb_sact,        // c3

    // LOOKUP
    input  logic       [LANES-1:0][TKEY_W-1:0] tkey,   // c2
    output logic       [LANES-1:0]             hit,    // c3
    output logic       [LANES-1:0][ IDX_W-1:0] index,  // c3
    output sact_body_t [LANES-1:0]             sact,   // c3
    output logic       [LANES-1:0]             par,    // c3

    // PARITY DETECTIONS
    output logic                   ev_valid,
    output par_table_e             ev_table,
    output logic       [IDX_W-1:0] ev_index
);

  // STORAGE
  tcam_t                            tcam_q     [ENTRIES];
  sact_t                            sact_q     [ENTRIES];
  tcam_t                            tcam_d     [ENTRIES];
  sact_t                            sact_d     [ENTRIES];
  logic                             tcam_we;
  logic                             sact_we;
  tcam_t                            tcam_wdata;
  sact_t                            sact_wdata;
  logic  [ENTRIES-1:0]              tcam_bad_d;
  logic  [ENTRIES-1:0]              tcam_bad_q;
  logic  [ENTRIES-1:0]              sact_bad_d;
  logic  [ENTRIES-1:0]              sact_bad_q;
  logic  [ENTRIES-1:0]              tcam_new_q;
  logic  [ENTRIES-1:0]              sact_new_q;

  // LOOKUP
  logic  [  LANES-1:0][ENTRIES-1:0] match;
  logic  [  LANES-1:0][ENTRIES-1:0] covered;
  logic  [  LANES-1:0][ENTRIES-1:0] onehot;
  logic  [  LANES-1:0][ENTRIES-1:0] onehot_q;
  logic  [  LANES-1:0][ENTRIES-1:0] covered_q;
  logic  [  LANES-1:0]              hit_q;
  logic  [  LANES-1:0]              par_tcam_q;

  // COMMIT
  // Parity is computed here, and inverted when the command asks for it, to
  // plant a bad entry.
  assign tcam_we = slot_c2_valid && slot_c2.op == SLOT_COMMIT && slot_c2.tbl == TBL_ENTRY &&
                   slot_c2.parts[PART_TCAM] && slot_c2.stage == STAGE_W'(STAGE_ID);
  assign sact_we = slot_c3_valid && slot_c3.op == SLOT_COMMIT && slot_c3.tbl == TBL_ENTRY &&
                   slot_c3.parts[PART_SACT] && slot_c3.stage == STAGE_W'(STAGE_ID);

  assign tcam_wdata.word = slot_tcam;
  assign tcam_wdata.parity = ^slot_tcam ^ slot_c2.bad_parity;
  assign sact_wdata.body = slot_sact;
  assign sact_wdata.parity = ^slot_sact ^ slot_c3.bad_parity;

  // Next contents and parity
  // The bad vectors come from the next contents, which keeps them in step
  // with what the comparators see.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      tcam_d[i]     = (tcam_we && slot_c2.index == IDX_W'(i)) ? tcam_wdata : tcam_q[i];
      sact_d[i]     = (sact_we && slot_c3.index == IDX_W'(i)) ? sact_wdata : sact_q[i];
      tcam_bad_d[i] = ^tcam_d[i];
      sact_bad_d[i] = ^sact_d[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < ENTRIES; i++) begin
        tcam_q[i] <= '0;
        sact_q[i] <= '0;
      end
      tcam_bad_q <= '0;
      sact_bad_q <= '0;
      tcam_new_q <= '0;
      sact_new_q <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        tcam_q[i] <= tcam_d[i];
        sact_q[i] <= sact_d[i];
      end
      tcam_bad_q <= tcam_bad_d;
      sact_bad_q <= sact_bad_d;
      tcam_new_q <= tcam_bad_d & ~tcam_bad_q;
      sact_new_q <= sact_bad_d & ~sact_bad_q;
    end
  end

  // READBACK
  assign rb_tcam = tcam_q[slot_c2.index];
  assign rb_sact = sact_q[slot_c3.index];

  // MATCH (c2)
  // An entry counts for parity when no entry before it matched. That is
  // every entry up to the first match, or all of them on a miss.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        match[lane][i] = tcam_q[i].word.valid &&
                         ((tcam_q[i].word.value ^ tkey[lane]) & tcam_q[i].word.mask) == '0;
      end
      covered[lane][0] = 1'b1;
      for (int i = 1; i < ENTRIES; i++) begin
        covered[lane][i] = covered[lane][i-1] && !match[lane][i-1];
      end
      onehot[lane] = match[lane] & covered[lane];
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      onehot_q[lane]   <= onehot[lane];
      covered_q[lane]  <= covered[lane];
      hit_q[lane]      <= |match[lane];
      par_tcam_q[lane] <= |(tcam_bad_q & covered[lane]);
    end
  end

  // ACTION READ (c3)
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sact[lane]  = '0;
      index[lane] = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        sact[lane]  = sact[lane] | (sact_q[i].body & {SACT_BODY_W{onehot_q[lane][i]}});
        index[lane] = index[lane] | (IDX_W'(i) & {IDX_W{onehot_q[lane][i]}});
      end
      par[lane] = par_tcam_q[lane] || |(sact_bad_q & covered_q[lane]);
    end
  end

  assign hit = hit_q;

  // PARITY DETECTIONS
  always_comb begin
    ev_valid = |tcam_new_q || |sact_new_q;
    ev_table = |tcam_new_q ? PT_TCAM : PT_SACT;
    ev_index = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (|tcam_new_q ? tcam_new_q[i] : sact_new_q[i]) ev_index = IDX_W'(i);
    end
  end

endmodule
