// Assertions on the return port and the header records.
module ppu_dprs_chk
  import ppu_pkg::*;
#(
    parameter int DEPTH = 18,
    parameter int OCCUPANCY_W = 6
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic      [            1:0]            rtn_valid,
    input logic                                   rtn_ready,
    input logic      [            1:0][PHV_W-1:0] rtn_data,
    input phv_meta_t [            1:0]            rtn_meta,
    input logic      [            1:0]            hdr_valid,
    input logic                                   hdr_ready,
    input hdr_rec_t  [            1:0]            hdr_rec,
    input logic      [OCCUPANCY_W-1:0]            count,
    input logic      [OCCUPANCY_W-1:0]            in_flight
);

  // RETURN PORT
  a_rtn_pair :
  assert property (@(posedge clk) disable iff (!rst_n) rtn_valid[1] |-> rtn_valid[0]);

  a_rtn_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rtn_valid[0] && !rtn_ready |=> $stable(
      rtn_valid
  ) && $stable(
      rtn_data
  ) && $stable(
      rtn_meta
  ));

  // Ready is a plain reset flop, so it drops one cycle into reset. The top
  // level gates the port with rst_n for the first cycle.
  a_rtn_reset :
  assert property (@(posedge clk) !rst_n |=> !rtn_ready);

  // HEADER RECORDS
  a_hdr_pair :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_valid[1] |-> hdr_valid[0]);

  a_hdr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_valid[0] && !hdr_ready |=> $stable(
      hdr_valid
  ) && $stable(
      hdr_rec
  ));

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= OCCUPANCY_W'(DEPTH));

  // The record RAMs are written before the push, so a ring slot is free
  // only while every accepted pair fits the queue.
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (OCCUPANCY_W + 1)'(count) + (OCCUPANCY_W + 1)'(in_flight) <= (OCCUPANCY_W + 1)'(DEPTH));

endmodule
