// Register header values for the testbench

#include <cstring>

#include "../../sw/lmc_regs.h"

namespace {

struct HeaderEntry {
  const char* name;
  unsigned    value;
};

const HeaderEntry kEntries[] = {
    {"STATUS", LMC_STATUS},
    {"STATUS_INIT_DONE", LMC_STATUS_INIT_DONE},
    {"STATUS_COMMIT_PENDING", LMC_STATUS_COMMIT_PENDING},
    {"STATUS_SELF_REFRESH", LMC_STATUS_SELF_REFRESH},
    {"STATUS_SPARE_BUSY", LMC_STATUS_SPARE_BUSY},
    {"CTRL", LMC_CTRL},
    {"CTRL_SR_REQ", LMC_CTRL_SR_REQ},
    {"COMMIT", LMC_COMMIT},
    {"CLEAR", LMC_CLEAR},
    {"CLEAR_COUNTERS", LMC_CLEAR_COUNTERS},
    {"CLEAR_LOG_RESET", LMC_CLEAR_LOG_RESET},
    {"MAP_CAPACITY", LMC_MAP_CAPACITY},
    {"MAP_CAPACITY_RESET", LMC_MAP_CAPACITY_RESET},
    {"AGE_CAP", LMC_AGE_CAP},
    {"AGE_CAP_RESET", LMC_AGE_CAP_RESET},
    {"HIT_LIMIT", LMC_HIT_LIMIT},
    {"HIT_LIMIT_RESET", LMC_HIT_LIMIT_RESET},
    {"SCRUB", LMC_SCRUB},
    {"SCRUB_ENABLE", LMC_SCRUB_ENABLE},
    {"SCRUB_INTERVAL", LMC_SCRUB_INTERVAL},
    {"SPARE_INDEX", LMC_SPARE_INDEX},
    {"SPARE_TARGET", LMC_SPARE_TARGET},
    {"SPARE_ROWS", LMC_SPARE_ROWS},
    {"SPARE_CMD", LMC_SPARE_CMD},
    {"SPARE_CMD_COPY", LMC_SPARE_CMD_COPY},
    {"CYCLES", LMC_CYCLES},
    {"SLOTS", LMC_SLOTS},
    {"RD_OCC", LMC_RD_OCC},
    {"WR_OCC", LMC_WR_OCC},
    {"OCC_NOW_SHIFT", LMC_OCC_NOW_SHIFT},
    {"OCC_NOW_WIDTH", LMC_OCC_NOW_WIDTH},
    {"OCC_MAX_SHIFT", LMC_OCC_MAX_SHIFT},
    {"OCC_MAX_WIDTH", LMC_OCC_MAX_WIDTH},
    {"RD_OCC_SUM", LMC_RD_OCC_SUM},
    {"WR_OCC_SUM", LMC_WR_OCC_SUM},
    {"SLOT_DATA0", LMC_SLOT_DATA(0)},
    {"SLOT_DATA1", LMC_SLOT_DATA(1)},
    {"SLOT_DATA2", LMC_SLOT_DATA(2)},
    {"SLOT_DATA3", LMC_SLOT_DATA(3)},
    {"SLOT_DATA4", LMC_SLOT_DATA(4)},
    {"SLOT_DATA5", LMC_SLOT_DATA(5)},
    {"SLOT_DATA6", LMC_SLOT_DATA(6)},
    {"SLOT_DATA7", LMC_SLOT_DATA(7)},
    {"ERR_CE", LMC_ERR_CE},
    {"ERR_UE", LMC_ERR_UE},
    {"ERR_PHY", LMC_ERR_PHY},
    {"ERR_POISON", LMC_ERR_POISON},
    {"ERR_SCRUB_CE", LMC_ERR_SCRUB_CE},
    {"ERR_SCRUB_UE", LMC_ERR_SCRUB_UE},
    {"ERR_DECERR", LMC_ERR_DECERR},
    {"INT_STATUS", LMC_INT_STATUS},
    {"INT_ENABLE", LMC_INT_ENABLE},
    {"INT_CLEAR", LMC_INT_CLEAR},
    {"INT_INIT_DONE", LMC_INT_INIT_DONE},
    {"INT_COMMIT_DONE", LMC_INT_COMMIT_DONE},
    {"INT_SPARE_DONE", LMC_INT_SPARE_DONE},
    {"INT_CE", LMC_INT_CE},
    {"INT_UE", LMC_INT_UE},
    {"INT_PHY_ERR", LMC_INT_PHY_ERR},
    {"INT_LOG_OVERFLOW", LMC_INT_LOG_OVERFLOW},
    {"INT_RETRAIN_DONE", LMC_INT_RETRAIN_DONE},
    {"ERR_LOG_STATUS", LMC_ERR_LOG_STATUS},
};

}  // namespace

// Look up one name, or return -1 so that the caller can fail the test
extern "C" int lmc_header_value(const char* name) {
  for (const HeaderEntry& entry : kEntries) {
    if (std::strcmp(entry.name, name) == 0) {
      return static_cast<int>(entry.value);
    }
  }
  return -1;
}
