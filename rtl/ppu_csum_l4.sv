// End-of-parse L4 body sum of one checksum role over the header window.
module ppu_csum_l4
  import ppu_pkg::*;
(
  input  logic               clk,
  input  logic [WIN_W-1:0]   window,
  input  logic [WLEN_W-1:0]  wlen,
  input  logic [OFF_W-1:0]   pay_off,
  input  l4_kind_e           l4kind,
  input  logic [OFF_W-1:0]   l4start,
  input  logic [15:0]        pseudo,
  input  logic [15:0]        l4len,
  output logic [15:0]        sum,
  output logic [15:0]        l4len_out,
  output logic               sum_valid
);

  localparam int GROUPS      = 16;
  localparam int GROUP_BYTES = WIN_BYTES / GROUPS;
  localparam int PART_W      = 11;   // eight bytes
  localparam int POS_W       = OFF_W + 1;
  localparam int SUM_W       = 24;

  function automatic logic [15:0] fold(input logic [SUM_W-1:0] value);
    logic [16:0] first;

    first = 17'(value[15:0]) + 17'(value[SUM_W-1:16]);
    return first[15:0] + 16'(first[16]);
  endfunction

  // BYTE SELECTION
  // Bytes from l4start up to the payload offset, inside the window length,
  // with the checksum word left out.
  logic [POS_W-1:0]     ck_pos;
  logic [WIN_BYTES-1:0] take;
  logic [7:0]           hc_high;
  logic [7:0]           hc_low;

  assign ck_pos = POS_W'(l4start) + ((l4kind == L4_UDP) ? POS_W'(6) : POS_W'(16));

  always_comb begin
    for (int p = 0; p < WIN_BYTES; p++) begin
      take[p] = (POS_W'(p) >= POS_W'(l4start)) && (POS_W'(p) < POS_W'(pay_off))
             && (POS_W'(p) < POS_W'(wlen)) && (POS_W'(p) != ck_pos) && (POS_W'(p) != ck_pos + 1'b1);
    end
  end

  always_comb begin
    hc_high = '0;
    hc_low  = '0;
    for (int p = 0; p < WIN_BYTES; p++) begin
      if (POS_W'(p) < POS_W'(wlen)) begin
        if (POS_W'(p) == ck_pos)        hc_high = window[8*p +: 8];
        if (POS_W'(p) == ck_pos + 1'b1) hc_low  = window[8*p +: 8];
      end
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
        if (take[g*GROUP_BYTES+i])   even_part[g] += PART_W'(window[8*(g*GROUP_BYTES+i) +: 8]);
        if (take[g*GROUP_BYTES+i+1]) odd_part[g]  += PART_W'(window[8*(g*GROUP_BYTES+i+1) +: 8]);
      end
    end
  end

  // FIRST REGISTER
  typedef struct packed {
    logic [17:0]  base;        // pseudo-header words and length
    logic [15:0]  hc;
    logic         odd_start;   // odd bytes are the high halves of the words
    logic         odd_span;    // H - l4start is odd
    logic [15:0]  l4len_out;
    logic         sum_valid;
    logic         active;
  } role_t;

  typedef struct packed {
    logic [15:0]  hc;
    logic         odd_span;
    logic [15:0]  l4len_out;
    logic         sum_valid;
    logic         active;
  } late_t;

  role_t                         role;
  role_t                         role_q;
  logic [GROUPS-1:0][PART_W-1:0] even_q;
  logic [GROUPS-1:0][PART_W-1:0] odd_q;

  always_comb begin
    role.base      = 18'(pseudo) + 18'(l4len) + ((l4kind == L4_UDP) ? 18'd17 : 18'd6);
    role.hc        = {hc_high, hc_low};
    role.odd_start = l4start[0];
    role.odd_span  = pay_off[0] ^ l4start[0];
    role.l4len_out = l4len - 16'(pay_off) + 16'(l4start);
    role.sum_valid = (ck_pos + POS_W'(2) <= POS_W'(pay_off)) && !(l4kind == L4_UDP && role.hc == '0);
    role.active    = (l4kind == L4_UDP || l4kind == L4_TCP);
  end

  always_ff @(posedge clk) begin
    role_q <= role;
    even_q <= even_part;
    odd_q  <= odd_part;
  end

  // WHOLE SUM
  // The checksum word is added back here so that one total serves both the
  // residue and its zero case below.
  logic [SUM_W-1:0] total;
  late_t            role_q2;
  logic [SUM_W-1:0] total_q;

  always_comb begin
    total = SUM_W'(role_q.base) + SUM_W'(role_q.hc);
    for (int g = 0; g < GROUPS; g++) begin
      if (role_q.odd_start) total += SUM_W'({odd_q[g], 8'h00}) + SUM_W'(even_q[g]);
      else                  total += SUM_W'({even_q[g], 8'h00}) + SUM_W'(odd_q[g]);
    end
  end

  always_ff @(posedge clk) begin
    role_q2.hc        <= role_q.hc;
    role_q2.odd_span  <= role_q.odd_span;
    role_q2.l4len_out <= role_q.l4len_out;
    role_q2.sum_valid <= role_q.sum_valid;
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
