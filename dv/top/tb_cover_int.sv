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
  import "DPI-C" function longint tb_int_arith_events();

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

  // ARITHMETIC CORNERS
  logic [17:0] corners;

  always_ff @(posedge clk) corners <= 18'(tb_int_arith_events());

  c_int_low_word_high:    cover property (@(posedge clk) corners[0]);
  c_int_lat_carry0:       cover property (@(posedge clk) corners[1]);
  c_int_lat_carry1:       cover property (@(posedge clk) corners[2]);
  c_int_stamp_carry0:     cover property (@(posedge clk) corners[3]);
  c_int_stamp_carry1:     cover property (@(posedge clk) corners[4]);
  c_int_lat_saturated:    cover property (@(posedge clk) corners[5]);
  c_int_lat_negative:     cover property (@(posedge clk) corners[6]);
  c_int_r_top_minus_one:  cover property (@(posedge clk) corners[7]);
  c_int_r_top:            cover property (@(posedge clk) corners[8]);
  c_int_lat_sum_ones:     cover property (@(posedge clk) corners[9]);
  c_int_stamp_sum_ones:   cover property (@(posedge clk) corners[10]);
  c_int_ts_before_wrap:   cover property (@(posedge clk) corners[11]);
  c_int_ts_after_wrap:    cover property (@(posedge clk) corners[12]);
  c_int_udp_zero_v4:      cover property (@(posedge clk) corners[13]);
  c_int_udp_zero_v6:      cover property (@(posedge clk) corners[14]);
  c_int_tcp_carrier:      cover property (@(posedge clk) corners[15]);
  c_int_udp_carrier:      cover property (@(posedge clk) corners[16]);
  c_int_review_i1:        cover property (@(posedge clk) corners[17]);

  // RETURNS
  logic taken;

  assign taken = rst_n && rtn_valid[0] && rtn_ready;

  c_int_return:      cover property (@(posedge clk) taken && (rtn_meta[META_INT_MD] || (rtn_valid[1] && rtn_meta[META_W + META_INT_MD])));
  c_int_return_drop: cover property (@(posedge clk) taken && rtn_meta[META_INT_MD] && rtn_meta[META_DROP]);
  c_int_return_ptp:  cover property (@(posedge clk) taken && rtn_meta[META_INT_MD] && rtn_meta[META_PTP]);
  c_int_return_pair: cover property (@(posedge clk) taken && rtn_valid[1] && rtn_meta[META_INT_MD] && rtn_meta[META_W + META_INT_MD]);

endmodule
