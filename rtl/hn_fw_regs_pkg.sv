// ============================================================================
// hn_fw_regs_pkg.sv : firmware register identifiers and address decode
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

  // ==========================================================================
  // Address decode
  // ==========================================================================

  function automatic reg_e decode(input logic [APB_ADDR_W-1:0] addr);
    reg_e r;
    r = R_NONE;
    if (addr[1:0] == 2'b00) begin
      unique case (addr)
        hn_regs_pkg::FW_ID:           r = R_ID;
        hn_regs_pkg::FW_VERSION:      r = R_VERSION;
        hn_regs_pkg::FW_NUM_FUNC:     r = R_NUM_FUNC;
        hn_regs_pkg::FW_NUM_VQ:       r = R_NUM_VQ;
        hn_regs_pkg::FW_NUM_VI:       r = R_NUM_VI;
        hn_regs_pkg::FW_NUM_TAGS:     r = R_NUM_TAGS;
        hn_regs_pkg::FW_DEPTHS:       r = R_DEPTHS;
        hn_regs_pkg::FW_IRQ_STATUS:   r = R_IRQ_STATUS;
        hn_regs_pkg::FW_IRQ_ENABLE:   r = R_IRQ_ENABLE;
        hn_regs_pkg::FW_MBOX_STATUS:  r = R_MBOX_STATUS;
        hn_regs_pkg::FW_MBOX_HEAD:    r = R_MBOX_HEAD;
        hn_regs_pkg::FW_MBOX_POP:     r = R_MBOX_POP;
        hn_regs_pkg::FW_CPL_TAG:      r = R_CPL_TAG;
        hn_regs_pkg::FW_CPL_DW0:      r = R_CPL_DW0;
        hn_regs_pkg::FW_CPL_STATUS:   r = R_CPL_STATUS;
        hn_regs_pkg::FW_XFER_TAG:     r = R_XFER_TAG;
        hn_regs_pkg::FW_XFER_HANDLE:  r = R_XFER_HANDLE;
        hn_regs_pkg::FW_XFER_OFFSET:  r = R_XFER_OFFSET;
        hn_regs_pkg::FW_XFER_LEN:     r = R_XFER_LEN;
        hn_regs_pkg::FW_XFER_TOTAL:   r = R_XFER_TOTAL;
        hn_regs_pkg::FW_XFER_GO:      r = R_XFER_GO;
        hn_regs_pkg::FW_XFER_STATUS:  r = R_XFER_STATUS;
        hn_regs_pkg::FW_ABORT:        r = R_ABORT;
        hn_regs_pkg::FW_RSC_CMD:      r = R_RSC_CMD;
        hn_regs_pkg::FW_RSC_GO:       r = R_RSC_GO;
        hn_regs_pkg::FW_RSC_STATUS:   r = R_RSC_STATUS;
        hn_regs_pkg::FW_RSC_DATA:     r = R_RSC_DATA;
        hn_regs_pkg::FW_QCMD_TAG:     r = R_QCMD_TAG;
        hn_regs_pkg::FW_QCMD_OP:      r = R_QCMD_OP;
        hn_regs_pkg::FW_QCMD_BASE_LO: r = R_QCMD_BASE_LO;
        hn_regs_pkg::FW_QCMD_BASE_HI: r = R_QCMD_BASE_HI;
        hn_regs_pkg::FW_QCMD_SIZE:    r = R_QCMD_SIZE;
        hn_regs_pkg::FW_QCMD_ATTR:    r = R_QCMD_ATTR;
        hn_regs_pkg::FW_QCMD_GO:      r = R_QCMD_GO;
        hn_regs_pkg::FW_QCMD_STATUS:  r = R_QCMD_STATUS;
        hn_regs_pkg::FW_FUNC_SEL:     r = R_FUNC_SEL;
        hn_regs_pkg::FW_ARB_CFG:      r = R_ARB_CFG;
        hn_regs_pkg::FW_ARB_PRIO:     r = R_ARB_PRIO;
        hn_regs_pkg::FW_TAG_LIMIT:    r = R_TAG_LIMIT;
        hn_regs_pkg::FW_COAL_CFG:     r = R_COAL_CFG;
        hn_regs_pkg::FW_PS_SET:       r = R_PS_SET;
        hn_regs_pkg::FW_CFG_APPLY:    r = R_CFG_APPLY;
        hn_regs_pkg::FW_FUNC_STATE:   r = R_FUNC_STATE;
        hn_regs_pkg::FW_COAL_VEC:     r = R_COAL_VEC;
        hn_regs_pkg::FW_PARK_CAP:     r = R_PARK_CAP;
        hn_regs_pkg::FW_TIMEOUT:      r = R_TIMEOUT;
        hn_regs_pkg::FW_PWR_IDLE:     r = R_PWR_IDLE;
        hn_regs_pkg::FW_PWR_APST:     r = R_PWR_APST;
        hn_regs_pkg::FW_SHN_ACK:      r = R_SHN_ACK;
        hn_regs_pkg::FW_ONLINE_LO:    r = R_ONLINE_LO;
        hn_regs_pkg::FW_ONLINE_HI:    r = R_ONLINE_HI;
        hn_regs_pkg::FW_RDY_LO:       r = R_RDY_LO;
        hn_regs_pkg::FW_RDY_HI:       r = R_RDY_HI;
        hn_regs_pkg::FW_EVT_STATUS:   r = R_EVT_STATUS;
        hn_regs_pkg::FW_EVT_HEAD:     r = R_EVT_HEAD;
        hn_regs_pkg::FW_EVT_POP:      r = R_EVT_POP;
        hn_regs_pkg::FW_EVT_ACK:      r = R_EVT_ACK;
        default: begin
          if ((addr >= hn_regs_pkg::FW_MBOX_SQE)
              && (addr < hn_regs_pkg::FW_MBOX_SQE + APB_ADDR_W'(4 * hn_regs_pkg::MBOX_SQE_DW))) begin
            r = R_MBOX_SQE;
          end
        end
      endcase
    end
    return r;
  endfunction

  function automatic access_e reg_access(input reg_e r);
    access_e a;
    unique case (r)
      R_IRQ_STATUS, R_IRQ_ENABLE, R_CPL_TAG, R_CPL_DW0, R_XFER_TAG, R_XFER_HANDLE,
      R_XFER_OFFSET, R_XFER_LEN, R_XFER_TOTAL, R_RSC_CMD, R_QCMD_TAG, R_QCMD_OP,
      R_QCMD_BASE_LO, R_QCMD_BASE_HI, R_QCMD_SIZE, R_QCMD_ATTR, R_FUNC_SEL, R_ARB_CFG,
      R_ARB_PRIO, R_TAG_LIMIT, R_COAL_CFG, R_PS_SET, R_TIMEOUT, R_PWR_IDLE,
      R_PWR_APST, R_PARK_CAP:
      a = ACC_RW;
      R_MBOX_POP, R_CPL_STATUS, R_XFER_GO, R_ABORT, R_RSC_GO, R_QCMD_GO, R_CFG_APPLY,
      R_COAL_VEC, R_SHN_ACK, R_EVT_POP, R_EVT_ACK:
      a = ACC_WO;
      default: a = ACC_RO;
    endcase
    return a;
  endfunction

endpackage
