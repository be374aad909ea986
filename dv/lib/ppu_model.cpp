#include "ppu_model.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <sstream>

#include "ppu_net.h"
#include "ppu_util.h"

namespace ppu {

// METADATA

void pack_meta(const Meta &m, uint32_t *w) {
  for (int i = 0; i < kMetaWords; i++) w[i] = 0;
  put_bits(w, 0, 16, m.id);
  put_bits(w, 16, 8, m.port);
  put_bits(w, 24, 64, m.ts);
  put_bits(w, 88, 9, m.wlen);
  put_bits(w, 97, 1, m.trunc);
  put_bits(w, 98, 3, m.err_code);
  put_bits(w, 101, 5, m.err_flags);
  put_bits(w, 106, 4, m.stop_stage);
  put_bits(w, 110, 64, m.hv);
  put_bits(w, 174, 64, m.hv_parse);
  put_bits(w, 238, 9, m.pay_off);
  put_bits(w, 247, 16, m.l4len[0]);
  put_bits(w, 263, 16, m.l4len[1]);
  put_bits(w, 279, 4, m.csum_valid);
  for (int r = 0; r < 4; r++) put_bits(w, 283 + 16 * r, 16, m.sum[r]);
  put_bits(w, 347, 8, m.egr_port);
  put_bits(w, 355, 1, m.drop);
  put_bits(w, 356, 1, m.bank);
  put_bits(w, 357, 1, m.ptp);
  put_bits(w, 358, 1, m.int_md);
  put_bits(w, 359, 4, m.copies);
}

Meta unpack_meta(const uint32_t *w) {
  Meta m;
  m.id = static_cast<uint32_t>(get_bits(w, 0, 16));
  m.port = static_cast<uint32_t>(get_bits(w, 16, 8));
  m.ts = get_bits(w, 24, 64);
  m.wlen = static_cast<uint32_t>(get_bits(w, 88, 9));
  m.trunc = get_bits(w, 97, 1);
  m.err_code = static_cast<uint32_t>(get_bits(w, 98, 3));
  m.err_flags = static_cast<uint32_t>(get_bits(w, 101, 5));
  m.stop_stage = static_cast<uint32_t>(get_bits(w, 106, 4));
  m.hv = get_bits(w, 110, 64);
  m.hv_parse = get_bits(w, 174, 64);
  m.pay_off = static_cast<uint32_t>(get_bits(w, 238, 9));
  m.l4len[0] = static_cast<uint16_t>(get_bits(w, 247, 16));
  m.l4len[1] = static_cast<uint16_t>(get_bits(w, 263, 16));
  m.csum_valid = static_cast<uint32_t>(get_bits(w, 279, 4));
  for (int r = 0; r < 4; r++) m.sum[r] = static_cast<uint16_t>(get_bits(w, 283 + 16 * r, 16));
  m.egr_port = static_cast<uint32_t>(get_bits(w, 347, 8));
  m.drop = get_bits(w, 355, 1);
  m.bank = static_cast<uint32_t>(get_bits(w, 356, 1));
  m.ptp = get_bits(w, 357, 1);
  m.int_md = get_bits(w, 358, 1);
  m.copies = static_cast<uint32_t>(get_bits(w, 359, 4));
  return m;
}

// CHECKSUM HELPERS

uint16_t ipv4_residue(const uint8_t *header, int bytes) {
  uint64_t s = word_sum(header, 0, bytes);
  uint16_t hc = bytes >= 12 ? static_cast<uint16_t>(header[10] << 8 | header[11]) : 0;
  s -= hc;
  return fold(static_cast<uint64_t>(inv16(hc)) + inv16(fold(s)));
}

bool ipv4_header_ok(const uint8_t *header, int bytes) { return fold(word_sum(header, 0, bytes)) == 0xFFFF; }

// PARSER

namespace {

struct Level {
  uint64_t pseudo = 0;
  uint32_t plen = 0;
  int pend = 0;
  bool l4 = false;
  int l4_off = 0;
  bool udp = false;
};

int kind_level(int kind) { return (kind == 2 || kind == 4 || kind == 7 || kind == 8) ? 1 : 0; }

void set_error(Meta &m, int code) {
  m.err_flags |= 1u << (code - 1);
  if (!m.err_code) m.err_code = static_cast<uint32_t>(code);
}

}  // namespace

void model_parse(const Tables &tables, const uint8_t *window, int wlen, bool trunc, ParseOut &out, bool trace) {
  std::memset(out.phv, 0, sizeof(out.phv));
  out.meta = Meta();
  std::fill(out.hit, out.hit + kStages, -1);
  out.trace.clear();
  Meta &m = out.meta;
  m.wlen = static_cast<uint32_t>(wlen);
  m.trunc = trunc;

  auto W = [&](int p) -> uint8_t { return (p >= 0 && p < wlen && p < kWindowBytes) ? window[p] : 0; };

  int state = tables.start_state;
  KeyControl kctl = tables.start_kctl;
  int off = 0;
  int vlan = 0;
  int mpls = 0;
  int mark = -1;
  bool ended = false;
  int H = 0;
  Level level[2];

  auto with_mark = [&](int at) { return mark >= 0 ? std::min(at, mark) : at; };

  for (int s = 0; s < tables.stages && !ended; s++) {
    uint8_t LA[kLookahead];
    for (int i = 0; i < kLookahead; i++) LA[i] = W(off + i);

    // key
    bool overrun = false;
    uint64_t key_in = 0;
    uint64_t select = 0;
    for (size_t k = 0; k < kctl.bytes.size(); k++) {
      const KeyByte &kb = kctl.bytes[k];
      if (off + kb.byte >= wlen) overrun = true;
      key_in |= static_cast<uint64_t>(LA[kb.byte]) << (8 * k);
      select |= static_cast<uint64_t>(kb.mask) << (8 * k);
    }
    uint32_t key = static_cast<uint32_t>(pext64(key_in, select));

    // match
    int hit = -1;
    for (int i = 0; i < kEntries && hit < 0; i++) {
      const Entry &e = tables.entry[s][i];
      if (!e.valid) continue;
      if (((e.state ^ state) & 0xFF) == 0 && ((e.key_value ^ key) & e.key_mask) == 0) hit = i;
    }
    bool parity = false;
    for (int i = 0; i <= (hit < 0 ? kEntries - 1 : hit); i++)
      parity |= tables.entry[s][i].bad_tcam || tables.entry[s][i].bad_short;
    if (hit >= 0 && tables.entry[s][hit].bad_wide) parity = true;
    out.hit[s] = hit;

    // length and stack
    int next = off;
    bool depth = false;
    const Action *a = nullptr;
    if (hit >= 0) {
      a = &tables.entry[s][hit].action;
      uint32_t field = (LA[kctl.len_byte] >> kctl.len_shift) & ((1u << kctl.len_width) - 1);
      static const int scale[4] = {0, 1, 4, 8};
      int length = a->len_mode == 0 ? a->len_const : static_cast<int>(field) * scale[a->len_mode] + a->len_const;
      if (a->round4) length = (length + 3) & ~3;
      next = off + length;
      if (a->len_mode != 0 && off + kctl.len_byte >= wlen) overrun = true;
      if (next > wlen) overrun = true;
      if (a->stack_op == 1 && vlan + 1 > tables.vlan_limit) depth = true;
      if (a->stack_op == 2 && mpls + 1 > tables.mpls_limit) depth = true;
    }

    if (trace) {
      char line[160];
      std::snprintf(line, sizeof(line), "stage %d off %d state %d key %08x entry %d next %d", s, off, state, key, hit,
                    next);
      out.trace.push_back(line);
    }

    // errors stop the parse
    int code = parity ? kErrParity : overrun ? kErrOverrun : hit < 0 ? kErrNoMatch : depth ? kErrDepth : 0;
    if (code) {
      set_error(m, code);
      m.stop_stage = static_cast<uint32_t>(s);
      H = with_mark(off);
      ended = true;
      break;
    }

    // mark
    if (a->mark_en && mark < 0) mark = off + a->mark_const;

    // extraction
    int element = a->stack_sel == 1 ? vlan : a->stack_sel == 2 ? mpls : 0;
    uint8_t routed[kSliceBytes] = {};
    for (const Move &mv : a->moves) routed[mv.dst] = LA[mv.src];
    for (int k = 0; k < 4; k++)
      if ((a->const_mask >> k) & 1) routed[(a->const_pos + k) % kSliceBytes] = a->const_val[k];
    uint32_t mask = a->byte_mask();
    int shift = a->stack_sel ? element * a->stack_stride : 0;
    for (int j = 0; j < kSliceBytes; j++) {
      if (!((mask >> j) & 1) || j + shift >= kSliceBytes) continue;
      out.phv[a->slice * kSliceBytes + j + shift] = routed[j];
    }
    if (a->hv_en) m.hv |= 1ull << ((a->hv_idx + element) & 63);

    // IPv4 verify
    if (a->v4_verify) {
      int ihl = LA[0] & 15;
      if (ihl < 5 || !ipv4_header_ok(LA, 4 * ihl)) set_error(m, kErrCsum);
    }

    // checksum state
    int kind = a->csum_kind;
    int v = kind_level(kind);
    if (kind == 1 || kind == 2) {
      int ihl = LA[0] & 15;
      level[v].pseudo = word_sum(LA, 12, 20);
      level[v].plen = (static_cast<uint32_t>(LA[2] << 8 | LA[3]) - 4 * ihl) & 0xFFFF;
      level[v].pend = off + 4 * ihl;
      m.sum[v] = ipv4_residue(LA, 4 * ihl);
      m.csum_valid |= 1u << v;
    } else if (kind == 3 || kind == 4) {
      level[v].pseudo = word_sum(LA, 8, 40);
      level[v].plen = static_cast<uint32_t>(LA[4] << 8 | LA[5]);
      level[v].pend = off + 40;
    } else if (kind >= 5 && kind <= 8) {
      level[v].l4 = true;
      level[v].l4_off = off;
      level[v].udp = kind == 5 || kind == 7;
    }

    // advance
    if (a->stack_op == 1) vlan++;
    if (a->stack_op == 2) mpls++;
    state = a->next_state;
    kctl = tables.entry[s][hit].next_kctl;
    off = next;
    if (a->accept) {
      m.stop_stage = static_cast<uint32_t>(s);
      H = with_mark(next);
      ended = true;
    }
  }

  if (!ended) {
    set_error(m, kErrDepth);
    m.stop_stage = static_cast<uint32_t>(tables.stages);
    H = with_mark(off);
  }
  m.pay_off = static_cast<uint32_t>(H);
  m.hv_parse = m.hv;

  // L4 roles at the end of the parse
  for (int v = 0; v < 2; v++) {
    const Level &lv = level[v];
    if (!lv.l4) continue;
    int l4 = lv.l4_off;
    int at = l4 + (lv.udp ? 6 : 16);
    uint32_t proto = lv.udp ? 17 : 6;
    uint32_t len = (lv.plen - static_cast<uint32_t>(l4 - lv.pend)) & 0xFFFF;
    uint16_t hc = static_cast<uint16_t>(W(at) << 8 | W(at + 1));
    uint64_t s = lv.pseudo + proto + len;
    for (int p = l4; p < H; p += 2) {
      uint32_t hi = (p == at || p == at + 1) ? 0 : W(p);
      uint32_t lo = (p + 1 >= H || p + 1 == at || p + 1 == at + 1) ? 0 : W(p + 1);
      s += hi << 8 | lo;
    }
    uint16_t body = fold(static_cast<uint64_t>(inv16(hc)) + inv16(fold(s)));
    if ((H - l4) & 1) body = swap16(body);
    m.sum[2 + v] = body;
    m.l4len[v] = static_cast<uint16_t>((len - static_cast<uint32_t>(H - l4)) & 0xFFFF);
    if (at + 2 <= H && !(lv.udp && hc == 0)) m.csum_valid |= 1u << (2 + v);
  }
}

// DEPARSER

namespace {

struct Emitted {
  const DeparseSlot *slot;
  int start;
  int length;
  int index;   // emit order
};

// An L4 checksum word as the rewrite step wrote it
struct Written {
  bool done = false;
  int index = 0;
  int at = 0;
  uint16_t value = 0;
  bool udp = false;
};

// Sum of region bytes [first, last) as words from first, skipping [skip, skip + 2).
uint64_t region_sum(const std::vector<uint8_t> &r, int first, int last, int skip) {
  uint64_t s = 0;
  for (int p = first; p < last; p += 2) {
    uint32_t hi = (p == skip || p == skip + 1) ? 0 : r[p];
    uint32_t lo = (p + 1 >= last || p + 1 == skip || p + 1 == skip + 1) ? 0 : r[p + 1];
    s += hi << 8 | lo;
  }
  return s;
}

bool region_known(const std::vector<uint8_t> &known, int first, int last) {
  for (int p = first; p < last; p++)
    if (!known[p]) return false;
  return true;
}

}  // namespace

void model_deparse(const DeparseProgram &program, bool loaded, const uint8_t *phv, const Meta &meta,
                   const std::vector<uint8_t> &packet, DeparseOut &out) {
  out = DeparseOut();
  out.port = meta.egr_port;
  if (meta.drop) {
    out.status = kDropped;
    return;
  }
  if (!loaded) {
    out.status = kNoProgram;
    return;
  }

  // template image
  uint8_t image[kTemplateBytes] = {};
  uint8_t image_known[kTemplateBytes] = {};
  for (int j = 0; j < kTemplateBytes && j < static_cast<int>(program.template_source.size()); j++) {
    int src = program.template_source[j];
    if (src < 0) continue;
    image[j] = phv[src];
    image_known[j] = 1;
  }

  // emitted slots
  std::vector<uint8_t> region, known;
  std::vector<Emitted> emitted;
  for (const DeparseSlot &s : program.slots) {
    if (!s.en || !((meta.hv >> s.hv_idx) & 1)) continue;
    int field = (phv[s.len_byte] >> s.len_shift) & ((1 << s.len_width) - 1);
    static const int scale[4] = {0, 1, 4, 8};
    int length = s.len_mode == 0 ? s.len_const : field * scale[s.len_mode] + s.len_const;
    if (length > s.cap) {
      out.status = kCapacity;
      return;
    }
    emitted.push_back({&s, static_cast<int>(region.size()), length, static_cast<int>(emitted.size())});
    for (int i = 0; i < length; i++) {
      int t = s.pos + i;
      region.push_back(t < kTemplateBytes ? image[t] : 0);
      known.push_back(t < kTemplateBytes ? image_known[t] : 1);
    }
  }
  int h_new = static_cast<int>(region.size());
  out.header_len = h_new;
  if (h_new > kTemplateBytes) {
    out.status = kCapacity;
    return;
  }

  // only the first emitted slot of each checksum kind takes part
  std::vector<Emitted> first;
  for (const Emitted &e : emitted) {
    int kind = e.slot->csum_kind;
    bool seen = false;
    for (const Emitted &f : first) seen |= f.slot->csum_kind == kind;
    if (kind && !seen) first.push_back(e);
  }

  // IPv4 headers
  for (const Emitted &e : first) {
    int kind = e.slot->csum_kind;
    if ((kind != 1 && kind != 2) || e.length < 12) continue;
    int v = kind - 1;
    uint16_t s = fold(region_sum(region, e.start, e.start + e.length, e.start + 10));
    uint16_t c;
    if (((meta.hv_parse >> e.slot->hv_idx) & 1) && ((meta.csum_valid >> v) & 1))
      c = inv16(fold(static_cast<uint64_t>(s) + meta.sum[v]));
    else
      c = inv16(s);
    region[e.start + 10] = static_cast<uint8_t>(c >> 8);
    region[e.start + 11] = static_cast<uint8_t>(c);
    uint8_t k = region_known(known, e.start, e.start + e.length) ? 1 : 0;
    known[e.start + 10] = known[e.start + 11] = k;
  }

  // inner L4, then outer L4
  Written written[2];
  for (int v = 1; v >= 0; v--) {
    for (const Emitted &e : first) {
      int kind = e.slot->csum_kind;
      if (kind < 5 || kind_level(kind) != v) continue;
      bool udp = kind == 5 || kind == 7;
      int l4 = e.start;
      int at = l4 + (udp ? 6 : 16);
      if (!((meta.hv_parse >> e.slot->hv_idx) & 1) || !((meta.csum_valid >> (2 + v)) & 1)) continue;
      if (at + 2 > h_new) continue;

      uint64_t pseudo = 0;
      bool pseudo_known = true;
      for (const Emitted &ip : first) {
        int ik = ip.slot->csum_kind;
        if (ik < 1 || ik > 4 || kind_level(ik) != v) continue;
        int first = ik <= 2 ? 12 : 8;
        int last = std::min(ik <= 2 ? 20 : 40, ip.length);
        if (last > first) {
          pseudo = region_sum(region, ip.start + first, ip.start + last, -4);
          pseudo_known = region_known(known, ip.start + first, ip.start + last);
        }
        break;
      }
      uint32_t len = (meta.l4len[v] + static_cast<uint32_t>(h_new - l4)) & 0xFFFF;
      uint64_t s = pseudo + (udp ? 17 : 6) + len + region_sum(region, l4, h_new, at);
      uint16_t body = meta.sum[2 + v];
      if ((h_new - l4) & 1) body = swap16(body);
      uint16_t c = inv16(fold(s + body));
      if (udp && c == 0) c = 0xFFFF;
      region[at] = static_cast<uint8_t>(c >> 8);
      region[at + 1] = static_cast<uint8_t>(c);
      uint8_t k = (pseudo_known && region_known(known, l4, h_new)) ? 1 : 0;
      known[at] = known[at + 1] = k;
      written[v] = {true, e.index, at, c, udp};
    }
  }

  // PTP slot and the checksum word that covers its field
  PtpJob &job = out.ptp;
  job.requested = meta.ptp;
  if (meta.ptp) {
    const Emitted *slot = nullptr;
    for (const Emitted &e : first)
      if (e.slot->csum_kind == 9) slot = &e;
    if (!slot || slot->length < 16) {
      job.miss = true;
    } else {
      job.update = true;
      job.field_pos = slot->start + 8;
      for (int i = 0; i < 8; i++) job.correction = job.correction << 8 | region[slot->start + 8 + i];
      for (int v = 1; v >= 0 && !job.csum; v--) {
        if (!written[v].done || written[v].index >= slot->index) continue;
        job.csum = true;
        job.csum_pos = written[v].at;
        job.csum_written = written[v].value;
        job.csum_udp = written[v].udp;
        job.csum_level = v;
      }
    }
  }

  // INT slots and the checksum word ahead of the first written field
  IntJob &ij = out.int_job;
  ij.requested = meta.int_md;
  if (meta.int_md) {
    const Emitted *latency = nullptr;
    const Emitted *stamp = nullptr;
    for (const Emitted &e : first) {
      if (e.slot->csum_kind == 10) latency = &e;
      if (e.slot->csum_kind == 11) stamp = &e;
    }
    bool latency_ok = latency && latency->length >= 4;
    bool stamp_ok = stamp && stamp->length >= 8;
    ij.miss = meta.ptp || (!latency && !stamp) || (latency && !latency_ok) || (stamp && !stamp_ok);
    if (!meta.ptp && (latency_ok || stamp_ok)) {
      ij.update = true;
      int first_index = 1 << 30;
      if (latency_ok) {
        ij.latency = true;
        ij.latency_pos = latency->start;
        for (int i = 0; i < 4; i++) ij.latency_before = ij.latency_before << 8 | region[latency->start + i];
        first_index = latency->index;
      }
      if (stamp_ok) {
        ij.stamp = true;
        ij.stamp_pos = stamp->start;
        for (int i = 0; i < 8; i++) ij.stamp_before = ij.stamp_before << 8 | region[stamp->start + i];
        first_index = std::min(first_index, stamp->index);
      }
      for (int v = 1; v >= 0 && !ij.csum; v--) {
        if (!written[v].done || written[v].index >= first_index) continue;
        ij.csum = true;
        ij.csum_pos = written[v].at;
        ij.csum_written = written[v].value;
        ij.csum_udp = written[v].udp;
        ij.csum_level = v;
      }
    }
  }
  for (const Emitted &e : emitted) out.spans.push_back({e.slot->hv_idx, e.start, e.length, e.slot->csum_kind});

  // header region, then the buffer bytes from H
  out.bytes = region;
  out.known = known;
  for (size_t p = meta.pay_off; p < packet.size(); p++) {
    out.bytes.push_back(packet[p]);
    out.known.push_back(1);
  }
  while (out.bytes.size() < 60) {
    out.bytes.push_back(0);
    out.known.push_back(1);
  }
}

void model_deparse_paired(const DeparseProgram &program, bool loaded, int buffer_bank, const uint8_t *phv,
                          const Meta &meta, const std::vector<uint8_t> &packet, DeparseOut &out) {
  if (!meta.drop && static_cast<int>(meta.bank) != buffer_bank) {
    out = DeparseOut();
    out.port = meta.egr_port;
    out.status = kBankMismatch;
    return;
  }
  model_deparse(program, loaded, phv, meta, packet, out);
}

// PTP TRANSPARENT CLOCK

uint64_t ptp_egress_time(uint64_t ts_lag, uint32_t bytes_ahead, uint32_t byte_time) {
  return ts_lag + ((static_cast<uint64_t>(bytes_ahead) * byte_time) >> 16);
}

namespace {

uint64_t field_words(uint64_t c) {
  return (c & 0xFFFF) + ((c >> 16) & 0xFFFF) + ((c >> 32) & 0xFFFF) + (c >> 48);
}

}  // namespace

uint16_t ptp_checksum(uint16_t written, uint64_t before, uint64_t after, bool udp) {
  uint16_t m_before = fold(field_words(before));
  uint16_t m_after = fold(field_words(after));
  uint16_t c = inv16(fold(static_cast<uint64_t>(inv16(written)) + inv16(m_before) + m_after));
  if (udp && c == 0) c = 0xFFFF;
  return c;
}

uint64_t ptp_apply(const PtpJob &job, uint64_t egress_time, uint64_t ingress_time, uint64_t delay,
                   std::vector<uint8_t> &bytes) {
  uint64_t c = job.correction + egress_time - ingress_time + delay;
  if (!job.update) return job.correction;
  for (int i = 0; i < 8; i++) {
    size_t at = static_cast<size_t>(job.field_pos + i);
    if (at < bytes.size()) bytes[at] = static_cast<uint8_t>(c >> (56 - 8 * i));
  }
  if (job.csum) {
    uint16_t word = ptp_checksum(job.csum_written, job.correction, c, job.csum_udp);
    size_t at = static_cast<size_t>(job.csum_pos);
    if (at + 1 < bytes.size()) {
      bytes[at] = static_cast<uint8_t>(word >> 8);
      bytes[at + 1] = static_cast<uint8_t>(word);
    }
  }
  return c;
}

// IN-BAND TELEMETRY

uint16_t int_checksum(uint16_t written, uint64_t words_before, uint64_t words_after, bool udp) {
  uint16_t c = inv16(fold(static_cast<uint64_t>(inv16(written)) + inv16(fold(words_before)) + fold(words_after)));
  if (udp && c == 0) c = 0xFFFF;
  return c;
}

IntFields int_fields(const IntJob &job, uint64_t egress_time, uint64_t ingress_time, uint64_t delay,
                     uint32_t egress_delay) {
  IntFields f;
  uint64_t r = egress_time - ingress_time + delay;
  f.residence = static_cast<int64_t>(r);
  if (f.residence < 0) f.latency = 0;
  else if (r >= (1ull << 48)) f.latency = 0xFFFFFFFFu;
  else f.latency = static_cast<uint32_t>(r >> 16);
  uint64_t g = static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(egress_delay)));
  f.stamp = (egress_time + g) >> 16;
  uint64_t before = 0;
  uint64_t after = 0;
  if (job.latency) {
    before += (job.latency_before >> 16) + (job.latency_before & 0xFFFF);
    after += (f.latency >> 16) + (f.latency & 0xFFFF);
  }
  if (job.stamp) {
    before += field_words(job.stamp_before);
    after += field_words(f.stamp);
  }
  f.csum = int_checksum(job.csum_written, before, after, job.csum_udp);
  return f;
}

IntFields int_apply(const IntJob &job, uint64_t egress_time, uint64_t ingress_time, uint64_t delay,
                    uint32_t egress_delay, std::vector<uint8_t> &bytes) {
  IntFields f = int_fields(job, egress_time, ingress_time, delay, egress_delay);
  if (!job.update) return f;
  auto put = [&](int pos, int count, uint64_t value) {
    for (int i = 0; i < count; i++) {
      size_t at = static_cast<size_t>(pos + i);
      if (at < bytes.size()) bytes[at] = static_cast<uint8_t>(value >> (8 * (count - 1 - i)));
    }
  };
  if (job.latency) put(job.latency_pos, 4, f.latency);
  if (job.stamp) put(job.stamp_pos, 8, f.stamp);
  if (job.csum) put(job.csum_pos, 2, f.csum);
  return f;
}

PairAction pairing_action(uint32_t return_id, uint32_t buffer_id) {
  uint32_t d = (return_id - buffer_id) & 0xFFFF;
  if (d == 0) return kPair;
  return d < 0x8000 ? kDiscardBuffer : kDiscardReturn;
}

// DISSECTION

namespace {

std::string normalize(const std::string &hex) {
  std::string s;
  for (char c : hex) s += static_cast<char>(std::tolower(static_cast<unsigned char>(c)));
  if (s.rfind("0x", 0) == 0) s = s.substr(2);
  size_t first = s.find_first_not_of('0');
  return first == std::string::npos ? "0" : s.substr(first);
}

std::string bits_hex(const std::vector<uint8_t> &bytes, int bit, int width) {
  std::vector<int> nibbles((width + 3) / 4, 0);
  // right-align the field in whole nibbles
  int pad = static_cast<int>(nibbles.size()) * 4 - width;
  for (int k = 0; k < width; k++) {
    int b = bit + k;
    int v = (bytes[b / 8] >> (7 - b % 8)) & 1;
    int pos = pad + k;
    nibbles[pos / 4] |= v << (3 - pos % 4);
  }
  static const char *digits = "0123456789abcdef";
  std::string s;
  for (int n : nibbles) s += digits[n];
  return s;
}

const std::string *find_field(const Layer &layer, const std::string &name) {
  for (const auto &f : layer.fields)
    if (f.first == name) return &f.second;
  return nullptr;
}

}  // namespace

int check_dissection(const Graph &graph, const Dissection &layers, const uint8_t *phv, const Meta &meta,
                     std::vector<std::string> &report) {
  int mismatches = 0;
  uint64_t known_bits = 0;
  auto note = [&](const std::string &line) {
    report.push_back(line);
    mismatches++;
  };

  // inner layers follow a tunnel layer, and layers after a stop layer may
  // stay unparsed without an error
  auto listed = [](const std::vector<std::string> &names, const std::string &name) {
    return std::find(names.begin(), names.end(), name) != names.end();
  };
  std::vector<int> level(layers.size(), 0);
  std::vector<uint8_t> optional(layers.size(), 0);
  int current = 0;
  bool stopped = false;
  for (size_t i = 0; i < layers.size(); i++) {
    level[i] = current;
    optional[i] = stopped;
    if (listed(graph.tunnel_layers, layers[i].name)) current = 1;
    if (listed(graph.stop_layers, layers[i].name)) stopped = true;
  }

  for (const HeaderInfo &h : graph.headers) {
    int element = 0;
    for (size_t li = 0; li < layers.size(); li++) {
      const Layer &layer = layers[li];
      if (layer.name != h.layer || level[li] != h.level) continue;
      if (element >= h.elements) break;
      int hv = (h.hv_idx + element) & 63;
      known_bits |= 1ull << hv;
      std::string where = h.name + "[" + std::to_string(element) + "]";
      if (!((meta.hv >> hv) & 1)) {
        if (meta.err_code == 0 && !optional[li])
          note(where + " present, header-valid bit " + std::to_string(hv) + " clear");
        element++;
        continue;
      }

      // header bytes as the PHV holds them
      std::vector<uint8_t> bytes(h.phv_byte.size(), 0);
      std::vector<uint8_t> have(h.phv_byte.size(), 0);
      for (size_t i = 0; i < h.phv_byte.size(); i++) {
        if (h.phv_byte[i] < 0) continue;
        int at = h.phv_byte[i] + element * h.element_stride;
        if (at >= kPhvBytes) continue;
        bytes[i] = phv[at];
        have[i] = 1;
      }

      for (const HeaderField &f : h.fields) {
        const std::string *want = find_field(layer, f.name);
        if (!want) continue;
        bool complete = true;
        for (int b = f.bit / 8; b <= (f.bit + f.width - 1) / 8; b++) complete &= have[b] != 0;
        if (!complete) continue;
        std::string got = normalize(bits_hex(bytes, f.bit, f.width));
        if (got != normalize(*want)) note(where + "." + f.name + " phv " + got + " scapy " + normalize(*want));
      }

      if (h.options_start >= 0) {
        const std::string *want = find_field(layer, "options");
        const HeaderField *len_field = nullptr;
        for (const HeaderField &f : h.fields)
          if (f.name == h.options_len_field) len_field = &f;
        if (want && len_field) {
          int length = 4 * static_cast<int>(std::stoul(bits_hex(bytes, len_field->bit, len_field->width), nullptr, 16));
          std::string got;
          static const char *digits = "0123456789abcdef";
          for (int i = h.options_start; i < length && i < static_cast<int>(bytes.size()); i++) {
            got += digits[bytes[i] >> 4];
            got += digits[bytes[i] & 15];
          }
          std::string expect = *want == "-" ? "" : *want;
          if (got != expect) note(where + ".options phv " + got + " scapy " + expect);
        }
      }
      element++;
    }
  }

  // a valid bit needs its layer
  for (const HeaderInfo &h : graph.headers) {
    for (int e = 0; e < h.elements; e++) {
      int hv = (h.hv_idx + e) & 63;
      if (((meta.hv >> hv) & 1) && !((known_bits >> hv) & 1))
        note(h.name + "[" + std::to_string(e) + "] header-valid bit " + std::to_string(hv) + " set, no such layer");
      known_bits |= 1ull << hv;
    }
  }
  uint64_t stray = meta.hv & ~known_bits;
  if (stray) {
    char line[64];
    std::snprintf(line, sizeof(line), "header-valid bits %016llx belong to no header",
                  static_cast<unsigned long long>(stray));
    note(line);
  }
  return mismatches;
}

// FILES

bool read_packets(const std::string &path, std::vector<std::vector<uint8_t>> &packets,
                  std::vector<std::string> &kinds) {
  std::ifstream in(path);
  if (!in) return false;
  std::string line;
  while (std::getline(in, line)) {
    std::istringstream words(line);
    std::string kind, hex;
    if (!(words >> kind) || kind[0] == '#') continue;
    if (!(words >> hex) || hex.size() % 2) return false;
    std::vector<uint8_t> bytes(hex.size() / 2);
    for (size_t i = 0; i < bytes.size(); i++) bytes[i] = static_cast<uint8_t>(std::stoul(hex.substr(2 * i, 2), nullptr, 16));
    packets.push_back(bytes);
    kinds.push_back(kind);
  }
  return true;
}

bool read_dissections(const std::string &path, std::vector<Dissection> &dissections) {
  std::ifstream in(path);
  if (!in) return false;
  std::string line;
  Dissection current;
  bool open = false;
  while (std::getline(in, line)) {
    std::istringstream words(line);
    std::string first;
    if (!(words >> first) || first[0] == '#') continue;
    if (first == "packet") {
      current.clear();
      open = true;
    } else if (first == "end") {
      if (!open) return false;
      dissections.push_back(current);
      open = false;
    } else {
      Layer layer;
      layer.name = first;
      std::string word;
      while (words >> word) {
        size_t eq = word.find('=');
        if (eq == std::string::npos) continue;
        if (word.rfind("@=", 0) == 0) layer.offset = std::stoi(word.substr(2));
        else layer.fields.push_back({word.substr(0, eq), word.substr(eq + 1)});
      }
      current.push_back(layer);
    }
  }
  return !open;
}

// MULTICAST COPIES
void McModel::reset() { *this = McModel(); }

void McModel::hold(int64_t seq) {
  writing_ = false;
  held_.push_back(seq);
  judge();
}

void McModel::drop() {
  writing_ = false;
  judge();
}

bool McModel::accept(uint32_t id, uint32_t copies, int handle, bool &marked, McCommand &command) {
  uint32_t distance = (id - last_id_) & kIdMask;
  bool sends = false;
  marked = false;
  if (!has_last_ || (distance >= 1 && distance < kIdHalf)) {
    has_last_ = true;
    last_id_ = id & kIdMask;
    last_count_ = copies + 1;
    taken_ = 1;
    command = McCommand();
    command.id = last_id_;
    command.copies = copies;
    sends = true;
  } else if (distance == 0 && taken_ < last_count_) {
    taken_++;
  } else {
    marked = true;
    marked_++;
  }
  records_.push_back({handle, id & kIdMask, marked});
  pair();
  return sends;
}

void McModel::release(uint32_t id) {
  uint32_t distance = (id - last_id_) & kIdMask;
  if (!has_last_ || (distance >= 1 && distance < kIdHalf)) {
    has_last_ = true;
    last_id_ = id & kIdMask;
    last_count_ = 0;
    taken_ = 0;
  }
}

void McModel::command(const McCommand &command) {
  commands_.push_back(command);
  judge();
}

// A command with no packet to judge against waits for the next one held,
// except a release with no packet being written, which is then done.
void McModel::judge() {
  while (command_head_ < commands_.size()) {
    const McCommand &command = commands_[command_head_];
    if (held_head_ == held_.size()) {
      if (!command.release || writing_) break;
      command_head_++;
      continue;
    }
    int64_t oldest = held_[held_head_];
    uint32_t distance = (command.id - static_cast<uint32_t>(oldest)) & kIdMask;
    if (!command.release && distance == 0) {
      for (uint32_t k = 0; k <= command.copies; k++) {
        offers_.push_back({oldest, k == command.copies, -1});
        offer_log_.push_back({oldest, k == command.copies});
      }
      held_head_++;
      command_head_++;
    } else if (distance < kIdHalf) {
      offers_.push_back({oldest, true, -1});
      offer_log_.push_back({oldest, true});
      held_head_++;
      unnamed_++;
    } else {
      if (!command.release) ignored_++;
      command_head_++;
    }
  }
  pair();
}

void McModel::pair() {
  for (;;) {
    if (record_head_ < records_.size() && records_[record_head_].marked) {
      McEvent event;
      event.kind = kMcRecordDiscard;
      event.handle = records_[record_head_++].handle;
      event.marked = true;
      events_.push_back(event);
      continue;
    }
    if (record_head_ == records_.size() || offer_head_ == offers_.size()) break;
    const Record &record = records_[record_head_];
    const Offer &offer = offers_[offer_head_];
    uint32_t distance = (static_cast<uint32_t>(offer.seq) - record.id) & kIdMask;
    McEvent event;
    if (distance == 0) {
      event.kind = kMcPaired;
      event.handle = record.handle;
      event.seq = offer.seq;
      event.last = offer.last;
      record_head_++;
      offer_head_++;
    } else if (distance >= kIdHalf) {
      event.kind = kMcOfferDiscard;
      event.seq = offer.seq;
      event.last = offer.last;
      event.take = offer.take;
      offer_head_++;
    } else {
      event.kind = kMcRecordDiscard;
      event.handle = record.handle;
      record_head_++;
    }
    events_.push_back(event);
  }
}

void McModel::offer_taken(int64_t cycle) {
  if (offer_takes_ < offers_.size()) offers_[offer_takes_++].take = cycle;
}

int McModel::force_head(bool (*old_bank)(int64_t seq), int64_t cycle, int64_t bound) {
  int discarded = 0;
  McEvent event;
  event.kind = kMcOfferDiscard;
  while (force_waiting(old_bank, event.seq, event.last, event.take)) {
    if (event.take < 0 || cycle <= event.take + bound) break;
    offer_head_++;
    events_.push_back(event);
    discarded++;
  }
  return discarded;
}

bool McModel::force_waiting(bool (*old_bank)(int64_t seq), int64_t &seq, bool &last, int64_t &take) const {
  if (record_head_ != records_.size() || offer_head_ == offers_.size() || !old_bank(offers_[offer_head_].seq))
    return false;
  seq = offers_[offer_head_].seq;
  last = offers_[offer_head_].last;
  take = offers_[offer_head_].take;
  return true;
}

std::vector<std::pair<int64_t, bool>> McModel::take_offers() {
  std::vector<std::pair<int64_t, bool>> out;
  out.swap(offer_log_);
  return out;
}

std::vector<McEvent> McModel::take_events() {
  std::vector<McEvent> out;
  out.swap(events_);
  return out;
}

}  // namespace ppu
