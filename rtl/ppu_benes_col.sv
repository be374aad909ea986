// One column of 2x2 byte exchange switches along a single port dimension.
module ppu_benes_col #(
    parameter int PORTS = 64,
    parameter int WIDTH = 8,
    parameter int DIMENSION = 0
) (
    input logic [PORTS*WIDTH-1:0] din,
    input logic [PORTS/2-1:0] ctl,
    output logic [PORTS*WIDTH-1:0] dout
);

  localparam int SPAN = 1 << DIMENSION;

  for (genvar j = 0; j < PORTS / 2; j++) begin : g_switch
    // zero inserted at bit DIMENSION of the switch index
    localparam int LOWER = ((j / SPAN) * 2 * SPAN) + (j % SPAN);
    localparam int UPPER = LOWER + SPAN;

    assign dout[LOWER*WIDTH+:WIDTH] = ctl[j] ? din[UPPER*WIDTH+:WIDTH] : din[LOWER*WIDTH+:WIDTH];
    assign dout[UPPER*WIDTH+:WIDTH] = ctl[j] ? din[LOWER*WIDTH+:WIDTH] : din[UPPER*WIDTH+:WIDTH];
  end

endmodule
