// ============================================================================
// hn_fw_regs_dec.sv : firmware register address decode
// ============================================================================

`include "hn_assert.svh"

module hn_fw_regs_dec
  import hn_pkg::*;
  import hn_fw_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic    [APB_ADDR_W-1:0] addr_i,
    output reg_e                     reg_o,
    output access_e                  access_o
);

  localparam logic [APB_ADDR_W-1:0] SQE_END =
      hn_regs_pkg::FW_MBOX_SQE + APB_ADDR_W'(4 * hn_regs_pkg::MBOX_SQE_DW);

  // ==========================================================================
  // Register
  // ==========================================================================

  always_comb begin
    reg_o = R_NONE;
    if (addr_i[1:0] == 2'b00) begin
      unique case (addr_i)
        hn_regs_pkg::FW_ID:           reg_o = R_ID;
        hn_regs_pkg::FW_VERSION:      reg_o = R_VERSION;
        hn_regs_pkg::FW_NUM_FUNC:     reg_o = R_NUM_FUNC;
        hn_regs_pkg::FW_NUM_VQ:       reg_o = R_NUM_VQ;
        hn_regs_pkg::FW_NUM_VI:       reg_o = R_NUM_VI;
        hn_regs_pkg::FW_NUM_TAGS:     reg_o = R_NUM_TAGS;
        hn_regs_pkg::FW_DEPTHS:       reg_o = R_DEPTHS;
        hn_regs_pkg::FW_IRQ_STATUS:   reg_o = R_IRQ_STATUS;
        hn_regs_pkg::FW_IRQ_ENABLE:   reg_o = R_IRQ_ENABLE;
        hn_regs_pkg::FW_MBOX_STATUS:  reg_o = R_MBOX_STATUS;
        hn_regs_pkg::FW_MBOX_HEAD:    reg_o = R_MBOX_HEAD;
        hn_regs_pkg::FW_MBOX_POP:     reg_o = R_MBOX_POP;
        hn_regs_pkg::FW_CPL_TAG:      reg_o = R_CPL_TAG;
        hn_regs_pkg::FW_CPL_DW0:      reg_o = R_CPL_DW0;
        hn_regs_pkg::FW_CPL_STATUS:   reg_o = R_CPL_STATUS;
        hn_regs_pkg::FW_XFER_TAG:     reg_o = R_XFER_TAG;
        hn_regs_pkg::FW_XFER_HANDLE:  reg_o = R_XFER_HANDLE;
        hn_regs_pkg::FW_XFER_OFFSET:  reg_o = R_XFER_OFFSET;
        hn_regs_pkg::FW_XFER_LEN:     reg_o = R_XFER_LEN;
        hn_regs_pkg::FW_XFER_TOTAL:   reg_o = R_XFER_TOTAL;
        hn_regs_pkg::FW_XFER_GO:      reg_o = R_XFER_GO;
        hn_regs_pkg::FW_XFER_STATUS:  reg_o = R_XFER_STATUS;
        hn_regs_pkg::FW_ABORT:        reg_o = R_ABORT;
        hn_regs_pkg::FW_RSC_CMD:      reg_o = R_RSC_CMD;
        hn_regs_pkg::FW_RSC_GO:       reg_o = R_RSC_GO;
        hn_regs_pkg::FW_RSC_STATUS:   reg_o = R_RSC_STATUS;
        hn_regs_pkg::FW_RSC_DATA:     reg_o = R_RSC_DATA;
        hn_regs_pkg::FW_QCMD_TAG:     reg_o = R_QCMD_TAG;
        hn_regs_pkg::FW_QCMD_OP:      reg_o = R_QCMD_OP;
        hn_regs_pkg::FW_QCMD_BASE_LO: reg_o = R_QCMD_BASE_LO;
        hn_regs_pkg::FW_QCMD_BASE_HI: reg_o = R_QCMD_BASE_HI;
        hn_regs_pkg::FW_QCMD_SIZE:    reg_o = R_QCMD_SIZE;
        hn_regs_pkg::FW_QCMD_ATTR:    reg_o = R_QCMD_ATTR;
        hn_regs_pkg::FW_QCMD_GO:      reg_o = R_QCMD_GO;
        hn_regs_pkg::FW_QCMD_STATUS:  reg_o = R_QCMD_STATUS;
        hn_regs_pkg::FW_FUNC_SEL:     reg_o = R_FUNC_SEL;
        hn_regs_pkg::FW_ARB_CFG:      reg_o = R_ARB_CFG;
        hn_regs_pkg::FW_ARB_PRIO:     reg_o = R_ARB_PRIO;
        hn_regs_pkg::FW_TAG_LIMIT:    reg_o = R_TAG_LIMIT;
        hn_regs_pkg::FW_COAL_CFG:     reg_o = R_COAL_CFG;
        hn_regs_pkg::FW_PS_SET:       reg_o = R_PS_SET;
        hn_regs_pkg::FW_CFG_APPLY:    reg_o = R_CFG_APPLY;
        hn_regs_pkg::FW_FUNC_STATE:   reg_o = R_FUNC_STATE;
        hn_regs_pkg::FW_COAL_VEC:     reg_o = R_COAL_VEC;
        hn_regs_pkg::FW_PARK_CAP:     reg_o = R_PARK_CAP;
        hn_regs_pkg::FW_TIMEOUT:      reg_o = R_TIMEOUT;
        hn_regs_pkg::FW_PWR_IDLE:     reg_o = R_PWR_IDLE;
        hn_regs_pkg::FW_PWR_APST:     reg_o = R_PWR_APST;
        hn_regs_pkg::FW_SHN_ACK:      reg_o = R_SHN_ACK;
        hn_regs_pkg::FW_ONLINE_LO:    reg_o = R_ONLINE_LO;
        hn_regs_pkg::FW_ONLINE_HI:    reg_o = R_ONLINE_HI;
        hn_regs_pkg::FW_RDY_LO:       reg_o = R_RDY_LO;
        hn_regs_pkg::FW_RDY_HI:       reg_o = R_RDY_HI;
        hn_regs_pkg::FW_SLOT_LIMIT:   reg_o = R_SLOT_LIMIT;
        hn_regs_pkg::FW_EVT_STATUS:   reg_o = R_EVT_STATUS;
        hn_regs_pkg::FW_EVT_HEAD:     reg_o = R_EVT_HEAD;
        hn_regs_pkg::FW_EVT_POP:      reg_o = R_EVT_POP;
        hn_regs_pkg::FW_EVT_ACK:      reg_o = R_EVT_ACK;
        default: begin
          if ((addr_i >= hn_regs_pkg::FW_MBOX_SQE) && (addr_i < SQE_END)) begin
            reg_o = R_MBOX_SQE;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Access kind
  // ==========================================================================

  always_comb begin
    unique case (reg_o)
      R_IRQ_STATUS, R_IRQ_ENABLE, R_CPL_TAG, R_CPL_DW0, R_XFER_TAG, R_XFER_HANDLE,
      R_XFER_OFFSET, R_XFER_LEN, R_XFER_TOTAL, R_RSC_CMD, R_QCMD_TAG, R_QCMD_OP,
      R_QCMD_BASE_LO, R_QCMD_BASE_HI, R_QCMD_SIZE, R_QCMD_ATTR, R_FUNC_SEL, R_ARB_CFG,
      R_ARB_PRIO, R_TAG_LIMIT, R_COAL_CFG, R_PS_SET, R_TIMEOUT, R_PWR_IDLE,
      R_PWR_APST, R_PARK_CAP, R_SLOT_LIMIT:
      access_o = ACC_RW;
      R_MBOX_POP, R_CPL_STATUS, R_XFER_GO, R_ABORT, R_RSC_GO, R_QCMD_GO, R_CFG_APPLY,
      R_COAL_VEC, R_SHN_ACK, R_EVT_POP, R_EVT_ACK:
      access_o = ACC_WO;
      default: access_o = ACC_RO;
    endcase
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(
      a_sqe_window_free,
      (addr_i >= hn_regs_pkg::FW_MBOX_SQE) && (addr_i < SQE_END) && (addr_i[1:0] == 2'b00) |-> (reg_o == R_MBOX_SQE))
  /* verilator lint_on SYNCASYNCNET */

endmodule
