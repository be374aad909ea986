// Checksum words written by the deparser, one cover point a role.
module tb_cover_csum
  import ppu_pkg::*;
(
  input logic                   clk,
  input logic [ROLES-1:0]       patch_act,
  input logic [ROLES-1:0][15:0] patch_value,
  input logic [1:0]             l4_udp       // index 0 outer, 1 inner
);

  // patch order: outer IPv4, inner IPv4, inner L4, outer L4
  logic all_ones;

  assign all_ones = (patch_act[2] && l4_udp[1] && patch_value[2] == 16'hFFFF)
                    || (patch_act[3] && l4_udp[0] && patch_value[3] == 16'hFFFF);

  c_csum_outer_ipv4: cover property (@(posedge clk) patch_act[0]);
  c_csum_inner_ipv4: cover property (@(posedge clk) patch_act[1]);
  c_csum_inner_l4: cover property (@(posedge clk) patch_act[2]);
  c_csum_outer_l4: cover property (@(posedge clk) patch_act[3]);
  c_csum_udp_all_ones: cover property (@(posedge clk) all_ones);

endmodule
