#include "tb_glue.h"

#include <algorithm>
#include <cctype>
#include <cstdio>
#include <cstdlib>

#include "../../sw/ppu_regs.h"
#include "ppu_graph.h"
#include "ppu_parity.h"

namespace tb {

namespace {

WriteList to_list(const std::vector<ppu::RegWrite> &writes) {
  WriteList list;
  for (const auto &w : writes) list.push_back({w.addr, w.data});
  return list;
}

const ppu::HeaderInfo *find_header(const ppu::Graph &graph, const std::string &name) {
  for (const auto &h : graph.headers)
    if (h.name == name) return &h;
  return nullptr;
}

}  // namespace

// Parser tables of a graph, whose deparse program must route
bool load_graph(Config &config, int which, const ppu::Graph &graph, std::string &reason) {
  if (static_cast<int>(config.graph.size()) <= which) {
    config.graph.resize(which + 1);
    config.tables.resize(which + 1);
    config.named.resize(which + 1, false);
    config.swapped.resize(which + 1);
    config.swapped_built.resize(which + 1, false);
  }
  config.graph[which] = graph;
  config.named[which] = true;
  config.swapped_built[which] = false;
  reason = ppu::build_tables(graph, config.tables[which], config.stages);
  if (!reason.empty()) return false;
  if (ppu::bank_image(graph.deparse, reason).empty()) return false;
  if (which == 0) config.graph_name = graph.name;
  return true;
}

namespace {

// BUILT TRAFFIC
// Bus frames carry no FCS, so a 64-byte frame is 60 bytes on the bus.
void line64_packets(std::vector<Packet> &packets, int count, Rng &rng) {
  for (int i = 0; i < count; i++) {
    int kind = static_cast<int>(rng.below(3));
    packets.push_back(build_udp(60, i, kind == 1 ? 1 : 0, kind == 2));
    packets.back().port = static_cast<uint8_t>(rng.below(256));
  }
}

// Mostly minimum frames, which load the header queue hardest, with jumbo
// frames among them so minimum frames follow a jumbo's debt.
void mix_packets(std::vector<Packet> &packets, int count, Rng &rng) {
  for (int i = 0; i < count; i++) {
    uint32_t frame;
    uint32_t pick = rng.below(1000);
    if (pick < 900) frame = 64;
    else if (pick < 980) frame = 65 + rng.below(1454);
    else if (pick < 995) frame = 1519 + rng.below(9216 - 1519);
    else frame = 9216;
    int kind = static_cast<int>(rng.below(4));
    packets.push_back(build_udp(frame - 4, i, kind == 3 ? 2 : kind, kind == 2));
    packets.back().port = static_cast<uint8_t>(rng.below(256));
  }
}

// A set of the generator, read from <prefix>packets.txt and <prefix>dissect.txt
// in the run folder. Its checksums are judged good only when checked says so
// and the kind expects no error.
bool scapy_packets(Config &config, std::vector<Packet> &packets, std::string &reason, const std::string &prefix = "",
                   bool checked = false) {
  std::vector<std::vector<uint8_t>> frames;
  std::vector<std::string> kinds;
  std::vector<ppu::Dissection> dissections;
  std::string packet_file = prefix + "packets.txt";
  std::string dissect_file = prefix + "dissect.txt";
  if (!ppu::read_packets(packet_file, frames, kinds)) {
    reason = "scapy packet set " + packet_file + " missing in the run folder";
    return false;
  }
  if (!ppu::read_dissections(dissect_file, dissections) || dissections.size() != frames.size()) {
    reason = "scapy dissection " + dissect_file + " missing or not matching the packets";
    return false;
  }
  size_t first = config.dissections.size();
  config.dissections.insert(config.dissections.end(), dissections.begin(), dissections.end());
  for (size_t i = 0; i < frames.size(); i++) {
    Packet packet;
    packet.bytes = frames[i];
    packet.name = i < kinds.size() ? kinds[i] : "scapy";
    packet.dissection = static_cast<int>(first + i);
    packet.port = static_cast<uint8_t>(i * 37);
    packet.checksums_good = checked && kind_error(packet.name) == 0 && packet.name.find("badsum") == std::string::npos;
    packets.push_back(packet);
  }
  return true;
}

// Edits of the inner headers and decapsulation, in turn over the VXLAN packets
void vxlan_edits(std::vector<Packet> &packets, Rng &rng) {
  int turn = 0;
  for (Packet &packet : packets) {
    if (packet.name.find("vxlan_eth") == std::string::npos || kind_error(packet.name) != 0) continue;
    if (packet.name.find("_vlan_") != std::string::npos || packet.name.find("allones") != std::string::npos) continue;
    bool inner_ipv4 = packet.name.find("vxlan_eth_ipv4") != std::string::npos;
    const int kinds[4] = {kEditVni, kEditInnerMac, inner_ipv4 ? kEditInnerAddr : kEditVni, kEditDecap};
    packet.edit_kind = kinds[turn++ % 4];
    packet.edit_value = static_cast<uint32_t>(rng.next());
    if (packet.edit_kind == kEditVni) packet.edit_value &= 0xFFFFFF;
    if (packet.edit_kind == kEditInnerMac) packet.edit_value &= 0xFFFF;
  }
}

// The inner tag goes from every VXLAN and option-free GENEVE frame that has
// one. The all-ones packet without a tag keeps its headers.
void inner_vlan_edits(std::vector<Packet> &packets) {
  for (Packet &packet : packets) {
    if (kind_error(packet.name) != 0) continue;
    bool parsed_inner = packet.name.find("vxlan_eth") != std::string::npos ||
                        packet.name.find("geneve0_eth") != std::string::npos;
    if (parsed_inner && packet.name.find("_vlan_") != std::string::npos) packet.edit_kind = kEditInnerVlanPop;
    else if (packet.name.find("keep_allones") != std::string::npos) packet.edit_kind = kEditNone;
  }
}

// RESET JUMBO
// A 9,216-byte frame (9,212 bytes on the bus) with TCP, which the reset test
// grows by 64 bytes of headers.
Packet jumbo_packet(uint32_t serial) {
  Packet packet = build_udp(9212, serial, 0, true);
  packet.edit_kind = kEditInsert64;
  packet.edit_value = 0x321;
  packet.name = "reset-jumbo";
  return packet;
}

// ERROR CLASSES
// Packets that the model parses to the parity code with tables
int parity_packets(const ppu::Tables &tables, const std::vector<Packet> &packets) {
  int count = 0;
  for (const Packet &packet : packets) {
    int wlen = static_cast<int>(std::min<size_t>(packet.bytes.size(), WINDOW_BYTES));
    uint8_t window[WINDOW_BYTES] = {0};
    std::copy(packet.bytes.begin(), packet.bytes.begin() + wlen, window);
    ppu::ParseOut result;
    ppu::model_parse(tables, window, wlen, packet.bytes.size() > WINDOW_BYTES, result);
    if (result.meta.err_code == ppu::kErrParity) count++;
  }
  return count;
}

// Stage 0 loses its default Ethernet entry, so an unknown ethertype misses.
// One valid entry of stage 1 is committed with a bad TCAM parity bit. Of the
// candidates, the one that gives the parity code to the share of packets
// nearest one half is taken, so packets both below and at or above it match.
bool error_tables(Config &config, const std::vector<Packet> &packets, std::string &reason) {
  ppu::Tables &tables = config.tables[0];
  bool removed = false;
  for (auto &entry : tables.entry[0]) {
    if (entry.valid && entry.state == tables.start_state && entry.key_mask == 0) {
      entry.valid = false;
      removed = true;
    }
  }
  int chosen = -1;
  int chosen_hits = 0;
  int half = static_cast<int>(packets.size() / 2);
  for (int i = 0; i < ppu::kEntries; i++) {
    if (!tables.entry[1][i].valid) continue;
    tables.entry[1][i].bad_tcam = true;
    int hits = parity_packets(tables, packets);
    tables.entry[1][i].bad_tcam = false;
    if (hits > 0 && (chosen < 0 || std::abs(hits - half) < std::abs(chosen_hits - half))) {
      chosen = i;
      chosen_hits = hits;
    }
  }
  if (!removed || chosen < 0) {
    reason = "the fixed graph has no default Ethernet entry, or no stage 1 entry that packets meet";
    return false;
  }
  tables.entry[1][chosen].bad_tcam = true;
  config.table_parity_expected = 1;
  config.parity_info = ppu::ParityLog::info_word(1, ppu::kPartTcam, chosen);
  config.parity_phvs = chosen_hits;
  printf("stage 1 entry %d committed with bad TCAM parity, %d of %zu packets expect the parity code\n", chosen,
         chosen_hits, packets.size());
  return true;
}

// One valid stage 1 entry gets a short or wide action with bad parity, the
// one that gives the parity code to the share of packets nearest one half.
// A bad short action is found once, at its commit. The wide action count
// depends on which packets share a lane cycle and is set at the end.
bool part_parity_tables(Config &config, const std::vector<Packet> &packets, int part, std::string &reason) {
  ppu::Tables &tables = config.tables[0];
  int chosen = -1;
  int chosen_hits = 0;
  int half = static_cast<int>(packets.size() / 2);
  for (int i = 0; i < ppu::kEntries; i++) {
    ppu::Entry &entry = tables.entry[1][i];
    if (!entry.valid) continue;
    (part == 1 ? entry.bad_short : entry.bad_wide) = true;
    int hits = parity_packets(tables, packets);
    (part == 1 ? entry.bad_short : entry.bad_wide) = false;
    if (hits > 0 && (chosen < 0 || std::abs(hits - half) < std::abs(chosen_hits - half))) {
      chosen = i;
      chosen_hits = hits;
    }
  }
  if (chosen < 0) {
    reason = "no stage 1 entry that packets meet";
    return false;
  }
  (part == 1 ? tables.entry[1][chosen].bad_short : tables.entry[1][chosen].bad_wide) = true;
  config.table_parity_expected = part == 1 ? 1 : -1;
  config.parity_info = ppu::ParityLog::info_word(1, part, chosen);
  config.parity_phvs = chosen_hits;
  printf("stage 1 entry %d committed with bad %s parity, %d of %zu packets expect the parity code\n", chosen,
         part == 1 ? "short action" : "wide action", chosen_hits, packets.size());
  return true;
}

void error_packets(std::vector<Packet> &packets, int count, Rng &rng) {
  for (int i = 0; i < count; i++) {
    int kind = static_cast<int>(rng.below(7));
    Packet packet = build_udp(60 + rng.below(200), i, kind == 1 ? 1 : 0, kind == 2);
    std::vector<uint8_t> &b = packet.bytes;
    switch (kind) {
      case 3:   // unknown ethertype
        b[12] = 0x88;
        b[13] = 0xB5;
        packet.name = "unknown-ethertype";
        break;
      case 4:   // three VLAN tags against a limit of two
        packet = build_udp(80 + rng.below(200), i, 3, false);
        packet.name = "vlan3";
        break;
      case 5:   // IHL of 15 runs past a 60-byte window
        packet = build_udp(60, i, 0, false);
        packet.bytes[14] = 0x4F;
        set_ipv4_checksum(packet.bytes, 14);
        packet.name = "ihl15";
        packet.checksums_good = false;
        break;
      case 6:   // bad IPv4 header checksum
        b[24] ^= 0x5A;
        packet.name = "bad-ipv4-checksum";
        packet.checksums_good = false;
        break;
      default:
        break;
    }
    packet.port = static_cast<uint8_t>(rng.below(256));
    packets.push_back(packet);
  }
}

// DIRECTED EDITS
// Runts, a bad FCS, UDP checksums that must go out as 0xFFFF with and
// without an edit, and an inserted VLAN tag.
bool edit_cases(std::vector<Packet> &packets, Rng &rng, std::string &reason) {
  uint32_t serial = 50000;
  for (int i = 0; i < 4; i++) {
    Packet runt = build_udp(60, serial++, 1, i & 1);
    runt.edit_kind = kEditVlanPop;
    runt.err = i == 3;
    runt.name = "runt-vlan-pop";
    packets.push_back(runt);
  }
  for (int i = 0; i < 3; i++) {
    Packet bad = build_udp(60 + rng.below(400), serial++, i, i == 2);
    bad.err = true;
    bad.edit_kind = kEditNone;
    bad.name = "bad-fcs";
    packets.push_back(bad);
  }
  for (int ipv6 = 0; ipv6 < 2; ipv6++) {
    for (int edited = 0; edited < 2; edited++) {
      for (int size : {64, 200}) {
        Packet p = ipv6 ? build_udp6(size, serial++) : build_udp(size, serial++, edited, false);
        int ip = ipv6 ? 14 : 14 + 4 * edited;
        if (!udp_checksum_all_ones(p, ip, ipv6)) {
          reason = "could not build a UDP packet whose checksum is 0xFFFF";
          return false;
        }
        p.edit_kind = kEditNone;
        p.name = ipv6 ? "udp6-ffff" : "udp4-ffff";
        if (edited) {
          // The sum is all ones with this source port, so the edit back to it
          // must send 0xFFFF.
          int l4 = ip + (ipv6 ? 40 : 20);
          p.edit_value = (p.bytes[l4] << 8) | p.bytes[l4 + 1];
          p.bytes[l4] ^= 0x40;
          if (ipv6) set_udp6_checksum(p.bytes, ip);
          else set_l4_checksum(p.bytes, ip);
          p.edit_kind = kEditUdpSport;
          p.name += "-edited";
        }
        packets.push_back(p);
      }
    }
  }
  for (int i = 0; i < 4; i++) {
    Packet push = build_udp(i < 2 ? 60 : 60 + rng.below(1400), serial++, 0, i & 1);
    push.edit_kind = kEditVlanPush;
    push.edit_value = 0x123 + i;
    push.name = "vlan-push";
    packets.push_back(push);
  }
  return true;
}

// INGRESS
// Faults with merged frames among mixed sizes, long frames for cut-through
// pacing, minimum frames for the overflow burst and then for line rate.
void ingress_packets(Config &config, std::vector<Packet> &packets, Rng &rng) {
  uint32_t serial = 0;
  for (int i = 0; i < 150; i++) {
    int tags = static_cast<int>(rng.below(2));
    if (rng.chance(12)) {
      int segment = 1 + static_cast<int>(rng.below(3));
      Packet merged = build_udp(64 * segment, serial++, tags, false);
      Packet second = build_udp(60 + rng.below(300), serial++, 0, rng.chance(50));
      merged.bytes.insert(merged.bytes.end(), second.bytes.begin(), second.bytes.end());
      merged.merge_segment = segment;
      merged.name = "merged";
      packets.push_back(merged);
    } else {
      packets.push_back(build_udp(60 + rng.below(600), serial++, tags, rng.chance(30)));
    }
  }
  config.phase_end.push_back(packets.size());
  for (int i = 0; i < 24; i++)
    packets.push_back(build_udp(i % 2 ? 1500 : 60 + rng.below(140), serial++, static_cast<int>(rng.below(2)), false));
  config.phase_end.push_back(packets.size());
  for (int i = 0; i < 600; i++)
    packets.push_back(build_udp(i % 50 == 25 ? 1000 : 60, serial++, 0, rng.chance(30)));
  config.phase_end.push_back(packets.size());
  for (int i = 0; i < 1500; i++) packets.push_back(build_udp(60, serial++, static_cast<int>(rng.below(2)), false));
  config.phase_end.push_back(packets.size());
  for (Packet &packet : packets) packet.port = static_cast<uint8_t>(rng.below(256));
}

// LOOPING GRAPH
// Ethernet with ethertype 0x88B5 leads to a header that repeats itself. Its
// byte 0 is the key (0xFF ends the parse) and its length is byte 1 plus 2,
// so a packet can place every header end, key byte and length field where a
// window bound test needs it, or never accept.
constexpr int kLoopEthertype = 0x88B5;

ppu::Graph loop_graph() {
  enum { kEth = 0, kLoop = 1 };
  ppu::Graph g;
  g.name = "loop";
  g.start_state = kEth;

  ppu::Action eth;
  eth.len_const = 14;
  eth.slice = 0;
  for (int i = 0; i < 14; i++) eth.moves.push_back({i, 16 + i});
  eth.hv_en = true;
  eth.hv_idx = ppu::kHvEthernet;
  ppu::State start;
  start.name = "eth";
  start.id = kEth;
  start.kctl.bytes = {{13, 0xFF}, {12, 0xFF}};
  ppu::Transition to_loop;
  to_loop.value = kLoopEthertype;
  to_loop.mask = 0xFFFF;
  to_loop.action = eth;
  to_loop.action.next_state = kLoop;
  ppu::Transition other;
  other.action = eth;
  other.action.accept = true;
  start.transitions = {to_loop, other};

  ppu::Action loop;
  loop.len_mode = 1;
  loop.len_const = 2;
  loop.slice = 15;
  loop.moves = {{0, 0}, {1, 1}};
  loop.hv_en = true;
  loop.hv_idx = 20;
  ppu::State repeat;
  repeat.name = "loop";
  repeat.id = kLoop;
  repeat.kctl.bytes = {{0, 0xFF}};
  repeat.kctl.len_byte = 1;
  repeat.kctl.len_width = 8;
  ppu::Transition last;
  last.value = 0xFF;
  last.mask = 0xFF;
  last.action = loop;
  last.action.accept = true;
  ppu::Transition again;
  again.action = loop;
  again.action.next_state = kLoop;
  repeat.transitions = {last, again};
  g.states = {start, repeat};

  ppu::DeparseSlot slot;
  slot.en = true;
  slot.hv_idx = ppu::kHvEthernet;
  slot.pos = 0;
  slot.cap = 14;
  slot.len_const = 14;
  g.deparse.slots = {slot};
  g.deparse.template_source.assign(ppu::kTemplateBytes, -1);
  for (int i = 0; i < 14; i++) g.deparse.template_source[i] = 16 + i;

  ppu::HeaderInfo header;
  header.name = "eth";
  header.layer = "Ether";
  header.hv_idx = ppu::kHvEthernet;
  header.phv_byte.resize(14);
  for (int i = 0; i < 14; i++) header.phv_byte[i] = 16 + i;
  g.headers = {header};
  return g;
}

// A packet of length bytes whose loop headers are given as {key, length - 2}
Packet loop_packet(const std::string &name, uint32_t length, const std::vector<std::pair<int, int>> &headers,
                   uint32_t serial) {
  Packet packet = build_udp(length, serial, 0, false);
  std::vector<uint8_t> &b = packet.bytes;
  b.resize(length);
  b[12] = kLoopEthertype >> 8;
  b[13] = kLoopEthertype & 0xFF;
  size_t at = 14;
  for (const auto &h : headers) {
    if (at < b.size()) b[at] = static_cast<uint8_t>(h.first);
    if (at + 1 < b.size()) b[at + 1] = static_cast<uint8_t>(h.second);
    at += static_cast<size_t>(h.second) + 2;
  }
  packet.name = name;
  packet.checksums_good = false;
  return packet;
}

// Window bound and depth cases with the payload offset each must get
void bound_packets(Config &config, std::vector<Packet> &packets, Rng &rng) {
  struct Case {
    const char *name;
    uint32_t length;
    std::vector<std::pair<int, int>> headers;
    uint32_t pay_off;
  };
  std::vector<std::pair<int, int>> short_loop(11, {0x00, 2});
  std::vector<std::pair<int, int>> long_loop(11, {0x00, 20});
  const std::vector<Case> cases = {
      {"loop_depth_e3", 60, short_loop, 58},
      {"loop_depth_w256_e3", 400, long_loop, 256},
      {"loop_w256_end", 256, {{0x00, 238}, {0xFF, 0}}, 256},
      {"loop_w256_trunc_end", 300, {{0x00, 238}, {0xFF, 0}}, 256},
      {"loop_w256_over_e2", 300, {{0x00, 238}, {0xFF, 1}}, 254},
      {"loop_w256_key_e2", 256, {{0x00, 240}}, 256},
      {"loop_w255_end", 255, {{0x00, 237}, {0xFF, 0}}, 255},
      {"loop_w255_over_e2", 255, {{0x00, 237}, {0xFF, 1}}, 253},
      {"loop_w255_key_e2", 255, {{0x00, 239}}, 255},
      {"loop_w255_field_e2", 255, {{0x00, 238}, {0xFF, 0}}, 254},
  };
  std::vector<Packet> directed;
  uint32_t serial = 100;
  for (int copy = 0; copy < 3; copy++) {
    for (const Case &c : cases) {
      directed.push_back(loop_packet(c.name, c.length, c.headers, serial++));
      if (copy == 0) config.payload_offsets.push_back({c.name, c.pay_off});
    }
  }
  for (int i = 0; i < 100; i++) packets.push_back(build_udp(60 + rng.below(400), serial++, 0, rng.chance(30)));
  for (Packet &packet : directed) {
    size_t at = rng.below(static_cast<uint32_t>(packets.size() + 1));
    packets.insert(packets.begin() + static_cast<long>(at), packet);
  }
  for (Packet &packet : packets) packet.port = static_cast<uint8_t>(rng.below(256));
}

constexpr uint8_t kAltMarker = 0xA5;   // constant byte that tells graph 1's PHVs apart

// TABLE COMMIT UNDER TRAFFIC
// Graph 1 differs from graph 0 in the stage 0 entry for IPv4 in two parts:
// its short action accepts after Ethernet and its wide action adds a constant
// byte. A packet that saw one part of the commit matches neither graph.
bool commit_variant(Config &config, std::string &reason) {
  const ppu::Tables &base = config.tables[0];
  config.graphs = 2;
  config.graph[1] = config.graph[0];
  config.tables[1] = base;
  for (int i = 0; i < ppu::kEntries; i++) {
    const ppu::Entry &e = base.entry[0][i];
    if (!e.valid || e.state != base.start_state || e.key_mask != 0xFFFF || e.key_value != 0x0800) continue;
    ppu::Entry &n = config.tables[1].entry[0][i];
    n.action.accept = true;
    n.action.next_state = 0;
    n.action.const_mask = 1;
    n.action.const_pos = 0;
    n.action.const_val[0] = kAltMarker;
    n.next_kctl = ppu::KeyControl();
    config.lists[kListAlternate] = to_list(ppu::entry_writes(config.tables[1], 0, i));
    return true;
  }
  reason = "stage 0 has no IPv4 entry to change";
  return false;
}

// REGISTER TEST ENTRIES
// A random entry for a state no path reaches, so committing it never changes
// a parse. Moves and constants stay within the 16-byte extraction limit.
ppu::Entry random_entry(Rng &rng, int state) {
  ppu::Entry e;
  e.valid = true;
  e.state = state;
  e.key_mask = static_cast<uint32_t>(rng.next());
  e.key_value = static_cast<uint32_t>(rng.next()) & e.key_mask;
  ppu::Action &a = e.action;
  a.len_mode = static_cast<int>(rng.below(4));
  a.len_const = static_cast<int>(rng.below(512));
  a.round4 = rng.chance(50);
  a.next_state = static_cast<int>(rng.below(256));
  a.accept = rng.chance(50);
  a.stack_op = static_cast<int>(rng.below(3));
  a.mark_en = rng.chance(50);
  a.mark_const = static_cast<int>(rng.below(256));
  a.slice = static_cast<int>(rng.below(16));
  std::vector<int> sources(ppu::kLookahead);
  std::vector<int> targets(ppu::kSliceBytes);
  for (int i = 0; i < ppu::kLookahead; i++) sources[i] = i;
  for (int i = 0; i < ppu::kSliceBytes; i++) targets[i] = i;
  for (int i = ppu::kLookahead - 1; i > 0; i--) std::swap(sources[i], sources[rng.below(i + 1)]);
  for (int i = ppu::kSliceBytes - 1; i > 0; i--) std::swap(targets[i], targets[rng.below(i + 1)]);
  int moves = 1 + static_cast<int>(rng.below(12));
  for (int i = 0; i < moves; i++) a.moves.push_back({sources[i], targets[i]});
  a.stack_sel = static_cast<int>(rng.below(3));
  a.stack_stride = static_cast<int>(rng.below(16));
  a.const_mask = static_cast<int>(rng.below(16));
  a.const_pos = static_cast<int>(rng.below(29));
  for (auto &value : a.const_val) value = static_cast<uint8_t>(rng.below(256));
  a.hv_en = rng.chance(50);
  a.hv_idx = static_cast<int>(rng.below(64));
  a.csum_kind = static_cast<int>(rng.below(9));
  a.v4_verify = rng.chance(50);
  int key_bytes = 1 + static_cast<int>(rng.below(4));
  for (int k = 0; k < key_bytes; k++)
    e.next_kctl.bytes.push_back({static_cast<int>(rng.below(ppu::kLookahead)), static_cast<uint8_t>(rng.below(256))});
  e.next_kctl.len_byte = static_cast<int>(rng.below(ppu::kLookahead));
  e.next_kctl.len_shift = static_cast<int>(rng.below(8));
  e.next_kctl.len_width = static_cast<int>(rng.below(9));
  return e;
}

void make_spares(Config &config, Rng &rng) {
  config.spare.assign(kSpares, ppu::Words());
  config.spare[kSpareA] = ppu::staging_image(random_entry(rng, 0xEE));
  config.spare[kSpareB] = ppu::staging_image(random_entry(rng, 0xEF));

  // Bits are added to the byte mask until 17 are set
  ppu::Words wide = config.spare[kSpareA];
  int lsb = 32 * PPU_STAGE_WACT_WORD + PPU_WACT_BYTE_MASK_LSB;
  int set = 0;
  for (int j = 0; j < 32; j++) set += (wide[(lsb + j) / 32] >> ((lsb + j) % 32)) & 1;
  for (int j = 0; j < 32 && set < 17; j++) {
    uint32_t &word = wide[(lsb + j) / 32];
    uint32_t bit = 1u << ((lsb + j) % 32);
    if (!(word & bit)) {
      word |= bit;
      set++;
    }
  }
  config.spare[kSpareWideMask] = wide;

  const ppu::Tables &t0 = config.tables[0];
  config.spare[kSpareStart0] = ppu::start_image(t0.start_state, t0.start_kctl);
  const ppu::Tables &t1 = config.graphs > 1 ? config.tables[1] : t0;
  config.spare[kSpareStart1] = ppu::start_image(t1.start_state, t1.start_kctl);
  config.spare[kSpareLimits] = {static_cast<uint32_t>((t0.vlan_limit & 15) | ((t0.mpls_limit & 15) << 4))};
}

// START ENTRY CHANGE
// Graph 1 starts in its own state, whose key control reads the ethertype
// bytes the other way round, and whose stage 0 entries match the swapped
// values and also write a constant into slice 0 byte 0. A packet parsed with
// the state of one start entry and the key control of the other then matches
// neither graph.
constexpr int kAltState = 0xA0;

bool alternate_start(Config &config, std::string &reason) {
  const ppu::Tables &base = config.tables[0];
  ppu::Tables &alt = config.tables[1];
  config.graphs = 2;
  config.graph[1] = config.graph[0];
  alt = base;
  int next = 0;
  for (int i = 0; i < ppu::kEntries; i++)
    if (base.entry[0][i].valid) next = i + 1;
  std::vector<int> added;
  for (int i = 0; i < ppu::kEntries; i++) {
    const ppu::Entry &e = base.entry[0][i];
    if (!e.valid || e.state != base.start_state) continue;
    if (next == ppu::kEntries || e.key_mask > 0xFFFF) {
      reason = "stage 0 has no room for the alternate start entries";
      return false;
    }
    ppu::Entry n = e;
    n.state = kAltState;
    n.key_value = ppu::swap16(static_cast<uint16_t>(e.key_value));
    n.key_mask = ppu::swap16(static_cast<uint16_t>(e.key_mask));
    n.action.const_mask |= 1;
    n.action.const_pos = 0;
    n.action.const_val[0] = kAltMarker;
    if (__builtin_popcount(n.action.byte_mask()) > 16) {
      reason = "the alternate start entry extracts more than 16 bytes";
      return false;
    }
    alt.entry[0][next] = n;
    added.push_back(next++);
  }
  alt.start_state = kAltState;
  alt.start_kctl = ppu::KeyControl();
  alt.start_kctl.bytes = {{12, 0xFF}, {13, 0xFF}};
  alt.start_kctl.len_byte = base.start_kctl.len_byte;
  alt.start_kctl.len_shift = base.start_kctl.len_shift;
  alt.start_kctl.len_width = base.start_kctl.len_width;

  WriteList &entries = config.lists[kListAlternate];
  for (int index : added) {
    WriteList one = to_list(ppu::entry_writes(alt, 0, index));
    entries.insert(entries.end(), one.begin(), one.end());
  }
  WriteList &start = config.lists[kListStart];
  ppu::Words image = ppu::start_image(alt.start_state, alt.start_kctl);
  for (size_t w = 0; w < image.size(); w++) start.push_back({PPU_REG_STAGE(w), image[w]});
  start.push_back({PPU_REG_CMD, ppu_cmd_word(PPU_OP_COMMIT, PPU_TABLE_START, 0, 0, 0, 0)});
  return true;
}

// UNIFORM MIX
// Frame sizes drawn evenly from 64 to 9,216 bytes
void uniform_packets(std::vector<Packet> &packets, int count, Rng &rng) {
  for (int i = 0; i < count; i++) {
    uint32_t frame = 64 + rng.below(9216 - 64 + 1);
    int kind = static_cast<int>(rng.below(4));
    packets.push_back(build_udp(frame - 4, i, kind == 3 ? 2 : kind, kind == 2));
    packets.back().port = static_cast<uint8_t>(rng.below(256));
  }
}

uint32_t small_frame(Rng &rng) {
  uint32_t pick = rng.below(1000);
  if (pick < 900) return 64;
  if (pick < 980) return 65 + rng.below(1454);
  if (pick < 995) return 1519 + rng.below(9216 - 1519);
  return 9216;
}

uint32_t uniform_frame(Rng &rng) { return 64 + rng.below(9216 - 64 + 1); }

// EDIT GRAPH
// The fixed graph with a header to remove and a slot to insert with. UDP
// destination port kShimPort leads to a shim whose first byte is its length
// less one. No slot emits the shim, so the deparser leaves it out. The insert
// slot follows the L4 header and emits up to 64 bytes that match-action
// writes into PHV bytes no header uses, with their count in one more byte.
constexpr int kShimPort = 7777;
constexpr int kShimState = 60;
constexpr int kHvInsert = 41;
constexpr int kInsertLenByte = 447;
constexpr int kInsertFirstByte = 448;
constexpr int kEditMax = 64;

ppu::Graph edit_graph() {
  ppu::Graph g = ppu::fixed_graph();
  g.name = "edit";
  for (ppu::State &state : g.states) {
    if (state.name != "udp") continue;
    state.kctl.bytes = {{3, 0xFF}, {2, 0xFF}};
    ppu::Transition to_shim = state.transitions.back();
    to_shim.value = kShimPort;
    to_shim.mask = 0xFFFF;
    to_shim.action.accept = false;
    to_shim.action.next_state = kShimState;
    state.transitions.insert(state.transitions.begin(), to_shim);
  }
  ppu::State shim;
  shim.name = "shim";
  shim.id = kShimState;
  shim.kctl.len_byte = 0;
  shim.kctl.len_width = 8;
  ppu::Transition skip;
  skip.action.len_mode = 1;
  skip.action.len_const = 1;
  skip.action.accept = true;
  shim.transitions = {skip};
  g.states.push_back(shim);

  ppu::DeparseSlot slot;
  for (const ppu::DeparseSlot &previous : g.deparse.slots) slot.pos = std::max(slot.pos, previous.pos + previous.cap);
  slot.en = true;
  slot.hv_idx = kHvInsert;
  slot.cap = kEditMax;
  slot.len_mode = 1;
  slot.len_byte = kInsertLenByte;
  slot.len_width = 8;
  slot.len_const = 0;
  g.deparse.slots.push_back(slot);
  for (int i = 0; i < kEditMax; i++) g.deparse.template_source[slot.pos + i] = kInsertFirstByte + i;
  return g;
}

void put16(std::vector<uint8_t> &bytes, size_t at, uint32_t value) {
  bytes[at] = static_cast<uint8_t>(value >> 8);
  bytes[at + 1] = static_cast<uint8_t>(value);
}

uint32_t get16(const std::vector<uint8_t> &bytes, size_t at) { return (bytes[at] << 8) | bytes[at + 1]; }

// IPv4 and TCP options of NOPs, in words of four bytes
void add_options(Packet &packet, int tags, int ip_words, int tcp_words) {
  std::vector<uint8_t> &b = packet.bytes;
  size_t ip = 14 + 4 * tags;
  bool tcp = b[ip + 9] == 6;
  b.insert(b.begin() + static_cast<long>(ip + 20), 4 * ip_words, 0x01);
  b[ip] = static_cast<uint8_t>(0x45 + ip_words);
  size_t l4 = ip + 20 + 4 * ip_words;
  if (tcp && tcp_words > 0) {
    b.insert(b.begin() + static_cast<long>(l4 + 20), 4 * tcp_words, 0x01);
    b[l4 + 12] = static_cast<uint8_t>((5 + tcp_words) << 4);
  }
  put16(b, ip + 2, static_cast<uint32_t>(b.size() - ip));
  set_ipv4_checksum(b, static_cast<int>(ip));
  set_l4_checksum(b, static_cast<int>(ip));
}

// A UDP packet of at least length bus bytes whose payload starts with a
// shim of shim bytes
Packet shim_packet(uint32_t length, uint32_t serial, int tags, int ip_words, int shim) {
  uint32_t headers = 14 + 4 * tags + 20 + 8;
  uint32_t built = std::max<uint32_t>(length > 4u * ip_words ? length - 4 * ip_words : 0, headers + shim);
  Packet packet = build_udp(built, serial, tags, false);
  add_options(packet, tags, ip_words, 0);
  std::vector<uint8_t> &b = packet.bytes;
  size_t ip = 14 + 4 * tags;
  size_t l4 = ip + 20 + 4 * ip_words;
  put16(b, l4 + 2, kShimPort);
  b[l4 + 8] = static_cast<uint8_t>(shim - 1);
  set_l4_checksum(b, static_cast<int>(ip));
  packet.edit_kind = kEditRemove;
  packet.edit_value = static_cast<uint32_t>(shim);
  return packet;
}

// QinQ, IPv4 and TCP with 40 bytes of options each, of which match-action
// strips a multiple of four bytes: tags first, then IPv4 and TCP options.
Packet strip_packet(uint32_t length, uint32_t serial, int bytes) {
  Packet packet = build_udp(length > 80 ? length - 80 : 0, serial, 2, true);
  add_options(packet, 2, 10, 10);
  packet.edit_kind = kEditStrip;
  packet.edit_value = static_cast<uint32_t>(bytes);
  return packet;
}

// Edit length: exactly the maximum a quarter of the time, else 1 to the maximum
int edit_length(Rng &rng, int limit) {
  if (limit >= kEditMax && rng.chance(25)) return kEditMax;
  return 1 + static_cast<int>(rng.below(static_cast<uint32_t>(std::min(limit, kEditMax))));
}

void insert_packets(std::vector<Packet> &packets, int count, Rng &rng, bool uniform) {
  for (int i = 0; i < count; i++) {
    uint32_t frame = uniform ? uniform_frame(rng) : small_frame(rng);
    int tags = static_cast<int>(rng.below(3));
    Packet packet = build_udp(frame - 4, i, tags, rng.chance(30));
    packet.edit_kind = kEditInsert;
    packet.edit_value = static_cast<uint32_t>(edit_length(rng, kEditMax));
    packet.port = static_cast<uint8_t>(rng.below(256));
    packets.push_back(packet);
  }
}

// A frame long enough for a stripped packet is one a quarter of the time.
void remove_packets(std::vector<Packet> &packets, int count, Rng &rng, bool uniform) {
  for (int i = 0; i < count; i++) {
    uint32_t frame = uniform ? uniform_frame(rng) : small_frame(rng);
    int tags = static_cast<int>(rng.below(3));
    int room = static_cast<int>(frame - 4) - (14 + 4 * tags + 20 + 8);
    Packet packet;
    if (frame - 4 >= 14 + 8 + 60 + 60 && rng.chance(25))
      packet = strip_packet(frame - 4, i, rng.chance(25) ? kEditMax : 4 * (1 + static_cast<int>(rng.below(16))));
    else
      packet = shim_packet(frame - 4, i, tags, 0, edit_length(rng, room));
    packet.port = static_cast<uint8_t>(rng.below(256));
    packets.push_back(packet);
  }
}

// Deparser latency classes, one packet of each in turn
void latency_packets(Config &config, std::vector<Packet> &packets, int count, Rng &rng) {
  config.latency_classes = {"lat-none", "lat-insert64", "lat-remove64", "lat-largest-out", "lat-largest-in",
                            "lat-strip64"};
  for (int i = 0; i < count; i++) {
    uint32_t length = 60 + rng.below(600);
    int tags = static_cast<int>(rng.below(3));
    Packet packet;
    switch (i % 6) {
      case 0:
        packet = build_udp(length, i, tags, rng.chance(50));
        packet.edit_kind = kEditNone;
        break;
      case 1:
        packet = build_udp(length, i, tags, rng.chance(50));
        packet.edit_kind = kEditInsert;
        packet.edit_value = kEditMax;
        break;
      case 2:
        packet = shim_packet(length, i, tags, 0, kEditMax);
        break;
      case 3:
        // QinQ, IPv4 and TCP with 40 bytes of options each and 64 bytes
        // inserted give the longest header region this program emits.
        packet = build_udp(length, i, 2, true);
        add_options(packet, 2, 10, 10);
        packet.edit_kind = kEditInsert;
        packet.edit_value = kEditMax;
        break;
      case 4:
        // The shim ends at the window end, so the parsed region is 256 bytes.
        packet = shim_packet(300 + rng.below(400), i, 2, 10, 256 - (14 + 8 + 60 + 8));
        break;
      default:
        packet = strip_packet(length + 142, i, kEditMax);
        break;
    }
    packet.name = config.latency_classes[i % 6];
    packet.port = static_cast<uint8_t>(rng.below(256));
    packets.push_back(packet);
  }
}

}  // namespace

// Error code a generator kind expects, from its _e<N> suffix
int kind_error(const std::string &name) {
  size_t at = name.rfind("_e");
  if (at == std::string::npos || at + 3 != name.size() || !isdigit(static_cast<unsigned char>(name[at + 2]))) return 0;
  return name[at + 2] - '0';
}

// SOAK
// The edit graph and the tunnel graph take turns, changing at each reset.
// Packets of every source are drawn into one stream, and each packet gets
// an edit drawn at match-action time from those its PHV allows.
namespace {

constexpr int kSoakEditGraph = 0;
constexpr int kSoakTunnelGraph = 1;

// Bus lengths from 60 to 9,212 bytes (frames of 64 to 9,216), mostly small
uint32_t soak_length(Rng &rng) {
  uint32_t pick = rng.below(100);
  if (pick < 45) return 60;
  if (pick < 70) return 61 + rng.below(240);
  if (pick < 88) return 301 + rng.below(1214);
  if (pick < 98) return 1515 + rng.below(9212 - 1515 + 1);
  return 9212;
}

Packet soak_built(Rng &rng, uint32_t serial) {
  uint32_t length = soak_length(rng);
  int tags = static_cast<int>(rng.below(3));
  uint32_t pick = rng.below(100);
  Packet packet;
  if (pick < 12) {
    int room = static_cast<int>(length) - (14 + 4 * tags + 20 + 8);
    packet = shim_packet(length, serial, tags, 0, edit_length(rng, std::max(room, 1)));
    packet.name = "soak-shim";
  } else if (pick < 20 && length >= 14 + 8 + 60 + 60) {
    packet = strip_packet(length, serial, rng.chance(25) ? kEditMax : 4 * (1 + static_cast<int>(rng.below(16))));
    packet.name = "soak-strip";
  } else if (pick < 28) {
    packet = build_udp6(length, serial);
    packet.name = "soak-udp6";
  } else if (pick < 30) {
    int segment = 1 + static_cast<int>(rng.below(3));
    packet = build_udp(64 * segment, serial, tags, false);
    Packet second = build_udp(60 + rng.below(300), serial + 1, 0, rng.chance(50));
    packet.bytes.insert(packet.bytes.end(), second.bytes.begin(), second.bytes.end());
    packet.merge_segment = segment;
    packet.name = "soak-merged";
  } else {
    packet = build_udp(length, serial, tags, rng.chance(40));
    packet.name = "soak-built";
  }
  return packet;
}

bool soak_config(int seed, int count, Config &config, std::vector<Packet> &packets, std::string &reason) {
  Rng rng(static_cast<uint64_t>(seed) * 1000003 + 4);
  config.soak = true;
  config.graphs = 2;
  if (!load_graph(config, kSoakEditGraph, edit_graph(), reason)) return false;
  if (!load_graph(config, kSoakTunnelGraph, ppu::tunnel_graph(), reason)) return false;
  for (int g = 0; g < 2; g++)
    if (!bank_program(config, g, 1, reason)) return false;

  // The three generator sets, each checked against scapy under its own graph
  std::vector<Packet> sets[3];
  const char *prefixes[3] = {"", "tunnel_", "corner_"};
  for (int s = 0; s < 3; s++) {
    if (!scapy_packets(config, sets[s], reason, prefixes[s], s != 0)) return false;
    if (sets[s].empty()) {
      reason = std::string("generator set ") + prefixes[s] + "packets.txt is empty";
      return false;
    }
    for (Packet &packet : sets[s]) packet.dissection_graph = s == 0 ? kSoakEditGraph : kSoakTunnelGraph;
  }

  int total = count > 0 ? count : 1500;
  for (int i = 0; i < total; i++) {
    uint32_t pick = rng.below(100);
    Packet packet;
    if (pick < 45) {
      packet = soak_built(rng, static_cast<uint32_t>(i));
    } else {
      int s = pick < 65 ? 0 : pick < 88 ? 1 : 2;
      packet = sets[s][rng.below(static_cast<uint32_t>(sets[s].size()))];
    }
    packet.err = rng.chance(3);
    packet.port = static_cast<uint8_t>(rng.below(256));
    packets.push_back(packet);
  }
  for (int kind = kEditVlanPop; kind <= kEditStrip; kind++) config.required_edits |= 1u << kind;
  return true;
}

}  // namespace

namespace {
bool make_scenario(const std::string &test, int seed, int count, Config &config, std::vector<Packet> &packets,
                   std::string &reason);
}  // namespace

// SCENARIOS
bool make_config(const std::string &test, int seed, int count, Config &config, std::vector<Packet> &packets,
                 std::string &reason) {
  if (test == "soak") return soak_config(seed, count, config, packets, reason);
  if (test.rfind("mc_", 0) == 0) return mc_scenario(test, seed, count, config, packets, reason);
  if (!make_scenario(test, seed, count, config, packets, reason)) return false;
  config.named[1] = false;
  return true;
}

// BANK CONTENTS
// A graph that a bank can be loaded from by name. Graphs of the test keep
// their index, and a name not loaded yet is built at the next free one.
int graph_by_name(Config &config, const std::string &name, std::string &reason) {
  for (size_t g = 0; g < config.graph.size(); g++)
    if (config.named[g] && config.graph[g].name == name) return static_cast<int>(g);
  ppu::Graph graph;
  if (name == "fixed") graph = ppu::fixed_graph();
  else if (name == "tunnel") graph = ppu::tunnel_graph();
  else if (name == "tunnel_mark") graph = ppu::tunnel_mark_graph();
  else if (name == "edit") graph = edit_graph();
  else if (name == "loop") graph = loop_graph();
  else if (name == "ptp") graph = ppu::ptp_graph();
  else if (name == "int") graph = ppu::int_graph();
  else {
    reason = "no graph named " + name;
    return -1;
  }
  graph.name = name;
  int which = static_cast<int>(std::max<size_t>(config.graph.size(), 2));
  if (!load_graph(config, which, graph, reason)) return -1;
  return which;
}

// Variant 0 is the graph's own program, variant 1 the same with the
// destination and source addresses of its Ethernet slot swapped.
const ppu::DeparseProgram *bank_program(Config &config, int graph, int variant, std::string &reason) {
  if (graph < 0 || graph >= static_cast<int>(config.graph.size())) {
    reason = "no such graph";
    return nullptr;
  }
  const ppu::DeparseProgram &program = config.graph[graph].deparse;
  if (variant == 0) return &program;
  if (variant == 2 || variant == 3) {
    auto key = std::make_pair(graph, variant);
    if (!config.variants.count(key)) {
      ppu::DeparseProgram changed = program;
      bool found = false;
      for (ppu::DeparseSlot &slot : changed.slots) {
        if (slot.csum_kind < 9) continue;
        found = true;
        if (variant == 2) slot.csum_kind = 0;
        else slot.len_const = slot.csum_kind == 9 ? 12 : slot.csum_kind == 10 ? 2 : 4;
      }
      if (!found) {
        reason = "the program has no PTP or INT slot";
        return nullptr;
      }
      config.variants[key] = changed;
    }
    return &config.variants[key];
  }
  if (!config.swapped_built[graph]) {
    if (program.slots.empty() || program.slots[0].hv_idx != ppu::kHvEthernet || program.slots[0].cap < 12) {
      reason = "the first deparse slot is not the Ethernet header";
      return nullptr;
    }
    ppu::DeparseProgram swapped = program;
    int pos = program.slots[0].pos;
    for (int i = 0; i < 6; i++) std::swap(swapped.template_source[pos + i], swapped.template_source[pos + 6 + i]);
    if (ppu::bank_image(swapped, reason).empty()) return nullptr;
    config.swapped[graph] = swapped;
    config.swapped_built[graph] = true;
  }
  return &config.swapped[graph];
}

// Every entry, the start entry, the limits and the deparse program of one
// bank into kListBank. A bank that held another graph has its other entries
// cleared.
bool bank_writes(Config &config, int graph, int variant, int bank, bool clear_unused, std::string &reason) {
  const ppu::DeparseProgram *program = bank_program(config, graph, variant, reason);
  if (!program) return false;
  std::vector<ppu::RegWrite> deparse = ppu::deparser_writes(*program, bank, reason);
  if (deparse.empty()) return false;
  WriteList &list = config.lists[kListBank];
  list.clear();
  for (const auto &w : ppu::parser_writes(config.tables[graph], clear_unused))
    list.push_back({w.addr, w.addr == PPU_REG_CMD ? (w.data & ~kCmdBank) | (bank ? kCmdBank : 0) : w.data});
  for (const auto &w : deparse)
    if (w.addr != PPU_REG_DP_CTRL) list.push_back({w.addr, w.data});
  return true;
}

namespace {

// PTP
// A PTP message over Ethernet, 60 bytes on the bus
Packet ptp_l2_packet(uint32_t serial, int type, uint64_t correction) {
  Packet packet;
  std::vector<uint8_t> &b = packet.bytes;
  b.assign(60, 0);
  const uint8_t eth[14] = {0x01, 0x1B, 0x19, 0, 0, 0, 0x02, 0x00, 0x5E, static_cast<uint8_t>(serial >> 16),
                           static_cast<uint8_t>(serial >> 8), static_cast<uint8_t>(serial), 0x88, 0xF7};
  std::copy(eth, eth + 14, b.begin());
  uint8_t *ptp = &b[14];
  ptp[0] = static_cast<uint8_t>(type & 0x0F);
  ptp[1] = 0x02;
  ptp[3] = 44;
  ptp[4] = static_cast<uint8_t>(serial);
  for (int i = 0; i < 8; i++) ptp[8 + i] = static_cast<uint8_t>(correction >> (56 - 8 * i));
  for (int i = 20; i < 44; i++) ptp[i] = static_cast<uint8_t>(serial * 13 + i);
  packet.name = "eth_ptp_built";
  return packet;
}

int64_t signed_delay(Rng &rng) {
  int64_t magnitude = static_cast<int64_t>(rng.next() >> 24);
  return rng.chance(50) ? -magnitude : magnitude;
}

// Beat and bytes ahead of each frame of a burst if the egress packed the
// frames back to back from segment 0 of its first beat. The first burst is
// planned with these, and later ones with what the bursts before them got.
void arith_layout(std::vector<Packet> &packets, size_t first, size_t last) {
  int beat = 0;
  int seg = 0;
  uint32_t ahead = 0;
  for (size_t i = first; i < last; i++) {
    Packet &packet = packets[i];
    int size = static_cast<int>(packet.bytes.size());
    int segments = (size + 63) / 64;
    int tail = size - 64 * (segments - 1);
    packet.arith_beat = beat;
    packet.arith_ahead = ahead;
    if (seg + segments <= 4) {
      ahead += static_cast<uint32_t>(64 * (segments - 1) + tail + 24);
      seg += segments;
    } else {
      int later = segments - (4 - seg);
      beat += (later - 1) / 4 + 1;
      seg = (later - 1) % 4 + 1;
      ahead = static_cast<uint32_t>(64 * (seg - 1) + tail + 24);
    }
    if (seg == 4) {
      beat++;
      seg = 0;
      ahead = 0;
    }
  }
}

bool ptp_scenario(const std::string &test, int count, Config &config, std::vector<Packet> &packets, Rng &rng,
                  std::string &reason) {
  if (!load_graph(config, 0, ppu::ptp_graph(), reason)) return false;
  config.ptp_percent = 100;
  config.ptp_stamps = 1;
  config.ptp_delay = static_cast<uint64_t>(signed_delay(rng));
  auto scapy = [&]() { return scapy_packets(config, packets, reason, "ptp_", true); };
  auto strays = [&](int total) {
    for (int i = 0; i < total; i++) {
      size_t at = rng.below(static_cast<uint32_t>(packets.size() + 1));
      Packet packet = build_udp(60 + rng.below(300), 5000 + static_cast<uint32_t>(i), 0, rng.chance(30));
      packets.insert(packets.begin() + static_cast<long>(at), packet);
    }
  };

  if (test == "ptp_mix") {
    // The generator's set twice over, with the review's packets, some
    // general messages and other packets given ptp, drops among the updates
    // and the egress ready at random
    if (!scapy()) return false;
    std::vector<Packet> again = packets;
    packets.insert(packets.end(), again.begin(), again.end());
    config.ptp_stray_percent = 20;
    config.ptp_drop_percent = 5;
    config.port_percent = 30;
    strays(20);
    return true;
  }
  if (test == "ptp_hold") {
    // Event messages one at a time, their SOP beats held 0, 1, 2 and several
    // thousand cycles, an IPv6 Sync held until its UDP checksum comes out as
    // zero, then Syncs in VXLAN with the inner checksum zero behind fillers
    // of one to three segments, so their fields reach past the SOP beat.
    if (!scapy()) return false;
    std::vector<Packet> pool;
    Packet zero;
    Packet review;
    Packet far;
    for (const Packet &packet : packets) {
      if (packet.name == "eth_ipv6_udp_ptp_sync_zero") zero = packet;
      else if (packet.name.find("iudp0_sync_p1") != std::string::npos) review = packet;
      else if (packet.name.find("iudp0_sync_far") != std::string::npos) far = packet;
      else if (kind_error(packet.name) == 0 && packet.name.find("_sync") != std::string::npos) pool.push_back(packet);
    }
    if (zero.bytes.empty() || review.bytes.empty() || far.bytes.empty() || pool.empty()) {
      reason = "the PTP set lacks the IPv6 Sync for the zero checksum, the review packet or other Syncs";
      return false;
    }
    packets.clear();
    const int holds[] = {0, 0, 1, 1, 2, 2, 3, 3000};
    int turn = 0;
    for (int hold : holds) {
      packets.push_back(pool[turn++ % pool.size()]);
      packets.back().hold = hold;
    }
    packets.push_back(zero);
    packets.back().hold = kHoldZero;
    packets.push_back(review);
    packets.back().hold = 2;
    config.phase_end.push_back(packets.size());
    for (int i = 0; i < (count > 0 ? count : 24); i++) {
      packets.push_back(build_udp(65 + rng.below(128), 6000 + static_cast<uint32_t>(i), 0, false));
      packets.push_back(i % 2 ? review : far);
    }
    config.phase_end.push_back(packets.size());
    return true;
  }
  if (test == "ptp_beat" || test == "ptp_rate") {
    // Syncs and Delay_Reqs of 60 bytes, four to a receive beat in every order
    // of their receive times, or at line rate with the egress paced at 400 Gb/s
    int total = count > 0 ? count : test == "ptp_beat" ? 1200 : 2000;
    for (int i = 0; i < total; i++)
      packets.push_back(ptp_l2_packet(static_cast<uint32_t>(i), static_cast<int>(rng.below(2)), rng.next()));
    if (test == "ptp_beat") {
      config.ptp_stamps = 2;
    } else {
      // A tag pushed ahead of every PTP header makes the egress the
      // bottleneck, so the throughput rule has owed cycles to judge.
      config.line_rate = true;
      config.egress_rate_check = true;
      config.required_edits = 1u << kEditVlanPush;
      for (Packet &packet : packets) {
        packet.edit_kind = kEditVlanPush;
        packet.edit_value = 1 + rng.below(4094);
      }
    }
    return true;
  }
  if (test == "ptp_regs" || test == "ptp_reset") {
    // Receive and egress times across the wrap of ts, a negative delay, and
    // the registers written under traffic. The reset test holds the egress
    // so that PTP frames wait when reset comes.
    if (!scapy()) return false;
    config.ptp_delay = static_cast<uint64_t>(-static_cast<int64_t>(rng.next() >> 30));
    config.phase_end.push_back(packets.size());
    std::vector<Packet> again = packets;
    packets.insert(packets.end(), again.begin(), again.end());
    config.phase_end.push_back(packets.size());
    return true;
  }
  if (test == "ptp_edit") {
    // Headers pushed ahead of the PTP header and removed by decapsulation,
    // ptp with drop and with a capacity error, ptp on packets without a PTP
    // header, and programs without a PTP slot and with a short one, taken in
    // turn by bank switches under traffic
    if (!scapy()) return false;
    std::vector<Packet> set = packets;
    packets.clear();
    for (int phase = 0; phase < 4; phase++) {
      for (Packet packet : set) {
        bool vxlan = packet.name.find("vxlan") != std::string::npos;
        bool inner_ipv4 = packet.name.find("vxlan_eth_ipv4") != std::string::npos;
        if (kind_error(packet.name) == 0) {
          int pick = static_cast<int>(rng.below(6));
          // The zero outer UDP checksum check reads a fixed offset, so those get no tag.
          bool fixed_offset = packet.name.find("_udp0") != std::string::npos;
          if (pick == 0 && !vxlan && !fixed_offset) packet.edit_kind = kEditVlanPush;
          if (pick == 0) packet.edit_value = 1 + rng.below(4094);
          if (pick == 1 && vxlan) packet.edit_kind = kEditDecap;
          if (pick == 2 && inner_ipv4) packet.edit_kind = kEditCapacity;
          bool udp = packet.name.find("_udp_") != std::string::npos;
          if (pick == 3 && !vxlan && udp) packet.edit_kind = kEditUdpSport;
          if (pick == 3) packet.edit_value = rng.below(65536);
        }
        packets.push_back(packet);
      }
      config.phase_end.push_back(packets.size());
    }
    config.ptp_stray_percent = 50;
    config.ptp_drop_percent = 10;
    config.required_edits = (1u << kEditVlanPush) | (1u << kEditDecap);
    for (int i = 0; i < 24; i++) {
      Packet packet = build_udp(60 + rng.below(300), 7000 + static_cast<uint32_t>(i), 0, false);
      size_t at = rng.below(static_cast<uint32_t>(config.phase_end[0]));
      packets.insert(packets.begin() + static_cast<long>(at), packet);
    }
    for (size_t &end : config.phase_end) end += 24;
    return true;
  }
  if (test == "ptp_arith") {
    // Six bursts of one size sequence, each with its own delay and byte
    // time: a 192-byte frame and nine 64-byte frames over Ethernet, then
    // groups of a 61-byte and a 64-byte frame over Ethernet and a 128-byte
    // frame over UDP. The receive times aim the offset add at its carries
    // and results (bursts 0, 1, 2 and 5) or the field at its planned take
    // (bursts 3 and 4, where the offset is zero). The byte time of burst 2
    // leaves no fraction in the product, and that of burst 5 times 85 (a
    // 61-byte frame ahead) leaves the fraction 0xFFFF.
    if (!scapy_packets(config, packets, reason, "ptp_arith_", true)) return false;
    std::map<std::string, std::vector<Packet>> pool;
    for (const Packet &packet : packets) pool[packet.name].push_back(packet);
    const char *needed[] = {"eth_ptp_sync_l2", "eth_ptp_sync_l2_odd", "eth_ipv4_udp_ptp_sync", "eth_ipv6_udp_ptp_sync",
                            "eth_ipv4_udp_ptp_sync_long", "eth_ipv4_udp_ptp_sync_udp0",
                            "eth_ipv4_udp_ptp_sync_sumones", "eth_ipv6_udp_ptp_sync_sumones"};
    for (const char *name : needed) {
      if (pool[name].empty()) {
        reason = std::string("the PTP arithmetic set has no ") + name;
        return false;
      }
    }
    std::map<std::string, size_t> turn;
    auto take = [&](const std::string &name) { return pool[name][turn[name]++ % pool[name].size()]; };

    struct Burst {
      uint64_t delay;
      uint32_t byte_time;
      bool take_plans;
      const char *udp[5];
      int plans[5];
    };
    const char *v4 = "eth_ipv4_udp_ptp_sync";
    const char *v6 = "eth_ipv6_udp_ptp_sync";
    const char *z4 = "eth_ipv4_udp_ptp_sync_udp0";
    const char *f4 = "eth_ipv4_udp_ptp_sync_sumones";
    const char *f6 = "eth_ipv6_udp_ptp_sync_sumones";
    const Burst bursts[] = {
        {0x8000000000000000ull, 0xFFFFFFFFu, false, {v4, v6, z4, v4, v6}, {}},
        {0x7FFFFFFFFFFFFFFFull, 0xF83E0F84u, false, {v6, v4, v6, v4, v6}, {}},
        {0xFFFFFFFFFFFFFFFFull, 0xABCD0000u, false, {v4, v6, v4, v6, z4}, {}},
        {static_cast<uint64_t>(-static_cast<int64_t>(rng.next() >> 20)), 0, true, {f4, v6, v4, f6, v4},
         {kArithFieldZero, kArithCsumZero, kArithCsumZero, kArithFieldZero, kArithFieldOnes}},
        {rng.next() >> 24, 1, true, {f6, v4, f4, v6, v4},
         {kArithFieldZero, kArithCsumZero, kArithFieldZero, kArithFieldOnes, kArithFieldZero}},
        {static_cast<uint64_t>(signed_delay(rng)), 0x051E0303u, false, {v4, v6, v4, v6, v4}, {}},
    };
    const int offset_plans[] = {kArithCarry0, kArithCarry1, kArithCarry2, kArithWrap,
                                kArithBaseZero, kArithBaseOnes, kArithBaseSum};
    packets.clear();
    int plan_turn = 0;
    for (const Burst &burst : bursts) {
      size_t first = packets.size();
      packets.push_back(take("eth_ipv4_udp_ptp_sync_long"));
      for (int i = 0; i < 9; i++) packets.push_back(take("eth_ptp_sync_l2"));
      for (int group = 0; group < 5; group++) {
        packets.push_back(take("eth_ptp_sync_l2_odd"));
        packets.push_back(take("eth_ptp_sync_l2"));
        packets.push_back(take(burst.udp[group]));
        packets.back().arith_plan = burst.take_plans ? burst.plans[group] : kArithNone;
      }
      arith_layout(packets, first, packets.size());
      for (size_t i = first; i < packets.size(); i++) {
        packets[i].arith_position = static_cast<int>(i - first);
        if (!burst.take_plans && i > first) packets[i].arith_plan = offset_plans[plan_turn++ % 7];
      }
      config.phase_end.push_back(packets.size());
      config.phase_delay.push_back(burst.delay);
      config.phase_byte_time.push_back(burst.byte_time);
    }

    // Two streams of 64-byte frames over Ethernet, four to a receive beat,
    // which the egress takes at random. The bursts above leave at most three
    // SOPs in an egress beat, and these streams put four in some, the last
    // with 264 bytes ahead, at the largest byte time and at the one whose
    // product with 264 is just below 2^40.
    const uint32_t stream_times[] = {0xFFFFFFFFu, 0xF83E0F83u};
    for (uint32_t byte_time : stream_times) {
      for (int i = 0; i < 160; i++) packets.push_back(take("eth_ptp_sync_l2"));
      config.phase_end.push_back(packets.size());
      config.phase_delay.push_back(static_cast<uint64_t>(signed_delay(rng)));
      config.phase_byte_time.push_back(byte_time);
    }
    config.ptp_delay = config.phase_delay[0];
    config.ptp_byte_time = config.phase_byte_time[0];
    return true;
  }
  if (test == "ptp_latency") {
    if (!scapy()) return false;
    config.latency_total = static_cast<int>(packets.size()) * 3 / 4;
    return true;
  }
  reason = "no PTP scenario named " + test;
  return false;
}

bool make_scenario(const std::string &test, int seed, int count, Config &config, std::vector<Packet> &packets,
                   std::string &reason) {
  if (test.rfind("bank_", 0) == 0 && bank_scenario) return bank_scenario(test, seed, count, config, packets, reason);
  if (test.rfind("ptp_", 0) == 0) {
    Rng rng(static_cast<uint64_t>(seed) * 1000003 + test.size());
    return ptp_scenario(test, count, config, packets, rng, reason);
  }
  if (test.rfind("int_", 0) == 0) {
    Rng rng(static_cast<uint64_t>(seed) * 1000003 + test.size());
    return int_scenario(test, count, config, packets, rng, reason);
  }
  Rng rng(static_cast<uint64_t>(seed) * 1000003 + test.size());
  bool tunnels = test == "edit_tunnel" || test == "corner";
  bool deparse = test == "insert_small" || test == "insert_uniform" || test == "remove_small" ||
                 test == "remove_uniform" || test == "dp_latency";
  ppu::Graph graph = test == "bounds" ? loop_graph()
                     : tunnels        ? ppu::tunnel_graph()
                     : deparse        ? edit_graph()
                                      : ppu::fixed_graph();
  if (!load_graph(config, 0, graph, reason)) return false;
  if (test == "collide_parity_prio") return parity_scenario(seed, count, config, packets, reason);

  if (test == "uniform") {
    config.line_rate = true;
    config.egress_rate_check = true;
    uniform_packets(packets, count > 0 ? count : 20000, rng);
    return true;
  }
  if (deparse && test != "dp_latency") {
    bool uniform = test.find("uniform") != std::string::npos;
    config.line_rate = true;
    config.egress_rate_check = true;
    config.edit_bytes_max = kEditMax;
    if (test[0] == 'i') {
      insert_packets(packets, count > 0 ? count : 20000, rng, uniform);
      config.required_edits = 1u << kEditInsert;
    } else {
      remove_packets(packets, count > 0 ? count : 20000, rng, uniform);
      config.required_edits = 1u << kEditRemove;
    }
    return true;
  }
  if (test == "dp_latency") {
    latency_packets(config, packets, count > 0 ? count : 300, rng);
    config.latency_per_class = (count > 0 ? count : 300) / 6 * 4 / 5;
    config.latency_total = 200;
    config.required_edits = (1u << kEditNone) | (1u << kEditInsert) | (1u << kEditRemove) | (1u << kEditStrip);
    return true;
  }

  if (test == "bounds") {
    config.kind_errors = true;
    bound_packets(config, packets, rng);
    return true;
  }

  if (test == "edit_tunnel") {
    config.port_percent = 30;
    config.ttl_percent = 50;
    if (!scapy_packets(config, packets, reason, "tunnel_", true)) return false;
    vxlan_edits(packets, rng);
    inner_vlan_edits(packets);
    config.required_edits = (1u << kEditVni) | (1u << kEditInnerMac) | (1u << kEditInnerAddr) | (1u << kEditDecap) |
                            (1u << kEditInnerVlanPop);
    return true;
  }

  if (test == "smoke") {
    return scapy_packets(config, packets, reason);
  }
  if (test == "line64") {
    config.line_rate = true;
    line64_packets(packets, count > 0 ? count : 20000, rng);
    return true;
  }
  if (test == "mix") {
    config.line_rate = true;
    mix_packets(packets, count > 0 ? count : 20000, rng);
    return true;
  }
  if (test == "edit") {
    config.drop_percent = 10;
    config.port_percent = 50;
    config.vlan_pop_percent = 50;
    config.ttl_percent = 50;
    mix_packets(packets, count > 0 ? count : 400, rng);
    for (Packet &packet : packets)
      if (rng.chance(10)) packet.err = true;
    std::vector<Packet> directed;
    if (!edit_cases(directed, rng, reason)) return false;
    config.required_edits = (1u << kEditVlanPop) | (1u << kEditVlanPush) | (1u << kEditUdpSport);
    for (Packet &packet : directed) {
      size_t at = rng.below(static_cast<uint32_t>(packets.size() + 1));
      packets.insert(packets.begin() + static_cast<long>(at), packet);
    }
    return true;
  }
  if (test == "errors") {
    error_packets(packets, count > 0 ? count : 300, rng);
    return error_tables(config, packets, reason);
  }
  if (test == "collide_parity_short" || test == "collide_parity_wide") {
    error_packets(packets, count > 0 ? count : 300, rng);
    return part_parity_tables(config, packets, test == "collide_parity_wide" ? 2 : 1, reason);
  }
  if (test == "collide_bank") {
    // The standby bank gets the graph with a program that swaps the
    // destination and source MAC addresses, so every packet shows which bank
    // rebuilt it.
    if (!bank_program(config, 0, 1, reason)) return false;
    config.bank_swap = true;
    config.drop_percent = 10;
    config.port_percent = 30;
    int total = count > 0 ? count : 400;
    for (int i = 0; i < total; i++) {
      packets.push_back(build_udp(60 + rng.below(1400), static_cast<uint32_t>(i), static_cast<int>(rng.below(2)),
                                  rng.chance(30)));
      packets.back().port = static_cast<uint8_t>(rng.below(256));
    }
    config.phase_end.push_back(static_cast<size_t>(total / 3));
    return true;
  }
  if (test == "collide_drop" || test == "collide_wait" || test == "collide_regs") {
    // Faults land on dropped returns as well for collide_drop. The other two
    // send the same traffic in phases of 60 packets.
    config.drop_percent = test == "collide_drop" ? 40 : 10;
    config.fault_percent = test == "collide_drop" ? 30 : 0;
    config.fault_any = test == "collide_drop";
    config.port_percent = 30;
    int total = count > 0 ? count : 400;
    for (int i = 0; i < total; i++) {
      packets.push_back(build_udp(60 + rng.below(600), static_cast<uint32_t>(i), static_cast<int>(rng.below(2)),
                                  rng.chance(30)));
      packets.back().port = static_cast<uint8_t>(rng.below(256));
      if (i % 60 == 59) config.phase_end.push_back(packets.size());
    }
    config.phase_end.push_back(packets.size());
    return true;
  }
  if (test == "mismatch") {
    config.drop_percent = 10;
    config.port_percent = 30;
    config.fault_percent = 10;
    int total = count > 0 ? count : 200;
    for (int i = 0; i < total; i++) {
      packets.push_back(build_udp(60 + rng.below(600), static_cast<uint32_t>(i), static_cast<int>(rng.below(2)),
                                  rng.chance(30)));
      packets.back().port = static_cast<uint8_t>(rng.below(256));
    }
    return true;
  }
  if (test == "cfg") {
    // Mixed sizes for the bank switch under backpressure, then minimum
    // frames at line rate for the commits, the counter clear and the start
    // entry change.
    if (!alternate_start(config, reason)) return false;
    make_spares(config, rng);
    size_t first = 40;
    for (size_t i = 0; i < first; i++) {
      packets.push_back(build_udp(60 + rng.below(1440), static_cast<uint32_t>(i), static_cast<int>(rng.below(2)),
                                  rng.chance(30)));
      packets.back().port = static_cast<uint8_t>(rng.below(256));
    }
    config.phase_end.push_back(first);
    line64_packets(packets, count > 0 ? count : 3000, rng);
    config.phase_end.push_back(packets.size());
    return true;
  }
  if (test == "corner") {
    // The corner set and a random tunnel set, minimum frames four to a beat,
    // then line rate with a table commit.
    if (!scapy_packets(config, packets, reason, "corner_", true)) return false;
    if (!scapy_packets(config, packets, reason, "tunnel_", true)) return false;
    for (Packet &packet : packets)
      if (packet.name.find("tail1") != std::string::npos) packet.edit_kind = kEditDecap;
    config.required_edits = 1u << kEditDecap;
    config.kind_errors = true;
    config.payload_offsets = {{"eth_ipv4_vxlan_eth_ipv6_ext3_across_e2", 14 + 20 + 8 + 8 + 14 + 40},
                              {"eth_ipv6_ext4_across_e2", 14 + 40},
                              {"eth_ipv6_ext3_inside", 14 + 40}};
    config.phase_end.push_back(packets.size());
    for (int i = 0; i < 16; i++) packets.push_back(build_udp(60, 1000 + i, 0, i % 3 == 0));
    config.phase_end.push_back(packets.size());
    for (int i = 0; i < (count > 0 ? count : 1500); i++) packets.push_back(build_udp(60, 2000 + i, 0, i % 3 == 0));
    config.phase_end.push_back(packets.size());
    return commit_variant(config, reason);
  }
  if (test == "ingress") {
    ingress_packets(config, packets, rng);
    return true;
  }
  if (test == "reset") {
    // One jumbo before the reset, which the reset cuts on the egress, and one
    // after it, which must leave whole.
    line64_packets(packets, count > 0 ? count : 1200, rng);
    packets.insert(packets.begin() + static_cast<long>(std::min<size_t>(120, packets.size())), jumbo_packet(60000));
    packets.insert(packets.begin() + static_cast<long>(std::min<size_t>(600, packets.size())), jumbo_packet(60001));
    config.required_edits = 1u << kEditInsert64;
    return true;
  }
  if (test.rfind("bank_", 0) == 0) {
    config.port_percent = 30;
    if (test.find("line64") != std::string::npos) {
      config.line_rate = true;
      line64_packets(packets, count > 0 ? count : 20000, rng);
    } else if (test.find("mix") != std::string::npos) {
      config.line_rate = true;
      mix_packets(packets, count > 0 ? count : 20000, rng);
    } else {
      int total = count > 0 ? count : 1000;
      for (int i = 0; i < total; i++) {
        packets.push_back(build_udp(60 + rng.below(1400), static_cast<uint32_t>(i), static_cast<int>(rng.below(3)),
                                    rng.chance(30)));
        packets.back().port = static_cast<uint8_t>(rng.below(256));
        if (i % 100 == 99) config.phase_end.push_back(packets.size());
      }
      config.phase_end.push_back(packets.size());
    }
    return true;
  }
  reason = "no scenario named " + test;
  return false;
}

}  // namespace

bool read_scapy_set(Config &config, std::vector<Packet> &packets, std::string &reason, const std::string &prefix) {
  return scapy_packets(config, packets, reason, prefix, true);
}

// Staging image of a loaded entry, as a readback returns it
uint32_t entry_image_word(const Config &config, int stage, int index, int word) {
  ppu::Words image = ppu::staging_image(config.tables[0].entry[stage][index]);
  return word < static_cast<int>(image.size()) ? image[word] : 0;
}

bool entry_valid(const Config &config, int stage, int index) { return config.tables[0].entry[stage][index].valid; }

uint32_t spare_word(const Config &config, int which, int word) {
  if (which < 0 || which >= static_cast<int>(config.spare.size())) return 0;
  const ppu::Words &image = config.spare[which];
  return word >= 0 && word < static_cast<int>(image.size()) ? image[word] : 0;
}

// Parity bits of a staging image as word 63 of a readback holds them after a
// commit with good parity, bit 0 TCAM word, bit 1 short action, bit 2 wide
// action
int image_parity(ppu::Words image) {
  image.resize(PPU_STAGE_WORDS, 0);
  uint32_t tcam = ppu_parity(image.data(), 32 * PPU_STAGE_TCAM_WORD, PPU_TCAM_BITS);
  uint32_t sact = ppu_parity(image.data(), 32 * PPU_STAGE_SACT_WORD, PPU_SACT_BITS);
  uint32_t wact = ppu_parity(image.data(), 32 * PPU_STAGE_WACT_WORD, PPU_WACT_BITS);
  return static_cast<int>(tcam | (sact << 1) | (wact << 2));
}

// Stored parity bits of a spare entry image as readback word 63 gives them
int spare_parity(const Config &config, int which) {
  if (which < 0 || which >= static_cast<int>(config.spare.size())) return 0;
  return image_parity(config.spare[which]);
}

const WriteList &config_writes(const Config &config, int which) { return config.lists[which]; }

// MODEL
void model_parse(const Config &config, int graph, const Packet &packet, Phv &out) {
  int wlen = static_cast<int>(std::min<size_t>(packet.bytes.size(), WINDOW_BYTES));
  uint8_t window[WINDOW_BYTES] = {0};
  std::copy(packet.bytes.begin(), packet.bytes.begin() + wlen, window);
  ppu::ParseOut result;
  const ppu::Tables cleared;
  const ppu::Tables &tables = graph < 0 ? cleared : config.tables[graph];
  ppu::model_parse(tables, window, wlen, packet.bytes.size() > WINDOW_BYTES, result);
  std::copy(result.phv, result.phv + PHV_BYTES, out.data);
  const ppu::Meta &m = result.meta;
  Meta &o = out.meta;
  o.id = packet.seq & 0xFFFF;
  o.port = packet.port;
  o.ts = packet.ts;
  o.wlen = static_cast<uint32_t>(wlen);
  o.trunc = packet.bytes.size() > WINDOW_BYTES;
  o.err_code = m.err_code;
  o.err_flags = m.err_flags;
  o.stop_stage = m.stop_stage;
  o.hv = m.hv;
  o.hv_parse = m.hv_parse;
  o.pay_off = m.pay_off;
  o.l4len[0] = m.l4len[0];
  o.l4len[1] = m.l4len[1];
  o.csum_valid = m.csum_valid;
  for (int r = 0; r < 4; r++) o.sum[r] = m.sum[r];
  o.egr_port = 0;
  o.drop = 0;
}

bool model_deparse(const ppu::DeparseProgram &program, bool loaded, int buffer_bank, const Packet &packet,
                   const Phv &rtn, Packet &result) {
  uint32_t words[META_WORDS];
  meta_pack(rtn.meta, words);
  ppu::Meta meta = ppu::unpack_meta(words);
  ppu::DeparseOut out;
  ppu::model_deparse_paired(program, loaded, buffer_bank, rtn.data, meta, packet.bytes, out);
  result.egress = out.bytes;
  result.egress_known = out.known;
  result.egress_header = out.header_len;
  result.egress_port = static_cast<uint8_t>(out.port);
  result.egress_err = packet.err;
  result.dp_error = out.status == ppu::kCapacity || out.status == ppu::kNoProgram || out.status == ppu::kBankMismatch;
  result.ptp_job = out.status == ppu::kSent ? out.ptp : ppu::PtpJob();
  result.int_job = out.status == ppu::kSent ? out.int_job : ppu::IntJob();
  result.spans = out.spans;
  return out.status == ppu::kSent;
}

std::string dissection_check(const Config &config, int graph, const Packet &packet, const Phv &phv) {
  if (packet.dissection < 0) return "";
  uint32_t words[META_WORDS];
  meta_pack(phv.meta, words);
  ppu::Meta meta = ppu::unpack_meta(words);
  std::vector<std::string> report;
  int mismatches = ppu::check_dissection(config.graph[graph], config.dissections[packet.dissection], phv.data,
                                         meta, report);
  if (mismatches == 0) return "";
  std::string text;
  for (const auto &line : report) text += "\n  " + line;
  return text;
}

// MATCH-ACTION EDITS
namespace {

void write_field(const ppu::HeaderInfo *header, const Phv &phv, Edit &edit, int first, int count, uint64_t value) {
  (void)phv;
  for (int i = 0; i < count; i++) {
    int at = header->phv_byte[first + i];
    if (at >= 0) edit.bytes.push_back({at, static_cast<uint8_t>(value >> (8 * (count - 1 - i)))});
  }
}

bool has(const Phv &phv, int hv) { return (phv.meta.hv >> hv) & 1; }

// The outer tag goes, and the Ethernet type takes the type it carried, so the
// frame stays well formed.
void pop_vlan(const ppu::Graph &graph, const Phv &phv, Edit &edit) {
  const ppu::HeaderInfo *eth = find_header(graph, "eth");
  const ppu::HeaderInfo *vlan = find_header(graph, "vlan");
  edit.hv_clear |= 1ull << ppu::kHvVlan;
  if (!eth || !vlan) return;
  for (int i = 0; i < 2; i++) {
    int from = vlan->phv_byte[2 + i];
    int to = eth->phv_byte[12 + i];
    if (from >= 0 && to >= 0) edit.bytes.push_back({to, phv.data[from]});
  }
}

uint32_t read_field(const ppu::HeaderInfo *header, const Phv &phv, int first, int count) {
  uint32_t value = 0;
  for (int i = 0; i < count; i++) value = (value << 8) | phv.data[header->phv_byte[first + i]];
  return value;
}

// The inner tag goes, the inner Ethernet type takes the type it carried, and
// the outer IP and UDP lengths shrink by four. The checksums are left to the
// deparser.
bool pop_inner_vlan(const ppu::Graph &graph, const Phv &phv, Edit &edit) {
  const ppu::HeaderInfo *inner_eth = find_header(graph, "inner_eth");
  const ppu::HeaderInfo *tag = find_header(graph, "inner_vlan");
  const ppu::HeaderInfo *ipv4 = find_header(graph, "ipv4");
  const ppu::HeaderInfo *ipv6 = find_header(graph, "ipv6");
  const ppu::HeaderInfo *udp = find_header(graph, "udp");
  if (!inner_eth || !tag || !ipv4 || !ipv6 || !udp || !has(phv, tag->hv_idx) || !has(phv, inner_eth->hv_idx) ||
      !has(phv, udp->hv_idx))
    return false;
  edit.hv_clear |= 1ull << tag->hv_idx;
  write_field(inner_eth, phv, edit, 12, 2, read_field(tag, phv, 2, 2));
  if (has(phv, ipv4->hv_idx)) write_field(ipv4, phv, edit, 2, 2, read_field(ipv4, phv, 2, 2) - 4);
  else if (has(phv, ipv6->hv_idx)) write_field(ipv6, phv, edit, 4, 2, read_field(ipv6, phv, 4, 2) - 4);
  else return false;
  write_field(udp, phv, edit, 4, 2, read_field(udp, phv, 4, 2) - 4);
  return true;
}

// QinQ tags ahead of the IPv4 header, IHL 15 with zero (end of list) option
// bytes and a TCP data offset of 9 with zero option bytes: 8 + 40 + 16 bytes.
bool insert_64(const ppu::Graph &graph, const Phv &phv, uint32_t vlan_id, Edit &edit) {
  const ppu::HeaderInfo *eth = find_header(graph, "eth");
  const ppu::HeaderInfo *vlan = find_header(graph, "vlan");
  const ppu::HeaderInfo *ipv4 = find_header(graph, "ipv4");
  const ppu::HeaderInfo *tcp = find_header(graph, "tcp");
  if (!eth || !vlan || !ipv4 || !tcp || has(phv, vlan->hv_idx) || !has(phv, ipv4->hv_idx) || !has(phv, tcp->hv_idx))
    return false;
  if ((read_field(ipv4, phv, 0, 1) & 15) != 5 || (read_field(tcp, phv, 12, 1) >> 4) != 5) return false;
  uint32_t ethertype = read_field(eth, phv, 12, 2);
  write_field(eth, phv, edit, 12, 2, 0x88A8);
  const uint32_t tags[2][2] = {{vlan_id & 0xFFF, 0x8100}, {(vlan_id + 1) & 0xFFF, ethertype}};
  for (int e = 0; e < 2; e++) {
    for (int i = 0; i < 4; i++) {
      uint32_t value = i < 2 ? tags[e][0] : tags[e][1];
      int at = vlan->phv_byte[i] + e * vlan->element_stride;
      edit.bytes.push_back({at, static_cast<uint8_t>(value >> (i % 2 ? 0 : 8))});
    }
    edit.hv_set |= 1ull << (vlan->hv_idx + e);
  }
  write_field(ipv4, phv, edit, 0, 1, 0x4F);
  write_field(ipv4, phv, edit, 2, 2, read_field(ipv4, phv, 2, 2) + 56);
  for (int i = 20; i < 60; i++) write_field(ipv4, phv, edit, i, 1, 0);
  write_field(tcp, phv, edit, 12, 1, 0x90 | (read_field(tcp, phv, 12, 1) & 15));
  for (int i = 20; i < 36; i++) write_field(tcp, phv, edit, i, 1, 0);
  return true;
}

// A directed edit. Returns false when the packet's PHV has no header for it.
bool directed_edit(const Config &config, Packet &packet, const Phv &phv) {
  const ppu::Graph &graph = config.graph[packet.graph];
  Edit &edit = packet.edit;
  const ppu::HeaderInfo *eth = find_header(graph, "eth");
  switch (packet.edit_kind) {
    case kEditNone:
      return true;
    case kEditVlanPop:
      if (!has(phv, ppu::kHvVlan)) return false;
      pop_vlan(graph, phv, edit);
      return true;
    case kEditVlanPush: {
      const ppu::HeaderInfo *vlan = find_header(graph, "vlan");
      if (!vlan || has(phv, ppu::kHvVlan)) return false;
      int type_at = eth->phv_byte[12];
      uint32_t ethertype = (phv.data[type_at] << 8) | phv.data[eth->phv_byte[13]];
      write_field(eth, phv, edit, 12, 2, 0x8100);
      write_field(vlan, phv, edit, 0, 2, packet.edit_value & 0x0FFF);
      write_field(vlan, phv, edit, 2, 2, ethertype);
      edit.hv_set |= 1ull << ppu::kHvVlan;
      return true;
    }
    case kEditUdpSport: {
      const ppu::HeaderInfo *udp = find_header(graph, "udp");
      if (!udp || !has(phv, udp->hv_idx)) return false;
      write_field(udp, phv, edit, 0, 2, packet.edit_value);
      return true;
    }
    case kEditVni: {
      const ppu::HeaderInfo *vxlan = find_header(graph, "vxlan");
      if (!vxlan || !has(phv, vxlan->hv_idx)) return false;
      write_field(vxlan, phv, edit, 4, 3, packet.edit_value);
      return true;
    }
    case kEditInnerMac: {
      const ppu::HeaderInfo *inner = find_header(graph, "inner_eth");
      if (!inner || !has(phv, inner->hv_idx)) return false;
      write_field(inner, phv, edit, 0, 6, 0x020000AB0000ull | packet.edit_value);
      return true;
    }
    case kEditInnerAddr: {
      const ppu::HeaderInfo *inner = find_header(graph, "inner_ipv4");
      if (!inner || !has(phv, inner->hv_idx)) return false;
      write_field(inner, phv, edit, 12, 4, packet.edit_value);
      return true;
    }
    case kEditInsert:
    case kEditRemove: {
      // The IPv4 total length and the UDP length follow the edit, so the
      // frame stays well formed for the capture check.
      const ppu::HeaderInfo *ipv4 = find_header(graph, "ipv4");
      const ppu::HeaderInfo *udp = find_header(graph, "udp");
      bool is_udp = has(phv, ppu::kHvUdp);
      if (!ipv4 || !udp || !has(phv, ppu::kHvIpv4) || !(is_udp || has(phv, ppu::kHvTcp))) return false;
      int change = static_cast<int>(packet.edit_value);
      if (packet.edit_kind == kEditRemove) change = -change;
      auto field16 = [&](const ppu::HeaderInfo *header, int first) {
        return (phv.data[header->phv_byte[first]] << 8) | phv.data[header->phv_byte[first + 1]];
      };
      write_field(ipv4, phv, edit, 2, 2, static_cast<uint32_t>(field16(ipv4, 2) + change) & 0xFFFF);
      if (is_udp) write_field(udp, phv, edit, 4, 2, static_cast<uint32_t>(field16(udp, 4) + change) & 0xFFFF);
      if (packet.edit_kind == kEditInsert) {
        Rng fill(packet.seq * 7919ull + packet.edit_value);
        edit.bytes.push_back({kInsertLenByte, static_cast<uint8_t>(packet.edit_value)});
        for (uint32_t i = 0; i < packet.edit_value; i++)
          edit.bytes.push_back({kInsertFirstByte + static_cast<int>(i), static_cast<uint8_t>(fill.next())});
        edit.hv_set |= 1ull << kHvInsert;
      }
      return true;
    }
    case kEditStrip: {
      // Outer tags go first, then IPv4 options, then TCP options. The
      // Ethernet type takes the type of the first tag left, or IPv4.
      const ppu::HeaderInfo *ipv4 = find_header(graph, "ipv4");
      const ppu::HeaderInfo *tcp = find_header(graph, "tcp");
      const ppu::HeaderInfo *vlan = find_header(graph, "vlan");
      if (!ipv4 || !tcp || !vlan || !has(phv, ppu::kHvVlan) || !has(phv, ppu::kHvVlan + 1) ||
          !has(phv, ppu::kHvTcp))
        return false;
      int words = static_cast<int>(packet.edit_value) / 4;
      int ihl = phv.data[ipv4->phv_byte[0]] & 15;
      int offset = phv.data[tcp->phv_byte[12]] >> 4;
      int tags = std::min(words, 2);
      int ip_words = std::min(words - tags, ihl - 5);
      int tcp_words = words - tags - ip_words;
      if (tcp_words > offset - 5) return false;
      if (tags == 2) {
        write_field(eth, phv, edit, 12, 2, 0x0800);
        edit.hv_clear |= (1ull << ppu::kHvVlan) | (1ull << (ppu::kHvVlan + 1));
      } else if (tags == 1) {
        pop_vlan(graph, phv, edit);
      }
      auto field16 = [&](const ppu::HeaderInfo *header, int first) {
        return (phv.data[header->phv_byte[first]] << 8) | phv.data[header->phv_byte[first + 1]];
      };
      edit.bytes.push_back({ipv4->phv_byte[0], static_cast<uint8_t>(0x40 | (ihl - ip_words))});
      write_field(ipv4, phv, edit, 2, 2, static_cast<uint32_t>(field16(ipv4, 2) - 4 * (ip_words + tcp_words)));
      edit.bytes.push_back({tcp->phv_byte[12], static_cast<uint8_t>(((offset - tcp_words) << 4) |
                                                                      (phv.data[tcp->phv_byte[12]] & 15))});
      return true;
    }
    case kEditDecap: {
      const ppu::HeaderInfo *vxlan = find_header(graph, "vxlan");
      if (!vxlan || !has(phv, vxlan->hv_idx) || !has(phv, ppu::kHvInnerEth)) return false;
      edit.hv_clear |= (1ull << ppu::kHvEthernet) | (1ull << ppu::kHvIpv4) | (1ull << ppu::kHvIpv6) |
                       (1ull << ppu::kHvUdp) | (1ull << vxlan->hv_idx);
      return true;
    }
    case kEditInnerVlanPop:
      return pop_inner_vlan(graph, phv, edit);
    case kEditCapacity: {
      const ppu::HeaderInfo *inner = find_header(graph, "inner_ipv4");
      if (!inner || !has(phv, inner->hv_idx)) return false;
      edit.bytes.push_back({inner->phv_byte[0], 0x46});
      return true;
    }
    case kEditInsert64:
      return insert_64(graph, phv, packet.edit_value, edit);
    default:
      return false;
  }
}

// Match-action asks for the correction update of PTP event messages, and of
// other packets at the stray rate.
void ptp_mark(const Config &config, Rng &rng, const Packet &packet, const Phv &phv, Edit &edit) {
  if (!config.ptp_percent && !config.ptp_stray_percent) return;
  const ppu::HeaderInfo *ptp = packet.graph >= 0 ? find_header(config.graph[packet.graph], "ptp") : nullptr;
  bool event = ptp && has(phv, ptp->hv_idx) && (phv.data[ptp->phv_byte[0]] & 0x0F) <= 3;
  if (event ? rng.chance(config.ptp_percent) : rng.chance(config.ptp_stray_percent)) edit.ptp = true;
  bool review = packet.name.find("_p1") != std::string::npos;
  if (edit.ptp && !review && config.ptp_drop_percent && rng.chance(config.ptp_drop_percent)) edit.drop = true;
}

}  // namespace

void choose_edit(const Config &config, Rng &rng, Packet &packet, const Phv &phv) {
  Edit &edit = packet.edit;
  edit = Edit();
  if (config.int_mode) {
    int_edit(config, rng, packet, phv);
    return;
  }
  ptp_mark(config, rng, packet, phv, edit);
  if (packet.edit_kind != kEditRandom) {
    if (phv.meta.err_code == 0 && !directed_edit(config, packet, phv))
      printf("packet %s: no header for its directed edit %d\n", packet.name.c_str(), packet.edit_kind);
    return;
  }
  if (config.port_percent && rng.chance(config.port_percent)) edit.egr_port = static_cast<int>(rng.below(256));
  if (config.drop_percent && rng.chance(config.drop_percent)) edit.drop = true;
  if (phv.meta.err_code != 0) return;
  if (config.vlan_pop_percent && (phv.meta.hv & (1ull << ppu::kHvVlan)) && rng.chance(config.vlan_pop_percent))
    pop_vlan(config.graph[packet.graph], phv, edit);
  const ppu::HeaderInfo *ipv4 = find_header(config.graph[packet.graph], "ipv4");
  if (ipv4 && config.ttl_percent && (phv.meta.hv & (1ull << ipv4->hv_idx)) && rng.chance(config.ttl_percent)) {
    int at = ipv4->phv_byte[8];
    if (at >= 0) edit.bytes.push_back({at, static_cast<uint8_t>(phv.data[at] - 1)});
  }
}


// SOAK EDITS
// Shim and strip packets keep the removal they were built for where the edit
// graph parsed them. Every other packet draws one edit kind among those its
// PHV has the headers for, and then a port change, a TTL decrement and a drop
// on their own.
void soak_edit(const Config &config, Rng &rng, Packet &packet, const Phv &phv) {
  const ppu::Graph &graph = config.graph[packet.graph];
  bool edit_graph_parse = packet.graph == kSoakEditGraph;
  auto header = [&](const char *name) {
    const ppu::HeaderInfo *info = find_header(graph, name);
    return info && has(phv, info->hv_idx);
  };
  auto byte_of = [&](const char *name, int index) {
    const ppu::HeaderInfo *info = find_header(graph, name);
    return info ? phv.data[info->phv_byte[index]] : 0;
  };
  bool native = (packet.edit_kind == kEditRemove || packet.edit_kind == kEditStrip) && edit_graph_parse;

  // The checks of tb_tx_seg that read the outer UDP checksum at a fixed
  // offset assume no outer tag, so those packets never get one pushed.
  bool fixed_offsets = packet.name.find("allones") != std::string::npos ||
                       packet.name.find("_udp0") != std::string::npos;
  bool vxlan = header("vxlan") && header("inner_eth");
  bool built = packet.name.rfind("soak-", 0) == 0;
  // Kinds with their weights. The tunnel kinds meet the fewest packets, so
  // they weigh most, and the VLAN push that nearly every packet allows least.
  struct Kind {
    int kind;
    uint32_t value;
    uint32_t weight;
  };
  std::vector<Kind> kinds = {{kEditNone, 0, 2}};
  if (phv.meta.err_code == 0 && !native) {
    if (edit_graph_parse && header("vlan")) kinds.push_back({kEditVlanPop, 0, 3});
    if (!header("vlan") && header("eth") && !fixed_offsets)
      kinds.push_back({kEditVlanPush, 1 + rng.below(4094), 1});
    if (header("udp")) kinds.push_back({kEditUdpSport, rng.below(65536), 1});
    if (header("vxlan")) kinds.push_back({kEditVni, rng.below(1u << 24), 4});
    if (header("inner_eth")) kinds.push_back({kEditInnerMac, rng.below(65536), 4});
    if (header("inner_ipv4")) kinds.push_back({kEditInnerAddr, static_cast<uint32_t>(rng.next()), 4});
    if (vxlan) kinds.push_back({kEditDecap, 0, 4});
    if (header("inner_vlan") && header("inner_eth") && header("udp") && (header("ipv4") || header("ipv6")))
      kinds.push_back({kEditInnerVlanPop, 0, 8});
    // Inserted bytes follow the L4 header, where tshark would read them as a
    // tunnel header or an application protocol of a generator packet's ports.
    if (edit_graph_parse && built && header("ipv4") && (header("udp") || header("tcp")))
      kinds.push_back({kEditInsert, static_cast<uint32_t>(edit_length(rng, kEditMax)), 3});
    if (edit_graph_parse && header("ipv4") && header("tcp") && !header("vlan") && (byte_of("ipv4", 0) & 15) == 5 &&
        (byte_of("tcp", 12) >> 4) == 5)
      kinds.push_back({kEditInsert64, rng.below(4096), 3});
  }

  // The one-byte tail check keys on the kind label, so a tail1 packet keeps
  // its label only when it is decapsulated, which makes that tail.
  bool tail = packet.name.find("tail1") != std::string::npos;
  if (native) {
    // built for this edit
  } else if (tail && vxlan && phv.meta.err_code == 0) {
    packet.edit_kind = kEditDecap;
    packet.edit_value = 0;
  } else {
    uint32_t total = 0;
    for (const Kind &k : kinds) total += k.weight;
    uint32_t pick = rng.below(total);
    size_t chosen = 0;
    while (pick >= kinds[chosen].weight) pick -= kinds[chosen++].weight;
    packet.edit_kind = kinds[chosen].kind;
    packet.edit_value = kinds[chosen].value;
  }
  if (tail && packet.edit_kind != kEditDecap) packet.name.replace(packet.name.find("tail1"), 5, "tail");
  if (phv.meta.err_code != 0) packet.edit_kind = kEditNone;

  choose_edit(config, rng, packet, phv);
  Edit &edit = packet.edit;
  if (rng.chance(30)) edit.egr_port = static_cast<int>(rng.below(256));
  if (phv.meta.err_code == 0 && header("ipv4") && rng.chance(30)) {
    int at = find_header(graph, "ipv4")->phv_byte[8];
    uint8_t ttl = phv.data[at];
    for (const auto &write : edit.bytes)
      if (write.first == at) ttl = write.second;
    edit.bytes.push_back({at, static_cast<uint8_t>(ttl - 1)});
  }
  if (rng.chance(4)) edit.drop = true;
}

// MULTICAST
namespace {

void write_mac(const ppu::HeaderInfo *eth, Edit &edit, int first, uint64_t mac) {
  for (int i = 0; i < 6; i++) {
    int at = eth->phv_byte[first + i];
    if (at >= 0) edit.bytes.push_back({at, static_cast<uint8_t>(mac >> (8 * (5 - i)))});
  }
}

// A group of 1 to the most copies, with 1, 2 and 16 made in turn among the
// first groups so that every run has them
int draw_count(const Config &config, Rng &rng, int serial) {
  if (config.mc_copies_max <= 1) return 1;
  if (serial % 40 == 3) return 1;
  if (serial % 40 == 7) return 2;
  if (serial % 40 == 11) return std::min(16, config.mc_copies_max);
  if (config.mc_unicast_percent && rng.chance(config.mc_unicast_percent)) return 1;
  return 1 + static_cast<int>(rng.below(static_cast<uint32_t>(config.mc_copies_max)));
}

void draw_groups(Config &config, std::vector<Packet> &packets, Rng &rng) {
  for (size_t i = 0; i < packets.size(); i++) {
    GroupPlan &plan = packets[i].group;
    plan.count = draw_count(config, rng, static_cast<int>(i));
    plan.edits.assign(static_cast<size_t>(plan.count), CopyEdit());
    for (CopyEdit &edit : plan.edits) {
      if (rng.chance(config.mc_port_percent)) edit.port = static_cast<int>(rng.below(256));
      edit.drop = config.mc_drop_percent && rng.chance(config.mc_drop_percent) ? 1 : 0;
    }
  }
}

uint64_t parse_mac(const std::string &text) {
  if (text == "-" || text.empty()) return UINT64_MAX;
  uint64_t mac = 0;
  int digits = 0;
  for (char c : text) {
    if (c == ':') continue;
    if (!isxdigit(static_cast<unsigned char>(c))) return UINT64_MAX;
    mac = mac << 4 | static_cast<uint64_t>(isdigit(static_cast<unsigned char>(c)) ? c - '0' : (tolower(c) - 'a' + 10));
    digits++;
  }
  return digits == 12 ? mac : UINT64_MAX;
}

// The generator's plan: a header line, then one row a copy, the rows of a
// packet together and in return order
bool read_plan(const std::string &path, std::vector<Packet> &packets, std::string &reason) {
  FILE *file = fopen(path.c_str(), "r");
  if (!file) {
    reason = "group plan " + path + " missing in the run folder";
    return false;
  }
  char line[4096];
  bool header = true;
  int rows = 0;
  while (fgets(line, sizeof line, file)) {
    std::vector<std::string> cells;
    std::string cell;
    for (char *c = line; *c && *c != '\n' && *c != '\r'; c++) {
      if (*c == '\t') {
        cells.push_back(cell);
        cell.clear();
      } else {
        cell += *c;
      }
    }
    cells.push_back(cell);
    if (header) {
      header = false;
      if (cells.size() != 9 || cells[0] != "packet" || cells[8] != "tunnel") {
        reason = path + ": header is not packet copy count port drop vlan dst_mac src_mac tunnel";
        fclose(file);
        return false;
      }
      continue;
    }
    if (cells.size() != 9) {
      reason = path + ": a row without 9 columns";
      fclose(file);
      return false;
    }
    int index = atoi(cells[0].c_str());
    int copy = atoi(cells[1].c_str());
    int count = atoi(cells[2].c_str());
    if (index < 0 || static_cast<size_t>(index) >= packets.size() || copy < 0 || copy >= count || count < 1 ||
        count > 16) {
      reason = path + ": row out of range";
      fclose(file);
      return false;
    }
    GroupPlan &plan = packets[static_cast<size_t>(index)].group;
    plan.count = count;
    plan.plan_packet = index;
    if (plan.edits.size() < static_cast<size_t>(count)) plan.edits.resize(static_cast<size_t>(count));
    CopyEdit &edit = plan.edits[static_cast<size_t>(copy)];
    edit.kind = kEditNone;
    edit.port = atoi(cells[3].c_str());
    edit.drop = atoi(cells[4].c_str()) ? 1 : 0;
    edit.ptp = 0;
    edit.int_md = 0;
    const std::string &vlan = cells[5];
    if (vlan == "pop") {
      edit.kind = kEditVlanPop;
    } else if (vlan.rfind("push:", 0) == 0) {
      edit.kind = kEditVlanPush;
      edit.value = static_cast<uint32_t>(strtoul(vlan.c_str() + 5, nullptr, 16));
    }
    uint64_t dst = parse_mac(cells[6]);
    uint64_t src = parse_mac(cells[7]);
    edit.mac_dst = dst == UINT64_MAX ? -1 : static_cast<int64_t>(dst);
    edit.mac_src = src == UINT64_MAX ? -1 : static_cast<int64_t>(src);
    const std::string &tunnel = cells[8];
    if (tunnel == "decap") {
      edit.kind = kEditDecap;
    } else if (tunnel.rfind("encap:", 0) == 0) {
      edit.kind = kEditEncap;
      edit.encap = tunnel.substr(6);
    }
    rows++;
  }
  fclose(file);
  if (rows == 0) {
    reason = path + " has no rows";
    return false;
  }
  for (size_t i = 0; i < packets.size(); i++) packets[i].group.plan_packet = static_cast<int>(i);
  return true;
}

// Sizes of 64 to 9,216 bytes, mostly small, of plain, shim and strip packets
// of the edit graph
void mc_packets(std::vector<Packet> &packets, int count, Rng &rng, bool uniform, bool removals) {
  for (int i = 0; i < count; i++) {
    uint32_t frame = uniform ? uniform_frame(rng) : small_frame(rng);
    if (i % 40 == 5) frame = 9216;
    int tags = static_cast<int>(rng.below(3));
    Packet packet;
    uint32_t pick = rng.below(100);
    int room = static_cast<int>(frame - 4) - (14 + 4 * tags + 20 + 8);
    if (removals && pick < 15 && frame - 4 >= 14 + 8 + 60 + 60) {
      packet = strip_packet(frame - 4, static_cast<uint32_t>(i),
                            rng.chance(25) ? kEditMax : 4 * (1 + static_cast<int>(rng.below(16))));
    } else if (removals && pick < 40) {
      packet = shim_packet(frame - 4, static_cast<uint32_t>(i), tags, 0, edit_length(rng, room));
    } else {
      packet = build_udp(frame - 4, static_cast<uint32_t>(i), tags, rng.chance(40));
      packet.edit_kind = kEditRandom;
    }
    packet.name = "mc-" + std::to_string(i);
    packet.port = static_cast<uint8_t>(rng.below(256));
    packets.push_back(packet);
  }
}

// An outer Ethernet, IPv4, UDP and VXLAN header put in front of a plain
// packet: its own headers move to the inner containers of the tunnel graph,
// and the outer ones take the given bytes.
bool encap_edit(const ppu::Graph &graph, const Phv &phv, const std::string &hex, Edit &edit) {
  std::vector<uint8_t> outer;
  for (size_t i = 0; i + 1 < hex.size(); i += 2) outer.push_back(static_cast<uint8_t>(strtoul(hex.substr(i, 2).c_str(), nullptr, 16)));
  if (outer.size() != 50) return false;
  bool v6 = has(phv, ppu::kHvIpv6);
  bool udp = has(phv, ppu::kHvUdp);
  const char *moves[3][2] = {{"eth", "inner_eth"},
                             {v6 ? "ipv6" : "ipv4", v6 ? "inner_ipv6" : "inner_ipv4"},
                             {udp ? "udp" : "tcp", udp ? "inner_udp" : "inner_tcp"}};
  for (const auto &move : moves) {
    const ppu::HeaderInfo *from = find_header(graph, move[0]);
    const ppu::HeaderInfo *to = find_header(graph, move[1]);
    if (!from || !to || !has(phv, from->hv_idx)) return false;
    for (size_t i = 0; i < to->phv_byte.size() && i < from->phv_byte.size(); i++)
      if (to->phv_byte[i] >= 0 && from->phv_byte[i] >= 0)
        edit.bytes.push_back({to->phv_byte[i], phv.data[from->phv_byte[i]]});
    edit.hv_set |= 1ull << to->hv_idx;
    edit.hv_clear |= 1ull << from->hv_idx;
  }
  const char *outers[4] = {"eth", "ipv4", "udp", "vxlan"};
  const int sizes[4] = {14, 20, 8, 8};
  size_t at = 0;
  for (int h = 0; h < 4; h++) {
    const ppu::HeaderInfo *header = find_header(graph, outers[h]);
    if (!header) return false;
    for (int i = 0; i < sizes[h]; i++)
      if (header->phv_byte[i] >= 0) edit.bytes.push_back({header->phv_byte[i], outer[at + i]});
    at += static_cast<size_t>(sizes[h]);
    edit.hv_set |= 1ull << header->hv_idx;
    edit.hv_clear &= ~(1ull << header->hv_idx);
  }
  return true;
}

}  // namespace

// The edit of one copy. A packet built for a removal keeps its removal on
// every copy, because its shim or options must go for the frame to stay well
// formed. Others take the plan's kind, or one drawn from what the PHV has.
void mc_edit(const Config &config, Rng &rng, Packet &copy, const Phv &phv, const CopyEdit &plan) {
  Edit &edit = copy.edit;
  const ppu::Graph &graph = config.graph[copy.graph];
  if (config.int_mode) {
    copy.edit_kind = kEditRandom;
    if (plan.int_md == 0) {
      edit = Edit();
      copy.int_role = kIntPlain;
    } else {
      int_edit(config, rng, copy, phv);
    }
  } else {
    edit = Edit();
    if (plan.ptp != 0) ptp_mark(config, rng, copy, phv, edit);
    if (copy.edit_kind == kEditRandom && phv.meta.err_code == 0) {
      std::vector<std::pair<int, uint32_t>> kinds = {{kEditNone, 0}};
      const ppu::HeaderInfo *vlan = find_header(graph, "vlan");
      const ppu::HeaderInfo *ipv4 = find_header(graph, "ipv4");
      if (has(phv, ppu::kHvVlan)) kinds.push_back({kEditVlanPop, 0});
      if (vlan && !has(phv, ppu::kHvVlan)) kinds.push_back({kEditVlanPush, 1 + rng.below(4094)});
      if (graph.name == "edit" && ipv4 && has(phv, ppu::kHvIpv4) && (has(phv, ppu::kHvUdp) || has(phv, ppu::kHvTcp)))
        kinds.push_back({kEditInsert, static_cast<uint32_t>(edit_length(rng, kEditMax))});
      if (find_header(graph, "vxlan") && has(phv, ppu::kHvInnerEth)) kinds.push_back({kEditDecap, 0});
      const auto &pick = kinds[rng.below(static_cast<uint32_t>(kinds.size()))];
      copy.edit_kind = pick.first;
      copy.edit_value = pick.second;
    }
    if (copy.edit_kind == kEditEncap) {
      if (phv.meta.err_code != 0 || !encap_edit(graph, phv, plan.encap, edit))
        printf("packet %s copy %d: no VXLAN encapsulation for these headers\n", copy.name.c_str(), copy.copy);
    } else if (phv.meta.err_code == 0 && copy.edit_kind != kEditRandom && !directed_edit(config, copy, phv))
      printf("packet %s copy %d: no header for its edit %d\n", copy.name.c_str(), copy.copy, copy.edit_kind);
  }
  if (plan.port >= 0) edit.egr_port = plan.port;
  else if (config.mc_port_percent && rng.chance(config.mc_port_percent)) edit.egr_port = static_cast<int>(rng.below(256));
  if (plan.drop >= 0) edit.drop = plan.drop != 0;
  else if (config.mc_drop_percent && rng.chance(config.mc_drop_percent)) edit.drop = true;
  if (plan.ptp == 1) edit.ptp = true;
  bool decap = copy.edit_kind == kEditDecap;
  const ppu::HeaderInfo *eth = find_header(graph, decap ? "inner_eth" : "eth");
  bool random_mac = config.mc_mac_percent && plan.mac_dst < 0 && plan.mac_src < 0 && rng.chance(config.mc_mac_percent);
  if (eth && phv.meta.err_code == 0) {
    if (plan.mac_dst >= 0) write_mac(eth, edit, 0, static_cast<uint64_t>(plan.mac_dst));
    if (plan.mac_src >= 0) write_mac(eth, edit, 6, static_cast<uint64_t>(plan.mac_src));
    if (random_mac) write_mac(eth, edit, 0, 0x020000000000ull | (rng.next() & 0xFFFFFFFFFFull));
  }
}

bool mc_scenario(const std::string &test, int seed, int count, Config &config, std::vector<Packet> &packets,
                 std::string &reason) {
  Rng rng(static_cast<uint64_t>(seed) * 1000003 + test.size() + 77);
  config.mc = true;
  if (test == "mc_scapy" || test == "mc_scapy_tunnel") {
    bool tunnel = test == "mc_scapy_tunnel";
    if (!load_graph(config, 0, tunnel ? ppu::tunnel_graph() : ppu::fixed_graph(), reason)) return false;
    config.mc_plan_prefix = tunnel ? "mc_tunnel_" : "mc_";
    if (!scapy_packets(config, packets, reason, config.mc_plan_prefix, true)) return false;
    for (Packet &packet : packets) packet.edit_kind = kEditNone;
    return read_plan(config.mc_plan_prefix + "plan.tsv", packets, reason);
  }
  if (test == "mc_time" || test == "mc_ptp") {
    bool ptp = test == "mc_ptp";
    if (!make_scenario(ptp ? "ptp_rate" : "int_latency", seed, count, config, packets, reason)) return false;
    config.line_rate = false;
    config.egress_rate_check = false;
    config.required_edits = 0;
    config.latency_total = 0;
    config.mc_copies_max = 4;
    config.mc_port_percent = 50;
    draw_groups(config, packets, rng);
    for (Packet &packet : packets) {
      if (ptp) packet.edit_kind = kEditRandom;
      for (CopyEdit &edit : packet.group.edits) {
        bool on = rng.chance(60);
        if (ptp) edit.ptp = on ? 1 : 0;
        else edit.int_md = on ? 1 : 0;
      }
    }
    return true;
  }
  if (!load_graph(config, 0, edit_graph(), reason)) return false;
  if (test == "mc_mix") {
    config.mc_copies_max = 16;
    config.mc_unicast_percent = 30;
    config.mc_drop_percent = 10;
    config.mc_mac_percent = 30;
    mc_packets(packets, count > 0 ? count : 200, rng, false, true);
    draw_groups(config, packets, rng);
    return true;
  }
  if (test == "mc_rate") {
    config.mc_copies_max = 16;
    config.mc_unicast_percent = 20;
    config.mc_port_percent = 30;
    config.line_rate = true;
    config.egress_rate_check = true;
    config.edit_bytes_max = kEditMax;
    config.need_capture = false;
    mc_packets(packets, count > 0 ? count : 300, rng, true, true);
    draw_groups(config, packets, rng);
    return true;
  }
  if (test == "mc_latency") {
    latency_packets(config, packets, count > 0 ? count : 120, rng);
    for (size_t i = 0; i < packets.size(); i += 10) {
      Packet jumbo = build_udp(9212, static_cast<uint32_t>(i), 0, false);
      jumbo.name = "mc-jumbo";
      jumbo.edit_kind = kEditNone;
      packets.insert(packets.begin() + static_cast<long>(i), jumbo);
    }
    config.latency_classes.clear();
    config.latency_per_class = 0;
    config.latency_total = 0;
    config.required_edits = 0;
    config.mc_copies_max = 4;
    config.mc_isolate_every = 1;
    draw_groups(config, packets, rng);
    for (Packet &packet : packets)
      if (packet.name == "mc-jumbo" && packet.group.count < 2) {
        packet.group.count = 3;
        packet.group.edits.resize(3);
      }
    return true;
  }
  if (test == "mc_wrap") {
    // Minimum frames at line rate, so the IDs wrap soon, with groups around
    // the wrap and every few packets elsewhere
    config.line_rate = true;
    config.mc_copies_max = 16;
    int total = count > 0 ? count : 70000;
    for (int i = 0; i < total; i++) {
      packets.push_back(build_udp(60, static_cast<uint32_t>(i), static_cast<int>(rng.below(2)), false));
      packets.back().port = static_cast<uint8_t>(rng.below(256));
      packets.back().edit_kind = kEditRandom;
      int distance = std::abs(i - 65536);
      GroupPlan &plan = packets.back().group;
      plan.count = distance < 200 || i % 97 == 0 ? draw_count(config, rng, i) : 1;
      if (i == 65536 - 3) plan.count = 16;
      if (i == 65536 + 1) plan.count = 2;
      plan.edits.assign(static_cast<size_t>(plan.count), CopyEdit());
      for (CopyEdit &edit : plan.edits) edit.port = static_cast<int>(rng.below(256));
    }
    config.need_capture = false;
    return true;
  }
  if (test == "mc_malformed" || test == "mc_bank" || test == "mc_reset" || test == "mc_m2" || test == "mc_m3") {
    config.mc_copies_max = 4;
    config.mc_port_percent = 0;
    mc_packets(packets, count > 0 ? count : 200, rng, false, false);
    draw_groups(config, packets, rng);
    return true;
  }
  if (test == "mc_m1" || test == "mc_m4") {
    config.line_rate = true;
    config.need_capture = false;
    int total = count > 0 ? count : 2000;
    for (int i = 0; i < total; i++) {
      packets.push_back(build_udp(60, static_cast<uint32_t>(i), static_cast<int>(rng.below(2)), false));
      packets.back().port = static_cast<uint8_t>(rng.below(256));
      packets.back().group.edits.assign(1, CopyEdit());
    }
    return true;
  }
  if (mc_err_scenario) return mc_err_scenario(test, seed, count, config, packets, reason);
  config.mc_drop_percent = 0;
  mc_packets(packets, count > 0 ? count : 200, rng, false, true);
  for (Packet &packet : packets) packet.group.edits.assign(1, CopyEdit());
  return true;
}

}  // namespace tb
