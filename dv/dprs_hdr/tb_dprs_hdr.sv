// Testbench of the deparser header engines and program banks.
module tb_dprs_hdr;
  timeunit 1ns;
  timeprecision 100ps;

  import ppu_pkg::*;

  localparam int SLOTS_W   = DP_SLOTS * DP_SLOT_W;
  localparam int WATCHDOG  = 400000;
  localparam int STALL_LIMIT = 3000;  // cycles without a record while one is owed
  localparam int MAX_LAT   = 22;
  localparam int SWITCH_END = 64;  // a switch with nothing in flight ends within this

  import "DPI-C" function void dprs_gen_program(
    input int seed, output bit [DP_BENES_CTL_W-1:0] benes, output bit [SLOTS_W-1:0] slots);
  import "DPI-C" function void dprs_gen_return(
    input int seed, input bit [DP_BENES_CTL_W-1:0] benes, input bit [SLOTS_W-1:0] slots,
    input int id, input int mode, output bit [PHV_W-1:0] phv, output bit [META_W-1:0] meta);
  import "DPI-C" function void dprs_explain(
    input bit [PHV_W-1:0] phv, input bit [META_W-1:0] meta, input bit [SLOTS_W-1:0] slots);
  import "DPI-C" function int dprs_cases_missed();
  import "DPI-C" function int dprs_next_case(input int loaded, input int after, input int all);
  import "DPI-C" function int dprs_case_directed(input int target);
  import "DPI-C" function void dprs_case_phase(input int directed);
  import "DPI-C" function int dprs_case_program(
    input int target, input int seed, output bit [DP_BENES_CTL_W-1:0] benes,
    output bit [SLOTS_W-1:0] slots, output int return_seed, output int egress_delay);
  import "DPI-C" function int dprs_case_return(
    input int target, input int seed, input bit [DP_BENES_CTL_W-1:0] benes,
    input bit [SLOTS_W-1:0] slots, input int loaded, input int egress_delay, input int id,
    output bit [PHV_W-1:0] phv, output bit [META_W-1:0] meta);
  import "DPI-C" function void dprs_model(
    input bit [PHV_W-1:0] phv, input bit [META_W-1:0] meta, input bit [DP_BENES_CTL_W-1:0] benes,
    input bit [SLOTS_W-1:0] slots, input int loaded, input longint delay, input int egress_delay,
    output bit [PHV_W-1:0] hdr, output int hlen, output int err, output int kind, output int ptp_en,
    output int ptp_miss, output int int_miss, output int field_en, output int field_pos,
    output int lat_en, output int lat_pos, output longint base, output longint lat_base,
    output int csum_en, output int csum_udp, output int csum_pos, output int csum_part);

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  // DUT
  ppu_phv_if  rtn ();
  ppu_hdr_if  hdr ();
  ppu_dcfg_if dcfg ();
  ppu_lane_if lanes ();

  logic [1:0][DP_BENES_CTL_W-1:0] benes;
  dp_slot_t [1:0][DP_SLOTS-1:0]   slots;
  logic                           active;
  logic [1:0]                     loaded;
  logic [1:0]                     entered;
  logic                           entered_bank;
  logic                           force_on;
  logic                           bank_release;
  logic [ID_W-1:0]                bank_release_id;
  logic                           release_req;
  logic [ID_W-1:0]                release_id;
  logic                           hold;
  logic [1:0]                     mark;
  logic [1:0]                     pbc_valid;
  logic [1:0]                     pbc_op;
  logic [1:0][ID_W-1:0]           pbc_id;
  logic [1:0][COPIES_W-1:0]       pbc_copies;
  logic [1:0][ID_W-1:0]           rtn_id;
  logic [1:0][COPIES_W-1:0]       rtn_copies;

  // No packet enters the lanes here, so a switch ends on its own unless the
  // bench holds a kept packet unsent
  logic [7:0] held_made;
  logic [7:0] held_sent;

  assign lanes.lane = '0;
  assign active     = dcfg.active;
  assign loaded     = dcfg.loaded;

  ppu_dprs_bank u_bank (
    .clk          (clk),
    .rst_n        (rst_n),
    .lanes        (lanes.mon),
    .dcfg         (dcfg.dprs),
    .finished     (3'd0),
    .finals_made  (held_made),
    .finals_sent  (held_sent),
    .old_waiting  (1'b0),
    .entered      (entered),
    .entered_bank (entered_bank),
    .force_on     (force_on),
    .release_req  (bank_release),
    .release_id   (bank_release_id)
  );

  assign rtn_id     = {rtn.meta[1].id, rtn.meta[0].id};
  assign rtn_copies = {rtn.meta[1].copies, rtn.meta[0].copies};

  ppu_dprs_cmd u_cmd (
    .clk        (clk),
    .rst_n      (rst_n),
    .rtn_valid  (rtn.valid),
    .rtn_ready  (rtn.ready),
    .rtn_id     (rtn_id),
    .rtn_copies (rtn_copies),
    .rtn_hold   (hold),
    .rtn_mark   (mark),
    .release_req(release_req),
    .release_id (release_id),
    .pbc_valid  (pbc_valid),
    .pbc_op     (pbc_op),
    .pbc_id     (pbc_id),
    .pbc_copies (pbc_copies)
  );

  ppu_dprs_prog u_prog (
    .clk       (clk),
    .dcfg      (dcfg.dprs),
    .benes     (benes),
    .slots     (slots)
  );

  ppu_dprs_hdr u_hdr (
    .clk       (clk),
    .rst_n     (rst_n),
    .rtn       (rtn.dst),
    .hdr       (hdr.src),
    .hold      (hold),
    .mark      (mark),
    .benes     (benes),
    .slots     (slots),
    .loaded    (loaded),
    .ptp_delay      (dcfg.ptp_delay),
    .ptp_byte_time  (dcfg.ptp_byte_time),
    .ts_egress_delay(dcfg.ts_egress_delay)
  );

  // SETTINGS
  int packets;
  int failures;
  int checked;
  int cycle;

  // BANK SHADOWS
  // What the testbench wrote, and its own idea of the bank state.
  bit [DP_BENES_CTL_W-1:0] shadow_benes [2];
  bit [SLOTS_W-1:0]        shadow_slots [2];
  bit [31:0]               shadow_mem [2][DP_BANK_WORDS];
  bit [DP_BANK_WORDS-1:0]  shadow_written [2];
  bit                      write_pending;
  int                      write_bank;
  int                      write_addr;
  bit [31:0]               write_data;
  bit                      exp_active;
  bit [1:0]                exp_loaded;
  int                      pending_cycles;
  int                      switches;
  int                      served [2];  // records of each bank with both loaded

  // The upper slot word keeps only the bits that the slot has.
  function automatic logic [31:0] shadow_word(int bank, int addr);
    if (addr >= DP_BENES_WORDS && (addr - DP_BENES_WORDS) % 2 == 1) begin
      return shadow_mem[bank][addr] & {{(64 - DP_SLOT_W){1'b0}}, {(DP_SLOT_W - 32){1'b1}}};
    end
    return shadow_mem[bank][addr];
  endfunction

  task automatic rebuild_program(int bank);
    for (int w = 0; w < DP_BENES_WORDS; w++) shadow_benes[bank][32*w +: 32] = shadow_mem[bank][w];
    for (int k = 0; k < DP_SLOTS; k++) begin
      shadow_slots[bank][DP_SLOT_W*k +: 32] = shadow_mem[bank][DP_BENES_WORDS + 2*k];
      shadow_slots[bank][DP_SLOT_W*k + 32 +: DP_SLOT_W - 32] =
        shadow_mem[bank][DP_BENES_WORDS + 2*k + 1][DP_SLOT_W-33:0];
    end
  endtask

  // EXPECTED RECORDS
  typedef struct {
    hdr_rec_t        rec;
    int              accepted;
    bit [PHV_W-1:0]  data;
    bit [META_W-1:0] meta;
  } exp_t;

  exp_t exp_q [$];
  bit   pair_q [$];
  int   sent;
  int   got;
  int   min_latency;
  int   zero_udp;
  int   cap_errs;
  int   no_prog_errs;
  int   drop_recs;
  int   ptp_jobs [2];  // updates of each bank with both loaded
  int   ptp_misses;
  int   ptp_words;
  int   ptp_reg_changes;
  int   int_jobs [2];  // INT jobs with and without a checksum word
  int   int_misses;

  // PTP_DELAY, PTP_BYTE_TIME and TS_EGRESS_DELAY are those of the cycle
  // that takes the return.
  function automatic hdr_rec_t expect_rec(logic [PHV_W-1:0] data, phv_meta_t meta,
                                          logic [TS_W-1:0] delay, logic [PTP_BT_W-1:0] byte_time,
                                          logic [TS_DELAY_W-1:0] egress_delay);
    hdr_rec_t      rec;
    bit [PHV_W-1:0] region;
    int            hlen;
    int            err;
    int            kind;
    int            ptp_en;
    int            ptp_miss;
    int            int_miss;
    int            field_en;
    int            field_pos;
    int            lat_en;
    int            lat_pos;
    longint        base;
    longint        lat_base;
    int            csum_en;
    int            csum_udp;
    int            csum_pos;
    int            csum_part;
    dprs_model(data, meta, shadow_benes[meta.bank], shadow_slots[meta.bank],
               int'(exp_loaded[meta.bank]), delay, int'(egress_delay), region, hlen, err, kind,
               ptp_en, ptp_miss, int_miss, field_en, field_pos, lat_en, lat_pos, base, lat_base,
               csum_en, csum_udp, csum_pos, csum_part);
    rec.ptp           = '0;
    rec.ptp.en        = ptp_en != 0;
    rec.ptp.miss      = ptp_miss != 0;
    rec.ptp.int_miss  = int_miss != 0;
    if (rec.ptp.en) begin
      rec.ptp.kind      = (kind != 0) ? JOB_INT : JOB_PTP;
      rec.ptp.field_en  = field_en != 0;
      rec.ptp.field_pos = HLEN_W'(field_pos);
      rec.ptp.lat_en    = lat_en != 0;
      rec.ptp.lat_pos   = HLEN_W'(lat_pos);
      rec.ptp.base      = base;
      rec.ptp.lat_base  = lat_base;
      rec.ptp.byte_time = byte_time;
      rec.ptp.csum_en   = csum_en != 0;
    end
    if (rec.ptp.csum_en) begin
      rec.ptp.csum_udp  = csum_udp != 0;
      rec.ptp.csum_pos  = HLEN_W'(csum_pos);
      rec.ptp.csum_part = 16'(csum_part);
    end
    rec.hdr      = region;
    rec.hlen_new = HLEN_W'(hlen);
    rec.hlen_old = meta.pay_off;
    rec.bank     = meta.bank;
    rec.err      = dp_err_e'(err);
    rec.drop     = meta.drop;
    rec.egr_port = meta.egr_port;
    rec.id       = meta.id;
    return rec;
  endfunction

  task automatic compare(hdr_rec_t got_rec, exp_t want);
    hdr_rec_t exp_rec;
    exp_rec = want.rec;
    if (got_rec.id !== exp_rec.id || got_rec.err !== exp_rec.err || got_rec.bank !== exp_rec.bank
        || got_rec.drop !== exp_rec.drop || got_rec.egr_port !== exp_rec.egr_port
        || got_rec.hlen_old !== exp_rec.hlen_old) begin
      $error("record id %0d: id %0d err %0d bank %0d drop %0d port %0d H %0d, expected id %0d err %0d bank %0d drop %0d port %0d H %0d",
             exp_rec.id, got_rec.id, got_rec.err, got_rec.bank, got_rec.drop, got_rec.egr_port,
             got_rec.hlen_old, exp_rec.id, exp_rec.err, exp_rec.bank, exp_rec.drop,
             exp_rec.egr_port, exp_rec.hlen_old);
      failures++;
    end else if (exp_rec.err == DPE_NONE
                 && (got_rec.hlen_new !== exp_rec.hlen_new || got_rec.hdr !== exp_rec.hdr)) begin
      int shown;
      shown = 0;
      for (int b = 0; b < PHV_BYTES && shown < 6; b++) begin
        if (got_rec.hdr[8*b +: 8] !== exp_rec.hdr[8*b +: 8]) begin
          $error("record id %0d: H' %0d (expected %0d), byte %0d is %02x, expected %02x",
                 exp_rec.id, got_rec.hlen_new, exp_rec.hlen_new, b, got_rec.hdr[8*b +: 8],
                 exp_rec.hdr[8*b +: 8]);
          shown++;
        end
      end
      if (failures < 3) dprs_explain(want.data, want.meta, shadow_slots[exp_rec.bank]);
      if (got_rec.hdr === exp_rec.hdr) begin
        $error("record id %0d: H' %0d, expected %0d", exp_rec.id, got_rec.hlen_new, exp_rec.hlen_new);
      end
      failures++;
    end else if (exp_rec.err != DPE_NONE && got_rec.hlen_new !== '0) begin
      $error("record id %0d: H' %0d on a deparse error", exp_rec.id, got_rec.hlen_new);
      failures++;
    end
    if (got_rec.nooffer !== exp_rec.nooffer) begin
      $error("record id %0d: no-offer mark %b, expected %b", exp_rec.id, got_rec.nooffer,
             exp_rec.nooffer);
      failures++;
    end
    // Time job, the fields that the egress uses
    if (got_rec.ptp.en !== exp_rec.ptp.en || got_rec.ptp.miss !== exp_rec.ptp.miss
        || got_rec.ptp.int_miss !== exp_rec.ptp.int_miss
        || (exp_rec.ptp.en && (got_rec.ptp.kind !== exp_rec.ptp.kind
                               || got_rec.ptp.field_en !== exp_rec.ptp.field_en
                               || got_rec.ptp.lat_en !== exp_rec.ptp.lat_en
                               || got_rec.ptp.base !== exp_rec.ptp.base
                               || got_rec.ptp.lat_base !== exp_rec.ptp.lat_base
                               || got_rec.ptp.byte_time !== exp_rec.ptp.byte_time
                               || got_rec.ptp.csum_en !== exp_rec.ptp.csum_en))
        || (exp_rec.ptp.field_en && got_rec.ptp.field_pos !== exp_rec.ptp.field_pos)
        || (exp_rec.ptp.lat_en && got_rec.ptp.lat_pos !== exp_rec.ptp.lat_pos)
        || (exp_rec.ptp.csum_en && (got_rec.ptp.csum_pos !== exp_rec.ptp.csum_pos
                                    || got_rec.ptp.csum_udp !== exp_rec.ptp.csum_udp
                                    || got_rec.ptp.csum_part !== exp_rec.ptp.csum_part))) begin
      $error("record id %0d: job kind %0d en %b miss %b int miss %b field %b at %0d lat %b at %0d base %h lat base %h byte time %h word %b at %0d udp %b part %h",
             exp_rec.id, got_rec.ptp.kind, got_rec.ptp.en, got_rec.ptp.miss, got_rec.ptp.int_miss,
             got_rec.ptp.field_en, got_rec.ptp.field_pos, got_rec.ptp.lat_en, got_rec.ptp.lat_pos,
             got_rec.ptp.base, got_rec.ptp.lat_base, got_rec.ptp.byte_time, got_rec.ptp.csum_en,
             got_rec.ptp.csum_pos, got_rec.ptp.csum_udp, got_rec.ptp.csum_part);
      $error("record id %0d: expected kind %0d en %b miss %b int miss %b field %b at %0d lat %b at %0d base %h lat base %h byte time %h word %b at %0d udp %b part %h",
             exp_rec.id, exp_rec.ptp.kind, exp_rec.ptp.en, exp_rec.ptp.miss, exp_rec.ptp.int_miss,
             exp_rec.ptp.field_en, exp_rec.ptp.field_pos, exp_rec.ptp.lat_en, exp_rec.ptp.lat_pos,
             exp_rec.ptp.base, exp_rec.ptp.lat_base, exp_rec.ptp.byte_time, exp_rec.ptp.csum_en,
             exp_rec.ptp.csum_pos, exp_rec.ptp.csum_udp, exp_rec.ptp.csum_part);
      if (failures < 3) dprs_explain(want.data, want.meta, shadow_slots[exp_rec.bank]);
      failures++;
    end
    if (exp_rec.ptp.en && exp_rec.ptp.kind == JOB_PTP && exp_loaded == 2'b11) begin
      ptp_jobs[exp_rec.bank]++;
    end
    if (exp_rec.ptp.en && exp_rec.ptp.kind == JOB_INT) int_jobs[exp_rec.ptp.csum_en]++;
    if (exp_rec.ptp.miss) ptp_misses++;
    if (exp_rec.ptp.int_miss) int_misses++;
    if (exp_rec.ptp.csum_en && exp_rec.ptp.kind == JOB_PTP) ptp_words++;
    if (exp_rec.err == DPE_CAPACITY) cap_errs++;
    if (exp_rec.err == DPE_NO_PROG) no_prog_errs++;
    if (exp_rec.drop) drop_recs++;
    if (cycle - want.accepted < min_latency) min_latency = cycle - want.accepted;
    checked++;
  endtask

  // BANK PROGRAMMING
  typedef enum {LOAD_IDLE, LOAD_WRITE, LOAD_SWITCH} load_e;
  load_e load_state;
  int    load_addr;
  bit [DP_BENES_CTL_W-1:0] new_benes;
  bit [SLOTS_W-1:0]        new_slots;
  int    next_switch;
  int    read_addr;
  int    read_bank;
  bit    read_pending;
  int    standby_until;  // a return of the standby bank may read its program

  // RETURN DRIVER
  int  next_id;
  int  busy_pct;
  bit  stall_phase;
  bit  taken;
  int  no_prog_left;
  int  backpressured;

  // DIRECTED CASES
  // Once the random traffic has drained, each checksum case that it missed
  // is built on purpose. A program with a return that meets the case is
  // loaded, and that return is sent alone.
  typedef enum {DIR_OFF, DIR_PICK, DIR_LOAD, DIR_SEND, DIR_HELD, DIR_DONE} dir_e;
  dir_e dir_state;
  bit   dir_all;  // +direct_all: every case, not only those missed
  int   dir_case;
  int   dir_seed;
  int   dir_egress;
  int   dir_cases;
  int   dir_sent;
  bit [DP_BENES_CTL_W-1:0] dir_benes;
  bit [SLOTS_W-1:0]        dir_slots;

  // RETURN GROUPS
  // The groups and releases draw from a generator of their own, seeded by
  // a process of its own, so that they leave the bench's other draws as
  // they were.
  bit [31:0] group_state;

  function automatic int group_range(int lo, int hi);
    group_state ^= group_state << 13;
    group_state ^= group_state >> 17;
    group_state ^= group_state << 5;
    return lo + int'(group_state % 32'(hi - lo + 1));
  endfunction

  // Each packet ID is returned as a group of copies + 1 returns, now and
  // then with copies lost or added, with an ID skipped, or with a late
  // return of an earlier ID in between.
  int grp_id;
  int grp_copies;
  int grp_left;
  bit grp_any;

  task automatic next_return(output int id, output int copies);
    if (grp_left == 0 && grp_any && group_range(0, 99) < 4) begin
      id     = grp_id - group_range(0, 3);
      copies = group_range(0, 3);
      late_returns++;
      return;
    end
    if (grp_left == 0) begin
      int pick;
      next_id    += (group_range(0, 19) == 0) ? group_range(2, 4) : 1;
      grp_id     = next_id;
      grp_any    = 1'b1;
      pick       = group_range(0, 99);
      grp_copies = (pick < 55) ? 0 : (pick < 85) ? group_range(1, 3) : group_range(4, 15);
      grp_left   = grp_copies + 1;
      pick       = group_range(0, 19);
      if (pick == 0) grp_left = group_range(1, grp_copies + 1);
      if (pick == 1) grp_left += group_range(1, 2);
    end
    id     = grp_id;
    copies = grp_copies;
    grp_left--;
  endtask

  // BUFFER COMMANDS
  // The bench keeps its own last read command: its ID, its count N and the
  // returns k seen with it. Reads expected in the next cycle are packed
  // from slot 0.
  bit              kept_valid;
  bit [ID_W-1:0]   kept_id;
  int              kept_count;
  int              kept_seen;
  int              want_reads;
  bit [ID_W-1:0]   want_id [2];
  int              want_copies [2];
  bit              release_wanted;
  int              release_cycle;
  bit [ID_W-1:0]   release_want;
  bit              ready_before;
  int              next_release;
  int              late_returns;
  int              marks_older;
  int              marks_beyond;
  int              reads_paired;
  int              reads_second;
  int              releases_ahead;
  int              releases_behind;

  function automatic bit newer(bit [ID_W-1:0] id, bit [ID_W-1:0] base);
    bit [ID_W-1:0] d;
    d = id - base;
    return d != 0 && d < 16'h8000;
  endfunction

  // Returns the mark of one accepted return and moves the kept command.
  function automatic bit judge_return(bit [ID_W-1:0] id, int copies);
    if (!kept_valid || newer(id, kept_id)) begin
      kept_valid = 1'b1;
      kept_id    = id;
      kept_count = copies + 1;
      kept_seen  = 1;
      want_id[want_reads]     = id;
      want_copies[want_reads] = copies;
      want_reads++;
      return 1'b0;
    end
    if (id == kept_id && kept_seen < kept_count) begin
      kept_seen++;
      return 1'b0;
    end
    if (id == kept_id) marks_beyond++;
    else marks_older++;
    return 1'b1;
  endfunction

  task automatic check_commands();
    bit release_seen;
    release_seen = pbc_valid[0] && pbc_op[0];
    if (release_seen) begin
      if (!release_wanted || pbc_id[0] !== release_want || pbc_copies[0] !== '0
          || pbc_valid[1] !== 1'b0 || ready_before || want_reads != 0) begin
        $error("release id %0d copies %0d with slot 1 valid %b, ready in the cycle before %b, expected %0s id %0d alone, %0d reads due",
               pbc_id[0], pbc_copies[0], pbc_valid[1], ready_before,
               release_wanted ? "a release of" : "no release", release_want, want_reads);
        failures++;
      end
      if (!kept_valid || newer(pbc_id[0], kept_id)) begin
        kept_valid = 1'b1;
        kept_id    = pbc_id[0];
        kept_count = 0;
        kept_seen  = 0;
        releases_ahead++;
      end else begin
        releases_behind++;
      end
      release_wanted = 1'b0;
    end else begin
      if (pbc_valid !== 2'(2 ** want_reads - 1)) begin
        $error("command valid %b, expected %0d reads", pbc_valid, want_reads);
        failures++;
      end
      for (int k = 0; k < want_reads && k < 2; k++) begin
        if (pbc_op[k] !== 1'b0 || pbc_id[k] !== want_id[k] || int'(pbc_copies[k]) != want_copies[k]) begin
          $error("command slot %0d op %0d id %0d copies %0d, expected a read of id %0d copies %0d", k,
                 pbc_op[k], pbc_id[k], pbc_copies[k], want_id[k], want_copies[k]);
          failures++;
        end
      end
      if (want_reads == 2) reads_paired++;
      if (release_wanted && cycle - release_cycle > 4) begin
        $error("release of id %0d requested in cycle %0d not sent", release_want, release_cycle);
        failures++;
        release_wanted = 1'b0;
      end
    end
    want_reads = 0;
  endtask

  // A return names the active bank, or the standby bank while no program
  // write is near, because the engines read the program of the bank that
  // the return names.
  task automatic make_return(int slot);
    bit [PHV_W-1:0]  data;
    phv_meta_t       meta;
    int              mode;
    bit              bank;
    int              id;
    int              copies;
    int              target;
    next_return(id, copies);
    mode = ($urandom_range(0, 9) == 0) ? 1 : 0;
    bank = exp_active;
    if (load_state == LOAD_IDLE && cycle + 40 < next_switch && !dcfg.pending
        && $urandom_range(0, 2) == 0) begin
      bank = !exp_active;
    end
    if (!exp_loaded[bank] && no_prog_left == 0) bank = exp_active;
    if (!exp_loaded[bank]) no_prog_left--;

    // Only the few returns after a reset find no program, so while the
    // no-program case is missing they are drawn to meet it.
    target = exp_loaded[bank] ? -1 : dprs_next_case(0, -1, 0);
    if (target < 0) begin
      dprs_gen_return($urandom, shadow_benes[bank], shadow_slots[bank], id, mode, data, meta);
    end else if (!dprs_case_return(target, $urandom, shadow_benes[bank], shadow_slots[bank], 0,
                                   dcfg.ts_egress_delay, id, data, meta)) begin
      $error("no return without a program meets checksum case %0d", target);
      failures++;
    end
    meta.bank   = bank;
    meta.copies = COPIES_W'(copies);
    rtn.data[slot] = data;
    rtn.meta[slot] = meta;
    if (mode == 1 && target < 0) zero_udp++;
  endtask

  task automatic make_directed_return();
    bit [PHV_W-1:0]  data;
    phv_meta_t       meta;
    int              id;
    int              copies;
    next_return(id, copies);
    if (!dprs_case_return(dir_case, dir_seed, shadow_benes[exp_active], shadow_slots[exp_active], 1,
                          dir_egress, id, data, meta)) begin
      $error("directed return of checksum case %0d not found again on the loaded program", dir_case);
      failures++;
    end
    meta.bank   = exp_active;
    meta.copies = COPIES_W'(copies);
    rtn.data[0] = data;
    rtn.meta[0] = meta;
    dcfg.ts_egress_delay = dir_egress;
    dir_sent++;
  endtask

  // Picks the next case once nothing is in flight, and checks that the
  // model met it when the record of its return has come back.
  task automatic direct();
    case (dir_state)
      DIR_PICK: begin
        if (got == sent && rtn.valid == 2'b00 && !dcfg.pending && load_state == LOAD_IDLE) begin
          dir_case = dprs_next_case(1, dir_case, int'(dir_all));
          if (dir_case < 0) begin
            dir_state = DIR_DONE;
          end else if (dprs_case_program(dir_case, $urandom, dir_benes, dir_slots, dir_seed,
                                         dir_egress)) begin
            dir_state = DIR_LOAD;
            dir_cases++;
          end else begin
            $error("coverage: no program found for checksum case %0d", dir_case);
            failures++;
          end
        end
      end
      DIR_HELD: begin
        if (got == sent && rtn.valid == 2'b00) begin
          if (dprs_case_directed(dir_case) == 0) begin
            $error("coverage: the directed return of checksum case %0d did not meet it", dir_case);
            failures++;
          end
          dir_state = DIR_PICK;
        end
      end
      default: ;
    endcase
  endtask

  task automatic apply_write();
    if (write_pending) begin
      shadow_mem[write_bank][write_addr]     = write_data;
      shadow_written[write_bank][write_addr] = 1'b1;
    end
    write_pending = 1'b0;
  endtask

  task automatic reset_model();
    exp_q.delete();
    pair_q.delete();
    exp_active     = 1'b0;
    exp_loaded     = '0;
    pending_cycles = 0;
    load_state     = LOAD_IDLE;
    read_pending   = 1'b0;
    write_pending  = 1'b0;
    taken          = 1'b0;
    standby_until  = 0;
    next_switch    = cycle + 20;
    no_prog_left   = 8;
    rtn.valid = '0;
    kept_valid     = 1'b0;
    want_reads     = 0;
    release_wanted = 1'b0;
    release_req    = 1'b0;
    ready_before   = 1'b0;
    grp_left       = 0;
    grp_any        = 1'b0;
    next_release   = cycle + 100;
  endtask

  // FIRST CYCLE AFTER RESET
  // Reset clears the switch pending bit and the loaded flags, and bank 0 is active.
  task automatic check_reset_state();
    #0.1;
    if (dcfg.pending !== 1'b0 || dcfg.active !== 1'b0 || dcfg.loaded !== 2'b00) begin
      $error("first cycle after reset: pending %b active %b loaded %b, expected 0, 0 and 00",
             dcfg.pending, dcfg.active, dcfg.loaded);
      failures++;
    end
  endtask

  // MAIN LOOP
  initial begin
    int reset_at;
    int drain;
    int got_seen;
    int last_record;
    // Read here, not in an initial block of its own, because the reset point
    // below is taken from it at time zero.
    if (!$value$plusargs("pkts=%d", packets)) packets = 1500;
    rst_n        = 1'b0;
    rtn.valid    = '0;
    hdr.ready    = 1'b0;
    release_req  = 1'b0;
    release_id   = '0;
    dcfg.we      = 1'b0;
    dcfg.force_req = 1'b0;
    dcfg.re      = 1'b0;
    dcfg.switch_req = 1'b0;
    dcfg.wbank   = 1'b0;
    dcfg.waddr   = '0;
    dcfg.wdata   = '0;
    dcfg.rbank   = 1'b0;
    dcfg.raddr   = '0;
    failures     = 0;
    checked      = 0;
    cycle        = 0;
    next_id      = 65536 - 300;  // the IDs wrap in every run
    late_returns = 0;
    marks_older  = 0;
    marks_beyond = 0;
    reads_paired = 0;
    reads_second = 0;
    releases_ahead  = 0;
    releases_behind = 0;
    sent         = 0;
    got          = 0;
    min_latency  = 1 << 30;
    shadow_written[0] = '0;
    shadow_written[1] = '0;
    stall_phase  = 1'b0;
    zero_udp     = 0;
    cap_errs     = 0;
    no_prog_errs = 0;
    drop_recs    = 0;
    ptp_jobs     = '{0, 0};
    ptp_misses   = 0;
    ptp_words    = 0;
    ptp_reg_changes = 0;
    int_jobs     = '{0, 0};
    int_misses   = 0;
    dcfg.ptp_delay     = {$urandom, $urandom};
    dcfg.ts_egress_delay = $urandom;
    dcfg.ptp_byte_time = PTP_BT_RESET;
    switches     = 0;
    served       = '{0, 0};
    busy_pct     = 60;
    backpressured = 0;
    dir_state    = DIR_OFF;
    dir_all      = $test$plusargs("direct_all");
    dir_case     = -1;
    dir_cases    = 0;
    dir_sent     = 0;
    reset_model();
    reset_at = packets / 2;
    drain    = 0;
    held_made    = '0;
    held_sent    = '0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // FORCED END WITH NO WINDOW SINCE RESET
    // A kept packet held unsent keeps the switch pending until the force
    // takes effect, and with no window entered no release may be asked for.
    held_made = 8'd1;
    @(posedge clk);
    #0.5 dcfg.switch_req = 1'b1;
    @(posedge clk);
    #0.5 dcfg.switch_req = 1'b0;
    dcfg.force_req = 1'b1;
    @(posedge clk);
    #0.5 dcfg.force_req = 1'b0;
    repeat (100) begin
      @(posedge clk);
      if (bank_release !== 1'b0) begin
        $error("bank unit asks for a release with no window entered since reset");
        failures++;
      end
    end
    if (!force_on) begin
      $error("the forced switch end never took effect");
      failures++;
    end
    held_sent = 8'd1;
    while (dcfg.pending) @(posedge clk);
    #0.5 rst_n = 1'b0;
    held_made = '0;
    held_sent = '0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    check_reset_state();
    got_seen    = 0;
    last_record = 0;

    while (sent < packets || got < sent || drain < 40 || dir_state != DIR_DONE) begin
      drain = (sent >= packets && got == sent) ? drain + 1 : 0;
      if (dir_state == DIR_OFF && drain >= 40) begin
        dir_state = DIR_PICK;
        dprs_case_phase(1);
      end
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d of %0d records after %0d cycles", got, packets, cycle);
      if (got != got_seen || got == sent) begin
        got_seen    = got;
        last_record = cycle;
      end else if (cycle - last_record > STALL_LIMIT) begin
        $fatal(1, "watchdog: no record for %0d cycles with %0d owed", STALL_LIMIT, sent - got);
      end

      // reset in mid-traffic, once
      if (sent >= reset_at && reset_at > 0) begin
        reset_at = 0;
        #0.5;
        rst_n = 1'b0;
        // Program storage keeps its words through reset, so the write taken
        // at the last edge goes into the shadow before the model is cleared.
        apply_write();
        reset_model();
        drive_idle();
        sent = got;
        repeat (3) @(posedge clk);
        cycle += 3;
        #0.5;
        rst_n = 1'b1;
        check_reset_state();
        continue;
      end

      // drive after the edge, sample what the next edge will take
      #0.5;
      drive();
      #1.0;
      sample();
    end

    drive_idle();
    if (exp_q.size() != 0 || dcfg.pending) begin
      $error("after the drain: %0d records expected, pending %b", exp_q.size(), dcfg.pending);
      failures++;
    end
    if (min_latency > MAX_LAT) begin
      $error("return to record latency %0d, more than %0d", min_latency, MAX_LAT);
      failures++;
    end
    if (dprs_cases_missed() != 0) begin
      $error("coverage: a checksum case never came up");
      failures++;
    end
    if (reset_at > 0) begin
      $error("the reset in mid-traffic never came (at %0d of %0d packets)", reset_at, packets);
      failures++;
    end
    if (ptp_jobs[0] == 0 || ptp_jobs[1] == 0 || ptp_misses == 0 || ptp_words == 0
        || ptp_reg_changes == 0) begin
      $error("coverage: PTP updates of banks 0 and 1 with both loaded %0d and %0d, misses %0d, checksum words %0d, register changes %0d",
             ptp_jobs[0], ptp_jobs[1], ptp_misses, ptp_words, ptp_reg_changes);
      failures++;
    end
    if (int_jobs[0] == 0 || int_jobs[1] == 0 || int_misses == 0) begin
      $error("coverage: INT jobs without and with a checksum word %0d and %0d, misses %0d",
             int_jobs[0], int_jobs[1], int_misses);
      failures++;
    end
    if (late_returns == 0 || marks_older == 0 || marks_beyond == 0 || reads_paired == 0
        || reads_second == 0 || releases_ahead == 0 || releases_behind == 0) begin
      $error("coverage: late returns %0d, marks of older IDs %0d and beyond the group %0d, read pairs %0d, reads from slot 1 alone %0d, releases ahead %0d and behind %0d",
             late_returns, marks_older, marks_beyond, reads_paired, reads_second, releases_ahead,
             releases_behind);
      failures++;
    end
    if (cap_errs == 0 || no_prog_errs == 0 || drop_recs == 0 || switches < 2 || backpressured == 0
        || served[0] == 0 || served[1] == 0) begin
      $error("coverage: capacity errors %0d, no-program errors %0d, dropped returns %0d, bank switches %0d, stalled returns %0d, records of banks 0 and 1 with both loaded %0d and %0d",
             cap_errs, no_prog_errs, drop_recs, switches, backpressured, served[0], served[1]);
      failures++;
    end
    $display("records %0d, min latency %0d, capacity errors %0d, no-program %0d, dropped %0d, zero-UDP aims %0d, switches %0d, stalled returns %0d, records of banks 0 and 1 with both loaded %0d and %0d",
             checked, min_latency, cap_errs, no_prog_errs, drop_recs, zero_udp, switches, backpressured, served[0], served[1]);
    $display("PTP updates of banks 0 and 1 with both loaded %0d and %0d, misses %0d, checksum words %0d, register changes %0d",
             ptp_jobs[0], ptp_jobs[1], ptp_misses, ptp_words, ptp_reg_changes);
    $display("INT jobs without and with a checksum word %0d and %0d, misses %0d", int_jobs[0],
             int_jobs[1], int_misses);
    $display("late returns %0d, marks of older IDs %0d and beyond the group %0d, read pairs %0d, reads from slot 1 alone %0d, releases ahead %0d and behind %0d",
             late_returns, marks_older, marks_beyond, reads_paired, reads_second, releases_ahead,
             releases_behind);
    $display("directed checksum cases %0d, directed returns %0d", dir_cases, dir_sent);
    if (failures == 0) $display("TEST PASSED");
    $finish;
  end

  task automatic drive_idle();
    rtn.valid        = '0;
    hdr.ready        = 1'b0;
    release_req      = 1'b0;
    dcfg.we          = 1'b0;
    dcfg.re          = 1'b0;
    dcfg.switch_req  = 1'b0;
  endtask

  // SAMPLING
  // Runs just before an edge and records what that edge takes.
  task automatic sample();
    if (!rst_n) return;

    // registered state against the model
    if (active !== exp_active || loaded !== exp_loaded) begin
      $error("bank state active %0d loaded %b, expected %0d and %b", active, loaded, exp_active, exp_loaded);
      failures++;
    end
    pending_cycles = dcfg.pending ? pending_cycles + 1 : 0;
    if (pending_cycles > SWITCH_END) begin
      $error("switch still pending %0d cycles after its request with nothing in flight", SWITCH_END);
      failures++;
      pending_cycles = 0;
    end

    // read issued a cycle ago, then the write taken at the last edge
    if (read_pending) begin
      if (shadow_written[read_bank][read_addr] && dcfg.rdata !== shadow_word(read_bank, read_addr)) begin
        $error("bank %0d word %0d reads %08x, expected %08x", read_bank, read_addr, dcfg.rdata,
               shadow_word(read_bank, read_addr));
        failures++;
      end
    end
    apply_write();
    read_pending  = dcfg.re;
    read_bank     = int'(dcfg.rbank);
    read_addr     = int'(dcfg.raddr);
    write_pending = dcfg.we;
    write_bank    = int'(dcfg.wbank);
    write_addr    = int'(dcfg.waddr);
    write_data    = dcfg.wdata;

    // commands, then the returns taken
    check_commands();
    if (bank_release !== 1'b0) begin
      $error("bank unit asks for a release with no window entered");
      failures++;
    end
    taken = rtn.ready && rtn.valid[0];
    ready_before = rtn.ready;
    if (taken) begin
      for (int s = 0; s < 2; s++) begin
        if (rtn.valid[s]) begin
          exp_t e;
          int   reads_before;
          e.rec      = expect_rec(rtn.data[s], rtn.meta[s], dcfg.ptp_delay, dcfg.ptp_byte_time,
                                  dcfg.ts_egress_delay);
          reads_before  = want_reads;
          e.rec.nooffer = judge_return(rtn.meta[s].id, int'(rtn.meta[s].copies));
          if (s == 1 && reads_before == 0 && want_reads == 1) reads_second++;
          e.accepted = cycle;
          e.data     = rtn.data[s];
          e.meta     = rtn.meta[s];
          exp_q.push_back(e);
          pair_q.push_back(s == 1);
          if (exp_loaded == 2'b11) served[e.rec.bank]++;
          if (e.rec.bank != exp_active) standby_until = cycle + MAX_LAT;
          sent++;
        end
      end
    end

    // records taken
    if (hdr.ready && hdr.valid[0]) begin
      for (int s = 0; s < 2; s++) begin
        if (hdr.valid[s]) begin
          exp_t want;
          if (exp_q.size() == 0) begin
            $error("record id %0d with nothing expected", hdr.rec[s].id);
            failures++;
            continue;
          end
          want = exp_q.pop_front();
          if (pair_q.pop_front() != (s == 1)) begin
            $error("record id %0d: pairing differs from the accepted returns", want.rec.id);
            failures++;
          end
          compare(hdr.rec[s], want);
          got++;
        end
      end
      if (!hdr.valid[1] && pair_q.size() > 0 && pair_q[0]) begin
        $error("record pair split");
        failures++;
      end
    end

    // bank switch
    if (dcfg.switch_req) begin
      rebuild_program(!exp_active);
      exp_loaded[!exp_active] = 1'b1;
      exp_active = !exp_active;
      switches++;
    end
  endtask

  // DRIVING
  task automatic drive();
    // returns: hold while not taken
    if (taken) begin
      rtn.valid = 2'b00;
      taken     = 1'b0;
    end
    direct();
    if (dir_state == DIR_SEND && rtn.valid == 2'b00) begin
      make_directed_return();
      rtn.valid = 2'b01;
      dir_state = DIR_HELD;
    end
    if (rtn.valid == 2'b00 && sent < packets && (exp_loaded[exp_active] || no_prog_left > 0)) begin
      if ($urandom_range(0, 99) < busy_pct) begin
        make_return(0);
        rtn.valid = 2'b01;
        if ((exp_loaded[exp_active] || no_prog_left > 0) && $urandom_range(0, 99) < 70) begin
          make_return(1);
          rtn.valid = 2'b11;
        end
      end
    end

    if (!rtn.ready && rtn.valid[0]) backpressured++;

    // a release now and then, near the IDs in flight
    release_req = 1'b0;
    if (cycle >= next_release && !release_wanted) begin
      release_req    = 1'b1;
      release_id     = ID_W'(grp_id + group_range(0, 8) - 4);
      release_want   = release_id;
      release_wanted = 1'b1;
      release_cycle  = cycle;
      next_release   = cycle + group_range(100, 500);
    end

    // realigner: phases of back-pressure
    if ($urandom_range(0, 199) == 0) stall_phase = !stall_phase;
    hdr.ready = stall_phase ? ($urandom_range(0, 99) < 5) : ($urandom_range(0, 99) < 85);

    // program writes, then the switch
    dcfg.we         = 1'b0;
    dcfg.switch_req = 1'b0;
    case (load_state)
      // A return of the standby bank held on the port or still in the
      // engines puts off the program writes, because the engines read
      // the program after they take the return.
      LOAD_IDLE: begin
        if ((dir_state == DIR_OFF ? cycle >= next_switch : dir_state == DIR_LOAD)
            && !dcfg.pending && cycle > standby_until
            && !(rtn.valid[0] && rtn.meta[0].bank != exp_active)
            && !(rtn.valid[1] && rtn.meta[1].bank != exp_active)) begin
          if (dir_state == DIR_LOAD) begin
            new_benes = dir_benes;
            new_slots = dir_slots;
          end else begin
            dprs_gen_program($urandom, new_benes, new_slots);
          end
          load_state = LOAD_WRITE;
          load_addr  = 0;
        end
      end
      LOAD_WRITE: begin
        if (dcfg.pending || active !== exp_active) begin
          $error("writing while a switch is pending");
          failures++;
        end
        dcfg.we    = 1'b1;
        dcfg.wbank = !exp_active;
        dcfg.waddr = DP_ADDR_W'(load_addr);
        if (load_addr < DP_BENES_WORDS) begin
          dcfg.wdata = new_benes[32*load_addr +: 32];
        end else if ((load_addr - DP_BENES_WORDS) % 2 == 0) begin
          dcfg.wdata = new_slots[DP_SLOT_W*((load_addr - DP_BENES_WORDS)/2) +: 32];
        end else begin
          dcfg.wdata = 32'(new_slots[DP_SLOT_W*((load_addr - DP_BENES_WORDS)/2) + 32 +: DP_SLOT_W - 32]);
        end
        load_addr++;
        if (load_addr == DP_BANK_WORDS) load_state = LOAD_SWITCH;
      end
      default: begin
        dcfg.switch_req = 1'b1;
        load_state      = LOAD_IDLE;
        next_switch     = cycle + $urandom_range(100, 400);
        if (dir_state == DIR_LOAD) dir_state = DIR_SEND;
      end
    endcase

    // PTP_DELAY and PTP_BYTE_TIME change now and then, sometimes on
    // consecutive cycles. A directed return sets TS_EGRESS_DELAY itself,
    // so the registers stay put once the directed cases begin.
    if (dir_state == DIR_OFF) begin
      if ($urandom_range(0, 99) < 4) begin
        dcfg.ptp_delay = ($urandom_range(0, 1) == 0) ? {$urandom, $urandom} : 64'($signed($urandom_range(0, 2000000)) - 1000000);
        ptp_reg_changes++;
      end
      if ($urandom_range(0, 99) < 3) begin
        dcfg.ptp_byte_time = $urandom;
        ptp_reg_changes++;
      end
      if ($urandom_range(0, 99) < 3) begin
        dcfg.ts_egress_delay = ($urandom_range(0, 1) == 0) ? $urandom
                                                           : 32'($signed($urandom_range(0, 200000)) - 100000);
        ptp_reg_changes++;
      end
    end

    // random reads of either bank
    dcfg.re = ($urandom_range(0, 3) == 0);
    dcfg.rbank = 1'($urandom_range(0, 1));
    dcfg.raddr = DP_ADDR_W'($urandom_range(0, DP_BANK_WORDS - 1));
  endtask

  // Declared last, so that the processes above keep their seeds.
  initial group_state = $urandom | 32'd1;

endmodule
