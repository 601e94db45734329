#ifndef PTD_REGS_H
#define PTD_REGS_H

#include <stdint.h>

/* register offsets */
#define PTD_REG_ID             0x000u
#define PTD_REG_VERSION        0x004u
#define PTD_REG_CTRL           0x008u
#define PTD_REG_WATCHDOG       0x00Cu
#define PTD_REG_NAK_TIMEOUT    0x010u
#define PTD_REG_REPLAY_TIMEOUT 0x014u
#define PTD_REG_MAX_SEGMENT    0x018u
#define PTD_REG_STATUS         0x020u
#define PTD_REG_TX_LANES       0x024u
#define PTD_REG_RX_LANES       0x028u
#define PTD_REG_ERR_STATUS     0x030u
#define PTD_REG_INT_ENABLE     0x034u
#define PTD_REG_COUNT_BASE     0x100u
#define PTD_REG_COUNT(n)       (PTD_REG_COUNT_BASE + 4u * (uint32_t)(n))

/* identification */
#define PTD_ID_VALUE           0x50544432u
#define PTD_VERSION_SHIFT      0u
#define PTD_VERSION_MASK       0x000000FFu
#define PTD_VERSION_VALUE      1u
#define PTD_VERSION_BUILD_SHIFT 8u
#define PTD_VERSION_BUILD_MASK 0x00000100u
#define PTD_BUILD_MS           0u
#define PTD_BUILD_S4           1u

/* CTRL */
#define PTD_CTRL_ENABLE_SHIFT   0u
#define PTD_CTRL_ENABLE_MASK    0x00000001u
#define PTD_CTRL_RETRAIN_SHIFT  1u
#define PTD_CTRL_RETRAIN_MASK   0x00000002u
#define PTD_CTRL_SCRUB_EN_SHIFT 2u
#define PTD_CTRL_SCRUB_EN_MASK  0x00000004u
#define PTD_CTRL_RESET          0x00000005u

/* timers, in clock cycles */
#define PTD_TIMER_SHIFT          0u
#define PTD_TIMER_MASK           0x0000FFFFu
#define PTD_WATCHDOG_RESET       1024u
#define PTD_NAK_TIMEOUT_RESET    256u
#define PTD_REPLAY_TIMEOUT_RESET 384u

/* MAX_SEGMENT, used clamped to 1..8 */
#define PTD_MAX_SEGMENT_SHIFT 0u
#define PTD_MAX_SEGMENT_MASK  0x0000000Fu
#define PTD_MAX_SEGMENT_MIN   1u
#define PTD_MAX_SEGMENT_MAX   8u
#define PTD_MAX_SEGMENT_RESET 8u

/* STATUS */
#define PTD_STATUS_STATE_SHIFT   0u
#define PTD_STATUS_STATE_MASK    0x0000000Fu
#define PTD_STATUS_SESSION_SHIFT 4u
#define PTD_STATUS_SESSION_MASK  0x00000010u
#define PTD_STATUS_ATTEMPT_SHIFT 8u
#define PTD_STATUS_ATTEMPT_MASK  0x00000F00u

/* link states in STATUS */
#define PTD_LINK_DISABLED    0u
#define PTD_LINK_HELLO       1u
#define PTD_LINK_LANE_TEST   2u
#define PTD_LINK_LANE_REPORT 3u
#define PTD_LINK_DESKEW      4u
#define PTD_LINK_LINK_UP     5u
#define PTD_LINK_ACTIVE      6u
#define PTD_LINK_BACKOFF     7u
#define PTD_LINK_FAILED      8u

/* TX_LANES and RX_LANES */
#define PTD_LANES_SHIFT 0u
#define PTD_LANES_MASK  0x0003FFFFu

/* ERR_STATUS and INT_ENABLE bits */
#define PTD_ERR_LOSS          0u
#define PTD_ERR_LINK_FAILED   1u
#define PTD_ERR_UNCORRECTABLE 2u
#define PTD_ERR_CRC           3u
#define PTD_ERR_TMR           4u
#define PTD_ERR_SIDEBAND      5u
#define PTD_ERR_KEEP          6u
#define PTD_ERR_LINK_UP       7u
#define PTD_ERR_RETRAIN       8u
#define PTD_ERR_CORRECTED     9u
#define PTD_ERR_UPSET         10u
#define PTD_NUM_ERR           11u
#define PTD_ERR_BIT(n)        (1u << (n))
#define PTD_ERR_MASK          0x000007FFu

/* counter indices */
#define PTD_CNT_CRC_ERROR      0u
#define PTD_CNT_NAK_SENT       1u
#define PTD_CNT_NAK_RECEIVED   2u
#define PTD_CNT_REPLAY         3u
#define PTD_CNT_RETRAIN        4u
#define PTD_CNT_LANE_REPAIR    5u
#define PTD_CNT_SCRUB_CORRECT  6u
#define PTD_CNT_UNCORRECTABLE  7u
#define PTD_CNT_TMR_MISMATCH0  8u
#define PTD_CNT_TMR_MISMATCH1  9u
#define PTD_CNT_TMR_MISMATCH2  10u
#define PTD_CNT_SB_ERROR       11u
#define PTD_CNT_LOSS_VC0       12u
#define PTD_CNT_LOSS_VC1       13u
#define PTD_CNT_LOSS_VC2       14u
#define PTD_CNT_LOSS_VC3       15u
#define PTD_CNT_REPLAY_CORRECT 16u
#define PTD_CNT_TRAIN_ATTEMPT  17u
#define PTD_CNT_FLIT_SENT      18u
#define PTD_CNT_FLIT_RECEIVED  19u
#define PTD_CNT_BUFFER_CORRECT 20u
#define PTD_CNT_UPSET          21u
#define PTD_NUM_COUNTERS       22u
#define PTD_COUNT_MAX          0xFFFFFFFFu

/* field access */
#define PTD_FIELD_GET(value, name) (((uint32_t)(value) & name##_MASK) >> name##_SHIFT)
#define PTD_FIELD_SET(name, field) (((uint32_t)(field) << name##_SHIFT) & name##_MASK)

#endif
