/* ==========================================================================
 * hn_regs.h : host BAR and firmware register maps
 * ========================================================================== */

#ifndef HN_REGS_H
#define HN_REGS_H

/* ==========================================================================
 * Host register BAR
 * ========================================================================== */

#define HN_REG_CAP      0x0000u /* 64-bit, read-only */
#define HN_REG_VS       0x0008u
#define HN_REG_INTMS    0x000Cu /* reserved, MSI-X only */
#define HN_REG_INTMC    0x0010u /* reserved, MSI-X only */
#define HN_REG_CC       0x0014u
#define HN_REG_CSTS     0x001Cu
#define HN_REG_AQA      0x0024u
#define HN_REG_ASQ      0x0028u /* 64-bit */
#define HN_REG_ACQ      0x0030u /* 64-bit */
#define HN_REG_DB_BASE  0x1000u
/* Last doorbell offset: queue identifiers 0 to 1023, cut at the end of the
 * 64 KiB BAR when the stride is 32 bytes */
#define HN_REG_DB_LIMIT \
  ((HN_REG_DB_BASE + 2048u * HN_DB_STRIDE - 1u) > 0xFFFFu \
       ? 0xFFFFu : (HN_REG_DB_BASE + 2048u * HN_DB_STRIDE - 1u))

/* CAP fields */
#define HN_CAP_MQES_SHIFT   0
#define HN_CAP_MQES_MASK    0x000000000000FFFFull
#define HN_CAP_CQR          0x0000000000010000ull
#define HN_CAP_AMS_SHIFT    17
#define HN_CAP_AMS_MASK     0x0000000000060000ull
#define HN_CAP_TO_SHIFT     24
#define HN_CAP_TO_MASK      0x00000000FF000000ull
#define HN_CAP_DSTRD_SHIFT  32
#define HN_CAP_DSTRD_MASK   0x0000000F00000000ull
#define HN_CAP_NSSRS        0x0000001000000000ull
#define HN_CAP_CSS_SHIFT    37
#define HN_CAP_CSS_MASK     0x00001FE000000000ull
#define HN_CAP_BPS          0x0000200000000000ull
#define HN_CAP_MPSMIN_SHIFT 48
#define HN_CAP_MPSMIN_MASK  0x000F000000000000ull
#define HN_CAP_MPSMAX_SHIFT 52
#define HN_CAP_MPSMAX_MASK  0x00F0000000000000ull

/* DSTRD parameter of hn_nvme_fe, 0 to 3; define it to match a build that
 * does not use the default */
#ifndef HN_CAP_DSTRD_VAL
#define HN_CAP_DSTRD_VAL    0u
#endif

/* Values of both builds */
#define HN_CAP_VALUE \
  (0x0000002014030FFFull | ((unsigned long long)(HN_CAP_DSTRD_VAL) << HN_CAP_DSTRD_SHIFT))
#define HN_CAP_MQES_VAL     4095u
#define HN_CAP_TO_VAL       20u /* 500 ms units */
#define HN_VS_VALUE         0x00010300u

/* CC fields */
#define HN_CC_EN            0x00000001u
#define HN_CC_CSS_SHIFT     4
#define HN_CC_CSS_MASK      0x00000070u
#define HN_CC_MPS_SHIFT     7
#define HN_CC_MPS_MASK      0x00000780u
#define HN_CC_AMS_SHIFT     11
#define HN_CC_AMS_MASK      0x00003800u
#define HN_CC_SHN_SHIFT     14
#define HN_CC_SHN_MASK      0x0000C000u
#define HN_CC_IOSQES_SHIFT  16
#define HN_CC_IOSQES_MASK   0x000F0000u
#define HN_CC_IOCQES_SHIFT  20
#define HN_CC_IOCQES_MASK   0x00F00000u
#define HN_CC_WMASK         0x00FFFFF1u

#define HN_CC_AMS_RR        0u
#define HN_CC_AMS_WRR       1u
#define HN_CC_SHN_NONE      0u
#define HN_CC_SHN_NORMAL    1u
#define HN_CC_SHN_ABRUPT    2u

/* CSTS fields */
#define HN_CSTS_RDY         0x00000001u
#define HN_CSTS_CFS         0x00000002u
#define HN_CSTS_SHST_SHIFT  2
#define HN_CSTS_SHST_MASK   0x0000000Cu
#define HN_SHST_NORMAL      0u
#define HN_SHST_OCCURRING   1u
#define HN_SHST_COMPLETE    2u

/* AQA fields, 0-based sizes */
#define HN_AQA_ASQS_SHIFT   0
#define HN_AQA_ASQS_MASK    0x00000FFFu
#define HN_AQA_ACQS_SHIFT   16
#define HN_AQA_ACQS_MASK    0x0FFF0000u

/* ASQ and ACQ keep address bits 63:12 */
#define HN_AQ_BASE_MASK     0xFFFFFFFFFFFFF000ull

/* Doorbells at stride 4 << CAP.DSTRD */
#define HN_DB_STRIDE        (4u << HN_CAP_DSTRD_VAL)
#define HN_SQ_TAIL_DB(qid)  (HN_REG_DB_BASE + (2u * (qid)) * HN_DB_STRIDE)
#define HN_CQ_HEAD_DB(qid)  (HN_REG_DB_BASE + (2u * (qid) + 1u) * HN_DB_STRIDE)

/* ==========================================================================
 * MSI-X BAR
 * ========================================================================== */

#define HN_MSIX_TABLE_BASE  0x0000u
#define HN_MSIX_PBA_BASE    0x4000u
#define HN_MSIX_LIMIT       0x7FFFu
#define HN_MSIX_ENTRY_SIZE  16u

#define HN_MSIX_ADDR_LO     0x0u
#define HN_MSIX_ADDR_HI     0x4u
#define HN_MSIX_DATA        0x8u
#define HN_MSIX_VCTRL       0xCu
#define HN_MSIX_VCTRL_MASK  0x00000001u

#define HN_MSIX_ENTRY(v)    (HN_MSIX_TABLE_BASE + (v) * HN_MSIX_ENTRY_SIZE)
#define HN_MSIX_PBA_QW(v)   (HN_MSIX_PBA_BASE + ((v) / 64u) * 8u)

/* ==========================================================================
 * Firmware APB map
 * ========================================================================== */

/* Identification, read-only */
#define HN_FW_ID            0x0000u
#define HN_FW_VERSION       0x0004u
#define HN_FW_NUM_FUNC      0x0008u
#define HN_FW_NUM_VQ        0x000Cu
#define HN_FW_NUM_VI        0x0010u
#define HN_FW_NUM_TAGS      0x0014u
#define HN_FW_DEPTHS        0x0018u

/* Interrupt */
#define HN_FW_IRQ_STATUS    0x0040u /* write 1 to clear */
#define HN_FW_IRQ_ENABLE    0x0044u

/* Mailbox */
#define HN_FW_MBOX_STATUS   0x0080u
#define HN_FW_MBOX_HEAD     0x0084u
#define HN_FW_MBOX_POP      0x0088u
#define HN_FW_MBOX_SQE(n)   (0x00C0u + 4u * (n))

/* Completion post */
#define HN_FW_CPL_TAG       0x0100u
#define HN_FW_CPL_DW0       0x0104u
#define HN_FW_CPL_STATUS    0x0108u /* the write posts */

/* Firmware data transfer */
#define HN_FW_XFER_TAG      0x0140u
#define HN_FW_XFER_HANDLE   0x0144u
#define HN_FW_XFER_OFFSET   0x0148u
#define HN_FW_XFER_LEN      0x014Cu
#define HN_FW_XFER_TOTAL    0x0150u
#define HN_FW_XFER_GO       0x0154u
#define HN_FW_XFER_STATUS   0x0158u

/* Abort, the write posts */
#define HN_FW_ABORT         0x0180u

/* Resource command */
#define HN_FW_RSC_CMD       0x01C0u
#define HN_FW_RSC_GO        0x01C4u
#define HN_FW_RSC_STATUS    0x01C8u
#define HN_FW_RSC_DATA      0x01CCu

/* Queue command */
#define HN_FW_QCMD_TAG      0x0200u
#define HN_FW_QCMD_OP       0x0204u
#define HN_FW_QCMD_BASE_LO  0x0208u
#define HN_FW_QCMD_BASE_HI  0x020Cu
#define HN_FW_QCMD_SIZE     0x0210u
#define HN_FW_QCMD_ATTR     0x0214u
#define HN_FW_QCMD_GO       0x0218u
#define HN_FW_QCMD_STATUS   0x021Cu

/* Per-function settings, through the function select */
#define HN_FW_FUNC_SEL      0x0240u
#define HN_FW_ARB_CFG       0x0244u
#define HN_FW_ARB_PRIO      0x0248u
#define HN_FW_TAG_LIMIT     0x024Cu
#define HN_FW_COAL_CFG      0x0250u
#define HN_FW_PS_SET        0x0254u
#define HN_FW_CFG_APPLY     0x0258u
#define HN_FW_FUNC_STATE    0x025Cu
#define HN_FW_COAL_VEC      0x0260u
#define HN_FW_PARK_CAP      0x0264u

/* Global settings and function state */
#define HN_FW_TIMEOUT       0x0280u
#define HN_FW_PWR_IDLE      0x0284u
#define HN_FW_PWR_APST      0x0288u
#define HN_FW_SHN_ACK       0x028Cu
#define HN_FW_ONLINE_LO     0x0290u
#define HN_FW_ONLINE_HI     0x0294u
#define HN_FW_RDY_LO        0x0298u
#define HN_FW_RDY_HI        0x029Cu
#define HN_FW_SLOT_LIMIT    0x02A0u

/* Event FIFO */
#define HN_FW_EVT_STATUS    0x02C0u
#define HN_FW_EVT_HEAD      0x02C4u
#define HN_FW_EVT_POP       0x02C8u
#define HN_FW_EVT_ACK       0x02CCu

/* ==========================================================================
 * Firmware register fields
 * ========================================================================== */

#define HN_FW_ID_VALUE      0x484E4645u
#define HN_FW_VERSION_VALUE 0x00010000u

#define HN_DEPTHS_MBOX_MASK 0x000000FFu
#define HN_DEPTHS_EVT_SHIFT 8
#define HN_DEPTHS_EVT_MASK  0x0000FF00u
#define HN_DEPTHS_RSV_SHIFT 16
#define HN_DEPTHS_RSV_MASK  0x00FF0000u

/* Interrupt sources */
#define HN_IRQ_MBOX         0x00000001u
#define HN_IRQ_EVT          0x00000002u
#define HN_IRQ_XFER         0x00000004u
#define HN_IRQ_RSC          0x00000008u
#define HN_IRQ_QCMD         0x00000010u
#define HN_IRQ_ALL          0x0000001Fu

/* Tag and generation, in every register that names a command */
#define HN_TAG_MASK         0x000003FFu
#define HN_GEN_SHIFT        16
#define HN_GEN_MASK         0x000F0000u

/* Mailbox */
#define HN_MBOX_COUNT_MASK  0x0000003Fu
#define HN_MBOX_FUNC_SHIFT  24
#define HN_MBOX_FUNC_MASK   0x3F000000u
#define HN_MBOX_VALID       0x80000000u

/* Completion status, the CQE status field without the phase tag */
#define HN_STATUS_MASK      0x00007FFFu
#define HN_STATUS_SC_MASK   0x000000FFu
#define HN_STATUS_SCT_SHIFT 8
#define HN_STATUS_SCT_MASK  0x00000700u
#define HN_STATUS_CRD_SHIFT 11
#define HN_STATUS_CRD_MASK  0x00001800u
#define HN_STATUS_M         0x00002000u
#define HN_STATUS_DNR       0x00004000u
#define HN_STATUS(sct, sc)  ((((sct) & 0x7u) << HN_STATUS_SCT_SHIFT) | ((sc) & 0xFFu))

/* Status codes used by the block */
#define HN_SCT_GENERIC          0x0u
#define HN_SCT_CMD_SPECIFIC     0x1u
#define HN_SC_SUCCESS           0x00u
#define HN_SC_INVALID_OPCODE    0x01u
#define HN_SC_INVALID_FIELD     0x02u
#define HN_SC_DATA_XFER_ERROR   0x04u
#define HN_SC_ABORT_REQUESTED   0x07u
#define HN_SC_ABORT_SQ_DELETED  0x08u
#define HN_SC_PRP_OFFSET_INVALID 0x13u
#define HN_SC_CQ_INVALID        0x00u
#define HN_SC_INVALID_QID       0x01u
#define HN_SC_INVALID_QSIZE     0x02u
#define HN_SC_INVALID_IV        0x08u
#define HN_SC_INVALID_QDELETE   0x0Cu
#define HN_SC_INVALID_CTRL_ID   0x1Fu
#define HN_SC_INVALID_SEC_STATE 0x20u
#define HN_SC_INVALID_NUM_RSC   0x21u
#define HN_SC_INVALID_RSC_ID    0x22u

/* Transfer */
#define HN_XFER_DIR_FROM_HOST 0x01000000u
#define HN_XFER_HANDLE_MASK 0x0000FFFFu
#define HN_XFER_OFFSET_MASK 0x001FFFFFu
#define HN_XFER_LEN_MASK    0x000000FFu
#define HN_XFER_LEN_MAX     128u
#define HN_XFER_TOTAL_MASK  0x003FFFFFu
#define HN_XFER_BUSY        0x00000001u
#define HN_XFER_DONE        0x00000002u
#define HN_XFER_ERROR       0x00000004u
#define HN_XFER_REFUSED     0x00000008u

/* Abort */
#define HN_ABORT_FUNC_SHIFT 24
#define HN_ABORT_FUNC_MASK  0x3F000000u
#define HN_ABORT_BY_FUNC    0x80000000u

/* Resource command */
#define HN_RSC_OP_MASK      0x00000007u
#define HN_RSC_TYPE_VI      0x00000010u
#define HN_RSC_FUNC_SHIFT   8
#define HN_RSC_FUNC_MASK    0x00003F00u
#define HN_RSC_COUNT_SHIFT  16
#define HN_RSC_COUNT_MASK   0x03FF0000u
#define HN_RSC_BUSY         0x00000001u
#define HN_RSC_DONE         0x00000002u
#define HN_RSC_REASON_SHIFT 4
#define HN_RSC_REASON_MASK  0x00000070u

#define HN_RSC_OP_SET_COUNT       0u
#define HN_RSC_OP_ONLINE          1u
#define HN_RSC_OP_OFFLINE         2u
#define HN_RSC_OP_QUERY_FUNC      3u
#define HN_RSC_OP_QUERY_POOL      4u
#define HN_RSC_OP_PRIMARY_SET     5u
#define HN_RSC_OP_PRIMARY_RESTORE 6u
#define HN_RSC_OP_QUERY_MAP       7u

#define HN_RSC_OK               0u
#define HN_RSC_ERR_NOT_OFFLINE  1u
#define HN_RSC_ERR_TOO_MANY     2u
#define HN_RSC_ERR_TOO_FEW      3u
#define HN_RSC_ERR_INVALID_CTRL 4u
#define HN_RSC_ERR_SEQUENCE     5u

/* Query data */
#define HN_RSC_DATA_COUNT_MASK    0x000003FFu
#define HN_RSC_DATA_PENDING_SHIFT 16
#define HN_RSC_DATA_PENDING_MASK  0x03FF0000u
#define HN_RSC_DATA_PEND          0x80000000u
#define HN_RSC_DATA_HIT           0x80000000u

/* Queue command */
#define HN_QCMD_OP_MASK     0x00000003u
#define HN_QCMD_FUNC_SHIFT  8
#define HN_QCMD_FUNC_MASK   0x00003F00u
#define HN_QCMD_QID_SHIFT   16
#define HN_QCMD_QID_MASK    0x03FF0000u
#define HN_QCMD_QSIZE_MASK  0x00000FFFu
#define HN_QCMD_CQID_SHIFT  16
#define HN_QCMD_CQID_MASK   0x03FF0000u
#define HN_QCMD_PC          0x00000001u
#define HN_QCMD_IEN         0x00000002u
#define HN_QCMD_PRIO_SHIFT  4
#define HN_QCMD_PRIO_MASK   0x00000030u
#define HN_QCMD_IV_SHIFT    16
#define HN_QCMD_IV_MASK     0x07FF0000u
#define HN_QCMD_BUSY        0x00000001u
#define HN_QCMD_DONE        0x00000002u
#define HN_QCMD_REFUSED     0x00000004u
#define HN_QCMD_STATUS_SHIFT 16
#define HN_QCMD_STATUS_MASK 0x7FFF0000u

#define HN_QCMD_CREATE_SQ   0u
#define HN_QCMD_CREATE_CQ   1u
#define HN_QCMD_DELETE_SQ   2u
#define HN_QCMD_DELETE_CQ   3u

/* Per-function settings */
#define HN_FUNC_SEL_MASK    0x0000003Fu
#define HN_ARB_WEIGHT_MASK  0x000000FFu
#define HN_ARB_BURST_SHIFT  8
#define HN_ARB_BURST_MASK   0x00000700u
#define HN_ARB_LPW_MASK     0x000000FFu
#define HN_ARB_MPW_SHIFT    8
#define HN_ARB_MPW_MASK     0x0000FF00u
#define HN_ARB_HPW_SHIFT    16
#define HN_ARB_HPW_MASK     0x00FF0000u
#define HN_TAG_LIMIT_MASK   0x000007FFu
#define HN_COAL_THR_MASK    0x000000FFu
#define HN_COAL_TIME_SHIFT  8
#define HN_COAL_TIME_MASK   0x0000FF00u
#define HN_PS_MASK          0x0000001Fu
#define HN_APPLY_ARB        0x00000001u
#define HN_APPLY_TAG        0x00000002u
#define HN_APPLY_COAL       0x00000004u
#define HN_APPLY_PS         0x00000008u
#define HN_APPLY_PARK       0x00000010u
#define HN_PARK_CAP_MASK    0x000007FFu
#define HN_STATE_ONLINE     0x00000001u
#define HN_STATE_RDY        0x00000002u
#define HN_STATE_PS_SHIFT   8
#define HN_STATE_PS_MASK    0x00001F00u
#define HN_COAL_VEC_SLOT_MASK 0x000003FFu
#define HN_COAL_VEC_CD      0x00010000u

#define HN_COAL_TIME_CYCLES 38400u

/* Global settings */
#define HN_PWR_IDLE_MASK    0x0000FFFFu
#define HN_PWR_APST_EN      0x80000000u

/* Slot limits, a field of 0 sets no bound */
#define HN_SLOT_FETCH_FUNC_MASK  0x0000001Fu
#define HN_SLOT_FETCH_SQ_SHIFT   8
#define HN_SLOT_FETCH_SQ_MASK    0x00001F00u
#define HN_SLOT_READ_FUNC_SHIFT  16
#define HN_SLOT_READ_FUNC_MASK   0x003F0000u
#define HN_SLOT_LIMIT_RESET      0x00180408u

/* Events */
#define HN_EVT_COUNT_MASK   0x0000007Fu
#define HN_EVT_CODE_MASK    0x0000001Fu
#define HN_EVT_VALID        0x00000080u
#define HN_EVT_FUNC_SHIFT   8
#define HN_EVT_FUNC_MASK    0x00003F00u
#define HN_EVT_INFO_SHIFT   16
#define HN_EVT_INFO_MASK    0xFFFF0000u

#define HN_EVT_INVALID_DB_REG   0u
#define HN_EVT_INVALID_DB_VALUE 1u
#define HN_EVT_SQE_FETCH_ERROR  2u
#define HN_EVT_CQE_WRITE_ERROR  3u
#define HN_EVT_CMD_TIMEOUT      4u
#define HN_EVT_STRAY_CPL        5u
#define HN_EVT_FUNC_RESET       6u
#define HN_EVT_CC_ENABLE        7u
#define HN_EVT_CC_DISABLE       8u
#define HN_EVT_SHUTDOWN         9u
#define HN_EVT_FLR              10u
#define HN_EVT_RESET_DONE       11u
#define HN_EVT_ABORT_DONE       12u

/* Event info fields */
#define HN_INFO_QID_MASK    0x03FFu
#define HN_INFO_CQ          0x8000u
#define HN_INFO_WHOLE_FUNC  0x8000u
#define HN_INFO_KIND_MASK   0x0003u
#define HN_INFO_TAG_MASK    0x03FFu
#define HN_INFO_GEN_SHIFT   10
#define HN_INFO_GEN_MASK    0x3C00u

/* FW_EVT_ACK takes the info field of EVT_FUNC_RESET as it is */
#define HN_EVT_ACK_TAG_MASK  0x000003FFu
#define HN_EVT_ACK_GEN_SHIFT 10
#define HN_EVT_ACK_GEN_MASK  0x00003C00u
#define HN_RESET_KIND_CC      0u
#define HN_RESET_KIND_FLR     1u
#define HN_RESET_KIND_OFFLINE 2u

#endif /* HN_REGS_H */
