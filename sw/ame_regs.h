/* Arberth-ME register map, command codes and reason codes */

#ifndef AME_REGS_H
#define AME_REGS_H

#include <stdint.h>

/* Register byte addresses */
#define AME_REG_ID              0x000u
#define AME_REG_FEATURES        0x004u
#define AME_REG_STATUS          0x008u
#define AME_REG_PORT_ENABLE     0x010u
#define AME_REG_SILENCE_LO      0x014u
#define AME_REG_SILENCE_HI      0x018u
#define AME_REG_FUTURE_LO       0x01cu
#define AME_REG_FUTURE_HI       0x020u
#define AME_REG_TICK_LO         0x024u
#define AME_REG_TICK_HI         0x028u
#define AME_REG_HIGH_WATER      0x02cu
#define AME_REG_STALL_BOUND     0x030u
#define AME_REG_SNAPSHOT_DEPTH  0x034u
#define AME_REG_SESSION_CFG(s)  (0x040u + 4u * (uint32_t)(s))
#define AME_REG_CMD_ARG_LO      0x060u
#define AME_REG_CMD_ARG_HI      0x064u
#define AME_REG_CMD             0x068u
#define AME_REG_CMD_LEVEL       0x06cu
#define AME_REG_RELEASED_LO     0x080u
#define AME_REG_RELEASED_HI     0x084u
#define AME_REG_SESSION_REJECTS 0x088u
#define AME_REG_DROP_COUNT(p)   (0x100u + 4u * (uint32_t)(p))
#define AME_REG_EGRESS_DROP(p)  (0x120u + 4u * (uint32_t)(p))

/* Sizes */
#define AME_NUM_PORTS  8u
#define AME_NUM_INSTR  64u
#define AME_CMD_DEPTH  8u

/* ID */
#define AME_ID_VALUE 0x414d4531u

/* FEATURES */
#define AME_FEATURES_AUCTION  (1u << 0)
#define AME_FEATURES_ICEBERG  (1u << 1)
#define AME_FEATURES_STP      (1u << 2)
#define AME_FEATURES_SNAPSHOT (1u << 3)

/* STATUS */
#define AME_STATUS_INIT_DONE      (1u << 0)
#define AME_STATUS_JOURNAL_STALL  (1u << 1)
#define AME_STATUS_PORT_LIVE_SHIFT 8
#define AME_STATUS_PORT_LIVE_MASK  (0xffu << AME_STATUS_PORT_LIVE_SHIFT)
#define AME_STATUS_PORT_DEAD_SHIFT 16
#define AME_STATUS_PORT_DEAD_MASK  (0xffu << AME_STATUS_PORT_DEAD_SHIFT)

/* PORT_ENABLE, HIGH_WATER, SNAPSHOT_DEPTH */
#define AME_PORT_ENABLE_MASK     0xffu
#define AME_HIGH_WATER_MASK      0xffu
#define AME_HIGH_WATER_RESET     224u
/* SNAPSHOT_DEPTH reads 0 and ignores writes without AME_FEATURES_SNAPSHOT */
#define AME_SNAPSHOT_DEPTH_MASK  0xffu

/* TICK_INTERVAL, a non-zero value below the minimum runs at the minimum */
#define AME_TICK_INTERVAL_MIN    1024u

/* SESSION_CFG */
#define AME_CFG_STP_GROUP_SHIFT       0
#define AME_CFG_STP_GROUP_MASK        (0xffu << AME_CFG_STP_GROUP_SHIFT)
#define AME_CFG_STP_ACTION_SHIFT      8
#define AME_CFG_STP_ACTION_MASK       (0x3u << AME_CFG_STP_ACTION_SHIFT)
#define AME_CFG_CANCEL_ON_DISCONNECT  (1u << 10)
#define AME_CFG_THROTTLE_SHIFT_SHIFT  11
#define AME_CFG_THROTTLE_SHIFT_MASK   (0x1fu << AME_CFG_THROTTLE_SHIFT_SHIFT)
#define AME_CFG_THROTTLE_LIMIT_SHIFT  16
#define AME_CFG_THROTTLE_LIMIT_MASK   (0xffffu << AME_CFG_THROTTLE_LIMIT_SHIFT)

#define AME_STP_CANCEL_RESTING   0u
#define AME_STP_CANCEL_AGGRESSOR 1u
#define AME_STP_CANCEL_BOTH      2u

/* CMD */
#define AME_CMD_CODE_SHIFT       0
#define AME_CMD_CODE_MASK        (0xffu << AME_CMD_CODE_SHIFT)
#define AME_CMD_INSTRUMENT_SHIFT 8
#define AME_CMD_INSTRUMENT_MASK  (0xffu << AME_CMD_INSTRUMENT_SHIFT)
#define AME_CMD_SESSION_SHIFT    16
#define AME_CMD_SESSION_MASK     (0xffu << AME_CMD_SESSION_SHIFT)

#define AME_CMD_WORD(code, instrument, session)                            \
  ((((uint32_t)(code) << AME_CMD_CODE_SHIFT) & AME_CMD_CODE_MASK) |         \
   (((uint32_t)(instrument) << AME_CMD_INSTRUMENT_SHIFT) &                  \
    AME_CMD_INSTRUMENT_MASK) |                                              \
   (((uint32_t)(session) << AME_CMD_SESSION_SHIFT) & AME_CMD_SESSION_MASK))

/* Event codes, as seen in the journal and in session reports */
#define AME_EV_TICK          0x01u
#define AME_EV_PORT_UP       0x02u
#define AME_EV_PORT_DOWN     0x03u
#define AME_EV_PORT_DEAD     0x04u
#define AME_EV_SLOW_CONSUMER 0x05u
#define AME_EV_JOURNAL_STALL 0x06u

/* Command codes, the only codes a CMD write takes */
#define AME_CMD_INSTR_STATE    0x10u
#define AME_CMD_SET_TICK       0x11u
#define AME_CMD_SET_BANDS      0x12u
#define AME_CMD_SET_LIMITS     0x13u
#define AME_CMD_SET_REF_PRICE  0x14u
#define AME_CMD_RECENTER       0x15u
#define AME_CMD_KILL_INSTR     0x16u
#define AME_CMD_KILL_SESSION   0x17u
#define AME_CMD_UNKILL_SESSION 0x18u
#define AME_CMD_RESUME_ALL     0x19u
#define AME_CMD_FIRST          AME_CMD_INSTR_STATE
#define AME_CMD_LAST           AME_CMD_RESUME_ALL

/* CMD_INSTR_STATE argument */
#define AME_STATE_CMD_CLOSE   0u
#define AME_STATE_CMD_PREOPEN 1u
#define AME_STATE_CMD_OPEN    2u
#define AME_STATE_CMD_HALT    3u
#define AME_STATE_CMD_RESUME  4u

/* Command arguments (CMD_ARG_HI:CMD_ARG_LO) */
#define AME_ARG_TICK_SHIFT_MASK      0x1full
#define AME_ARG_STATIC_BAND_SHIFT    0
#define AME_ARG_DYNAMIC_BAND_SHIFT   32
#define AME_ARG_MAX_QTY_SHIFT        0
#define AME_ARG_ICEBERG_SHIFT_SHIFT  32
#define AME_ARG_ICEBERG_SHIFT_MASK   (0x1full << AME_ARG_ICEBERG_SHIFT_SHIFT)

/* Reason codes */
#define AME_RSN_NONE             0u
#define AME_RSN_SESSION_DISABLED 1u
#define AME_RSN_SESSION_KILLED   2u
#define AME_RSN_SEQ_DUPLICATE    3u
#define AME_RSN_SEQ_GAP          4u
#define AME_RSN_THROTTLED        5u
#define AME_RSN_BAD_FIELD        6u
#define AME_RSN_ZERO_QTY         7u
#define AME_RSN_FEATURE_ABSENT   8u
#define AME_RSN_NOT_SUPPORTED    9u
#define AME_RSN_INSTR_STATE      16u
#define AME_RSN_TICK             17u
#define AME_RSN_STATIC_BAND      18u
#define AME_RSN_MAX_QTY          19u
#define AME_RSN_WINDOW           20u
#define AME_RSN_DUPLICATE_ID     21u
#define AME_RSN_UNKNOWN_ORDER    22u
#define AME_RSN_POST_ONLY_CROSS  23u
#define AME_RSN_ICEBERG_PEAK     24u
#define AME_RSN_CALL_PHASE       25u
#define AME_RSN_RECENTER_REFUSED 26u
#define AME_RSN_BAD_COMMAND      27u
#define AME_RSN_USER_CANCEL      32u
#define AME_RSN_IOC_REMAINDER    33u
#define AME_RSN_FOK_KILL         34u
#define AME_RSN_MARKET_REMAINDER 35u
#define AME_RSN_MAP_FULL         36u
#define AME_RSN_LEVEL_FULL       37u
#define AME_RSN_LEVEL_TOTAL      38u
#define AME_RSN_STORE_FULL       39u
#define AME_RSN_STP              40u
#define AME_RSN_MASS_CANCEL      41u
#define AME_RSN_DISCONNECT       42u
#define AME_RSN_SESSION_KILL     43u
#define AME_RSN_INSTR_KILL       44u
#define AME_RSN_BAND_BREACH      45u

#endif /* AME_REGS_H */
