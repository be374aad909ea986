// AXI4-Lite register port, 32-bit data.
interface ppu_axil_if;
  import ppu_pkg::*;

  logic                  awvalid;
  logic                  awready;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [           2:0] awprot;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [           3:0] wstrb;
  logic                  bvalid;
  logic                  bready;
  logic [           1:0] bresp;
  logic                  arvalid;
  logic                  arready;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [           2:0] arprot;
  logic                  rvalid;
  logic                  rready;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;

  modport master(
      output awvalid, awaddr, awprot, wvalid, wdata, wstrb, bready, arvalid, araddr, arprot, rready,
      input awready, wready, bvalid, bresp, arready, rvalid, rdata, rresp
  );

  modport slave(
      input awvalid, awaddr, awprot, wvalid, wdata, wstrb, bready, arvalid, araddr, arprot, rready,
      output awready, wready, bvalid, bresp, arready, rvalid, rdata, rresp
  );

  modport mon(
      input awvalid, awaddr, awprot, wvalid, wdata, wstrb, bready, arvalid, araddr, arprot, rready,
      input awready, wready, bvalid, bresp, arready, rvalid, rdata, rresp
  );
endinterface
