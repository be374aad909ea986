// Segmented packet bus, N 64-byte segments a beat.
interface ppu_sbus_if #(
    parameter int N = ppu_pkg::SEGS
);
  import ppu_pkg::*;

  logic [      N-1:0]                valid;
  logic [      N-1:0]                sop;
  logic [      N-1:0]                eop;
  logic [      N-1:0][SEG_CNT_W-1:0] bytes;  // at EOP, 1 to 64
  logic [      N-1:0]                err;  // at EOP, frame received bad
  logic [      N-1:0][     ID_W-1:0] tag;  // port, packet ID or egress port at SOP
  logic [      N-1:0]                discard;  // at EOP, packet buffer write only
  logic [N*SEG_W-1:0]                data;  // segment s at bits 512s+511:512s
  logic                              ready;  // tied high where the bus has no backpressure

  modport src(output valid, sop, eop, bytes, err, tag, discard, data, input ready);

  modport dst(input valid, sop, eop, bytes, err, tag, discard, data, output ready);

  modport mon(input valid, sop, eop, bytes, err, tag, discard, data, ready);
endinterface
