/* Kolwezi-RTR all-reduce engine (kz_ar) register map, byte offsets from the block's APB base */
#ifndef KZ_AR_REGS_H
#define KZ_AR_REGS_H

/* Register offsets */
#define KZ_AR_REG_ID              0x000u
#define KZ_AR_REG_CTRL            0x004u
#define KZ_AR_REG_STATUS          0x008u
#define KZ_AR_REG_NODE            0x00Cu
#define KZ_AR_REG_COMM            0x010u
#define KZ_AR_REG_NBR_X           0x014u
#define KZ_AR_REG_NBR_Y           0x018u
#define KZ_AR_REG_NBR_Z           0x01Cu
#define KZ_AR_REG_NBR(dim)        (KZ_AR_REG_NBR_X + 4u * (unsigned)(dim))
#define KZ_AR_REG_COLL_START      0x020u
#define KZ_AR_REG_RETX_TIME       0x024u
#define KZ_AR_REG_RETRY_LIMIT     0x028u
#define KZ_AR_REG_RECV_TIMEOUT    0x02Cu
#define KZ_AR_REG_ACK_COALESCE    0x030u
#define KZ_AR_REG_DESC_SRC_LO     0x040u
#define KZ_AR_REG_DESC_SRC_HI     0x044u
#define KZ_AR_REG_DESC_DST_LO     0x048u
#define KZ_AR_REG_DESC_DST_HI     0x04Cu
#define KZ_AR_REG_DESC_COUNT      0x050u
#define KZ_AR_REG_DESC_CTRL       0x054u
#define KZ_AR_REG_DOORBELL        0x058u
#define KZ_AR_REG_COMPL           0x060u
#define KZ_AR_REG_ERR_INFO        0x070u
#define KZ_AR_REG_ERR_PEER        0x074u
#define KZ_AR_REG_IRQ_STATUS      0x080u
#define KZ_AR_REG_IRQ_ENABLE      0x084u
#define KZ_AR_REG_COUNTER_BASE    0x100u
#define KZ_AR_REG_COUNTER(index)  (KZ_AR_REG_COUNTER_BASE + 4u * (unsigned)(index))

/* ID */
#define KZ_AR_ID_VALUE  0x4B5A4152u

/* CTRL. ABORT and HALT_CLEAR act when written 1 and read 0, and every CTRL write also
   writes ENABLE, so keep ENABLE set in the word when aborting or clearing a halt. */
#define KZ_AR_CTRL_ENABLE      0x00000001u
#define KZ_AR_CTRL_ABORT       0x00000002u
#define KZ_AR_CTRL_HALT_CLEAR  0x00000004u

/* STATUS. COLL is the running collective's number, or the next one while idle. */
#define KZ_AR_STATUS_ENABLED          0x00000001u
#define KZ_AR_STATUS_HALTED           0x00000002u
#define KZ_AR_STATUS_RUNNING          0x00000004u
#define KZ_AR_STATUS_PHASE_SHIFT      3
#define KZ_AR_STATUS_PHASE_MASK       0x00000038u
#define KZ_AR_STATUS_STEP_SHIFT       6
#define KZ_AR_STATUS_STEP_MASK        0x000003C0u
#define KZ_AR_STATUS_QUEUED_SHIFT     10
#define KZ_AR_STATUS_QUEUED_MASK      0x00001C00u
#define KZ_AR_STATUS_COMPLETED_SHIFT  13
#define KZ_AR_STATUS_COMPLETED_MASK   0x0000E000u
#define KZ_AR_STATUS_COLL_SHIFT       16
#define KZ_AR_STATUS_COLL_MASK        0xFFFF0000u
#define KZ_AR_FIELD(value, name) \
  (((value) & KZ_AR_##name##_MASK) >> KZ_AR_##name##_SHIFT)

/* Phases, STATUS.PHASE and ERR_INFO.PHASE */
#define KZ_AR_PHASE_RS_X  0u
#define KZ_AR_PHASE_RS_Y  1u
#define KZ_AR_PHASE_RS_Z  2u
#define KZ_AR_PHASE_AG_Z  3u
#define KZ_AR_PHASE_AG_Y  4u
#define KZ_AR_PHASE_AG_X  5u
#define KZ_AR_PHASE_COPY  6u

/* NODE */
#define KZ_AR_NODE_MASK  0x00000FFFu

/* COMM, ring sizes 1 to 16 and ranks below them (reset 1 x 1 x 1, ranks 0) */
#define KZ_AR_COMM_KX_SHIFT  0
#define KZ_AR_COMM_KX_MASK   0x0000001Fu
#define KZ_AR_COMM_KY_SHIFT  5
#define KZ_AR_COMM_KY_MASK   0x000003E0u
#define KZ_AR_COMM_KZ_SHIFT  10
#define KZ_AR_COMM_KZ_MASK   0x00007C00u
#define KZ_AR_COMM_RX_SHIFT  16
#define KZ_AR_COMM_RX_MASK   0x000F0000u
#define KZ_AR_COMM_RY_SHIFT  20
#define KZ_AR_COMM_RY_MASK   0x00F00000u
#define KZ_AR_COMM_RZ_SHIFT  24
#define KZ_AR_COMM_RZ_MASK   0x0F000000u
#define KZ_AR_COMM_RESET     0x00000421u
#define KZ_AR_COMM_VALUE(kx, ky, kz, rx, ry, rz) \
  ((((unsigned)(kx) << KZ_AR_COMM_KX_SHIFT) & KZ_AR_COMM_KX_MASK) | \
   (((unsigned)(ky) << KZ_AR_COMM_KY_SHIFT) & KZ_AR_COMM_KY_MASK) | \
   (((unsigned)(kz) << KZ_AR_COMM_KZ_SHIFT) & KZ_AR_COMM_KZ_MASK) | \
   (((unsigned)(rx) << KZ_AR_COMM_RX_SHIFT) & KZ_AR_COMM_RX_MASK) | \
   (((unsigned)(ry) << KZ_AR_COMM_RY_SHIFT) & KZ_AR_COMM_RY_MASK) | \
   (((unsigned)(rz) << KZ_AR_COMM_RZ_SHIFT) & KZ_AR_COMM_RZ_MASK))

/* NBR_X, NBR_Y, NBR_Z */
#define KZ_AR_NBR_SUCC_SHIFT  0
#define KZ_AR_NBR_SUCC_MASK   0x00000FFFu
#define KZ_AR_NBR_PRED_SHIFT  16
#define KZ_AR_NBR_PRED_MASK   0x0FFF0000u
#define KZ_AR_NBR_VALUE(succ, pred) \
  ((((unsigned)(succ) << KZ_AR_NBR_SUCC_SHIFT) & KZ_AR_NBR_SUCC_MASK) | \
   (((unsigned)(pred) << KZ_AR_NBR_PRED_SHIFT) & KZ_AR_NBR_PRED_MASK))

/* COLL_START. Reads give the number the next descriptor will take. A write while a
   collective runs or a descriptor is queued is refused with PSLVERR. */
#define KZ_AR_COLL_MASK  0x0000FFFFu

/* Settings: field mask, reset value and the minimum stored when a smaller value is written */
#define KZ_AR_RETX_TIME_MASK       0x000FFFFFu
#define KZ_AR_RETX_TIME_RESET      2048u
#define KZ_AR_RETX_TIME_MIN        64u
#define KZ_AR_RETRY_LIMIT_MASK     0x000000FFu
#define KZ_AR_RETRY_LIMIT_RESET    4u
#define KZ_AR_RETRY_LIMIT_MIN      1u
#define KZ_AR_RECV_TIMEOUT_MASK    0x000FFFFFu
#define KZ_AR_RECV_TIMEOUT_RESET   4096u
#define KZ_AR_RECV_TIMEOUT_MIN     64u
#define KZ_AR_ACK_COALESCE_MASK    0x000000FFu
#define KZ_AR_ACK_COALESCE_RESET   8u

/* Descriptor staging. Addresses are 48-bit, and the staged values stay after a doorbell. */
#define KZ_AR_DESC_ADDR_HI_MASK    0x0000FFFFu
#define KZ_AR_DESC_COUNT_MASK      0x0FFFFFFFu
#define KZ_AR_DESC_TYPE_SHIFT      0
#define KZ_AR_DESC_TYPE_MASK       0x00000003u
#define KZ_AR_DESC_OP_SHIFT        2
#define KZ_AR_DESC_OP_MASK         0x0000000Cu
#define KZ_AR_DESC_TAG_SHIFT       8
#define KZ_AR_DESC_TAG_MASK        0x0000FF00u
#define KZ_AR_DESC_CTRL_VALUE(type, op, tag) \
  ((((unsigned)(type) << KZ_AR_DESC_TYPE_SHIFT) & KZ_AR_DESC_TYPE_MASK) | \
   (((unsigned)(op) << KZ_AR_DESC_OP_SHIFT) & KZ_AR_DESC_OP_MASK) | \
   (((unsigned)(tag) << KZ_AR_DESC_TAG_SHIFT) & KZ_AR_DESC_TAG_MASK))

/* Element types and operations, DESC_CTRL.TYPE and DESC_CTRL.OP */
#define KZ_AR_TYPE_INT32  0u
#define KZ_AR_TYPE_FP32   1u
#define KZ_AR_TYPE_BF16   2u
#define KZ_AR_OP_SUM      0u
#define KZ_AR_OP_MAX      1u
#define KZ_AR_OP_MIN      2u

/* Source and destination must be aligned to a piece */
#define KZ_AR_PIECE_BYTES  128u

/* DOORBELL: any value; refused with PSLVERR while halted or with the queue full */
#define KZ_AR_QUEUE_DEPTH  4u

/* COMPL: reading pops the oldest record, VALID is 0 when the FIFO is empty */
#define KZ_AR_COMPL_VALID        0x00000001u
#define KZ_AR_COMPL_CAUSE_SHIFT  4
#define KZ_AR_COMPL_CAUSE_MASK   0x000000F0u
#define KZ_AR_COMPL_TAG_SHIFT    8
#define KZ_AR_COMPL_TAG_MASK     0x0000FF00u
#define KZ_AR_COMPL_COLL_SHIFT   16
#define KZ_AR_COMPL_COLL_MASK    0xFFFF0000u
#define KZ_AR_COMPL_DEPTH        4u

/* Causes, COMPL.CAUSE, ERR_INFO.CAUSE and ERR_INFO.REMOTE_CAUSE */
#define KZ_AR_CAUSE_NONE         0u
#define KZ_AR_CAUSE_RETRY_LIMIT  1u
#define KZ_AR_CAUSE_PROBE_LIMIT  2u
#define KZ_AR_CAUSE_MEMORY       3u
#define KZ_AR_CAUSE_DESCRIPTOR   4u
#define KZ_AR_CAUSE_FIRMWARE     5u
#define KZ_AR_CAUSE_ABORT_PKT    6u
#define KZ_AR_CAUSE_FLUSHED      7u
#define KZ_AR_CAUSE_DISABLED     8u

/* ERR_INFO, the first error since the last halt clear. After an abort packet COLL is the
   collective number the packet carried. */
#define KZ_AR_ERR_INFO_COLL_SHIFT    0
#define KZ_AR_ERR_INFO_COLL_MASK     0x0000FFFFu
#define KZ_AR_ERR_INFO_PHASE_SHIFT   16
#define KZ_AR_ERR_INFO_PHASE_MASK    0x00070000u
#define KZ_AR_ERR_INFO_STEP_SHIFT    19
#define KZ_AR_ERR_INFO_STEP_MASK     0x00780000u
#define KZ_AR_ERR_INFO_CAUSE_SHIFT   23
#define KZ_AR_ERR_INFO_CAUSE_MASK    0x07800000u
#define KZ_AR_ERR_INFO_REMOTE_SHIFT  27
#define KZ_AR_ERR_INFO_REMOTE_MASK   0x78000000u
#define KZ_AR_ERR_INFO_VALID         0x80000000u

/* ERR_PEER */
#define KZ_AR_ERR_PEER_PEER_SHIFT    0
#define KZ_AR_ERR_PEER_PEER_MASK     0x00000FFFu
#define KZ_AR_ERR_PEER_ORIGIN_SHIFT  16
#define KZ_AR_ERR_PEER_ORIGIN_MASK   0x0FFF0000u

/* IRQ_STATUS (sticky, write 1 to clear) and IRQ_ENABLE (reset 0) */
#define KZ_AR_IRQ_COMPLETION  0x00000001u
#define KZ_AR_IRQ_HALTED      0x00000002u
#define KZ_AR_IRQ_ABORT       0x00000004u
#define KZ_AR_IRQ_ALL         0x00000007u

/* Counters saturate at this value and clear on any write */
#define KZ_AR_COUNTER_MAX  0xFFFFFFFFu

/* Counter indices, for KZ_AR_REG_COUNTER */
#define KZ_AR_CNT_DATA_SENT      0u
#define KZ_AR_CNT_DATA_RECV      1u
#define KZ_AR_CNT_CTRL_SENT      2u
#define KZ_AR_CNT_CTRL_RECV      3u
#define KZ_AR_CNT_RETRANSMIT     4u
#define KZ_AR_CNT_WAIT_SENT      5u
#define KZ_AR_CNT_WAIT_RECV      6u
#define KZ_AR_CNT_PROBE_SENT     7u
#define KZ_AR_CNT_PROBE_RECV     8u
#define KZ_AR_CNT_ABORT_SENT     9u
#define KZ_AR_CNT_ABORT_RELAYED  10u
#define KZ_AR_CNT_DUPLICATE      11u
#define KZ_AR_CNT_EARLY_KEPT     12u
#define KZ_AR_CNT_EARLY_DROPPED  13u
#define KZ_AR_CNT_STALE          14u
#define KZ_AR_CNT_EJECTED        15u
#define KZ_AR_CNT_HOST_COLL_BIT  16u
#define KZ_AR_CNT_MEM_ERROR      17u
#define KZ_AR_NUM_COUNTERS       18u

#endif /* KZ_AR_REGS_H */
