  // PTP CORRECTION UPDATE
  localparam bit [15:0] PTP_DELAY_LO  = 16'h0030;
  localparam bit [15:0] PTP_DELAY_HI  = 16'h0034;
  localparam bit [15:0] PTP_BYTE_TIME = 16'h0038;
  localparam bit [31:0] PTP_BYTE_TIME_RESET = 32'h051E_B852;
  localparam int        HOLD_ZERO     = -2;

  task automatic ptp_delay_write(input bit [63:0] value);
    reg_write(PTP_DELAY_LO, value[31:0]);
    reg_write(PTP_DELAY_HI, value[63:32]);
  endtask

  // The registers read the values in use, as the model has them
  task automatic ptp_expect_regs();
    reg_expect(PTP_DELAY_LO, tb_ptp_reg(PTP_DELAY_LO));
    reg_expect(PTP_DELAY_HI, tb_ptp_reg(PTP_DELAY_HI));
    reg_expect(PTP_BYTE_TIME, tb_ptp_reg(PTP_BYTE_TIME));
  endtask

  // Bring-up, per-frame receive times and the test's delay and byte time
  task automatic ptp_setup();
    u_rx.stamps = 1'b1;
    configure();
    ptp_delay_write({32'(tb_ptp_count("delay_hi")), 32'(tb_ptp_count("delay_lo"))});
    reg_write(PTP_BYTE_TIME, 32'(tb_ptp_count("byte_time")));
    ptp_expect_regs();
  endtask

  task automatic ptp_send_all();
    tb_send_limit(-1);
    u_rx.enable = 1'b1;
    wait_done();
  endtask

  // Sends the packets up to this count one at a time, each after the
  // previous one has left
  task automatic ptp_send_one(input int count);
    tb_send_limit(count);
    u_rx.enable = 1'b1;
    do @(posedge clk);
    while (tb_outstanding() != 0 || u_rx.open_index >= 0 || u_rx.have_next);
  endtask

  // Waits with tx_ready low for a beat that holds a SOP, then takes it after
  // the given number of cycles, or in the cycle the model names for the
  // zero checksum.
  task automatic ptp_hold_sop(input int hold, input int seq);
    int     waited;
    longint take;
    u_tx.ready_at   = -1;
    u_tx.ready_mode = 3;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!(|(tx_valid & tx_sop)) && waited < STALL_LIMIT);
    if (!(|(tx_valid & tx_sop))) fail($sformatf("no egress SOP beat for packet %0d", seq));
    take = hold == HOLD_ZERO ? longint'(tb_ptp_zero_take(seq)) : cycle + hold;
    if (take < cycle) fail($sformatf("the SOP beat of packet %0d came at cycle %0d, after the take at %0d", seq, cycle, take));
    u_tx.ready_at = take;
    while (cycle <= take) @(posedge clk);
    u_tx.ready_at   = -1;
    u_tx.ready_mode = 0;
  endtask

  // Event messages held 0, 1, 2, 3 and 3,000 cycles on their SOP beats and
  // an IPv6 Sync held until its checksum comes out as zero, one at a time.
  // Then Syncs in VXLAN behind fillers, released at once from a held egress,
  // so some fields reach past their SOP beats.
  task automatic ptp_hold();
    int hold;
    u_mau.delay_min    = 4;
    u_mau.delay_max    = 16;
    u_mau.pair_percent = 0;
    ptp_setup();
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

  // Four Syncs in one receive beat in bursts below 64-byte line rate on
  // average, with egress stalls that let four leave in one beat
  task automatic ptp_beat();
    u_rx.pace_mode      = 2;
    u_rx.idle_percent   = 60;
    u_rx.start_percent  = 100;
    u_mau.delay_min     = 2;
    u_mau.delay_max     = 12;
    u_mau.pair_percent  = 100;
    u_tx.ready_mode     = 1;
    ptp_setup();
    ptp_send_all();
    $display("beats with four packet starts: %0d", u_rx.full_start_beats);
    if (u_rx.full_start_beats == 0) fail("no receive beat carried four Syncs");
    finish_test(1'b0);
  endtask

  // Line rate in, the egress paced at 400 Gb/s, a Sync in every segment.
  // Returns leave in pairs, so the return port keeps up with the receive bus.
  task automatic ptp_rate();
    u_rx.pace_mode      = 0;
    u_pbuf.full_beats   = 1'b1;
    u_mau.delay_min     = 2;
    u_mau.delay_max     = 12;
    u_mau.pair_percent  = 100;
    u_tx.ready_mode     = 2;
    ptp_setup();
    ptp_send_all();
    finish_test(1'b1);
  endtask

  task automatic ptp_latency();
    int total;
    u_mau.delay_min    = 4;
    u_mau.delay_max    = 16;
    u_mau.pair_percent = 0;
    ptp_setup();
    total = tb_rx_pending();
    for (int i = 0; i < total; i++) begin
      ptp_send_one(i + 1);
      repeat (4) @(posedge clk);
    end
    wait_done();
    finish_test(1'b0);
  endtask

  task automatic ptp_mix();
    u_rx.pace_mode      = 2;
    u_rx.idle_percent   = 30;
    u_rx.start_percent  = 60;
    u_mau.delay_min     = 4;
    u_mau.delay_max     = 40;
    u_mau.pair_percent  = 50;
    u_tx.ready_mode     = 1;
    ptp_setup();
    ptp_send_all();
    finish_test(1'b0);
  endtask

  // Staging of the low delay word, strobes, a negative delay and both
  // registers written under traffic across the wrap of ts, then an access in
  // the first cycle after reset and traffic on the new values
  task automatic ptp_regs();
    bit [31:0] value;
    bit [1:0]  resp;
    bit [63:0] delay;
    int        writes;

    reg_expect(PTP_DELAY_LO, 32'h0);
    reg_expect(PTP_DELAY_HI, 32'h0);
    reg_expect(PTP_BYTE_TIME, PTP_BYTE_TIME_RESET);
    reg_write(PTP_DELAY_LO, 32'h1234_5678);
    ptp_expect_regs();
    reg_write(PTP_DELAY_HI, 32'h9ABC_DEF0);
    ptp_expect_regs();
    u_axi.write(PTP_DELAY_HI, 32'h0000_00AA, resp, 4'b0001);
    if (resp !== 2'd0) fail("PTP_DELAY_HI write with one strobe refused");
    ptp_expect_regs();
    u_axi.write(PTP_BYTE_TIME, 32'hFFFF_0000, resp, 4'b1100);
    if (resp !== 2'd0) fail("PTP_BYTE_TIME write with two strobes refused");
    ptp_expect_regs();
    reg_read(PTP_BYTE_TIME, value);
    if (value !== 32'hFFFF_B852) fail($sformatf("PTP_BYTE_TIME reads %h after a write of its upper half", value));

    // Sparse traffic, so that many writes land while returns are taken
    u_rx.pace_mode      = 2;
    u_rx.idle_percent   = 80;
    u_rx.start_percent  = 20;
    u_mau.delay_min     = 2;
    u_mau.delay_max     = 60;
    u_mau.pair_percent  = 50;
    u_tx.ready_mode     = 1;
    ptp_setup();
    tb_send_limit(tb_phase_end(0));
    u_rx.enable = 1'b1;
    writes = 0;
    while (tb_outstanding() != 0 || u_rx.open_index >= 0) begin
      repeat ($urandom_range(40, 2)) @(posedge clk);
      delay = {$urandom, $urandom};
      if ($urandom_range(1)) delay = -(delay >> $urandom_range(40, 16));
      ptp_delay_write(delay);
      case ($urandom_range(3))
        0: reg_write(PTP_BYTE_TIME, 32'h0);
        1: reg_write(PTP_BYTE_TIME, 32'hFFFF_FFFF);
        default: reg_write(PTP_BYTE_TIME, $urandom);
      endcase
      ptp_expect_regs();
      writes++;
    end
    repeat (50) @(posedge clk);
    $display("PTP register writes under traffic: %0d", writes);
    if (writes < 10) fail($sformatf("only %0d register writes under traffic", writes));

    // The first cycle after reset takes a write and a read of PTP_BYTE_TIME,
    // and the read returns the reset value.
    staged.delete();
    rst_n <= 1'b0;
    @(posedge clk);
    tb_reset_epoch();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    write_read_together(PTP_BYTE_TIME, 32'h0600_0000, PTP_BYTE_TIME_RESET);
    if (u_axi.write_wait != 1 || u_axi.read_wait != 1)
      fail($sformatf("accesses in the first cycle after reset taken after %0d and %0d edges", u_axi.write_wait,
                     u_axi.read_wait));
    reg_expect(PTP_DELAY_LO, 32'h0);
    reg_expect(PTP_DELAY_HI, 32'h0);
    ptp_expect_regs();

    configure();
    ptp_send_all();
    finish_test(1'b0);
  endtask

  // Reset while the egress holds PTP frames, the SOP beat of one waiting,
  // first for several cycles after the first half of the frames and then
  // for one cycle in the middle of the second half
  localparam int PTP_RESET_LONG = 5;

  task automatic ptp_reset_held(input int limit, input int cycles);
    int waited;
    u_tx.ready_at   = -1;
    u_tx.ready_mode = 3;
    tb_send_limit(limit);
    u_rx.enable = 1'b1;
    waited = 0;
    while ((tb_sent_count() < limit || u_rx.open_index >= 0 || !(|(tx_valid & tx_sop))) &&
           waited < STALL_LIMIT / 2) begin
      @(posedge clk);
      waited++;
    end
    repeat (200) @(posedge clk);
    if (!(|(tx_valid & tx_sop))) fail("no SOP beat waiting on the egress when reset came");
    if (tb_ptp_count("updated") != 0) fail("a PTP frame left while the egress was held");

    u_rx.enable = 1'b0;
    reset_begin();
    reset_end(cycles);
    reg_expect_first(PTP_BYTE_TIME, PTP_BYTE_TIME_RESET, "PTP_BYTE_TIME");
    reg_expect(PTP_DELAY_LO, 32'h0);
    reg_expect(PTP_DELAY_HI, 32'h0);
    u_tx.ready_mode = 1;
    $display("egress held at the reset, %0d frames sent", tb_sent_count());
  endtask

  task automatic ptp_reset();
    u_rx.pace_mode      = 2;
    u_rx.idle_percent   = 20;
    u_rx.start_percent  = 60;
    u_mau.delay_min     = 2;
    u_mau.delay_max     = 20;
    ptp_setup();
    ptp_reset_held(tb_phase_end(0), PTP_RESET_LONG);
    ptp_setup();
    ptp_reset_held((tb_phase_end(0) + tb_phase_end(1)) / 2, 1);
    ptp_setup();
    ptp_send_all();
    finish_test(1'b0);
  endtask

  // Bank switches under traffic from the PTP program to one without a PTP
  // slot, to one with a 12-byte PTP slot and back
  task automatic ptp_edit();
    int variants[4] = '{0, 2, 3, 0};
    u_rx.pace_mode      = 2;
    u_rx.idle_percent   = 30;
    u_rx.start_percent  = 50;
    u_mau.delay_min     = 4;
    u_mau.delay_max     = 30;
    u_mau.pair_percent  = 50;
    u_tx.ready_mode     = 1;
    ptp_setup();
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

  // Takes the egress beats of a held burst one at a time, each in the cycle
  // the bench names for it
  task automatic ptp_take_beats(input int phase);
    int     waited;
    longint take;
    while (tb_outstanding() != 0) begin
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (!(|tx_valid) && tb_outstanding() != 0 && waited < STALL_LIMIT / 2);
      if (tb_outstanding() == 0) break;
      if (!(|tx_valid)) fail($sformatf("no egress beat for %0d cycles in burst %0d", waited, phase));
      if (!(|tx_valid)) break;

      // The bench checks a beat at the clock edge after it appears, and the
      // take is worked out from that check.
      @(negedge clk);
      take = tb_ptp_arith_take(cycle);
      u_tx.ready_at = take;
      while (cycle <= take) @(posedge clk);
    end
  endtask

  // Six bursts with their own delay and byte time, each read from the
  // packet buffer only once it is whole, so that every burst leaves in the
  // same beats, then two streams taken at random. The fourth burst is
  // received just before ts wraps.
  task automatic ptp_arith();
    bit [63:0] delay;
    int        waited;
    u_rx.pace_mode      = 2;
    u_rx.idle_percent   = 0;
    u_rx.start_percent  = 100;
    u_mau.delay_min     = 2;
    u_mau.delay_max     = 6;
    u_mau.pair_percent  = 100;
    u_pbuf.full_beats   = 1'b1;
    ptp_setup();
    for (int phase = 0; phase < 8; phase++) begin
      delay = 64'(tb_ptp_phase_reg(phase, 32'(PTP_DELAY_LO)));
      ptp_delay_write(delay);
      reg_write(PTP_BYTE_TIME, 32'(tb_ptp_phase_reg(phase, 32'(PTP_BYTE_TIME))));
      ptp_expect_regs();

      if (phase == 3) begin
        waited = 0;
        while (ts[63] && ts < 64'hFFFF_FFFF_FFFF_FA00 && waited < 2_000_000) begin
          repeat (100) @(posedge clk);
          waited += 100;
          ptp_expect_regs();
        end
        if (!ts[63] || waited >= 2_000_000) fail($sformatf("ts at %h, not just before its wrap, for burst 3", ts));
      end

      if (phase < 6) begin
        u_pbuf.stall_percent = 100;
        u_tx.ready_at        = -1;
        u_tx.ready_mode      = 3;
        tb_send_limit(tb_phase_end(phase));
        u_rx.enable = 1'b1;
        while (tb_sent_count() < tb_phase_end(phase) || u_rx.open_index >= 0 || u_rx.have_next) @(posedge clk);
        repeat (300) @(posedge clk);
        u_pbuf.stall_percent = 0;
        ptp_take_beats(phase);
      end else begin
        u_rx.idle_percent = 60;
        u_mau.delay_max   = 12;
        u_pbuf.full_beats = 1'b0;
        u_tx.ready_mode   = 1;
        wait_phase(phase);
      end
      $display("phase %0d sent by cycle %0d, ts %h", phase, cycle, ts);
    end
    wait_done();
    finish_test(1'b0);
  endtask

  task automatic test_ptp();
    case (test_name)
      "ptp_mix":     ptp_mix();
      "ptp_hold":    ptp_hold();
      "ptp_beat":    ptp_beat();
      "ptp_rate":    ptp_rate();
      "ptp_latency": ptp_latency();
      "ptp_regs":    ptp_regs();
      "ptp_reset":   ptp_reset();
      "ptp_edit":    ptp_edit();
      "ptp_arith":   ptp_arith();
      default:       $fatal(1, "no PTP test named %s", test_name);
    endcase
  endtask
