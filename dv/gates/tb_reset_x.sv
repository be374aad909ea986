module tb_reset_x
  import ppu_pkg::*;
#(
    parameter int STAGES = ppu_pkg::STAGES
);

  localparam logic [AXI_ADDR_W-1:0] ADDR_ID         = AXI_ADDR_W'(16'h0000);
  localparam logic [AXI_ADDR_W-1:0] ADDR_IRQ_ENABLE = AXI_ADDR_W'(16'h000C);

  // RUN OPTIONS
  int reset_cycles;
  int check_cycles;

  // CLOCK
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  // Every signal takes the name of its port, so that the implicit connection
  // below fails to elaborate on a port the testbench does not declare.
  logic [SEGS-1:0]              rx_valid;
  logic [SEGS-1:0]              rx_sop;
  logic [SEGS-1:0]              rx_eop;
  logic [SEGS*SEG_CNT_W-1:0]    rx_bytes;
  logic [SEGS-1:0]              rx_err;
  logic [SEGS*PORT_W-1:0]       rx_port;
  logic [SEGS*TS_W-1:0]         rx_ts;
  logic [BUS_W-1:0]             rx_data;
  logic [TS_W-1:0]              ts;
  logic [SEGS-1:0]              pbw_valid;
  logic [SEGS-1:0]              pbw_sop;
  logic [SEGS-1:0]              pbw_eop;
  logic [SEGS*SEG_CNT_W-1:0]    pbw_bytes;
  logic [SEGS-1:0]              pbw_err;
  logic [SEGS*ID_W-1:0]         pbw_id;
  logic [SEGS-1:0]              pbw_discard;
  logic [BUS_W-1:0]             pbw_data;
  logic [1:0]                   phv_valid;
  logic [2*PHV_W-1:0]           phv_data;
  logic [2*META_W-1:0]          phv_meta;
  logic [1:0]                   rtn_valid;
  logic                         rtn_ready;
  logic [2*PHV_W-1:0]           rtn_data;
  logic [2*META_W-1:0]          rtn_meta;
  logic [RD_SEGS-1:0]           pbr_valid;
  logic [RD_SEGS-1:0]           pbr_sop;
  logic [RD_SEGS-1:0]           pbr_eop;
  logic [RD_SEGS*SEG_CNT_W-1:0] pbr_bytes;
  logic [RD_SEGS-1:0]           pbr_err;
  logic [RD_SEGS*ID_W-1:0]      pbr_id;
  logic [RD_BUS_W-1:0]          pbr_data;
  logic [RD_SEGS-1:0]           pbr_last;
  logic                         pbr_ready;
  logic [1:0]                   pbc_valid;
  logic [1:0]                   pbc_op;
  logic [2*ID_W-1:0]            pbc_id;
  logic [2*COPIES_W-1:0]        pbc_copies;
  logic [SEGS-1:0]              tx_valid;
  logic [SEGS-1:0]              tx_sop;
  logic [SEGS-1:0]              tx_eop;
  logic [SEGS*SEG_CNT_W-1:0]    tx_bytes;
  logic [SEGS-1:0]              tx_err;
  logic [SEGS*PORT_W-1:0]       tx_port;
  logic [BUS_W-1:0]             tx_data;
  logic                         tx_ready;
  logic                         s_axi_awvalid;
  logic                         s_axi_awready;
  logic [AXI_ADDR_W-1:0]        s_axi_awaddr;
  logic [2:0]                   s_axi_awprot;
  logic                         s_axi_wvalid;
  logic                         s_axi_wready;
  logic [AXI_DATA_W-1:0]        s_axi_wdata;
  logic [3:0]                   s_axi_wstrb;
  logic                         s_axi_bvalid;
  logic                         s_axi_bready;
  logic [1:0]                   s_axi_bresp;
  logic                         s_axi_arvalid;
  logic                         s_axi_arready;
  logic [AXI_ADDR_W-1:0]        s_axi_araddr;
  logic [2:0]                   s_axi_arprot;
  logic                         s_axi_rvalid;
  logic                         s_axi_rready;
  logic [AXI_DATA_W-1:0]        s_axi_rdata;
  logic [1:0]                   s_axi_rresp;
  logic                         irq;

  // DUT
  ppu_top #(
    .STAGES(STAGES)
  ) u_dut (.*);

  // IDLE INPUTS
  // Every input is known from time zero. The design state is left unknown.
  initial begin
    rx_valid      = '0;
    rx_sop        = '0;
    rx_eop        = '0;
    rx_bytes      = '0;
    rx_err        = '0;
    rx_port       = '0;
    rx_ts         = '0;
    rx_data       = '0;
    ts            = '0;
    rtn_valid     = '0;
    rtn_data      = '0;
    rtn_meta      = '0;
    pbr_valid     = '0;
    pbr_sop       = '0;
    pbr_eop       = '0;
    pbr_bytes     = '0;
    pbr_err       = '0;
    pbr_id        = '0;
    pbr_data      = '0;
    pbr_last      = '0;
    tx_ready      = 1'b1;
    s_axi_awvalid = 1'b0;
    s_axi_awaddr  = '0;
    s_axi_awprot  = '0;
    s_axi_wvalid  = 1'b0;
    s_axi_wdata   = '0;
    s_axi_wstrb   = '1;
    s_axi_bready  = 1'b1;
    s_axi_arvalid = 1'b0;
    s_axi_araddr  = '0;
    s_axi_arprot  = '0;
    s_axi_rready  = 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    ts    <= ts + 1;
  end

  // CONTROL OUTPUTS
  int   failures;
  int   checked;
  logic checking;

  function automatic void expect_known(input string name, input logic [7:0] value);
    if ($isunknown(value)) begin
      failures++;
      if (failures <= 40) $display("cycle %0d after reset: %s is %b", checked, name, value);
    end
  endfunction

  task automatic check_outputs();
    expect_known("pbw_valid", 8'(pbw_valid));
    expect_known("pbw_discard", 8'(pbw_discard));
    expect_known("phv_valid", 8'(phv_valid));
    expect_known("rtn_ready", 8'(rtn_ready));
    expect_known("pbr_ready", 8'(pbr_ready));
    expect_known("pbc_valid", 8'(pbc_valid));
    expect_known("tx_valid", 8'(tx_valid));
    expect_known("s_axi_awready", 8'(s_axi_awready));
    expect_known("s_axi_wready", 8'(s_axi_wready));
    expect_known("s_axi_bvalid", 8'(s_axi_bvalid));
    expect_known("s_axi_bresp", 8'(s_axi_bresp));
    expect_known("s_axi_arready", 8'(s_axi_arready));
    expect_known("s_axi_rvalid", 8'(s_axi_rvalid));
    expect_known("s_axi_rresp", 8'(s_axi_rresp));
    expect_known("irq", 8'(irq));
    checked++;
  endtask

  always @(negedge clk) begin
    if (checking) check_outputs();
  end

  // DRIVEN INPUTS
  // Checked on every cycle, reset included, to catch an input left out of
  // the idle values above.
  int unknown_inputs;

  always @(negedge clk) begin
    if ($isunknown({rst_n, rx_valid, rx_sop, rx_eop, rx_bytes, rx_err, rx_port, rx_ts, rx_data, ts,
                    rtn_valid, rtn_data, rtn_meta,
                    pbr_valid, pbr_sop, pbr_eop, pbr_bytes, pbr_err, pbr_id, pbr_data, pbr_last,
                    tx_ready,
                    s_axi_awvalid, s_axi_awaddr, s_axi_awprot, s_axi_wvalid, s_axi_wdata, s_axi_wstrb,
                    s_axi_bready, s_axi_arvalid, s_axi_araddr, s_axi_arprot, s_axi_rready})) begin
      unknown_inputs++;
      if (unknown_inputs <= 10) $display("time %0t: an input of the DUT is unknown", $time);
    end
  end

  // REGISTER ACCESS
  // One read and one write, both issued in the first cycle after reset, so
  // that each response is also seen while valid.
  int reads_done;
  int writes_done;

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_axi_arvalid && s_axi_arready) s_axi_arvalid <= 1'b0;
      if (s_axi_awvalid && s_axi_awready) s_axi_awvalid <= 1'b0;
      if (s_axi_wvalid && s_axi_wready) s_axi_wvalid <= 1'b0;
      if (s_axi_rvalid === 1'b1 && s_axi_rready) reads_done++;
      if (s_axi_bvalid === 1'b1 && s_axi_bready) writes_done++;
    end
  end

  initial begin
    cycle          = 0;
    failures       = 0;
    unknown_inputs = 0;
    checked        = 0;
    checking       = 1'b0;
    reads_done     = 0;
    writes_done    = 0;
    rst_n          = 1'b0;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 8;
    if (!$value$plusargs("check_cycles=%d", check_cycles)) check_cycles = 300;
    if (reset_cycles < 1 || check_cycles < 1) $fatal(1, "reset_cycles and check_cycles must be positive");
    $display("reset from unknown state: %0d reset cycles, %0d cycles checked, %0d stages",
             reset_cycles, check_cycles, STAGES);

    repeat (reset_cycles) @(posedge clk);
    rst_n         <= 1'b1;
    s_axi_arvalid <= 1'b1;
    s_axi_araddr  <= ADDR_ID;
    s_axi_awvalid <= 1'b1;
    s_axi_awaddr  <= ADDR_IRQ_ENABLE;
    s_axi_wvalid  <= 1'b1;
    s_axi_wdata   <= '0;
    checking      <= 1'b1;

    wait (checked == check_cycles);
    if (unknown_inputs != 0) $fatal(1, "TEST FAILED: an input of the DUT was unknown on %0d cycles", unknown_inputs);
    if (reads_done != 1 || writes_done != 1)
      $fatal(1, "TEST FAILED: %0d reads and %0d writes answered, expected one of each", reads_done, writes_done);
    if (failures != 0) $fatal(1, "TEST FAILED: %0d unknown control outputs over %0d cycles", failures, checked);
    $display("TEST PASSED: every control output known for %0d cycles after reset", checked);
    $finish;
  end

endmodule
