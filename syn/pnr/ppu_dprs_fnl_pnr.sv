// Funnel of the realigner core followed by the funnel register of its output unit.
module ppu_dprs_fnl_pnr
  import ppu_pkg::*;
#(
    localparam int SHIFT_W = $clog2(SEG_BYTES)
) (
    input  logic               clk,
    input  logic               advance,
    input  logic [2*SEG_W-1:0] pair,
    input  logic [SHIFT_W-1:0] shift,
    output logic [  SEG_W-1:0] seg_q
);

  logic [SEG_W-1:0] seg;

  ppu_dprs_fnl #(
      .SEGMENT_BYTES(SEG_BYTES)
  ) u_fnl (
      .pair (pair),
      .shift(shift),
      .seg  (seg)
  );

  // The funnel itself holds no register. The funnel_body register of
  // ppu_dprs_rlgn_output is kept here so that the unit has a clock for the
  // layout to time against.
  always_ff @(posedge clk) begin
    if (advance) seg_q <= seg;
  end

endmodule
