// Random and directed lane traffic against the lane model, for one stage count.
module lane_bench
  import ppu_pkg::*;
  import lane_model_pkg::*;
#(
    parameter int NSTAGES = 12
) ();

  localparam int LATENCY = 4 * NSTAGES + 4;
  localparam int WATCHDOG = 400000;
  localparam int NSTATES = 4;

  typedef struct {
    int       entry;
    logic     pkt;
    logic     slot;
    lane_in_t in;
    result_t  r;
    slot_t    slot_out;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  ppu_lane_if lanes ();
  ppu_lane_out_if lane_out ();
  ppu_evt_if evt ();

  ppu_parser #(
      .STAGES(NSTAGES)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .lanes   (lanes.dst),
      .lane_out(lane_out.src),
      .evt     (evt.lane)
  );

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  lane_model model = new(NSTAGES);
  expect_t   pending              [2][$];
  int        errors = 0;
  int checked_pkts = 0, checked_slots = 0;
  int latency_seen = -1;
  int events_seen = 0;
  int last_slot = -100;
  int next_id = 0;

  // coverage of the rules, printed at the end
  int cov_code          [         6] [ppu_pkg::STAGES + 1];
  int cov_mode          [         4];
  int cov_seen          [COV_POINTS];
  int cov_bank_pkts     [     BANKS];
  int cov_bank_differs = 0, cov_mixed_cycles = 0, cov_other_commit = 0;
  int fault_bank = -1;  // bank with a planted fault, while its packets are counted
  int cov_fault_hits = 0, cov_fault_clean = 0, fault_events = 0;
  int cov_edge256 = 0, cov_edge255 = 0, cov_res = 0, cov_near_slot = 0, cov_readback = 0;

  // TABLE CONTENTS
  function automatic int pick_small(input int limit);
    return ($urandom_range(0, 3) != 0) ? $urandom_range(0, 15) : $urandom_range(0, limit);
  endfunction

  function automatic kctl_t rand_kctl();
    kctl_t k;
    for (int i = 0; i < KBYTES; i++) k.byte_sel[i] = KSEL_W'(pick_small(63));
    k.byte_use = 8'($urandom);
    for (int i = 0; i < IBFLY_CTL_W / 32; i++) k.ibfly[32*i+:32] = $urandom;
    k.len_byte = KSEL_W'(pick_small(63));
    k.len_shift = 3'($urandom_range(0, 7));
    k.len_width = ($urandom_range(0, 9) == 0) ? 4'($urandom_range(0, 15)) :
        4'($urandom_range(0, 5));
    return k;
  endfunction

  function automatic tcam_word_t rand_tcam(input int index);
    tcam_word_t t;
    logic [KEY_W-1:0] key_mask;
    key_mask = '0;
    if (index < 24) begin
      repeat ($urandom_range(1, 5)) key_mask[$urandom_range(0, 15)] = 1'b1;
    end
    t.value = {8'(index < 24 ? $urandom_range(0, NSTATES - 1) : index % NSTATES), 32'($urandom)};
    t.mask = {8'hFF, key_mask};
    t.valid = (index < 24) ?
        ($urandom_range(0, 9) < 6) : (index < 28 && $urandom_range(0, 19) != 0);
    return t;
  endfunction

  function automatic sact_body_t rand_sact(input int stage);
    sact_body_t a;
    int pick;
    pick = $urandom_range(0, 9);
    a.len_mode = (pick < 5) ? LEN_FIXED : (pick < 7) ? LEN_X1 : (pick < 9) ? LEN_X4 : LEN_X8;
    a.len_const = ($urandom_range(0, 19) == 0) ? 9'($urandom_range(0, 511)) :
        9'($urandom_range(0, 24));
    a.round4 = 1'($urandom);
    a.next_state = 8'($urandom_range(0, NSTATES - 1));
    a.accept = (stage == NSTAGES - 1) ? ($urandom_range(0, 1) == 0) : ($urandom_range(0, 15) == 0);
    pick = $urandom_range(0, 19);
    a.stack_op = (pick < 4) ? STK_VLAN : (pick < 7) ? STK_MPLS : STK_NONE;
    a.mark_en = ($urandom_range(0, 6) == 0);
    a.mark_const = 8'(pick_small(255));
    return a;
  endfunction

  function automatic wact_body_t rand_wact();
    wact_body_t w;
    w.next_kctl = rand_kctl();
    for (int i = 0; i < XBENES_CTL_W / 32; i++) w.xctl.benes[32*i+:32] = $urandom;
    w.xctl.slice        = 4'($urandom);
    w.xctl.byte_mask    = $urandom;
    w.xctl.stack_sel    = stack_op_e'($urandom_range(0, 2));
    w.xctl.stack_stride = 4'($urandom);
    w.xctl.const_mask   = 4'($urandom);
    w.xctl.const_pos    = 5'($urandom);
    w.xctl.const_val    = $urandom;
    // Constants past slice byte 31 are left out, because wrapping them is not settled.
    for (int k = 0; k < 4; k++) begin
      if (int'(w.xctl.const_pos) + k >= SLICE_BYTES) w.xctl.const_mask[k] = 1'b0;
    end
    w.hv_en     = 1'($urandom);
    w.hv_idx    = 6'($urandom);
    w.csum_kind = ($urandom_range(0, 1) == 0) ? CK_NONE : csum_kind_e'($urandom_range(1, 8));
    w.v4_verify = ($urandom_range(0, 19) == 0);
    return w;
  endfunction

  function automatic slot_t blank_slot();
    slot_t s;
    for (int i = 0; i < (SLOT_W + 31) / 32; i++) s[32*i+:32] = $urandom;
    s.bad_parity = 1'b0;
    return s;
  endfunction

  function automatic slot_t entry_commit(input int stage, input int index, input logic [2:0] parts,
                                         input logic bad, input int bank);
    slot_t s;
    s = blank_slot();
    s.bank  = 1'(bank);
    s.op    = SLOT_COMMIT;
    s.tbl   = TBL_ENTRY;
    s.stage = STAGE_W'(stage);
    s.index = IDX_W'(index);
    s.parts = parts;
    s.bad_parity = bad;
    s.tcam.word = rand_tcam(index);
    s.sact.body = rand_sact(stage);
    s.wact.body = rand_wact();
    return s;
  endfunction

  // LANE DRIVE
  task automatic idle();
    lanes.lane = '0;
  endtask

  function automatic lane_in_t rand_window(output byte_t win[WIN_BYTES], output int wlen);
    lane_in_t l;
    int pick;
    logic garbage;
    pick = $urandom_range(0, 9);
    wlen = (pick < 2) ?
        256 : (pick < 3) ? 255 : (pick < 4) ? $urandom_range(1, 20) : $urandom_range(21, 256);
    garbage = 1'($urandom);
    for (int b = 0; b < WIN_BYTES; b++) begin
      win[b] = (b < wlen || garbage) ? 8'($urandom) : 8'h00;
      l.data[8*b+:8] = win[b];
    end
    l.meta.id    = 16'(next_id++);
    l.meta.port  = 8'($urandom);
    l.meta.ts    = {$urandom, $urandom};
    l.meta.wlen  = WLEN_W'(wlen);
    l.meta.trunc = (wlen == 256) && 1'($urandom);
    l.pkt  = 1'b1;
    l.slot = 1'b0;
    if (wlen == 256) cov_edge256++;
    if (wlen == 255) cov_edge255++;
    return l;
  endfunction

  // Bank of the packets sent: 0 or 1 for that bank alone, 2 for a random
  // bank each cycle, the two lanes now and then on different banks.
  int traffic_bank = 2;
  int lane_banks[2];

  function automatic void pick_banks();
    if (traffic_bank < BANKS) begin
      lane_banks = '{traffic_bank, traffic_bank};
    end else begin
      lane_banks[0] = $urandom_range(0, 1);
      lane_banks[1] = ($urandom_range(0, 3) == 0) ? 1 - lane_banks[0] : lane_banks[0];
    end
  endfunction

  // Sends one packet on lane 0 and, when asked, another on lane 1.
  task automatic send_packets(input logic both);
    pick_banks();
    if (both && lane_banks[0] != lane_banks[1]) cov_mixed_cycles++;
    for (int lane = 0; lane < 2; lane++) begin
      expect_t e;
      byte_t   win   [WIN_BYTES];
      int      wlen;
      result_t other;
      if (lane == 1 && !both) begin
        lanes.lane[1] = '0;
        continue;
      end
      e.in      = rand_window(win, wlen);
      e.in.bank = 1'(lane_banks[lane]);
      e.entry   = cycle;
      e.pkt     = 1'b1;
      e.slot    = 1'b0;
      e.r       = model.parse(win, wlen, lane_banks[lane]);
      model.new_bad += e.r.wact_reads;
      cov_bank_pkts[lane_banks[lane]]++;
      // A sample is parsed by the other bank as well, to show that the
      // banks give different results.
      if ($urandom_range(0, 15) == 0) begin
        model.unknown_read = 1'b0;
        other = model.parse(win, wlen, 1 - lane_banks[lane], 1'b1);
        if (!model.unknown_read && (other.code != e.r.code || other.stop_stage != e.r.stop_stage ||
            other.pay_off != e.r.pay_off || other.res[0] != e.r.res[0])) begin
          cov_bank_differs++;
        end
      end
      if (cycle - last_slot <= 2) cov_near_slot++;
      lanes.lane[lane] = e.in;
      pending[lane].push_back(e);
    end
  endtask

  task automatic send_slot(input slot_t s);
    expect_t  e;
    lane_in_t l;
    l = '0;
    l.data[SLOT_W-1:0] = s;
    l.slot = 1'b1;
    e.in    = l;
    e.entry = cycle;
    e.pkt   = 1'b0;
    e.slot  = 1'b1;
    e.slot_out = model.slot(s);
    if (s.op == SLOT_READBACK) cov_readback++;
    if (s.op == SLOT_COMMIT && traffic_bank < BANKS && s.bank != traffic_bank) cov_other_commit++;
    lanes.lane[0] = l;
    lanes.lane[1] = l;
    pending[0].push_back(e);
    e.slot_out = s;
    pending[1].push_back(e);
    last_slot = cycle;
  endtask

  // One cycle of traffic: a slot when one is due and the gap allows it,
  // otherwise packets at the given load.
  task automatic step(input int load, ref slot_t queue[$]);
    @(negedge clk);
    check_outputs();
    if (queue.size() != 0 && cycle - last_slot >= SLOT_GAP) begin
      send_slot(queue.pop_front());
    end else if ($urandom_range(0, 99) < load) begin
      send_packets($urandom_range(0, 3) != 0);
    end else begin
      idle();
    end
  endtask

  // OUTPUT CHECK
  task automatic check_outputs();
    for (int lane = 0; lane < 2; lane++) begin
      lane_out_t o;
      o = lane_out.lane[lane];
      if (pending[lane].size() != 0 && cycle - pending[lane][0].entry == LATENCY) begin
        expect_t e;
        e = pending[lane].pop_front();
        if (o.pkt !== e.pkt || o.slot !== e.slot) begin
          $error("lane %0d entry %0d: pkt/slot %b%b, expected %b%b", lane, e.entry, o.pkt, o.slot,
                 e.pkt, e.slot);
          errors++;
          continue;
        end
        if (latency_seen < 0) latency_seen = cycle - e.entry;
        if (e.slot) begin
          checked_slots++;
          if (o.data !== {{(WIN_W - SLOT_W) {1'b0}}, e.slot_out}) begin
            $error("lane %0d entry %0d: slot data differs", lane, e.entry);
            errors++;
          end
          check_no_result(lane, o);
        end else begin
          checked_pkts++;
          check_packet(lane, o, e);
        end
      end else if (o.pkt !== 1'b0 || o.slot !== 1'b0) begin
        $error("lane %0d cycle %0d: unexpected output pkt %b slot %b", lane, cycle, o.pkt, o.slot);
        errors++;
      end else begin
        check_no_result(lane, o);
      end
    end
    events_seen += evt.tbl_parity;
  endtask

  // A cycle without a packet writes nothing into the PHV
  task automatic check_no_result(input int lane, input lane_out_t o);
    for (int s = 0; s < ppu_pkg::STAGES; s++) begin
      if (o.res[s].valid !== 1'b0) begin
        $error("lane %0d cycle %0d: stage %0d result valid %b without a packet", lane, cycle, s,
               o.res[s].valid);
        errors++;
        break;
      end
    end
  endtask

  task automatic check_packet(input int lane, input lane_out_t o, input expect_t e);
    string where;
    where = $sformatf("lane %0d id %0d", lane, e.in.meta.id);
    if (o.meta !== e.in.meta || o.data !== e.in.data || o.bank !== e.in.bank) begin
      $error("%s: window, meta or bank differs", where);
      errors++;
    end
    if (o.err_code !== e.r.code || o.err_flags !== e.r.flags || o.stop_stage !== STAGE_W'(e.r.stop_stage) ||
        o.pay_off !== OFF_W'(e.r.pay_off)) begin
      $error("%s: code %0d flags %b stop %0d pay %0d, expected code %0d flags %b stop %0d pay %0d",
             where, o.err_code, o.err_flags, o.stop_stage, o.pay_off, e.r.code, e.r.flags,
             e.r.stop_stage, e.r.pay_off);
      errors++;
    end
    if (o.csum !== e.r.csum) begin
      $error("%s: checksum state %h, expected %h", where, o.csum, e.r.csum);
      errors++;
    end
    for (int s = 0; s < ppu_pkg::STAGES; s++) begin
      xres_t got, want;
      got  = o.res[s];
      want = e.r.res[s];
      if (got.valid !== want.valid) begin
        $error("%s: res[%0d].valid %b, expected %b", where, s, got.valid, want.valid);
        errors++;
      end else if (want.valid) begin
        logic bad;
        cov_res++;
        bad = got.slice !== want.slice || got.mask !== want.mask || got.hv_en !== want.hv_en ||
              (want.hv_en && got.hv_idx !== want.hv_idx);
        for (int b = 0; b < SLICE_BYTES; b++) begin
          if (want.mask[b] && got.data[8*b+:8] !== want.data[8*b+:8]) bad = 1'b1;
        end
        if (bad) begin
          $error(
              "%s: res[%0d] slice %0d mask %h hv %b/%0d data %h, expected slice %0d mask %h hv %b/%0d data %h",
              where, s, got.slice, got.mask, got.hv_en, got.hv_idx, got.data, want.slice,
              want.mask, want.hv_en, want.hv_idx, want.data);
          errors++;
        end
      end
    end
    if (fault_bank >= 0) begin
      logic stopped;
      stopped = o.err_code === ERR_PARITY && o.stop_stage === '0;
      if (e.in.bank == fault_bank && stopped) cov_fault_hits++;
      if (e.in.bank != fault_bank && !stopped) cov_fault_clean++;
    end
    cov_code[e.r.code][e.r.stop_stage]++;
    for (int i = 0; i < COV_POINTS; i++) cov_seen[i] += e.r.seen[i];
  endtask

  // TABLE LOADS
  slot_t slots[$];

  function automatic void queue_graph(input int bank, input int stages = NSTAGES);
    slot_t s;
    s = blank_slot();
    s.bank = 1'(bank);
    s.op = SLOT_COMMIT;
    s.tbl = TBL_LIMITS;
    s.limits.vlan = 4'($urandom_range(0, 3));
    s.limits.mpls = 4'($urandom_range(0, 3));
    slots.push_back(s);
    s = blank_slot();
    s.bank = 1'(bank);
    s.op = SLOT_COMMIT;
    s.tbl = TBL_START;
    s.start.state = 8'($urandom_range(0, NSTATES - 1));
    s.start.kctl = rand_kctl();
    slots.push_back(s);
    for (int stage = 0; stage < stages; stage++) begin
      for (int index = 0; index < 28; index++) begin
        slots.push_back(entry_commit(stage, index, 3'b111, 1'b0, bank));
      end
    end
  endfunction

  function automatic slot_t rand_slot(input int bank);
    slot_t s;
    int pick, stage, index;
    pick  = $urandom_range(0, 19);
    stage = $urandom_range(0, NSTAGES - 1);
    index = $urandom_range(0, ENTRIES - 1);
    if (pick < 8) begin
      logic [2:0] parts;
      parts = 3'($urandom_range(1, 7));
      if (!model.wact_known[bank][stage][index]) parts = 3'b111;
      s = entry_commit(stage, index, parts, $urandom_range(0, 11) == 0, bank);
      // a bad wide action behind a good TCAM word and short action
      if ($urandom_range(0, 11) == 0) begin
        index = $urandom_range(24, 27);
        s = entry_commit(stage, index, 3'b100, 1'b1, bank);
      end
    end else if (pick < 14) begin
      s = blank_slot();
      s.bank  = 1'(bank);
      s.op    = SLOT_READBACK;
      s.tbl   = TBL_ENTRY;
      s.stage = STAGE_W'(stage);
      s.index = IDX_W'(index);
      s.parts = 3'($urandom_range(1, 7));
      if (!model.wact_known[bank][stage][index]) s.parts[PART_WACT] = 1'b0;
      if (s.parts == 3'b000) s.parts = 3'b001;
    end else if (pick < 16) begin
      s = blank_slot();
      s.bank = 1'(bank);
      s.op = $urandom_range(0, 1) ? SLOT_COMMIT : SLOT_READBACK;
      s.tbl = TBL_START;
      s.start.state = 8'($urandom_range(0, NSTATES - 1));
      s.start.kctl = rand_kctl();
    end else begin
      s = blank_slot();
      s.bank  = 1'(bank);
      s.op    = $urandom_range(0, 1) ? SLOT_COMMIT : SLOT_READBACK;
      s.tbl   = TBL_LIMITS;
      s.stage = STAGE_W'(stage);
      s.limits.vlan = 4'($urandom_range(0, 4));
      s.limits.mpls = 4'($urandom_range(0, 4));
    end
    return s;
  endfunction

  // RUN
  // Bank of random slots: 0 or 1 for that bank alone, 2 for a random one
  int slot_bank = 2;

  task automatic run_traffic(input int cycles, input int load, input int slot_rate);
    repeat (cycles) begin
      if (slots.size() == 0 && $urandom_range(0, 99) < slot_rate) begin
        slots.push_back(rand_slot((slot_bank < BANKS) ? slot_bank : $urandom_range(0, 1)));
      end
      step(load, slots);
    end
  endtask

  task automatic drain();
    slot_t none[$];
    repeat (LATENCY + 4) step(0, none);
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    idle();
    repeat (cycles) @(negedge clk);
    pending[0].delete();
    pending[1].delete();
    model.reset();
    model.new_bad = 0;
    events_seen   = 0;
    slots.delete();
    rst_n = 1'b1;
  endtask

  // Loads both banks with different graphs under traffic of both banks.
  task automatic load_banks();
    traffic_bank = 2;
    queue_graph(0);
    queue_graph(1);
    while (slots.size() != 0) step(20, slots);
  endtask

  // Reloads the limits, start entry and first stage of one bank while
  // packets of the other bank alone run.
  task automatic reload_under_other(input int bank);
    traffic_bank = 1 - bank;
    queue_graph(bank, 1);
    while (slots.size() != 0) step(60, slots);
    traffic_bank = 2;
  endtask

  // PARITY IN ONE BANK
  // A bad part at entry 0 of stage 0 is covered by every lookup there, so
  // every packet of the faulty bank stops with parity at stage 0, and the
  // other bank's packets must not.
  int event_bank, event_stage, event_index;
  par_table_e event_table;

  always @(negedge clk) begin
    if (rst_n && evt.tbl_parity != 0) begin
      event_bank  = evt.par_bank;
      event_stage = evt.par_stage;
      event_table = evt.par_table;
      event_index = evt.par_index;
      fault_events++;
    end
  end

  task automatic fault_in_bank(input int bank, input int part);
    slot_t s;
    slot_t none[$];
    logic [2:0] parts;
    logic was_bad;
    parts   = 3'(1 << part);
    was_bad = (part == PART_TCAM) ? model.tcam_bad[bank][0][0] : model.sact_bad[bank][0][0];
    drain();
    fault_events = 0;
    s = entry_commit(0, 0, parts, 1'b1, bank);
    s.tcam.word.valid = 1'b1;
    slots.push_back(s);
    while (slots.size() != 0) step(0, slots);
    repeat (LATENCY) step(0, none);
    if (!was_bad && (fault_events != 1 || event_bank != bank || event_stage != 0 ||
                     event_table != ((part == PART_TCAM) ? PT_TCAM : PT_SACT) || event_index != 0)) begin
      $error(
          "bad part %0d in bank %0d: %0d detections, last bank %0d stage %0d table %0d index %0d",
          part, bank, fault_events, event_bank, event_stage, event_table, event_index);
      errors++;
    end

    fault_bank = bank;
    run_traffic(300, 90, 0);
    drain();
    fault_bank = -1;

    s = entry_commit(0, 0, parts, 1'b0, bank);
    slots.push_back(s);
    while (slots.size() != 0) step(20, slots);
  endtask

  initial begin
    int pkts;
    if (!$value$plusargs("pkts=%d", pkts)) pkts = 3000;
    idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // graph loads under traffic, then random traffic with table changes
    load_banks();
    run_traffic(pkts / 4, 90, 30);

    // commits to one bank while the other bank's packets run
    slot_bank = 1;
    traffic_bank = 0;
    run_traffic(pkts / 8, 90, 40);
    slot_bank = 0;
    traffic_bank = 1;
    run_traffic(pkts / 8, 90, 40);
    slot_bank = 2;
    traffic_bank = 2;
    reload_under_other(1);
    reload_under_other(0);

    fault_in_bank(1, PART_TCAM);
    fault_in_bank(0, PART_SACT);

    // reset in mid-traffic, with a packet in the first cycle after it
    do_reset(3);
    send_packets(1'b1);
    load_banks();
    run_traffic(pkts / 2, 95, 30);
    drain();

    if (latency_seen != LATENCY) begin
      $error("lane latency %0d, expected %0d", latency_seen, LATENCY);
      errors++;
    end
    if (events_seen != model.new_bad) begin
      $error("parity detections %0d, expected %0d", events_seen, model.new_bad);
      errors++;
    end

    // bank cases that must have happened
    if (cov_bank_pkts[0] == 0 || cov_bank_pkts[1] == 0) begin
      $error("packets of bank 0: %0d, of bank 1: %0d", cov_bank_pkts[0], cov_bank_pkts[1]);
      errors++;
    end
    if (cov_bank_differs == 0 || cov_mixed_cycles == 0 || cov_other_commit == 0 ||
        cov_seen[COV_OTHER_BAD] == 0) begin
      $error(
          "bank coverage: %0d results differ by bank, %0d mixed cycles, %0d commits to the other bank, %0d stages passed beside a bad part of the other bank",
          cov_bank_differs, cov_mixed_cycles, cov_other_commit, cov_seen[COV_OTHER_BAD]);
      errors++;
    end
    if (cov_fault_hits == 0 || cov_fault_clean == 0) begin
      $error("parity fault in one bank: %0d packets of that bank stopped, %0d of the other passed",
             cov_fault_hits, cov_fault_clean);
      errors++;
    end

    $display("lane latency %0d cycles at %0d stages", latency_seen, NSTAGES);
    $display("checked %0d packets and %0d slot cycles, %0d parity detections", checked_pkts,
             checked_slots, events_seen);
    for (int c = 0; c < 6; c++) begin
      string line;
      line = $sformatf("err_code %0d by stop stage:", c);
      for (int s = 0; s <= NSTAGES; s++) line = {line, $sformatf(" %0d", cov_code[c][s])};
      $display("%s", line);
    end
    $display(
        "windows of 255: %0d, of 256: %0d, results checked: %0d, readbacks: %0d, packets next to a slot: %0d",
        cov_edge255, cov_edge256, cov_res, cov_readback, cov_near_slot);
    $display(
        "round-up on the field %0d, wide parity undo %0d, stop after mark %0d, push to limit %0d, past limit %0d",
        cov_seen[COV_ROUND_FIELD], cov_seen[COV_WACT_UNDO], cov_seen[COV_MARK_STOP],
        cov_seen[COV_STACK_LIMIT], cov_seen[COV_PAST_LIMIT]);
    $display("bad entry above the match %0d, below %0d, next offset at the window end %0d",
             cov_seen[COV_PAR_ABOVE], cov_seen[COV_PAR_BELOW], cov_seen[COV_END_EXACT]);
    $display(
        "packets of bank 0 %0d, bank 1 %0d, mixed cycles %0d, results that differ by bank %0d, commits to the other bank %0d",
        cov_bank_pkts[0], cov_bank_pkts[1], cov_mixed_cycles, cov_bank_differs, cov_other_commit);
    $display("parity fault in one bank: %0d of its packets stopped, %0d of the other bank passed",
             cov_fault_hits, cov_fault_clean);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
