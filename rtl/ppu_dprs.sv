// Deparser: header engines, deparse program and realigner.
module ppu_dprs
  import ppu_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          ppu_phv_if.dst   rtn,
          ppu_sbus_if.dst  pbr,
          ppu_sbus_if.src  tx,
          ppu_dcfg_if.dprs dcfg,
          ppu_evt_if.dprs  evt
);

  ppu_hdr_if hdr ();

  logic     [1:0][DP_BENES_CTL_W-1:0] benes;
  dp_slot_t [1:0][      DP_SLOTS-1:0] slots;
  logic                               active;
  logic     [1:0]                     loaded;
  logic     [1:0]                     bank_busy;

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

  // HEADER ENGINES
  ppu_dprs_hdr u_hdr (
      .clk      (clk),
      .rst_n    (rst_n),
      .rtn      (rtn),
      .hdr      (hdr.src),
      .benes    (benes),
      .slots    (slots),
      .active   (active),
      .loaded   (loaded),
      .bank_busy(bank_busy),
      .dp_err   (evt.dp_err),
      .drops    (evt.drops)
  );

  // REALIGNER
  ppu_dprs_rlgn u_rlgn (
      .clk     (clk),
      .rst_n   (rst_n),
      .hdr     (hdr.dst),
      .pbr     (pbr),
      .tx      (tx),
      .pkts_out(evt.pkts_out),
      .mismatch(evt.mau_mismatch)
  );

endmodule
