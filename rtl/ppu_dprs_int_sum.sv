// INT egress timestamp, hop latency and their adjusted checksum word for one egress time.
module ppu_dprs_int_sum (
    input  logic [63:0] ts_base,
    input  logic [15:0] ts_base_sum,   // words 3 to 1 of ts_base
    input  logic [63:0] lat_base,
    input  logic [15:0] lat_base_sum,  // words 2 and 1 of lat_base
    input  logic [63:0] now,
    input  logic [15:0] now_ts_sum,    // words 3 to 1 of now
    input  logic [15:0] now_lat_sum,   // words 2 and 1 of now
    input  logic        ts_en,
    input  logic        lat_en,
    input  logic [15:0] part,
    input  logic        udp,
    output logic [63:0] ts_field,
    output logic [31:0] lat_field,
    output logic [15:0] csum
);

  logic [47:0] ts_carry;  // out of bits 62 to 15
  logic [47:0] ts_total;  // bits 63 to 16 of the sum
  logic        ts_carry_top;  // out of bit 63
  logic        ts_low_carry;  // out of bit 15
  logic        ts_zero;  // ts_total[63:16] is zero

  logic [32:0] lat_carry;  // out of bits 47 to 15
  logic [31:0] lat_total;  // bits 47 to 16 of the sum
  logic        lat_carry_top;  // into bit 48
  logic        lat_low_carry;
  logic        lat_zero;  // lat_total[47:16] is zero
  logic [15:0] lat_high;  // R[63:48] without the carry into bit 48
  logic [15:0] lat_high_up;  // and with it
  logic [ 1:0] negative;  // by the carry into bit 48
  logic [ 1:0] saturated;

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

  // A slice a + b + carry_in is zero exactly when a ^ b equals
  // {(a | b) shifted up, carry_in}, which needs no carry chain.
  function automatic logic slice_zero(logic [47:0] a, logic [47:0] b, logic carry_in, int width);
    logic [47:0] mismatch;
    mismatch   = (a ^ b) ^ {(a[46:0] | b[46:0]), carry_in};
    slice_zero = 1'b1;
    for (int i = 0; i < width; i++) if (mismatch[i]) slice_zero = 1'b0;
  endfunction

  // TIMESTAMP
  // A plain add, or a carry select of two block adds, is mapped back to a
  // full-adder ripple that misses the clock, so both adds are written out as
  // prefix networks.
  always_comb begin
    automatic logic [62:0] generate_bits = ts_base[62:0] & now[62:0];
    automatic logic [62:0] propagate_bits = ts_base[62:0] ^ now[62:0];
    for (int d = 1; d < 63; d = 2 * d) begin
      for (int i = 62; i >= d; i--) begin
        generate_bits[i]  = generate_bits[i] || (propagate_bits[i] && generate_bits[i-d]);
        propagate_bits[i] = propagate_bits[i] && propagate_bits[i-d];
      end
    end
    ts_carry = generate_bits[62:15];
  end

  assign ts_total     = ts_base[63:16] ^ now[63:16] ^ ts_carry;
  assign ts_carry_top = (ts_base[63] && now[63]) || ((ts_base[63] ^ now[63]) && !ts_total[47]);
  assign ts_low_carry = ts_carry[0];
  assign ts_zero      = slice_zero(ts_base[63:16], now[63:16], ts_low_carry, 48);
  assign ts_field     = {16'h0000, ts_total};

  // LATENCY
  always_comb begin
    automatic logic [47:0] generate_bits = lat_base[47:0] & now[47:0];
    automatic logic [47:0] propagate_bits = lat_base[47:0] ^ now[47:0];
    for (int d = 1; d < 48; d = 2 * d) begin
      for (int i = 47; i >= d; i--) begin
        generate_bits[i]  = generate_bits[i] || (propagate_bits[i] && generate_bits[i-d]);
        propagate_bits[i] = propagate_bits[i] && propagate_bits[i-d];
      end
    end
    lat_carry = generate_bits[47:15];
  end

  assign lat_total = lat_base[47:16] ^ now[47:16] ^ lat_carry[31:0];
  assign lat_carry_top = lat_carry[32];
  assign lat_low_carry = lat_carry[0];
  assign lat_zero = slice_zero(
      {16'h0000, lat_base[47:16]}, {16'h0000, now[47:16]}, lat_low_carry, 32
  );

  // The clamp flags are found for both values of the carry into bit 48, so
  // the carry only selects.
  assign lat_high = lat_base[63:48] + now[63:48];
  assign lat_high_up = lat_high + 16'd1;
  assign negative = {lat_high_up[15], lat_high[15]};
  assign saturated = {!lat_high_up[15] && (lat_high_up != '0), !lat_high[15] && (lat_high != '0)};

  always_comb begin
    if (negative[lat_carry_top]) lat_field = '0;
    else if (saturated[lat_carry_top]) lat_field = '1;
    else lat_field = lat_total;
  end

  // CANDIDATES
  // A field's word sum is its operands' word sums plus the carry out of the
  // low column less the carry out of the top, modulo 0xFFFF. The low carries
  // come early, and one candidate is summed for each pair of top carries.
  // A clamped latency adds 0x0000 or 0xFFFF, both zero modulo 0xFFFF.
  logic [1:0][1:0][15:0] word;  // by the top carries of the timestamp, then the latency

  // Small signed step as a ones' complement word
  function automatic logic [15:0] step(logic up, logic down);
    if (up && !down) step = 16'h0001;
    else if (!up && down) step = 16'hFFFE;
    else step = 16'h0000;
  endfunction

  always_comb begin
    automatic logic [1:0][15:0] terms;
    automatic logic [16:0] total;
    automatic logic [15:0] ts_adjust;
    automatic logic [15:0] lat_adjust;
    automatic logic lat_live;
    automatic logic all_zero;
    for (int t = 0; t < 2; t++) begin
      for (int l = 0; l < 2; l++) begin
        lat_live = lat_en && !negative[l] && !saturated[l];
        ts_adjust = ts_en ? step(ts_low_carry, 1'(t)) : 16'h0000;
        lat_adjust = lat_live ? step(lat_low_carry, 1'(l)) : 16'h0000;
        terms = compress(part, ts_en ? ts_base_sum : 16'h0000, ts_en ? now_ts_sum : 16'h0000);
        terms = compress(terms[1], terms[0], lat_live ? lat_base_sum : 16'h0000);
        terms = compress(terms[1], terms[0], lat_live ? now_lat_sum : 16'h0000);
        terms = compress(terms[1], terms[0], ts_adjust);
        terms = compress(terms[1], terms[0], lat_adjust);
        total = end_around(terms);

        // The sum is 0x0000 only when part and every written field are zero.
        // Any other sum of zero modulo 0xFFFF is 0xFFFF, and UDP sends its
        // complement as 0xFFFF too.
        all_zero = (part == '0) && (!ts_en || ts_zero) &&
            (!lat_en || negative[l] || (!saturated[l] && lat_zero));
        if (all_zero) word[t][l] = 16'hFFFF;
        else if (total[16] || total[15:0] == '0) word[t][l] = udp ? 16'hFFFF : 16'h0000;
        else word[t][l] = ~total[15:0];
      end
    end
  end

  assign csum = word[ts_carry_top][lat_carry_top];

endmodule
