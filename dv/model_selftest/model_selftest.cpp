#include <algorithm>
#include <cctype>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "ppu_bank.h"
#include "ppu_graph.h"
#include "ppu_model.h"
#include "ppu_net.h"
#include "ppu_util.h"

using namespace ppu;

namespace {

int failures_seen = 0;

void fail(const std::string &what) {
  if (failures_seen < 40) std::printf("selftest mismatch: %s\n", what.c_str());
  failures_seen++;
}

std::string hex(uint64_t v) {
  char text[24];
  std::snprintf(text, sizeof(text), "%llx", static_cast<unsigned long long>(v));
  return text;
}

void expect(bool ok, const std::string &what) {
  if (!ok) fail(what);
}

void expect_eq(uint64_t got, uint64_t want, const std::string &what) {
  if (got != want) fail(what + " got " + hex(got) + " want " + hex(want));
}

// FIELD DECODE
// Field positions are typed here rather than taken from the register
// header, so the header's layout is checked as well.

uint32_t key_from_words(const uint32_t *w, int lsb, const uint8_t *la) {
  uint64_t key_in = 0;
  for (int k = 0; k < 8; k++) {
    int sel = static_cast<int>(get_bits(w, lsb + 6 * k, 6));
    if (get_bits(w, lsb + 48 + k, 1)) key_in |= static_cast<uint64_t>(la[sel]) << (8 * k);
  }
  Bits control(192);
  for (int i = 0; i < 192; i++) control[i] = static_cast<uint8_t>(get_bits(w, lsb + 56 + i, 1));
  std::vector<int> out = net_eval(key_ibfly_shape(), control);
  uint32_t key = 0;
  for (int j = 0; j < 32; j++) key |= static_cast<uint32_t>((key_in >> out[j]) & 1) << j;
  return key;
}

uint32_t key_from_model(const KeyControl &k, const uint8_t *la) {
  uint64_t key_in = 0, select = 0;
  for (size_t i = 0; i < k.bytes.size(); i++) {
    key_in |= static_cast<uint64_t>(la[k.bytes[i].byte]) << (8 * i);
    select |= static_cast<uint64_t>(k.bytes[i].mask) << (8 * i);
  }
  return static_cast<uint32_t>(pext64(key_in, select));
}

void check_kctl_words(const uint32_t *w, int lsb, const KeyControl &k, Rng &rng, const std::string &where) {
  int bits = k.key_bits();
  uint32_t low = bits >= 32 ? ~0u : ((1u << bits) - 1);
  for (int trial = 0; trial < 8; trial++) {
    uint8_t la[64];
    for (uint8_t &b : la) b = static_cast<uint8_t>(rng.next());
    uint32_t hw = key_from_words(w, lsb, la) & low;
    expect_eq(hw, key_from_model(k, la) & low, where + " key");
  }
  expect_eq(get_bits(w, lsb + 248, 6), static_cast<uint64_t>(k.len_byte), where + " len_byte");
  expect_eq(get_bits(w, lsb + 254, 3), static_cast<uint64_t>(k.len_shift), where + " len_shift");
  expect_eq(get_bits(w, lsb + 257, 4), static_cast<uint64_t>(k.len_width), where + " len_width");
}

void check_entry_image(const Entry &e, const Words &img, Rng &rng, const std::string &where) {
  const uint32_t *w = img.data();
  uint64_t mask = get_bits(w, 40, 40);
  uint64_t value = get_bits(w, 0, 40);
  expect_eq(mask, (0xFFull << 32) | e.key_mask, where + " tcam mask");
  expect_eq(value, ((static_cast<uint64_t>(e.state) << 32) | e.key_value) & mask, where + " tcam value");
  expect_eq(get_bits(w, 80, 1), e.valid, where + " valid");

  const Action &a = e.action;
  const uint32_t *s = w + 3;
  expect_eq(get_bits(s, 0, 2), static_cast<uint64_t>(a.len_mode), where + " len_mode");
  expect_eq(get_bits(s, 2, 9), static_cast<uint64_t>(a.len_const), where + " len_const");
  expect_eq(get_bits(s, 11, 1), a.round4, where + " round4");
  expect_eq(get_bits(s, 12, 8), static_cast<uint64_t>(a.next_state), where + " next_state");
  expect_eq(get_bits(s, 20, 1), a.accept, where + " accept");
  expect_eq(get_bits(s, 21, 2), static_cast<uint64_t>(a.stack_op), where + " stack_op");
  expect_eq(get_bits(s, 23, 1), a.mark_en, where + " mark_en");
  expect_eq(get_bits(s, 24, 8), static_cast<uint64_t>(a.mark_const), where + " mark_const");

  const uint32_t *x = w + 4;
  check_kctl_words(x, 0, e.next_kctl, rng, where + " next_kctl");

  // extraction through the network
  Bits control(352);
  for (int i = 0; i < 352; i++) control[i] = static_cast<uint8_t>(get_bits(x, 261 + i, 1));
  std::vector<int> out = net_eval(xtr_benes_shape(), control);
  for (const Move &m : a.moves) expect_eq(static_cast<uint64_t>(out[m.dst]), static_cast<uint64_t>(m.src), where + " benes");
  expect_eq(get_bits(x, 613, 4), static_cast<uint64_t>(a.slice), where + " slice");
  expect_eq(get_bits(x, 617, 32), a.byte_mask(), where + " byte_mask");
  expect_eq(get_bits(x, 649, 2), static_cast<uint64_t>(a.stack_sel), where + " stack_sel");
  expect_eq(get_bits(x, 651, 4), static_cast<uint64_t>(a.stack_stride), where + " stack_stride");
  expect_eq(get_bits(x, 655, 4), static_cast<uint64_t>(a.const_mask), where + " const_mask");
  expect_eq(get_bits(x, 659, 5), static_cast<uint64_t>(a.const_pos), where + " const_pos");
  for (int k = 0; k < 4; k++) expect_eq(get_bits(x, 664 + 8 * k, 8), a.const_val[k], where + " const_val");
  expect_eq(get_bits(x, 696, 1), a.hv_en, where + " hv_en");
  expect_eq(get_bits(x, 697, 6), static_cast<uint64_t>(a.hv_idx), where + " hv_idx");
  expect_eq(get_bits(x, 703, 4), static_cast<uint64_t>(a.csum_kind), where + " csum_kind");
  expect_eq(get_bits(x, 707, 1), a.v4_verify, where + " v4_verify");
}

// FULL CHECKSUMS
// Written the textbook way over a whole packet, for comparison with the
// incremental rules of the model.

struct Offsets {
  int tags = 0;
  int ip = -1;
  bool v6 = false;
  int l4 = -1;
  int proto = -1;
  int l4_len = 0;      // from the IP header
  int header_end = 0;  // expected payload offset
};

Offsets locate(const std::vector<uint8_t> &p) {
  Offsets o;
  int at = 12;
  int type = p[at] << 8 | p[at + 1];
  while ((type == 0x8100 || type == 0x88A8) && o.tags < 2) {
    o.tags++;
    at += 4;
    type = p[at] << 8 | p[at + 1];
  }
  o.header_end = at + 2;
  if (type == 0x0800) {
    o.ip = at + 2;
    int ihl = p[o.ip] & 15;
    o.proto = p[o.ip + 9];
    o.l4 = o.ip + 4 * ihl;
    o.l4_len = (p[o.ip + 2] << 8 | p[o.ip + 3]) - 4 * ihl;
    o.header_end = o.l4;
  } else if (type == 0x86DD) {
    o.ip = at + 2;
    o.v6 = true;
    o.proto = p[o.ip + 6];
    o.l4 = o.ip + 40;
    o.l4_len = p[o.ip + 4] << 8 | p[o.ip + 5];
    o.header_end = o.l4;
  }
  if (o.proto == 6) o.header_end = o.l4 + 4 * (p[o.l4 + 12] >> 4);
  if (o.proto == 17) o.header_end = o.l4 + 8;
  return o;
}

uint16_t l4_checksum(const std::vector<uint8_t> &p, const Offsets &o) {
  uint64_t total = o.v6 ? word_sum(p.data(), o.ip + 8, o.ip + 40) : word_sum(p.data(), o.ip + 12, o.ip + 20);
  total += static_cast<uint64_t>(o.proto) + static_cast<uint64_t>(o.l4_len);
  int at = o.l4 + (o.proto == 17 ? 6 : 16);
  total += word_sum(p.data(), o.l4, o.l4 + o.l4_len);
  total -= static_cast<uint64_t>(p[at] << 8 | p[at + 1]);
  uint16_t c = inv16(fold(total));
  return (o.proto == 17 && c == 0) ? 0xFFFF : c;
}

bool l4_ok(const std::vector<uint8_t> &p, const Offsets &o) {
  int at = o.l4 + (o.proto == 17 ? 6 : 16);
  return (p[at] << 8 | p[at + 1]) == l4_checksum(p, o);
}

bool same_mod(uint16_t a, uint16_t b) { return a % 65535 == b % 65535; }

// RUN HELPERS

struct Run {
  ParseOut parsed;
  DeparseOut sent;
};

void parse_packet(const Tables &t, const std::vector<uint8_t> &p, ParseOut &out) {
  uint8_t window[kWindowBytes] = {};
  int wlen = static_cast<int>(std::min<size_t>(p.size(), kWindowBytes));
  std::memcpy(window, p.data(), static_cast<size_t>(wlen));
  model_parse(t, window, wlen, p.size() > kWindowBytes, out);
}

// A hand-made Ethernet, IPv4, UDP packet with good checksums.
std::vector<uint8_t> udp_packet(int payload, uint16_t sport) {
  std::vector<uint8_t> p(14 + 20 + 8 + static_cast<size_t>(payload), 0);
  const uint8_t eth[14] = {0x02, 0, 0, 0, 0, 1, 0x02, 0, 0, 0, 0, 2, 0x08, 0x00};
  std::memcpy(p.data(), eth, 14);
  uint8_t *ip = &p[14];
  int total = 28 + payload;
  const uint8_t hdr[20] = {0x45, 0, static_cast<uint8_t>(total >> 8), static_cast<uint8_t>(total), 0x12, 0x34, 0x40, 0,
                           0x40, 17, 0, 0, 10, 0, 0, 1, 10, 0, 0, 2};
  std::memcpy(ip, hdr, 20);
  uint16_t hc = inv16(fold(word_sum(ip, 0, 20)));
  ip[10] = static_cast<uint8_t>(hc >> 8);
  ip[11] = static_cast<uint8_t>(hc);
  uint8_t *udp = &p[34];
  udp[0] = static_cast<uint8_t>(sport >> 8);
  udp[1] = static_cast<uint8_t>(sport);
  udp[2] = 0x13;
  udp[3] = 0x88;
  udp[4] = static_cast<uint8_t>((8 + payload) >> 8);
  udp[5] = static_cast<uint8_t>(8 + payload);
  for (int i = 0; i < payload; i++) udp[8 + i] = static_cast<uint8_t>(0x31 * i + 7);
  Offsets o = locate(p);
  uint16_t c = l4_checksum(p, o);
  udp[6] = static_cast<uint8_t>(c >> 8);
  udp[7] = static_cast<uint8_t>(c);
  return p;
}

const HeaderInfo &header_named(const Graph &g, const std::string &name) {
  for (const HeaderInfo &h : g.headers)
    if (h.name == name) return h;
  return g.headers.front();
}

// Expected parse error from the generator's kind label
uint32_t expected_error(const std::string &kind) {
  if (kind.find("badsum") != std::string::npos) return kErrCsum;
  size_t at = kind.rfind("_e");
  if (at != std::string::npos && at + 3 == kind.size() && std::isdigit(static_cast<unsigned char>(kind[at + 2])))
    return static_cast<uint32_t>(kind[at + 2] - '0');
  return kErrNone;
}

// Offset of element e of a header in the packet, from the dissection
int header_offset(const Graph &g, const Dissection &layers, const HeaderInfo &h, int e) {
  int level = 0;
  int seen = 0;
  for (const Layer &layer : layers) {
    if (layer.name == h.layer && level == h.level && seen++ == e) return layer.offset;
    if (std::find(g.tunnel_layers.begin(), g.tunnel_layers.end(), layer.name) != g.tunnel_layers.end()) level = 1;
  }
  return -1;
}

// Every IPv4 header and every TCP or UDP checksum of a packet, by the
// layer offsets of its dissection. Returns the checksum byte positions.
std::vector<int> verify_checksums(const std::vector<uint8_t> &p, const Dissection &layers, bool &ok,
                                  std::string &why) {
  std::vector<int> positions;
  int ip = -1;
  bool v6 = false;
  ok = true;
  for (const Layer &layer : layers) {
    int at = layer.offset;
    if (at < 0) continue;
    if (layer.name == "IP" || layer.name == "IPv6") {
      ip = at;
      v6 = layer.name == "IPv6";
      if (!v6) {
        positions.push_back(at + 10);
        if (!ipv4_header_ok(&p[at], 4 * (p[at] & 15))) {
          ok = false;
          why = "IPv4 header at " + std::to_string(at);
        }
      }
    } else if ((layer.name == "TCP" || layer.name == "UDP") && ip >= 0) {
      Offsets o;
      o.ip = ip;
      o.v6 = v6;
      o.l4 = at;
      o.proto = layer.name == "TCP" ? 6 : 17;
      int end = v6 ? ip + 40 + (p[ip + 4] << 8 | p[ip + 5]) : ip + (p[ip + 2] << 8 | p[ip + 3]);
      o.l4_len = end - at;
      int word = at + (o.proto == 17 ? 6 : 16);
      positions.push_back(word);
      bool zero_udp = o.proto == 17 && p[word] == 0 && p[word + 1] == 0;
      if (!zero_udp && !l4_ok(p, o)) {
        ok = false;
        why = layer.name + " at " + std::to_string(at);
      }
    }
  }
  return positions;
}

}  // namespace

extern "C" {

int ppu_selftest_net(int seed, int count) { return net_selftest(static_cast<uint32_t>(seed), count); }

// LOADER

int ppu_selftest_loader(int seed) {
  failures_seen = 0;
  Rng rng(static_cast<uint32_t>(seed));
  Graph g = fixed_graph();
  Tables t;
  std::string why = build_tables(g, t);
  expect(why.empty(), "fixed graph does not load: " + why);

  // every entry image decodes to the entry
  int used = 0;
  for (int s = 0; s < kStages; s++)
    for (int i = 0; i < kEntries; i++) {
      if (!t.entry[s][i].valid) continue;
      used++;
      check_entry_image(t.entry[s][i], staging_image(t.entry[s][i]), rng,
                        "stage " + std::to_string(s) + " entry " + std::to_string(i));
    }
  expect(used > 12, "fixed graph placed only " + std::to_string(used) + " entries");

  // random key controls and extractions
  for (int n = 0; n < 300; n++) {
    Entry e;
    e.valid = true;
    e.state = static_cast<int>(rng.below(256));
    int budget = 32;
    int bytes = static_cast<int>(rng.below(9));
    for (int k = 0; k < bytes && budget > 0; k++) {
      uint8_t m = static_cast<uint8_t>(rng.next());
      while (__builtin_popcount(m) > budget) m &= static_cast<uint8_t>(m - 1);
      budget -= __builtin_popcount(m);
      e.next_kctl.bytes.push_back({static_cast<int>(rng.below(64)), m});
    }
    e.next_kctl.len_byte = static_cast<int>(rng.below(64));
    e.next_kctl.len_shift = static_cast<int>(rng.below(8));
    e.next_kctl.len_width = static_cast<int>(rng.below(9));
    int bits = e.next_kctl.key_bits();
    e.key_mask = static_cast<uint32_t>(rng.next()) & (bits >= 32 ? ~0u : ((1u << bits) - 1));
    e.key_value = static_cast<uint32_t>(rng.next()) & e.key_mask;
    Action &a = e.action;
    a.len_mode = static_cast<int>(rng.below(4));
    a.len_const = static_cast<int>(rng.below(512));
    a.round4 = rng.chance(50);
    a.next_state = static_cast<int>(rng.below(256));
    a.accept = rng.chance(50);
    a.stack_op = static_cast<int>(rng.below(3));
    a.mark_en = rng.chance(50);
    a.mark_const = static_cast<int>(rng.below(256));
    a.slice = static_cast<int>(rng.below(16));
    std::vector<int> src(64), dst(32);
    for (int i = 0; i < 64; i++) src[i] = i;
    for (int i = 0; i < 32; i++) dst[i] = i;
    for (int i = 63; i > 0; i--) std::swap(src[i], src[rng.below(i + 1)]);
    for (int i = 31; i > 0; i--) std::swap(dst[i], dst[rng.below(i + 1)]);
    int moves = static_cast<int>(rng.below(17));
    for (int i = 0; i < moves; i++) a.moves.push_back({src[i], dst[i]});
    a.stack_sel = static_cast<int>(rng.below(3));
    a.stack_stride = static_cast<int>(rng.below(16));
    a.hv_en = rng.chance(50);
    a.hv_idx = static_cast<int>(rng.below(64));
    a.csum_kind = static_cast<int>(rng.below(9));
    a.v4_verify = rng.chance(50);
    check_entry_image(e, staging_image(e), rng, "random entry " + std::to_string(n));
  }

  // start entry
  Words start = start_image(t.start_state, t.start_kctl);
  expect_eq(get_bits(start.data(), 0, 8), static_cast<uint64_t>(t.start_state), "start state");
  check_kctl_words(start.data(), 8, t.start_kctl, rng, "start kctl");

  // the write list rebuilds every entry in the staging buffer
  std::vector<RegWrite> writes = parser_writes(t, false);
  uint32_t staging[64] = {};
  int entry_cmds = 0, start_cmds = 0, limit_cmds = 0;
  for (const RegWrite &w : writes) {
    if (w.addr >= 0x100 && w.addr <= 0x1FC) {
      staging[(w.addr - 0x100) / 4] = w.data;
      continue;
    }
    if (w.addr != 0x20) {
      fail("parser write to " + hex(w.addr));
      continue;
    }
    int op = w.data & 3, table = (w.data >> 2) & 3, parts = (w.data >> 4) & 7;
    int stage = (w.data >> 8) & 15, index = (w.data >> 16) & 31;
    expect_eq(static_cast<uint64_t>(op), 1, "cmd op");
    expect_eq((w.data >> 7) & 1, 0, "cmd bad_par");
    if (table == 0) {
      entry_cmds++;
      expect_eq(static_cast<uint64_t>(parts), 7, "cmd parts");
      Words image = staging_image(t.entry[stage][index]);
      for (int k = 0; k < 27; k++)
        expect_eq(staging[k], image[k], "staged word " + std::to_string(k) + " of entry " + std::to_string(index));
    } else if (table == 1) {
      start_cmds++;
      for (int k = 0; k < 9; k++) expect_eq(staging[k], start[k], "staged start word");
    } else if (table == 2) {
      limit_cmds++;
      expect_eq(staging[0] & 0xFF, static_cast<uint64_t>(g.vlan_limit | g.mpls_limit << 4), "staged limits");
    }
  }
  expect_eq(static_cast<uint64_t>(entry_cmds), static_cast<uint64_t>(used), "entry commits");
  expect_eq(static_cast<uint64_t>(start_cmds), 1, "start commits");
  expect_eq(static_cast<uint64_t>(limit_cmds), 12, "limit commits");

  // deparse bank
  std::string reason;
  writes = deparser_writes(g.deparse, 1, reason);
  expect(reason.empty(), "deparse program does not route: " + reason);
  expect_eq(writes.size(), 201, "deparse writes");
  if (writes.size() == 201) {
    uint32_t bank[200];
    for (int k = 0; k < 200; k++) {
      expect_eq(writes[k].addr, 0x1800u + 4u * static_cast<uint32_t>(k), "bank address");
      bank[k] = writes[k].data;
    }
    expect_eq(writes[200].addr, 0x14, "switch address");
    expect_eq(writes[200].data, 1, "switch data");
    Bits control(4352);
    for (int i = 0; i < 4352; i++) control[i] = static_cast<uint8_t>(get_bits(bank, i, 1));
    std::vector<int> out = net_eval(dprs_benes_shape(), control);
    for (int j = 0; j < 512; j++)
      if (g.deparse.template_source[j] >= 0)
        expect_eq(static_cast<uint64_t>(out[j]), static_cast<uint64_t>(g.deparse.template_source[j]),
                  "template byte " + std::to_string(j));
    for (size_t k = 0; k < 32; k++) {
      const uint32_t *sw = bank + 136 + 2 * k;
      DeparseSlot s = k < g.deparse.slots.size() ? g.deparse.slots[k] : DeparseSlot();
      std::string where = "slot " + std::to_string(k);
      expect_eq(get_bits(sw, 0, 1), s.en, where + " en");
      expect_eq(get_bits(sw, 1, 6), static_cast<uint64_t>(s.hv_idx), where + " hv_idx");
      expect_eq(get_bits(sw, 7, 9), static_cast<uint64_t>(s.pos), where + " pos");
      expect_eq(get_bits(sw, 16, 9), static_cast<uint64_t>(s.cap), where + " cap");
      expect_eq(get_bits(sw, 25, 2), static_cast<uint64_t>(s.len_mode), where + " len_mode");
      expect_eq(get_bits(sw, 27, 9), static_cast<uint64_t>(s.len_byte), where + " len_byte");
      expect_eq(get_bits(sw, 36, 3), static_cast<uint64_t>(s.len_shift), where + " len_shift");
      expect_eq(get_bits(sw, 39, 4), static_cast<uint64_t>(s.len_width), where + " len_width");
      expect_eq(get_bits(sw, 43, 9), static_cast<uint64_t>(s.len_const), where + " len_const");
      expect_eq(get_bits(sw, 52, 4), static_cast<uint64_t>(s.csum_kind), where + " csum_kind");
    }
  }

  // a graph that cannot load says why
  Graph wide = g;
  wide.states[0].kctl.bytes.assign(5, KeyByte{0, 0xFF});
  expect(!build_tables(wide, t).empty(), "a 40-bit key was accepted");
  return failures_seen;
}

// CHECKSUM RULES

int ppu_selftest_checksum(void) {
  failures_seen = 0;
  expect_eq(fold(0), 0, "fold 0");
  expect_eq(fold(0xFFFF), 0xFFFF, "fold ffff");
  expect_eq(fold(0x10000), 1, "fold 10000");
  expect_eq(fold(0x1FFFE), 0xFFFF, "fold 1fffe");
  expect_eq(fold(0x2FFFD), 0xFFFF, "fold 2fffd");

  // RFC 1071 style header
  const uint8_t header[20] = {0x45, 0x00, 0x00, 0x73, 0x00, 0x00, 0x40, 0x00, 0x40, 0x11,
                              0xb8, 0x61, 0xc0, 0xa8, 0x00, 0x01, 0xc0, 0xa8, 0x00, 0xc7};
  expect(ipv4_header_ok(header, 20), "good IPv4 header fails verify");
  expect_eq(ipv4_residue(header, 20), 0xFFFF, "residue of a good header");
  uint8_t bad[20];
  std::memcpy(bad, header, 20);
  bad[11] ^= 1;
  expect(!ipv4_header_ok(bad, 20), "bad IPv4 header passes verify");

  Graph g = fixed_graph();
  Tables t;
  build_tables(g, t);
  const HeaderInfo &udp = header_named(g, "udp");
  const HeaderInfo &ipv4 = header_named(g, "ipv4");

  // UDP sum that comes out as zero is sent as ffff
  std::vector<uint8_t> p = udp_packet(30, 1000);
  ParseOut parsed;
  parse_packet(t, p, parsed);
  expect_eq(parsed.meta.err_code, 0, "udp packet err_code");
  expect_eq(parsed.meta.csum_valid, 0x5, "udp packet csum valid");
  int zero_port = -1;
  for (int port = 0; port < 65536 && zero_port < 0; port++) {
    std::vector<uint8_t> q = p;
    q[34] = static_cast<uint8_t>(port >> 8);
    q[35] = static_cast<uint8_t>(port);
    Offsets o = locate(q);
    uint64_t total = word_sum(q.data(), o.ip + 12, o.ip + 20) + 17 + o.l4_len + word_sum(q.data(), o.l4, o.l4 + o.l4_len) -
                     (q[40] << 8 | q[41]);
    if (inv16(fold(total)) == 0) zero_port = port;
  }
  expect(zero_port >= 0, "no port gives a zero UDP sum");
  if (zero_port >= 0) {
    uint8_t phv[kPhvBytes];
    std::memcpy(phv, parsed.phv, kPhvBytes);
    phv[udp.phv_byte[0]] = static_cast<uint8_t>(zero_port >> 8);
    phv[udp.phv_byte[1]] = static_cast<uint8_t>(zero_port);
    DeparseOut sent;
    model_deparse(g.deparse, true, phv, parsed.meta, p, sent);
    expect_eq(sent.status, kSent, "zero sum status");
    expect_eq(static_cast<uint64_t>(sent.bytes[40] << 8 | sent.bytes[41]), 0xFFFF, "UDP zero sum sent as ffff");
  }

  // odd payload offset: UDP takes one payload byte into its header
  Graph odd = g;
  for (State &s : odd.states) {
    if (s.name != "udp") continue;
    Action &a = s.transitions[0].action;
    a.moves.push_back({8, 12});
    a.len_const = 9;
  }
  DeparseSlot &slot = odd.deparse.slots.back();
  slot.cap = 9;
  slot.len_const = 9;
  odd.deparse.template_source[slot.pos + 8] = 13 * kSliceBytes + 12;
  Tables odd_tables;
  expect(build_tables(odd, odd_tables).empty(), "odd graph does not load");
  for (int payload : {18, 19, 20, 37, 300}) {
    std::vector<uint8_t> q = udp_packet(payload, 4242);
    ParseOut out;
    parse_packet(odd_tables, q, out);
    int h = 34 + 9;
    std::string where = "odd offset, payload " + std::to_string(payload);
    expect_eq(out.meta.pay_off, static_cast<uint64_t>(h), where + " pay_off");
    expect_eq(out.meta.l4len[0], q.size() - static_cast<size_t>(h), where + " l4len");
    expect(same_mod(out.meta.sum[2], fold(word_sum(q.data(), h, static_cast<int>(q.size())))), where + " body sum");
    DeparseOut sent;
    model_deparse(odd.deparse, true, out.phv, out.meta, q, sent);
    expect(sent.bytes == q, where + " egress differs from ingress");
    uint8_t phv[kPhvBytes];
    std::memcpy(phv, out.phv, kPhvBytes);
    phv[udp.phv_byte[2]] ^= 0x5A;
    phv[ipv4.phv_byte[8]] -= 1;
    model_deparse(odd.deparse, true, phv, out.meta, q, sent);
    Offsets o = locate(sent.bytes);
    expect(ipv4_header_ok(&sent.bytes[14], 20), where + " edited IPv4 sum");
    expect(l4_ok(sent.bytes, o), where + " edited UDP sum");
  }
  return failures_seen;
}

// PARSE ERRORS AND DEPARSE CASES

int ppu_selftest_errors(void) {
  failures_seen = 0;
  Graph g = fixed_graph();
  Tables t;
  build_tables(g, t);
  std::vector<uint8_t> p = udp_packet(40, 7);
  ParseOut out;

  // clean parse
  parse_packet(t, p, out);
  expect_eq(out.meta.err_code, 0, "clean err_code");
  expect_eq(out.meta.stop_stage, 3, "clean stop_stage");
  expect_eq(out.meta.pay_off, 42, "clean pay_off");
  expect_eq(out.meta.hv, (1u << kHvEthernet) | (1u << kHvIpv4) | (1u << kHvUdp), "clean hv");
  expect_eq(out.meta.hv_parse, out.meta.hv, "clean hv_parse");

  // three tags against a limit of two
  std::vector<uint8_t> tagged(p.begin(), p.begin() + 12);
  for (int k = 0; k < 3; k++) {
    const uint8_t tag[4] = {0x81, 0x00, 0x00, static_cast<uint8_t>(k + 1)};
    tagged.insert(tagged.end(), tag, tag + 4);
  }
  tagged.insert(tagged.end(), p.begin() + 12, p.end());
  parse_packet(t, tagged, out);
  expect_eq(out.meta.err_code, kErrDepth, "three tags err_code");
  expect_eq(out.meta.err_flags, 1u << 2, "three tags err_flags");
  expect_eq(out.meta.stop_stage, 3, "three tags stop_stage");
  expect_eq(out.meta.pay_off, 22, "three tags pay_off");
  expect_eq(out.meta.hv, 0x7, "three tags hv");
  expect_eq(out.phv[kSliceBytes + 4 + 1], 1, "tag 0 in the PHV");
  expect_eq(out.phv[kSliceBytes + 8 + 1], 2, "tag 1 in the PHV");

  // window ends inside IPv4: bad checksum first, then overrun
  uint8_t window[kWindowBytes] = {};
  std::memcpy(window, p.data(), 20);
  model_parse(t, window, 20, false, out);
  expect_eq(out.meta.err_code, kErrCsum, "short window err_code");
  expect_eq(out.meta.err_flags, (1u << 4) | (1u << 1), "short window err_flags");
  expect_eq(out.meta.stop_stage, 2, "short window stop_stage");
  expect_eq(out.meta.pay_off, 14, "short window pay_off");
  expect_eq(out.meta.wlen, 20, "short window wlen");

  // no match once the default branch is gone
  Tables cut = t;
  for (Entry &e : cut.entry[0])
    if (e.valid && e.key_mask == 0) e.valid = false;
  std::vector<uint8_t> other = p;
  other[12] = 0x88;
  other[13] = 0xB5;
  parse_packet(cut, other, out);
  expect_eq(out.meta.err_code, kErrNoMatch, "no match err_code");
  expect_eq(out.meta.stop_stage, 0, "no match stop_stage");
  expect_eq(out.meta.pay_off, 0, "no match pay_off");
  expect_eq(out.meta.hv, 0, "no match hv");
  model_parse(cut, other.data(), 12, false, out);
  expect_eq(out.meta.err_code, kErrOverrun, "overrun and no match err_code");
  expect_eq(out.meta.err_flags, 1u << 1, "overrun and no match flag only the overrun");

  // parity: entries above the match do not count, the matched wide action does
  int hit = -1;
  for (int i = 0; i < kEntries; i++)
    if (t.entry[0][i].valid && t.entry[0][i].key_value == 0x0800 && t.entry[0][i].key_mask) hit = i;
  struct Case {
    int index;
    int part;
    uint32_t code;
  };
  const Case cases[] = {{hit + 1, 0, 0}, {hit, 0, kErrParity}, {0, 1, kErrParity}, {hit + 1, 1, 0},
                        {0, 2, 0},       {hit, 2, kErrParity}};
  for (const Case &c : cases) {
    Tables par = t;
    Entry &e = par.entry[0][c.index];
    (c.part == 0 ? e.bad_tcam : c.part == 1 ? e.bad_short : e.bad_wide) = true;
    parse_packet(par, p, out);
    std::string where = "parity at entry " + std::to_string(c.index) + " part " + std::to_string(c.part);
    expect_eq(out.meta.err_code, c.code, where);
    if (c.code) expect_eq(out.meta.pay_off, 0, where + " pay_off");
  }
  Tables par = t;
  par.entry[0][31].bad_tcam = true;
  parse_packet(par, other, out);
  expect_eq(out.meta.err_code, 0, "parity of an unused entry after a match");
  parse_packet(par, tagged, out);
  expect_eq(out.meta.err_code, kErrDepth, "parity of stage 0 while stage 3 stops");

  // twelve stages without an accept
  Graph deep_graph = g;
  deep_graph.vlan_limit = 15;
  Tables deep;
  expect(build_tables(deep_graph, deep).empty(), "graph with a VLAN limit of 15 does not load");
  std::vector<uint8_t> many(p.begin(), p.begin() + 12);
  for (int k = 0; k < 12; k++) {
    const uint8_t tag[4] = {0x81, 0x00, 0x00, static_cast<uint8_t>(k)};
    many.insert(many.end(), tag, tag + 4);
  }
  many.insert(many.end(), p.begin() + 12, p.end());
  parse_packet(deep, many, out);
  expect_eq(out.meta.err_code, kErrDepth, "deep err_code");
  expect_eq(out.meta.stop_stage, 12, "deep stop_stage");
  expect_eq(out.meta.pay_off, 14 + 11 * 4, "deep pay_off");
  expect_eq(out.meta.hv, 0xFFF, "deep hv");

  // payload mark, then a stop before it
  Tables marked = t;
  for (Entry &e : marked.entry[0]) {
    e.action.mark_en = true;
    e.action.mark_const = 6;
  }
  for (Entry &e : marked.entry[1]) {
    e.action.mark_en = true;
    e.action.mark_const = 2;
  }
  parse_packet(marked, p, out);
  expect_eq(out.meta.pay_off, 6, "mark pay_off");
  expect_eq(out.meta.err_code, 0, "mark err_code");
  model_parse(marked, window, 20, false, out);
  expect_eq(out.meta.pay_off, 6, "mark with a stop pay_off");

  // length modes, round-up and the length field of the start entry
  int v4 = -1;
  for (int i = 0; i < kEntries; i++)
    if (t.entry[0][i].valid && t.entry[0][i].key_value == 0x0800 && t.entry[0][i].key_mask) v4 = i;
  struct Length {
    int mode;
    int len_const;
    bool round4;
    int byte;
    int shift;
    int width;
    int next;
  };
  const Length lengths[] = {{1, 10, false, 14, 4, 4, 14},   // version nibble 4 + 10
                            {3, 6, false, 14, 0, 1, 14},    // IHL bit 0 x 8 + 6
                            {2, 2, false, 14, 0, 4, 22},    // IHL x 4 + 2
                            {0, 13, true, 0, 0, 0, 16},     // 13 rounded up
                            {1, 0, true, 15, 0, 8, 0}};     // TOS 0 rounded up
  for (const Length &c : lengths) {
    Tables len = t;
    len.start_kctl.len_byte = c.byte;
    len.start_kctl.len_shift = c.shift;
    len.start_kctl.len_width = c.width;
    Action &a = len.entry[0][v4].action;
    a.len_mode = c.mode;
    a.len_const = c.len_const;
    a.round4 = c.round4;
    uint8_t win[kWindowBytes] = {};
    std::memcpy(win, p.data(), p.size());
    model_parse(len, win, static_cast<int>(p.size()), false, out, true);
    std::string where = "length mode " + std::to_string(c.mode) + " const " + std::to_string(c.len_const);
    expect(!out.trace.empty() && out.trace[0].find(" next " + std::to_string(c.next)) != std::string::npos,
           where + " trace " + (out.trace.empty() ? std::string("none") : out.trace[0]));
    if (c.next == 14) expect_eq(out.meta.pay_off, 42, where + " pay_off");
  }
  Tables far = t;
  far.start_kctl.len_byte = 63;
  far.entry[0][v4].action.len_mode = 1;
  model_parse(far, p.data(), 60, false, out);
  expect_eq(out.meta.err_code, kErrOverrun, "length field past the window");
  expect_eq(out.meta.stop_stage, 0, "length field past the window stop_stage");

  // constants replace routed bytes, then the slice is written
  Tables constant = t;
  Action &c = constant.entry[0][v4].action;
  c.const_mask = 0x5;
  c.const_pos = 8;
  c.const_val = {0xAA, 0xBB, 0xCC, 0xDD};
  parse_packet(constant, p, out);
  expect_eq(out.phv[8], 0xAA, "constant over the ethertype");
  expect_eq(out.phv[9], p[13], "routed byte between constants");
  expect_eq(out.phv[10], 0xCC, "constant on a free slice byte");
  expect_eq(out.phv[11], 0, "constant with its mask bit clear");
  c.const_mask = 0x7;
  c.const_pos = 30;
  parse_packet(constant, p, out);
  expect_eq(out.phv[30], 0xAA, "constant at slice byte 30");
  expect_eq(out.phv[31], 0xBB, "constant at slice byte 31");
  expect_eq(out.phv[0], 0xCC, "constant wrapping to slice byte 0");
  expect_eq(c.byte_mask() & 0xC0000001u, 0xC0000001u, "byte mask of wrapping constants");

  // pairing by packet ID
  expect_eq(pairing_action(5, 5), kPair, "pairing of equal IDs");
  expect_eq(pairing_action(6, 5), kDiscardBuffer, "buffer packet without a return");
  expect_eq(pairing_action(0, 0xFFFF), kDiscardBuffer, "buffer packet without a return across the wrap");
  expect_eq(pairing_action(5, 6), kDiscardReturn, "return without a buffer packet");
  expect_eq(pairing_action(0x8005, 5), kDiscardReturn, "return half the ID space ahead");
  expect_eq(pairing_action(0x8004, 5), kDiscardBuffer, "return just under half the ID space ahead");

  // deparse: drop, no program, capacity, padding
  parse_packet(t, p, out);
  DeparseOut sent;
  Meta m = out.meta;
  m.egr_port = 9;
  model_deparse(g.deparse, true, out.phv, m, p, sent);
  expect_eq(sent.status, kSent, "plain status");
  expect(sent.bytes == p, "plain egress differs");
  expect_eq(sent.port, 9, "plain port");
  m.drop = true;
  model_deparse(g.deparse, true, out.phv, m, p, sent);
  expect_eq(sent.status, kDropped, "drop status");
  m.drop = false;
  model_deparse(g.deparse, false, out.phv, m, p, sent);
  expect_eq(sent.status, kNoProgram, "no program status");
  DeparseProgram small = g.deparse;
  for (DeparseSlot &s : small.slots)
    if (s.csum_kind == 1) s.cap = 16;
  model_deparse(small, true, out.phv, m, p, sent);
  expect_eq(sent.status, kCapacity, "capacity status");

  // a second IPv4 slot of the same kind keeps the bytes the PHV gives it
  DeparseProgram copy = g.deparse;
  const HeaderInfo &ipv4 = header_named(g, "ipv4");
  DeparseSlot second = copy.slots[3];
  second.hv_idx = 20;
  second.pos = copy.slots.back().pos + copy.slots.back().cap;
  second.cap = 20;
  second.len_mode = 0;
  second.len_const = 20;
  copy.slots.push_back(second);
  for (int i = 0; i < 20; i++) copy.template_source[second.pos + i] = ipv4.phv_byte[i];
  std::string reason;
  expect(bank_image(copy, reason).empty(), "a PHV byte routed to two template bytes was accepted");
  for (int i = 0; i < 20; i++) copy.template_source[second.pos + i] = -1;
  expect(!bank_image(copy, reason).empty(), "a slot on free template bytes was refused: " + reason);
  DeparseProgram overlap = g.deparse;
  overlap.slots[2].pos -= 2;
  expect(bank_image(overlap, reason).empty(), "overlapping slots were accepted");
  parse_packet(t, p, out);
  m = out.meta;
  m.hv |= 1ull << 20;
  uint8_t edited[kPhvBytes];
  std::memcpy(edited, out.phv, kPhvBytes);
  edited[ipv4.phv_byte[8]] -= 1;
  for (int i = 0; i < 20; i++) copy.template_source[second.pos + i] = 14 * kSliceBytes + i;
  for (int i = 0; i < 20; i++) edited[14 * kSliceBytes + i] = edited[ipv4.phv_byte[i]];
  model_deparse(copy, true, edited, m, p, sent);
  expect_eq(sent.bytes.size(), p.size() + 20, "second IPv4 slot length");
  if (sent.bytes.size() == p.size() + 20) {
    expect(ipv4_header_ok(&sent.bytes[14], 20), "first IPv4 slot rewritten");
    expect_eq(static_cast<uint64_t>(sent.bytes[42 + 10] << 8 | sent.bytes[42 + 11]),
              static_cast<uint64_t>(p[24] << 8 | p[25]), "second IPv4 slot checksum kept");
    expect_eq(sent.bytes[42 + 8], static_cast<uint64_t>(static_cast<uint8_t>(p[22] - 1)), "second IPv4 slot TTL");
  }

  // emitted slots past 512 bytes
  DeparseProgram huge;
  huge.template_source.assign(kTemplateBytes, -1);
  DeparseSlot big;
  big.en = true;
  big.hv_idx = kHvEthernet;
  big.cap = 300;
  big.len_const = 300;
  huge.slots = {big, big};
  huge.slots[1].pos = 200;
  parse_packet(t, p, out);
  model_deparse(huge, true, out.phv, out.meta, p, sent);
  expect_eq(sent.status, kCapacity, "header region over 512 bytes");

  std::vector<uint8_t> tiny = udp_packet(0, 99);
  tiny.resize(60, 0);
  parse_packet(t, tiny, out);
  m = out.meta;
  m.hv &= ~(1ull << kHvUdp);
  model_deparse(g.deparse, true, out.phv, m, tiny, sent);
  expect_eq(sent.bytes.size(), 60, "padded length");
  bool tail_zero = true;
  for (size_t i = 34 + 18; i < sent.bytes.size(); i++) tail_zero &= sent.bytes[i] == 0;
  expect(tail_zero, "padding bytes");
  expect(std::equal(tiny.begin(), tiny.begin() + 34, sent.bytes.begin()), "headers before removed UDP");
  expect(std::equal(tiny.begin() + 42, tiny.end(), sent.bytes.begin() + 34), "bytes after removed UDP");
  return failures_seen;
}

// SCAPY PACKETS

int ppu_selftest_packets(const char *packet_path, const char *dissect_path) {
  failures_seen = 0;
  std::vector<std::vector<uint8_t>> packets;
  std::vector<std::string> kinds;
  std::vector<Dissection> dissections;
  if (!read_packets(packet_path, packets, kinds) || !read_dissections(dissect_path, dissections)) {
    fail("cannot read the generator files");
    return failures_seen;
  }
  expect(!packets.empty(), "no packets");
  expect_eq(packets.size(), dissections.size(), "dissection count");

  Graph g = fixed_graph();
  Tables t;
  build_tables(g, t);
  const HeaderInfo &eth = header_named(g, "eth");
  const HeaderInfo &vlan = header_named(g, "vlan");
  const HeaderInfo &ipv4 = header_named(g, "ipv4");
  const HeaderInfo &ipv6 = header_named(g, "ipv6");
  const HeaderInfo &l4tcp = header_named(g, "tcp");
  const HeaderInfo &l4udp = header_named(g, "udp");

  for (size_t n = 0; n < packets.size() && n < dissections.size(); n++) {
    const std::vector<uint8_t> &p = packets[n];
    const std::string &kind = kinds[n];
    std::string where = "packet " + std::to_string(n) + " " + kind;
    bool badsum = kind.find("badsum") != std::string::npos;
    bool nosum = kind.find("nosum") != std::string::npos;
    Offsets o = locate(p);

    ParseOut out;
    parse_packet(t, p, out);
    const Meta &m = out.meta;

    // metadata against the packet itself
    expect_eq(m.err_code, badsum ? kErrCsum : kErrNone, where + " err_code");
    expect_eq(m.pay_off, static_cast<uint64_t>(o.header_end), where + " pay_off");
    expect_eq(m.wlen, std::min<size_t>(p.size(), 256), where + " wlen");
    expect_eq(m.trunc, p.size() > 256, where + " trunc");
    bool v4 = o.ip >= 0 && !o.v6;
    bool l4 = o.proto == 6 || o.proto == 17;
    expect_eq(m.csum_valid, (v4 ? 1u : 0u) | ((l4 && !nosum) ? 4u : 0u), where + " csum valid");
    if (v4) expect_eq(m.sum[0] == 0xFFFF, !badsum, where + " IPv4 residue");
    if (l4) {
      int end = o.l4 + o.l4_len;
      expect_eq(m.l4len[0], static_cast<uint64_t>(end - o.header_end), where + " l4len");
      if (!nosum)
        expect(same_mod(m.sum[2], fold(word_sum(p.data(), o.header_end, end))),
               where + " body sum " + hex(m.sum[2]));
    }

    // fields against scapy
    std::vector<std::string> report;
    if (check_dissection(g, dissections[n], out.phv, m, report))
      for (const std::string &line : report) fail(where + " " + line);

    // unedited egress is the ingress packet
    DeparseOut sent;
    model_deparse(g.deparse, true, out.phv, m, p, sent);
    expect_eq(sent.status, kSent, where + " status");
    if (sent.bytes != p) fail(where + " unedited egress differs");

    // edited fields with the checksums rebuilt
    uint8_t phv[kPhvBytes];
    std::memcpy(phv, out.phv, kPhvBytes);
    phv[eth.phv_byte[0]] ^= 0x02;
    std::vector<uint8_t> want = p;
    want[0] ^= 0x02;
    if (v4) {
      phv[ipv4.phv_byte[8]] -= 1;
      want[o.ip + 8] -= 1;
      phv[ipv4.phv_byte[15]] ^= 0x11;
      want[o.ip + 15] ^= 0x11;
    }
    if (o.v6) {
      phv[ipv6.phv_byte[7]] -= 1;
      want[o.ip + 7] -= 1;
      phv[ipv6.phv_byte[39]] ^= 0x80;
      want[o.ip + 39] ^= 0x80;
    }
    if (l4) {
      const HeaderInfo &h = o.proto == 6 ? l4tcp : l4udp;
      phv[h.phv_byte[1]] += 3;
      want[o.l4 + 1] += 3;
    }
    model_deparse(g.deparse, true, phv, m, p, sent);
    if (sent.bytes.size() != want.size()) {
      fail(where + " edited egress length");
      continue;
    }
    if (v4) {
      expect_eq(ipv4_header_ok(&sent.bytes[o.ip], o.l4 - o.ip), !badsum, where + " edited IPv4 header sum");
      want[o.ip + 10] = sent.bytes[o.ip + 10];
      want[o.ip + 11] = sent.bytes[o.ip + 11];
    }
    if (l4) {
      int at = o.l4 + (o.proto == 17 ? 6 : 16);
      if (nosum) {
        expect_eq(static_cast<uint64_t>(sent.bytes[at] << 8 | sent.bytes[at + 1]), 0, where + " UDP zero sum kept");
      } else {
        expect(l4_ok(sent.bytes, o), where + " edited L4 sum");
        want[at] = sent.bytes[at];
        want[at + 1] = sent.bytes[at + 1];
      }
    }
    if (sent.bytes != want) fail(where + " edited egress differs outside the checksums");

    // tag removal and insertion
    if (o.tags == 1) {
      std::memcpy(phv, out.phv, kPhvBytes);
      Meta edit = m;
      edit.hv &= ~(1ull << kHvVlan);
      phv[eth.phv_byte[12]] = p[16];
      phv[eth.phv_byte[13]] = p[17];
      model_deparse(g.deparse, true, phv, edit, p, sent);
      std::vector<uint8_t> untagged(p.begin(), p.begin() + 12);
      untagged.insert(untagged.end(), p.begin() + 16, p.end());
      if (untagged.size() < 60) untagged.resize(60, 0);
      if (sent.bytes != untagged) fail(where + " tag removal");
    } else if (o.tags == 0) {
      std::memcpy(phv, out.phv, kPhvBytes);
      Meta edit = m;
      edit.hv |= 1ull << kHvVlan;
      const uint8_t tag[4] = {0x20, 0x05, p[12], p[13]};
      for (int i = 0; i < 4; i++) phv[vlan.phv_byte[i]] = tag[i];
      phv[eth.phv_byte[12]] = 0x81;
      phv[eth.phv_byte[13]] = 0x00;
      model_deparse(g.deparse, true, phv, edit, p, sent);
      std::vector<uint8_t> tagged(p.begin(), p.begin() + 12);
      const uint8_t head[2] = {0x81, 0x00};
      tagged.insert(tagged.end(), head, head + 2);
      tagged.insert(tagged.end(), tag, tag + 4);
      tagged.insert(tagged.end(), p.begin() + 14, p.end());
      if (sent.bytes != tagged) fail(where + " tag insertion");
    }
  }
  if (failures_seen > 40) std::printf("selftest: %d mismatches in all\n", failures_seen);
  return failures_seen;
}

// TUNNEL PACKETS

int ppu_selftest_tunnels(const char *packet_path, const char *dissect_path, int graph) {
  failures_seen = 0;
  std::vector<std::vector<uint8_t>> packets;
  std::vector<std::string> kinds;
  std::vector<Dissection> dissections;
  if (!read_packets(packet_path, packets, kinds) || !read_dissections(dissect_path, dissections)) {
    fail("cannot read the tunnel generator files");
    return failures_seen;
  }
  expect(!packets.empty(), "no tunnel packets");
  expect_eq(packets.size(), dissections.size(), "tunnel dissection count");

  Graph g = graph == 2 ? tunnel_mark_graph() : tunnel_graph();
  Tables t;
  std::string why = build_tables(g, t);
  expect(why.empty(), g.name + " graph does not load: " + why);
  std::string reason;
  expect(!deparser_writes(g.deparse, 1, reason).empty(), "tunnel deparse program does not route: " + reason);
  Rng rng(7);
  for (int s = 0; s < kStages; s++)
    for (int i = 0; i < kEntries; i++)
      if (t.entry[s][i].valid)
        check_entry_image(t.entry[s][i], staging_image(t.entry[s][i]), rng,
                          "tunnel stage " + std::to_string(s) + " entry " + std::to_string(i));

  // header, byte, change for the edits
  struct Edit {
    const char *header;
    int byte;
    int add;
  };
  const Edit edits[] = {{"ipv4", 8, -1},      {"ipv6", 7, -1},       {"inner_ipv4", 8, -1}, {"inner_ipv6", 7, -1},
                        {"inner_tcp", 1, 3},  {"inner_udp", 1, 5},   {"tcp", 1, 7},         {"udp", 0, 1},
                        {"mpls", 3, -1},      {"inner_eth", 5, 1}};

  int inner_pops = 0;
  uint64_t emitted = 0;
  for (const DeparseSlot &slot : g.deparse.slots)
    if (slot.en) emitted |= 1ull << slot.hv_idx;

  for (size_t n = 0; n < packets.size() && n < dissections.size(); n++) {
    const std::vector<uint8_t> &p = packets[n];
    const Dissection &d = dissections[n];
    std::string where = g.name + " packet " + std::to_string(n) + " " + kinds[n];

    ParseOut out;
    parse_packet(t, p, out);
    expect_eq(out.meta.err_code, expected_error(kinds[n]), where + " err_code");

    std::vector<std::string> report;
    if (check_dissection(g, d, out.phv, out.meta, report))
      for (const std::string &line : report) fail(where + " " + line);

    // a chain crossing the window end stops at the first mark
    if (kinds[n].find("_across") != std::string::npos) {
      int mark = -1;
      bool vxlan = false;
      for (const Layer &layer : d) {
        if (mark < 0 && vxlan && graph == 2) mark = layer.offset;
        if (mark < 0 && layer.name.rfind("IPv6ExtHdr", 0) == 0) mark = layer.offset;
        vxlan |= layer.name == "VXLAN";
      }
      expect_eq(out.meta.pay_off, static_cast<uint64_t>(mark), where + " pay_off at the mark");
    }

    DeparseOut sent;
    model_deparse(g.deparse, true, out.phv, out.meta, p, sent);
    expect_eq(sent.status, kSent, where + " status");
    if (sent.bytes != p) fail(where + " unedited egress differs");
    if (out.meta.err_code) continue;

    // edits in every valid header, then every checksum must hold
    uint8_t phv[kPhvBytes];
    std::memcpy(phv, out.phv, kPhvBytes);
    std::vector<uint8_t> want = p;
    for (const Edit &e : edits) {
      const HeaderInfo &h = header_named(g, e.header);
      if (!((out.meta.hv & emitted) >> h.hv_idx & 1)) continue;
      int at = header_offset(g, d, h, 0);
      if (at < 0) {
        fail(where + " no offset for " + h.name);
        continue;
      }
      phv[h.phv_byte[e.byte]] = static_cast<uint8_t>(phv[h.phv_byte[e.byte]] + e.add);
      want[at + e.byte] = static_cast<uint8_t>(want[at + e.byte] + e.add);
    }
    model_deparse(g.deparse, true, phv, out.meta, p, sent);
    if (sent.bytes.size() != want.size()) {
      fail(where + " edited egress length");
      continue;
    }
    bool ok = true;
    std::string bad;
    for (int at : verify_checksums(sent.bytes, d, ok, bad)) {
      want[at] = sent.bytes[at];
      want[at + 1] = sent.bytes[at + 1];
    }
    expect(ok, where + " edited checksum of " + bad);
    if (sent.bytes != want) fail(where + " edited egress differs outside the checksums");

    // inner tag pop: the frame without the tag, with the outer lengths
    // shortened and the outer checksums worked out over the whole frame
    const HeaderInfo &tag = header_named(g, "inner_vlan");
    if (graph != 2 && tag.name == "inner_vlan" && (out.meta.hv >> tag.hv_idx & 1)) {
      const HeaderInfo &inner_eth = header_named(g, "inner_eth");
      const HeaderInfo &udp = header_named(g, "udp");
      bool v6 = out.meta.hv >> kHvIpv6 & 1;
      const HeaderInfo &ip = header_named(g, v6 ? "ipv6" : "ipv4");
      int tag_at = header_offset(g, d, tag, 0);
      int ip_at = header_offset(g, d, ip, 0);
      int udp_at = header_offset(g, d, udp, 0);
      if (tag_at < 16 || ip_at < 0 || udp_at < 0) {
        fail(where + " no offsets for the inner tag pop");
        continue;
      }
      std::memcpy(phv, out.phv, kPhvBytes);
      Meta popped = out.meta;
      popped.hv &= ~(1ull << tag.hv_idx);
      for (int i = 0; i < 2; i++) phv[inner_eth.phv_byte[12 + i]] = phv[tag.phv_byte[2 + i]];
      auto shorten = [&](const HeaderInfo &h, int byte) {
        int value = (phv[h.phv_byte[byte]] << 8 | phv[h.phv_byte[byte + 1]]) - 4;
        phv[h.phv_byte[byte]] = static_cast<uint8_t>(value >> 8);
        phv[h.phv_byte[byte + 1]] = static_cast<uint8_t>(value);
      };
      shorten(ip, v6 ? 4 : 2);
      shorten(udp, 4);
      model_deparse(g.deparse, true, phv, popped, p, sent);

      std::vector<uint8_t> bare(p.begin(), p.begin() + tag_at - 2);
      bare.insert(bare.end(), p.begin() + tag_at + 2, p.end());
      auto lower = [&](int at) {
        int value = (bare[at] << 8 | bare[at + 1]) - 4;
        bare[at] = static_cast<uint8_t>(value >> 8);
        bare[at + 1] = static_cast<uint8_t>(value);
      };
      lower(ip_at + (v6 ? 4 : 2));
      lower(udp_at + 4);
      if (!v6) {
        bare[ip_at + 10] = bare[ip_at + 11] = 0;
        uint16_t hc = inv16(fold(word_sum(bare.data(), ip_at, ip_at + 4 * (bare[ip_at] & 15))));
        bare[ip_at + 10] = static_cast<uint8_t>(hc >> 8);
        bare[ip_at + 11] = static_cast<uint8_t>(hc);
      }
      if (bare[udp_at + 6] || bare[udp_at + 7]) {
        Offsets o;
        o.ip = ip_at;
        o.v6 = v6;
        o.l4 = udp_at;
        o.proto = 17;
        o.l4_len = bare[udp_at + 4] << 8 | bare[udp_at + 5];
        uint16_t c = l4_checksum(bare, o);
        bare[udp_at + 6] = static_cast<uint8_t>(c >> 8);
        bare[udp_at + 7] = static_cast<uint8_t>(c);
      }
      if (bare.size() < 60) bare.resize(60, 0);
      if (sent.bytes != bare) fail(where + " egress after the inner tag pop differs from the frame without it");
      inner_pops++;
    }

    // decapsulation: with every outer header removed, the inner headers and
    // the payload are left, or the payload alone where it starts earlier
    uint64_t outer = 0, inner = 0;
    for (const HeaderInfo &h : g.headers)
      for (int e = 0; e < h.elements; e++) (h.level ? inner : outer) |= 1ull << (h.hv_idx + e);
    if (!(out.meta.hv & inner & ~outer)) continue;
    int start = -1;
    int level = 0;
    for (const Layer &layer : d) {
      if (level && start < 0) start = layer.offset;
      if (std::find(g.tunnel_layers.begin(), g.tunnel_layers.end(), layer.name) != g.tunnel_layers.end()) level = 1;
    }
    Meta decap = out.meta;
    decap.hv &= ~outer;
    model_deparse(g.deparse, true, out.phv, decap, p, sent);
    start = std::min(start, static_cast<int>(out.meta.pay_off));
    std::vector<uint8_t> bare(p.begin() + std::max(start, 0), p.end());
    if (bare.size() < 60) bare.resize(60, 0);
    if (start < 0 || sent.bytes != bare) fail(where + " decapsulated egress differs from the inner packet");
  }
  std::printf("selftest: %s graph, %d inner tag pops checked\n", g.name.c_str(), inner_pops);
  if (graph != 2 && kinds.size() > 100 && inner_pops == 0) fail("no inner tag pop checked");
  return failures_seen;
}

// PTP CORRECTION UPDATE
// The incremental checksum against a sum worked out afresh over random
// words, the design review's numbers, and every PTP packet of the generator
// updated with random times, whose checksums must then hold over the whole
// frame.

namespace {

uint64_t words_of(uint64_t c) { return (c & 0xFFFF) + (c >> 16 & 0xFFFF) + (c >> 32 & 0xFFFF) + (c >> 48); }

// Checksum of a body with the field, then of the body with the new field
int incremental_identity(Rng &rng, int count) {
  int wrong = 0;
  for (int i = 0; i < count; i++) {
    uint64_t rest = 17;
    int words = static_cast<int>(rng.below(40));
    for (int w = 0; w < words; w++) rest += rng.chance(10) ? 0xFFFF : rng.below(65536);
    uint64_t before = rng.chance(20) ? 0 : rng.chance(10) ? ~0ull - rng.below(4) : rng.next();
    uint64_t after = rng.chance(20) ? 0 : rng.chance(10) ? ~0ull : before + (rng.next() >> rng.below(64));
    uint16_t c = inv16(fold(rest + words_of(before)));
    if (c == 0) c = 0xFFFF;
    uint16_t direct = inv16(fold(rest + words_of(after)));
    if (direct == 0) direct = 0xFFFF;
    if (ptp_checksum(c, before, after, true) != direct) wrong++;
  }
  return wrong;
}

int layer_offset(const Dissection &d, const std::string &name, int which) {
  int seen = 0;
  for (const Layer &layer : d)
    if (layer.name == name && seen++ == which) return layer.offset;
  return -1;
}

}  // namespace

extern "C" {

int ppu_selftest_ptp(const char *packet_path, const char *dissect_path) {
  failures_seen = 0;
  Rng rng(1588);
  expect_eq(static_cast<uint64_t>(incremental_identity(rng, 200000)), 0, "RFC 1624 update against a fresh sum");
  expect_eq(ptp_checksum(0x3213, 0, 500ull << 16, true), 0x301F, "review case, inner checksum");
  expect_eq(ptp_checksum(0xFFFF, 0xFFFF, 0, true), 0xFFFF, "update to zero sent as ffff");
  expect_eq(ptp_egress_time(1000, 84, 0x051EB852), 1000 + ((84ull * 0x051EB852) >> 16), "egress time");
  expect_eq(ptp_egress_time(~0ull, 264, 0xFFFFFFFF), (264ull * 0xFFFFFFFF >> 16) - 1, "egress time wraps");

  std::vector<std::vector<uint8_t>> packets;
  std::vector<std::string> kinds;
  std::vector<Dissection> dissections;
  if (!read_packets(packet_path, packets, kinds) || !read_dissections(dissect_path, dissections)) {
    fail("cannot read the PTP generator files");
    return failures_seen;
  }
  expect(packets.size() > 20, "too few PTP packets");
  expect_eq(packets.size(), dissections.size(), "PTP dissection count");

  Graph g = ptp_graph();
  Tables t;
  std::string why = build_tables(g, t);
  expect(why.empty(), "PTP graph does not load: " + why);
  std::string reason;
  expect(!deparser_writes(g.deparse, 1, reason).empty(), "PTP deparse program does not route: " + reason);

  // programs without a PTP slot and with one of 12 bytes
  DeparseProgram no_slot = g.deparse;
  DeparseProgram short_slot = g.deparse;
  for (DeparseSlot &slot : no_slot.slots)
    if (slot.csum_kind == 9) slot.csum_kind = 0;
  for (DeparseSlot &slot : short_slot.slots)
    if (slot.csum_kind == 9) slot.len_const = 12;

  int updated = 0, inner = 0, outer = 0, none = 0, refused = 0;
  for (size_t n = 0; n < packets.size() && n < dissections.size(); n++) {
    const std::vector<uint8_t> &p = packets[n];
    const Dissection &d = dissections[n];
    std::string where = "PTP packet " + std::to_string(n) + " " + kinds[n];
    ParseOut out;
    parse_packet(t, p, out);
    expect_eq(out.meta.err_code, expected_error(kinds[n]), where + " err_code");
    std::vector<std::string> report;
    if (check_dissection(g, d, out.phv, out.meta, report))
      for (const std::string &line : report) fail(where + " " + line);
    int ptp_at = layer_offset(d, "PTP", 0);
    expect(ptp_at > 0 && (out.meta.hv >> kHvPtp & 1), where + " PTP header not parsed");
    if (ptp_at < 0) continue;
    expect_eq(out.meta.pay_off, static_cast<uint64_t>(ptp_at + 16), where + " pay_off after 16 PTP bytes");

    // ptp clear, and ptp with drop, leave the packet alone
    DeparseOut sent;
    model_deparse(g.deparse, true, out.phv, out.meta, p, sent);
    expect(sent.bytes == p && !sent.ptp.update && !sent.ptp.miss, where + " without ptp");
    Meta m = out.meta;
    m.ptp = true;
    m.drop = true;
    model_deparse(g.deparse, true, out.phv, m, p, sent);
    expect(sent.status == kDropped && !sent.ptp.miss, where + " ptp with drop");
    m.drop = false;
    model_deparse(no_slot, true, out.phv, m, p, sent);
    expect(sent.bytes == p && sent.ptp.miss && !sent.ptp.update, where + " ptp without a PTP slot");
    model_deparse(short_slot, true, out.phv, m, p, sent);
    expect(sent.ptp.miss && !sent.ptp.update, where + " ptp with a 12-byte slot");

    model_deparse(g.deparse, true, out.phv, m, p, sent);
    const PtpJob &job = sent.ptp;
    if (!job.update || sent.bytes != p) {
      fail(where + " PTP update not prepared");
      continue;
    }
    expect_eq(static_cast<uint64_t>(job.field_pos), static_cast<uint64_t>(ptp_at + 8), where + " field position");
    uint64_t c = 0;
    for (int i = 0; i < 8; i++) c = c << 8 | p[ptp_at + 8 + i];
    expect_eq(job.correction, c, where + " correctionField");

    // which word: the inner UDP checksum unless it is zero or absent
    int outer_udp = layer_offset(d, "UDP", 0);
    int inner_udp = layer_offset(d, "UDP", 1);
    auto word_at = [&](int at) { return at < 0 ? -1 : (p[at + 6] << 8 | p[at + 7]) ? at + 6 : -1; };
    int want = word_at(inner_udp) >= 0 ? word_at(inner_udp) : word_at(outer_udp);
    expect_eq(static_cast<uint64_t>(job.csum ? job.csum_pos : -1), static_cast<uint64_t>(want),
              where + " adjusted checksum word");
    (job.csum ? (job.csum_level ? inner : outer) : none)++;

    for (int round = 0; round < 4; round++) {
      std::vector<uint8_t> egress = sent.bytes;
      uint64_t e = rng.next(), i = rng.next(), delay = round == 0 ? 0 : rng.next();
      uint64_t after = ptp_apply(job, e, i, delay, egress);
      expect_eq(after, c + e - i + delay, where + " c'");
      uint64_t seen = 0;
      for (int b = 0; b < 8; b++) seen = seen << 8 | egress[ptp_at + 8 + b];
      expect_eq(seen, after, where + " field bytes");
      bool ok = true;
      std::string bad;
      std::vector<int> words = verify_checksums(egress, d, ok, bad);
      expect(ok, where + " checksum of " + bad + " after the update");
      for (size_t b = 0; b < p.size(); b++) {
        bool field = static_cast<int>(b) >= ptp_at + 8 && static_cast<int>(b) < ptp_at + 16;
        bool word = job.csum && (static_cast<int>(b) == job.csum_pos || static_cast<int>(b) == job.csum_pos + 1);
        if (!field && !word && egress[b] != p[b]) {
          fail(where + " byte " + std::to_string(b) + " changed by the update");
          break;
        }
      }

      // Both checksums adjusted, the fault of the review, must be caught.
      if (job.csum && job.csum_level == 1 && word_at(outer_udp) >= 0 && round == 1) {
        std::vector<uint8_t> both = egress;
        int at = word_at(outer_udp);
        uint16_t wrong = ptp_checksum(static_cast<uint16_t>(p[at] << 8 | p[at + 1]), c, after, true);
        both[at] = static_cast<uint8_t>(wrong >> 8);
        both[at + 1] = static_cast<uint8_t>(wrong);
        bool both_ok = true;
        verify_checksums(both, d, both_ok, bad);
        if (wrong != (p[at] << 8 | p[at + 1])) expect(!both_ok, where + " an adjusted outer checksum went unseen");
        else refused++;
      }
    }
    updated++;
  }
  std::printf("selftest: %d PTP packets updated, checksum adjusted inner %d, outer %d, none %d\n", updated, inner,
              outer, none);
  expect(inner > 0 && outer > 0 && none > 0, "PTP set lacks an inner, outer or no adjusted checksum");
  (void)refused;
  return failures_seen;
}

}  // extern "C"

// CONFIGURATION BANKS
// Hand-worked cycles: windows from the request cycle plus 3 take the new
// bank, a switch ends within 64 cycles of the finish of its last old packet
// or of its request, and force-complete discards start 64 cycles after the
// request.
int ppu_selftest_banks(void) {
  failures_seen = 0;
  BankModel banks;
  banks.reset();
  expect_eq(banks.active(), 0, "bank active after reset");
  expect(!banks.loaded(0) && !banks.loaded(1), "a program loaded after reset");
  expect_eq(banks.expect_switch(10), kBankTaken, "switch answer with none pending");
  expect_eq(banks.expect_force(10), kBankRefused, "force answer with none pending");

  for (int64_t cycle : {5, 5, 8}) banks.enter(cycle);
  banks.switch_taken(10);
  expect_eq(banks.active(), 1, "bank active after a switch");
  expect(banks.loaded(1) && !banks.loaded(0), "loaded banks after a switch");
  for (int64_t cycle : {12, 13, 13}) banks.enter(cycle);
  const int first_banks[6] = {0, 0, 0, 0, 1, 1};
  for (size_t n = 0; n < 6; n++) expect_eq(banks.bank_of_entry(n), first_banks[n], "bank of entry " + hex(n));
  expect(banks.old_packet(3) && !banks.old_packet(4), "old packets of the first switch");

  int64_t first = 0, last = 0;
  expect(!banks.end_window(first, last), "end window with old packets open");
  expect_eq(banks.pending(20), kPending, "pending with old packets open");
  expect_eq(banks.expect_switch(20), kBankRefused, "second switch while pending");
  expect_eq(banks.expect_force(20), kBankTaken, "force while pending");
  banks.finish(0, 30, 30);
  banks.finish(1, 31, 31);
  banks.finish(2, 40, 45);
  expect(!banks.end_window(first, last), "end window with the last old packet open");
  banks.finish(3, 50, 60);
  expect(banks.end_window(first, last), "end window once every old packet finished");
  expect_eq(first, 50, "end window start");
  expect_eq(last, 124, "end window end");
  expect_eq(banks.pending(49), kPending, "pending before the last finish");
  expect_eq(banks.pending(100), kMaybePending, "pending within the end window");
  expect_eq(banks.pending(125), kNotPending, "pending after the end window");
  expect_eq(banks.expect_switch(100), kBankEither, "switch answer within the end window");

  // A switch whose old packets all finished before it ends within 64
  // cycles of its request.
  banks.finish(4, 150, 150);
  banks.finish(5, 160, 160);
  banks.switch_taken(200);
  expect_eq(banks.active(), 0, "bank active after the second switch");
  expect(banks.end_window(first, last) && first == 201 && last == 264, "end window with no old packet open");
  banks.enter(201);
  banks.enter(203);
  expect_eq(banks.bank_of_entry(6), 1, "entry two cycles after the request");
  expect_eq(banks.bank_of_entry(7), 0, "entry three cycles after the request");
  expect(banks.old_packet(6) && !banks.old_packet(7), "old packets of the second switch");
  expect(!banks.end_window(first, last), "end window with a late old packet open");

  banks.force_taken(210);
  expect(!banks.forcing(263) && banks.forcing(264), "force-complete takes effect 64 cycles after the request");
  banks.finish(6, 300, 310);
  expect(banks.end_window(first, last) && first == 300 && last == 374, "end window after the forced discard");
  expect(!banks.forcing(400), "force-complete after the end");

  // Paired returns: a drop wins, then the bank, then the program.
  Graph g = fixed_graph();
  std::vector<uint8_t> p = udp_packet(40, 1234);
  ParseOut out;
  Tables t;
  expect(build_tables(g, t).empty(), "fixed graph tables");
  parse_packet(t, p, out);
  DeparseOut sent;
  Meta m = out.meta;
  m.bank = 1;
  model_deparse_paired(g.deparse, true, 1, out.phv, m, p, sent);
  expect_eq(sent.status, kSent, "paired return of its own bank");
  model_deparse_paired(g.deparse, true, 0, out.phv, m, p, sent);
  expect_eq(sent.status, kBankMismatch, "return naming the other bank");
  model_deparse_paired(g.deparse, false, 1, out.phv, m, p, sent);
  expect_eq(sent.status, kNoProgram, "return of a bank never loaded");
  m.drop = true;
  model_deparse_paired(g.deparse, false, 0, out.phv, m, p, sent);
  expect_eq(sent.status, kDropped, "dropped return naming the other bank");

  uint32_t words[kMetaWords];
  Meta b;
  b.bank = 1;
  pack_meta(b, words);
  expect_eq(get_bits(words, 356, 1), 1, "bank bit 356");
  expect_eq(unpack_meta(words).bank, 1, "bank unpacked");
  b.ptp = true;
  pack_meta(b, words);
  expect_eq(get_bits(words, 357, 1), 1, "ptp bit 357");
  expect(unpack_meta(words).ptp, "ptp unpacked");
  b.int_md = true;
  pack_meta(b, words);
  expect_eq(get_bits(words, 358, 1), 1, "int_md bit 358");
  expect(unpack_meta(words).int_md, "int_md unpacked");

  banks.reset();
  expect(banks.active() == 0 && banks.entries() == 0 && banks.switches() == 0, "bank model after reset");
  std::printf("selftest: bank model checked\n");
  return failures_seen;
}

}  // extern "C"
