// Rebuilt header regions from the header engines to the realigner.
interface ppu_hdr_if;
  import ppu_pkg::*;

  logic     [1:0]      valid;  // valid[1] only with valid[0]
  hdr_rec_t [1:0]      rec;  // rec[0] older
  logic                ready;
  logic     [1:0][2:0] bank_done;  // packets of each bank that left this cycle

  modport src(output valid, rec, input ready, bank_done);

  modport dst(input valid, rec, output ready, bank_done);

  modport mon(input valid, rec, ready, bank_done);
endinterface
