module tb_top
  import ppu_pkg::*;
  import tb_dpi_pkg::*;
#(
    parameter int STAGES = ppu_pkg::STAGES  // lowered only with the layout sizing
);

  localparam longint TS_BASE      = 64'h0123_4567_0000_0000;
  localparam int     STALL_LIMIT  = 20000;    // cycles without progress while work is owed
  localparam int     META_COPIES_LSB = META_W - COPIES_W;  // copies is the top field of the metadata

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
  logic            ts_load = 1'b0;  // ts steps to ts_load_value at the next edge
  logic [TS_W-1:0] ts_load_value;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    ts    <= ts_load ? ts_load_value : ts + 1;
  end

  // DUT PORTS
  logic [SEGS-1:0]              rx_valid;
  logic [SEGS-1:0]              rx_sop;
  logic [SEGS-1:0]              rx_eop;
  logic [SEGS*SEG_CNT_W-1:0]    rx_bytes;
  logic [SEGS-1:0]              rx_err;
  logic [SEGS*PORT_W-1:0]       rx_port;
  logic [BUS_W-1:0]             rx_data;
  logic [SEGS*TS_W-1:0]         rx_ts;
  logic [SEGS*ID_W-1:0]         rx_id;
  logic [SEGS-1:0]              rx_keep;
  logic [SEGS-1:0]              rx_keep_sop;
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
    .rx_ts         (rx_ts),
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
    .pbr_last      (pbr_last),
    .pbr_ready     (pbr_ready),
    .pbc_valid     (pbc_valid),
    .pbc_op        (pbc_op),
    .pbc_id        (pbc_id),
    .pbc_copies    (pbc_copies),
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
    .rx_ts    (rx_ts),
    .rx_id    (rx_id),
    .rx_keep     (rx_keep),
    .rx_keep_sop (rx_keep_sop)
  );

  tb_pbuf u_pbuf (
    .clk         (clk),
    .rst_n       (rst_n),
    .cycle       (cycle),
    .rx_valid    (rx_keep),
    .rx_sop      (rx_keep_sop),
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
    .pbc_valid   (pbc_valid),
    .pbc_op      (pbc_op),
    .pbc_id      (pbc_id),
    .pbc_copies  (pbc_copies),
    .pbr_valid   (pbr_valid),
    .pbr_sop     (pbr_sop),
    .pbr_eop     (pbr_eop),
    .pbr_bytes   (pbr_bytes),
    .pbr_err     (pbr_err),
    .pbr_id      (pbr_id),
    .pbr_data    (pbr_data),
    .pbr_last    (pbr_last),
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
    .ts       (ts),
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
    .cycle   (cycle),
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

  logic [ID_W-1:0] read_id;

  // RESET OF THE BANK MODEL
  always @(posedge clk) begin
    if (!rst_n) tb_bank_reset();
  end

  // BUFFER READ PORT, FOR THE FINISH OF DISCARDED PACKETS
  // The ID of the packet being read moves on only with a beat taken.
  always @(posedge clk) begin
    logic [ID_W-1:0] id;
    if (rst_n) begin
      id = read_id;
      for (int s = 0; s < RD_SEGS; s++) begin
        if (pbr_valid[s] !== 1'b1) continue;
        if (pbr_sop[s]) begin
          tb_pbr_offer(pbr_id[s*ID_W +: ID_W], cycle);
          id = pbr_id[s*ID_W +: ID_W];
        end
        if (pbr_eop[s] && pbr_ready) tb_pbr_eop(id, cycle);
      end
      if (pbr_ready && |pbr_valid) read_id = id;
    end
  end

  // MULTICAST MONITORS
  // Accepted returns in slot order, the commands a cycle later and every
  // offer of the buffer, for the model of marks, commands and pairing.
  import "DPI-C" function int  tb_mc_on();
  import "DPI-C" function void tb_mc_accept(input int slot, input int unsigned id, input int unsigned copies,
                                            input longint cycle, input bit isolated);
  import "DPI-C" function void tb_mc_return_offer(input int slot, input int unsigned id, input longint cycle);
  import "DPI-C" function int  tb_mc_commands(input int valid, input int op, input int unsigned ids,
                                              input int unsigned copies, input longint cycle);
  import "DPI-C" function void tb_mc_offer(input int unsigned id, input bit last, input bit taken, input longint cycle);
  import "DPI-C" function void tb_mc_offer_end(input longint cycle);
  import "DPI-C" function void tb_mc_group_at(input int seq, input int copies, input int returns);
  import "DPI-C" function void tb_mc_late_at(input int seq, input int copy, input int after_seq);
  import "DPI-C" function void tb_mc_drop_at(input int seq, input int copy);
  import "DPI-C" function void tb_mc_edit_at(input int seq, input int copy, input int kind, input int value);
  import "DPI-C" function longint tb_mc_expect(input int what);
  import "DPI-C" function void tb_mc_stray(input int id, input int copies, input int drop);

  bit mc_mode;

  always @(posedge clk) begin
    bit isolated;
    if (rst_n) begin
      // a release of this cycle was decided before the returns taken in it
      if (tb_mc_commands(int'(pbc_valid), int'(pbc_op), pbc_id, pbc_copies, cycle) != 0)
        fail($sformatf("packet buffer commands differ from the model at cycle %0d", cycle));
      for (int k = 0; k < 2; k++)
        if (rtn_valid[k] === 1'b1) tb_mc_return_offer(k, rtn_meta[k*META_W +: ID_W], cycle);
      if (rtn_valid[0] && rtn_ready) begin
        for (int k = 0; k < 2; k++) begin
          if (!rtn_valid[k]) continue;
          isolated = k == 0 && !(|tx_valid) && !u_tx.packet_open && tx_ready &&
                     u_tx.ready_mode == 0 && u_pbuf.stall_percent == 0;
          tb_mc_accept(k, rtn_meta[k*META_W +: ID_W], rtn_meta[k*META_W+META_COPIES_LSB +: COPIES_W], cycle,
                       isolated);
        end
      end
      for (int s = 0; s < RD_SEGS; s++) begin
        if (pbr_valid[s] !== 1'b1) continue;
        if (pbr_sop[s]) tb_mc_offer(pbr_id[s*ID_W +: ID_W], pbr_last[s], pbr_ready, cycle);
        if (pbr_eop[s] && pbr_ready) tb_mc_offer_end(cycle);
      end
    end
  end

  // RETURN ACCEPT, FOR THE DEPARSER LATENCY
  // A return counts as isolated when the egress is idle and ready, its packet
  // was written whole to the buffer and every older packet has left.
  always @(posedge clk) begin
    bit isolated;
    if (rst_n && !mc_mode && rtn_valid[0] && rtn_ready) begin
      for (int k = 0; k < 2; k++) begin
        if (!rtn_valid[k]) continue;
        isolated = k == 0 && !(|tx_valid) && !u_tx.packet_open && tx_ready &&
                   u_tx.ready_mode == 0 && u_pbuf.stall_percent == 0;
        tb_rtn_accept(rtn_meta[k*META_W +: ID_W], cycle, isolated);
      end
    end
  end

  // RETURN OFFER, FOR THE DEPARSER THROUGHPUT
  always @(posedge clk) begin
    if (rst_n && !mc_mode) begin
      for (int k = 0; k < 2; k++)
        if (rtn_valid[k] === 1'b1) tb_rtn_offer(rtn_meta[k*META_W +: ID_W], cycle);
    end
  end

  // OUTPUTS IN RESET AND JUST AFTER
  // Every reset cycle is checked, the only one of a one-cycle reset
  // included, but not the first edge of the run. In the first cycle after
  // reset the return and read ports are not ready and no command leaves,
  // and the empty block is ready on both from the second cycle.
  logic reset_seen;
  int   after_reset;       // cycles since the last reset edge, 0 in reset

  always @(posedge clk) begin
    if (!rst_n && reset_seen) begin
      if (pbw_valid !== '0 || phv_valid !== '0 || tx_valid !== '0 || rtn_ready !== 1'b0 || pbc_valid !== '0 ||
          pbr_ready !== 1'b0 || awready !== 1'b0 || wready !== 1'b0 || bvalid !== 1'b0 ||
          arready !== 1'b0 || rvalid !== 1'b0 || irq !== 1'b0)
        fail($sformatf("an output is not low in reset at cycle %0d", cycle));
    end
    if (rst_n && after_reset == 1 && (rtn_ready !== 1'b0 || pbr_ready !== 1'b0 || pbc_valid !== '0))
      fail($sformatf("rtn_ready %b, pbr_ready %b and pbc_valid %b in the first cycle after reset (cycle %0d)",
                     rtn_ready, pbr_ready, pbc_valid, cycle));
    if (rst_n && after_reset == 2 && (rtn_ready !== 1'b1 || pbr_ready !== 1'b1))
      fail($sformatf("rtn_ready %b and pbr_ready %b in the second cycle after reset (cycle %0d)", rtn_ready,
                     pbr_ready, cycle));
    reset_seen <= 1'b1;
    if (!rst_n) after_reset <= 1;
    else if (after_reset > 0 && after_reset < 3) after_reset <= after_reset + 1;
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

  // A read issued in the first cycle after reset must be taken in that cycle
  task automatic reg_expect_first(input bit [15:0] addr, input bit [31:0] expected, input string what);
    bit [31:0] data;
    reg_read(addr, data);
    if (u_axi.read_wait != 1)
      fail($sformatf("%s: read of register %h in the first cycle after reset taken after %0d edges", what, addr,
                     u_axi.read_wait));
    if (data !== expected)
      fail($sformatf("%s: register %h reads %h in the first cycle after reset, expected %h", what, addr, data,
                     expected));
  endtask

  // CONFIGURATION
  // Staging words already holding the value are not written again, which
  // takes most of the load time off. The cache is dropped at every reset.
  localparam int LIST_BANK      = 0;
  localparam int LIST_START     = 1;
  localparam int LIST_ALTERNATE = 2;
  localparam int CMD_BANK_BIT   = 12;
  localparam int BANK_POLLS     = 5000;

  bit [31:0] staged[int];
  bit [1:0]  resp_last;

  // Commands of a whole-bank list name their bank. Those of the other lists
  // are live commits and name the active bank.
  task automatic load_list(input int which);
    int addr;
    int data;
    for (int i = 0; i < tb_cfg_count(which); i++) begin
      tb_cfg_get(which, i, addr, data);
      if (addr >= regs.reg_stage_base && addr < regs.reg_stage_base + 256) begin
        if (staged.exists(addr) && staged[addr] == data) continue;
        staged[addr] = data;
      end
      if (addr == regs.reg_cmd && which != LIST_BANK) data[CMD_BANK_BIT] = tb_bank_active() != 0;
      reg_write(16'(addr), data);
    end
  endtask

  // BANK HOOKS
  // load_bank fills the standby bank from a named graph ("" for the test's
  // own): every stage's entries, the start entry, the limits and the deparse
  // program, with the Ethernet addresses swapped for variant 1. Traffic may
  // run meanwhile.
  task automatic load_bank(input string graph, input int variant = 0);
    if (tb_bank_prepare(graph, variant) < 0) fail($sformatf("bank not loadable from graph '%s'", graph));
    else load_list(LIST_BANK);
  endtask

  // A DP_CTRL write of a switch request (bits 1), force-complete (2) or
  // both (3). The model judges the response and takes the request cycle.
  task automatic bank_ctrl(input bit [1:0] bits, output bit [1:0] resp);
    u_axi.write(16'(regs.reg_dp_ctrl), 32'(bits), resp);
  endtask

  task automatic bank_switch();
    bit [1:0] resp;
    bank_ctrl(2'b01, resp);
  endtask

  task automatic bank_force();
    bit [1:0] resp;
    bank_ctrl(2'b10, resp);
  endtask

  // Polls STATUS until the switch has ended, each read judged by the model,
  // then expects IRQ_STATUS bit 6 once the end is certain, and clears it.
  task automatic bank_wait_end(input string what);
    bit [31:0] status;
    bit [31:0] value;
    int        polls;
    longint    last;
    polls = 0;
    do begin
      reg_read(regs.reg_status, status);
      if (tb_bank_status(u_axi.read_taken, int'(status)) != 0) fail($sformatf("%s: STATUS %h", what, status));
      if (++polls > BANK_POLLS) $fatal(1, "%s: bank switch still pending after %0d polls", what, polls);
    end while (status[2]);
    last = tb_bank_end_last();
    if (last == -1) fail($sformatf("%s: the switch ended before its old packets finished", what));
    while (cycle <= last) @(posedge clk);
    reg_read(regs.reg_status, status);
    if (tb_bank_status(u_axi.read_taken, int'(status)) != 0) fail($sformatf("%s: STATUS %h after the end", what, status));
    reg_read(regs.reg_irq_status, value);
    if (!value[6]) fail($sformatf("%s: IRQ_STATUS %h without the bank switch end bit", what, value));
    reg_write(regs.reg_irq_status, 32'h40);
  endtask

  // Holds tx_ready low for this many cycles, then restores the ready mode
  task automatic hold_tx(input int cycles);
    int mode;
    mode = u_tx.ready_mode;
    u_tx.ready_mode = 3;
    repeat (cycles) @(posedge clk);
    u_tx.ready_mode = mode;
  endtask

  // Bring-up: the graph goes into the standby bank, then the banks switch.
  task automatic configure();
    reg_expect(regs.reg_id, regs.id_value);
    load_bank("");
    bank_switch();
    bank_wait_end("bring-up");
  endtask

  task automatic reset_dut(input int cycles);
    staged.delete();
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Reset from a running test, called just after an edge. The model's epoch
  // turns at the next falling edge, before any edge has sampled rst_n low, so
  // a one-cycle reset can still drive the first cycle after it from its only
  // reset edge. reset_end returns at the last reset edge with rst_n rising.
  task automatic reset_begin();
    staged.delete();
    rst_n <= 1'b0;
    @(negedge clk);
    tb_reset_epoch();
  endtask

  task automatic reset_end(input int cycles);
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    $display("reset of %0d cycles, last reset edge at cycle %0d", cycles, cycle);
  endtask

  // TRAFFIC
  task automatic wait_done();
    forever begin
      @(posedge clk);
      if (tb_outstanding() == 0 && u_mau.pending() == 0 && !u_rx.busy()) break;
    end
    repeat (50) @(posedge clk);
  endtask

  task automatic run_traffic();
    configure();
    u_rx.enable = 1'b1;
    wait_done();
  endtask

  task automatic check_counters();
    bit [31:0] value;
    longint    expected;
    for (int i = 0; i < COUNTERS; i++) begin
      reg_read(regs.reg_count_base + 16'(4 * i), value);
      if (tb_counter_cleared(i) != 0) begin
        if (tb_cleared_check(i, value) != 0) fail($sformatf("counter %0d after its clear under traffic", i));
        continue;
      end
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
    run_traffic();
    finish_test(1'b0);
  endtask

  task automatic test_line(input bit mix);
    u_rx.pace_mode      = mix && seed[0] ? 1 : 0;
    u_pbuf.full_beats   = 1'b1;
    u_mau.delay_min     = 2;
    u_mau.delay_max     = 12;
    u_mau.pair_percent  = 100;
    u_tx.ready_mode     = mix ? 2 : 0;
    run_traffic();
    finish_test(1'b1);
  endtask

  task automatic test_edit();
    u_rx.pace_mode       = 2;
    u_rx.idle_percent    = 20;
    u_rx.start_percent   = 50;
    u_pbuf.stall_percent = 20;
    u_mau.stall_percent  = 20;
    u_tx.ready_mode      = 1;
    run_traffic();
    finish_test(1'b0);
  endtask

  // Reset in mid-traffic, first for several cycles while a jumbo frame grown
  // by 64 bytes is leaving, then for one cycle while a later frame leaves.
  // The buffer and match-action models flush while rst_n is low.
  localparam int JUMBO_OUT_BYTES   = 2048;  // jumbo bytes out on the egress before the reset
  localparam int RESET_LONG        = 6;     // reset cycles of the first reset
  localparam int RESET_SHORT_AFTER = 880;   // packets sent before the one-cycle reset

  // RESET WITH A GARBAGE RECEIVE BUS
  bit [31:0] garbage_word;                   // rx_data word forced in reset

  // The receive bus carries starts, ends and data in every segment in every
  // reset cycle, and the block must ignore them. The first cycle after reset
  // carries one receive start, which meets cleared tables and no deparse
  // program, and an AXI write of IRQ_ENABLE. With readback set, IRQ_ENABLE is
  // read back and cleared before the status reads.
  task automatic garbage_reset(input int cycles, input bit [31:0] pattern, input bit [31:0] irq_enable,
                               input string what, input bit readback);
    int waited;
    u_rx.enable = 1'b0;
    reset_begin();

    // The forced value must not name an automatic variable, so the pattern
    // is placed in a module variable first.
    garbage_word = pattern;
    force rx_valid = '1;
    force rx_sop   = '1;
    force rx_eop   = '1;
    force rx_bytes = {SEGS{SEG_CNT_W'(SEG_BYTES)}};
    force rx_data  = {(BUS_W / 32){garbage_word}};
    if (cycles > 1) begin
      repeat (cycles - 1) @(posedge clk);
      @(negedge clk);
    end

    // Start in the first cycle after reset
    tb_send_limit(tb_sent_count() + (u_rx.have_next ? 0 : 1));
    tb_mark_next_start();
    u_rx.start_in_reset = 1'b1;
    u_rx.enable = 1'b1;
    @(posedge clk);
    $display("reset of %0d cycles, last reset edge at cycle %0d", cycles, cycle);
    if (rx_valid !== '1 || rx_sop !== '1)
      fail($sformatf("the receive bus did not carry the starts forced in %s", what));
    release rx_valid;
    release rx_sop;
    release rx_eop;
    release rx_bytes;
    release rx_data;
    rst_n <= 1'b1;
    fork
      begin
        @(posedge clk);
        if (rst_n !== 1'b1 || rx_sop[0] !== 1'b1) fail($sformatf("no receive start in the first cycle after %s", what));
      end
    join_none

    // Write in the first cycle after reset
    u_axi.write(16'(regs.reg_irq_enable), irq_enable, resp_last);
    if (resp_last !== 2'd0) fail($sformatf("write in the first cycle after %s refused", what));
    if (u_axi.write_wait != 1)
      fail($sformatf("write in the first cycle after %s taken after %0d edges", what, u_axi.write_wait));
    if (readback) begin
      reg_expect(regs.reg_irq_enable, irq_enable);
      reg_write(regs.reg_irq_enable, 32'h0);
    end

    // Status bits cleared, both banks not loaded, bank 0 active. The counters
    // hold only the first-cycle packet once it has gone.
    reg_expect(regs.reg_status, 0);
    reg_expect(regs.reg_parity_info, 0);
    waited = 0;
    while ((tb_outstanding() != 0 || u_mau.pending() != 0) && waited < STALL_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    repeat (100) @(posedge clk);
    check_counters();
  endtask

  // The first-cycle packet is a no-match PHV and a deparse error for the
  // missing program, whose status bit alone is set.
  task automatic reset_scene(input int cycles);
    garbage_reset(cycles, 32'hA5C3_0F96, 32'h3F, "reset", 1'b1);
    reg_expect(regs.reg_irq_status, 32'h4);
    reg_write(regs.reg_irq_status, 32'h4);
    reg_expect(regs.reg_irq_status, 0);
  endtask

  task automatic test_reset();
    int waited;
    u_rx.pace_mode     = 0;
    u_mau.delay_min    = 2;
    u_mau.delay_max    = 40;
    u_tx.ready_mode    = 1;
    configure();
    tb_send_limit(400);
    u_rx.enable = 1'b1;
    waited = 0;
    while (!tb_jumbo_leaving(JUMBO_OUT_BYTES) && waited < STALL_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!tb_jumbo_leaving(JUMBO_OUT_BYTES)) fail("the jumbo frame never reached the egress before the reset");
    if (!u_tx.packet_open) fail("the egress is not inside a packet when reset comes");
    if (u_mau.phvs == 0 || u_tx.packets == 0) fail("reset came before any packet left");
    reset_scene(RESET_LONG);

    // ONE-CYCLE RESET
    // The second jumbo must leave whole, so this reset waits until it has.
    configure();
    tb_send_limit(RESET_SHORT_AFTER);
    waited = 0;
    while ((tb_sent_count() < RESET_SHORT_AFTER || tb_jumbo_leaving(0) || !(|tx_valid)) && waited < STALL_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!(|tx_valid)) fail("the egress is idle when the one-cycle reset comes");
    reset_scene(1);

    configure();
    tb_send_limit(-1);
    wait_done();
    finish_test(1'b0);
  endtask

  // REGISTER TEST HELPERS
  localparam int SPARE_A         = 0;
  localparam int SPARE_B         = 1;
  localparam int SPARE_WIDE_MASK = 2;
  localparam int SPARE_START0    = 3;
  localparam int SPARE_START1    = 4;
  localparam int SPARE_LIMITS    = 5;
  localparam int ENTRY_WORDS     = 27;
  localparam int START_WORDS     = 9;
  localparam int PARITY_WORD     = 63;
  localparam int OP_COMMIT       = 1;
  localparam int OP_READBACK     = 2;
  localparam int TABLE_ENTRY     = 0;
  localparam int TABLE_START     = 1;
  localparam int TABLE_LIMITS    = 2;
  localparam int SLVERR          = 2;

  // Commands name the active bank unless told otherwise
  function automatic bit [31:0] cmd_word(input int op, input int table_sel, input int parts, input int stage,
                                         input int index, input int bank = -1);
    if (bank < 0) bank = tb_bank_active();
    return 32'(op) | (32'(table_sel) << 2) | (32'(parts) << 4) | (32'(stage) << 8) | (32'(bank) << CMD_BANK_BIT) |
           (32'(index) << 16);
  endfunction

  task automatic stage_spare(input int which);
    bit [15:0] addr;
    bit [31:0] data;
    for (int w = 0; w < ENTRY_WORDS; w++) begin
      addr = 16'(regs.reg_stage_base + 4 * w);
      data = tb_spare_word(which, w);
      reg_write(addr, data);
      staged[addr] = data;
    end
  endtask

  task automatic wait_readback(input string what);
    bit [31:0] status;
    int        polls;
    polls = 0;
    do begin
      reg_read(regs.reg_status, status);
      if (++polls > 200) $fatal(1, "readback of %s never arrived", what);
    end while (!status[0]);
  endtask

  task automatic readback(input bit [31:0] command, input string what);
    reg_write(regs.reg_cmd, command);
    wait_readback(what);
  endtask

  import "DPI-C" function int tb_staged_parity(input bit [32*ENTRY_WORDS-1:0] staged);

  // Readback of an entry whose part p holds image source[p]. Words of parts
  // not read back are zero, and word 63 has the stored parity of each part
  // read and zero in every other bit.
  task automatic expect_entry(input string what, input int parts, input int source[3]);
    bit [31:0] data;
    bit [31:0] expected;
    int        part;
    int        parity;
    for (int w = 0; w < 64; w++) begin
      part = w < 3 ? 0 : w == 3 ? 1 : w < ENTRY_WORDS ? 2 : -1;
      expected = part >= 0 && parts[part] ? tb_spare_word(source[part], w) : 32'h0;
      if (w == PARITY_WORD) begin
        expected = 0;
        for (int p = 0; p < 3; p++) begin
          parity = tb_spare_parity(source[p]);
          expected[p] = parts[p] && parity[p];
        end
      end
      reg_read(regs.reg_rdbk_base + 16'(4 * w), data);
      if (data !== expected) fail($sformatf("%s: readback word %0d is %h, expected %h", what, w, data, expected));
    end
  endtask

  // Words 0 to checked - 1 of a start entry or limits readback, and word 63,
  // which holds no parity for these tables
  task automatic expect_image(input string what, input int which, input int words, input int checked);
    bit [31:0] data;
    bit [31:0] expected;
    for (int w = 0; w < 64; w++) begin
      if (w >= checked && w != PARITY_WORD) continue;
      expected = w < words ? tb_spare_word(which, w) : 32'h0;
      reg_read(regs.reg_rdbk_base + 16'(4 * w), data);
      if (data !== expected) fail($sformatf("%s: readback word %0d is %h, expected %h", what, w, data, expected));
    end
  endtask

  // Readback of all three parts of an entry of the loaded graph
  task automatic expect_loaded_entry(input string what, input int stage, input int index);
    bit [32*ENTRY_WORDS-1:0] image;
    bit [31:0]               data;
    bit [31:0]               expected;
    for (int w = 0; w < ENTRY_WORDS; w++) image[32*w +: 32] = tb_entry_word(stage, index, w);
    for (int w = 0; w < 64; w++) begin
      expected = w < ENTRY_WORDS ? image[32*w +: 32] : w == PARITY_WORD ? 32'(tb_staged_parity(image)) : 32'h0;
      reg_read(regs.reg_rdbk_base + 16'(4 * w), data);
      if (data !== expected)
        fail($sformatf("%s: stage %0d entry %0d readback word %0d is %h, expected %h", what, stage, index, w, data,
                       expected));
    end
  endtask

  // Write and read issued together. When all three are taken at one edge the
  // read returns the value from before the write.
  task automatic write_read_together(input bit [15:0] addr, input bit [31:0] data, input bit [31:0] old_value);
    bit [1:0]  write_resp;
    bit [1:0]  read_resp;
    bit [31:0] seen;
    fork
      u_axi.write(addr, data, write_resp);
      u_axi.read(addr, seen, read_resp);
    join
    if (write_resp !== 2'd0 || read_resp !== 2'd0) fail($sformatf("write and read of %h together: responses %0d and %0d", addr, write_resp, read_resp));
    if (u_axi.write_taken != u_axi.read_taken)
      fail($sformatf("write and read issued together were taken at cycles %0d and %0d", u_axi.write_taken, u_axi.read_taken));
    else if (seen !== old_value)
      fail($sformatf("read of %h taken with a write of %h returned %h, expected the old value %h", addr, data, seen, old_value));
    reg_expect(addr, data);
  endtask

  // Reset values, refusals, commits and readback in every part, back-to-back
  // commits, a bank switch under backpressure, a counter clear and a start
  // entry change under traffic
  task automatic test_cfg();
    bit [31:0] data;
    bit [31:0] status;
    bit [31:0] value;
    bit [15:0] bank_base;
    int        index;
    int        parts;
    int        source[3];
    int        real_stage;
    int        real_index;
    int        commands;
    longint    last_response;
    longint    spacing;
    longint    spacing_min;
    int        discards_before;
    int        old_bank;
    int        waited;

    // FIRST CYCLE AFTER RESET
    // The block must take a write and a read issued in the first cycle, and
    // the read sees the reset value.
    write_read_together(regs.reg_irq_enable, 32'h15, 32'h0);
    if (u_axi.write_wait != 1 || u_axi.read_wait != 1)
      fail($sformatf("accesses in the first cycle after reset taken after %0d and %0d edges", u_axi.write_wait, u_axi.read_wait));
    reg_write(regs.reg_irq_enable, 32'h0);

    // RESET VALUES
    reg_expect(regs.reg_id, regs.id_value);
    reg_expect(regs.reg_status, 32'h0);
    reg_expect(regs.reg_irq_status, 32'h0);
    reg_expect(regs.reg_irq_enable, 32'h0);
    reg_expect(regs.reg_parity_info, 32'h0);
    reg_expect(regs.reg_dp_ctrl, 32'h0);
    reg_expect(regs.reg_cnt_clear, 32'h0);
    reg_expect(regs.reg_cmd, 32'h0);
    for (int i = 0; i < COUNTERS; i++) reg_expect(regs.reg_count_base + 16'(4 * i), 32'h0);
    reg_expect(16'h0030, 32'h0);
    reg_expect(16'h0034, 32'h0);
    reg_expect(16'h0038, 32'h051E_B852);
    reg_expect(16'h003C, 32'h0);
    for (int w = 0; w < 64; w++) reg_expect(regs.reg_stage_base + 16'(4 * w), 32'h0);
    if (irq !== 1'b0) fail("irq set after reset");

    // READ AND WRITE, STROBES
    reg_write(regs.reg_irq_enable, 32'h2A);
    reg_expect(regs.reg_irq_enable, 32'h2A);
    begin
      bit [1:0] resp;
      u_axi.write(16'(regs.reg_irq_enable), 32'h15, resp, 4'b0000);
      if (resp !== 2'd0) fail("write with no strobe refused");
    end
    reg_expect(regs.reg_irq_enable, 32'h2A);
    write_read_together(regs.reg_irq_enable, 32'h11, 32'h2A);
    reg_write(regs.reg_irq_enable, 32'h0);

    // UNMAPPED ADDRESSES
    begin
      bit [15:0] unmapped[12] = '{16'h001C, 16'h0024, 16'h0028, 16'h00FC, 16'h0300, 16'h0448, 16'h0800, 16'h1320,
                                  16'h17FC, 16'h1B20, 16'h2000, 16'hFFFC};
      foreach (unmapped[i]) begin
        reg_read(unmapped[i], data, SLVERR);
        reg_write(unmapped[i], 32'hFFFF_FFFF, SLVERR);
      end
    end

    // READ-ONLY REGISTERS
    reg_write(regs.reg_id, 32'h1234, SLVERR);
    reg_write(regs.reg_status, 32'h1F, SLVERR);
    reg_write(regs.reg_parity_info, 32'h8000_0FFF, SLVERR);
    reg_write(regs.reg_rdbk_base, 32'h5555_5555, SLVERR);
    reg_write(regs.reg_rdbk_base + 16'h00FC, 32'h7, SLVERR);
    reg_write(regs.reg_count_base, 32'h100, SLVERR);
    reg_write(regs.reg_count_base + 16'h003C, 32'h100, SLVERR);
    reg_write(regs.reg_count_base + 16'h0040, 32'h100, SLVERR);
    reg_expect(regs.reg_id, regs.id_value);
    reg_expect(regs.reg_status, 32'h0);
    reg_expect(regs.reg_parity_info, 32'h0);
    reg_expect(regs.reg_count_base, 32'h0);
    reg_expect(regs.reg_count_base + 16'h003C, 32'h0);

    // ACTIVE BANK AND BAD COMMANDS
    reg_write(regs.reg_dp0_base, 32'hFFFF_FFFF, SLVERR);
    reg_write(regs.reg_cmd, cmd_word(0, TABLE_ENTRY, 7, 0, 0), SLVERR);
    reg_write(regs.reg_cmd, cmd_word(3, TABLE_ENTRY, 7, 0, 0), SLVERR);
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, 3, 7, 0, 0), SLVERR);
    reg_write(regs.reg_cmd, cmd_word(OP_READBACK, 3, 7, 0, 0), SLVERR);
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 7, 12, 0), SLVERR);
    reg_write(regs.reg_cmd, cmd_word(OP_READBACK, TABLE_ENTRY, 7, 15, 31), SLVERR);
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_LIMITS, 0, 12, 0), SLVERR);
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 0, 3, 5), SLVERR);
    reg_write(regs.reg_cmd, cmd_word(OP_READBACK, TABLE_ENTRY, 0, 3, 5), SLVERR);
    reg_write(regs.reg_dp_ctrl, 32'h2, SLVERR);
    reg_write(regs.reg_dp_ctrl, 32'h3, SLVERR);
    reg_expect(regs.reg_status, 32'h0);
    reg_expect(regs.reg_irq_status, 32'h0);

    // FULL LOAD
    // Every stage commits its entries, then reads one back in every part.
    u_axi.skew_max = 3;
    configure();
    u_axi.skew_max = 0;
    for (int stage = 0; stage < 12; stage++) begin
      index = -1;
      for (int i = 0; i < 32 && index < 0; i++) if (tb_entry_valid(stage, i) != 0) index = i;
      if (index < 0) continue;
      readback(cmd_word(OP_READBACK, TABLE_ENTRY, 7, stage, index), $sformatf("stage %0d entry %0d", stage, index));
      expect_loaded_entry("full load", stage, index);
    end

    // START ENTRY AND LIMITS
    readback(cmd_word(OP_READBACK, TABLE_START, 0, 0, 0), "the start entry");
    expect_image("start entry", SPARE_START0, START_WORDS, PARITY_WORD);
    for (int stage = 0; stage < 12; stage++) begin
      readback(cmd_word(OP_READBACK, TABLE_LIMITS, 0, stage, 0), $sformatf("the limits of stage %0d", stage));
      expect_image($sformatf("limits of stage %0d", stage), SPARE_LIMITS, 1, stage == 0 ? PARITY_WORD : 2);
    end

    // COMMIT TO STAGE 11, THEN NEW STAGING AT ONCE
    // The slot reaches stage 11 long after the staging words are rewritten.
    stage_spare(SPARE_A);
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 7, 11, 31));
    stage_spare(SPARE_B);
    readback(cmd_word(OP_READBACK, TABLE_ENTRY, 7, 11, 31), "stage 11 entry 31");
    source = '{SPARE_A, SPARE_A, SPARE_A};
    expect_entry("stage 11 entry 31 after its commit", 7, source);

    // ONE PART AT A TIME
    for (int part = 0; part < 3; part++) begin
      reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 1 << part, 11, 31));
      source[part] = SPARE_B;
      readback(cmd_word(OP_READBACK, TABLE_ENTRY, 7, 11, 31), "stage 11 entry 31");
      expect_entry($sformatf("stage 11 entry 31 after a commit of part %0d", part), 7, source);
    end
    for (int part = 0; part < 3; part++) begin
      readback(cmd_word(OP_READBACK, TABLE_ENTRY, 1 << part, 11, 31), "stage 11 entry 31");
      expect_entry($sformatf("stage 11 entry 31, part %0d alone", part), 1 << part, source);
    end

    // WIDE ACTION WITH 17 BYTES
    // Refused whenever the wide action is committed, and of no effect.
    stage_spare(SPARE_WIDE_MASK);
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 7, 11, 31), SLVERR);
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 4, 11, 31), SLVERR);
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 6, 11, 31), SLVERR);
    readback(cmd_word(OP_READBACK, TABLE_ENTRY, 7, 11, 31), "stage 11 entry 31");
    expect_entry("stage 11 entry 31 after refused commits", 7, source);
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 1, 11, 31));
    source[0] = SPARE_WIDE_MASK;
    readback(cmd_word(OP_READBACK, TABLE_ENTRY, 7, 11, 31), "stage 11 entry 31");
    expect_entry("stage 11 entry 31 after a TCAM commit", 7, source);

    // BANK SWITCH UNDER BACKPRESSURE
    // The standby bank takes the whole graph while the egress is held, and
    // the switch then waits for the old bank's packets held on the egress.
    u_rx.pace_mode     = 2;
    u_rx.idle_percent  = 30;
    u_rx.start_percent = 50;
    u_tx.ready_mode    = 3;
    tb_send_limit(tb_phase_end(0));
    u_rx.enable = 1'b1;
    waited = 0;
    while (u_mau.phvs < 4 && waited < STALL_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (u_mau.phvs < 4) fail("no packet reached the match-action pipeline before the bank switch");
    repeat (200) @(posedge clk);
    if (u_tx.packets != 0) fail("egress moved while tx_ready was held low");
    $display("egress held: %0d PHVs sent, %0d returns taken", u_mau.phvs, u_mau.returns);

    old_bank = tb_bank_active();
    load_bank("");
    bank_base = old_bank ? regs.reg_dp0_base : regs.reg_dp1_base;
    reg_write(regs.reg_dp_ctrl, 32'h1);
    reg_read(regs.reg_status, status);
    if (!status[2]) fail("no bank switch pending while the egress is held");
    if (tb_bank_status(u_axi.read_taken, int'(status)) != 0) fail($sformatf("STATUS %h after the request", status));
    reg_read(regs.reg_dp0_base + 16'h0010, value);
    reg_write(regs.reg_dp0_base + 16'h0010, ~value, SLVERR);
    reg_expect(regs.reg_dp0_base + 16'h0010, value);
    reg_read(regs.reg_dp1_base + 16'h0220, value);
    reg_write(regs.reg_dp1_base + 16'h0220, ~value, SLVERR);
    reg_expect(regs.reg_dp1_base + 16'h0220, value);
    reg_write(regs.reg_dp_ctrl, 32'h1, SLVERR);
    reg_write(regs.reg_dp_ctrl, 32'h3, SLVERR);
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 7, 11, 31, old_bank), SLVERR);
    readback(cmd_word(OP_READBACK, TABLE_ENTRY, 7, 11, 31, old_bank), "stage 11 entry 31 of the old bank");
    expect_entry("stage 11 entry 31 of the old bank after a refused commit", 7, source);
    repeat (2000) @(posedge clk);
    reg_read(regs.reg_status, status);
    if (!status[2]) fail("bank switch completed while the egress was held");
    if (tb_bank_status(u_axi.read_taken, int'(status)) != 0) fail($sformatf("STATUS %h with the egress held", status));
    $display("bank switch pending with the egress held for %0d cycles, %0d returns taken, %0d packets sent",
             2000, u_mau.returns, u_tx.packets);

    u_tx.ready_mode = 0;
    bank_wait_end("switch after the egress was released");
    reg_read(regs.reg_status, status);
    if (status[1] !== (bank_base == regs.reg_dp1_base))
      fail($sformatf("active bank %0d after the switch", status[1]));
    if (status[4:3] !== 2'b11) fail($sformatf("banks loaded %b after the switch, expected 11", status[4:3]));
    reg_write(bank_base, 32'h0, SLVERR);
    while (tb_outstanding() > 0) @(posedge clk);

    // ALTERNATE START ENTRIES
    // Graph 1's stage 0 entries go into the active bank now. No packet
    // reaches their state until its start entry is committed under traffic
    // below.
    load_list(LIST_ALTERNATE);

    // BACK-TO-BACK COMMANDS AT LINE RATE
    // A live entry is committed again and again with its own data, with
    // readbacks among the commits. Responses must be 16 cycles apart.
    u_rx.pace_mode     = 0;
    u_pbuf.full_beats  = 1'b1;
    u_mau.delay_min    = 2;
    u_mau.delay_max    = 12;
    u_mau.pair_percent = 100;
    discards_before    = u_pbuf.discards;
    tb_send_limit(-1);
    real_stage = 2;
    real_index = -1;
    for (int i = 0; i < 32 && real_index < 0; i++) if (tb_entry_valid(real_stage, i) != 0) real_index = i;
    for (int w = 0; w < ENTRY_WORDS; w++) begin
      bit [15:0] addr;
      addr = 16'(regs.reg_stage_base + 4 * w);
      data = tb_entry_word(real_stage, real_index, w);
      reg_write(addr, data);
      staged[addr] = data;
    end
    repeat (100) @(posedge clk);
    commands = 0;
    spacing_min = -1;
    last_response = -1;
    for (int i = 0; i < 30; i++) begin
      if (i == 29)
        data = cmd_word(OP_READBACK, TABLE_ENTRY, 7, 11, 31, old_bank);
      else if (i % 3 == 2 || i == 28)
        data = cmd_word(OP_READBACK, TABLE_ENTRY, 7, real_stage, real_index);
      else
        data = cmd_word(OP_COMMIT, TABLE_ENTRY, 7, real_stage, real_index);
      reg_write(regs.reg_cmd, data);
      if (last_response >= 0) begin
        spacing = u_axi.write_response - last_response;
        if (spacing_min < 0 || spacing < spacing_min) spacing_min = spacing;
        if (spacing < 16) fail($sformatf("command %0d answered %0d cycles after the previous one", i, spacing));
      end
      last_response = u_axi.write_response;
      commands++;
    end
    $display("back-to-back commands: %0d, closest responses %0d cycles apart", commands, spacing_min);

    // The last two commands are readbacks one slot apart. The status bit
    // waits for the data of the later one, with the earlier still in flight.
    // Stage 11 entry 31 holds the spare images only in the bank that was
    // active before the switch.
    wait_readback("the last of two readbacks in flight");
    expect_entry("stage 11 entry 31 of the old bank after two readbacks in flight", 7, source);

    // COUNTER CLEAR UNDER TRAFFIC
    reg_write(regs.reg_cnt_clear, 32'h7);
    for (int i = 0; i < 3; i++) tb_counter_clear(i, u_axi.write_taken, u_axi.write_response);

    // START ENTRY CHANGE UNDER TRAFFIC
    if (!u_rx.busy()) fail("traffic ended before the start entry change");
    load_list(LIST_START);

    readback(cmd_word(OP_READBACK, TABLE_ENTRY, 7, real_stage, real_index), "a live entry");
    expect_loaded_entry("live entry", real_stage, real_index);

    wait_done();
    if (u_pbuf.discards != discards_before)
      fail($sformatf("%0d header queue discards at line rate with back-to-back commands", u_pbuf.discards - discards_before));
    $display("start entry change: %0d packets parsed by the old entry, %0d by the new, first new at sequence %0d",
             tb_graph_count(0), tb_graph_count(1), tb_graph_switch());
    if (tb_graph_count(0) == 0 || tb_graph_count(1) == 0 || tb_graph_switch() < 0)
      fail("the start entry change did not split the traffic");
    readback(cmd_word(OP_READBACK, TABLE_START, 0, 0, 0), "the start entry");
    expect_image("start entry after the change", SPARE_START1, START_WORDS, PARITY_WORD);
    finish_test(1'b0);
  endtask

  task automatic wait_phase(input int phase);
    tb_send_limit(tb_phase_end(phase));
    u_rx.enable = 1'b1;
    do @(posedge clk);
    while (tb_outstanding() != 0 || u_rx.open_index >= 0 || u_rx.have_next);
  endtask

  // Bus faults with merged frames, cut-through pacing, a header queue
  // overflow burst and line rate again
  task automatic test_ingress();
    bit [31:0] value;
    int        discards_burst;
    int        idle_before;

    u_mau.delay_min    = 2;
    u_mau.delay_max    = 12;
    u_mau.pair_percent = 100;
    configure();
    reg_write(regs.reg_irq_enable, 32'h18);

    // BUS FAULTS
    u_rx.pace_mode     = 2;
    u_rx.idle_percent  = 20;
    u_rx.start_percent = 60;
    u_rx.fault_percent = 8;
    wait_phase(0);
    u_rx.fault_percent = 0;
    $display("bus faults: %0d data segments and %0d EOPs outside a packet, %0d SOPs inside one",
             u_rx.faults[0], u_rx.faults[2], u_rx.faults[1]);
    if (u_rx.faults[0] == 0 || u_rx.faults[1] == 0 || u_rx.faults[2] == 0) fail("a bus fault kind was never injected");
    reg_read(regs.reg_irq_status, value);
    if (!value[3] || irq !== 1'b1) fail($sformatf("bus faults left IRQ_STATUS %h and irq %b", value, irq));
    reg_write(regs.reg_irq_status, 32'h8);
    reg_expect(regs.reg_irq_status, 32'h0, 32'h8);

    // CUT-THROUGH PACING
    // Long frames start in segment 3 and then come at wire speed, with idle
    // beats inside them.
    idle_before = u_rx.paced_idle;
    u_rx.pace_mode  = 1;
    u_rx.align_long = 1'b1;
    wait_phase(1);
    u_rx.align_long = 1'b0;
    $display("cut-through: %0d idle beats inside packets", u_rx.paced_idle - idle_before);
    if (u_rx.paced_idle == idle_before) fail("no idle beat inside a packet under cut-through pacing");

    // OVERFLOW BURST
    // Four minimum frames every beat is above line rate and must overflow.
    u_rx.pace_mode     = 2;
    u_rx.idle_percent  = 0;
    u_rx.start_percent = 100;
    wait_phase(2);
    discards_burst = u_pbuf.discards;
    $display("overflow burst: %0d packets discarded by the header queue", discards_burst);
    if (discards_burst == 0) fail("four minimum frames a beat did not overflow the header queue");
    reg_read(regs.reg_irq_status, value);
    if (!value[4]) fail($sformatf("IRQ_STATUS %h after the overflow burst", value));

    // LINE RATE AGAIN
    u_rx.pace_mode    = 0;
    u_pbuf.full_beats = 1'b1;
    wait_phase(3);
    wait_done();
    if (u_pbuf.discards != discards_burst)
      fail($sformatf("%0d more discards at line rate after the burst", u_pbuf.discards - discards_burst));
    reg_write(regs.reg_irq_status, 32'h3F);
    reg_expect(regs.reg_irq_status, 32'h0);
    if (irq !== 1'b0) fail("irq still set after its status was cleared");
    finish_test(1'b0);
  endtask

  // The corner packets, four minimum frames starting in one beat, and a
  // table commit under traffic that every PHV sees wholly or not at all
  task automatic test_corner();
    u_mau.delay_min = 2;
    u_mau.delay_max = 30;
    configure();

    // CORNER PACKETS
    u_rx.pace_mode     = 2;
    u_rx.idle_percent  = 20;
    u_rx.start_percent = 50;
    wait_phase(0);

    // FOUR STARTS IN ONE BEAT
    u_rx.idle_percent  = 0;
    u_rx.start_percent = 100;
    wait_phase(1);
    $display("beats with four packet starts: %0d", u_rx.full_start_beats);
    if (u_rx.full_start_beats == 0) fail("no beat carried four packet starts");

    // TABLE COMMIT UNDER TRAFFIC
    u_rx.pace_mode     = 0;
    u_pbuf.full_beats  = 1'b1;
    u_mau.pair_percent = 100;
    u_mau.delay_max    = 12;
    tb_send_limit(-1);
    repeat (300) @(posedge clk);
    if (!u_rx.busy()) fail("traffic ended before the table commit");
    load_list(LIST_ALTERNATE);
    wait_done();
    $display("table commit under traffic: %0d packets parsed by the old entry, %0d by the new, first new at sequence %0d",
             tb_graph_count(0), tb_graph_count(1), tb_graph_switch());
    if (tb_graph_count(1) == 0 || tb_graph_switch() < 0) fail("the table commit did not change the parse");
    finish_test(1'b0);
  endtask

  // An interrupt status bit and the irq output it drives, then its W1C clear
  task automatic expect_irq(input int bit_index, input bit expected, input string what);
    bit [31:0] value;
    reg_read(regs.reg_irq_status, value);
    repeat (2) @(posedge clk);
    if (value[bit_index] !== expected || irq !== expected)
      fail($sformatf("%s: IRQ_STATUS %h and irq %b, expected bit %0d and irq %b", what, value, irq, bit_index,
                     expected));
    if (!expected) return;
    reg_write(regs.reg_irq_status, 32'(1) << bit_index);
    reg_expect(regs.reg_irq_status, 32'h0, 32'(1) << bit_index);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail($sformatf("%s: irq still set after its status was cleared", what));
  endtask

  // The parity status, PARITY_INFO and irq follow the entry committed with
  // bad parity, or stay clear where there is none.
  task automatic test_errors();
    bit [31:0] parity_info;
    u_rx.pace_mode      = 2;
    u_rx.idle_percent   = 20;
    u_rx.start_percent  = 40;
    u_tx.ready_mode     = 1;
    reg_write(regs.reg_irq_enable, 32'h1);
    run_traffic();
    parity_info = 32'(tb_parity_info());
    reg_expect(regs.reg_parity_info, parity_info);
    expect_irq(0, parity_info[31], "table parity");
    finish_test(1'b0);
  endtask

  // RETURN PAIRING
  // The match-action model withholds, duplicates and mislabels returns.
  task automatic test_mismatch();
    u_rx.pace_mode      = 2;
    u_rx.idle_percent   = 30;
    u_rx.start_percent  = 40;
    u_mau.delay_min     = 4;
    u_mau.delay_max     = 30;
    u_mau.pair_percent  = 50;
    u_tx.ready_mode     = 1;
    reg_write(regs.reg_irq_enable, 32'h2);
    run_traffic();
    $display("returns faulted by the match-action model: %0d", u_mau.faults);
    expect_irq(1, u_mau.faults != 0, "return mismatch");
    finish_test(1'b0);
  endtask

  // DEPARSER THROUGHPUT
  // Line rate in, every packet edited, the egress paced at 400 Gb/s and
  // the packet buffer offering each packet whole and at once.
  task automatic test_dp_rate();
    u_rx.pace_mode      = 0;
    u_pbuf.full_beats   = 1'b1;
    u_mau.delay_min     = 2;
    u_mau.delay_max     = 12;
    u_mau.pair_percent  = 50;
    u_tx.ready_mode     = 2;
    run_traffic();
    finish_test(1'b1);
  endtask

  // DEPARSER LATENCY
  // One packet at a time. The PHV leaves long after the packet's EOP reaches
  // the buffer, so every return meets an idle egress and waiting data.
  task automatic test_dp_latency();
    int total;
    u_mau.delay_min    = 4;
    u_mau.delay_max    = 16;
    u_mau.pair_percent = 0;
    configure();
    total = tb_rx_pending();
    for (int i = 0; i < total; i++) begin
      tb_send_limit(i + 1);
      u_rx.enable = 1'b1;
      do @(posedge clk);
      while (tb_outstanding() != 0 || u_rx.open_index >= 0 || u_rx.have_next);
      repeat (4) @(posedge clk);
    end
    wait_done();
    finish_test(1'b0);
  endtask

  // SCENE TRAFFIC
  task automatic send_more(input int count);
    tb_send_limit(tb_sent_count() + count);
    u_rx.enable = 1'b1;
  endtask

  // Waits until nothing is owed on the receive bus, to match-action, on the
  // buffer read port or on the egress, then for tail cycles more
  task automatic drain_traffic(input string what, input int limit, input int tail);
    longint start;
    start = cycle;
    do begin
      @(posedge clk);
      if (cycle - start > limit) $fatal(1, "%s: traffic still owed after %0d cycles", what, limit);
    end while (u_rx.open_index >= 0 || u_rx.have_next || u_mau.pending() != 0 || tb_outstanding() != 0 ||
               |tx_valid || |pbr_valid);
    repeat (tail) @(posedge clk);
  endtask

  `include "test_collide.svh"
  `include "test_parity.svh"
  `include "test_soak.svh"
  `include "test_bank.svh"
  `include "test_ptp.svh"
  `include "test_int.svh"
  `include "test_mc.svh"
  // MULTICAST ERROR TESTS
  `include "test_mc_err.svh"
  `include "test_bank_force.svh"
  `include "test_bank_discard.svh"

  initial begin
    rst_n          = 1'b0;
    cycle          = 0;
    ts             = TS_BASE;
    reset_seen     = 1'b0;
    after_reset    = 0;
    progress_cycle = 0;
    progress_mark  = 0;
    regs = reg_map();
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom & 32'h7FFF_FFFF);
    if (!$value$plusargs("packets=%d", packet_count)) packet_count = 0;
    if (!$value$plusargs("max_cycles=%d", cycle_limit)) cycle_limit = 2_000_000;
    if (!$value$plusargs("ts_start=%h", ts)) ts = TS_BASE;
    tb_stages(STAGES);
    if (tb_setup(test_name, seed, packet_count) != 0) $fatal(1, "setup of test %s failed", test_name);
    mc_mode = tb_mc_on() != 0;

    reset_dut(8);
    case (test_name)
      "smoke":  test_smoke();
      "line64": test_line(1'b0);
      "mix":    test_line(1'b1);
      "edit":   test_edit();
      "edit_tunnel": test_edit();
      "reset":  test_reset();
      "cfg":    test_cfg();
      "errors": test_errors();
      "bounds": test_errors();
      "mismatch": test_mismatch();
      "ingress": test_ingress();
      "corner": test_corner();
      "uniform": test_line(1'b1);
      "insert_small", "insert_uniform", "remove_small", "remove_uniform": test_dp_rate();
      "dp_latency": test_dp_latency();
      "collide_parity_short", "collide_parity_wide": test_collide_parity();
      "collide_drop": test_collide_drop();
      "collide_wait": test_collide_wait();
      "collide_regs": test_collide_regs();
      "collide_bank": test_collide_bank();
      "collide_parity_prio": test_collide_parity_prio();
      "soak": test_soak();
      "bank_switch_line64", "bank_switch_mix", "bank_load_line64", "bank_c1", "bank_c2", "bank_c3", "bank_hq",
          "bank_returns", "bank_regs", "bank_reset", "bank_wrap": test_bank();
      "bank_switch_end": test_bank();
      "ptp_mix", "ptp_hold", "ptp_beat", "ptp_regs", "ptp_edit", "ptp_reset", "ptp_latency",
          "ptp_rate", "ptp_arith": test_ptp();
      "int_mix", "int_i2", "int_bitmap", "int_edit", "int_hold", "int_beat", "int_rate", "int_latency",
          "int_regs", "int_arith": test_int();
      "mc_mix", "mc_rate", "mc_latency", "mc_wrap", "mc_time", "mc_ptp", "mc_scapy", "mc_scapy_tunnel": test_mc();
      // multicast error tests
      "mc_malformed", "mc_bank", "mc_reset", "mc_m1", "mc_m2", "mc_m3", "mc_m4": test_mc_err();
      "bank_force_engines": test_bank_force();
      "bank_switch_discard": test_bank_discard();
      default:  $fatal(1, "no test named %s", test_name);
    endcase
  end

endmodule
