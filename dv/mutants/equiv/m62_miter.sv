// The original and the mutated realigner side by side, on shared core outputs and one egress valid path.
module m62_miter (
    input logic       clk,
    input logic       rst_n,
    input logic       tx_ready,
    input logic [3:0] beat_valid,
    input logic [3:0] beat_final,
    input logic [2:0] core_finished
);

  wire       trigger;
  wire [3:0] gold_held_final;
  wire [3:0] egress_in_valid;
  wire       egress_ready;
  wire [3:0] egress_valid;
  wire [3:0] core_valid;
  wire [3:0] core_final;

  // Every other input of the two copies is left free, shared by both
  equal u_equal (
      .in_clk              (clk),
      .in_rst_n            (rst_n),
      .in_tx_ready         (tx_ready),
      .in_core_valid       (beat_valid),
      .in_core_final       (beat_final),
      .in_core_finished    (core_finished),
      .in_egress_ready     (egress_ready),
      .in_egress_valid     (egress_valid),
      .gold_egress_in_valid(egress_in_valid),
      .gold_held_final     (gold_held_final),
      .trigger             (trigger)
  );

  // The egress register's valid and ready path, on the beat the core offers
  egress u_egress (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(egress_in_valid),
      .in_ready(egress_ready),
      .tx_valid(egress_valid),
      .tx_ready(tx_ready)
  );

  // The core on free inputs of its own
  core u_core (
      .clk     (clk),
      .rst_n   (rst_n),
      .tx_valid(core_valid),
      .tx_final(core_final)
  );

  // COMMON RESET
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) assume (!rst_n);
  end

  // FINALS ONLY ON VALID SEGMENTS
  always @(*) begin
    assert ((core_final & ~core_valid) == 4'b0000);
    assume ((beat_final & ~beat_valid) == 4'b0000);
  end

  // EQUAL OUTPUTS
  // The trigger covers every output of the copies, which includes the inputs
  // of their black boxes, held_final_q and taken_ends, read by the checker.
  always @(*) begin
    if (!first) assert (!trigger);
  end

  // INVARIANT
  // A held final stands only on a segment that the egress register presents
  always @(*) begin
    if (!first) assert ((gold_held_final & ~egress_valid) == 4'b0000);
  end

endmodule
