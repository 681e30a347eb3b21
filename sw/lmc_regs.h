/* Loimaa-MC register map */

#ifndef LMC_REGS_H
#define LMC_REGS_H

/* Field helpers */
#define LMC_FIELD_MASK(name)       (((1u << name##_WIDTH) - 1u) << name##_SHIFT)
#define LMC_FIELD_GET(name, value) (((value) >> name##_SHIFT) & ((1u << name##_WIDTH) - 1u))
#define LMC_FIELD_SET(name, value) ((((unsigned)(value)) & ((1u << name##_WIDTH) - 1u)) << name##_SHIFT)

/* Build sizes */
#define LMC_PARAMS                        0x000u
#define LMC_PARAMS_LAYERS_MAX_SHIFT       0
#define LMC_PARAMS_LAYERS_MAX_WIDTH       8
#define LMC_PARAMS_BANKS_PER_LAYER_SHIFT  8
#define LMC_PARAMS_BANKS_PER_LAYER_WIDTH  8
#define LMC_PARAMS_SPARE_ENTRIES_SHIFT    16
#define LMC_PARAMS_SPARE_ENTRIES_WIDTH    8

#define LMC_QUEUES                        0x004u
#define LMC_QUEUES_RD_ENTRIES_SHIFT       0
#define LMC_QUEUES_RD_ENTRIES_WIDTH       8
#define LMC_QUEUES_WR_ENTRIES_SHIFT       8
#define LMC_QUEUES_WR_ENTRIES_WIDTH       8

/* Controller state */
#define LMC_STATUS                        0x008u
#define LMC_STATUS_INIT_BUSY              (1u << 0)
#define LMC_STATUS_INIT_DONE              (1u << 1)
#define LMC_STATUS_COMMIT_PENDING         (1u << 2)
#define LMC_STATUS_SWITCH_BUSY            (1u << 3)
#define LMC_STATUS_TIMING_SEL             (1u << 4)
#define LMC_STATUS_HALF_RATE              (1u << 5)
#define LMC_STATUS_POWER_DOWN             (1u << 6)
#define LMC_STATUS_SELF_REFRESH           (1u << 7)
#define LMC_STATUS_TRAINING               (1u << 8)
#define LMC_STATUS_SPARE_BUSY             (1u << 9)

#define LMC_CTRL                          0x00Cu
#define LMC_CTRL_SR_REQ                   (1u << 0)

/* Commands */
#define LMC_INIT                          0x010u
#define LMC_INIT_START                    (1u << 0)

#define LMC_COMMIT                        0x014u
#define LMC_COMMIT_GO                     (1u << 0)

#define LMC_CLEAR                         0x018u
#define LMC_CLEAR_COUNTERS                (1u << 0)
#define LMC_CLEAR_LOG_POP                 (1u << 1)
#define LMC_CLEAR_LOG_RESET               (1u << 2)

/* Boot configuration, locked by LMC_INIT_START */
#define LMC_BOOT                          0x020u
#define LMC_BOOT_LAYERS_LOG2_SHIFT        0
#define LMC_BOOT_LAYERS_LOG2_WIDTH        2
#define LMC_BOOT_MERGED                   (1u << 4)

/* Refresh debt, 5-bit two's complement per layer */
#define LMC_REF_DEBT0                     0x030u
#define LMC_REF_DEBT1                     0x034u
#define LMC_REF_DEBT(layer)               (0x030u + 4u * ((layer) / 4u))
#define LMC_REF_DEBT_SHIFT(layer)         (8u * ((layer) % 4u))
#define LMC_REF_DEBT_WIDTH                5

/* Address map: 6-bit selects of block address bits */
#define LMC_MAP_SEL_WIDTH                 6
#define LMC_MAP_SEL_ZERO                  63u
#define LMC_MAP_SEL_SHIFT(index)          (8u * ((index) % 4u))

#define LMC_MAP_CAPACITY                  0x040u
#define LMC_MAP_CAPACITY_LOG2_SHIFT       0
#define LMC_MAP_CAPACITY_LOG2_WIDTH       6
#define LMC_MAP_CAPACITY_RESET            0x0000001Du

#define LMC_MAP_LAYER                     0x044u
#define LMC_MAP_LAYER_RESET               0x00020100u

#define LMC_MAP_BANK                      0x048u
#define LMC_MAP_BANK_BG0_SHIFT            0
#define LMC_MAP_BANK_BG1_SHIFT            8
#define LMC_MAP_BANK_BA0_SHIFT            16
#define LMC_MAP_BANK_BA1_SHIFT            24
#define LMC_MAP_BANK_RESET                0x06050403u

#define LMC_MAP_COL0                      0x04Cu
#define LMC_MAP_COL0_RESET                0x0A090807u
#define LMC_MAP_COL1                      0x050u
#define LMC_MAP_COL1_RESET                0x00000C0Bu
#define LMC_MAP_COL(bit)                  (0x04Cu + 4u * ((bit) / 4u))

#define LMC_MAP_ROW0                      0x054u
#define LMC_MAP_ROW0_RESET                0x100F0E0Du
#define LMC_MAP_ROW1                      0x058u
#define LMC_MAP_ROW1_RESET                0x14131211u
#define LMC_MAP_ROW2                      0x05Cu
#define LMC_MAP_ROW2_RESET                0x18171615u
#define LMC_MAP_ROW3                      0x060u
#define LMC_MAP_ROW3_RESET                0x1C1B1A19u
#define LMC_MAP_ROW(bit)                  (0x054u + 4u * ((bit) / 4u))

/* Scheduler and page policy */
#define LMC_SCHED                         0x080u
#define LMC_SCHED_IN_ORDER                (1u << 0)
#define LMC_SCHED_WR_HIGH_MARK_SHIFT      8
#define LMC_SCHED_WR_HIGH_MARK_WIDTH      7
#define LMC_SCHED_WR_LOW_MARK_SHIFT       16
#define LMC_SCHED_WR_LOW_MARK_WIDTH       7
#define LMC_SCHED_SWITCH_AFTER_SHIFT      24
#define LMC_SCHED_SWITCH_AFTER_WIDTH      4
#define LMC_SCHED_QOS_THRESHOLD_SHIFT     28
#define LMC_SCHED_QOS_THRESHOLD_WIDTH     4
#define LMC_SCHED_RESET                   0x84103000u

#define LMC_AGE_CAP                       0x084u
#define LMC_AGE_CAP_SHIFT                 0
#define LMC_AGE_CAP_WIDTH                 12
#define LMC_AGE_CAP_RESET                 0x00000148u

#define LMC_PAGE                          0x088u
#define LMC_PAGE_IDLE_SHIFT               0
#define LMC_PAGE_IDLE_WIDTH               8
#define LMC_PAGE_RESET                    0x00000010u

#define LMC_HIT_LIMIT                     0x08Cu
#define LMC_HIT_LIMIT_SHIFT               0
#define LMC_HIT_LIMIT_WIDTH               6
#define LMC_HIT_LIMIT_RESET               0x00000002u

/* Refresh and power states */
#define LMC_REFRESH                       0x0A0u
#define LMC_REFRESH_ENABLE                (1u << 0)
#define LMC_REFRESH_ALL_BANK              (1u << 1)
#define LMC_REFRESH_RESET                 0x00000001u

#define LMC_POWER                         0x0A4u
#define LMC_POWER_PD_ENABLE               (1u << 0)
#define LMC_POWER_SR_ENABLE               (1u << 1)
#define LMC_POWER_PD_IDLE_SHIFT           16
#define LMC_POWER_PD_IDLE_WIDTH           10
#define LMC_POWER_RESET                   0x00200000u

#define LMC_SR_IDLE                       0x0A8u
#define LMC_SR_IDLE_SHIFT                 0
#define LMC_SR_IDLE_WIDTH                 16
#define LMC_SR_IDLE_RESET                 0x00001000u

/* Patrol scrub */
#define LMC_SCRUB                         0x0B0u
#define LMC_SCRUB_ENABLE                  (1u << 0)

#define LMC_SCRUB_INTERVAL                0x0B4u
#define LMC_SCRUB_INTERVAL_SHIFT          0
#define LMC_SCRUB_INTERVAL_WIDTH          20
#define LMC_SCRUB_INTERVAL_RESET          0x00004000u

/* Timing-set select */
#define LMC_TIMING_SEL                    0x0C0u
#define LMC_TIMING_SEL_SEL                (1u << 0)

/* Timing sets: set n at 0x100 + 0x40 n */
#define LMC_TS_BASE(set)                  (0x100u + 0x40u * (set))

#define LMC_TS_ROW(set)                   (LMC_TS_BASE(set) + 0x00u)
#define LMC_TS_ROW_T_RCD_SHIFT            0
#define LMC_TS_ROW_T_RCD_WIDTH            8
#define LMC_TS_ROW_T_RP_SHIFT             8
#define LMC_TS_ROW_T_RP_WIDTH             8
#define LMC_TS_ROW_T_RAS_SHIFT            16
#define LMC_TS_ROW_T_RAS_WIDTH            8
#define LMC_TS_ROW_T_RC_SHIFT             24
#define LMC_TS_ROW_T_RC_WIDTH             8

#define LMC_TS_ACT(set)                   (LMC_TS_BASE(set) + 0x04u)
#define LMC_TS_ACT_T_RRD_S_SHIFT          0
#define LMC_TS_ACT_T_RRD_S_WIDTH          8
#define LMC_TS_ACT_T_RRD_L_SHIFT          8
#define LMC_TS_ACT_T_RRD_L_WIDTH          8
#define LMC_TS_ACT_T_FAW_SHIFT            16
#define LMC_TS_ACT_T_FAW_WIDTH            8

#define LMC_TS_COL(set)                   (LMC_TS_BASE(set) + 0x08u)
#define LMC_TS_COL_T_CCD_S_SHIFT          0
#define LMC_TS_COL_T_CCD_S_WIDTH          8
#define LMC_TS_COL_T_CCD_L_SHIFT          8
#define LMC_TS_COL_T_CCD_L_WIDTH          8
#define LMC_TS_COL_T_RTP_SHIFT            16
#define LMC_TS_COL_T_RTP_WIDTH            8
#define LMC_TS_COL_T_WR_SHIFT             24
#define LMC_TS_COL_T_WR_WIDTH             8

#define LMC_TS_TURN(set)                  (LMC_TS_BASE(set) + 0x0Cu)
#define LMC_TS_TURN_T_WTR_S_SHIFT         0
#define LMC_TS_TURN_T_WTR_S_WIDTH         8
#define LMC_TS_TURN_T_WTR_L_SHIFT         8
#define LMC_TS_TURN_T_WTR_L_WIDTH         8
#define LMC_TS_TURN_GAP_RW_SHIFT          16
#define LMC_TS_TURN_GAP_RW_WIDTH          4
#define LMC_TS_TURN_GAP_WR_SHIFT          24
#define LMC_TS_TURN_GAP_WR_WIDTH          4

#define LMC_TS_LAT(set)                   (LMC_TS_BASE(set) + 0x10u)
#define LMC_TS_LAT_RL_SHIFT               0
#define LMC_TS_LAT_RL_WIDTH               6
#define LMC_TS_LAT_WL_SHIFT               8
#define LMC_TS_LAT_WL_WIDTH               6
#define LMC_TS_LAT_RL_MIN                 2u  /* smaller values end with PSLVERR */
#define LMC_TS_LAT_WL_MIN                 4u
#define LMC_TS_LAT_HALF_RATE              (1u << 16)

#define LMC_TS_REFI(set)                  (LMC_TS_BASE(set) + 0x14u)
#define LMC_TS_REFI_T_REFI_SHIFT          0
#define LMC_TS_REFI_T_REFI_WIDTH          16

#define LMC_TS_RFC(set)                   (LMC_TS_BASE(set) + 0x18u)
#define LMC_TS_RFC_T_RFCPB_SHIFT          0
#define LMC_TS_RFC_T_RFCPB_WIDTH          10
#define LMC_TS_RFC_T_RFCAB_SHIFT          16
#define LMC_TS_RFC_T_RFCAB_WIDTH          10

#define LMC_TS_PWR(set)                   (LMC_TS_BASE(set) + 0x1Cu)
#define LMC_TS_PWR_T_XP_SHIFT             0
#define LMC_TS_PWR_T_XP_WIDTH             8
#define LMC_TS_PWR_T_CKE_SHIFT            8
#define LMC_TS_PWR_T_CKE_WIDTH            8
#define LMC_TS_PWR_T_MRD_SHIFT            16
#define LMC_TS_PWR_T_MRD_WIDTH            8

#define LMC_TS_SREF(set)                  (LMC_TS_BASE(set) + 0x20u)
#define LMC_TS_SREF_T_XS_SHIFT            0
#define LMC_TS_SREF_T_XS_WIDTH            10
#define LMC_TS_SREF_T_CKESR_SHIFT         16
#define LMC_TS_SREF_T_CKESR_WIDTH         10

/* Timing set reset values */
#define LMC_TS0_ROW_RESET                 0x100B0505u
#define LMC_TS0_ACT_RESET                 0x000A0202u
#define LMC_TS0_COL_RESET                 0x05030201u
#define LMC_TS0_TURN_RESET                0x02020301u
#define LMC_TS0_LAT_RESET                 0x0000060Cu
#define LMC_TS0_REFI_RESET                0x00000514u
#define LMC_TS0_RFC_RESET                 0x0057002Cu
#define LMC_TS0_PWR_RESET                 0x00030303u
#define LMC_TS0_SREF_RESET                0x0005005Au

#define LMC_TS1_ROW_RESET                 0x120C0606u
#define LMC_TS1_ACT_RESET                 0x000C0302u
#define LMC_TS1_COL_RESET                 0x06030202u
#define LMC_TS1_TURN_RESET                0x02020301u
#define LMC_TS1_LAT_RESET                 0x0001070Eu
#define LMC_TS1_REFI_RESET                0x00000514u
#define LMC_TS1_RFC_RESET                 0x0057002Cu
#define LMC_TS1_PWR_RESET                 0x00030303u
#define LMC_TS1_SREF_RESET                0x0005005Au

/* Mode-register tables: entry i of set n */
#define LMC_MR_ENTRIES                    8u
#define LMC_MR(set, index)                (0x200u + 0x20u * (set) + 4u * (index))
#define LMC_MR_DATA_SHIFT                 0
#define LMC_MR_DATA_WIDTH                 8
#define LMC_MR_ADDR_SHIFT                 8
#define LMC_MR_ADDR_WIDTH                 8
#define LMC_MR_ENABLE                     (1u << 16)

/* Sparing table access */
#define LMC_SPARE_INDEX                   0x300u
#define LMC_SPARE_INDEX_SHIFT             0
#define LMC_SPARE_INDEX_WIDTH             5

#define LMC_SPARE_TARGET                  0x304u
#define LMC_SPARE_READ_TARGET             0x310u
#define LMC_SPARE_TARGET_LAYER_SHIFT      0
#define LMC_SPARE_TARGET_LAYER_WIDTH      3
#define LMC_SPARE_TARGET_BANK_SHIFT       4
#define LMC_SPARE_TARGET_BANK_WIDTH       4
#define LMC_SPARE_TARGET_VALID            (1u << 31)

#define LMC_SPARE_ROWS                    0x308u
#define LMC_SPARE_READ_ROWS               0x314u
#define LMC_SPARE_ROWS_ROW_SHIFT          0
#define LMC_SPARE_ROWS_ROW_WIDTH          16
#define LMC_SPARE_ROWS_SPARE_ROW_SHIFT    16
#define LMC_SPARE_ROWS_SPARE_ROW_WIDTH    16

#define LMC_SPARE_CMD                     0x30Cu
#define LMC_SPARE_CMD_WRITE               (1u << 0)
#define LMC_SPARE_CMD_COPY                (1u << 1)

/* Performance counters */
#define LMC_CYCLES                        0x400u
#define LMC_SLOTS                         0x404u
#define LMC_RD_OCC                        0x408u
#define LMC_WR_OCC                        0x40Cu
#define LMC_OCC_NOW_SHIFT                 0
#define LMC_OCC_NOW_WIDTH                 7
#define LMC_OCC_MAX_SHIFT                 16
#define LMC_OCC_MAX_WIDTH                 7
#define LMC_RD_OCC_SUM                    0x410u
#define LMC_WR_OCC_SUM                    0x414u
#define LMC_SLOT_DATA(layer)              (0x440u + 4u * (layer))

/* Error counters */
#define LMC_ERR_CE                        0x480u
#define LMC_ERR_UE                        0x484u
#define LMC_ERR_PHY                       0x488u
#define LMC_ERR_POISON                    0x48Cu
#define LMC_ERR_SCRUB_CE                  0x490u
#define LMC_ERR_SCRUB_UE                  0x494u
#define LMC_ERR_DECERR                    0x498u

/* Interrupts */
#define LMC_INT_STATUS                    0x500u
#define LMC_INT_ENABLE                    0x504u
#define LMC_INT_CLEAR                     0x508u
#define LMC_INT_INIT_DONE                 (1u << 0)
#define LMC_INT_COMMIT_DONE               (1u << 1)
#define LMC_INT_SPARE_DONE                (1u << 2)
#define LMC_INT_CE                        (1u << 3)
#define LMC_INT_UE                        (1u << 4)
#define LMC_INT_PHY_ERR                   (1u << 5)
#define LMC_INT_LOG_OVERFLOW              (1u << 6)
#define LMC_INT_RETRAIN_DONE              (1u << 7)

/* Error log head */
#define LMC_ERR_LOG_ENTRIES               8u

#define LMC_ERR_LOG_STATUS                0x600u
#define LMC_ERR_LOG_STATUS_COUNT_SHIFT    0
#define LMC_ERR_LOG_STATUS_COUNT_WIDTH    4
#define LMC_ERR_LOG_STATUS_OVERFLOW       (1u << 8)

#define LMC_ERR_LOG_INFO                  0x604u
#define LMC_ERR_LOG_INFO_KIND_SHIFT       0
#define LMC_ERR_LOG_INFO_KIND_WIDTH       3
#define LMC_ERR_LOG_INFO_WORDS_SHIFT      8
#define LMC_ERR_LOG_INFO_WORDS_WIDTH      8
#define LMC_ERR_KIND_CE                   1u
#define LMC_ERR_KIND_UE                   2u
#define LMC_ERR_KIND_PHY                  3u
#define LMC_ERR_KIND_POISON               4u
#define LMC_ERR_KIND_SCRUB_CE             5u
#define LMC_ERR_KIND_SCRUB_UE             6u

#define LMC_ERR_LOG_ADDR                  0x608u
#define LMC_ERR_LOG_ADDR_LAYER_SHIFT      0
#define LMC_ERR_LOG_ADDR_LAYER_WIDTH      3
#define LMC_ERR_LOG_ADDR_BANK_SHIFT       4
#define LMC_ERR_LOG_ADDR_BANK_WIDTH       4
#define LMC_ERR_LOG_ADDR_COL_SHIFT        8
#define LMC_ERR_LOG_ADDR_COL_WIDTH        6

#define LMC_ERR_LOG_ROW                   0x60Cu
#define LMC_ERR_LOG_ROW_SHIFT             0
#define LMC_ERR_LOG_ROW_WIDTH             16

#endif
