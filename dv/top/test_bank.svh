  // CONFIGURATION BANKS
  localparam int BANK_SWITCH       = 32'h1;    // DP_CTRL bits
  localparam int BANK_FORCE        = 32'h2;
  localparam int BANK_ENTRY_DELAY  = 3;        // request cycle to the first window of the new bank
  localparam int BANK_END_BOUND    = 64;       // last old-bank finish to the end of the switch
  localparam int BANK_IRQ_END      = 6;
  localparam int BANK_IRQ_MISMATCH = 1;
  localparam int BANK_IRQ_DP_ERR   = 2;
  localparam int BANK_PARINFO_BANK = 16;
  localparam int BANK_POLL_LIMIT        = 40000;
  localparam int BANK_DP_WORDS     = 200;
  localparam int BANK_CNT_PARITY   = 10;
  localparam int BANK_CNT_DP_ERR   = 12;
  localparam int BANK_CNT_MISMATCH = 13;
  localparam int BANK_CNT_DROPS    = 14;
  localparam int BANK_CNT_TBL_PAR  = 15;
  localparam int BANK_PENDING      = 1;        // bank_phase answers
  localparam int BANK_ENDED        = 0;
  localparam int BANK_EITHER       = -1;

  import "DPI-C" function void tb_image_stages(input int count);
  import "DPI-C" function int  tb_image_ok(input string graph);
  import "DPI-C" function int  tb_image_entry_word(input string graph, input int stage, input int index, input int word);
  import "DPI-C" function int  tb_image_entry_valid(input string graph, input int stage, input int index);
  import "DPI-C" function int  tb_image_entry_parity(input string graph, input int stage, input int index);
  import "DPI-C" function int  tb_image_start_word(input string graph, input int word);
  import "DPI-C" function int  tb_image_limits(input string graph);
  import "DPI-C" function int  tb_image_program_word(input string graph, input int word);
  import "DPI-C" function int  tb_image_valid_entry(input string graph, input int first_stage);
  import "DPI-C" function int  tb_image_distinct(input string graph_a, input string graph_b);
  import "DPI-C" function int  tb_image_spare_word(input int state, input int word);
  import "DPI-C" function int  tb_bank_load(input string graph, input int variant, input int bank, input int whole);
  import "DPI-C" function void tb_bank_fault_at(input int seq, input int fault);

  // BANK MONITOR
  // Every window entering the lanes must carry the bank the switch requests
  // seen on the register port give it, and every PHV the bank of its lane
  // entry. Requests are known only at their write response, so lane entries,
  // PHVs and egress finishes wait in one queue while a DP_CTRL write is on
  // the bus. A packet that leaves on the egress finishes at its last segment,
  // and kept packets leave in lane entry order. One whose return carries drop
  // or names the other bank finishes unseen at pairing, which may come before
  // an older packet leaves but always before a younger one does.
  localparam int BANK_EV_LANE   = 0;
  localparam int BANK_EV_PHV    = 1;
  localparam int BANK_EV_FINISH = 2;
  localparam int BANK_EV_UNSEEN = 3;

  typedef struct {
    int     kind;
    longint cycle;
    int     id;
    bit     bank;
    int     code;
  } bank_event_t;

  typedef struct {
    longint cycle;
    int     id;
    bit     bank;
    bit     unseen;
  } bank_packet_t;

  bank_event_t  bank_events[$];
  bank_packet_t bank_flight[$];          // lane entry to finish, in lane entry order
  longint       bank_flips[$];           // lane entry cycles from which the bank turns
  bit           bank_now;                // bank of the windows entering now
  bit           bank_last;               // bank once every recorded request has taken effect
  bit           bank_loaded[2];
  bit           bank_of_id[int];
  bit [15:0]    bank_aw_addr;
  bit [31:0]    bank_w_data;
  longint       bank_aw_cycle;
  longint       bank_w_cycle;
  longint       bank_request;            // request cycle of the latest switch, -1 since reset
  longint       bank_old_cut;            // windows entering before this cycle are the old bank's
  int           bank_old_left;           // old-bank packets of the latest switch not yet finished
  int           bank_old_seen;           // of them, those that will leave on the egress
  longint       bank_old_seen_end;       // cycle the last of those finished
  longint       bank_old_end;            // latest cycle by which every old-bank packet finished
  int           bank_switches;
  int           bank_phvs[2];
  int           bank_parity_phvs[2];
  int           bank_lane_count;
  int           bank_lane_faults;
  int           bank_phv_faults;
  bit           bank_watch;

  function automatic void bank_monitor_reset();
    bank_events.delete();
    bank_flight.delete();
    bank_flips.delete();
    bank_of_id.delete();
    bank_now          = 1'b0;
    bank_last         = 1'b0;
    bank_loaded       = '{1'b0, 1'b0};
    bank_aw_addr      = '0;
    bank_w_data       = '0;
    bank_aw_cycle     = -1;
    bank_w_cycle      = -1;
    bank_request      = -1;
    bank_old_cut      = -1;
    bank_old_left     = 0;
    bank_old_seen     = 0;
    bank_old_seen_end = -1;
    bank_old_end      = -1;
  endfunction

  function automatic void bank_record_request(input longint taken);
    bank_flips.push_back(taken + BANK_ENTRY_DELAY);
    bank_request      = taken;
    bank_old_cut      = taken + BANK_ENTRY_DELAY;
    bank_old_left     = 0;
    bank_old_seen     = 0;
    bank_old_seen_end = -1;
    bank_old_end      = -1;
    foreach (bank_flight[i]) begin
      bank_old_left++;
      if (!bank_flight[i].unseen) bank_old_seen++;
    end
    bank_last = !bank_last;
    bank_loaded[bank_last] = 1'b1;
    bank_switches++;
  endfunction

  function automatic void bank_finish(input bank_packet_t packet, input longint cycle);
    if (packet.cycle >= bank_old_cut || bank_old_left == 0) return;
    bank_old_left--;
    if (!packet.unseen) begin
      bank_old_seen--;
      if (bank_old_seen == 0) bank_old_seen_end = cycle;
    end
    if (bank_old_left == 0) bank_old_end = cycle;
  endfunction

  function automatic void bank_process(input bank_event_t event_item);
    bank_packet_t packet;
    bit           expected;
    case (event_item.kind)
      BANK_EV_LANE: begin
        while (bank_flips.size() > 0 && event_item.cycle >= bank_flips[0]) begin
          bank_now = !bank_now;
          void'(bank_flips.pop_front());
        end
        expected = bank_now;
        if (event_item.bank !== expected) begin
          bank_lane_faults++;
          if (bank_lane_faults <= 10)
            fail($sformatf("window of ID %0d entered the lanes at cycle %0d with bank %0d, expected %0d (last request at %0d)",
                           event_item.id, event_item.cycle, event_item.bank, expected, bank_request));
        end
        bank_of_id[event_item.id] = event_item.bank;
        packet.cycle  = event_item.cycle;
        packet.id     = event_item.id;
        packet.bank   = event_item.bank;
        packet.unseen = 1'b0;
        bank_flight.push_back(packet);
        if (bank_old_cut >= 0 && event_item.cycle < bank_old_cut) begin
          bank_old_left++;
          bank_old_seen++;
        end
        bank_lane_count++;
      end
      BANK_EV_PHV: begin
        if (!bank_of_id.exists(event_item.id)) begin
          bank_phv_faults++;
          fail($sformatf("PHV of ID %0d at cycle %0d has no lane entry", event_item.id, event_item.cycle));
        end else if (bank_of_id[event_item.id] !== event_item.bank) begin
          bank_phv_faults++;
          if (bank_phv_faults <= 10)
            fail($sformatf("PHV of ID %0d at cycle %0d names bank %0d, its window entered with bank %0d",
                           event_item.id, event_item.cycle, event_item.bank, bank_of_id[event_item.id]));
        end
        bank_phvs[event_item.bank]++;
        if (event_item.code == ERR_PARITY) bank_parity_phvs[event_item.bank]++;
      end
      BANK_EV_UNSEEN: begin
        foreach (bank_flight[i]) begin
          if (bank_flight[i].id == event_item.id && !bank_flight[i].unseen) begin
            bank_flight[i].unseen = 1'b1;
            if (bank_flight[i].cycle < bank_old_cut && bank_old_left > 0) begin
              bank_old_seen--;
              if (bank_old_seen == 0) bank_old_seen_end = event_item.cycle;
            end
            break;
          end
        end
      end
      default: begin
        while (bank_flight.size() > 0 && bank_flight[0].unseen) bank_finish(bank_flight.pop_front(), event_item.cycle);
        if (bank_flight.size() == 0) begin
          fail($sformatf("egress packet at cycle %0d that no lane entry accounts for", event_item.cycle));
        end else begin
          packet = bank_flight.pop_front();
          bank_finish(packet, event_item.cycle);
        end
      end
    endcase
  endfunction

  function automatic void bank_push(input int kind, input int id, input bit bank, input int code);
    bank_event_t event_item;
    event_item.kind  = kind;
    event_item.cycle = cycle;
    event_item.id    = id;
    event_item.bank  = bank;
    event_item.code  = code;
    bank_events.push_back(event_item);
  endfunction

  always @(posedge clk) begin
    bit         open;
    phv_meta_t  meta;
    if (!rst_n) begin
      bank_monitor_reset();
    end else if (bank_watch) begin
      // REGISTER PORT
      if (awvalid && awready) begin
        bank_aw_addr  = awaddr;
        bank_aw_cycle = cycle;
      end
      if (wvalid && wready) begin
        bank_w_data  = wdata;
        bank_w_cycle = cycle;
      end
      open = (awvalid && awaddr == 16'(regs.reg_dp_ctrl)) ||
             (bank_aw_cycle >= 0 && bank_aw_addr == 16'(regs.reg_dp_ctrl));

      // LANES, PHVS AND EGRESS
      if (u_dut.lanes.lane[0].pkt === 1'b1 && u_dut.lanes.lane[1].pkt === 1'b1 &&
          u_dut.lanes.lane[0].bank !== u_dut.lanes.lane[1].bank)
        fail($sformatf("the two lanes took banks %0d and %0d in cycle %0d", u_dut.lanes.lane[0].bank,
                       u_dut.lanes.lane[1].bank, cycle));
      for (int k = 0; k < 2; k++)
        if (u_dut.lanes.lane[k].pkt === 1'b1)
          bank_push(BANK_EV_LANE, int'(u_dut.lanes.lane[k].meta.id), u_dut.lanes.lane[k].bank, 0);
      for (int k = 0; k < 2; k++) begin
        if (phv_valid[k] !== 1'b1) continue;
        meta = phv_meta[k*META_W +: META_W];
        bank_push(BANK_EV_PHV, int'(meta.id), meta.bank, int'(meta.err_code));
      end
      if (rtn_valid[0] && rtn_ready) begin
        for (int k = 0; k < 2; k++) begin
          if (!rtn_valid[k]) continue;
          meta = rtn_meta[k*META_W +: META_W];
          if (meta.drop || (bank_of_id.exists(int'(meta.id)) && bank_of_id[int'(meta.id)] !== meta.bank))
            bank_push(BANK_EV_UNSEEN, int'(meta.id), meta.bank, 0);
        end
      end
      if (tx_ready)
        for (int s = 0; s < SEGS; s++)
          if (tx_valid[s] && tx_eop[s]) bank_push(BANK_EV_FINISH, 0, 1'b0, 0);

      // REQUEST ANSWERED
      if (bvalid && bready) begin
        if (bank_aw_addr == 16'(regs.reg_dp_ctrl) && bresp == 2'd0 && bank_w_data[1:0] == 2'b01)
          bank_record_request(bank_aw_cycle > bank_w_cycle ? bank_aw_cycle : bank_w_cycle);
        bank_aw_cycle = -1;
        bank_w_cycle  = -1;
        bank_aw_addr  = '0;
        open = 1'b0;
      end
      if (!open)
        while (bank_events.size() > 0) bank_process(bank_events.pop_front());
    end
  end

  // A return the test withholds on purpose finishes unseen at pairing.
  function automatic void bank_unseen(input int id);
    bank_push(BANK_EV_UNSEEN, id, 1'b0, 0);
  endfunction

  // What the spec allows for the latest switch at a cycle: pending while an
  // old-bank packet that leaves on the egress has not finished, ended once
  // every old-bank packet finished more than the bound ago, either otherwise.
  // A switch with no old-bank packet left ends within the bound of its request.
  function automatic int bank_phase(input longint taken);
    longint last;
    if (bank_request < 0) return BANK_ENDED;
    if (taken < bank_request) return BANK_EITHER;
    if (bank_old_seen > 0 || (bank_old_seen_end >= 0 && taken <= bank_old_seen_end)) return BANK_PENDING;
    if (bank_old_left > 0) return BANK_EITHER;
    last = bank_old_end > bank_request ? bank_old_end : bank_request;
    return taken > last + BANK_END_BOUND ? BANK_ENDED : BANK_EITHER;
  endfunction

  // STATUS READS
  task automatic bank_status(output bit [31:0] status, input string what);
    int phase;
    reg_read(regs.reg_status, status);
    if (tb_bank_status(u_axi.read_taken, int'(status)) != 0)
      fail($sformatf("%s: STATUS %h at cycle %0d against the model", what, status, u_axi.read_taken));
    phase = bank_phase(u_axi.read_taken);
    if (phase == BANK_PENDING && !status[2])
      fail($sformatf("%s: STATUS %h at cycle %0d shows no switch pending, %0d old-bank packets unfinished",
                     what, status, u_axi.read_taken, bank_old_seen));
    if (phase == BANK_ENDED && status[2])
      fail($sformatf("%s: STATUS %h at cycle %0d shows the switch requested at %0d still pending", what, status,
                     u_axi.read_taken, bank_request));
    if (phase == BANK_ENDED && (status[1] !== bank_last || status[4:3] !== {bank_loaded[1], bank_loaded[0]}))
      fail($sformatf("%s: STATUS %h, expected active bank %0d and loaded banks %b", what, status, bank_last,
                     {bank_loaded[1], bank_loaded[0]}));
  endtask

  // Polls until the latest switch has ended, then checks and clears its
  // interrupt status bit.
  task automatic bank_await_end(input string what);
    bit [31:0] status;
    bit [31:0] irq_status;
    longint    low_at;
    longint    model_last;
    int        polls;
    polls = 0;
    do begin
      bank_status(status, what);
      if (++polls > BANK_POLL_LIMIT) $fatal(1, "%s: the switch requested at cycle %0d never ended", what, bank_request);
    end while (status[2]);
    low_at = u_axi.read_taken;
    model_last = tb_bank_end_last();
    if (model_last == -1) fail($sformatf("%s: the switch ended before the model's old packets finished", what));
    while (cycle <= low_at + BANK_END_BOUND || cycle <= model_last) @(posedge clk);
    reg_read(regs.reg_irq_status, irq_status);
    if (!irq_status[BANK_IRQ_END])
      fail($sformatf("%s: IRQ_STATUS %h more than %0d cycles after the switch ended", what, irq_status,
                     BANK_END_BOUND));
    reg_write(regs.reg_irq_status, 32'(1) << BANK_IRQ_END);
    reg_expect(regs.reg_irq_status, 32'h0, 32'(1) << BANK_IRQ_END);
    $display("%s: switch requested at cycle %0d ended by cycle %0d, last old-bank finish at %0d, %0d polls", what,
             bank_request, low_at, bank_old_end, polls);
  endtask

  // The switch end interrupt must not be set while the switch waits for an
  // old-bank packet.
  task automatic bank_irq_quiet(input string what);
    bit [31:0] irq_status;
    reg_read(regs.reg_irq_status, irq_status);
    if (bank_phase(u_axi.read_taken) == BANK_PENDING && irq_status[BANK_IRQ_END])
      fail($sformatf("%s: IRQ_STATUS %h shows the switch ended while old-bank packets are unfinished", what,
                     irq_status));
  endtask

  // REQUESTS
  task automatic bank_ctrl_expect(input bit [31:0] bits, input bit [1:0] expect_resp, input string what);
    bit [1:0] resp;
    u_axi.write(16'(regs.reg_dp_ctrl), bits, resp);
    if (resp !== expect_resp)
      fail($sformatf("%s: DP_CTRL write of %h taken at cycle %0d answered %0d, expected %0d", what, bits,
                     u_axi.write_taken, resp, expect_resp));
  endtask

  task automatic bank_request_switch(input string what);
    reg_write(regs.reg_irq_status, 32'(1) << BANK_IRQ_END);
    bank_ctrl_expect(BANK_SWITCH, 2'd0, what);
  endtask

  // BANK CONTENTS
  function automatic bit [31:0] bank_cmd(input int op, input int table_sel, input int parts, input int stage,
                                         input int index, input bit bank);
    return cmd_word(op, table_sel, parts, stage, index, int'(bank));
  endfunction

  function automatic bit [15:0] bank_dp_addr(input bit bank, input int word);
    return 16'((bank ? regs.reg_dp1_base : regs.reg_dp0_base) + 4 * word);
  endfunction

  task automatic bank_stage_entry(input string graph, input int stage, input int index);
    bit [15:0] addr;
    bit [31:0] data;
    for (int w = 0; w < ENTRY_WORDS; w++) begin
      addr = 16'(regs.reg_stage_base + 4 * w);
      data = tb_image_entry_word(graph, stage, index, w);
      if (staged.exists(addr) && staged[addr] == data) continue;
      reg_write(addr, data);
      staged[addr] = data;
    end
  endtask

  // Entry, start entry, limits and deparse words of a bank read back
  // against the named graph
  task automatic bank_expect_entry(input bit bank, input string graph, input int stage, input int index,
                                   input string what);
    bit [31:0] data;
    int        parity;
    readback(bank_cmd(OP_READBACK, TABLE_ENTRY, 7, stage, index, bank), what);
    for (int w = 0; w < ENTRY_WORDS; w++) begin
      reg_read(regs.reg_rdbk_base + 16'(4 * w), data);
      if (data !== 32'(tb_image_entry_word(graph, stage, index, w)))
        fail($sformatf("%s: bank %0d stage %0d entry %0d readback word %0d is %h, graph %s has %h", what, bank,
                       stage, index, w, data, graph, tb_image_entry_word(graph, stage, index, w)));
    end
    parity = tb_image_entry_parity(graph, stage, index);
    reg_read(regs.reg_rdbk_base + 16'(4 * PARITY_WORD), data);
    if (data !== 32'(parity))
      fail($sformatf("%s: bank %0d stage %0d entry %0d readback word 63 is %h, graph %s has parity bits %b", what,
                     bank, stage, index, data, graph, parity[2:0]));
  endtask

  task automatic bank_expect_contents(input bit bank, input string graph, input string what);
    bit [31:0] data;
    int        found;
    int        limits;
    for (int stage = 0; stage < STAGES; stage++) begin
      found = tb_image_valid_entry(graph, stage);
      if (found < 0 || found / 32 != stage) continue;
      bank_expect_entry(bank, graph, stage, found % 32, what);
    end
    readback(bank_cmd(OP_READBACK, TABLE_START, 0, 0, 0, bank), what);
    for (int w = 0; w < START_WORDS; w++) begin
      reg_read(regs.reg_rdbk_base + 16'(4 * w), data);
      if (data !== 32'(tb_image_start_word(graph, w)))
        fail($sformatf("%s: bank %0d start entry word %0d is %h, graph %s has %h", what, bank, w, data, graph,
                       tb_image_start_word(graph, w)));
    end
    limits = tb_image_limits(graph);
    readback(bank_cmd(OP_READBACK, TABLE_LIMITS, 0, STAGES - 1, 0, bank), what);
    reg_read(regs.reg_rdbk_base, data);
    if (data[7:0] !== limits[7:0])
      fail($sformatf("%s: bank %0d limits %h, graph %s has %h", what, bank, data[7:0], graph, limits[7:0]));
    for (int w = 0; w < BANK_DP_WORDS; w += 7) begin
      reg_read(bank_dp_addr(bank, w), data);
      if (data !== 32'(tb_image_program_word(graph, w)))
        fail($sformatf("%s: bank %0d deparse word %0d is %h, graph %s has %h", what, bank, w, data, graph,
                       tb_image_program_word(graph, w)));
    end
  endtask

  // Two graphs are worth switching between only when a packet served by the
  // wrong one shows. Every frame kind must leave differently through the
  // other graph's program, in both directions, and parse to other PHVs.
  task automatic bank_require_distinct(input string graph_a, input string graph_b, input bit parse_apart = 1'b1);
    int forward;
    int backward;
    if (tb_image_ok(graph_a) == 0 || tb_image_ok(graph_b) == 0) $fatal(1, "no image of graph %s or %s", graph_a, graph_b);
    forward  = tb_image_distinct(graph_a, graph_b);
    backward = tb_image_distinct(graph_b, graph_a);
    if (forward[2:0] != 3'b111 || backward[2:0] != 3'b111)
      fail($sformatf("graphs %s and %s rebuild some frame kinds alike, a wrong deparse bank would pass", graph_a,
                     graph_b));
    if (parse_apart && forward[5:3] != 3'b111)
      fail($sformatf("graphs %s and %s parse some frame kinds alike, a wrong parse bank would pass", graph_a, graph_b));
  endtask

  // WRITES TO THE OLD BANK
  // A deparse word of the old bank written with its own value, and a commit
  // of one of its entries with its own data. While the switch waits for an
  // old-bank packet both are refused and change nothing, once it has ended
  // both are taken. In between either answer is allowed.
  int bank_refused;
  int bank_taken_after;

  task automatic bank_old_writes(input bit old_bank, input string old_graph, input int stage, input int index,
                                 input string what);
    bit [31:0] value;
    bit [1:0]  resp;
    int        phase;
    bit [15:0] addr;

    addr = bank_dp_addr(old_bank, 137);
    reg_read(addr, value);
    u_axi.write(addr, value, resp);
    phase = bank_phase(u_axi.write_taken);
    if (phase == BANK_PENDING && resp !== 2'd2)
      fail($sformatf("%s: deparse write to old bank %0d at cycle %0d answered %0d while the switch waits", what,
                     old_bank, u_axi.write_taken, resp));
    if (phase == BANK_ENDED && resp !== 2'd0)
      fail($sformatf("%s: deparse write to bank %0d at cycle %0d answered %0d after the switch ended", what,
                     old_bank, u_axi.write_taken, resp));
    reg_expect(addr, value);
    if (resp == 2'd2) bank_refused++;
    else if (phase == BANK_ENDED) bank_taken_after++;

    bank_stage_entry(old_graph, stage, index);
    u_axi.write(16'(regs.reg_cmd), bank_cmd(OP_COMMIT, TABLE_ENTRY, 7, stage, index, old_bank), resp);
    phase = bank_phase(u_axi.write_taken);
    if (phase == BANK_PENDING && resp !== 2'd2)
      fail($sformatf("%s: commit to old bank %0d at cycle %0d answered %0d while the switch waits", what, old_bank,
                     u_axi.write_taken, resp));
    if (phase == BANK_ENDED && resp !== 2'd0)
      fail($sformatf("%s: commit to bank %0d at cycle %0d answered %0d after the switch ended", what, old_bank,
                     u_axi.write_taken, resp));
    if (resp == 2'd2) bank_refused++;
    else if (phase == BANK_ENDED) bank_taken_after++;
  endtask

  // RUN SET-UP
  task automatic bank_line_rate(input bit uniform);
    u_rx.pace_mode     = uniform && seed[0] ? 1 : 0;
    u_pbuf.full_beats  = 1'b1;
    u_mau.delay_min    = 2;
    u_mau.delay_max    = 12;
    u_mau.pair_percent = 100;
    u_tx.ready_mode    = uniform ? 2 : 0;
  endtask

  // The receive side counts packets past the send limit as its own, so a
  // run that stops early waits for what is owed instead.
  task automatic bank_drain();
    do @(posedge clk);
    while (tb_outstanding() != 0 || u_mau.pending() != 0 || u_rx.open_index >= 0 || u_rx.have_next);
    repeat (50) @(posedge clk);
  endtask

  task automatic bank_stop_traffic();
    tb_send_limit(tb_sent_count());
    bank_drain();
  endtask

  task automatic bank_report();
    $display("bank monitor: %0d windows entered, PHVs %0d on bank 0 and %0d on bank 1, %0d switches taken",
             bank_lane_count, bank_phvs[0], bank_phvs[1], bank_switches);
    $display("bank monitor: PHVs with the parity code %0d on bank 0 and %0d on bank 1", bank_parity_phvs[0],
             bank_parity_phvs[1]);
  endtask

  // SWITCHES UNDER LINE RATE
  // Graphs A and B in banks 1 and 0, switched back and forth while 64-byte
  // frames or the uniform mix arrive at line rate.
  localparam int BANK_SWITCHES_LINE64 = 12;
  localparam int BANK_SWITCHES_MIX    = 8;

  task automatic test_bank_switch(input bit uniform);
    int switches;
    int gap;
    switches = uniform ? BANK_SWITCHES_MIX : BANK_SWITCHES_LINE64;
    bank_require_distinct("fixed", "tunnel_moved+swap");
    bank_line_rate(uniform);
    bank_bring_up("fixed", "tunnel_moved+swap");
    u_rx.enable = 1'b1;
    // The mix's 900 packets last about 27,800 cycles at line rate, so its
    // eight gaps together must stay well inside that, switches included.
    for (int i = 0; i < switches; i++) begin
      gap = uniform ? $urandom_range(3000, 1800) : $urandom_range(1400, 600);
      repeat (gap) @(posedge clk);
      if (!u_rx.busy()) begin
        fail($sformatf("traffic ended after %0d of %0d switches", i, switches));
        break;
      end
      bank_request_switch($sformatf("switch %0d under line rate", i));
      bank_irq_quiet($sformatf("switch %0d under line rate", i));
      bank_await_end($sformatf("switch %0d under line rate", i));
    end
    wait_done();
    bank_report();
    if (bank_phvs[0] == 0 || bank_phvs[1] == 0) fail("the switches did not split the PHVs between the banks");
    finish_test(1'b1);
  endtask

  // WHOLE BANK LOADED UNDER LINE RATE
  // Every entry of every stage, the start entry, the limits and the deparse
  // program of the standby bank are written while 64-byte frames arrive at
  // line rate on the active one, then the banks switch. Commit slots of the
  // standby bank take the spare lane capacity, so the header queue must not
  // overflow.
  localparam int BANK_AFTER_LOAD = 3000;   // cycles of traffic on the new bank

  task automatic test_bank_load();
    int discards_before;
    bank_require_distinct("fixed", "tunnel_moved+swap");
    bank_line_rate(1'b0);
    bank_bring_up("fixed", "");
    tb_send_limit(-1);
    u_rx.enable = 1'b1;
    repeat (500) @(posedge clk);
    discards_before = u_pbuf.discards;
    bank_load(1'b0, "tunnel_moved+swap", 1'b1);
    if (!u_rx.busy()) fail("traffic ended before the whole bank was loaded");
    bank_expect_contents(1'b0, "tunnel_moved+swap", "standby bank loaded under traffic");
    bank_expect_contents(1'b1, "fixed", "active bank beside the loaded one");
    bank_request_switch("switch to the bank loaded under traffic");
    bank_await_end("switch to the bank loaded under traffic");
    repeat (BANK_AFTER_LOAD) @(posedge clk);
    bank_stop_traffic();
    if (u_pbuf.discards != discards_before)
      fail($sformatf("%0d header queue discards while the standby bank was loaded", u_pbuf.discards - discards_before));
    bank_report();
    if (bank_phvs[0] == 0 || bank_phvs[1] == 0) fail("no PHV on one of the banks");
    finish_test(1'b1);
  endtask

  // C1: SWITCH PENDING BEHIND A HELD EGRESS
  // The egress is held for BANK_C1_HOLD cycles of 64-byte line rate and the
  // switch is requested BANK_C1_REQUEST cycles in, so tens of thousands of
  // old-bank packets wait, and their IDs wrap. Writes and commits to the old
  // bank are refused until the last of them leaves and taken after. Traffic
  // goes on until BANK_C1_AFTER packets entered after the end. The design
  // review's figures are the defaults, and +c1_hold, +c1_request and
  // +c1_after give a shorter form, which must still leave more than 2^15
  // old-bank packets in flight at the request.
  localparam int BANK_C1_PROBE = 400;  // cycles between old-bank writes while pending
  localparam int BANK_C1_HALF_IDS = 32768;

  int BANK_C1_HOLD = 30000;
  int BANK_C1_REQUEST = 29000;
  int BANK_C1_AFTER = 40000;

  task automatic test_bank_c1();
    bit [31:0] status;
    longint    start;
    int        entry;
    int        stage;
    int        index;
    int        entered_at_end;
    int        polls;
    bit        old_bank;

    void'($value$plusargs("c1_hold=%d", BANK_C1_HOLD));
    void'($value$plusargs("c1_request=%d", BANK_C1_REQUEST));
    void'($value$plusargs("c1_after=%d", BANK_C1_AFTER));
    bank_require_distinct("fixed", "tunnel_moved+swap");
    bank_line_rate(1'b0);
    bank_bring_up("fixed", "tunnel_moved+swap");
    entry = tb_image_valid_entry("fixed", 2);
    if (entry < 0) $fatal(1, "graph fixed has no entry from stage 2 on");
    stage = entry / 32;
    index = entry % 32;

    tb_send_limit(-1);
    u_tx.ready_mode = 3;
    start = cycle;
    u_rx.enable = 1'b1;
    while (cycle < start + BANK_C1_REQUEST) @(posedge clk);
    reg_read(regs.reg_status, status);
    old_bank = status[1];
    bank_request_switch("switch behind the held egress");
    // The monitor records the request at the edge that ends the write, so
    // its figures are read one cycle later.
    @(posedge clk);
    $display("C1: switch requested at cycle %0d of the hold, %0d old-bank packets unfinished, %0d sent",
             bank_request - start, bank_old_left, u_tx.packets);
    if (bank_old_left <= BANK_C1_HALF_IDS) fail("C1: no more than 2^15 old-bank packets in flight at the request");
    bank_irq_quiet("switch behind the held egress");
    while (cycle < start + BANK_C1_HOLD) begin
      bank_old_writes(old_bank, "fixed", stage, index, "held egress");
      repeat (BANK_C1_PROBE) @(posedge clk);
    end
    if (u_tx.packets != 0) fail("packets left while the egress was held");
    u_tx.ready_mode = 0;

    // Probes every BANK_C1_PROBE cycles, and back to back once few
    // old-bank packets are left, until the end is seen.
    polls = 0;
    do begin
      bank_old_writes(old_bank, "fixed", stage, index, "draining the old bank");
      if (bank_old_seen > 200) repeat (BANK_C1_PROBE) @(posedge clk);
      bank_status(status, "draining the old bank");
      if (++polls > BANK_POLL_LIMIT) $fatal(1, "C1: the switch never ended");
    end while (status[2]);
    bank_await_end("switch behind the held egress");
    bank_old_writes(old_bank, "fixed", stage, index, "after the end");
    bank_expect_entry(old_bank, "fixed", stage, index, "old bank after the end");
    $display("C1: %0d old-bank writes refused while pending, %0d taken after the end", bank_refused,
             bank_taken_after);
    if (bank_refused == 0 || bank_taken_after == 0) fail("C1: no refused or no accepted write to the old bank");

    entered_at_end = bank_lane_count;
    while (bank_lane_count < entered_at_end + BANK_C1_AFTER) @(posedge clk);
    bank_stop_traffic();
    bank_report();
    finish_test(1'b1);
  endtask

  // C2: LOST RETURN AND FORCE-COMPLETE
  // Every return is held back while a burst of packets is parsed, so all of
  // them belong to the old bank when the switch comes. The last one's return
  // is lost and traffic stops, so the switch waits for a packet that can
  // never pair. Force-complete discards it and ends the switch. Traffic then
  // resumes on the new bank. Last, switches with no traffic after them must
  // end once the block is empty.
  localparam int BANK_C2_BURST = 120;
  localparam int BANK_C2_WAIT   = 3000;
  localparam int BANK_C2_RESUME = 200;

  task automatic test_bank_c2();
    bit [31:0] status;
    bit [31:0] value;
    int        last;
    int        sent;
    int        sent_before;
    int        polls;
    longint    forced;

    bank_require_distinct("fixed", "tunnel_moved+swap");
    u_rx.pace_mode     = 2;
    u_rx.idle_percent  = 20;
    u_rx.start_percent = 50;
    u_mau.delay_min    = 4;
    u_mau.delay_max    = 30;
    u_tx.ready_mode    = 1;
    bank_bring_up("fixed", "tunnel_moved+swap");
    reg_write(regs.reg_irq_enable, 32'h42);

    // LOST RETURN
    sent_before = u_tx.packets;
    sent = tb_sent_count();
    last = sent + BANK_C2_BURST - 1;
    bank_lose_return(last);
    u_mau.stall_percent = 100;
    tb_send_limit(sent + BANK_C2_BURST);
    u_rx.enable = 1'b1;
    while (u_mau.phvs < sent + BANK_C2_BURST) @(posedge clk);
    bank_request_switch("switch waiting for a lost return");
    bank_unseen(last & 16'hFFFF);
    u_mau.stall_percent = 0;
    repeat (BANK_C2_WAIT) @(posedge clk);
    if (u_tx.packets != sent_before + BANK_C2_BURST - 1)
      fail($sformatf("%0d of the %0d packets with returns left before force-complete", u_tx.packets - sent_before,
                     BANK_C2_BURST - 1));
    bank_status(status, "lost return");
    if (!status[2]) fail("the switch ended while an old-bank packet waits for its lost return");
    reg_expect(regs.reg_count_base + 16'(4 * BANK_CNT_MISMATCH), 32'h0);
    bank_irq_quiet("lost return");

    // FORCE-COMPLETE
    bank_ctrl_expect(BANK_FORCE, 2'd0, "force-complete");
    forced = u_axi.write_taken;
    polls = 0;
    do begin
      reg_read(regs.reg_status, status);
      if (++polls > BANK_POLL_LIMIT) $fatal(1, "C2: force-complete did not end the switch");
    end while (status[2]);
    $display("C2: force-complete at cycle %0d ended the switch by cycle %0d", forced, u_axi.read_taken);
    repeat (BANK_END_BOUND + 1) @(posedge clk);
    reg_expect(regs.reg_count_base + 16'(4 * BANK_CNT_MISMATCH), 32'h1);
    reg_read(regs.reg_irq_status, value);
    if (value[BANK_IRQ_MISMATCH] !== 1'b1 || value[BANK_IRQ_END] !== 1'b1 || irq !== 1'b1)
      fail($sformatf("force-complete: IRQ_STATUS %h and irq %b, expected bits 1 and 6 and irq", value, irq));
    reg_write(regs.reg_irq_status, 32'h42);
    reg_expect(regs.reg_irq_status, 32'h0, 32'h42);
    bank_status(status, "after force-complete");
    if (status[1] !== bank_last) fail($sformatf("active bank %0d after force-complete, expected %0d", status[1], bank_last));

    // TRAFFIC ON THE NEW BANK
    tb_send_limit(tb_sent_count() + BANK_C2_RESUME);
    bank_drain();
    repeat (100) @(posedge clk);
    if (bank_phvs[bank_last] == 0) fail("no PHV on the new bank after force-complete");

    // NO TRAFFIC AFTER THE REQUEST
    // A switch requested while the last packets leave waits for them alone,
    // and one requested into an empty block ends within the bound.
    sent = tb_sent_count();
    tb_send_limit(sent + BANK_C2_RESUME);
    u_tx.ready_mode    = 1;
    u_tx.stall_percent = 60;
    while (u_rx.open_index >= 0 || u_rx.have_next || u_mau.phvs < sent + BANK_C2_RESUME) @(posedge clk);
    if (tb_outstanding() == 0) fail("every packet left before the switch with no traffic after it");
    bank_request_switch("switch with the last packets leaving");
    bank_irq_quiet("switch with the last packets leaving");
    bank_await_end("switch with the last packets leaving");
    if (tb_outstanding() != 0) fail("the switch ended with packets outstanding");
    bank_request_switch("switch into an empty block");
    bank_await_end("switch into an empty block");
    u_tx.stall_percent = 30;

    tb_send_limit(-1);
    wait_done();
    bank_report();
    finish_test(1'b0);
  endtask

  // C3: PARITY IN ONE BANK
  // Bank 0 holds the graph with a TCAM word of bad parity at or above the
  // match of every packet, bank 1 the graph without it. 64-byte frames at
  // line rate run on bank 0, and the banks switch under that traffic. Every
  // bank-0 PHV carries the parity code and no bank-1 PHV does.
  localparam int BANK_C3_BEFORE = 150;    // PHVs on bank 0 before the switch

  task automatic test_bank_c3();
    bit [31:0] value;
    bit [31:0] info;
    bank_require_distinct("fixed", "fixed+swap", 1'b0);
    bank_line_rate(1'b0);
    reg_write(regs.reg_irq_enable, 32'h1);
    bank_bring_up_parity();
    u_rx.enable = 1'b1;
    while (u_mau.phvs < BANK_C3_BEFORE) @(posedge clk);
    bank_request_switch("switch away from the bank with bad parity");
    if (!u_rx.busy()) fail("traffic ended before the switch away from the bank with bad parity");
    bank_await_end("switch away from the bank with bad parity");
    wait_done();
    bank_report();
    if (bank_phvs[0] < BANK_C3_BEFORE || bank_phvs[1] == 0)
      fail($sformatf("%0d PHVs on bank 0 and %0d on bank 1, the switch did not fall inside the traffic", bank_phvs[0],
                     bank_phvs[1]));
    if (bank_parity_phvs[0] != bank_phvs[0])
      fail($sformatf("%0d of %0d bank-0 PHVs carry the parity code", bank_parity_phvs[0], bank_phvs[0]));
    if (bank_parity_phvs[1] != 0) fail($sformatf("%0d bank-1 PHVs carry the parity code", bank_parity_phvs[1]));
    info = 32'(tb_parity_info());
    reg_read(regs.reg_parity_info, value);
    if (value !== info || value[BANK_PARINFO_BANK] !== 1'b0)
      fail($sformatf("PARITY_INFO reads %h, expected %h naming bank 0", value, info));
    expect_irq(0, 1'b1, "table parity in bank 0");
    finish_test(1'b0);
  endtask

  // EDGES: HEADER QUEUE DISCARDS AT THE SWITCH
  // Four minimum frames a beat overflow the header queue, and the switch is
  // requested in the middle of the burst. Discarded windows never enter the
  // lanes, so they take no bank and the switch does not wait for them.
  localparam int BANK_BURST = 600;         // cycles of the overflow burst on each side of the request

  task automatic test_bank_hq();
    int discards_before;
    int discards_at;
    bank_require_distinct("fixed", "tunnel_moved+swap");
    u_mau.delay_min    = 2;
    u_mau.delay_max    = 12;
    u_mau.pair_percent = 100;
    u_tx.ready_mode    = 0;
    bank_bring_up("fixed", "tunnel_moved+swap");
    u_rx.pace_mode     = 2;
    u_rx.idle_percent  = 0;
    u_rx.start_percent = 100;
    tb_send_limit(-1);
    u_rx.enable = 1'b1;
    repeat (BANK_BURST) @(posedge clk);
    discards_before = u_pbuf.discards;
    bank_request_switch("switch in an overflow burst");
    discards_at = u_pbuf.discards;
    repeat (BANK_BURST) @(posedge clk);
    u_rx.pace_mode    = 0;
    u_pbuf.full_beats = 1'b1;
    bank_await_end("switch in an overflow burst");
    $display("overflow burst: %0d discards before the request, %0d after", discards_before,
             u_pbuf.discards - discards_at);
    if (discards_before == 0 || u_pbuf.discards == discards_at)
      fail("the overflow burst did not discard windows on both sides of the request");
    repeat (1000) @(posedge clk);
    bank_stop_traffic();
    bank_report();
    finish_test(1'b0);
  endtask

  // EDGES: RETURNS AROUND THE SWITCH
  // Every BANK_FLIP_EVERY-th return names the other bank, and match-action
  // drops some packets, on both sides of two switches. A paired return that
  // names the other bank is a bank mismatch deparse error, or a drop alone
  // when it carries drop.
  localparam int BANK_FLIP_EVERY = 9;

  int bank_wrong[2][2];                    // returns naming the other bank, by packet bank and drop
  int bank_dropped[2];                     // returns with drop, by packet bank

  always @(posedge clk) begin
    phv_meta_t meta;
    if (rst_n && bank_watch && rtn_valid[0] && rtn_ready) begin
      for (int k = 0; k < 2; k++) begin
        if (!rtn_valid[k]) continue;
        meta = rtn_meta[k*META_W +: META_W];
        if (!bank_of_id.exists(int'(meta.id))) continue;
        if (meta.drop) bank_dropped[bank_of_id[int'(meta.id)]]++;
        if (meta.bank !== bank_of_id[int'(meta.id)]) bank_wrong[bank_of_id[int'(meta.id)]][meta.drop]++;
      end
    end
  end

  task automatic test_bank_returns();
    int total;
    bit [31:0] dp_err;
    bit [31:0] drops;
    bank_require_distinct("fixed", "tunnel_moved+swap");
    u_rx.pace_mode     = 2;
    u_rx.idle_percent  = 20;
    u_rx.start_percent = 50;
    u_mau.delay_min    = 4;
    u_mau.delay_max    = 30;
    u_mau.pair_percent = 50;
    u_tx.ready_mode    = 1;
    reg_write(regs.reg_irq_enable, 32'h4);
    bank_bring_up("fixed", "tunnel_moved+swap");
    total = tb_rx_pending();
    for (int seq = 3; seq < total; seq += BANK_FLIP_EVERY) bank_flip_return(seq);
    u_rx.enable = 1'b1;
    for (int i = 1; i <= 2; i++) begin
      while (tb_sent_count() < total * i / 3) @(posedge clk);
      bank_request_switch($sformatf("switch %0d among wrong-bank returns and drops", i));
      bank_await_end($sformatf("switch %0d among wrong-bank returns and drops", i));
    end
    wait_done();
    bank_report();
    $display("returns naming the other bank: %0d and %0d of bank-0 packets, %0d and %0d of bank-1 packets (without and with drop)",
             bank_wrong[0][0], bank_wrong[0][1], bank_wrong[1][0], bank_wrong[1][1]);
    $display("returns with drop: %0d of bank-0 packets, %0d of bank-1 packets", bank_dropped[0], bank_dropped[1]);
    if (bank_wrong[0][0] == 0 || bank_wrong[1][0] == 0)
      fail("no wrong-bank return without drop on one side of the switches");
    if (bank_wrong[0][1] + bank_wrong[1][1] == 0) fail("no wrong-bank return that carries drop");
    if (bank_dropped[0] == 0 || bank_dropped[1] == 0) fail("no dropped packet on one side of the switches");
    reg_read(regs.reg_count_base + 16'(4 * BANK_CNT_DP_ERR), dp_err);
    reg_read(regs.reg_count_base + 16'(4 * BANK_CNT_DROPS), drops);
    if (dp_err < 32'(bank_wrong[0][0] + bank_wrong[1][0]))
      fail($sformatf("DP_ERR reads %0d, below the %0d wrong-bank returns without drop", dp_err,
                     bank_wrong[0][0] + bank_wrong[1][0]));
    expect_irq(BANK_IRQ_DP_ERR, 1'b1, "bank mismatch deparse errors");
    finish_test(1'b0);
  endtask

  // EDGES: REGISTER PORT AROUND A PENDING SWITCH
  // With no switch pending, force-complete and a DP_CTRL write of both bits
  // are refused. The egress is then held so the switch stays pending, and a
  // second request, both bits, writes and commits to the old bank and writes
  // to the active bank's program are refused and change nothing, while a
  // live commit to the active bank is taken and readbacks of both banks
  // return their contents.
  localparam int BANK_SPARE_STATE = 8'hEE;

  task automatic bank_expect_refused_ctrl(input bit [31:0] bits, input string what);
    bit [31:0] earlier;
    bit [31:0] after;
    reg_read(regs.reg_status, earlier);
    bank_ctrl_expect(bits, 2'd2, what);
    repeat (BANK_END_BOUND + 1) @(posedge clk);
    reg_read(regs.reg_status, after);
    if (after[4:1] !== earlier[4:1])
      fail($sformatf("%s: STATUS went from %h to %h after a refused DP_CTRL write", what, earlier, after));
  endtask

  task automatic test_bank_regs();
    bit [31:0] status;
    bit [31:0] value;
    bit [15:0] addr;
    int        entry;
    int        stage;
    int        index;
    bit        active;
    bit        old_bank;
    bit [32*ENTRY_WORDS-1:0] spare;

    bank_require_distinct("fixed", "tunnel_moved+swap");
    u_rx.pace_mode     = 2;
    u_rx.idle_percent  = 30;
    u_rx.start_percent = 50;
    u_tx.ready_mode    = 1;
    bank_bring_up("fixed", "tunnel_moved+swap");

    // NO SWITCH PENDING
    bank_expect_refused_ctrl(BANK_FORCE, "force-complete with no switch pending");
    bank_expect_refused_ctrl(BANK_SWITCH | BANK_FORCE, "both DP_CTRL bits with no switch pending");
    bank_status(status, "after the refused DP_CTRL writes");

    // PENDING BEHIND THE HELD EGRESS
    tb_send_limit(-1);
    u_rx.enable = 1'b1;
    while (u_mau.returns < 8) @(posedge clk);
    u_tx.ready_mode = 3;
    repeat (200) @(posedge clk);
    reg_read(regs.reg_status, status);
    old_bank = status[1];
    active = !old_bank;
    bank_request_switch("switch held pending");
    bank_status(status, "switch held pending");
    if (!status[2]) fail("no switch pending with the egress held");
    bank_expect_refused_ctrl(BANK_SWITCH, "second switch request while pending");
    bank_expect_refused_ctrl(BANK_SWITCH | BANK_FORCE, "both DP_CTRL bits while pending");
    bank_status(status, "after the refused requests");
    if (!status[2]) fail("the switch ended while the egress is held");

    // OLD BANK AND ACTIVE PROGRAM
    bank_old_writes(old_bank, "fixed", 1, tb_image_valid_entry("fixed", 1) % 32, "while pending");
    addr = bank_dp_addr(active, 140);
    reg_read(addr, value);
    reg_write(addr, ~value, SLVERR);
    reg_expect(addr, value);
    bank_expect_contents(old_bank, "fixed", "old bank while pending");
    bank_expect_contents(active, "tunnel_moved+swap", "active bank while pending");

    // LIVE COMMIT TO THE ACTIVE BANK
    // A valid entry of a state no path reaches goes into a free index of the
    // active bank, so no parse changes, and reads back there alone. The old
    // bank holds a used entry of its graph at that index. An index unused
    // there would hold its reset value, with a wide action that reset leaves
    // undefined.
    stage = 1;
    index = -1;
    for (int i = 0; i < 32 && index < 0; i++)
      if (tb_image_entry_valid("tunnel_moved", stage, i) == 0 && tb_image_entry_valid("fixed", stage, i) != 0) index = i;
    if (index < 0) $fatal(1, "stage %0d has no index free in graph tunnel_moved and used in graph fixed", stage);
    bank_stage_spare();
    reg_write(regs.reg_cmd, bank_cmd(OP_COMMIT, TABLE_ENTRY, 7, stage, index, active));
    readback(bank_cmd(OP_READBACK, TABLE_ENTRY, 7, stage, index, active), "the live commit");
    for (int w = 0; w < ENTRY_WORDS; w++) begin
      spare[32*w+:32] = tb_image_spare_word(BANK_SPARE_STATE, w);
      reg_expect(regs.reg_rdbk_base + 16'(4 * w), spare[32*w+:32]);
    end
    reg_expect(regs.reg_rdbk_base + 16'(4 * PARITY_WORD), 32'(tb_staged_parity(spare)));
    bank_expect_entry(old_bank, "fixed", stage, index, "old bank beside the live commit");
    bank_status(status, "after the live commit");
    if (!status[2]) fail("the switch ended while the egress is held");

    // END AND AFTER
    u_tx.ready_mode = 1;
    bank_await_end("switch held pending");
    bank_old_writes(old_bank, "fixed", 1, tb_image_valid_entry("fixed", 1) % 32, "after the end");
    bank_stage_entry("tunnel_moved", stage, index);
    reg_write(regs.reg_cmd, bank_cmd(OP_COMMIT, TABLE_ENTRY, 7, stage, index, active));
    bank_expect_entry(active, "tunnel_moved", stage, index, "live entry put back");
    bank_expect_refused_ctrl(BANK_FORCE, "force-complete after the end");
    bank_stop_traffic();
    bank_report();
    finish_test(1'b0);
  endtask

  // EDGES: RESET WHILE A SWITCH IS PENDING
  // The switch is dropped. After reset bank 0 is active, no switch is
  // pending, neither program is loaded and both banks read back empty. The
  // block is then brought up again and carries traffic. The first reset
  // lasts several cycles and comes long after the request, with the standby
  // bank loaded whole. The second lasts one cycle and comes a few cycles
  // after the request, with one entry committed to the standby bank, which
  // keeps the run short.
  localparam int BANK_RESET_LONG  = 7;     // reset cycles, and cycles from the request, of the first reset
  localparam int BANK_RESET_DELAY = 100;
  localparam int BANK_RESET_SHORT_DELAY = 7;

  task automatic bank_reset_scene(input int cycles, input int delay, input bit whole, input string what);
    bit [31:0] status;
    int        entry;
    longint    request;
    entry = tb_image_valid_entry("fixed", 0);
    if (whole) begin
      bank_bring_up("fixed", "tunnel_moved+swap");
    end else begin
      bank_bring_up("fixed", "");
      bank_stage_entry("fixed", entry / 32, entry % 32);
      reg_write(regs.reg_cmd, bank_cmd(OP_COMMIT, TABLE_ENTRY, 7, entry / 32, entry % 32, 1'b0));
      bank_expect_entry(1'b0, "fixed", entry / 32, entry % 32, "standby entry before the reset");
    end
    tb_send_limit(-1);
    u_rx.enable = 1'b1;
    while (u_mau.returns < 8) @(posedge clk);
    u_tx.ready_mode = 3;
    repeat (200) @(posedge clk);
    bank_request_switch(what);
    request = u_axi.write_taken;
    while (cycle < request + delay) @(posedge clk);
    if (bank_old_seen == 0) fail($sformatf("%s: no old-bank packet unfinished before the reset", what));
    if (delay > 20) begin
      bank_status(status, what);
      if (!status[2]) fail($sformatf("%s: no switch pending before the reset", what));
      @(posedge clk);
    end

    u_rx.enable = 1'b0;
    reset_begin();
    reset_end(cycles);
    u_tx.ready_mode = 1;
    reg_expect_first(regs.reg_status, 32'h0, what);
    repeat (BANK_END_BOUND + 1) @(posedge clk);
    reg_expect(regs.reg_status, 32'h0);
    reg_expect(regs.reg_irq_status, 32'h0);
    for (int bank = 0; bank < 2; bank++) begin
      readback(bank_cmd(OP_READBACK, TABLE_ENTRY, 3, entry / 32, entry % 32, bank), "an entry after reset");
      for (int w = 0; w < 4; w++) reg_expect(regs.reg_rdbk_base + 16'(4 * w), 32'h0);
      readback(bank_cmd(OP_READBACK, TABLE_START, 0, 0, 0, bank), "the start entry after reset");
      for (int w = 0; w < START_WORDS; w++) reg_expect(regs.reg_rdbk_base + 16'(4 * w), 32'h0);
    end
    $display("%s: switch requested at cycle %0d", what, request);
  endtask

  task automatic test_bank_reset();
    bank_require_distinct("fixed", "tunnel_moved+swap");
    u_rx.pace_mode     = 2;
    u_rx.idle_percent  = 30;
    u_rx.start_percent = 50;
    u_tx.ready_mode    = 1;
    bank_reset_scene(BANK_RESET_LONG, BANK_RESET_DELAY, 1'b1, "switch cut by a reset");
    bank_reset_scene(1, BANK_RESET_SHORT_DELAY, 1'b0, "switch cut by a one-cycle reset");

    bank_bring_up("fixed", "tunnel_moved+swap");
    bank_request_switch("first switch after the resets");
    u_rx.enable = 1'b1;
    bank_await_end("first switch after the resets");
    repeat (2000) @(posedge clk);
    bank_stop_traffic();
    bank_report();
    finish_test(1'b0);
  endtask

  // EDGES: PACKET ID WRAP DURING A SWITCH
  // 64-byte frames at line rate, the egress held from a few thousand packets
  // before ID 0xFFFF and the switch requested just before it, so the IDs of
  // the old-bank packets wrap while the switch waits for them.
  localparam int BANK_WRAP_HOLD    = 4000;  // packets before the wrap at which the egress is held
  localparam int BANK_WRAP_REQUEST = 1500;  // and the switch is requested
  localparam int BANK_WRAP_PAST    = 3000;  // windows entered past the wrap before the egress is released

  task automatic test_bank_wrap();
    int entered_at_request;
    bank_require_distinct("fixed", "tunnel_moved+swap");
    bank_line_rate(1'b0);
    bank_bring_up("fixed", "tunnel_moved+swap");
    tb_send_limit(-1);
    u_rx.enable = 1'b1;
    while (bank_lane_count < 65536 - BANK_WRAP_HOLD) @(posedge clk);
    u_tx.ready_mode = 3;
    while (bank_lane_count < 65536 - BANK_WRAP_REQUEST) @(posedge clk);
    bank_request_switch("switch across the ID wrap");
    entered_at_request = bank_lane_count;
    while (bank_lane_count < 65536 + BANK_WRAP_PAST) @(posedge clk);
    bank_status_expect_pending("switch across the ID wrap");
    u_tx.ready_mode = 0;
    bank_await_end("switch across the ID wrap");
    $display("ID wrap: switch requested after %0d windows, ended after %0d", entered_at_request, bank_lane_count);
    repeat (2000) @(posedge clk);
    bank_stop_traffic();
    bank_report();
    finish_test(1'b1);
  endtask

  // EDGES: SWITCH END BEHIND A HELD EGRESS
  // The last old-bank packet and two new-bank packets meet at pairing
  // together. Their returns are held and then released at once, and their
  // buffer packets are held until every return is taken, so one read beat
  // carries the three SOPs. The egress takes the old packet and is then held
  // with the new ones on it. The switch must end within the bound of the
  // old packet's last segment, seen as the rise of irq.
  localparam int BANK_END_WARM   = 40;     // old-bank frames sent whole before the last one
  localparam int BANK_END_TAIL   = 20;     // new-bank frames after the three
  localparam int BANK_END_SETTLE = 100;    // cycles for the returns to reach pairing
  localparam int BANK_END_HOLD   = 400;    // cycles the egress holds the new-bank packets
  localparam int BANK_END_WAIT   = 5000;

  int     bank_end_first;                  // sequence of the last old-bank packet
  bit     bank_end_armed;
  longint bank_end_irq;                    // first cycle irq is high after the request
  longint bank_end_finish;                 // cycle the last old-bank packet's EOP is taken
  longint bank_end_left;                   // cycle the last new-bank packet's EOP is taken
  int     bank_end_eops;
  longint bank_end_returns[3];
  longint bank_end_read;                   // cycle the buffer beat with the three SOPs is taken
  int     bank_end_beat_sops;
  int     bank_end_reads;                  // buffer beats taken that hold one of the three SOPs

  always @(posedge clk) begin
    int id;
    int sops;
    if (!rst_n) begin
      bank_end_eops = 0;
    end else if (bank_watch) begin
      if (tx_ready)
        for (int s = 0; s < SEGS; s++) begin
          if (!(tx_valid[s] && tx_eop[s])) continue;
          bank_end_eops++;
          if (bank_end_eops == bank_end_first + 1) bank_end_finish = cycle;
          if (bank_end_eops == bank_end_first + 3) bank_end_left = cycle;
        end
      if (rtn_valid[0] && rtn_ready)
        for (int k = 0; k < 2; k++) begin
          id = int'(rtn_meta[k*META_W +: ID_W]) - bank_end_first;
          if (rtn_valid[k] && id >= 0 && id < 3) bank_end_returns[id] = cycle;
        end
      if (|pbr_valid && pbr_ready) begin
        sops = 0;
        for (int s = 0; s < RD_SEGS; s++) begin
          id = int'(pbr_id[s*ID_W +: ID_W]) - bank_end_first;
          if (pbr_valid[s] && pbr_sop[s] && id >= 0 && id < 3) sops++;
        end
        if (sops > 0) begin
          bank_end_reads++;
          bank_end_read      = cycle;
          bank_end_beat_sops = sops;
        end
      end
      if (bank_end_armed && irq && bank_end_irq < 0) bank_end_irq = cycle;
    end
  end

  // Gives the egress one ready cycle, which takes the beat that waits there
  task automatic bank_end_take();
    while (!(|tx_valid)) @(posedge clk);
    @(negedge clk);
    u_tx.ready_mode = 0;
    @(negedge clk);
    u_tx.ready_mode = 3;
    repeat (2) @(posedge clk);
  endtask

  task automatic test_bank_switch_end();
    bit [31:0] status;
    longint    end_at;
    bit        old_bank;

    bank_end_first     = BANK_END_WARM;
    bank_end_armed     = 1'b0;
    bank_end_irq       = -1;
    bank_end_finish    = -1;
    bank_end_left      = -1;
    bank_end_returns   = '{-1, -1, -1};
    bank_end_read      = -1;
    bank_end_beat_sops = 0;
    bank_end_reads     = 0;
    if (tb_rx_pending() != BANK_END_WARM + 3 + BANK_END_TAIL)
      $fatal(1, "switch end: %0d packets in the scenario, expected %0d", tb_rx_pending(),
             BANK_END_WARM + 3 + BANK_END_TAIL);
    bank_require_distinct("fixed", "tunnel_moved+swap");
    u_mau.delay_min    = 2;
    u_mau.delay_max    = 4;
    u_mau.pair_percent = 100;
    u_pbuf.full_beats  = 1'b1;
    u_tx.ready_mode    = 0;
    bank_bring_up("fixed", "tunnel_moved+swap");
    reg_write(regs.reg_irq_enable, 32'(1) << BANK_IRQ_END);

    // OLD-BANK TRAFFIC
    tb_send_limit(BANK_END_WARM);
    u_rx.enable = 1'b1;
    while (u_tx.packets < BANK_END_WARM) @(posedge clk);
    repeat (50) @(posedge clk);
    if (tb_outstanding() != 0) fail("switch end: old-bank traffic still outstanding before the last packet");

    // LAST OLD-BANK PACKET, REQUEST, NEW-BANK PACKETS
    @(negedge clk);
    u_mau.stall_percent  = 100;
    u_pbuf.stall_percent = 100;
    u_tx.ready_mode      = 3;
    tb_send_limit(BANK_END_WARM + 1);
    while (bank_lane_count < BANK_END_WARM + 1 || u_mau.phvs < BANK_END_WARM + 1) @(posedge clk);
    reg_read(regs.reg_status, status);
    old_bank = status[1];
    bank_request_switch("switch end behind a held egress");
    @(posedge clk);
    if (bank_old_left != 1)
      fail($sformatf("switch end: %0d old-bank packets unfinished at the request, expected 1", bank_old_left));
    if (irq) fail("switch end: irq high at the request");
    bank_end_armed = 1'b1;
    tb_send_limit(BANK_END_WARM + 3);
    while (u_mau.phvs < BANK_END_WARM + 3 || u_pbuf.kept_packets < BANK_END_WARM + 3) @(posedge clk);
    for (int k = 0; k < 3; k++) begin
      if (!bank_of_id.exists(BANK_END_WARM + k) || bank_of_id[BANK_END_WARM + k] !== (k == 0 ? old_bank : !old_bank))
        fail($sformatf("switch end: packet %0d did not enter the lanes with the %s bank", BANK_END_WARM + k,
                       k == 0 ? "old" : "new"));
    end

    // RETURNS AT ONCE, THEN THE BUFFER
    @(negedge clk);
    u_mau.stall_percent = 0;
    while (u_mau.pending() != 0) @(posedge clk);
    repeat (BANK_END_SETTLE) @(posedge clk);
    bank_status(status, "switch end, returns taken");
    if (!status[2]) fail("switch end: the switch ended before the old-bank packet was read from the buffer");
    if (|tx_valid) fail("switch end: egress valid before the buffer packets were offered");
    @(negedge clk);
    u_pbuf.stall_percent = 0;
    while (bank_end_reads == 0) @(posedge clk);
    if (bank_end_reads != 1 || bank_end_beat_sops != 3)
      fail($sformatf("switch end: the three SOPs came in %0d buffer beats (%0d in the first), expected one",
                     bank_end_reads, bank_end_beat_sops));
    for (int k = 0; k < 3; k++)
      if (bank_end_returns[k] < 0 || bank_end_returns[k] >= bank_end_read)
        fail($sformatf("switch end: return of packet %0d taken at cycle %0d, buffer beat taken at %0d",
                       BANK_END_WARM + k, bank_end_returns[k], bank_end_read));

    // OLD PACKET OUT, NEW PACKETS HELD
    for (int i = 0; i < 8 && bank_end_finish < 0; i++) bank_end_take();
    if (bank_end_finish < 0) $fatal(1, "switch end: the last old-bank packet never left the egress");
    while (cycle <= bank_end_finish + BANK_END_BOUND + 1) @(posedge clk);
    if (!(|tx_valid) || bank_end_left >= 0) fail("switch end: no new-bank packet waits on the held egress");
    bank_status(status, "switch end, egress held");
    while (cycle < bank_end_finish + BANK_END_HOLD) @(posedge clk);
    if (!(|tx_valid) || bank_end_left >= 0) fail("switch end: the new-bank packets left the held egress");

    // RELEASE AND MEASURE
    @(negedge clk);
    u_tx.ready_mode = 0;
    while ((bank_end_irq < 0 || bank_end_left < 0) && cycle < bank_end_finish + BANK_END_WAIT) @(posedge clk);
    if (bank_end_irq < 0) $fatal(1, "switch end: no switch end interrupt by cycle %0d", cycle);
    end_at = bank_end_irq - 1;
    $display("switch end: old packet finished at cycle %0d, switch ended at %0d (%0d cycles), new packets left at %0d",
             bank_end_finish, end_at, end_at - bank_end_finish, bank_end_left);
    if (end_at < bank_end_finish)
      fail($sformatf("switch end: the switch ended at cycle %0d, before the old-bank packet finished at %0d", end_at,
                     bank_end_finish));
    if (end_at > bank_end_finish + BANK_END_BOUND)
      fail($sformatf("switch end: the switch ended %0d cycles after the old-bank packet finished, bound %0d",
                     end_at - bank_end_finish, BANK_END_BOUND));
    bank_await_end("switch end behind a held egress");

    tb_send_limit(-1);
    wait_done();
    bank_report();
    finish_test(1'b0);
  endtask

  task automatic bank_status_expect_pending(input string what);
    bit [31:0] status;
    bank_status(status, what);
    if (!status[2]) fail($sformatf("%s: no switch pending with old-bank packets held", what));
  endtask

  // BANK LOADING
  // Writes a whole bank from a named graph ("" for the test's own, "+swap"
  // for its program with swapped Ethernet addresses): every entry of every
  // stage, unused ones cleared when whole is set, the start entry, the
  // limits and the deparse program. The model takes the bank's contents from
  // then on.
  task automatic bank_load(input bit bank, input string graph, input bit whole);
    int addr;
    int data;
    if (tb_bank_load(graph, 0, int'(bank), int'(whole)) != 0) $fatal(1, "no bank contents for graph %s", graph);
    for (int i = 0; i < tb_cfg_count(LIST_BANK); i++) begin
      tb_cfg_get(LIST_BANK, i, addr, data);
      if (addr == regs.reg_dp_ctrl) continue;
      if (addr >= regs.reg_stage_base && addr < regs.reg_stage_base + 256) begin
        if (staged.exists(addr) && staged[addr] == data) continue;
        staged[addr] = data;
      end
      reg_write(16'(addr), data);
    end
  endtask

  // The test's graph is brought up in bank 1 and made active, and graph_b,
  // when named, is loaded whole into bank 0, which stays standby.
  task automatic bank_bring_up(input string graph_a, input string graph_b);
    configure();
    if (tb_bank_active() != 1) fail($sformatf("bank %0d active after bring-up", tb_bank_active()));
    if (graph_b != "") bank_load(1'b0, graph_b, 1'b1);
  endtask

  // The test's graph, with its TCAM word of bad parity, goes into both banks,
  // bank 0 is made active, and bank 1 is loaded whole with the good graph.
  task automatic bank_bring_up_parity();
    configure();
    bank_load(1'b0, "", 1'b1);
    bank_request_switch("bank 0 with bad parity");
    bank_await_end("bank 0 with bad parity");
    bank_load(1'b1, "fixed+swap", 1'b1);
  endtask

  task automatic bank_lose_return(input int seq);
    tb_bank_fault_at(seq, 1);
  endtask

  task automatic bank_flip_return(input int seq);
    tb_bank_fault_at(seq, 4);
  endtask

  task automatic bank_stage_spare();
    bit [15:0] addr;
    bit [31:0] data;
    for (int w = 0; w < ENTRY_WORDS; w++) begin
      addr = 16'(regs.reg_stage_base + 4 * w);
      data = tb_image_spare_word(BANK_SPARE_STATE, w);
      reg_write(addr, data);
      staged[addr] = data;
    end
  endtask

  // BANK TESTS
  task automatic test_bank();
    bank_watch = 1'b1;
    tb_image_stages(STAGES);
    case (test_name)
      "bank_switch_line64": test_bank_switch(1'b0);
      "bank_switch_mix":    test_bank_switch(1'b1);
      "bank_load_line64":   test_bank_load();
      "bank_c1":            test_bank_c1();
      "bank_c2":            test_bank_c2();
      "bank_c3":            test_bank_c3();
      "bank_hq":            test_bank_hq();
      "bank_returns":       test_bank_returns();
      "bank_regs":          test_bank_regs();
      "bank_reset":         test_bank_reset();
      "bank_wrap":          test_bank_wrap();
      "bank_switch_end":    test_bank_switch_end();
      default:              $fatal(1, "no bank test named %s", test_name);
    endcase
  endtask
