// Assertions on the slot offsets that a header engine's region unit hands to its checksum unit.
module ppu_dprs_eng_chk
  import ppu_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            valid,   // stage 4
    input logic [DP_SLOTS-1:0][HLEN_W-1:0] prefix,
    input logic [DP_SLOTS-1:0][       8:0] len
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SLOT OFFSETS
  // The checksum unit takes a slot's start as its sum less its length, so
  // the sums and lengths must be those of one packet, cut to HLEN_W bits.
  a_first_sum :
  assert property (valid |-> prefix[0] == HLEN_W'(len[0]));

  for (genvar k = 1; k < DP_SLOTS; k++) begin : g_sum
    a_running_sum :
    assert property (valid |-> prefix[k] == prefix[k-1] + HLEN_W'(len[k]));
  end

endmodule
