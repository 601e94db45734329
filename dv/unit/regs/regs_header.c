#include <stdint.h>
#include <string.h>

#include "../../../sw/ptd_regs.h"

/* header constants by name, for comparison with the package */
static const struct {
  const char *name;
  uint32_t value;
} header_values[] = {
    {"REG_ID", PTD_REG_ID},
    {"REG_VERSION", PTD_REG_VERSION},
    {"REG_CTRL", PTD_REG_CTRL},
    {"REG_WATCHDOG", PTD_REG_WATCHDOG},
    {"REG_NAK_TIMEOUT", PTD_REG_NAK_TIMEOUT},
    {"REG_REPLAY_TIMEOUT", PTD_REG_REPLAY_TIMEOUT},
    {"REG_MAX_SEGMENT", PTD_REG_MAX_SEGMENT},
    {"REG_STATUS", PTD_REG_STATUS},
    {"REG_TX_LANES", PTD_REG_TX_LANES},
    {"REG_RX_LANES", PTD_REG_RX_LANES},
    {"REG_ERR_STATUS", PTD_REG_ERR_STATUS},
    {"REG_INT_ENABLE", PTD_REG_INT_ENABLE},
    {"REG_COUNT_BASE", PTD_REG_COUNT_BASE},
    {"REG_COUNT_LAST", PTD_REG_COUNT(PTD_NUM_COUNTERS - 1u)},
    {"ID_VALUE", PTD_ID_VALUE},
    {"VERSION_VALUE", PTD_VERSION_VALUE},
    {"VERSION_BUILD_MASK", PTD_VERSION_BUILD_MASK},
    {"CTRL_RESET", PTD_CTRL_RESET},
    {"CTRL_RETRAIN_MASK", PTD_CTRL_RETRAIN_MASK},
    {"WATCHDOG_DEFAULT", PTD_WATCHDOG_RESET},
    {"NAK_TIMEOUT_DEFAULT", PTD_NAK_TIMEOUT_RESET},
    {"REPLAY_TIMEOUT_DEFAULT", PTD_REPLAY_TIMEOUT_RESET},
    {"MAX_SEG_BEATS", PTD_MAX_SEGMENT_MAX},
    {"STATUS_ATTEMPT_MASK", PTD_STATUS_ATTEMPT_MASK},
    {"LANES_MASK", PTD_LANES_MASK},
    {"LINK_ACTIVE", PTD_LINK_ACTIVE},
    {"LINK_FAILED", PTD_LINK_FAILED},
    {"ERR_LOSS", PTD_ERR_LOSS},
    {"ERR_LINK_FAILED", PTD_ERR_LINK_FAILED},
    {"ERR_UNCORRECTABLE", PTD_ERR_UNCORRECTABLE},
    {"ERR_CRC", PTD_ERR_CRC},
    {"ERR_TMR", PTD_ERR_TMR},
    {"ERR_SIDEBAND", PTD_ERR_SIDEBAND},
    {"ERR_KEEP", PTD_ERR_KEEP},
    {"ERR_LINK_UP", PTD_ERR_LINK_UP},
    {"ERR_RETRAIN", PTD_ERR_RETRAIN},
    {"ERR_CORRECTED", PTD_ERR_CORRECTED},
    {"ERR_UPSET", PTD_ERR_UPSET},
    {"NUM_ERR", PTD_NUM_ERR},
    {"ERR_MASK", PTD_ERR_MASK},
    {"CNT_CRC_ERROR", PTD_CNT_CRC_ERROR},
    {"CNT_NAK_SENT", PTD_CNT_NAK_SENT},
    {"CNT_NAK_RECEIVED", PTD_CNT_NAK_RECEIVED},
    {"CNT_REPLAY", PTD_CNT_REPLAY},
    {"CNT_RETRAIN", PTD_CNT_RETRAIN},
    {"CNT_LANE_REPAIR", PTD_CNT_LANE_REPAIR},
    {"CNT_SCRUB_CORRECT", PTD_CNT_SCRUB_CORRECT},
    {"CNT_UNCORRECTABLE", PTD_CNT_UNCORRECTABLE},
    {"CNT_TMR_MISMATCH0", PTD_CNT_TMR_MISMATCH0},
    {"CNT_TMR_MISMATCH1", PTD_CNT_TMR_MISMATCH1},
    {"CNT_TMR_MISMATCH2", PTD_CNT_TMR_MISMATCH2},
    {"CNT_SB_ERROR", PTD_CNT_SB_ERROR},
    {"CNT_LOSS_VC0", PTD_CNT_LOSS_VC0},
    {"CNT_LOSS_VC1", PTD_CNT_LOSS_VC1},
    {"CNT_LOSS_VC2", PTD_CNT_LOSS_VC2},
    {"CNT_LOSS_VC3", PTD_CNT_LOSS_VC3},
    {"CNT_REPLAY_CORRECT", PTD_CNT_REPLAY_CORRECT},
    {"CNT_TRAIN_ATTEMPT", PTD_CNT_TRAIN_ATTEMPT},
    {"CNT_FLIT_SENT", PTD_CNT_FLIT_SENT},
    {"CNT_FLIT_RECEIVED", PTD_CNT_FLIT_RECEIVED},
    {"CNT_BUFFER_CORRECT", PTD_CNT_BUFFER_CORRECT},
    {"CNT_UPSET", PTD_CNT_UPSET},
    {"NUM_COUNTERS", PTD_NUM_COUNTERS},
};

/* returns 1 and the value when the header defines the name */
int ptd_header_value(const char *name, unsigned int *value) {
  for (size_t i = 0; i < sizeof(header_values) / sizeof(header_values[0]); i++) {
    if (strcmp(header_values[i].name, name) == 0) {
      *value = header_values[i].value;
      return 1;
    }
  }
  return 0;
}

int ptd_header_count(void) { return (int)(sizeof(header_values) / sizeof(header_values[0])); }
