  // IN-BAND TELEMETRY
  localparam bit [15:0] TS_EGRESS_DELAY = 16'h003C;

  task automatic int_expect_regs();
    ptp_expect_regs();
    reg_expect(TS_EGRESS_DELAY, tb_ptp_reg(TS_EGRESS_DELAY));
  endtask

  // Bring-up, per-frame receive times, the delay, the byte time and the
  // egress delay of the test
  task automatic int_setup();
    ptp_setup();
    reg_write(TS_EGRESS_DELAY, 32'(tb_ptp_count("egress_delay")));
    int_expect_regs();
  endtask

  task automatic int_mix();
    u_rx.pace_mode      = 2;
    u_rx.idle_percent   = 30;
    u_rx.start_percent  = 60;
    u_mau.delay_min     = 4;
    u_mau.delay_max     = 40;
    u_mau.pair_percent  = 50;
    u_tx.ready_mode     = 1;
    int_setup();
    ptp_send_all();
    finish_test(1'b0);
  endtask

  // Transit hops with both time fields held on their SOP beats one at a
  // time, then deep stacks behind fillers released at once from a held
  // egress, so some fields reach past their SOP beats
  task automatic int_hold();
    int hold;
    u_mau.delay_min    = 4;
    u_mau.delay_max    = 16;
    u_mau.pair_percent = 0;
    int_setup();
    for (int i = 0; i < tb_phase_end(0); i++) begin
      hold = tb_ptp_hold_next();
      u_tx.ready_mode = 0;
      tb_send_limit(i + 1);
      u_rx.enable = 1'b1;
      if (hold != 0) ptp_hold_sop(hold, i);
      ptp_send_one(i + 1);
    end

    u_tx.ready_at   = -1;
    u_tx.ready_mode = 3;
    u_rx.pace_mode  = 0;
    tb_send_limit(tb_phase_end(1));
    while (tb_sent_count() < tb_phase_end(1) || u_rx.open_index >= 0) @(posedge clk);
    repeat (3000) @(posedge clk);
    u_tx.ready_mode = 1;
    wait_done();
    finish_test(1'b0);
  endtask

  task automatic int_beat();
    u_rx.pace_mode      = 2;
    u_rx.idle_percent   = 60;
    u_rx.start_percent  = 100;
    u_mau.delay_min     = 2;
    u_mau.delay_max     = 12;
    u_mau.pair_percent  = 100;
    u_tx.ready_mode     = 1;
    int_setup();
    ptp_send_all();
    $display("beats with four packet starts: %0d", u_rx.full_start_beats);
    if (u_rx.full_start_beats == 0) fail("no receive beat carried four INT frames");
    finish_test(1'b0);
  endtask

  task automatic int_rate();
    u_rx.pace_mode      = 0;
    u_pbuf.full_beats   = 1'b1;
    u_mau.delay_min     = 2;
    u_mau.delay_max     = 12;
    u_mau.pair_percent  = 100;
    u_tx.ready_mode     = 2;
    int_setup();
    ptp_send_all();
    finish_test(1'b1);
  endtask

  task automatic int_latency();
    int total;
    u_mau.delay_min    = 4;
    u_mau.delay_max    = 16;
    u_mau.pair_percent = 0;
    int_setup();
    total = tb_rx_pending();
    for (int i = 0; i < total; i++) begin
      ptp_send_one(i + 1);
      repeat (4) @(posedge clk);
    end
    wait_done();
    finish_test(1'b0);
  endtask

  // Program switches under traffic from the INT program to one with its INT
  // slots as plain slots, to one with short INT slots and back
  task automatic int_edit();
    int variants[4] = '{0, 2, 3, 0};
    u_rx.pace_mode      = 2;
    u_rx.idle_percent   = 30;
    u_rx.start_percent  = 50;
    u_mau.delay_min     = 4;
    u_mau.delay_max     = 30;
    u_mau.pair_percent  = 50;
    u_tx.ready_mode     = 1;
    int_setup();
    wait_phase(0);
    for (int phase = 1; phase < 4; phase++) begin
      tb_send_limit(tb_phase_end(phase));
      u_rx.enable = 1'b1;
      load_bank("", variants[phase]);
      bank_switch();
      bank_wait_end($sformatf("switch to program variant %0d", variants[phase]));
      do @(posedge clk);
      while (tb_outstanding() != 0 || u_rx.open_index >= 0 || u_rx.have_next);
    end
    wait_done();
    finish_test(1'b0);
  endtask

  // TS_EGRESS_DELAY and PTP_DELAY written under sparse traffic, a second pass
  // on settled values, then resets of several cycles and of one cycle while
  // INT frames wait on a held egress, an access in the first cycle after each
  // and the rest of the traffic
  localparam int INT_RESET_LONG = 5;

  task automatic int_regs();
    bit [31:0] value;
    int        span;

    reg_expect(TS_EGRESS_DELAY, 32'h0);
    reg_write(TS_EGRESS_DELAY, 32'h8000_0000);
    int_expect_regs();
    reg_read(TS_EGRESS_DELAY, value);
    if (value !== 32'h8000_0000) fail($sformatf("TS_EGRESS_DELAY reads %h after a write of 80000000", value));

    u_rx.pace_mode      = 2;
    u_rx.idle_percent   = 80;
    u_rx.start_percent  = 20;
    u_mau.delay_min     = 2;
    u_mau.delay_max     = 60;
    u_mau.pair_percent  = 50;
    u_tx.ready_mode     = 1;
    int_setup();
    tb_send_limit(tb_phase_end(0));
    u_rx.enable = 1'b1;
    while (tb_outstanding() != 0 || u_rx.open_index >= 0) begin
      repeat ($urandom_range(40, 2)) @(posedge clk);
      if ($urandom_range(1)) reg_write(TS_EGRESS_DELAY, $urandom);
      else ptp_delay_write({$urandom, $urandom} >> $urandom_range(40, 1));
    end
    int_expect_regs();
    wait_phase(1);

    u_rx.idle_percent  = 20;
    u_rx.start_percent = 60;
    span = tb_phase_end(2) - tb_phase_end(1);
    int_reset_held(tb_phase_end(1) + span / 2, INT_RESET_LONG);
    int_setup();
    int_reset_held(tb_phase_end(1) + 3 * span / 4, 1);
    int_setup();
    ptp_send_all();
    finish_test(1'b0);
  endtask

  // Reset while the egress holds INT frames, the SOP beat of one waiting, and
  // a read in the first cycle after it
  task automatic int_reset_held(input int limit, input int cycles);
    int waited;
    u_tx.ready_at   = -1;
    u_tx.ready_mode = 3;
    tb_send_limit(limit);
    u_rx.enable = 1'b1;
    waited = 0;
    while ((u_rx.open_index >= 0 || !(|(tx_valid & tx_sop))) && waited < STALL_LIMIT / 2) begin
      @(posedge clk);
      waited++;
    end
    repeat (200) @(posedge clk);
    if (!(|(tx_valid & tx_sop))) fail("no SOP beat waiting on the egress when reset came");

    u_rx.enable = 1'b0;
    reset_begin();
    reset_end(cycles);
    reg_expect_first(TS_EGRESS_DELAY, 32'h0, "TS_EGRESS_DELAY");
    reg_expect(PTP_DELAY_LO, 32'h0);
    reg_expect(PTP_DELAY_HI, 32'h0);
    u_tx.ready_mode = 1;
    $display("egress held at the reset, %0d frames sent", tb_sent_count());
  endtask

  // Steps ts while nothing is in flight
  task automatic ts_step(input bit [63:0] value);
    @(negedge clk);
    ts_load_value = value;
    ts_load       = 1'b1;
    @(negedge clk);
    ts_load = 1'b0;
  endtask

  // Holds the next SOP beat on the egress until the cycle the bench names
  // for its planned frame
  task automatic int_arith_take(input int seq);
    int     waited;
    longint take;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!(|(tx_valid & tx_sop)) && waited < STALL_LIMIT);
    if (!(|(tx_valid & tx_sop))) fail($sformatf("no egress SOP beat for INT frame %0d", seq));
    @(negedge clk);
    take = tb_int_arith_take(cycle);
    u_tx.ready_at = take;
    while (cycle <= take) @(posedge clk);
    u_tx.ready_at   = -1;
    u_tx.ready_mode = 0;
    ptp_send_one(seq + 1);
    $display("INT frame %0d taken at cycle %0d, ts %h", seq, take, ts);
  endtask

  // Transit hops one at a time, each SOP beat held until the cycle that puts
  // its frame on its corner of the time field arithmetic. The review case
  // goes first, read from the packet buffer only with its filler whole so
  // both share one egress beat, and ts is stepped ahead of its take. The
  // second phase starts 3000 hex cycles before the wrap of ts.
  task automatic int_arith();
    u_rx.pace_mode     = 2;
    u_rx.idle_percent  = 0;
    u_rx.start_percent = 100;
    u_mau.delay_min    = 4;
    u_mau.delay_max    = 16;
    u_mau.pair_percent = 0;
    int_setup();

    ts_step(64'h0000_1000_0C25_0000 - 64'd1500);
    reg_write(TS_EGRESS_DELAY, 32'(tb_int_arith_egress_delay(1, ts)));
    u_pbuf.full_beats    = 1'b1;
    u_pbuf.stall_percent = 100;
    u_tx.ready_at        = -1;
    u_tx.ready_mode      = 3;
    tb_send_limit(2);
    u_rx.enable = 1'b1;
    while (tb_sent_count() < 2 || u_rx.open_index >= 0 || u_rx.have_next) @(posedge clk);
    repeat (300) @(posedge clk);
    u_pbuf.stall_percent = 0;
    int_arith_take(1);
    u_pbuf.full_beats = 1'b0;

    for (int i = 2; i < tb_phase_end(1); i++) begin
      if (i == tb_phase_end(0)) ts_step(64'hFFFF_FFFF_FFFF_D000);
      reg_write(TS_EGRESS_DELAY, 32'(tb_int_arith_egress_delay(i, ts)));
      u_tx.ready_at   = -1;
      u_tx.ready_mode = 3;
      tb_send_limit(i + 1);
      u_rx.enable = 1'b1;
      int_arith_take(i);
    end
    int_expect_regs();
    wait_done();
    finish_test(1'b0);
  endtask

  task automatic test_int();
    case (test_name)
      "int_mix", "int_i2", "int_bitmap": int_mix();
      "int_hold":    int_hold();
      "int_beat":    int_beat();
      "int_rate":    int_rate();
      "int_latency": int_latency();
      "int_edit":    int_edit();
      "int_regs":    int_regs();
      "int_arith":   int_arith();
      default:       $fatal(1, "no INT test named %s", test_name);
    endcase
  endtask
