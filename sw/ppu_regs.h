#ifndef PPU_REGS_H
#define PPU_REGS_H

#include <stdint.h>

/* REGISTER MAP */
#define PPU_REG_ID              0x0000u
#define PPU_REG_STATUS          0x0004u
#define PPU_REG_IRQ_STATUS      0x0008u
#define PPU_REG_IRQ_ENABLE      0x000Cu
#define PPU_REG_PARITY_INFO     0x0010u
#define PPU_REG_DP_CTRL         0x0014u
#define PPU_REG_CNT_CLEAR       0x0018u
#define PPU_REG_CMD             0x0020u
#define PPU_REG_PTP_DELAY_LO    0x0030u   /* staged until PTP_DELAY_HI is written */
#define PPU_REG_PTP_DELAY_HI    0x0034u   /* takes both words into use */
#define PPU_REG_PTP_BYTE_TIME   0x0038u
#define PPU_REG_TS_EGRESS_DELAY 0x003Cu
#define PPU_REG_STAGE_BASE      0x0100u
#define PPU_REG_RDBK_BASE       0x0200u
#define PPU_REG_COUNT_BASE      0x0400u
#define PPU_REG_DP0_BASE        0x1000u
#define PPU_REG_DP1_BASE        0x1800u

#define PPU_STAGE_WORDS         64u
#define PPU_COUNTERS            18u
#define PPU_BANKS               2u    /* configuration banks, parse graph and deparse program */
#define PPU_DP_BANKS            PPU_BANKS
#define PPU_DP_BANK_WORDS       200u

#define PPU_REG_STAGE(n)        (PPU_REG_STAGE_BASE + 4u * (uint32_t)(n))
#define PPU_REG_RDBK(n)         (PPU_REG_RDBK_BASE + 4u * (uint32_t)(n))
#define PPU_REG_COUNT(n)        (PPU_REG_COUNT_BASE + 4u * (uint32_t)(n))
#define PPU_REG_DP(bank, n)     (((bank) ? PPU_REG_DP1_BASE : PPU_REG_DP0_BASE) + 4u * (uint32_t)(n))

#define PPU_ID_VALUE            0x50505531u

/* RESPONSES */
#define PPU_RESP_OKAY           0u
#define PPU_RESP_SLVERR         2u

/* STATUS */
#define PPU_STATUS_RDBK_VALID       (1u << 0)
#define PPU_STATUS_ACTIVE_BANK      (1u << 1)
#define PPU_STATUS_SWITCH_PENDING   (1u << 2)
#define PPU_STATUS_BANK0_LOADED     (1u << 3)   /* deparse program of bank 0 */
#define PPU_STATUS_BANK1_LOADED     (1u << 4)
#define PPU_STATUS_BANK_LOADED(b)   (1u << (3u + (uint32_t)(b)))

/* Release 1.0 names */
#define PPU_STATUS_DP_ACTIVE        PPU_STATUS_ACTIVE_BANK
#define PPU_STATUS_DP_PENDING       PPU_STATUS_SWITCH_PENDING
#define PPU_STATUS_DP0_LOADED       PPU_STATUS_BANK0_LOADED
#define PPU_STATUS_DP1_LOADED       PPU_STATUS_BANK1_LOADED

/* IRQ_STATUS AND IRQ_ENABLE */
#define PPU_IRQ_TBL_PARITY      (1u << 0)
#define PPU_IRQ_MAU_MISMATCH    (1u << 1)
#define PPU_IRQ_DP_ERR          (1u << 2)
#define PPU_IRQ_BUS_FAULT       (1u << 3)
#define PPU_IRQ_HQ_OVERFLOW     (1u << 4)
#define PPU_IRQ_RDBK_DONE       (1u << 5)
#define PPU_IRQ_SWITCH_DONE     (1u << 6)
#define PPU_IRQ_BITS            7u
#define PPU_IRQ_ALL             0x7Fu

/* PARITY_INFO */
/* Most recent detection. Of one cycle's detections the lowest stage is kept,
   then TCAM word, short action, wide action, then lane 0. */
#define PPU_PARINFO_STAGE_SHIFT 0
#define PPU_PARINFO_STAGE_WIDTH 4
#define PPU_PARINFO_STAGE_MASK  (0xFu << PPU_PARINFO_STAGE_SHIFT)
#define PPU_PARINFO_PART_SHIFT  4
#define PPU_PARINFO_PART_WIDTH  2
#define PPU_PARINFO_PART_MASK   (0x3u << PPU_PARINFO_PART_SHIFT)
#define PPU_PARINFO_INDEX_SHIFT 8
#define PPU_PARINFO_INDEX_WIDTH 5
#define PPU_PARINFO_INDEX_MASK  (0x1Fu << PPU_PARINFO_INDEX_SHIFT)
#define PPU_PARINFO_BANK_SHIFT  16
#define PPU_PARINFO_BANK        (1u << PPU_PARINFO_BANK_SHIFT)
#define PPU_PARINFO_VALID       (1u << 31)

#define PPU_PART_TCAM           0u
#define PPU_PART_SACT           1u
#define PPU_PART_WACT           2u

/* DP_CTRL AND CNT_CLEAR */
/* Setting both DP_CTRL bits in one write ends with SLVERR. */
#define PPU_DP_CTRL_SWITCH      (1u << 0)
#define PPU_DP_CTRL_FORCE       (1u << 1)   /* only while a switch is pending */
#define PPU_CNT_CLEAR_BIT(n)    (1u << (n))

/* COUNTERS */
#define PPU_CNT_PKTS_IN         0u
#define PPU_CNT_PHVS_OUT        1u
#define PPU_CNT_PKTS_OUT        2u
#define PPU_CNT_HQ_OVERFLOW     3u
#define PPU_CNT_BUS_IDLE_DATA   4u
#define PPU_CNT_BUS_SOP_OPEN    5u
#define PPU_CNT_BUS_EOP_IDLE    6u
#define PPU_CNT_ERR_NO_MATCH    7u
#define PPU_CNT_ERR_OVERRUN     8u
#define PPU_CNT_ERR_DEPTH       9u
#define PPU_CNT_ERR_PARITY      10u
#define PPU_CNT_ERR_CSUM        11u
#define PPU_CNT_DP_ERR          12u
#define PPU_CNT_MAU_MISMATCH    13u
#define PPU_CNT_DROPS           14u
#define PPU_CNT_TBL_PARITY      15u   /* every wide action read with bad parity counts */
#define PPU_CNT_PTP_MISSED      16u
#define PPU_CNT_INT_MISSED      17u
#define PPU_CNT_CLEAR_ALL       ((1u << PPU_COUNTERS) - 1u)

/* PTP CORRECTION UPDATE */
/* PTP_DELAY is signed, in units of 2^-16 ns, and PTP_BYTE_TIME unsigned, in
   units of 2^-32 ns. Reads of either PTP_DELAY word give the value in use. */
#define PPU_PTP_BYTE_TIME_RESET 0x051EB852u   /* 20 ps, a byte at 400 Gb/s */
#define PPU_PTP_FIELD_OFFSET    8u    /* correctionField within the PTP slot */
#define PPU_PTP_MIN_SLOT        16u   /* shorter PTP slots leave the packet unchanged */

static inline uint32_t ppu_ptp_delay_lo(int64_t delay) { return (uint32_t)((uint64_t)delay & 0xFFFFFFFFu); }
static inline uint32_t ppu_ptp_delay_hi(int64_t delay) { return (uint32_t)((uint64_t)delay >> 32); }

/* IN-BAND TELEMETRY */
/* TS_EGRESS_DELAY is signed, in units of 2^-16 ns, and sign-extended to 64
   bits where it is added to the egress time. PTP_DELAY also sets the hop
   latency. */
#define PPU_TS_EGRESS_DELAY_RESET 0x00000000u
#define PPU_INT_LAT_BYTES       4u    /* shorter hop latency slots leave the field unchanged */
#define PPU_INT_TS_BYTES        8u    /* the same for the egress timestamp */

/* CMD */
#define PPU_CMD_OP_SHIFT        0
#define PPU_CMD_OP_WIDTH        2
#define PPU_CMD_OP_MASK         (0x3u << PPU_CMD_OP_SHIFT)
#define PPU_CMD_TABLE_SHIFT     2
#define PPU_CMD_TABLE_WIDTH     2
#define PPU_CMD_TABLE_MASK      (0x3u << PPU_CMD_TABLE_SHIFT)
#define PPU_CMD_PARTS_SHIFT     4
#define PPU_CMD_PARTS_WIDTH     3
#define PPU_CMD_PARTS_MASK      (0x7u << PPU_CMD_PARTS_SHIFT)
#define PPU_CMD_BAD_PAR         (1u << 7)
#define PPU_CMD_STAGE_SHIFT     8
#define PPU_CMD_STAGE_WIDTH     4
#define PPU_CMD_STAGE_MASK      (0xFu << PPU_CMD_STAGE_SHIFT)
#define PPU_CMD_BANK_SHIFT      12
#define PPU_CMD_BANK_WIDTH      1
#define PPU_CMD_BANK_MASK       (0x1u << PPU_CMD_BANK_SHIFT)
#define PPU_CMD_INDEX_SHIFT     16
#define PPU_CMD_INDEX_WIDTH     5
#define PPU_CMD_INDEX_MASK      (0x1Fu << PPU_CMD_INDEX_SHIFT)

#define PPU_OP_COMMIT           1u
#define PPU_OP_READBACK         2u

#define PPU_TABLE_ENTRY         0u
#define PPU_TABLE_START         1u
#define PPU_TABLE_LIMITS        2u

#define PPU_PARTS_TCAM          (1u << PPU_PART_TCAM)
#define PPU_PARTS_SACT          (1u << PPU_PART_SACT)
#define PPU_PARTS_WACT          (1u << PPU_PART_WACT)
#define PPU_PARTS_ALL           0x7u

#define PPU_NUM_STAGES          12u   /* stages built, a CMD naming a later one ends with SLVERR */
#define PPU_NUM_ENTRIES         32u
#define PPU_XTR_MAX_BYTES       16u
#define PPU_SLOT_GAP            16u

/* STAGING AND READBACK LAYOUT */
#define PPU_STAGE_TCAM_WORD     0u
#define PPU_STAGE_SACT_WORD     3u
#define PPU_STAGE_WACT_WORD     4u
#define PPU_STAGE_START_WORD    0u
#define PPU_STAGE_LIMITS_WORD   0u
#define PPU_RDBK_PARITY_WORD    63u

#define PPU_TCAM_BITS           81u
#define PPU_SACT_BITS           32u
#define PPU_WACT_BITS           708u
#define PPU_KCTL_BITS           261u
#define PPU_START_BITS          269u
#define PPU_LIMITS_BITS         8u

#define PPU_WORDS_FOR(bits)     (((bits) + 31u) / 32u)

/* TCAM WORD */
#define PPU_TCAM_VALUE_LSB      0u
#define PPU_TCAM_VALUE_WIDTH    40u
#define PPU_TCAM_MASK_LSB       40u
#define PPU_TCAM_MASK_WIDTH     40u
#define PPU_TCAM_VALID_LSB      80u
#define PPU_TCAM_KEY_WIDTH      32u   /* key in bits 31:0, state above */

/* SHORT ACTION */
#define PPU_SACT_LEN_MODE_LSB   0u
#define PPU_SACT_LEN_MODE_WIDTH 2u
#define PPU_SACT_LEN_CONST_LSB  2u
#define PPU_SACT_LEN_CONST_WIDTH 9u
#define PPU_SACT_ROUND4_LSB     11u
#define PPU_SACT_NEXT_STATE_LSB 12u
#define PPU_SACT_NEXT_STATE_WIDTH 8u
#define PPU_SACT_ACCEPT_LSB     20u
#define PPU_SACT_STACK_OP_LSB   21u
#define PPU_SACT_STACK_OP_WIDTH 2u
#define PPU_SACT_MARK_EN_LSB    23u
#define PPU_SACT_MARK_CONST_LSB 24u
#define PPU_SACT_MARK_CONST_WIDTH 8u

#define PPU_LEN_FIXED           0u
#define PPU_LEN_X1              1u
#define PPU_LEN_X4              2u
#define PPU_LEN_X8              3u

#define PPU_STK_NONE            0u
#define PPU_STK_VLAN            1u
#define PPU_STK_MPLS            2u

/* KEY CONTROL */
#define PPU_KCTL_BYTE_SEL_LSB   0u
#define PPU_KCTL_BYTE_SEL_WIDTH 6u    /* per byte, byte k at 6k */
#define PPU_KCTL_BYTE_USE_LSB   48u
#define PPU_KCTL_BYTE_USE_WIDTH 8u
#define PPU_KCTL_IBFLY_LSB      56u
#define PPU_KCTL_IBFLY_WIDTH    192u
#define PPU_KCTL_LEN_BYTE_LSB   248u
#define PPU_KCTL_LEN_BYTE_WIDTH 6u
#define PPU_KCTL_LEN_SHIFT_LSB  254u
#define PPU_KCTL_LEN_SHIFT_WIDTH 3u
#define PPU_KCTL_LEN_WIDTH_LSB  257u
#define PPU_KCTL_LEN_WIDTH_WIDTH 4u
#define PPU_KCTL_KEY_BYTES      8u

/* WIDE ACTION */
#define PPU_WACT_NEXT_KCTL_LSB  0u
#define PPU_WACT_BENES_LSB      261u
#define PPU_WACT_BENES_WIDTH    352u
#define PPU_WACT_SLICE_LSB      613u
#define PPU_WACT_SLICE_WIDTH    4u
#define PPU_WACT_BYTE_MASK_LSB  617u
#define PPU_WACT_BYTE_MASK_WIDTH 32u
#define PPU_WACT_STACK_SEL_LSB  649u
#define PPU_WACT_STACK_SEL_WIDTH 2u
#define PPU_WACT_STACK_STRIDE_LSB 651u
#define PPU_WACT_STACK_STRIDE_WIDTH 4u
#define PPU_WACT_CONST_MASK_LSB 655u
#define PPU_WACT_CONST_MASK_WIDTH 4u
#define PPU_WACT_CONST_POS_LSB  659u
#define PPU_WACT_CONST_POS_WIDTH 5u
#define PPU_WACT_CONST_VAL_LSB  664u
#define PPU_WACT_CONST_VAL_WIDTH 32u
#define PPU_WACT_HV_EN_LSB      696u
#define PPU_WACT_HV_IDX_LSB     697u
#define PPU_WACT_HV_IDX_WIDTH   6u
#define PPU_WACT_CSUM_KIND_LSB  703u
#define PPU_WACT_CSUM_KIND_WIDTH 4u
#define PPU_WACT_V4_VERIFY_LSB  707u

#define PPU_CK_NONE             0u
#define PPU_CK_OUTER_IPV4       1u
#define PPU_CK_INNER_IPV4       2u
#define PPU_CK_OUTER_IPV6       3u
#define PPU_CK_INNER_IPV6       4u
#define PPU_CK_OUTER_UDP        5u
#define PPU_CK_OUTER_TCP        6u
#define PPU_CK_INNER_UDP        7u
#define PPU_CK_INNER_TCP        8u
#define PPU_CK_PTP              9u    /* deparse slots only */
#define PPU_CK_INT_LAT          10u   /* deparse slots only, INT hop latency */
#define PPU_CK_INT_TS           11u   /* deparse slots only, INT egress timestamp */

/* START ENTRY AND STACK LIMITS */
#define PPU_START_STATE_LSB     0u
#define PPU_START_STATE_WIDTH   8u
#define PPU_START_KCTL_LSB      8u
#define PPU_LIMITS_VLAN_LSB     0u
#define PPU_LIMITS_VLAN_WIDTH   4u
#define PPU_LIMITS_MPLS_LSB     4u
#define PPU_LIMITS_MPLS_WIDTH   4u

/* DEPARSE BANK */
#define PPU_DP_BENES_WORDS      136u
#define PPU_DP_SLOTS            32u
#define PPU_DP_SLOT_WORD(k)     (PPU_DP_BENES_WORDS + 2u * (uint32_t)(k))

#define PPU_DPS_EN_LSB          0u
#define PPU_DPS_HV_IDX_LSB      1u
#define PPU_DPS_HV_IDX_WIDTH    6u
#define PPU_DPS_POS_LSB         7u
#define PPU_DPS_POS_WIDTH       9u
#define PPU_DPS_CAP_LSB         16u
#define PPU_DPS_CAP_WIDTH       9u
#define PPU_DPS_LEN_MODE_LSB    25u
#define PPU_DPS_LEN_MODE_WIDTH  2u
#define PPU_DPS_LEN_BYTE_LSB    27u
#define PPU_DPS_LEN_BYTE_WIDTH  9u
#define PPU_DPS_LEN_SHIFT_LSB   36u
#define PPU_DPS_LEN_SHIFT_WIDTH 3u
#define PPU_DPS_LEN_WIDTH_LSB   39u
#define PPU_DPS_LEN_WIDTH_WIDTH 4u
#define PPU_DPS_LEN_CONST_LSB   43u
#define PPU_DPS_LEN_CONST_WIDTH 9u
#define PPU_DPS_CSUM_KIND_LSB   52u
#define PPU_DPS_CSUM_KIND_WIDTH 4u
#define PPU_DP_SLOT_BITS        56u

/* PARTS AS SOFTWARE SEES THEM */
typedef struct {
  uint64_t value;      /* {state, key}, 40 bits */
  uint64_t mask;       /* 40 bits */
  uint8_t  valid;
} ppu_tcam_t;

typedef struct {
  uint8_t  len_mode;
  uint16_t len_const;
  uint8_t  round4;
  uint8_t  next_state;
  uint8_t  accept;
  uint8_t  stack_op;
  uint8_t  mark_en;
  uint8_t  mark_const;
} ppu_sact_t;

typedef struct {
  uint8_t  byte_sel[PPU_KCTL_KEY_BYTES];
  uint8_t  byte_use;
  uint32_t ibfly[6];   /* bit i in word i / 32 */
  uint8_t  len_byte;
  uint8_t  len_shift;
  uint8_t  len_width;
} ppu_kctl_t;

typedef struct {
  ppu_kctl_t next_kctl;
  uint32_t benes[11];  /* bit i in word i / 32 */
  uint8_t  slice;
  uint32_t byte_mask;
  uint8_t  stack_sel;
  uint8_t  stack_stride;
  uint8_t  const_mask;
  uint8_t  const_pos;
  uint32_t const_val;
  uint8_t  hv_en;
  uint8_t  hv_idx;
  uint8_t  csum_kind;
  uint8_t  v4_verify;
} ppu_wact_t;

typedef struct {
  uint8_t    state;
  ppu_kctl_t kctl;
} ppu_start_t;

typedef struct {
  uint8_t vlan;
  uint8_t mpls;
} ppu_limits_t;

typedef struct {
  uint8_t  en;
  uint8_t  hv_idx;
  uint16_t pos;
  uint16_t cap;
  uint8_t  len_mode;
  uint16_t len_byte;
  uint8_t  len_shift;
  uint8_t  len_width;
  uint16_t len_const;
  uint8_t  csum_kind;
} ppu_dp_slot_t;

/* BIT FIELDS IN A WORD ARRAY */
static inline void ppu_bits_put(uint32_t *words, uint32_t lsb, uint32_t width, uint64_t value)
{
  uint32_t i;
  for (i = 0; i < width; i++) {
    uint32_t bit = lsb + i;
    uint32_t mask = 1u << (bit % 32u);
    if ((value >> i) & 1u)
      words[bit / 32u] |= mask;
    else
      words[bit / 32u] &= ~mask;
  }
}

static inline uint64_t ppu_bits_get(const uint32_t *words, uint32_t lsb, uint32_t width)
{
  uint64_t value = 0;
  uint32_t i;
  for (i = 0; i < width; i++) {
    uint32_t bit = lsb + i;
    value |= (uint64_t)((words[bit / 32u] >> (bit % 32u)) & 1u) << i;
  }
  return value;
}

static inline void ppu_bits_put_array(uint32_t *words, uint32_t lsb, uint32_t width, const uint32_t *src)
{
  uint32_t i;
  for (i = 0; i < width; i += 32u) {
    uint32_t chunk = (width - i < 32u) ? width - i : 32u;
    ppu_bits_put(words, lsb + i, chunk, src[i / 32u]);
  }
}

static inline void ppu_bits_get_array(const uint32_t *words, uint32_t lsb, uint32_t width, uint32_t *dst)
{
  uint32_t i;
  for (i = 0; i < width; i += 32u) {
    uint32_t chunk = (width - i < 32u) ? width - i : 32u;
    dst[i / 32u] = (uint32_t)ppu_bits_get(words, lsb + i, chunk);
  }
}

static inline void ppu_words_clear(uint32_t *words, uint32_t first, uint32_t count)
{
  uint32_t i;
  for (i = 0; i < count; i++)
    words[first + i] = 0;
}

/* Even parity: the stored bit is the XOR of the body bits. */
static inline uint32_t ppu_parity(const uint32_t *words, uint32_t lsb, uint32_t width)
{
  uint32_t parity = 0;
  uint32_t i;
  for (i = 0; i < width; i++)
    parity ^= (words[(lsb + i) / 32u] >> ((lsb + i) % 32u)) & 1u;
  return parity;
}

static inline uint32_t ppu_popcount32(uint32_t value)
{
  uint32_t count = 0;
  while (value) {
    value &= value - 1u;
    count++;
  }
  return count;
}

/* KEY CONTROL */
static inline void ppu_kctl_put(uint32_t *words, uint32_t lsb, const ppu_kctl_t *kctl)
{
  uint32_t k;
  for (k = 0; k < PPU_KCTL_KEY_BYTES; k++)
    ppu_bits_put(words, lsb + PPU_KCTL_BYTE_SEL_LSB + PPU_KCTL_BYTE_SEL_WIDTH * k,
                 PPU_KCTL_BYTE_SEL_WIDTH, kctl->byte_sel[k]);
  ppu_bits_put(words, lsb + PPU_KCTL_BYTE_USE_LSB, PPU_KCTL_BYTE_USE_WIDTH, kctl->byte_use);
  ppu_bits_put_array(words, lsb + PPU_KCTL_IBFLY_LSB, PPU_KCTL_IBFLY_WIDTH, kctl->ibfly);
  ppu_bits_put(words, lsb + PPU_KCTL_LEN_BYTE_LSB, PPU_KCTL_LEN_BYTE_WIDTH, kctl->len_byte);
  ppu_bits_put(words, lsb + PPU_KCTL_LEN_SHIFT_LSB, PPU_KCTL_LEN_SHIFT_WIDTH, kctl->len_shift);
  ppu_bits_put(words, lsb + PPU_KCTL_LEN_WIDTH_LSB, PPU_KCTL_LEN_WIDTH_WIDTH, kctl->len_width);
}

static inline void ppu_kctl_get(const uint32_t *words, uint32_t lsb, ppu_kctl_t *kctl)
{
  uint32_t k;
  for (k = 0; k < PPU_KCTL_KEY_BYTES; k++)
    kctl->byte_sel[k] = (uint8_t)ppu_bits_get(words, lsb + PPU_KCTL_BYTE_SEL_LSB + PPU_KCTL_BYTE_SEL_WIDTH * k,
                                              PPU_KCTL_BYTE_SEL_WIDTH);
  kctl->byte_use = (uint8_t)ppu_bits_get(words, lsb + PPU_KCTL_BYTE_USE_LSB, PPU_KCTL_BYTE_USE_WIDTH);
  ppu_bits_get_array(words, lsb + PPU_KCTL_IBFLY_LSB, PPU_KCTL_IBFLY_WIDTH, kctl->ibfly);
  kctl->len_byte = (uint8_t)ppu_bits_get(words, lsb + PPU_KCTL_LEN_BYTE_LSB, PPU_KCTL_LEN_BYTE_WIDTH);
  kctl->len_shift = (uint8_t)ppu_bits_get(words, lsb + PPU_KCTL_LEN_SHIFT_LSB, PPU_KCTL_LEN_SHIFT_WIDTH);
  kctl->len_width = (uint8_t)ppu_bits_get(words, lsb + PPU_KCTL_LEN_WIDTH_LSB, PPU_KCTL_LEN_WIDTH_WIDTH);
}

/* ENTRY PARTS IN THE STAGING BUFFER */
static inline void ppu_tcam_pack(const ppu_tcam_t *tcam, uint32_t *stage)
{
  uint32_t lsb = 32u * PPU_STAGE_TCAM_WORD;
  ppu_words_clear(stage, PPU_STAGE_TCAM_WORD, PPU_WORDS_FOR(PPU_TCAM_BITS));
  ppu_bits_put(stage, lsb + PPU_TCAM_VALUE_LSB, PPU_TCAM_VALUE_WIDTH, tcam->value);
  ppu_bits_put(stage, lsb + PPU_TCAM_MASK_LSB, PPU_TCAM_MASK_WIDTH, tcam->mask);
  ppu_bits_put(stage, lsb + PPU_TCAM_VALID_LSB, 1u, tcam->valid);
}

static inline void ppu_tcam_unpack(const uint32_t *stage, ppu_tcam_t *tcam)
{
  uint32_t lsb = 32u * PPU_STAGE_TCAM_WORD;
  tcam->value = ppu_bits_get(stage, lsb + PPU_TCAM_VALUE_LSB, PPU_TCAM_VALUE_WIDTH);
  tcam->mask = ppu_bits_get(stage, lsb + PPU_TCAM_MASK_LSB, PPU_TCAM_MASK_WIDTH);
  tcam->valid = (uint8_t)ppu_bits_get(stage, lsb + PPU_TCAM_VALID_LSB, 1u);
}

static inline uint32_t ppu_sact_word(const ppu_sact_t *sact)
{
  uint32_t word = 0;
  ppu_bits_put(&word, PPU_SACT_LEN_MODE_LSB, PPU_SACT_LEN_MODE_WIDTH, sact->len_mode);
  ppu_bits_put(&word, PPU_SACT_LEN_CONST_LSB, PPU_SACT_LEN_CONST_WIDTH, sact->len_const);
  ppu_bits_put(&word, PPU_SACT_ROUND4_LSB, 1u, sact->round4);
  ppu_bits_put(&word, PPU_SACT_NEXT_STATE_LSB, PPU_SACT_NEXT_STATE_WIDTH, sact->next_state);
  ppu_bits_put(&word, PPU_SACT_ACCEPT_LSB, 1u, sact->accept);
  ppu_bits_put(&word, PPU_SACT_STACK_OP_LSB, PPU_SACT_STACK_OP_WIDTH, sact->stack_op);
  ppu_bits_put(&word, PPU_SACT_MARK_EN_LSB, 1u, sact->mark_en);
  ppu_bits_put(&word, PPU_SACT_MARK_CONST_LSB, PPU_SACT_MARK_CONST_WIDTH, sact->mark_const);
  return word;
}

static inline void ppu_sact_pack(const ppu_sact_t *sact, uint32_t *stage)
{
  stage[PPU_STAGE_SACT_WORD] = ppu_sact_word(sact);
}

static inline void ppu_sact_unpack(const uint32_t *stage, ppu_sact_t *sact)
{
  const uint32_t *word = &stage[PPU_STAGE_SACT_WORD];
  sact->len_mode = (uint8_t)ppu_bits_get(word, PPU_SACT_LEN_MODE_LSB, PPU_SACT_LEN_MODE_WIDTH);
  sact->len_const = (uint16_t)ppu_bits_get(word, PPU_SACT_LEN_CONST_LSB, PPU_SACT_LEN_CONST_WIDTH);
  sact->round4 = (uint8_t)ppu_bits_get(word, PPU_SACT_ROUND4_LSB, 1u);
  sact->next_state = (uint8_t)ppu_bits_get(word, PPU_SACT_NEXT_STATE_LSB, PPU_SACT_NEXT_STATE_WIDTH);
  sact->accept = (uint8_t)ppu_bits_get(word, PPU_SACT_ACCEPT_LSB, 1u);
  sact->stack_op = (uint8_t)ppu_bits_get(word, PPU_SACT_STACK_OP_LSB, PPU_SACT_STACK_OP_WIDTH);
  sact->mark_en = (uint8_t)ppu_bits_get(word, PPU_SACT_MARK_EN_LSB, 1u);
  sact->mark_const = (uint8_t)ppu_bits_get(word, PPU_SACT_MARK_CONST_LSB, PPU_SACT_MARK_CONST_WIDTH);
}

static inline void ppu_wact_pack(const ppu_wact_t *wact, uint32_t *stage)
{
  uint32_t lsb = 32u * PPU_STAGE_WACT_WORD;
  ppu_words_clear(stage, PPU_STAGE_WACT_WORD, PPU_WORDS_FOR(PPU_WACT_BITS));
  ppu_kctl_put(stage, lsb + PPU_WACT_NEXT_KCTL_LSB, &wact->next_kctl);
  ppu_bits_put_array(stage, lsb + PPU_WACT_BENES_LSB, PPU_WACT_BENES_WIDTH, wact->benes);
  ppu_bits_put(stage, lsb + PPU_WACT_SLICE_LSB, PPU_WACT_SLICE_WIDTH, wact->slice);
  ppu_bits_put(stage, lsb + PPU_WACT_BYTE_MASK_LSB, PPU_WACT_BYTE_MASK_WIDTH, wact->byte_mask);
  ppu_bits_put(stage, lsb + PPU_WACT_STACK_SEL_LSB, PPU_WACT_STACK_SEL_WIDTH, wact->stack_sel);
  ppu_bits_put(stage, lsb + PPU_WACT_STACK_STRIDE_LSB, PPU_WACT_STACK_STRIDE_WIDTH, wact->stack_stride);
  ppu_bits_put(stage, lsb + PPU_WACT_CONST_MASK_LSB, PPU_WACT_CONST_MASK_WIDTH, wact->const_mask);
  ppu_bits_put(stage, lsb + PPU_WACT_CONST_POS_LSB, PPU_WACT_CONST_POS_WIDTH, wact->const_pos);
  ppu_bits_put(stage, lsb + PPU_WACT_CONST_VAL_LSB, PPU_WACT_CONST_VAL_WIDTH, wact->const_val);
  ppu_bits_put(stage, lsb + PPU_WACT_HV_EN_LSB, 1u, wact->hv_en);
  ppu_bits_put(stage, lsb + PPU_WACT_HV_IDX_LSB, PPU_WACT_HV_IDX_WIDTH, wact->hv_idx);
  ppu_bits_put(stage, lsb + PPU_WACT_CSUM_KIND_LSB, PPU_WACT_CSUM_KIND_WIDTH, wact->csum_kind);
  ppu_bits_put(stage, lsb + PPU_WACT_V4_VERIFY_LSB, 1u, wact->v4_verify);
}

static inline void ppu_wact_unpack(const uint32_t *stage, ppu_wact_t *wact)
{
  uint32_t lsb = 32u * PPU_STAGE_WACT_WORD;
  ppu_kctl_get(stage, lsb + PPU_WACT_NEXT_KCTL_LSB, &wact->next_kctl);
  ppu_bits_get_array(stage, lsb + PPU_WACT_BENES_LSB, PPU_WACT_BENES_WIDTH, wact->benes);
  wact->slice = (uint8_t)ppu_bits_get(stage, lsb + PPU_WACT_SLICE_LSB, PPU_WACT_SLICE_WIDTH);
  wact->byte_mask = (uint32_t)ppu_bits_get(stage, lsb + PPU_WACT_BYTE_MASK_LSB, PPU_WACT_BYTE_MASK_WIDTH);
  wact->stack_sel = (uint8_t)ppu_bits_get(stage, lsb + PPU_WACT_STACK_SEL_LSB, PPU_WACT_STACK_SEL_WIDTH);
  wact->stack_stride = (uint8_t)ppu_bits_get(stage, lsb + PPU_WACT_STACK_STRIDE_LSB, PPU_WACT_STACK_STRIDE_WIDTH);
  wact->const_mask = (uint8_t)ppu_bits_get(stage, lsb + PPU_WACT_CONST_MASK_LSB, PPU_WACT_CONST_MASK_WIDTH);
  wact->const_pos = (uint8_t)ppu_bits_get(stage, lsb + PPU_WACT_CONST_POS_LSB, PPU_WACT_CONST_POS_WIDTH);
  wact->const_val = (uint32_t)ppu_bits_get(stage, lsb + PPU_WACT_CONST_VAL_LSB, PPU_WACT_CONST_VAL_WIDTH);
  wact->hv_en = (uint8_t)ppu_bits_get(stage, lsb + PPU_WACT_HV_EN_LSB, 1u);
  wact->hv_idx = (uint8_t)ppu_bits_get(stage, lsb + PPU_WACT_HV_IDX_LSB, PPU_WACT_HV_IDX_WIDTH);
  wact->csum_kind = (uint8_t)ppu_bits_get(stage, lsb + PPU_WACT_CSUM_KIND_LSB, PPU_WACT_CSUM_KIND_WIDTH);
  wact->v4_verify = (uint8_t)ppu_bits_get(stage, lsb + PPU_WACT_V4_VERIFY_LSB, 1u);
}

static inline void ppu_start_pack(const ppu_start_t *start, uint32_t *stage)
{
  uint32_t lsb = 32u * PPU_STAGE_START_WORD;
  ppu_words_clear(stage, PPU_STAGE_START_WORD, PPU_WORDS_FOR(PPU_START_BITS));
  ppu_bits_put(stage, lsb + PPU_START_STATE_LSB, PPU_START_STATE_WIDTH, start->state);
  ppu_kctl_put(stage, lsb + PPU_START_KCTL_LSB, &start->kctl);
}

static inline void ppu_start_unpack(const uint32_t *stage, ppu_start_t *start)
{
  uint32_t lsb = 32u * PPU_STAGE_START_WORD;
  start->state = (uint8_t)ppu_bits_get(stage, lsb + PPU_START_STATE_LSB, PPU_START_STATE_WIDTH);
  ppu_kctl_get(stage, lsb + PPU_START_KCTL_LSB, &start->kctl);
}

static inline uint32_t ppu_limits_word(const ppu_limits_t *limits)
{
  return ((uint32_t)(limits->vlan & 0xFu) << PPU_LIMITS_VLAN_LSB) |
         ((uint32_t)(limits->mpls & 0xFu) << PPU_LIMITS_MPLS_LSB);
}

static inline void ppu_limits_pack(const ppu_limits_t *limits, uint32_t *stage)
{
  stage[PPU_STAGE_LIMITS_WORD] = ppu_limits_word(limits);
}

static inline void ppu_limits_unpack(const uint32_t *stage, ppu_limits_t *limits)
{
  limits->vlan = (uint8_t)((stage[PPU_STAGE_LIMITS_WORD] >> PPU_LIMITS_VLAN_LSB) & 0xFu);
  limits->mpls = (uint8_t)((stage[PPU_STAGE_LIMITS_WORD] >> PPU_LIMITS_MPLS_LSB) & 0xFu);
}

/* Parity bits of a readback, bit 0 TCAM word, bit 1 short action, bit 2 wide action. */
static inline uint32_t ppu_rdbk_parity(const uint32_t *rdbk)
{
  return rdbk[PPU_RDBK_PARITY_WORD] & 0x7u;
}

/* COMMAND WORD */
static inline uint32_t ppu_cmd_word(uint32_t op, uint32_t table, uint32_t parts, uint32_t bad_par,
                                    uint32_t stage, uint32_t index)
{
  return ((op << PPU_CMD_OP_SHIFT) & PPU_CMD_OP_MASK) |
         ((table << PPU_CMD_TABLE_SHIFT) & PPU_CMD_TABLE_MASK) |
         ((parts << PPU_CMD_PARTS_SHIFT) & PPU_CMD_PARTS_MASK) |
         (bad_par ? PPU_CMD_BAD_PAR : 0u) |
         ((stage << PPU_CMD_STAGE_SHIFT) & PPU_CMD_STAGE_MASK) |
         ((index << PPU_CMD_INDEX_SHIFT) & PPU_CMD_INDEX_MASK);
}

/* The same command in a named configuration bank. ppu_cmd_word alone names bank 0. */
static inline uint32_t ppu_cmd_word_bank(uint32_t op, uint32_t table, uint32_t parts, uint32_t bad_par,
                                         uint32_t stage, uint32_t index, uint32_t bank)
{
  return ppu_cmd_word(op, table, parts, bad_par, stage, index) |
         ((bank << PPU_CMD_BANK_SHIFT) & PPU_CMD_BANK_MASK);
}

static inline uint32_t ppu_cmd_op(uint32_t cmd)      { return (cmd & PPU_CMD_OP_MASK) >> PPU_CMD_OP_SHIFT; }
static inline uint32_t ppu_cmd_table(uint32_t cmd)   { return (cmd & PPU_CMD_TABLE_MASK) >> PPU_CMD_TABLE_SHIFT; }
static inline uint32_t ppu_cmd_parts(uint32_t cmd)   { return (cmd & PPU_CMD_PARTS_MASK) >> PPU_CMD_PARTS_SHIFT; }
static inline uint32_t ppu_cmd_bad_par(uint32_t cmd) { return (cmd & PPU_CMD_BAD_PAR) ? 1u : 0u; }
static inline uint32_t ppu_cmd_stage(uint32_t cmd)   { return (cmd & PPU_CMD_STAGE_MASK) >> PPU_CMD_STAGE_SHIFT; }
static inline uint32_t ppu_cmd_index(uint32_t cmd)   { return (cmd & PPU_CMD_INDEX_MASK) >> PPU_CMD_INDEX_SHIFT; }
static inline uint32_t ppu_cmd_bank(uint32_t cmd)    { return (cmd & PPU_CMD_BANK_MASK) >> PPU_CMD_BANK_SHIFT; }

/* PARITY_INFO FIELDS */
static inline uint32_t ppu_parinfo_stage(uint32_t info) { return (info & PPU_PARINFO_STAGE_MASK) >> PPU_PARINFO_STAGE_SHIFT; }
static inline uint32_t ppu_parinfo_part(uint32_t info)  { return (info & PPU_PARINFO_PART_MASK) >> PPU_PARINFO_PART_SHIFT; }
static inline uint32_t ppu_parinfo_index(uint32_t info) { return (info & PPU_PARINFO_INDEX_MASK) >> PPU_PARINFO_INDEX_SHIFT; }
static inline uint32_t ppu_parinfo_bank(uint32_t info)  { return (info & PPU_PARINFO_BANK) ? 1u : 0u; }

/* DEPARSE SLOT WORDS */
static inline void ppu_dp_slot_pack(const ppu_dp_slot_t *slot, uint32_t words[2])
{
  words[0] = 0;
  words[1] = 0;
  ppu_bits_put(words, PPU_DPS_EN_LSB, 1u, slot->en);
  ppu_bits_put(words, PPU_DPS_HV_IDX_LSB, PPU_DPS_HV_IDX_WIDTH, slot->hv_idx);
  ppu_bits_put(words, PPU_DPS_POS_LSB, PPU_DPS_POS_WIDTH, slot->pos);
  ppu_bits_put(words, PPU_DPS_CAP_LSB, PPU_DPS_CAP_WIDTH, slot->cap);
  ppu_bits_put(words, PPU_DPS_LEN_MODE_LSB, PPU_DPS_LEN_MODE_WIDTH, slot->len_mode);
  ppu_bits_put(words, PPU_DPS_LEN_BYTE_LSB, PPU_DPS_LEN_BYTE_WIDTH, slot->len_byte);
  ppu_bits_put(words, PPU_DPS_LEN_SHIFT_LSB, PPU_DPS_LEN_SHIFT_WIDTH, slot->len_shift);
  ppu_bits_put(words, PPU_DPS_LEN_WIDTH_LSB, PPU_DPS_LEN_WIDTH_WIDTH, slot->len_width);
  ppu_bits_put(words, PPU_DPS_LEN_CONST_LSB, PPU_DPS_LEN_CONST_WIDTH, slot->len_const);
  ppu_bits_put(words, PPU_DPS_CSUM_KIND_LSB, PPU_DPS_CSUM_KIND_WIDTH, slot->csum_kind);
}

static inline void ppu_dp_slot_unpack(const uint32_t words[2], ppu_dp_slot_t *slot)
{
  slot->en = (uint8_t)ppu_bits_get(words, PPU_DPS_EN_LSB, 1u);
  slot->hv_idx = (uint8_t)ppu_bits_get(words, PPU_DPS_HV_IDX_LSB, PPU_DPS_HV_IDX_WIDTH);
  slot->pos = (uint16_t)ppu_bits_get(words, PPU_DPS_POS_LSB, PPU_DPS_POS_WIDTH);
  slot->cap = (uint16_t)ppu_bits_get(words, PPU_DPS_CAP_LSB, PPU_DPS_CAP_WIDTH);
  slot->len_mode = (uint8_t)ppu_bits_get(words, PPU_DPS_LEN_MODE_LSB, PPU_DPS_LEN_MODE_WIDTH);
  slot->len_byte = (uint16_t)ppu_bits_get(words, PPU_DPS_LEN_BYTE_LSB, PPU_DPS_LEN_BYTE_WIDTH);
  slot->len_shift = (uint8_t)ppu_bits_get(words, PPU_DPS_LEN_SHIFT_LSB, PPU_DPS_LEN_SHIFT_WIDTH);
  slot->len_width = (uint8_t)ppu_bits_get(words, PPU_DPS_LEN_WIDTH_LSB, PPU_DPS_LEN_WIDTH_WIDTH);
  slot->len_const = (uint16_t)ppu_bits_get(words, PPU_DPS_LEN_CONST_LSB, PPU_DPS_LEN_CONST_WIDTH);
  slot->csum_kind = (uint8_t)ppu_bits_get(words, PPU_DPS_CSUM_KIND_LSB, PPU_DPS_CSUM_KIND_WIDTH);
}

/* Deparse Benes control bit i sits in bank word i / 32, bit i % 32. */
static inline void ppu_dp_benes_pack(const uint32_t *control, uint32_t *bank)
{
  uint32_t i;
  for (i = 0; i < PPU_DP_BENES_WORDS; i++)
    bank[i] = control[i];
}

static inline void ppu_dp_bank_pack_slot(const ppu_dp_slot_t *slot, uint32_t k, uint32_t *bank)
{
  ppu_dp_slot_pack(slot, &bank[PPU_DP_SLOT_WORD(k)]);
}

#endif
