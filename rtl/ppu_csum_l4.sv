// End-of-parse L4 body sum of one checksum role over the header window.
module ppu_csum_l4
  import ppu_pkg::*;
(
    input  logic                  clk,
    input  logic     [ WIN_W-1:0] window,
    input  logic     [WLEN_W-1:0] wlen,
    input  logic     [ OFF_W-1:0] pay_off,
    input  l4_kind_e              l4kind,
    input  logic     [ OFF_W-1:0] l4start,
    input  logic     [      15:0] pseudo,
    input  logic     [      15:0] l4len,
    output logic     [      15:0] sum,
    output logic     [      15:0] l4len_out,
    output logic                  sum_valid
);

  localparam int GROUPS = 32;
  localparam int GROUP_BYTES = WIN_BYTES / GROUPS;
  localparam int PART_W = 8 + $clog2(GROUP_BYTES / 2);  // bytes of one parity
  localparam int HALF_W = 15;  // one byte of every word in the window
  localparam int POS_W = OFF_W + 1;
  localparam int SUM_W = 24;
  localparam int UDP_CSUM_WORD = 6;  // checksum word offset in the header
  localparam int TCP_CSUM_WORD = 16;
  localparam int ROW_BYTES = 16;  // window bytes of one decode row
  localparam int ROW_SHIFT = $clog2(ROW_BYTES);
  localparam int ROWS = WIN_BYTES / ROW_BYTES;

  function automatic logic [15:0] fold(input logic [SUM_W-1:0] value);
    logic [16:0] first;

    first = 17'(value[15:0]) + 17'(value[SUM_W-1:16]);
    return first[15:0] + 16'(first[16]);
  endfunction

  // Window bytes below a limit of 0 to 511. The limit is split into a row
  // and a byte, so every byte needs one AND-OR of two 16-way decodes.
  function automatic logic [WIN_BYTES-1:0] below(input logic [OFF_W-1:0] limit);
    logic [     ROWS-1:0] row_lt;
    logic [     ROWS-1:0] row_eq;
    logic [ROW_BYTES-1:0] byte_lt;
    logic [WIN_BYTES-1:0] mask;

    for (int r = 0; r < ROWS; r++) begin
      row_lt[r] = (limit[OFF_W-1:ROW_SHIFT] > (OFF_W - ROW_SHIFT)'(r));
      row_eq[r] = (limit[OFF_W-1:ROW_SHIFT] == (OFF_W - ROW_SHIFT)'(r));
    end
    for (int b = 0; b < ROW_BYTES; b++) byte_lt[b] = (limit[ROW_SHIFT-1:0] > ROW_SHIFT'(b));
    for (int p = 0; p < WIN_BYTES; p++) begin
      mask[p] = row_lt[p/ROW_BYTES] || (row_eq[p/ROW_BYTES] && byte_lt[p%ROW_BYTES]);
    end
    return mask;
  endfunction

  function automatic logic [WIN_BYTES-1:0] one_hot(input logic [OFF_W-1:0] position);
    logic [     ROWS-1:0] row_eq;
    logic [ROW_BYTES-1:0] byte_eq;
    logic [WIN_BYTES-1:0] hot;

    for (int r = 0; r < ROWS; r++) begin
      row_eq[r] = (position[OFF_W-1:ROW_SHIFT] == (OFF_W - ROW_SHIFT)'(r));
    end
    for (int b = 0; b < ROW_BYTES; b++) begin
      byte_eq[b] = (position[ROW_SHIFT-1:0] == ROW_SHIFT'(b));
    end
    for (int p = 0; p < WIN_BYTES; p++) begin
      hot[p] = row_eq[p/ROW_BYTES] && byte_eq[p%ROW_BYTES];
    end
    return hot;
  endfunction

  // BYTE SELECTION
  // Every window byte from l4start up to the payload offset and the window
  // length is summed, checksum word included. The checksum bytes that fall
  // outside that range are added back in the next cycle, which leaves the
  // byte masks free of the checksum position.
  logic                 is_udp;
  logic [WIN_BYTES-1:0] start_hot;
  logic [WIN_BYTES-1:0] ck_first;
  logic [WIN_BYTES-1:0] ck_second;
  logic [WIN_BYTES-1:0] in_window;
  logic [WIN_BYTES-1:0] take;
  logic [          7:0] hc_high;
  logic [          7:0] hc_low;

  assign is_udp    = (l4kind == L4_UDP);
  assign start_hot = one_hot(l4start);
  assign ck_first  = is_udp ? (start_hot << UDP_CSUM_WORD) : (start_hot << TCP_CSUM_WORD);
  assign ck_second = ck_first << 1;
  assign in_window = below(wlen);
  assign take      = ~below(l4start) & below(pay_off) & in_window;

  // The position is one-hot, so the candidates meet in an OR tree and not
  // in a priority chain.
  always_comb begin
    hc_high = '0;
    hc_low  = '0;
    for (int p = 0; p < WIN_BYTES; p++) begin
      hc_high |= window[8*p+:8] & {8{ck_first[p] && in_window[p]}};
      hc_low |= window[8*p+:8] & {8{ck_second[p] && in_window[p]}};
    end
  end

  // GROUP SUMS
  logic [GROUPS-1:0][PART_W-1:0] even_part;
  logic [GROUPS-1:0][PART_W-1:0] odd_part;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      even_part[g] = '0;
      odd_part[g]  = '0;
      for (int i = 0; i < GROUP_BYTES; i += 2) begin
        if (take[g*GROUP_BYTES+i]) even_part[g] += PART_W'(window[8*(g*GROUP_BYTES+i)+:8]);
        if (take[g*GROUP_BYTES+i+1]) odd_part[g] += PART_W'(window[8*(g*GROUP_BYTES+i+1)+:8]);
      end
    end
  end

  // FIRST REGISTER
  typedef struct packed {
    logic [17:0] base;        // pseudo-header words, protocol and length
    logic [15:0] hc;
    logic [15:0] hc_outside;  // checksum bytes at or above H
    logic        odd_start;   // odd bytes are the high halves of the words
    logic        odd_span;    // H - l4start is odd
    logic [15:0] l4len_out;
    logic        ck_below;    // checksum word lies wholly below H
    logic        is_udp;
    logic        active;
  } role_t;

  typedef struct packed {
    logic [15:0] hc;
    logic        odd_span;
    logic [15:0] l4len_out;
    logic        sum_valid;
    logic        active;
  } late_t;

  role_t                          role;
  role_t                          role_q;
  logic  [GROUPS-1:0][PART_W-1:0] even_q;
  logic  [GROUPS-1:0][PART_W-1:0] odd_q;
  logic  [ POS_W-1:0]             ck_pos;
  logic                           high_below;

  assign ck_pos     = POS_W'(l4start) + POS_W'(is_udp ? UDP_CSUM_WORD : TCP_CSUM_WORD);
  assign high_below = (ck_pos < POS_W'(pay_off));

  always_comb begin
    role.base       = 18'(pseudo) + 18'(l4len) + (is_udp ? 18'd17 : 18'd6);
    role.hc         = {hc_high, hc_low};
    role.ck_below   = (ck_pos + POS_W'(2) <= POS_W'(pay_off));
    role.hc_outside = {high_below ? 8'h00 : hc_high, role.ck_below ? 8'h00 : hc_low};
    role.odd_start  = l4start[0];
    role.odd_span   = pay_off[0] ^ l4start[0];
    role.l4len_out  = l4len - 16'(pay_off) + 16'(l4start);
    role.is_udp     = is_udp;
    role.active     = is_udp || l4kind == L4_TCP;
  end

  always_ff @(posedge clk) begin
    role_q <= role;
    even_q <= even_part;
    odd_q  <= odd_part;
  end

  // WHOLE SUM
  // The whole checksum word is in the total, so that one total serves both
  // the residue and its zero case below.
  logic  [HALF_W-1:0] even_sum;
  logic  [HALF_W-1:0] odd_sum;
  logic  [ SUM_W-1:0] total;
  late_t              role_q2;
  logic  [ SUM_W-1:0] total_q;

  always_comb begin
    even_sum = '0;
    odd_sum  = '0;
    for (int g = 0; g < GROUPS; g++) begin
      even_sum += HALF_W'(even_q[g]);
      odd_sum += HALF_W'(odd_q[g]);
    end
  end

  always_comb begin
    total = SUM_W'(role_q.base) + SUM_W'(role_q.hc_outside);
    if (role_q.odd_start) total += SUM_W'({odd_sum, 8'h00}) + SUM_W'(even_sum);
    else total += SUM_W'({even_sum, 8'h00}) + SUM_W'(odd_sum);
  end

  always_ff @(posedge clk) begin
    role_q2.hc        <= role_q.hc;
    role_q2.odd_span  <= role_q.odd_span;
    role_q2.l4len_out <= role_q.l4len_out;
    role_q2.sum_valid <= role_q.ck_below && !(role_q.is_udp && role_q.hc == '0);
    role_q2.active    <= role_q.active;
    total_q           <= total;
  end

  // RESIDUE
  // fold(~HC + ~S) is the complement of the total modulo 0xFFFF, except that
  // it is 0 when HC and S are both 0xFFFF.
  logic [15:0] total_fold;
  logic [15:0] residue;

  assign total_fold = fold(total_q);

  always_comb begin
    if (total_fold != 16'hffff) begin
      residue = ~total_fold;
    end else if (role_q2.hc == 16'hffff && total_q != SUM_W'(16'hffff)) begin
      residue = 16'h0000;
    end else begin
      residue = 16'hffff;
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (role_q2.active) begin
      sum       <= role_q2.odd_span ? {residue[7:0], residue[15:8]} : residue;
      l4len_out <= role_q2.l4len_out;
      sum_valid <= role_q2.sum_valid;
    end else begin
      sum       <= '0;
      l4len_out <= '0;
      sum_valid <= 1'b0;
    end
  end

endmodule
