#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "ppu_model.h"
#include "ppu_parity.h"
#include "tb_bench.h"
#include "tb_glue.h"

namespace tb {

namespace {

// PACKET KINDS
// Each kind reads a bad wide action at its own stage, except the filler.
enum Kind { kVlan = 0, kIpv6 = 1, kQinq = 2, kUdp = 3, kFiller = 4, kKinds = 5 };

const char *const kKindNames[kKinds] = {"vlan", "ipv6", "qinq", "udp", "filler"};
const int kKindStage[kKinds] = {0, 0, 1, 2, -1};

Packet kind_packet(int kind, uint32_t serial) {
  switch (kind) {
    case kVlan: return build_udp(60, serial, 1, false);
    case kIpv6: return build_udp6(64, serial);
    case kQinq: return build_udp(64, serial, 2, false);
    case kUdp: return build_udp(60, serial, 0, false);
    default: return build_udp(60, serial, 0, true);
  }
}

// MEETINGS
// What the latest detection cycle of a phase holds
enum Meeting {
  kMeetLanes = 1 << 0,         // both lanes at one stage, on two entries
  kMeetStages = 1 << 1,        // two stages
  kMeetThree = 1 << 2,         // three stages
  kMeetLowerLane1 = 1 << 3,    // the lowest stage in lane 1 and a higher one in lane 0
  kMeetFour = 1 << 4,          // four detections
  kMeetApart = 1 << 5,         // one cycle after another detection, no meeting
  kMeetCommit = 1 << 6,        // a commit's bad TCAM word and short action
  kMeetStandby = 1 << 7,       // a commit's detections in the standby bank
};

struct Beat {
  int offset;                  // cycles after the first beat of the phase
  std::vector<int> kinds;      // one packet a segment
};

struct Phase {
  std::string name;
  std::vector<Beat> beats;
  int needs;
};

const std::vector<Phase> kPhases = {
    {"two lanes at stage 0", {{0, {kVlan, kIpv6}}}, kMeetLanes},
    {"two lanes at stage 0, swapped", {{0, {kIpv6, kVlan}}}, kMeetLanes},
    {"stages 1 and 0", {{0, {kQinq}}, {4, {kIpv6}}}, kMeetStages},
    {"stages 2 and 0", {{0, {kUdp}}, {8, {kVlan}}}, kMeetStages},
    {"stages 2, 1 and 0", {{0, {kUdp}}, {4, {kQinq}}, {8, {kIpv6}}}, kMeetThree},
    {"stage 0 in lane 1, stage 1 in lane 0", {{0, {kQinq, kFiller}}, {4, {kFiller, kIpv6}}},
     kMeetStages | kMeetLowerLane1},
    {"two lanes at stages 1 and 0", {{0, {kQinq, kQinq}}, {4, {kIpv6, kVlan}}}, kMeetLanes | kMeetStages | kMeetFour},
    {"stage 1 a cycle after stage 0", {{0, {kQinq}}, {3, {kVlan}}}, kMeetApart},
    {"stage 0 a cycle after stage 1", {{0, {kQinq}}, {5, {kIpv6}}}, kMeetApart},
};

struct WideRead {
  int stage = -1;
  int index = -1;
};

struct PrioState {
  std::vector<WideRead> reads;   // by packet, which is its ID since reset
  ppu::ParityLog log;
  int events = 0;
};

PrioState prio;

bool kind_read(const ppu::Tables &tables, const Packet &packet, WideRead &read, int &error) {
  uint8_t window[WINDOW_BYTES] = {0};
  int wlen = static_cast<int>(std::min<size_t>(packet.bytes.size(), WINDOW_BYTES));
  std::copy(packet.bytes.begin(), packet.bytes.begin() + wlen, window);
  ppu::ParseOut result;
  ppu::model_parse(tables, window, wlen, packet.bytes.size() > WINDOW_BYTES, result);
  error = static_cast<int>(result.meta.err_code);
  int stage = static_cast<int>(result.meta.stop_stage);
  if (error != ppu::kErrParity || stage >= ppu::kStages) return false;
  int hit = result.hit[stage];
  if (hit < 0 || !tables.entry[stage][hit].bad_wide) return false;
  read.stage = stage;
  read.index = hit;
  return true;
}

}  // namespace

// TABLE PARITY PRIORITY
// Four entries of the fixed graph get a bad wide action: the first stage
// entries of single-tagged and IPv6 frames, the stage 1 entry of double
// tags and the stage 2 UDP entry. Untagged TCP frames parse clean. The
// phases follow one another, each alone in the lanes.
bool parity_scenario(int seed, int count, Config &config, std::vector<Packet> &packets, std::string &reason) {
  (void)count;
  ppu::Tables &tables = config.tables[0];
  Rng rng(static_cast<uint64_t>(seed) * 7907 + 3);
  prio = PrioState();

  for (int kind = 0; kind < kKinds; kind++) {
    if (kKindStage[kind] < 0) continue;
    int stage = kKindStage[kind];
    Packet packet = kind_packet(kind, 0);
    uint8_t window[WINDOW_BYTES] = {0};
    int wlen = static_cast<int>(std::min<size_t>(packet.bytes.size(), WINDOW_BYTES));
    std::copy(packet.bytes.begin(), packet.bytes.begin() + wlen, window);
    ppu::ParseOut result;
    ppu::model_parse(tables, window, wlen, false, result);
    if (result.meta.err_code != 0 || result.hit[stage] < 0) {
      reason = std::string("the fixed graph does not take ") + kKindNames[kind] + " frames through stage " +
               std::to_string(stage);
      return false;
    }
    tables.entry[stage][result.hit[stage]].bad_wide = true;
  }

  int index_at[kKinds];
  for (int kind = 0; kind < kKinds; kind++) {
    WideRead read;
    int error = 0;
    bool bad = kind_read(tables, kind_packet(kind, 0), read, error);
    if (kKindStage[kind] < 0 ? error != 0 : !bad || read.stage != kKindStage[kind]) {
      reason = std::string(kKindNames[kind]) + " frames do not parse as planned with the bad wide actions";
      return false;
    }
    index_at[kind] = read.index;
    if (bad) printf("%s frames read the bad wide action of stage %d entry %d\n", kKindNames[kind], read.stage,
                    read.index);
  }
  if (index_at[kVlan] == index_at[kIpv6]) {
    reason = "single-tagged and IPv6 frames meet one stage 0 entry";
    return false;
  }

  for (const Phase &phase : kPhases) {
    for (const Beat &beat : phase.beats) {
      for (int kind : beat.kinds) {
        Packet packet = kind_packet(kind, static_cast<uint32_t>(packets.size()));
        packet.name = std::string("prio-") + kKindNames[kind];
        packet.port = static_cast<uint8_t>(rng.below(256));
        WideRead read;
        int error = 0;
        if (!kind_read(tables, packet, read, error)) read = WideRead();
        prio.reads.push_back(read);
        packets.push_back(packet);
      }
    }
    config.phase_end.push_back(packets.size());
  }
  return true;
}

}  // namespace tb

extern "C" {

int tb_prio_phases() { return static_cast<int>(tb::kPhases.size()); }

const char *tb_prio_name(int phase) { return tb::kPhases.at(phase).name.c_str(); }

int tb_prio_needs(int phase) { return tb::kPhases.at(phase).needs; }

int tb_prio_beats(int phase) { return static_cast<int>(tb::kPhases.at(phase).beats.size()); }

// Packets of one beat, and the beat's cycle after the first one of its phase
int tb_prio_beat(int phase, int beat, int *offset) {
  const tb::Beat &found = tb::kPhases.at(phase).beats.at(beat);
  *offset = found.offset;
  return static_cast<int>(found.kinds.size());
}

// A window entering a lane reads its bad wide action, if it has one, a
// fixed number of cycles after its entry plus four for each stage.
int tb_prio_entry(int lane, unsigned int id, int bank, long long cycle) {
  if (id >= tb::prio.reads.size()) return 1;
  const tb::WideRead &read = tb::prio.reads[id];
  if (read.stage < 0) return 0;
  ppu::ParityDetection detection;
  detection.cycle = cycle + ppu::kStageCycles * read.stage;
  detection.stage = read.stage;
  detection.part = ppu::kPartWide;
  detection.lane = lane;
  detection.index = read.index;
  detection.bank = bank;
  tb::prio.log.add(detection);
  return 0;
}

// A commit with bad parity. The slot writes the TCAM word a cycle before
// the short action. Traffic is kept away, so the cycle base is free.
void tb_prio_commit(int stage, int index, int bank, int parts, int active, long long cycle) {
  ppu::ParityDetection detection;
  detection.stage = stage;
  detection.index = index;
  detection.bank = bank;
  int64_t at = cycle + ppu::kStageCycles * stage;
  for (int part = ppu::kPartTcam; part <= ppu::kPartShort; part++) {
    if (!((parts >> part) & 1)) continue;
    detection.part = part;
    detection.cycle = at++;
    tb::prio.log.add(detection);
  }
  if ((parts & 3) == 3) tb::prio.events |= tb::kMeetCommit;
  if (bank != active) tb::prio.events |= tb::kMeetStandby;
}

int tb_prio_count() { return static_cast<int>(tb::prio.log.count()); }

int tb_prio_info() { return static_cast<int>(tb::prio.log.info()); }

int tb_parity_info_word(int stage, int part, int index, int bank) {
  return static_cast<int>(ppu::ParityLog::info_word(stage, part, index, bank));
}

// The meetings of the latest detection cycle, which also feed the cover points
int tb_prio_check() {
  int64_t latest = tb::prio.log.latest_cycle();
  std::vector<ppu::ParityDetection> found = tb::prio.log.cycle_of(latest);
  if (found.empty()) return 0;
  int seen = 0;
  int lowest = found.front().stage;
  int stages = 0;
  for (int stage = 0; stage < ppu::kStages; stage++) {
    int lanes = 0;
    int first_index = -1;
    bool two_entries = false;
    for (const ppu::ParityDetection &detection : found) {
      if (detection.stage != stage) continue;
      lanes |= 1 << detection.lane;
      if (first_index < 0) first_index = detection.index;
      else if (detection.index != first_index) two_entries = true;
    }
    if (lanes) stages++;
    if (lanes == 3 && two_entries) seen |= tb::kMeetLanes;
  }
  if (stages >= 2) seen |= tb::kMeetStages;
  if (stages >= 3) seen |= tb::kMeetThree;
  for (const ppu::ParityDetection &low : found)
    for (const ppu::ParityDetection &high : found)
      if (low.stage == lowest && low.lane == 1 && high.stage > lowest && high.lane == 0) seen |= tb::kMeetLowerLane1;
  if (found.size() >= 4) seen |= tb::kMeetFour;
  if (found.size() == 1 && tb::prio.log.cycle_before(latest) == latest - 1) seen |= tb::kMeetApart;
  tb::prio.events |= seen;
  printf("latest parity detection cycle: %zu detections, kept stage %d part %d lane %d entry %d\n", found.size(),
         found.front().stage, found.front().part, found.front().lane, found.front().index);
  fflush(stdout);
  return seen;
}

int tb_parity_events() { return tb::prio.events; }

}  // extern "C"
