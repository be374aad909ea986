// Slot offsets and the compacted header region from a header engine's region unit to its checksum unit.
interface ppu_region_if;
  import ppu_pkg::*;

  logic    [DP_SLOTS-1:0]              emit;  // stage 2
  logic    [DP_SLOTS-1:0][HLEN_W-1:0]  prefix;  // stage 4, low bits of the inclusive sums
  logic    [DP_SLOTS-1:0][       8:0]  len;  // stage 4
  logic    [  HLEN_W-1:0]              hlen;  // stage 4
  dp_err_e                             err;  // stage 4
  logic    [   PHV_W-1:0]              region;  // stage 8

  modport src(output emit, prefix, len, hlen, err, region);

  modport dst(input emit, prefix, len, hlen, err, region);

  modport mon(input emit, prefix, len, hlen, err, region);
endinterface
