/* Prints the register header's offsets and reset values as SystemVerilog */

#include <stdio.h>

#include "hs_llc_regs.h"

static void value(const char *name, unsigned v) {
  printf("localparam int unsigned %s = 32'h%08X;\n", name, v);
}

int main(void) {
  static const unsigned feat_reset[HS_LLC_POL_FEATURES] = {
      HS_LLC_FEAT0_RESET, HS_LLC_FEAT1_RESET, HS_LLC_FEAT2_RESET,
      HS_LLC_FEAT3_RESET, HS_LLC_FEAT4_RESET, HS_LLC_FEAT5_RESET,
      HS_LLC_FEAT6_RESET, HS_LLC_FEAT7_RESET, HS_LLC_FEAT8_RESET,
      HS_LLC_FEAT9_RESET};
  static const int pi_hit_reset[4] = {HS_LLC_PI_HIT0_RESET, HS_LLC_PI_HIT1_RESET,
                                      HS_LLC_PI_HIT2_RESET, HS_LLC_PI_HIT3_RESET};
  static const int pi_ins_reset[3] = {HS_LLC_PI_INS0_RESET, HS_LLC_PI_INS1_RESET,
                                      HS_LLC_PI_INS2_RESET};
  char name[64];
  unsigned i;

  printf("// Generated from sw/hs_llc_regs.h\n");

  /* Global registers */
  value("H_ID", HS_LLC_ID);
  value("H_ID_RESET", HS_LLC_ID_RESET);
  value("H_VERSION", HS_LLC_VERSION);
  value("H_VERSION_RESET", HS_LLC_VERSION_RESET);
  value("H_BUILD", HS_LLC_BUILD);
  value("H_BUILD_RESET", HS_LLC_BUILD_RESET);
  value("H_CTRL", HS_LLC_CTRL);
  value("H_CTRL_RESET", HS_LLC_CTRL_RESET);
  value("H_CTRL_FORCE_LRU", HS_LLC_CTRL_FORCE_LRU_MASK);
  value("H_CTRL_RESEED", HS_LLC_CTRL_RESEED_MASK);
  value("H_STATUS", HS_LLC_STATUS);
  value("H_STATUS_INIT_DONE", HS_LLC_STATUS_INIT_DONE_MASK);
  value("H_STATUS_DRAIN", HS_LLC_STATUS_DRAIN_MASK);
  value("H_EPOCH", HS_LLC_EPOCH);
  value("H_EPOCH_RESET", HS_LLC_EPOCH_RESET);
  value("H_LEADERS_MIN", HS_LLC_LEADERS_MIN);
  value("H_LEADERS_MIN_RESET", HS_LLC_LEADERS_MIN_RESET);
  value("H_LEADERS_RESET", HS_LLC_LEADERS_RESET);
  value("H_STEAL_THRESHOLD", HS_LLC_STEAL_THRESHOLD);
  value("H_STEAL_THRESHOLD_RESET", HS_LLC_STEAL_THRESHOLD_RESET);
  for (i = 0; i < HS_LLC_MAX_POLICIES; i++) {
    snprintf(name, sizeof name, "H_LEADERS_%u", i);
    value(name, HS_LLC_LEADERS(i));
  }

  /* Interrupt and error log */
  value("H_IRQ_STATUS", HS_LLC_IRQ_STATUS);
  value("H_IRQ_ENABLE", HS_LLC_IRQ_ENABLE);
  value("H_IRQ_DATA_CE", HS_LLC_IRQ_DATA_CE);
  value("H_IRQ_DATA_UE", HS_LLC_IRQ_DATA_UE);
  value("H_IRQ_TAG_CE", HS_LLC_IRQ_TAG_CE);
  value("H_IRQ_TAG_UE", HS_LLC_IRQ_TAG_UE);
  value("H_IRQ_FILL", HS_LLC_IRQ_FILL);
  value("H_IRQ_WRITEBACK", HS_LLC_IRQ_WRITEBACK);
  value("H_IRQ_STATE", HS_LLC_IRQ_STATE);
  value("H_ERR_KIND_DATA_CE", HS_LLC_ERR_KIND_DATA_CE);
  value("H_ERR_KIND_DATA_UE", HS_LLC_ERR_KIND_DATA_UE);
  value("H_ERR_KIND_TAG_CE", HS_LLC_ERR_KIND_TAG_CE);
  value("H_ERR_KIND_TAG_UE", HS_LLC_ERR_KIND_TAG_UE);
  value("H_ERR_KIND_FILL", HS_LLC_ERR_KIND_FILL);
  value("H_ERR_KIND_WRITEBACK", HS_LLC_ERR_KIND_WRITEBACK);
  value("H_ERR_KIND_STATE", HS_LLC_ERR_KIND_STATE);
  value("H_IRQ_MAINT_DONE", HS_LLC_IRQ_MAINT_DONE);
  value("H_IRQ_ALL", HS_LLC_IRQ_ALL);
  value("H_IRQ_STATUS_RESET", HS_LLC_IRQ_STATUS_RESET);
  value("H_IRQ_ENABLE_RESET", HS_LLC_IRQ_ENABLE_RESET);
  value("H_CNT_CLEAR", HS_LLC_CNT_CLEAR);
  value("H_CNT_CLEAR_ALL", HS_LLC_CNT_CLEAR_ALL);
  value("H_ERR_COUNT", HS_LLC_ERR_COUNT);
  value("H_ERR_STATUS", HS_LLC_ERR_STATUS);
  value("H_ERR_STATUS_VALID", HS_LLC_ERR_STATUS_VALID);
  value("H_ERR_STATUS_OVERFLOW", HS_LLC_ERR_STATUS_OVERFLOW);
  value("H_ERR_INFO", HS_LLC_ERR_INFO);
  value("H_ERR_INFO_KIND_SHIFT", HS_LLC_ERR_INFO_KIND_SHIFT);
  value("H_ERR_INFO_KIND_MASK", HS_LLC_ERR_INFO_KIND_MASK);
  value("H_ERR_INFO_SOURCE_SHIFT", HS_LLC_ERR_INFO_SOURCE_SHIFT);
  value("H_ERR_INFO_BEAT_SHIFT", HS_LLC_ERR_INFO_BEAT_SHIFT);
  value("H_ERR_INFO_WAY_SHIFT", HS_LLC_ERR_INFO_WAY_SHIFT);
  value("H_ERR_INFO_SET_SHIFT", HS_LLC_ERR_INFO_SET_SHIFT);
  value("H_ERR_INFO_WORDS_SHIFT", HS_LLC_ERR_INFO_WORDS_SHIFT);
  value("H_ERR_INFO_WORDS_MASK", HS_LLC_ERR_INFO_WORDS_MASK);
  value("H_ERR_KIND_COUNT_0", HS_LLC_ERR_KIND_COUNT(0));
  value("H_ERR_ADDR_LO", HS_LLC_ERR_ADDR_LO);
  value("H_ERR_ADDR_HI", HS_LLC_ERR_ADDR_HI);

  /* Maintenance */
  value("H_MAINT_CTRL", HS_LLC_MAINT_CTRL);
  value("H_MAINT_CTRL_START", HS_LLC_MAINT_CTRL_START);
  value("H_MAINT_CTRL_CLEAN_ADDR",
        HS_LLC_MAINT_CTRL_VALUE(HS_LLC_MAINT_KIND_CLEAN, HS_LLC_MAINT_MODE_ADDR));
  value("H_MAINT_CTRL_INVAL_SETWAY",
        HS_LLC_MAINT_CTRL_VALUE(HS_LLC_MAINT_KIND_INVAL, HS_LLC_MAINT_MODE_SETWAY));
  value("H_MAINT_CTRL_FLUSH", HS_LLC_MAINT_CTRL_VALUE(0u, HS_LLC_MAINT_MODE_FLUSH));
  value("H_MAINT_CTRL_RESERVED", HS_LLC_MAINT_CTRL_VALUE(HS_LLC_MAINT_KIND_CLEAN, 3u));
  value("H_MAINT_ADDR_LO", HS_LLC_MAINT_ADDR_LO);
  value("H_MAINT_ADDR_HI", HS_LLC_MAINT_ADDR_HI);
  value("H_MAINT_SETWAY", HS_LLC_MAINT_SETWAY);
  value("H_MAINT_SETWAY_VALUE", HS_LLC_MAINT_SETWAY_VALUE(0x5A5u, 0xBu));
  value("H_MAINT_STATUS", HS_LLC_MAINT_STATUS);
  value("H_MAINT_BUSY", HS_LLC_MAINT_STATUS_BUSY);
  value("H_MAINT_DONE", HS_LLC_MAINT_STATUS_DONE);
  value("H_MAINT_ERROR", HS_LLC_MAINT_STATUS_ERROR);
  value("H_MAINT_RESET", HS_LLC_MAINT_RESET);

  /* Partitions and counters */
  value("H_PART_MASK_0", HS_LLC_PART_MASK(0));
  value("H_PART_MASK_STRIDE", HS_LLC_PART_MASK(1) - HS_LLC_PART_MASK(0));
  value("H_PART_COUNT", HS_LLC_PART_COUNT);
  value("H_PART_MASK_RESET", HS_LLC_PART_MASK_RESET);
  value("H_CNT_LO_0", HS_LLC_CNT_LO(0));
  value("H_CNT_HI_0", HS_LLC_CNT_HI(0));
  value("H_CNT_STRIDE", HS_LLC_CNT_LO(1) - HS_LLC_CNT_LO(0));
  value("H_CNT_COUNT", HS_LLC_CNT_COUNT);
  value("H_CNT_CYCLES", HS_LLC_CNT_CYCLES);
  value("H_CNT_PRED_HIT", HS_LLC_CNT_PRED_HIT);
  value("H_CNT_PRED_MISS", HS_LLC_CNT_PRED_MISS);
  value("H_CNT_PRED_BYPASS", HS_LLC_CNT_PRED_BYPASS);
  value("H_CNT_PRED_NOALLOC", HS_LLC_CNT_PRED_NOALLOC);
  value("H_CNT_WRITE_HIT", HS_LLC_CNT_WRITE_HIT);
  value("H_CNT_WRITE_MISS", HS_LLC_CNT_WRITE_MISS);
  value("H_CNT_WRITE_AROUND", HS_LLC_CNT_WRITE_AROUND);
  value("H_CNT_DIRTY_VICTIM", HS_LLC_CNT_DIRTY_VICTIM);
  value("H_CNT_WRITEBACK", HS_LLC_CNT_WRITEBACK);
  value("H_CNT_ERROR_RESP", HS_LLC_CNT_ERROR_RESP);
  value("H_CNT_FILL_INVAL", HS_LLC_CNT_FILL_INVAL);

  /* Policy blocks */
  value("H_MAX_POLICIES", HS_LLC_MAX_POLICIES);
  value("H_POLICY_BASE_0", HS_LLC_POLICY_BASE(0));
  value("H_POLICY_STRIDE", HS_LLC_POLICY_BASE(1) - HS_LLC_POLICY_BASE(0));
  value("H_POL_FEAT_0", HS_LLC_POL_FEAT(0, 0));
  value("H_POL_PC_TABLES", HS_LLC_POL_PC_TABLES(0));
  value("H_POL_T_BYPASS", HS_LLC_POL_T_BYPASS(0));
  value("H_POL_T_REVIVE", HS_LLC_POL_T_REVIVE(0));
  value("H_POL_THETA", HS_LLC_POL_THETA(0));
  value("H_POL_F_INSERT", HS_LLC_POL_F_INSERT(0));
  value("H_POL_PI_HIT_0", HS_LLC_POL_PI_HIT(0, 0));
  value("H_POL_TAU_HIT", HS_LLC_POL_TAU_HIT(0));
  value("H_POL_PI_INS_0", HS_LLC_POL_PI_INS(0, 0));
  value("H_POL_TAU_INS", HS_LLC_POL_TAU_INS(0));
  value("H_POL_SAMPLE_OFFSET", HS_LLC_POL_SAMPLE_OFFSET(0));
  value("H_POL_FEATURES", HS_LLC_POL_FEATURES);
  value("H_FEAT_KIND_SHIFT", HS_LLC_FEAT_KIND_SHIFT);
  value("H_FEAT_ASSOC_SHIFT", HS_LLC_FEAT_ASSOC_SHIFT);
  value("H_FEAT_SHIFT_SHIFT", HS_LLC_FEAT_SHIFT_SHIFT);
  value("H_FEAT_HIST_SHIFT", HS_LLC_FEAT_HIST_SHIFT);
  value("H_FEAT_XOR_SHIFT", HS_LLC_FEAT_XOR_SHIFT);
  value("H_YOUT_MASK", HS_LLC_YOUT_MASK);
  value("H_TAU_MASK", HS_LLC_TAU_MASK);
  value("H_TAU2_SHIFT", HS_LLC_TAU2_SHIFT);
  value("H_TAU3_SHIFT", HS_LLC_TAU3_SHIFT);
  for (i = 0; i < HS_LLC_POL_FEATURES; i++) {
    snprintf(name, sizeof name, "H_FEAT%u_RESET", i);
    value(name, feat_reset[i]);
  }
  value("H_PC_TABLES_RESET", HS_LLC_PC_TABLES_RESET);
  value("H_T_BYPASS_RESET", (unsigned)HS_LLC_T_BYPASS_RESET);
  value("H_T_REVIVE_RESET", (unsigned)HS_LLC_T_REVIVE_RESET);
  value("H_THETA_RESET", (unsigned)HS_LLC_THETA_RESET);
  value("H_F_INSERT_RESET", (unsigned)HS_LLC_F_INSERT_RESET);
  for (i = 0; i < 4; i++) {
    snprintf(name, sizeof name, "H_PI_HIT%u_RESET", i);
    value(name, (unsigned)pi_hit_reset[i]);
  }
  for (i = 0; i < 3; i++) {
    snprintf(name, sizeof name, "H_PI_INS%u_RESET", i);
    value(name, (unsigned)pi_ins_reset[i]);
  }
  value("H_TAU_HIT_RESET", HS_LLC_TAU_HIT_RESET);
  value("H_TAU_INS_RESET", HS_LLC_TAU_INS_RESET);
  for (i = 0; i < HS_LLC_MAX_POLICIES; i++) {
    snprintf(name, sizeof name, "H_SAMPLE_OFFSET%u_RESET", i);
    value(name, HS_LLC_SAMPLE_OFFSET_RESET(i));
  }
  return 0;
}
