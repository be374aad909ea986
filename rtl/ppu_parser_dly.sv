// Result delay line of one stage for both lanes, from its extraction to the lane end.
module ppu_parser_dly
  import ppu_pkg::*;
#(
    parameter int DELAY = 4 * (STAGES - 1)  // stage 0, the longest line
) (
    input  logic        clk,
    input  logic        rst_n,
    input  xres_t [1:0] res_in,
    output xres_t [1:0] res_out
);

  xres_t [1:0] pipe[DELAY];

  // Only the valid bits are reset, so the result data stays a plain shift
  // register without a reset term.
  always_ff @(posedge clk) begin
    pipe[0] <= res_in;
    for (int i = 1; i < DELAY; i++) begin
      pipe[i] <= pipe[i-1];
    end
    if (!rst_n) begin
      for (int i = 0; i < DELAY; i++) begin
        pipe[i][0].valid <= 1'b0;
        pipe[i][1].valid <= 1'b0;
      end
    end
  end

  assign res_out = pipe[DELAY-1];

endmodule
