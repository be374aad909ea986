// PTP correction update cover points, from the egress model and the return port.
module tb_cover_ptp
  import ppu_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic [1:0]            rtn_valid,
  input logic                  rtn_ready,
  input logic [2*META_W-1:0]   rtn_meta
);

  import "DPI-C" function int tb_ptp_events();

  localparam int META_DROP = 355;
  localparam int META_PTP  = 357;

  // EGRESS MODEL EVENTS
  logic [11:0] events;

  always_ff @(posedge clk) events <= 12'(tb_ptp_events());

  c_ptp_update:        cover property (@(posedge clk) events[0]);
  c_ptp_held:          cover property (@(posedge clk) events[1]);
  c_ptp_held_long:     cover property (@(posedge clk) events[2]);
  c_ptp_later_beat:    cover property (@(posedge clk) events[3]);
  c_ptp_csum_earlier:  cover property (@(posedge clk) events[4]);
  c_ptp_outer_csum:    cover property (@(posedge clk) events[5]);
  c_ptp_inner_csum:    cover property (@(posedge clk) events[6]);
  c_ptp_zero_to_ffff:  cover property (@(posedge clk) events[7]);
  c_ptp_missed:        cover property (@(posedge clk) events[8]);
  c_ptp_four_tx:       cover property (@(posedge clk) events[9]);
  c_ptp_four_rx_order: cover property (@(posedge clk) events[10]);
  c_ptp_ts_wrap:       cover property (@(posedge clk) events[11]);

  // RETURNS
  logic taken;

  assign taken = rst_n && rtn_valid[0] && rtn_ready;

  c_ptp_return:      cover property (@(posedge clk) taken && (rtn_meta[META_PTP] || (rtn_valid[1] && rtn_meta[META_W + META_PTP])));
  c_ptp_return_drop: cover property (@(posedge clk) taken && rtn_meta[META_PTP] && rtn_meta[META_DROP]);
  c_ptp_return_pair: cover property (@(posedge clk) taken && rtn_valid[1] && rtn_meta[META_PTP] && rtn_meta[META_W + META_PTP]);

endmodule
