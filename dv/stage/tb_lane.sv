// Lane bench at the product stage count.
module tb_lane;
  lane_bench #(.NSTAGES(12)) u_bench ();
endmodule
