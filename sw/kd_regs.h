#ifndef KD_REGS_H
#define KD_REGS_H

#include <stdint.h>

/* Register offsets from the APB base of one adapter */
#define KD_ID                  0x000u
#define KD_CTRL                0x004u
#define KD_MODE_REQ            0x008u
#define KD_STATUS              0x00Cu
#define KD_WRR                 0x010u
#define KD_REPLAY_TIMEOUT      0x014u
#define KD_REPLAY_LIMIT        0x018u
#define KD_LANE_STATUS         0x01Cu
#define KD_REPAIR_THRESH       0x020u
#define KD_IRQ_STATUS          0x030u
#define KD_IRQ_ENABLE          0x034u
#define KD_CNT_CORRECTED       0x040u
#define KD_CNT_UNCORR          0x044u
#define KD_CNT_CRC_FAIL        0x048u
#define KD_CNT_REPLAY          0x04Cu
#define KD_CNT_LL_POISON       0x050u
#define KD_CNT_BAD_ACK         0x054u
#define KD_CNT_STREAM_DROP     0x058u
#define KD_CNT_LL_FLUSH        0x05Cu
#define KD_CNT_RETRAIN         0x060u
#define KD_CNT_LANE_ERR(i)     (0x080u + 4u * (uint32_t)(i))
#define KD_NUM_PHY_LANES       18u

#define KD_ID_VALUE            0x4B440100u

/* CTRL */
#define KD_CTRL_LINK_EN        (1u << 0)
#define KD_CTRL_RETRAIN        (1u << 1)

/* MODE_REQ and the mode fields of STATUS */
#define KD_MODE_FEC_SHIFT      0u
#define KD_MODE_FEC_MASK       (3u << KD_MODE_FEC_SHIFT)
#define KD_MODE_WIDTH_X8       (1u << 2)
#define KD_FEC_OFF             0u
#define KD_FEC_P8              1u
#define KD_FEC_P16             2u

/* STATUS */
#define KD_STATUS_STATE_SHIFT  0u
#define KD_STATUS_STATE_MASK   (0xFu << KD_STATUS_STATE_SHIFT)
#define KD_STATUS_LINK_UP      (1u << 4)
#define KD_STATUS_SWITCH_BUSY  (1u << 5)
#define KD_STATUS_TX_FEC_SHIFT 6u
#define KD_STATUS_TX_FEC_MASK  (3u << KD_STATUS_TX_FEC_SHIFT)
#define KD_STATUS_TX_X8        (1u << 8)
#define KD_STATUS_RX_FEC_SHIFT 9u
#define KD_STATUS_RX_FEC_MASK  (3u << KD_STATUS_RX_FEC_SHIFT)
#define KD_STATUS_RX_X8        (1u << 11)
#define KD_STATUS_LEADER       (1u << 12)
#define KD_STATUS_SPARES_SHIFT 16u
#define KD_STATUS_SPARES_MASK  (3u << KD_STATUS_SPARES_SHIFT)

/* Link states in STATUS */
#define KD_LS_DISABLED         0u
#define KD_LS_PARAM            1u
#define KD_LS_TRAIN            2u
#define KD_LS_ALIGN            3u
#define KD_LS_UP               4u
#define KD_LS_SWITCH           5u
#define KD_LS_REPAIR           6u
#define KD_LS_RETRAIN          7u
#define KD_LS_DRAIN            8u
#define KD_LS_DOWN             9u

/* WRR: weight of class c in bits [4c+3:4c], 0 counts as 1 */
#define KD_WRR_SHIFT(c)        (4u * (uint32_t)(c))
#define KD_WRR_MASK(c)         (0xFu << KD_WRR_SHIFT(c))
#define KD_WRR_RESET           0x11111111u

#define KD_REPLAY_TIMEOUT_MASK 0xFFFFu
#define KD_REPLAY_TIMEOUT_RESET 384u
#define KD_REPLAY_LIMIT_MASK   0xFFu
#define KD_REPLAY_LIMIT_RESET  8u
#define KD_REPAIR_THRESH_MASK  0xFFFFu

/* LANE_STATUS */
#define KD_LANE_BAD_MASK       0x3FFFFu
#define KD_LANE_REVERSED       (1u << 18)
#define KD_LANE_SPARE0_SHIFT   20u
#define KD_LANE_SPARE0_MASK    (0xFu << KD_LANE_SPARE0_SHIFT)
#define KD_LANE_SPARE0_VALID   (1u << 24)
#define KD_LANE_SPARE1_SHIFT   25u
#define KD_LANE_SPARE1_MASK    (0xFu << KD_LANE_SPARE1_SHIFT)
#define KD_LANE_SPARE1_VALID   (1u << 29)

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define KD_IRQ_LINK_UP         (1u << 0)
#define KD_IRQ_LINK_DOWN       (1u << 1)
#define KD_IRQ_UNCORR          (1u << 2)
#define KD_IRQ_REPLAY          (1u << 3)
#define KD_IRQ_RETRAIN         (1u << 4)
#define KD_IRQ_LL_POISON       (1u << 5)
#define KD_IRQ_SWITCH_DONE     (1u << 6)
#define KD_IRQ_LANE_REPAIR     (1u << 7)
#define KD_IRQ_BAD_ACK         (1u << 8)
#define KD_IRQ_ALL             0x1FFu

#endif /* KD_REGS_H */
