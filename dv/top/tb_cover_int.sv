// INT time field cover points, from the egress model and the return port.
module tb_cover_int
  import ppu_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic [1:0]            rtn_valid,
  input logic                  rtn_ready,
  input logic [2*META_W-1:0]   rtn_meta
);

  import "DPI-C" function int tb_int_events();

  localparam int META_DROP   = 355;
  localparam int META_PTP    = 357;
  localparam int META_INT_MD = 358;

  // EGRESS MODEL EVENTS
  logic [12:0] events;

  always_ff @(posedge clk) events <= 13'(tb_int_events());

  c_int_both:          cover property (@(posedge clk) events[0]);
  c_int_latency_only:  cover property (@(posedge clk) events[1]);
  c_int_stamp_only:    cover property (@(posedge clk) events[2]);
  c_int_held:          cover property (@(posedge clk) events[3]);
  c_int_held_long:     cover property (@(posedge clk) events[4]);
  c_int_later_beat:    cover property (@(posedge clk) events[5]);
  c_int_four_tx:       cover property (@(posedge clk) events[6]);
  c_int_outer_csum:    cover property (@(posedge clk) events[7]);
  c_int_inner_csum:    cover property (@(posedge clk) events[8]);
  c_int_zero_to_ffff:  cover property (@(posedge clk) events[9]);
  c_int_missed:        cover property (@(posedge clk) events[10]);
  c_int_review_outer:  cover property (@(posedge clk) events[11]);
  c_int_source:        cover property (@(posedge clk) events[12]);

  // RETURNS
  logic taken;

  assign taken = rst_n && rtn_valid[0] && rtn_ready;

  c_int_return:      cover property (@(posedge clk) taken && (rtn_meta[META_INT_MD] || (rtn_valid[1] && rtn_meta[META_W + META_INT_MD])));
  c_int_return_drop: cover property (@(posedge clk) taken && rtn_meta[META_INT_MD] && rtn_meta[META_DROP]);
  c_int_return_ptp:  cover property (@(posedge clk) taken && rtn_meta[META_INT_MD] && rtn_meta[META_PTP]);
  c_int_return_pair: cover property (@(posedge clk) taken && rtn_valid[1] && rtn_meta[META_INT_MD] && rtn_meta[META_W + META_INT_MD]);

endmodule
