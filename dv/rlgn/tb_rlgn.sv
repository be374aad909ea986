// Realigner and bank state testbench: random records, buffer stream and lane entries against a pairing and byte model.
module tb_rlgn;
  import ppu_pkg::*;

  localparam int WIRE_EXTRA  = 24;
  localparam int METER_RATE  = 150;
  localparam int METER_CAP   = 4 * 84;
  localparam int MIN_LEN     = 60;
  localparam int WATCHDOG    = 20000;
  localparam int MAX_LATENCY = 12;  // realigner share of the deparser's 32 cycles
  localparam int SWITCH_END  = 64;  // last finish or request to the end of a switch

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  ppu_hdr_if                 hdr ();
  ppu_sbus_if #(.SEGMENTS(RD_SEGS)) pbr ();
  ppu_sbus_if #(.SEGMENTS(SEGS))    tx ();
  ppu_lane_if                lanes ();
  ppu_dcfg_if                dcfg ();

  logic [2:0] pkts_out;
  logic [1:0] mismatch;
  logic [1:0] drops;
  logic [1:0] dp_err;
  logic [2:0] finished;
  logic [7:0] finals_made;
  logic [7:0] finals_sent;
  logic       old_waiting;
  logic [1:0] entered;
  logic       entered_bank;
  logic       force_on;
  logic [2:0] ptp_missed;
  logic [2:0] int_missed;

  // TIME
  // About 3 ns a cycle with jitter, and now and then a jump, so that every
  // word of the time changes during a run. It starts close to the wrap.
  logic [TS_W-1:0] ts;
  bit              ts_stop;  // time stands still, for checksum corner cases

  always @(posedge clk) begin
    if (ts_stop) ts <= ts;
    else if ($urandom_range(999) == 0) ts <= ts + {$urandom, $urandom};
    else ts <= ts + 64'(196608 + $urandom_range(4095));
  end

  ppu_dprs_bank u_bank (
    .clk          (clk),
    .rst_n        (rst_n),
    .lanes        (lanes.mon),
    .dcfg         (dcfg.dprs),
    .finished     (finished),
    .finals_made  (finals_made),
    .finals_sent  (finals_sent),
    .old_waiting  (old_waiting),
    .entered      (entered),
    .entered_bank (entered_bank),
    .force_on     (force_on)
  );

  ppu_dprs_rlgn u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .ts           (ts),
    .hdr          (hdr.dst),
    .pbr          (pbr.dst),
    .tx           (tx.src),
    .entered      (entered),
    .entered_bank (entered_bank),
    .force_on     (force_on),
    .finished     (finished),
    .finals_made  (finals_made),
    .finals_sent  (finals_sent),
    .old_waiting  (old_waiting),
    .pkts_out     (pkts_out),
    .mismatch     (mismatch),
    .drops        (drops),
    .dp_err       (dp_err),
    .ptp_missed   (ptp_missed),
    .int_missed   (int_missed)
  );

  // PTP UPDATE OF ONE PACKET
  // The record carries what a header engine prepares. The correctionField c
  // and the checksum word C stand in the header region as written, and the
  // expected bytes follow from the rule of the specification at the take.
  class ptp_c;
    bit              en;
    bit              miss;
    bit              int_job;  // INT time fields instead of the PTP update
    bit              int_miss;
    bit              ts_en;  // INT egress timestamp written
    bit              lat_en;  // INT hop latency written
    int              lat_pos;
    longint unsigned ts_old;  // template bytes of the timestamp
    int unsigned     lat_old;  // and of the latency
    longint unsigned egress_delay;  // G, sign-extended
    bit              udp;
    bit              csum_en;
    int              field_pos;
    int              csum_pos;
    longint unsigned c;
    longint unsigned ingress;
    longint unsigned delay;
    int unsigned     byte_time;
    int unsigned     word;  // C
  endclass

  function automatic int unsigned ones_sum(longint unsigned total);
    while (total > 64'hFFFF) total = (total & 64'hFFFF) + (total >> 16);
    return int'(total);
  endfunction

  function automatic int unsigned word_sum(longint unsigned value);
    return ones_sum((value & 64'hFFFF) + ((value >> 16) & 64'hFFFF) + ((value >> 32) & 64'hFFFF) +
                    (value >> 48));
  endfunction

  // Sum of the template words of the INT fields written
  function automatic int unsigned int_old_sum(ptp_c p);
    longint unsigned total = 0;
    if (p.ts_en) total += word_sum(p.ts_old);
    if (p.lat_en) total += (p.lat_old & 16'hFFFF) + (p.lat_old >> 16);
    return ones_sum(total);
  endfunction

  // Header engine's share. PTP: base = c - I + D and sum(~C, ~M). INT:
  // base = G, lat_base = D - I and sum(~C, ~M) over the fields written.
  function automatic ptp_job_t ptp_job(ptp_c p);
    ptp_job_t j = '0;
    if (p == null) return j;
    j.en        = p.en;
    j.miss      = p.miss;
    j.int_miss  = p.int_miss;
    j.byte_time = p.byte_time;
    j.csum_udp  = p.udp;
    j.csum_en   = p.csum_en;
    j.field_pos = HLEN_W'(p.field_pos);
    j.csum_pos  = HLEN_W'(p.csum_pos);
    if (p.int_job) begin
      j.kind      = JOB_INT;
      j.base      = p.egress_delay;
      j.lat_base  = p.delay - p.ingress;
      j.field_en  = p.ts_en;
      j.lat_en    = p.lat_en;
      j.lat_pos   = HLEN_W'(p.lat_pos);
      j.csum_part = 16'(ones_sum(64'(~p.word & 16'hFFFF) + 64'(~int_old_sum(p) & 16'hFFFF)));
    end else begin
      j.kind      = JOB_PTP;
      j.field_en  = p.en;
      j.base      = p.c - p.ingress + p.delay;
      j.csum_part = 16'(ones_sum(64'(~p.word & 16'hFFFF) + 64'(~word_sum(p.c) & 16'hFFFF)));
    end
    return j;
  endfunction

  // Field and checksum word for a take at cycle m, given ts(m - 3) and the
  // bytes ahead of the SOP in the taken beat
  function automatic void ptp_expect(ptp_c p, longint unsigned time_lag, int ahead,
                                     output longint unsigned field, output int unsigned word);
    longint unsigned egress = time_lag + ((64'(ahead) * 64'(p.byte_time)) >> 16);
    int unsigned sum;
    field = p.c + egress - p.ingress + p.delay;
    sum   = ones_sum(64'(~p.word & 16'hFFFF) + 64'(~word_sum(p.c) & 16'hFFFF) + 64'(word_sum(field)));
    word  = ~sum & 16'hFFFF;
    if (p.udp && word == 0) word = 16'hFFFF;
  endfunction

  // INT timestamp, hop latency and checksum word for a take at cycle m, from
  // R = E - I + D read as two's complement and the egress time E + G
  function automatic void int_expect(ptp_c p, longint unsigned time_lag, int ahead,
                                     output longint unsigned stamp, output int unsigned latency,
                                     output int unsigned word);
    longint unsigned egress = time_lag + ((64'(ahead) * 64'(p.byte_time)) >> 16);
    longint unsigned residence = egress - p.ingress + p.delay;
    longint unsigned total = 64'(~p.word & 16'hFFFF) + 64'(~int_old_sum(p) & 16'hFFFF);
    stamp = (egress + p.egress_delay) >> 16;
    if (residence[63]) latency = 0;
    else if (residence >= 64'h1_0000_0000_0000) latency = 32'hFFFF_FFFF;
    else latency = 32'(residence >> 16);
    if (p.ts_en) total += word_sum(stamp);
    if (p.lat_en) total += (latency & 16'hFFFF) + (latency >> 16);
    word = ~ones_sum(total) & 16'hFFFF;
    if (p.udp && word == 0) word = 16'hFFFF;
  endfunction

  // PACKETS
  class rec_c;
    int          id;
    int          port;
    bit          drop;
    int          err;
    bit          bank;
    bit          flip;  // names the other bank than its buffer packet
    bit          mark;  // nooffer, discarded at the pairing head
    int          hold;
    int          hnew;
    byte unsigned hdr[];
    ptp_c        ptp;
  endclass

  class buf_c;
    int          id;
    int          len;
    bit          last = 1'b1;  // the packet's last offer
    bit          err;
    bit          bank;  // from its lane entry
    bit          old;  // entered before a switch took effect
    byte unsigned data[];
  endclass

  class exp_c;
    int          id;
    int          port;
    bit          err;
    bit          old;
    bit          finishes;  // copy of the packet's last offer
    int          hold;
    int          hnew;
    int          len;
    byte unsigned data[];
    ptp_c        ptp;
  endclass

  typedef struct {
    bit              sop;
    bit              eop;
    bit              last;
    int              bytes;
    bit              err;
    int              id;
    logic [SEG_W-1:0] data;
  } seg_t;

  rec_c rec_list[$];
  buf_c buf_list[$];
  exp_c exp_list[$];
  seg_t seg_list[$];

  int     last_old_id;  // last old-bank packet, when its last offer is sent
  longint last_old_cycle;

  int next_id;
  int exp_mismatch;
  int exp_drops;
  int exp_dp_err;
  int exp_discards;  // last offers discarded at pairing
  int exp_sent;
  int exp_finals;  // copies sent from last offers
  int exp_missed;
  int exp_int_missed;
  int errors;
  real min_util;
  int max_latency;

  // Coverage of the cases the realigner must handle
  bit   seen_shift[64];
  bit   seen_hold[64];
  bit   seen_hnew[64];
  int   seen_four_sop;
  int   seen_pad;
  int   seen_tail1;
  int   seen_jumbo;
  int   seen_drop;
  int   seen_drop_err;  // drop and a deparse error on one record
  int   seen_dp_err;
  int   seen_buf_only;
  int   seen_rec_only;
  int   seen_stall;
  int   seen_bank_err;
  int   seen_bank_drop;
  int   seen_ptp_four;  // four updated SOPs in a taken beat
  int   seen_ptp_held;  // cycles an updated SOP beat waits
  int   seen_ptp_long;  // waits of 1,000 cycles or more
  int   seen_ptp_spill;  // field or checksum bytes in a later beat
  int   seen_ptp_missed;
  int   seen_ptp_zero_udp;  // checksum result 0x0000 sent as 0xFFFF
  int   seen_ptp_zero_tcp;  // checksum result 0x0000 sent as it is
  int   seen_ptp_zero_field;  // new field zero, partial sum zero
  int   seen_end_in_hold;
  int   seen_int_both;  // INT SOPs taken with both fields
  int   seen_int_ts;  // with the timestamp alone
  int   seen_int_lat;  // with the latency alone
  int   seen_int_held;  // cycles an INT SOP beat waits
  int   seen_int_spill;  // INT bytes in a later beat
  int   seen_int_negative;  // latency clamped to zero
  int   seen_int_saturated;  // latency clamped to all ones
  int   seen_int_missed;
  int   seen_copy_sent;  // copies sent from an offer before the last
  int   seen_copy_drop;  // earlier offers discarded at pairing
  int   seen_mark;  // marked records discarded
  int   seen_short_group;  // last offers left without a return
  int   seen_group16;  // groups of 16 offers
  bit   seen_change[129];
  bit   seen_out_len[130];

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  // MODEL
  // The expected egress stream follows from the two ID-ordered streams alone.
  // A marked record is discarded when it reaches the head. Each offer pairs
  // like a packet of its own, and only a last offer finishes its packet.
  function automatic void model_pair(ref rec_c recs[$], ref buf_c bufs[$]);
    int i = 0;
    int j = 0;
    while (i < recs.size()) begin
      int diff;
      if (recs[i].mark) begin
        exp_mismatch++;
        seen_mark++;
        i++;
        continue;
      end
      if (j >= bufs.size()) break;
      diff = (recs[i].id - bufs[j].id) & 16'hFFFF;
      if (diff == 0) begin
        if (recs[i].drop || recs[i].err != 0 || recs[i].bank != bufs[j].bank) begin
          if (bufs[j].last) exp_discards++;
          else seen_copy_drop++;
          if (recs[i].drop) exp_drops++;
          else exp_dp_err++;
        end else begin
          exp_c e = new();
          int body = bufs[j].len - recs[i].hold;
          int raw = recs[i].hnew + body;
          e.id    = recs[i].id;
          e.port  = recs[i].port;
          e.err   = bufs[j].err;
          e.old   = bufs[j].old;
          e.finishes = bufs[j].last;
          if (!bufs[j].last) seen_copy_sent++;
          e.hold = recs[i].hold;
          e.hnew = recs[i].hnew;
          e.len  = (raw < MIN_LEN) ? MIN_LEN : raw;
          e.ptp  = recs[i].ptp;
          if (e.ptp != null && e.ptp.miss) exp_missed++;
          if (e.ptp != null && e.ptp.int_miss) exp_int_missed++;
          e.data = new[e.len];
          for (int b = 0; b < e.len; b++) e.data[b] = 8'h00;
          for (int b = 0; b < recs[i].hnew; b++) e.data[b] = recs[i].hdr[b];
          for (int b = 0; b < body; b++) e.data[recs[i].hnew + b] = bufs[j].data[recs[i].hold + b];
          exp_list.push_back(e);
        end
        i++;
        j++;
      end else if (diff < 16'h8000) begin
        exp_mismatch++;
        if (bufs[j].last) exp_discards++;
        if (bufs[j].last && j > 0 && bufs[j-1].id == bufs[j].id) seen_short_group++;
        j++;
      end else begin
        exp_mismatch++;
        i++;
      end
    end
  endfunction

  // STIMULUS
  function automatic rec_c make_rec(int id, int hold, int hnew);
    rec_c r = new();
    r.id   = id & 16'hFFFF;
    r.port = rand_range(0, 255);
    r.bank = 1'($urandom_range(1));
    r.hold = hold;
    r.hnew = hnew;
    r.hdr  = new[PHV_BYTES];
    for (int b = 0; b < PHV_BYTES; b++) r.hdr[b] = (b < hnew) ? 8'($urandom) : 8'h00;
    add_ptp(r);
    return r;
  endfunction

  // With the time stopped and a byte time of zero the egress time is the
  // time itself, so the correction and checksum word can be set up for the
  // cases where a sum is zero: a result of 0x0000 with and without UDP, and
  // a new field of zero with a partial sum of zero.
  bit ptp_corner;

  function automatic void set_corner(ptp_c p);
    int kind = rand_range(0, 3);
    p.byte_time = 0;
    if (kind == 2) begin
      p.c       = 64'hFFFF;
      p.word    = 16'hFFFF;
      p.ingress = p.c + ts + p.delay;
    end else if (kind < 2) begin
      automatic longint unsigned field = p.c + ts - p.ingress + p.delay;
      p.udp = (kind == 0);
      for (int w = 0; w < 65536; w++) begin
        p.word = w;
        if (ones_sum(64'(~w & 16'hFFFF) + 64'(~word_sum(p.c) & 16'hFFFF) + 64'(word_sum(field))) ==
            16'hFFFF)
          break;
      end
    end
  endfunction

  // INT fields on int_pct percent of the records given a time job. The
  // fields and the checksum word start at one parity, as the INT stack has
  // them 4-byte aligned in the L4 header, and never overlap. The residence
  // time is set up near a chosen R, so the latency also clamps at both ends.
  int int_pct;

  function automatic bit int_free(int at, int n, int field_at, int field_n);
    return at + n <= field_at || at >= field_at + field_n;
  endfunction

  function automatic void add_int(rec_c r, ptp_c p);
    int parity = rand_range(0, 1);
    int span = r.hnew - parity;
    int pick = rand_range(0, 3);
    longint unsigned residence;
    p.int_job = 1'b1;
    p.ts_en   = (pick != 1 && span >= 8);
    p.lat_en  = (pick != 2 && span >= (p.ts_en ? 12 : 4)) || !p.ts_en;
    if (p.ts_en) p.field_pos = parity + 2 * rand_range(0, (span - 8) / 2);
    if (p.lat_en) begin
      int tries = 0;
      do begin
        p.lat_pos = parity + 2 * rand_range(0, (span - 4) / 2);
        tries++;
      end while (tries < 200 && p.ts_en && !int_free(p.lat_pos, 4, p.field_pos, 8));
      if (tries >= 200) p.lat_en = 1'b0;
    end
    p.csum_en = span >= 2 && rand_range(0, 9) != 0;
    if (p.csum_en) begin
      int tries = 0;
      do begin
        p.csum_pos = parity + 2 * rand_range(0, (span - 2) / 2);
        tries++;
      end while (tries < 200 && (p.ts_en && !int_free(p.csum_pos, 2, p.field_pos, 8) ||
                                 p.lat_en && !int_free(p.csum_pos, 2, p.lat_pos, 4)));
      if (tries >= 200) p.csum_en = 1'b0;
    end
    p.en           = 1'b1;
    p.udp          = 1'(rand_range(0, 1));
    p.ingress      = ts - 64'(rand_range(0, 1 << 30));
    p.byte_time    = (rand_range(0, 3) == 0) ? $urandom : PTP_BT_RESET;
    p.word         = $urandom_range(16'hFFFF);
    p.egress_delay = 64'(signed'($urandom));
    p.ts_old       = 64'hFFFF_FFFF_FFFF_FFFF;
    p.lat_old      = 32'hFFFF_FFFF;
    if (rand_range(0, 3) == 0) p.ts_old = {$urandom, $urandom};
    if (rand_range(0, 3) == 0) p.lat_old = $urandom;
    case (rand_range(0, 7))
      0: residence = -64'(rand_range(1, 1 << 30)) << 16;
      1: residence = (64'h1_0000_0000_0000 + 64'(rand_range(0, 1 << 30))) << (rand_range(0, 8));
      2: residence = 64'h0000_FFFF_0000_0000 + 64'(rand_range(0, 1 << 30));
      3: residence = 64'(rand_range(0, 1 << 28));
      4: residence = {$urandom, $urandom};
      default: residence = 64'(rand_range(0, 1 << 30)) << rand_range(0, 16);
    endcase
    p.delay = residence + p.ingress - ts;
    if (p.ts_en) for (int b = 0; b < 8; b++) r.hdr[p.field_pos + b] = 8'(p.ts_old >> (56 - 8 * b));
    if (p.lat_en) for (int b = 0; b < 4; b++) r.hdr[p.lat_pos + b] = 8'(p.lat_old >> (24 - 8 * b));
    if (p.csum_en) begin
      r.hdr[p.csum_pos]     = 8'(p.word >> 8);
      r.hdr[p.csum_pos + 1] = 8'(p.word);
    end
    if (rand_range(0, 7) == 0) p.int_miss = 1'b1;
  endfunction

  // A PTP update on ptp_pct percent of the records whose header holds the
  // field, placed anywhere in the header region, the checksum word apart
  // from it. A few others carry miss instead.
  int ptp_pct;

  function automatic void add_ptp(rec_c r);
    ptp_c p = new();
    if (r.hnew >= 8 && !ptp_corner && rand_range(0, 99) < ptp_pct && rand_range(0, 99) < int_pct) begin
      add_int(r, p);
    end else if (r.hnew >= 8 && rand_range(0, 99) < ptp_pct) begin
      p.en        = 1'b1;
      p.field_pos = rand_range(0, r.hnew - 8);
      p.csum_en   = (p.field_pos >= 2 || p.field_pos + 10 <= r.hnew) && rand_range(0, 9) != 0;
      if (p.csum_en) begin
        do p.csum_pos = rand_range(0, r.hnew - 2);
        while (p.csum_pos + 2 > p.field_pos && p.csum_pos < p.field_pos + 8);
      end
      p.udp       = 1'(rand_range(0, 1));
      p.c         = {$urandom, $urandom};
      p.ingress   = ts - 64'(rand_range(0, 1 << 30));
      p.delay     = (rand_range(0, 3) == 0) ? {$urandom, $urandom} : 64'(rand_range(0, 1 << 20));
      p.byte_time = (rand_range(0, 3) == 0) ? $urandom : PTP_BT_RESET;
      p.word      = $urandom_range(16'hFFFF);
      if (rand_range(0, 15) == 0) p.c = 0;
      if (rand_range(0, 15) == 0) p.word = 16'hFFFF;
      if (ptp_corner) set_corner(p);
      for (int b = 0; b < 8; b++) r.hdr[p.field_pos + b] = 8'(p.c >> (56 - 8 * b));
      if (p.csum_en) begin
        r.hdr[p.csum_pos]     = 8'(p.word >> 8);
        r.hdr[p.csum_pos + 1] = 8'(p.word);
      end
    end else if (rand_range(0, 99) < ptp_pct / 8) begin
      p.miss = 1'b1;
    end else if (rand_range(0, 99) < int_pct / 8) begin
      p.int_miss = 1'b1;
    end
    r.ptp = p;
  endfunction

  function automatic buf_c make_buf(int id, int len);
    buf_c p = new();
    p.id   = id & 16'hFFFF;
    p.len  = len;
    p.err  = ($urandom_range(15) == 0);
    p.data = new[len];
    for (int b = 0; b < len; b++) p.data[b] = 8'($urandom);
    return p;
  endfunction

  int copies_pct;  // packets drawn as groups of copies

  // A packet offered n times, every copy returned and kept
  function automatic void add_copies(int len, int hold, int hnew, int n);
    buf_c p = make_buf(next_id, len);
    for (int c = 0; c < n; c++) begin
      buf_c o = new p;
      o.last = (c == n - 1);
      buf_list.push_back(o);
      rec_list.push_back(make_rec(next_id, hold, hnew));
    end
    next_id = (next_id + 1) & 16'hFFFF;
  endfunction

  function automatic void add_pair(int len, int hold, int hnew);
    rec_c r = make_rec(next_id, hold, hnew);
    buf_c p = make_buf(next_id, len);
    rec_list.push_back(r);
    buf_list.push_back(p);
    next_id = (next_id + 1) & 16'hFFFF;
  endfunction

  // A packet offered n times with a return for each copy, each copy with a
  // header region of its own. Now and then copies lose their returns, a
  // marked return follows the group, or a marked return with an older ID
  // comes ahead of it.
  function automatic void add_group(int len, int hold, int n);
    buf_c p = make_buf(next_id, len);
    int kind = rand_range(0, 9);
    int returns = n;
    if (kind < 2) returns = rand_range(1, n - 1);
    if (kind == 3) begin
      rec_c old = make_rec(next_id - rand_range(1, 40), hold, hold);
      old.mark = 1'b1;
      rec_list.push_back(old);
    end
    for (int c = 0; c < n; c++) begin
      buf_c o = new p;
      o.last = (c == n - 1);
      buf_list.push_back(o);
    end
    for (int c = 0; c < returns; c++) begin
      int hnew = hold + rand_range(-64, 64);
      int pick = rand_range(0, 99);
      if (hnew < 0) hnew = 0;
      if (hnew > PHV_BYTES) hnew = PHV_BYTES;
      rec_list.push_back(make_rec(next_id, hold, hnew));
      if (pick < 6) rec_list[$].drop = 1'b1;
      else if (pick < 10) rec_list[$].err = rand_range(1, 2);
      else if (pick < 12) rec_list[$].flip = 1'b1;
    end
    if (kind == 2) begin
      rec_list.push_back(make_rec(next_id, hold, hold));
      rec_list[$].mark = 1'b1;
    end
    if (n == 16) seen_group16++;
    next_id = (next_id + 1) & 16'hFFFF;
  endfunction

  // One random packet of the mixed test, drawn to reach every case above
  function automatic void add_random();
    int kind = rand_range(0, 99);
    int len;
    int hold;
    int hnew;
    if (kind < 25) begin
      // net change within 64 bytes, short bodies
      len  = rand_range(1, 200);
      hold = rand_range(0, (len < WIN_BYTES) ? len : WIN_BYTES);
      hnew = hold + rand_range(-64, 64);
      if (hnew < 0) hnew = 0;
    end else if (kind < 45) begin
      // 1 to 129 bytes out after a change of at most 64 bytes
      automatic int out = rand_range(1, 129);
      automatic int change = rand_range(-64, 64);
      hnew = rand_range(0, out);
      hold = hnew - change;
      if (hold < 0) hold = 0;
      if (hold > WIN_BYTES) hold = WIN_BYTES;
      len = hold + out - hnew;
      if (len < 1) len = 1;
      if (hold > len) hold = len;
    end else if (kind < 75) begin
      len  = rand_range(1, 700);
      hold = rand_range(0, (len < WIN_BYTES) ? len : WIN_BYTES);
      hnew = rand_range(0, 320);
    end else if (kind < 85) begin
      len  = rand_range(1, 400);
      hold = rand_range(0, (len < WIN_BYTES) ? len : WIN_BYTES);
      hnew = rand_range(0, PHV_BYTES);
    end else if (kind < 93) begin
      // a one-byte tail segment after the change
      hold = rand_range(0, 128);
      hnew = rand_range(0, 200);
      len  = hold + 64 * rand_range(1, 4) + 1 - hnew;
      while (len < hold || len < 1) len += 64;
    end else if (kind < 95) begin
      len  = (rand_range(0, 1) == 0) ? 9216 : rand_range(1500, 9216);
      hold = rand_range(0, WIN_BYTES);
      hnew = rand_range(0, 320);
    end else begin
      len  = rand_range(1, 60);
      hold = rand_range(0, len);
      hnew = rand_range(0, 8);
    end

    kind = rand_range(0, 99);
    if (copies_pct > 0 && rand_range(0, 99) < copies_pct) begin
      automatic int pick = rand_range(0, 19);
      add_group(len, hold, (pick == 0) ? 16 : (pick < 3) ? rand_range(5, 15) : rand_range(2, 4));
    end else if (kind < 3) begin
      // buffer packet without a record
      buf_list.push_back(make_buf(next_id, len));
      next_id = (next_id + 1) & 16'hFFFF;
    end else if (kind < 6) begin
      // record without a buffer packet
      rec_list.push_back(make_rec(next_id, hold, hnew));
      next_id = (next_id + 1) & 16'hFFFF;
    end else begin
      add_pair(len, hold, hnew);
      if (kind < 10) rec_list[$].drop = 1'b1;
      else if (kind < 13) rec_list[$].err = rand_range(1, 2);
      // A dropped return whose program also failed counts in DROPS alone.
      // Its error code comes from the ID, so the draws that follow are unchanged.
      if (kind == 6) rec_list[$].err = 1 + (rec_list[$].id & 1);
      if (rand_range(0, 99) < (rec_list[$].drop ? 25 : 4)) rec_list[$].flip = 1'b1;
    end
  endfunction

  function automatic void note_cases();
    int i = 0;
    int j = 0;
    foreach (rec_list[k]) begin
      seen_shift[(rec_list[k].hold - rec_list[k].hnew) & 63] = 1'b1;
      seen_hold[rec_list[k].hold & 63] = 1'b1;
      seen_hnew[rec_list[k].hnew & 63] = 1'b1;
    end
    while (i < rec_list.size() && j < buf_list.size()) begin
      int diff;
      if (rec_list[i].mark) begin
        i++;
        continue;
      end
      diff = (rec_list[i].id - buf_list[j].id) & 16'hFFFF;
      if (diff == 0) begin
        int change = rec_list[i].hnew - rec_list[i].hold;
        int out = rec_list[i].hnew + buf_list[j].len - rec_list[i].hold;
        if (rec_list[i].bank != buf_list[j].bank) begin
          if (rec_list[i].drop) seen_bank_drop++;
          else seen_bank_err++;
        end
        if (rec_list[i].drop && rec_list[i].err != 0) seen_drop_err++;
        if (rec_list[i].drop) seen_drop++;
        else if (rec_list[i].err != 0) seen_dp_err++;
        else begin
          if (change >= -64 && change <= 64) seen_change[change + 64] = 1'b1;
          if (out >= 1 && out <= 129) seen_out_len[out] = 1'b1;
          if (out < MIN_LEN) seen_pad++;
          if (out > 64 && out % 64 == 1) seen_tail1++;
          if (buf_list[j].len >= 9216) seen_jumbo++;
        end
        i++;
        j++;
      end else if (diff < 16'h8000) begin
        seen_buf_only++;
        j++;
      end else begin
        seen_rec_only++;
        i++;
      end
    end
  endfunction

  // Records name the bank of their buffer packet, or the other one when flipped.
  // A record without a buffer packet keeps the bank it was drawn with.
  function automatic void assign_record_banks();
    bit buf_bank[int];
    foreach (buf_list[k]) buf_bank[buf_list[k].id] = buf_list[k].bank;
    foreach (rec_list[k]) begin
      if (buf_bank.exists(rec_list[k].id)) rec_list[k].bank = buf_bank[rec_list[k].id] ^ rec_list[k].flip;
    end
  endfunction

  function automatic void build_segments();
    foreach (buf_list[k]) begin
      int segs = (buf_list[k].len + SEG_BYTES - 1) / SEG_BYTES;
      for (int s = 0; s < segs; s++) begin
        seg_t g;
        g.sop   = (s == 0);
        g.eop   = (s == segs - 1);
        g.bytes = g.eop ? buf_list[k].len - SEG_BYTES * s : SEG_BYTES;
        g.err   = g.eop && buf_list[k].err;
        g.id    = g.sop ? buf_list[k].id : 0;
        g.last  = g.sop && buf_list[k].last;
        g.data  = '0;
        for (int b = 0; b < g.bytes; b++) g.data[8*b +: 8] = buf_list[k].data[SEG_BYTES * s + b];
        seg_list.push_back(g);
      end
    end
  endfunction

  // DRIVERS
  int  rec_pos;
  int  stall_pct;          // random stall percentage of the sources
  int  ready_pct;          // egress ready percentage, 100 with the meter
  bit  paced;
  bit  full_beats;
  bit  rec_en;
  bit  buf_en;

  always @(posedge clk) begin
    if (!rst_n) begin
      hdr.valid <= '0;
      rec_pos = 0;
    end else begin
      automatic int n;
      if (hdr.valid[0] && hdr.ready) begin
        rec_pos += hdr.valid[1] ? 2 : 1;
      end
      if (!hdr.valid[0] || hdr.ready) begin
        n = rec_list.size() - rec_pos;
        if (n > 2) n = 2;
        if (!rec_en || (stall_pct > 0 && $urandom_range(99) < stall_pct)) n = 0;
        else if (n == 2 && stall_pct > 0 && $urandom_range(3) == 0) n = 1;
        hdr.valid <= (n == 2) ? 2'b11 : (n == 1) ? 2'b01 : 2'b00;
        for (int i = 0; i < 2; i++) begin
          hdr_rec_t r;
          r = '0;
          if (i < n) begin
            automatic rec_c c = rec_list[rec_pos + i];
            r.id       = ID_W'(c.id);
            r.egr_port = PORT_W'(c.port);
            r.drop     = c.drop;
            r.err      = dp_err_e'(c.err);
            r.bank     = c.bank;
            r.nooffer  = c.mark;
            r.hlen_old = OFF_W'(c.hold);
            r.hlen_new = HLEN_W'(c.hnew);
            r.ptp      = ptp_job(c.ptp);
            for (int b = 0; b < c.hnew; b++) r.hdr[8*b +: 8] = c.hdr[b];
          end
          hdr.rec[i] <= r;
        end
      end
    end
  end

  int seg_pos;

  always @(posedge clk) begin
    if (!rst_n) begin
      pbr.valid <= '0;
      seg_pos = 0;
    end else begin
      if (!(|pbr.valid) || pbr.ready) begin
        automatic int n = full_beats ? RD_SEGS : rand_range(1, RD_SEGS);
        if (n > seg_list.size() - seg_pos) n = seg_list.size() - seg_pos;
        if (!buf_en || (stall_pct > 0 && $urandom_range(99) < stall_pct)) n = 0;
        for (int s = 0; s < RD_SEGS; s++) begin
          if (s < n) begin
            automatic seg_t g = seg_list[seg_pos + s];
            pbr.valid[s]                 <= 1'b1;
            pbr.sop[s]                   <= g.sop;
            pbr.eop[s]                   <= g.eop;
            pbr.bytes[s]                 <= SEG_CNT_W'(g.eop ? g.bytes : 0);
            pbr.err[s]                   <= g.err;
            pbr.tag[s]                   <= ID_W'(g.id);
            pbr.last[s]                  <= g.last;
            pbr.data[SEG_W*s +: SEG_W]   <= g.data;
          end else begin
            pbr.valid[s] <= 1'b0;
            pbr.sop[s]   <= 1'b0;
            pbr.eop[s]   <= 1'b0;
            pbr.bytes[s] <= '0;
            pbr.err[s]   <= 1'b0;
            pbr.tag[s]   <= '0;
            pbr.last[s]  <= 1'b0;
            pbr.data[SEG_W*s +: SEG_W] <= '0;
          end
        end
        seg_pos += n;
      end
    end
  end

  assign pbr.discard = '0;

  // EGRESS SINK AND CHECKS
  int          exp_pos;
  int          sop_pos;
  bit          in_pkt;
  byte unsigned got[$];
  int          got_port;
  int          got_mismatch;
  int          got_drops;
  int          got_dp_err;
  int          got_finished;
  int          got_pkts;
  int          balance;
  longint      cycle;
  longint      last_progress;
  longint      wire_bytes;
  longint      first_sop_cycle;
  longint      last_eop_cycle;
  longint      idle_ready;
  longint unsigned ts_d1;
  longint unsigned ts_d2;
  longint unsigned ts_d3;
  int          ptp_wait;
  int          got_missed;
  int          got_int_missed;

  // Hold mode: every beat waits hold_target cycles, drawn from hold_list
  bit          hold_mode;
  int          hold_list[$];
  int          hold_pick;
  int          hold_target;
  int          hold_waited;
  bit          long_due;  // the next long hold waits for a PTP SOP beat
  int          beat_stamped;  // PTP SOPs in the presented beat

  // One byte of an updated packet for a take now. A byte in this beat must
  // already show it, and at the take the byte joins the expected packet. The
  // packet goes on in the next beat after the last valid segment.
  task automatic ptp_byte(exp_c e, int seg, int at, byte unsigned value, bit take, ref bit spill);
    automatic int j = seg * SEG_BYTES + at;
    if (j < $countones(tx.valid) * SEG_BYTES) begin
      if (tx.data[8*j +: 8] !== value) begin
        $error("id %0d: PTP byte %0d is %02x, expected %02x for a take in this cycle%s", e.id, at,
               tx.data[8*j +: 8], value, take ? "" : " (beat held)");
        errors++;
      end
    end else begin
      spill = 1'b1;
    end
    if (take && at < e.len) e.data[at] = value;
  endtask
  int          hold_after_old;  // egress held this long after the last old packet
  int          hold_left;

  task automatic check_packet();
    exp_c e;
    if (exp_pos >= exp_list.size()) begin
      $error("packet leaves with nothing expected");
      errors++;
      return;
    end
    e = exp_list[exp_pos];
    if (got.size() != e.len) begin
      $error("id %0d: %0d bytes out, expected %0d (H %0d H' %0d)", e.id, got.size(), e.len, e.hold, e.hnew);
      errors++;
    end else begin
      for (int b = 0; b < e.len; b++) begin
        if (got[b] !== e.data[b]) begin
          $error("id %0d: byte %0d is %02x, expected %02x (H %0d H' %0d len %0d)",
                 e.id, b, got[b], e.data[b], e.hold, e.hnew, e.len);
          errors++;
          break;
        end
      end
    end
    exp_sent++;
    if (e.finishes) exp_finals++;
    if (got_port != e.port) begin
      $error("id %0d: port %0d, expected %0d", e.id, got_port, e.port);
      errors++;
    end
    exp_pos++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      tx.ready      <= 1'b0;
      exp_pos       = 0;
      sop_pos       = 0;
      in_pkt        = 1'b0;
      balance       = METER_CAP;
      hold_left     = 0;
      cycle         = 0;
      last_progress = 0;
    end else begin
      automatic int debit = 0;
      cycle++;
      got_mismatch += int'(mismatch);
      got_drops    += int'(drops);
      got_dp_err   += int'(dp_err);
      got_finished += int'(finished);
      got_missed   += int'(ptp_missed);
      got_int_missed += int'(int_missed);
      check_switch();

      // PTP updates of the presented beat, for a take in this cycle
      if (|tx.valid) begin
        automatic int ahead = 0;
        automatic int n = 0;
        automatic int missed = 0;
        automatic int int_count = 0;
        automatic int stamped = 0;
        automatic int int_stamped = 0;
        for (int s = 0; s < SEGS; s++) begin
          if (!tx.valid[s]) continue;
          if (tx.sop[s] && sop_pos + n < exp_list.size()) begin
            automatic exp_c e = exp_list[sop_pos + n];
            if (e.ptp != null && e.ptp.en && e.ptp.int_job) begin
              automatic longint unsigned stamp;
              automatic int unsigned latency;
              automatic int unsigned word;
              automatic bit spill = 1'b0;
              int_expect(e.ptp, ts_d3, ahead, stamp, latency, word);
              if (e.ptp.ts_en) begin
                for (int b = 0; b < 8; b++) begin
                  ptp_byte(e, s, e.ptp.field_pos + b, 8'(stamp >> (56 - 8 * b)), tx.ready, spill);
                end
              end
              if (e.ptp.lat_en) begin
                for (int b = 0; b < 4; b++) begin
                  ptp_byte(e, s, e.ptp.lat_pos + b, 8'(latency >> (24 - 8 * b)), tx.ready, spill);
                end
              end
              if (e.ptp.csum_en) begin
                ptp_byte(e, s, e.ptp.csum_pos, 8'(word >> 8), tx.ready, spill);
                ptp_byte(e, s, e.ptp.csum_pos + 1, 8'(word), tx.ready, spill);
              end
              if (tx.ready) begin
                if (spill) seen_int_spill++;
                if (e.ptp.ts_en && e.ptp.lat_en) seen_int_both++;
                else if (e.ptp.ts_en) seen_int_ts++;
                else seen_int_lat++;
                if (e.ptp.lat_en && latency == 0) seen_int_negative++;
                if (e.ptp.lat_en && latency == 32'hFFFF_FFFF) seen_int_saturated++;
              end
              int_stamped++;
            end else if (e.ptp != null && e.ptp.en) begin
              automatic longint unsigned field;
              automatic int unsigned word;
              automatic bit spill = 1'b0;
              ptp_expect(e.ptp, ts_d3, ahead, field, word);
              for (int b = 0; b < 8; b++) begin
                ptp_byte(e, s, e.ptp.field_pos + b, 8'(field >> (56 - 8 * b)), tx.ready, spill);
              end
              if (e.ptp.csum_en) begin
                ptp_byte(e, s, e.ptp.csum_pos, 8'(word >> 8), tx.ready, spill);
                ptp_byte(e, s, e.ptp.csum_pos + 1, 8'(word), tx.ready, spill);
              end
              if (tx.ready && spill) seen_ptp_spill++;
              if (tx.ready && e.ptp.csum_en) begin
                automatic int unsigned raw = ones_sum(64'(~e.ptp.word & 16'hFFFF) +
                                                      64'(~word_sum(e.ptp.c) & 16'hFFFF) +
                                                      64'(word_sum(field)));
                if (raw == 16'hFFFF && e.ptp.udp) seen_ptp_zero_udp++;
                if (raw == 16'hFFFF && !e.ptp.udp) seen_ptp_zero_tcp++;
                if (field == 0 && e.ptp.word == 16'hFFFF && word_sum(e.ptp.c) == 16'hFFFF)
                  seen_ptp_zero_field++;
              end
              stamped++;
            end
            if (e.ptp != null && e.ptp.miss) missed++;
            if (e.ptp != null && e.ptp.int_miss) int_count++;
            n++;
          end
          ahead += tx.eop[s] ? int'(tx.bytes[s]) + WIRE_EXTRA : SEG_BYTES;
        end
        if (tx.ready) begin
          if (int'(ptp_missed) != missed) begin
            $error("ptp_missed %0d with %0d SOPs taken that carry miss", ptp_missed, missed);
            errors++;
          end
          if (int'(int_missed) != int_count) begin
            $error("int_missed %0d with %0d SOPs taken that carry int_miss", int_missed, int_count);
            errors++;
          end
          seen_ptp_missed += missed;
          seen_int_missed += int_count;
          if (stamped == SEGS) seen_ptp_four++;
          if (stamped > 0 && ptp_wait >= 1000) seen_ptp_long++;
          ptp_wait = 0;
        end else if (stamped > 0 || int_stamped > 0) begin
          if (stamped > 0) seen_ptp_held++;
          if (int_stamped > 0) seen_int_held++;
          ptp_wait++;
        end
        beat_stamped = stamped;
      end else begin
        beat_stamped = 0;
      end
      if (!tx.ready && int_missed != 0) begin
        $error("int_missed %0d without a transfer", int_missed);
        errors++;
      end
      if (!tx.ready && ptp_missed != 0) begin
        $error("ptp_missed %0d without a transfer", ptp_missed);
        errors++;
      end
      ts_d3 = ts_d2;
      ts_d2 = ts_d1;
      ts_d1 = ts;
      if (tx.ready && pkts_out != 3'($countones(tx.valid & tx.sop))) begin
        $error("pkts_out %0d with %0d SOPs taken", pkts_out, $countones(tx.valid & tx.sop));
        errors++;
      end
      if (!tx.ready && pkts_out != 0) begin
        $error("pkts_out %0d without a transfer", pkts_out);
        errors++;
      end
      got_pkts += int'(pkts_out);
      if (tx.ready && |tx.valid) begin
        last_progress = cycle;
        if (!$onehot0(tx.valid + 4'd1)) begin
          $error("egress valid %b is not a prefix", tx.valid);
          errors++;
        end
        if ($countones(tx.valid & tx.sop) == SEGS) seen_four_sop++;
        for (int s = 0; s < SEGS; s++) begin
          if (!tx.valid[s]) continue;
          if (tx.discard[s]) begin
            $error("egress discard set");
            errors++;
          end
          if (tx.sop[s]) begin
            if (in_pkt) begin
              $error("SOP inside a packet");
              errors++;
            end
            in_pkt = 1'b1;
            got.delete();
            got_port = int'(tx.tag[s][PORT_W-1:0]);
            if (tx.tag[s][ID_W-1:PORT_W] != '0) begin
              $error("egress tag upper bits set");
              errors++;
            end
            if (sop_pos < exp_list.size()) begin
              debit += exp_list[sop_pos].len + WIRE_EXTRA;
              wire_bytes += exp_list[sop_pos].len + WIRE_EXTRA;
            end
            if (first_sop_cycle < 0) first_sop_cycle = cycle;
            sop_pos++;
          end else if (!in_pkt) begin
            $error("segment outside a packet");
            errors++;
            continue;
          end
          for (int b = 0; b < (tx.eop[s] ? int'(tx.bytes[s]) : SEG_BYTES); b++) begin
            got.push_back(tx.data[SEG_W*s + 8*b +: 8]);
          end
          if (tx.eop[s]) begin
            if (tx.bytes[s] == 0 || tx.bytes[s] > SEG_BYTES) begin
              $error("EOP byte count %0d", tx.bytes[s]);
              errors++;
            end
            if (exp_pos < exp_list.size() && tx.err[s] !== exp_list[exp_pos].err) begin
              $error("id %0d: err %0b, expected %0b", exp_list[exp_pos].id, tx.err[s], exp_list[exp_pos].err);
              errors++;
            end
            // An old packet holds the switch until the copy of its last offer
            // leaves. The copies of its earlier offers never finish it.
            if (exp_pos < exp_list.size() && exp_list[exp_pos].old && exp_list[exp_pos].finishes) begin
              if (!dcfg.pending) begin
                $error("id %0d: switch ended before this old-bank packet left", exp_list[exp_pos].id);
                errors++;
              end
              if (exp_list[exp_pos].id == last_old_id) begin
                last_old_cycle = cycle;
                hold_left      = hold_after_old;
              end
            end
            check_packet();
            in_pkt = 1'b0;
            last_eop_cycle = cycle;
          end
        end
      end else if (tx.ready && in_pkt) begin
        idle_ready++;
      end
      if (!tx.ready && |tx.valid) seen_stall++;

      // Egress ready, random, held for a number of cycles on every beat,
      // paced by the deficit meter, or held after the last old-bank packet
      if (hold_left > 0) begin
        if (dcfg.switch_done) seen_end_in_hold++;
        hold_left--;
        tx.ready <= 1'b0;
      end else if (hold_mode) begin
        // A long hold is kept for the next beat with a PTP SOP, and until then
        // every beat waits a cycle so that it can be seen before its take.
        if (|tx.valid && !tx.ready) begin
          if (long_due && beat_stamped > 0) begin
            hold_target = 3000;
            long_due    = 1'b0;
          end
          hold_waited++;
        end else if (|tx.valid) begin
          if (hold_pick % 101 == 100) long_due = 1'b1;
          hold_target = hold_list[hold_pick % hold_list.size()];
          if (long_due && hold_target == 0) hold_target = 1;
          hold_pick++;
          hold_waited = 0;
        end
        tx.ready <= (hold_waited >= hold_target);
      end else if (paced) begin
        automatic int next_balance = balance - debit + METER_RATE;
        if (next_balance > METER_CAP) next_balance = METER_CAP;
        balance   = next_balance;
        tx.ready <= (next_balance >= 0);
      end else begin
        tx.ready <= ($urandom_range(99) < ready_pct);
      end

      if (cycle - last_progress > WATCHDOG) begin
        $fatal(1, "no egress progress for %0d cycles (%0d of %0d packets out)",
               WATCHDOG, exp_pos, exp_list.size());
      end
    end
  end

  // FIRST ALLOCATION AFTER RESET
  // The first job of a reset is made with one record in the pairing queue,
  // its buffer packet taken wholly before the record or starting after it.
  // Only ports are watched, so that the netlist run counts the case as well.
  // finals_made moves a cycle after the allocation, and no other record is
  // offered in the phase, so the record count at that point is the queue's.
  int     single_case;  // 0 off, 1 buffer packet first, 2 record first
  int     single_reached[3];
  bit     first_alloc_done;
  int     first_recs;  // records taken since reset
  longint first_cycle;
  longint first_rec_cycle;
  longint first_sop_taken;
  longint first_eop_taken;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_alloc_done = 1'b0;
      first_recs       = 0;
      first_cycle      = 0;
      first_rec_cycle  = -1;
      first_sop_taken  = -1;
      first_eop_taken  = -1;
    end else begin
      first_cycle++;
      if (hdr.valid[0] === 1'b1 && hdr.ready === 1'b1) begin
        if (first_rec_cycle < 0) first_rec_cycle = first_cycle;
        first_recs += hdr.valid[1] ? 2 : 1;
      end
      if (pbr.ready === 1'b1) begin
        for (int s = 0; s < RD_SEGS; s++) begin
          if (pbr.valid[s] && pbr.sop[s] && first_sop_taken < 0) first_sop_taken = first_cycle;
          if (pbr.valid[s] && pbr.eop[s] && first_eop_taken < 0) first_eop_taken = first_cycle;
        end
      end

      if (!first_alloc_done && finals_made !== 8'd0) begin
        first_alloc_done = 1'b1;
        if (single_case != 0) begin
          automatic bit order_ok = (single_case == 1) ?
              (first_eop_taken >= 0 && first_eop_taken < first_rec_cycle) :
              (first_rec_cycle >= 0 && first_sop_taken > first_rec_cycle);
          if (finals_made === 8'd1 && first_recs == 1 && order_ok) begin
            single_reached[single_case]++;
            $display("single record at the first allocation, buffer packet %s the record: record taken in cycle %0d, buffer packet in cycles %0d to %0d",
                     (single_case == 1) ? "before" : "after", first_rec_cycle, first_sop_taken, first_eop_taken);
          end else begin
            $error("first allocation with finals_made %0d after %0d records, record taken in cycle %0d, buffer packet in cycles %0d to %0d",
                   finals_made, first_recs, first_rec_cycle, first_sop_taken, first_eop_taken);
            errors++;
          end
        end
      end
    end
  end

  // BANK MODEL
  // A window that enters the lanes in the second cycle after switch_req or
  // later takes the new bank. The switch holds until every packet that
  // entered before that has been sent or discarded.
  bit     exp_active;
  bit [1:0] exp_loaded;
  int     exp_switches;
  int     got_done;
  bit     pending_prev;
  longint switch_cycle;  // last cycle with switch_req
  longint force_cycle;  // last cycle with force_req
  longint drop_cycle;  // first DROPS pulse since clear_events
  longint done_cycle;  // last switch_done

  task automatic reset_bank_model();
    exp_active     = 1'b0;
    exp_loaded     = 2'b00;
    exp_switches   = 0;
    got_done       = 0;
    pending_prev   = 1'b0;
    last_old_id    = -1;
    last_old_cycle = -1;
  endtask

  function automatic void model_switch();
    exp_loaded[!exp_active] = 1'b1;
    exp_active = !exp_active;
    exp_switches++;
  endfunction

  function automatic void clear_events();
    switch_cycle = -1;
    force_cycle  = -1;
    drop_cycle   = -1;
    done_cycle   = -1;
  endfunction

  // Called once a cycle by the egress sink
  function automatic void check_switch();
    if (dcfg.switch_req) switch_cycle = cycle;
    if (dcfg.force_req) force_cycle = cycle;
    if (drops != '0 && drop_cycle < 0) drop_cycle = cycle;
    if (dcfg.switch_done) done_cycle = cycle;
    if (dcfg.switch_done) begin
      got_done++;
      if (dcfg.pending || !pending_prev) begin
        $error("switch_done without the pending switch ending");
        errors++;
      end
    end else if (pending_prev && !dcfg.pending) begin
      $error("pending switch ended without switch_done");
      errors++;
    end
    if (dcfg.pending && last_old_cycle >= 0 && cycle - last_old_cycle > SWITCH_END) begin
      $error("switch still pending %0d cycles after its last packet (id %0d) left", SWITCH_END, last_old_id);
      errors++;
      last_old_cycle = -1;
    end
    if (!dcfg.pending) last_old_cycle = -1;
    pending_prev = dcfg.pending;
  endfunction

  task automatic check_bank_state(string where);
    #1;
    if (dcfg.active !== exp_active || dcfg.loaded !== exp_loaded || dcfg.pending !== 1'b0) begin
      $error("%s: active %b loaded %b pending %b, expected %b, %b and 0", where, dcfg.active,
             dcfg.loaded, dcfg.pending, exp_active, exp_loaded);
      errors++;
    end
    if (got_done != exp_switches) begin
      $error("%s: %0d switch ends for %0d switches", where, got_done, exp_switches);
      errors++;
    end
  endtask

  // LANE ENTRIES
  // One entry for every packet, at its last offer, in order, up to two a
  // cycle. With switch_at set, switch_req goes high before offer switch_at.
  // The earlier offers of a packet take the bank of its entry.
  task automatic enter_lanes(int switch_at);
    int k = 0;
    int since = -1;
    while (k < buf_list.size() || (switch_at >= k && since < 0)) begin
      automatic int n = rand_range(0, 2);
      @(posedge clk);
      dcfg.switch_req <= 1'b0;
      if (since >= 0) since++;
      if (switch_at >= 0 && switch_at <= k && since < 0) begin
        dcfg.switch_req <= 1'b1;
        since = 0;
        model_switch();
      end
      for (int i = 0; i < 2; i++) begin
        automatic lane_in_t lane = '0;
        while (k < buf_list.size() && !buf_list[k].last) k++;
        if (i < n && k < buf_list.size()) begin
          buf_list[k].old  = (switch_at >= 0 && since < 2);
          buf_list[k].bank = (since >= 0 && since < 2) ? !exp_active : exp_active;
          lane.pkt  = 1'b1;
          lane.bank = buf_list[k].bank;
          lane.meta.id = ID_W'(buf_list[k].id);
          k++;
        end
        lanes.lane[i] <= lane;
      end
    end
    @(posedge clk);
    dcfg.switch_req <= 1'b0;
    lanes.lane      <= '0;
    for (int j = buf_list.size() - 2; j >= 0; j--) begin
      if (!buf_list[j].last) begin
        buf_list[j].bank = buf_list[j+1].bank;
        buf_list[j].old  = buf_list[j+1].old;
      end
    end
  endtask

  // PHASES
  // Records wait for their banks, which the lane entries decide
  task automatic start_phase(int switch_at = -1);
    bit rec_was = rec_en;
    rec_en = 1'b0;
    exp_list.delete();
    enter_lanes(switch_at);
    assign_record_banks();
    model_pair(rec_list, buf_list);
    note_cases();
    build_segments();
    last_old_id = -1;
    foreach (buf_list[k]) begin
      if (buf_list[k].old) begin
        last_old_id = -1;
        foreach (exp_list[e]) begin
          if (exp_list[e].id == buf_list[k].id && exp_list[e].finishes) last_old_id = buf_list[k].id;
        end
      end
    end
    exp_pos = 0;
    sop_pos = 0;
    rec_en  = rec_was;
  endtask

  task automatic wait_switch_end(int limit);
    longint start = cycle;
    while (dcfg.pending && cycle - start <= limit) @(posedge clk);
    #1;
    if (dcfg.pending) begin
      $error("switch still pending %0d cycles on", limit);
      errors++;
    end
  endtask

  task automatic wait_drained();
    while (exp_pos < exp_list.size() || rec_pos < rec_list.size() || seg_pos < seg_list.size()) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    wait_switch_end(SWITCH_END);
  endtask

  task automatic clear_lists();
    rec_list.delete();
    buf_list.delete();
    seg_list.delete();
    exp_list.delete();
    rec_pos = 0;
    seg_pos = 0;
    exp_pos = 0;
    sop_pos = 0;
  endtask

  // Paced run of one packet shape, egress utilisation over the run, each
  // packet offered and returned copies times
  task automatic paced_run(string name, int count, int len, int hold, int hnew, int copies = 1);
    real util;
    clear_lists();
    for (int i = 0; i < count; i += copies) add_copies(len, hold, hnew, copies);
    paced      = 1'b1;
    full_beats = 1'b1;
    stall_pct  = 0;
    start_phase();
    wire_bytes      = 0;
    idle_ready      = 0;
    first_sop_cycle = -1;
    rec_en          = 1'b1;
    buf_en          = 1'b1;
    wait_drained();
    util = real'(wire_bytes) / (real'(METER_RATE) * real'(last_eop_cycle - first_sop_cycle + 1));
    $display("utilisation %s: %0d packets of %0d bytes, H %0d H' %0d: %.3f of 400 Gb/s, %0d ready cycles idle inside packets",
             name, count, len, hold, hnew, util, idle_ready);
    if (util < min_util) begin
      $error("utilisation %s %.3f below %.3f", name, util, min_util);
      errors++;
    end
    paced      = 1'b0;
    full_beats = 1'b0;
  endtask

  // Record to first egress segment with the buffer packet already waiting
  task automatic latency_run(int hold, int hnew, int len);
    longint start;
    clear_lists();
    add_pair(len, hold, hnew);
    paced     = 1'b0;
    ready_pct = 100;
    stall_pct = 0;
    rec_en    = 1'b0;
    buf_en    = 1'b1;
    start_phase();
    repeat (30) @(posedge clk);
    rec_en = 1'b1;
    @(posedge clk);
    start = cycle;
    while (!(|tx.valid)) @(posedge clk);
    $display("latency: record valid to first egress segment %0d cycles (H %0d H' %0d, %0d bytes)",
             cycle - start, hold, hnew, len);
    if (cycle - start > max_latency) max_latency = int'(cycle - start);
    wait_drained();
  endtask

  // Event totals since the last check
  task automatic clear_totals();
    got_mismatch = 0;
    got_drops    = 0;
    got_dp_err   = 0;
    got_finished = 0;
    got_pkts     = 0;
    got_missed   = 0;
    exp_missed   = 0;
    got_int_missed = 0;
    exp_int_missed = 0;
    exp_mismatch = 0;
    exp_drops    = 0;
    exp_dp_err   = 0;
    exp_discards = 0;
    exp_sent     = 0;
    exp_finals   = 0;
  endtask

  task automatic check_totals();
    if (got_mismatch != exp_mismatch) begin
      $error("mismatch events %0d, expected %0d", got_mismatch, exp_mismatch);
      errors++;
    end
    if (got_drops != exp_drops || got_dp_err != exp_dp_err) begin
      $error("drops %0d and deparse errors %0d, expected %0d and %0d", got_drops, got_dp_err, exp_drops, exp_dp_err);
      errors++;
    end
    if (got_finished != exp_finals + exp_discards) begin
      $error("%0d packets finished, expected %0d sent and %0d discarded at their last offers", got_finished,
             exp_finals, exp_discards);
      errors++;
    end
    if (got_pkts != exp_sent) begin
      $error("pkts_out total %0d, expected %0d", got_pkts, exp_sent);
      errors++;
    end
    if (got_missed != exp_missed) begin
      $error("ptp_missed total %0d, expected %0d", got_missed, exp_missed);
      errors++;
    end
    if (got_int_missed != exp_int_missed) begin
      $error("int_missed total %0d, expected %0d", got_int_missed, exp_int_missed);
      errors++;
    end
    clear_totals();
  endtask

  // One kept packet straight after a reset, its buffer packet in one beat
  // given wholly before the record or only once the record is queued
  task automatic single_run(bit buffer_first, int len, int hold, int hnew);
    longint start;
    clear_lists();
    add_pair(len, hold, hnew);
    paced      = 1'b0;
    full_beats = 1'b1;
    stall_pct  = 0;
    ready_pct  = 100;
    rec_en     = 1'b0;
    buf_en     = 1'b0;
    start_phase();
    single_case = buffer_first ? 1 : 2;

    if (buffer_first) buf_en = 1'b1;
    else rec_en = 1'b1;
    start = cycle;
    while ((buffer_first ? first_eop_taken : first_rec_cycle) < 0 && cycle - start < 100) @(posedge clk);
    repeat (8) @(posedge clk);
    if (finals_made !== 8'd0) begin
      $error("a job was made before the %s arrived", buffer_first ? "record" : "buffer packet");
      errors++;
    end
    if (buffer_first) rec_en = 1'b1;
    else buf_en = 1'b1;

    wait_drained();
    single_case = 0;
    full_beats  = 1'b0;
    check_totals();
    check_bank_state("single record");
    clear_lists();
  endtask

  task automatic reset_run(int count);
    clear_lists();
    for (int i = 0; i < count; i++) add_random();
    add_pair(100, 20, 30);
    stall_pct = 20;
    ready_pct = 70;
    start_phase();
    rec_en = 1'b1;
    buf_en = 1'b1;
    repeat (rand_range(50, 400)) @(posedge clk);
    $display("reset at %0d of %0d packets out", exp_pos, exp_list.size());
    rst_n  <= 1'b0;
    rec_en = 1'b0;
    buf_en = 1'b0;
    repeat (4) @(posedge clk);

    // The streams are flushed and IDs restart at 0
    clear_lists();
    clear_totals();
    reset_bank_model();
    next_id = 0;
    for (int i = 0; i < count; i++) add_random();
    add_pair(100, 20, 30);
    rst_n <= 1'b1;
    @(posedge clk);
    check_bank_state("after reset");
    start_phase(rand_range(0, count));
    rec_en = 1'b1;
    buf_en = 1'b1;
    wait_drained();
  endtask

  // A switch with nothing in flight ends on its own
  task automatic idle_switch();
    longint start;
    @(posedge clk);
    dcfg.switch_req <= 1'b1;
    model_switch();
    @(posedge clk);
    dcfg.switch_req <= 1'b0;
    start = cycle;
    #1;
    if (!dcfg.pending) begin
      $error("switch not pending after its request");
      errors++;
    end
    wait_switch_end(SWITCH_END);
    $display("switch with no traffic ended after %0d cycles", cycle - start);
    check_bank_state("idle switch");
  endtask

  // The egress is held once the last old-bank packet has left, with kept
  // new-bank packets paired right behind it. The switch must still end
  // within its bound of that packet's finish. Records queue up before the
  // buffer packets come in full beats, so pairing takes packets as fast as
  // the beats allow across the switch. The packets from the switch entry on
  // fill four segments, so none of them can end in the egress beat of the
  // last old packet, and each run moves the switch by one entry, so the
  // last old packet falls on every place of a pairing cycle.
  task automatic held_switch_run(int runs);
    for (int r = 0; r < runs; r++) begin
      clear_lists();
      for (int i = 0; i < 30; i++) add_pair((i < 4 + r) ? 60 : 250, 14, 14);
      paced          = 1'b0;
      full_beats     = 1'b1;
      ready_pct      = 100;
      stall_pct      = 0;
      hold_after_old = 4 * SWITCH_END;
      rec_en         = 1'b0;
      buf_en         = 1'b0;
      start_phase(4 + r);
      rec_en = 1'b1;
      repeat (12) @(posedge clk);
      buf_en = 1'b1;
      wait_drained();
      hold_after_old = 0;
      full_beats     = 1'b0;
      check_totals();
      check_bank_state("held egress at the switch end");
    end
  endtask

  // The last return of the old bank is lost, and the switch ends only when
  // forced. The late return then meets a newer buffer packet.
  task automatic force_run(int count);
    rec_c lost;
    clear_lists();
    for (int i = 0; i < count; i++) add_pair(rand_range(60, 300), rand_range(14, 60), rand_range(14, 90));
    lost = rec_list.pop_back();
    paced     = 1'b0;
    ready_pct = 100;
    stall_pct = 0;
    start_phase(buf_list.size());
    lost.bank = buf_list[$].bank;
    rec_en = 1'b1;
    buf_en = 1'b1;
    while (exp_pos < exp_list.size() || rec_pos < rec_list.size() || seg_pos < seg_list.size()) begin
      @(posedge clk);
    end
    repeat (300) @(posedge clk);
    #1;
    if (!dcfg.pending) begin
      $error("switch ended with the last old packet unpaired");
      errors++;
    end
    $display("force-complete with id %0d unpaired", buf_list[$].id);
    dcfg.force_req <= 1'b1;
    @(posedge clk);
    dcfg.force_req <= 1'b0;
    exp_mismatch++;
    exp_discards++;
    wait_switch_end(2 * SWITCH_END);
    repeat (4) @(posedge clk);
    check_totals();
    check_bank_state("forced switch end");

    clear_lists();
    rec_list.push_back(lost);
    add_pair(100, 20, 30);
    start_phase();
    wait_drained();
    check_totals();
  endtask

  // The only old-bank packet is offered twice with the egress held. The
  // return of its first copy is kept and that of its last offer is dropped,
  // so the packet finishes at that discard while its first copy still waits
  // to leave. A force-complete is written force_after cycles after
  // switch_req while the switch is pending. It takes effect no earlier than
  // FORCE_TURN cycles after the request, when every old packet has finished,
  // so the switch must end within SWITCH_END cycles of that as well.
  localparam int FORCE_TURN = 64;  // switch request to the earliest force

  task automatic discard_switch_run(int len, int force_after);
    int     id;
    longint limit;
    longint finish_due = -1;
    longint force_due = -1;
    clear_lists();
    clear_events();
    id = next_id;
    add_copies(len, 14, 14, 2);
    rec_list[$].drop = 1'b1;
    paced     = 1'b0;
    stall_pct = 0;
    ready_pct = 0;
    rec_en    = 1'b0;
    buf_en    = 1'b0;
    start_phase(buf_list.size());
    rec_en = 1'b1;
    buf_en = 1'b1;
    #1;
    limit = switch_cycle + ((force_after > FORCE_TURN) ? force_after : FORCE_TURN) + SWITCH_END + 8;

    // Events are taken at the edge, so a request set here is seen at the next
    while (cycle < limit || cycle < finish_due || cycle < force_due) begin
      @(posedge clk);
      dcfg.force_req <= 1'b0;
      #1;
      if (cycle == switch_cycle + force_after - 1 && dcfg.pending) dcfg.force_req <= 1'b1;
      if (drop_cycle >= 0 && finish_due < 0) finish_due = drop_cycle + SWITCH_END;
      if (force_cycle >= 0 && force_due < 0) begin
        force_due = ((force_cycle > switch_cycle + FORCE_TURN) ? force_cycle : switch_cycle + FORCE_TURN) +
                    SWITCH_END;
      end
      if (cycle == finish_due && done_cycle < 0) begin
        $error("id %0d: switch still pending %0d cycles after the packet finished by the discard of its last offer in cycle %0d, with a kept copy of its first offer on the held egress",
               id, SWITCH_END, drop_cycle);
        errors++;
      end
      if (cycle == force_due && done_cycle < 0) begin
        $error("id %0d: switch still pending %0d cycles after a force-complete written in cycle %0d took effect, with every old packet finished",
               id, SWITCH_END, force_cycle);
        errors++;
      end
    end

    // The case must have been reached
    if (drop_cycle < 0) begin
      $error("id %0d: last offer not discarded within %0d cycles of the switch, so the switch end is unchecked",
             id, limit - switch_cycle);
      errors++;
    end else if (done_cycle >= 0 && done_cycle <= drop_cycle) begin
      $error("id %0d: switch ended in cycle %0d, before the packet finished in cycle %0d", id, done_cycle,
             drop_cycle);
      errors++;
    end
    if (exp_pos != 0) begin
      $error("id %0d: first copy left while the egress was held", id);
      errors++;
    end

    ready_pct = 100;
    wait_drained();
    $display("switch after id %0d (%0d bytes): switch_req in cycle %0d, last offer discarded in cycle %0d, force %s, switch ended in cycle %0d, first copy left in cycle %0d",
             id, len, switch_cycle, drop_cycle,
             (force_cycle < 0) ? "not written" : $sformatf("written in cycle %0d", force_cycle), done_cycle,
             last_eop_cycle);
    check_totals();
    check_bank_state("switch after a discarded last offer");
  endtask

  // Every beat waits a drawn number of cycles on tx_ready, and every record
  // that can carries a PTP update, so updated SOP beats wait 0, 1, 2 and
  // several thousand cycles.
  task automatic hold_run(int count);
    int pct = ptp_pct;
    clear_lists();
    ptp_pct = 100;
    for (int i = 0; i < count; i++) add_random();
    add_pair(100, 20, 30);
    ptp_pct     = pct;
    stall_pct   = 0;
    hold_list   = '{0, 1, 2, 0, 3, 1, 5, 2, 0, 1, 2};
    hold_pick   = 0;
    hold_target = 0;
    hold_waited = 0;
    long_due    = 1'b0;
    hold_mode   = 1'b1;
    start_phase();
    rec_en = 1'b1;
    buf_en = 1'b1;
    wait_drained();
    hold_mode = 1'b0;
    check_totals();
  endtask

  // The checksum cases where a sum is zero, with the time stopped
  task automatic corner_run(int count);
    int pct = ptp_pct;
    clear_lists();
    ts_stop    = 1'b1;
    ptp_corner = 1'b1;
    ptp_pct    = 100;
    // The payload offset stays within the buffer packet, as the parse gives it
    for (int i = 0; i < count; i++) begin
      automatic int len = rand_range(60, 300);
      add_pair(len, rand_range(14, (len < 90) ? len : 90), rand_range(20, 120));
    end
    ptp_pct    = pct;
    ptp_corner = 1'b0;
    paced      = 1'b0;
    ready_pct  = 60;
    stall_pct  = 10;
    start_phase();
    rec_en = 1'b1;
    buf_en = 1'b1;
    wait_drained();
    ts_stop = 1'b0;
    check_totals();
  endtask

  initial begin
    int    pkts;
    string scene;
    pkts      = 3000;
    min_util  = 0.98;
    void'($value$plusargs("pkts=%d", pkts));
    void'($value$plusargs("scene=%s", scene));
    next_id   = 16'hFF00 + int'($urandom_range(255));
    stall_pct = 0;
    ready_pct = 100;
    ptp_pct   = 30;
    int_pct   = 40;
    copies_pct = 12;
    ts        = 64'h0 - 64'($urandom_range(1 << 30));
    rec_en    = 1'b0;
    buf_en    = 1'b0;
    errors    = 0;
    first_sop_cycle = -1;
    hold_after_old  = 0;
    lanes.lane      = '0;
    dcfg.switch_req = 1'b0;
    dcfg.force_req  = 1'b0;
    clear_totals();
    clear_events();
    reset_bank_model();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    check_bank_state("after reset");

    // DIRECTED SCENES
    if (scene == "switch_discard") begin
      ptp_pct = 0;
      next_id = 65405;
      // A force long after the finish, then one written before it
      discard_switch_run(600, 210);
      discard_switch_run(60, 2);
      if (errors == 0) $display("TEST PASSED");
      $finish;
    end else if (scene != "") begin
      $fatal(1, "unknown scene '%s'", scene);
    end

    // One record queued at the first allocation, once for each arrival order
    single_run(1'b1, 100, 20, 30);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    clear_lists();
    clear_totals();
    reset_bank_model();
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    check_bank_state("after the second reset");
    single_run(1'b0, 200, 40, 14);

    // A switch with nothing in flight
    idle_switch();

    // Random mix with stalls on every port, a switch among the lane entries
    for (int i = 0; i < pkts - 1; i++) add_random();
    add_pair(100, 20, 30);
    stall_pct = 20;
    ready_pct = 70;
    start_phase(rand_range(pkts / 4, 3 * pkts / 4));
    rec_en = 1'b1;
    buf_en = 1'b1;
    wait_drained();
    $display("random mix done at id %0d", next_id);
    check_totals();
    check_bank_state("random mix");

    // The egress held behind the last old-bank packet
    held_switch_run(8);

    // A forced switch end after a lost return
    force_run(20);

    // Updated SOP beats held on tx_ready
    hold_run(pkts / 6);

    // Checksum words and fields whose sums are zero
    corner_run(200);

    // Line-rate shapes with the egress paced by the deficit meter, the first
    // with a PTP update in every packet
    ptp_pct = 100;
    paced_run("60 B PTP", 1500, 60, 58, 58);
    ptp_pct = 30;
    paced_run("60 B +64", 1500, 60, 14, 78);
    paced_run("124 B -64", 1500, 124, 78, 14);
    paced_run("129 B to 65", 1500, 129, 78, 14);
    paced_run("88 B +64", 1000, 88, 14, 78);
    paced_run("152 B -64", 1000, 152, 78, 14);
    paced_run("60 B +64, 4 copies", 1500, 60, 14, 78, 4);
    paced_run("124 B -64, 16 copies", 1504, 124, 78, 14, 16);

    // Latency with an idle realigner
    max_latency = 0;
    latency_run(14, 14, 60);
    latency_run(0, 64, 300);
    latency_run(256, 0, 600);

    // Reset in mid-traffic, then traffic from the first cycles after it
    check_totals();
    reset_run(pkts / 4);
    check_totals();
    check_bank_state("end");

    $display("coverage: four SOPs in a beat %0d, padded %0d, one-byte tails %0d, jumbo %0d, drops %0d, drops with a deparse error %0d, deparse errors %0d, buffer-only %0d, record-only %0d, egress stalls %0d, bank mismatches %0d, with drop %0d, switch ends with the egress held %0d",
             seen_four_sop, seen_pad, seen_tail1, seen_jumbo, seen_drop, seen_drop_err, seen_dp_err, seen_buf_only, seen_rec_only, seen_stall,
             seen_bank_err, seen_bank_drop, seen_end_in_hold);
    $display("coverage: four PTP SOPs in a beat %0d, PTP SOP beat cycles held %0d, holds of 1,000 cycles or more %0d, PTP bytes in a later beat %0d, PTP misses %0d, zero checksum results with UDP %0d and without %0d, zero fields over a zero partial sum %0d",
             seen_ptp_four, seen_ptp_held, seen_ptp_long, seen_ptp_spill, seen_ptp_missed,
             seen_ptp_zero_udp, seen_ptp_zero_tcp, seen_ptp_zero_field);
    if (seen_ptp_four == 0 || seen_ptp_held == 0 || seen_ptp_long == 0 || seen_ptp_spill == 0 ||
        seen_ptp_missed == 0 || seen_ptp_zero_udp == 0 || seen_ptp_zero_tcp == 0 ||
        seen_ptp_zero_field == 0) begin
      $error("a required PTP case was not reached");
      errors++;
    end
    $display("coverage: INT SOPs with both fields %0d, timestamp alone %0d, latency alone %0d, INT SOP beat cycles held %0d, INT bytes in a later beat %0d, latencies clamped to zero %0d and to all ones %0d, INT misses %0d",
             seen_int_both, seen_int_ts, seen_int_lat, seen_int_held, seen_int_spill,
             seen_int_negative, seen_int_saturated, seen_int_missed);
    if (seen_int_both == 0 || seen_int_ts == 0 || seen_int_lat == 0 || seen_int_held == 0 ||
        seen_int_spill == 0 || seen_int_negative == 0 || seen_int_saturated == 0 ||
        seen_int_missed == 0) begin
      $error("a required INT case was not reached");
      errors++;
    end
    $display("coverage: copies sent from earlier offers %0d, earlier offers discarded %0d, marked records %0d, last offers without a return %0d, groups of 16 %0d",
             seen_copy_sent, seen_copy_drop, seen_mark, seen_short_group, seen_group16);
    if (seen_copy_sent == 0 || seen_copy_drop == 0 || seen_mark == 0 || seen_short_group == 0 ||
        seen_group16 == 0) begin
      $error("a required copy case was not reached");
      errors++;
    end
    if (seen_four_sop == 0 || seen_pad == 0 || seen_tail1 == 0 || seen_jumbo == 0 || seen_drop == 0 ||
        seen_drop_err == 0 || seen_dp_err == 0 || seen_buf_only == 0 || seen_rec_only == 0 || seen_stall == 0 ||
        seen_bank_err == 0 || seen_bank_drop == 0 || seen_end_in_hold == 0) begin
      $error("a required case was not reached");
      errors++;
    end
    for (int v = 0; v < 64; v++) begin
      if (!seen_shift[v] || !seen_hold[v] || !seen_hnew[v]) begin
        $error("alignment %0d not reached", v);
        errors++;
        break;
      end
    end
    for (int c = 0; c <= 128; c++) begin
      if (!seen_change[c]) begin
        $error("net change %0d not reached", c - 64);
        errors++;
        break;
      end
    end
    for (int l = 1; l <= 129; l++) begin
      if (!seen_out_len[l]) begin
        $error("output length %0d not reached", l);
        errors++;
        break;
      end
    end
    $display("coverage: single record at the first allocation with the buffer packet before it %0d, after it %0d",
             single_reached[1], single_reached[2]);
    if (single_reached[1] == 0 || single_reached[2] == 0) begin
      $error("a single record at the first allocation was not reached");
      errors++;
    end
    $display("latency: worst %0d cycles", max_latency);
    if (max_latency > MAX_LATENCY) begin
      $error("latency %0d cycles above %0d", max_latency, MAX_LATENCY);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
