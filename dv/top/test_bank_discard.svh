  // SWITCH END AFTER A DISCARDED LAST OFFER
  // Packet P is the last packet of the old bank. One of its copies waits on
  // the held egress while its last offer waits at pairing with no return,
  // because match-action loses the last returns of its group. The switch is
  // requested, and the offer is then discarded either by the return of a
  // new-bank packet Q or by force-complete. P finishes at that discard, so
  // the switch must end within the bound of it while the egress still
  // holds the earlier copy. The discard is seen at the ports as the rise of
  // irq with only the mismatch interrupt enabled, or, when several offers
  // of P are discarded, as MAU_MISMATCH counting all of them.
  localparam int DISCARD_SCENES       = 18;
  localparam int DISCARD_WARM         = 3;      // old-bank packets sent whole before P
  localparam int DISCARD_NEW          = 2;      // new-bank packets closing a forced scene
  localparam int DISCARD_AFTER        = 40;     // new-bank packets after the last scene
  localparam int DISCARD_END_BOUND    = 64;
  localparam int DISCARD_FORCE_DELAY  = 64;
  localparam int DISCARD_WAIT         = 4000;   // cycles a step of a scene may take
  localparam int DISCARD_TAIL         = 20;     // idle cycles after a drain
  localparam int DISCARD_IRQ_MISMATCH = 1;
  localparam int DISCARD_IRQ_END      = 6;
  localparam int DISCARD_CNT_MISMATCH = 13;
  localparam int DISCARD_LEADS[3]     = '{0, 23, 61};  // cycles from the scene to the request
  localparam int DISCARD_NEXT[3]      = '{3, 7, 11};   // cycles from the request to sending Q

  import "DPI-C" function int tb_bank_finish_seen(input int unsigned id, input longint cycle);

  bit            discard_armed;
  bit [ID_W-1:0] discard_id;             // P
  bit [ID_W-1:0] discard_next_id;        // Q
  int            discard_returns;        // returns of P taken
  int            discard_offers;         // offers of P whose SOP was taken
  longint        discard_last_take;      // SOP take of P's last offer
  longint        discard_next_accept;    // Q's return taken
  int            discard_next_bank;      // bank Q entered the lanes with, -1 before
  longint        discard_irq;            // first cycle with irq high
  int            discard_length;         // P's bytes on the receive bus
  bit            discard_open;
  int            discard_lengths[int];   // scenes of each length of P

  always @(posedge clk) begin
    if (rst_n && discard_armed) begin
      // RECEIVE BUS
      for (int s = 0; s < SEGS; s++) begin
        if (rx_valid[s] !== 1'b1) continue;
        if (rx_sop[s] && rx_id[s*ID_W +: ID_W] == discard_id) begin
          discard_open   = 1'b1;
          discard_length = 0;
        end
        if (discard_open) discard_length += rx_eop[s] ? int'(rx_bytes[s*SEG_CNT_W +: SEG_CNT_W]) : SEG_BYTES;
        if (rx_eop[s]) discard_open = 1'b0;
      end

      // LANES, RETURNS AND OFFERS
      for (int k = 0; k < 2; k++)
        if (u_dut.lanes.lane[k].pkt === 1'b1 && u_dut.lanes.lane[k].meta.id == discard_next_id)
          discard_next_bank = int'(u_dut.lanes.lane[k].bank);
      if (rtn_valid[0] && rtn_ready)
        for (int k = 0; k < 2; k++) begin
          if (!rtn_valid[k]) continue;
          if (rtn_meta[k*META_W +: ID_W] == discard_id) discard_returns++;
          if (rtn_meta[k*META_W +: ID_W] == discard_next_id && discard_next_accept < 0) discard_next_accept = cycle;
        end
      if (pbr_ready)
        for (int s = 0; s < RD_SEGS; s++) begin
          if (!(pbr_valid[s] && pbr_sop[s] && pbr_id[s*ID_W +: ID_W] == discard_id)) continue;
          discard_offers++;
          if (pbr_last[s]) discard_last_take = cycle;
        end

      if (irq === 1'b1 && discard_irq < 0) discard_irq = cycle;
    end
  end

  task automatic discard_scene(input int scene);
    bit        forced;
    int        copies;
    int        returns;
    int        discards;
    int        first;
    int        lead;
    int        sent_before;
    bit [1:0]  resp;
    bit [31:0] status;
    bit [31:0] irq_status;
    bit [31:0] count_base;
    bit [31:0] count;
    bit        old_bank;
    longint    start;
    longint    request;
    longint    effect;
    longint    finished_by;
    longint    deadline;
    longint    low_cycle;
    longint    final_cycle;
    longint    model_last;
    string     what;

    forced = scene % 2;
    case ((scene / 2) % 3)
      0: begin copies = 1; returns = 1; end
      1: begin copies = 3; returns = 3; end
      default: begin copies = 3; returns = 1; end
    endcase
    discards = copies + 1 - returns;
    lead     = DISCARD_LEADS[scene / 6];
    what     = $sformatf("scene %0d (%s, %0d copies, %0d returns)", scene, forced ? "force" : "resync", copies + 1,
                         returns);

    // OLD-BANK TRAFFIC
    u_tx.ready_mode = 0;
    send_more(DISCARD_WARM);
    drain_traffic(what, DISCARD_WAIT, DISCARD_TAIL);
    reg_write(regs.reg_irq_status, 32'h7F);
    reg_write(regs.reg_irq_enable, 32'(1) << DISCARD_IRQ_MISMATCH);
    reg_read(regs.reg_count_base + 16'(4 * DISCARD_CNT_MISMATCH), count_base);
    reg_read(regs.reg_status, status);
    old_bank = status[1];
    if (status[2]) fail($sformatf("%s: STATUS %h shows a switch pending before the request", what, status));
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail($sformatf("%s: irq high after IRQ_STATUS was cleared", what));

    // PACKET P ON THE HELD EGRESS
    first = tb_sent_count();
    tb_mc_group_at(first, copies, returns);
    discard_id          = ID_W'(first);
    discard_next_id     = ID_W'(first + 1);
    discard_returns     = 0;
    discard_offers      = 0;
    discard_last_take   = -1;
    discard_next_accept = -1;
    discard_next_bank   = -1;
    discard_irq         = -1;
    discard_length      = 0;
    discard_open        = 1'b0;
    discard_armed       = 1'b1;
    sent_before         = u_tx.packets;
    @(negedge clk);
    u_tx.ready_mode = 3;
    send_more(1);
    // The first offer without a return must wait at pairing. Later offers
    // of P may still wait on the read port.
    start = cycle;
    while (!(discard_returns == returns && discard_offers > returns && |tx_valid) && cycle < start + DISCARD_WAIT)
      @(posedge clk);
    if (discard_returns != returns || discard_offers <= returns || !(|tx_valid))
      $fatal(1, "%s: the scene did not arise, %0d returns and %0d offers of P taken, tx_valid %b", what,
             discard_returns, discard_offers, tx_valid);
    discard_lengths[discard_length]++;

    // REQUEST, THEN THE DISCARD
    repeat (lead) @(posedge clk);
    if (irq !== 1'b0 || discard_irq >= 0) fail($sformatf("%s: irq rose before the switch request", what));
    bank_ctrl(2'b01, resp);
    request = u_axi.write_taken;
    if (resp !== 2'd0) fail($sformatf("%s: switch request refused", what));
    effect = -1;
    if (forced) begin
      bank_ctrl(2'b10, resp);
      if (resp !== 2'd0) fail($sformatf("%s: force-complete refused", what));
      effect = u_axi.write_taken > request + DISCARD_FORCE_DELAY ? u_axi.write_taken : request + DISCARD_FORCE_DELAY;
    end else begin
      while (cycle < request + DISCARD_NEXT[scene / 6]) @(posedge clk);
      send_more(1);
    end
    reg_read(regs.reg_status, status);
    if (tb_bank_status(u_axi.read_taken, int'(status)) != 0) fail($sformatf("%s: STATUS %h", what, status));
    if (!status[2]) fail($sformatf("%s: STATUS %h shows no switch pending while P waits", what, status));
    reg_read(regs.reg_irq_status, irq_status);
    if (irq_status[DISCARD_IRQ_END]) fail($sformatf("%s: IRQ_STATUS %h shows the end while P waits", what, irq_status));

    // A discard in cycle c sets IRQ_STATUS in cycle c at the earliest, and
    // irq follows the register a cycle later, so irq is high from c + 2.
    start = cycle;
    while (discard_irq < 0 && cycle < start + DISCARD_WAIT) @(posedge clk);
    if (discard_irq < 0) $fatal(1, "%s: no mismatch interrupt within %0d cycles", what, DISCARD_WAIT);
    if (forced && discard_irq < effect + 2)
      fail($sformatf("%s: irq rose at cycle %0d, before a discard of the force taking effect at %0d", what,
                     discard_irq, effect));
    if (!forced) begin
      if (discard_next_bank < 0 || discard_next_bank == int'(old_bank))
        fail($sformatf("%s: Q entered the lanes with bank %0d, the old bank is %0d", what, discard_next_bank,
                       old_bank));
      if (discard_next_accept < 0 || discard_irq < discard_next_accept + 2)
        fail($sformatf("%s: irq rose at cycle %0d, Q's return taken at %0d", what, discard_irq,
                       discard_next_accept));
    end

    // LAST DISCARD SEEN AT THE PORTS
    // irq is high from cycle I, so IRQ_STATUS bit 1 was set by cycle I - 1
    // and the discard came no later. With several offers discarded, irq
    // shows only the first, and the last came before the cycle in which a
    // MAU_MISMATCH read counting all of them was taken.
    finished_by = discard_irq - 1;
    if (discards > 1) begin
      do begin
        reg_read(regs.reg_count_base + 16'(4 * DISCARD_CNT_MISMATCH), count);
        if (cycle > discard_irq + DISCARD_WAIT) $fatal(1, "%s: MAU_MISMATCH stays at %0d", what, count - count_base);
      end while (count - count_base < discards);
      finished_by = u_axi.read_taken - 1;
      if (count - count_base != discards)
        fail($sformatf("%s: MAU_MISMATCH moved by %0d, expected %0d", what, count - count_base, discards));
    end

    if (tb_bank_finish_seen(int'(discard_id), finished_by) != 0)
      fail($sformatf("%s: P's finish by cycle %0d, as the ports show it, against the model", what, finished_by));

    // END OF THE SWITCH, EGRESS HELD
    // P finished in cycle finished_by or earlier, after every older packet
    // had left. The end must reach STATUS and IRQ_STATUS by cycle
    // finished_by + 64, and a read returns the value from before the
    // updates of its own cycle, so a read taken in cycle finished_by + 65
    // or later must see bit 2 low (irq rise + 64 with irq alone).
    deadline  = finished_by + DISCARD_END_BOUND + 1;
    low_cycle = -1;
    do begin
      reg_read(regs.reg_status, status);
      if (tb_bank_status(u_axi.read_taken, int'(status)) != 0)
        fail($sformatf("%s: STATUS %h at cycle %0d against the model", what, status, u_axi.read_taken));
      if (!status[2] && low_cycle < 0) low_cycle = u_axi.read_taken;
    end while (u_axi.read_taken < deadline);
    final_cycle = u_axi.read_taken;
    if (status[2])
      fail($sformatf("%s: STATUS %h read at cycle %0d, %0d cycles after irq rose at %0d: the switch is still pending",
                     what, status, final_cycle, final_cycle - discard_irq, discard_irq));
    reg_read(regs.reg_irq_status, irq_status);
    if (!irq_status[DISCARD_IRQ_END] || !irq_status[DISCARD_IRQ_MISMATCH])
      fail($sformatf("%s: IRQ_STATUS %h read at cycle %0d, %0d cycles after irq rose", what, irq_status,
                     u_axi.read_taken, u_axi.read_taken - discard_irq));
    if (!(|tx_valid) || tx_ready !== 1'b0 || u_tx.packets != sent_before)
      $fatal(1, "%s: the earlier copy of P no longer waits on the held egress", what);
    model_last = tb_bank_end_last();
    if (model_last < 0 || model_last >= final_cycle)
      fail($sformatf("%s: the model's end of the switch (%0d) does not judge the read at cycle %0d", what, model_last,
                     final_cycle));
    $display("%s: P of %0d bytes, last offer taken at %0d, request at %0d, %s %0d", what, discard_length,
             discard_last_take, request, forced ? "force in effect from" : "Q's return taken at",
             forced ? effect : discard_next_accept);
    $display("%s: irq at %0d, last discard by %0d, STATUS low from %0d, %h at %0d", what, discard_irq, finished_by,
             low_cycle, status, final_cycle);

    // RELEASE
    @(negedge clk);
    u_tx.ready_mode = 0;
    drain_traffic(what, DISCARD_WAIT, DISCARD_TAIL);
    if (discard_offers != copies + 1 || discard_last_take < 0)
      fail($sformatf("%s: %0d offers of P taken, expected %0d with the last", what, discard_offers, copies + 1));
    if (u_tx.packets - sent_before != returns + (forced ? 0 : 1))
      fail($sformatf("%s: %0d copies left the egress, expected %0d", what, u_tx.packets - sent_before,
                     returns + (forced ? 0 : 1)));
    if (tb_bank_status(final_cycle, int'(status)) != 0)
      fail($sformatf("%s: STATUS %h read at %0d, judged again", what, status, final_cycle));
    if (forced) begin
      send_more(DISCARD_NEW);
      drain_traffic(what, DISCARD_WAIT, DISCARD_TAIL);
    end
    discard_armed = 1'b0;
    reg_write(regs.reg_irq_status, 32'h7F);
  endtask

  task automatic test_bank_discard();
    u_rx.pace_mode     = 0;
    u_mau.delay_min    = 2;
    u_mau.delay_max    = 12;
    u_mau.pair_percent = 75;
    u_tx.ready_mode    = 0;
    configure();
    load_bank("");

    for (int scene = 0; scene < DISCARD_SCENES; scene++) discard_scene(scene);

    send_more(DISCARD_AFTER);
    drain_traffic("traffic after the scenes", DISCARD_WAIT, DISCARD_TAIL);
    $display("lengths of P: %0d distinct over %0d scenes", discard_lengths.num(), DISCARD_SCENES);
    if (discard_lengths.num() < 2) fail("every scene had P of one length");
    finish_test(1'b0);
  endtask
