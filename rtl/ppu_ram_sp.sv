// Single-port RAM wrapper with one-cycle read latency.
module ppu_ram_sp #(
    parameter int DEPTH  = 32,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce,     // read when we is low
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata   // holds until the next read
);

  localparam int FLOP_BITS = 4096;  // largest array kept in flops
  localparam int MACRO_W = 256;
  localparam int MACRO_DEPTH = 64;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int TILES = (WIDTH + MACRO_W - 1) / MACRO_W;

  // MACRO SELECTION
  // Larger arrays go to fakeram7_64x256 tiles unless the simulation defines
  // PPU_RAM_BEHAVIORAL.
`ifdef PPU_RAM_BEHAVIORAL
  localparam bit USE_MACRO = 1'b0;
`else
  localparam bit USE_MACRO = (DEPTH * WIDTH > FLOP_BITS) && (DEPTH <= MACRO_DEPTH);
`endif

  if (USE_MACRO) begin : g_macro
    logic [TILES*MACRO_W-1:0] wide_wdata;
    logic [TILES*MACRO_W-1:0] wide_rdata;
    logic [ MACRO_ADDR_W-1:0] macro_addr;

    always_comb begin
      macro_addr = '0;
      macro_addr[ADDR_W-1:0] = addr;
    end

    assign wide_wdata = (TILES * MACRO_W)'(wdata);
    assign rdata      = wide_rdata[WIDTH-1:0];

    for (genvar t = 0; t < TILES; t++) begin : g_tile
      fakeram7_64x256 u_ram (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(macro_addr),
          .wd_in  (wide_wdata[t*MACRO_W+:MACRO_W]),
          .rd_out (wide_rdata[t*MACRO_W+:MACRO_W])
      );
    end

    if (TILES * MACRO_W > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^wide_rdata[TILES*MACRO_W-1:WIDTH];
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (ce) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

endmodule
