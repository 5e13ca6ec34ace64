// ============================================================================
// hn_fw_regs_pkg.sv : firmware register identifiers and access kinds
// ============================================================================

package hn_fw_regs_pkg;

  import hn_pkg::*;

  // ==========================================================================
  // Register identifiers
  // ==========================================================================

  typedef enum logic [5:0] {
    R_NONE,
    R_ID,
    R_VERSION,
    R_NUM_FUNC,
    R_NUM_VQ,
    R_NUM_VI,
    R_NUM_TAGS,
    R_DEPTHS,
    R_IRQ_STATUS,
    R_IRQ_ENABLE,
    R_MBOX_STATUS,
    R_MBOX_HEAD,
    R_MBOX_POP,
    R_MBOX_SQE,
    R_CPL_TAG,
    R_CPL_DW0,
    R_CPL_STATUS,
    R_XFER_TAG,
    R_XFER_HANDLE,
    R_XFER_OFFSET,
    R_XFER_LEN,
    R_XFER_TOTAL,
    R_XFER_GO,
    R_XFER_STATUS,
    R_ABORT,
    R_RSC_CMD,
    R_RSC_GO,
    R_RSC_STATUS,
    R_RSC_DATA,
    R_QCMD_TAG,
    R_QCMD_OP,
    R_QCMD_BASE_LO,
    R_QCMD_BASE_HI,
    R_QCMD_SIZE,
    R_QCMD_ATTR,
    R_QCMD_GO,
    R_QCMD_STATUS,
    R_FUNC_SEL,
    R_ARB_CFG,
    R_ARB_PRIO,
    R_TAG_LIMIT,
    R_COAL_CFG,
    R_PS_SET,
    R_CFG_APPLY,
    R_FUNC_STATE,
    R_COAL_VEC,
    R_PARK_CAP,
    R_TIMEOUT,
    R_PWR_IDLE,
    R_PWR_APST,
    R_SHN_ACK,
    R_ONLINE_LO,
    R_ONLINE_HI,
    R_RDY_LO,
    R_RDY_HI,
    R_SLOT_LIMIT,
    R_EVT_STATUS,
    R_EVT_HEAD,
    R_EVT_POP,
    R_EVT_ACK
  } reg_e;

  typedef enum logic [1:0] {
    ACC_RO = 2'd0,
    ACC_WO = 2'd1,
    ACC_RW = 2'd2
  } access_e;

endpackage
