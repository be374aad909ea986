#include "ppu_dpi.h"

#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "ppu_graph.h"
#include "ppu_model.h"
#include "ppu_util.h"
#include "../../sw/ppu_regs.h"

namespace {

using namespace ppu;

struct Context {
  bool have_graph = false;
  Graph graph;
  Tables tables;
  bool deparse_loaded = false;
  std::vector<RegWrite> writes;
  std::vector<std::vector<uint8_t>> packets;
  std::vector<Dissection> dissections;   // by packet index, empty when none
  DeparseOut last;
};

Context &context() {
  static Context c;
  return c;
}

void say(const std::string &line) {
  std::printf("ppu_model: %s\n", line.c_str());
  std::fflush(stdout);
}

bool valid_packet(int idx) { return idx >= 0 && idx < static_cast<int>(context().packets.size()); }

void window_of(const std::vector<uint8_t> &packet, uint8_t *window, int &wlen, bool &trunc) {
  std::memset(window, 0, kWindowBytes);
  wlen = static_cast<int>(std::min<size_t>(packet.size(), kWindowBytes));
  trunc = packet.size() > kWindowBytes;
  std::memcpy(window, packet.data(), static_cast<size_t>(wlen));
}

int parse_to(const uint8_t *window, int wlen, bool trunc, int id, int port, long long ts, uint32_t *phv,
             uint32_t *meta) {
  ParseOut out;
  model_parse(context().tables, window, wlen, trunc, out);
  out.meta.id = static_cast<uint32_t>(id) & 0xFFFF;
  out.meta.port = static_cast<uint32_t>(port) & 0xFF;
  out.meta.ts = static_cast<uint64_t>(ts);
  put_bytes(phv, out.phv, kPhvBytes);
  pack_meta(out.meta, meta);
  return static_cast<int>(out.meta.err_code);
}

}  // namespace

extern "C" {

// GRAPH AND LOADER

int ppu_graph_select(int graph) {
  Context &c = context();
  if (graph < 0 || graph > 3) {
    say("graph " + std::to_string(graph) + " is not defined");
    return -1;
  }
  c.graph = graph == 0 ? fixed_graph() : graph == 1 ? tunnel_graph() : graph == 2 ? tunnel_mark_graph() : ptp_graph();
  std::string why = build_tables(c.graph, c.tables);
  if (!why.empty()) {
    say("graph " + c.graph.name + " does not load: " + why);
    c.have_graph = false;
    return -1;
  }
  c.have_graph = true;
  return 0;
}

int ppu_load_parser(int clear_unused) {
  Context &c = context();
  c.writes = parser_writes(c.tables, clear_unused != 0);
  return static_cast<int>(c.writes.size());
}

int ppu_load_deparser(int bank) {
  Context &c = context();
  std::string why;
  c.writes = deparser_writes(c.graph.deparse, bank, why);
  if (!why.empty()) {
    say("deparse program does not route: " + why);
    return -1;
  }
  c.deparse_loaded = true;
  return static_cast<int>(c.writes.size());
}

int ppu_load_entry(int stage, int index) {
  Context &c = context();
  if (stage < 0 || stage >= kStages || index < 0 || index >= kEntries) return -1;
  c.writes = entry_writes(c.tables, stage, index);
  return static_cast<int>(c.writes.size());
}

int ppu_load_addr(int i) {
  const Context &c = context();
  return (i >= 0 && i < static_cast<int>(c.writes.size())) ? static_cast<int>(c.writes[i].addr) : -1;
}

int ppu_load_data(int i) {
  const Context &c = context();
  return (i >= 0 && i < static_cast<int>(c.writes.size())) ? static_cast<int>(c.writes[i].data) : 0;
}

int ppu_entry_valid(int stage, int index) {
  if (stage < 0 || stage >= kStages || index < 0 || index >= kEntries) return 0;
  return context().tables.entry[stage][index].valid ? 1 : 0;
}

int ppu_entry_word(int stage, int index, int word) {
  if (stage < 0 || stage >= kStages || index < 0 || index >= kEntries || word < 0 || word > 26) return 0;
  return static_cast<int>(staging_image(context().tables.entry[stage][index])[word]);
}

int ppu_start_word(int word) {
  const Tables &t = context().tables;
  if (word < 0 || word > 8) return 0;
  return static_cast<int>(start_image(t.start_state, t.start_kctl)[word]);
}

void ppu_entry_bad_parity(int stage, int index, int parts) {
  if (stage < 0 || stage >= kStages || index < 0 || index >= kEntries) return;
  Entry &e = context().tables.entry[stage][index];
  e.bad_tcam = parts & PPU_PARTS_TCAM;
  e.bad_short = parts & PPU_PARTS_SACT;
  e.bad_wide = parts & PPU_PARTS_WACT;
}

void ppu_deparse_loaded(int loaded) { context().deparse_loaded = loaded != 0; }

// PACKETS

int ppu_pkt_read(const char *path) {
  Context &c = context();
  int first = static_cast<int>(c.packets.size());
  std::vector<std::string> kinds;
  if (!read_packets(path, c.packets, kinds)) {
    say(std::string("cannot read packets from ") + path);
    return -1;
  }
  return first;
}

int ppu_pkt_count(void) { return static_cast<int>(context().packets.size()); }

int ppu_pkt_new(int len) {
  Context &c = context();
  c.packets.emplace_back(static_cast<size_t>(std::max(len, 0)), 0);
  return static_cast<int>(c.packets.size()) - 1;
}

int ppu_pkt_len(int idx) { return valid_packet(idx) ? static_cast<int>(context().packets[idx].size()) : -1; }

void ppu_pkt_segment(int idx, int seg, uint32_t *data) {
  uint8_t bytes[64] = {};
  if (valid_packet(idx)) {
    const std::vector<uint8_t> &p = context().packets[idx];
    for (int b = 0; b < 64; b++) {
      size_t at = static_cast<size_t>(seg) * 64 + b;
      if (at < p.size()) bytes[b] = p[at];
    }
  }
  put_bytes(data, bytes, 64);
}

void ppu_pkt_put_segment(int idx, int seg, const uint32_t *data) {
  if (!valid_packet(idx)) return;
  std::vector<uint8_t> &p = context().packets[idx];
  uint8_t bytes[64];
  get_bytes(data, bytes, 64);
  for (int b = 0; b < 64; b++) {
    size_t at = static_cast<size_t>(seg) * 64 + b;
    if (at < p.size()) p[at] = bytes[b];
  }
}

void ppu_pkt_window(int idx, uint32_t *win) {
  uint8_t window[kWindowBytes];
  int wlen = 0;
  bool trunc = false;
  if (valid_packet(idx)) window_of(context().packets[idx], window, wlen, trunc);
  else std::memset(window, 0, sizeof(window));
  put_bytes(win, window, kWindowBytes);
}

// MODEL

int ppu_model_parse(const uint32_t *win, int wlen, int trunc, int id, int port, long long ts, uint32_t *phv,
                    uint32_t *meta) {
  uint8_t window[kWindowBytes];
  get_bytes(win, window, kWindowBytes);
  return parse_to(window, std::max(0, std::min(wlen, kWindowBytes)), trunc != 0, id, port, ts, phv, meta);
}

int ppu_model_parse_pkt(int idx, int id, int port, long long ts, uint32_t *phv, uint32_t *meta) {
  if (!valid_packet(idx)) return -1;
  uint8_t window[kWindowBytes];
  int wlen = 0;
  bool trunc = false;
  window_of(context().packets[idx], window, wlen, trunc);
  return parse_to(window, wlen, trunc, id, port, ts, phv, meta);
}

int ppu_model_deparse(const uint32_t *phv, const uint32_t *meta, int idx) {
  Context &c = context();
  if (!valid_packet(idx)) return -1;
  uint8_t bytes[kPhvBytes];
  get_bytes(phv, bytes, kPhvBytes);
  model_deparse(c.graph.deparse, c.deparse_loaded, bytes, unpack_meta(meta), c.packets[idx], c.last);
  return c.last.status;
}

int ppu_dp_len(void) { return static_cast<int>(context().last.bytes.size()); }

int ppu_dp_port(void) { return static_cast<int>(context().last.port); }

void ppu_dp_segment(int seg, uint32_t *data, uint32_t *known) {
  const DeparseOut &d = context().last;
  uint8_t bytes[64] = {};
  uint64_t mask = 0;
  for (int b = 0; b < 64; b++) {
    size_t at = static_cast<size_t>(seg) * 64 + b;
    if (at >= d.bytes.size()) continue;
    bytes[b] = d.bytes[at];
    if (d.known[at]) mask |= 1ull << b;
  }
  put_bytes(data, bytes, 64);
  known[0] = static_cast<uint32_t>(mask);
  known[1] = static_cast<uint32_t>(mask >> 32);
}

// CHECKS

int ppu_meta_compare(const uint32_t *got, const uint32_t *want) {
  struct Field {
    const char *name;
    int lsb;
    int width;
  };
  static const Field fields[] = {
      {"id", 0, 16},          {"port", 16, 8},        {"ts", 24, 64},          {"wlen", 88, 9},
      {"trunc", 97, 1},       {"err_code", 98, 3},    {"err_flags", 101, 5},   {"stop_stage", 106, 4},
      {"hv", 110, 64},        {"hv_parse", 174, 64},  {"pay_off", 238, 9},     {"l4len0", 247, 16},
      {"l4len1", 263, 16},    {"csum_valid", 279, 4}, {"sum0", 283, 16},       {"sum1", 299, 16},
      {"sum2", 315, 16},      {"sum3", 331, 16},      {"egr_port", 347, 8},    {"drop", 355, 1},
      {"bank", 356, 1},       {"ptp", 357, 1},
      {"int_md", 358, 1},
  };
  int diffs = 0;
  for (const Field &f : fields) {
    uint64_t g = get_bits(got, f.lsb, f.width);
    uint64_t w = get_bits(want, f.lsb, f.width);
    if (g == w) continue;
    char line[128];
    std::snprintf(line, sizeof(line), "meta %s got %llx want %llx", f.name, static_cast<unsigned long long>(g),
                  static_cast<unsigned long long>(w));
    say(line);
    diffs++;
  }
  return diffs;
}

int ppu_phv_compare(const uint32_t *got, const uint32_t *want) {
  uint8_t g[kPhvBytes], w[kPhvBytes];
  get_bytes(got, g, kPhvBytes);
  get_bytes(want, w, kPhvBytes);
  int diffs = 0;
  for (int b = 0; b < kPhvBytes; b++) {
    if (g[b] == w[b]) continue;
    if (diffs < 16) {
      char line[96];
      std::snprintf(line, sizeof(line), "phv byte %d (slice %d byte %d) got %02x want %02x", b, b / 32, b % 32, g[b],
                    w[b]);
      say(line);
    }
    diffs++;
  }
  if (diffs > 16) say(std::to_string(diffs) + " phv bytes differ in all");
  return diffs;
}

int ppu_dissect_read(const char *path, int first) {
  Context &c = context();
  std::vector<Dissection> read;
  if (first < 0 || !read_dissections(path, read)) {
    say(std::string("cannot read dissections from ") + path);
    return -1;
  }
  size_t need = static_cast<size_t>(first) + read.size();
  if (c.dissections.size() < need) c.dissections.resize(need);
  for (size_t i = 0; i < read.size(); i++) c.dissections[first + i] = read[i];
  return static_cast<int>(read.size());
}

int ppu_dissect_check(int idx, const uint32_t *phv, const uint32_t *meta) {
  Context &c = context();
  if (idx < 0 || idx >= static_cast<int>(c.dissections.size()) || c.dissections[idx].empty()) {
    say("no dissection for packet " + std::to_string(idx));
    return 1;
  }
  uint8_t bytes[kPhvBytes];
  get_bytes(phv, bytes, kPhvBytes);
  std::vector<std::string> report;
  int n = check_dissection(c.graph, c.dissections[idx], bytes, unpack_meta(meta), report);
  for (const std::string &line : report) say("packet " + std::to_string(idx) + " " + line);
  return n;
}

}  // extern "C"
