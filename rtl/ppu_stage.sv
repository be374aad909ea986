// One parse stage of both lanes.
module ppu_stage
  import ppu_pkg::*;
  import ppu_lane_pkg::*;
#(
    parameter int STAGE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // FROM THE STAGE BEFORE
    input lane_in_t  [LANES-1:0] win_in,    // c0
    input rec_t      [LANES-1:0] rec_in,    // c0
    input logic      [LANES-1:0] fix_in,    // c0, its wide action was bad
    input fill_t                 fill_in,   // c0, lane 0
    input kctl_t     [LANES-1:0] kctl_in,   // c1
    input csum_run_t [LANES-1:0] csum_in,   // c2
    input logic      [LANES-1:0] v4_bad_in, // c2

    // TO THE STAGE AFTER
    output lane_in_t  [LANES-1:0] win_out,    // c4
    output rec_t      [LANES-1:0] rec_out,    // c4
    output logic      [LANES-1:0] fix_out,    // c4
    output fill_t                 fill_out,   // c4
    output kctl_t     [LANES-1:0] kctl_out,   // c5
    output csum_run_t [LANES-1:0] csum_out,   // c6
    output logic      [LANES-1:0] v4_bad_out, // c6

    // RESULTS
    output xres_t    [LANES-1:0] res,  // c7
    output par_evt_t             evt
);

  localparam logic [STAGE_W-1:0] THIS_STAGE = STAGE_W'(STAGE_ID);
  localparam int WACT_DEPTH = BANKS * ENTRIES;  // bank in the top address bit
  localparam int WACT_A_W = $clog2(WACT_DEPTH);

  // WINDOW PIPELINE
  lane_in_t   [LANES-1:0]               win_c1;
  lane_in_t   [LANES-1:0]               win_c2;
  lane_in_t   [LANES-1:0]               win_c3;
  lane_in_t   [LANES-1:0]               win_c1_d;
  lane_in_t   [LANES-1:0]               win_c3_d;
  lane_in_t   [LANES-1:0]               win_c4_d;
  slot_t                                slot_c2;
  slot_t                                slot_c3;
  slot_cmd_t                            cmd_c2;
  slot_cmd_t                            cmd_c3;
  logic                                 slot_c2_valid;
  logic                                 slot_c3_valid;

  // TABLES
  limits_t    [BANKS-1:0]               limits_q;
  limits_t    [LANES-1:0]               limits_c2;
  logic       [LANES-1:0]               bank_c1;
  tcam_t                                rb_tcam;
  sact_t                                rb_sact;
  logic       [LANES-1:0][  TKEY_W-1:0] tkey;
  logic       [LANES-1:0]               hit;
  logic       [LANES-1:0]               par;
  logic       [LANES-1:0][   IDX_W-1:0] index;
  sact_body_t [LANES-1:0]               sact;
  logic                                 tcam_ev_valid;
  logic                                 tcam_ev_bank;
  par_table_e                           tcam_ev_table;
  logic       [IDX_W-1:0]               tcam_ev_index;

  // PER LANE
  parse_t     [LANES-1:0]               parse_c1;
  logic       [LANES-1:0][ STATE_W-1:0] state_c2;
  logic       [LANES-1:0][    LA_W-1:0] la_c1;
  logic       [LANES-1:0][    LA_W-1:0] la_c2;
  logic       [LANES-1:0][    LA_W-1:0] la_c3;
  logic       [LANES-1:0][    LA_W-1:0] la_c4;
  logic       [LANES-1:0][LA_BYTES-1:0] la_valid_c1;
  logic       [LANES-1:0][   KEY_W-1:0] key_c2;
  logic       [LANES-1:0]               key_overrun_c2;
  logic       [LANES-1:0]               read_wact;
  logic       [LANES-1:0]               undo_armed;
  logic       [LANES-1:0]               writes;
  logic       [LANES-1:0][   OFF_W-1:0] off_c4;
  logic       [LANES-1:0][   CNT_W-1:0] vlan_c4;
  logic       [LANES-1:0][   CNT_W-1:0] mpls_c4;
  csum_run_t  [LANES-1:0]               csum_c3;
  csum_run_t  [LANES-1:0]               csum_c4;

  // WIDE ACTION
  logic                                 wact_we;
  logic                                 wact_readback;
  wact_t                                wact_wdata;
  logic       [LANES-1:0]               ram_ce;
  logic       [LANES-1:0][WACT_A_W-1:0] ram_addr;
  logic       [LANES-1:0][WACT_A_W-1:0] ram_addr_q;
  logic       [LANES-1:0]               ram_read_q;
  wact_t      [LANES-1:0]               wact;
  logic       [LANES-1:0]               wact_bad;
  logic       [LANES-1:0]               wact_bad_read;
  logic       [LANES-1:0]               extract;
  logic                                 fill_valid_q;

  // SLOT DECODE (lane 0)
  assign slot_c2       = slot_t'(win_c2[0].data[SLOT_W-1:0]);
  assign slot_c3       = slot_t'(win_c3[0].data[SLOT_W-1:0]);
  assign slot_c2_valid = win_c2[0].slot;
  assign slot_c3_valid = win_c3[0].slot;

  always_comb begin
    cmd_c2.op         = slot_c2.op;
    cmd_c2.tbl        = slot_c2.tbl;
    cmd_c2.parts      = slot_c2.parts;
    cmd_c2.stage      = slot_c2.stage;
    cmd_c2.index      = slot_c2.index;
    cmd_c2.bad_parity = slot_c2.bad_parity;
    cmd_c2.bank       = slot_c2.bank;
    cmd_c3.op         = slot_c3.op;
    cmd_c3.tbl        = slot_c3.tbl;
    cmd_c3.parts      = slot_c3.parts;
    cmd_c3.stage      = slot_c3.stage;
    cmd_c3.index      = slot_c3.index;
    cmd_c3.bad_parity = slot_c3.bad_parity;
    cmd_c3.bank       = slot_c3.bank;
  end

  // READBACK FILLS
  // A wide action read back by the stage before reaches this stage one cycle
  // behind its slot, and is put into the slot here.
  always_comb begin
    slot_t fill_slot;
    win_c1_d = win_in;
    fill_slot = slot_t'(win_in[0].data[SLOT_W-1:0]);
    fill_slot.wact = fill_in.wact;
    if (fill_in.valid) win_c1_d[0].data[SLOT_W-1:0] = fill_slot;
  end

  always_comb begin
    slot_t fill_slot;
    win_c3_d  = win_c2;
    fill_slot = slot_c2;
    if (cmd_c2.op == SLOT_READBACK && cmd_c2.stage == THIS_STAGE) begin
      if (cmd_c2.tbl == TBL_ENTRY && cmd_c2.parts[PART_TCAM]) fill_slot.tcam = rb_tcam;
      if (cmd_c2.tbl == TBL_LIMITS) fill_slot.limits = limits_q[cmd_c2.bank];
    end
    if (slot_c2_valid) win_c3_d[0].data[SLOT_W-1:0] = fill_slot;
  end

  always_comb begin
    slot_t fill_slot;
    win_c4_d  = win_c3;
    fill_slot = slot_c3;
    if (cmd_c3.op == SLOT_READBACK && cmd_c3.stage == THIS_STAGE && cmd_c3.tbl == TBL_ENTRY &&
        cmd_c3.parts[PART_SACT]) begin
      fill_slot.sact = rb_sact;
    end
    if (slot_c3_valid) win_c4_d[0].data[SLOT_W-1:0] = fill_slot;
  end

  // Window delay line
  always_ff @(posedge clk) begin
    win_c1  <= win_c1_d;
    win_c2  <= win_c1;
    win_c3  <= win_c3_d;
    win_out <= win_c4_d;
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        win_c1[lane].slot  <= 1'b0;
        win_c1[lane].pkt   <= 1'b0;
        win_c2[lane].slot  <= 1'b0;
        win_c2[lane].pkt   <= 1'b0;
        win_c3[lane].slot  <= 1'b0;
        win_c3[lane].pkt   <= 1'b0;
        win_out[lane].slot <= 1'b0;
        win_out[lane].pkt  <= 1'b0;
      end
    end
  end

  // STACK LIMITS
  // A limits commit ignores the stage field and writes the copy of every
  // stage, so a packet never sees the limits change between stages.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limits_q <= '0;
    end else if (slot_c2_valid && cmd_c2.op == SLOT_COMMIT && cmd_c2.tbl == TBL_LIMITS) begin
      limits_q[cmd_c2.bank] <= slot_c2.limits;
    end
  end

  // Limits of each lane's bank, selected by the window's bank flop at c2
  for (genvar lane = 0; lane < LANES; lane++) begin : g_limits
    assign limits_c2[lane] = limits_q[win_c2[lane].bank];
    assign bank_c1[lane]   = win_c1[lane].bank;
  end

  // MATCH
  for (genvar lane = 0; lane < LANES; lane++) begin : g_tkey
    assign tkey[lane] = {state_c2[lane], key_c2[lane]};
  end

  ppu_tcam #(
      .STAGE_ID(STAGE_ID)
  ) u_tcam (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_c2_valid(slot_c2_valid),
      .slot_c2      (cmd_c2),
      .slot_tcam    (slot_c2.tcam.word),
      .slot_c3_valid(slot_c3_valid),
      .slot_c3      (cmd_c3),
      .slot_sact    (slot_c3.sact.body),
      .rb_tcam      (rb_tcam),
      .rb_sact      (rb_sact),
      .bank         (bank_c1),
      .tkey         (tkey),
      .hit          (hit),
      .index        (index),
      .sact         (sact),
      .par          (par),
      .ev_valid     (tcam_ev_valid),
      .ev_bank      (tcam_ev_bank),
      .ev_table     (tcam_ev_table),
      .ev_index     (tcam_ev_index)
  );

  // WIDE ACTION WRITE AND READBACK (c3)
  // A slot cycle carries no packet, which leaves the single port of each
  // copy free for the write or the readback.
  assign wact_we = slot_c3_valid && cmd_c3.op == SLOT_COMMIT && cmd_c3.tbl == TBL_ENTRY &&
                   cmd_c3.parts[PART_WACT] && cmd_c3.stage == THIS_STAGE;
  assign wact_readback = slot_c3_valid && cmd_c3.op == SLOT_READBACK &&
                         cmd_c3.tbl == TBL_ENTRY && cmd_c3.parts[PART_WACT] && cmd_c3.stage == THIS_STAGE;

  assign wact_wdata.body = slot_c3.wact.body;
  assign wact_wdata.parity = ^slot_c3.wact.body ^ cmd_c3.bad_parity;

  // A lane reads its packet's bank, and a slot writes or reads its own.
  always_comb begin
    ram_ce[0] = wact_we || wact_readback || read_wact[0];
    ram_addr[0] = (wact_we || wact_readback) ? {cmd_c3.bank, cmd_c3.index} :
                                               {win_c3[0].bank, index[0]};
    ram_ce[1] = wact_we || read_wact[1];
    ram_addr[1] = wact_we ? {cmd_c3.bank, cmd_c3.index} : {win_c3[1].bank, index[1]};
  end

  // Only packet lookups check the parity, so a readback of a bad wide
  // action is never a detection.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_read_q   <= '0;
      fill_valid_q <= 1'b0;
    end else begin
      ram_read_q   <= read_wact;
      fill_valid_q <= wact_readback;
    end
  end

  always_ff @(posedge clk) begin
    ram_addr_q <= ram_addr;
  end

  assign fill_out.valid = fill_valid_q;
  assign fill_out.wact  = wact[0];

  // LANES
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane

    // c0 offset fix-up and shift
    always_ff @(posedge clk) begin
      parse_c1[lane] <= rec_in[lane].parse;
      if (fix_in[lane]) begin
        parse_c1[lane].done       <= 1'b1;
        parse_c1[lane].stop_stage <= rec_in[lane].undo.stop_stage;
        parse_c1[lane].flags      <= rec_in[lane].undo.flags;
        parse_c1[lane].code       <= rec_in[lane].undo.code;
        parse_c1[lane].mark_set   <= rec_in[lane].undo.mark_set;
        parse_c1[lane].mark       <= rec_in[lane].undo.mark;
        parse_c1[lane].off        <= rec_in[lane].undo.off;
      end
    end

    ppu_align u_align (
        .clk     (clk),
        .win     (win_in[lane].data),
        .wlen    (win_in[lane].meta.wlen),
        .off     (rec_in[lane].parse.off),
        .la      (la_c1[lane]),
        .la_valid(la_valid_c1[lane])
    );

    // c1 key and length field
    ppu_key u_key (
        .clk     (clk),
        .la      (la_c1[lane]),
        .la_valid(la_valid_c1[lane]),
        .kctl    (kctl_in[lane]),
        .key     (key_c2[lane]),
        .overrun (key_overrun_c2[lane])
    );

    always_ff @(posedge clk) begin
      state_c2[lane] <= parse_c1[lane].state;
      la_c2[lane]    <= la_c1[lane];
      la_c3[lane]    <= la_c2[lane];
      la_c4[lane]    <= la_c3[lane];
      csum_c3[lane]  <= csum_in[lane];
      csum_c4[lane]  <= csum_c3[lane];
    end

    // c1 to c3 length, stack and stop
    ppu_len #(
        .STAGE_ID(STAGE_ID)
    ) u_len (
        .clk        (clk),
        .rst_n      (rst_n),
        .la         (la_c1[lane]),
        .la_valid   (la_valid_c1[lane]),
        .len_byte   (kctl_in[lane].len_byte),
        .len_shift  (kctl_in[lane].len_shift),
        .len_width  (kctl_in[lane].len_width),
        .parse_c1   (parse_c1[lane]),
        .wlen       (win_c2[lane].meta.wlen),
        .key_overrun(key_overrun_c2[lane]),
        .limits     (limits_c2[lane]),
        .v4_bad     (v4_bad_in[lane]),
        .pkt        (win_c3[lane].pkt),
        .hit        (hit[lane]),
        .sact       (sact[lane]),
        .par        (par[lane]),
        .read_wact  (read_wact[lane]),
        .rec        (rec_out[lane]),
        .undo_armed (undo_armed[lane]),
        .writes     (writes[lane]),
        .off_c4     (off_c4[lane]),
        .vlan_c4    (vlan_c4[lane]),
        .mpls_c4    (mpls_c4[lane])
    );

    // c3 wide action read
    ppu_ram_sp #(
        .DEPTH(WACT_DEPTH),
        .WIDTH(WACT_W)
    ) u_wact (
        .clk  (clk),
        .ce   (ram_ce[lane]),
        .we   (wact_we),
        .addr (ram_addr[lane]),
        .wdata(wact_wdata),
        .rdata(wact[lane])
    );

    // c4 parity, extraction and checksum
    assign wact_bad[lane]      = ^wact[lane];
    assign wact_bad_read[lane] = ram_read_q[lane] && wact_bad[lane];
    assign extract[lane]       = writes[lane] && !wact_bad[lane];
    assign fix_out[lane]       = undo_armed[lane] && wact_bad[lane];

    always_ff @(posedge clk) begin
      kctl_out[lane] <= wact[lane].body.next_kctl;
    end

    ppu_xtr u_xtr (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(extract[lane]),
        .la      (la_c4[lane]),
        .xctl    (wact[lane].body.xctl),
        .hv_en   (wact[lane].body.hv_en),
        .hv_idx  (wact[lane].body.hv_idx),
        .vlan_cnt(vlan_c4[lane]),
        .mpls_cnt(mpls_c4[lane]),
        .res     (res[lane])
    );

    ppu_csum_parse u_csum (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (extract[lane]),
        .la       (la_c4[lane]),
        .off      (off_c4[lane]),
        .kind     (wact[lane].body.csum_kind),
        .v4_verify(wact[lane].body.v4_verify),
        .run_in   (csum_c4[lane]),
        .run_out  (csum_out[lane]),
        .v4_bad   (v4_bad_out[lane])
    );
  end

  // PARITY DETECTIONS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt <= '0;
    end else begin
      evt.count <= PARITY_COUNT_W'(tcam_ev_valid) + PARITY_COUNT_W'(wact_bad_read[0]) +
                   PARITY_COUNT_W'(wact_bad_read[1]);
      if (tcam_ev_valid) begin
        evt.table_id <= tcam_ev_table;
        evt.bank     <= tcam_ev_bank;
        evt.index    <= tcam_ev_index;
      end else begin
        evt.table_id <= PT_WACT;
        {evt.bank, evt.index} <= wact_bad_read[0] ? ram_addr_q[0] : ram_addr_q[1];
      end
    end
  end

endmodule
