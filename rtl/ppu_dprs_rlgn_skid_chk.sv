// Assertions on the egress skid buffer, bound into ppu_dprs_rlgn_skid.
module ppu_dprs_rlgn_skid_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       push,
    input logic       full,
    input logic       valid,
    input logic       ready,
    input logic [1:0] count
);

  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

  a_skid_count :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 2'd2);

  // The sampled rst_n is tested again because disable iff sees the new value
  // at the last edge of a one-cycle reset, where the sampled values still
  // come from before the reset.
  a_skid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && valid && !ready |=> valid);

endmodule
