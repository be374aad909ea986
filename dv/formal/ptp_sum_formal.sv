// Formal harness for the PTP correctionField sum and its checksum adjustment.
package ptp_sum_formal_pkg;

  localparam logic [17:0] TOTAL_MAX = 18'd262140;  // four words of 0xFFFF
  localparam logic [17:0] PART_MAX = 18'd196605;  // three words of 0xFFFF
  localparam logic [16:0] PAIR_MAX = 17'd131070;  // two sums of 0xFFFF

  // The fold follows the definition of a sum, (T - 1) mod 65535 taken by
  // subtraction, and not the end-around carry of the design.
  function automatic logic [15:0] fold(logic [17:0] total);
    logic [17:0] rest;
    rest = total - 18'd1;
    for (int k = 0; k < 3; k++) begin
      if (rest >= 18'd65535) rest = rest - 18'd65535;
    end
    fold = (total == '0) ? 16'h0000 : 16'(rest + 18'd1);
  endfunction

  // Multiples of 65535 that the fold takes off
  function automatic logic [1:0] quot(logic [17:0] total);
    quot = (total > 18'd196605) ? 2'd3 : (total > 18'd131070) ? 2'd2 : (total > 18'd65535) ? 2'd1 : 2'd0;
  endfunction

  function automatic logic fold_split(logic [17:0] total, logic [15:0] folded, logic [1:0] multiple);
    fold_split = 20'(total) == 20'(folded) + 20'(multiple) * 20'd65535;
  endfunction

  function automatic logic [17:0] next_total(logic [17:0] total, logic [15:0] word);
    next_total = total + 18'(word);
  endfunction

  function automatic logic [17:0] word_total(logic [63:0] value);
    word_total = '0;
    for (int w = 0; w < 4; w++) word_total = next_total(word_total, value[16*w+:16]);
  endfunction

  // Totals of the words of two addends and of their sum, with the carries
  // between the words so far and the carry out of them
  function automatic logic totals_ok(logic [17:0] base_total, logic [17:0] now_total,
                                     logic [17:0] field_total, logic [1:0] inner, logic carry);
    totals_ok = 20'(field_total) + 20'(inner) * 20'd65535 + 20'(carry) * 20'd65536
             == 20'(base_total) + 20'(now_total);
  endfunction

  function automatic logic signed [3:0] residue_step(logic [1:0] base_quot, logic [1:0] now_quot,
                                                     logic [1:0] inner, logic carry);
    residue_step = 4'(base_quot) + 4'(now_quot) - 4'(inner) - 4'(carry);
  endfunction

  function automatic logic signed [23:0] residue_total(logic [16:0] pair, logic carry, logic signed [3:0] step);
    residue_total = 24'(pair) - 24'(carry) + 24'(step) * 24'sd65535;
  endfunction

  function automatic logic [15:0] shortcut(logic [16:0] pair, logic carry);
    shortcut = fold(18'(pair) + (carry ? 18'd65534 : 18'd0));
  endfunction

endpackage

// LAWS
// Each law is proved over all its inputs as a task of its own, with the law
// module as the top. The direct task instantiates the laws at the values of
// the reference and assumes them (PTP_SUM_LAWS) to prove that the sum of the
// field words equals the shortcut. The solvers do not find this modular
// identity within the time limit in one step.
`ifdef PTP_SUM_LAWS
`define PTP_SUM_LAW(name, law) m_``name : assume (law);
`else
`define PTP_SUM_LAW(name, law) a_``name : assert (law);
`endif

// A total is its fold plus a multiple of 65535, and folds to zero only when zero
module ptp_sum_fold_law
  import ptp_sum_formal_pkg::*;
(
    input logic [17:0] total
);

  always_comb begin
    if (total <= TOTAL_MAX) begin
      `PTP_SUM_LAW(fold, fold_split(total, fold(total), quot(total)) && ((fold(total) == '0) == (total == '0)))
    end
  end

endmodule

// One more word of each addend keeps the totals in step
module ptp_sum_step_law
  import ptp_sum_formal_pkg::*;
(
    input logic [17:0] base_total,
    input logic [17:0] now_total,
    input logic [17:0] field_total,
    input logic [ 1:0] inner,
    input logic        carry,
    input logic [15:0] base_word,
    input logic [15:0] now_word
);

  logic [16:0] word_add;

  assign word_add = 17'(base_word) + 17'(now_word) + 17'(carry);

  always_comb begin
    if (base_total <= PART_MAX && now_total <= PART_MAX && field_total <= PART_MAX && inner <= 2'd2 &&
        totals_ok(base_total, now_total, field_total, inner, carry)) begin
      `PTP_SUM_LAW(step, totals_ok(next_total(base_total, base_word), next_total(now_total, now_word),
                                   next_total(field_total, word_add[15:0]), inner + 2'(carry), word_add[16]))
    end
  end

endmodule

// Totals in step give the field total from the folds of the addend totals
module ptp_sum_link_law
  import ptp_sum_formal_pkg::*;
(
    input logic [17:0] base_total,
    input logic [17:0] now_total,
    input logic [17:0] field_total,
    input logic [ 1:0] inner,
    input logic        carry,
    input logic [15:0] base_fold,
    input logic [15:0] now_fold,
    input logic [ 1:0] base_quot,
    input logic [ 1:0] now_quot
);

  always_comb begin
    if (fold_split(base_total, base_fold, base_quot) && fold_split(now_total, now_fold, now_quot) &&
        totals_ok(base_total, now_total, field_total, inner, carry)) begin
      `PTP_SUM_LAW(link, residue_total(17'(base_fold) + 17'(now_fold), carry,
                                       residue_step(base_quot, now_quot, inner, carry)) == 24'(field_total))
    end
  end

endmodule

// A total that differs from a pair of sums by the carry and multiples of
// 65535 folds like the shortcut, unless one of them is zero
module ptp_sum_residue_law
  import ptp_sum_formal_pkg::*;
(
    input logic        [16:0] pair,
    input logic               carry,
    input logic signed [ 3:0] step
);

  logic signed [23:0] total;

  assign total = residue_total(pair, carry, step);

  always_comb begin
    if (pair != '0 && pair <= PAIR_MAX && total > 0 && total <= 24'(TOTAL_MAX)) begin
      `PTP_SUM_LAW(residue, fold(18'(total)) == shortcut(pair, carry))
    end
  end

endmodule

module ptp_sum_formal
  import ptp_sum_formal_pkg::*;
(
    input logic [63:0] base,
    input logic [15:0] base_sum,
    input logic [63:0] now,
    input logic [15:0] now_sum,
    input logic [15:0] part,
    input logic        udp
);

  // DESIGN
  logic [63:0] field;
  logic [15:0] csum;

  ppu_dprs_ptp_sum u_sum (
      .base    (base),
      .base_sum(base_sum),
      .now     (now),
      .now_sum (now_sum),
      .part    (part),
      .udp     (udp),
      .field   (field),
      .csum    (csum)
  );

  // REFERENCE
  logic [63:0]       field_exp;
  logic [ 3:0][16:0] word_add;
  logic [ 4:0]       carry;  // into each 16-bit word, and out of the top one
  logic [ 4:0][17:0] base_run;  // totals of the words so far
  logic [ 4:0][17:0] now_run;
  logic [ 4:0][17:0] field_run;
  logic [ 4:0][ 1:0] inner_run;  // carries between the words so far
  logic [17:0]       base_total;
  logic [17:0]       now_total;
  logic [17:0]       field_total;
  logic [15:0]       field_sum;
  logic [15:0]       csum_raw;
  logic [15:0]       csum_exp;
  logic [16:0]       pair;
  logic              direct_ok;

  always_comb begin
    carry[0]     = 1'b0;
    base_run[0]  = '0;
    now_run[0]   = '0;
    field_run[0] = '0;
    inner_run[0] = '0;
    for (int w = 0; w < 4; w++) begin
      word_add[w]         = 17'(base[16*w+:16]) + 17'(now[16*w+:16]) + 17'(carry[w]);
      field_exp[16*w+:16] = word_add[w][15:0];
      carry[w+1]          = word_add[w][16];
      base_run[w+1]       = next_total(base_run[w], base[16*w+:16]);
      now_run[w+1]        = next_total(now_run[w], now[16*w+:16]);
      field_run[w+1]      = next_total(field_run[w], word_add[w][15:0]);
      inner_run[w+1]      = inner_run[w] + 2'(carry[w]);
    end
    base_total  = word_total(base);
    now_total   = word_total(now);
    field_total = word_total(field_exp);
    field_sum   = fold(field_total);
    csum_raw    = ~fold(18'(part) + 18'(field_sum));
    csum_exp    = (udp && csum_raw == 16'h0000) ? 16'hFFFF : csum_raw;
    pair        = 17'(fold(base_total)) + 17'(fold(now_total));
    direct_ok   = field_sum == ((field_total == '0) ? 16'h0000 : shortcut(pair, carry[4]));
  end

`ifdef PTP_SUM_LAWS
  // LAWS AT THE REFERENCE
  for (genvar w = 0; w < 4; w++) begin : g_step
    ptp_sum_step_law u_step (
        .base_total (base_run[w]),
        .now_total  (now_run[w]),
        .field_total(field_run[w]),
        .inner      (inner_run[w]),
        .carry      (carry[w]),
        .base_word  (base[16*w+:16]),
        .now_word   (now[16*w+:16])
    );
  end

  ptp_sum_fold_law u_fold_base (.total(base_total));
  ptp_sum_fold_law u_fold_now (.total(now_total));

  ptp_sum_link_law u_link (
      .base_total (base_total),
      .now_total  (now_total),
      .field_total(field_total),
      .inner      (inner_run[4]),
      .carry      (carry[4]),
      .base_fold  (fold(base_total)),
      .now_fold   (fold(now_total)),
      .base_quot  (quot(base_total)),
      .now_quot   (quot(now_total))
  );

  ptp_sum_residue_law u_residue (
      .pair (pair),
      .carry(carry[4]),
      .step (residue_step(quot(base_total), quot(now_total), inner_run[4], carry[4]))
  );
`endif

  // PROPERTIES
  // The word-wise reference add and the shortcut form of the field sum are
  // proved from the laws in the direct task, and the equality task assumes
  // the latter.
  always_comb begin
    m_base_sum : assume (base_sum == fold(base_total));
    m_now_sum : assume (now_sum == fold(now_total));
`ifdef PTP_SUM_COVER
    c_zero_wrap : cover (field_exp == '0 && base != '0 && part == '0);
    c_full_field : cover (field_sum == 16'hFFFF && part == '0);
    c_tcp_zero : cover (!udp && csum_exp == 16'h0000);
    c_udp_zero : cover (udp && csum_raw == 16'h0000);
`elsif PTP_SUM_LAWS
    a_add : assert (field_exp == base + now);
    a_direct : assert (direct_ok);
`else
    m_direct : assume (direct_ok);
    a_field : assert (field == base + now);
    a_csum : assert (csum == csum_exp);
`endif
  end

endmodule
