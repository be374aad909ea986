// The original and the mutated bank state side by side, on the same inputs from a common reset.
module m64_miter (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] lane_pkt,
    input logic [ 1:0] lane_bank,
    input logic [31:0] lane_id,
    input logic        switch_req,
    input logic        force_req,
    input logic [ 2:0] finished,
    input logic [ 7:0] finals_made,
    input logic [ 7:0] finals_sent,
    input logic        old_waiting
);

  localparam int OUT_W = 2 + 1 + 1 + 1 + 1 + 1 + 2 + 1 + 16;
  localparam int REST_W = 113;

  wire [ OUT_W-1:0] gold_out;
  wire [ OUT_W-1:0] gate_out;
  wire [REST_W-1:0] gold_rest;
  wire [REST_W-1:0] gate_rest;
  wire gold_seen, gate_seen;
  wire gold_old_seen, gate_old_seen;
  wire [1:0] gold_switch, gate_switch;
  wire [5:0] gold_age, gate_age;
  wire gold_aged, gate_aged;

  gold u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .lane_pkt    (lane_pkt),
      .lane_bank   (lane_bank),
      .lane_id     (lane_id),
      .switch_req  (switch_req),
      .force_req   (force_req),
      .finished    (finished),
      .finals_made (finals_made),
      .finals_sent (finals_sent),
      .old_waiting (old_waiting),
      .entered     (gold_out[1:0]),
      .entered_bank(gold_out[2]),
      .force_on    (gold_out[3]),
      .active      (gold_out[4]),
      .pending     (gold_out[5]),
      .switch_done (gold_out[6]),
      .loaded      (gold_out[8:7]),
      .release_req (gold_out[9]),
      .release_id  (gold_out[25:10]),
      .seen        (gold_seen),
      .old_seen    (gold_old_seen),
      .switch_sent (gold_switch),
      .age         (gold_age),
      .aged        (gold_aged),
      .rest        (gold_rest)
  );

  gate u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .lane_pkt    (lane_pkt),
      .lane_bank   (lane_bank),
      .lane_id     (lane_id),
      .switch_req  (switch_req),
      .force_req   (force_req),
      .finished    (finished),
      .finals_made (finals_made),
      .finals_sent (finals_sent),
      .old_waiting (old_waiting),
      .entered     (gate_out[1:0]),
      .entered_bank(gate_out[2]),
      .force_on    (gate_out[3]),
      .active      (gate_out[4]),
      .pending     (gate_out[5]),
      .switch_done (gate_out[6]),
      .loaded      (gate_out[8:7]),
      .release_req (gate_out[9]),
      .release_id  (gate_out[25:10]),
      .seen        (gate_seen),
      .old_seen    (gate_old_seen),
      .switch_sent (gate_switch),
      .age         (gate_age),
      .aged        (gate_aged),
      .rest        (gate_rest)
  );

  // COMMON RESET
  // Both copies power up in the same unknown state, which matters for the
  // window IDs, because they have no reset.
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) begin
      assume (!rst_n);
      assume (gold_rest == gate_rest);
      assume (gold_seen == gate_seen);
      assume (gold_old_seen == gate_old_seen);
      assume (gold_switch == gate_switch);
      assume (gold_age == gate_age);
      assume (gold_aged == gate_aged);
    end
  end

  // EQUAL OUTPUTS
  always @(*) begin
    if (!first) assert (gold_out == gate_out);
  end

  // INVARIANTS
  // old_seen_q may differ only until the first switch_q[1] after reset. Up
  // to then no switch is pending, or the request came one or two cycles
  // ago, so the age count is 0 or 1 and no force can be on.
  wire old_seen_apart = gold_old_seen != gate_old_seen;
  wire gold_pending = gold_out[5];

  always @(*) begin
    if (!first) begin
      assert (gold_rest == gate_rest);
      assert (gold_seen == gate_seen);
      assert (gold_switch == gate_switch);
      assert (gold_age == gate_age);
      assert (gold_aged == gate_aged);
      if (old_seen_apart) begin
        assert (!gold_aged);
        assert ((!gold_pending && gold_switch == 2'b00 && gold_age == 6'd0) ||
                (gold_pending && gold_switch == 2'b01 && gold_age == 6'd0) ||
                (gold_pending && gold_switch[1] && gold_age == 6'd1));
      end
    end
  end

endmodule
