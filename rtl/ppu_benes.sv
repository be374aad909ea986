// Pipelined byte Benes network, a butterfly and an inverse butterfly back to back.
module ppu_benes #(
    parameter int PORTS          = 64,
    parameter int WIDTH          = 8,
    parameter int COLS_PER_STAGE = 4
) (
    input  logic                                     clk,
    input  logic [                  PORTS*WIDTH-1:0] din,
    input  logic [(2*$clog2(PORTS)-1)*(PORTS/2)-1:0] ctl,
    output logic [                  PORTS*WIDTH-1:0] dout
);

  localparam int LEVELS = $clog2(PORTS);
  localparam int COLS = 2 * LEVELS - 1;
  localparam int HALF = PORTS / 2;
  localparam int PIPES = (COLS + COLS_PER_STAGE - 1) / COLS_PER_STAGE;
  localparam int CTL_W = COLS * HALF;

  // Column dimensions, down to 0 and back up
  function automatic int col_dim(int c);
    return (c < LEVELS) ? (LEVELS - 1 - c) : (c - LEVELS + 1);
  endfunction

  // PIPELINE STAGES
  // The control of columns already passed is not carried further, and its
  // bits in stage_ctl read as zero.
  logic [PORTS*WIDTH-1:0] stage_din[PIPES+1];
  logic [CTL_W-1:0] stage_ctl[PIPES];

  assign stage_din[0] = din;
  assign stage_ctl[0] = ctl;

  for (genvar s = 0; s < PIPES; s++) begin : g_stage
    localparam int FIRST = s * COLS_PER_STAGE;
    localparam int LAST = ((FIRST + COLS_PER_STAGE) < COLS) ? (FIRST + COLS_PER_STAGE) : COLS;

    logic [PORTS*WIDTH-1:0] col_data[LAST-FIRST+1];

    assign col_data[0] = stage_din[s];

    for (genvar c = FIRST; c < LAST; c++) begin : g_col
      ppu_benes_col #(
          .PORTS(PORTS),
          .WIDTH(WIDTH),
          .DIMENSION(col_dim(c))
      ) u_col (
          .din (col_data[c-FIRST]),
          .ctl (stage_ctl[s][c*HALF+:HALF]),
          .dout(col_data[c-FIRST+1])
      );
    end

    always_ff @(posedge clk) begin
      stage_din[s+1] <= col_data[LAST-FIRST];
    end

    // Control for the later columns
    if (s + 1 < PIPES) begin : g_ctl
      localparam int REST = CTL_W - LAST * HALF;

      logic [REST-1:0] ctl_q;

      always_ff @(posedge clk) begin
        ctl_q <= stage_ctl[s][CTL_W-1:LAST*HALF];
      end

      assign stage_ctl[s+1] = {ctl_q, {(LAST * HALF) {1'b0}}};
    end
  end

  assign dout = stage_din[PIPES];

endmodule
