#include "tb_bench.h"
#include "tb_glue.h"

#include <algorithm>
#include <cctype>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "../../sw/ppu_regs.h"
#include "ppu_bank.h"
#include "ppu_graph.h"
#include "svdpi.h"

namespace tb {

// METADATA LAYOUT
namespace {

struct Field {
  int lsb;
  int width;
};

constexpr Field kId{0, 16};
constexpr Field kPort{16, 8};
constexpr Field kTs{24, 64};
constexpr Field kWlen{88, 9};
constexpr Field kTrunc{97, 1};
constexpr Field kErrCode{98, 3};
constexpr Field kErrFlags{101, 5};
constexpr Field kStopStage{106, 4};
constexpr Field kHv{110, 64};
constexpr Field kHvParse{174, 64};
constexpr Field kPayOff{238, 9};
constexpr Field kCsum{247, 100};
constexpr Field kEgrPort{347, 8};
constexpr Field kDrop{355, 1};
constexpr Field kBank{356, 1};
constexpr Field kPtp{357, 1};
constexpr Field kIntMd{358, 1};
constexpr Field kCopies{359, 4};

uint64_t get(const uint32_t *words, Field field, int offset = 0) {
  uint64_t value = 0;
  for (int i = 0; i < field.width; i++) {
    int bit = field.lsb + offset + i;
    value |= static_cast<uint64_t>((words[bit >> 5] >> (bit & 31)) & 1) << i;
  }
  return value;
}

void put(uint32_t *words, Field field, uint64_t value, int offset = 0) {
  for (int i = 0; i < field.width; i++) {
    int bit = field.lsb + offset + i;
    uint32_t mask = 1u << (bit & 31);
    if ((value >> i) & 1) words[bit >> 5] |= mask;
    else words[bit >> 5] &= ~mask;
  }
}

}  // namespace

Meta meta_unpack(const uint32_t *w) {
  Meta m;
  m.id = get(w, kId);
  m.port = get(w, kPort);
  m.ts = get(w, kTs);
  m.wlen = get(w, kWlen);
  m.trunc = get(w, kTrunc);
  m.err_code = get(w, kErrCode);
  m.err_flags = get(w, kErrFlags);
  m.stop_stage = get(w, kStopStage);
  m.hv = get(w, kHv);
  m.hv_parse = get(w, kHvParse);
  m.pay_off = get(w, kPayOff);
  m.l4len[0] = get(w, Field{kCsum.lsb, 16});
  m.l4len[1] = get(w, Field{kCsum.lsb + 16, 16});
  m.csum_valid = get(w, Field{kCsum.lsb + 32, 4});
  for (int r = 0; r < 4; r++) m.sum[r] = get(w, Field{kCsum.lsb + 36 + 16 * r, 16});
  m.egr_port = get(w, kEgrPort);
  m.drop = get(w, kDrop);
  m.bank = get(w, kBank);
  m.ptp = get(w, kPtp);
  m.int_md = get(w, kIntMd);
  m.copies = get(w, kCopies);
  return m;
}

void meta_pack(const Meta &m, uint32_t *w) {
  for (int i = 0; i < META_WORDS; i++) w[i] = 0;
  put(w, kId, m.id);
  put(w, kPort, m.port);
  put(w, kTs, m.ts);
  put(w, kWlen, m.wlen);
  put(w, kTrunc, m.trunc);
  put(w, kErrCode, m.err_code);
  put(w, kErrFlags, m.err_flags);
  put(w, kStopStage, m.stop_stage);
  put(w, kHv, m.hv);
  put(w, kHvParse, m.hv_parse);
  put(w, kPayOff, m.pay_off);
  put(w, Field{kCsum.lsb, 16}, m.l4len[0]);
  put(w, Field{kCsum.lsb + 16, 16}, m.l4len[1]);
  put(w, Field{kCsum.lsb + 32, 4}, m.csum_valid);
  for (int r = 0; r < 4; r++) put(w, Field{kCsum.lsb + 36 + 16 * r, 16}, m.sum[r]);
  put(w, kEgrPort, m.egr_port);
  put(w, kDrop, m.drop);
  put(w, kBank, m.bank);
  put(w, kPtp, m.ptp);
  put(w, kIntMd, m.int_md);
  put(w, kCopies, m.copies);
}

namespace {

// BENCH STATE
struct Stats {
  int64_t min = -1;
  int64_t max = -1;
  int64_t count = 0;
  void add(int64_t value) {
    if (count == 0 || value < min) min = value;
    if (count == 0 || value > max) max = value;
    count++;
  }
};

struct Bench {
  std::string test;
  int seed = 0;
  Config config;
  std::vector<Packet> packets;
  size_t next_send = 0;
  int epoch = 0;
  std::vector<int> order;               // packet index by sequence in this epoch
  uint32_t phv_next = 0;                // next sequence expected on the PHV port
  uint32_t egress_next = 0;             // next sequence that may leave
  std::deque<int> egress_queue;         // packets owed to the egress, in order
  int tx_current = -1;
  std::vector<uint8_t> tx_bytes;
  uint8_t tx_port = 0;
  bool tx_err = false;
  int64_t tx_sop_cycle = 0;
  std::vector<std::vector<uint8_t>> capture;
  std::vector<std::vector<uint8_t>> model_capture;
  std::vector<bool> capture_good;
  std::vector<bool> capture_ptp;
  std::vector<uint64_t> capture_correction;
  Stats lane_latency;
  Stats bus_latency;
  Stats deparse_latency;
  int failures = 0;
  int phvs = 0;
  int egress_packets = 0;
  int discards = 0;
  int drops = 0;
  int dp_errors = 0;
  int cut = 0;
  int err_count[5] = {0, 0, 0, 0, 0};
  int code_count[8] = {};              // PHVs by error code
  int mismatches = 0;                  // returns and buffer packets the pairing rule discards
  int faults[4] = {0, 0, 0, 0};        // returns withheld, duplicated and given a wrong ID
  int last_fault = -1000;              // sequence of the last faulted return
  int withheld_pairs = 0;              // two returns in a row withheld
  bool withhold_next = false;
  int drop_faults[4] = {0, 0, 0, 0};   // faulted returns that carried drop, by fault
  int bank_flips = 0;                  // returns given the other bank on purpose
  int returns_lost = 0;                // returns withheld on purpose
  int force_discards = 0;              // buffer packets the model expects a forced switch end to discard
  int runts_padded = 0;
  int err_frames = 0;
  int all_ones_checked = 0;
  int edits_sent[16] = {};
  int bus_faults[3] = {0, 0, 0};
  int offsets_checked = 0;
  int tails_checked = 0;
  int graph_switch_seq = -1;           // first sequence parsed by the new graph
  std::map<int, int> graph_count;      // PHVs by the graph that explains them
  std::vector<int64_t> tx_sop_cycles;
  std::map<int, std::pair<int64_t, int64_t>> cleared;   // counter, clear write taken to response
  Rng rng{1};
  int tunnel_all_ones = 0;             // outer UDP checksums checked as ffff
  int tunnel_zero = 0;                 // zero outer UDP checksums checked
  int64_t jumbo_cut_bytes = -1;        // bytes of the jumbo out on the egress when reset came
  bool mark_next_start = false;        // the next start comes in the first cycle after reset
  int first_cycle_start = -1;          // packet that started in the first cycle after reset
  int program_sent[2] = {0, 0};        // packets out by a graph's own program and by the swapped one

  // CONFIGURATION BANKS
  ppu::BankModel banks;
  struct Content {
    int graph = -1;                    // -1 as reset leaves it
    int variant = 0;
  } content[ppu::kBanks];
  int parity_bank = 0;                 // bank that holds the test's bad parity entry
  int64_t buffer_count = 0;            // packets kept by the buffer since reset
  std::vector<int> unpaired;           // packets without a return, until a later return reaches pairing
  int64_t offered_seq = -1;            // latest sequence whose return was offered
  int force_swept = 0;                 // switch whose force-complete has taken effect, counted from 1
  bool ctrl_open = false;              // a DP_CTRL write taken, its response not yet
  int64_t ctrl_cycle = -1;
  uint32_t ctrl_bits = 0;
  int ctrl_expect = ppu::kBankEither;
  int next_fault = kFaultNone;         // fault for the next PHV's return
  std::map<uint32_t, int> faults_at;   // faults for the returns of these sequences

  // PTP REGISTERS AND COUNTS
  // Each register keeps its values with the cycle its write was taken, so a
  // return accepted within two cycles of a write may use either value.
  struct Change {
    int64_t cycle;
    uint64_t value;
  };
  std::vector<Change> ptp_delay;
  std::vector<Change> ptp_byte_time;
  std::vector<Change> ts_egress_delay;
  uint32_t ptp_staged_low = 0;
  int ptp_missed = 0;                  // sent with ptp and no usable slot, counter 16
  int ptp_review[2] = {0, 0};          // review packets with the inner word adjusted, or the outer without it
  int ptp_updated = 0;
  int ptp_adjusted[2] = {0, 0};        // checksum words adjusted, outer and inner
  int ptp_csum_all_ones = 0;           // adjusted UDP results of zero sent as ffff
  int ptp_held = 0;                    // SOP beats with an update that waited
  int ptp_held_long = 0;               // of them, waits of 1,000 cycles or more
  int ptp_later_beat = 0;              // fields partly in a later beat than the SOP
  int ptp_csum_earlier = 0;            // and the checksum word in the SOP beat
  int ptp_four_beat = 0;               // egress beats with four updated SOPs
  int ptp_present_checks = 0;
  int ptp_choices_used = 0;            // packets that matched a value other than the first
  int ptp_wrapped = 0;                 // egress times past the wrap of ts from a receive time before it
  int ptp_sop_segments[4] = {0, 0, 0, 0};   // segments the updated SOPs were taken in
  std::set<int> holds_seen;            // cycles updated SOP beats waited
  std::set<int> orders_seen;           // orders of receive times in beats of four starts
  int64_t beat_order_cycle = -1;
  int arith_hits[64] = {};             // frames that reached each arithmetic corner
  struct Present {
    int index;
    uint64_t correction;               // c' for a take in the cycle of the beat's check
  };
  std::vector<Present> arith_present;  // updated SOPs of the beat on the bus
  int64_t arith_present_cycle = -1;
  int take_full = 0;                   // segments of 64 valid bytes so far in the beat being taken
  // Every burst of the arithmetic test has one size sequence, so the bytes
  // ahead and the beat that each place of a burst got are learnt from the
  // bursts before and planned with.
  std::map<int, uint32_t> learnt_ahead;
  std::map<int, int> learnt_beat;
  int64_t burst_take = -1;             // take cycle of the latest beat of the burst
  int burst_beats = 0;
  int int_arith_hits[32] = {};         // frames that reached each INT arithmetic corner
  struct IntPresent {
    int index;
    uint64_t ts_lag;                   // lagged ts in the cycle of the beat's check
    uint32_t ahead;
  };
  std::vector<IntPresent> int_arith_present;
  int64_t int_arith_present_cycle = -1;
  // INT
  int int_missed = 0;                  // sent with int_md not served whole, counter 17
  int int_updated = 0;                 // packets whose INT fields were written
  int int_both = 0;                    // of them, with both fields
  int int_latency_only = 0;
  int int_stamp_only = 0;
  int int_adjusted[2] = {0, 0};        // checksum words adjusted, outer and inner
  int int_csum_all_ones = 0;
  int int_held = 0;
  int int_held_long = 0;
  int int_later_beat = 0;
  int int_four_beat = 0;
  int int_present_checks = 0;
  int int_i2 = 0;                      // review packets with the outer checksum adjusted
  int int_roles[4] = {0, 0, 0, 0};     // egress frames by role
  std::set<int> int_holds_seen;
  std::vector<IntExpect> int_expect;
  std::vector<int> int_inputs;         // packet index of each line of the INT input file

  std::vector<uint8_t> tx_prev;        // beat data of the previous cycle
  bool tx_prev_valid = false;
  int64_t tx_prev_cycle = -1;

  // EGRESS THROUGHPUT
  int64_t now = 0;
  bool run_open = false;
  int64_t run_start = 0;
  int64_t run_cycles = 0;
  int64_t run_bytes = 0;
  int64_t runs = 0;
  int64_t run_failures = 0;
  int64_t run_worst = 0;               // largest shortfall of a run, in wire bytes
  int64_t run_worst_start = -1;
  int64_t run_worst_cycles = 0;
  int64_t owed_cycles = 0;
  int64_t owed_bytes = 0;
  int64_t waiting_cycles = 0;
  int64_t waiting_bytes = 0;
  int64_t waiting_ready_low = 0;
  std::map<std::string, Stats> class_latency;
  int edits_at_max = 0;

  // MULTICAST
  // Copies after the first are entries of their own, numbered from
  // kCloneBase in the egress queue.
  std::deque<Packet> clones;
  struct Return {
    int entry;
    uint32_t id;
    uint32_t copies;
    bool isolate;
    int after;                         // sequence whose returns it follows, -1 for none
    Phv phv;
  };
  std::deque<Return> handout;          // returns for tb_mau_next, in order
  std::vector<Return> deferred;        // returns held for a later sequence
  std::deque<Return> in_flight;        // handed out and not yet taken, in order
  std::map<int, int> entry_of_handle;  // record handle to entry
  int next_handle = 0;
  ppu::McModel model;
  struct ExpectedCommand {
    int64_t cycle;
    ppu::McCommand command;
  };
  std::deque<ExpectedCommand> expected_commands;
  std::deque<std::pair<int64_t, bool>> expected_offers;   // packet sequence and last, in order
  int64_t offer_seq = -1;              // packet of the offer being read
  bool offer_last = false;
  int64_t read_commands = 0;
  int64_t release_commands = 0;
  int64_t command_failures = 0;
  int64_t offer_failures = 0;
  int64_t offers_taken = 0;
  int64_t records_marked = 0;
  int64_t records_discarded = 0;       // all record discards, marked ones among them
  int64_t offers_discarded = 0;
  int64_t copies_expected = 0;
  int64_t copies_sent = 0;
  int64_t copies_dropped = 0;
  int64_t groups = 0;
  int64_t group_sizes[17] = {};
  int64_t returns_two = 0;             // cycles that took two returns of one group
  int64_t split_cycles = 0;            // groups split across return cycles
  int64_t max_group_pending = 0;
  int64_t last_accept_cycle = -1;
  bool stray_pending = false;          // a stray return waits at the head of the hand-out
  int64_t release_expected = -3;       // -1 a release is owed, -2 sent, -3 no force-complete
  int64_t force_either = 0;            // copies left open by a force, paired or discarded
  int64_t force_either_paired = 0;     // of them, those the egress showed paired
  int64_t force_either_open = 0;       // paired copies that send nothing, so the egress can't tell
  int64_t jumbo_followers = 0;         // isolated copies right after a copy of 9,000 bytes or more
  int64_t first_copy_samples = 0;
  int64_t later_copy_samples = 0;
  int64_t last_sent_bytes = 0;
  struct ExpectRow {
    int packet;
    int copy;
    uint32_t id;
  };
  std::vector<ExpectRow> expect_rows;   // plan packet, copy and ID of each copy expected, in order
  std::vector<std::pair<int, int>> egress_rows;   // port and tx_err of each egress frame
};

Bench bench;

constexpr int kCloneBase = 1 << 24;

Packet &entry(int index) {
  return index >= kCloneBase ? bench.clones[static_cast<size_t>(index - kCloneBase)] : bench.packets[index];
}

// The packet a copy belongs to
Packet &origin(Packet &packet) { return packet.parent >= 0 ? bench.packets[packet.parent] : packet; }

void fail(const char *format, const std::string &detail) {
  bench.failures++;
  if (bench.failures <= 40) printf(format, detail.c_str());
  fflush(stdout);
}

Packet *packet_by_sequence(uint32_t seq) {
  if (seq >= bench.order.size()) return nullptr;
  return &bench.packets[bench.order[seq]];
}

// The ID carries the low 16 bits of the sequence.
uint32_t sequence_of(uint32_t id, uint32_t from) {
  return from + ((id - from) & 0xFFFF);
}

// The latest sequence sent with this ID
uint32_t recent_sequence(uint32_t id) {
  uint32_t last = bench.order.empty() ? 0 : static_cast<uint32_t>(bench.order.size() - 1);
  return last - ((last - id) & 0xFFFF);
}

std::string hex_bytes(const uint8_t *bytes, int count) {
  std::string text;
  char pair[4];
  for (int i = 0; i < count; i++) {
    snprintf(pair, sizeof pair, "%02x", bytes[i]);
    text += pair;
  }
  return text;
}

// PHV COMPARISON
int compare_phv(const Phv &seen, const Phv &expected, bool report, const char *label) {
  int differences = 0;
  char line[256];
  for (int b = 0; b < PHV_BYTES; b++) {
    if (seen.data[b] != expected.data[b]) {
      if (report && differences < 8) {
        snprintf(line, sizeof line, "  %s PHV byte %d: got %02x, model %02x\n", label, b, seen.data[b],
                 expected.data[b]);
        printf("%s", line);
      }
      differences++;
    }
  }
  const Meta &s = seen.meta;
  const Meta &e = expected.meta;
  auto field = [&](const char *name, uint64_t got, uint64_t want) {
    if (got == want) return;
    if (report) printf("  %s %s: got %llx, model %llx\n", label, name, static_cast<unsigned long long>(got),
                       static_cast<unsigned long long>(want));
    differences++;
  };
  field("id", s.id, e.id);
  field("port", s.port, e.port);
  field("ts", s.ts, e.ts);
  field("wlen", s.wlen, e.wlen);
  field("trunc", s.trunc, e.trunc);
  field("err_code", s.err_code, e.err_code);
  field("err_flags", s.err_flags, e.err_flags);
  field("stop_stage", s.stop_stage, e.stop_stage);
  field("hv", s.hv, e.hv);
  field("hv_parse", s.hv_parse, e.hv_parse);
  field("pay_off", s.pay_off, e.pay_off);
  field("l4len[0]", s.l4len[0], e.l4len[0]);
  field("l4len[1]", s.l4len[1], e.l4len[1]);
  field("csum valid", s.csum_valid, e.csum_valid);
  for (int r = 0; r < 4; r++) {
    char name[16];
    snprintf(name, sizeof name, "sum[%d]", r);
    field(name, s.sum[r], e.sum[r]);
  }
  field("egr_port", s.egr_port, e.egr_port);
  field("drop", s.drop, e.drop);
  field("bank", s.bank, e.bank);
  field("ptp", s.ptp, e.ptp);
  field("int_md", s.int_md, e.int_md);
  return differences;
}

// BANKS
// The bank of a packet is decided from its lane entry cycle once the
// requests before it are known, which is long before its PHV.
int packet_bank(Packet &packet) {
  if (packet.bank < 0 && packet.lane_index >= 0) {
    packet.bank = bench.banks.bank_of_entry(static_cast<size_t>(packet.lane_index));
    packet.graph = bench.content[packet.bank].graph;
    packet.program = bench.content[packet.bank].variant;
  }
  return packet.bank;
}

bool no_return(const Packet &packet) { return packet.fault == kFaultWithhold || packet.fault == kFaultWrongId; }

// Bounds of Pairing and resynchronisation in the interface specification
constexpr int64_t kReturnToHead = 43;
constexpr int64_t kOfferToHead = 11;
constexpr int64_t kOpenFinish = INT64_MAX / 4;

// A packet discarded at pairing finishes no earlier than the first offer of
// its buffer SOP, and with a paired return no earlier than the return is
// taken. Pairing waits without a time limit, so a packet left without a
// return stays at pairing, even when read whole, until a later return is
// there (from that return's first offer) or a forced end discards it (once
// the force takes effect). The return and the offer can take up to the
// pairing head bounds after their takes to meet there.
void settle(Packet &packet) {
  if (packet.finished || packet.lane_index < 0 || !packet.phv_seen || packet.expect_egress || packet.cut) return;
  if (packet.pbr_eop_cycle < 0) return;
  bool lost = no_return(packet) && !packet.force_discarded;
  bool paired = !no_return(packet) && !packet.force_discarded;
  if (paired && packet.rtn_cycle < 0) return;
  if (lost && packet.resync_cycle < 0) return;
  int64_t first = packet.pbr_offer_cycle >= 0 ? packet.pbr_offer_cycle : packet.pbr_eop_cycle;
  int64_t last = packet.pbr_eop_cycle;
  int64_t after = paired ? packet.rtn_cycle : lost ? packet.resync_offer : packet.force_cycle;
  int64_t until = paired ? packet.rtn_cycle : lost ? packet.resync_cycle : packet.force_cycle;
  first = std::max(first, after);
  last = packet.force_discarded ? std::max(last, until) : std::max(last + kOfferToHead, until + kReturnToHead);
  bench.banks.finish(static_cast<size_t>(packet.lane_index), first, last);
  packet.finished = true;
}

// RESYNCHRONISATION
// A return of a later packet reaching pairing has every packet before it
// that was left without a return discarded.
void resync(const Packet &later, int64_t cycle) {
  if (later.force_discarded) return;
  for (auto it = bench.unpaired.begin(); it != bench.unpaired.end();) {
    Packet &packet = bench.packets[*it];
    if (packet.seq >= later.seq) {
      ++it;
      continue;
    }
    packet.resync_offer = later.offer_cycle >= 0 ? std::min<int64_t>(later.offer_cycle, cycle) : cycle;
    packet.resync_cycle = cycle;
    it = bench.unpaired.erase(it);
    settle(packet);
  }
}

// FORCED SWITCH END
void force_discard(Packet &packet, int64_t cycle) {
  if (no_return(packet)) {
    bench.unpaired.erase(std::remove(bench.unpaired.begin(), bench.unpaired.end(), bench.order[packet.seq]),
                         bench.unpaired.end());
  } else {
    packet.expect_egress = false;
    bench.mismatches++;
    for (auto it = bench.egress_queue.begin(); it != bench.egress_queue.end(); ++it) {
      if (&bench.packets[*it] == &packet) {
        bench.egress_queue.erase(it);
        break;
      }
    }
  }
  packet.force_discarded = true;
  packet.force_cycle = bench.banks.force_start();
  bench.force_discards++;
  printf("buffer packet of ID %u discarded by the forced switch end at cycle %lld\n", packet.seq & 0xFFFF,
         static_cast<long long>(cycle));
  settle(packet);
}

// No return is waiting at pairing for an old-bank packet of this switch.
bool force_candidate(const Packet &packet) {
  if (packet.finished || packet.cut || packet.lane_index < 0 || !packet.phv_seen || packet.force_discarded) return false;
  if (!bench.banks.old_packet(static_cast<size_t>(packet.lane_index))) return false;
  if (no_return(packet)) return packet.resync_cycle < 0 && bench.offered_seq <= static_cast<int64_t>(packet.seq);
  return packet.expect_egress && packet.offer_cycle < 0;
}

// Once force-complete takes effect, the old-bank packets already read whole
// and still waiting for a return are discarded. Those read later are
// discarded as their buffer EOP is taken.
void force_sweep(int64_t cycle) {
  if (bench.force_swept == bench.banks.switches() || !bench.banks.forcing(cycle)) return;
  bench.force_swept = bench.banks.switches();
  for (int index : bench.order) {
    Packet &packet = bench.packets[index];
    if (packet.pbr_eop_cycle >= 0 && force_candidate(packet)) force_discard(packet, bench.banks.force_start());
  }
}

const ppu::DeparseProgram &content_program(int bank) {
  static const ppu::DeparseProgram empty;
  const Bench::Content &content = bench.content[bank & 1];
  std::string reason;
  const ppu::DeparseProgram *program = content.graph < 0 ? nullptr
                                       : bank_program(bench.config, content.graph, content.variant, reason);
  return program ? *program : empty;
}

constexpr int64_t kWireRate = 150;
constexpr int64_t kDueCycles = 32;
constexpr int64_t kRunSlack = 5;

void close_run() {
  if (!bench.run_open) return;
  bench.run_open = false;
  bench.runs++;
  int64_t shortfall = kWireRate * (bench.run_cycles - kRunSlack) - bench.run_bytes;
  if (shortfall > 0) {
    bench.run_failures++;
    if (shortfall > bench.run_worst) {
      bench.run_worst = shortfall;
      bench.run_worst_start = bench.run_start;
      bench.run_worst_cycles = bench.run_cycles;
    }
  }
}

// PTP REGISTERS
constexpr uint32_t kRegPtpDelayLo = 0x0030;
constexpr uint32_t kRegPtpDelayHi = 0x0034;
constexpr uint32_t kRegPtpByteTime = 0x0038;
#ifdef PPU_REG_TS_EGRESS_DELAY
constexpr uint32_t kRegTsEgressDelay = PPU_REG_TS_EGRESS_DELAY;
#else
constexpr uint32_t kRegTsEgressDelay = 0x003C;
#endif
constexpr int kIntCounter = 17;
constexpr uint32_t kPtpByteTimeReset = 0x051EB852;
constexpr int64_t kPtpWindow = 2;      // cycles after a write in which either value is allowed
constexpr int kPtpCounter = 16;

void ptp_regs_reset(int64_t cycle) {
  bench.ptp_delay.assign(1, {cycle, 0});
  bench.ptp_byte_time.assign(1, {cycle, kPtpByteTimeReset});
  bench.ts_egress_delay.assign(1, {cycle, 0});
  bench.ptp_staged_low = 0;
}

// Values a return accepted in this cycle may use
std::vector<uint64_t> ptp_values(const std::vector<Bench::Change> &history, int64_t accept) {
  std::vector<uint64_t> values;
  size_t settled = 0;
  for (size_t i = 0; i < history.size(); i++)
    if (history[i].cycle + kPtpWindow < accept) settled = i;
  values.push_back(history.empty() ? 0 : history[settled].value);
  for (size_t i = settled + 1; i < history.size(); i++)
    if (history[i].cycle <= accept) values.push_back(history[i].value);
  return values;
}

uint64_t ptp_current(const std::vector<Bench::Change> &history) { return history.empty() ? 0 : history.back().value; }

// Bytes ahead of the SOP in segment seg: the valid bytes of the earlier
// segments and 24 for each EOP among them
uint32_t bytes_ahead(int valid, int eop, const int *bytes, int seg) {
  uint32_t total = 0;
  for (int s = 0; s < seg && ((valid >> s) & 1); s++) total += ((eop >> s) & 1) ? bytes[s] + 24 : 64;
  return total;
}

// Egress packets a take in this cycle allows, first the one of the newest
// register values. Every packet is the model's with the field and the
// checksum word updated.
void ptp_choices(const Packet &packet, uint64_t ts_lag, uint32_t ahead, std::vector<std::vector<uint8_t>> &bytes,
                 std::vector<uint64_t> &corrections) {
  bytes.clear();
  corrections.clear();
  std::vector<uint64_t> delays = ptp_values(bench.ptp_delay, packet.rtn_cycle);
  std::vector<uint64_t> times = ptp_values(bench.ptp_byte_time, packet.rtn_cycle);
  for (size_t d = delays.size(); d-- > 0;) {
    for (size_t t = times.size(); t-- > 0;) {
      std::vector<uint8_t> egress = packet.egress;
      uint64_t e = ppu::ptp_egress_time(ts_lag, ahead, static_cast<uint32_t>(times[t]));
      corrections.push_back(ppu::ptp_apply(packet.ptp_job, e, packet.phv.meta.ts, delays[d], egress));
      bytes.push_back(egress);
    }
  }
}

// The same for the INT fields, over PTP_DELAY, PTP_BYTE_TIME and
// TS_EGRESS_DELAY
void int_choices(const Packet &packet, uint64_t ts_lag, uint32_t ahead, std::vector<std::vector<uint8_t>> &bytes,
                 std::vector<Packet::IntChoice> &values) {
  bytes.clear();
  values.clear();
  std::vector<uint64_t> delays = ptp_values(bench.ptp_delay, packet.rtn_cycle);
  std::vector<uint64_t> times = ptp_values(bench.ptp_byte_time, packet.rtn_cycle);
  std::vector<uint64_t> egress_delays = ptp_values(bench.ts_egress_delay, packet.rtn_cycle);
  for (size_t d = delays.size(); d-- > 0;) {
    for (size_t t = times.size(); t-- > 0;) {
      for (size_t g = egress_delays.size(); g-- > 0;) {
        std::vector<uint8_t> egress = packet.egress;
        uint64_t e = ppu::ptp_egress_time(ts_lag, ahead, static_cast<uint32_t>(times[t]));
        uint32_t delay_g = static_cast<uint32_t>(egress_delays[g]);
        ppu::IntFields f = ppu::int_apply(packet.int_job, e, packet.phv.meta.ts, delays[d], delay_g, egress);
        values.push_back({delays[d], static_cast<uint32_t>(times[t]), delay_g, f});
        bytes.push_back(egress);
      }
    }
  }
}

// Byte positions of the written INT fields and the adjusted word
std::vector<int> int_positions(const ppu::IntJob &job) {
  std::vector<int> positions;
  if (job.latency)
    for (int i = 0; i < 4; i++) positions.push_back(job.latency_pos + i);
  if (job.stamp)
    for (int i = 0; i < 8; i++) positions.push_back(job.stamp_pos + i);
  if (job.csum) {
    positions.push_back(job.csum_pos);
    positions.push_back(job.csum_pos + 1);
  }
  return positions;
}

// PTP ARITHMETIC CORNERS
constexpr int64_t kArithTakeFirst = 1000;   // planned take of a burst's first beat, cycles after the receive
constexpr int64_t kArithTakeStep = 200;     // and of each later beat
constexpr int64_t kArithWaitMax = 8000;     // longest hold of a beat for its planned take

// Corners of the correction arithmetic, as bits of the events, with the
// names the end of the run prints
enum ArithCorner {
  kOffsetCarry0, kOffsetCarry1, kOffsetCarry2, kOffsetWrap, kBaseZero, kBaseSumOnes,
  kTimeCarry0, kTimeCarry1, kTimeCarry2, kTimeWrap, kFieldZero, kFieldSumOnes,
  kUpdateCarry0, kUpdateCarry1, kUpdateCarry2, kUpdateWrap,
  kFieldNegative, kFieldToNegative, kFieldToPositive,
  kByteTimeZero, kByteTimeOne, kByteTimeMax, kProductBit40, kProductBelow40, kAheadLargest, kAheadFull,
  kDelayNegative, kDelayMin, kDelayMax, kTsBeforeWrap, kTsAfterWrap,
  kCsumZeroV4, kCsumZeroV6, kCsumOnesV4, kCsumOnesV6, kUdpZeroV4, kFractionZero, kFractionOnes,
  kArithCorners
};

const char *const kArithNames[kArithCorners] = {
    "offset add carry out of word 0", "offset add carry out of word 1", "offset add carry out of word 2",
    "offset add past bit 63", "offset add result 0", "offset add result with word sum a multiple of 0xFFFF",
    "time add carry out of word 0", "time add carry out of word 1", "time add carry out of word 2",
    "time add past bit 63", "field 0", "field with word sum a multiple of 0xFFFF",
    "update carry out of word 0", "update carry out of word 1", "update carry out of word 2",
    "update past bit 63", "negative field", "field turned negative", "negative field turned positive",
    "PTP_BYTE_TIME 0 with bytes ahead", "PTP_BYTE_TIME 1 with bytes ahead", "PTP_BYTE_TIME ffffffff at 264 bytes ahead",
    "product at or above 2^40", "product bits 39 to 16 all set", "264 bytes ahead",
    "SOP in segment 3 behind three full segments, fewer than three ends", "negative PTP_DELAY",
    "PTP_DELAY 8000000000000000", "PTP_DELAY 7fffffffffffffff", "lagged ts within 2^20 before its wrap",
    "lagged ts within 2^20 after its wrap", "IPv4 UDP checksum 0 sent as ffff", "IPv6 UDP checksum 0 sent as ffff",
    "IPv4 UDP checksum ffff from a zero sum", "IPv6 UDP checksum ffff from a zero sum",
    "IPv4 UDP checksum 0 left 0", "product with no fraction", "product fraction 0xFFFF"};

uint64_t field_word_sum(uint64_t value) {
  return (value & 0xFFFF) + (value >> 16 & 0xFFFF) + (value >> 32 & 0xFFFF) + (value >> 48);
}

// Carry out of word k of a + b
bool carry_out(uint64_t a, uint64_t b, int k) {
  if (k == 3) return a + b < a;
  uint64_t mask = (1ull << (16 * (k + 1))) - 1;
  return ((a & mask) + (b & mask)) >> (16 * (k + 1)) != 0;
}

// Correction field, UDP checksum word and IP version of a frame as received
struct ArithFrame {
  uint64_t correction = 0;
  int version = 0;                     // 0 over Ethernet
  int l4 = 0;
  uint16_t udp_checksum = 0;
};

ArithFrame arith_frame(const std::vector<uint8_t> &b) {
  ArithFrame frame;
  int field = 14 + 8;
  if (b[12] == 0x08 && b[13] == 0x00) {
    frame.version = 4;
    frame.l4 = 14 + 4 * (b[14] & 15);
  } else if (b[12] == 0x86 && b[13] == 0xDD) {
    frame.version = 6;
    frame.l4 = 14 + 40;
  }
  if (frame.version) {
    field = frame.l4 + 8 + 8;
    frame.udp_checksum = static_cast<uint16_t>(b[frame.l4 + 6] << 8 | b[frame.l4 + 7]);
  }
  for (int i = 0; i < 8; i++) frame.correction = frame.correction << 8 | b[field + i];
  return frame;
}

// Receive time that puts a planned frame on its corner. A frame leaves
// unedited, so its field and checksum word are those it was sent with, and
// the registers do not change while its burst is in flight.
uint64_t arith_stamp(Packet &packet, uint64_t ts, int64_t cycle) {
  if (bench.learnt_ahead.count(packet.arith_position)) {
    packet.arith_ahead = bench.learnt_ahead[packet.arith_position];
    packet.arith_beat = bench.learnt_beat[packet.arith_position];
  }
  ArithFrame frame = arith_frame(packet.bytes);
  uint64_t delay = ptp_current(bench.ptp_delay);
  uint64_t byte_time = ptp_current(bench.ptp_byte_time);
  uint64_t offset = (static_cast<uint64_t>(packet.arith_ahead) * byte_time) >> 16;
  uint64_t high = bench.rng.next();
  uint64_t value = 0;
  switch (packet.arith_plan) {
    case kArithCarry0: value = (high & 0x7FFF7FFF00000000ull) | 0x1234FFFFull; break;
    case kArithCarry1: value = (high & 0x7FFF7FFF00000000ull) | 0xFFFF0000ull; break;
    case kArithCarry2: value = (high & 0x7FFF000000000000ull) | 0xFFFFFFFFFFFFull; break;
    case kArithWrap: value = ~(offset >> 1); break;
    case kArithBaseZero: value = 0 - offset; break;
    case kArithBaseOnes: value = ~0ull - offset; break;
    case kArithBaseSum: value = 0xFFFF - offset; break;
    default: {
      uint64_t target = packet.arith_plan == kArithFieldOnes ? ~0ull : 0;
      if (packet.arith_plan == kArithCsumZero) {
        uint64_t rest = ppu::inv16(frame.udp_checksum) + ppu::inv16(ppu::fold(field_word_sum(frame.correction)));
        target = (65535 - rest % 65535) % 65535;
        if (target == 0) target = 0xFFFF;
      }
      packet.arith_target = target;
      int64_t take = cycle + kArithTakeFirst + kArithTakeStep * packet.arith_beat;
      value = target - offset - (ts + static_cast<uint64_t>(take - cycle - ppu::kPtpLag));
    }
  }
  return frame.correction + delay - value;
}

// Corners one updated frame reached, from the register values of the
// egress packet it matched
void arith_cover(const Packet &packet, size_t choice) {
  std::vector<uint64_t> delays = ptp_values(bench.ptp_delay, packet.rtn_cycle);
  std::vector<uint64_t> times = ptp_values(bench.ptp_byte_time, packet.rtn_cycle);
  if (choice >= delays.size() * times.size()) return;
  uint64_t delay = delays[delays.size() - 1 - choice / times.size()];
  uint64_t byte_time = times[times.size() - 1 - choice % times.size()];
  uint64_t c = packet.ptp_job.correction;
  uint64_t ahead = packet.ptp_ahead;
  uint64_t product = ahead * byte_time;
  uint64_t offset = product >> 16;
  uint64_t value = c - packet.phv.meta.ts + delay;
  uint64_t base = value + offset;
  uint64_t field = base + packet.ptp_ts_lag;
  if (choice < packet.correction_choices.size() && field != packet.correction_choices[choice]) {
    char text[160];
    snprintf(text, sizeof text, "egress packet %s: the corner split of the model gives field %llx, the model %llx\n",
             packet.name.c_str(), static_cast<unsigned long long>(field),
             static_cast<unsigned long long>(packet.correction_choices[choice]));
    fail("%s", text);
    return;
  }
  bool hit[kArithCorners] = {};
  for (int k = 0; k < 4; k++) {
    hit[kOffsetCarry0 + k] = carry_out(value, offset, k);
    hit[kTimeCarry0 + k] = carry_out(base, packet.ptp_ts_lag, k);
    hit[kUpdateCarry0 + k] = carry_out(c, field - c, k);
  }
  hit[kBaseZero] = offset > 0 && base == 0;
  hit[kBaseSumOnes] = offset > 0 && base != 0 && field_word_sum(base) % 0xFFFF == 0;
  hit[kFieldZero] = field == 0;
  hit[kFieldSumOnes] = field != 0 && field_word_sum(field) % 0xFFFF == 0;
  hit[kFieldNegative] = c >> 63;
  hit[kFieldToNegative] = !(c >> 63) && (field >> 63);
  hit[kFieldToPositive] = (c >> 63) && !(field >> 63);
  hit[kByteTimeZero] = byte_time == 0 && ahead > 0;
  hit[kByteTimeOne] = byte_time == 1 && ahead > 0;
  hit[kByteTimeMax] = byte_time == 0xFFFFFFFFull && ahead == 264;
  hit[kProductBit40] = product >> 40 != 0;
  hit[kProductBelow40] = (product >> 16) == 0xFFFFFF;
  hit[kAheadLargest] = ahead == 264;
  hit[kFractionZero] = product != 0 && (product & 0xFFFF) == 0;
  hit[kFractionOnes] = (product & 0xFFFF) == 0xFFFF;
  hit[kAheadFull] = packet.ptp_sop_segment == 3 && packet.ptp_full_ahead == 3 && ahead < 264;
  hit[kDelayNegative] = delay >> 63;
  hit[kDelayMin] = delay == 0x8000000000000000ull;
  hit[kDelayMax] = delay == 0x7FFFFFFFFFFFFFFFull;
  hit[kTsBeforeWrap] = packet.ptp_ts_lag >= 0ull - (1ull << 20);
  hit[kTsAfterWrap] = packet.ptp_ts_lag < (1ull << 20);
  ArithFrame frame = arith_frame(packet.egress);
  if (packet.ptp_job.csum && packet.ptp_job.csum_udp && frame.version) {
    uint16_t word = ppu::ptp_checksum(packet.ptp_job.csum_written, c, field, false);
    bool v4 = frame.version == 4;
    hit[v4 ? kCsumZeroV4 : kCsumZeroV6] = word == 0;
    hit[v4 ? kCsumOnesV4 : kCsumOnesV6] = word == 0xFFFF;
  }
  hit[kUdpZeroV4] = !packet.ptp_job.csum && frame.version == 4 && packet.egress[23] == 17 && frame.udp_checksum == 0;
  for (int k = 0; k < kArithCorners; k++)
    if (hit[k]) bench.arith_hits[k]++;
}

// INT ARITHMETIC CORNERS
constexpr int64_t kIntArithAim = 800;        // planned take, cycles after the receive
constexpr int64_t kIntArithWaitMax = 16000;  // longest hold of a SOP beat, below the stall limit
constexpr uint64_t kIntReviewBase = 0xFFFFF00000100000ull;
constexpr uint64_t kIntReviewR = 0x0C358000ull;
constexpr uint64_t kTop = 1ull << 48;

enum IntArithCorner {
  kIntLowWord, kIntLatCarry0, kIntLatCarry1, kIntStampCarry0, kIntStampCarry1, kIntSaturated, kIntNegative,
  kIntTopMinusOne, kIntTop, kIntLatSum, kIntStampSum, kIntBeforeWrap, kIntAfterWrap, kIntUdpZeroV4,
  kIntUdpZeroV6, kIntTcp, kIntUdp, kIntReview,
  kIntArithCorners
};

const char *const kIntArithNames[kIntArithCorners] = {
    "R[15:0] at ff00 or above", "latency add low column carry 0", "latency add low column carry 1",
    "timestamp add low column carry 0", "timestamp add low column carry 1", "latency saturated, R at 2^48 or above",
    "negative R", "R = 2^48 - 1", "R = 2^48", "latency word sum a multiple of ffff",
    "timestamp word sum a multiple of ffff", "lagged ts within 2^20 before its wrap",
    "lagged ts within 2^20 after its wrap", "IPv4 UDP checksum 0 sent as ffff", "IPv6 UDP checksum 0 sent as ffff",
    "TCP checksum adjusted", "UDP checksum adjusted", "review case I1"};

// Corners a take with this lagged ts reaches, as the model splits the adds:
// the latency add is (D - I + offset) + ts, the timestamp add (G + offset) + ts.
uint32_t int_arith_corners(const Packet &packet, uint64_t ts_lag, uint32_t ahead, uint64_t delay, uint32_t byte_time,
                           uint32_t egress_delay) {
  const ppu::IntJob &job = packet.int_job;
  if (!job.update) return 0;
  uint64_t e = ppu::ptp_egress_time(ts_lag, ahead, byte_time);
  uint64_t offset = e - ts_lag;
  uint64_t ingress = packet.phv.meta.ts;
  uint64_t r = e - ingress + delay;
  uint64_t lat_base = delay - ingress + offset;
  uint64_t stamp_base = static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(egress_delay))) + offset;
  ppu::IntFields f = ppu::int_fields(job, e, ingress, delay, egress_delay);
  ppu::IntJob raw_job = job;
  raw_job.csum_udp = false;
  bool raw_zero = ppu::int_fields(raw_job, e, ingress, delay, egress_delay).csum == 0;
  bool negative = r >> 63;
  bool in_range = !negative && r < kTop;
  uint32_t hit = 0;
  auto set = [&](int corner, bool on) {
    if (on) hit |= 1u << corner;
  };
  if (job.latency) {
    set(kIntLowWord, in_range && (r & 0xFFFF) >= 0xFF00);
    set(kIntLatCarry0, in_range && !carry_out(lat_base, ts_lag, 0));
    set(kIntLatCarry1, in_range && carry_out(lat_base, ts_lag, 0));
    set(kIntSaturated, !negative && r >= kTop);
    set(kIntNegative, negative);
    set(kIntTopMinusOne, r == kTop - 1);
    set(kIntTop, r == kTop);
    set(kIntLatSum, in_range && f.latency != 0 && ((f.latency >> 16) + (f.latency & 0xFFFF)) % 0xFFFF == 0);
    set(kIntReview, job.csum && !job.csum_udp && delay - ingress == kIntReviewBase && r == kIntReviewR);
  }
  if (job.stamp) {
    set(kIntStampCarry0, !carry_out(stamp_base, ts_lag, 0));
    set(kIntStampCarry1, carry_out(stamp_base, ts_lag, 0));
    set(kIntStampSum, f.stamp != 0 && field_word_sum(f.stamp) % 0xFFFF == 0);
  }
  set(kIntBeforeWrap, ts_lag >= 0ull - (1ull << 20));
  set(kIntAfterWrap, ts_lag < (1ull << 20));
  if (job.csum) {
    set(kIntTcp, !job.csum_udp);
    set(kIntUdp, job.csum_udp);
    set(packet.int_arith_v6 ? kIntUdpZeroV6 : kIntUdpZeroV4, job.csum_udp && raw_zero && f.csum == 0xFFFF);
  }
  return hit;
}

// Low word of an add's other operand that puts the low column at or away
// from its carry when ts has this low word, with 800 hex cycles to spare on
// either side or, near the column's wrap, soon after it
uint64_t carry_aim(uint64_t low, bool carry) {
  if (carry) return low >= 0x4800 ? 0x14000 - low : std::min<uint64_t>(0xFFFF, 0x10800 - low);
  if (low < 0xB800) return 0xC000 - low;
  return low < 0xF000 ? 0xF800 - low : 0x4000;
}

int int_plan_corner(const Packet &packet) {
  switch (packet.int_arith_plan) {
    case kIntArithReview: return kIntReview;
    case kIntArithLowWord: return kIntLowWord;
    case kIntArithLatCarry0: return kIntLatCarry0;
    case kIntArithLatCarry1: return kIntLatCarry1;
    case kIntArithStampCarry0: return kIntStampCarry0;
    case kIntArithStampCarry1: return kIntStampCarry1;
    case kIntArithSaturated: return kIntSaturated;
    case kIntArithNegative: return kIntNegative;
    case kIntArithTopMinusOne: return kIntTopMinusOne;
    case kIntArithTop: return kIntTop;
    case kIntArithLatSum: return kIntLatSum;
    case kIntArithStampSum: return kIntStampSum;
    case kIntArithUdpZero: return packet.int_arith_v6 ? kIntUdpZeroV6 : kIntUdpZeroV4;
    case kIntArithBeforeWrap: return kIntBeforeWrap;
    case kIntArithAfterWrap: return kIntAfterWrap;
    default: return -1;
  }
}

// INT job of a frame before it is sent: the parse, the match-action edit and
// the deparse of the active bank, which do not depend on the receive time
// when the bitmap asks for no ingress timestamp.
ppu::IntJob int_dry_job(const Packet &packet) {
  int bank = bench.banks.active();
  Packet copy = packet;
  copy.graph = bench.content[bank].graph;
  Phv phv;
  model_parse(bench.config, copy.graph, copy, phv);
  Rng rng(1);
  int_edit(bench.config, rng, copy, phv);
  const Edit &edit = copy.edit;
  for (const auto &write : edit.bytes) phv.data[write.first] = write.second;
  phv.meta.hv &= ~edit.hv_clear;
  phv.meta.hv |= edit.hv_set;
  if (edit.int_md) phv.meta.int_md = 1;
  phv.meta.bank = static_cast<uint32_t>(bank);
  model_deparse(content_program(bank), bench.banks.loaded(bank), bank, copy, phv, copy);
  return copy.int_job;
}

// Receive time that puts R of a planned frame on its corner at the planned
// take, with nothing ahead of its SOP. The hold then finds the exact cycle.
uint64_t int_arith_stamp(Packet &packet, uint64_t ts, int64_t cycle) {
  uint64_t delay = ptp_current(bench.ptp_delay);
  packet.int_arith_take = cycle + kIntArithAim;
  uint64_t lag = ts + static_cast<uint64_t>(kIntArithAim - ppu::kPtpLag);
  uint64_t low = lag & 0xFFFF;
  uint64_t high = 1 + bench.rng.below(0x7FFFFFFE);
  uint64_t r = high << 16 | bench.rng.below(0x10000);
  switch (packet.int_arith_plan) {
    case kIntArithReview: return delay - kIntReviewBase;
    case kIntArithLowWord: r = high << 16 | 0xFF80; break;
    case kIntArithLatCarry0: r = high << 16 | ((carry_aim(low, false) + low) & 0xFFFF); break;
    case kIntArithLatCarry1: r = high << 16 | ((carry_aim(low, true) + low) & 0xFFFF); break;
    case kIntArithSaturated: r = kTop + (bench.rng.next() >> 20); break;
    case kIntArithNegative: r = 0 - (1ull << 20) - (bench.rng.next() >> 24); break;
    case kIntArithTopMinusOne: r = kTop - 1; break;
    case kIntArithTop: r = kTop; break;
    case kIntArithLatSum: {
      uint64_t word = 1 + bench.rng.below(0xFFFE);
      r = (word << 16 | (0xFFFF - word)) << 16 | 0x8000;
      break;
    }
    case kIntArithUdpZero: {
      // latency field whose words cancel ~C and ~M, so the result is zero
      ppu::IntJob job = int_dry_job(packet);
      if (!job.latency || !job.csum || !job.csum_udp || job.stamp) {
        fail("%s", "INT arithmetic frame " + packet.name + " has no UDP checksum over its latency field alone\n");
        break;
      }
      uint64_t before = (job.latency_before >> 16) + (job.latency_before & 0xFFFF);
      uint16_t rest = ppu::fold(static_cast<uint64_t>(ppu::inv16(job.csum_written)) + ppu::inv16(ppu::fold(before)));
      uint64_t field = (0xFFFF - rest % 0xFFFF) % 0xFFFF;
      if (field == 0) field = 0xFFFF;
      r = field << 16 | 0x8000;
      break;
    }
    default: break;
  }
  return lag + delay - r;
}

// MULTICAST GROUPS
// Every return of a group is an entry of its own, copy 0 the packet itself.
// The returns go out in the order the bench hands them to the match-action
// model, which keeps it, so that order is the order of acceptance.
int new_entry(int origin_index, int copy) {
  const Packet &whole = bench.packets[origin_index];
  Packet clone;
  clone.name = whole.name;
  clone.port = whole.port;
  clone.err = whole.err;
  clone.checksums_good = whole.checksums_good;
  clone.dissection = whole.dissection;
  clone.edit_kind = whole.edit_kind;
  clone.edit_value = whole.edit_value;
  clone.epoch = whole.epoch;
  clone.seq = whole.seq;
  clone.ts = whole.ts;
  clone.sop_cycle = whole.sop_cycle;
  clone.lane_cycle = whole.lane_cycle;
  clone.phv_cycle = whole.phv_cycle;
  clone.sent = true;
  clone.phv_seen = true;
  clone.graph = whole.graph;
  clone.lane_index = whole.lane_index;
  clone.buffer_index = whole.buffer_index;
  clone.bank = whole.bank;
  clone.program = whole.program;
  clone.phv = whole.phv;
  clone.int_plan = whole.int_plan;
  clone.int_by_port = whole.int_by_port;
  clone.int_source_bitmap = whole.int_source_bitmap;
  clone.int_source_rhc = whole.int_source_rhc;
  clone.int_input = whole.int_input;
  clone.copy = copy;
  clone.parent = origin_index;
  clone.finished = true;
  bench.clones.push_back(clone);
  return kCloneBase + static_cast<int>(bench.clones.size() - 1);
}

// Applies one copy's edit to the delivered PHV and works out its egress.
Phv edit_copy(int index, const Phv &delivered, const CopyEdit &plan) {
  Packet &copy = entry(index);
  Packet &whole = origin(copy);
  Phv phv = delivered;
  if (plan.kind != kEditRandom) {
    copy.edit_kind = plan.kind;
    copy.edit_value = plan.value;
  }
  if (copy.graph < 0) copy.edit = Edit();
  else mc_edit(bench.config, bench.rng, copy, phv, plan);
  const Edit &edit = copy.edit;
  for (const auto &write : edit.bytes) phv.data[write.first] = write.second;
  phv.meta.hv &= ~edit.hv_clear;
  phv.meta.hv |= edit.hv_set;
  if (edit.egr_port >= 0) phv.meta.egr_port = static_cast<uint32_t>(edit.egr_port);
  if (edit.drop) phv.meta.drop = 1;
  if (edit.ptp) phv.meta.ptp = 1;
  if (edit.int_md) phv.meta.int_md = 1;
  int return_bank = static_cast<int>(phv.meta.bank & 1);
  int buffer_bank = bench.banks.bank_of_entry(static_cast<size_t>(std::max<int64_t>(whole.lane_index, 0)));
  Packet result;
  bool kept = model_deparse(content_program(return_bank), bench.banks.loaded(return_bank), buffer_bank, whole, phv,
                            result);
  copy.egress.swap(result.egress);
  copy.egress_known.swap(result.egress_known);
  copy.egress_header = result.egress_header;
  copy.egress_port = result.egress_port;
  copy.egress_err = result.egress_err;
  copy.dp_error = result.dp_error;
  copy.ptp_job = result.ptp_job;
  copy.int_job = result.int_job;
  copy.spans = result.spans;
  if (bench.content[return_bank].variant == 3) copy.checksums_good = false;
  copy.expect_egress = kept;
  return phv;
}

// The returns of one PHV, then those held back for it
void plan_returns(uint32_t seq, const Phv &delivered) {
  int origin_index = bench.order[seq];
  Packet &whole = bench.packets[origin_index];
  GroupPlan &plan = whole.group;
  int count = std::max(1, std::min(plan.count, 16));
  if (plan.edits.size() < static_cast<size_t>(count)) plan.edits.resize(static_cast<size_t>(count));
  std::vector<ReturnPlan> returns = plan.returns;
  if (!plan.returns_given) {
    returns.clear();
    for (int k = 0; k < count; k++) {
      ReturnPlan one;
      one.copy = k;
      returns.push_back(one);
    }
  }
  if (bench.config.mc_isolate_every > 0 && !returns.empty() &&
      bench.rng.below(static_cast<uint32_t>(bench.config.mc_isolate_every)) == 0)
    returns[bench.rng.below(static_cast<uint32_t>(returns.size()))].isolate = true;
  whole.group_size = static_cast<int>(returns.size());
  bench.groups++;
  bench.group_sizes[count]++;
  int base_kind = whole.edit_kind;
  uint32_t base_value = whole.edit_value;
  bool first = true;
  for (const ReturnPlan &one : returns) {
    int copy = std::max(0, one.copy);
    if (plan.edits.size() <= static_cast<size_t>(copy)) plan.edits.resize(static_cast<size_t>(copy) + 1);
    int index = first ? origin_index : new_entry(origin_index, copy);
    if (first) {
      whole.copy = copy;
      whole.finished = true;
    }
    first = false;
    Bench::Return rtn;
    rtn.entry = index;
    rtn.id = seq & 0xFFFF;
    rtn.copies = static_cast<uint32_t>(one.copies < 0 ? count - 1 : one.copies) & 15;
    rtn.isolate = one.isolate;
    rtn.after = one.after;
    entry(index).edit_kind = base_kind;
    entry(index).edit_value = base_value;
    rtn.phv = edit_copy(index, delivered, plan.edits[static_cast<size_t>(copy)]);
    rtn.phv.meta.copies = rtn.copies;
    if (rtn.after > static_cast<int>(seq)) bench.deferred.push_back(rtn);
    else bench.handout.push_back(rtn);
  }
  for (auto it = bench.deferred.begin(); it != bench.deferred.end();) {
    if (it->after <= static_cast<int>(seq)) {
      bench.handout.push_back(*it);
      it = bench.deferred.erase(it);
    } else {
      ++it;
    }
  }
}

// A packet finishes at its last offer: when the copy paired with it has
// left, or when that offer is discarded or its copy sends nothing.
// A forced discard is decided up to an offer bound after it may have
// happened, so it gives the earliest cycle as well. Any other is decided
// as the return is taken or the offer is named, and the return and the
// offer can take up to the pairing head bounds to meet at the head.
void mc_discard_finish(Packet &whole, int64_t cycle, int64_t earliest = -1) {
  whole.mc_discard_finish = true;
  whole.mc_decided = std::max(whole.mc_decided, cycle);
  if (earliest >= 0) whole.mc_earliest = earliest;
  if (whole.lane_index < 0) return;
  int64_t first = std::max(whole.last_offer_cycle >= 0 ? whole.last_offer_cycle : whole.last_offer_end,
                           whole.mc_earliest >= 0 ? std::min(whole.mc_earliest, whole.mc_decided) : whole.mc_decided);
  // The offer can be discarded once its SOP is taken, before its EOP, so
  // its finish stays open until the EOP is taken.
  if (whole.last_offer_end < 0) {
    if (bench.offer_seq == static_cast<int64_t>(whole.seq) && bench.offer_last)
      bench.banks.finish(static_cast<size_t>(whole.lane_index), first, kOpenFinish);
    return;
  }
  int64_t last = whole.mc_earliest >= 0
                     ? std::max(whole.last_offer_end, whole.mc_decided)
                     : std::max(whole.last_offer_end + kOfferToHead, whole.mc_decided + kReturnToHead);
  bench.banks.finish(static_cast<size_t>(whole.lane_index), first, last);
  whole.mc_discard_finish = false;
}

bool mc_old_bank(int64_t seq) {
  Packet *packet = packet_by_sequence(static_cast<uint32_t>(seq));
  return packet && packet->lane_index >= 0 && bench.banks.old_packet(static_cast<size_t>(packet->lane_index));
}

// FORCE AND RETURNS IN THE HEADER ENGINES
// Force-complete discards an old-bank offer only when no return waits at
// the pairing head. A return accepted within kReturnToHead cycles of the
// force taking effect may still be in the header engines, so its copy
// either leaves or has its offer discarded, and the return is then
// discarded against a newer offer. Such a copy stays open in the egress
// queue until the egress shows which, and an open finish keeps the switch
// end unknown until then.
bool force_either(const Packet &copy) {
  int64_t force = bench.banks.force_start();
  return bench.config.mc && force >= 0 && copy.accept_cycle >= 0 && copy.accept_cycle + kReturnToHead >= force &&
         mc_old_bank(copy.seq);
}

// A paired copy of an old-bank packet, once the force is known
void force_open(Packet &copy, int64_t cycle) {
  if (copy.force_either || copy.egress_done || !force_either(copy)) return;
  if (!copy.expect_egress) {
    bench.force_either_open++;
    return;
  }
  copy.force_either = true;
  bench.force_either++;
  Packet &whole = origin(copy);
  if (copy.finish_here && whole.lane_index >= 0)
    bench.banks.finish(static_cast<size_t>(whole.lane_index), std::min(cycle, bench.banks.force_start()), kOpenFinish);
}

// The last offer of an old-bank packet waits at the head of the model for
// a record or the offer bound, or behind earlier offers of its packet that
// wait so, while the block may already have discarded it, so its finish
// stays open meanwhile. Behind the head it is open from its SOP on the
// read port, once that SOP is taken.
void force_wait_finish() {
  int64_t seq = -1;
  int64_t take = -1;
  bool last = false;
  if (!bench.model.force_waiting(mc_old_bank, seq, last, take) || take < 0) return;
  Packet *whole = packet_by_sequence(static_cast<uint32_t>(seq));
  if (!whole || whole->lane_index < 0 || bench.banks.finished(static_cast<size_t>(whole->lane_index))) return;
  if (!last) {
    if (whole->last_offer_end < 0 && !(bench.offer_seq == seq && bench.offer_last)) return;
    take = whole->last_offer_cycle;
  }
  bench.banks.finish(static_cast<size_t>(whole->lane_index), std::max(take, bench.banks.force_start()), kOpenFinish);
}

void force_open_all(int64_t cycle) {
  for (int index : bench.egress_queue) force_open(entry(index), cycle);
  auto quiet = [&](Packet &copy) {
    if (copy.paired && !copy.expect_egress && copy.epoch == bench.epoch) force_open(copy, cycle);
  };
  for (int index : bench.order) quiet(bench.packets[index]);
  for (Packet &copy : bench.clones) quiet(copy);
}

// The egress passed an open copy: its offer was discarded by the force and
// its return later against a newer offer.
void force_close_discarded(int index, int64_t cycle) {
  Packet &copy = entry(index);
  Packet &whole = origin(copy);
  copy.force_either = false;
  copy.expect_egress = false;
  copy.record_discarded = true;
  bench.mismatches += 2;
  bench.offers_discarded++;
  bench.records_discarded++;
  bench.copies_expected--;
  for (auto it = bench.expect_rows.rbegin(); it != bench.expect_rows.rend(); ++it) {
    if (it->packet == whole.group.plan_packet && it->copy == copy.copy && it->id == (copy.seq & 0xFFFF)) {
      bench.expect_rows.erase(std::next(it).base());
      break;
    }
  }
  if (copy.finish_here && whole.lane_index >= 0) {
    int64_t first = std::max(bench.banks.force_start(), whole.last_offer_cycle);
    bench.banks.finish(static_cast<size_t>(whole.lane_index), first, std::max(first, cycle));
    copy.finish_here = false;
  }
  printf("copy %d of ID %u not sent: its offer was discarded by the forced switch end with its return in the"
         " header engines (seen at cycle %lld)\n", copy.copy, copy.seq & 0xFFFF, static_cast<long long>(cycle));
}

// Whether an egress frame whose first segment is this can be the copy
bool first_segment_of(const Packet &copy, const uint8_t *segment, int length, int port) {
  if (port != copy.egress_port || copy.egress.size() < static_cast<size_t>(length)) return false;
  if (copy.egress.size() > 64 && length < 64) return false;
  for (int i = 0; i < length; i++)
    if (segment[i] != copy.egress[i] && (static_cast<size_t>(i) >= copy.egress_known.size() || copy.egress_known[i]))
      return false;
  return true;
}

// At an egress SOP, the open copies ahead of the frame are settled.
void force_close(const uint8_t *segment, int length, int port, int64_t cycle) {
  while (!bench.egress_queue.empty() && entry(bench.egress_queue.front()).force_either) {
    int index = bench.egress_queue.front();
    if (first_segment_of(entry(index), segment, length, port)) {
      entry(index).force_either = false;
      bench.force_either_paired++;
      return;
    }
    bench.egress_queue.pop_front();
    force_close_discarded(index, cycle);
  }
}

// Pairing takes at least a cycle for each offer it discards, so forced
// discards decided together end one cycle apart.
void mc_events(int64_t cycle) {
  int64_t forced_before = 0;
  for (const ppu::McEvent &event : bench.model.take_events()) {
    if (!bench.config.mc) continue;
    if (event.kind == ppu::kMcPaired || event.kind == ppu::kMcRecordDiscard) {
      auto at = bench.entry_of_handle.find(event.handle);
      if (at == bench.entry_of_handle.end()) continue;
      int index = at->second;
      bench.entry_of_handle.erase(at);
      Packet &copy = entry(index);
      if (event.kind == ppu::kMcRecordDiscard) {
        copy.record_discarded = true;
        copy.expect_egress = false;
        bench.mismatches++;
        bench.records_discarded++;
        if (event.marked) bench.records_marked++;
        copy.egress.clear();
        copy.egress_known.clear();
        continue;
      }
      copy.paired = true;
      if (copy.name == "stray" && copy.parent < 0) {
        printf("a stray return of ID %u paired with an offer\n", copy.seq & 0xFFFF);
        bench.failures++;
        continue;
      }
      if (copy.edit.drop) {
        bench.drops++;
        bench.copies_dropped++;
      }
      if (copy.dp_error) bench.dp_errors++;
      if (copy.expect_egress) {
        if (copy.rtn_isolated && !(bench.egress_queue.empty() && bench.tx_current < 0)) copy.rtn_isolated = false;
        bench.egress_queue.push_back(index);
        bench.copies_expected++;
        bench.expect_rows.push_back({origin(copy).group.plan_packet, copy.copy, copy.seq & 0xFFFF});
        if (event.last) copy.finish_here = true;
        force_open(copy, cycle);
      } else {
        force_open(copy, cycle);
        copy.egress.clear();
        copy.egress_known.clear();
        if (event.last) mc_discard_finish(origin(copy), cycle);
      }
    } else {
      // The discarded offer is read ahead of the offer of every copy still
      // waiting to pair, so those copies had no data waiting at the read port
      // and give no latency sample.
      for (const auto &waiting : bench.entry_of_handle) entry(waiting.second).rtn_isolated = false;
      bench.mismatches++;
      bench.offers_discarded++;
      Packet *whole = packet_by_sequence(static_cast<uint32_t>(event.seq));
      bool forced = event.take >= 0 && bench.banks.forcing(cycle) && mc_old_bank(event.seq);
      int64_t earliest = forced ? std::max(event.take, bench.banks.force_start()) : -1;
      if (whole && event.last) mc_discard_finish(*whole, cycle + forced_before, earliest);
      if (forced) forced_before++;
    }
  }
}

void mc_offers() {
  for (const auto &offer : bench.model.take_offers()) bench.expected_offers.push_back(offer);
}

void mc_clear() {
  bench.model.reset();
  // A stray return set for the first cycle after reset stays, whether the
  // return port has taken it from the hand-out at the last reset edge or not.
  std::deque<Bench::Return> kept;
  for (const Bench::Return &rtn : bench.handout)
    if (bench.stray_pending && entry(rtn.entry).name == "stray") kept.push_back(rtn);
  bench.handout.swap(kept);
  bench.deferred.clear();
  kept.clear();
  for (const Bench::Return &rtn : bench.in_flight)
    if (entry(rtn.entry).name == "stray") kept.push_back(rtn);
  bench.in_flight.swap(kept);
  bench.entry_of_handle.clear();
  bench.expected_commands.clear();
  bench.expected_offers.clear();
  bench.offer_seq = -1;
  bench.offer_last = false;
}

// ID of the last window that entered the lanes up to the second cycle after
// the switch request, -1 when none entered since reset
int64_t release_id() {
  int64_t request = bench.banks.request_cycle();
  if (request < 0) return -1;
  for (size_t i = bench.order.size(); i-- > 0;) {
    const Packet &packet = bench.packets[bench.order[i]];
    if (packet.epoch == bench.epoch && packet.lane_cycle >= 0 && packet.lane_cycle <= request + 2)
      return static_cast<int64_t>(packet.seq & 0xFFFF);
  }
  return -1;
}

}  // namespace

}  // namespace tb

using namespace tb;

// Stages of the design, set before the setup of a test
static int stage_count = ppu::kStages;

// DPI FUNCTIONS
extern "C" {

void tb_stages(int count) { stage_count = count; }

int tb_setup(const char *test, int seed, int count) {
  // The runner's seed, when there is one, so every seed draws its own traffic
  const char *run_seed = getenv("TEST_SEED");
  if (run_seed && *run_seed) seed = atoi(run_seed);
  bench = Bench();
  bench.test = test;
  bench.seed = seed;
  bench.rng = Rng(static_cast<uint64_t>(seed) * 7919 + 17);
  bench.config.stages = stage_count;
  ptp_regs_reset(INT64_MIN / 4);
  std::string reason;
  if (!make_config(bench.test, seed, count, bench.config, bench.packets, reason)) {
    printf("setup of %s failed: %s\n", test, reason.c_str());
    return 1;
  }
  for (size_t i = 0; i < bench.packets.size(); i++) bench.packets[i].int_input = static_cast<int>(i);
  printf("test %s seed %d: %zu packets, graph %s\n", test, seed, bench.packets.size(),
         bench.config.graph_name.c_str());
  fflush(stdout);
  return 0;
}

int tb_rx_pending() { return static_cast<int>(bench.packets.size() - bench.next_send); }

// Hands out the packets one by one until the set is sent or the limit reached.
int tb_rx_next(int *len, unsigned char *port, svBit *err) {
  if (bench.next_send >= bench.packets.size() || bench.next_send >= bench.config.send_limit) return -1;
  const Packet &packet = bench.packets[bench.next_send];
  *len = static_cast<int>(packet.bytes.size());
  *port = packet.port;
  *err = packet.err;
  return static_cast<int>(bench.next_send++);
}

void tb_rx_seg(int index, int seg, svBitVecVal *data) {
  const Packet &packet = bench.packets[index];
  uint8_t bytes[64] = {0};
  size_t first = static_cast<size_t>(seg) * 64;
  for (size_t i = 0; i < 64 && first + i < packet.bytes.size(); i++) bytes[i] = packet.bytes[first + i];
  for (int w = 0; w < 16; w++)
    data[w] = bytes[4 * w] | (bytes[4 * w + 1] << 8) | (bytes[4 * w + 2] << 16) |
              (static_cast<uint32_t>(bytes[4 * w + 3]) << 24);
}

void tb_rx_sop(int index, unsigned int id, unsigned long long ts, long long cycle) {
  Packet &packet = bench.packets[index];
  packet.epoch = bench.epoch;
  packet.seq = static_cast<uint32_t>(bench.order.size());
  packet.ts = ts;
  packet.sop_cycle = cycle;
  packet.sent = true;
  if ((packet.seq & 0xFFFF) != id) fail("%s", "receive ID count out of step\n");
  bench.order.push_back(index);
  if (bench.mark_next_start) {
    packet.tables_cleared = true;
    bench.mark_next_start = false;
    bench.first_cycle_start = index;
  }
}

int tb_rx_merge(int index) { return bench.packets[index].merge_segment; }

void tb_bus_fault(int kind) {
  if (kind >= 0 && kind < 3) bench.bus_faults[kind]++;
}

void tb_rx_cut(int index) {
  bench.packets[index].cut = true;
  bench.cut++;
}

void tb_pbw_start() { bench.model.start(); }

// A command as the buffer takes it, after the writes of its cycle
void tb_pbc_command(svBit op, unsigned int id, unsigned int copies) {
  ppu::McCommand command;
  command.release = op;
  command.id = id & 0xFFFF;
  command.copies = copies & 15;
  bench.model.command(command);
  mc_offers();
  mc_events(bench.now);
}

void tb_pbw_discard(unsigned int id) {
  bench.model.drop();
  mc_offers();
  mc_events(bench.now);
  uint32_t seq = recent_sequence(id);
  Packet *packet = packet_by_sequence(seq);
  if (!packet) {
    fail("%s", "discard of an ID never sent\n");
    return;
  }
  if (packet->phv_seen) fail("%s", "discard of a packet that has a PHV\n");
  packet->discarded = true;
  bench.discards++;
}

void tb_pbw_kept(unsigned int id, long long cycle) {
  Packet *packet = packet_by_sequence(recent_sequence(id));
  if (packet) {
    packet->buffered = true;
    packet->buffered_cycle = cycle;
    packet->buffer_index = bench.buffer_count++;
    bench.model.hold(packet->seq);
    mc_offers();
    mc_events(cycle);
    if (packet->lane_index >= 0 && packet->lane_index != packet->buffer_index) {
      char text[128];
      snprintf(text, sizeof text, "ID %u is buffer packet %lld but lane entry %lld since reset\n", id,
               static_cast<long long>(packet->buffer_index), static_cast<long long>(packet->lane_index));
      fail("%s", text);
    }
  }
}

void tb_lane_entry(unsigned int id, long long cycle) {
  uint32_t seq = recent_sequence(id);
  Packet *packet = packet_by_sequence(seq);
  if (!packet) {
    char text[64];
    snprintf(text, sizeof text, "lane entry of unknown ID %u\n", id);
    fail("%s", text);
    return;
  }
  packet->lane_cycle = cycle;
  packet->lane_index = static_cast<int64_t>(bench.banks.enter(cycle));
  if (packet->buffer_index >= 0 && packet->lane_index != packet->buffer_index) {
    char text[128];
    snprintf(text, sizeof text, "ID %u is lane entry %lld but buffer packet %lld since reset\n", id,
             static_cast<long long>(packet->lane_index), static_cast<long long>(packet->buffer_index));
    fail("%s", text);
  }
}

// Checks one PHV against the model, the order of IDs and the latencies.
int tb_phv_check(const svBitVecVal *data, const svBitVecVal *meta, long long cycle) {
  int before = bench.failures;
  Phv seen;
  get_bytes(data, seen.data, PHV_BYTES);
  seen.meta = meta_unpack(meta);

  uint32_t seq = sequence_of(seen.meta.id, bench.phv_next);
  Packet *packet = packet_by_sequence(seq);
  if (!packet) {
    char text[96];
    snprintf(text, sizeof text, "PHV with ID %u, which no packet has\n", seen.meta.id);
    fail("%s", text);
    return bench.failures - before;
  }
  for (uint32_t s = bench.phv_next; s < seq; s++) {
    Packet *skipped = packet_by_sequence(s);
    if (!skipped->discarded && !skipped->cut) {
      char text[96];
      snprintf(text, sizeof text, "PHV of ID %u skips ID %u, which was not discarded\n", seen.meta.id, s & 0xFFFF);
      fail("%s", text);
    }
  }
  if (packet->phv_seen) fail("%s", "second PHV for one packet\n");
  bench.phv_next = seq + 1;
  packet->phv_seen = true;
  packet->phv_cycle = cycle;
  packet->phv = seen;
  bench.phvs++;

  // latencies
  if (packet->lane_cycle >= 0) {
    int64_t lane = cycle - packet->lane_cycle;
    if (bench.lane_latency.count > 0 && (lane != bench.lane_latency.min || lane != bench.lane_latency.max)) {
      char text[128];
      snprintf(text, sizeof text, "lane latency of ID %u is %lld cycles, earlier packets took %lld\n",
               seen.meta.id, static_cast<long long>(lane), static_cast<long long>(bench.lane_latency.min));
      fail("%s", text);
    }
    bench.lane_latency.add(lane);
  } else {
    fail("%s", "PHV of a packet never seen entering a lane\n");
  }
  bench.bus_latency.add(cycle - packet->sop_cycle);

  // Model of the packet's bank. A live commit to it can turn graph 0 into
  // graph 1, and then the PHV must match one of the two.
  int bank = packet_bank(*packet);
  std::vector<int> candidates = {packet->graph};
  if (bench.config.graphs > 1 && !bench.config.soak && packet->graph == 0) candidates.push_back(1);
  bool matches[2] = {false, false};
  for (size_t c = 0; c < candidates.size(); c++) {
    Phv expected;
    model_parse(bench.config, candidates[c], *packet, expected);
    expected.meta.bank = static_cast<uint32_t>(bank);
    matches[c] = compare_phv(seen, expected, false, "") == 0;
  }
  int graph_used = -1;
  if (!matches[0] && !matches[1]) {
    Phv expected;
    model_parse(bench.config, candidates[candidates.size() > 1 && bench.graph_switch_seq >= 0 ? 1 : 0], *packet,
                expected);
    expected.meta.bank = static_cast<uint32_t>(bank);
    printf("PHV of packet %s (ID %u, seq %u, bank %d) differs from the model:\n", packet->name.c_str(), seen.meta.id,
           seq, bank);
    compare_phv(seen, expected, true, "");
    bench.failures++;
  } else {
    // A start-entry change splits the stream in two, old graph first
    if (matches[1] && !matches[0] && bench.graph_switch_seq < 0) bench.graph_switch_seq = static_cast<int>(seq);
    if (matches[0] && !matches[1] && candidates.size() > 1 && bench.graph_switch_seq >= 0)
      fail("%s", "packet parsed by the old start entry after one parsed by the new\n");
    graph_used = candidates[matches[0] && !(bench.graph_switch_seq >= 0 && matches[1]) ? 0 : 1];
    packet->graph = graph_used;
    bench.graph_count[graph_used]++;
    for (int c = 0; c < 5; c++)
      if (seen.meta.err_flags & (1u << c)) bench.err_count[c]++;
    if (graph_used == 0) bench.code_count[seen.meta.err_code & 7]++;
    // The generator's own expectations, apart from the model
    if (bench.config.kind_errors && graph_used == 0) {
      uint32_t code = static_cast<uint32_t>(kind_error(packet->name));
      if (seen.meta.err_code != code) {
        printf("PHV of packet %s has error code %u, its kind expects %u\n", packet->name.c_str(), seen.meta.err_code,
               code);
        bench.failures++;
      }
    }
    for (const auto &expected : bench.config.payload_offsets) {
      if (packet->name != expected.first) continue;
      bench.offsets_checked++;
      if (seen.meta.pay_off != expected.second) {
        printf("PHV of packet %s has payload offset %u, expected %u\n", packet->name.c_str(), seen.meta.pay_off,
               expected.second);
        bench.failures++;
      }
    }
    if (graph_used >= 0 && packet->dissection >= 0 &&
        (packet->dissection_graph < 0 || packet->dissection_graph == graph_used)) {
      std::string why = dissection_check(bench.config, graph_used, *packet, seen);
      if (!why.empty()) {
        printf("PHV of packet %s differs from scapy's dissection: %s\n", packet->name.c_str(), why.c_str());
        bench.failures++;
      }
    }
  }
  fflush(stdout);
  return bench.failures - before;
}

// Applies the match-action edits of the test and works out the egress packet.
// Returns the fault the match-action model puts on this return (MauFault).
// Only a return of a packet that is kept is faulted, at most one in three
// sequences and never among the last three, so each fault is resolved by the
// next return alone. A withheld return leaves its buffer packet without a
// return (one discard). Two withheld in a row put the next return two ahead
// of the buffer head, whatever the second packet's edit (two discards). A duplicate has the ID before the buffer head (one
// discard). A wrong ID is the packet's own ID plus 2^15, the smallest
// distance read as a return without a buffer packet, and the next return then
// finds the packet's buffer entry without a return (two discards).
int tb_mau_edit(svBitVecVal *data, svBitVecVal *meta) {
  Phv phv;
  get_bytes(data, phv.data, PHV_BYTES);
  phv.meta = meta_unpack(meta);
  uint32_t seq = sequence_of(phv.meta.id, bench.egress_next);
  Packet *packet = packet_by_sequence(seq);
  if (!packet) return kFaultNone;

  packet_bank(*packet);
  if (bench.config.mc) {
    bench.egress_next = seq + 1;
    plan_returns(seq, phv);
    return kFaultGroup;
  }
  if (packet->graph < 0) packet->edit = Edit();
  else if (bench.config.soak) soak_edit(bench.config, bench.rng, *packet, phv);
  else choose_edit(bench.config, bench.rng, *packet, phv);
  const Edit &edit = packet->edit;
  for (const auto &write : edit.bytes) phv.data[write.first] = write.second;
  phv.meta.hv &= ~edit.hv_clear;
  phv.meta.hv |= edit.hv_set;
  if (edit.egr_port >= 0) phv.meta.egr_port = static_cast<uint32_t>(edit.egr_port);
  if (edit.drop) phv.meta.drop = 1;
  if (edit.ptp) phv.meta.ptp = 1;
  if (edit.int_md) phv.meta.int_md = 1;

  // faults a test asks for
  int requested = kFaultNone;
  if (bench.next_fault != kFaultNone) {
    requested = bench.next_fault;
    bench.next_fault = kFaultNone;
  } else if (bench.faults_at.count(seq)) {
    requested = bench.faults_at[seq];
    bench.faults_at.erase(seq);
  }
  if (requested == kFaultBank) {
    phv.meta.bank ^= 1;
    bench.bank_flips++;
    printf("return of ID %u names bank %u, its packet has bank %d\n", phv.meta.id, phv.meta.bank, packet->bank);
  }

  put_bytes(data, phv.data, PHV_BYTES);
  uint32_t words[META_WORDS];
  meta_pack(phv.meta, words);
  for (int i = 0; i < META_WORDS; i++) meta[i] = words[i];

  // The return names its program, and the n-th buffer packet has the bank
  // of the n-th lane entry.
  int return_bank = static_cast<int>(phv.meta.bank & 1);
  int buffer_bank = bench.banks.bank_of_entry(static_cast<size_t>(std::max<int64_t>(packet->lane_index, 0)));
  bool kept = model_deparse(content_program(return_bank), bench.banks.loaded(return_bank), buffer_bank, *packet, phv,
                            *packet);
  // A PTP slot of 12 bytes leaves the rest of the PTP header out, so
  // tshark need only judge those frames as it judges the model's.
  if (bench.content[return_bank].variant == 3) packet->checksums_good = false;
  // An IPv4 header given IHL 6 with no option bytes behind it leaves
  // malformed when its slot has room for 24 bytes, so tshark need only judge
  // it as it judges the model's.
  if (packet->int_extra == kIntExtraCapacity && kept) packet->checksums_good = false;
  int fault = kFaultNone;
  if (requested == kFaultWithhold) {
    fault = kFaultWithhold;
    bench.returns_lost++;
    printf("return of ID %u withheld\n", phv.meta.id);
  } else if (bench.withhold_next) {
    bench.withhold_next = false;
    fault = kFaultWithhold;
  } else if ((kept || bench.config.fault_any) && bench.config.fault_percent > 0 && static_cast<int>(seq) >= bench.last_fault + 3 &&
             seq + 3 < bench.packets.size() && bench.rng.chance(bench.config.fault_percent)) {
    int pick = (bench.faults[1] + bench.faults[2] + bench.faults[3] + bench.withheld_pairs) % 4;
    fault = pick == 3 ? kFaultWithhold : kFaultWithhold + pick;
    if (pick == 3) {
      bench.withheld_pairs++;
      bench.withhold_next = true;
    } else {
      bench.faults[fault]++;
    }
    bench.last_fault = static_cast<int>(seq) + (pick == 3 ? 1 : 0);
  }
  packet->fault = fault;
  if (fault != kFaultNone) bench.mismatches += fault == kFaultWrongId ? 2 : 1;
  if (fault != kFaultNone && edit.drop) bench.drop_faults[fault]++;
  bool returned = fault != kFaultWithhold && fault != kFaultWrongId;
  if (!returned) kept = false;
  packet->expect_egress = kept;
  if (edit.drop && returned) bench.drops++;
  if (packet->dp_error && returned) bench.dp_errors++;
  bench.egress_next = seq + 1;
  if (kept) bench.egress_queue.push_back(bench.order[seq]);
  if (!returned) bench.unpaired.push_back(bench.order[seq]);
  settle(*packet);
  return fault;
}

void tb_rtn_accept(unsigned int id, long long cycle, svBit isolated) {
  for (int index : bench.egress_queue) {
    Packet &packet = bench.packets[index];
    if ((packet.seq & 0xFFFF) == id && !packet.returned) {
      packet.returned = true;
      packet.rtn_cycle = cycle;
      packet.rtn_isolated = isolated && packet.buffered && bench.tx_current < 0 && bench.egress_queue.front() == index;
      resync(packet, cycle);
      return;
    }
  }

  // A return of a packet that leaves no egress. One whose buffer packet a
  // forced switch end discarded is discarded by resynchronisation.
  Packet *packet = packet_by_sequence(recent_sequence(id));
  if (!packet || packet->returned || !packet->phv_seen || packet->fault == kFaultWithhold ||
      packet->fault == kFaultWrongId)
    return;
  packet->returned = true;
  packet->rtn_cycle = cycle;
  if (packet->force_discarded) {
    bench.mismatches++;
    printf("late return of ID %u after its buffer packet was discarded\n", id);
  }
  resync(*packet, cycle);
  settle(*packet);
}

// The first cycle a return is offered, whether taken or not
void tb_rtn_offer(unsigned int id, long long cycle) {
  Packet *packet = packet_by_sequence(recent_sequence(id));
  if (packet && packet->offer_cycle < 0) packet->offer_cycle = cycle;
  if (packet && packet->phv_seen && !no_return(*packet))
    bench.offered_seq = std::max(bench.offered_seq, static_cast<int64_t>(packet->seq));
}

// BUFFER READ PORT
void tb_pbr_offer(unsigned int id, long long cycle) {
  Packet *packet = packet_by_sequence(recent_sequence(id));
  if (packet && packet->pbr_offer_cycle < 0) packet->pbr_offer_cycle = cycle;
}

// A packet of the old bank read whole while force-complete is on and no
// return was waiting for it is taken as discarded by the forced end.
void tb_pbr_eop(unsigned int id, long long cycle) {
  force_sweep(cycle);
  Packet *packet = packet_by_sequence(recent_sequence(id));
  if (!packet || packet->pbr_eop_cycle >= 0) return;
  packet->pbr_eop_cycle = cycle;
  if (bench.banks.forcing(cycle) && force_candidate(*packet)) {
    force_discard(*packet, cycle);
    return;
  }
  settle(*packet);
}

// EGRESS THROUGHPUT
// A packet is due 32 cycles after the later of its return offer and its
// buffer EOP. Cycles are owed while the oldest packet not yet sent whole is
// due, and every run of N owed cycles must take 150 (N - 5) wire bytes.
// Waiting cycles, whose head packet has its return taken and is whole in the
// buffer, give the utilisation figure.
int tb_egress_state(long long cycle) {
  bench.now = cycle;
  force_sweep(cycle);
  int head = bench.tx_current >= 0 ? bench.tx_current : bench.egress_queue.empty() ? -1 : bench.egress_queue.front();
  if (head < 0) return 0;
  Packet &packet = entry(head);
  const Packet &whole = origin(packet);
  int state = 0;
  if (packet.returned && whole.buffered) state |= 2;
  if (packet.offer_cycle >= 0 && whole.buffered &&
      cycle >= std::max(packet.offer_cycle, whole.buffered_cycle) + kDueCycles)
    state |= 1;
  return state;
}

void tb_egress_account(int state, svBit ready, int wire_bytes) {
  if (state & 2) {
    bench.waiting_cycles++;
    bench.waiting_bytes += wire_bytes;
    if (!ready) bench.waiting_ready_low++;
  }
  if (state & 1) {
    if (!bench.run_open) {
      bench.run_open = true;
      bench.run_start = bench.now;
      bench.run_cycles = 0;
      bench.run_bytes = 0;
    }
    bench.run_cycles++;
    bench.run_bytes += wire_bytes;
    bench.owed_cycles++;
    bench.owed_bytes += wire_bytes;
  } else {
    close_run();
  }
}

// EGRESS BEAT
// Called every cycle a beat is on the bus, before it may be taken. While it
// waits, only the field and checksum bytes of its updated SOPs may change,
// and those bytes must be the model's for a take in this cycle.
int tb_tx_present(int valid, int sop, int eop, const svBitVecVal *counts, const svBitVecVal *data, svBit held,
                  unsigned long long ts_lag, long long cycle) {
  int before = bench.failures;
  uint8_t beat[256];
  get_bytes(data, beat, 256);
  int count[4];
  for (int s = 0; s < 4; s++) count[s] = static_cast<int>(ppu::get_bits(counts, 7 * s, 7));
  std::vector<uint8_t> free_byte(256, 0);

  // packet and offset of each segment
  int current = bench.tx_current;
  size_t offset = bench.tx_bytes.size();
  size_t queued = 0;
  int updates = 0;
  int int_updates = 0;
  bench.arith_present.clear();
  bench.arith_present_cycle = cycle;
  bench.int_arith_present.clear();
  bench.int_arith_present_cycle = cycle;
  for (int s = 0; s < 4 && ((valid >> s) & 1); s++) {
    int length = ((eop >> s) & 1) ? count[s] : 64;
    if ((sop >> s) & 1) {
      current = queued < bench.egress_queue.size() ? bench.egress_queue[queued++] : -2;
      offset = 0;
      bool timed = current >= 0 && (entry(current).ptp_job.update || entry(current).int_job.update);
      if (timed) {
        Packet &packet = entry(current);
        bool is_int = packet.int_job.update;
        updates++;
        if (is_int) int_updates++;
        if (held) packet.ptp_held_cycles++;
        std::vector<std::vector<uint8_t>> choices;
        std::vector<uint64_t> corrections;
        std::vector<Packet::IntChoice> values;
        if (is_int) {
          int_choices(packet, ts_lag, bytes_ahead(valid, eop, count, s), choices, values);
          bench.int_present_checks++;
          if (packet.int_arith_plan != kIntArithNone)
            bench.int_arith_present.push_back({current, ts_lag, bytes_ahead(valid, eop, count, s)});
        } else {
          ptp_choices(packet, ts_lag, bytes_ahead(valid, eop, count, s), choices, corrections);
          bench.arith_present.push_back({current, corrections[0]});
        }

        // the packet's bytes that lie in this beat, from segment s on
        size_t in_beat = 0;
        for (int t = s; t < 4 && ((valid >> t) & 1); t++) {
          in_beat += ((eop >> t) & 1) ? count[t] : 64;
          if (((eop >> t) & 1)) break;
        }
        std::vector<int> positions;
        if (is_int) {
          positions = int_positions(packet.int_job);
        } else {
          for (int i = 0; i < 8; i++) positions.push_back(packet.ptp_job.field_pos + i);
          if (packet.ptp_job.csum) {
            positions.push_back(packet.ptp_job.csum_pos);
            positions.push_back(packet.ptp_job.csum_pos + 1);
          }
        }
        bool any = false;
        for (const std::vector<uint8_t> &choice : choices) {
          bool match = true;
          for (int at : positions)
            if (static_cast<size_t>(at) < in_beat && beat[64 * s + at] != choice[at]) match = false;
          any |= match;
        }
        for (int at : positions)
          if (static_cast<size_t>(at) < in_beat) free_byte[64 * s + at] = 1;
        bench.ptp_present_checks++;
        if (!any) {
          std::string seen, want;
          char text[8];
          for (int at : positions) {
            if (static_cast<size_t>(at) >= in_beat) continue;
            snprintf(text, sizeof text, "%02x", beat[64 * s + at]);
            seen += text;
            snprintf(text, sizeof text, "%02x", choices[0][at]);
            want += text;
          }
          char line[320];
          snprintf(line, sizeof line,
                   "egress packet %s (ID %u): field and checksum bytes %s in its SOP beat at cycle %lld, model %s"
                   " for a take in this cycle (segment %d, %u bytes ahead, lagged ts %llx)\n",
                   packet.name.c_str(), packet.seq & 0xFFFF, seen.c_str(), cycle, want.c_str(), s,
                   bytes_ahead(valid, eop, count, s), ts_lag);
          fail("%s", line);
        }
      }
    }
    offset += static_cast<size_t>(length);
    if ((eop >> s) & 1) current = -1;
  }
  if (updates == 4 && int_updates == 0) bench.ptp_four_beat++;
  if (int_updates == 4) bench.int_four_beat++;

  // every other byte holds while the beat waits
  if (held && bench.tx_prev_valid && bench.tx_prev_cycle == cycle - 1) {
    for (int b = 0; b < 256; b++) {
      if (free_byte[b] || beat[b] == bench.tx_prev[b]) continue;
      char line[160];
      snprintf(line, sizeof line, "tx beat byte %d changed from %02x to %02x while not taken at cycle %lld\n", b,
               bench.tx_prev[b], beat[b], cycle);
      fail("%s", line);
      break;
    }
  }
  bench.tx_prev.assign(beat, beat + 256);
  bench.tx_prev_valid = true;
  bench.tx_prev_cycle = cycle;
  fflush(stdout);
  return bench.failures - before;
}

// Takes one egress segment. A packet is compared whole at its EOP.
int tb_tx_seg(svBit sop, svBit eop, int bytes, svBit err, int port, const svBitVecVal *data, long long cycle,
              unsigned long long ts_lag, int ahead, int seg) {
  int before = bench.failures;
  uint8_t segment[64];
  get_bytes(data, segment, 64);
  if (seg == 0) bench.take_full = 0;
  int full_ahead = bench.take_full;
  if ((eop ? bytes : 64) == 64) bench.take_full++;
  if (sop) {
    force_close(segment, eop ? bytes : 64, port, cycle);
    if (bench.egress_queue.empty()) {
      fail("%s", "egress packet when none is owed\n");
      bench.tx_current = -2;
    } else {
      bench.tx_current = bench.egress_queue.front();
      bench.egress_queue.pop_front();
    }
    bench.tx_bytes.clear();
    bench.tx_port = static_cast<uint8_t>(port);
    bench.tx_sop_cycle = cycle;
    bench.tx_sop_cycles.push_back(cycle);
    Packet *packet = bench.tx_current >= 0 ? &entry(bench.tx_current) : nullptr;
    if (packet && packet->ptp_job.miss) bench.ptp_missed++;
    if (packet && packet->int_job.miss) bench.int_missed++;
    if (packet && packet->int_job.update) {
      std::vector<std::vector<uint8_t>> choices;
      int_choices(*packet, ts_lag, static_cast<uint32_t>(ahead), choices, packet->int_choices);
      packet->egress = choices[0];
      packet->egress_choices.assign(choices.begin() + 1, choices.end());
      packet->int_taken = true;
      packet->ptp_take_cycle = cycle;
      packet->ptp_sop_segment = seg;
      packet->ptp_ts_lag = ts_lag;
      packet->ptp_ahead = static_cast<uint32_t>(ahead);
      packet->ptp_full_ahead = full_ahead;
      size_t in_beat = static_cast<size_t>(64 * (4 - seg));
      int last = 0;
      for (int at : int_positions(packet->int_job)) last = std::max(last, at + 1);
      packet->ptp_later_beat = static_cast<size_t>(last) > in_beat;
      bench.int_updated++;
      if (packet->int_job.latency && packet->int_job.stamp) bench.int_both++;
      else if (packet->int_job.latency) bench.int_latency_only++;
      else bench.int_stamp_only++;
      if (packet->int_job.csum) bench.int_adjusted[packet->int_job.csum_level]++;
      if (packet->int_job.csum && packet->int_job.csum_level == 0 && packet->name.find("i2") != std::string::npos)
        bench.int_i2++;
      if (packet->ptp_held_cycles > 0) bench.int_held++;
      bench.int_holds_seen.insert(std::min(packet->ptp_held_cycles, 1000));
      if (packet->ptp_held_cycles >= 1000) bench.int_held_long++;
      if (packet->ptp_later_beat) bench.int_later_beat++;
      if (packet->int_job.csum && packet->int_job.csum_udp && packet->int_choices[0].fields.csum == 0xFFFF)
        bench.int_csum_all_ones++;
      if (bench.test == "int_arith") {
        const Packet::IntChoice &used = packet->int_choices[0];
        uint32_t hit = int_arith_corners(*packet, ts_lag, static_cast<uint32_t>(ahead), used.delay, used.byte_time,
                                         used.egress_delay);
        for (int k = 0; k < kIntArithCorners; k++)
          if ((hit >> k) & 1) bench.int_arith_hits[k]++;
        int corner = int_plan_corner(*packet);
        if (corner >= 0 && !((hit >> corner) & 1))
          printf("INT: frame %s taken at cycle %lld off its corner %s\n", packet->name.c_str(), cycle,
                 kIntArithNames[corner]);
        if ((hit >> kIntReview) & 1)
          printf("INT: review case at cycle %lld: D - I %016llx, lagged ts %016llx, offset %llx, R %llx, latency %08x,"
                 " checksum %04x\n",
                 cycle, static_cast<unsigned long long>(used.delay - packet->phv.meta.ts),
                 static_cast<unsigned long long>(ts_lag),
                 static_cast<unsigned long long>(ppu::ptp_egress_time(ts_lag, static_cast<uint32_t>(ahead), used.byte_time) - ts_lag),
                 static_cast<unsigned long long>(used.fields.residence), used.fields.latency, used.fields.csum);
      }
    }
    if (packet && packet->ptp_job.update) {
      std::vector<std::vector<uint8_t>> choices;
      ptp_choices(*packet, ts_lag, static_cast<uint32_t>(ahead), choices, packet->correction_choices);
      packet->egress = choices[0];
      packet->egress_choices.assign(choices.begin() + 1, choices.end());
      packet->ptp_take_cycle = cycle;
      packet->ptp_sop_segment = seg;
      packet->ptp_ts_lag = ts_lag;
      packet->ptp_ahead = static_cast<uint32_t>(ahead);
      packet->ptp_full_ahead = full_ahead;
      if (packet->arith_position >= 0) {
        if (cycle != bench.burst_take) bench.burst_beats = packet->arith_position == 0 ? 0 : bench.burst_beats + 1;
        bench.burst_take = cycle;
        bench.learnt_ahead[packet->arith_position] = static_cast<uint32_t>(ahead);
        bench.learnt_beat[packet->arith_position] = bench.burst_beats;
      }
      bench.ptp_sop_segments[seg & 3]++;
      size_t in_beat = static_cast<size_t>(64 * (4 - seg));
      packet->ptp_later_beat = static_cast<size_t>(packet->ptp_job.field_pos + 8) > in_beat;
      bench.ptp_updated++;
      if (ts_lag < packet->phv.meta.ts && packet->phv.meta.ts - ts_lag > (1ull << 63)) bench.ptp_wrapped++;
      if (packet->ptp_job.csum) bench.ptp_adjusted[packet->ptp_job.csum_level]++;
      if (packet->ptp_job.csum && packet->name.find("_p1") != std::string::npos) {
        bool inner_zero = packet->name.find("iudp0") != std::string::npos;
        if (packet->ptp_job.csum_level == (inner_zero ? 0 : 1)) bench.ptp_review[inner_zero ? 1 : 0]++;
      }
      if (packet->ptp_held_cycles > 0) bench.ptp_held++;
      bench.holds_seen.insert(std::min(packet->ptp_held_cycles, 1000));
      if (packet->ptp_held_cycles >= 1000) bench.ptp_held_long++;
      if (packet->ptp_later_beat) {
        bench.ptp_later_beat++;
        if (packet->ptp_job.csum && static_cast<size_t>(packet->ptp_job.csum_pos + 2) <= in_beat)
          bench.ptp_csum_earlier++;
      }
      if (packet->ptp_job.csum && packet->ptp_job.csum_udp) {
        size_t at = static_cast<size_t>(packet->ptp_job.csum_pos);
        if (packet->egress[at] == 0xFF && packet->egress[at + 1] == 0xFF &&
            ppu::ptp_checksum(packet->ptp_job.csum_written, packet->ptp_job.correction,
                              packet->correction_choices[0], false) == 0)
          bench.ptp_csum_all_ones++;
      }
    }
    if (packet && packet->rtn_isolated && packet->rtn_cycle >= 0 && bench.config.mc) {
      if (packet->copy == 0) bench.first_copy_samples++;
      else bench.later_copy_samples++;
      if (bench.last_sent_bytes >= 9000) bench.jumbo_followers++;
    }
    if (packet && packet->rtn_isolated && packet->rtn_cycle >= 0) {
      bench.deparse_latency.add(cycle - packet->rtn_cycle);
      if (cycle - packet->rtn_cycle > 32)
        printf("deparser latency of %s (ID %u, copy %d): return taken at cycle %lld, first egress segment at %lld\n",
               packet->name.c_str(), packet->seq & 0xFFFF, packet->copy, static_cast<long long>(packet->rtn_cycle),
               cycle);
      for (const auto &name : bench.config.latency_classes)
        if (packet->name == name) bench.class_latency[name].add(cycle - packet->rtn_cycle);
    }
  }
  bench.tx_bytes.insert(bench.tx_bytes.end(), segment, segment + (eop ? bytes : 64));
  if (!eop) return bench.failures - before;

  bench.egress_packets++;
  bench.last_sent_bytes = static_cast<int64_t>(bench.tx_bytes.size());
  if (bench.tx_current < 0) {
    bench.tx_current = -1;
    return bench.failures - before;
  }
  Packet &packet = entry(bench.tx_current);
  bench.tx_current = -1;
  packet.egress_done = true;
  if (packet.lane_index >= 0 && (!packet.finished || packet.finish_here)) {
    bench.banks.finish(static_cast<size_t>(packet.lane_index), cycle, cycle);
    packet.finished = true;
    packet.finish_here = false;
  }
  if (bench.config.mc) {
    bench.copies_sent++;
    bench.egress_rows.push_back({bench.tx_port, static_cast<int>(err)});
  }
  if (packet.program == 0 || packet.program == 1) bench.program_sent[packet.program]++;
  auto matches = [&](const std::vector<uint8_t> &model) {
    bool equal = bench.tx_bytes.size() == model.size();
    for (size_t i = 0; equal && i < model.size(); i++)
      equal = bench.tx_bytes[i] == model[i] || (i < packet.egress_known.size() && !packet.egress_known[i]);
    return equal;
  };
  bool same = matches(packet.egress);
  size_t choice = 0;
  for (size_t k = 0; !same && k < packet.egress_choices.size(); k++) {
    if (!matches(packet.egress_choices[k])) continue;
    same = true;
    choice = k + 1;
    bench.ptp_choices_used++;
  }
  if (choice > 0) packet.egress = packet.egress_choices[choice - 1];
  if (packet.int_taken) packet.int_choice_used = choice;
  if (bench.config.int_check) {
    IntExpect row;
    row.frame = static_cast<int>(bench.capture.size());
    row.input = packet.int_input;
    row.role = packet.int_role;
    row.bitmap = packet.int_bitmap;
    row.hop_ml = packet.int_hop_ml;
    row.rhc_out = packet.int_rhc_out;
    row.e_bit = packet.int_e;
    if (packet.int_role == kIntTransit || packet.int_role == kIntSource) {
      for (const ppu::SlotSpan &span : packet.spans) {
        if (span.hv_idx < ppu::kHvIntField || span.hv_idx >= ppu::kHvIntField + ppu::kIntFields) continue;
        row.hop_hex += hex_bytes(packet.egress.data() + span.start, span.length);
      }
    }
    bench.int_expect.push_back(row);
    bench.int_roles[packet.int_role & 3]++;
  }
  if (packet.ptp_job.update && choice < packet.correction_choices.size())
    packet.correction_sent = packet.correction_choices[choice];
  if (packet.ptp_job.update && same) arith_cover(packet, choice);
  if (bench.config.need_capture) {
    bench.capture.push_back(bench.tx_bytes);
    bench.model_capture.push_back(packet.egress);
  }
  bench.capture_good.push_back(packet.checksums_good);
  bench.capture_ptp.push_back(packet.ptp_job.update);
  bench.capture_correction.push_back(packet.correction_sent);
  if (!same || bench.tx_port != packet.egress_port || static_cast<bool>(err) != packet.egress_err) {
    printf("egress packet %s (ID %u) differs from the model: %zu bytes, model %zu; port %u, model %u;"
           " tx_err %d, model %d\n",
           packet.name.c_str(), packet.seq & 0xFFFF, bench.tx_bytes.size(), packet.egress.size(), bench.tx_port,
           packet.egress_port, static_cast<int>(err), packet.egress_err ? 1 : 0);
    if (!same) {
      size_t count = std::min(bench.tx_bytes.size(), packet.egress.size());
      size_t first = 0;
      while (first < count && bench.tx_bytes[first] == packet.egress[first]) first++;
      size_t show = std::min<size_t>(32, count > first ? count - first : 0);
      printf("  first difference at byte %zu: got %s, model %s\n", first,
             hex_bytes(bench.tx_bytes.data() + first, static_cast<int>(show)).c_str(),
             hex_bytes(packet.egress.data() + first, static_cast<int>(show)).c_str());
    }
    bench.failures++;
  }
  // COVERAGE OF THE EDIT CASES
  if (packet.egress.size() == 60 && origin(packet).bytes.size() + packet.egress_header < 60 + packet.phv.meta.pay_off)
    bench.runts_padded++;
  if (err) bench.err_frames++;
  if (packet.name.find("tail1") != std::string::npos) {
    bench.tails_checked++;
    printf("egress packet %s (ID %u): %zu bytes\n", packet.name.c_str(), packet.seq & 0xFFFF, bench.tx_bytes.size());
    if (bench.tx_bytes.size() % 64 != 1) {
      printf("egress packet %s: %zu bytes, expected one byte in its last segment\n", packet.name.c_str(),
             bench.tx_bytes.size());
      bench.failures++;
    }
  }
  if (packet.edit_kind > 0 && packet.edit_kind < 16) bench.edits_sent[packet.edit_kind]++;
  if ((packet.edit_kind == kEditInsert || packet.edit_kind == kEditRemove || packet.edit_kind == kEditStrip) &&
      bench.config.edit_bytes_max > 0 &&
      packet.edit_value == static_cast<uint32_t>(bench.config.edit_bytes_max))
    bench.edits_at_max++;
  if (packet.name.find("ffff") != std::string::npos) {
    size_t at = static_cast<size_t>(packet.egress_header) - 2;
    bench.all_ones_checked++;
    if (packet.egress_header < 2 || bench.tx_bytes.size() < at + 2 || bench.tx_bytes[at] != 0xFF ||
        bench.tx_bytes[at + 1] != 0xFF) {
      printf("egress packet %s (ID %u): UDP checksum not sent as ffff\n", packet.name.c_str(), packet.seq & 0xFFFF);
      bench.failures++;
    }
  }

  // Outer UDP checksum of a tunnel packet whose sum is all ones, once its
  // tag is popped or as received
  // tag is popped or as received, and a zero outer UDP checksum, which must
  // stay zero
  bool unedited = packet.edit.bytes.empty() && packet.edit.hv_clear == 0 && packet.edit.hv_set == 0;
  bool popped = packet.edit_kind == kEditInnerVlanPop && packet.edit.hv_clear != 0;
  bool all_ones = (packet.name.find("pop_allones") != std::string::npos && popped) ||
                  (packet.name.find("keep_allones") != std::string::npos && unedited);
  bool zero = packet.name.find("_udp0") != std::string::npos && packet.phv.meta.err_code == 0 &&
              (packet.edit.hv_clear & (1ull << ppu::kHvUdp)) == 0;
  if (all_ones || zero) {
    const std::vector<uint8_t> &b = bench.tx_bytes;
    size_t at = 0;
    if (b.size() > 14 + 40 + 8) at = b[12] == 0x08 && b[13] == 0x00 ? 14 + 4 * (b[14] & 15) + 6 : 14 + 40 + 6;
    uint8_t want = all_ones ? 0xFF : 0x00;
    (all_ones ? bench.tunnel_all_ones : bench.tunnel_zero)++;
    if (at == 0 || b[at] != want || b[at + 1] != want) {
      printf("egress packet %s (ID %u): outer UDP checksum not sent as %s\n", packet.name.c_str(),
             packet.seq & 0xFFFF, all_ones ? "ffff" : "zero");
      bench.failures++;
    }
  }

  // The body from the payload offset on leaves unchanged, after the new headers
  const std::vector<uint8_t> &input = origin(packet).bytes;
  size_t old_offset = packet.phv.meta.pay_off;
  size_t new_offset = static_cast<size_t>(packet.egress_header);
  if (old_offset < input.size()) {
    size_t body = input.size() - old_offset;
    if (bench.tx_bytes.size() < new_offset + body ||
        !std::equal(input.begin() + old_offset, input.end(), bench.tx_bytes.begin() + new_offset)) {
      printf("egress packet %s: body bytes from offset %zu did not leave unchanged at offset %zu\n",
             packet.name.c_str(), old_offset, new_offset);
      bench.failures++;
    }
  }
  // a copy's expected bytes go once it is checked, to keep long runs small
  if (packet.parent >= 0) {
    std::vector<uint8_t>().swap(packet.egress);
    std::vector<uint8_t>().swap(packet.egress_known);
    packet.egress_choices.clear();
  }
  fflush(stdout);
  return bench.failures - before;
}

// PTP
void tb_ptp_reset(long long cycle) { ptp_regs_reset(cycle); }

// Receive time of a frame starting in this segment of a beat sampled with
// this ts. Per-frame times lie up to 50,000 units before the beat. In the
// order mode, the four frames of a beat take four times in the order of
// the permutation picked by the cycle. A frame held until its checksum comes
// out as zero gets the time that puts that result at its take.
unsigned long long tb_rx_stamp(int index, int seg, unsigned long long ts, long long cycle) {
  Packet &packet = bench.packets[index];
  if (packet.arith_plan != kArithNone) return arith_stamp(packet, ts, cycle);
  if (packet.int_arith_plan != kIntArithNone) return int_arith_stamp(packet, ts, cycle);
  if (packet.hold == kHoldZero) {
    // c' must be a word whose sum cancels ~C and ~M, with nothing ahead of
    // the SOP and the take 600 cycles after the receive beat.
    const std::vector<uint8_t> &b = packet.bytes;
    int field = 14 + 40 + 8 + 8;
    uint64_t c = 0;
    for (int i = 0; i < 8; i++) c = c << 8 | b[field + i];
    uint16_t written = static_cast<uint16_t>(b[14 + 40 + 6] << 8 | b[14 + 40 + 7]);
    uint64_t words = (c & 0xFFFF) + (c >> 16 & 0xFFFF) + (c >> 32 & 0xFFFF) + (c >> 48);
    uint64_t rest = ppu::inv16(written) + ppu::inv16(ppu::fold(words));
    uint64_t target = (65535 - rest % 65535) % 65535;
    if (target == 0) target = 0xFFFF;
    int64_t take = cycle + kZeroTakeAfter;
    uint64_t egress = ts + static_cast<uint64_t>(take - cycle - ppu::kPtpLag);
    packet.zero_take = take;
    return c + egress + ptp_current(bench.ptp_delay) - target;
  }
  if (bench.config.ptp_stamps == 2) {
    static const int orders[24][4] = {
        {0, 1, 2, 3}, {0, 1, 3, 2}, {0, 2, 1, 3}, {0, 2, 3, 1}, {0, 3, 1, 2}, {0, 3, 2, 1},
        {1, 0, 2, 3}, {1, 0, 3, 2}, {1, 2, 0, 3}, {1, 2, 3, 0}, {1, 3, 0, 2}, {1, 3, 2, 0},
        {2, 0, 1, 3}, {2, 0, 3, 1}, {2, 1, 0, 3}, {2, 1, 3, 0}, {2, 3, 0, 1}, {2, 3, 1, 0},
        {3, 0, 1, 2}, {3, 0, 2, 1}, {3, 1, 0, 2}, {3, 1, 2, 0}, {3, 2, 0, 1}, {3, 2, 1, 0}};
    int order = static_cast<int>(cycle % 24);
    if (seg == 0) bench.beat_order_cycle = cycle;
    if (seg == 3 && bench.beat_order_cycle == cycle) bench.orders_seen.insert(order);
    return ts - 4096 + 1000 * static_cast<uint64_t>(orders[order][seg]);
  }
  return ts - bench.rng.below(50000);
}

// Cycles from the ts the egress time takes to the take
int tb_ptp_lag() { return ppu::kPtpLag; }

// Take cycle of the zero-checksum frame of this sequence, -1 when none
int tb_ptp_zero_take(int seq) {
  Packet *packet = seq >= 0 ? packet_by_sequence(static_cast<uint32_t>(seq)) : nullptr;
  return packet && packet->zero_take >= 0 ? static_cast<int>(packet->zero_take) : -1;
}

// Hold of the next packet the receive driver will send
int tb_ptp_hold_next() {
  if (bench.next_send >= bench.packets.size()) return kHoldNone;
  return bench.packets[bench.next_send].hold;
}

// PTP COVER POINTS
// Bit n is set when figure n below moved since the previous call.
int tb_ptp_events() {
  static int last[12] = {};
  const int now[12] = {bench.ptp_updated,         bench.ptp_held,        bench.ptp_held_long,
                       bench.ptp_later_beat,      bench.ptp_csum_earlier, bench.ptp_adjusted[0],
                       bench.ptp_adjusted[1],     bench.ptp_csum_all_ones, bench.ptp_missed,
                       bench.ptp_four_beat,       static_cast<int>(bench.orders_seen.size()), bench.ptp_wrapped};
  int events = 0;
  for (int i = 0; i < 12; i++) {
    if (now[i] != last[i]) events |= 1 << i;
    last[i] = now[i];
  }
  return events;
}

// INT COVER POINTS
// Bit n is set when figure n below moved since the previous call.
int tb_int_events() {
  static int last[13] = {};
  const int now[13] = {bench.int_both,         bench.int_latency_only, bench.int_stamp_only,
                       bench.int_held,         bench.int_held_long,    bench.int_later_beat,
                       bench.int_four_beat,    bench.int_adjusted[0],  bench.int_adjusted[1],
                       bench.int_csum_all_ones, bench.int_missed,      bench.int_i2,
                       bench.int_roles[kIntSource]};
  int events = 0;
  for (int i = 0; i < 13; i++) {
    if (now[i] != last[i]) events |= 1 << i;
    last[i] = now[i];
  }
  return events;
}

// Bit n is set when the count of arithmetic corner n moved since the
// previous call.
long long tb_ptp_arith_events() {
  static int last[kArithCorners] = {};
  long long events = 0;
  for (int k = 0; k < kArithCorners; k++) {
    if (bench.arith_hits[k] != last[k]) events |= 1ll << k;
    last[k] = bench.arith_hits[k];
  }
  return events;
}

// Take cycle for the beat on the egress, at least one cycle after now: the
// first cycle that puts a planned SOP of the beat on its field or checksum
// target within the longest hold, or the next cycle.
long long tb_ptp_arith_take(long long now) {
  int64_t earliest = now + 1;
  if (bench.arith_present_cycle < now - 1) return earliest;
  for (const Bench::Present &sop : bench.arith_present) {
    const Packet &packet = entry(sop.index);
    if (packet.arith_plan < kArithFieldZero) continue;
    for (int64_t take = earliest; take <= now + kArithWaitMax; take++) {
      uint64_t field = sop.correction + static_cast<uint64_t>(take - bench.arith_present_cycle);
      bool hit = packet.arith_plan == kArithCsumZero
                     ? packet.ptp_job.csum &&
                           ppu::ptp_checksum(packet.ptp_job.csum_written, packet.ptp_job.correction, field, false) == 0
                     : field == packet.arith_target;
      if (hit) return take;
    }
  }
  return earliest;
}

// Bit n is set when the count of INT arithmetic corner n moved since the
// previous call.
long long tb_int_arith_events() {
  static int last[kIntArithCorners] = {};
  long long events = 0;
  for (int k = 0; k < kIntArithCorners; k++) {
    if (bench.int_arith_hits[k] != last[k]) events |= 1ll << k;
    last[k] = bench.int_arith_hits[k];
  }
  return events;
}

// Take cycle for the SOP beat on the egress: the first cycle after now that
// puts its planned frame on its corner, or the next cycle.
long long tb_int_arith_take(long long now) {
  int64_t earliest = now + 1;
  if (bench.int_arith_present_cycle < now - 1) return earliest;
  uint64_t delay = ptp_current(bench.ptp_delay);
  uint32_t byte_time = static_cast<uint32_t>(ptp_current(bench.ptp_byte_time));
  uint32_t egress_delay = static_cast<uint32_t>(ptp_current(bench.ts_egress_delay));
  for (const Bench::IntPresent &sop : bench.int_arith_present) {
    const Packet &packet = entry(sop.index);
    int corner = int_plan_corner(packet);
    if (corner < 0) continue;
    for (int64_t take = earliest; take <= now + kIntArithWaitMax; take++) {
      uint64_t lag = sop.ts_lag + static_cast<uint64_t>(take - bench.int_arith_present_cycle);
      if ((int_arith_corners(packet, lag, sop.ahead, delay, byte_time, egress_delay) >> corner) & 1) return take;
    }
    printf("INT: frame %s can't reach its corner %s within %lld cycles of cycle %lld\n", packet.name.c_str(),
           kIntArithNames[corner], static_cast<long long>(kIntArithWaitMax), now);
  }
  return earliest;
}

// TS_EGRESS_DELAY for the frame of this sequence, sent next with this ts:
// the timestamp add's low column aimed at or away from its carry, or the
// egress time put on the last ns before the wrap of 2^64.
int tb_int_arith_egress_delay(int seq, unsigned long long ts) {
  uint32_t delay = bench.config.ts_egress_delay;
  if (seq < 0 || static_cast<size_t>(seq) >= bench.packets.size()) return static_cast<int>(delay);
  const Packet &packet = bench.packets[static_cast<size_t>(seq)];
  uint64_t lag = ts + static_cast<uint64_t>(kIntArithAim + 100 - ppu::kPtpLag);
  uint32_t low = static_cast<uint32_t>(lag & 0xFFFF);
  uint32_t high = static_cast<uint32_t>(bench.rng.next()) & 0x7FFF0000u;
  switch (packet.int_arith_plan) {
    case kIntArithStampCarry0: delay = high | static_cast<uint32_t>(carry_aim(low, false)); break;
    case kIntArithStampCarry1: delay = 0x80000000u | high | static_cast<uint32_t>(carry_aim(low, true)); break;
    case kIntArithStampSum: {
      uint64_t g = (0ull - 0x8000) - lag;
      int64_t signed_g = static_cast<int64_t>(g);
      if (signed_g < INT32_MIN || signed_g > INT32_MAX)
        fail("%s", "INT arithmetic frame " + packet.name + " sent too far from the wrap of ts for its egress delay\n");
      delay = static_cast<uint32_t>(g);
      break;
    }
    default: break;
  }
  return static_cast<int>(delay);
}

// PTP_DELAY or PTP_BYTE_TIME of a phase of the arithmetic test
long long tb_ptp_phase_reg(int phase, int addr) {
  size_t at = static_cast<size_t>(phase);
  if (at >= bench.config.phase_delay.size() || at >= bench.config.phase_byte_time.size()) {
    printf("no PTP register values for phase %d\n", phase);
    bench.failures++;
    return 0;
  }
  if ((static_cast<uint32_t>(addr) & 0xFFFC) == kRegPtpByteTime) return bench.config.phase_byte_time[at];
  return static_cast<long long>(bench.config.phase_delay[at]);
}

// Configuration values and figures of the PTP tests by name
int tb_ptp_count(const char *what) {
  std::string name = what;
  if (name == "delay_lo") return static_cast<int>(static_cast<uint32_t>(bench.config.ptp_delay));
  if (name == "delay_hi") return static_cast<int>(static_cast<uint32_t>(bench.config.ptp_delay >> 32));
  if (name == "byte_time") return static_cast<int>(bench.config.ptp_byte_time);
  if (name == "egress_delay") return static_cast<int>(bench.config.ts_egress_delay);
  if (name == "int_updated") return bench.int_updated;
  if (name == "int_missed") return bench.int_missed;
  if (name == "int_four_beat") return bench.int_four_beat;
  if (name == "updated") return bench.ptp_updated;
  if (name == "missed") return bench.ptp_missed;
  if (name == "later_beat") return bench.ptp_later_beat;
  if (name == "four_beat") return bench.ptp_four_beat;
  printf("no PTP figure named %s\n", what);
  bench.failures++;
  return -1;
}

// Value in use of PTP_DELAY_LO, PTP_DELAY_HI or PTP_BYTE_TIME
int tb_ptp_reg(int addr) {
  uint32_t word = static_cast<uint32_t>(addr) & 0xFFFC;
  uint64_t delay = ptp_current(bench.ptp_delay);
  if (word == kRegPtpDelayLo) return static_cast<int>(static_cast<uint32_t>(delay));
  if (word == kRegPtpDelayHi) return static_cast<int>(static_cast<uint32_t>(delay >> 32));
  if (word == kRegTsEgressDelay) return static_cast<int>(static_cast<uint32_t>(ptp_current(bench.ts_egress_delay)));
  return static_cast<int>(static_cast<uint32_t>(ptp_current(bench.ptp_byte_time)));
}

// Packets that still owe a PHV or an egress packet, and those not yet sent.
int tb_outstanding() {
  int count = 0;
  for (int index : bench.order) {
    const Packet &packet = bench.packets[index];
    if (packet.epoch != bench.epoch || packet.cut || packet.discarded) continue;
    if (!packet.phv_seen || (packet.expect_egress && !packet.egress_done)) count++;
  }
  size_t limit = std::min(bench.packets.size(), bench.config.send_limit);
  if (bench.next_send < limit) count += static_cast<int>(limit - bench.next_send);
  if (bench.config.mc)
    count += static_cast<int>(bench.egress_queue.size() + bench.in_flight.size() + bench.handout.size() +
                              bench.deferred.size() + bench.model.records_waiting()) +
             (bench.tx_current >= 0 ? 1 : 0);
  return count;
}

// Reset: what was in flight is lost, and IDs restart at 0.
void tb_reset_epoch() {
  if (bench.tx_current >= 0 && entry(bench.tx_current).edit_kind == kEditInsert64)
    bench.jumbo_cut_bytes = static_cast<int64_t>(bench.tx_bytes.size());
  for (int index : bench.order) {
    Packet &packet = bench.packets[index];
    if (packet.epoch == bench.epoch && !(packet.egress_done || packet.discarded || (packet.phv_seen && !packet.expect_egress)))
      packet.cut = true;
  }
  bench.copies_expected -= static_cast<int64_t>(bench.egress_queue.size()) + (bench.tx_current >= 0 ? 1 : 0);
  mc_clear();
  bench.epoch++;
  bench.order.clear();
  bench.unpaired.clear();
  bench.offered_seq = -1;
  bench.phv_next = 0;
  bench.egress_next = 0;
  bench.egress_queue.clear();
  bench.tx_current = -1;
  bench.phvs = 0;
  bench.egress_packets = 0;
  bench.discards = 0;
  bench.drops = 0;
  bench.dp_errors = 0;
  bench.mismatches = 0;
  for (int &count : bench.err_count) count = 0;
  for (int &count : bench.code_count) count = 0;
  bench.tx_sop_cycles.clear();
  bench.cleared.clear();
  bench.ptp_missed = 0;
  bench.int_missed = 0;
  bench.tx_prev_valid = false;
  for (int &count : bench.bus_faults) count = 0;
}

void tb_send_limit(int limit) { bench.config.send_limit = limit < 0 ? bench.packets.size() : static_cast<size_t>(limit); }

// Expected counter value since the last reset, or -1 when the test does not know it.
long long tb_expect_counter(int index) {
  if (bench.cleared.count(index)) return -1;
  switch (index) {
    case 0: return static_cast<long long>(bench.order.size());
    case 1: return bench.phvs;
    case 2: return bench.egress_packets;
    case 3: return bench.discards;
    case 4: case 5: case 6: return bench.bus_faults[index - 4];
    case 7: case 8: case 9: case 10: case 11: return bench.err_count[index - 7];
    case 12: return bench.force_either_open ? -1 : bench.dp_errors;
    case 13: return bench.force_either_open ? -1 : bench.mismatches;
    case 14: return bench.force_either_open ? -1 : bench.drops;
    case kPtpCounter: return bench.ptp_missed;
    case kIntCounter: return bench.int_missed;
    default: return bench.config.table_parity_expected;
  }
}

// COUNTER CLEAR
// A clear takes effect at some cycle between its write being taken and its
// response, and the counter then holds the increments from that cycle on.
// Counted events trail the cycle the testbench sees them by a few cycles, so
// the window opens earlier by that much.
void tb_counter_clear(int index, long long taken, long long response) { bench.cleared[index] = {taken, response}; }

int tb_counter_cleared(int index) { return bench.cleared.count(index) ? 1 : 0; }

int tb_cleared_check(int index, int value) {
  const int64_t kEventDelay = 64;
  std::vector<int64_t> events;
  if (index == 0) {
    for (int i : bench.order) events.push_back(bench.packets[i].sop_cycle);
  } else if (index == 1) {
    for (int i : bench.order)
      if (bench.packets[i].phv_seen) events.push_back(bench.packets[i].phv_cycle);
  } else if (index == 2) {
    events = bench.tx_sop_cycles;
  } else {
    return 0;
  }
  std::sort(events.begin(), events.end());
  auto window = bench.cleared[index];
  int64_t first = window.first - kEventDelay;
  int64_t low = -1;
  int64_t high = -1;
  for (int64_t x = first; x <= window.second; x++) {
    int64_t after = events.end() - std::lower_bound(events.begin(), events.end(), x);
    if (after == value) {
      printf("counter %d after its clear: %d, the events from cycle %lld on (window %lld to %lld)\n", index, value,
             static_cast<long long>(x), static_cast<long long>(first), static_cast<long long>(window.second));
      return 0;
    }
    if (low < 0 || after < low) low = after;
    if (high < 0 || after > high) high = after;
  }
  printf("counter %d reads %d after its clear, expected %lld to %lld for a clear between cycles %lld and %lld\n",
         index, value, static_cast<long long>(low), static_cast<long long>(high), static_cast<long long>(first),
         static_cast<long long>(window.second));
  bench.failures++;
  return 1;
}

// REGISTER TEST IMAGES AND PHASES
int tb_spare_word(int which, int word) { return static_cast<int>(spare_word(bench.config, which, word)); }

int tb_spare_parity(int which) { return spare_parity(bench.config, which); }

int tb_parity_info() {
  uint32_t info = bench.config.parity_info;
  return static_cast<int>(info ? info | (static_cast<uint32_t>(bench.parity_bank) << 16) : 0);
}

int tb_phase_end(int phase) {
  const auto &ends = bench.config.phase_end;
  if (phase < 0 || phase >= static_cast<int>(ends.size())) return static_cast<int>(bench.packets.size());
  return static_cast<int>(ends[phase]);
}

int tb_graph_switch() { return bench.graph_switch_seq; }

int tb_graph_count(int graph) { return bench.graph_count.count(graph) ? bench.graph_count[graph] : 0; }

// COVER POINTS
// Whether the latest packet sent with this ID has the text in its kind label
int tb_cover_kind(unsigned int id, const char *text) {
  uint32_t seq = recent_sequence(id & 0xFFFF);
  const Packet *packet = packet_by_sequence(seq);
  return packet && packet->name.find(text) != std::string::npos ? 1 : 0;
}

// Egress checks against the model, as counted so far
int tb_cover_count(const char *what) {
  std::string name = what;
  if (name == "tails") return bench.tails_checked;
  if (name == "runts") return bench.runts_padded;
  if (name == "all_ones") return bench.all_ones_checked;
  if (name == "err_frames") return bench.err_frames;
  return -1;
}

int tb_entry_word(int stage, int index, int word) {
  return static_cast<int>(entry_image_word(bench.config, stage, index, word));
}

int tb_entry_valid(int stage, int index) { return entry_valid(bench.config, stage, index) ? 1 : 0; }

int tb_cfg_count(int which) { return static_cast<int>(config_writes(bench.config, which).size()); }

void tb_cfg_get(int which, int index, int *addr, int *data) {
  const auto &writes = config_writes(bench.config, which);
  *addr = static_cast<int>(writes[index].first);
  *data = static_cast<int>(writes[index].second);
}

}  // extern "C"

namespace tb {
namespace {

// The source tree, from where this file was compiled
std::string source_root() {
  std::string path = __FILE__;
  size_t at = path.rfind("/dv/top/");
  return at == std::string::npos ? std::string() : path.substr(0, at);
}

const char *const kIntRoleNames[4] = {"plain", "transit", "source", "rhc0"};

// The input file, the expectations and the INT stack check of the capture
int int_stack_check() {
  FILE *inputs = fopen("int_inputs.txt", "w");
  if (!inputs) return -1;
  for (const Packet &packet : bench.packets)
    fprintf(inputs, "%s %s\n", packet.name.c_str(),
            hex_bytes(packet.bytes.data(), static_cast<int>(packet.bytes.size())).c_str());
  fclose(inputs);
  FILE *expect = fopen("int_expect.tsv", "w");
  if (!expect) return -1;
  fprintf(expect, "frame\tinput\trole\tbitmap\thop_ml\trhc_out\te_bit\thop_hex\n");
  for (const IntExpect &row : bench.int_expect)
    fprintf(expect, "%d\t%d\t%s\t%04x\t%d\t%d\t%d\t%s\n", row.frame, row.input, kIntRoleNames[row.role & 3],
            row.bitmap, row.hop_ml, row.rhc_out, row.e_bit, row.hop_hex.empty() ? "-" : row.hop_hex.c_str());
  fclose(expect);
  std::string root = source_root();
  if (root.empty()) {
    printf("INT stack check: the source tree is not known\n");
    return -1;
  }
  std::string command = "python3 " + root +
                        "/dv/gen/check_int.py --egress egress.pcap --expect int_expect.tsv --inputs int_inputs.txt"
                        " > check_int.log 2>&1";
  int code = system(command.c_str());
  FILE *log = fopen("check_int.log", "r");
  if (log) {
    char line[512];
    int lines = 0;
    while (fgets(line, sizeof line, log) && lines++ < 40) printf("check_int: %s", line);
    fclose(log);
  }
  printf("INT stack check of %zu frames: exit %d\n", bench.int_expect.size(), code);
  return code == 0 ? 0 : 1;
}

// The generator's check of every copy, from the plan it wrote
int mc_copy_check() {
  FILE *expect = fopen("mc_expect.tsv", "w");
  FILE *egress = fopen("mc_egress.tsv", "w");
  if (!expect || !egress) {
    if (expect) fclose(expect);
    if (egress) fclose(egress);
    return -1;
  }
  fprintf(expect, "packet\tcopy\tid\n");
  for (size_t i = 0; i < bench.expect_rows.size(); i++)
    fprintf(expect, "%d\t%d\t%u\n", bench.expect_rows[i].packet, bench.expect_rows[i].copy, bench.expect_rows[i].id);
  fclose(expect);
  fprintf(egress, "frame\tport\terr\n");
  for (size_t i = 0; i < bench.egress_rows.size(); i++)
    fprintf(egress, "%zu\t%d\t%d\n", i, bench.egress_rows[i].first, bench.egress_rows[i].second);
  fclose(egress);
  std::string root = source_root();
  if (root.empty()) return -1;
  std::string command = "python3 " + root + "/dv/gen/check_mc.py --prefix " + bench.config.mc_plan_prefix +
                        " --egress egress.pcap --ports mc_egress.tsv --expect mc_expect.tsv > check_mc.log 2>&1";
  int code = system(command.c_str());
  FILE *log = fopen("check_mc.log", "r");
  if (log) {
    char line[512];
    int lines = 0;
    while (fgets(line, sizeof line, log) && lines++ < 40) printf("check_mc: %s", line);
    fclose(log);
  }
  printf("copy check of %zu frames: exit %d\n", bench.egress_rows.size(), code);
  return code == 0 ? 0 : 1;
}

void mc_final() {
  auto need = [&](bool ok, const char *what) {
    if (ok) return;
    printf("multicast: %s\n", what);
    bench.failures++;
  };
  // open copies the egress never passed were discarded
  while (bench.tx_current < 0 && !bench.egress_queue.empty() && entry(bench.egress_queue.front()).force_either) {
    int index = bench.egress_queue.front();
    bench.egress_queue.pop_front();
    force_close_discarded(index, bench.now);
  }
  if (bench.force_either)
    printf("multicast: %lld copies open at a force, their return taken too close to it, %lld of them paired\n",
           static_cast<long long>(bench.force_either), static_cast<long long>(bench.force_either_paired));
  if (bench.force_either_open)
    printf("multicast: %lld copies that send nothing were open at a force, so DP_ERR, MAU_MISMATCH and DROPS are"
           " not judged\n", static_cast<long long>(bench.force_either_open));
  printf("multicast: %lld groups (", static_cast<long long>(bench.groups));
  for (int n = 1; n <= 16; n++)
    if (bench.group_sizes[n]) printf(" %d:%lld", n, static_cast<long long>(bench.group_sizes[n]));
  printf(" ), copies expected %lld, sent %lld, dropped %lld; records marked %lld, discarded %lld; offers discarded"
         " %lld, taken %lld; read commands %lld, releases %lld\n",
         static_cast<long long>(bench.copies_expected), static_cast<long long>(bench.copies_sent),
         static_cast<long long>(bench.copies_dropped), static_cast<long long>(bench.records_marked),
         static_cast<long long>(bench.records_discarded), static_cast<long long>(bench.offers_discarded),
         static_cast<long long>(bench.offers_taken), static_cast<long long>(bench.read_commands),
         static_cast<long long>(bench.release_commands));
  printf("multicast: latency of isolated copies, first of a group %lld samples, later copies %lld, after a jumbo"
         " copy %lld\n", static_cast<long long>(bench.first_copy_samples), static_cast<long long>(bench.later_copy_samples),
         static_cast<long long>(bench.jumbo_followers));
  need(bench.copies_sent == bench.copies_expected, "copies sent differ from the copies the model expects");
  need(bench.egress_queue.empty() && bench.in_flight.empty() && bench.handout.empty() && bench.deferred.empty(),
       "copies or returns left over at the end");
  need(bench.expected_commands.empty(), "read commands the model expects were never sent");
  need(bench.expected_offers.empty(), "offers the model expects were never taken");
  need(bench.copies_expected > 0, "no copy was expected to leave");
  const std::string &test = bench.test;
  if (test == "mc_mix" || test == "mc_rate" || test == "mc_wrap") {
    need(bench.group_sizes[1] > 0 && bench.group_sizes[2] > 0 && bench.group_sizes[16] > 0,
         "groups of 1, 2 and 16 copies were not all made");
  }
  if (test == "mc_wrap") need(bench.order.size() > 0x10000, "the IDs did not wrap");
  if (test == "mc_latency") {
    need(bench.first_copy_samples > 0 && bench.later_copy_samples > 0 && bench.jumbo_followers > 0,
         "no latency sample of a first copy, a later copy or a copy after a jumbo copy");
  }
  if (test == "mc_time" || test == "mc_ptp") {
    int with = 0;
    int without = 0;
    std::map<int, int> jobs_of;        // copies sent with a job, by packet
    for (size_t i = 0; i < bench.packets.size(); i++) {
      const Packet &packet = bench.packets[i];
      bool job = packet.ptp_job.update || packet.int_job.update;
      if (packet.egress_done) (job ? with : without)++;
      if (packet.egress_done && job) jobs_of[static_cast<int>(i)]++;
    }
    for (const Packet &copy : bench.clones) {
      bool job = copy.ptp_job.update || copy.int_job.update;
      if (copy.egress_done) (job ? with : without)++;
      if (copy.egress_done && job) jobs_of[copy.parent]++;
    }
    int shared = 0;
    for (const auto &count : jobs_of) shared += count.second > 1 ? 1 : 0;
    printf("multicast: copies sent with a %s job %d, without %d, packets with two or more such copies %d;"
           " fields written PTP %d, INT %d\n", test == "mc_ptp" ? "PTP" : "INT", with, without, shared,
           bench.ptp_updated, bench.int_updated);
    need(with > 0 && without > 0 && shared > 0,
         "copies with and without a time job, and a packet with two such copies, did not all leave");
    need(test == "mc_ptp" ? bench.ptp_updated > 0 : bench.int_updated > 0, "no copy had its time fields written");
  }
  if (!bench.config.mc_plan_prefix.empty()) need(mc_copy_check() == 0, "the copy check failed or could not run");
}

void int_final() {
  auto need = [&](bool ok, const char *what) {
    if (ok) return;
    printf("INT: %s\n", what);
    bench.failures++;
  };
  printf("INT: %d packets with fields written (both %d, latency alone %d, timestamp alone %d), checksums adjusted"
         " outer %d inner %d, %d sent as ffff from zero, %d missed; %d SOP beats held, %d for 1,000 cycles or more,"
         " %d fields partly in a later beat, %d egress beats with four INT SOPs, %d beat checks\n",
         bench.int_updated, bench.int_both, bench.int_latency_only, bench.int_stamp_only, bench.int_adjusted[0],
         bench.int_adjusted[1], bench.int_csum_all_ones, bench.int_missed, bench.int_held, bench.int_held_long,
         bench.int_later_beat, bench.int_four_beat, bench.int_present_checks);
  printf("INT: egress frames plain %d, transit %d, source %d, no hop left %d\n", bench.int_roles[kIntPlain],
         bench.int_roles[kIntTransit], bench.int_roles[kIntSource], bench.int_roles[kIntRhcZero]);
  const std::string &test = bench.test;
  if (test != "int_edit") need(bench.int_updated > 0, "no packet had its INT fields written");
  if (bench.config.int_check) {
    need(bench.int_roles[kIntTransit] > 0 &&
             (test == "int_i2" || test == "int_arith" ||
              (bench.int_roles[kIntSource] > 0 && bench.int_roles[kIntRhcZero] > 0)),
         "not every role reached the egress");
    need(int_stack_check() == 0, "the INT stack check of the capture failed or could not run");
  }
  if (test == "int_mix" || test == "int_bitmap") {
    need(bench.int_both > 0 && bench.int_latency_only > 0 && bench.int_stamp_only > 0,
         "not every combination of the two fields was written");
    need(bench.int_adjusted[0] > 0 && bench.int_adjusted[1] > 0, "no outer or no inner checksum was adjusted");
  }
  if (test == "int_i2") need(bench.int_i2 > 0, "no review packet had its outer checksum adjusted");
  if (test == "int_hold") {
    for (int hold : {0, 1, 2, 3, 1000}) {
      char what[64];
      snprintf(what, sizeof what, "no INT SOP beat held %d cycles", hold);
      need(bench.int_holds_seen.count(hold) > 0, what);
    }
    need(bench.int_later_beat > 0, "no INT field reached past its SOP beat");
  }
  if (test == "int_beat") {
    printf("INT: %zu of 24 orders of receive times seen in beats of four starts\n", bench.orders_seen.size());
    need(bench.orders_seen.size() == 24, "not every order of receive times was sent in a beat of four starts");
    need(bench.int_four_beat > 0, "no egress beat held four INT SOPs");
  }
  if (test == "int_edit") need(bench.int_missed > 0, "nothing counted in INT_MISSED");
  if (test == "int_arith") {
    for (int k = 0; k < kIntArithCorners; k++) {
      printf("INT corner %2d, %s: %d\n", k, kIntArithNames[k], bench.int_arith_hits[k]);
      if (bench.int_arith_hits[k] == 0) {
        printf("INT: corner not reached: %s\n", kIntArithNames[k]);
        bench.failures++;
      }
    }
  }
}

}  // namespace
}  // namespace tb

extern "C" {

// Statistics, the capture file and tshark. Returns the failures of the run.
int tb_final(int line_rate) {
  int missing = 0;
  for (int index : bench.order) {
    const Packet &packet = bench.packets[index];
    if (packet.epoch != bench.epoch || packet.cut || packet.discarded) continue;
    if (!packet.phv_seen || (packet.expect_egress && !packet.egress_done)) missing++;
  }
  if (missing) {
    printf("%d packets never completed\n", missing);
    bench.failures++;
  }
  printf("packets sent %zu, PHVs %d, egress packets %d, discarded %d, dropped %d, cut by reset %d\n",
         bench.order.size(), bench.phvs, bench.egress_packets, bench.discards, bench.drops, bench.cut);
  printf("runts padded to 60 bytes: %d, frames sent with tx_err: %d, UDP checksums checked as ffff: %d\n",
         bench.runts_padded, bench.err_frames, bench.all_ones_checked);
  printf("directed edits sent: vlan pop %d, vlan push %d, udp port %d, vni %d, inner mac %d, inner address %d,"
         " decapsulation %d\n", bench.edits_sent[kEditVlanPop], bench.edits_sent[kEditVlanPush],
         bench.edits_sent[kEditUdpSport], bench.edits_sent[kEditVni], bench.edits_sent[kEditInnerMac],
         bench.edits_sent[kEditInnerAddr], bench.edits_sent[kEditDecap]);
  printf("directed edits sent: inner vlan pop %d, 64-byte insertion %d; outer UDP checksums checked as ffff: %d,"
         " as zero: %d\n", bench.edits_sent[kEditInnerVlanPop], bench.edits_sent[kEditInsert64], bench.tunnel_all_ones,
         bench.tunnel_zero);
  if (bench.test == "edit_tunnel" && (bench.tunnel_all_ones < 3 || bench.tunnel_zero < 1)) {
    printf("%d all-ones and %d zero outer UDP checksums checked, expected 3 and at least 1\n", bench.tunnel_all_ones,
           bench.tunnel_zero);
    bench.failures++;
  }
  if (bench.test == "errors") {
    printf("PHVs with the parity code: %d, model %d\n", bench.code_count[4], bench.config.parity_phvs);
    if (bench.code_count[4] == 0 || bench.code_count[4] != bench.config.parity_phvs) {
      printf("the PHVs with the parity code do not match the model's count, or there are none\n");
      bench.failures++;
    }
  }
  if (bench.config.fault_percent > 0) {
    printf("returns withheld %d, two in a row %d, duplicated %d, with a wrong ID %d; pairing discards expected %d\n",
           bench.faults[kFaultWithhold], bench.withheld_pairs, bench.faults[kFaultDuplicate],
           bench.faults[kFaultWrongId], bench.mismatches);
    if (bench.faults[kFaultWithhold] == 0 || bench.withheld_pairs == 0 || bench.faults[kFaultDuplicate] == 0 ||
        bench.faults[kFaultWrongId] == 0) {
      printf("not every return fault was made\n");
      bench.failures++;
    }
  }
  if (bench.test == "reset") {
    printf("jumbo on the egress when reset came: %lld bytes out\n", static_cast<long long>(bench.jumbo_cut_bytes));
    if (bench.jumbo_cut_bytes < 0) {
      printf("reset did not land while the jumbo was leaving\n");
      bench.failures++;
    }
    const Packet *first = bench.first_cycle_start >= 0 ? &bench.packets[bench.first_cycle_start] : nullptr;
    if (first)
      printf("packet started in the first cycle after reset: ID %u, PHV %s, error code %u, deparse error %d\n",
             first->seq & 0xFFFF, first->phv_seen ? "seen" : "missing", first->phv.meta.err_code,
             first->dp_error ? 1 : 0);
    if (!first || !first->phv_seen || !first->dp_error) {
      printf("no packet started in the first cycle after reset, or it lacks its PHV or its deparse error\n");
      bench.failures++;
    }
  }
  if (!bench.config.payload_offsets.empty() && bench.offsets_checked < static_cast<int>(bench.config.payload_offsets.size())) {
    printf("payload offsets checked on %d packets, expected %zu\n", bench.offsets_checked,
           bench.config.payload_offsets.size());
    bench.failures++;
  }
  for (int kind = 1; kind < 16; kind++) {
    if (((bench.config.required_edits >> kind) & 1) && bench.edits_sent[kind] == 0) {
      printf("no packet with directed edit %d reached the egress\n", kind);
      bench.failures++;
    }
  }
  printf("banks: %d switches since reset, bank %d active; returns naming the other bank %d, returns withheld %d,"
         " buffer packets discarded by a forced switch end %d\n", bench.banks.switches(), bench.banks.active(),
         bench.bank_flips, bench.returns_lost, bench.force_discards);
  printf("lane latency: %lld cycles (constant over %lld packets)\n", static_cast<long long>(bench.lane_latency.min),
         static_cast<long long>(bench.lane_latency.count));
  printf("bus to PHV latency: min %lld max %lld cycles\n", static_cast<long long>(bench.bus_latency.min),
         static_cast<long long>(bench.bus_latency.max));
  if (bench.deparse_latency.count)
    printf("deparser latency: min %lld max %lld cycles over %lld isolated packets\n",
           static_cast<long long>(bench.deparse_latency.min), static_cast<long long>(bench.deparse_latency.max),
           static_cast<long long>(bench.deparse_latency.count));
  else
    printf("deparser latency: no isolated packet measured\n");

  if (bench.lane_latency.count && bench.lane_latency.max > 56) {
    printf("lane latency above the 56-cycle limit\n");
    bench.failures++;
  }
  if (line_rate && bench.bus_latency.count && bench.bus_latency.max > 72) {
    printf("bus to PHV latency above the 72-cycle limit at line rate\n");
    bench.failures++;
  }
  if (bench.deparse_latency.count && bench.deparse_latency.max > 32) {
    printf("deparser latency above the 32-cycle limit\n");
    bench.failures++;
  }

  // DEPARSER THROUGHPUT AND LATENCY CLASSES
  close_run();
  if (bench.config.egress_rate_check || bench.waiting_cycles > 0) {
    printf("egress while a paired packet waits: %lld cycles, %.4f of 400 Gb/s, ready low in %.4f of them\n",
           static_cast<long long>(bench.waiting_cycles),
           bench.waiting_cycles ? static_cast<double>(bench.waiting_bytes) / (kWireRate * bench.waiting_cycles) : 0.0,
           bench.waiting_cycles ? static_cast<double>(bench.waiting_ready_low) / bench.waiting_cycles : 0.0);
    printf("egress while owed: %lld cycles in %lld runs, %.4f of 400 Gb/s, %lld runs short of 150 (N - %lld)"
           " bytes\n", static_cast<long long>(bench.owed_cycles), static_cast<long long>(bench.runs),
           bench.owed_cycles ? static_cast<double>(bench.owed_bytes) / (kWireRate * bench.owed_cycles) : 0.0,
           static_cast<long long>(bench.run_failures), static_cast<long long>(kRunSlack));
  }
  if (bench.config.egress_rate_check) {
    if (bench.run_failures > 0) {
      printf("deparser throughput: %lld owed runs below 400 Gb/s, the worst %lld wire bytes short over %lld cycles"
             " from cycle %lld\n", static_cast<long long>(bench.run_failures), static_cast<long long>(bench.run_worst),
             static_cast<long long>(bench.run_worst_cycles), static_cast<long long>(bench.run_worst_start));
      bench.failures++;
    }
    if (bench.owed_cycles == 0) {
      printf("deparser throughput: no owed cycle, the rule was never exercised\n");
      bench.failures++;
    }
  }
  if (bench.config.edit_bytes_max > 0) {
    printf("packets edited by exactly %d bytes: %d\n", bench.config.edit_bytes_max, bench.edits_at_max);
    if (bench.edits_at_max == 0) bench.failures++;
  }
  if (!bench.config.latency_classes.empty()) {
    for (const auto &name : bench.config.latency_classes) {
      const Stats &stats = bench.class_latency[name];
      printf("deparser latency of %s: max %lld cycles over %lld isolated packets\n", name.c_str(),
             static_cast<long long>(stats.max), static_cast<long long>(stats.count));
      if (stats.count < bench.config.latency_per_class) {
        printf("deparser latency of %s measured on %lld packets, %d needed\n", name.c_str(),
               static_cast<long long>(stats.count), bench.config.latency_per_class);
        bench.failures++;
      }
    }
    if (bench.deparse_latency.count < bench.config.latency_total) {
      printf("deparser latency measured on %lld isolated packets, %d needed\n",
             static_cast<long long>(bench.deparse_latency.count), bench.config.latency_total);
      bench.failures++;
    }
  }

  if (!bench.capture.empty() || bench.config.need_capture) {
    pcap_write("egress.pcap", bench.capture);
    pcap_write("model.pcap", bench.model_capture);
    int wrong = tshark_check("egress.pcap", "model.pcap", bench.capture_good, static_cast<int>(bench.capture.size()));
    if (wrong != 0) bench.failures++;
    if (std::count(bench.capture_ptp.begin(), bench.capture_ptp.end(), true) > 0 &&
        tshark_ptp_check("egress.pcap", bench.capture_ptp, bench.capture_correction) != 0)
      bench.failures++;
  }

  if (bench.config.mc) mc_final();
  if (bench.command_failures || bench.offer_failures)
    printf("packet buffer commands failed %lld checks, offers %lld\n", static_cast<long long>(bench.command_failures),
           static_cast<long long>(bench.offer_failures));

  // INT
  if (bench.test.rfind("int_", 0) == 0) int_final();

  // PTP
  if (bench.test.rfind("ptp_", 0) == 0) {
    auto need = [&](bool ok, const char *what) {
      if (ok) return;
      printf("PTP: %s\n", what);
      bench.failures++;
    };
    printf("PTP: %d packets updated, checksums adjusted outer %d inner %d, %d sent as ffff from zero,"
           " %d missed; %d SOP beats held, %d for 1,000 cycles or more; %d fields partly in a later beat,"
           " %d of them with the checksum word in the SOP beat; %d egress beats with four updates;"
           " %d beat checks; %d packets on a register value other than the newest\n",
           bench.ptp_updated, bench.ptp_adjusted[0], bench.ptp_adjusted[1], bench.ptp_csum_all_ones, bench.ptp_missed,
           bench.ptp_held, bench.ptp_held_long, bench.ptp_later_beat, bench.ptp_csum_earlier, bench.ptp_four_beat,
           bench.ptp_present_checks, bench.ptp_choices_used);
    printf("PTP: updated SOPs taken in segments 0 to 3: %d %d %d %d\n", bench.ptp_sop_segments[0],
           bench.ptp_sop_segments[1], bench.ptp_sop_segments[2], bench.ptp_sop_segments[3]);
    need(bench.ptp_updated > 0, "no packet was updated");
    if (bench.test == "ptp_mix") {
      need(bench.ptp_review[0] > 0 && bench.ptp_review[1] > 0,
           "the review packets did not leave with the inner and with the outer checksum adjusted");
      need(bench.ptp_adjusted[0] > 0 && bench.ptp_adjusted[1] > 0, "no outer or no inner checksum adjusted");
    }
    if (bench.test == "ptp_hold") {
      for (int hold : {0, 1, 2, 1000})
        if (!bench.holds_seen.count(hold)) {
          printf("PTP: no SOP beat with an update held %d cycles%s\n", hold, hold == 1000 ? " or more" : "");
          bench.failures++;
        }
      need(bench.ptp_csum_all_ones > 0, "no adjusted UDP checksum of zero sent as ffff");
      need(bench.ptp_csum_earlier > 0, "no field in a later beat than its SOP with the checksum word in the SOP beat");
    }
    if (bench.test == "ptp_beat") {
      printf("PTP: %zu of 24 orders of receive times seen in beats of four starts\n", bench.orders_seen.size());
      need(bench.orders_seen.size() == 24, "not every order of receive times was sent in a beat of four starts");
      need(bench.ptp_four_beat > 0, "no egress beat carried four updated SOPs");
    }
    if (bench.test == "ptp_arith") {
      int planned = 0;
      int landed = 0;
      for (const Packet &packet : bench.packets) {
        if (packet.arith_plan == kArithNone || packet.ptp_take_cycle < 0) continue;
        planned++;
        if (packet.ptp_ahead == packet.arith_ahead) landed++;
      }
      printf("PTP: %d of %d planned frames taken with their planned bytes ahead\n", landed, planned);
      for (int k = 0; k < kArithCorners; k++) {
        printf("PTP corner %2d, %s: %d\n", k, kArithNames[k], bench.arith_hits[k]);
        if (bench.arith_hits[k] == 0) {
          printf("PTP: corner not reached: %s\n", kArithNames[k]);
          bench.failures++;
        }
      }
    }
    if (bench.test == "ptp_edit") need(bench.ptp_missed > 0, "no packet was sent with ptp and no usable slot");
    if (bench.test == "ptp_regs") need(bench.ptp_wrapped > 0, "no egress time past the wrap of ts");
    if (bench.test == "ptp_latency") {
      need(bench.deparse_latency.count >= bench.config.latency_total, "too few isolated packets for the latency");
      need(bench.ptp_updated >= bench.config.latency_total / 2, "too few updated packets for the latency");
    }
  }
  fflush(stdout);
  return bench.failures;
}

// The jumbo of the reset test is on the egress with at least this many bytes out
int tb_jumbo_leaving(int bytes) {
  return bench.tx_current >= 0 && entry(bench.tx_current).edit_kind == kEditInsert64 &&
         static_cast<int>(bench.tx_bytes.size()) >= bytes;
}

// SOAK
// The graph that configure() loads after the next reset
void tb_soak_graph(int graph) {
  bench.config.startup_graph = graph;
  printf("soak: graph %s next, from packet %zu of the stream\n", bench.config.graph[graph].name.c_str(),
         bench.next_send);
}

// Egress SOPs taken since the last reset
int tb_soak_sops() { return static_cast<int>(bench.tx_sop_cycles.size()); }

void tb_soak_report() {
  printf("soak: PHVs by graph over the run: %d edit, %d tunnel\n", bench.graph_count[0], bench.graph_count[1]);
  printf("soak: edits reaching the egress by kind:");
  for (int kind = kEditNone; kind <= kEditStrip; kind++) printf(" %d:%d", kind, bench.edits_sent[kind]);
  printf("\n");
  printf("soak: packets out by a graph's own program %d, by the swapped-address program %d\n", bench.program_sent[0],
         bench.program_sent[1]);
  fflush(stdout);
}

// Packets handed to the receive driver so far
int tb_sent_count() { return static_cast<int>(bench.next_send); }

// The next start is the one driven in the last reset cycle
void tb_mark_next_start() { bench.mark_next_start = true; }

// COLLISION TESTS
// Cycles in which a lane read the bad wide action. Lanes move in lockstep,
// so packets that entered together read it in one cycle, and the difference
// from the packet count is the number of cycles in which both lanes read it.
int tb_wide_parity_cycles() {
  std::vector<int64_t> cycles;
  for (int index : bench.order) {
    const Packet &packet = bench.packets[index];
    if (packet.epoch != bench.epoch || !packet.phv_seen) continue;
    if (packet.phv.meta.err_flags & (1u << (ppu::kErrParity - 1))) cycles.push_back(packet.lane_cycle);
  }
  std::sort(cycles.begin(), cycles.end());
  return static_cast<int>(std::unique(cycles.begin(), cycles.end()) - cycles.begin());
}

void tb_table_parity_expect(long long count) { bench.config.table_parity_expected = count; }

int tb_parity_phvs(int model) { return model ? bench.config.parity_phvs : bench.code_count[ppu::kErrParity]; }

int tb_drop_faults(int fault) { return fault >= 0 && fault < 4 ? bench.drop_faults[fault] : 0; }

// CONFIGURATION BANKS
// Every reset cycle: both banks cleared, bank 0 active, neither program
// loaded, and the entry and buffer counts restart.
void tb_bank_reset() {
  bench.banks.reset();
  mc_clear();
  bench.release_expected = -3;
  for (auto &content : bench.content) content = Bench::Content();
  bench.buffer_count = 0;
  bench.force_swept = 0;
  bench.ctrl_open = false;
  bench.next_fault = kFaultNone;
  bench.faults_at.clear();
}

// The whole-bank list for a given bank, from a graph name that may end in
// "+swap" for the swapped-address program, with every unused entry cleared
// when whole is set. Returns 0, or 1 when the graph has no bank image.
int tb_bank_load(const char *name, int variant, int bank, int whole) {
  std::string reason;
  std::string graph_name = name;
  size_t plus = graph_name.find('+');
  if (plus != std::string::npos) {
    if (graph_name.substr(plus) != "+swap") {
      printf("no program variant %s\n", name);
      return 1;
    }
    graph_name.resize(plus);
    variant = 1;
  }
  int graph = graph_name.empty() ? bench.config.startup_graph : graph_by_name(bench.config, graph_name, reason);
  if (graph < 0 || !bank_writes(bench.config, graph, variant, bank & 1, whole != 0, reason)) {
    printf("bank %d cannot be loaded from graph %s: %s\n", bank & 1, name, reason.c_str());
    return 1;
  }
  bench.content[bank & 1].graph = graph;
  bench.content[bank & 1].variant = variant;
  if (graph == 0) bench.parity_bank = bank & 1;
  static const char *programs[] = {"", " and the swapped-address program", " and the program without a PTP slot",
                                   " and the program with a 12-byte PTP slot"};
  printf("bank %d loaded with graph %s%s\n", bank & 1, bench.config.graph[graph].name.c_str(),
         programs[variant & 3]);
  fflush(stdout);
  return 0;
}

// Builds the write list of a whole standby bank (kListBank) from a named
// graph, or from the test's own graph when the name is empty. Variant 1 has
// the Ethernet addresses swapped in the deparse program. Returns the bank,
// or -1.
int tb_bank_prepare(const char *name, int variant) {
  int bank = bench.banks.active() ^ 1;
  if (tb_bank_load(name, variant, bank, bench.content[bank].graph >= 0) != 0) {
    bench.failures++;
    return -1;
  }
  return bank;
}

int tb_bank_active() { return bench.banks.active(); }

int tb_bank_graph(int bank) { return bench.content[bank & 1].graph; }

int tb_bank_variant(int bank) { return bench.content[bank & 1].variant; }

long long tb_bank_request_cycle() { return bench.banks.request_cycle(); }

// Bank of the packet of this sequence since reset, -1 before its lane entry
int tb_packet_bank(int seq) {
  Packet *packet = seq >= 0 ? packet_by_sequence(static_cast<uint32_t>(seq)) : nullptr;
  return packet && packet->epoch == bench.epoch ? packet_bank(*packet) : -1;
}

// Sequence of the latest packet seen entering the lanes, -1 for none
int tb_last_lane_sequence() {
  for (size_t i = bench.order.size(); i-- > 0;)
    if (bench.packets[bench.order[i]].lane_index >= 0) return static_cast<int>(i);
  return -1;
}

// A return fault for the packet of this sequence, or for the next PHV when
// seq is -1: kind 1 withholds the return and kind 4 gives it the other bank.
void tb_bank_fault_at(int seq, int kind) {
  if (kind != kFaultWithhold && kind != kFaultBank) return;
  if (seq < 0) bench.next_fault = kind;
  else bench.faults_at[static_cast<uint32_t>(seq)] = kind;
}

int tb_bank_faults(int kind) {
  return kind == kFaultWithhold ? bench.returns_lost : kind == kFaultBank ? bench.bank_flips : bench.force_discards;
}

// DP_CTRL writes, seen as the register port takes them and as they are
// answered. The answer must be the model's, except next to the end of a
// switch.
void tb_axi_write(int addr, int data, int strobe, long long cycle) {
  uint32_t word = static_cast<uint32_t>(addr) & 0xFFFC;
  uint32_t keep = 0;
  for (int b = 0; b < 4; b++)
    if (!((strobe >> b) & 1)) keep |= 0xFFu << (8 * b);
  uint32_t value = static_cast<uint32_t>(data) & ~keep;
  if (word == kRegPtpDelayLo) {
    bench.ptp_staged_low = (bench.ptp_staged_low & keep) | value;
    return;
  }
  if (word == kRegPtpDelayHi) {
    uint64_t high = (static_cast<uint32_t>(ptp_current(bench.ptp_delay) >> 32) & keep) | value;
    bench.ptp_delay.push_back({cycle, high << 32 | bench.ptp_staged_low});
    return;
  }
  if (word == kRegPtpByteTime) {
    uint32_t old_time = static_cast<uint32_t>(ptp_current(bench.ptp_byte_time));
    bench.ptp_byte_time.push_back({cycle, (old_time & keep) | value});
    return;
  }
  if (word == kRegTsEgressDelay) {
    uint32_t old_delay = static_cast<uint32_t>(ptp_current(bench.ts_egress_delay));
    bench.ts_egress_delay.push_back({cycle, (old_delay & keep) | value});
    return;
  }
  if (word != PPU_REG_DP_CTRL) return;
  force_sweep(cycle);
  uint32_t mask = 0;
  for (int b = 0; b < 4; b++)
    if ((strobe >> b) & 1) mask |= 0xFFu << (8 * b);
  bench.ctrl_open = true;
  bench.ctrl_cycle = cycle;
  bench.ctrl_bits = static_cast<uint32_t>(data) & mask & 3;
  switch (bench.ctrl_bits) {
    case 0: bench.ctrl_expect = ppu::kBankTaken; break;
    case 1: bench.ctrl_expect = bench.banks.expect_switch(cycle); break;
    case 2: bench.ctrl_expect = bench.banks.expect_force(cycle); break;
    default: bench.ctrl_expect = ppu::kBankRefused; break;
  }
}

void tb_axi_response(int addr, int resp, long long cycle) {
  if ((static_cast<uint32_t>(addr) & 0xFFFC) != PPU_REG_DP_CTRL || !bench.ctrl_open) return;
  bench.ctrl_open = false;
  bool taken = resp == 0;
  const char *what = bench.ctrl_bits == 1 ? "bank switch" : bench.ctrl_bits == 2 ? "force-complete" : "DP_CTRL write";
  if ((bench.ctrl_expect == ppu::kBankTaken && !taken) || (bench.ctrl_expect == ppu::kBankRefused && taken)) {
    printf("%s taken at cycle %lld: bresp %d, the model expects %s\n", what, static_cast<long long>(bench.ctrl_cycle),
           resp, bench.ctrl_expect == ppu::kBankTaken ? "OKAY" : "SLVERR");
    bench.failures++;
  }
  if (!taken) return;
  if (bench.ctrl_bits == 1) {
    bench.banks.switch_taken(bench.ctrl_cycle);
    printf("bank switch to bank %d, request cycle %lld\n", bench.banks.active(),
           static_cast<long long>(bench.ctrl_cycle));
  } else if (bench.ctrl_bits == 2) {
    bench.banks.force_taken(bench.ctrl_cycle);
    bench.release_expected = -1;
    force_open_all(cycle);
    printf("force-complete taken at cycle %lld\n", static_cast<long long>(bench.ctrl_cycle));
  }
  fflush(stdout);
}

// A STATUS read taken in this cycle against the model: bit 2 while the
// switch must be pending or must have ended, and the active bank and loaded
// bits once it has ended. Returns the failures.
int tb_bank_status(long long cycle, int status) {
  int before = bench.failures;
  ppu::BankPending pending = bench.banks.pending(cycle);
  bool bit = (status >> 2) & 1;
  int64_t first = -1;
  int64_t last = -1;
  bool known = bench.banks.end_window(first, last);
  if (pending == ppu::kPending && !bit) {
    printf("STATUS %x read at cycle %lld: no switch pending, but the switch requested at cycle %lld %s\n", status,
           cycle, static_cast<long long>(bench.banks.request_cycle()),
           known ? "ends no earlier than that" : "waits for an old packet that has not finished");
    bench.failures++;
  }
  if (pending == ppu::kNotPending && bit) {
    printf("STATUS %x read at cycle %lld: a switch pending, but the switch requested at cycle %lld ends by cycle "
           "%lld\n", status, cycle, static_cast<long long>(bench.banks.request_cycle()), static_cast<long long>(last));
    bench.failures++;
  }
  if (pending == ppu::kNotPending) {
    int active = bench.banks.active();
    int expected = (active << 1) | (bench.banks.loaded(0) ? 8 : 0) | (bench.banks.loaded(1) ? 16 : 0);
    if ((status & 0x1A) != expected) {
      printf("STATUS %x read at cycle %lld: active bank and loaded bits %x, model %x\n", status, cycle, status & 0x1A,
             expected);
      bench.failures++;
    }
  }
  fflush(stdout);
  return bench.failures - before;
}

// The ports show that the packet of this ID finished by this cycle, from
// an interrupt or counter that its last discard moves. A cycle before the
// model's earliest finish, or a packet the model has not finished, fails.
int tb_bank_finish_seen(unsigned int id, long long cycle) {
  int before = bench.failures;
  Packet *packet = packet_by_sequence(recent_sequence(id));
  if (!packet || packet->lane_index < 0) return 0;
  size_t entry = static_cast<size_t>(packet->lane_index);
  if (!bench.banks.finished(entry)) {
    printf("packet of ID %u finished by cycle %lld at the ports, the model has no finish for it\n", id, cycle);
    bench.failures++;
  } else if (!bench.banks.finish_by(entry, cycle)) {
    printf("packet of ID %u finished by cycle %lld at the ports, the model's earliest finish is later\n", id, cycle);
    bench.failures++;
  }
  fflush(stdout);
  return bench.failures - before;
}

// Last cycle by which the latest switch must have ended, -1 while it waits
// for an old packet, -2 with no switch since reset
long long tb_bank_end_last() {
  int64_t first = -1;
  int64_t last = -1;
  if (bench.banks.switches() == 0) return -2;
  return bench.banks.end_window(first, last) ? last : -1;
}

// Packets rebuilt across the latest switch: 0 counts old-bank packets whose
// return was taken after the request, 1 counts new-bank packets.
int tb_bank_count(int kind) {
  int64_t request = bench.banks.request_cycle();
  int active = bench.banks.active();
  int count = 0;
  for (int index : bench.order) {
    const Packet &packet = bench.packets[index];
    if (packet.epoch != bench.epoch || !packet.egress_done || packet.bank < 0) continue;
    if (kind == 1 && packet.bank == active) count++;
    if (kind == 0 && packet.bank != active && packet.rtn_cycle > request) count++;
  }
  return count;
}

}  // extern "C"

// MULTICAST
extern "C" {

int tb_mc_on() { return bench.config.mc ? 1 : 0; }

// The next return of the match-action model: 0 for none left, 1 for one, 2
// for one to offer only once the egress owes nothing.
int tb_mau_next(svBitVecVal *data, svBitVecVal *meta) {
  if (bench.handout.empty()) return 0;
  Bench::Return rtn = bench.handout.front();
  bench.handout.pop_front();
  put_bytes(data, rtn.phv.data, PHV_BYTES);
  uint32_t words[META_WORDS];
  meta_pack(rtn.phv.meta, words);
  for (int i = 0; i < META_WORDS; i++) meta[i] = words[i];
  int kind = rtn.isolate ? 2 : 1;
  bench.in_flight.push_back(rtn);
  bench.max_group_pending = std::max<int64_t>(bench.max_group_pending, static_cast<int64_t>(bench.in_flight.size()));
  return kind;
}

// Returns held back for a sequence that never came, once the PHV port is idle
int tb_mau_flush() {
  for (const Bench::Return &rtn : bench.deferred) bench.handout.push_back(rtn);
  bench.deferred.clear();
  return static_cast<int>(bench.handout.size());
}

// The egress owes nothing, every earlier return is paired and the next
// return's packet is whole in the buffer.
int tb_mc_idle() {
  if (bench.tx_current >= 0 || !bench.egress_queue.empty() || bench.model.records_waiting() != 0) return 0;
  if (bench.in_flight.empty()) return 1;
  return origin(entry(bench.in_flight.front().entry)).buffered ? 1 : 0;
}

void tb_mc_return_offer(int slot, unsigned int id, long long cycle) {
  if (!bench.config.mc || slot < 0 || static_cast<size_t>(slot) >= bench.in_flight.size()) return;
  Packet &copy = entry(bench.in_flight[static_cast<size_t>(slot)].entry);
  if ((copy.seq & 0xFFFF) != id) return;
  if (copy.offer_cycle < 0) copy.offer_cycle = cycle;
  Packet &whole = origin(copy);
  if (whole.group_offer_cycle < 0) whole.group_offer_cycle = cycle;
}

// Every accepted return, in slot order: the marks and commands of the
// model, and with groups the pairing that decides what leaves.
void tb_mc_accept(int slot, unsigned int id, unsigned int copies, long long cycle, svBit isolated) {
  int handle = bench.next_handle++;
  bench.last_accept_cycle = cycle;
  int index = -1;
  if (bench.config.mc) {
    if (bench.in_flight.empty() || bench.in_flight.front().id != id) {
      char text[128];
      snprintf(text, sizeof text, "return of ID %u taken in slot %d at cycle %lld, the model sent ID %d next\n", id,
               slot, cycle, bench.in_flight.empty() ? -1 : static_cast<int>(bench.in_flight.front().id));
      fail("%s", text);
    } else {
      index = bench.in_flight.front().entry;
      bench.in_flight.pop_front();
      Packet &copy = entry(index);
      copy.returned = true;
      copy.rtn_cycle = cycle;
      copy.accept_cycle = cycle;
      copy.rtn_isolated = isolated && origin(copy).buffered && bench.tx_current < 0 && bench.egress_queue.empty() &&
                          bench.model.records_waiting() == 0;
      bench.entry_of_handle[handle] = index;
    }
  }
  bool marked = false;
  ppu::McCommand command;
  if (bench.model.accept(id, copies, handle, marked, command)) {
    bench.expected_commands.push_back({cycle + 1, command});
    bench.read_commands++;
  }
  if (index >= 0) entry(index).marked = marked;
  mc_offers();
  mc_events(cycle);
}

// Cycles from a forced switch end taking effect to its release command
constexpr int kReleaseBound = 8;

// The commands of one cycle against the model's. Read commands leave in
// the cycle after their returns, packed from slot 0. A release leaves
// alone and names the last window of the old bank.
int tb_mc_commands(int valid, int op, unsigned int ids, unsigned int copies, long long cycle) {
  int before = bench.failures;
  char text[192];
  std::vector<ppu::McCommand> seen;
  for (int k = 0; k < 2; k++) {
    if (!((valid >> k) & 1)) continue;
    ppu::McCommand command;
    command.release = (op >> k) & 1;
    command.id = (ids >> (16 * k)) & 0xFFFF;
    command.copies = (copies >> (4 * k)) & 15;
    seen.push_back(command);
  }
  std::vector<ppu::McCommand> expected;
  while (!bench.expected_commands.empty() && bench.expected_commands.front().cycle <= cycle) {
    const Bench::ExpectedCommand &next = bench.expected_commands.front();
    if (next.cycle < cycle) {
      snprintf(text, sizeof text, "read command of ID %u, %u copies, expected at cycle %lld, not sent\n",
               next.command.id, next.command.copies + 1, static_cast<long long>(next.cycle));
      fail("%s", text);
      bench.command_failures++;
    } else {
      expected.push_back(next.command);
    }
    bench.expected_commands.pop_front();
  }
  size_t reads = 0;
  for (const ppu::McCommand &command : seen) {
    if (command.release) {
      bench.release_commands++;
      int64_t want = release_id();
      if (seen.size() != 1 || !expected.empty()) {
        snprintf(text, sizeof text, "release of ID %u at cycle %lld does not leave alone\n", command.id, cycle);
        fail("%s", text);
        bench.command_failures++;
      }
      if (bench.banks.force_start() < 0 || cycle < bench.banks.force_start() || cycle > bench.banks.force_start() + kReleaseBound ||
          static_cast<int64_t>(command.id) != want || bench.release_expected == -2) {
        snprintf(text, sizeof text,
                 "release of ID %u at cycle %lld: the model expects %lld, force-complete from cycle %lld%s\n",
                 command.id, cycle, static_cast<long long>(want), static_cast<long long>(bench.banks.force_start()),
                 bench.release_expected == -2 ? ", already released" : "");
        fail("%s", text);
        bench.command_failures++;
      }
      if (bench.last_accept_cycle == cycle - 1) {
        snprintf(text, sizeof text, "release of ID %u at cycle %lld follows a return taken in the cycle before\n",
                 command.id, cycle);
        fail("%s", text);
        bench.command_failures++;
      }
      bench.release_expected = -2;
      bench.model.release(command.id);
      continue;
    }
    if (reads >= expected.size() || expected[reads].id != command.id || expected[reads].copies != command.copies) {
      snprintf(text, sizeof text, "read command of ID %u, %u copies, in slot %zu at cycle %lld; the model expects %s\n",
               command.id, command.copies + 1, reads, cycle,
               reads < expected.size() ? "another command in that slot" : "none");
      fail("%s", text);
      bench.command_failures++;
    }
    reads++;
  }
  if (reads < expected.size()) {
    snprintf(text, sizeof text, "%zu read commands expected at cycle %lld, %zu sent\n", expected.size(), cycle, reads);
    fail("%s", text);
    bench.command_failures++;
  }
  if (bench.release_expected == -1 && bench.banks.force_start() >= 0 && cycle > bench.banks.force_start() + kReleaseBound &&
      release_id() >= 0) {
    snprintf(text, sizeof text, "no release command within %d cycles of force-complete at cycle %lld\n", kReleaseBound,
             static_cast<long long>(bench.banks.force_start()));
    fail("%s", text);
    bench.command_failures++;
    bench.release_expected = -2;
  }
  mc_offers();
  mc_events(cycle);
  if (bench.config.mc && bench.banks.forcing(cycle)) {
    if (bench.model.force_head(mc_old_bank, cycle, kOfferToHead) > 0) mc_events(cycle);
    force_wait_finish();
  }
  return bench.failures - before;
}

// A SOP on the read port, taken or not. Taken offers must be the model's, in
// order.
void tb_mc_offer(unsigned int id, svBit last, svBit taken, long long cycle) {
  Packet *whole = packet_by_sequence(recent_sequence(id));
  if (last && whole && whole->last_offer_cycle < 0) whole->last_offer_cycle = cycle;
  if (!taken) return;
  bench.offers_taken++;
  bench.model.offer_taken(cycle);
  if (bench.expected_offers.empty() || (bench.expected_offers.front().first & 0xFFFF) != id ||
      bench.expected_offers.front().second != static_cast<bool>(last)) {
    char text[160];
    snprintf(text, sizeof text, "buffer offer of ID %u%s at cycle %lld, the model's next offer is %s\n", id,
             last ? " (last)" : "", cycle,
             bench.expected_offers.empty() ? "none"
             : (std::to_string(bench.expected_offers.front().first & 0xFFFF) +
                (bench.expected_offers.front().second ? " (last)" : "")).c_str());
    fail("%s", text);
    bench.offer_failures++;
  }
  if (!bench.expected_offers.empty()) bench.expected_offers.pop_front();
  bench.offer_seq = whole ? static_cast<int64_t>(whole->seq) : -1;
  bench.offer_last = last;
  if (last && whole && whole->mc_discard_finish && bench.config.mc) mc_discard_finish(*whole, whole->mc_decided);
}

void tb_mc_offer_end(long long cycle) {
  if (!bench.offer_last || bench.offer_seq < 0) return;
  Packet *whole = packet_by_sequence(static_cast<uint32_t>(bench.offer_seq));
  bench.offer_last = false;
  if (!whole || !bench.config.mc) return;
  whole->last_offer_end = cycle;
  if (whole->mc_discard_finish) mc_discard_finish(*whole, whole->mc_decided);
}

// Due cycle of the packet of this ID: 32 cycles after the later of its
// first return offered and its EOP. -1 while no return was offered.
long long tb_mc_due(unsigned int id, long long eop_cycle) {
  Packet *whole = packet_by_sequence(recent_sequence(id));
  if (!whole) return -1;
  int64_t offered = bench.config.mc ? whole->group_offer_cycle : whole->offer_cycle;
  if (offered < 0) return -1;
  return std::max<int64_t>(offered, eop_cycle) + kDueCycles;
}

// A return that names no packet, put ahead of every other: its ID, copies
// and drop. It must never leave.
int tb_mau_stray_ready() {
  int ready = bench.stray_pending ? 1 : 0;
  bench.stray_pending = false;
  return ready;
}

void tb_mc_stray(int id, int copies, int drop) {
  Packet stray;
  stray.name = "stray";
  stray.seq = static_cast<uint32_t>(id) & 0xFFFF;
  stray.copy = 0;
  stray.finished = true;
  stray.phv_seen = true;
  bench.clones.push_back(stray);
  Bench::Return rtn;
  rtn.entry = kCloneBase + static_cast<int>(bench.clones.size() - 1);
  rtn.id = static_cast<uint32_t>(id) & 0xFFFF;
  rtn.copies = static_cast<uint32_t>(copies) & 15;
  rtn.isolate = false;
  rtn.after = -1;
  rtn.phv = Phv();
  rtn.phv.meta.id = rtn.id;
  rtn.phv.meta.copies = rtn.copies;
  rtn.phv.meta.drop = drop ? 1 : 0;
  rtn.phv.meta.bank = static_cast<uint32_t>(bench.banks.active());
  bench.handout.push_front(rtn);
  bench.stray_pending = true;
}

// PLAN HOOKS
// Packets are named by their place in the test's list, which is their
// sequence when no reset came before them.
void tb_mc_group_at(int seq, int copies, int returns) {
  if (seq < 0 || static_cast<size_t>(seq) >= bench.packets.size()) return;
  GroupPlan &plan = bench.packets[static_cast<size_t>(seq)].group;
  plan.count = std::max(1, std::min(copies + 1, 16));
  if (plan.edits.size() < static_cast<size_t>(std::max(plan.count, returns)))
    plan.edits.resize(static_cast<size_t>(std::max(plan.count, returns)));
  plan.returns_given = true;
  plan.returns.clear();
  for (int k = 0; k < returns; k++) {
    ReturnPlan one;
    one.copy = k;
    one.copies = copies;
    plan.returns.push_back(one);
  }
}

void tb_mc_late_at(int seq, int copy, int after_seq) {
  if (seq < 0 || static_cast<size_t>(seq) >= bench.packets.size()) return;
  GroupPlan &plan = bench.packets[static_cast<size_t>(seq)].group;
  if (!plan.returns_given) {
    plan.returns_given = true;
    plan.returns.clear();
    for (int k = 0; k < plan.count; k++) {
      ReturnPlan one;
      one.copy = k;
      plan.returns.push_back(one);
    }
  }
  for (ReturnPlan &one : plan.returns)
    if (one.copy == copy) one.after = after_seq;
}

void tb_mc_drop_at(int seq, int copy) {
  if (seq < 0 || static_cast<size_t>(seq) >= bench.packets.size() || copy < 0) return;
  GroupPlan &plan = bench.packets[static_cast<size_t>(seq)].group;
  if (plan.edits.size() <= static_cast<size_t>(copy)) plan.edits.resize(static_cast<size_t>(copy) + 1);
  plan.edits[static_cast<size_t>(copy)].drop = 1;
}

void tb_mc_edit_at(int seq, int copy, int kind, int value) {
  if (seq < 0 || static_cast<size_t>(seq) >= bench.packets.size() || copy < 0) return;
  GroupPlan &plan = bench.packets[static_cast<size_t>(seq)].group;
  if (plan.edits.size() <= static_cast<size_t>(copy)) plan.edits.resize(static_cast<size_t>(copy) + 1);
  plan.edits[static_cast<size_t>(copy)].kind = kind;
  plan.edits[static_cast<size_t>(copy)].value = static_cast<uint32_t>(value);
}

// Figures of the model: 0 copies expected to leave, 1 copies sent, 2
// records marked, 3 offers discarded, 4 read commands, 5 release commands,
// 6 records discarded, 7 copies dropped, 8 copies left open by a force, 9 of
// them paired
long long tb_mc_expect(int what) {
  switch (what) {
    case 0: return bench.copies_expected;
    case 1: return bench.copies_sent;
    case 2: return bench.records_marked;
    case 3: return bench.offers_discarded;
    case 4: return bench.read_commands;
    case 5: return bench.release_commands;
    case 6: return bench.records_discarded;
    case 7: return bench.copies_dropped;
    case 8: return bench.force_either;
    case 9: return bench.force_either_paired;
    default: return -1;
  }
}

}  // extern "C"
