/* Register header lookup for the register block testbench */

#include <stdio.h>
#include <string.h>

#include "bd_regs.h"

struct entry {
  const char *name;
  unsigned offset;
  unsigned reset;
  unsigned fields;
};

#define REG(n, f) {#n, BD_REG_##n, BD_REG_##n##_RESET, (f)}

static const struct entry table[] = {
    REG(ID, BD_ID_VALUE_MASK),
    REG(VERSION, BD_VERSION_MINOR_MASK | BD_VERSION_MAJOR_MASK),
    REG(SCRATCH, BD_SCRATCH_VALUE_MASK),
    REG(CTRL, BD_CTRL_BYPASS_MASK | BD_CTRL_FAULT_EN_MASK | BD_CTRL_PRBS_TX_EN_MASK |
                  BD_CTRL_PRBS_RX_EN_MASK | BD_CTRL_RETRY_EN_MASK | BD_CTRL_CREDIT_EN_MASK),
    REG(LANE_CFG, BD_LANE_CFG_MK_PERIOD_LOG2_MASK | BD_LANE_CFG_LOCK_GOOD_MASK |
                      BD_LANE_CFG_LOCK_BAD_MASK),
    REG(INJ_CTRL, BD_INJ_CTRL_EN_MASK | BD_INJ_CTRL_COUNT_MASK | BD_INJ_CTRL_MODE_MASK |
                      BD_INJ_CTRL_LANE_MASK),
    REG(INJ_PERIOD, BD_INJ_PERIOD_VALUE_MASK),
    REG(INJ_SEED, BD_INJ_SEED_VALUE_MASK),
    REG(DEG_WINDOW, BD_DEG_WINDOW_VALUE_MASK),
    REG(DEG_THRESH, BD_DEG_THRESH_SET_MASK | BD_DEG_THRESH_CLR_MASK),
    REG(LLR_ACK, BD_LLR_ACK_FRAMES_MASK | BD_LLR_ACK_TIME_MASK),
    REG(LLR_REPLAY, BD_LLR_REPLAY_TIMEOUT_MASK),
    REG(LLR_NACK, BD_LLR_NACK_RESEND_MASK),
    REG(LLR_REFRESH, BD_LLR_REFRESH_TIME_MASK),
    REG(CBF_DEADLINE, BD_CBF_DEADLINE_TIME_MASK),
    REG(TIME_INCR, BD_TIME_INCR_VALUE_MASK),
    REG(TIME_LOAD0, BD_TIME_LOAD0_VALUE_MASK),
    REG(TIME_LOAD1, BD_TIME_LOAD1_VALUE_MASK),
    REG(TIME_LOAD2, BD_TIME_LOAD2_VALUE_MASK),
    REG(TIME_CMD, BD_TIME_CMD_LOAD_MASK),
    REG(TIME_NOW0, BD_TIME_NOW0_VALUE_MASK),
    REG(TIME_NOW1, BD_TIME_NOW1_VALUE_MASK),
    REG(TIME_NOW2, BD_TIME_NOW2_VALUE_MASK),
    REG(LANE_STATUS, BD_LANE_STATUS_LOCK_MASK | BD_LANE_STATUS_PRBS_LOCK_MASK |
                         BD_LANE_STATUS_ALIGN_MASK | BD_LANE_STATUS_SKEW_ERR_MASK |
                         BD_LANE_STATUS_SKEW_MASK),
    REG(LANE_MAP, BD_LANE_MAP_MAP_MASK),
    REG(LINK_STATUS, BD_LINK_STATUS_LOCAL_FAULT_MASK | BD_LINK_STATUS_REMOTE_FAULT_MASK |
                         BD_LINK_STATUS_DEG_ALARM_MASK | BD_LINK_STATUS_CDC_ERR_MASK),
    REG(IRQ_STATUS, 0x3FFu),
    REG(IRQ_ENABLE, BD_IRQ_ENABLE_LOCK_LOST_MASK | BD_IRQ_ENABLE_ALIGN_CHANGE_MASK |
                        BD_IRQ_ENABLE_LOCAL_FAULT_MASK | BD_IRQ_ENABLE_REMOTE_FAULT_MASK |
                        BD_IRQ_ENABLE_DEG_ALARM_MASK | BD_IRQ_ENABLE_UNCORR_MASK |
                        BD_IRQ_ENABLE_CDC_ERR_MASK | BD_IRQ_ENABLE_SKEW_ERR_MASK |
                        BD_IRQ_ENABLE_CREDIT_OVERFLOW_MASK | BD_IRQ_ENABLE_RETRY_TIMEOUT_MASK),
    REG(IRQ_PENDING, 0x3FFu),
};

/* Look a register up by name; arrays are NAME<index> */
#ifdef __cplusplus
extern "C"
#endif
int csr_header_lookup(const char *name, int *offset, int *reset, int *fields) {
  unsigned i;
  int index;
  char base[32];
  for (i = 0; i < sizeof(table) / sizeof(table[0]); i++) {
    if (strcmp(name, table[i].name) == 0) {
      *offset = (int)table[i].offset;
      *reset = (int)table[i].reset;
      *fields = (int)table[i].fields;
      return 1;
    }
  }
  *reset = 0;
  *fields = 0;
  if (sscanf(name, "CBF_TX_BUF%d", &index) == 1 && index < (int)BD_REG_CBF_TX_BUF_NUM) {
    *offset = (int)BD_REG_CBF_TX_BUF(index);
    *reset = (int)BD_REG_CBF_TX_BUF_RESET;
    *fields = (int)BD_CBF_TX_BUF_UNITS_MASK;
    return 1;
  }
  if (sscanf(name, "CBF_RX_BUF%d", &index) == 1 && index < (int)BD_REG_CBF_RX_BUF_NUM) {
    *offset = (int)BD_REG_CBF_RX_BUF(index);
    *reset = (int)BD_REG_CBF_RX_BUF_RESET;
    *fields = (int)BD_CBF_RX_BUF_UNITS_MASK;
    return 1;
  }
  if (sscanf(name, "TX_STAT%d_%3s", &index, base) == 2 && index < (int)BD_REG_TX_STAT_NUM) {
    *offset = (int)(strcmp(base, "LO") == 0 ? BD_REG_TX_STAT_LO(index) : BD_REG_TX_STAT_HI(index));
    return 1;
  }
  if (sscanf(name, "RX_STAT%d_%3s", &index, base) == 2 && index < (int)BD_REG_RX_STAT_NUM) {
    *offset = (int)(strcmp(base, "LO") == 0 ? BD_REG_RX_STAT_LO(index) : BD_REG_RX_STAT_HI(index));
    return 1;
  }
  if (sscanf(name, "EV_STAT%d_%3s", &index, base) == 2 && index < (int)BD_REG_EV_STAT_NUM) {
    *offset = (int)(strcmp(base, "LO") == 0 ? BD_REG_EV_STAT_LO(index) : BD_REG_EV_STAT_HI(index));
    return 1;
  }
  if (sscanf(name, "RX_CNT%d", &index) == 1 && index < (int)BD_REG_RX_CNT_NUM) {
    *offset = (int)BD_REG_RX_CNT(index);
    return 1;
  }
  return 0;
}

/* Counter indexes and interrupt bits by name, -1 when the header lacks one */
struct index_entry {
  const char *name;
  int value;
};

#define IDX(n) {#n, (int)(n)}

static const struct index_entry indexes[] = {
    IDX(BD_EVS_TX_ABORT),       IDX(BD_EVS_TX_DEBT_PAID),     IDX(BD_EVS_TX_FILLER),
    IDX(BD_EVS_TX_TS_LOST),     IDX(BD_EVS_TX_MSG_SENT),      IDX(BD_EVS_TX_INJ_SYM),
    IDX(BD_EVS_RX_RETRY),       IDX(BD_EVS_RX_MSG_DROP),      IDX(BD_EVS_RX_EMPTY_FRAME),
    IDX(BD_EVS_RX_VERDICT_BAD), IDX(BD_EVS_RX_OVERFLOW),      IDX(BD_EVS_LLR_NACK_SENT),
    IDX(BD_EVS_LLR_NACK_TAKEN), IDX(BD_EVS_LLR_REPLAY),       IDX(BD_EVS_LLR_TIMEOUT),
    IDX(BD_EVS_LLR_DUP),        IDX(BD_EVS_LLR_FUTURE),       IDX(BD_EVS_LLR_INIT),
    IDX(BD_EVS_CBF_DROP),       IDX(BD_EVS_CBF_OVERFLOW),     IDX(BD_EVS_CDC_INSERT),
    IDX(BD_EVS_RX_UNDERSIZE),   IDX(BD_EVS_RX_OVERSIZE),      IDX(BD_RXCNT_MSG_DROP),
    IDX(BD_RXCNT_MK_CW),        IDX(BD_RXCNT_CDC_DELETE),     IDX(BD_STAT_BIN_64),
    IDX(BD_STAT_BIN_1519_MAX),  IDX(BD_STAT_LEN_ERR),
    IDX(BD_IRQ_STATUS_LOCK_LOST_SHIFT),       IDX(BD_IRQ_STATUS_ALIGN_CHANGE_SHIFT),
    IDX(BD_IRQ_STATUS_LOCAL_FAULT_SHIFT),     IDX(BD_IRQ_STATUS_REMOTE_FAULT_SHIFT),
    IDX(BD_IRQ_STATUS_DEG_ALARM_SHIFT),       IDX(BD_IRQ_STATUS_UNCORR_SHIFT),
    IDX(BD_IRQ_STATUS_CDC_ERR_SHIFT),         IDX(BD_IRQ_STATUS_SKEW_ERR_SHIFT),
    IDX(BD_IRQ_STATUS_CREDIT_OVERFLOW_SHIFT), IDX(BD_IRQ_STATUS_RETRY_TIMEOUT_SHIFT),
};

#ifdef __cplusplus
extern "C"
#endif
int csr_header_index(const char *name) {
  unsigned i;
  for (i = 0; i < sizeof(indexes) / sizeof(indexes[0]); i++) {
    if (strcmp(name, indexes[i].name) == 0) return indexes[i].value;
  }
  return -1;
}
