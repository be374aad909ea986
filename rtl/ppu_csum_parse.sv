// Parse-time checksum work of one stage: IPv4 verify and the lane checksum state.
module ppu_csum_parse
  import ppu_pkg::*;
(
  input  logic              clk,
  input  logic              rst_n,
  input  logic              in_valid,
  input  logic [LA_W-1:0]   la,
  input  logic [OFF_W-1:0]  off,
  input  csum_kind_e        kind,
  input  logic              v4_verify,
  input  csum_run_t         run_in,
  output csum_run_t         run_out,
  output logic              v4_bad
);

  localparam int IP4_WORDS = 30;   // 15 x 4 bytes
  localparam int HC_WORD   = 5;    // header checksum, bytes 10 and 11
  localparam int SUM_W     = 24;

  // Fold to 16 bits with the end-around carry. Two passes are exact for
  // any SUM_W-bit input, and the result is zero only for a zero input.
  function automatic logic [15:0] fold(input logic [SUM_W-1:0] value);
    logic [16:0] first;

    first = 17'(value[15:0]) + 17'(value[SUM_W-1:16]);
    return first[15:0] + 16'(first[16]);
  endfunction

  function automatic logic [15:0] word_at(input logic [LA_W-1:0] data, input int index);
    return {data[16*index +: 8], data[16*index+8 +: 8]};
  endfunction

  typedef struct packed {
    logic [SUM_W-1:0]   ip4_total;   // all IPv4 header words, checksum included
    logic               hc_ones;     // checksum field is 0xFFFF
    logic               ihl_ok;
    logic [SUM_W-1:0]   pseudo;
    logic [15:0]        plen;
    logic [OFF_W-1:0]   pend;
    logic [15:0]        l4len;
    logic [OFF_W-1:0]   off;
    csum_kind_e         kind;
    logic               v4_verify;
  } early_t;

  // HEADER SUMS
  logic [3:0]        ihl;
  logic [5:0]        hdr_bytes;
  logic              level;
  early_t            early;

  assign ihl       = la[3:0];
  assign hdr_bytes = {ihl, 2'b00};

  always_comb begin
    case (kind)
      CK_INNER_IPV4, CK_INNER_IPV6, CK_INNER_UDP, CK_INNER_TCP: level = 1'b1;
      default:                                                  level = 1'b0;
    endcase
  end

  always_comb begin
    early.ip4_total = '0;
    for (int i = 0; i < IP4_WORDS; i++) begin
      if (i < 2 * int'(ihl) || i == HC_WORD) early.ip4_total += SUM_W'(word_at(la, i));
    end
    early.hc_ones = (word_at(la, HC_WORD) == 16'hffff);
    early.ihl_ok  = (ihl >= 4'd5);

    early.pseudo = '0;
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
    else        valid_q <= in_valid;
  end

  // FOLD AND STATE UPDATE
  // The residue fold(~HC + ~S) equals the complement of the whole header sum
  // modulo 0xFFFF, except that it is 0 when HC and S are both 0xFFFF.
  logic [15:0] ip4_fold;
  logic [15:0] ip4_residue;
  logic        level_q;
  csum_run_t   run_next;
  logic        bad_next;

  assign ip4_fold = fold(early_q.ip4_total);
  assign level_q  = early_q.kind inside {CK_INNER_IPV4, CK_INNER_IPV6, CK_INNER_UDP, CK_INNER_TCP};

  always_comb begin
    if (ip4_fold != 16'hffff) begin
      ip4_residue = ~ip4_fold;
    end else if (early_q.hc_ones && early_q.ip4_total != SUM_W'(16'hffff)) begin
      ip4_residue = 16'h0000;
    end else begin
      ip4_residue = 16'hffff;
    end
  end

  always_comb begin
    run_next = run_q;
    bad_next = 1'b0;
    if (valid_q) begin
      bad_next = early_q.v4_verify && (!early_q.ihl_ok || ip4_fold != 16'hffff);
      case (early_q.kind)
        CK_OUTER_IPV4, CK_INNER_IPV4: begin
          run_next.pseudo[level_q]   = fold(early_q.pseudo);
          run_next.ip_plen[level_q]  = early_q.plen;
          run_next.ip_pend[level_q]  = early_q.pend;
          run_next.ip4sum[level_q]   = ip4_residue;
          run_next.ip4valid[level_q] = 1'b1;
        end
        CK_OUTER_IPV6, CK_INNER_IPV6: begin
          run_next.pseudo[level_q]   = fold(early_q.pseudo);
          run_next.ip_plen[level_q]  = early_q.plen;
          run_next.ip_pend[level_q]  = early_q.pend;
        end
        CK_OUTER_UDP, CK_INNER_UDP: begin
          run_next.l4kind[level_q]   = L4_UDP;
          run_next.l4start[level_q]  = early_q.off;
          run_next.l4len[level_q]    = early_q.l4len;
        end
        CK_OUTER_TCP, CK_INNER_TCP: begin
          run_next.l4kind[level_q]   = L4_TCP;
          run_next.l4start[level_q]  = early_q.off;
          run_next.l4len[level_q]    = early_q.l4len;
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
    else        v4_bad <= bad_next;
  end

endmodule
