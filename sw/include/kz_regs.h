/* Kolwezi-RTR register map, byte offsets from the block's APB base */
#ifndef KZ_REGS_H
#define KZ_REGS_H

/* Register offsets */
#define KZ_REG_ID                   0x000u
#define KZ_REG_CTRL                 0x004u
#define KZ_REG_NODE                 0x008u
#define KZ_REG_RADIX                0x00Cu
#define KZ_REG_THRESHOLD            0x010u
#define KZ_REG_HOP_BUDGET           0x014u
#define KZ_REG_THROTTLE_GAP         0x018u
#define KZ_REG_FAULT_REPORT         0x01Cu
#define KZ_REG_BANK_CMD             0x020u
#define KZ_REG_BANK_STATUS          0x024u
#define KZ_REG_DRAIN0               0x028u
#define KZ_REG_DRAIN1               0x02Cu
#define KZ_REG_TABLE_ADDR           0x030u
#define KZ_REG_TABLE_DATA           0x034u
#define KZ_REG_BITMAP_ADDR          0x038u
#define KZ_REG_BITMAP_DATA          0x03Cu
#define KZ_REG_LINK_STATUS          0x040u
#define KZ_REG_MBOX_TX_DATA0        0x050u
#define KZ_REG_MBOX_TX_DATA1        0x054u
#define KZ_REG_MBOX_TX_DATA2        0x058u
#define KZ_REG_MBOX_TX_CMD          0x05Cu
#define KZ_REG_MBOX_STATUS          0x060u
#define KZ_REG_MBOX_RX_DATA0        0x064u
#define KZ_REG_MBOX_RX_DATA1        0x068u
#define KZ_REG_MBOX_RX_DATA2        0x06Cu
#define KZ_REG_MBOX_RX_DATA3        0x070u
#define KZ_REG_MBOX_RX_POP          0x074u
#define KZ_REG_CNT_DEAD_DEST        0x080u
#define KZ_REG_CNT_BAD_INJECT       0x084u
#define KZ_REG_CNT_POISON           0x088u
#define KZ_REG_CNT_RECOVER_BLOCKED  0x08Cu
#define KZ_REG_CNT_RECOVER_HOPS     0x090u
#define KZ_REG_CNT_EJECT            0x094u
#define KZ_REG_CNT_LINK_ERROR       0x098u
#define KZ_REG_CNT_TRUNCATE         0x09Cu
#define KZ_REG_CNT_DRAIN            0x0A0u
#define KZ_REG_CNT_DRAIN_FLIT       0x0A4u
#define KZ_REG_CNT_TIMEOUT          0x0A8u
#define KZ_REG_CNT_REINJECT         0x0ACu
#define KZ_REG_CNT_MAILBOX          0x0B0u
#define KZ_REG_EVENT_STATUS         0x0C0u
#define KZ_REG_EVENT_DATA           0x0C4u
#define KZ_REG_IRQ_STATUS           0x0D0u
#define KZ_REG_IRQ_ENABLE           0x0D4u

/* ID */
#define KZ_ID_VALUE             0x4B5A0100u

/* CTRL */
#define KZ_CTRL_ENABLE          0x00000001u

/* NODE */
#define KZ_NODE_X_SHIFT         0
#define KZ_NODE_X_MASK          0x0000000Fu
#define KZ_NODE_Y_SHIFT         4
#define KZ_NODE_Y_MASK          0x000000F0u
#define KZ_NODE_Z_SHIFT         8
#define KZ_NODE_Z_MASK          0x00000F00u
#define KZ_NODE_VALUE(x, y, z) \
  ((((unsigned)(x) & 0xFu) << KZ_NODE_X_SHIFT) | \
   (((unsigned)(y) & 0xFu) << KZ_NODE_Y_SHIFT) | \
   (((unsigned)(z) & 0xFu) << KZ_NODE_Z_SHIFT))

/* RADIX, each field 1 to 16 */
#define KZ_RADIX_X_SHIFT        0
#define KZ_RADIX_X_MASK         0x0000001Fu
#define KZ_RADIX_Y_SHIFT        8
#define KZ_RADIX_Y_MASK         0x00001F00u
#define KZ_RADIX_Z_SHIFT        16
#define KZ_RADIX_Z_MASK         0x001F0000u
#define KZ_RADIX_MIN            1u
#define KZ_RADIX_MAX            16u
#define KZ_RADIX_VALUE(kx, ky, kz) \
  ((((unsigned)(kx) & 0x1Fu) << KZ_RADIX_X_SHIFT) | \
   (((unsigned)(ky) & 0x1Fu) << KZ_RADIX_Y_SHIFT) | \
   (((unsigned)(kz) & 0x1Fu) << KZ_RADIX_Z_SHIFT))

/* THRESHOLD and HOP_BUDGET, 0 disables */
#define KZ_THRESHOLD_MASK       0x00000FFFu
#define KZ_HOP_BUDGET_MASK      0x000000FFu

/* THROTTLE_GAP, cycles between new local packets during an epoch change, 0 disables */
#define KZ_THROTTLE_GAP_MASK    0x0000003Fu

/* FAULT_REPORT */
#define KZ_FAULT_REPORT_DEST_MASK  0x00000FFFu
#define KZ_FAULT_REPORT_ENABLE     0x00010000u

/* Reset values */
#define KZ_CTRL_RESET           0x00000000u
#define KZ_NODE_RESET           0x00000000u
#define KZ_RADIX_RESET          0x00101010u
#define KZ_THRESHOLD_RESET      128u
#define KZ_HOP_BUDGET_RESET     64u
#define KZ_THROTTLE_GAP_RESET   0u
#define KZ_FAULT_REPORT_RESET   0u

/* BANK_CMD, write only */
#define KZ_BANK_CMD_SHIFT       0
#define KZ_BANK_CMD_MASK        0x00000003u
#define KZ_BANK_CMD_NONE        0u
#define KZ_BANK_CMD_ARM         1u
#define KZ_BANK_CMD_COMMIT      2u
#define KZ_BANK_CMD_RETIRE      3u
#define KZ_BANK_CMD_BANK_SHIFT  4
#define KZ_BANK_CMD_BANK        0x00000010u
#define KZ_BANK_CMD_EPOCH_SHIFT 8
#define KZ_BANK_CMD_EPOCH_MASK  0x00000F00u
#define KZ_BANK_CMD_REGION      0x00001000u
#define KZ_BANK_CMD_WORD(cmd, bank, epoch, region) \
  ((((unsigned)(cmd) & 0x3u) << KZ_BANK_CMD_SHIFT) | \
   (((unsigned)(bank) & 0x1u) << KZ_BANK_CMD_BANK_SHIFT) | \
   (((unsigned)(epoch) & 0xFu) << KZ_BANK_CMD_EPOCH_SHIFT) | \
   ((region) ? KZ_BANK_CMD_REGION : 0u))

/* BANK_STATUS, bank b at bit 16 * b */
#define KZ_BANK_STATUS_STRIDE        16
#define KZ_BANK_STATUS_STATE_SHIFT   0
#define KZ_BANK_STATUS_STATE_MASK    0x3u
#define KZ_BANK_STATUS_EPOCH_SHIFT   4
#define KZ_BANK_STATUS_EPOCH_MASK    0xFu
#define KZ_BANK_STATUS_REGION_SHIFT  8
#define KZ_BANK_STATE(status, bank) \
  (((status) >> (KZ_BANK_STATUS_STRIDE * (bank) + KZ_BANK_STATUS_STATE_SHIFT)) & \
   KZ_BANK_STATUS_STATE_MASK)
#define KZ_BANK_EPOCH(status, bank) \
  (((status) >> (KZ_BANK_STATUS_STRIDE * (bank) + KZ_BANK_STATUS_EPOCH_SHIFT)) & \
   KZ_BANK_STATUS_EPOCH_MASK)
#define KZ_BANK_REGION(status, bank) \
  (((status) >> (KZ_BANK_STATUS_STRIDE * (bank) + KZ_BANK_STATUS_REGION_SHIFT)) & 0x1u)

/* DRAIN0 and DRAIN1, one bank each */
#define KZ_DRAIN_RESIDENT_SHIFT  0
#define KZ_DRAIN_RESIDENT_MASK   0x000000FFu
#define KZ_DRAIN_EVENTS_SHIFT    8
#define KZ_DRAIN_EVENTS_MASK     0xFFFFFF00u
#define KZ_DRAIN_RESIDENT(value) ((value) & KZ_DRAIN_RESIDENT_MASK)
#define KZ_DRAIN_EVENTS(value)   (((value) & KZ_DRAIN_EVENTS_MASK) >> KZ_DRAIN_EVENTS_SHIFT)

/* Bank states */
#define KZ_BANK_FREE            0u
#define KZ_BANK_LOADED          1u
#define KZ_BANK_CURRENT         2u
#define KZ_BANK_DRAINING        3u

/* TABLE_ADDR */
#define KZ_TABLE_ADDR_INDEX_MASK  0x00000FFFu
#define KZ_TABLE_ADDR_BANK_SHIFT  16
#define KZ_TABLE_ADDR_BANK        0x00010000u
#define KZ_TABLE_ADDR_VALUE(bank, index) \
  ((((unsigned)(bank) & 0x1u) << KZ_TABLE_ADDR_BANK_SHIFT) | \
   ((unsigned)(index) & KZ_TABLE_ADDR_INDEX_MASK))

/* TABLE_DATA entry, bit i of a mask is network port i + 1 */
#define KZ_ENTRY_DOWN_SHIFT     0
#define KZ_ENTRY_DOWN_MASK      0x0000003Fu
#define KZ_ENTRY_UP_SHIFT       6
#define KZ_ENTRY_UP_MASK        0x00000FC0u
#define KZ_ENTRY_DETOUR_SHIFT   12
#define KZ_ENTRY_DETOUR_MASK    0x0003F000u
#define KZ_ENTRY(detour, up, down) \
  ((((unsigned)(detour) & 0x3Fu) << KZ_ENTRY_DETOUR_SHIFT) | \
   (((unsigned)(up) & 0x3Fu) << KZ_ENTRY_UP_SHIFT) | \
   (((unsigned)(down) & 0x3Fu) << KZ_ENTRY_DOWN_SHIFT))
#define KZ_TABLE_ENTRIES        4096u

/* BITMAP_ADDR and BITMAP_DATA, bit i of word w is node 32 * w + i */
#define KZ_BITMAP_ADDR_MASK     0x0000007Fu
#define KZ_BITMAP_WORDS         128u
#define KZ_BITMAP_WORD(node)    ((unsigned)(node) >> 5)
#define KZ_BITMAP_BIT(node)     (1u << ((unsigned)(node) & 0x1Fu))

/* LINK_STATUS, bit i is network port i + 1 (X+, X-, Y+, Y-, Z+, Z-) */
#define KZ_LINK_STATUS_UP_SHIFT    0
#define KZ_LINK_STATUS_UP_MASK     0x0000003Fu
#define KZ_LINK_STATUS_LIVE_SHIFT  8
#define KZ_LINK_STATUS_LIVE_MASK   0x00003F00u

/* MBOX_TX_DATA0..2 hold payload bits 31:0, 63:32 and 79:64 (flit bits 127:48) */
#define KZ_MBOX_TX_DATA2_MASK      0x0000FFFFu

/* MBOX_TX_CMD, write only; writing sends */
#define KZ_MBOX_CMD_DEST_MASK      0x00000FFFu
#define KZ_MBOX_CMD_PORT_SHIFT     12
#define KZ_MBOX_CMD_PORT_MASK      0x00007000u
#define KZ_MBOX_CMD_NEIGHBOUR      0x00010000u
#define KZ_MBOX_CMD_ROUTED(dest)   ((unsigned)(dest) & KZ_MBOX_CMD_DEST_MASK)
#define KZ_MBOX_CMD_NEIGHBOUR_PORT(port) \
  (KZ_MBOX_CMD_NEIGHBOUR | \
   (((unsigned)(port) << KZ_MBOX_CMD_PORT_SHIFT) & KZ_MBOX_CMD_PORT_MASK))

/* MBOX_STATUS */
#define KZ_MBOX_STATUS_TX_BUSY     0x00000001u
#define KZ_MBOX_STATUS_RX_COUNT_SHIFT  8
#define KZ_MBOX_STATUS_RX_COUNT_MASK   0x00000F00u
#define KZ_MBOX_STATUS_RX_VALID    0x00010000u

/* Counters saturate at this value and clear on any write */
#define KZ_COUNTER_MAX          0xFFFFFFFFu

/* EVENT_STATUS; EVENT_DATA pops the oldest entry on read, 0 when empty */
#define KZ_EVENT_STATUS_COUNT_MASK  0x0000001Fu
#define KZ_EVENT_STATUS_OVERFLOW    0x00000100u
#define KZ_EVENT_STAMP(entry)       (((entry) >> 16) & 0xFFFFu)
#define KZ_EVENT_PORT(entry)        (((entry) >> 8) & 0xFu)
#define KZ_EVENT_TYPE(entry)        ((entry) & 0xFu)
#define KZ_EVENT_PORT_NONE          7u

/* Event types */
#define KZ_EVENT_LINK_DOWN      1u
#define KZ_EVENT_LINK_UP        2u
#define KZ_EVENT_DEAD_DEST      3u
#define KZ_EVENT_TRUNCATE       4u
#define KZ_EVENT_DRAIN          5u
#define KZ_EVENT_BAD_INJECT     6u
#define KZ_EVENT_POISON         7u
#define KZ_EVENT_RECOVER        8u
#define KZ_EVENT_EJECT          9u
#define KZ_EVENT_MAILBOX        10u
#define KZ_EVENT_CMD_ERROR      11u
#define KZ_EVENT_LINK_ERROR     12u

/* IRQ_STATUS and IRQ_ENABLE; only the error cause clears by writing one */
#define KZ_IRQ_EVENT            0x00000001u
#define KZ_IRQ_MAILBOX          0x00000002u
#define KZ_IRQ_ERROR            0x00000004u

/* Payload bits 31:0 of a received flit (flit bits 79:48) from MBOX_RX_DATA1 and 2 */
#define KZ_MBOX_RX_PAYLOAD_LOW(data1, data2) \
  ((((unsigned)(data1)) >> 16) | (((unsigned)(data2)) << 16))

/* Fault report, in the low payload bits */
#define KZ_REPORT_KIND(payload)  ((payload) & 0xFu)
#define KZ_REPORT_PORT(payload)  (((payload) >> 4) & 0x7u)
#define KZ_REPORT_NODE(payload)  (((payload) >> 7) & 0xFFFu)
#define KZ_REPORT_LINK_DOWN      1u
#define KZ_REPORT_LINK_UP        2u

#endif /* KZ_REGS_H */
