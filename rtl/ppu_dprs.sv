// Deparser: header engines, deparse program and realigner.
module ppu_dprs
  import ppu_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          ppu_lane_if.mon  lanes,
          ppu_phv_if.dst   rtn,
          ppu_sbus_if.dst  pbr,
          ppu_sbus_if.src  tx,
          ppu_dcfg_if.dprs dcfg,
          ppu_evt_if.dprs  evt
);

  ppu_hdr_if hdr ();

  logic unused_lanes;

  assign unused_lanes = ^lanes.lane;

  logic     [1:0][DP_BENES_CTL_W-1:0] benes;
  dp_slot_t [1:0][      DP_SLOTS-1:0] slots;
  logic                               active;
  logic     [1:0]                     loaded;
  logic     [1:0]                     bank_busy;
  logic                               switching;
  logic                               take_bank;
  logic     [1:0]                     take_loaded;
  logic     [1:0]                     unused_take_dp_err;
  logic     [1:0]                     unused_take_drops;

  // PROGRAM
  ppu_dprs_prog u_prog (
      .clk      (clk),
      .rst_n    (rst_n),
      .dcfg     (dcfg),
      .bank_busy(bank_busy),
      .benes    (benes),
      .slots    (slots),
      .active   (active),
      .loaded   (loaded)
  );

  // BANK OF A RETURN
  // The switch request reaches the deparser in the cycle after its register
  // write was taken on the bus, and returns taken from that cycle on belong
  // to the new bank. They take it here, a cycle ahead of the active flop.
  // The register port runs one write at a time, so the new bank is never
  // written in that cycle.
  assign switching = dcfg.switch_req && !dcfg.pending;
  assign take_bank = active ^ switching;

  always_comb begin
    take_loaded = loaded;
    if (switching) take_loaded[!active] = 1'b1;
  end

  // HEADER ENGINES
  // The unit's own counts of returns taken are left unused. DROPS and
  // DP_ERR count where pairing meets the buffer packet, in the realigner.
  ppu_dprs_hdr u_hdr (
      .clk      (clk),
      .rst_n    (rst_n),
      .rtn      (rtn),
      .hdr      (hdr.src),
      .benes    (benes),
      .slots    (slots),
      .active   (take_bank),
      .loaded   (take_loaded),
      .bank_busy(bank_busy),
      .dp_err   (unused_take_dp_err),
      .drops    (unused_take_drops)
  );

  // REALIGNER
  ppu_dprs_rlgn u_rlgn (
      .clk     (clk),
      .rst_n   (rst_n),
      .hdr     (hdr.dst),
      .pbr     (pbr),
      .tx      (tx),
      .pkts_out(evt.pkts_out),
      .mismatch(evt.mau_mismatch),
      .drops   (evt.drops),
      .dp_err  (evt.dp_err)
  );

endmodule
