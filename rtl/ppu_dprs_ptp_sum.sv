// New correctionField and its adjusted checksum word for one egress time.
module ppu_dprs_ptp_sum (
    input  logic [63:0] base,
    input  logic [15:0] base_sum,
    input  logic [63:0] now,
    input  logic [15:0] now_sum,
    input  logic [15:0] part,
    input  logic        udp,
    output logic [63:0] field,
    output logic [15:0] csum
);

  logic        carry;
  logic        field_zero;
  logic [17:0] total;
  logic [17:0] total_less;
  logic [15:0] folded;
  logic [15:0] folded_less;
  logic [15:0] sum_new;
  logic [15:0] word;

  // Ones' complement fold of up to four words. The result is zero only for
  // an all-zero input.
  function automatic logic [15:0] fold(logic [17:0] value);
    logic [16:0] once;
    once = 17'(value[15:0]) + 17'(value[17:16]);
    return once[15:0] + 16'(once[16]);
  endfunction

  // FIELD
  assign {carry, field} = {1'b0, base} + {1'b0, now};

  // A sum is zero exactly when base ^ now equals (base | now) << 1, which
  // needs no carry chain.
  assign field_zero = ((base ^ now) == {(base[62:0] | now[62:0]), 1'b0});

  // CANDIDATES
  // The words of the field sum to base_sum + now_sum less the add's carry
  // modulo 0xFFFF, and 0xFFFE stands for less one.
  assign total      = 18'(part) + 18'(base_sum) + 18'(now_sum);
  assign total_less = total + 18'hFFFE;
  assign folded     = fold(total);
  assign folded_less = fold(total_less);

  // WORD
  // The word sum of a zero field is 0x0000, not the 0xFFFF that the
  // candidates give for it, and the two differ when part is zero.
  always_comb begin
    if (field_zero) sum_new = part;
    else sum_new = carry ? folded_less : folded;
    word = ~sum_new;
    csum = (udp && word == 16'h0000) ? 16'hFFFF : word;
  end

endmodule
