// Entry generator and register header checks for the register port testbench.
#include <cstdint>
#include <cstdio>
#include <cstring>

#include "../../sw/ppu_regs.h"
#include "ppu_util.h"

namespace {

// FIELD POSITIONS FROM THE SPECIFICATION
struct Field {
  const char *name;
  int lsb;
  int width;
};

const Field tcam_fields[] = {
  {"value", 0, 40}, {"mask", 40, 40}, {"valid", 80, 1},
};

const Field sact_fields[] = {
  {"len_mode", 0, 2}, {"len_const", 2, 9}, {"round4", 11, 1}, {"next_state", 12, 8},
  {"accept", 20, 1}, {"stack_op", 21, 2}, {"mark_en", 23, 1}, {"mark_const", 24, 8},
};

const Field kctl_fields[] = {
  {"byte_sel", 0, 48}, {"byte_use", 48, 8}, {"ibfly", 56, 192}, {"len_byte", 248, 6},
  {"len_shift", 254, 3}, {"len_width", 257, 4},
};

const Field wact_fields[] = {
  {"next_kctl", 0, 261}, {"benes", 261, 352}, {"slice", 613, 4}, {"byte_mask", 617, 32},
  {"stack_sel", 649, 2}, {"stack_stride", 651, 4}, {"const_mask", 655, 4}, {"const_pos", 659, 5},
  {"const_val", 664, 32}, {"hv_en", 696, 1}, {"hv_idx", 697, 6}, {"csum_kind", 703, 4},
  {"v4_verify", 707, 1},
};

const Field dp_slot_fields[] = {
  {"en", 0, 1}, {"hv_idx", 1, 6}, {"pos", 7, 9}, {"cap", 16, 9}, {"len_mode", 25, 2},
  {"len_byte", 27, 9}, {"len_shift", 36, 3}, {"len_width", 39, 4}, {"len_const", 43, 9},
  {"csum_kind", 52, 4},
};

ppu::Rng rng(1);
uint32_t image[PPU_STAGE_WORDS];
uint32_t image_parity;
ppu_tcam_t gen_tcam;
ppu_sact_t gen_sact;
ppu_wact_t gen_wact;
ppu_start_t gen_start;
ppu_limits_t gen_limits;

uint32_t ones(int width) { return width >= 32 ? 0xFFFFFFFFu : ((1u << width) - 1u); }

// True when exactly the bits lsb to lsb + width - 1 are set in words.
bool only_bits(const uint32_t *words, int count, int lsb, int width) {
  for (int bit = 0; bit < count * 32; bit++) {
    bool set = (words[bit / 32] >> (bit % 32)) & 1u;
    bool want = bit >= lsb && bit < lsb + width;
    if (set != want) return false;
  }
  return true;
}

int report(const char *part, const char *field, bool good) {
  if (good) return 0;
  std::printf("regs_check: %s.%s not at its specified bits\n", part, field);
  return 1;
}

void fill_kctl(ppu_kctl_t &kctl, bool all) {
  for (int k = 0; k < 8; k++) kctl.byte_sel[k] = all ? 0x3F : rng.below(64);
  kctl.byte_use = all ? 0xFF : rng.below(256);
  for (int w = 0; w < 6; w++) kctl.ibfly[w] = all ? 0xFFFFFFFFu : static_cast<uint32_t>(rng.next());
  kctl.len_byte = all ? 0x3F : rng.below(64);
  kctl.len_shift = all ? 7 : rng.below(8);
  kctl.len_width = all ? 15 : rng.below(9);
}

// Each field set to ones alone must land on its specified bits.
int check_positions() {
  int errors = 0;
  uint32_t words[PPU_STAGE_WORDS];

  for (const Field &f : tcam_fields) {
    ppu_tcam_t t{};
    if (!std::strcmp(f.name, "value")) t.value = 0xFFFFFFFFFFull;
    if (!std::strcmp(f.name, "mask")) t.mask = 0xFFFFFFFFFFull;
    if (!std::strcmp(f.name, "valid")) t.valid = 1;
    std::memset(words, 0, sizeof words);
    ppu_tcam_pack(&t, words);
    errors += report("tcam", f.name, only_bits(words, 3, f.lsb, f.width));
  }

  for (const Field &f : sact_fields) {
    ppu_sact_t s{};
    uint32_t all = ones(f.width);
    if (!std::strcmp(f.name, "len_mode")) s.len_mode = all;
    if (!std::strcmp(f.name, "len_const")) s.len_const = all;
    if (!std::strcmp(f.name, "round4")) s.round4 = all;
    if (!std::strcmp(f.name, "next_state")) s.next_state = all;
    if (!std::strcmp(f.name, "accept")) s.accept = all;
    if (!std::strcmp(f.name, "stack_op")) s.stack_op = all;
    if (!std::strcmp(f.name, "mark_en")) s.mark_en = all;
    if (!std::strcmp(f.name, "mark_const")) s.mark_const = all;
    std::memset(words, 0, sizeof words);
    ppu_sact_pack(&s, words);
    errors += report("sact", f.name, only_bits(&words[3], 1, f.lsb, f.width));
  }

  for (const Field &f : wact_fields) {
    ppu_wact_t a{};
    if (!std::strcmp(f.name, "next_kctl")) fill_kctl(a.next_kctl, true);
    if (!std::strcmp(f.name, "benes")) for (int w = 0; w < 11; w++) a.benes[w] = 0xFFFFFFFFu;
    if (!std::strcmp(f.name, "slice")) a.slice = 0xF;
    if (!std::strcmp(f.name, "byte_mask")) a.byte_mask = 0xFFFFFFFFu;
    if (!std::strcmp(f.name, "stack_sel")) a.stack_sel = 3;
    if (!std::strcmp(f.name, "stack_stride")) a.stack_stride = 0xF;
    if (!std::strcmp(f.name, "const_mask")) a.const_mask = 0xF;
    if (!std::strcmp(f.name, "const_pos")) a.const_pos = 0x1F;
    if (!std::strcmp(f.name, "const_val")) a.const_val = 0xFFFFFFFFu;
    if (!std::strcmp(f.name, "hv_en")) a.hv_en = 1;
    if (!std::strcmp(f.name, "hv_idx")) a.hv_idx = 0x3F;
    if (!std::strcmp(f.name, "csum_kind")) a.csum_kind = 0xF;
    if (!std::strcmp(f.name, "v4_verify")) a.v4_verify = 1;
    std::memset(words, 0, sizeof words);
    ppu_wact_pack(&a, words);
    errors += report("wact", f.name, only_bits(&words[4], 23, f.lsb, f.width));
  }

  for (const Field &f : kctl_fields) {
    ppu_start_t s{};
    if (!std::strcmp(f.name, "byte_sel")) for (int k = 0; k < 8; k++) s.kctl.byte_sel[k] = 0x3F;
    if (!std::strcmp(f.name, "byte_use")) s.kctl.byte_use = 0xFF;
    if (!std::strcmp(f.name, "ibfly")) for (int w = 0; w < 6; w++) s.kctl.ibfly[w] = 0xFFFFFFFFu;
    if (!std::strcmp(f.name, "len_byte")) s.kctl.len_byte = 0x3F;
    if (!std::strcmp(f.name, "len_shift")) s.kctl.len_shift = 7;
    if (!std::strcmp(f.name, "len_width")) s.kctl.len_width = 0xF;
    std::memset(words, 0, sizeof words);
    ppu_start_pack(&s, words);
    errors += report("start.kctl", f.name, only_bits(words, 9, 8 + f.lsb, f.width));
  }
  {
    ppu_start_t s{};
    s.state = 0xFF;
    std::memset(words, 0, sizeof words);
    ppu_start_pack(&s, words);
    errors += report("start", "state", only_bits(words, 9, 0, 8));
  }

  ppu_limits_t l{};
  l.vlan = 0xF;
  errors += report("limits", "vlan", ppu_limits_word(&l) == 0x0Fu);
  l = ppu_limits_t{};
  l.mpls = 0xF;
  errors += report("limits", "mpls", ppu_limits_word(&l) == 0xF0u);

  for (const Field &f : dp_slot_fields) {
    ppu_dp_slot_t d{};
    uint32_t all = ones(f.width);
    if (!std::strcmp(f.name, "en")) d.en = all;
    if (!std::strcmp(f.name, "hv_idx")) d.hv_idx = all;
    if (!std::strcmp(f.name, "pos")) d.pos = all;
    if (!std::strcmp(f.name, "cap")) d.cap = all;
    if (!std::strcmp(f.name, "len_mode")) d.len_mode = all;
    if (!std::strcmp(f.name, "len_byte")) d.len_byte = all;
    if (!std::strcmp(f.name, "len_shift")) d.len_shift = all;
    if (!std::strcmp(f.name, "len_width")) d.len_width = all;
    if (!std::strcmp(f.name, "len_const")) d.len_const = all;
    if (!std::strcmp(f.name, "csum_kind")) d.csum_kind = all;
    uint32_t pair[2];
    ppu_dp_slot_pack(&d, pair);
    errors += report("dp_slot", f.name, only_bits(pair, 2, f.lsb, f.width));
  }

  // Command word and register map
  errors += report("cmd", "op", ppu_cmd_word(3, 0, 0, 0, 0, 0) == 0x3u);
  errors += report("cmd", "table", ppu_cmd_word(0, 3, 0, 0, 0, 0) == 0xCu);
  errors += report("cmd", "parts", ppu_cmd_word(0, 0, 7, 0, 0, 0) == 0x70u);
  errors += report("cmd", "bad_par", ppu_cmd_word(0, 0, 0, 1, 0, 0) == 0x80u);
  errors += report("cmd", "stage", ppu_cmd_word(0, 0, 0, 0, 15, 0) == 0xF00u);
  errors += report("cmd", "index", ppu_cmd_word(0, 0, 0, 0, 0, 31) == 0x1F0000u);
  errors += report("cmd", "bank", ppu_cmd_word_bank(0, 0, 0, 0, 0, 0, 1) == 0x1000u);
  errors += report("cmd", "bank width", ppu_cmd_word_bank(0, 0, 0, 0, 0, 0, 2) == 0u);
  errors += report("cmd", "bank field", ppu_cmd_bank(0xFFFFEFFFu) == 0u && ppu_cmd_bank(0x1000u) == 1u);
  errors += report("cmd", "bank 0 default", ppu_cmd_word(1, 2, 7, 1, 11, 31) == ppu_cmd_word_bank(1, 2, 7, 1, 11, 31, 0));

  // Status, control, interrupt and parity report bits
  errors += report("status", "rdbk_valid", PPU_STATUS_RDBK_VALID == 0x01u);
  errors += report("status", "active_bank", PPU_STATUS_ACTIVE_BANK == 0x02u && PPU_STATUS_DP_ACTIVE == 0x02u);
  errors += report("status", "switch_pending", PPU_STATUS_SWITCH_PENDING == 0x04u && PPU_STATUS_DP_PENDING == 0x04u);
  errors += report("status", "bank0_loaded", PPU_STATUS_BANK0_LOADED == 0x08u && PPU_STATUS_BANK_LOADED(0) == 0x08u);
  errors += report("status", "bank1_loaded", PPU_STATUS_BANK1_LOADED == 0x10u && PPU_STATUS_BANK_LOADED(1) == 0x10u);
  errors += report("dp_ctrl", "switch", PPU_DP_CTRL_SWITCH == 0x1u);
  errors += report("dp_ctrl", "force", PPU_DP_CTRL_FORCE == 0x2u);
  errors += report("irq", "switch_done", PPU_IRQ_SWITCH_DONE == 0x40u);
  errors += report("irq", "all", PPU_IRQ_ALL == 0x7Fu && PPU_IRQ_BITS == 7u);
  errors += report("parity_info", "bank", PPU_PARINFO_BANK == 0x10000u && ppu_parinfo_bank(0x80010000u) == 1u);
  errors += report("parity_info", "fields",
                   ppu_parinfo_stage(0x8001121Bu) == 0xBu && ppu_parinfo_part(0x8001121Bu) == 1u &&
                       ppu_parinfo_index(0x8001121Bu) == 0x12u && ppu_parinfo_bank(0x8000121Bu) == 0u);
  errors += report("map", "count", PPU_REG_COUNT(15) == 0x43Cu);
  errors += report("map", "ptp_missed", PPU_REG_COUNT(PPU_CNT_PTP_MISSED) == 0x440u);
  errors += report("map", "int_missed", PPU_REG_COUNT(PPU_CNT_INT_MISSED) == 0x444u && PPU_CNT_INT_MISSED == 17u);
  errors += report("map", "counters", PPU_COUNTERS == 18u);
  errors += report("map", "ptp_delay", PPU_REG_PTP_DELAY_LO == 0x030u && PPU_REG_PTP_DELAY_HI == 0x034u);
  errors += report("map", "ptp_byte_time", PPU_REG_PTP_BYTE_TIME == 0x038u);
  errors += report("map", "ts_egress_delay", PPU_REG_TS_EGRESS_DELAY == 0x03Cu);
  errors += report("int", "ts_egress_delay_reset", PPU_TS_EGRESS_DELAY_RESET == 0u);
  errors += report("int", "field_bytes", PPU_INT_LAT_BYTES == 4u && PPU_INT_TS_BYTES == 8u);
  errors += report("ptp", "byte_time_reset", PPU_PTP_BYTE_TIME_RESET == 0x051EB852u);
  errors += report("ptp", "delay_words", ppu_ptp_delay_lo(-2) == 0xFFFFFFFEu && ppu_ptp_delay_hi(-2) == 0xFFFFFFFFu &&
                                             ppu_ptp_delay_lo(0x123456789ABCDEF0ll) == 0x9ABCDEF0u &&
                                             ppu_ptp_delay_hi(0x123456789ABCDEF0ll) == 0x12345678u);
  errors += report("cnt_clear", "all", PPU_CNT_CLEAR_ALL == 0x3FFFFu && PPU_CNT_CLEAR_BIT(PPU_CNT_PTP_MISSED) == 0x10000u &&
                                           PPU_CNT_CLEAR_BIT(PPU_CNT_INT_MISSED) == 0x20000u);
  errors += report("dp_slot", "csum_kind ptp", PPU_CK_PTP == 9u);
  errors += report("dp_slot", "csum_kind int", PPU_CK_INT_LAT == 10u && PPU_CK_INT_TS == 11u);
  errors += report("map", "dp1", PPU_REG_DP(1, 199) == 0x1B1Cu);
  errors += report("map", "rdbk", PPU_REG_RDBK(63) == 0x2FCu);
  errors += report("map", "dp_slot", PPU_DP_SLOT_WORD(31) == 198u);
  return errors;
}

// Random parts survive a pack and unpack unchanged.
int check_round_trip() {
  int errors = 0;
  for (int n = 0; n < 50; n++) {
    uint32_t words[PPU_STAGE_WORDS] = {};
    ppu_wact_t a{}, b{};
    fill_kctl(a.next_kctl, false);
    for (int w = 0; w < 11; w++) a.benes[w] = static_cast<uint32_t>(rng.next());
    a.benes[10] &= 0xFFFFu;
    a.byte_mask = static_cast<uint32_t>(rng.next());
    a.const_val = static_cast<uint32_t>(rng.next());
    a.hv_idx = rng.below(64);
    a.csum_kind = rng.below(9);
    ppu_wact_pack(&a, words);
    ppu_wact_unpack(words, &b);
    if (std::memcmp(a.benes, b.benes, sizeof a.benes) || a.byte_mask != b.byte_mask ||
        a.const_val != b.const_val || a.hv_idx != b.hv_idx || a.csum_kind != b.csum_kind ||
        std::memcmp(a.next_kctl.ibfly, b.next_kctl.ibfly, sizeof a.next_kctl.ibfly) ||
        std::memcmp(a.next_kctl.byte_sel, b.next_kctl.byte_sel, sizeof a.next_kctl.byte_sel)) {
      std::printf("regs_check: wide action round trip differs\n");
      errors++;
    }
  }
  return errors;
}

uint32_t bit_parity(uint64_t value) {
  uint32_t p = 0;
  while (value) {
    p ^= 1;
    value &= value - 1;
  }
  return p;
}

uint32_t kctl_parity(const ppu_kctl_t &k) {
  uint32_t p = bit_parity(k.byte_use) ^ bit_parity(k.len_byte) ^ bit_parity(k.len_shift) ^ bit_parity(k.len_width);
  for (int i = 0; i < 8; i++) p ^= bit_parity(k.byte_sel[i]);
  for (int w = 0; w < 6; w++) p ^= bit_parity(k.ibfly[w]);
  return p;
}

// A byte mask with exactly count bits set
uint32_t mask_with(int count) {
  uint32_t mask = 0;
  while (static_cast<int>(ppu_popcount32(mask)) < count) mask |= 1u << rng.below(32);
  return mask;
}

}  // namespace

// DPI ENTRY POINTS
extern "C" {

void cfg_seed(int seed) { rng = ppu::Rng(static_cast<uint64_t>(seed)); }

int cfg_regs_check() { return check_positions() + check_round_trip(); }

// Draws a random entry (0), start entry (1) or stack limits (2) into the
// staging image. mask_bits sets the popcount of the wide action byte mask.
void cfg_gen(int table, int mask_bits) {
  std::memset(image, 0, sizeof image);
  image_parity = rng.below(8);
  if (table == 0) {
    gen_tcam = ppu_tcam_t{rng.next() & 0xFFFFFFFFFFull, rng.next() & 0xFFFFFFFFFFull, static_cast<uint8_t>(rng.below(2))};
    gen_sact = ppu_sact_t{static_cast<uint8_t>(rng.below(4)), static_cast<uint16_t>(rng.below(512)),
                          static_cast<uint8_t>(rng.below(2)), static_cast<uint8_t>(rng.below(256)),
                          static_cast<uint8_t>(rng.below(2)), static_cast<uint8_t>(rng.below(3)),
                          static_cast<uint8_t>(rng.below(2)), static_cast<uint8_t>(rng.below(256))};
    gen_wact = ppu_wact_t{};
    fill_kctl(gen_wact.next_kctl, false);
    for (int w = 0; w < 11; w++) gen_wact.benes[w] = static_cast<uint32_t>(rng.next());
    gen_wact.slice = rng.below(16);
    gen_wact.byte_mask = mask_with(mask_bits);
    gen_wact.stack_sel = rng.below(3);
    gen_wact.stack_stride = rng.below(16);
    gen_wact.const_mask = rng.below(16);
    gen_wact.const_pos = rng.below(32);
    gen_wact.const_val = static_cast<uint32_t>(rng.next());
    gen_wact.hv_en = rng.below(2);
    gen_wact.hv_idx = rng.below(64);
    gen_wact.csum_kind = rng.below(9);
    gen_wact.v4_verify = rng.below(2);
    ppu_tcam_pack(&gen_tcam, image);
    ppu_sact_pack(&gen_sact, image);
    ppu_wact_pack(&gen_wact, image);
  } else if (table == 1) {
    gen_start = ppu_start_t{};
    gen_start.state = rng.below(256);
    fill_kctl(gen_start.kctl, false);
    ppu_start_pack(&gen_start, image);
  } else {
    gen_limits = ppu_limits_t{static_cast<uint8_t>(rng.below(16)), static_cast<uint8_t>(rng.below(16))};
    ppu_limits_pack(&gen_limits, image);
  }
}

int cfg_word(int index) { return static_cast<int>(image[index]); }

int cfg_stored_parity() { return static_cast<int>(image_parity); }

// Even parity of each part of the last entry, from its fields rather than its bits
int cfg_parity(int part) {
  if (part == 0) return bit_parity(gen_tcam.value) ^ bit_parity(gen_tcam.mask) ^ gen_tcam.valid;
  if (part == 1) return bit_parity(ppu_sact_word(&gen_sact));
  const ppu_wact_t &a = gen_wact;
  uint32_t p = kctl_parity(a.next_kctl) ^ bit_parity(a.slice) ^ bit_parity(a.byte_mask) ^ bit_parity(a.stack_sel) ^
               bit_parity(a.stack_stride) ^ bit_parity(a.const_mask) ^ bit_parity(a.const_pos) ^
               bit_parity(a.const_val) ^ a.hv_en ^ bit_parity(a.hv_idx) ^ bit_parity(a.csum_kind) ^ a.v4_verify;
  for (int w = 0; w < 11; w++) p ^= bit_parity(a.benes[w]);
  return static_cast<int>(p);
}

// Named fields of the last draw, for checks against the slot by field name
int cfg_field(int id) {
  switch (id) {
    case 0: return gen_tcam.valid;
    case 1: return static_cast<int>(gen_tcam.value & 0xFFFFFFFFu);
    case 2: return gen_sact.next_state;
    case 3: return gen_sact.len_const;
    case 4: return gen_sact.mark_const;
    case 5: return static_cast<int>(gen_wact.byte_mask);
    case 6: return gen_wact.slice;
    case 7: return gen_wact.hv_idx;
    case 8: return gen_wact.csum_kind;
    case 9: return gen_wact.next_kctl.len_width;
    case 10: return static_cast<int>(gen_wact.const_val);
    case 11: return gen_start.state;
    case 12: return gen_start.kctl.len_byte;
    case 13: return gen_limits.vlan;
    case 14: return gen_limits.mpls;
    default: return 0;
  }
}

int cfg_cmd_word(int op, int table, int parts, int bad_par, int stage, int index, int bank) {
  return static_cast<int>(ppu_cmd_word_bank(op, table, parts, bad_par, stage, index, bank));
}

// BANK RULES
// A DP_CTRL write: bit 0 SLVERR, bit 1 switch request, bit 2 force-complete.
int cfg_ctrl_outcome(int data, int pending) {
  bool want_switch = data & 1;
  bool want_force = data & 2;
  bool refused = (want_switch && want_force) || (want_switch && pending) || (want_force && !pending);
  if (refused) return 1;
  return (want_switch ? 2 : 0) | (want_force ? 4 : 0);
}

// A commit that names the old bank while a switch is pending is refused.
// Readbacks of either bank are always taken.
int cfg_cmd_bank_refused(int cmd, int pending, int active) {
  uint32_t word = static_cast<uint32_t>(cmd);
  return ppu_cmd_op(word) == PPU_OP_COMMIT && pending && static_cast<int>(ppu_cmd_bank(word)) != active;
}

// Deparse programs are written in the standby bank only, never while a switch is pending.
int cfg_dp_write_refused(int bank, int pending, int active) { return pending || bank == active; }

int cfg_parity_info(int stage, int part, int index, int bank) {
  return static_cast<int>(PPU_PARINFO_VALID | (bank ? PPU_PARINFO_BANK : 0u) |
                          ((static_cast<uint32_t>(index) << PPU_PARINFO_INDEX_SHIFT) & PPU_PARINFO_INDEX_MASK) |
                          ((static_cast<uint32_t>(part) << PPU_PARINFO_PART_SHIFT) & PPU_PARINFO_PART_MASK) |
                          ((static_cast<uint32_t>(stage) << PPU_PARINFO_STAGE_SHIFT) & PPU_PARINFO_STAGE_MASK));
}

}
