// Assertions on the slot offsets and the time job of a header engine's checksum unit.
module ppu_dprs_eng_chk
  import ppu_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            valid,   // stage 4
    input logic [DP_SLOTS-1:0][HLEN_W-1:0] prefix,
    input logic [DP_SLOTS-1:0][       8:0] len,

    // RECORD AND THE RETURN FLAGS IT CAME WITH
    input logic                  out_valid,
    input logic                  out_ptp_flag,
    input logic                  out_int_md,
    input logic                  out_drop,
    input dp_err_e               out_err,
    input logic     [HLEN_W-1:0] out_hlen_new,
    input ptp_job_t              job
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

  // TIME JOB
  logic kept;

  assign kept = !out_drop && out_err == DPE_NONE;

  a_job_en :
  assert property (out_valid |-> job.en == (job.field_en || job.lat_en));

  a_job_kept :
  assert property (out_valid && (job.en || job.miss || job.int_miss) |-> kept);

  a_job_ptp :
  assert property (out_valid && job.en && job.kind == JOB_PTP |-> out_ptp_flag && job.field_en
                   && !job.lat_en && job.lat_base == '0 && job.lat_pos == '0);

  a_job_int :
  assert property (out_valid && job.kind == JOB_INT |-> job.en && out_int_md && !out_ptp_flag);

  a_job_field_fits :
  assert property (out_valid && job.field_en |->
                   (HLEN_W + 1)'(job.field_pos) + (HLEN_W + 1)'(INT_TS_BYTES)
                   <= (HLEN_W + 1)'(out_hlen_new));

  a_job_lat_fits :
  assert property (out_valid && job.lat_en |->
                   (HLEN_W + 1)'(job.lat_pos) + (HLEN_W + 1)'(INT_LAT_BYTES)
                   <= (HLEN_W + 1)'(out_hlen_new));

  a_job_lat_quiet :
  assert property (out_valid && !job.lat_en |-> job.lat_pos == '0);

  a_ptp_miss :
  assert property (out_valid |-> job.miss == (kept && out_ptp_flag && !job.en));

  // A kept INT return without a written field always misses, and one with
  // ptp set too always misses. A written field can still miss by its
  // short partner.
  a_int_miss_source :
  assert property (out_valid && job.int_miss |-> out_int_md && kept);

  a_int_miss_ptp :
  assert property (out_valid && kept && out_int_md && out_ptp_flag |-> job.int_miss);

  a_int_miss_none :
  assert property (out_valid && kept && out_int_md && !out_ptp_flag && !job.en |-> job.int_miss);

endmodule
