// Dispatcher output, one lane cycle for each of the two lanes.
interface ppu_lane_if;
  import ppu_pkg::*;

  lane_in_t [1:0] lane;  // lane 0 takes the older window

  modport src(output lane);
  modport dst(input lane);
  modport mon(input lane);
endinterface
