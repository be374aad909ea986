// Next offset and stop decision of one stage in one lane.
module ppu_len
  import ppu_pkg::*;
  import ppu_lane_pkg::*;
#(
    parameter int STAGE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // c1
    input logic   [       LA_W-1:0] la,
    input logic   [   LA_BYTES-1:0] la_valid,
    input logic   [     KSEL_W-1:0] len_byte,
    input logic   [LEN_SHIFT_W-1:0] len_shift,
    input logic   [LEN_WIDTH_W-1:0] len_width,
    input parse_t                   parse_c1,

    // c2
    input logic    [WLEN_W-1:0] wlen,
    input logic                 key_overrun,
    input limits_t              limits,
    input logic                 v4_bad,       // from the stage before

    // c3
    input  logic       pkt,
    input  logic       hit,
    input  sact_body_t sact,
    input  logic       par,
    output logic       read_wact,

    // c4
    output rec_t             rec,
    output logic             undo_armed,
    output logic             writes,      // the stage extracts
    output logic [OFF_W-1:0] off_c4,
    output logic [CNT_W-1:0] vlan_c4,
    output logic [CNT_W-1:0] mpls_c4
);

  localparam int MODES = 4;
  localparam int ROUND_W = 2;  // round-up to a multiple of 4

  // c1 to c2
  logic        [FIELD_W-1:0]            field_d;
  logic        [FIELD_W-1:0]            field;
  logic                                 field_overrun_d;
  logic                                 field_overrun;
  parse_t                               parse_c2;

  // c2 to c3
  logic        [  MODES-1:0][LEN_W-1:0] base_d;  // offset plus field term
  logic        [  MODES-1:0][LEN_W-1:0] base;
  logic signed [  MODES-1:0][  LEN_W:0] room_d;  // window left past the base
  logic signed [  MODES-1:0][  LEN_W:0] room;
  logic        [ROUND_W-1:0]            field_low;
  logic        [  CNT_W-1:0]            vlan_inc;
  logic        [  CNT_W-1:0]            mpls_inc;
  logic                                 vlan_over;
  logic                                 mpls_over;
  logic                                 key_overrun_c3;
  logic                                 field_overrun_c3;
  parse_t                               parse_c3;

  // c3
  logic                                 live;
  logic        [ROUND_W-1:0]            term_low;
  logic        [ROUND_W-1:0]            round_up;
  logic        [  LEN_W-1:0]            base_sel;
  logic signed [    LEN_W:0]            room_sel;
  logic        [  LEN_W-1:0]            length_add;
  logic signed [    LEN_W:0]            length_signed;
  logic        [  OFF_W-1:0]            next_off;
  logic                                 overrun;
  logic                                 no_match;
  logic                                 depth;
  logic                                 stop;
  logic                                 accept;
  err_code_e                            err;
  parse_t                               parse_d;
  undo_t                                undo_d;

  // LENGTH FIELD (c1)
  always_comb begin
    logic [FIELD_W-1:0] mask;
    mask = ~({FIELD_W{1'b1}} << len_width);
    field_d = (la[8*len_byte+:8] >> len_shift) & mask;
    field_overrun_d = !la_valid[len_byte];
  end

  always_ff @(posedge clk) begin
    field         <= field_d;
    field_overrun <= field_overrun_d;
    parse_c2      <= parse_c1;
  end

  // MATCH-INDEPENDENT TERMS (c2)
  always_comb begin
    base_d[LEN_FIXED] = LEN_W'(parse_c2.off);
    base_d[LEN_X1]    = LEN_W'(parse_c2.off) + LEN_W'(field);
    base_d[LEN_X4]    = LEN_W'(parse_c2.off) + LEN_W'({field, 2'b00});
    base_d[LEN_X8]    = LEN_W'(parse_c2.off) + LEN_W'({field, 3'b000});
    for (int m = 0; m < MODES; m++) begin
      room_d[m] = $signed({1'b0, LEN_W'(wlen)}) - $signed({1'b0, base_d[m]});
    end
  end

  always_ff @(posedge clk) begin
    base             <= base_d;
    room             <= room_d;
    field_low        <= field[ROUND_W-1:0];
    vlan_inc         <= parse_c2.vlan + 1'b1;
    mpls_inc         <= parse_c2.mpls + 1'b1;
    vlan_over        <= ({1'b0, parse_c2.vlan} + 1'b1) > {1'b0, limits.vlan};
    mpls_over        <= ({1'b0, parse_c2.mpls} + 1'b1) > {1'b0, limits.mpls};
    key_overrun_c3   <= key_overrun;
    field_overrun_c3 <= field_overrun;
    parse_c3         <= parse_c2;
    if (v4_bad) begin
      parse_c3.flags <= parse_c2.flags | (ERR_CLASSES'(1) << (ERR_CSUM - 1));
      if (parse_c2.code == ERR_NONE) parse_c3.code <= ERR_CSUM;
    end
  end

  // NEXT OFFSET (c3)
  // The round-up depends only on the low two bits of the field term, which
  // are zero except in mode x1. It is a two-bit add on the constant, to keep
  // the loop through c3 short.
  assign live = pkt && !parse_c3.done;
  assign base_sel = base[sact.len_mode];
  assign room_sel = room[sact.len_mode];
  assign term_low = (sact.len_mode == LEN_X1) ? field_low : '0;
  assign round_up = sact.round4 ? -(term_low + sact.len_const[ROUND_W-1:0]) : '0;

  assign length_add = LEN_W'(sact.len_const) + LEN_W'(round_up);
  assign next_off = OFF_W'(base_sel + length_add);
  assign length_signed = {1'b0, length_add};

  // STOP DECISION
  assign no_match = !hit;
  assign overrun  = key_overrun_c3 ||
                    (hit && sact.len_mode != LEN_FIXED && field_overrun_c3) ||
                    (hit && length_signed > room_sel);
  assign depth    = hit && ((sact.stack_op == STK_VLAN && vlan_over) ||
                            (sact.stack_op == STK_MPLS && mpls_over));
  assign stop = par || overrun || no_match || depth;
  assign accept = !stop && sact.accept;

  always_comb begin
    if (par) begin
      err = ERR_PARITY;
    end else if (overrun) begin
      err = ERR_OVERRUN;
    end else if (no_match) begin
      err = ERR_NO_MATCH;
    end else begin
      err = ERR_DEPTH;
    end
  end

  assign read_wact = live && hit;

  // STATE UPDATE
  always_comb begin
    parse_d = parse_c3;
    if (live && stop) begin
      parse_d.done       = 1'b1;
      parse_d.stop_stage = STAGE_W'(STAGE_ID);
      parse_d.code       = (parse_c3.code == ERR_NONE) ? err : parse_c3.code;
      parse_d.flags      = parse_c3.flags | (ERR_CLASSES'(1) << (err - 1'b1));
    end else if (live) begin
      parse_d.state = sact.next_state;
      parse_d.off   = next_off;
      if (sact.stack_op == STK_VLAN) parse_d.vlan = vlan_inc;
      if (sact.stack_op == STK_MPLS) parse_d.mpls = mpls_inc;
      if (sact.mark_en && !parse_c3.mark_set) begin
        parse_d.mark     = MARK_W'(parse_c3.off) + MARK_W'(sact.mark_const);
        parse_d.mark_set = 1'b1;
      end
      parse_d.done       = accept;
      parse_d.stop_stage = STAGE_W'(STAGE_ID);
    end
  end

  // Parity undo
  // A bad wide action stops the parse here as if the stage had never run.
  always_comb begin
    undo_d.stop_stage = STAGE_W'(STAGE_ID);
    undo_d.flags      = parse_c3.flags | (ERR_CLASSES'(1) << (ERR_PARITY - 1));
    undo_d.code       = (parse_c3.code == ERR_NONE) ? ERR_PARITY : parse_c3.code;
    undo_d.mark_set   = parse_c3.mark_set;
    undo_d.mark       = parse_c3.mark;
    undo_d.off        = parse_c3.off;
  end

  always_ff @(posedge clk) begin
    rec.parse <= parse_d;
    rec.undo  <= undo_d;
    off_c4    <= parse_c3.off;
    vlan_c4   <= parse_c3.vlan;
    mpls_c4   <= parse_c3.mpls;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      undo_armed <= 1'b0;
      writes     <= 1'b0;
    end else begin
      undo_armed <= live && hit && !par;
      writes     <= live && !stop;
    end
  end

endmodule
