package int_sum_formal_pkg;

  localparam logic [18:0] TOTAL_MAX = 19'd458745;  // seven words of 0xFFFF
  localparam logic [18:0] PAIR_MAX = 19'd131070;  // two words of 0xFFFF

  // The fold follows the definition of a sum, (T - 1) mod 65535 taken by
  // subtraction, and not the end-around carry that hardware uses.
  function automatic logic [15:0] fold(logic [18:0] total);
    logic [18:0] rest;
    rest = total - 19'd1;
    for (int k = 0; k < 6; k++) begin
      if (rest >= 19'd65535) rest = rest - 19'd65535;
    end
    fold = (total == '0) ? 16'h0000 : 16'(rest + 19'd1);
  endfunction

  // Multiples of 65535 that the fold takes off
  function automatic logic [2:0] quot(logic [18:0] total);
    quot = '0;
    for (int k = 1; k < 7; k++) begin
      if (total > 19'(k) * 19'd65535) quot = 3'(k);
    end
  endfunction

  function automatic logic fold_split(logic [18:0] total, logic [15:0] folded, logic [2:0] multiple);
    fold_split = 22'(total) == 22'(folded) + 22'(multiple) * 22'd65535;
  endfunction

  function automatic logic [18:0] next_total(logic [18:0] total, logic [15:0] word);
    next_total = total + 19'(word);
  endfunction

  // Column add state: totals of the addend and result words so far, the
  // carries out of those words, the carry pending into the next word and
  // the carry into the first word
  function automatic logic column_ok(logic [18:0] base_total, logic [18:0] now_total, logic [18:0] field_total,
                                     logic [2:0] carries, logic pending, logic carry_in);
    column_ok = 22'(field_total) + 22'(carries) * 22'd65535 + 22'(pending)
             == 22'(base_total) + 22'(now_total) + 22'(carry_in);
  endfunction

  function automatic logic signed [4:0] residue_step(logic [2:0] base_quot, logic [2:0] now_quot,
                                                     logic [2:0] carries);
    residue_step = 5'(base_quot) + 5'(now_quot) - 5'(carries);
  endfunction

  function automatic logic signed [23:0] residue_total(logic [16:0] pair, logic carry_in, logic pending,
                                                       logic signed [4:0] step);
    residue_total = 24'(pair) + 24'(carry_in) - 24'(pending) + 24'(step) * 24'sd65535;
  endfunction

  // A carry out of the top word takes 2^16 off, which is one less modulo 65535
  function automatic logic [18:0] shortcut_total(logic [15:0] base_sum, logic [15:0] now_sum, logic carry_in,
                                                 logic carry_out);
    shortcut_total = 19'(base_sum) + 19'(now_sum) + 19'(carry_in) + (carry_out ? 19'd65534 : 19'd0);
  endfunction

endpackage

// LAWS
// Each law is proved over all its inputs as a task of its own, with the law
// module as the top. The direct tasks instantiate the laws at the values of
// the reference and assume them, because the solvers do not find these
// modular identities within the time limit in one step.
`ifdef INT_SUM_TS
`define INT_SUM_LAWS
`elsif INT_SUM_LAT
`define INT_SUM_LAWS
`elsif INT_SUM_CSUM
`define INT_SUM_LAWS
`endif

`ifdef INT_SUM_LAWS
`define INT_SUM_LAW(name, law) m_``name : assume (law);
`else
`define INT_SUM_LAW(name, law) a_``name : assert (law);
`endif

// A total is its fold plus a multiple of 65535, and folds to zero only when zero
module int_sum_fold_law
  import int_sum_formal_pkg::*;
(
    input logic [18:0] total
);

  always_comb begin
    if (total <= TOTAL_MAX) begin
      `INT_SUM_LAW(fold, fold_split(total, fold(total), quot(total)) && ((fold(total) == '0) == (total == '0)))
    end
  end

endmodule

// One more word of each addend keeps the column add state
module int_sum_step_law
  import int_sum_formal_pkg::*;
(
    input logic [18:0] base_total,
    input logic [18:0] now_total,
    input logic [18:0] field_total,
    input logic [ 2:0] carries,
    input logic        pending,
    input logic        carry_in,
    input logic [15:0] base_word,
    input logic [15:0] now_word
);

  logic [16:0] word_add;

  assign word_add = 17'(base_word) + 17'(now_word) + 17'(pending);

  always_comb begin
    if (base_total <= PAIR_MAX && now_total <= PAIR_MAX && field_total <= PAIR_MAX && carries <= 3'd2 &&
        column_ok(base_total, now_total, field_total, carries, pending, carry_in)) begin
      `INT_SUM_LAW(step, column_ok(next_total(base_total, base_word), next_total(now_total, now_word),
                                next_total(field_total, word_add[15:0]), carries + 3'(word_add[16]), word_add[16],
                                carry_in))
    end
  end

endmodule

// A finished column add gives the result total from the folds of the addend totals
module int_sum_link_law
  import int_sum_formal_pkg::*;
(
    input logic [18:0] base_total,
    input logic [18:0] now_total,
    input logic [18:0] field_total,
    input logic [ 2:0] carries,
    input logic        pending,
    input logic        carry_in,
    input logic [15:0] base_fold,
    input logic [15:0] now_fold,
    input logic [ 2:0] base_quot,
    input logic [ 2:0] now_quot
);

  always_comb begin
    if (fold_split(base_total, base_fold, base_quot) && fold_split(now_total, now_fold, now_quot) &&
        column_ok(base_total, now_total, field_total, carries, pending, carry_in)) begin
      `INT_SUM_LAW(link, residue_total(17'(base_fold) + 17'(now_fold), carry_in, pending,
                                       residue_step(base_quot, now_quot, carries)) == 24'(field_total))
    end
  end

endmodule

// Two nonzero totals that differ by a multiple of 65535 have one fold
module int_sum_residue_law
  import int_sum_formal_pkg::*;
(
    input logic        [18:0] total,
    input logic        [18:0] other,
    input logic signed [ 4:0] multiple
);

  always_comb begin
    if (total != '0 && other != '0 && total <= TOTAL_MAX && other <= TOTAL_MAX &&
        24'(total) + 24'(multiple) * 24'sd65535 == 24'(other)) begin
      `INT_SUM_LAW(residue, fold(total) == fold(other))
    end
  end

endmodule

module int_sum_formal
  import int_sum_formal_pkg::*;
(
    input logic [63:0] ts_base,
    input logic [15:0] ts_base_sum,
    input logic [63:0] lat_base,
    input logic [15:0] lat_base_sum,
    input logic [63:0] now,
    input logic [15:0] now_ts_sum,
    input logic [15:0] now_lat_sum,
    input logic        ts_en,
    input logic        lat_en,
    input logic [15:0] part,
    input logic        udp
);

  // DESIGN
  logic [63:0] ts_field;
  logic [31:0] lat_field;
  logic [15:0] csum;

  ppu_dprs_int_sum u_sum (
      .ts_base     (ts_base),
      .ts_base_sum (ts_base_sum),
      .lat_base    (lat_base),
      .lat_base_sum(lat_base_sum),
      .now         (now),
      .now_ts_sum  (now_ts_sum),
      .now_lat_sum (now_lat_sum),
      .ts_en       (ts_en),
      .lat_en      (lat_en),
      .part        (part),
      .udp         (udp),
      .ts_field    (ts_field),
      .lat_field   (lat_field),
      .csum        (csum)
  );

  // REFERENCE
  // Both fields are added a 16-bit column at a time from the low column
  // carry, ts over words 3 to 1 and latency over words 2 and 1.
  logic [63:0]       ts_sum_exp;
  logic [63:0]       lat_sum_exp;
  logic [63:0]       ts_field_exp;
  logic [31:0]       lat_field_exp;
  logic [16:0]       ts_low;
  logic [16:0]       lat_low;
  logic [ 2:0][16:0] ts_add;
  logic [ 3:0]       ts_carry;  // into each word, and out of the top one
  logic [ 3:0][18:0] ts_base_run;  // totals of the words so far
  logic [ 3:0][18:0] ts_now_run;
  logic [ 3:0][18:0] ts_field_run;
  logic [ 3:0][ 2:0] ts_carries;  // carries out of the words so far
  logic [ 1:0][16:0] lat_add;
  logic [ 2:0]       lat_carry;
  logic [ 2:0][18:0] lat_base_run;
  logic [ 2:0][18:0] lat_now_run;
  logic [ 2:0][18:0] lat_mid_run;
  logic [ 2:0][ 2:0] lat_carries;
  logic [31:0]       lat_mid;  // R[47:16] before saturation
  logic              lat_neg;
  logic              lat_sat;
  logic [18:0]       ts_total;
  logic [18:0]       lat_total;
  logic [18:0]       field_total;
  logic [18:0]       csum_total;
  logic [15:0]       ts_fold;
  logic [15:0]       lat_fold;
  logic [15:0]       csum_fold;
  logic [15:0]       csum_exp;

  // Shortcut from the given word sums and the carries
  logic [15:0]       ts_short;
  logic [15:0]       lat_short;
  logic [15:0]       ts_part;
  logic [15:0]       lat_part;
  logic [15:0]       field_short;
  logic              ts_ok;
  logic              lat_ok;
  logic              csum_ok;
  logic              ts_add_ok;
  logic              lat_add_ok;
  logic              direct_ok;

  // Checksum cases with both fields written
  logic [17:0]       both_cases;

  always_comb begin
    ts_sum_exp  = ts_base + now;
    lat_sum_exp = lat_base + now;

    ts_low          = 17'(ts_base[15:0]) + 17'(now[15:0]);
    ts_carry[0]     = ts_low[16];
    ts_base_run[0]  = '0;
    ts_now_run[0]   = '0;
    ts_field_run[0] = '0;
    ts_carries[0]   = '0;
    for (int w = 0; w < 3; w++) begin
      ts_add[w]              = 17'(ts_base[16*w+16+:16]) + 17'(now[16*w+16+:16]) + 17'(ts_carry[w]);
      ts_carry[w+1]          = ts_add[w][16];
      ts_base_run[w+1]       = next_total(ts_base_run[w], ts_base[16*w+16+:16]);
      ts_now_run[w+1]        = next_total(ts_now_run[w], now[16*w+16+:16]);
      ts_field_run[w+1]      = next_total(ts_field_run[w], ts_add[w][15:0]);
      ts_carries[w+1]        = ts_carries[w] + 3'(ts_add[w][16]);
      ts_field_exp[16*w+:16] = ts_add[w][15:0];
    end
    ts_field_exp[63:48] = '0;

    lat_low          = 17'(lat_base[15:0]) + 17'(now[15:0]);
    lat_carry[0]     = lat_low[16];
    lat_base_run[0]  = '0;
    lat_now_run[0]   = '0;
    lat_mid_run[0]   = '0;
    lat_carries[0]   = '0;
    for (int w = 0; w < 2; w++) begin
      lat_add[w]        = 17'(lat_base[16*w+16+:16]) + 17'(now[16*w+16+:16]) + 17'(lat_carry[w]);
      lat_carry[w+1]    = lat_add[w][16];
      lat_base_run[w+1] = next_total(lat_base_run[w], lat_base[16*w+16+:16]);
      lat_now_run[w+1]  = next_total(lat_now_run[w], now[16*w+16+:16]);
      lat_mid_run[w+1]  = next_total(lat_mid_run[w], lat_add[w][15:0]);
      lat_carries[w+1]  = lat_carries[w] + 3'(lat_add[w][16]);
      lat_mid[16*w+:16] = lat_add[w][15:0];
    end
    lat_neg       = lat_sum_exp[63];
    lat_sat       = !lat_neg && lat_sum_exp[62:48] != '0;
    lat_field_exp = lat_neg ? 32'h0000_0000 : lat_sat ? 32'hFFFF_FFFF : lat_mid;

    // Direct sums of the output words
    ts_total    = 19'(ts_field_exp[15:0]) + 19'(ts_field_exp[31:16]) + 19'(ts_field_exp[47:32]) +
        19'(ts_field_exp[63:48]);
    lat_total   = 19'(lat_field_exp[15:0]) + 19'(lat_field_exp[31:16]);
    field_total = (ts_en ? ts_total : '0) + (lat_en ? lat_total : '0);
    csum_total  = 19'(part) + field_total;
    ts_fold     = fold(ts_total);
    lat_fold    = fold(lat_total);
    csum_fold   = fold(csum_total);
    csum_exp    = (udp && csum_fold == 16'hFFFF) ? 16'hFFFF : ~csum_fold;

    ts_short    = (ts_field_exp == '0) ? 16'h0000 :
        fold(shortcut_total(ts_base_sum, now_ts_sum, ts_carry[0], ts_carry[3]));
    lat_short   = lat_neg ? 16'h0000 : lat_sat ? 16'hFFFF : (lat_mid == '0) ? 16'h0000 :
        fold(shortcut_total(lat_base_sum, now_lat_sum, lat_carry[0], lat_carry[2]));
    ts_part     = ts_en ? ts_short : 16'h0000;
    lat_part    = lat_en ? lat_short : 16'h0000;
    field_short = fold(19'(ts_part) + 19'(lat_part));
    ts_ok       = ts_fold == ts_short;
    lat_ok      = lat_fold == lat_short;
    csum_ok     = csum_fold == fold(19'(part) + 19'(field_short)) &&
        csum_fold == fold(19'(part) + 19'(ts_part) + 19'(lat_part));
    direct_ok   = (!ts_en || ts_ok) && (!lat_en || lat_ok) && csum_ok;
    ts_add_ok   = ts_field_exp == {16'h0000, ts_sum_exp[63:16]} && ts_carry[3] == (ts_sum_exp < ts_base);
    lat_add_ok  = lat_mid == lat_sum_exp[47:16] && lat_carry[2] == (lat_sum_exp[47:0] < lat_base[47:0]);

    // Low and top carries of both adds when R is in range
    for (int k = 0; k < 16; k++) begin
      both_cases[k] = !lat_neg && !lat_sat && {ts_carry[0], lat_carry[0], ts_carry[3], lat_carry[2]} == 4'(k);
    end
    both_cases[16] = lat_neg;
    both_cases[17] = lat_sat;
  end

  // LAWS AT THE REFERENCE
`ifdef INT_SUM_TS
  for (genvar w = 0; w < 3; w++) begin : g_ts_step
    int_sum_step_law u_step (
        .base_total (ts_base_run[w]),
        .now_total  (ts_now_run[w]),
        .field_total(ts_field_run[w]),
        .carries    (ts_carries[w]),
        .pending    (ts_carry[w]),
        .carry_in   (ts_carry[0]),
        .base_word  (ts_base[16*w+16+:16]),
        .now_word   (now[16*w+16+:16])
    );
  end

  int_sum_link_law u_ts_link (
      .base_total (ts_base_run[3]),
      .now_total  (ts_now_run[3]),
      .field_total(ts_field_run[3]),
      .carries    (ts_carries[3]),
      .pending    (ts_carry[3]),
      .carry_in   (ts_carry[0]),
      .base_fold  (fold(ts_base_run[3])),
      .now_fold   (fold(ts_now_run[3])),
      .base_quot  (quot(ts_base_run[3])),
      .now_quot   (quot(ts_now_run[3]))
  );

  int_sum_fold_law u_fold_ts_base (.total(ts_base_run[3]));
  int_sum_fold_law u_fold_ts_now (.total(ts_now_run[3]));

  int_sum_residue_law u_ts_residue (
      .total   (ts_field_run[3]),
      .other   (shortcut_total(ts_base_sum, now_ts_sum, ts_carry[0], ts_carry[3])),
      .multiple(5'(ts_carry[3]) - residue_step(quot(ts_base_run[3]), quot(ts_now_run[3]), ts_carries[3]))
  );
`endif

`ifdef INT_SUM_LAT
  for (genvar w = 0; w < 2; w++) begin : g_lat_step
    int_sum_step_law u_step (
        .base_total (lat_base_run[w]),
        .now_total  (lat_now_run[w]),
        .field_total(lat_mid_run[w]),
        .carries    (lat_carries[w]),
        .pending    (lat_carry[w]),
        .carry_in   (lat_carry[0]),
        .base_word  (lat_base[16*w+16+:16]),
        .now_word   (now[16*w+16+:16])
    );
  end

  int_sum_link_law u_lat_link (
      .base_total (lat_base_run[2]),
      .now_total  (lat_now_run[2]),
      .field_total(lat_mid_run[2]),
      .carries    (lat_carries[2]),
      .pending    (lat_carry[2]),
      .carry_in   (lat_carry[0]),
      .base_fold  (fold(lat_base_run[2])),
      .now_fold   (fold(lat_now_run[2])),
      .base_quot  (quot(lat_base_run[2])),
      .now_quot   (quot(lat_now_run[2]))
  );

  int_sum_fold_law u_fold_lat_base (.total(lat_base_run[2]));
  int_sum_fold_law u_fold_lat_now (.total(lat_now_run[2]));

  int_sum_residue_law u_lat_residue (
      .total   (lat_mid_run[2]),
      .other   (shortcut_total(lat_base_sum, now_lat_sum, lat_carry[0], lat_carry[2])),
      .multiple(5'(lat_carry[2]) - residue_step(quot(lat_base_run[2]), quot(lat_now_run[2]), lat_carries[2]))
  );

`endif

`ifdef INT_SUM_CSUM
  int_sum_fold_law u_fold_ts (.total(ts_total));
  int_sum_fold_law u_fold_lat (.total(lat_total));
  int_sum_fold_law u_fold_field (.total(19'(ts_part) + 19'(lat_part)));

  int_sum_residue_law u_csum_residue (
      .total   (19'(part) + 19'(field_short)),
      .other   (csum_total),
      .multiple(5'(quot(19'(ts_part) + 19'(lat_part))) + (ts_en ? 5'(quot(ts_total)) : 5'd0) +
                (lat_en ? 5'(quot(lat_total)) : 5'd0))
  );

  int_sum_residue_law u_csum_parts_residue (
      .total   (19'(part) + 19'(ts_part) + 19'(lat_part)),
      .other   (csum_total),
      .multiple((ts_en ? 5'(quot(ts_total)) : 5'd0) + (lat_en ? 5'(quot(lat_total)) : 5'd0))
  );
`endif

  // PROPERTIES
  // The word sums of a field are given only while it is written, so the
  // unit must not use them otherwise. The column adds and the shortcut forms
  // of the sums are proved from the laws in the three direct tasks, and the
  // checksum task and the equality tasks assume what the others prove. The
  // checksum is proved equal in four tasks, one for each pair of the field
  // enables (INT_SUM_EN), because the solvers do not finish it in one. With
  // both fields written it is split further on R and the four carries
  // (INT_SUM_CASE), and the split task proves that the cases cover every input.
  always_comb begin
    m_ts_sums : assume (!ts_en || ts_base_sum == fold(ts_base_run[3]) && now_ts_sum == fold(ts_now_run[3]));
    m_lat_sums : assume (!lat_en || lat_base_sum == fold(lat_base_run[2]) && now_lat_sum == fold(lat_now_run[2]));
`ifdef INT_SUM_COVER
    c_ts_low_carry0 : cover (ts_en && !ts_carry[0] && ts_fold != '0);
    c_ts_low_carry1 : cover (ts_en && ts_carry[0] && ts_fold != '0);
    c_lat_low_carry0 : cover (lat_en && !lat_carry[0] && !lat_neg && !lat_sat && lat_fold != '0);
    c_lat_low_carry1 : cover (lat_en && lat_carry[0] && !lat_neg && !lat_sat && lat_fold != '0);
    c_ts_wrap : cover (ts_en && ts_carry[3] && ts_fold != '0);
    c_lat_wrap : cover (lat_en && lat_carry[2] && !lat_neg && !lat_sat);
    c_lat_sat : cover (lat_en && lat_sat);
    c_lat_neg : cover (lat_en && lat_neg);
    c_lat_full : cover (lat_en && !lat_sat && lat_fold == 16'hFFFF);
    c_udp_zero : cover (udp && csum_fold == 16'hFFFF && csum == 16'hFFFF);
    c_tcp_zero : cover (!udp && csum_exp == 16'h0000);
`elsif INT_SUM_TS
    a_ts_add : assert (ts_add_ok);
    a_ts_direct : assert (!ts_en || ts_ok);
`elsif INT_SUM_LAT
    a_lat_add : assert (lat_add_ok);
    a_lat_direct : assert (!lat_en || lat_ok);
`elsif INT_SUM_SPLIT
    a_split : assert (|both_cases);
`elsif INT_SUM_CSUM
    m_ts_add : assume (ts_add_ok);
    m_lat_add : assume (lat_add_ok);
    m_ts_direct : assume (!ts_en || ts_ok);
    m_lat_direct : assume (!lat_en || lat_ok);
    a_csum_direct : assert (csum_ok);
`else
    m_ts_add : assume (ts_add_ok);
    m_lat_add : assume (lat_add_ok);
    m_direct : assume (direct_ok);
`ifdef INT_SUM_EN
    m_en : assume ({ts_en, lat_en} == 2'(`INT_SUM_EN));
`ifdef INT_SUM_CASE
    m_case : assume (both_cases[`INT_SUM_CASE]);
`endif
    a_csum : assert (csum == csum_exp);
`else
    a_ts_field : assert (ts_field == {16'h0000, ts_sum_exp[63:16]});
    a_lat_field : assert (lat_field == (lat_neg ? 32'h0000_0000 : lat_sat ? 32'hFFFF_FFFF : lat_sum_exp[47:16]));
`endif
`endif
  end

endmodule
