// Bank bits and the correctionField read between a header engine's template unit and its checksum unit.
interface ppu_tmpl_read_if;
  import ppu_pkg::*;

  logic              pick_bank;  // stage 2, for the checksum slot picks
  logic              bank;  // stage 4
  logic [HLEN_W-1:0] at;  // stage 5, template byte of the field
  logic [      63:0] field;  // stage 6

  modport src(output pick_bank, bank, field, input at);

  modport dst(input pick_bank, bank, field, output at);

  modport mon(input pick_bank, bank, at, field);
endinterface
