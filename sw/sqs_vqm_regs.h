#ifndef SQS_VQM_REGS_H
#define SQS_VQM_REGS_H

/* register offsets */
#define SQS_VQM_INT_STATUS            0x000u
#define SQS_VQM_INT_ENABLE            0x004u
#define SQS_VQM_SHN_TIMEOUT           0x008u
#define SQS_VQM_CMD_A                 0x010u
#define SQS_VQM_CMD_B                 0x014u
#define SQS_VQM_CMD_C                 0x018u
#define SQS_VQM_CMD_PUSH              0x01Cu
#define SQS_VQM_CMD_STATUS            0x020u
#define SQS_VQM_DONE                  0x030u
#define SQS_VQM_DONE_POP              0x034u
#define SQS_VQM_DBERR_INFO            0x040u
#define SQS_VQM_DBERR_VALUE           0x044u
#define SQS_VQM_DBERR_POP             0x048u
#define SQS_VQM_COUNT(kind)           (0x080u + 4u * (kind))
#define SQS_VQM_FN_ONLINE(fn)         (0x800u + 32u * (fn))
#define SQS_VQM_FN_RANGE(fn)          (0x804u + 32u * (fn))
#define SQS_VQM_FN_MIN(fn)            (0x808u + 32u * (fn))
#define SQS_VQM_FN_CAP(fn)            (0x80Cu + 32u * (fn))
#define SQS_VQM_FN_WEIGHT(fn)         (0x810u + 32u * (fn))
#define SQS_VQM_FN_STATUS(fn)         (0x814u + 32u * (fn))
#define SQS_VQM_FN_INFLIGHT(fn)       (0x818u + 32u * (fn))

#define SQS_VQM_FIFO_DEPTH            8u
#define SQS_VQM_SHN_TIMEOUT_RESET     0x00010000u

/* INT_STATUS, INT_ENABLE */
#define SQS_VQM_INT_DONE              0x00000001u
#define SQS_VQM_INT_DBERR             0x00000002u
#define SQS_VQM_INT_DB_LOST           0x00000004u
#define SQS_VQM_INT_FN_FATAL          0x00000008u

/* CMD_A, CMD_B, CMD_C */
#define SQS_VQM_CMD_A_OP_SHIFT        0
#define SQS_VQM_CMD_A_OP_MASK         0x0000000Fu
#define SQS_VQM_CMD_A_FN_SHIFT        8
#define SQS_VQM_CMD_A_FN_MASK         0x00003F00u
#define SQS_VQM_CMD_A_TICKET_SHIFT    24
#define SQS_VQM_CMD_A_TICKET_MASK     0xFF000000u
#define SQS_VQM_CMD_B_VQID_SHIFT      0
#define SQS_VQM_CMD_B_VQID_MASK       0x000000FFu
#define SQS_VQM_CMD_B_CQ_VQID_SHIFT   16
#define SQS_VQM_CMD_B_CQ_VQID_MASK    0x00FF0000u
#define SQS_VQM_CMD_C_SIZE_MASK       0x0000FFFFu

/* command ops and results, shared with Squaresail-ERU */
#define SQS_VQM_OP_CREATE_SQ          1u
#define SQS_VQM_OP_CREATE_CQ          2u
#define SQS_VQM_OP_DELETE_SQ          3u
#define SQS_VQM_OP_DELETE_CQ          4u
#define SQS_VQM_RES_OK                0u
#define SQS_VQM_RES_NOT_FOUND         1u
#define SQS_VQM_RES_REFUSED           2u
#define SQS_VQM_RES_FLUSHED           3u
#define SQS_VQM_RES_INVALID           4u

/* CMD_STATUS */
#define SQS_VQM_CMD_STATUS_CMDS_MASK  0x0000000Fu
#define SQS_VQM_CMD_STATUS_DONES_SHIFT 8
#define SQS_VQM_CMD_STATUS_DONES_MASK 0x00000F00u

/* DONE */
#define SQS_VQM_DONE_VALID            0x80000000u
#define SQS_VQM_DONE_RESULT_SHIFT     28
#define SQS_VQM_DONE_RESULT_MASK      0x70000000u
#define SQS_VQM_DONE_OP_SHIFT         24
#define SQS_VQM_DONE_OP_MASK          0x0F000000u
#define SQS_VQM_DONE_FN_SHIFT         16
#define SQS_VQM_DONE_FN_MASK          0x003F0000u
#define SQS_VQM_DONE_VQID_SHIFT       8
#define SQS_VQM_DONE_VQID_MASK        0x0000FF00u
#define SQS_VQM_DONE_TICKET_MASK      0x000000FFu

/* DBERR_INFO */
#define SQS_VQM_DBERR_VALID           0x80000000u
#define SQS_VQM_DBERR_KIND_VALUE      0x40000000u
#define SQS_VQM_DBERR_FN_SHIFT        24
#define SQS_VQM_DBERR_FN_MASK         0x3F000000u
#define SQS_VQM_DBERR_INDEX_MASK      0x000001FFu

/* counters */
#define SQS_VQM_CNT_DB_DROP           0u
#define SQS_VQM_CNT_DB_ERR            1u
#define SQS_VQM_CNT_DB_LOST           2u
#define SQS_VQM_CNT_CPL_DROP          3u
#define SQS_VQM_CNT_FETCH_DROP        4u
#define SQS_VQM_CNT_INS_REFUSE        5u
#define SQS_VQM_CNT_CMD_REFUSE        6u
#define SQS_VQM_CNT_FN_FATAL          7u

/* FN_RANGE */
#define SQS_VQM_FN_RANGE_BASE_MASK    0x000000FFu
#define SQS_VQM_FN_RANGE_COUNT_SHIFT  16
#define SQS_VQM_FN_RANGE_COUNT_MASK   0x00FF0000u

/* FN_STATUS */
#define SQS_VQM_FN_STATUS_STATE_MASK  0x0000000Fu
#define SQS_VQM_FN_STATUS_RDY         0x00000010u
#define SQS_VQM_FN_STATUS_CFS         0x00000020u
#define SQS_VQM_FN_STATUS_SHST_SHIFT  6
#define SQS_VQM_FN_STATUS_SHST_MASK   0x000000C0u

/* function states */
#define SQS_VQM_FN_DISABLED           0u
#define SQS_VQM_FN_ENABLING           1u
#define SQS_VQM_FN_READY              2u
#define SQS_VQM_FN_SHN_WAIT           3u
#define SQS_VQM_FN_SHN_DONE           4u
#define SQS_VQM_FN_RESETTING          5u
#define SQS_VQM_FN_FAILED             6u
#define SQS_VQM_FN_FLR_DONE           7u

#endif
