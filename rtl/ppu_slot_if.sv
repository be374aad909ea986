// Maintenance slot request from the register port to the dispatcher.
interface ppu_slot_if;
  import ppu_pkg::*;

  logic  req;  // held until issue
  slot_t slot;  // stable while req
  logic  issue;  // the slot enters both lanes this cycle

  modport cfg(output req, slot, input issue);

  modport hq(input req, slot, output issue);

  modport mon(input req, slot, issue);
endinterface
