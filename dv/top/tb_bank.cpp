#include <algorithm>
#include <cstdlib>
#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "../../sw/ppu_regs.h"
#include "ppu_graph.h"
#include "ppu_loader.h"
#include "ppu_model.h"
#include "ppu_parity.h"
#include "svdpi.h"
#include "tb_bench.h"
#include "tb_glue.h"

namespace {

// GRAPH IMAGES
// The tables and deparse bank image of a named graph, as the register port
// holds them once the whole bank is loaded. Built on first use.
struct BankImage {
  bool ok = false;
  ppu::Graph graph;
  ppu::Tables tables;
  ppu::Words program;
};

int stage_count = ppu::kStages;
std::map<std::string, BankImage> images;

// MOVED GRAPH
// The tunnel graph with every extraction slice moved up by one slice, and
// its deparse program and header map moved with it. Each frame kind then
// parses to a PHV of other bytes than under the fixed graph, so a packet
// parsed by the wrong bank shows in its PHV, not only on VLAN frames.
constexpr int kSlices = ppu::kPhvBytes / ppu::kSliceBytes;
constexpr int kSliceMove = 1;

int moved_byte(int byte) {
  return byte < 0 ? byte : (byte + kSliceMove * ppu::kSliceBytes) % ppu::kPhvBytes;
}

ppu::Graph moved_graph() {
  ppu::Graph graph = ppu::tunnel_graph();
  graph.name = "tunnel_moved";
  for (ppu::State &state : graph.states)
    for (ppu::Transition &transition : state.transitions)
      transition.action.slice = (transition.action.slice + kSliceMove) % kSlices;
  for (int &source : graph.deparse.template_source) source = moved_byte(source);
  for (ppu::DeparseSlot &slot : graph.deparse.slots)
    if (slot.len_mode != 0) slot.len_byte = moved_byte(slot.len_byte);
  for (ppu::HeaderInfo &header : graph.headers)
    for (int &byte : header.phv_byte) byte = moved_byte(byte);
  return graph;
}

const BankImage *image_of(const std::string &name) {
  auto found = images.find(name);
  if (found != images.end()) return found->second.ok ? &found->second : nullptr;
  BankImage &image = images[name];
  size_t plus = name.find('+');
  std::string base = name.substr(0, plus);
  if (base == "fixed") image.graph = ppu::fixed_graph();
  else if (base == "tunnel") image.graph = ppu::tunnel_graph();
  else if (base == "tunnel_mark") image.graph = ppu::tunnel_mark_graph();
  else if (base == "tunnel_moved") image.graph = moved_graph();
  else {
    printf("bank image: no graph named %s\n", name.c_str());
    return nullptr;
  }

  // "+swap" names the program variant whose Ethernet slot swaps the
  // destination and source addresses
  if (plus != std::string::npos) {
    ppu::DeparseProgram &program = image.graph.deparse;
    if (name.substr(plus) != "+swap" || program.slots.empty() || program.slots[0].cap < 12) {
      printf("bank image: no variant %s\n", name.c_str());
      return nullptr;
    }
    int pos = program.slots[0].pos;
    for (int i = 0; i < 6; i++) std::swap(program.template_source[pos + i], program.template_source[pos + 6 + i]);
  }
  std::string reason = ppu::build_tables(image.graph, image.tables, stage_count);
  if (reason.empty()) image.program = ppu::bank_image(image.graph.deparse, reason);
  if (!reason.empty() || image.program.size() != PPU_DP_BANK_WORDS) {
    printf("bank image of graph %s: %s\n", name.c_str(), reason.c_str());
    return nullptr;
  }
  image.ok = true;
  return &image;
}

const ppu::Entry *entry_of(const char *graph, int stage, int index) {
  const BankImage *image = image_of(graph);
  if (!image || stage < 0 || stage >= ppu::kStages || index < 0 || index >= ppu::kEntries) return nullptr;
  return &image->tables.entry[stage][index];
}

}  // namespace

namespace tb {

namespace {

// SCENARIOS OF THE BANK TESTS
// Graph 0, which the block is brought up with, is the fixed graph. The test
// of parity in one bank gives it a TCAM word of bad parity and its own name,
// so the fixed graph by name stays good.
bool set_graph(Config &config, const ppu::Graph &graph, std::string &reason) {
  config.graph[0] = graph;
  config.named[0] = true;
  config.swapped_built[0] = false;
  config.graph_name = graph.name;
  reason = ppu::build_tables(graph, config.tables[0], config.stages);
  return reason.empty();
}

int parity_hits(const ppu::Tables &tables, const std::vector<Packet> &packets) {
  int hits = 0;
  for (const Packet &packet : packets) {
    uint8_t window[ppu::kWindowBytes] = {0};
    int wlen = static_cast<int>(std::min<size_t>(packet.bytes.size(), ppu::kWindowBytes));
    std::copy(packet.bytes.begin(), packet.bytes.begin() + wlen, window);
    ppu::ParseOut out;
    ppu::model_parse(tables, window, wlen, packet.bytes.size() > ppu::kWindowBytes, out);
    if (out.meta.err_code == ppu::kErrParity) hits++;
  }
  return hits;
}

// The first entry, in stage and index order, whose bad TCAM word gives the
// parity code to every packet, because each one matches at or below it
bool bad_parity_entry(Config &config, const std::vector<Packet> &packets, std::string &reason) {
  ppu::Tables &tables = config.tables[0];
  int chosen_stage = -1;
  int chosen = -1;
  int hits = 0;
  for (int stage = 0; stage < config.stages && chosen < 0; stage++) {
    for (int i = 0; i < ppu::kEntries && chosen < 0; i++) {
      if (!tables.entry[stage][i].valid) continue;
      tables.entry[stage][i].bad_tcam = true;
      hits = parity_hits(tables, packets);
      tables.entry[stage][i].bad_tcam = false;
      if (hits == static_cast<int>(packets.size())) {
        chosen_stage = stage;
        chosen = i;
      }
    }
  }
  if (chosen < 0) {
    reason = "no entry of the fixed graph that every packet meets";
    return false;
  }
  tables.entry[chosen_stage][chosen].bad_tcam = true;
  config.parity_info = ppu::ParityLog::info_word(chosen_stage, ppu::kPartTcam, chosen);
  config.parity_phvs = hits;
  printf("stage %d entry %d has a TCAM word of bad parity, every one of %zu packets meets it\n", chosen_stage, chosen,
         packets.size());
  return true;
}

// Frames must leave the moved graph's bank as they leave the tunnel
// graph's, or the move broke the program.
bool moved_graph_rebuilds(const ppu::Graph &moved, const ppu::Tables &moved_tables, int stages,
                          std::string &reason) {
  ppu::Graph tunnel = ppu::tunnel_graph();
  ppu::Tables tunnel_tables;
  reason = ppu::build_tables(tunnel, tunnel_tables, stages);
  if (!reason.empty()) return false;
  Rng rng(91);
  for (int i = 0; i < 64; i++) {
    tb::Packet packet = i < 3 ? tb::build_udp(60, static_cast<uint32_t>(i), i == 1 ? 1 : 0, i == 2)
                              : tb::build_udp(60 + rng.below(1400), static_cast<uint32_t>(i),
                                              static_cast<int>(rng.below(3)), rng.chance(30));
    uint8_t window[ppu::kWindowBytes] = {0};
    int wlen = static_cast<int>(std::min<size_t>(packet.bytes.size(), ppu::kWindowBytes));
    bool trunc = packet.bytes.size() > ppu::kWindowBytes;
    std::copy(packet.bytes.begin(), packet.bytes.begin() + wlen, window);
    ppu::ParseOut parsed;
    ppu::ParseOut parsed_moved;
    ppu::model_parse(tunnel_tables, window, wlen, trunc, parsed);
    ppu::model_parse(moved_tables, window, wlen, trunc, parsed_moved);
    ppu::DeparseOut out;
    ppu::DeparseOut out_moved;
    ppu::model_deparse(tunnel.deparse, true, parsed.phv, parsed.meta, packet.bytes, out);
    ppu::model_deparse(moved.deparse, true, parsed_moved.phv, parsed_moved.meta, packet.bytes, out_moved);
    if (out.status != out_moved.status || out.bytes != out_moved.bytes) {
      reason = "frame " + std::to_string(i) + " leaves the moved graph otherwise than the tunnel graph";
      return false;
    }
  }
  return true;
}

// The moved graph joins the graphs a bank can be loaded from by name, at
// the first index past the test's two.
bool add_moved_graph(Config &config, std::string &reason) {
  size_t which = std::max<size_t>(config.graph.size(), 2);
  config.graph.resize(which + 1);
  config.tables.resize(which + 1);
  config.named.resize(which + 1, false);
  config.swapped.resize(which + 1);
  config.swapped_built.resize(which + 1, false);
  config.graph[which] = moved_graph();
  config.named[which] = true;
  reason = ppu::build_tables(config.graph[which], config.tables[which], config.stages);
  if (reason.empty()) ppu::bank_image(config.graph[which].deparse, reason);
  if (reason.empty()) moved_graph_rebuilds(config.graph[which], config.tables[which], config.stages, reason);
  if (!reason.empty()) reason = "graph tunnel_moved: " + reason;
  return reason.empty();
}

// 64-byte frames: untagged UDP, one tag, TCP
void line64_frames(std::vector<Packet> &packets, int count, Rng &rng) {
  for (int i = 0; i < count; i++) {
    int kind = static_cast<int>(rng.below(3));
    packets.push_back(build_udp(60, static_cast<uint32_t>(i), kind == 1 ? 1 : 0, kind == 2));
    packets.back().port = static_cast<uint8_t>(rng.below(256));
  }
}

void mixed_packets(std::vector<Packet> &packets, int count, Rng &rng, uint32_t longest) {
  for (int i = 0; i < count; i++) {
    packets.push_back(build_udp(60 + rng.below(longest - 59), static_cast<uint32_t>(i),
                                static_cast<int>(rng.below(3)), rng.chance(30)));
    packets.back().port = static_cast<uint8_t>(rng.below(256));
  }
}

}  // namespace

bool bank_scenario(const std::string &test, int seed, int count, Config &config, std::vector<Packet> &packets,
                   std::string &reason) {
  Rng rng(static_cast<uint64_t>(seed) * 1000003 + test.size() + 77);
  ppu::Graph graph = ppu::fixed_graph();
  if (test == "bank_c3") graph.name = "fixed_bad_parity";
  if (!set_graph(config, graph, reason) || !add_moved_graph(config, reason)) return false;
  config.port_percent = 30;

  if (test == "bank_switch_mix") {
    // frames drawn evenly from 64 to 9,216 bytes
    config.line_rate = true;
    config.egress_rate_check = true;
    for (int i = 0; i < (count > 0 ? count : 900); i++) {
      uint32_t frame = 64 + rng.below(9216 - 64 + 1);
      int kind = static_cast<int>(rng.below(4));
      packets.push_back(build_udp(frame - 4, static_cast<uint32_t>(i), kind == 3 ? 2 : kind, kind == 2));
      packets.back().port = static_cast<uint8_t>(rng.below(256));
    }
  } else if (test == "bank_switch_line64" || test == "bank_load_line64" || test == "bank_c1" ||
             test == "bank_wrap" || test == "bank_hq") {
    config.line_rate = true;
    line64_frames(packets, count > 0 ? count : 20000, rng);
  } else if (test == "bank_c3") {
    config.line_rate = true;
    line64_frames(packets, count > 0 ? count : 4000, rng);
    config.table_parity_expected = 2;   // committed bad into both banks at bring-up
    return bad_parity_entry(config, packets, reason);
  } else if (test == "bank_switch_end") {
    // old-bank traffic, then the last old-bank packet and two new-bank
    // packets whose SOPs share one buffer read beat, then new-bank traffic
    line64_frames(packets, 40, rng);
    uint32_t serial = static_cast<uint32_t>(packets.size());
    for (uint32_t length : {252u, 60u, 1496u}) {
      packets.push_back(build_udp(length, serial++, 0, false));
      packets.back().port = static_cast<uint8_t>(rng.below(256));
    }
    std::vector<Packet> tail;
    line64_frames(tail, 20, rng);
    packets.insert(packets.end(), tail.begin(), tail.end());
  } else if (test == "bank_force_engines" || test == "bank_switch_discard") {
    // unicast packets of 60 to 200 bytes (120 for the discard scenes), returned unedited
    uint32_t longest = test == "bank_switch_discard" ? 120 : 200;
    config.mc = true;
    config.mc_port_percent = 0;
    config.need_capture = false;
    for (int i = 0; i < (count > 0 ? count : 600); i++) {
      packets.push_back(build_udp(60 + rng.below(longest - 59), static_cast<uint32_t>(i),
                                  static_cast<int>(rng.below(2)), rng.chance(30)));
      Packet &packet = packets.back();
      packet.name = "force-" + std::to_string(i);
      packet.port = static_cast<uint8_t>(rng.below(256));
      packet.edit_kind = kEditNone;
      packet.group.count = 1;
      packet.group.edits.assign(1, CopyEdit());
    }
  } else {
    if (test == "bank_returns") config.drop_percent = 10;
    mixed_packets(packets, count > 0 ? count : 1000, rng, 1460);
  }
  return true;
}

}  // namespace tb

extern "C" {

void tb_image_stages(int count) {
  stage_count = count;
  images.clear();
}

int tb_image_ok(const char *graph) { return image_of(graph) ? 1 : 0; }

// Staging image word of an entry, as a readback of all three parts returns it
int tb_image_entry_word(const char *graph, int stage, int index, int word) {
  const ppu::Entry *entry = entry_of(graph, stage, index);
  if (!entry) return 0;
  ppu::Words image = ppu::staging_image(*entry);
  return word >= 0 && word < static_cast<int>(image.size()) ? static_cast<int>(image[word]) : 0;
}

int tb_image_entry_valid(const char *graph, int stage, int index) {
  const ppu::Entry *entry = entry_of(graph, stage, index);
  return entry && entry->valid ? 1 : 0;
}

// Stored parity bits of an entry, bit 0 TCAM word, bit 1 short action, bit 2
// wide action, as readback word 63 gives them
int tb_image_entry_parity(const char *graph, int stage, int index) {
  const ppu::Entry *entry = entry_of(graph, stage, index);
  if (!entry) return 0;
  int bad = (entry->bad_tcam ? 1 : 0) | (entry->bad_short ? 2 : 0) | (entry->bad_wide ? 4 : 0);
  return tb::image_parity(ppu::staging_image(*entry)) ^ bad;
}

// Parity bits of the staged words 0 to 26, word w in bits 32w + 31 to 32w,
// committed with good parity
int tb_staged_parity(const svBitVecVal *staged) {
  ppu::Words image(PPU_STAGE_WACT_WORD + PPU_WORDS_FOR(PPU_WACT_BITS), 0);
  for (size_t w = 0; w < image.size(); w++) image[w] = staged[w];
  return tb::image_parity(image);
}

int tb_image_start_word(const char *graph, int word) {
  const BankImage *image = image_of(graph);
  if (!image) return 0;
  ppu::Words start = ppu::start_image(image->tables.start_state, image->tables.start_kctl);
  return word >= 0 && word < static_cast<int>(start.size()) ? static_cast<int>(start[word]) : 0;
}

int tb_image_limits(const char *graph) {
  const BankImage *image = image_of(graph);
  if (!image) return 0;
  return (image->tables.vlan_limit & 15) | ((image->tables.mpls_limit & 15) << 4);
}

// Deparse bank word 0 to 199
int tb_image_program_word(const char *graph, int word) {
  const BankImage *image = image_of(graph);
  if (!image || word < 0 || word >= static_cast<int>(image->program.size())) return 0;
  return static_cast<int>(image->program[word]);
}

// A valid entry of a graph at or after the given stage, as stage * 32 +
// index, or -1
int tb_image_valid_entry(const char *graph, int first_stage) {
  const BankImage *image = image_of(graph);
  if (!image) return -1;
  for (int s = first_stage; s < stage_count; s++)
    for (int i = 0; i < ppu::kEntries; i++)
      if (image->tables.entry[s][i].valid) return s * ppu::kEntries + i;
  return -1;
}

// Frames of 64 bytes as the line-rate tests build them (untagged UDP, one
// tag, TCP), parsed by graph a and rebuilt by graph b's program. Bit k is set
// when frame kind k leaves differently through graph b's program than
// through its own, and bit 3 + k when its PHV differs between the graphs, so
// a test can show which kinds a wrong bank cannot pass unseen on.
int tb_image_distinct(const char *graph_a, const char *graph_b) {
  const BankImage *a = image_of(graph_a);
  const BankImage *b = image_of(graph_b);
  if (!a || !b) return -1;
  int distinct = 0;
  for (int kind = 0; kind < 3; kind++) {
    tb::Packet packet = tb::build_udp(60, static_cast<uint32_t>(kind), kind == 1 ? 1 : 0, kind == 2);
    uint8_t window[ppu::kWindowBytes] = {0};
    int wlen = static_cast<int>(std::min<size_t>(packet.bytes.size(), ppu::kWindowBytes));
    std::copy(packet.bytes.begin(), packet.bytes.begin() + wlen, window);
    ppu::ParseOut parsed_a;
    ppu::ParseOut parsed_b;
    ppu::model_parse(a->tables, window, wlen, false, parsed_a);
    ppu::model_parse(b->tables, window, wlen, false, parsed_b);
    ppu::DeparseOut own;
    ppu::DeparseOut other;
    ppu::model_deparse(a->graph.deparse, true, parsed_a.phv, parsed_a.meta, packet.bytes, own);
    ppu::model_deparse(b->graph.deparse, true, parsed_a.phv, parsed_a.meta, packet.bytes, other);
    bool phv_differs = !std::equal(parsed_a.phv, parsed_a.phv + ppu::kPhvBytes, parsed_b.phv) ||
                       parsed_a.meta.hv != parsed_b.meta.hv || parsed_a.meta.stop_stage != parsed_b.meta.stop_stage;
    bool egress_differs = own.status != other.status || own.bytes != other.bytes;
    printf("graphs %s and %s, 64-byte frame kind %d: PHV %s, egress through the other program %s\n", graph_a,
           graph_b, kind, phv_differs ? "differs" : "same", egress_differs ? "differs" : "same");
    if (egress_differs) distinct |= 1 << kind;
    if (phv_differs) distinct |= 8 << kind;
  }
  fflush(stdout);
  return distinct;
}


// Staging image of a valid entry for a state no graph reaches, so committing
// it changes no parse
int tb_image_spare_word(int state, int word) {
  ppu::Entry entry;
  entry.valid = true;
  entry.state = state;
  entry.key_value = 0x5A5A;
  entry.key_mask = 0xFFFF;
  entry.action.len_const = 8;
  entry.action.accept = true;
  entry.action.slice = 15;
  entry.action.moves = {{0, 28}, {1, 29}};
  ppu::Words image = ppu::staging_image(entry);
  return word >= 0 && word < static_cast<int>(image.size()) ? static_cast<int>(image[word]) : 0;
}

}  // extern "C"
