// Deparser: bank state, header engines, deparse programs and realigner.
module ppu_dprs
  import ppu_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic            [TS_W-1:0] ts,
          ppu_lane_if.mon             lanes,
          ppu_phv_if.dst              rtn,
          ppu_sbus_if.dst             pbr,
          ppu_pbc_if.src              pbc,
          ppu_sbus_if.src             tx,
          ppu_dcfg_if.dprs            dcfg,
          ppu_evt_if.dprs             evt
);

  ppu_hdr_if hdr ();

  logic     [     1:0][DP_BENES_CTL_W-1:0] benes;
  dp_slot_t [     1:0][      DP_SLOTS-1:0] slots;
  logic     [     1:0]                     entered;
  logic                                    entered_bank;
  logic                                    force_on;
  logic     [     2:0]                     finished;
  logic     [     7:0]                     finals_made;
  logic     [     7:0]                     finals_sent;
  logic                                    old_waiting;

  // PACKET BUFFER COMMANDS
  logic                                    release_req;
  logic     [ID_W-1:0]                     release_id;
  logic                                    rtn_hold;
  logic     [     1:0]                     rtn_mark;
  logic     [     1:0]                     rtn_valid;
  logic     [     1:0][          ID_W-1:0] rtn_id;
  logic     [     1:0][      COPIES_W-1:0] rtn_copies;
  logic     [     1:0]                     pbc_op;
  logic     [     1:0][          ID_W-1:0] pbc_id;
  logic     [     1:0][      COPIES_W-1:0] pbc_copies;

  assign rtn_valid = rtn.valid;

  for (genvar k = 0; k < 2; k++) begin : g_pbc
    assign rtn_id[k]         = rtn.meta[k].id;
    assign rtn_copies[k]     = rtn.meta[k].copies;
    assign pbc.cmd[k].op     = pbc_op_e'(pbc_op[k]);
    assign pbc.cmd[k].id     = pbc_id[k];
    assign pbc.cmd[k].copies = pbc_copies[k];
  end

  ppu_dprs_cmd u_cmd (
      .clk        (clk),
      .rst_n      (rst_n),
      .rtn_valid  (rtn_valid),
      .rtn_ready  (rtn.ready),
      .rtn_id     (rtn_id),
      .rtn_copies (rtn_copies),
      .rtn_hold   (rtn_hold),
      .rtn_mark   (rtn_mark),
      .release_req(release_req),
      .release_id (release_id),
      .pbc_valid  (pbc.valid),
      .pbc_op     (pbc_op),
      .pbc_id     (pbc_id),
      .pbc_copies (pbc_copies)
  );

  // BANK STATE
  ppu_dprs_bank u_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .lanes       (lanes),
      .dcfg        (dcfg),
      .finished    (finished),
      .finals_made (finals_made),
      .finals_sent (finals_sent),
      .old_waiting (old_waiting),
      .entered     (entered),
      .entered_bank(entered_bank),
      .force_on    (force_on),
      .release_req (release_req),
      .release_id  (release_id)
  );

  // PROGRAM
  ppu_dprs_prog u_prog (
      .clk  (clk),
      .dcfg (dcfg),
      .benes(benes),
      .slots(slots)
  );

  // HEADER ENGINES
  ppu_dprs_hdr u_hdr (
      .clk            (clk),
      .rst_n          (rst_n),
      .rtn            (rtn),
      .hdr            (hdr.src),
      .hold           (rtn_hold),
      .mark           (rtn_mark),
      .benes          (benes),
      .slots          (slots),
      .loaded         (dcfg.loaded),
      .ptp_delay      (dcfg.ptp_delay),
      .ptp_byte_time  (dcfg.ptp_byte_time),
      .ts_egress_delay(dcfg.ts_egress_delay)
  );

  // REALIGNER
  ppu_dprs_rlgn u_rlgn (
      .clk         (clk),
      .rst_n       (rst_n),
      .ts          (ts),
      .hdr         (hdr.dst),
      .pbr         (pbr),
      .tx          (tx),
      .entered     (entered),
      .entered_bank(entered_bank),
      .force_on    (force_on),
      .finished    (finished),
      .finals_made (finals_made),
      .finals_sent (finals_sent),
      .old_waiting (old_waiting),
      .pkts_out    (evt.pkts_out),
      .mismatch    (evt.mau_mismatch),
      .drops       (evt.drops),
      .dp_err      (evt.dp_err),
      .ptp_missed  (evt.ptp_missed),
      .int_missed  (evt.int_missed)
  );

endmodule
