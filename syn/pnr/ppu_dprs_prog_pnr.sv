// Deparse programs with the program write and read port on plain ports.
module ppu_dprs_prog_pnr
  import ppu_pkg::*;
(
    input logic clk,

    // PROGRAM WRITE AND READ
    input  logic                 we,
    input  logic                 wbank,
    input  logic [DP_ADDR_W-1:0] waddr,
    input  logic [         31:0] wdata,
    input  logic                 re,
    input  logic                 rbank,
    input  logic [DP_ADDR_W-1:0] raddr,
    output logic [         31:0] rdata,

    // PROGRAMS OF BOTH BANKS
    output logic     [1:0][DP_BENES_CTL_W-1:0] benes,
    output dp_slot_t [1:0][      DP_SLOTS-1:0] slots
);

  ppu_dcfg_if dcfg ();

  assign dcfg.we              = we;
  assign dcfg.wbank           = wbank;
  assign dcfg.waddr           = waddr;
  assign dcfg.wdata           = wdata;
  assign dcfg.re              = re;
  assign dcfg.rbank           = rbank;
  assign dcfg.raddr           = raddr;
  assign rdata                = dcfg.rdata;

  // The bank switch, the PTP and INT delays and the bank status on the same
  // interface belong to the bank unit, and the programs read none of them.
  assign dcfg.switch_req      = 1'b0;
  assign dcfg.force_req       = 1'b0;
  assign dcfg.ptp_delay       = '0;
  assign dcfg.ptp_byte_time   = '0;
  assign dcfg.ts_egress_delay = '0;

  ppu_dprs_prog u_prog (
      .clk  (clk),
      .dcfg (dcfg.dprs),
      .benes(benes),
      .slots(slots)
  );

endmodule
