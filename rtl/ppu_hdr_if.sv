// Rebuilt header regions from the header engines to the realigner.
interface ppu_hdr_if;
  import ppu_pkg::*;

  logic     [1:0] valid;  // valid[1] only with valid[0]
  hdr_rec_t [1:0] rec;  // rec[0] older
  logic           ready;

  modport src(output valid, rec, input ready);

  modport dst(input valid, rec, output ready);

  modport mon(input valid, rec, ready);
endinterface
