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

  // The sampled rst_n is tested again because disable iff sees the new value
  // at the last edge of a one-cycle reset, where the sampled values still
  // come from before the reset.
  a_rtn_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && rtn_valid[0] && !rtn_ready |=> $stable(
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
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && hdr_valid[0] && !hdr_ready |=> $stable(
      hdr_valid
  ) && $stable(
      hdr_rec
  ));

  // TIME JOBS
  // The job fields other than en and the miss flags are zero when they
  // carry nothing.
  for (genvar r = 0; r < 2; r++) begin : g_ptp
    ptp_job_t job;

    assign job = hdr_rec[r].ptp;

    a_ptp_one :
    assert property (@(posedge clk) disable iff (!rst_n) hdr_valid[r] |-> !(job.en && job.miss));

    a_ptp_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      hdr_valid[r] && (job.en || job.miss || job.int_miss) |-> !hdr_rec[r].drop
                                                               && hdr_rec[r].err == DPE_NONE);

    a_ptp_field :
    assert property (@(posedge clk) disable iff (!rst_n)
      hdr_valid[r] && job.field_en |-> (HLEN_W + 1)'(job.field_pos) + (HLEN_W + 1)'(INT_TS_BYTES)
                                       <= (HLEN_W + 1)'(hdr_rec[r].hlen_new));

    a_int_lat :
    assert property (@(posedge clk) disable iff (!rst_n)
      hdr_valid[r] && job.lat_en |-> job.kind == JOB_INT
                                     && (HLEN_W + 1)'(job.lat_pos) + (HLEN_W + 1)'(INT_LAT_BYTES)
                                        <= (HLEN_W + 1)'(hdr_rec[r].hlen_new));

    a_job_en :
    assert property (@(posedge clk) disable iff (!rst_n)
      hdr_valid[r] |-> job.en == (job.field_en || job.lat_en));

    a_ptp_csum :
    assert property (@(posedge clk) disable iff (!rst_n)
      hdr_valid[r] && job.csum_en |-> job.en && (HLEN_W + 1)'(job.csum_pos) + (HLEN_W + 1)'(2)
                                      <= (HLEN_W + 1)'(hdr_rec[r].hlen_new));

    a_ptp_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
      hdr_valid[r] && !job.en |-> job.kind == JOB_PTP && job.field_pos == '0 && job.base == '0
                                  && job.lat_base == '0 && job.lat_pos == '0
                                  && job.byte_time == '0 && !job.csum_en);

    a_ptp_csum_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
      hdr_valid[r] && !job.csum_en |-> job.csum_pos == '0 && !job.csum_udp && job.csum_part == '0);
  end

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= OCCUPANCY_W'(DEPTH));

  // The record RAMs are written before the push, so a ring slot is free
  // only while every accepted pair fits the queue.
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (OCCUPANCY_W + 1)'(count) + (OCCUPANCY_W + 1)'(in_flight) <= (OCCUPANCY_W + 1)'(DEPTH));

endmodule
