// Funnel shifter that cuts one segment out of two adjacent buffer segments.
module ppu_dprs_fnl #(
    parameter int SB      = 64,                        // segment bytes
    parameter int SHIFT_W = (SB > 1) ? $clog2(SB) : 1
) (
    input  logic [ 2*SB*8-1:0] pair,   // lower segment in the low half
    input  logic [SHIFT_W-1:0] shift,  // first byte taken from the lower segment
    output logic [   SB*8-1:0] seg
);

  localparam int LEVELS = $clog2(SB);

  // LOG SHIFTER
  logic [LEVELS:0][2*SB*8-1:0] level;

  assign level[0] = pair;

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    assign level[l+1] = shift[l] ? (level[l] >> (8 * (1 << l))) : level[l];
  end

  assign seg = level[LEVELS][SB*8-1:0];

endmodule
