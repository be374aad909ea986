// Deparse program writes and configuration bank switching from the register port.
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
  logic                 switch_req;  // accepted switch request, never while pending
  logic                 force_req;  // accepted force-complete, only while pending
  logic                 active;  // bank taken by newly dispatched packets
  logic                 pending;  // switch requested, old bank still held by packets
  logic                 switch_done;  // one cycle, a pending switch has ended
  logic [    BANKS-1:0] loaded;  // deparse program loaded
  logic [     TS_W-1:0] ptp_delay;  // PTP_DELAY, both words committed together
  logic [ PTP_BT_W-1:0] ptp_byte_time;
  logic [TS_DELAY_W-1:0] ts_egress_delay;  // TS_EGRESS_DELAY, signed

  modport cfg(
      output we, wbank, waddr, wdata, re, rbank, raddr, switch_req, force_req,
      output ptp_delay, ptp_byte_time, ts_egress_delay,
      input rdata, active, pending, switch_done, loaded
  );

  modport dprs(
      input we, wbank, waddr, wdata, re, rbank, raddr, switch_req, force_req,
      input ptp_delay, ptp_byte_time, ts_egress_delay,
      output rdata, active, pending, switch_done, loaded
  );

  modport hq(input switch_req);

  modport mon(
      input we, wbank, waddr, wdata, re, rbank, raddr, switch_req, force_req,
      input ptp_delay, ptp_byte_time, ts_egress_delay,
      input rdata, active, pending, switch_done, loaded
  );
endinterface
