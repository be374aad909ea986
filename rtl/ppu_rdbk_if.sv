// Readback slot returning to the register port.
interface ppu_rdbk_if;
  import ppu_pkg::*;

  logic  valid;
  slot_t slot;

  modport src(output valid, slot);
  modport dst(input valid, slot);
  modport mon(input valid, slot);
endinterface
