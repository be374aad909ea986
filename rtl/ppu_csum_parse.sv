// Parse-time checksum work of one stage: IPv4 verify and the lane checksum state.
module ppu_csum_parse
  import ppu_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic       [ LA_W-1:0] la,
    input  logic       [OFF_W-1:0] off,
    input  csum_kind_e             kind,
    input  logic                   v4_verify,
    input  csum_run_t              run_in,
    output csum_run_t              run_out,
    output logic                   v4_bad
);

  localparam int IHL_MIN = 5;
  localparam int IHL_MAX = 15;
  localparam int HEADER_CSUM_WORD = 5;  // header checksum, bytes 10 and 11
  localparam int HEADER_CSUM_ROW = HEADER_CSUM_WORD / 2;
  localparam int BASE_W = 20;  // IHL_MIN rows of two words
  localparam int OPTION_ROWS = IHL_MAX - IHL_MIN;
  localparam int SUM_W = 24;

  // ONES' COMPLEMENT ARITHMETIC
  function automatic logic [8:0] byte_add(input logic [7:0] a, input logic [7:0] b,
                                          input logic carry_in);
    return 9'(a) + 9'(b) + 9'(carry_in);
  endfunction

  // End-around-carry add, fold(a + b) for inputs up to 0xFFFF. Each byte is
  // added with and without a carry in at once, and the carries only select.
  function automatic logic [15:0] eac_add(input logic [15:0] a, input logic [15:0] b);
    logic [8:0] low_plain;
    logic [8:0] low_plus;
    logic [8:0] high_plain;
    logic [8:0] high_plus;
    logic       wrap;
    logic       middle;

    low_plain  = byte_add(a[7:0], b[7:0], 1'b0);
    low_plus   = byte_add(a[7:0], b[7:0], 1'b1);
    high_plain = byte_add(a[15:8], b[15:8], 1'b0);
    high_plus  = byte_add(a[15:8], b[15:8], 1'b1);
    wrap       = low_plain[8] ? high_plus[8] : high_plain[8];
    middle     = wrap ? low_plus[8] : low_plain[8];
    return {middle ? high_plus[7:0] : high_plain[7:0], wrap ? low_plus[7:0] : low_plain[7:0]};
  endfunction

  // The result is zero only for a zero input.
  function automatic logic [15:0] fold(input logic [SUM_W-1:0] value);
    return eac_add(value[15:0], 16'(value[SUM_W-1:16]));
  endfunction

  // A carry out of bit 15 weighs 2^16, which is 1 modulo 0xFFFF, so it
  // wraps to bit 0. The outputs are both zero only for zero inputs.
  function automatic logic [1:0][15:0] csa(input logic [15:0] a, input logic [15:0] b,
                                           input logic [15:0] c);
    logic [15:0] carry;

    carry = (a & b) | (a & c) | (b & c);
    return {{carry[14:0], carry[15]}, a ^ b ^ c};
  endfunction

  function automatic logic [15:0] word_at(input logic [LA_W-1:0] data, input int index);
    return {data[16*index+:8], data[16*index+8+:8]};
  endfunction

  typedef struct packed {
    logic [BASE_W-1:0]            ip4_base;   // rows below IHL_MIN, checksum included
    logic                         base_rest;  // a header word other than the checksum is set
    logic [OPTION_ROWS-1:0][15:0] opt_rows;   // option rows, folded, not yet masked
    logic [OPTION_ROWS-1:0]       opt_take;   // option row lies below IHL
    logic                         hc_ones;    // checksum field is 0xFFFF
    logic                         ihl_ok;
    logic [SUM_W-1:0]             pseudo;
    logic [15:0]                  plen;
    logic [OFF_W-1:0]             pend;
    logic [15:0]                  l4len;
    logic [OFF_W-1:0]             off;
    csum_kind_e                   kind;
    logic                         v4_verify;
  } early_t;

  // HEADER SUMS
  // Option rows are registered whole and masked one cycle later, which keeps
  // the IHL decode out of the wide sum.
  logic   [       3:0] ihl;
  logic   [       5:0] hdr_bytes;
  logic                level;
  logic   [BASE_W-1:0] base_full;
  logic   [BASE_W-1:0] base_short;
  logic                rest_short;
  early_t              early;

  assign ihl       = la[3:0];
  assign hdr_bytes = {ihl, 2'b00};

  always_comb begin
    case (kind)
      CK_INNER_IPV4, CK_INNER_IPV6, CK_INNER_UDP, CK_INNER_TCP: level = 1'b1;
      default:                                                  level = 1'b0;
    endcase
  end

  // A header shorter than IHL_MIN rows still gets its exact sum, and the
  // checksum word is added alone when its row lies above IHL.
  always_comb begin
    base_full  = '0;
    base_short = '0;
    rest_short = 1'b0;
    for (int w = 0; w < 2 * IHL_MIN; w++) begin
      base_full += BASE_W'(word_at(la, w));
      if (w < 2 * (IHL_MIN - 1) && w / 2 < int'(ihl)) begin
        base_short += BASE_W'(word_at(la, w));
        if (w != HEADER_CSUM_WORD) rest_short |= (word_at(la, w) != '0);
      end
    end
    if (int'(ihl) <= HEADER_CSUM_ROW) base_short += BASE_W'(word_at(la, HEADER_CSUM_WORD));
  end

  always_comb begin
    early.ihl_ok    = (ihl >= 4'(IHL_MIN));
    early.ip4_base  = early.ihl_ok ? base_full : base_short;
    early.base_rest = early.ihl_ok || rest_short;  // word 0 holds IHL
    for (int r = 0; r < OPTION_ROWS; r++) begin
      early.opt_rows[r] =
          eac_add(word_at(la, 2 * (IHL_MIN + r)), word_at(la, 2 * (IHL_MIN + r) + 1));
      early.opt_take[r] = (int'(ihl) > IHL_MIN + r);
    end
    early.hc_ones = (word_at(la, HEADER_CSUM_WORD) == 16'hffff);

    early.pseudo  = '0;
    if (kind == CK_OUTER_IPV4 || kind == CK_INNER_IPV4) begin
      for (int i = 6; i < 10; i++) early.pseudo += SUM_W'(word_at(la, i));
      early.plen = word_at(la, 1) - 16'(hdr_bytes);
      early.pend = off + OFF_W'(hdr_bytes);
    end else begin
      for (int i = 4; i < 20; i++) early.pseudo += SUM_W'(word_at(la, i));
      early.plen = word_at(la, 2);
      early.pend = off + OFF_W'(40);
    end

    early.l4len     = run_in.ip_plen[level] + 16'(run_in.ip_pend[level]) - 16'(off);
    early.off       = off;
    early.kind      = kind;
    early.v4_verify = v4_verify;
  end

  // FIRST REGISTER
  early_t    early_q;
  csum_run_t run_q;
  logic      valid_q;

  always_ff @(posedge clk) begin
    early_q <= early;
    run_q   <= run_in;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= 1'b0;
    else valid_q <= in_valid;
  end

  // OPTION ROWS AND FOLD
  // The header sum is reduced modulo 0xFFFF in carry-save form and ends in
  // one end-around-carry add, which gives its fold without a wide adder.
  localparam int TERMS = 2 + OPTION_ROWS;

  logic      [TERMS-1:0][15:0] term;
  logic      [      7:0][15:0] tier1;
  logic      [      5:0][15:0] tier2;
  logic      [      3:0][15:0] tier3;
  logic      [      2:0][15:0] tier4;
  logic      [      1:0][15:0] tier5;
  logic      [     15:0]       ip4_fold;
  logic                        ip4_ones;
  logic      [     15:0]       ip4_residue;
  logic                        level_q;
  csum_run_t                   run_next;
  logic                        bad_next;

  always_comb begin
    term[0] = early_q.ip4_base[15:0];
    term[1] = 16'(early_q.ip4_base[BASE_W-1:16]);
    for (int r = 0; r < OPTION_ROWS; r++) begin
      term[2+r] = early_q.opt_take[r] ? early_q.opt_rows[r] : '0;
    end
  end

  // twelve terms to two in five levels
  always_comb begin
    for (int i = 0; i < 4; i++) tier1[2*i+:2] = csa(term[3*i], term[3*i+1], term[3*i+2]);
    for (int i = 0; i < 2; i++) tier2[2*i+:2] = csa(tier1[3*i], tier1[3*i+1], tier1[3*i+2]);
    tier2[5:4] = tier1[7:6];
    for (int i = 0; i < 2; i++) tier3[2*i+:2] = csa(tier2[3*i], tier2[3*i+1], tier2[3*i+2]);
    tier4[1:0] = csa(tier3[0], tier3[1], tier3[2]);
    tier4[2]   = tier3[3];
    tier5      = csa(tier4[0], tier4[1], tier4[2]);
  end

  // The fold is 0xFFFF when the carry-save pair adds to 0xFFFF or 0x1FFFE,
  // and that test needs no carry chain.
  assign ip4_fold = eac_add(tier5[0], tier5[1]);
  assign ip4_ones = ((tier5[0] ^ tier5[1]) == 16'hffff) || ((tier5[0] & tier5[1]) == 16'hffff);
  assign level_q  = early_q.kind inside {CK_INNER_IPV4, CK_INNER_IPV6, CK_INNER_UDP, CK_INNER_TCP};

  // The residue fold(~HC + ~S) equals the complement of the whole header sum
  // modulo 0xFFFF, except that it is 0 when HC and S are both 0xFFFF. With
  // HC = 0xFFFF, S is 0xFFFF when the sum is a multiple of 0xFFFF and a word
  // other than HC is set.
  always_comb begin
    if (!ip4_ones) begin
      ip4_residue = ~ip4_fold;
    end else if (early_q.hc_ones && early_q.base_rest) begin
      ip4_residue = 16'h0000;
    end else begin
      ip4_residue = 16'hffff;
    end
  end

  always_comb begin
    run_next = run_q;
    bad_next = 1'b0;
    if (valid_q) begin
      bad_next = early_q.v4_verify && (!early_q.ihl_ok || !ip4_ones);
      case (early_q.kind)
        CK_OUTER_IPV4, CK_INNER_IPV4: begin
          run_next.pseudo[level_q]   = fold(early_q.pseudo);
          run_next.ip_plen[level_q]  = early_q.plen;
          run_next.ip_pend[level_q]  = early_q.pend;
          run_next.ip4sum[level_q]   = ip4_residue;
          run_next.ip4valid[level_q] = 1'b1;
        end
        CK_OUTER_IPV6, CK_INNER_IPV6: begin
          run_next.pseudo[level_q]  = fold(early_q.pseudo);
          run_next.ip_plen[level_q] = early_q.plen;
          run_next.ip_pend[level_q] = early_q.pend;
        end
        CK_OUTER_UDP, CK_INNER_UDP: begin
          run_next.l4kind[level_q]  = L4_UDP;
          run_next.l4start[level_q] = early_q.off;
          run_next.l4len[level_q]   = early_q.l4len;
        end
        CK_OUTER_TCP, CK_INNER_TCP: begin
          run_next.l4kind[level_q]  = L4_TCP;
          run_next.l4start[level_q] = early_q.off;
          run_next.l4len[level_q]   = early_q.l4len;
        end
        default: ;
      endcase
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    run_out <= run_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) v4_bad <= 1'b0;
    else v4_bad <= bad_next;
  end

endmodule
