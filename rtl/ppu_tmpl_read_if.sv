// Bank bits and the template time fields read between a header engine's template unit and its checksum unit.
interface ppu_tmpl_read_if;
  import ppu_pkg::*;

  logic              pick_bank;  // stage 2, for the checksum slot picks
  logic              bank;  // stage 4
  logic [HLEN_W-1:0] at;  // stage 5, template byte of the field
  logic [      63:0] field;  // stage 6
  logic [HLEN_W-1:0] lat_at;  // stage 5, template byte of the INT hop latency
  logic [      31:0] lat_field;  // stage 6

  modport src(output pick_bank, bank, field, lat_field, input at, lat_at);

  modport dst(input pick_bank, bank, field, lat_field, output at, lat_at);

  modport mon(input pick_bank, bank, at, field, lat_at, lat_field);
endinterface
