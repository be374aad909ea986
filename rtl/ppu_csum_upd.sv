// Checksum words for the new header region, IPv4 first, then inner and outer L4.
module ppu_csum_upd
  import ppu_pkg::*;
(
  input  logic                      clk,

  // SLOT POSITIONS, one cycle ahead of the region
  input  logic [HLEN_W-1:0]         hlen,          // H'
  input  logic [1:0]                v4_act,        // index 0 outer, 1 inner
  input  logic [1:0][HLEN_W-1:0]    v4_start,
  input  logic [1:0][8:0]           v4_len,
  input  logic [1:0]                v4_update,     // parsed header, keep its residue
  input  logic [1:0][15:0]          v4_residue,
  input  logic [1:0]                l4_act,
  input  logic [1:0][HLEN_W-1:0]    l4_start,
  input  logic [1:0]                l4_udp,
  input  logic [1:0][15:0]          l4_len,        // L4 body length below H
  input  logic [1:0][15:0]          l4_body,       // body sum from H on
  input  logic [1:0]                ps_act,
  input  logic [1:0][HLEN_W-1:0]    ps_start,      // IP slot of the pseudo-header
  input  logic [1:0]                ps_v6,
  input  logic [15:0]               field_sum,     // PTP correctionField word sum

  input  logic [PHV_W-1:0]          region,

  // CHECKSUM WORDS, five cycles after the region, in write order
  output logic [ROLES-1:0]          patch_act,
  output logic [ROLES-1:0][HLEN_W-1:0] patch_pos,    // high byte, the low byte follows
  output logic [ROLES-1:0][15:0]    patch_value,
  output logic [1:0][15:0]          ptp_part       // sum(~C, ~field_sum) of each L4 word
);

  localparam int BYTES       = PHV_BYTES;
  localparam int WORDS       = BYTES / 2;
  localparam int GROUPS      = 16;
  localparam int GROUP_WORDS = WORDS / GROUPS;
  localparam int UNITS       = 4;           // outer IPv4, inner IPv4, outer L4, inner L4
  localparam int SUM_W       = 26;

  typedef logic [SUM_W-1:0] sum_t;

  function automatic logic [15:0] fold(sum_t x);
    logic [16:0] y;
    y = {1'b0, x[15:0]} + 17'(x[SUM_W-1:16]);
    return y[15:0] + 16'(y[16]);
  endfunction

  // Sum of three words in one carry-save step. A carry out of bit 15 wraps
  // to bit 0 because 2**16 is 1 modulo 65535, and the last carry selects an
  // incremented copy instead of rippling again. It equals fold(a + b + c).
  function automatic logic [15:0] fold3(logic [15:0] a, logic [15:0] b, logic [15:0] c);
    logic [15:0] sum_bits;
    logic [15:0] carry_bits;
    logic [16:0] partial;
    logic [15:0] bumped;
    sum_bits   = a ^ b ^ c;
    carry_bits = (a & b) | (a & c) | (b & c);
    partial    = {1'b0, sum_bits} + {1'b0, carry_bits[14:0], carry_bits[15]};
    bumped     = partial[15:0] + 16'd1;
    return partial[16] ? bumped : partial[15:0];
  endfunction

  function automatic logic [15:0] swap(logic [15:0] x);
    return {x[7:0], x[15:8]};
  endfunction

  function automatic logic [HLEN_W-1:0] csum_offset(logic udp);
    return udp ? HLEN_W'(6) : HLEN_W'(16);
  endfunction

  // BYTE MASKS
  // An L4 unit leaves out the words rewritten before it and adds their new
  // values back later, so every sum matches the sequential order.
  logic [1:0][BYTES-1:0]  v4_mask;
  logic [1:0][BYTES-1:0]  l4_mask;
  logic [1:0][BYTES-1:0]  ps_mask;
  logic [1:0][HLEN_W-1:0] v4_word;
  logic [1:0][HLEN_W-1:0] l4_word;

  for (genvar v = 0; v < 2; v++) begin : g_word
    assign v4_word[v] = v4_start[v] + HLEN_W'(10);
    assign l4_word[v] = l4_start[v] + csum_offset(l4_udp[v]);
  end

  logic [1:0][BYTES-1:0] v4_mask_q;
  logic [1:0][BYTES-1:0] l4_mask_q;
  logic [1:0][BYTES-1:0] ps_mask_q;

  always_comb begin
    for (int t = 0; t < BYTES; t++) begin
      logic [HLEN_W-1:0] pos;
      logic              v4_hit;
      pos = HLEN_W'(t);
      v4_hit = 1'b0;
      for (int v = 0; v < 2; v++) begin
        v4_mask[v][t] = v4_act[v] && pos >= v4_start[v]
                        && pos < v4_start[v] + HLEN_W'(v4_len[v])
                        && pos != v4_word[v] && pos != v4_word[v] + 1'b1;
        v4_hit = v4_hit || (v4_act[v] && (pos == v4_word[v] || pos == v4_word[v] + 1'b1));
      end
      for (int v = 0; v < 2; v++) begin
        logic earlier_hit;
        earlier_hit = v4_hit;
        if (v == 0) begin
          earlier_hit = earlier_hit
                        || (l4_act[1] && (pos == l4_word[1] || pos == l4_word[1] + 1'b1));
        end
        l4_mask[v][t] = l4_act[v] && pos >= l4_start[v] && pos < hlen
                        && pos != l4_word[v] && pos != l4_word[v] + 1'b1 && !earlier_hit;
        ps_mask[v][t] = l4_act[v] && ps_act[v]
                        && pos >= ps_start[v] + (ps_v6[v] ? HLEN_W'(8) : HLEN_W'(12))
                        && pos < ps_start[v] + (ps_v6[v] ? HLEN_W'(40) : HLEN_W'(20));
      end
    end
  end

  // SCALARS
  // Position parities, the length and body terms, and which rewritten words
  // fall inside each L4 range, all settled before the region arrives. They
  // travel along with the sums.
  typedef struct packed {
    logic [1:0]              v4_act;
    logic [1:0]              v4_update;
    logic [1:0][15:0]        v4_residue;
    logic [1:0]              v4_odd;
    logic [1:0][HLEN_W-1:0]  v4_word;
    logic [1:0]              l4_act;
    logic [1:0]              l4_udp;
    logic [1:0]              l4_odd;
    logic [1:0]              ps_odd;
    logic [1:0][HLEN_W-1:0]  l4_word;
    logic [1:0][15:0]        l4_len_new;     // len'
    logic [1:0][15:0]        l4_body_turned; // B'
    logic [1:0][1:0]         v4_in_l4;       // [L4 level][IPv4 level]
    logic                    inner_in_outer;
    logic [15:0]             field_sum;
  } info_t;

  info_t info;
  info_t info_q [1:6];

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      logic [HLEN_W-1:0] span;
      span = hlen - l4_start[v];
      info.l4_len_new[v]     = l4_len[v] + 16'(span);
      info.l4_body_turned[v] = span[0] ? swap(l4_body[v]) : l4_body[v];

      info.v4_act[v]     = v4_act[v];
      info.v4_update[v]  = v4_update[v];
      info.v4_residue[v] = v4_residue[v];
      info.v4_odd[v]     = v4_start[v][0];
      info.v4_word[v]    = v4_word[v];
      info.l4_act[v]     = l4_act[v];
      info.l4_udp[v]     = l4_udp[v];
      info.l4_odd[v]     = l4_start[v][0];
      info.ps_odd[v]     = ps_start[v][0];
      info.l4_word[v]    = l4_word[v];
      for (int w = 0; w < 2; w++) begin
        info.v4_in_l4[v][w] = v4_act[w] && v4_word[w] >= l4_start[v] && v4_word[w] + HLEN_W'(2) <= hlen;
      end
    end
    info.inner_in_outer = l4_act[1] && l4_word[1] >= l4_start[0];
    info.field_sum      = field_sum;
  end

  always_ff @(posedge clk) begin
    info_q[1] <= info;
    for (int s = 2; s <= 6; s++) begin
      info_q[s] <= info_q[s-1];
    end
    v4_mask_q <= v4_mask;
    l4_mask_q <= l4_mask;
    ps_mask_q <= ps_mask;
  end

  // Protocol, len' and B' of each L4 unit, a cycle after the positions
  logic [1:0][15:0] l4_extra_q;
  logic [1:0][15:0] l4_extra_q2;

  always_ff @(posedge clk) begin
    for (int v = 0; v < 2; v++) begin
      l4_extra_q[v] <= fold3(info_q[1].l4_udp[v] ? 16'd17 : 16'd6, info_q[1].l4_len_new[v],
                             info_q[1].l4_body_turned[v]);
    end
    l4_extra_q2 <= l4_extra_q;
  end

  // WORD SUMS
  // A byte goes to the high or low half of its word by the parity of its
  // range start, so one tree serves any alignment. The pseudo-header has its
  // own word because a short IP slot lets it overlap the L4 range.
  function automatic logic [15:0] range_word(logic [7:0] b0, logic [7:0] b1, logic m0, logic m1,
                                             logic odd);
    logic [7:0] first;
    logic [7:0] second;
    first  = m0 ? b0 : 8'h00;
    second = m1 ? b1 : 8'h00;
    return odd ? {second, first} : {first, second};
  endfunction

  logic [UNITS-1:0][GROUPS-1:0][20:0] group_sum;
  logic [UNITS-1:0][GROUPS-1:0][20:0] group_q;

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_sum[u][g] = '0;
        for (int i = g * GROUP_WORDS; i < (g + 1) * GROUP_WORDS; i++) begin
          logic [7:0] b0;
          logic [7:0] b1;
          b0 = region[16*i +: 8];
          b1 = region[16*i+8 +: 8];
          if (u < 2) begin
            group_sum[u][g] = group_sum[u][g]
                              + 21'(range_word(b0, b1, v4_mask_q[u][2*i], v4_mask_q[u][2*i+1],
                                               info_q[1].v4_odd[u]));
          end else begin
            group_sum[u][g] = group_sum[u][g]
                              + 21'(range_word(b0, b1, l4_mask_q[u-2][2*i], l4_mask_q[u-2][2*i+1],
                                               info_q[1].l4_odd[u-2]))
                              + 21'(range_word(b0, b1, ps_mask_q[u-2][2*i], ps_mask_q[u-2][2*i+1],
                                               info_q[1].ps_odd[u-2]));
          end
        end
      end
    end
  end

  sum_t [UNITS-1:0] total_q;

  always_ff @(posedge clk) begin
    group_q <= group_sum;
    for (int u = 0; u < UNITS; u++) begin
      sum_t total;
      total = '0;
      for (int g = 0; g < GROUPS; g++) begin
        total = total + SUM_W'(group_q[u][g]);
      end
      total_q[u] <= total;
    end
  end

  // IPV4 RESULTS AND L4 BASES
  // The L4 bases are folded here already, and each new IPv4 checksum is
  // turned to the byte order of every L4 range that covers it, which leaves
  // the next cycle one sum of three words. An early fold gives the same sum.
  logic [1:0][15:0]      v4_new_q;
  logic [1:0][15:0]      l4_base_q;
  logic [1:0][1:0][15:0] v4_term_q;     // [L4 level][IPv4 level]

  always_ff @(posedge clk) begin
    logic [1:0][15:0] v4_new;
    for (int v = 0; v < 2; v++) begin
      v4_new[v]    = ~fold(total_q[v]
                           + SUM_W'(info_q[3].v4_update[v] ? info_q[3].v4_residue[v] : 16'h0000));
      v4_new_q[v]  <= v4_new[v];
      l4_base_q[v] <= fold(total_q[2+v] + SUM_W'(l4_extra_q2[v]));
    end
    for (int l = 0; l < 2; l++) begin
      for (int w = 0; w < 2; w++) begin
        if (!info_q[3].v4_in_l4[l][w]) begin
          v4_term_q[l][w] <= 16'h0000;
        end else if (info_q[3].v4_odd[w] ^ info_q[3].l4_odd[l]) begin
          v4_term_q[l][w] <= swap(v4_new[w]);
        end else begin
          v4_term_q[l][w] <= v4_new[w];
        end
      end
    end
  end

  // INNER L4, THEN OUTER L4
  function automatic logic [15:0] l4_result(logic [15:0] sum, logic udp);
    logic [15:0] result;
    result = ~sum;
    // zero means no checksum in UDP
    return (udp && result == 16'h0000) ? 16'hFFFF : result;
  endfunction

  logic [15:0]      inner_new_q;
  logic [15:0]      outer_part_q;
  logic [1:0][15:0] v4_new_q2;

  always_ff @(posedge clk) begin
    inner_new_q  <= l4_result(fold3(l4_base_q[1], v4_term_q[1][0], v4_term_q[1][1]),
                              info_q[4].l4_udp[1]);
    outer_part_q <= fold3(l4_base_q[0], v4_term_q[0][0], v4_term_q[0][1]);
    v4_new_q2    <= v4_new_q;
  end

  logic [15:0]      outer_new_q;
  logic [15:0]      inner_new_q2;
  logic [1:0][15:0] v4_new_q3;
  logic [1:0][15:0] ptp_part_q;

  // The PTP parts are taken beside the final words. The outer one adds the
  // complemented field sum to the outer sum directly, except where a UDP
  // zero result went out as 0xFFFF, whose complement is 0x0000.
  always_ff @(posedge clk) begin
    logic [15:0] inner_term;
    logic [15:0] outer_sum;
    logic [15:0] field_inv;
    logic [15:0] inner_inv;
    inner_term   = (info_q[5].l4_odd[1] ^ info_q[5].l4_odd[0]) ? swap(inner_new_q) : inner_new_q;
    if (!info_q[5].inner_in_outer) begin
      inner_term = 16'h0000;
    end
    outer_sum    = fold(SUM_W'(outer_part_q) + SUM_W'(inner_term));
    field_inv    = ~info_q[5].field_sum;
    inner_inv    = ~inner_new_q;
    outer_new_q  <= l4_result(outer_sum, info_q[5].l4_udp[0]);
    inner_new_q2 <= inner_new_q;
    v4_new_q3    <= v4_new_q2;

    ptp_part_q[1] <= fold(SUM_W'(inner_inv) + SUM_W'(field_inv));
    if (info_q[5].l4_udp[0] && outer_sum == 16'hFFFF) begin
      ptp_part_q[0] <= field_inv;
    end else begin
      ptp_part_q[0] <= fold3(outer_part_q, inner_term, field_inv);
    end
  end

  // CHECKSUM WORDS
  // The caller writes them into the region in this order, so a later word
  // wins a shared byte as in the sequential rewrite.
  always_comb begin
    for (int v = 0; v < 2; v++) begin
      patch_act[v]   = info_q[6].v4_act[v];
      patch_pos[v]   = info_q[6].v4_word[v];
      patch_value[v] = v4_new_q3[v];
    end
    patch_act[2]   = info_q[6].l4_act[1];
    patch_pos[2]   = info_q[6].l4_word[1];
    patch_value[2] = inner_new_q2;
    patch_act[3]   = info_q[6].l4_act[0];
    patch_pos[3]   = info_q[6].l4_word[0];
    patch_value[3] = outer_new_q;
  end

  assign ptp_part = ptp_part_q;

endmodule
