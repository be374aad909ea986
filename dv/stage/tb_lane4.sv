// Lane bench at four stages.
module tb_lane4;
  lane_bench #(.NSTAGES(4)) u_bench ();
endmodule
