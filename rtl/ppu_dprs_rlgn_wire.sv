// PTP base advanced by the wire time of the bytes ahead of a SOP.
module ppu_dprs_rlgn_wire
  import ppu_pkg::*;
#(
    parameter int AHEAD_W = 9,
    localparam int PRODUCT_W = AHEAD_W + PTP_BT_W,
    localparam int FRACTION_W = 16  // byte time units below the field's unit
) (
    input  logic [ AHEAD_W-1:0] ahead,      // bytes ahead of the SOP
    input  logic [PTP_BT_W-1:0] byte_time,
    input  logic [    TS_W-1:0] base,
    output logic [    TS_W-1:0] wire_base   // base + floor(ahead x byte_time / 2^16)
);

  // The sum is written as a carry-save tree and a parallel-prefix add at the
  // bit level. A plain multiply and add are mapped to full-adder ripples that
  // miss the clock, because synthesis stops speeding them up once its layout
  // estimate is met.

  // PARTIAL PRODUCTS
  logic [AHEAD_W-1:0][PRODUCT_W-1:0] rows;

  always_comb begin
    for (int i = 0; i < AHEAD_W; i++) begin
      rows[i] = ahead[i] ? (PRODUCT_W'(byte_time) << i) : '0;
    end
  end

  // CARRY-SAVE TREE
  // Each level turns every three rows into two, until two are left.
  logic [PRODUCT_W-1:0] product_sum;
  logic [PRODUCT_W-1:0] product_carry;

  always_comb begin
    automatic logic [AHEAD_W-1:0][PRODUCT_W-1:0] level = rows;
    automatic int count = AHEAD_W;
    while (count > 2) begin
      automatic int next = 0;
      automatic int i = 0;
      while (i + 2 < count) begin
        automatic logic [PRODUCT_W-1:0] a = level[i];
        automatic logic [PRODUCT_W-1:0] b = level[i+1];
        automatic logic [PRODUCT_W-1:0] c = level[i+2];
        level[next]   = a ^ b ^ c;
        level[next+1] = ((a & b) | (a & c) | (b & c)) << 1;
        next += 2;
        i += 3;
      end
      while (i < count) begin
        level[next] = level[i];
        next += 1;
        i += 1;
      end
      count = next;
    end
    product_sum   = level[0];
    product_carry = (count > 1) ? level[1] : '0;
  end

  // FRACTION CARRY
  // The carry out of the fraction bits rounds the two upper halves to the
  // floor of the product.
  logic fraction_carry;

  always_comb begin
    automatic logic [FRACTION_W-1:0] generate_bits = product_sum[FRACTION_W-1:0] &
        product_carry[FRACTION_W-1:0];
    automatic logic [FRACTION_W-1:0] propagate_bits = product_sum[FRACTION_W-1:0] ^
        product_carry[FRACTION_W-1:0];
    for (int d = 1; d < FRACTION_W; d = 2 * d) begin
      for (int i = FRACTION_W - 1; i >= d; i--) begin
        generate_bits[i]  = generate_bits[i] || (propagate_bits[i] && generate_bits[i-d]);
        propagate_bits[i] = propagate_bits[i] && propagate_bits[i-d];
      end
    end
    fraction_carry = generate_bits[FRACTION_W-1];
  end

  // BASE ADD
  // The base and the two upper halves meet in one more carry-save step, and
  // the fraction carry enters the prefix add as its carry in.
  logic [TS_W-1:0] add_sum;
  logic [TS_W-1:0] add_carry;
  logic [TS_W-1:0] carry_into;

  always_comb begin
    automatic logic [TS_W-1:0] time_sum = TS_W'(product_sum[PRODUCT_W-1:FRACTION_W]);
    automatic logic [TS_W-1:0] time_carry = TS_W'(product_carry[PRODUCT_W-1:FRACTION_W]);
    add_sum   = base ^ time_sum ^ time_carry;
    add_carry = ((base & time_sum) | (base & time_carry) | (time_sum & time_carry)) << 1;
  end

  always_comb begin
    automatic logic [TS_W:0] generate_bits = {add_sum & add_carry, fraction_carry};
    automatic logic [TS_W:0] propagate_bits = {add_sum ^ add_carry, 1'b0};
    for (int d = 1; d <= TS_W; d = 2 * d) begin
      for (int i = TS_W; i >= d; i--) begin
        generate_bits[i]  = generate_bits[i] || (propagate_bits[i] && generate_bits[i-d]);
        propagate_bits[i] = propagate_bits[i] && propagate_bits[i-d];
      end
    end
    carry_into = generate_bits[TS_W-1:0];
  end

  assign wire_base = add_sum ^ add_carry ^ carry_into;

endmodule
