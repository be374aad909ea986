// Commit and readback commands, entry snapshots and maintenance slot requests.
module ppu_cfg_cmd
  import ppu_pkg::*;
#(
    parameter int BUILT_STAGES = ppu_pkg::STAGES,  // stages in each lane
    parameter int STAGED_W = 4 * 32 + WACT_BODY_W
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,             // CMD written this cycle
    input  logic           [         1:0] op,
    input  logic           [         1:0] tbl,
    input  logic           [         2:0] parts,
    input  logic                          bad_par,
    input  logic           [ STAGE_W-1:0] stage,
    input  logic           [   IDX_W-1:0] index,
    input  logic                          bank,
    input  logic           [STAGED_W-1:0] staging,           // words 0 to 26
    input  logic                          active_bank,
    input  logic                          switch_pending,
    output logic                          done,
    output logic           [         1:0] resp,
    output logic                          readback_started,
           ppu_slot_if.cfg                slot
);

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam int SACT_LSB = 3 * 32;
  localparam int WACT_LSB = 4 * 32;
  localparam int GAP_W = $clog2(SLOT_GAP);
  localparam int GROUP_COUNT_W = 4;

  // STAGED PARTS
  tcam_word_t staged_tcam;
  sact_body_t staged_sact;
  wact_body_t staged_wact;

  assign staged_tcam = staging[0+:TCAM_BODY_W];
  assign staged_sact = staging[SACT_LSB+:SACT_BODY_W];
  assign staged_wact = staging[WACT_LSB+:WACT_BODY_W];

  // BYTE MASK POPCOUNT
  // The staging buffer cannot change during a command, and the count is
  // two cycles deep, so it is settled by the check cycle.
  logic [3:0][GROUP_COUNT_W-1:0] group_count_q;
  logic                          mask_over_q;

  always_ff @(posedge clk) begin
    for (int g = 0; g < 4; g++) begin
      group_count_q[g] <= GROUP_COUNT_W'($countones(staged_wact.xctl.byte_mask[8*g+:8]));
    end
    mask_over_q <= (6'(group_count_q[0]) + 6'(group_count_q[1]) + 6'(group_count_q[2])
                    + 6'(group_count_q[3])) > 6'(XTR_MAX_BYTES);
  end

  // COMMAND FIELDS
  logic [        1:0] op_q;
  logic [        1:0] tbl_q;
  logic [        2:0] parts_q;
  logic               bad_par_q;
  logic [STAGE_W-1:0] stage_q;
  logic [  IDX_W-1:0] index_q;
  logic               bank_q;
  logic               check_q;
  logic               pending_q;

  always_ff @(posedge clk) begin
    if (start) begin
      op_q      <= op;
      tbl_q     <= tbl;
      parts_q   <= parts;
      bad_par_q <= bad_par;
      stage_q   <= stage;
      index_q   <= index;
      bank_q    <= bank;
    end
  end

  // CHECK
  logic is_commit;
  logic is_readback;
  logic bad_op;
  logic bad_table;
  logic bad_stage;
  logic no_parts;
  logic wide_mask;
  logic old_bank;
  logic refused;

  assign is_commit   = (op_q == SLOT_COMMIT);
  assign is_readback = (op_q == SLOT_READBACK);
  assign bad_op      = ~is_commit & ~is_readback;
  assign bad_table   = (tbl_q != TBL_ENTRY) & (tbl_q != TBL_START) & (tbl_q != TBL_LIMITS);
  assign bad_stage   = (tbl_q != TBL_START) & (stage_q > STAGE_W'(BUILT_STAGES - 1));
  assign no_parts    = (tbl_q == TBL_ENTRY) & (parts_q == '0);
  assign wide_mask   = is_commit & (tbl_q == TBL_ENTRY) & parts_q[PART_WACT] & mask_over_q;
  assign old_bank    = is_commit & switch_pending & (bank_q != active_bank);
  assign refused     = bad_op | bad_table | bad_stage | no_parts | wide_mask | old_bank;

  // SNAPSHOT
  // Part data goes out with a commit only. A readback carries the header
  // fields and the lanes fill in the rest.
  slot_t snapshot;
  slot_t slot_q;
  logic  flip;

  assign flip = bad_par_q & is_commit;

  always_comb begin
    snapshot            = '0;
    snapshot.op         = slot_op_e'(op_q);
    snapshot.tbl        = table_e'(tbl_q);
    snapshot.parts      = parts_q;
    snapshot.stage      = stage_q;
    snapshot.index      = index_q;
    snapshot.bank       = bank_q;
    snapshot.bad_parity = flip;
    if (is_commit) begin
      snapshot.tcam.word   = staged_tcam;
      snapshot.tcam.parity = (^staged_tcam) ^ flip;
      snapshot.sact.body   = staged_sact;
      snapshot.sact.parity = (^staged_sact) ^ flip;
      snapshot.wact.body   = staged_wact;
      snapshot.wact.parity = (^staged_wact) ^ flip;
      snapshot.start       = staging[0+:$bits(start_t)];
      snapshot.limits      = staging[0+:$bits(limits_t)];
    end
  end

  always_ff @(posedge clk) begin
    if (check_q && !refused) begin
      slot_q <= snapshot;
    end
  end

  // SLOT REQUEST
  logic [GAP_W-1:0] gap_q;
  logic             issued;

  assign slot.req  = rst_n & pending_q & (gap_q == '0);
  assign slot.slot = slot_q;
  assign issued    = slot.req & slot.issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_q   <= 1'b0;
      pending_q <= 1'b0;
      gap_q     <= '0;
    end else begin
      check_q <= start;
      if (check_q && !refused) begin
        pending_q <= 1'b1;
      end else if (issued) begin
        pending_q <= 1'b0;
      end
      if (issued) begin
        gap_q <= GAP_W'(SLOT_GAP - 1);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
    end
  end

  // RESPONSE
  assign done             = (check_q & refused) | issued;
  assign resp             = issued ? RESP_OKAY : RESP_SLVERR;
  assign readback_started = check_q & ~refused & is_readback;

endmodule
