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
  logic [SEGS-1:0]              rx_valid;
  logic [SEGS-1:0]              rx_sop;
  logic [SEGS-1:0]              rx_eop;
  logic [SEGS*SEG_CNT_W-1:0]    rx_bytes;
  logic [SEGS-1:0]              rx_err;
  logic [SEGS*PORT_W-1:0]       rx_port;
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
  logic                         pbr_ready;
  logic [SEGS-1:0]              tx_valid;
  logic [SEGS-1:0]              tx_sop;
  logic [SEGS-1:0]              tx_eop;
  logic [SEGS*SEG_CNT_W-1:0]    tx_bytes;
  logic [SEGS-1:0]              tx_err;
  logic [SEGS*PORT_W-1:0]       tx_port;
  logic [BUS_W-1:0]             tx_data;
  logic                         tx_ready;
  logic                         awvalid;
  logic                         awready;
  logic [AXI_ADDR_W-1:0]        awaddr;
  logic                         wvalid;
  logic                         wready;
  logic [AXI_DATA_W-1:0]        wdata;
  logic                         bvalid;
  logic                         bready;
  logic [1:0]                   bresp;
  logic                         arvalid;
  logic                         arready;
  logic [AXI_ADDR_W-1:0]        araddr;
  logic                         rvalid;
  logic                         rready;
  logic [AXI_DATA_W-1:0]        rdata;
  logic [1:0]                   rresp;
  logic                         irq;

  // DUT
  ppu_top #(
    .STAGES(STAGES)
  ) u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .rx_valid      (rx_valid),
    .rx_sop        (rx_sop),
    .rx_eop        (rx_eop),
    .rx_bytes      (rx_bytes),
    .rx_err        (rx_err),
    .rx_port       (rx_port),
    .rx_data       (rx_data),
    .ts            (ts),
    .pbw_valid     (pbw_valid),
    .pbw_sop       (pbw_sop),
    .pbw_eop       (pbw_eop),
    .pbw_bytes     (pbw_bytes),
    .pbw_err       (pbw_err),
    .pbw_id        (pbw_id),
    .pbw_discard   (pbw_discard),
    .pbw_data      (pbw_data),
    .phv_valid     (phv_valid),
    .phv_data      (phv_data),
    .phv_meta      (phv_meta),
    .rtn_valid     (rtn_valid),
    .rtn_ready     (rtn_ready),
    .rtn_data      (rtn_data),
    .rtn_meta      (rtn_meta),
    .pbr_valid     (pbr_valid),
    .pbr_sop       (pbr_sop),
    .pbr_eop       (pbr_eop),
    .pbr_bytes     (pbr_bytes),
    .pbr_err       (pbr_err),
    .pbr_id        (pbr_id),
    .pbr_data      (pbr_data),
    .pbr_ready     (pbr_ready),
    .tx_valid      (tx_valid),
    .tx_sop        (tx_sop),
    .tx_eop        (tx_eop),
    .tx_bytes      (tx_bytes),
    .tx_err        (tx_err),
    .tx_port       (tx_port),
    .tx_data       (tx_data),
    .tx_ready      (tx_ready),
    .s_axi_awvalid (awvalid),
    .s_axi_awready (awready),
    .s_axi_awaddr  (awaddr),
    .s_axi_awprot  (3'b000),
    .s_axi_wvalid  (wvalid),
    .s_axi_wready  (wready),
    .s_axi_wdata   (wdata),
    .s_axi_wstrb   (4'hF),
    .s_axi_bvalid  (bvalid),
    .s_axi_bready  (bready),
    .s_axi_bresp   (bresp),
    .s_axi_arvalid (arvalid),
    .s_axi_arready (arready),
    .s_axi_araddr  (araddr),
    .s_axi_arprot  (3'b000),
    .s_axi_rvalid  (rvalid),
    .s_axi_rready  (rready),
    .s_axi_rdata   (rdata),
    .s_axi_rresp   (rresp),
    .irq           (irq)
  );

  // IDLE INPUTS
  // Every input is known from time zero. The design state is left unknown.
  initial begin
    rx_valid  = '0;
    rx_sop    = '0;
    rx_eop    = '0;
    rx_bytes  = '0;
    rx_err    = '0;
    rx_port   = '0;
    rx_data   = '0;
    ts        = '0;
    rtn_valid = '0;
    rtn_data  = '0;
    rtn_meta  = '0;
    pbr_valid = '0;
    pbr_sop   = '0;
    pbr_eop   = '0;
    pbr_bytes = '0;
    pbr_err   = '0;
    pbr_id    = '0;
    pbr_data  = '0;
    tx_ready  = 1'b1;
    awvalid   = 1'b0;
    awaddr    = '0;
    wvalid    = 1'b0;
    wdata     = '0;
    bready    = 1'b1;
    arvalid   = 1'b0;
    araddr    = '0;
    rready    = 1'b1;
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
    expect_known("tx_valid", 8'(tx_valid));
    expect_known("s_axi_awready", 8'(awready));
    expect_known("s_axi_wready", 8'(wready));
    expect_known("s_axi_bvalid", 8'(bvalid));
    expect_known("s_axi_bresp", 8'(bresp));
    expect_known("s_axi_arready", 8'(arready));
    expect_known("s_axi_rvalid", 8'(rvalid));
    expect_known("s_axi_rresp", 8'(rresp));
    expect_known("irq", 8'(irq));
    checked++;
  endtask

  always @(negedge clk) begin
    if (checking) check_outputs();
  end

  // REGISTER ACCESS
  // One read and one write, both issued in the first cycle after reset, so
  // that each response is also seen while valid.
  int reads_done;
  int writes_done;

  always @(posedge clk) begin
    if (rst_n) begin
      if (arvalid && arready) arvalid <= 1'b0;
      if (awvalid && awready) awvalid <= 1'b0;
      if (wvalid && wready) wvalid <= 1'b0;
      if (rvalid === 1'b1 && rready) reads_done++;
      if (bvalid === 1'b1 && bready) writes_done++;
    end
  end

  initial begin
    cycle       = 0;
    failures    = 0;
    checked     = 0;
    checking    = 1'b0;
    reads_done  = 0;
    writes_done = 0;
    rst_n       = 1'b0;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 8;
    if (!$value$plusargs("check_cycles=%d", check_cycles)) check_cycles = 300;
    if (reset_cycles < 1 || check_cycles < 1) $fatal(1, "reset_cycles and check_cycles must be positive");
    $display("reset from unknown state: %0d reset cycles, %0d cycles checked, %0d stages",
             reset_cycles, check_cycles, STAGES);

    repeat (reset_cycles) @(posedge clk);
    rst_n   <= 1'b1;
    arvalid <= 1'b1;
    araddr  <= ADDR_ID;
    awvalid <= 1'b1;
    awaddr  <= ADDR_IRQ_ENABLE;
    wvalid  <= 1'b1;
    wdata   <= '0;
    checking <= 1'b1;

    wait (checked == check_cycles);
    if (reads_done != 1 || writes_done != 1)
      $fatal(1, "TEST FAILED: %0d reads and %0d writes answered, expected one of each", reads_done, writes_done);
    if (failures != 0) $fatal(1, "TEST FAILED: %0d unknown control outputs over %0d cycles", failures, checked);
    $display("TEST PASSED: every control output known for %0d cycles after reset", checked);
    $finish;
  end

endmodule
