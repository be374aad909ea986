// Assertions on the parse lanes, bound into ppu_parser.
module ppu_lane_chk
  import ppu_pkg::*;
  import ppu_lane_pkg::*;
#(
    parameter int STAGES = 12
) (
    input logic                  clk,
    input logic                  rst_n,
    input lane_in_t  [LANES-1:0] lane_in,
    input lane_out_t [LANES-1:0] lane_out
);

  localparam int STAGE_CYCLES = 4;  // one pass of the stage loop
  localparam int EDGE_CYCLES = 4;  // lane entry and lane end registers
  localparam int LATENCY = STAGE_CYCLES * STAGES + EDGE_CYCLES;

  slot_op_e slot_op;
  int       since_reset;

  // Only the command is checked here. It is the last field of slot_t, so it
  // sits in the low bits of the slot word.
  assign slot_op = slot_op_e'(lane_in[0].data[$bits(slot_op_e)-1:0]);

  // Cycles since reset
  // The lanes hold nothing from before reset until LATENCY cycles after it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= 0;
    end else if (since_reset < LATENCY) begin
      since_reset <= since_reset + 1;
    end
  end

  // LANE ENTRY AND END
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_slot_no_pkt :
    assert property (@(posedge clk) disable iff (!rst_n) lane_in[lane].slot |-> !lane_in[lane].pkt);

    a_end_slot_no_pkt :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_out[lane].slot |-> !lane_out[lane].pkt);

    // Fixed latency, which also keeps lane entry order
    a_latency_pkt :
    assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= LATENCY |-> lane_out[lane].pkt == $past(
        lane_in[lane].pkt, LATENCY
    ));

    a_latency_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= LATENCY |-> lane_out[lane].slot == $past(
        lane_in[lane].slot, LATENCY
    ));

    a_latency_id :
    assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= LATENCY && lane_out[lane].pkt |->
        lane_out[lane].meta.id == $past(
        lane_in[lane].meta.id, LATENCY
    ));

    a_latency_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= LATENCY && lane_out[lane].pkt |->
        lane_out[lane].bank == $past(
        lane_in[lane].bank, LATENCY
    ));

    a_pkt_after_reset :
    assert property (@(posedge clk) disable iff (!rst_n)
      since_reset < LATENCY |-> !lane_out[lane].pkt && !lane_out[lane].slot);
  end

  a_lane1_pkt :
  assert property (@(posedge clk) disable iff (!rst_n) lane_in[1].pkt |-> lane_in[0].pkt);

  a_lane1_end :
  assert property (@(posedge clk) disable iff (!rst_n) lane_out[1].pkt |-> lane_out[0].pkt);

  // SLOTS
  // One command per slot, and slots far enough apart that no stage ever
  // holds two of them.
  a_slot_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_in[0].slot |-> slot_op inside {SLOT_COMMIT, SLOT_READBACK});

  // The sampled rst_n is tested again because disable iff sees the new value
  // at the last edge of a one-cycle reset, where the sampled slot is still
  // the one from before the reset, and the register port may issue a slot
  // in the first cycle after reset.
  a_slot_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && lane_in[0].slot |=> !lane_in[0].slot [*SLOT_GAP-1]);

  a_slot_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) lane_in[1].slot |-> lane_in[0].slot);

endmodule
