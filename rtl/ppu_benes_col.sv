// One column of 2x2 byte exchange switches along a single port dimension.
module ppu_benes_col #(
    parameter int N   = 64,
    parameter int W   = 8,
    parameter int DIM = 0
) (
    input  logic [N*W-1:0] din,
    input  logic [N/2-1:0] ctl,
    output logic [N*W-1:0] dout
);

  localparam int SPAN = 1 << DIM;

  for (genvar j = 0; j < N / 2; j++) begin : g_switch
    // zero inserted at bit DIM of the switch index
    localparam int P0 = ((j / SPAN) * 2 * SPAN) + (j % SPAN);
    localparam int P1 = P0 + SPAN;

    assign dout[P0*W+:W] = ctl[j] ? din[P1*W+:W] : din[P0*W+:W];
    assign dout[P1*W+:W] = ctl[j] ? din[P0*W+:W] : din[P1*W+:W];
  end

endmodule
