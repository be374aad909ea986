// Reference model and stimulus for the deparser header engines.
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <vector>

#include "ppu_util.h"
#include "svdpi.h"

namespace {

using ppu::fold;
using ppu::get_bits;
using ppu::inv16;
using ppu::put_bits;
using ppu::swap16;

constexpr int kPhvBytes = 512;
constexpr int kSlots = 32;
constexpr int kSlotW = 56;
constexpr int kCols = 17;
constexpr int kHalf = 256;
constexpr int kMetaW = 363;
constexpr int kPtpMinSlot = 16;
constexpr int kPtpFieldOff = 8;
constexpr int kIntLatBytes = 4;
constexpr int kIntTsBytes = 8;

enum Kind { NONE = 0, V4_OUT, V4_IN, V6_OUT, V6_IN, UDP_OUT, TCP_OUT, UDP_IN, TCP_IN, PTP, INT_LAT, INT_TS };

struct Slot {
  int en, hv_idx, pos, cap, len_mode, len_byte, len_shift, len_width, len_const, kind;
};

Slot read_slot(const uint32_t *slots, int k) {
  const int b = k * kSlotW;
  Slot s;
  s.en = static_cast<int>(get_bits(slots, b + 0, 1));
  s.hv_idx = static_cast<int>(get_bits(slots, b + 1, 6));
  s.pos = static_cast<int>(get_bits(slots, b + 7, 9));
  s.cap = static_cast<int>(get_bits(slots, b + 16, 9));
  s.len_mode = static_cast<int>(get_bits(slots, b + 25, 2));
  s.len_byte = static_cast<int>(get_bits(slots, b + 27, 9));
  s.len_shift = static_cast<int>(get_bits(slots, b + 36, 3));
  s.len_width = static_cast<int>(get_bits(slots, b + 39, 4));
  s.len_const = static_cast<int>(get_bits(slots, b + 43, 9));
  s.kind = static_cast<int>(get_bits(slots, b + 52, 4));
  return s;
}

void write_slot(uint32_t *slots, int k, const Slot &s) {
  const int b = k * kSlotW;
  put_bits(slots, b + 0, 1, s.en);
  put_bits(slots, b + 1, 6, s.hv_idx);
  put_bits(slots, b + 7, 9, s.pos);
  put_bits(slots, b + 16, 9, s.cap);
  put_bits(slots, b + 25, 2, s.len_mode);
  put_bits(slots, b + 27, 9, s.len_byte);
  put_bits(slots, b + 36, 3, s.len_shift);
  put_bits(slots, b + 39, 4, s.len_width);
  put_bits(slots, b + 43, 9, s.len_const);
  put_bits(slots, b + 52, 4, s.kind);
}

// Metadata fields at their bit positions in phv_meta_t
struct Meta {
  uint32_t id;
  uint64_t ts;
  uint64_t hv, hv_parse;
  uint32_t pay_off;
  uint32_t l4len[2];
  uint32_t valid;
  uint32_t sum[4];
  uint32_t egr_port, drop, ptp, int_md;
};

constexpr int kCsumLsb = 247;

Meta read_meta(const uint32_t *m) {
  Meta x;
  x.id = static_cast<uint32_t>(get_bits(m, 0, 16));
  x.ts = get_bits(m, 24, 64);
  x.hv = get_bits(m, 110, 64);
  x.hv_parse = get_bits(m, 174, 64);
  x.pay_off = static_cast<uint32_t>(get_bits(m, 238, 9));
  x.l4len[0] = static_cast<uint32_t>(get_bits(m, kCsumLsb + 0, 16));
  x.l4len[1] = static_cast<uint32_t>(get_bits(m, kCsumLsb + 16, 16));
  x.valid = static_cast<uint32_t>(get_bits(m, kCsumLsb + 32, 4));
  for (int r = 0; r < 4; r++) x.sum[r] = static_cast<uint32_t>(get_bits(m, kCsumLsb + 36 + 16 * r, 16));
  x.egr_port = static_cast<uint32_t>(get_bits(m, 347, 8));
  x.drop = static_cast<uint32_t>(get_bits(m, 355, 1));
  x.ptp = static_cast<uint32_t>(get_bits(m, 357, 1));
  x.int_md = static_cast<uint32_t>(get_bits(m, 358, 1));
  return x;
}

void write_meta(uint32_t *m, const Meta &x) {
  std::memset(m, 0, sizeof(uint32_t) * ((kMetaW + 31) / 32));
  put_bits(m, 0, 16, x.id);
  put_bits(m, 24, 64, x.ts);
  put_bits(m, 110, 64, x.hv);
  put_bits(m, 174, 64, x.hv_parse);
  put_bits(m, 238, 9, x.pay_off);
  put_bits(m, kCsumLsb + 0, 16, x.l4len[0]);
  put_bits(m, kCsumLsb + 16, 16, x.l4len[1]);
  put_bits(m, kCsumLsb + 32, 4, x.valid);
  for (int r = 0; r < 4; r++) put_bits(m, kCsumLsb + 36 + 16 * r, 16, x.sum[r]);
  put_bits(m, 347, 8, x.egr_port);
  put_bits(m, 355, 1, x.drop);
  put_bits(m, 357, 1, x.ptp);
  put_bits(m, 358, 1, x.int_md);
}

// The time job prepared for the egress, a PTP update or the INT fields
struct PtpJob {
  bool int_kind = false;
  bool en = false, miss = false, int_miss = false;
  bool field_en = false, lat_en = false;
  int field_pos = 0, lat_pos = 0;
  uint64_t base = 0, lat_base = 0;
  bool csum_en = false, csum_udp = false;
  int csum_pos = 0;
  uint16_t csum_part = 0;
};

struct Result {
  int err = 0;
  int hlen = 0;
  std::vector<uint8_t> region;
  PtpJob ptp;
  // Sums before the final complement, for the stimulus that aims at 0xFFFF
  uint16_t l4_partial[2] = {0, 0};
  bool l4_done[2] = {false, false};
  bool l4_udp[2] = {false, false};
  bool l4_odd[2] = {false, false};
};

bool bit_of(uint64_t v, int i) { return (v >> i) & 1; }

// Checksum cases met by the model, for the coverage check at the end
enum Case {
  V4_EDIT,
  V4_INSERT,
  UDP_EVEN,
  UDP_ODD,
  TCP_EVEN,
  TCP_ODD,
  OVER_V6,
  UDP_ZERO_SENT,
  L4_SKIPPED,
  PTP_INNER_UDP,
  PTP_OUTER_UDP,
  PTP_OUTER_INNER_ZERO,
  PTP_TCP,
  PTP_NO_WORD,
  PTP_INNER_ON_FFFF,
  PTP_OUTER_ON_FFFF,
  PTP_FIELD_ZERO,
  PTP_FIELD_SUM_FFFF,
  PTP_OUTER_FFFF_BOTH,
  PTP_NO_SLOT,
  PTP_SHORT,
  PTP_SECOND_SLOT,
  PTP_DROP,
  PTP_CAPACITY,
  PTP_NO_PROG,
  INT_BOTH,
  INT_TS_ONLY,
  INT_LAT_ONLY,
  INT_WITH_PTP,
  INT_NO_SLOT,
  INT_SHORT_LAT,
  INT_SHORT_TS,
  INT_WRITTEN_BESIDE_SHORT,
  INT_INNER_WORD,
  INT_OUTER_WORD,
  INT_OUTER_INNER_ZERO,
  INT_NO_WORD,
  INT_L4_BETWEEN,
  INT_NEGATIVE_DELAY,
  INT_DROP,
  CASES
};
const char *const kCaseName[CASES] = {"IPv4 edit",
                                      "IPv4 insert",
                                      "UDP even",
                                      "UDP odd",
                                      "TCP even",
                                      "TCP odd",
                                      "L4 over IPv6",
                                      "UDP zero sent as 0xFFFF",
                                      "L4 left alone",
                                      "PTP, inner UDP word",
                                      "PTP, outer UDP word",
                                      "PTP, inner UDP zero",
                                      "PTP, TCP word",
                                      "PTP, no word",
                                      "PTP, inner word 0xFFFF",
                                      "PTP, outer word 0xFFFF",
                                      "PTP, field zero",
                                      "PTP, field sum 0xFFFF",
                                      "PTP, both 0xFFFF, outer",
                                      "PTP, no slot",
                                      "PTP, short slot",
                                      "PTP, second slot",
                                      "PTP with drop",
                                      "PTP, capacity error",
                                      "PTP, no program",
                                      "INT, both fields",
                                      "INT, timestamp alone",
                                      "INT, latency alone",
                                      "INT with PTP",
                                      "INT, no slot",
                                      "INT, short latency",
                                      "INT, short timestamp",
                                      "INT, field beside short",
                                      "INT, inner word",
                                      "INT, outer word",
                                      "INT, inner UDP zero",
                                      "INT, no word",
                                      "INT, L4 between fields",
                                      "INT, negative delay",
                                      "INT with drop"};
int case_count[CASES];
int case_directed[CASES];  // of those, met by directed returns
bool counting = false;
bool directing = false;
uint64_t cases_met = 0;  // every case met since it was last cleared, counted or not
static_assert(CASES <= 64, "cases_met holds one bit a case");

void count(int c) {
  cases_met |= 1ull << c;
  if (counting) case_count[c]++;
  if (counting && directing) case_directed[c]++;
}

int first_emitted(const std::vector<Slot> &slot, const std::vector<int> &start, const std::vector<bool> &emit,
                  int kind_a, int kind_b) {
  for (int k = 0; k < kSlots; k++) {
    if (emit[k] && (slot[k].kind == kind_a || slot[k].kind == kind_b)) return k;
  }
  return -1;
}

// The spec's steps in their written order, one byte at a time.
Result run_model(const uint8_t *phv, const Meta &meta, const uint32_t *benes, const uint32_t *slots,
                 bool loaded, const uint16_t *force_body, uint64_t delay, int32_t egress_delay) {
  Result r;
  r.region.assign(kPhvBytes, 0);
  if (!loaded) {
    if (meta.ptp) count(PTP_NO_PROG);
    r.err = 2;
    return r;
  }

  // Benes network
  std::vector<uint8_t> tmpl(phv, phv + kPhvBytes);
  for (int c = 0; c < kCols; c++) {
    int dim = (c < 9) ? 8 - c : c - 8;
    for (int j = 0; j < kHalf; j++) {
      int p0 = ((j >> dim) << (dim + 1)) | (j & ((1 << dim) - 1));
      int p1 = p0 + (1 << dim);
      if (get_bits(benes, c * kHalf + j, 1)) std::swap(tmpl[p0], tmpl[p1]);
    }
  }

  // Emit, lengths and the concatenation
  std::vector<Slot> slot(kSlots);
  std::vector<bool> emit(kSlots, false);
  std::vector<int> start(kSlots, 0), length(kSlots, 0);
  std::vector<uint8_t> region;
  bool over = false;
  for (int k = 0; k < kSlots; k++) {
    slot[k] = read_slot(slots, k);
    emit[k] = slot[k].en && bit_of(meta.hv, slot[k].hv_idx);
    if (!emit[k]) continue;
    int width = slot[k].len_width > 8 ? 8 : slot[k].len_width;
    int field = (phv[slot[k].len_byte] >> slot[k].len_shift) & ((1 << width) - 1);
    static const int scale[4] = {0, 1, 4, 8};
    int len = slot[k].len_const + field * scale[slot[k].len_mode];
    if (len > slot[k].cap) over = true;
    start[k] = static_cast<int>(region.size());
    length[k] = len;
    for (int i = 0; i < len; i++) {
      int t = slot[k].pos + i;
      region.push_back(t < kPhvBytes ? tmpl[t] : 0);
    }
  }
  int hlen = static_cast<int>(region.size());
  if (over || hlen > kPhvBytes) {
    if (meta.ptp) count(PTP_CAPACITY);
    r.err = 1;
    return r;
  }
  region.resize(kPhvBytes, 0);

  auto hv_parsed = [&](int k) { return bit_of(meta.hv_parse, slot[k].hv_idx); };
  auto put16 = [&](int at, uint16_t v) {
    region[at] = static_cast<uint8_t>(v >> 8);
    region[at + 1] = static_cast<uint8_t>(v & 0xFF);
  };

  // IPv4 headers
  for (int v = 0; v < 2; v++) {
    int k = first_emitted(slot, start, emit, v == 0 ? V4_OUT : V4_IN, -1);
    if (k < 0 || length[k] < 12) continue;
    int a = start[k];
    uint64_t t = 0;
    for (int p = 0; p < length[k]; p += 2) {
      uint32_t hi = (p == 10) ? 0 : region[a + p];
      uint32_t lo = (p + 1 < length[k] && p + 1 != 11) ? region[a + p + 1] : 0;
      t += (hi << 8) | lo;
    }
    uint16_t s = fold(t);
    bool edit = hv_parsed(k) && ((meta.valid >> v) & 1);
    count(edit ? V4_EDIT : V4_INSERT);
    uint16_t value = edit ? inv16(fold(uint64_t(s) + meta.sum[v])) : inv16(s);
    put16(a + 10, value);
  }

  // L4 headers, inner first
  int l4_slot[2] = {-1, -1};
  int l4_word[2] = {0, 0};
  for (int v = 1; v >= 0; v--) {
    int k = first_emitted(slot, start, emit, v == 0 ? UDP_OUT : UDP_IN, v == 0 ? TCP_OUT : TCP_IN);
    if (k < 0) continue;
    bool udp = slot[k].kind == UDP_OUT || slot[k].kind == UDP_IN;
    int word = udp ? 6 : 16;
    int l4 = start[k];
    if (!hv_parsed(k) || !((meta.valid >> (2 + v)) & 1) || l4 + word + 2 > hlen) {
      count(L4_SKIPPED);
      continue;
    }
    uint64_t t = 0;
    int ip = first_emitted(slot, start, emit, v == 0 ? V4_OUT : V4_IN, v == 0 ? V6_OUT : V6_IN);
    if (ip >= 0) {
      bool v6 = slot[ip].kind == V6_OUT || slot[ip].kind == V6_IN;
      if (v6) count(OVER_V6);
      int from = start[ip] + (v6 ? 8 : 12);
      int to = start[ip] + (v6 ? 40 : 20);
      for (int p = from; p < to; p += 2) {
        uint32_t hi = p < kPhvBytes ? region[p] : 0;
        uint32_t lo = p + 1 < kPhvBytes ? region[p + 1] : 0;
        t += (hi << 8) | lo;
      }
    }
    t += udp ? 17 : 6;
    t += (meta.l4len[v] + hlen - l4) & 0xFFFF;
    for (int p = l4; p < hlen; p += 2) {
      uint32_t hi = (p == l4 + word) ? 0 : region[p];
      uint32_t lo = (p + 1 < hlen && p + 1 != l4 + word + 1) ? region[p + 1] : 0;
      t += (hi << 8) | lo;
    }
    uint16_t s = fold(t);
    bool odd = (hlen - l4) & 1;
    uint16_t body = force_body ? force_body[v] : static_cast<uint16_t>(meta.sum[2 + v]);
    if (odd) body = swap16(body);
    r.l4_partial[v] = s;
    r.l4_done[v] = true;
    r.l4_udp[v] = udp;
    r.l4_odd[v] = odd;
    uint16_t value = inv16(fold(uint64_t(s) + body));
    count(udp ? (odd ? UDP_ODD : UDP_EVEN) : (odd ? TCP_ODD : TCP_EVEN));
    if (udp && value == 0) {
      value = 0xFFFF;
      count(UDP_ZERO_SENT);
    }
    put16(l4 + word, value);
    l4_slot[v] = k;
    l4_word[v] = l4 + word;
  }

  // PTP job: field, time terms and the checksum word left to adjust
  if (meta.ptp && meta.drop) count(PTP_DROP);
  if (meta.ptp && !meta.drop) {
    int k = first_emitted(slot, start, emit, PTP, -1);
    for (int j = k + 1; k >= 0 && j < kSlots; j++) {
      if (emit[j] && slot[j].kind == PTP) count(PTP_SECOND_SLOT);
    }
    if (k < 0 || length[k] < kPtpMinSlot) {
      count(k < 0 ? PTP_NO_SLOT : PTP_SHORT);
      r.ptp.miss = true;
    } else {
      r.ptp.en = true;
      r.ptp.field_en = true;
      r.ptp.field_pos = start[k] + kPtpFieldOff;
      uint64_t c = 0;
      for (int i = 0; i < 8; i++) c = (c << 8) | region[r.ptp.field_pos + i];
      r.ptp.base = c - meta.ts + delay;
      uint64_t words = 0;
      for (int i = 0; i < 4; i++) words += (c >> (16 * i)) & 0xFFFF;
      if (c == 0) count(PTP_FIELD_ZERO);
      if (fold(words) == 0xFFFF) count(PTP_FIELD_SUM_FFFF);
      int v = -1;
      if (l4_slot[1] >= 0 && l4_slot[1] < k) {
        v = 1;
      } else if (l4_slot[0] >= 0 && l4_slot[0] < k) {
        v = 0;
        int inner = first_emitted(slot, start, emit, UDP_IN, -1);
        if (inner >= 0 && inner < k && !((meta.valid >> 3) & 1)) count(PTP_OUTER_INNER_ZERO);
      }
      if (v < 0) {
        count(PTP_NO_WORD);
      } else {
        int kind = slot[l4_slot[v]].kind;
        r.ptp.csum_en = true;
        r.ptp.csum_udp = kind == UDP_OUT || kind == UDP_IN;
        r.ptp.csum_pos = l4_word[v];
        uint16_t word = static_cast<uint16_t>((region[l4_word[v]] << 8) | region[l4_word[v] + 1]);
        uint64_t m = 0;
        for (int i = 0; i < 4; i++) m += (c >> (16 * i)) & 0xFFFF;
        r.ptp.csum_part = fold(uint64_t(inv16(word)) + inv16(fold(m)));
        if (!r.ptp.csum_udp) count(PTP_TCP);
        else count(v == 1 ? PTP_INNER_UDP : PTP_OUTER_UDP);
        if (word == 0xFFFF) count(v == 1 ? PTP_INNER_ON_FFFF : PTP_OUTER_ON_FFFF);
        if (word == 0xFFFF && v == 0 && r.ptp.csum_udp && fold(m) == 0xFFFF) count(PTP_OUTER_FFFF_BOTH);
      }
    }
  }

  // INT job: the fields of the first emitted slot of each kind, and the
  // checksum word ahead of the first field written
  if (meta.int_md && meta.drop) count(INT_DROP);
  if (meta.int_md && !meta.drop) {
    int kl = first_emitted(slot, start, emit, INT_LAT, -1);
    int kt = first_emitted(slot, start, emit, INT_TS, -1);
    bool lat_ok = kl >= 0 && length[kl] >= kIntLatBytes;
    bool ts_ok = kt >= 0 && length[kt] >= kIntTsBytes;
    bool lat_short = kl >= 0 && !lat_ok;
    bool ts_short = kt >= 0 && !ts_ok;
    r.ptp.int_miss = meta.ptp || (kl < 0 && kt < 0) || lat_short || ts_short;
    if (meta.ptp) count(INT_WITH_PTP);
    else if (kl < 0 && kt < 0) count(INT_NO_SLOT);
    if (lat_short) count(INT_SHORT_LAT);
    if (ts_short) count(INT_SHORT_TS);
    if (!meta.ptp && (lat_ok || ts_ok)) {
      count(lat_ok && ts_ok ? INT_BOTH : ts_ok ? INT_TS_ONLY : INT_LAT_ONLY);
      if (lat_short || ts_short) count(INT_WRITTEN_BESIDE_SHORT);
      if (egress_delay < 0) count(INT_NEGATIVE_DELAY);
      r.ptp.int_kind = true;
      r.ptp.en = true;
      r.ptp.field_en = ts_ok;
      r.ptp.lat_en = lat_ok;
      r.ptp.field_pos = ts_ok ? start[kt] : 0;
      r.ptp.lat_pos = lat_ok ? start[kl] : 0;
      r.ptp.base = static_cast<uint64_t>(static_cast<int64_t>(egress_delay));
      r.ptp.lat_base = delay - meta.ts;
      uint64_t m = 0;
      if (ts_ok) {
        for (int i = 0; i < kIntTsBytes; i += 2) m += (region[start[kt] + i] << 8) | region[start[kt] + i + 1];
      }
      if (lat_ok) {
        for (int i = 0; i < kIntLatBytes; i += 2) m += (region[start[kl] + i] << 8) | region[start[kl] + i + 1];
      }
      int first = (lat_ok && ts_ok) ? (kl < kt ? kl : kt) : (lat_ok ? kl : kt);
      int last = (lat_ok && ts_ok) ? (kl < kt ? kt : kl) : first;
      for (int v = 0; v < 2; v++) {
        if (l4_slot[v] > first && l4_slot[v] < last) count(INT_L4_BETWEEN);
      }
      int v = -1;
      if (l4_slot[1] >= 0 && l4_slot[1] < first) {
        v = 1;
      } else if (l4_slot[0] >= 0 && l4_slot[0] < first) {
        v = 0;
        int inner = first_emitted(slot, start, emit, UDP_IN, -1);
        if (inner >= 0 && inner < first && !((meta.valid >> 3) & 1)) count(INT_OUTER_INNER_ZERO);
      }
      if (v < 0) {
        count(INT_NO_WORD);
      } else {
        int kind = slot[l4_slot[v]].kind;
        r.ptp.csum_en = true;
        r.ptp.csum_udp = kind == UDP_OUT || kind == UDP_IN;
        r.ptp.csum_pos = l4_word[v];
        uint16_t word = static_cast<uint16_t>((region[l4_word[v]] << 8) | region[l4_word[v] + 1]);
        r.ptp.csum_part = fold(uint64_t(inv16(word)) + inv16(fold(m)));
        count(v == 1 ? INT_INNER_WORD : INT_OUTER_WORD);
      }
    }
  }

  r.hlen = hlen;
  r.region = region;
  return r;
}

// STIMULUS
// A program lays slots out in the template in emit order, with protocol
// slots in their usual places and random fillers between them.
struct Shape {
  int kind, len_mode, len_shift, len_width, len_const, cap;
};

Shape filler(ppu::Rng &rng) {
  Shape s{NONE, 0, 0, 0, 0, 0};
  if (rng.chance(30)) {
    s.len_mode = 1 + rng.below(3);
    s.len_shift = rng.below(4);
    s.len_width = 1 + rng.below(4);
    s.len_const = rng.below(9);
    int most = s.len_const + ((1 << s.len_width) - 1) * (s.len_mode == 1 ? 1 : s.len_mode == 2 ? 4 : 8);
    s.cap = most - rng.below(most / 3 + 1);
  } else {
    s.len_const = 1 + rng.below(24);
    s.cap = s.len_const + rng.below(4);
  }
  return s;
}

Shape ip_shape(bool v6, int level) {
  if (v6) return Shape{level ? V6_IN : V6_OUT, 0, 0, 0, 40, 40};
  return Shape{level ? V4_IN : V4_OUT, 2, 0, 4, 0, 60};
}

Shape l4_shape(bool udp, int level) {
  if (udp) return Shape{level ? UDP_IN : UDP_OUT, 0, 0, 0, 8, 8};
  return Shape{level ? TCP_IN : TCP_OUT, 2, 4, 4, 0, 60};
}

// A PTP header of 34 bytes, a short one, or one whose length field puts it
// on either side of the 16 bytes that hold the correctionField.
Shape ptp_shape(ppu::Rng &rng) {
  uint32_t pick = rng.below(100);
  if (pick < 70) {
    int cap = 34 + rng.below(11);
    return Shape{PTP, 0, 0, 0, 34, cap};
  }
  if (pick < 85) {
    int len = 8 + rng.below(8);
    return Shape{PTP, 0, 0, 0, len, len};
  }
  return Shape{PTP, 2, 0, 4, 0, 44};
}

// INT time field slots: mostly the full field, sometimes shorter by a
// constant or by a length field.
Shape int_shape(ppu::Rng &rng, bool ts) {
  int bytes = ts ? kIntTsBytes : kIntLatBytes;
  int kind = ts ? INT_TS : INT_LAT;
  uint32_t pick = rng.below(100);
  if (pick < 50) return Shape{kind, 0, 0, 0, bytes, bytes};
  if (pick < 60) {
    int len = bytes / 2 + static_cast<int>(rng.below(bytes / 2));
    return Shape{kind, 0, 0, 0, len, len};
  }
  return Shape{kind, 1, 0, ts ? 4 : 3, 0, bytes + 4};
}

void make_program(uint32_t seed, uint32_t *benes, uint32_t *slots) {
  ppu::Rng rng(seed);
  for (int w = 0; w < kCols * kHalf / 32; w++) benes[w] = static_cast<uint32_t>(rng.next());
  std::memset(slots, 0, sizeof(uint32_t) * (kSlots * kSlotW / 32));

  // PTP slots ahead of every L4 slot, between the levels and after the inner
  // L4 slot. Slots are emitted at random, so the first emitted one, the PTP
  // slot, changes from packet to packet. The protocol slots and a PTP slot
  // after them are kept, and optional slots are dropped at random until the
  // template holds the rest.
  std::vector<Shape> order;
  std::vector<bool> optional;
  auto add = [&](const Shape &shape, bool may_drop) {
    order.push_back(shape);
    optional.push_back(may_drop);
  };
  // INT slots may sit ahead of every L4 slot, between the levels and after
  // the inner L4 slot, with other metadata fields around them in bitmap
  // order. Each return emits them at random, so its first emitted slot of
  // a kind can lie on either side of an L4 slot.
  enum { INT_AHEAD, INT_MIDDLE, INT_AFTER, INT_PLACES };
  static const int int_chance[INT_PLACES] = {20, 50, 85};
  bool int_at[INT_PLACES];
  for (int i = 0; i < INT_PLACES; i++) int_at[i] = rng.chance(int_chance[i]);
  bool lat_first = rng.chance(80);
  // A split program has one kind between the levels and the other after
  // them, so the inner L4 slot lies between the two fields.
  bool split = rng.chance(25);
  if (split) {
    int_at[INT_AHEAD] = false;
    int_at[INT_MIDDLE] = true;
    int_at[INT_AFTER] = true;
  }
  auto add_int = [&](bool ts) {
    if (!split && !rng.chance(75)) return;
    if (rng.chance(30)) add(Shape{NONE, 0, 0, 0, 4, 4}, true);
    add(int_shape(rng, ts), false);
  };
  auto add_int_pair = [&](int place) {
    if (!int_at[place]) return;
    if (!split || place == INT_MIDDLE) add_int(!lat_first);
    if (!split || place == INT_AFTER) add_int(lat_first);
  };
  add_int_pair(INT_AHEAD);
  if (rng.chance(30)) add(ptp_shape(rng), true);
  for (int level = 0; level < 2; level++) {
    int before = rng.below(3);
    for (int i = 0; i < before; i++) add(filler(rng), true);
    bool v6 = rng.chance(40);
    add(ip_shape(v6, level), false);
    if (rng.chance(30)) add(filler(rng), true);
    // A second L4 slot of the other protocol, as for a graph that takes
    // either, gives packets of one program both kinds.
    bool udp = rng.chance(level == 0 || int_at[INT_AFTER] ? 75 : 50);
    add(l4_shape(udp, level), false);
    if (rng.chance(60)) add(l4_shape(!udp, level), true);
    if (level == 0 && rng.chance(60)) add(ptp_shape(rng), true);
    if (level == 0) add_int_pair(INT_MIDDLE);
  }
  add_int_pair(INT_AFTER);
  if (rng.chance(20)) add(filler(rng), true);
  if (rng.chance(50)) {
    add(Shape{PTP, 0, 0, 0, 34, 34 + static_cast<int>(rng.below(11))}, false);
  } else {
    add(Shape{PTP, 2, 0, 4, 0, 44}, false);
  }
  if (rng.chance(60)) add(ptp_shape(rng), true);

  constexpr int kMaxGap = 7;
  auto room = [&]() {
    int used = 8;
    for (const Shape &shape : order) used += shape.cap + kMaxGap;
    return used <= kPhvBytes;
  };
  while (!room()) {
    std::vector<int> can_drop;
    for (int k = 0; k < static_cast<int>(order.size()); k++) {
      if (optional[k]) can_drop.push_back(k);
    }
    int k = can_drop[rng.below(static_cast<uint32_t>(can_drop.size()))];
    order.erase(order.begin() + k);
    optional.erase(optional.begin() + k);
  }
  while (order.size() < 24 && rng.chance(80)) add(filler(rng), true);

  // Length bytes are distinct so that every slot sees its own length field.
  std::vector<int> len_bytes(kPhvBytes);
  for (int b = 0; b < kPhvBytes; b++) len_bytes[b] = b;
  for (int b = kPhvBytes - 1; b > 0; b--) std::swap(len_bytes[b], len_bytes[rng.below(b + 1)]);

  int pos = rng.below(8);
  int hv_base = rng.below(64);
  for (int k = 0; k < static_cast<int>(order.size()) && k < kSlots; k++) {
    const Shape &s = order[k];
    if (pos + s.cap > kPhvBytes) break;
    Slot slot{};
    slot.en = !optional[k] || rng.chance(95);
    slot.hv_idx = (hv_base + k) % 64;
    slot.pos = pos;
    slot.cap = s.cap;
    slot.len_mode = s.len_mode;
    slot.len_byte = len_bytes[k];
    slot.len_shift = s.len_shift;
    slot.len_width = s.len_width;
    slot.len_const = s.len_const;
    slot.kind = s.kind;
    write_slot(slots, k, slot);
    pos += s.cap + (rng.chance(30) ? rng.below(kMaxGap + 1) : 0);
  }
}

// Sets the correctionField of the first emitted PTP slot to zero, or to a
// value whose word sum is 0xFFFF, through the PHV bytes that the Benes
// network routes there. Returns false when a length field sits among them.
bool force_field(ppu::Rng &rng, uint8_t *phv, const Meta &m, const uint32_t *benes, const uint32_t *slots,
                 bool *sum_ffff) {
  std::vector<int> source(kPhvBytes);
  for (int t = 0; t < kPhvBytes; t++) source[t] = t;
  for (int c = 0; c < kCols; c++) {
    int dim = (c < 9) ? 8 - c : c - 8;
    for (int j = 0; j < kHalf; j++) {
      int p0 = ((j >> dim) << (dim + 1)) | (j & ((1 << dim) - 1));
      int p1 = p0 + (1 << dim);
      if (get_bits(benes, c * kHalf + j, 1)) std::swap(source[p0], source[p1]);
    }
  }
  int k = -1;
  for (int j = 0; j < kSlots && k < 0; j++) {
    Slot s = read_slot(slots, j);
    if (s.en && bit_of(m.hv, s.hv_idx) && s.kind == PTP) k = j;
  }
  if (k < 0) return false;
  int at = read_slot(slots, k).pos + kPtpFieldOff;
  if (at + 8 > kPhvBytes) return false;
  for (int j = 0; j < kSlots; j++) {
    Slot s = read_slot(slots, j);
    for (int i = 0; i < 8; i++) {
      if (s.en && s.len_mode != 0 && source[at + i] == s.len_byte) return false;
    }
  }
  uint64_t c = 0;
  *sum_ffff = rng.chance(50);
  if (*sum_ffff) {
    uint64_t w[3] = {rng.below(65536), rng.below(65536), rng.below(65536)};
    c = (w[0] << 48) | (w[1] << 32) | (w[2] << 16) | inv16(fold(w[0] + w[1] + w[2]));
  }
  for (int i = 0; i < 8; i++) phv[source[at + i]] = static_cast<uint8_t>(c >> (56 - 8 * i));
  return true;
}

void make_return(uint32_t seed, const uint32_t *benes, const uint32_t *slots, uint32_t id, int mode,
                 uint32_t *phv_words, uint32_t *meta_words) {
  ppu::Rng rng(seed);
  uint8_t phv[kPhvBytes];
  for (int b = 0; b < kPhvBytes; b++) phv[b] = static_cast<uint8_t>(rng.next());

  Meta m{};
  m.id = id & 0xFFFF;
  m.hv = rng.next();
  m.hv_parse = m.hv;
  m.pay_off = rng.below(257);
  m.l4len[0] = rng.below(65536);
  m.l4len[1] = rng.below(65536);
  m.valid = 0xF;
  for (int r = 0; r < 4; r++) m.sum[r] = rng.below(65536);
  m.egr_port = rng.below(256);
  m.drop = rng.chance(5);
  m.ptp = rng.chance(50);
  m.int_md = rng.chance(50);
  m.ts = rng.next();

  // length fields: mostly inside the capacity, sometimes just over it
  bool overflow = rng.chance(8);
  for (int k = 0; k < kSlots; k++) {
    Slot s = read_slot(slots, k);
    if (!s.en) continue;
    if (rng.chance(15)) m.hv ^= (1ull << s.hv_idx);      // removal and insertion
    if (rng.chance(10)) m.hv_parse ^= (1ull << s.hv_idx);
    if (s.len_mode == 0) continue;
    static const int scale[4] = {0, 1, 4, 8};
    int width = s.len_width > 8 ? 8 : s.len_width;
    int most = ((1 << width) - 1);
    int limit = (s.cap - s.len_const) / scale[s.len_mode];
    if (limit > most) limit = most;
    int field = rng.below(limit + 1);
    if (s.kind == V4_OUT || s.kind == V4_IN || s.kind == TCP_OUT || s.kind == TCP_IN) {
      field = 5 + rng.below(limit - 4);
    }
    if (overflow && limit < most && rng.chance(30)) field = limit + 1 + rng.below(most - limit);
    int keep_mask = ~(((1 << width) - 1) << s.len_shift);
    phv[s.len_byte] = static_cast<uint8_t>((phv[s.len_byte] & keep_mask) | (field << s.len_shift));
  }
  for (int r = 0; r < 4; r++) {
    if (rng.chance(10)) m.valid &= ~(1u << r);
  }
  // Match-action marks most INT time field slots of an INT return valid.
  uint32_t int_emit = rng.chance(50) ? 85 : 35;
  for (int k = 0; m.int_md && k < kSlots; k++) {
    Slot s = read_slot(slots, k);
    if (s.en && (s.kind == INT_LAT || s.kind == INT_TS)) {
      if (rng.chance(int_emit)) m.hv |= 1ull << s.hv_idx;
      else m.hv &= ~(1ull << s.hv_idx);
    }
  }
  // Many PTP and INT returns keep every L4 header, so that a checksum word
  // is often written ahead of the time fields.
  if ((m.ptp || m.int_md) && rng.chance(40)) {
    for (int k = 0; k < kSlots; k++) {
      Slot s = read_slot(slots, k);
      if (s.en && s.kind >= UDP_OUT && s.kind <= TCP_IN) {
        m.hv |= 1ull << s.hv_idx;
        m.hv_parse |= 1ull << s.hv_idx;
      }
    }
  }
  // an inner UDP checksum of zero sends the PTP adjustment to the outer one
  if ((m.ptp || m.int_md) && rng.chance(20)) m.valid &= ~8u;
  // The tunnel case of an INT return: every L4 header kept and an inner UDP
  // checksum of zero, so the outer word takes the adjustment.
  if (m.int_md && rng.chance(20)) {
    m.valid &= ~8u;
    for (int k = 0; k < kSlots; k++) {
      Slot s = read_slot(slots, k);
      if (s.en && s.kind >= UDP_OUT && s.kind <= TCP_IN) {
        m.hv |= 1ull << s.hv_idx;
        m.hv_parse |= 1ull << s.hv_idx;
      }
    }
  }

  // PTP returns are aimed at UDP zero results more often, and most often
  // with a field whose word sum is 0xFFFF, because only that pair tells the
  // two zeros of the sum apart.
  bool sum_ffff = false;
  bool forced = m.ptp && rng.chance(30) && force_field(rng, phv, m, benes, slots, &sum_ffff);
  bool aim = mode == 1 || ((m.ptp || m.int_md) && rng.chance(15)) || (forced && sum_ffff && rng.chance(80));

  // mode 1 aims the UDP results at zero, to see them sent as 0xFFFF
  if (aim) {
    uint16_t body[2] = {static_cast<uint16_t>(m.sum[2]), static_cast<uint16_t>(m.sum[3])};
    for (int v = 1; v >= 0; v--) {
      Result r = run_model(phv, m, benes, slots, true, body, 0, 0);
      if (!r.l4_done[v] || !r.l4_udp[v]) continue;
      uint16_t aligned = static_cast<uint16_t>(0xFFFF - r.l4_partial[v]);
      body[v] = r.l4_odd[v] ? swap16(aligned) : aligned;
      m.sum[2 + v] = body[v];
    }
  }

  ppu::put_bytes(phv_words, phv, kPhvBytes);
  write_meta(meta_words, m);
}

// DIRECTED CASES
// A case that the random traffic missed is built on purpose. Programs and
// returns come from the generators above, and a draw is kept only when the
// model meets the case with it.
constexpr int kSearchPrograms = 64;
constexpr int kSearchReturns = 2000;

bool meets(int target, const uint32_t *phv_words, const uint32_t *meta_words, const uint32_t *benes,
           const uint32_t *slots, bool loaded, int32_t egress_delay) {
  uint8_t phv[kPhvBytes];
  ppu::get_bytes(phv_words, phv, kPhvBytes);
  Meta m = read_meta(meta_words);
  cases_met = 0;
  run_model(phv, m, benes, slots, loaded, nullptr, 0, egress_delay);
  return (cases_met >> target) & 1;
}

// The same seed and program give the same return, so the bench can redo a
// search that succeeded here.
bool find_return(int target, uint32_t seed, const uint32_t *benes, const uint32_t *slots, bool loaded,
                 int32_t egress_delay, uint32_t id, uint32_t *phv_words, uint32_t *meta_words, int *draws) {
  ppu::Rng rng(seed);
  for (int i = 0; i < kSearchReturns; i++) {
    uint32_t draw_seed = static_cast<uint32_t>(rng.next());
    int mode = rng.chance(10) ? 1 : 0;
    make_return(draw_seed, benes, slots, id, mode, phv_words, meta_words);
    if (meets(target, phv_words, meta_words, benes, slots, loaded, egress_delay)) {
      *draws = i + 1;
      return true;
    }
  }
  return false;
}

}  // namespace

extern "C" void dprs_gen_program(int seed, svBitVecVal *benes, svBitVecVal *slots) {
  make_program(static_cast<uint32_t>(seed), benes, slots);
}

extern "C" void dprs_gen_return(int seed, const svBitVecVal *benes, const svBitVecVal *slots, int id, int mode,
                                svBitVecVal *phv, svBitVecVal *meta) {
  make_return(static_cast<uint32_t>(seed), benes, slots, static_cast<uint32_t>(id), mode, phv, meta);
}

extern "C" void dprs_explain(const svBitVecVal *phv_words, const svBitVecVal *meta_words, const svBitVecVal *slots) {
  uint8_t phv[kPhvBytes];
  ppu::get_bytes(phv_words, phv, kPhvBytes);
  Meta m = read_meta(meta_words);
  int at = 0;
  for (int k = 0; k < kSlots; k++) {
    Slot s = read_slot(slots, k);
    if (!s.en || !bit_of(m.hv, s.hv_idx)) continue;
    int width = s.len_width > 8 ? 8 : s.len_width;
    static const int scale[4] = {0, 1, 4, 8};
    int len = s.len_const + ((phv[s.len_byte] >> s.len_shift) & ((1 << width) - 1)) * scale[s.len_mode];
    std::printf("  slot %d kind %d pos %d cap %d len %d at %d parsed %d\n", k, s.kind, s.pos, s.cap, len, at,
                static_cast<int>(bit_of(m.hv_parse, s.hv_idx)));
    at += len;
  }
  std::printf("  valid %x ptp %u drop %u\n", m.valid, m.ptp, m.drop);
}

extern "C" void dprs_model(const svBitVecVal *phv_words, const svBitVecVal *meta_words, const svBitVecVal *benes,
                           const svBitVecVal *slots, int loaded, int64_t delay, int egress_delay,
                           svBitVecVal *hdr, int *hlen, int *err, int *kind, int *ptp_en, int *ptp_miss,
                           int *int_miss, int *field_en, int *field_pos, int *lat_en, int *lat_pos, int64_t *base,
                           int64_t *lat_base, int *csum_en, int *csum_udp, int *csum_pos, int *csum_part) {
  uint8_t phv[kPhvBytes];
  ppu::get_bytes(phv_words, phv, kPhvBytes);
  Meta m = read_meta(meta_words);
  counting = true;
  Result r = run_model(phv, m, benes, slots, loaded != 0, nullptr, static_cast<uint64_t>(delay),
                       static_cast<int32_t>(egress_delay));
  counting = false;
  ppu::put_bytes(hdr, r.region.data(), kPhvBytes);
  *hlen = r.hlen;
  *err = r.err;
  *kind = r.ptp.int_kind;
  *ptp_en = r.ptp.en;
  *ptp_miss = r.ptp.miss;
  *int_miss = r.ptp.int_miss;
  *field_en = r.ptp.field_en;
  *field_pos = r.ptp.field_pos;
  *lat_en = r.ptp.lat_en;
  *lat_pos = r.ptp.lat_pos;
  *base = static_cast<int64_t>(r.ptp.base);
  *lat_base = static_cast<int64_t>(r.ptp.lat_base);
  *csum_en = r.ptp.csum_en;
  *csum_udp = r.ptp.csum_udp;
  *csum_pos = r.ptp.csum_pos;
  *csum_part = r.ptp.csum_part;
}

// Prints the cases met and returns how many of them never came up.
extern "C" int dprs_cases_missed() {
  int missed = 0;
  for (int c = 0; c < CASES; c++) {
    std::printf("  %-24s %5d  directed %d\n", kCaseName[c], case_count[c], case_directed[c]);
    if (case_count[c] == 0) missed++;
  }
  return missed;
}

// The first case after AFTER that a return can still be aimed at. Only a
// return with no program loaded meets the no-program case, and it meets
// no other. With ALL set, a case counts as missed until a directed return
// has met it.
extern "C" int dprs_next_case(int loaded, int after, int all) {
  for (int c = after + 1; c < CASES; c++) {
    if ((c == PTP_NO_PROG) == (loaded != 0)) continue;
    if ((all ? case_directed[c] : case_count[c]) == 0) return c;
  }
  return -1;
}

extern "C" int dprs_case_directed(int c) { return case_directed[c]; }

extern "C" void dprs_case_phase(int directed) { directing = directed != 0; }

// Draws programs from SEED on until one has a return that meets the case.
// The return is redrawn by dprs_case_return from RETURN_SEED, with the
// egress delay register set to EGRESS_DELAY.
extern "C" int dprs_case_program(int target, int seed, svBitVecVal *benes, svBitVecVal *slots, int *return_seed,
                                 int *egress_delay) {
  ppu::Rng rng(static_cast<uint32_t>(seed));
  uint32_t phv[kPhvBytes / 4];
  uint32_t meta[(kMetaW + 31) / 32];
  for (int p = 0; p < kSearchPrograms; p++) {
    uint32_t program_seed = static_cast<uint32_t>(rng.next());
    uint32_t search_seed = static_cast<uint32_t>(rng.next());
    int32_t delay = static_cast<int32_t>(rng.next());
    int draws = 0;
    make_program(program_seed, benes, slots);
    if (find_return(target, search_seed, benes, slots, true, delay, 0, phv, meta, &draws)) {
      *return_seed = static_cast<int>(search_seed);
      *egress_delay = delay;
      std::printf("directed case '%s': program %d, return %d of the draws\n", kCaseName[target], p + 1, draws);
      return 1;
    }
  }
  std::printf("directed case '%s': no return of %d programs meets it\n", kCaseName[target], kSearchPrograms);
  return 0;
}

extern "C" int dprs_case_return(int target, int seed, const svBitVecVal *benes, const svBitVecVal *slots,
                                int loaded, int egress_delay, int id, svBitVecVal *phv, svBitVecVal *meta) {
  int draws = 0;
  return find_return(target, static_cast<uint32_t>(seed), benes, slots, loaded != 0, egress_delay,
                     static_cast<uint32_t>(id), phv, meta, &draws);
}
