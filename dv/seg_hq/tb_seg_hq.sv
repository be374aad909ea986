module tb_seg_hq;
  import ppu_pkg::*;
  import seg_hq_tb_pkg::*;

  localparam int DEPTH = HQ_DEPTH;
  localparam longint WATCHDOG = 300000;
  localparam int WIN_AGE_MAX = 8;  // completing beat to the window port
  localparam int LANE_BOUND = 16;  // SOP beat to lane entry at line rate
  localparam int MAX_ERRORS = 40;

  // CLOCK AND RESET
  logic                      clk = 1'b0;
  logic                      rst_n;
  logic [TS_W-1:0]           ts;
  logic [SEGS-1:0][TS_W-1:0] rx_ts;

  always #5 clk = ~clk;

  // UNITS
  ppu_sbus_if rx ();
  ppu_sbus_if pbw ();
  ppu_win_if windows ();
  ppu_slot_if slots ();
  ppu_lane_if lanes ();
  ppu_evt_if events ();
  ppu_dcfg_if dcfg ();

  assign pbw.ready  = 1'b1;
  assign rx.discard = '0;

  ppu_seg u_seg (
      .clk  (clk),
      .rst_n(rst_n),
      .rx_ts(rx_ts),
      .rx   (rx.dst),
      .pbw  (pbw.src),
      .win  (windows.src),
      .evt  (events.seg)
  );

  ppu_hq #(
      .DEPTH(DEPTH)
  ) u_hq (
      .clk  (clk),
      .rst_n(rst_n),
      .win  (windows.dst),
      .slot (slots.hq),
      .dcfg (dcfg.hq),
      .lanes(lanes.src),
      .evt  (events.hq)
  );

  // CHECKERS
  // Bound as u_seg.u_seg_chk. The header queue checker is bound by
  // ppu_hq_bind.sv as u_hq.u_hq_chk.
  bind ppu_seg ppu_seg_chk u_seg_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .rx_valid   (rx.valid),
      .rx_sop     (rx.sop),
      .rx_eop     (rx.eop),
      .rx_bytes   (rx.bytes),
      .rx_err     (rx.err),
      .rx_data    (rx.data),
      .rx_ready   (rx.ready),
      .win_valid  (win.valid),
      .win_win    (win.win),
      .win_room   (win.room),
      .pbw_valid  (pbw.valid),
      .pbw_sop    (pbw.sop),
      .pbw_eop    (pbw.eop),
      .pbw_bytes  (pbw.bytes),
      .pbw_err    (pbw.err),
      .pbw_tag    (pbw.tag),
      .pbw_discard(pbw.discard),
      .pbw_data   (pbw.data)
  );

  // TEST STATE
  seg_model   model;
  bus_builder gen;
  longint     cycle;
  int         reset_cycles;
  int         errors;
  string      phase;

  // register port model
  typedef enum int {
    SLOTS_OFF,
    SLOTS_RANDOM,
    SLOTS_MAX_RATE,
    SLOTS_WHEN_FULL
  } slot_mode_e;

  slot_mode_e slot_mode;
  bit switching;  // bank switch requests on
  longint last_issue;
  bit issue_seen;
  bit long_window_seen;

  // scoreboard
  exp_pbw_t exp_pbw[$];
  exp_win_t exp_lane[$];
  int occupancy;
  int lane_sends;  // packets the dispatcher owes the lanes next cycle
  bit lane_slot;
  slot_t lane_slot_value;
  bit [1:0] id_fate[int];  // 1 accepted, 2 refused
  bit lane_bank;  // dispatch bank of the lanes now checked
  bit next_bank;  // dispatch bank of this cycle's dispatch
  bit switch_owed;  // a switch request was taken and no window has left since
  longint refusals;
  longint phase_refusals;
  bit prev_rst_n;

  longint act_pkts_in;
  longint act_idle_data;
  longint act_sop_open;
  longint act_eop_idle;
  longint act_overflow;

  // latency, SOP beat to lane entry
  int lat_min;
  int lat_max;
  longint lat_count;

  // coverage
  int late_discards;
  int slots_when_full;
  int slots_issued;
  int resets_mid_packet;
  int switches;
  int switched_windows;  // first windows after a switch, on the new bank
  int split_switches;  // switches with windows on the lanes just before and after
  bit id_wrapped;
  bit [ID_W-1:0] last_win_id;
  bit last_win_id_known;

  function automatic void fail(string text);
    errors++;
    $error("%s (cycle %0d, phase %s)", text, cycle, phase);
    if (errors >= MAX_ERRORS) $fatal(1, "too many mismatches, stopping");
  endfunction

  // DRIVER
  task automatic drive(bus_beat_t b);
    rx.valid <= b.valid;
    rx.sop   <= b.sop;
    rx.eop   <= b.eop;
    rx.err   <= b.err;
    rx.bytes <= b.bytes;
    rx.tag   <= b.tag;
    rx.data  <= b.data;
  endtask

  // Receive times: per frame from the MAC, the same time on every segment as
  // from a MAC without per-frame stamps, or any 64-bit values, wraps included.
  function automatic logic [SEGS-1:0][TS_W-1:0] draw_rx_ts(logic [TS_W-1:0] now);
    logic [SEGS-1:0][TS_W-1:0] times;
    int pick;
    pick = $urandom_range(0, 7);
    for (int s = 0; s < SEGS; s++) begin
      case (pick)
        0:       times[s] = now;
        1:       times[s] = {$urandom, $urandom};
        default: times[s] = now + TS_W'(s * 330301 + $urandom_range(0, 65535));
      endcase
    end
    return times;
  endfunction

  function automatic slot_t random_slot();
    logic [SLOT_W+31:0] bits;
    for (int w = 0; w < SLOT_W; w += 32) bits[w+:32] = $urandom;
    return slot_t'(bits[SLOT_W-1:0]);
  endfunction

  function automatic bit want_slot(longint next_cycle);
    if (next_cycle - last_issue < SLOT_GAP) return 0;
    case (slot_mode)
      SLOTS_RANDOM:    return $urandom_range(0, 7) == 0;
      SLOTS_MAX_RATE:  return 1;
      SLOTS_WHEN_FULL: return long_window_seen && occupancy >= DEPTH - 3;
      default:         return 0;
    endcase
  endfunction

  initial begin
    rst_n           = 1'b0;
    ts              = {$urandom, $urandom};
    rx_ts           = '0;
    cycle           = 0;
    reset_cycles    = 8;
    slots.req       = 1'b0;
    slots.slot      = '0;
    dcfg.switch_req = 1'b0;
    drive(bus_beat_t'('0));
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
      ts    <= ts + TS_W'($urandom_range(1, 3));
      rx_ts <= draw_rx_ts(ts);
      if (reset_cycles > 0) begin
        rst_n <= 1'b0;
        reset_cycles--;
        drive(gen.garbage_beat());
        slots.req <= 1'b0;
        dcfg.switch_req <= 1'b0;
      end else begin
        rst_n <= 1'b1;
        drive(gen.beats.size() > 0 ? gen.beats.pop_front() : gen.idle_beat());
        if (slots.req && issue_seen) begin
          slots.req <= 1'b0;
        end else if (!slots.req && want_slot(cycle + 1)) begin
          slots.req  <= 1'b1;
          slots.slot <= random_slot();
        end
        dcfg.switch_req <= switching && !dcfg.switch_req && $urandom_range(0, 15) == 0;
      end
    end
  end

  // SCOREBOARD
  function automatic void on_reset();
    if (model.open) resets_mid_packet++;
    model.reset();
    exp_lane.delete();
    id_fate.delete();
    occupancy         = 0;
    lane_sends        = 0;
    lane_slot         = 0;
    act_pkts_in       = 0;
    act_idle_data     = 0;
    act_sop_open      = 0;
    act_eop_idle      = 0;
    act_overflow      = 0;
    refusals          = 0;
    last_win_id_known = 0;
    lane_bank         = 0;
    next_bank         = 0;
    switch_owed       = 0;
  endfunction

  function automatic void check_pbw(exp_pbw_t e);
    bus_beat_t exp_beat;
    bit        exp_discard;
    if (!e.live) begin
      if (pbw.valid !== '0) fail("packet buffer beat from a cycle in reset is valid");
      return;
    end
    exp_beat = e.beat;
    for (int s = 0; s < SEGS; s++) begin
      exp_discard = 0;
      if (e.pkt_eop[s]) begin
        if (!id_fate.exists(e.eop_id[s])) begin
          fail($sformatf("EOP of packet %0d left before its window was decided", e.eop_id[s]));
        end else begin
          exp_discard = id_fate[e.eop_id[s]] == 2;
          if (exp_discard && e.late_eop[s]) late_discards++;
          id_fate.delete(e.eop_id[s]);
        end
      end
      if (pbw.valid[s] !== exp_beat.valid[s] || pbw.sop[s] !== exp_beat.sop[s]
          || pbw.eop[s] !== exp_beat.eop[s] || pbw.bytes[s] !== exp_beat.bytes[s]
          || pbw.err[s] !== exp_beat.err[s] || pbw.tag[s] !== exp_beat.tag[s]
          || pbw.discard[s] !== exp_discard
          || pbw.data[SEG_W*s +: SEG_W] !== exp_beat.data[SEG_W*s +: SEG_W]) begin
        fail($sformatf(
             {
               "packet buffer segment %0d: got v%b s%b e%b n%0d r%b id%0h d%b, ",
               "expected v%b s%b e%b n%0d r%b id%0h d%b, data %s"
             },
             s,
             pbw.valid[s],
             pbw.sop[s],
             pbw.eop[s],
             pbw.bytes[s],
             pbw.err[s],
             pbw.tag[s],
             pbw.discard[s],
             exp_beat.valid[s],
             exp_beat.sop[s],
             exp_beat.eop[s],
             exp_beat.bytes[s],
             exp_beat.err[s],
             exp_beat.tag[s],
             exp_discard,
             pbw.data[SEG_W*s+:SEG_W] === exp_beat.data[SEG_W*s+:SEG_W] ? "equal" : "differs"
             ));
      end
    end
  endfunction

  function automatic void check_window(int k, int room);
    exp_win_t w;
    win_t     got;
    got = windows.win[k];
    if (model.wins.size() == 0) begin
      fail($sformatf("unexpected window id %0h", got.meta.id));
      return;
    end
    w = model.wins.pop_front();
    if (got !== w.win) begin
      fail($sformatf(
           {
             "window: got id %0h port %0h wlen %0d trunc %b ts %0h data %s, ",
             "expected id %0h port %0h wlen %0d trunc %b ts %0h"
           },
           got.meta.id,
           got.meta.port,
           got.meta.wlen,
           got.meta.trunc,
           got.meta.ts,
           got.data === w.win.data ? "equal" : "differs",
           w.win.meta.id,
           w.win.meta.port,
           w.win.meta.wlen,
           w.win.meta.trunc,
           w.win.meta.ts
           ));
    end
    if (cycle - w.done_cycle > WIN_AGE_MAX) begin
      fail($sformatf(
           "window %0h came %0d cycles after its last beat", w.win.meta.id, cycle - w.done_cycle));
    end
    if (last_win_id_known && last_win_id == '1 && w.win.meta.id == '0) id_wrapped = 1;
    last_win_id       = w.win.meta.id;
    last_win_id_known = 1;
    if (k < room) begin
      exp_lane.push_back(w);
      id_fate[w.win.meta.id] = 1;
    end else begin
      id_fate[w.win.meta.id] = 2;
      refusals++;
      phase_refusals++;
    end
  endfunction

  function automatic void check_lanes();
    lane_in_t got;
    exp_win_t w;
    int       latency;
    for (int k = 0; k < 2; k++) begin
      got = lanes.lane[k];
      if (lane_slot) begin
        if (got.slot !== 1'b1 || got.pkt !== 1'b0 || got.meta !== '0
            || got.data !== WIN_W'(lane_slot_value)) begin
          fail($sformatf("lane %0d does not carry the maintenance slot", k));
        end
      end else if (k < lane_sends) begin
        w = exp_lane.pop_front();
        if (got.pkt !== 1'b1 || got.slot !== 1'b0 || got.meta !== w.win.meta
            || got.data !== w.win.data || got.bank !== lane_bank) begin
          fail($sformatf(
               "lane %0d: got pkt %b id %0h bank %b, expected id %0h bank %b",
               k,
               got.pkt,
               got.meta.id,
               got.bank,
               w.win.meta.id,
               lane_bank
               ));
        end
        if (k == 0 && switch_owed) begin
          switched_windows++;
          switch_owed = 0;
        end
        latency = int'(cycle - w.sop_cycle);
        if (latency < lat_min) lat_min = latency;
        if (latency > lat_max) lat_max = latency;
        lat_count++;
        if (cycle - w.done_cycle > LANE_BOUND) begin
          fail($sformatf(
               "window %0h reached its lane %0d cycles after its last beat",
               w.win.meta.id,
               cycle - w.done_cycle
               ));
        end
      end else if (got.pkt !== 1'b0 || got.slot !== 1'b0) begin
        fail($sformatf("lane %0d busy with nothing owed", k));
      end
    end
  endfunction

  always @(negedge clk) begin
    int        room;
    int        offered;
    int        accepted;
    bus_beat_t beat;

    if (!rst_n) begin
      if (prev_rst_n || cycle <= 1) on_reset();
      if (pbw.valid !== '0) fail("packet buffer valid in reset");
      if (windows.valid !== '0 || windows.room !== '0) fail("window port active in reset");
      if (slots.issue !== 1'b0) fail("slot issued in reset");
      while (exp_pbw.size() > 0 && exp_pbw[0].cycle <= cycle) void'(exp_pbw.pop_front());
      exp_pbw.push_back('{cycle: cycle + 4, live: 0, beat: '0, pkt_eop: '0, eop_id: '0,
                        late_eop: '0});
      prev_rst_n = 0;
    end else begin
      prev_rst_n = 1;

      // windows offered and the queue's room
      room = (DEPTH - occupancy > SEGS) ? SEGS : DEPTH - occupancy;
      if (windows.room !== 3'(room)) begin
        fail($sformatf("room %0d, expected %0d", windows.room, room));
      end
      offered = 0;
      for (int k = 0; k < SEGS; k++) begin
        if (windows.valid[k] === 1'b1) begin
          if (k != offered) fail("window valid is not a prefix");
          check_window(k, room);
          offered++;
        end
      end
      accepted = (offered < room) ? offered : room;
      long_window_seen = windows.valid === 4'b0001 && windows.win[0].meta.trunc === 1'b1;

      // packet buffer beat due now
      if (exp_pbw.size() == 0 || exp_pbw[0].cycle != cycle) begin
        fail("no packet buffer expectation for this cycle");
      end else begin
        check_pbw(exp_pbw.pop_front());
      end

      // receive beat into the model
      beat.valid = rx.valid;
      beat.sop   = rx.sop;
      beat.eop   = rx.eop;
      beat.err   = rx.err;
      beat.bytes = rx.bytes;
      beat.tag   = rx.tag;
      beat.data  = rx.data;
      exp_pbw.push_back(model.take(beat, rx_ts, cycle));

      // lanes owed from the last cycle, then this cycle's dispatch
      check_lanes();
      if (lanes.lane[0].pkt === 1'b1 && lanes.lane[1].pkt === 1'b1
          && lanes.lane[0].bank !== lanes.lane[1].bank) begin
        fail("the two lanes of one cycle carry different banks");
      end

      // A request in this cycle gives the bank to the next cycle's dispatch,
      // which reaches the lanes a cycle later.
      if (lane_bank != next_bank) switch_owed = 1;
      lane_bank = next_bank;
      if (dcfg.switch_req === 1'b1) begin
        next_bank = !next_bank;
        switches++;
        if (lane_sends != 0 || occupancy != 0) split_switches++;
      end
      issue_seen = slots.issue;
      if (slots.issue !== slots.req) fail("slot issue does not follow the request");
      if (slots.req) begin
        lane_slot       = 1;
        lane_slot_value = slots.slot;
        lane_sends      = 0;
        last_issue      = cycle;
        slots_issued++;
        if (occupancy + accepted == DEPTH) slots_when_full++;
      end else begin
        lane_slot  = 0;
        lane_sends = (occupancy > 2) ? 2 : occupancy;
      end
      occupancy += accepted - lane_sends;

      // events
      act_pkts_in += events.pkts_in;
      act_idle_data += events.bus_idle_data;
      act_sop_open += events.bus_sop_open;
      act_eop_idle += events.bus_eop_idle;
      act_overflow += events.hq_overflow;

      if (model.wins.size() > 0 && cycle - model.wins[0].done_cycle > 2 * WIN_AGE_MAX) begin
        $fatal(1, "window %0h never reached the window port", model.wins[0].win.meta.id);
      end
    end

    if (cycle > WATCHDOG) $fatal(1, "watchdog expired in phase %s", phase);
  end

  // PHASE HELPERS
  task automatic throttle();
    while (gen.beats.size() > 48) @(negedge clk);
  endtask

  task automatic drain();
    gen.flush();
    while (gen.beats.size() > 0) @(negedge clk);
    repeat (32) @(negedge clk);
  endtask

  task automatic checkpoint();
    drain();
    if (model.wins.size() != 0) fail($sformatf("%0d windows never came", model.wins.size()));
    if (exp_lane.size() != 0) fail($sformatf("%0d windows never left", exp_lane.size()));
    if (occupancy != 0) fail("queue model not empty");
    if (act_pkts_in != model.pkts_in)
      fail($sformatf("PKTS_IN %0d, expected %0d", act_pkts_in, model.pkts_in));
    if (act_idle_data != model.idle_data)
      fail($sformatf("BUS_IDLE_DATA %0d, expected %0d", act_idle_data, model.idle_data));
    if (act_sop_open != model.sop_open)
      fail($sformatf("BUS_SOP_OPEN %0d, expected %0d", act_sop_open, model.sop_open));
    if (act_eop_idle != model.eop_idle)
      fail($sformatf("BUS_EOP_IDLE %0d, expected %0d", act_eop_idle, model.eop_idle));
    if (act_overflow != refusals)
      fail($sformatf("HQ_OVERFLOW %0d, expected %0d", act_overflow, refusals));
  endtask

  task automatic begin_phase(string name);
    phase          = name;
    phase_refusals = 0;
    lat_min        = 1 << 30;
    lat_max        = 0;
    lat_count      = 0;
  endtask

  // Resets while the given number of beats are still queued.
  task automatic reset_at(int beats_left);
    while (gen.beats.size() > beats_left) @(negedge clk);
    reset_cycles = 6;
    while (reset_cycles > 0 || !rst_n) @(negedge clk);
  endtask

  function automatic int random_length();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 40) return 60;
    if (pick < 60) return $urandom_range(61, 255);
    if (pick < 70) return $urandom_range(254, 260);
    if (pick < 92) return $urandom_range(261, 1518);
    return $urandom_range(1519, 9216);
  endfunction

  // PHASES
  // Queued before reset ends, so the first beat after reset holds strays
  // that are not counted and an SOP.
  task automatic phase_first_cycle();
    begin_phase("first cycle after reset");
    gen.stray(0);
    gen.stray(1);
    gen.put(60, 2);
    gen.stray(0);
    gen.put(60, 0);
    gen.flush();
    @(negedge clk);
    while (!rst_n) @(negedge clk);
    checkpoint();
  endtask

  task automatic phase_sizes();
    int sizes[] = '{60, 64, 65, 128, 192, 255, 256, 257, 320, 1500, 9216};
    begin_phase("sizes");
    for (int pass = 0; pass < 2; pass++) begin
      gen.idle_pct = pass * 50;
      foreach (sizes[i]) begin
        for (int s = 0; s < SEGS; s++) begin
          gen.put(sizes[i], s);
          throttle();
        end
      end
      for (int n = 1; n <= 64; n++) begin
        gen.put(192 + n, $urandom_range(0, SEGS - 1));
        throttle();
      end
    end
    gen.idle_pct = 0;
    checkpoint();
  endtask

  task automatic phase_four_sops();
    begin_phase("four SOPs a beat");
    repeat (6) begin
      for (int s = 0; s < SEGS; s++) gen.put(60, s);
    end
    for (int s = 0; s < SEGS; s++) gen.put(64, s);
    for (int s = 0; s < SEGS; s++) gen.put($urandom_range(1, 64), s);
    checkpoint();
  endtask

  task automatic phase_idle_in_window();
    begin_phase("idle beats inside packets");
    gen.put(1500, 3, -1, 3);
    gen.put(60);
    gen.put(700, 2, -1, 1);
    gen.put(200, 1, -1, 5);
    gen.idle_pct = 60;
    gen.put(1500, 3);
    gen.put(9216, 1);
    gen.idle_pct = 0;
    checkpoint();
  endtask

  task automatic phase_faults();
    begin_phase("bus faults");
    gen.stray(0);
    gen.stray(1);
    gen.put(60, 1);
    gen.stray(0);
    gen.stray(1);
    gen.put(200, 0, 1);
    gen.put(300, 2, 2);
    gen.put(1000, 3, 6);
    gen.stray(1);
    gen.put(130, 1, 2);
    repeat (40) begin
      case ($urandom_range(
          0, 3
      ))
        0: gen.stray(0);
        1: gen.stray(1);
        2: gen.put(random_length(), -1, $urandom_range(1, 8));
        default: gen.put(random_length());
      endcase
      throttle();
    end
    checkpoint();
  endtask

  // Four windows a beat fill the queue to 14 with room for two. Then a beat
  // with one long packet alternates with a beat of its EOP and three short
  // ones, which holds the level. A slot requested when a long packet's
  // window is seen stops the dispatch for a cycle, so the next long window
  // finds no room, and its EOP comes a beat after it.
  task automatic phase_overflow();
    begin_phase("queue overflow");
    slot_mode = SLOTS_WHEN_FULL;
    for (int round = 0; round < 20; round++) begin
      repeat (8) begin
        for (int s = 0; s < SEGS; s++) gen.put(60, s);
      end
      repeat (12) begin
        gen.put(WIN_BYTES + $urandom_range(1, SEG_BYTES), 0);
        for (int s = 1; s < SEGS; s++) gen.put(60, s);
      end
      gen.put((round % 5 == 0) ? 9216 : $urandom_range(400, 1500), 0);
      throttle();
    end
    checkpoint();
    slot_mode = SLOTS_OFF;
    if (phase_refusals == 0) fail("the overflow phase refused nothing");
  endtask

  task automatic phase_reset_mid_packet();
    begin_phase("reset in mid-packet");
    // 142 segments, so the last beat holds the EOP in segment 1 and the next
    // packet starts in segment 2 of the first beat after reset.
    gen.put(SEG_BYTES * 141 + 10, 0);
    gen.put(60, 2);
    gen.put(60, 3);
    gen.flush();
    reset_at(1);
    checkpoint();

    gen.put(SEG_BYTES * 9, 1);
    gen.flush();
    gen.put(60, 0);
    gen.put(300, 1);
    gen.flush();
    reset_at(2);
    checkpoint();
  endtask

  task automatic phase_wrap();
    begin_phase("packet ID wrap");
    for (int n = 0; n < 16500; n++) begin
      for (int s = 0; s < SEGS; s++) gen.put(60, s);
      throttle();
    end
    checkpoint();
    if (!id_wrapped) fail("packet IDs did not wrap");
  endtask

  task automatic phase_line_rate_64(int packets);
    begin_phase("64-byte frames at line rate");
    gen.meter_on = 1;
    gen.balance  = METER_CAP;
    slot_mode    = SLOTS_MAX_RATE;
    switching    = 1;
    for (int n = 0; n < packets; n++) begin
      gen.put(60);
      throttle();
    end
    checkpoint();
    slot_mode    = SLOTS_OFF;
    switching    = 0;
    gen.meter_on = 0;
    $display(
        "64-byte line rate: %0d packets, SOP beat to lane entry min %0d max %0d cycles, %0d refused",
        lat_count, lat_min, lat_max, phase_refusals);
    if (phase_refusals != 0) fail("the queue overflowed at line rate");
    if (lat_max > LANE_BOUND) fail("latency above the bound at line rate");
  endtask

  task automatic phase_random(int packets);
    begin_phase("random mix at line rate");
    gen.meter_on = 1;
    gen.balance  = METER_CAP;
    gen.idle_pct = 20;
    slot_mode    = SLOTS_RANDOM;
    switching    = 1;
    for (int n = 0; n < packets; n++) begin
      case ($urandom_range(
          0, 39
      ))
        0: gen.stray(0);
        1: gen.stray(1);
        2: gen.idle($urandom_range(1, 4));
        3: gen.put(random_length(), -1, $urandom_range(1, 6));
        default: ;
      endcase
      gen.put(random_length(), ($urandom_range(0, 3) == 0) ? $urandom_range(0, 3) : -1);
      throttle();
    end
    checkpoint();
    $display("random mix: %0d packets, SOP beat to lane entry min %0d max %0d cycles, %0d refused",
             lat_count, lat_min, lat_max, phase_refusals);
    if (phase_refusals != 0) fail("the queue overflowed at line rate");

    begin_phase("reset under traffic");
    for (int n = 0; n < packets / 4; n++) begin
      gen.put(random_length());
      throttle();
      if (n == packets / 8) reset_at(20);
    end
    checkpoint();
    slot_mode    = SLOTS_OFF;
    switching    = 0;
    gen.meter_on = 0;
    gen.idle_pct = 0;
  endtask

  // MAIN
  initial begin
    int line_packets;
    int random_packets;
    bit wrap;

    model      = new();
    gen        = new();
    slot_mode  = SLOTS_OFF;
    last_issue = -SLOT_GAP;
    if (!$value$plusargs("line_packets=%d", line_packets)) line_packets = 20000;
    if (!$value$plusargs("random_packets=%d", random_packets)) random_packets = 20000;
    wrap = $test$plusargs("wrap");

    phase_first_cycle();
    phase_sizes();
    phase_four_sops();
    phase_idle_in_window();
    phase_faults();
    phase_overflow();
    if (wrap) phase_wrap();
    phase_line_rate_64(line_packets);
    phase_random(random_packets);
    phase_reset_mid_packet();

    // scenarios that must have happened
    for (int s = 0; s < SEGS; s++) begin
      if (model.starts_at[s] == 0) fail($sformatf("no SOP in segment %0d", s));
    end
    if (model.four_sop_beats == 0) fail("no beat with four SOPs");
    if (model.own_ts_beats == 0) fail("no beat whose SOPs carried different receive times");
    if (model.spanning == 0) fail("no window spanning two beats");
    if (model.spanning_idle == 0) fail("no window with idle beats inside");
    if (model.exact_full == 0) fail("no untruncated 256-byte window");
    if (model.first_cycle_sops == 0) fail("no SOP in the first cycle after reset");
    if (model.uncounted == 0) fail("no stray segment between reset and the first SOP");
    if (late_discards == 0) fail("no discard mark on a late EOP");
    if (slots_when_full == 0) fail("no maintenance slot while the queue was full");
    if (resets_mid_packet == 0) fail("no reset in mid-packet");
    if (switched_windows == 0) fail("no window dispatched after a bank switch");
    if (split_switches == 0) fail("no bank switch with windows waiting");

    $display("cycles %0d, slots %0d (%0d with the queue full), late discards %0d, ID wrap %s",
             cycle, slots_issued, slots_when_full, late_discards, wrap ? "run" : "not run");
    $display("%0d beats with SOPs of different receive times, %0d windows across beats",
             model.own_ts_beats, model.spanning);
    $display("bank switches %0d (%0d with windows waiting), %0d first windows on a new bank",
             switches, split_switches, switched_windows);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
