// One-read one-write RAM wrapper with one-cycle read latency.
module ppu_ram_1r1w #(
    parameter int DEPTH  = 32,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata   // holds until the next read
);

  localparam int FLOP_BITS = 4096;  // largest array kept in flops
  localparam int MACRO_W = 64;
  localparam int TILES = (WIDTH + MACRO_W - 1) / MACRO_W;

  // MACRO SELECTION
  // Larger arrays go to fakeregfile tiles of 64 or 128 words unless the
  // simulation defines PPU_RAM_BEHAVIORAL. A read of the address written in
  // the same cycle returns the old word on every path.
`ifdef PPU_RAM_BEHAVIORAL
  localparam int MACRO_DEPTH = 0;
`else
  localparam int MACRO_DEPTH = (DEPTH * WIDTH <= FLOP_BITS) ? 0 :
                               (DEPTH <= 64)  ? 64 :
                               (DEPTH <= 128) ? 128 : 0;
`endif

  if (MACRO_DEPTH != 0) begin : g_macro
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);

    logic [TILES*MACRO_W-1:0] wide_wdata;
    logic [TILES*MACRO_W-1:0] wide_rdata;
    logic [ MACRO_ADDR_W-1:0] macro_waddr;
    logic [ MACRO_ADDR_W-1:0] macro_raddr;

    always_comb begin
      macro_waddr = '0;
      macro_raddr = '0;
      macro_waddr[ADDR_W-1:0] = waddr;
      macro_raddr[ADDR_W-1:0] = raddr;
    end

    assign wide_wdata = (TILES * MACRO_W)'(wdata);
    assign rdata      = wide_rdata[WIDTH-1:0];

    for (genvar t = 0; t < TILES; t++) begin : g_tile
      if (MACRO_DEPTH == 64) begin : g_64
        fakeregfile_64x64 u_ram (
            .wclk     (clk),
            .wen_in   (we),
            .waddr_in (macro_waddr),
            .wdata_in (wide_wdata[t*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}}),
            .rclk     (clk),
            .ren_in   (re),
            .raddr_in (macro_raddr),
            .rdata_out(wide_rdata[t*MACRO_W+:MACRO_W])
        );
      end else begin : g_128
        fakeregfile_128x64 u_ram (
            .wclk     (clk),
            .wen_in   (we),
            .waddr_in (macro_waddr),
            .wdata_in (wide_wdata[t*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}}),
            .rclk     (clk),
            .ren_in   (re),
            .raddr_in (macro_raddr),
            .rdata_out(wide_rdata[t*MACRO_W+:MACRO_W])
        );
      end
    end

    if (TILES * MACRO_W > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^wide_rdata[TILES*MACRO_W-1:WIDTH];
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end

endmodule
