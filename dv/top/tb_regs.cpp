#include <cstdio>
#include <cstring>

#include "../../sw/ppu_regs.h"

namespace {

struct Name {
  const char *name;
  unsigned value;
};

const Name kNames[] = {
    {"REG_ID", PPU_REG_ID},
    {"REG_STATUS", PPU_REG_STATUS},
    {"REG_IRQ_STATUS", PPU_REG_IRQ_STATUS},
    {"REG_IRQ_ENABLE", PPU_REG_IRQ_ENABLE},
    {"REG_PARITY_INFO", PPU_REG_PARITY_INFO},
    {"REG_DP_CTRL", PPU_REG_DP_CTRL},
    {"REG_CNT_CLEAR", PPU_REG_CNT_CLEAR},
    {"REG_CMD", PPU_REG_CMD},
    {"REG_STAGE_BASE", PPU_REG_STAGE_BASE},
    {"REG_RDBK_BASE", PPU_REG_RDBK_BASE},
    {"REG_COUNT_BASE", PPU_REG_COUNT_BASE},
    {"REG_DP0_BASE", PPU_REG_DP0_BASE},
    {"REG_DP1_BASE", PPU_REG_DP1_BASE},
    {"ID_VALUE", PPU_ID_VALUE},
    {"DP_CTRL_SWITCH", PPU_DP_CTRL_SWITCH},
    {"CNT_HQ_OVERFLOW", PPU_CNT_HQ_OVERFLOW},
    {"CNT_PHVS_OUT", PPU_CNT_PHVS_OUT},
};

}  // namespace

extern "C" int tb_reg(const char *name) {
  for (const Name &entry : kNames)
    if (strcmp(entry.name, name) == 0) return static_cast<int>(entry.value);
  printf("register name %s not in the header table\n", name);
  return -1;
}
