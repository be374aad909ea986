module tb_axi
  import ppu_pkg::*;
  import tb_dpi_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  input  longint                cycle,
  output logic                  awvalid,
  input  logic                  awready,
  output logic [AXI_ADDR_W-1:0] awaddr,
  output logic [2:0]            awprot,
  output logic                  wvalid,
  input  logic                  wready,
  output logic [AXI_DATA_W-1:0] wdata,
  output logic [3:0]            wstrb,
  input  logic                  bvalid,
  output logic                  bready,
  input  logic [1:0]            bresp,
  output logic                  arvalid,
  input  logic                  arready,
  output logic [AXI_ADDR_W-1:0] araddr,
  output logic [2:0]            arprot,
  input  logic                  rvalid,
  output logic                  rready,
  input  logic [AXI_DATA_W-1:0] rdata,
  input  logic [1:0]            rresp
);

  localparam int TIMEOUT = 20000;

  // The response readies stay high. Only one write and one read are ever
  // outstanding, and lowering a ready at the end of one transfer while the
  // next raises it in the same step was lost in Verilator.
  int skew_max = 0;           // address and data phases apart by up to this many cycles
  int writes;
  int reads;
  int write_wait;             // edges until the last write address was taken
  int read_wait;
  longint write_taken;        // cycle the last write's address and data were both taken
  longint write_response;     // cycle its response was taken
  longint read_taken;

  initial begin
    awvalid = 1'b0;
    awaddr  = '0;
    awprot  = '0;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1'b1;
    arvalid = 1'b0;
    araddr  = '0;
    arprot  = '0;
    rready  = 1'b1;
    writes  = 0;
    reads   = 0;
  end

  // WRITE
  task automatic write(input bit [AXI_ADDR_W-1:0] addr, input bit [31:0] data,
                       output bit [1:0] resp, input bit [3:0] strb = 4'hF);
    int  address_delay;
    int  data_delay;
    int  waited;
    bit  address_done;
    bit  data_done;

    address_delay = skew_max > 0 ? $urandom_range(skew_max) : 0;
    data_delay    = skew_max > 0 ? $urandom_range(skew_max) : 0;
    address_done  = 1'b0;
    data_done     = 1'b0;
    waited        = 0;
    while (!(address_done && data_done)) begin
      if (!address_done && address_delay == 0) begin
        awvalid <= 1'b1;
        awaddr  <= addr;
        awprot  <= 3'($urandom_range(7));
      end
      if (!data_done && data_delay == 0) begin
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
      end
      @(posedge clk);
      if (awvalid && awready) begin
        address_done = 1'b1;
        write_wait   = waited + 1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        data_done = 1'b1;
        wvalid <= 1'b0;
      end
      if (address_delay > 0) address_delay--;
      if (data_delay > 0) data_delay--;
      if (++waited > TIMEOUT) $fatal(1, "AXI write to %h not accepted", addr);
    end
    write_taken = cycle;
    tb_axi_write(int'(addr), int'(data), int'(strb), cycle);
    while (!bvalid) begin
      @(posedge clk);
      if (++waited > TIMEOUT) $fatal(1, "AXI write to %h got no response", addr);
    end
    write_response = cycle;
    resp = bresp;
    tb_axi_response(int'(addr), int'(resp), cycle);
    writes++;
  endtask

  // READ
  task automatic read(input bit [AXI_ADDR_W-1:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int waited;
    bit address_done;

    waited = 0;
    address_done = 1'b0;
    arvalid <= 1'b1;
    araddr  <= addr;
    arprot  <= 3'($urandom_range(7));
    do begin
      @(posedge clk);
      if (!address_done && arready) begin
        address_done = 1'b1;
        read_wait    = waited + 1;
        read_taken   = cycle;
        arvalid <= 1'b0;
      end
      if (++waited > TIMEOUT) $fatal(1, "AXI read of %h got no data", addr);
    end while (!(address_done && rvalid));
    data = rdata;
    resp = rresp;
    reads++;
  endtask

endmodule
