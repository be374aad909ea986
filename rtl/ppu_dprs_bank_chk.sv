// Assertions on the deparser bank state and the in-flight counts.
module ppu_dprs_bank_chk #(
    parameter int COUNT_W  = 20,
    parameter int FINISH_W = 3
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         1:0] lane_pkt,
    input logic [         1:0] lane_bank,
    input logic                switch_req,
    input logic                force_req,
    input logic [         1:0] entered,
    input logic                entered_bank,
    input logic [FINISH_W-1:0] finished,
    input logic [ COUNT_W-1:0] inflight,
    input logic [ COUNT_W-1:0] old,
    input logic                counting,
    input logic                settled,
    input logic                pending,
    input logic                switch_done,
    input logic                aged,
    input logic                force_on
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // COUNTS
  logic [COUNT_W:0] inflight_wide;

  assign inflight_wide = (COUNT_W + 1)'(inflight) + (COUNT_W + 1)'(entered);

  a_inflight_floor :
  assert property ((COUNT_W + 1)'(finished) <= inflight_wide);

  a_inflight_ceiling :
  assert property (inflight_wide - (COUNT_W + 1)'(finished) < (COUNT_W + 1)'(2 ** COUNT_W));

  a_old_within :
  assert property (counting |-> old <= inflight);

  // SWITCH END
  a_switch_idle :
  assert property (switch_req |-> !pending);

  a_force_pending :
  assert property (force_req |-> pending);

  a_end_at_zero :
  assert property ($fell(pending) |-> $past(settled && counting && old == '0));

  a_done_on_fall :
  assert property (switch_done |-> !pending && $past(pending));

  a_fall_done :
  assert property ($fell(pending) |-> switch_done);

  a_done_once :
  assert property (switch_done |=> !switch_done);

  a_force_late :
  assert property (force_on |-> aged && pending);

  // LANE ENTRY BANK
  // The dispatcher tags every window with its own copy of the bank, which
  // must agree with the bank given to the entry here.
  logic [1:0] lane_pkt_q;
  logic [1:0] lane_bank_q;

  always_ff @(posedge clk) begin
    lane_pkt_q  <= rst_n ? lane_pkt : '0;
    lane_bank_q <= lane_bank;
  end

  for (genvar k = 0; k < 2; k++) begin : g_lane
    a_lane_bank :
    assert property (lane_pkt_q[k] |-> lane_bank_q[k] == entered_bank);
  end

endmodule
