  // REQUESTS THAT MEET
  localparam int COLLIDE_HOLD      = 5000;   // cycles one pairing stream is held back
  localparam int COLLIDE_SETTLE    = 200;    // cycles for a commit slot to pass stage 11
  localparam int COLLIDE_BAD_PAR   = 32'h80;
  localparam int COLLIDE_TBL_COUNT = 15;
  localparam int COLLIDE_MISMATCH  = 13;
  localparam int COLLIDE_IDLE_DATA = 4;
  localparam int COLLIDE_EOP_IDLE  = 6;
  localparam int COLLIDE_WITHHOLD  = 1;
  localparam int COLLIDE_DUPLICATE = 2;
  localparam int COLLIDE_WRONG_ID  = 3;

  // Entry image whose TCAM word has valid low, so no lookup can match it, or
  // the all-zero image of an entry after reset
  function automatic bit [31:0] collide_word(input int word, input bit zero);
    if (zero) return 32'h0;
    case (word)
      0: return 32'h1234_5678;
      1: return 32'h9ABC_DEF0;
      2: return 32'h0000_A5A5;
      3: return 32'h0F0F_1234;
      default: return 32'h0;
    endcase
  endfunction

  task automatic collide_stage(input bit zero);
    bit [15:0] addr;
    bit [31:0] data;
    for (int w = 0; w < ENTRY_WORDS; w++) begin
      addr = 16'(regs.reg_stage_base + 4 * w);
      data = collide_word(w, zero);
      reg_write(addr, data);
      staged[addr] = data;
    end
  endtask

  function automatic bit [32*ENTRY_WORDS-1:0] collide_image();
    bit [32*ENTRY_WORDS-1:0] image;
    for (int w = 0; w < ENTRY_WORDS; w++) image[32*w +: 32] = collide_word(w, 1'b0);
    return image;
  endfunction

  // Readback of the parts named in parts, where a part of filled holds the
  // entry image and any other the all-zero image. Word 63 holds the stored
  // bits of the named parts and zero elsewhere.
  task automatic collide_expect_entry(input bit [2:0] parts, input bit [2:0] filled, input bit [2:0] stored,
                                      input string what);
    bit [31:0] data;
    bit [31:0] expected;
    int        part;
    for (int w = 0; w < 64; w++) begin
      part = w < 3 ? 0 : w == 3 ? 1 : w < ENTRY_WORDS ? 2 : -1;
      if (w == PARITY_WORD) expected = 32'(stored & parts);
      else expected = part >= 0 && parts[part] ? collide_word(w, !filled[part]) : 32'h0;
      reg_read(regs.reg_rdbk_base + 16'(4 * w), data);
      if (data !== expected)
        fail($sformatf("%s, parts %b: readback word %0d is %h, expected %h", what, parts, w, data, expected));
    end
  endtask

  // The commits of these phases write the active bank, so PARITY_INFO names it
  task automatic collide_expect_parity(input int count, input int stage, input int part, input int index,
                                       input string what);
    bit [31:0] value;
    bit [31:0] info;
    info = 32'(tb_parity_info_word(stage, part, index, tb_bank_active()));
    repeat (COLLIDE_SETTLE) @(posedge clk);
    reg_read(regs.reg_count_base + 16'(4 * COLLIDE_TBL_COUNT), value);
    if (value !== 32'(count)) fail($sformatf("%s: TBL_PARITY reads %0d, expected %0d", what, value, count));
    reg_read(regs.reg_parity_info, value);
    if (value !== info) fail($sformatf("%s: PARITY_INFO reads %h, expected %h", what, value, info));
  endtask

  // TABLE PARITY
  // With no packet in the block, bad TCAM words and short actions must be
  // found at commit, once a part, and again only after a good commit. A bad
  // wide action that no packet reads is not found, and a readback is no
  // detection. Traffic then meets a stage 1 entry whose short or wide action
  // has bad parity.
  task automatic test_collide_parity();
    bit [31:0] value;
    bit [2:0]  good;
    bit [2:0]  stored;
    int        reads;
    bit        wide;

    wide = test_name == "collide_parity_wide";
    reg_write(regs.reg_irq_enable, 32'h1);
    collide_stage(1'b0);
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 1, 11, 31) | COLLIDE_BAD_PAR);
    collide_expect_parity(1, 11, 0, 31, "bad TCAM word committed with no traffic");
    reg_read(regs.reg_irq_status, value);
    if (!value[0] || irq !== 1'b1) fail($sformatf("bad TCAM word committed: IRQ_STATUS %h and irq %b", value, irq));

    good = 3'(tb_staged_parity(collide_image()));
    readback(cmd_word(OP_READBACK, TABLE_ENTRY, 3, 11, 31), "stage 11 entry 31");
    collide_expect_entry(3'b011, 3'b001, {2'b00, ~good[0]}, "bad TCAM word");
    collide_expect_parity(1, 11, 0, 31, "readback of the bad entry");

    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 2, 10, 30) | COLLIDE_BAD_PAR);
    collide_expect_parity(2, 10, 1, 30, "bad short action committed");
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 3, 9, 29) | COLLIDE_BAD_PAR);
    collide_expect_parity(4, 9, 1, 29, "bad TCAM word and short action in one commit");
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 4, 8, 28) | COLLIDE_BAD_PAR);
    collide_expect_parity(4, 9, 1, 29, "bad wide action that no packet reads");
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 2, 11, 31) | COLLIDE_BAD_PAR);
    collide_expect_parity(5, 11, 1, 31, "bad short action beside a bad TCAM word");
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 1, 11, 31) | COLLIDE_BAD_PAR);
    collide_expect_parity(5, 11, 1, 31, "bad TCAM word committed bad again");

    collide_stage(1'b1);
    for (int k = 0; k < 4; k++)
      reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 7, 11 - k, 31 - k));
    collide_expect_parity(5, 11, 1, 31, "good commits over the bad entries");
    collide_stage(1'b0);
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 1, 11, 31) | COLLIDE_BAD_PAR);
    collide_expect_parity(6, 11, 0, 31, "bad TCAM word after a good commit");
    collide_stage(1'b1);
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 7, 11, 31));
    collide_expect_parity(6, 11, 0, 31, "entry cleared again");

    // PARTS NOT NAMED
    // The TCAM word and wide action go in with bad parity and the short
    // action with good parity, so each stored bit is 1 for this image. Every
    // choice of parts must then show the bits of the named parts alone.
    stored = good ^ 3'b101;
    if (stored !== 3'b111) fail($sformatf("stored parity bits %b of the entry image, the step needs 111", stored));
    collide_stage(1'b0);
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 5, 11, 31) | COLLIDE_BAD_PAR);
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 2, 11, 31));
    collide_expect_parity(7, 11, 0, 31, "bad TCAM word and wide action beside a good short action");
    for (int parts = 1; parts < 8; parts++) begin
      readback(cmd_word(OP_READBACK, TABLE_ENTRY, parts, 11, 31), "stage 11 entry 31");
      collide_expect_entry(3'(parts), 3'b111, stored, "every stored parity bit 1");
    end

    // WORD 63 AFTER AN ENTRY READBACK
    // Each readback follows one whose word 63 is not zero. Bank 0 still
    // holds its reset start entry and limits, so every word reads zero.
    readback(cmd_word(OP_READBACK, TABLE_START, 0, 0, 0), "the start entry");
    for (int w = 0; w < 64; w++) reg_expect(regs.reg_rdbk_base + 16'(4 * w), 32'h0);
    readback(cmd_word(OP_READBACK, TABLE_ENTRY, 7, 11, 31), "stage 11 entry 31");
    collide_expect_entry(3'b111, 3'b111, stored, "before the limits readback");
    readback(cmd_word(OP_READBACK, TABLE_LIMITS, 0, 11, 0), "the limits of stage 11");
    for (int w = 0; w < 64; w++) reg_expect(regs.reg_rdbk_base + 16'(4 * w), 32'h0);
    collide_expect_parity(7, 11, 0, 31, "readbacks of every part");
    collide_stage(1'b1);
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 7, 11, 31));
    collide_expect_parity(7, 11, 0, 31, "entry cleared after the readbacks");

    reg_write(regs.reg_irq_status, 32'h1);
    reg_expect(regs.reg_irq_status, 32'h0, 32'h1);
    reg_write(regs.reg_cnt_clear, 32'(1) << COLLIDE_TBL_COUNT);
    reg_expect(regs.reg_count_base + 16'(4 * COLLIDE_TBL_COUNT), 32'h0);

    // TRAFFIC
    u_rx.pace_mode     = 2;
    u_rx.idle_percent  = 20;
    u_rx.start_percent = 40;
    u_tx.ready_mode    = 1;
    run_traffic();
    if (wide) begin
      // Every read counts, also when both lanes read it in one cycle.
      reads = tb_wide_parity_cycles();
      tb_table_parity_expect(tb_parity_phvs(1));
      $display("bad wide action read by %0d packets in %0d lane cycles", tb_parity_phvs(1), reads);
      if (reads >= tb_parity_phvs(1)) fail("no cycle in which both lanes read the bad wide action");
    end
    $display("PHVs with the parity code: %0d, model %0d", tb_parity_phvs(0), tb_parity_phvs(1));
    if (tb_parity_phvs(0) == 0 || tb_parity_phvs(0) != tb_parity_phvs(1))
      fail("the PHVs with the parity code do not match the model's count, or there are none");
    reg_read(regs.reg_parity_info, value);
    if (value !== 32'(tb_parity_info()))
      fail($sformatf("PARITY_INFO reads %h after traffic, expected %h", value, tb_parity_info()));
    expect_irq(0, 1'b1, "table parity under traffic");
    finish_test(1'b0);
  endtask

  // DISCARDED RETURNS THAT CARRY DROP
  // Returns of dropped packets are withheld, duplicated and mislabelled too.
  // The model counts a discarded return in MAU_MISMATCH alone.
  task automatic test_collide_drop();
    u_rx.pace_mode     = 2;
    u_rx.idle_percent  = 30;
    u_rx.start_percent = 40;
    u_mau.delay_min    = 4;
    u_mau.delay_max    = 30;
    u_mau.pair_percent = 50;
    u_tx.ready_mode    = 1;
    reg_write(regs.reg_irq_enable, 32'h2);
    run_traffic();
    $display("faulted returns that carried drop: %0d withheld, %0d duplicated, %0d with a wrong ID",
             tb_drop_faults(COLLIDE_WITHHOLD), tb_drop_faults(COLLIDE_DUPLICATE), tb_drop_faults(COLLIDE_WRONG_ID));
    if (tb_drop_faults(COLLIDE_DUPLICATE) == 0 || tb_drop_faults(COLLIDE_WRONG_ID) == 0)
      fail("no duplicated or mislabelled return carried drop");
    expect_irq(1, 1'b1, "return mismatch");
    finish_test(1'b0);
  endtask

  // PAIRING WITH ONE STREAM EMPTY
  // The buffer read stream is held while the returns wait, then the returns
  // are held while the buffer packets wait. Nothing may leave or be
  // discarded during either hold, and everything leaves after it.
  task automatic collide_hold_check(input int sent_before, input string what);
    bit [31:0] value;
    repeat (COLLIDE_HOLD) @(posedge clk);
    if (u_tx.packets != sent_before)
      fail($sformatf("%s: %0d packets left while the other stream was held", what, u_tx.packets - sent_before));
    reg_read(regs.reg_count_base + 16'(4 * COLLIDE_MISMATCH), value);
    if (value !== 32'h0) fail($sformatf("%s: MAU_MISMATCH reads %0d while pairing waits", what, value));
    reg_read(regs.reg_irq_status, value);
    if (value[1]) fail($sformatf("%s: return mismatch status set while pairing waits", what));
    $display("%s: held %0d cycles, %0d returns still offered", what, COLLIDE_HOLD, u_mau.pending());
  endtask

  task automatic test_collide_wait();
    int sent_before;
    u_rx.pace_mode     = 2;
    u_rx.idle_percent  = 20;
    u_rx.start_percent = 50;
    u_mau.delay_min    = 4;
    u_mau.delay_max    = 30;
    u_mau.pair_percent = 50;
    configure();

    // RETURNS WAIT
    u_pbuf.stall_percent = 100;
    sent_before = u_tx.packets;
    tb_send_limit(tb_phase_end(0));
    u_rx.enable = 1'b1;
    while (u_mau.phvs < tb_phase_end(0)) @(posedge clk);
    collide_hold_check(sent_before, "returns waiting for the buffer");
    u_pbuf.stall_percent = 0;
    do @(posedge clk);
    while (tb_outstanding() != 0 || u_rx.open_index >= 0 || u_rx.have_next);

    // BUFFER PACKETS WAIT
    u_mau.stall_percent = 100;
    sent_before = u_tx.packets;
    tb_send_limit(tb_phase_end(1));
    while (u_mau.phvs < tb_phase_end(1) || u_rx.open_index >= 0 || u_rx.have_next) @(posedge clk);
    collide_hold_check(sent_before, "buffer packets waiting for their returns");
    u_mau.stall_percent = 0;

    tb_send_limit(-1);
    wait_done();
    finish_test(1'b0);
  endtask

  // REGISTER PORT
  // Reset during an access and behind a commit, a read in the cycles after a
  // write, and W1C clears and counter reads while bus faults arrive in every
  // segment.
  task automatic collide_reset_access(input bit is_read, input int delay);
    bit [1:0]  resp;
    bit [31:0] data;
    fork
      if (is_read) u_axi.read(16'(regs.reg_irq_enable), data, resp);
      else u_axi.write(16'(regs.reg_irq_enable), 32'h3F, resp);
    join_none
    repeat (delay) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    disable fork;
    u_axi.awvalid <= 1'b0;
    u_axi.wvalid  <= 1'b0;
    u_axi.arvalid <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    staged.delete();
    repeat (20) begin
      @(posedge clk);
      if (bvalid !== 1'b0 || rvalid !== 1'b0)
        fail($sformatf("a %s cut by reset %0d cycles after it was issued is answered after reset",
                       is_read ? "read" : "write", delay));
    end
    reg_expect(regs.reg_irq_enable, 32'h0);
  endtask

  task automatic test_collide_regs();
    bit [1:0]  write_resp;
    bit [1:0]  read_resp;
    bit [31:0] seen;
    bit [31:0] old_value;
    bit [31:0] new_value;
    bit [31:0] value;
    longint    apart;
    longint    counted;
    longint    counted_last;
    int        next_cycle_reads;
    int        irq_low;
    int        clears;
    bit        watch;

    // RESET DURING AN ACCESS
    for (int delay = 0; delay < 3; delay++) begin
      collide_reset_access(1'b0, delay);
      collide_reset_access(1'b1, delay);
    end

    // RESET BEHIND A COMMIT
    // A commit of two bad parts is cut by reset while its slot is in the
    // lanes. The slot is lost, so the entry reads back as reset left it and
    // no parity fault is seen.
    collide_stage(1'b0);
    reg_write(regs.reg_cmd, cmd_word(OP_COMMIT, TABLE_ENTRY, 3, 11, 31) | COLLIDE_BAD_PAR);
    repeat (5) @(posedge clk);
    reset_dut(4);
    repeat (COLLIDE_SETTLE) @(posedge clk);
    reg_expect(regs.reg_count_base + 16'(4 * COLLIDE_TBL_COUNT), 32'h0);
    reg_expect(regs.reg_parity_info, 32'h0);
    reg_expect(regs.reg_irq_status, 32'h0);
    readback(cmd_word(OP_READBACK, TABLE_ENTRY, 3, 11, 31), "an entry whose commit was cut by reset");
    collide_expect_entry(3'b011, 3'b000, 3'b000, "entry whose commit was cut by reset");

    // WRITE, THEN READ
    next_cycle_reads = 0;
    old_value = 32'h0;
    for (int delay = 0; delay < 6; delay++) begin
      new_value = 32'(6'h15 ^ (delay * 7));
      fork
        u_axi.write(16'(regs.reg_irq_enable), new_value, write_resp);
        begin
          repeat (delay) @(posedge clk);
          u_axi.read(16'(regs.reg_irq_enable), seen, read_resp);
        end
      join
      apart = u_axi.read_taken - u_axi.write_taken;
      if (apart == 1) next_cycle_reads++;
      $display("read issued %0d cycles after a write: taken %0d cycles after it", delay, apart);
      if (seen !== (apart > 0 ? new_value : old_value))
        fail($sformatf("read taken %0d cycles after a write of %h reads %h, expected %h", apart, new_value, seen,
                       apart > 0 ? new_value : old_value));
      old_value = new_value;
    end
    if (next_cycle_reads == 0) fail("no read was taken in the cycle after a write");
    reg_write(regs.reg_irq_enable, 32'h0);

    // FAULTS IN EVERY SEGMENT
    // Every beat brings four bus faults, so the W1C clear of the bus fault
    // bit always meets its event, and the bit and irq must never drop.
    u_rx.pace_mode     = 2;
    u_rx.idle_percent  = 20;
    u_rx.start_percent = 50;
    configure();
    wait_phase(0);
    reg_write(regs.reg_irq_enable, 32'h8);
    u_rx.idle_percent  = 0;
    u_rx.fault_percent = 100;
    repeat (100) @(posedge clk);
    if (irq !== 1'b1) fail("irq not set by bus faults in every segment");
    watch   = 1'b1;
    irq_low = 0;
    fork
      while (watch) begin
        @(posedge clk);
        if (watch && irq !== 1'b1) irq_low++;
      end
    join_none
    counted_last = 0;
    clears = 0;
    for (int i = 0; i < 20; i++) begin
      reg_write(regs.reg_irq_status, 32'h8);
      clears++;
      reg_read(regs.reg_irq_status, value);
      if (!value[3]) fail($sformatf("bus fault status read clear after a W1C clear that met its event (%0d)", i));
      reg_read(regs.reg_count_base + 16'(4 * COLLIDE_IDLE_DATA), value);
      counted = value;
      reg_read(regs.reg_count_base + 16'(4 * COLLIDE_EOP_IDLE), value);
      counted += value;
      if (counted < counted_last)
        fail($sformatf("bus fault counters went back from %0d to %0d", counted_last, counted));
      if (counted > tb_expect_counter(COLLIDE_IDLE_DATA) + tb_expect_counter(COLLIDE_EOP_IDLE))
        fail($sformatf("bus fault counters read %0d, above the %0d faults sent", counted,
                       tb_expect_counter(COLLIDE_IDLE_DATA) + tb_expect_counter(COLLIDE_EOP_IDLE)));
      counted_last = counted;
    end
    watch = 1'b0;
    u_rx.fault_percent = 0;
    u_rx.idle_percent  = 20;
    if (irq_low != 0) fail($sformatf("irq dropped in %0d cycles while bus faults arrived in every beat", irq_low));
    $display("bus faults in every segment: %0d W1C clears, %0d faults counted at the last read, irq low in %0d cycles",
             clears, counted_last, irq_low);
    repeat (100) @(posedge clk);
    reg_write(regs.reg_irq_status, 32'h8);
    reg_expect(regs.reg_irq_status, 32'h0, 32'h8);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail("irq still set after the bus faults stopped and their status was cleared");

    tb_send_limit(-1);
    wait_done();
    finish_test(1'b0);
  endtask

  // BANK SWITCH UNDER TRAFFIC
  // The standby bank takes the graph with a program that swaps the MAC
  // addresses, and the switch comes while a queue of returns is being taken.
  // Every packet must be rebuilt by the program of the bank it entered the
  // lanes with, whenever its return is taken.
  task automatic test_collide_bank();
    bit [31:0] status;
    int        old_bank;
    u_rx.pace_mode       = 2;
    u_rx.idle_percent    = 20;
    u_rx.start_percent   = 50;
    u_pbuf.stall_percent = 20;
    u_mau.delay_min      = 4;
    u_mau.delay_max      = 30;
    u_mau.pair_percent   = 50;
    u_tx.ready_mode      = 1;
    configure();
    old_bank = tb_bank_active();
    load_bank("", 1);
    u_rx.enable = 1'b1;
    while (u_mau.returns < tb_phase_end(0)) @(posedge clk);

    // Returns are held back for a while, so that a queue of them is being
    // taken when the request arrives.
    u_mau.stall_percent = 100;
    repeat (400) @(posedge clk);
    u_mau.stall_percent = 0;
    repeat (3) @(posedge clk);
    if (!u_rx.busy() || u_mau.pending() == 0) fail("traffic ended before the bank switch");
    bank_switch();
    bank_wait_end("bank switch under traffic");
    reg_read(regs.reg_status, status);
    if (status[1] !== 1'(1 - old_bank)) fail($sformatf("active bank %0d after the switch", status[1]));

    wait_done();
    $display("bank switch under traffic: %0d old-bank packets rebuilt from returns taken after the request, %0d new-bank packets",
             tb_bank_count(0), tb_bank_count(1));
    if (tb_bank_count(0) == 0 || tb_bank_count(1) == 0)
      fail("no old-bank return was taken after the request, or no packet took the new bank");
    finish_test(1'b0);
  endtask
