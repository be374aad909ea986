#include "tb_glue.h"

#include <algorithm>
#include <cstdio>

#include "../../sw/ppu_regs.h"
#include "ppu_graph.h"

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

// Parser tables and the deparse bank as word index and data
bool load_graph(Config &config, int which, const ppu::Graph &graph, std::string &reason) {
  config.graph[which] = graph;
  reason = ppu::build_tables(graph, config.tables[which]);
  if (!reason.empty()) return false;
  if (which != 0) return true;
  config.graph_name = graph.name;
  config.lists[kListParser] = to_list(ppu::parser_writes(config.tables[0], false));
  std::vector<ppu::RegWrite> bank = ppu::deparser_writes(graph.deparse, 0, reason);
  if (bank.empty()) return false;
  for (const auto &w : bank)
    if (w.addr >= PPU_REG_DP0_BASE && w.addr < PPU_REG_DP(0, PPU_DP_BANK_WORDS))
      config.lists[kListDeparse].push_back({(w.addr - PPU_REG_DP0_BASE) / 4, w.data});
  return true;
}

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

bool scapy_packets(Config &config, std::vector<Packet> &packets, std::string &reason) {
  std::vector<std::vector<uint8_t>> frames;
  std::vector<std::string> kinds;
  if (!ppu::read_packets("packets.txt", frames, kinds)) {
    reason = "scapy packet set packets.txt missing in the run folder";
    return false;
  }
  if (!ppu::read_dissections("dissect.txt", config.dissections) || config.dissections.size() != frames.size()) {
    reason = "scapy dissection dissect.txt missing or not matching the packets";
    return false;
  }
  for (size_t i = 0; i < frames.size(); i++) {
    Packet packet;
    packet.bytes = frames[i];
    packet.name = i < kinds.size() ? kinds[i] : "scapy";
    packet.dissection = static_cast<int>(i);
    packet.port = static_cast<uint8_t>(i * 37);
    packet.checksums_good = false;
    packets.push_back(packet);
  }
  return true;
}

// ERROR CLASSES
// Stage 0 loses its default Ethernet entry, so an unknown ethertype misses.
// The last valid entry of stage 1 is committed with bad parity.
bool error_tables(Config &config, std::string &reason) {
  ppu::Tables &tables = config.tables[0];
  bool removed = false;
  for (auto &entry : tables.entry[0]) {
    if (entry.valid && entry.state == tables.start_state && entry.key_mask == 0) {
      entry.valid = false;
      removed = true;
    }
  }
  int last = -1;
  for (int i = 0; i < ppu::kEntries; i++)
    if (tables.entry[1][i].valid) last = i;
  if (!removed || last < 0) {
    reason = "the fixed graph has no default Ethernet entry or no stage 1 entry";
    return false;
  }
  tables.entry[1][last].bad_tcam = true;
  config.lists[kListParser] = to_list(ppu::parser_writes(tables, false));
  config.table_parity_expected = -1;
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

}  // namespace

// SCENARIOS
bool make_config(const std::string &test, int seed, int count, Config &config, std::vector<Packet> &packets,
                 std::string &reason) {
  Rng rng(static_cast<uint64_t>(seed) * 1000003 + test.size());
  if (!load_graph(config, 0, ppu::fixed_graph(), reason)) return false;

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
    return true;
  }
  if (test == "errors") {
    if (!error_tables(config, reason)) return false;
    error_packets(packets, count > 0 ? count : 300, rng);
    return true;
  }
  if (test == "cfg") {
    line64_packets(packets, count > 0 ? count : 200, rng);
    return true;
  }
  if (test == "reset") {
    line64_packets(packets, count > 0 ? count : 1200, rng);
    return true;
  }
  reason = "no scenario named " + test;
  return false;
}

// Staging image of a loaded entry, as a readback returns it
uint32_t entry_image_word(const Config &config, int stage, int index, int word) {
  ppu::Words image = ppu::staging_image(config.tables[0].entry[stage][index]);
  return word < static_cast<int>(image.size()) ? image[word] : 0;
}

bool entry_valid(const Config &config, int stage, int index) { return config.tables[0].entry[stage][index].valid; }

const WriteList &config_writes(const Config &config, int which) { return config.lists[which]; }

// MODEL
void model_parse(const Config &config, int graph, const Packet &packet, Phv &out) {
  int wlen = static_cast<int>(std::min<size_t>(packet.bytes.size(), WINDOW_BYTES));
  uint8_t window[WINDOW_BYTES] = {0};
  std::copy(packet.bytes.begin(), packet.bytes.begin() + wlen, window);
  ppu::ParseOut result;
  ppu::model_parse(config.tables[graph], window, wlen, packet.bytes.size() > WINDOW_BYTES, result);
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

bool model_deparse(const Config &config, int graph, const Packet &packet, const Phv &rtn, Packet &result) {
  uint32_t words[META_WORDS];
  meta_pack(rtn.meta, words);
  ppu::Meta meta = ppu::unpack_meta(words);
  ppu::DeparseOut out;
  ppu::model_deparse(config.graph[graph].deparse, true, rtn.data, meta, packet.bytes, out);
  result.egress = out.bytes;
  result.egress_known = out.known;
  result.egress_header = out.header_len;
  result.egress_port = static_cast<uint8_t>(out.port);
  result.egress_err = packet.err;
  result.dp_error = out.status == ppu::kCapacity || out.status == ppu::kNoProgram;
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
void choose_edit(const Config &config, Rng &rng, Packet &packet, const Phv &phv) {
  Edit &edit = packet.edit;
  edit = Edit();
  if (config.port_percent && rng.chance(config.port_percent)) edit.egr_port = static_cast<int>(rng.below(256));
  if (config.drop_percent && rng.chance(config.drop_percent)) edit.drop = true;
  if (phv.meta.err_code != 0) return;
  if (config.vlan_pop_percent && (phv.meta.hv & (1ull << ppu::kHvVlan)) && rng.chance(config.vlan_pop_percent))
    edit.hv_clear |= 1ull << ppu::kHvVlan;
  const ppu::HeaderInfo *ipv4 = find_header(config.graph[packet.graph], "ipv4");
  if (ipv4 && config.ttl_percent && (phv.meta.hv & (1ull << ipv4->hv_idx)) && rng.chance(config.ttl_percent)) {
    int at = ipv4->phv_byte[8];
    if (at >= 0) edit.bytes.push_back({at, static_cast<uint8_t>(phv.data[at] - 1)});
  }
}

}  // namespace tb
