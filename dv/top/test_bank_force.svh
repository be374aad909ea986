  // FORCE WITH RETURNS IN THE HEADER ENGINES
  // Each scene runs old-bank traffic at line rate, returned a few cycles
  // after each PHV, requests a switch with the last old packets in the lanes
  // and forces its end so that the force takes effect while the last
  // old-bank returns are still in the header engines. The time of the
  // request against the last lane entry, the return delay and the force
  // time are swept over the scenes. Some scenes lose the returns of old
  // packets at the tail, and others end with groups of two to four copies.
  localparam int FORCE_SCENES     = 16;
  localparam int FORCE_PACKETS    = 30;     // packets of a scene
  localparam int FORCE_DELAY      = 64;     // request cycle to the earliest force
  localparam int FORCE_NEW        = 6;      // new-bank packets that close a scene
  localparam int FORCE_AFTER      = 120;    // new-bank packets after the last scene
  localparam int FORCE_POLLS      = 2000;
  localparam int FORCE_QUIET      = 100000; // cycles a scene may take to drain
  localparam int FORCE_TAIL       = 50;     // idle cycles after a drain
  localparam int FORCE_END_BOUND  = 64;
  localparam int FORCE_IRQ_END    = 6;
  localparam int FORCE_IRQ_MISMATCH = 1;
  localparam int FORCE_EITHER     = 8;      // tb_mc_expect figures
  localparam int FORCE_PAIRED     = 9;

  int     force_lane_count;
  longint force_accepts[$];              // return takes of the scene

  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < 2; k++)
        if (u_dut.lanes.lane[k].pkt === 1'b1) force_lane_count++;
      if (rtn_valid[0] === 1'b1 && rtn_ready === 1'b1) force_accepts.push_back(cycle);
    end
  end

  // Cycles from the last return taken before the effect to the effect
  function automatic longint force_gap(input longint effect);
    longint last;
    last = -1;
    foreach (force_accepts[i]) if (force_accepts[i] <= effect) last = force_accepts[i];
    return last < 0 ? -1 : effect - last;
  endfunction

  task automatic force_wait_lanes(input int count);
    while (force_lane_count < count) @(posedge clk);
  endtask

  task automatic force_scene(input int scene);
    bit [1:0]  resp;
    bit [31:0] status;
    bit [31:0] irq_status;
    int        first;
    int        lanes_before;
    int        entered;
    int        lead;
    int        force_at;
    int        polls;
    longint    request;
    longint    effect;
    longint    high_cycle;
    longint    low_cycle;
    bit [31:0] high_status;
    bit [31:0] low_status;
    string     what;

    what  = $sformatf("scene %0d", scene);
    first = tb_sent_count();
    lead  = scene % 4;
    if (scene % 3 == 0) force_at = 30 + (scene * 7) % 21;
    else force_at = FORCE_DELAY + (scene * 11) % 37;
    // A late force needs an old packet that can't finish without it, so the
    // last packet of such a scene has no return.
    if (force_at >= FORCE_DELAY || scene % 3 == 1) tb_mc_group_at(first + FORCE_PACKETS - 1, 0, 0);
    if (scene % 4 == 2) begin
      tb_mc_group_at(first + FORCE_PACKETS - 3, 0, 0);
      tb_mc_group_at(first + FORCE_PACKETS - 5, 0, 0);
    end
    if (scene % 4 == 3)
      for (int copies = 1; copies <= 3; copies++) tb_mc_group_at(first + FORCE_PACKETS - 1 - copies, copies, copies + 1);
    u_mau.delay_min = 1;
    u_mau.delay_max = 3 + scene % 4;

    // OLD-BANK TRAFFIC AND THE REQUEST
    lanes_before = force_lane_count;
    force_accepts.delete();
    send_more(FORCE_PACKETS);
    force_wait_lanes(lanes_before + FORCE_PACKETS - lead);
    repeat (lead == 0 ? (scene * 5) % 16 : 0) @(posedge clk);
    bank_ctrl(2'b01, resp);
    request = u_axi.write_taken;
    entered = force_lane_count - lanes_before;
    if (resp !== 2'd0) fail($sformatf("%s: switch request refused", what));

    // FORCE
    while (cycle < request + force_at) @(posedge clk);
    bank_ctrl(2'b10, resp);
    if (resp !== 2'd0) fail($sformatf("%s: force-complete refused", what));
    effect = u_axi.write_taken > request + FORCE_DELAY ? u_axi.write_taken : request + FORCE_DELAY;
    $display("%s: request at %0d with %0d of %0d packets in the lanes, force taken at %0d, in effect from %0d", what,
             request, entered, FORCE_PACKETS, u_axi.write_taken, effect);
    while (cycle <= effect) @(posedge clk);
    $display("%s: last return taken %0d cycles before the force took effect", what, force_gap(effect));

    // END OF THE SWITCH
    // A copy left open by the force settles only when the egress passes it,
    // so the reads around the end are judged again once new-bank copies
    // have left.
    polls = 0;
    high_cycle = -1;
    do begin
      reg_read(regs.reg_status, status);
      if (tb_bank_status(u_axi.read_taken, int'(status)) != 0) fail($sformatf("%s: STATUS %h", what, status));
      if (status[2]) begin
        high_cycle  = u_axi.read_taken;
        high_status = status;
      end
      if (++polls > FORCE_POLLS) $fatal(1, "%s: the switch never ended", what);
    end while (status[2]);
    low_cycle  = u_axi.read_taken;
    low_status = status;
    repeat (FORCE_END_BOUND + 1) @(posedge clk);
    reg_read(regs.reg_irq_status, irq_status);
    if (!irq_status[FORCE_IRQ_END]) fail($sformatf("%s: IRQ_STATUS %h without the switch end bit", what, irq_status));
    reg_write(regs.reg_irq_status, 32'h1 << FORCE_IRQ_END | 32'h1 << FORCE_IRQ_MISMATCH);

    // NEW-BANK PACKETS
    u_mau.delay_max = 3;
    send_more(FORCE_NEW);
    drain_traffic(what, FORCE_QUIET, FORCE_TAIL);
    if (high_cycle >= 0 && tb_bank_status(high_cycle, int'(high_status)) != 0)
      fail($sformatf("%s: STATUS %h read at %0d, judged again", what, high_status, high_cycle));
    if (tb_bank_status(low_cycle, int'(low_status)) != 0)
      fail($sformatf("%s: STATUS %h read at %0d, judged again", what, low_status, low_cycle));
    if (tb_bank_end_last() < 0 || tb_bank_end_last() > cycle + FORCE_QUIET)
      fail($sformatf("%s: the model has no end of the switch after new-bank traffic (%0d)", what, tb_bank_end_last()));
  endtask

  task automatic test_bank_force();
    longint either;
    longint paired;
    u_rx.pace_mode     = 0;
    u_mau.pair_percent = 75;
    u_tx.ready_mode    = 0;
    configure();
    load_bank("", 1);
    send_more(FORCE_PACKETS);
    drain_traffic("traffic before the switches", FORCE_QUIET, FORCE_TAIL);

    for (int scene = 0; scene < FORCE_SCENES; scene++) force_scene(scene);

    send_more(FORCE_AFTER);
    drain_traffic("traffic after the switches", FORCE_QUIET, FORCE_TAIL);
    either = tb_mc_expect(FORCE_EITHER);
    paired = tb_mc_expect(FORCE_PAIRED);
    $display("force with returns in the header engines: %0d copies open at a force, %0d paired, %0d discarded",
             either, paired, either - paired);
    if (either < FORCE_SCENES)
      fail($sformatf("%0d copies had their return taken close enough to a force to be open, over %0d scenes", either,
                     FORCE_SCENES));
    finish_test(1'b1);
  endtask
