// Two PHV slots a cycle, slot 0 older, one handshake for both.
interface ppu_phv_if;
  import ppu_pkg::*;

  logic      [1:0]            valid;  // valid[1] only with valid[0]
  logic      [1:0][PHV_W-1:0] data;
  phv_meta_t [1:0]            meta;
  logic                       ready;  // tied high on the PHV output

  modport src(output valid, data, meta, input ready);

  modport dst(input valid, data, meta, output ready);

  modport mon(input valid, data, meta, ready);
endinterface
