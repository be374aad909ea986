// Template image and slot length bytes from a header engine's template unit to its region unit.
interface ppu_tmpl_if;
  import ppu_pkg::*;

  logic [DP_SLOTS-1:0]      emit;  // stage 1
  logic [DP_SLOTS-1:0][7:0] field_byte;  // stage 1, the byte that holds each slot's length
  logic [         2:1]      bank;  // the packet's bank at stages 1 and 2
  logic                     no_prog;  // stage 3
  logic [   PHV_W-1:0]      image;  // stage 5

  modport src(output emit, field_byte, bank, no_prog, image);

  modport dst(input emit, field_byte, bank, no_prog, image);

  modport mon(input emit, field_byte, bank, no_prog, image);
endinterface
