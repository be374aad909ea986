// Funnel shifter that cuts one segment out of two adjacent buffer segments.
module ppu_dprs_fnl #(
    parameter int SEGMENT_BYTES = 64,                                              // segment bytes
    parameter int SHIFT_W       = (SEGMENT_BYTES > 1) ? $clog2(SEGMENT_BYTES) : 1
) (
    input  logic [ 2*SEGMENT_BYTES*8-1:0] pair,   // lower segment in the low half
    input  logic [SHIFT_W-1:0] shift,  // first byte taken from the lower segment
    output logic [   SEGMENT_BYTES*8-1:0] seg
);

  localparam int LEVELS = $clog2(SEGMENT_BYTES);

  // LOG SHIFTER
  logic [LEVELS:0][2*SEGMENT_BYTES*8-1:0] level;

  assign level[0] = pair;

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    assign level[l+1] = shift[l] ? (level[l] >> (8 * (1 << l))) : level[l];
  end

  assign seg = level[LEVELS][SEGMENT_BYTES*8-1:0];

endmodule
