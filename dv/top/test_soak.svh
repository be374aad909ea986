  // SOAK
  // The edit and tunnel graphs take turns, changing at each reset.
  localparam int SOAK_COUNTERS      = 16;
  localparam int SOAK_PKTS_OUT      = 2;
  localparam int SOAK_HQ_OVERFLOW   = 3;
  localparam int SOAK_BUS_FIRST     = 4;
  localparam int SOAK_BUS_LAST      = 6;
  localparam int SOAK_DP_ERR        = 12;
  localparam int SOAK_MAU_MISMATCH  = 13;
  localparam int SOAK_DROPS         = 14;
  localparam int SOAK_TBL_PARITY    = 15;
  localparam int SOAK_SETTLE        = 64;     // cycles a counted event may trail the testbench's count
  localparam int SOAK_HOLD_MAX      = 400;    // longest burst of egress ready held low
  localparam int SOAK_IRQ_CAUSES    = 5;      // IRQ_STATUS bits 0 to 4, readback done left out
  localparam int SOAK_MARGIN        = 200;    // packets sent past a reset point before the stream waits

  bit     soak_chaos;                         // the knob loop runs
  bit     soak_hold;                          // knobs left alone during a reset
  int     soak_switches;
  int     soak_counter_reads;
  int     soak_status_reads;
  bit [31:0] soak_irq_enable;
  longint soak_irq_mark[SOAK_IRQ_CAUSES];     // cause counts at the last IRQ_STATUS clear

  // Events behind each IRQ_STATUS bit, counted since the last reset
  function automatic longint soak_cause_count(input int cause);
    longint total;
    case (cause)
      1: return tb_expect_counter(SOAK_MAU_MISMATCH);
      2: return tb_expect_counter(SOAK_DP_ERR);
      3: begin
        total = 0;
        for (int i = SOAK_BUS_FIRST; i <= SOAK_BUS_LAST; i++) total += tb_expect_counter(i);
        return total;
      end
      4: return tb_expect_counter(SOAK_HQ_OVERFLOW);
      default: return tb_expect_counter(SOAK_TBL_PARITY);
    endcase
  endfunction

  function automatic void soak_mark_causes();
    for (int c = 0; c < SOAK_IRQ_CAUSES; c++) soak_irq_mark[c] = soak_cause_count(c);
  endfunction

  // KNOBS
  // Ready mode 0 is never drawn, because the testbench takes a return met by
  // mode 0 as isolated and holds it to the 32-cycle latency, which a change
  // of ready inside those cycles would break. Mode 1 with no stall is the
  // always-ready case here.
  task automatic soak_knobs();
    int pick;
    pick = $urandom_range(99);
    u_rx.pace_mode       = pick < 40 ? 0 : pick < 60 ? 1 : 2;
    u_rx.idle_percent    = $urandom_range(50);
    u_rx.start_percent   = $urandom_range(100, 20);
    u_rx.fault_percent   = $urandom_range(99) < 30 ? $urandom_range(2, 1) : 0;
    u_pbuf.stall_percent = $urandom_range(1) ? 0 : $urandom_range(30);
    u_pbuf.full_beats    = 1'($urandom_range(1));
    u_mau.delay_min      = $urandom_range(20, 2);
    u_mau.delay_max      = u_mau.delay_min + $urandom_range(60);
    u_mau.stall_percent  = $urandom_range(1) ? 0 : $urandom_range(40);
    u_mau.pair_percent   = $urandom_range(100);
    u_axi.skew_max       = $urandom_range(3);
    pick = $urandom_range(99);
    u_tx.ready_mode      = pick < 70 ? 1 : pick < 85 ? 2 : 3;
    u_tx.stall_percent   = pick < 30 ? 0 : $urandom_range(60, 5);
  endtask

  task automatic soak_calm();
    u_rx.pace_mode       = 0;
    u_rx.fault_percent   = 0;
    u_pbuf.stall_percent = 0;
    u_mau.stall_percent  = 0;
    u_axi.skew_max       = 0;
    u_tx.ready_mode      = 1;
    u_tx.stall_percent   = 0;
  endtask

  task automatic soak_knob_loop();
    int span;
    while (soak_chaos) begin
      if (!soak_hold) soak_knobs();
      span = u_tx.ready_mode == 3 ? $urandom_range(SOAK_HOLD_MAX, 1) : $urandom_range(1500, 100);
      for (int i = 0; i < span && soak_chaos; i++) @(posedge clk);
      if (u_tx.ready_mode == 3) u_tx.ready_mode = 1;
    end
  endtask

  // COUNTER READ UNDER TRAFFIC
  // The testbench counts an event when it drives or sees it. The read must
  // fall between the count SOAK_SETTLE cycles before the request and the
  // count after the response. Drops, deparse errors and mismatches are counted
  // at the PHV, before the return that the block counts, and header queue
  // discards at the EOP on the write port, after the block counted them, so
  // each of these has one bound only.
  task automatic soak_counter_read();
    int        index;
    longint    early;
    longint    late;
    bit [31:0] value;
    bit        low_ok;
    bit        high_ok;

    index  = $urandom_range(SOAK_COUNTERS - 1);
    early = tb_expect_counter(index);
    repeat (SOAK_SETTLE) @(posedge clk);
    reg_read(regs.reg_count_base + 16'(4 * index), value);
    repeat (2) @(posedge clk);
    late = tb_expect_counter(index);
    low_ok  = longint'(value) >= early;
    high_ok = longint'(value) <= late;
    if (index == SOAK_DP_ERR || index == SOAK_MAU_MISMATCH || index == SOAK_DROPS) low_ok = 1'b1;
    if (index == SOAK_HQ_OVERFLOW) high_ok = 1'b1;


    // The testbench's PKTS_OUT count moves at EOP, the block's at SOP, so the
    // upper bound is the SOPs the testbench has seen taken.
    if (index == SOAK_PKTS_OUT) high_ok = longint'(value) <= longint'(tb_soak_sops());
    if (!low_ok || !high_ok)
      fail($sformatf("counter %0d reads %0d under traffic at cycle %0d, the testbench counted %0d before the read and %0d after (egress beat %s)",
                     index, value, cycle, early, late, u_tx.held ? "held" : "not held"));
    soak_counter_reads++;
  endtask

  // STATUS READ UNDER TRAFFIC
  // No table has bad parity, and no return is faulted. A set bit needs its
  // cause since the last clear, except header queue overflow, which the
  // testbench sees only at the EOP, after the bit may be set. A bus fault or
  // overflow counted before the read needs its bit. Deparse errors are
  // counted at the PHV, before the block meets the return, so their bit is
  // checked in the first direction alone.
  task automatic soak_status_read();
    bit [31:0] status;
    bit [31:0] parity;
    longint    early[SOAK_IRQ_CAUSES];
    longint    late;

    for (int c = 0; c < SOAK_IRQ_CAUSES; c++) early[c] = soak_cause_count(c);
    repeat (SOAK_SETTLE) @(posedge clk);
    reg_read(regs.reg_parity_info, parity);
    reg_read(regs.reg_irq_status, status);
    repeat (2) @(posedge clk);
    if (parity !== 32'h0) fail($sformatf("PARITY_INFO %h under traffic with no parity fault", parity));
    for (int c = 0; c < SOAK_IRQ_CAUSES; c++) begin
      late = soak_cause_count(c);
      if (status[c] && late <= soak_irq_mark[c] && c != 4)
        fail($sformatf("IRQ_STATUS bit %0d set under traffic with no cause since its clear (status %h)", c, status));
      if (!status[c] && (c == 3 || c == 4) && early[c] > soak_irq_mark[c])
        fail($sformatf("IRQ_STATUS bit %0d clear under traffic after %0d causes (status %h)", c,
                       early[c] - soak_irq_mark[c], status));
    end
    soak_status_reads++;
  endtask

  // BANK SWITCH UNDER TRAFFIC
  // The standby bank takes the edit or the tunnel graph, with its own
  // program or with the Ethernet addresses swapped, never what the active
  // bank holds, so every packet shows the bank that parsed and rebuilt it.
  // During the switch a write to either program is refused, as a write
  // during a switch or as one to the active bank.
  task automatic soak_bank_switch();
    bit [31:0] status;
    bit [31:0] value;
    bit [15:0] base;
    int        bank;
    int        graph;
    int        variant;
    bit        pending;

    reg_read(regs.reg_status, status);
    if (status[2]) fail("a bank switch is pending before the standby bank is loaded");
    bank = 1 - tb_bank_active();
    graph = $urandom_range(1);
    variant = $urandom_range(1);
    if (graph == tb_bank_graph(1 - bank) && variant == tb_bank_variant(1 - bank)) variant = 1 - variant;
    load_bank(graph ? "tunnel" : "edit", variant);
    base = bank ? regs.reg_dp1_base : regs.reg_dp0_base;
    bank_switch();
    reg_read(regs.reg_status, status);
    pending = status[2];
    if (tb_bank_status(u_axi.read_taken, int'(status)) != 0) fail($sformatf("STATUS %h after a soak switch", status));
    reg_read(base + 16'h0010, value);
    reg_write(base + 16'h0010, ~value, SLVERR);
    reg_expect(base + 16'h0010, value);
    bank_wait_end("soak bank switch");
    reg_read(regs.reg_status, status);
    if (status[1] != bank[0]) fail($sformatf("active bank %0d after a switch under traffic", status[1]));
    if (!status[3 + bank]) fail($sformatf("deparse program of bank %0d not marked loaded after its switch", bank));
    soak_switches++;
    $display("soak: bank switch to %0d (%s graph, %s program) at cycle %0d, %s after the request", bank,
             graph ? "tunnel" : "edit", variant ? "swapped-address" : "own", cycle, pending ? "pending" : "complete");
  endtask

  // IRQ_STATUS bits 0 to 4, the irq output and PARITY_INFO with no traffic
  // in flight
  task automatic soak_status_exact(input string what);
    bit [31:0] status;
    bit [31:0] expected;
    expected = 0;
    for (int c = 0; c < SOAK_IRQ_CAUSES; c++) expected[c] = soak_cause_count(c) > soak_irq_mark[c];
    reg_read(regs.reg_irq_status, status);
    repeat (2) @(posedge clk);
    if (status[SOAK_IRQ_CAUSES-1:0] !== expected[SOAK_IRQ_CAUSES-1:0])
      fail($sformatf("%s: IRQ_STATUS %h, expected %h in bits 4 to 0", what, status, expected));
    if (irq !== |(status & soak_irq_enable))
      fail($sformatf("%s: irq %b with IRQ_STATUS %h and IRQ_ENABLE %h", what, irq, status, soak_irq_enable));
    reg_expect(regs.reg_parity_info, 0);
  endtask

  // RESET IN MID-TRAFFIC
  // As in the reset test: the reset lands while a frame leaves when one does
  // within a few thousand cycles, the receive bus carries garbage throughout,
  // and the first cycle after it carries a start, which meets cleared tables
  // and no deparse program, and an AXI write. The next graph is loaded once
  // that packet has gone. A reset lasts one cycle or several.
  localparam int SOAK_RESET_MIN = 4;           // cycles of a longer reset
  localparam int SOAK_RESET_MAX = 10;

  task automatic soak_reset(input int graph, input int cycles);
    int waited;
    bit leaving;

    soak_hold = 1'b1;
    soak_calm();
    waited = 0;
    while (!u_tx.packet_open && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    leaving = u_tx.packet_open;

    // Only configure() reads the graph, and only the status checks after the
    // reset read the marks, so both are set before it.
    tb_soak_graph(graph);
    for (int c = 0; c < SOAK_IRQ_CAUSES; c++) soak_irq_mark[c] = 0;
    garbage_reset(cycles, 32'h5A3C_E187, soak_irq_enable, "a soak reset", 1'b0);
    soak_status_exact("after a soak reset");
    reg_write(regs.reg_irq_status, 32'h3F);
    soak_mark_causes();
    $display("soak: reset of %0d cycles at cycle %0d with %s, graph %0d next", cycles, cycle,
             leaving ? "a frame leaving" : "the egress idle", graph);

    configure();
    soak_hold = 1'b0;
  endtask

  task automatic test_soak();
    int total;
    int resets;
    int graph;
    int epoch;
    int pick;
    int span;
    int bounds[4];
    int switches;                              // bank switches made in this epoch
    int planned;                               // and planned, one or two
    int next_switch;
    int lengths[2];                            // reset cycles of each reset

    // Every run has a one-cycle reset. A run with one reset makes it one
    // cycle long, and a run with two puts the one-cycle reset first or second.
    total  = tb_rx_pending();
    resets = $urandom_range(2, 1);
    lengths[0] = resets == 1 || $urandom_range(1) ? 1 : $urandom_range(SOAK_RESET_MAX, SOAK_RESET_MIN);
    lengths[1] = lengths[0] == 1 ? $urandom_range(SOAK_RESET_MAX, SOAK_RESET_MIN) : 1;
    bounds[0] = 0;
    if (resets == 1) begin
      bounds[1] = total * $urandom_range(60, 40) / 100;
    end else begin
      bounds[1] = total * $urandom_range(40, 25) / 100;
      bounds[2] = total * $urandom_range(75, 60) / 100;
    end
    bounds[resets + 1] = total;
    graph = $urandom_range(1);
    $display("soak: %0d packets, %0d resets, first graph %0d", total, resets, graph);

    soak_irq_enable = 32'($urandom_range(63));
    tb_soak_graph(graph);
    configure();
    reg_write(regs.reg_irq_enable, soak_irq_enable);
    soak_mark_causes();
    soak_chaos = 1'b1;
    fork
      soak_knob_loop();
    join_none
    u_rx.enable = 1'b1;

    // The stream is held SOAK_MARGIN packets past each reset point, so the
    // reset comes with packets in flight however fast the bus runs.
    epoch = 0;
    switches = 0;
    planned = $urandom_range(2, 1);
    tb_send_limit(resets > 0 ? bounds[1] + SOAK_MARGIN : -1);
    while (u_rx.busy()) begin
      span = $urandom_range(300, 20);
      next_switch = bounds[epoch] + (bounds[epoch + 1] - bounds[epoch]) * (switches + 1) / (planned + 1);
      for (int i = 0; i < span; i++) begin
        @(posedge clk);
        if (switches < planned && tb_sent_count() >= next_switch) break;
        if (epoch < resets && tb_sent_count() >= bounds[epoch + 1]) break;
      end
      if (switches < planned && tb_sent_count() >= next_switch) begin
        soak_bank_switch();
        switches++;
        continue;
      end
      if (epoch < resets && tb_sent_count() >= bounds[epoch + 1]) begin
        graph = 1 - graph;
        soak_reset(graph, lengths[epoch]);
        epoch++;
        switches = 0;
        planned = $urandom_range(2, 1);
        tb_send_limit(epoch < resets ? bounds[epoch + 1] + SOAK_MARGIN : -1);
        continue;
      end
      // Bank loads take most of the traffic time, so a kind of read not yet
      // made goes first to avoid a soak with only one kind.
      pick = $urandom_range(99);
      if (soak_status_reads == 0 && soak_counter_reads > 0) soak_status_read();
      else if (pick < 65) soak_counter_read();
      else soak_status_read();
    end

    soak_chaos = 1'b0;
    soak_calm();
    u_tx.ready_mode = 0;
    wait_done();
    $display("soak: %0d resets, %0d bank switches, %0d counter reads and %0d status reads under traffic",
             epoch, soak_switches, soak_counter_reads, soak_status_reads);
    if (epoch != resets) fail($sformatf("%0d of %0d resets made before the traffic ended", epoch, resets));
    if (soak_switches < resets + 1)
      fail($sformatf("%0d bank switches under traffic, at least one for each of the %0d graph turns expected",
                     soak_switches, resets + 1));
    if (soak_counter_reads == 0 || soak_status_reads == 0) fail("no counter or no status read under traffic");
    soak_status_exact("at the end of the soak");
    tb_soak_report();
    finish_test(1'b0);
  endtask
