// Lane end, stage results and parse state into the PHV assembly.
interface ppu_lane_out_if;
  import ppu_pkg::*;

  lane_out_t [1:0] lane;

  modport src(output lane);
  modport dst(input lane);
  modport mon(input lane);
endinterface
