#ifndef SQS_ERU_REGS_H
#define SQS_ERU_REGS_H

/* register offsets */
#define SQS_ERU_ID                  0x000u
#define SQS_ERU_CFG                 0x004u
#define SQS_ERU_STATUS              0x008u
#define SQS_ERU_CMD_ARG0            0x010u
#define SQS_ERU_CMD_ARG1            0x014u
#define SQS_ERU_CMD                 0x018u
#define SQS_ERU_FIFO_STATUS         0x01Cu
#define SQS_ERU_DONE                0x020u
#define SQS_ERU_IRQ_STATUS          0x030u
#define SQS_ERU_IRQ_ENABLE          0x034u
#define SQS_ERU_CAUSE_STATUS(cause) (0x040u + 4u * (cause))
#define SQS_ERU_SEVERITY            0x060u
#define SQS_ERU_SHN_TIMEOUT         0x080u
#define SQS_ERU_QSC_TIMEOUT         0x084u
#define SQS_ERU_ENG_WDG             0x088u
#define SQS_ERU_Q_WDG               0x08Cu
#define SQS_ERU_DROP_CNT(kind)      (0x100u + 4u * (kind))
#define SQS_ERU_ABORT_CNT           0x120u
#define SQS_ERU_EVENT_CNT           0x124u
#define SQS_ERU_LOST_CNT            0x128u
#define SQS_ERU_LOG_WPTR            0x140u
#define SQS_ERU_LOG_LO(entry)       (0x400u + 8u * (entry))
#define SQS_ERU_LOG_HI(entry)       (0x404u + 8u * (entry))

#define SQS_ERU_NUM_CAUSE           8u
#define SQS_ERU_NUM_DROP            8u
#define SQS_ERU_LOG_DEPTH           64u
#define SQS_ERU_FIFO_DEPTH          8u

/* reset values */
#define SQS_ERU_ID_VALUE            0x53514552u
#define SQS_ERU_SEVERITY_RESET      0x001F02F5u
#define SQS_ERU_SHN_TIMEOUT_RESET   0x00010000u
#define SQS_ERU_QSC_TIMEOUT_RESET   0x00004000u

/* CFG */
#define SQS_ERU_CFG_NUM_TAGS_SHIFT  0
#define SQS_ERU_CFG_NUM_TAGS_MASK   0x0000FFFFu
#define SQS_ERU_CFG_NUM_IOQ_SHIFT   16
#define SQS_ERU_CFG_NUM_IOQ_MASK    0x00FF0000u
#define SQS_ERU_CFG_NUM_DMA_SHIFT   24
#define SQS_ERU_CFG_NUM_DMA_MASK    0xFF000000u

/* STATUS */
#define SQS_ERU_STATUS_RDY          0x00000001u
#define SQS_ERU_STATUS_CFS          0x00000002u
#define SQS_ERU_STATUS_SHST_SHIFT   2
#define SQS_ERU_STATUS_SHST_MASK    0x0000000Cu
#define SQS_ERU_STATUS_NSSRO        0x00000010u
#define SQS_ERU_STATUS_STATE_SHIFT  8
#define SQS_ERU_STATUS_STATE_MASK   0x00000F00u
#define SQS_ERU_STATUS_FATAL        0x00001000u

/* CMD_ARG0, CMD_ARG1 */
#define SQS_ERU_CMD_ARG0_SQID_SHIFT 0
#define SQS_ERU_CMD_ARG0_SQID_MASK  0x000000FFu
#define SQS_ERU_CMD_ARG0_CQID_SHIFT 8
#define SQS_ERU_CMD_ARG0_CQID_MASK  0x0000FF00u
#define SQS_ERU_CMD_ARG0_ENG_SHIFT  16
#define SQS_ERU_CMD_ARG0_ENG_MASK   0x000F0000u
#define SQS_ERU_CMD_ARG1_CID_SHIFT  0
#define SQS_ERU_CMD_ARG1_CID_MASK   0x0000FFFFu

/* CMD */
#define SQS_ERU_CMD_OP_SHIFT        0
#define SQS_ERU_CMD_OP_MASK         0x0000000Fu
#define SQS_ERU_CMD_TICKET_SHIFT    8
#define SQS_ERU_CMD_TICKET_MASK     0x0000FF00u

/* FIFO_STATUS */
#define SQS_ERU_FIFO_CMD_COUNT_SHIFT  0
#define SQS_ERU_FIFO_CMD_COUNT_MASK   0x0000000Fu
#define SQS_ERU_FIFO_DONE_COUNT_SHIFT 8
#define SQS_ERU_FIFO_DONE_COUNT_MASK  0x00000F00u

/* DONE, popped by the read */
#define SQS_ERU_DONE_TICKET_SHIFT   0
#define SQS_ERU_DONE_TICKET_MASK    0x000000FFu
#define SQS_ERU_DONE_OP_SHIFT       8
#define SQS_ERU_DONE_OP_MASK        0x00000F00u
#define SQS_ERU_DONE_RESULT_SHIFT   12
#define SQS_ERU_DONE_RESULT_MASK    0x00007000u
#define SQS_ERU_DONE_QID_SHIFT      16
#define SQS_ERU_DONE_QID_MASK       0x00FF0000u
#define SQS_ERU_DONE_VALID          0x80000000u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define SQS_ERU_IRQ_DONE            0x00000001u
#define SQS_ERU_IRQ_EVENT           0x00000002u
#define SQS_ERU_IRQ_FATAL           0x00000004u
#define SQS_ERU_IRQ_LOST            0x00000008u

/* CAUSE_STATUS */
#define SQS_ERU_CAUSE_STATUS_MASK   0x0000FFFFu

/* SEVERITY, two bits per event class */
#define SQS_ERU_SEVERITY_SHIFT(cls) (2u * (cls))
#define SQS_ERU_SEVERITY_MASK(cls)  (0x3u << SQS_ERU_SEVERITY_SHIFT(cls))

/* LOG_WPTR */
#define SQS_ERU_LOG_WPTR_MASK       0x0000007Fu
#define SQS_ERU_LOG_INDEX_MASK      0x0000003Fu

/* log entry, high word; the low word is the time stamp */
#define SQS_ERU_LOG_CLASS_SHIFT     0
#define SQS_ERU_LOG_CLASS_MASK      0x0000000Fu
#define SQS_ERU_LOG_SEV_SHIFT       4
#define SQS_ERU_LOG_SEV_MASK        0x00000030u
#define SQS_ERU_LOG_SOURCE_SHIFT    6
#define SQS_ERU_LOG_SOURCE_MASK     0x000007C0u
#define SQS_ERU_LOG_ID_QID          0x00000800u
#define SQS_ERU_LOG_ID_SHIFT        12
#define SQS_ERU_LOG_ID_MASK         0x00FFF000u
#define SQS_ERU_LOG_SOURCE_NONE     31u

/* firmware command ops */
#define SQS_ERU_OP_NOP              0u
#define SQS_ERU_OP_CREATE_SQ        1u
#define SQS_ERU_OP_CREATE_CQ        2u
#define SQS_ERU_OP_DELETE_SQ        3u
#define SQS_ERU_OP_DELETE_CQ        4u
#define SQS_ERU_OP_ABORT            5u
#define SQS_ERU_OP_RESET_ENGINE     6u
#define SQS_ERU_OP_QUEUE_FAULT      7u

/* done results */
#define SQS_ERU_RES_OK              0u
#define SQS_ERU_RES_NOT_FOUND       1u
#define SQS_ERU_RES_REFUSED         2u
#define SQS_ERU_RES_FLUSHED         3u
#define SQS_ERU_RES_INVALID         4u

/* abort causes, index of CAUSE_STATUS */
#define SQS_ERU_CAUSE_SQ_DELETED    0u
#define SQS_ERU_CAUSE_ABORT_REQ     1u
#define SQS_ERU_CAUSE_DATA_ERR      2u
#define SQS_ERU_CAUSE_ENG_RESET     3u
#define SQS_ERU_CAUSE_QUEUE_FAULT   4u

/* event classes */
#define SQS_ERU_EV_SLVERR           0u
#define SQS_ERU_EV_DECERR           1u
#define SQS_ERU_EV_PARITY           2u
#define SQS_ERU_EV_ENG_WDG          3u
#define SQS_ERU_EV_Q_WDG            4u
#define SQS_ERU_EV_PROTO_INSERT     5u
#define SQS_ERU_EV_PROTO_DONE       6u
#define SQS_ERU_EV_PROTO_BIND       7u
#define SQS_ERU_EV_QSC_TIMEOUT      8u
#define SQS_ERU_EV_LOST_ACTION      9u
#define SQS_ERU_EV_DONE_ERR         10u

/* severities */
#define SQS_ERU_SEV_LOG             0u
#define SQS_ERU_SEV_COMMAND         1u
#define SQS_ERU_SEV_QUEUE           2u
#define SQS_ERU_SEV_FATAL           3u

/* drop counter kinds, index of DROP_CNT */
#define SQS_ERU_DROP_INS_REFUSED    0u
#define SQS_ERU_DROP_DESC           1u
#define SQS_ERU_DROP_DONE           2u
#define SQS_ERU_DROP_CPL            3u
#define SQS_ERU_DROP_DESC_SILENT    4u
#define SQS_ERU_DROP_FENCE_ACK      5u

/* controller states in STATUS */
#define SQS_ERU_STATE_DISABLED      0u
#define SQS_ERU_STATE_ENABLING      1u
#define SQS_ERU_STATE_READY         2u
#define SQS_ERU_STATE_SHN_WAIT      3u
#define SQS_ERU_STATE_SHN_DONE      4u
#define SQS_ERU_STATE_RESETTING     5u
#define SQS_ERU_STATE_FATAL         6u

/* CSTS.SHST */
#define SQS_ERU_SHST_NORMAL         0u
#define SQS_ERU_SHST_PROCESSING     1u
#define SQS_ERU_SHST_COMPLETE       2u

#endif
