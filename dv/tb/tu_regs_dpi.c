#include <string.h>

#include "tu_regs.h"

struct tu_reg_name {
  const char *name;
  unsigned value;
};

static const struct tu_reg_name tu_reg_names[] = {
    {"ID", TU_REG_ID},
    {"SIZE0", TU_REG_SIZE0},
    {"SIZE1", TU_REG_SIZE1},
    {"CONTROL", TU_REG_CONTROL},
    {"OVERHEAD", TU_REG_OVERHEAD},
    {"STATUS", TU_REG_STATUS},
    {"ERROR", TU_REG_ERROR},
    {"TABLE_INDEX", TU_REG_TABLE_INDEX},
    {"TABLE_CMD", TU_REG_TABLE_CMD},
    {"TABLE_STATUS", TU_REG_TABLE_STATUS},
    {"TABLE_DATA0", TU_REG_TABLE_DATA0},
    {"TABLE_DATA1", TU_REG_TABLE_DATA1},
    {"TABLE_DATA2", TU_REG_TABLE_DATA2},
    {"TABLE_DATA3", TU_REG_TABLE_DATA3},
    {"ID_VALUE", TU_ID_VALUE},
    {"CONTROL_ENQUEUE_ENABLE", TU_CONTROL_ENQUEUE_ENABLE},
    {"CONTROL_DEQUEUE_ENABLE", TU_CONTROL_DEQUEUE_ENABLE},
    {"STATUS_INIT_DONE", TU_STATUS_INIT_DONE},
    {"TABLE_CMD_WRITE", TU_TABLE_CMD_WRITE},
    {"TABLE_STATUS_BUSY", TU_TABLE_STATUS_BUSY},
    {"TABLE_STATUS_DONE", TU_TABLE_STATUS_DONE},
    {"TABLE_STATUS_RESULT_SHIFT", TU_TABLE_STATUS_RESULT_SHIFT},
    {"TABLE_STATUS_RESULT_MASK", TU_TABLE_STATUS_RESULT_MASK},
};

/* Verilator builds this file as C++. Unknown names return -1, which the testbench reports. */
#ifdef __cplusplus
extern "C"
#endif
    long long tu_regs_value(const char *name) {
  for (unsigned i = 0; i < sizeof(tu_reg_names) / sizeof(tu_reg_names[0]); i++) {
    if (strcmp(name, tu_reg_names[i].name) == 0) return tu_reg_names[i].value;
  }
  return -1;
}
