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
    input  logic       [LANES-1:0]             bank,   // c1
    input  logic       [LANES-1:0][TKEY_W-1:0] tkey,   // c2
    output logic       [LANES-1:0]             hit,    // c3
    output logic       [LANES-1:0][ IDX_W-1:0] index,  // c3
    output sact_body_t [LANES-1:0]             sact,   // c3
    output logic       [LANES-1:0]             par,    // c3

    // PARITY DETECTIONS
    output logic                   ev_valid,
    output logic                   ev_bank,
    output par_table_e             ev_table,
    output logic       [IDX_W-1:0] ev_index
);

  // STORAGE
  tcam_t                                            tcam_q     [BANKS][ENTRIES];
  sact_t                                            sact_q     [BANKS][ENTRIES];
  tcam_t                                            tcam_d     [BANKS][ENTRIES];
  sact_t                                            sact_d     [BANKS][ENTRIES];
  logic                                             tcam_we;
  logic                                             sact_we;
  tcam_t                                            tcam_wdata;
  sact_t                                            sact_wdata;
  logic       [BANKS-1:0][ENTRIES-1:0]              tcam_bad_d;
  logic       [BANKS-1:0][ENTRIES-1:0]              tcam_bad_q;
  logic       [BANKS-1:0][ENTRIES-1:0]              sact_bad_d;
  logic       [BANKS-1:0][ENTRIES-1:0]              sact_bad_q;
  logic       [BANKS-1:0][ENTRIES-1:0]              tcam_new_q;
  logic       [BANKS-1:0][ENTRIES-1:0]              sact_new_q;

  // LOOKUP
  logic       [LANES-1:0]                           bank_c2;
  tcam_word_t [LANES-1:0][ENTRIES-1:0]              word;
  logic       [LANES-1:0][ENTRIES-1:0]              match;
  logic       [LANES-1:0][ENTRIES-1:0]              covered;
  logic       [LANES-1:0][ENTRIES-1:0]              onehot;
  logic       [LANES-1:0][  BANKS-1:0][ENTRIES-1:0] onehot_q;
  logic       [LANES-1:0][  BANKS-1:0][ENTRIES-1:0] covered_q;
  logic       [LANES-1:0]                           hit_q;
  logic       [LANES-1:0]                           par_tcam_q;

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
  // with what the comparators see. Both banks are checked whichever one the
  // packets use.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        tcam_d[b][i] = (tcam_we && slot_c2.bank == 1'(b) && slot_c2.index == IDX_W'(i)) ?
                       tcam_wdata : tcam_q[b][i];
        sact_d[b][i] = (sact_we && slot_c3.bank == 1'(b) && slot_c3.index == IDX_W'(i)) ?
                       sact_wdata : sact_q[b][i];
        tcam_bad_d[b][i] = ^tcam_d[b][i];
        sact_bad_d[b][i] = ^sact_d[b][i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int i = 0; i < ENTRIES; i++) begin
          tcam_q[b][i] <= '0;
          sact_q[b][i] <= '0;
        end
      end
      tcam_bad_q <= '0;
      sact_bad_q <= '0;
      tcam_new_q <= '0;
      sact_new_q <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        for (int i = 0; i < ENTRIES; i++) begin
          tcam_q[b][i] <= tcam_d[b][i];
          sact_q[b][i] <= sact_d[b][i];
        end
      end
      tcam_bad_q <= tcam_bad_d;
      sact_bad_q <= sact_bad_d;
      tcam_new_q <= tcam_bad_d & ~tcam_bad_q;
      sact_new_q <= sact_bad_d & ~sact_bad_q;
    end
  end

  // READBACK
  assign rb_tcam = tcam_q[slot_c2.bank][slot_c2.index];
  assign rb_sact = sact_q[slot_c3.bank][slot_c3.index];

  // BANK OF EACH LANE
  // The bank is registered at c1, so the word select at c2 starts at a flop.
  // The match vectors leave c2 split by bank, which keeps the bank out of
  // the action read at c3.
  always_ff @(posedge clk) begin
    bank_c2 <= bank;
  end

  // MATCH (c2)
  // An entry counts for parity when no entry before it matched. That is
  // every entry up to the first match, or all of them on a miss.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        word[lane][i] = bank_c2[lane] ? tcam_q[1][i].word : tcam_q[0][i].word;
        match[lane][i] = word[lane][i].valid &&
                         ((word[lane][i].value ^ tkey[lane]) & word[lane][i].mask) == '0;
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
      for (int b = 0; b < BANKS; b++) begin
        onehot_q[lane][b]  <= onehot[lane] & {ENTRIES{bank_c2[lane] == 1'(b)}};
        covered_q[lane][b] <= covered[lane] & {ENTRIES{bank_c2[lane] == 1'(b)}};
      end
      hit_q[lane]      <= |match[lane];
      par_tcam_q[lane] <= |(tcam_bad_q[bank_c2[lane]] & covered[lane]);
    end
  end

  // ACTION READ (c3)
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sact[lane]  = '0;
      index[lane] = '0;
      par[lane]   = par_tcam_q[lane];
      for (int b = 0; b < BANKS; b++) begin
        for (int i = 0; i < ENTRIES; i++) begin
          sact[lane]  = sact[lane] | (sact_q[b][i].body & {SACT_BODY_W{onehot_q[lane][b][i]}});
          index[lane] = index[lane] | (IDX_W'(i) & {IDX_W{onehot_q[lane][b][i]}});
        end
        par[lane] = par[lane] || |(sact_bad_q[b] & covered_q[lane][b]);
      end
    end
  end

  assign hit = hit_q;

  // PARITY DETECTIONS
  // A slot writes one part of one bank a cycle, so at most one entry is
  // new in a cycle.
  always_comb begin
    logic [ENTRIES-1:0] tcam_new;
    logic [ENTRIES-1:0] sact_new;
    logic [ENTRIES-1:0] found;
    tcam_new = tcam_new_q[0] | tcam_new_q[1];
    sact_new = sact_new_q[0] | sact_new_q[1];
    ev_valid = |tcam_new || |sact_new;
    ev_table = |tcam_new ? PT_TCAM : PT_SACT;
    found    = |tcam_new ? tcam_new : sact_new;
    ev_bank  = |tcam_new ? |tcam_new_q[1] : |sact_new_q[1];
    ev_index = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (found[i]) ev_index = IDX_W'(i);
    end
  end

endmodule
