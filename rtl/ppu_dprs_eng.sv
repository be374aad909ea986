// Header engine that rebuilds the header region of one returned PHV.
module ppu_dprs_eng
  import ppu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // RETURN, registered here
    input logic                    in_valid,
    input logic       [ PHV_W-1:0] in_data,
    input logic       [  ID_W-1:0] in_id,
    input logic       [  HV_W-1:0] in_hv,
    input logic       [  HV_W-1:0] in_hv_parse,
    input logic       [ OFF_W-1:0] in_pay_off,
    input csum_meta_t              in_csum,
    input logic       [PORT_W-1:0] in_egr_port,
    input logic                    in_drop,
    input logic                    in_bank,
    input logic                    in_no_prog,
    input logic       [  TS_W-1:0] in_ts,
    input logic                    in_ptp,
    input logic                    in_int_md,

    // TIME REGISTERS, taken with the return
    input logic [      TS_W-1:0] ptp_delay,
    input logic [  PTP_BT_W-1:0] ptp_byte_time,
    input logic [TS_DELAY_W-1:0] ts_egress_delay,

    // PROGRAM
    input logic     [1:0][DP_BENES_CTL_W-1:0] benes,
    input dp_slot_t [1:0][      DP_SLOTS-1:0] slots,

    // REGION, five cycles ahead of its checksum words
    output logic             region_valid,
    output logic [PHV_W-1:0] region,

    // RECORD
    output logic                              out_valid,
    output logic     [  ID_W-1:0]             out_id,
    output logic     [PORT_W-1:0]             out_egr_port,
    output logic                              out_drop,
    output logic                              out_bank,
    output dp_err_e                           out_err,
    output logic     [ OFF_W-1:0]             out_hlen_old,
    output logic     [HLEN_W-1:0]             out_hlen_new,
    output logic     [ ROLES-1:0]             out_patch_act,
    output logic     [ ROLES-1:0][HLEN_W-1:0] out_patch_pos,
    output logic     [ ROLES-1:0][      15:0] out_patch_value,
    output ptp_job_t                          out_ptp
);

  localparam int LATENCY = 13;  // stages after the input register

  // PROGRAM FIELDS
  // Each unit gets only the slot fields it reads, which keeps its pins few.
  logic       [1:0][DP_SLOTS-1:0]               slot_en;
  logic       [1:0][DP_SLOTS-1:0][HV_IDX_W-1:0] slot_hv_idx;
  logic       [1:0][DP_SLOTS-1:0][         8:0] slot_len_byte;
  len_mode_e  [1:0][DP_SLOTS-1:0]               slot_len_mode;
  logic       [1:0][DP_SLOTS-1:0][         8:0] slot_len_const;
  logic       [1:0][DP_SLOTS-1:0][         3:0] slot_len_width;
  logic       [1:0][DP_SLOTS-1:0][         2:0] slot_len_shift;
  logic       [1:0][DP_SLOTS-1:0][         8:0] slot_cap;
  logic       [1:0][DP_SLOTS-1:0][         8:0] slot_pos;
  csum_kind_e [1:0][DP_SLOTS-1:0]               slot_csum_kind;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar k = 0; k < DP_SLOTS; k++) begin : g_slot
      assign slot_en[b][k]        = slots[b][k].en;
      assign slot_hv_idx[b][k]    = slots[b][k].hv_idx;
      assign slot_len_byte[b][k]  = slots[b][k].len_byte;
      assign slot_len_mode[b][k]  = slots[b][k].len_mode;
      assign slot_len_const[b][k] = slots[b][k].len_const;
      assign slot_len_width[b][k] = slots[b][k].len_width;
      assign slot_len_shift[b][k] = slots[b][k].len_shift;
      assign slot_cap[b][k]       = slots[b][k].cap;
      assign slot_pos[b][k]       = slots[b][k].pos;
      assign slot_csum_kind[b][k] = slots[b][k].csum_kind;
    end
  end

  // UNITS
  ppu_tmpl_if tmpl ();
  ppu_tmpl_read_if read ();
  ppu_region_if rgn ();

  ppu_dprs_eng_tmpl u_tmpl (
      .clk          (clk),
      .in_data      (in_data),
      .in_hv        (in_hv),
      .in_bank      (in_bank),
      .in_no_prog   (in_no_prog),
      .benes        (benes),
      .slot_en      (slot_en),
      .slot_hv_idx  (slot_hv_idx),
      .slot_len_byte(slot_len_byte),
      .tmpl         (tmpl.src),
      .read         (read.src)
  );

  ppu_dprs_eng_region u_region (
      .clk           (clk),
      .slot_len_mode (slot_len_mode),
      .slot_len_const(slot_len_const),
      .slot_len_width(slot_len_width),
      .slot_len_shift(slot_len_shift),
      .slot_cap      (slot_cap),
      .slot_pos      (slot_pos),
      .tmpl          (tmpl.dst),
      .rgn           (rgn.src)
  );

  ppu_dprs_eng_csum #(
      .LATENCY(LATENCY)
  ) u_csum (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (in_valid),
      .in_id          (in_id),
      .in_hv_parse    (in_hv_parse),
      .in_pay_off     (in_pay_off),
      .in_csum        (in_csum),
      .in_egr_port    (in_egr_port),
      .in_drop        (in_drop),
      .in_ts          (in_ts),
      .in_ptp         (in_ptp),
      .in_int_md      (in_int_md),
      .ptp_delay      (ptp_delay),
      .ptp_byte_time  (ptp_byte_time),
      .ts_egress_delay(ts_egress_delay),
      .slot_csum_kind (slot_csum_kind),
      .slot_hv_idx    (slot_hv_idx),
      .slot_pos       (slot_pos),
      .read           (read.dst),
      .rgn            (rgn.dst),
      .region_valid   (region_valid),
      .out_valid      (out_valid),
      .out_id         (out_id),
      .out_egr_port   (out_egr_port),
      .out_drop       (out_drop),
      .out_bank       (out_bank),
      .out_err        (out_err),
      .out_hlen_old   (out_hlen_old),
      .out_hlen_new   (out_hlen_new),
      .out_patch_act  (out_patch_act),
      .out_patch_pos  (out_patch_pos),
      .out_patch_value(out_patch_value),
      .out_ptp        (out_ptp)
  );

  assign region = rgn.region;

endmodule
