#include "ppu_loader.h"

#include <cstdio>
#include <set>

#include "ppu_net.h"
#include "ppu_util.h"
#include "../../sw/ppu_regs.h"

namespace ppu {

int KeyControl::key_bits() const {
  int count = 0;
  for (const KeyByte &kb : bytes) count += __builtin_popcount(kb.mask);
  return count;
}

uint32_t Action::byte_mask() const {
  uint32_t mask = 0;
  for (const Move &m : moves) mask |= 1u << m.dst;
  for (int k = 0; k < 4; k++)
    if ((const_mask >> k) & 1) mask |= 1u << ((const_pos + k) % kSliceBytes);
  return mask;
}

const State *Graph::find(int id) const {
  for (const State &s : states)
    if (s.id == id) return &s;
  return nullptr;
}

// CHECKS

static std::string check_kctl(const State &s) {
  const KeyControl &k = s.kctl;
  if (k.bytes.size() > 8) return s.name + ": more than 8 key bytes";
  for (const KeyByte &kb : k.bytes)
    if (kb.byte < 0 || kb.byte >= kLookahead) return s.name + ": key byte outside the lookahead";
  if (k.key_bits() > 32) return s.name + ": more than 32 key bits";
  if (k.len_byte < 0 || k.len_byte >= kLookahead || k.len_shift > 7 || k.len_width > 8)
    return s.name + ": bad length field";
  return "";
}

static std::string check_transition(const State &s, const Transition &t) {
  int bits = s.kctl.key_bits();
  uint32_t defined = bits >= 32 ? ~0u : ((1u << bits) - 1);
  if (t.mask & ~defined) return s.name + ": match on key bits above the gathered ones";
  const Action &a = t.action;
  if (a.moves.size() > 16 || __builtin_popcount(a.byte_mask()) > 16) return s.name + ": more than 16 bytes extracted";
  std::set<int> sources, targets;
  for (const Move &m : a.moves) {
    if (m.src < 0 || m.src >= kLookahead || m.dst < 0 || m.dst >= kSliceBytes)
      return s.name + ": move outside the lookahead or slice";
    if (!sources.insert(m.src).second || !targets.insert(m.dst).second)
      return s.name + ": a lookahead byte or slice byte is used twice";
  }
  if (a.len_const > 511 || a.mark_const > 255 || a.slice > 15 || a.stack_stride > 15 || a.hv_idx > 63 ||
      a.csum_kind > 8 || a.const_pos > 31)
    return s.name + ": action field out of range";
  return "";
}

// PLACEMENT

// Every path into this state exceeds a stack limit here. When all its
// transitions share one length rule and push, and the last one matches any
// key, that one entry gives the same outcome as all of them.
static bool doomed_alike(const State &s) {
  const Transition &last = s.transitions.back();
  if (last.mask != 0) return false;
  for (const Transition &t : s.transitions) {
    const Action &a = t.action;
    const Action &b = last.action;
    if (a.len_mode != b.len_mode || a.len_const != b.len_const || a.round4 != b.round4 || a.stack_op != b.stack_op)
      return false;
  }
  return true;
}

std::string build_tables(const Graph &graph, Tables &tables, int stages) {
  tables = Tables();
  if (stages < 1 || stages > kStages) return "stage count " + std::to_string(stages) + " out of range";
  tables.stages = stages;
  const State *start = graph.find(graph.start_state);
  if (!start) return "no start state";
  for (const State &s : graph.states) {
    std::string why = check_kctl(s);
    if (!why.empty()) return why;
    for (const Transition &t : s.transitions) {
      why = check_transition(s, t);
      if (!why.empty()) return why;
      if (!t.action.accept && !graph.find(t.action.next_state)) return s.name + ": next state missing";
    }
  }
  tables.start_state = start->id;
  tables.start_kctl = start->kctl;
  tables.vlan_limit = graph.vlan_limit;
  tables.mpls_limit = graph.mpls_limit;

  // A state is placed at a stage when some path reaches it there with both
  // stack counters within their limits.
  struct Reach {
    int state;
    int vlan;
    int mpls;
    bool operator<(const Reach &o) const {
      return state != o.state ? state < o.state : vlan != o.vlan ? vlan < o.vlan : mpls < o.mpls;
    }
  };
  std::set<Reach> reach = {{start->id, 0, 0}};
  for (int stage = 0; stage < tables.stages; stage++) {
    std::set<int> here;
    std::set<int> lives;   // states some path leaves without exceeding a limit
    std::set<Reach> next;
    for (const Reach &r : reach) {
      here.insert(r.state);
      for (const Transition &t : graph.find(r.state)->transitions) {
        Reach n{t.action.next_state, r.vlan + (t.action.stack_op == 1), r.mpls + (t.action.stack_op == 2)};
        if (n.vlan > graph.vlan_limit || n.mpls > graph.mpls_limit) continue;
        lives.insert(r.state);
        if (!t.action.accept) next.insert(n);
      }
    }

    int index = 0;
    for (const State &s : graph.states) {
      if (!here.count(s.id)) continue;
      std::vector<Transition> placed = s.transitions;
      if (!lives.count(s.id) && doomed_alike(s)) placed = {s.transitions.back()};
      for (const Transition &t : placed) {
        if (index == kEntries) return "stage " + std::to_string(stage) + " needs more than 32 entries";
        Entry &e = tables.entry[stage][index++];
        e.valid = true;
        e.state = s.id;
        e.key_value = t.value & t.mask;
        e.key_mask = t.mask;
        e.action = t.action;
        e.graph_state = s.id;
        if (!t.action.accept) e.next_kctl = graph.find(t.action.next_state)->kctl;
      }
    }
    reach = next;
  }
  return "";
}

// ENCODING

static ppu_kctl_t kctl_fields(const KeyControl &k) {
  ppu_kctl_t f{};
  uint64_t select = 0;
  for (size_t i = 0; i < k.bytes.size(); i++) {
    f.byte_sel[i] = static_cast<uint8_t>(k.bytes[i].byte);
    f.byte_use |= static_cast<uint8_t>(1u << i);
    select |= static_cast<uint64_t>(k.bytes[i].mask) << (8 * i);
  }
  Bits ibfly = ibfly_gather(select);
  for (size_t i = 0; i < ibfly.size(); i++)
    if (ibfly[i]) f.ibfly[i / 32] |= 1u << (i % 32);
  f.len_byte = static_cast<uint8_t>(k.len_byte);
  f.len_shift = static_cast<uint8_t>(k.len_shift);
  f.len_width = static_cast<uint8_t>(k.len_width);
  return f;
}

Words staging_image(const Entry &entry) {
  const Action &a = entry.action;
  uint32_t stage[PPU_STAGE_WORDS] = {};

  ppu_tcam_t tcam{};
  uint64_t mask = (0xFFull << PPU_TCAM_KEY_WIDTH) | entry.key_mask;
  tcam.value = ((static_cast<uint64_t>(entry.state & 0xFF) << PPU_TCAM_KEY_WIDTH) | entry.key_value) & mask;
  tcam.mask = mask;
  tcam.valid = entry.valid;
  ppu_tcam_pack(&tcam, stage);

  ppu_sact_t sact{};
  sact.len_mode = static_cast<uint8_t>(a.len_mode);
  sact.len_const = static_cast<uint16_t>(a.len_const);
  sact.round4 = a.round4;
  sact.next_state = static_cast<uint8_t>(a.next_state);
  sact.accept = a.accept;
  sact.stack_op = static_cast<uint8_t>(a.stack_op);
  sact.mark_en = a.mark_en;
  sact.mark_const = static_cast<uint8_t>(a.mark_const);
  ppu_sact_pack(&sact, stage);

  ppu_wact_t wact{};
  wact.next_kctl = kctl_fields(entry.next_kctl);
  std::vector<int> source(kSliceBytes, -1);
  for (const Move &m : a.moves) source[m.dst] = m.src;
  Bits benes;
  benes_route(6, source, benes);
  for (size_t i = 0; i < benes.size(); i++)
    if (benes[i]) wact.benes[i / 32] |= 1u << (i % 32);
  wact.slice = static_cast<uint8_t>(a.slice);
  wact.byte_mask = a.byte_mask();
  wact.stack_sel = static_cast<uint8_t>(a.stack_sel);
  wact.stack_stride = static_cast<uint8_t>(a.stack_stride);
  wact.const_mask = static_cast<uint8_t>(a.const_mask);
  wact.const_pos = static_cast<uint8_t>(a.const_pos);
  for (int k = 0; k < 4; k++) wact.const_val |= static_cast<uint32_t>(a.const_val[k]) << (8 * k);
  wact.hv_en = a.hv_en;
  wact.hv_idx = static_cast<uint8_t>(a.hv_idx);
  wact.csum_kind = static_cast<uint8_t>(a.csum_kind);
  wact.v4_verify = a.v4_verify;
  ppu_wact_pack(&wact, stage);

  int words = PPU_STAGE_WACT_WORD + PPU_WORDS_FOR(PPU_WACT_BITS);
  return Words(stage, stage + words);
}

Words start_image(int state, const KeyControl &kctl) {
  uint32_t stage[PPU_STAGE_WORDS] = {};
  ppu_start_t start{};
  start.state = static_cast<uint8_t>(state);
  start.kctl = kctl_fields(kctl);
  ppu_start_pack(&start, stage);
  return Words(stage, stage + PPU_WORDS_FOR(PPU_START_BITS));
}

Words bank_image(const DeparseProgram &program, std::string &reason) {
  if (program.slots.size() > kSlots) {
    reason = "more than 32 slots";
    return Words();
  }
  int end = 0;
  for (const DeparseSlot &slot : program.slots) {
    if (!slot.en) continue;
    if (slot.pos < end || slot.pos + slot.cap > kTemplateBytes) {
      reason = "slots overlap or leave the template";
      return Words();
    }
    end = slot.pos + slot.cap;
  }
  Bits benes;
  if (!benes_route(9, program.template_source, benes)) {
    reason = "a PHV byte feeds two template bytes";
    return Words();
  }
  Words bank(PPU_DP_BANK_WORDS, 0);
  uint32_t control[PPU_DP_BENES_WORDS] = {};
  for (size_t i = 0; i < benes.size(); i++)
    if (benes[i]) control[i / 32] |= 1u << (i % 32);
  ppu_dp_benes_pack(control, bank.data());
  for (size_t k = 0; k < program.slots.size(); k++) {
    const DeparseSlot &s = program.slots[k];
    ppu_dp_slot_t slot{};
    slot.en = s.en;
    slot.hv_idx = static_cast<uint8_t>(s.hv_idx);
    slot.pos = static_cast<uint16_t>(s.pos);
    slot.cap = static_cast<uint16_t>(s.cap);
    slot.len_mode = static_cast<uint8_t>(s.len_mode);
    slot.len_byte = static_cast<uint16_t>(s.len_byte);
    slot.len_shift = static_cast<uint8_t>(s.len_shift);
    slot.len_width = static_cast<uint8_t>(s.len_width);
    slot.len_const = static_cast<uint16_t>(s.len_const);
    slot.csum_kind = static_cast<uint8_t>(s.csum_kind);
    ppu_dp_bank_pack_slot(&slot, static_cast<uint32_t>(k), bank.data());
  }
  return bank;
}

// REGISTER WRITES

static void stage_words(std::vector<RegWrite> &out, const Words &words) {
  for (size_t i = 0; i < words.size(); i++) out.push_back({PPU_REG_STAGE(i), words[i]});
}

static RegWrite commit(uint32_t table, uint32_t parts, bool bad_parity, int stage, int index) {
  return {PPU_REG_CMD, ppu_cmd_word(PPU_OP_COMMIT, table, parts, bad_parity, static_cast<uint32_t>(stage),
                                    static_cast<uint32_t>(index))};
}

std::vector<RegWrite> entry_writes(const Tables &tables, int stage, int index) {
  std::vector<RegWrite> out;
  const Entry &e = tables.entry[stage][index];
  stage_words(out, staging_image(e));

  // a part with injected bad parity goes in a commit of its own
  uint32_t bad = (e.bad_tcam ? PPU_PARTS_TCAM : 0) | (e.bad_short ? PPU_PARTS_SACT : 0) |
                 (e.bad_wide ? PPU_PARTS_WACT : 0);
  uint32_t good = PPU_PARTS_ALL & ~bad;
  if (good) out.push_back(commit(PPU_TABLE_ENTRY, good, false, stage, index));
  if (bad) out.push_back(commit(PPU_TABLE_ENTRY, bad, true, stage, index));
  return out;
}

std::vector<RegWrite> parser_writes(const Tables &tables, bool clear_unused) {
  std::vector<RegWrite> out;
  for (int s = 0; s < tables.stages; s++) {
    for (int i = 0; i < kEntries; i++) {
      if (tables.entry[s][i].valid) {
        std::vector<RegWrite> one = entry_writes(tables, s, i);
        out.insert(out.end(), one.begin(), one.end());
      } else if (clear_unused) {
        stage_words(out, Words(PPU_WORDS_FOR(PPU_TCAM_BITS), 0));
        out.push_back(commit(PPU_TABLE_ENTRY, PPU_PARTS_TCAM, false, s, i));
      }
    }
  }

  stage_words(out, start_image(tables.start_state, tables.start_kctl));
  out.push_back(commit(PPU_TABLE_START, 0, false, 0, 0));

  // every stage keeps its own copy of the limits
  ppu_limits_t limits{};
  limits.vlan = static_cast<uint8_t>(tables.vlan_limit);
  limits.mpls = static_cast<uint8_t>(tables.mpls_limit);
  for (int s = 0; s < tables.stages; s++) {
    out.push_back({PPU_REG_STAGE(PPU_STAGE_LIMITS_WORD), ppu_limits_word(&limits)});
    out.push_back(commit(PPU_TABLE_LIMITS, 0, false, s, 0));
  }
  return out;
}

std::vector<RegWrite> deparser_writes(const DeparseProgram &program, int bank, std::string &reason) {
  std::vector<RegWrite> out;
  Words words = bank_image(program, reason);
  if (words.empty()) return out;
  for (size_t w = 0; w < words.size(); w++) out.push_back({PPU_REG_DP(bank, w), words[w]});
  out.push_back({PPU_REG_DP_CTRL, PPU_DP_CTRL_SWITCH});
  return out;
}

}  // namespace ppu
