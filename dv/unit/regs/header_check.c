/* Register header check against the register map */

#include <stdio.h>

#include "../../../sw/lmc_regs.h"

static int failures;

static void check(const char *name, unsigned actual, unsigned expected)
{
    if (actual != expected) {
        printf("header check: %s is 0x%08x, expected 0x%08x\n", name, actual, expected);
        failures++;
    }
}

#define CHECK(expr, expected) check(#expr, (unsigned)(expr), (unsigned)(expected))

#ifdef __cplusplus
extern "C"
#endif
int lmc_header_check(void)
{
    failures = 0;

    /* Offsets */
    CHECK(LMC_STATUS, 0x008);
    CHECK(LMC_CLEAR, 0x018);
    CHECK(LMC_BOOT, 0x020);
    CHECK(LMC_REF_DEBT(5), 0x034);
    CHECK(LMC_MAP_CAPACITY, 0x040);
    CHECK(LMC_MAP_ROW(15), 0x060);
    CHECK(LMC_MAP_COL(5), 0x050);
    CHECK(LMC_HIT_LIMIT, 0x08C);
    CHECK(LMC_SCRUB_INTERVAL, 0x0B4);
    CHECK(LMC_TIMING_SEL, 0x0C0);
    CHECK(LMC_TS_SREF(0), 0x120);
    CHECK(LMC_TS_LAT(1), 0x150);
    CHECK(LMC_TS_SREF(1), 0x160);
    CHECK(LMC_MR(1, 7), 0x23C);
    CHECK(LMC_SPARE_CMD, 0x30C);
    CHECK(LMC_SPARE_READ_ROWS, 0x314);
    CHECK(LMC_WR_OCC_SUM, 0x414);
    CHECK(LMC_SLOT_DATA(7), 0x45C);
    CHECK(LMC_ERR_DECERR, 0x498);
    CHECK(LMC_INT_CLEAR, 0x508);
    CHECK(LMC_ERR_LOG_ROW, 0x60C);

    /* Field masks */
    CHECK(LMC_STATUS_SPARE_BUSY, 0x200);
    CHECK(LMC_FIELD_MASK(LMC_BOOT_LAYERS_LOG2), 0x3);
    CHECK(LMC_BOOT_MERGED, 0x10);
    CHECK(LMC_REF_DEBT_SHIFT(7), 24);
    CHECK(LMC_FIELD_MASK(LMC_SCHED_WR_HIGH_MARK), 0x00007F00);
    CHECK(LMC_FIELD_MASK(LMC_SCHED_QOS_THRESHOLD), 0xF0000000);
    CHECK(LMC_FIELD_MASK(LMC_AGE_CAP), 0x00000FFF);
    CHECK(LMC_FIELD_MASK(LMC_HIT_LIMIT), 0x0000003F);
    CHECK(LMC_FIELD_MASK(LMC_POWER_PD_IDLE), 0x03FF0000);
    CHECK(LMC_FIELD_MASK(LMC_TS_TURN_GAP_WR), 0x0F000000);
    CHECK(LMC_FIELD_MASK(LMC_TS_SREF_T_CKESR), 0x03FF0000);
    CHECK(LMC_TS_LAT_HALF_RATE, 0x00010000);
    CHECK(LMC_MR_ENABLE, 0x00010000);
    CHECK(LMC_SPARE_TARGET_VALID, 0x80000000);
    CHECK(LMC_FIELD_MASK(LMC_SPARE_TARGET_BANK), 0x000000F0);
    CHECK(LMC_FIELD_MASK(LMC_OCC_MAX), 0x007F0000);
    CHECK(LMC_INT_RETRAIN_DONE, 0x80);
    CHECK(LMC_ERR_LOG_STATUS_OVERFLOW, 0x100);
    CHECK(LMC_FIELD_MASK(LMC_ERR_LOG_ADDR_COL), 0x00003F00);
    CHECK(LMC_FIELD_MASK(LMC_ERR_LOG_INFO_WORDS), 0x0000FF00);

    /* Reset values */
    CHECK(LMC_SCHED_RESET, 0x84103000);
    CHECK(LMC_AGE_CAP_RESET, 328);
    CHECK(LMC_HIT_LIMIT_RESET, 2);
    CHECK(LMC_MAP_BANK_RESET, 0x06050403);
    CHECK(LMC_TS0_ROW_RESET, 0x100B0505);
    CHECK(LMC_TS1_LAT_RESET, 0x0001070E);
    CHECK(LMC_TS0_RFC_RESET, 0x0057002C);

    printf("header check: %d failures\n", failures);
    return failures;
}
