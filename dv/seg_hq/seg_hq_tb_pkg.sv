package seg_hq_tb_pkg;
  import ppu_pkg::*;

  localparam int WIRE_EXTRA = 24;  // preamble, FCS and gap
  localparam int METER_CREDIT = 150;  // wire bytes a cycle at 400 Gb/s
  localparam int METER_CAP = 4 * 84;

  // One beat of the receive bus
  typedef struct packed {
    logic [SEGS-1:0]                valid;
    logic [SEGS-1:0]                sop;
    logic [SEGS-1:0]                eop;
    logic [SEGS-1:0]                err;
    logic [SEGS-1:0][SEG_CNT_W-1:0] bytes;
    logic [SEGS-1:0][ID_W-1:0]      tag;
    logic [BUS_W-1:0]               data;
  } bus_beat_t;

  typedef struct {
    win_t   win;
    longint sop_cycle;
    longint done_cycle;
  } exp_win_t;

  // Expected packet buffer beat. The discard mark is settled when the beat
  // is checked, from the fate of the packet's window.
  typedef struct {
    longint                  cycle;
    bit                      live;
    bus_beat_t               beat;
    bit [SEGS-1:0]           pkt_eop;
    bit [SEGS-1:0][ID_W-1:0] eop_id;
    bit [SEGS-1:0]           late_eop;
  } exp_pbw_t;

  function automatic logic [SEG_W-1:0] random_segment();
    logic [SEG_W-1:0] value;
    for (int w = 0; w < SEG_W / 32; w++) value[32*w+:32] = $urandom;
    return value;
  endfunction

  // REFERENCE MODEL
  // Works one segment at a time on the bus bytes. Each packet's bytes are
  // appended to its window until 256 bytes or the EOP, whichever comes first.
  class seg_model;
    bit                    open;
    bit                    seen;
    bit       [  ID_W-1:0] next_id;

    bit       [  ID_W-1:0] cur_id;
    bit       [PORT_W-1:0] cur_port;
    bit       [  TS_W-1:0] cur_ts;
    longint                cur_sop_cycle;
    bit       [ WIN_W-1:0] cur_data;
    int                    cur_len;
    bit                    cur_done;
    longint                cur_done_cycle;

    longint                pkts_in;
    longint                idle_data;
    longint                sop_open;
    longint                eop_idle;

    exp_win_t              wins             [   $];

    // coverage
    int                    starts_at        [SEGS];
    int                    four_sop_beats;
    int                    own_ts_beats;
    int                    uncounted;
    int                    spanning;
    int                    spanning_idle;
    int                    exact_full;
    int                    first_cycle_sops;
    bit                    after_reset;

    function new();
      reset();
      foreach (starts_at[s]) starts_at[s] = 0;
      four_sop_beats   = 0;
      own_ts_beats     = 0;
      uncounted        = 0;
      spanning         = 0;
      spanning_idle    = 0;
      exact_full       = 0;
      first_cycle_sops = 0;
    endfunction

    function void reset();
      open        = 0;
      seen        = 0;
      next_id     = '0;
      pkts_in     = 0;
      idle_data   = 0;
      sop_open    = 0;
      eop_idle    = 0;
      after_reset = 1;
      wins.delete();
    endfunction

    function void emit(bit trunc, longint cycle);
      exp_win_t w;
      w.win.data       = cur_data;
      w.win.meta.id    = cur_id;
      w.win.meta.port  = cur_port;
      w.win.meta.ts    = cur_ts;
      w.win.meta.wlen  = WLEN_W'(cur_len > WIN_BYTES ? WIN_BYTES : cur_len);
      w.win.meta.trunc = trunc;
      w.sop_cycle      = cur_sop_cycle;
      w.done_cycle     = cycle;
      if (cycle > cur_sop_cycle) spanning++;
      if (cycle > cur_sop_cycle + 1) spanning_idle++;
      if (!trunc && cur_len == WIN_BYTES) exact_full++;
      wins.push_back(w);
      cur_done       = 1;
      cur_done_cycle = cycle;
    endfunction

    // A frame takes the receive time of its own SOP segment.
    function exp_pbw_t take(bus_beat_t b, bit [SEGS-1:0][TS_W-1:0] rx_ts, longint cycle);
      exp_pbw_t             e;
      int                   starts;
      int                   count;
      logic     [SEG_W-1:0] bytes_in;
      bit                   first_ts_known;
      bit       [ TS_W-1:0] first_ts;
      bit                   ts_differ;

      e.cycle        = cycle + 4;
      e.live         = 1;
      e.beat         = b;
      e.beat.tag     = '0;
      e.pkt_eop      = '0;
      e.eop_id       = '0;
      e.late_eop     = '0;
      starts         = 0;
      first_ts_known = 0;
      first_ts       = '0;
      ts_differ      = 0;

      for (int s = 0; s < SEGS; s++) begin
        if (!b.valid[s]) continue;

        if (!open) begin
          if (!b.sop[s]) begin
            e.beat.valid[s] = 1'b0;
            if (!seen) uncounted++;
            else if (b.eop[s]) eop_idle++;
            else idle_data++;
            continue;
          end
          open          = 1;
          seen          = 1;
          cur_id        = next_id;
          next_id       = next_id + 1'b1;
          cur_port      = b.tag[s][PORT_W-1:0];
          cur_ts        = rx_ts[s];
          cur_sop_cycle = cycle;
          cur_data      = '0;
          cur_len       = 0;
          cur_done      = 0;
          pkts_in++;
          starts++;
          starts_at[s]++;
          if (after_reset) first_cycle_sops++;
          if (first_ts_known && rx_ts[s] != first_ts) ts_differ = 1;
          first_ts_known = 1;
          first_ts       = rx_ts[s];
          e.beat.tag[s]  = cur_id;
        end else if (b.sop[s]) begin
          e.beat.sop[s] = 1'b0;
          sop_open++;
        end

        count    = b.eop[s] ? int'(b.bytes[s]) : SEG_BYTES;
        bytes_in = b.data[SEG_W*s +: SEG_W];
        if (count < SEG_BYTES) bytes_in &= (SEG_W'(1) << (8 * count)) - 1'b1;
        if (cur_len < WIN_BYTES) cur_data[8*cur_len+:SEG_W] = bytes_in;
        cur_len += count;

        if (!cur_done && (cur_len >= WIN_BYTES || b.eop[s])) begin
          emit(b.eop[s] ? (cur_len > WIN_BYTES) : 1'b1, cycle);
        end

        if (b.eop[s]) begin
          e.pkt_eop[s]  = 1'b1;
          e.eop_id[s]   = cur_id;
          e.late_eop[s] = cycle > cur_done_cycle;
          open          = 0;
        end
      end

      if (starts == SEGS) four_sop_beats++;
      if (ts_differ) own_ts_beats++;
      after_reset = 0;
      return e;
    endfunction
  endclass

  // BUS BUILDER
  // Lays packets onto beats under the bus rules. With the meter on, a packet
  // starts only at a balance of at least zero and is debited its wire length.
  class bus_builder;
    bus_beat_t beats                                                           [$];
    bus_beat_t cur;
    int        seg;
    bit        meter_on;
    int        balance;
    bit        noise;
    int        idle_pct;  // chance of idle beats between two beats of a packet
    int        port_next;

    function new();
      balance   = METER_CAP;
      seg       = 0;
      meter_on  = 0;
      noise     = 1;
      idle_pct  = 0;
      port_next = 0;
      cur       = idle_beat();
    endfunction

    // Idle segments carry random flags and data, which must be ignored.
    function bus_beat_t idle_beat();
      bus_beat_t b;
      b = '0;
      if (noise) begin
        b.sop = SEGS'($urandom);
        b.eop = SEGS'($urandom);
        b.err = SEGS'($urandom);
        for (int s = 0; s < SEGS; s++) begin
          b.bytes[s]             = SEG_CNT_W'($urandom);
          b.tag[s]               = ID_W'($urandom_range(0, 255));
          b.data[SEG_W*s+:SEG_W] = random_segment();
        end
      end
      return b;
    endfunction

    function bus_beat_t garbage_beat();
      bus_beat_t b;
      b       = idle_beat();
      b.valid = SEGS'($urandom);
      return b;
    endfunction

    function void next_beat();
      beats.push_back(cur);
      cur = idle_beat();
      seg = 0;
      if (meter_on)
        balance = (balance + METER_CREDIT > METER_CAP) ? METER_CAP : balance + METER_CREDIT;
    endfunction

    function void flush();
      if (seg > 0) next_beat();
    endfunction

    function void idle(int n);
      flush();
      repeat (n) next_beat();
    endfunction

    function void place(int s, bit sop, bit eop, int count, bit err, int port);
      cur.valid[s]             = 1'b1;
      cur.sop[s]               = sop;
      cur.eop[s]               = eop;
      cur.err[s]               = eop ? err : 1'($urandom);
      cur.bytes[s]             = eop ? SEG_CNT_W'(count) : SEG_CNT_W'($urandom);
      cur.tag[s]               = ID_W'(port);
      cur.data[SEG_W*s+:SEG_W] = random_segment();
    endfunction

    // Lay one packet of len bytes. start picks the SOP segment (-1 for the
    // next free one), merge_at marks a later segment with a stray SOP, and
    // idle_after_first inserts idle beats after the SOP beat.
    function void put(int len, int start = -1, int merge_at = -1, int idle_after_first = 0,
                      bit err = 0);
      int nseg;
      int port;
      if (start >= 0 && seg > start) next_beat();
      if (meter_on) begin
        while (balance < 0) next_beat();
      end
      if (seg >= SEGS) next_beat();
      if (start >= 0) seg = start;
      if (meter_on) balance -= len + WIRE_EXTRA;

      port      = port_next;
      port_next = (port_next + 37) % 256;
      nseg      = (len + SEG_BYTES - 1) / SEG_BYTES;
      for (int i = 0; i < nseg; i++) begin
        if (seg == SEGS) begin
          next_beat();
          if (i == 1) repeat (idle_after_first) next_beat();
          if (idle_pct > 0 && $urandom_range(1, 100) <= idle_pct) begin
            repeat ($urandom_range(1, 3)) next_beat();
          end
        end
        place(seg, i == 0 || i == merge_at, i == nseg - 1, len - SEG_BYTES * i, err,
              (i == 0) ? port : $urandom_range(0, 255));
        seg++;
      end
    endfunction

    // A valid segment outside any packet, with or without EOP
    function void stray(bit eop);
      if (seg == SEGS) next_beat();
      place(seg, 1'b0, eop, $urandom_range(1, SEG_BYTES), 1'($urandom), $urandom_range(0, 255));
      seg++;
    endfunction
  endclass

endpackage
