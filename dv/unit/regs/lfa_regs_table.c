/* Register table for tb_lfa_regs, built from the software header. Access types
   are taken from the register tables of the interface specification. */

#include <stdint.h>
#include <string.h>

#include "lfa_regs.h"

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

enum { ACC_RW = 0, ACC_RO = 1, ACC_W1C = 2, ACC_CLR = 3 };

typedef struct {
  uint32_t addr;
  int access;
  uint32_t reset;
  uint32_t after_ones;  /* read back after writing 0xFFFFFFFF */
  uint32_t after_zeros; /* read back after writing 0 */
} lfa_reg_t;

#define RW(a, r, m) {(a), ACC_RW, (r), (m), 0u}
#define RO(a, r) {(a), ACC_RO, (r), (r), (r)}
#define EGRESS_WEIGHT_ALL \
  (LFA_EGRESS_WEIGHT_MASK(0) | LFA_EGRESS_WEIGHT_MASK(1) | LFA_EGRESS_WEIGHT_MASK(2))
#define ADMIT_SHIFT_ALL (LFA_ADMIT_SHIFT_CLASS_MASK | LFA_ADMIT_SHIFT_VOQ_MASK)
#define LINK_ALLOC_ALL \
  (LFA_LINK_ALLOC_MASK(0) | LFA_LINK_ALLOC_MASK(1) | LFA_LINK_ALLOC_MASK(2) | LFA_LINK_ALLOC_MASK(3))

static const lfa_reg_t fixed[] = {
    RO(LFA_REG_ID, LFA_ID_VALUE),
    RO(LFA_REG_BUILD, LFA_BUILD_VALUE),
    RW(LFA_REG_CTRL, LFA_RST_CTRL, LFA_CTRL_ENABLE_MASK),
    RW(LFA_REG_NODE_ID, LFA_RST_NODE_ID, LFA_NODE_ID_MASK),
    RW(LFA_REG_PEER_MASK_LO, LFA_RST_PEER_MASK, LFA_PEER_MASK_LO_MASK),
    RW(LFA_REG_PEER_MASK_HI, LFA_RST_PEER_MASK, LFA_PEER_MASK_HI_MASK),
    RW(LFA_REG_RESERVE(0), LFA_RST_RESERVE(0u), LFA_SLOTS_MASK),
    RW(LFA_REG_RESERVE(1), LFA_RST_RESERVE(1u), LFA_SLOTS_MASK),
    RW(LFA_REG_RESERVE(2), LFA_RST_RESERVE(2u), LFA_SLOTS_MASK),
    RW(LFA_REG_RESERVE(3), LFA_RST_RESERVE(3u), LFA_SLOTS_MASK),
    RW(LFA_REG_ADMIT_SHIFT(0), LFA_RST_ADMIT_SHIFT, ADMIT_SHIFT_ALL),
    RW(LFA_REG_ADMIT_SHIFT(1), LFA_RST_ADMIT_SHIFT, ADMIT_SHIFT_ALL),
    RW(LFA_REG_ADMIT_SHIFT(2), LFA_RST_ADMIT_SHIFT, ADMIT_SHIFT_ALL),
    RW(LFA_REG_ADMIT_SHIFT(3), LFA_RST_ADMIT_SHIFT, ADMIT_SHIFT_ALL),
    RW(LFA_REG_DWRR_QUANTUM(0), LFA_RST_DWRR_QUANTUM, LFA_QUANTUM_MASK),
    RW(LFA_REG_DWRR_QUANTUM(1), LFA_RST_DWRR_QUANTUM, LFA_QUANTUM_MASK),
    RW(LFA_REG_DWRR_QUANTUM(2), LFA_RST_DWRR_QUANTUM, LFA_QUANTUM_MASK),
    RW(LFA_REG_EGRESS_WEIGHT, LFA_RST_EGRESS_WEIGHT, EGRESS_WEIGHT_ALL),
    RW(LFA_REG_RESYNC_PERIOD, LFA_RST_RESYNC_PERIOD, LFA_TIMER_MASK),
    RW(LFA_REG_LOSS_TIMEOUT, LFA_RST_LOSS_TIMEOUT, LFA_TIMER_MASK),
    RW(LFA_REG_DRAIN_TIME, LFA_RST_DRAIN_TIME, LFA_TIMER_MASK),
    RW(LFA_REG_GUARD_TIME, LFA_RST_GUARD_TIME, LFA_TIMER_MASK),
    RW(LFA_REG_IDLE_TIME, LFA_RST_IDLE_TIME, LFA_TIMER_MASK),
    RW(LFA_REG_OWNER_IDLE, LFA_RST_OWNER_IDLE, LFA_TIMER_MASK),
    RW(LFA_REG_PACER_RATE, LFA_RST_PACER_RATE, LFA_PACER_RATE_MASK),
    RW(LFA_REG_SOURCE_CAP, LFA_RST_SOURCE_CAP, LFA_TIMER_MASK),
    RW(LFA_REG_STANDING, LFA_RST_STANDING, LFA_STANDING_MASK),
    RW(LFA_REG_OWNER_RESERVE, LFA_RST_OWNER_RESERVE, LFA_CHUNKS_MASK),
    RW(LFA_REG_CLASS_POOL(0), LFA_RST_CLASS_POOL, LFA_CHUNKS_MASK),
    RW(LFA_REG_CLASS_POOL(1), LFA_RST_CLASS_POOL, LFA_CHUNKS_MASK),
    RW(LFA_REG_CLASS_POOL(2), LFA_RST_CLASS_POOL, LFA_CHUNKS_MASK),
    RW(LFA_REG_CLASS_POOL(3), LFA_RST_CLASS_POOL, LFA_CHUNKS_MASK),
    RW(LFA_REG_LINK_ALLOC, LFA_RST_LINK_ALLOC, LINK_ALLOC_ALL),
    RW(LFA_REG_LINK_SYNC_PERIOD, LFA_RST_LINK_SYNC_PERIOD, LFA_TIMER_MASK),
    RW(LFA_REG_LINK_INIT_TIMEOUT, LFA_RST_LINK_INIT_TIMEOUT, LFA_TIMER_MASK),
    {LFA_REG_INT_STATUS, ACC_W1C, LFA_RST_INT_STATUS, 0u, 0u},
    RW(LFA_REG_INT_ENABLE, LFA_RST_INT_ENABLE, LFA_INT_MASK),
    RW(LFA_REG_PARK_CTRL, LFA_RST_PARK_CTRL, LFA_PARK_CTRL_AUTO),
    {LFA_REG_MIN_LINKS, ACC_RW, LFA_RST_MIN_LINKS, LFA_NUM_LINKS, LFA_MIN_LINKS_FLOOR},
    RW(LFA_REG_PARK_LOAD, LFA_RST_PARK_LOAD, LFA_LOAD_MASK),
    RW(LFA_REG_UNPARK_LOAD, LFA_RST_UNPARK_LOAD, LFA_LOAD_MASK),
    {LFA_REG_LOAD_SHIFT, ACC_RW, LFA_RST_LOAD_SHIFT, LFA_LOAD_SHIFT_MAX, 0u},
    RW(LFA_REG_UNPARK_WAIT, LFA_RST_UNPARK_WAIT, LFA_TIMER_MASK),
    RW(LFA_REG_PARK_MASK, LFA_RST_PARK_MASK, LFA_PARK_MASK_MASK),
    /* status registers, with every link down and no peer synchronised */
    RO(LFA_REG_PARK_STATUS, LFA_RST_PARK_STATUS),
    RO(LFA_REG_LOAD_AVG, LFA_RST_LOAD_AVG),
    RO(LFA_REG_LINK_STATUS, 0u),
    RO(LFA_REG_TX_SYNC_LO, 0u),
    RO(LFA_REG_TX_SYNC_HI, 0u),
    RO(LFA_REG_RX_SYNC_LO, 0u),
    RO(LFA_REG_RX_SYNC_HI, 0u),
};

#define NUM_FIXED ((int)(sizeof(fixed) / sizeof(fixed[0])))

static int counter_mapped(unsigned idx) { return idx < 29u || (idx >= 32u && idx < LFA_NUM_COUNTERS); }

/* Fixed registers first, then the mapped counters */
int lfa_reg_count(void) {
  int count = NUM_FIXED;
  for (unsigned idx = 0; idx < LFA_NUM_COUNTERS; idx++) count += counter_mapped(idx);
  return count;
}

void lfa_reg_entry(int index, int *addr, int *access, int *reset_value, int *after_ones,
                   int *after_zeros) {
  lfa_reg_t reg;
  if (index < NUM_FIXED) {
    reg = fixed[index];
  } else {
    unsigned idx = 0;
    int left = index - NUM_FIXED;
    for (;; idx++) {
      if (counter_mapped(idx) && left-- == 0) break;
    }
    reg.addr = LFA_REG_COUNTER(idx);
    reg.access = ACC_CLR;
    reg.reset = 0u;
    reg.after_ones = 0u;
    reg.after_zeros = 0u;
  }
  *addr = (int)reg.addr;
  *access = reg.access;
  *reset_value = (int)reg.reset;
  *after_ones = (int)reg.after_ones;
  *after_zeros = (int)reg.after_zeros;
}

/* Counter index by the name the interface specification gives it, -1 if none */

int lfa_cnt_by_name(const char *name) {
  static const struct {
    const char *name;
    unsigned index;
  } names[] = {
      {"ADMIT_DROP", LFA_CNT_ADMIT_DROP},
      {"CEILING_ABORT", LFA_CNT_CEILING_ABORT},
      {"BAD_KEEP", LFA_CNT_BAD_KEEP},
      {"SHORT_BEAT", LFA_CNT_SHORT_BEAT},
      {"FIELD_CHANGE", LFA_CNT_FIELD_CHANGE},
      {"TOO_LONG", LFA_CNT_TOO_LONG},
      {"BAD_DEST", LFA_CNT_BAD_DEST},
      {"TX_RESTART_DROP", LFA_CNT_TX_RESTART_DROP},
      {"CREDIT_RETURN", LFA_CNT_CREDIT_RETURN},
      {"RESTART_SENT", LFA_CNT_RESTART_SENT},
      {"HDR_FAIL", LFA_CNT_HDR_FAIL},
      {"CRC_FAIL", LFA_CNT_CRC_FAIL},
      {"HUNT_WORD", LFA_CNT_HUNT_WORD},
      {"OVERRUN", LFA_CNT_OVERRUN},
      {"LINK_INIT", LFA_CNT_LINK_INIT},
      {"OUT_OF_WINDOW", LFA_CNT_OUT_OF_WINDOW},
      {"NO_CHUNK", LFA_CNT_NO_CHUNK},
      {"DUPLICATE", LFA_CNT_DUPLICATE},
      {"EPOCH_DROP", LFA_CNT_EPOCH_DROP},
      {"RX_RESTART_DROP", LFA_CNT_RX_RESTART_DROP},
      {"LATE_DROP", LFA_CNT_LATE_DROP},
      {"LOST_CELL", LFA_CNT_LOST_CELL},
      {"CUT_SHORT", LFA_CNT_CUT_SHORT},
      {"FLUSH_DROP", LFA_CNT_FLUSH_DROP},
      {"OWNER_IDLE", LFA_CNT_OWNER_IDLE},
      {"ORPHAN_DROP", LFA_CNT_ORPHAN_DROP},
      {"RESTART_DONE", LFA_CNT_RESTART_DONE},
      {"RESTART_REPEAT", LFA_CNT_RESTART_REPEAT},
      {"STALE_VS", LFA_CNT_STALE_VS},
      {"PKT_IN0", LFA_CNT_PKT_IN(0)},
      {"PKT_IN1", LFA_CNT_PKT_IN(1)},
      {"PKT_IN2", LFA_CNT_PKT_IN(2)},
      {"PKT_IN3", LFA_CNT_PKT_IN(3)},
      {"CELL_IN0", LFA_CNT_CELL_IN(0)},
      {"CELL_IN1", LFA_CNT_CELL_IN(1)},
      {"CELL_IN2", LFA_CNT_CELL_IN(2)},
      {"CELL_IN3", LFA_CNT_CELL_IN(3)},
      {"CELL_OUT0", LFA_CNT_CELL_OUT(0)},
      {"CELL_OUT1", LFA_CNT_CELL_OUT(1)},
      {"CELL_OUT2", LFA_CNT_CELL_OUT(2)},
      {"CELL_OUT3", LFA_CNT_CELL_OUT(3)},
      {"PKT_DELIVERED0", LFA_CNT_PKT_DELIVERED(0)},
      {"PKT_DELIVERED1", LFA_CNT_PKT_DELIVERED(1)},
      {"PKT_DELIVERED2", LFA_CNT_PKT_DELIVERED(2)},
      {"PKT_DELIVERED3", LFA_CNT_PKT_DELIVERED(3)},
      {"CELL_DELIVERED0", LFA_CNT_CELL_DELIVERED(0)},
      {"CELL_DELIVERED1", LFA_CNT_CELL_DELIVERED(1)},
      {"CELL_DELIVERED2", LFA_CNT_CELL_DELIVERED(2)},
      {"CELL_DELIVERED3", LFA_CNT_CELL_DELIVERED(3)},
      {"PARK_DONE", LFA_CNT_PARK_DONE},
      {"UNPARK_DONE", LFA_CNT_UNPARK_DONE},
      {"PARK_RETRY", LFA_CNT_PARK_RETRY},
      {"RESTART_CUT", LFA_CNT_RESTART_CUT},
      {"PKT_OUT0", LFA_CNT_PKT_OUT(0)},
      {"PKT_OUT1", LFA_CNT_PKT_OUT(1)},
      {"PKT_OUT2", LFA_CNT_PKT_OUT(2)},
      {"PKT_OUT3", LFA_CNT_PKT_OUT(3)},
  };
  for (unsigned i = 0; i < sizeof(names) / sizeof(names[0]); i++) {
    if (strcmp(names[i].name, name) == 0) return (int)names[i].index;
  }
  return -1;
}

/* Interrupt cause mask by the cause name, 0 for none */
int lfa_int_by_name(const char *name) {
  if (strcmp(name, "DROP") == 0) return LFA_INT_DROP;
  if (strcmp(name, "LOSS") == 0) return LFA_INT_LOSS;
  if (strcmp(name, "RESTART") == 0) return LFA_INT_RESTART;
  if (strcmp(name, "LINK") == 0) return LFA_INT_LINK;
  if (strcmp(name, "PARK") == 0) return LFA_INT_PARK;
  return 0;
}

#ifdef __cplusplus
}
#endif
