/* Kolwezi-RTR link layer (kz_link) register map, byte offsets from the block's APB base */
#ifndef KZ_LINK_REGS_H
#define KZ_LINK_REGS_H

/* Register offsets */
#define KZ_LINK_REG_ID              0x000u
#define KZ_LINK_REG_CTRL            0x004u
#define KZ_LINK_REG_STATUS          0x008u
#define KZ_LINK_REG_CAUSE           0x00Cu
#define KZ_LINK_REG_SEQUENCE        0x010u
#define KZ_LINK_REG_IRQ_STATUS      0x014u
#define KZ_LINK_REG_IRQ_ENABLE      0x018u
#define KZ_LINK_REG_TEST_TIME       0x040u
#define KZ_LINK_REG_PHASE_TIMEOUT   0x044u
#define KZ_LINK_REG_FLAG_COUNT      0x048u
#define KZ_LINK_REG_TRAIN_TIMEOUT   0x04Cu
#define KZ_LINK_REG_DOWN_TIME       0x050u
#define KZ_LINK_REG_BACKOFF         0x054u
#define KZ_LINK_REG_REPLAY_TIMEOUT  0x058u
#define KZ_LINK_REG_REPLAY_LIMIT    0x05Cu
#define KZ_LINK_REG_NAK_REPEAT      0x060u
#define KZ_LINK_REG_ERROR_WINDOW    0x064u
#define KZ_LINK_REG_ERROR_LIMIT     0x068u
#define KZ_LINK_REG_RETRAIN_WINDOW  0x06Cu
#define KZ_LINK_REG_RETRAIN_LIMIT   0x070u
#define KZ_LINK_REG_COUNTER_BASE    0x100u
#define KZ_LINK_REG_COUNTER(index)  (KZ_LINK_REG_COUNTER_BASE + 4u * (unsigned)(index))

/* ID */
#define KZ_LINK_ID_VALUE            0x4B5A4C01u

/* CTRL; RETRAIN requests one retrain when written 1 in the active state and reads 0 */
#define KZ_LINK_CTRL_ENABLE           0x00000001u
#define KZ_LINK_CTRL_RETRAIN          0x00000002u
#define KZ_LINK_CTRL_LANE_MASK_SHIFT  4
#define KZ_LINK_CTRL_LANE_MASK_MASK   0x000000F0u
#define KZ_LINK_CTRL_RESET            0x000000F0u
#define KZ_LINK_CTRL_VALUE(enable, lane_mask) \
  (((enable) ? KZ_LINK_CTRL_ENABLE : 0u) | \
   (((unsigned)(lane_mask) << KZ_LINK_CTRL_LANE_MASK_SHIFT) & KZ_LINK_CTRL_LANE_MASK_MASK))

/* STATUS, bit i of a lane mask is PHY lane i */
#define KZ_LINK_STATUS_STATE_SHIFT     0
#define KZ_LINK_STATUS_STATE_MASK      0x00000007u
#define KZ_LINK_STATUS_LINK_UP         0x00000008u
#define KZ_LINK_STATUS_TX_WIDTH_SHIFT  4
#define KZ_LINK_STATUS_TX_WIDTH_MASK   0x00000030u
#define KZ_LINK_STATUS_RX_WIDTH_SHIFT  6
#define KZ_LINK_STATUS_RX_WIDTH_MASK   0x000000C0u
#define KZ_LINK_STATUS_TX_LANES_SHIFT  8
#define KZ_LINK_STATUS_TX_LANES_MASK   0x00000F00u
#define KZ_LINK_STATUS_RX_LANES_SHIFT  12
#define KZ_LINK_STATUS_RX_LANES_MASK   0x0000F000u
#define KZ_LINK_STATUS_PARTNER_READY   0x00010000u
#define KZ_LINK_STATUS_ROUTER_READY    0x00020000u
#define KZ_LINK_STATUS_LANE_OK_SHIFT   20
#define KZ_LINK_STATUS_LANE_OK_MASK    0x00F00000u
#define KZ_LINK_FIELD(value, name) \
  (((value) & KZ_LINK_##name##_MASK) >> KZ_LINK_##name##_SHIFT)

/* Link states, STATUS.STATE */
#define KZ_LINK_STATE_DISABLED        0u
#define KZ_LINK_STATE_TRAIN_TEST      1u
#define KZ_LINK_STATE_TRAIN_CONFIG    2u
#define KZ_LINK_STATE_ACTIVE          3u
#define KZ_LINK_STATE_RETRAIN_TEST    4u
#define KZ_LINK_STATE_RETRAIN_CONFIG  5u
#define KZ_LINK_STATE_DOWN            6u

/* Widths, STATUS.TX_WIDTH and RX_WIDTH */
#define KZ_LINK_WIDTH_NONE  0u
#define KZ_LINK_WIDTH_X1    1u
#define KZ_LINK_WIDTH_X2    2u
#define KZ_LINK_WIDTH_X4    3u

/* CAUSE */
#define KZ_LINK_CAUSE_LAST_DOWN_SHIFT     0
#define KZ_LINK_CAUSE_LAST_DOWN_MASK      0x00000007u
#define KZ_LINK_CAUSE_LAST_RETRAIN_SHIFT  4
#define KZ_LINK_CAUSE_LAST_RETRAIN_MASK   0x00000070u

/* Causes of the last drop, CAUSE.LAST_DOWN */
#define KZ_LINK_DOWN_NONE           0u
#define KZ_LINK_DOWN_LANES          1u
#define KZ_LINK_DOWN_TRAIN_FAILED   2u
#define KZ_LINK_DOWN_RETRAIN_LIMIT  3u
#define KZ_LINK_DOWN_NOT_READY      4u
#define KZ_LINK_DOWN_FIRMWARE       5u
#define KZ_LINK_DOWN_PARTNER        6u

/* Causes of the last retrain, CAUSE.LAST_RETRAIN */
#define KZ_LINK_RETRAIN_NONE      0u
#define KZ_LINK_RETRAIN_LANE      1u
#define KZ_LINK_RETRAIN_ERROR     2u
#define KZ_LINK_RETRAIN_REPLAY    3u
#define KZ_LINK_RETRAIN_FIRMWARE  4u
#define KZ_LINK_RETRAIN_PARTNER   5u

/* SEQUENCE, 6-bit sequence numbers */
#define KZ_LINK_SEQUENCE_TX_NEXT_SHIFT    0
#define KZ_LINK_SEQUENCE_TX_NEXT_MASK     0x0000003Fu
#define KZ_LINK_SEQUENCE_TX_ACK_SHIFT     8
#define KZ_LINK_SEQUENCE_TX_ACK_MASK      0x00003F00u
#define KZ_LINK_SEQUENCE_RX_EXPECT_SHIFT  16
#define KZ_LINK_SEQUENCE_RX_EXPECT_MASK   0x003F0000u

/* IRQ_STATUS (sticky, write 1 to clear) and IRQ_ENABLE (reset 0) */
#define KZ_LINK_IRQ_LINK_DOWN     0x00000001u
#define KZ_LINK_IRQ_LINK_UP       0x00000002u
#define KZ_LINK_IRQ_WIDTH_CHANGE  0x00000004u
#define KZ_LINK_IRQ_RETRAIN       0x00000008u
#define KZ_LINK_IRQ_ALL           0x0000000Fu

/* Settings: field mask, reset value and the minimum stored when a smaller value is written */
#define KZ_LINK_TEST_TIME_MASK        0x000003FFu
#define KZ_LINK_TEST_TIME_RESET       64u
#define KZ_LINK_TEST_TIME_MIN         8u
#define KZ_LINK_PHASE_TIMEOUT_MASK    0x00000FFFu
#define KZ_LINK_PHASE_TIMEOUT_RESET   256u
#define KZ_LINK_PHASE_TIMEOUT_MIN     32u
#define KZ_LINK_FLAG_COUNT_MASK       0x000000FFu
#define KZ_LINK_FLAG_COUNT_RESET      16u
#define KZ_LINK_FLAG_COUNT_MIN        8u
#define KZ_LINK_TRAIN_TIMEOUT_MASK    0x0000FFFFu
#define KZ_LINK_TRAIN_TIMEOUT_RESET   2048u
#define KZ_LINK_TRAIN_TIMEOUT_MIN     256u
#define KZ_LINK_DOWN_TIME_MASK        0x000000FFu
#define KZ_LINK_DOWN_TIME_RESET       16u
#define KZ_LINK_DOWN_TIME_MIN         8u
#define KZ_LINK_BACKOFF_MASK          0x0000FFFFu
#define KZ_LINK_BACKOFF_RESET         256u
#define KZ_LINK_BACKOFF_MIN           32u
#define KZ_LINK_REPLAY_TIMEOUT_MASK   0x00000FFFu
#define KZ_LINK_REPLAY_TIMEOUT_RESET  128u
#define KZ_LINK_REPLAY_TIMEOUT_MIN    32u
#define KZ_LINK_REPLAY_LIMIT_MASK     0x0000000Fu
#define KZ_LINK_REPLAY_LIMIT_RESET    4u
#define KZ_LINK_REPLAY_LIMIT_MIN      1u
#define KZ_LINK_NAK_REPEAT_MASK       0x00000FFFu
#define KZ_LINK_NAK_REPEAT_RESET      64u
#define KZ_LINK_NAK_REPEAT_MIN        16u
#define KZ_LINK_ERROR_WINDOW_MASK     0x0000FFFFu
#define KZ_LINK_ERROR_WINDOW_RESET    4096u
#define KZ_LINK_ERROR_WINDOW_MIN      16u
#define KZ_LINK_ERROR_LIMIT_MASK      0x000000FFu
#define KZ_LINK_ERROR_LIMIT_RESET     16u
#define KZ_LINK_ERROR_LIMIT_MIN       1u
#define KZ_LINK_RETRAIN_WINDOW_MASK   0x00FFFFFFu
#define KZ_LINK_RETRAIN_WINDOW_RESET  65536u
#define KZ_LINK_RETRAIN_WINDOW_MIN    1024u
#define KZ_LINK_RETRAIN_LIMIT_MASK    0x000000FFu
#define KZ_LINK_RETRAIN_LIMIT_RESET   8u
#define KZ_LINK_RETRAIN_LIMIT_MIN     1u

/* Counters saturate at this value and clear on any write */
#define KZ_LINK_COUNTER_MAX  0xFFFFFFFFu

/* Counter indices, for KZ_LINK_REG_COUNTER */
#define KZ_LINK_CNT_CRC_ERRORS          0u
#define KZ_LINK_CNT_NAK_SENT            1u
#define KZ_LINK_CNT_NAK_RECEIVED        2u
#define KZ_LINK_CNT_REPLAY_NAK          3u
#define KZ_LINK_CNT_REPLAY_TIMER        4u
#define KZ_LINK_CNT_RETRAIN_LANE        5u
#define KZ_LINK_CNT_RETRAIN_ERROR       6u
#define KZ_LINK_CNT_RETRAIN_REPLAY      7u
#define KZ_LINK_CNT_RETRAIN_FIRMWARE    8u
#define KZ_LINK_CNT_RETRAIN_PARTNER     9u
#define KZ_LINK_CNT_DOWN_LANES          10u
#define KZ_LINK_CNT_DOWN_TRAIN_FAILED   11u
#define KZ_LINK_CNT_DOWN_RETRAIN_LIMIT  12u
#define KZ_LINK_CNT_DOWN_NOT_READY      13u
#define KZ_LINK_CNT_DOWN_FIRMWARE       14u
#define KZ_LINK_CNT_DOWN_PARTNER        15u
#define KZ_LINK_CNT_WIDTH_CHANGES       16u
#define KZ_LINK_CNT_FLITS_SENT          17u
#define KZ_LINK_CNT_FLITS_RECEIVED      18u
#define KZ_LINK_NUM_COUNTERS            19u

#endif /* KZ_LINK_REGS_H */
