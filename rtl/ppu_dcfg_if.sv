// Deparse program writes and bank switching from the register port.
interface ppu_dcfg_if;
  import ppu_pkg::*;

  logic                 we;
  logic                 wbank;
  logic [DP_ADDR_W-1:0] waddr;  // word within the bank
  logic [         31:0] wdata;
  logic                 re;
  logic                 rbank;
  logic [DP_ADDR_W-1:0] raddr;
  logic [         31:0] rdata;  // one cycle after re
  logic                 switch_req;
  logic                 active;  // bank taken by new packets
  logic                 pending;  // switch requested, old bank still in use
  logic [          1:0] loaded;

  modport cfg(
      output we, wbank, waddr, wdata, re, rbank, raddr, switch_req,
      input rdata, active, pending, loaded
  );

  modport dprs(
      input we, wbank, waddr, wdata, re, rbank, raddr, switch_req,
      output rdata, active, pending, loaded
  );

  modport mon(
      input we, wbank, waddr, wdata, re, rbank, raddr, switch_req,
      input rdata, active, pending, loaded
  );
endinterface
