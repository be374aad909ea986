module tb_top;
  import ppu_pkg::*;
  import tb_dpi_pkg::*;

  localparam longint TS_BASE      = 64'h0123_4567_0000_0000;
  localparam int     STALL_LIMIT  = 20000;    // cycles without progress while work is owed

  // RUN OPTIONS
  reg_map_t regs;
  string  test_name;
  int     seed;
  int     packet_count;
  longint cycle_limit;

  // CLOCK, CYCLE AND TIMESTAMP
  logic      clk;
  logic      rst_n;
  longint    cycle;
  logic [TS_W-1:0] ts;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    ts    <= ts + 1;
  end

  // DUT PORTS
  logic [SEGS-1:0]              rx_valid;
  logic [SEGS-1:0]              rx_sop;
  logic [SEGS-1:0]              rx_eop;
  logic [SEGS*SEG_CNT_W-1:0]    rx_bytes;
  logic [SEGS-1:0]              rx_err;
  logic [SEGS*PORT_W-1:0]       rx_port;
  logic [BUS_W-1:0]             rx_data;
  logic [SEGS*ID_W-1:0]         rx_id;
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
  logic [2:0]                   awprot;
  logic                         wvalid;
  logic                         wready;
  logic [AXI_DATA_W-1:0]        wdata;
  logic [3:0]                   wstrb;
  logic                         bvalid;
  logic                         bready;
  logic [1:0]                   bresp;
  logic                         arvalid;
  logic                         arready;
  logic [AXI_ADDR_W-1:0]        araddr;
  logic [2:0]                   arprot;
  logic                         rvalid;
  logic                         rready;
  logic [AXI_DATA_W-1:0]        rdata;
  logic [1:0]                   rresp;
  logic                         irq;

  // DUT
  ppu_top u_dut (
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
    .s_axi_awprot  (awprot),
    .s_axi_wvalid  (wvalid),
    .s_axi_wready  (wready),
    .s_axi_wdata   (wdata),
    .s_axi_wstrb   (wstrb),
    .s_axi_bvalid  (bvalid),
    .s_axi_bready  (bready),
    .s_axi_bresp   (bresp),
    .s_axi_arvalid (arvalid),
    .s_axi_arready (arready),
    .s_axi_araddr  (araddr),
    .s_axi_arprot  (arprot),
    .s_axi_rvalid  (rvalid),
    .s_axi_rready  (rready),
    .s_axi_rdata   (rdata),
    .s_axi_rresp   (rresp),
    .irq           (irq)
  );

  // TESTBENCH UNITS
  tb_rx u_rx (
    .clk      (clk),
    .rst_n    (rst_n),
    .ts       (ts),
    .cycle    (cycle),
    .rx_valid (rx_valid),
    .rx_sop   (rx_sop),
    .rx_eop   (rx_eop),
    .rx_bytes (rx_bytes),
    .rx_err   (rx_err),
    .rx_port  (rx_port),
    .rx_data  (rx_data),
    .rx_id    (rx_id)
  );

  tb_pbuf u_pbuf (
    .clk         (clk),
    .rst_n       (rst_n),
    .cycle       (cycle),
    .rx_valid    (rx_valid),
    .rx_sop      (rx_sop),
    .rx_eop      (rx_eop),
    .rx_bytes    (rx_bytes),
    .rx_err      (rx_err),
    .rx_data     (rx_data),
    .rx_id       (rx_id),
    .pbw_valid   (pbw_valid),
    .pbw_sop     (pbw_sop),
    .pbw_eop     (pbw_eop),
    .pbw_bytes   (pbw_bytes),
    .pbw_err     (pbw_err),
    .pbw_id      (pbw_id),
    .pbw_discard (pbw_discard),
    .pbw_data    (pbw_data),
    .pbr_valid   (pbr_valid),
    .pbr_sop     (pbr_sop),
    .pbr_eop     (pbr_eop),
    .pbr_bytes   (pbr_bytes),
    .pbr_err     (pbr_err),
    .pbr_id      (pbr_id),
    .pbr_data    (pbr_data),
    .pbr_ready   (pbr_ready)
  );

  tb_mau u_mau (
    .clk       (clk),
    .rst_n     (rst_n),
    .cycle     (cycle),
    .phv_valid (phv_valid),
    .phv_data  (phv_data),
    .phv_meta  (phv_meta),
    .rtn_valid (rtn_valid),
    .rtn_ready (rtn_ready),
    .rtn_data  (rtn_data),
    .rtn_meta  (rtn_meta)
  );

  tb_tx u_tx (
    .clk      (clk),
    .rst_n    (rst_n),
    .cycle    (cycle),
    .tx_valid (tx_valid),
    .tx_sop   (tx_sop),
    .tx_eop   (tx_eop),
    .tx_bytes (tx_bytes),
    .tx_err   (tx_err),
    .tx_port  (tx_port),
    .tx_data  (tx_data),
    .tx_ready (tx_ready)
  );

  tb_axi u_axi (
    .clk     (clk),
    .rst_n   (rst_n),
    .awvalid (awvalid),
    .awready (awready),
    .awaddr  (awaddr),
    .awprot  (awprot),
    .wvalid  (wvalid),
    .wready  (wready),
    .wdata   (wdata),
    .wstrb   (wstrb),
    .bvalid  (bvalid),
    .bready  (bready),
    .bresp   (bresp),
    .arvalid (arvalid),
    .arready (arready),
    .araddr  (araddr),
    .arprot  (arprot),
    .rvalid  (rvalid),
    .rready  (rready),
    .rdata   (rdata),
    .rresp   (rresp)
  );

  // LANE ENTRY
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < 2; k++)
        if (u_dut.lanes.lane[k].pkt === 1'b1) tb_lane_entry(int'(u_dut.lanes.lane[k].meta.id), cycle);
    end
  end

  // RETURN ACCEPT, FOR THE DEPARSER LATENCY
  // A return counts as isolated when the egress is idle and ready, its packet
  // was written whole to the buffer and every older packet has left.
  always @(posedge clk) begin
    bit isolated;
    if (rst_n && rtn_valid[0] && rtn_ready) begin
      for (int k = 0; k < 2; k++) begin
        if (!rtn_valid[k]) continue;
        isolated = k == 0 && !(|tx_valid) && !u_tx.packet_open && tx_ready &&
                   u_tx.ready_mode == 0 && u_pbuf.stall_percent == 0;
        tb_rtn_accept(rtn_meta[k*META_W +: ID_W], cycle, isolated);
      end
    end
  end

  // OUTPUTS IN RESET
  logic reset_seen;

  always @(posedge clk) begin
    if (!rst_n && reset_seen) begin
      if (pbw_valid !== '0 || phv_valid !== '0 || tx_valid !== '0 || rtn_ready !== 1'b0 ||
          pbr_ready !== 1'b0 || awready !== 1'b0 || wready !== 1'b0 || bvalid !== 1'b0 ||
          arready !== 1'b0 || rvalid !== 1'b0 || irq !== 1'b0)
        fail($sformatf("an output is not low in reset at cycle %0d", cycle));
    end
    reset_seen <= !rst_n;
  end

  // WATCHDOG
  longint progress_cycle;
  int     progress_mark;

  always @(posedge clk) begin
    int mark;
    mark = u_mau.phvs + u_tx.packets + u_rx.starts + u_axi.writes + u_axi.reads;
    if (mark != progress_mark) begin
      progress_mark  = mark;
      progress_cycle = cycle;
    end
    if (cycle > cycle_limit)
      $fatal(1, "watchdog: %0d cycles passed (%0d register writes, %0d reads, %0d packets started, %0d PHVs, %0d sent)",
             cycle, u_axi.writes, u_axi.reads, u_rx.starts, u_mau.phvs, u_tx.packets);
    if (rst_n && cycle - progress_cycle > STALL_LIMIT)
      $fatal(1, "watchdog: no progress for %0d cycles at cycle %0d, %0d packets owed",
             STALL_LIMIT, cycle, tb_outstanding());
  end

  // REGISTER ACCESS
  task automatic reg_write(input bit [15:0] addr, input bit [31:0] data, input bit [1:0] expect_resp = 2'd0);
    bit [1:0] resp;
    u_axi.write(addr, data, resp);
    if (resp !== expect_resp) fail($sformatf("write of %h to %h: bresp %0d, expected %0d", data, addr, resp, expect_resp));
  endtask

  task automatic reg_read(input bit [15:0] addr, output bit [31:0] data, input bit [1:0] expect_resp = 2'd0);
    bit [1:0] resp;
    u_axi.read(addr, data, resp);
    if (resp !== expect_resp) fail($sformatf("read of %h: rresp %0d, expected %0d", addr, resp, expect_resp));
  endtask

  task automatic reg_expect(input bit [15:0] addr, input bit [31:0] expected, input bit [31:0] mask = '1);
    bit [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf("register %h reads %h, expected %h (mask %h)", addr, data, expected, mask));
  endtask

  // CONFIGURATION
  // Staging words already holding the value are not written again, which
  // takes most of the load time off. The cache is dropped at every reset.
  bit [31:0] staged[int];
  bit [1:0]  resp_last;

  task automatic load_list(input int which);
    int addr;
    int data;
    for (int i = 0; i < tb_cfg_count(which); i++) begin
      tb_cfg_get(which, i, addr, data);
      if (addr >= regs.reg_stage_base && addr < regs.reg_stage_base + 256) begin
        if (staged.exists(addr) && staged[addr] == data) continue;
        staged[addr] = data;
      end
      reg_write(16'(addr), data);
    end
  endtask

  // The deparse program goes into the inactive bank, then the banks switch.
  task automatic load_deparser();
    bit [31:0] status;
    bit [15:0] base;
    int        word;
    int        data;
    int        bank;
    int        polls;

    reg_read(regs.reg_status, status);
    bank = status[1] ? 0 : 1;
    base = bank ? regs.reg_dp1_base : regs.reg_dp0_base;
    for (int i = 0; i < tb_cfg_count(1); i++) begin
      tb_cfg_get(1, i, word, data);
      reg_write(base + 16'(4 * word), data);
    end
    reg_write(regs.reg_dp_ctrl, regs.dp_ctrl_switch);
    polls = 0;
    do begin
      reg_read(regs.reg_status, status);
      if (++polls > 1000) $fatal(1, "deparse bank switch still pending");
    end while (status[2]);
    if (status[1] != bank[0]) fail($sformatf("active deparse bank %0d after the switch, expected %0d", status[1], bank));
    if (!status[3 + bank]) fail($sformatf("deparse bank %0d not marked loaded", bank));
  endtask

  task automatic configure();
    reg_expect(regs.reg_id, regs.id_value);
    load_list(0);
    load_deparser();
  endtask

  task automatic reset_dut(input int cycles);
    staged.delete();
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // TRAFFIC
  task automatic wait_done();
    forever begin
      @(posedge clk);
      if (tb_outstanding() == 0 && u_mau.pending() == 0 && !u_rx.busy()) break;
    end
    repeat (50) @(posedge clk);
  endtask

  task automatic check_counters();
    bit [31:0] value;
    longint    expected;
    for (int i = 0; i < 16; i++) begin
      reg_read(regs.reg_count_base + 16'(4 * i), value);
      expected = tb_expect_counter(i);
      if (expected >= 0 && value !== expected[31:0])
        fail($sformatf("counter %0d reads %0d, expected %0d", i, value, expected));
    end
    reg_read(regs.reg_count_base + 16'(4 * regs.cnt_hq_overflow), value);
    $display("HQ overflow count: %0d", value);
    reg_read(regs.reg_count_base + 16'(4 * regs.cnt_phvs_out), value);
    $display("PHVs delivered: %0d", value);
  endtask

  task automatic finish_test(input bit line_rate);
    int result;
    check_counters();
    if (line_rate && u_pbuf.discards != 0) fail($sformatf("%0d packets discarded by the header queue at line rate", u_pbuf.discards));
    $display("match-action backlog: at most %0d PHVs", u_mau.backlog_max);
    $display("egress utilisation: %0.3f of 400 Gb/s between the first and last beat (%s)",
             u_tx.utilisation(), u_tx.ready_mode == 2 ? "paced" : "not paced");
    result = tb_final(line_rate);
    if (result != 0) fail($sformatf("%0d end-of-run checks failed", result));
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d failures", failures);
    $finish;
  endtask

  // TESTS
  task automatic test_smoke();
    u_rx.pace_mode      = 2;
    u_rx.idle_percent   = 40;
    u_rx.start_percent  = 30;
    u_mau.delay_min     = 30;
    u_mau.delay_max     = 60;
    u_mau.pair_percent  = 50;
    configure();
    u_rx.enable = 1'b1;
    wait_done();
    finish_test(1'b0);
  endtask

  task automatic test_line(input bit mix);
    u_rx.pace_mode      = mix && seed[0] ? 1 : 0;
    u_pbuf.full_beats   = 1'b1;
    u_mau.delay_min     = 2;
    u_mau.delay_max     = 12;
    u_mau.pair_percent  = 100;
    u_tx.ready_mode     = mix ? 2 : 0;
    configure();
    u_rx.enable = 1'b1;
    wait_done();
    finish_test(1'b1);
  endtask

  task automatic test_edit();
    u_rx.pace_mode       = 2;
    u_rx.idle_percent    = 20;
    u_rx.start_percent   = 50;
    u_pbuf.stall_percent = 20;
    u_mau.stall_percent  = 20;
    u_tx.ready_mode      = 1;
    configure();
    u_rx.enable = 1'b1;
    wait_done();
    finish_test(1'b0);
  endtask

  // Reset in mid-traffic. The buffer and match-action models flush while
  // rst_n is low, and the first cycle after reset carries an AXI write.
  task automatic test_reset();
    bit [31:0] data;
    u_rx.pace_mode     = 0;
    u_mau.delay_min    = 2;
    u_mau.delay_max    = 40;
    u_tx.ready_mode    = 1;
    configure();
    tb_send_limit(400);
    u_rx.enable = 1'b1;
    repeat (300) @(posedge clk);
    if (u_mau.phvs == 0 || u_tx.packets == 0) fail("reset came before any packet left");

    // The epoch turns after the first reset edge, so the beats taken at that
    // edge still count in the old one.
    u_rx.enable = 1'b0;
    staged.delete();
    rst_n <= 1'b0;
    @(posedge clk);
    tb_reset_epoch();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    u_axi.write(16'(regs.reg_irq_enable), 32'h3F, resp_last);
    if (resp_last !== 2'd0) fail("write in the first cycle after reset refused");
    if (u_axi.write_wait != 1) fail($sformatf("write in the first cycle after reset taken after %0d edges", u_axi.write_wait));
    reg_expect(regs.reg_irq_enable, 32'h3F);
    reg_write(regs.reg_irq_enable, 32'h0);
    reg_expect(regs.reg_count_base, 0);

    tb_send_limit(-1);
    configure();
    u_rx.enable = 1'b1;
    wait_done();
    finish_test(1'b0);
  endtask

  // Reset values, refusals, and a commit and readback in every stage
  task automatic test_cfg();
    bit [31:0] data;
    bit [31:0] status;
    int        index;
    int        polls;

    reg_expect(regs.reg_id, regs.id_value);
    reg_expect(regs.reg_status, 32'h0);
    reg_expect(regs.reg_irq_status, 32'h0);
    reg_expect(regs.reg_irq_enable, 32'h0);
    reg_expect(regs.reg_parity_info, 32'h0);
    for (int i = 0; i < 16; i++) reg_expect(regs.reg_count_base + 4 * i, 32'h0);

    // read and write, strobes
    reg_write(regs.reg_irq_enable, 32'h2A);
    reg_expect(regs.reg_irq_enable, 32'h2A);
    begin
      bit [1:0] resp;
      u_axi.write(16'(regs.reg_irq_enable), 32'h15, resp, 4'b0000);
      if (resp !== 2'd0) fail("write with no strobe refused");
    end
    reg_expect(regs.reg_irq_enable, 32'h2A);
    reg_write(regs.reg_irq_enable, 32'h0);

    // refusals
    reg_write(regs.reg_id, 32'h1234, 2'd2);
    reg_expect(regs.reg_id, regs.id_value);
    reg_read(16'h0030, data, 2'd2);
    reg_write(16'h2000, 32'h1, 2'd2);
    reg_write(regs.reg_dp0_base, 32'hFFFF_FFFF, 2'd2);
    reg_write(regs.reg_cmd, 32'h3, 2'd2);
    reg_write(regs.reg_cmd, 32'h0000_0C01, 2'd2);

    // every stage commits its entries, then reads one back in every part
    u_axi.skew_max = 3;
    configure();
    u_axi.skew_max = 0;
    for (int stage = 0; stage < 12; stage++) begin
      index = -1;
      for (int i = 0; i < 32 && index < 0; i++) if (tb_entry_valid(stage, i) != 0) index = i;
      if (index < 0) continue;
      reg_write(regs.reg_cmd, 32'h2 | (32'h7 << 4) | (stage << 8) | (index << 16));
      polls = 0;
      do begin
        reg_read(regs.reg_status, status);
        if (++polls > 200) $fatal(1, "readback of stage %0d entry %0d never arrived", stage, index);
      end while (!status[0]);
      for (int word = 0; word < 27; word++)
        reg_expect(regs.reg_rdbk_base + 4 * word, tb_entry_word(stage, index, word));
    end

    u_rx.pace_mode     = 2;
    u_rx.idle_percent  = 30;
    u_rx.start_percent = 50;
    u_rx.enable = 1'b1;
    wait_done();
    finish_test(1'b0);
  endtask

  task automatic test_errors();
    u_rx.pace_mode      = 2;
    u_rx.idle_percent   = 20;
    u_rx.start_percent  = 40;
    u_tx.ready_mode     = 1;
    configure();
    u_rx.enable = 1'b1;
    wait_done();
    finish_test(1'b0);
  endtask

  initial begin
    rst_n          = 1'b0;
    cycle          = 0;
    ts             = TS_BASE;
    reset_seen     = 1'b0;
    progress_cycle = 0;
    progress_mark  = 0;
    regs = reg_map();
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom & 32'h7FFF_FFFF);
    if (!$value$plusargs("packets=%d", packet_count)) packet_count = 0;
    if (!$value$plusargs("max_cycles=%d", cycle_limit)) cycle_limit = 2_000_000;
    if (tb_setup(test_name, seed, packet_count) != 0) $fatal(1, "setup of test %s failed", test_name);

    reset_dut(8);
    case (test_name)
      "smoke":  test_smoke();
      "line64": test_line(1'b0);
      "mix":    test_line(1'b1);
      "edit":   test_edit();
      "reset":  test_reset();
      "cfg":    test_cfg();
      "errors": test_errors();
      default:  $fatal(1, "no test named %s", test_name);
    endcase
  end

endmodule
