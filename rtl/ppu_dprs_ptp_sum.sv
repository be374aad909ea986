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

  logic [62:0]       field_carry;  // out of each bit below the top
  logic              carry;
  logic              field_zero;
  logic [ 1:0][15:0] terms;
  logic [ 1:0][15:0] terms_less;
  logic [16:0]       sum_more;  // bit 16 set for a sum of 0xFFFF
  logic [16:0]       sum_less;
  logic [15:0]       word_zero;
  logic [15:0]       word_more;
  logic [15:0]       word_less;

  // Carry-save step of a ones' complement sum. The carry out of bit 15 wraps
  // to bit 0, because 2^16 is 1 modulo 0xFFFF.
  function automatic logic [1:0][15:0] compress(logic [15:0] a, logic [15:0] b, logic [15:0] c);
    logic [15:0] carries;
    carries = (a & b) | (a & c) | (b & c);
    return {a ^ b ^ c, carries[14:0], carries[15]};
  endfunction

  // End-around-carry add, zero only when both terms are. Bit 16 flags a sum
  // of 0xFFFF, found from the terms without the carry chain.
  function automatic logic [16:0] end_around(logic [1:0][15:0] term);
    logic [16:0] plain;
    logic [15:0] plus_one;
    plain    = 17'(term[1]) + 17'(term[0]);
    plus_one = term[1] + term[0] + 16'(1);
    end_around[15:0] = plain[16] ? plus_one : plain[15:0];
    end_around[16] = ((term[1] ^ term[0]) == 16'hFFFF) || ((term[1] & term[0]) == 16'hFFFF);
  endfunction

  // The adjusted word for a new word sum, with a UDP zero sent as 0xFFFF
  function automatic logic [15:0] adjust(logic [15:0] sum_new, logic all_ones, logic udp_word);
    return (udp_word && all_ones) ? 16'hFFFF : ~sum_new;
  endfunction

  // FIELD
  // Parallel-prefix add of generate and propagate bits, written out at the
  // bit level. A plain add, or a carry select of two block adds, is mapped
  // back to a full-adder ripple that misses the clock.
  always_comb begin
    automatic logic [62:0] generate_bits = base[62:0] & now[62:0];
    automatic logic [62:0] propagate_bits = base[62:0] ^ now[62:0];
    for (int d = 1; d < 63; d = 2 * d) begin
      for (int i = 62; i >= d; i--) begin
        generate_bits[i]  = generate_bits[i] || (propagate_bits[i] && generate_bits[i-d]);
        propagate_bits[i] = propagate_bits[i] && propagate_bits[i-d];
      end
    end
    field_carry = generate_bits;
  end

  assign field = base ^ now ^ {field_carry, 1'b0};

  // The carry out is recovered from the top bits of the operands and the
  // field rather than taken from the prefix. It is as early, and it keeps
  // the checksum proof within its time limit.
  assign carry = (base[63] && now[63]) || ((base[63] ^ now[63]) && !field[63]);

  // A sum is zero exactly when base ^ now equals (base | now) << 1, which
  // needs no carry chain.
  assign field_zero     = ((base ^ now) == {(base[62:0] | now[62:0]), 1'b0});

  // CANDIDATES
  // The words of the field sum to base_sum + now_sum less the add's carry
  // modulo 0xFFFF, and 0xFFFE stands for less one.
  assign terms          = compress(part, base_sum, now_sum);
  assign terms_less     = compress(terms[1], terms[0], 16'hFFFE);
  assign sum_more       = end_around(terms);
  assign sum_less       = end_around(terms_less);

  // WORD
  // The word sum of a zero field is 0x0000, not the 0xFFFF that the
  // candidates give for it, and the two differ when part is zero. All three
  // words are finished ahead, so the carry and the zero flag only select.
  assign word_zero      = adjust(part, part == 16'hFFFF, udp);
  assign word_more      = adjust(sum_more[15:0], sum_more[16], udp);
  assign word_less      = adjust(sum_less[15:0], sum_less[16], udp);

  always_comb begin
    if (field_zero) csum = word_zero;
    else if (carry) csum = word_less;
    else csum = word_more;
  end

endmodule
