// ============================================================================
// hn_regs_pkg.sv : host BAR, MSI-X BAR and firmware register maps
// ============================================================================

package hn_regs_pkg;

  // Map constants serve the testbench and firmware model as well as the RTL.
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // Host register BAR
  // ==========================================================================

  localparam int unsigned HOST_ADDR_W = 16;

  typedef logic [HOST_ADDR_W-1:0] host_addr_t;

  localparam host_addr_t REG_CAP = 16'h0000;  // 64-bit, read-only
  localparam host_addr_t REG_VS = 16'h0008;
  localparam host_addr_t REG_INTMS = 16'h000C;  // reserved, MSI-X only
  localparam host_addr_t REG_INTMC = 16'h0010;  // reserved, MSI-X only
  localparam host_addr_t REG_CC = 16'h0014;
  localparam host_addr_t REG_CSTS = 16'h001C;
  localparam host_addr_t REG_AQA = 16'h0024;
  localparam host_addr_t REG_ASQ = 16'h0028;  // 64-bit
  localparam host_addr_t REG_ACQ = 16'h0030;  // 64-bit
  localparam host_addr_t REG_DB_BASE = 16'h1000;
  localparam host_addr_t REG_DB_LIMIT = 16'h2FFF;  // queue identifiers 0 to 1023 at DSTRD 0

  // CAP fields
  localparam int unsigned CAP_MQES_LSB = 0;
  localparam int unsigned CAP_MQES_W = 16;
  localparam int unsigned CAP_CQR_BIT = 16;
  localparam int unsigned CAP_AMS_LSB = 17;
  localparam int unsigned CAP_AMS_W = 2;
  localparam int unsigned CAP_TO_LSB = 24;
  localparam int unsigned CAP_TO_W = 8;
  localparam int unsigned CAP_DSTRD_LSB = 32;
  localparam int unsigned CAP_DSTRD_W = 4;
  localparam int unsigned CAP_NSSRS_BIT = 36;
  localparam int unsigned CAP_CSS_LSB = 37;
  localparam int unsigned CAP_CSS_W = 8;
  localparam int unsigned CAP_BPS_BIT = 45;
  localparam int unsigned CAP_MPSMIN_LSB = 48;
  localparam int unsigned CAP_MPSMIN_W = 4;
  localparam int unsigned CAP_MPSMAX_LSB = 52;
  localparam int unsigned CAP_MPSMAX_W = 4;

  // CAP value, the same in both builds
  localparam logic [15:0] CAP_MQES_VAL = 16'd4095;
  localparam logic CAP_CQR_VAL = 1'b1;
  localparam logic [1:0] CAP_AMS_VAL = 2'b01;  // weighted round robin with urgent
  localparam logic [7:0] CAP_TO_VAL = 8'd20;  // 500 ms units, 10 s
  localparam logic [3:0] CAP_DSTRD_VAL = 4'd0;  // default of the DSTRD parameter
  localparam logic [7:0] CAP_CSS_VAL = 8'h01;  // NVM command set
  localparam logic [3:0] CAP_MPSMIN_VAL = 4'd0;
  localparam logic [3:0] CAP_MPSMAX_VAL = 4'd0;

  localparam logic [63:0] CAP_VALUE = (64'(CAP_MQES_VAL) << CAP_MQES_LSB)
                                    | (64'(CAP_CQR_VAL) << CAP_CQR_BIT)
                                    | (64'(CAP_AMS_VAL) << CAP_AMS_LSB)
                                    | (64'(CAP_TO_VAL) << CAP_TO_LSB)
                                    | (64'(CAP_DSTRD_VAL) << CAP_DSTRD_LSB)
                                    | (64'(CAP_CSS_VAL) << CAP_CSS_LSB)
                                    | (64'(CAP_MPSMIN_VAL) << CAP_MPSMIN_LSB)
                                    | (64'(CAP_MPSMAX_VAL) << CAP_MPSMAX_LSB);

  localparam logic [31:0] VS_VALUE = 32'h0001_0300;  // NVMe 1.3

  // CC fields
  localparam int unsigned CC_EN_BIT = 0;
  localparam int unsigned CC_CSS_LSB = 4;
  localparam int unsigned CC_CSS_W = 3;
  localparam int unsigned CC_MPS_LSB = 7;
  localparam int unsigned CC_MPS_W = 4;
  localparam int unsigned CC_AMS_LSB = 11;
  localparam int unsigned CC_AMS_W = 3;
  localparam int unsigned CC_SHN_LSB = 14;
  localparam int unsigned CC_SHN_W = 2;
  localparam int unsigned CC_IOSQES_LSB = 16;
  localparam int unsigned CC_IOSQES_W = 4;
  localparam int unsigned CC_IOCQES_LSB = 20;
  localparam int unsigned CC_IOCQES_W = 4;

  // Writable CC bits, the rest read 0
  localparam logic [31:0] CC_WMASK = 32'h00FF_FFF1;

  localparam logic [2:0] CC_AMS_RR = 3'b000;
  localparam logic [2:0] CC_AMS_WRR = 3'b001;

  localparam logic [1:0] CC_SHN_NONE = 2'b00;
  localparam logic [1:0] CC_SHN_NORMAL = 2'b01;
  localparam logic [1:0] CC_SHN_ABRUPT = 2'b10;

  // CSTS fields
  localparam int unsigned CSTS_RDY_BIT = 0;
  localparam int unsigned CSTS_CFS_BIT = 1;
  localparam int unsigned CSTS_SHST_LSB = 2;
  localparam int unsigned CSTS_SHST_W = 2;

  // AQA fields, sizes are 0-based
  localparam int unsigned AQA_ASQS_LSB = 0;
  localparam int unsigned AQA_ACQS_LSB = 16;
  localparam int unsigned AQA_QS_W = 12;
  localparam logic [31:0] AQA_WMASK = 32'h0FFF_0FFF;

  // ASQ and ACQ keep address bits 63:12
  localparam logic [63:0] AQ_BASE_WMASK = 64'hFFFF_FFFF_FFFF_F000;

  // Reset values of the writable registers
  localparam logic [31:0] CC_RESET = 32'h0;
  localparam logic [31:0] AQA_RESET = 32'h0;
  localparam logic [63:0] ASQ_RESET = 64'h0;
  localparam logic [63:0] ACQ_RESET = 64'h0;
  localparam logic [31:0] CSTS_RESET = 32'h0;

  // CAP of a build whose DSTRD parameter is not the default
  function automatic logic [63:0] cap_value(input int unsigned dstrd);
    return (CAP_VALUE & ~(64'hF << CAP_DSTRD_LSB)) | (64'(dstrd) << CAP_DSTRD_LSB);
  endfunction

  // Doorbell offsets at stride 4 << CAP.DSTRD
  function automatic host_addr_t sq_tail_db(input int unsigned qid,
                                            input int unsigned dstrd = 32'(CAP_DSTRD_VAL));
    return host_addr_t'(int'(REG_DB_BASE) + (2 * qid) * (4 << dstrd));
  endfunction

  function automatic host_addr_t cq_head_db(input int unsigned qid,
                                            input int unsigned dstrd = 32'(CAP_DSTRD_VAL));
    return host_addr_t'(int'(REG_DB_BASE) + (2 * qid + 1) * (4 << dstrd));
  endfunction

  // ==========================================================================
  // MSI-X BAR
  // ==========================================================================

  localparam host_addr_t MSIX_TABLE_BASE = 16'h0000;
  localparam host_addr_t MSIX_PBA_BASE = 16'h4000;
  localparam host_addr_t MSIX_LIMIT = 16'h7FFF;
  localparam int unsigned MSIX_ENTRY_SIZE = 16;

  // Dword offsets within a table entry
  localparam int unsigned MSIX_ADDR_LO = 0;
  localparam int unsigned MSIX_ADDR_HI = 4;
  localparam int unsigned MSIX_DATA = 8;
  localparam int unsigned MSIX_VCTRL = 12;

  localparam int unsigned MSIX_VCTRL_MASK_BIT = 0;

  // Message address must be dword aligned
  localparam logic [31:0] MSIX_ADDR_LO_WMASK = 32'hFFFF_FFFC;

  // ==========================================================================
  // Firmware APB map
  // ==========================================================================

  localparam int unsigned FW_ADDR_W = 16;

  typedef logic [FW_ADDR_W-1:0] fw_addr_t;

  // Identification, read-only
  localparam fw_addr_t FW_ID = 16'h0000;
  localparam fw_addr_t FW_VERSION = 16'h0004;
  localparam fw_addr_t FW_NUM_FUNC = 16'h0008;
  localparam fw_addr_t FW_NUM_VQ = 16'h000C;
  localparam fw_addr_t FW_NUM_VI = 16'h0010;
  localparam fw_addr_t FW_NUM_TAGS = 16'h0014;
  localparam fw_addr_t FW_DEPTHS = 16'h0018;

  // Interrupt
  localparam fw_addr_t FW_IRQ_STATUS = 16'h0040;  // write 1 to clear
  localparam fw_addr_t FW_IRQ_ENABLE = 16'h0044;

  // Mailbox
  localparam fw_addr_t FW_MBOX_STATUS = 16'h0080;
  localparam fw_addr_t FW_MBOX_HEAD = 16'h0084;
  localparam fw_addr_t FW_MBOX_POP = 16'h0088;
  localparam fw_addr_t FW_MBOX_SQE = 16'h00C0;  // dwords 0 to 15 at stride 4

  // Completion post
  localparam fw_addr_t FW_CPL_TAG = 16'h0100;
  localparam fw_addr_t FW_CPL_DW0 = 16'h0104;
  localparam fw_addr_t FW_CPL_STATUS = 16'h0108;  // the write posts

  // Firmware data transfer
  localparam fw_addr_t FW_XFER_TAG = 16'h0140;
  localparam fw_addr_t FW_XFER_HANDLE = 16'h0144;
  localparam fw_addr_t FW_XFER_OFFSET = 16'h0148;
  localparam fw_addr_t FW_XFER_LEN = 16'h014C;
  localparam fw_addr_t FW_XFER_TOTAL = 16'h0150;
  localparam fw_addr_t FW_XFER_GO = 16'h0154;
  localparam fw_addr_t FW_XFER_STATUS = 16'h0158;

  // Abort, the write posts
  localparam fw_addr_t FW_ABORT = 16'h0180;

  // Resource command
  localparam fw_addr_t FW_RSC_CMD = 16'h01C0;
  localparam fw_addr_t FW_RSC_GO = 16'h01C4;
  localparam fw_addr_t FW_RSC_STATUS = 16'h01C8;
  localparam fw_addr_t FW_RSC_DATA = 16'h01CC;

  // Queue command
  localparam fw_addr_t FW_QCMD_TAG = 16'h0200;
  localparam fw_addr_t FW_QCMD_OP = 16'h0204;
  localparam fw_addr_t FW_QCMD_BASE_LO = 16'h0208;
  localparam fw_addr_t FW_QCMD_BASE_HI = 16'h020C;
  localparam fw_addr_t FW_QCMD_SIZE = 16'h0210;
  localparam fw_addr_t FW_QCMD_ATTR = 16'h0214;
  localparam fw_addr_t FW_QCMD_GO = 16'h0218;
  localparam fw_addr_t FW_QCMD_STATUS = 16'h021C;

  // Per-function settings, through the function select
  localparam fw_addr_t FW_FUNC_SEL = 16'h0240;
  localparam fw_addr_t FW_ARB_CFG = 16'h0244;
  localparam fw_addr_t FW_ARB_PRIO = 16'h0248;
  localparam fw_addr_t FW_TAG_LIMIT = 16'h024C;
  localparam fw_addr_t FW_COAL_CFG = 16'h0250;
  localparam fw_addr_t FW_PS_SET = 16'h0254;
  localparam fw_addr_t FW_CFG_APPLY = 16'h0258;
  localparam fw_addr_t FW_FUNC_STATE = 16'h025C;
  localparam fw_addr_t FW_COAL_VEC = 16'h0260;
  localparam fw_addr_t FW_PARK_CAP = 16'h0264;

  // Global settings and function state
  localparam fw_addr_t FW_TIMEOUT = 16'h0280;
  localparam fw_addr_t FW_PWR_IDLE = 16'h0284;
  localparam fw_addr_t FW_PWR_APST = 16'h0288;
  localparam fw_addr_t FW_SHN_ACK = 16'h028C;
  localparam fw_addr_t FW_ONLINE_LO = 16'h0290;
  localparam fw_addr_t FW_ONLINE_HI = 16'h0294;
  localparam fw_addr_t FW_RDY_LO = 16'h0298;
  localparam fw_addr_t FW_RDY_HI = 16'h029C;
  localparam fw_addr_t FW_SLOT_LIMIT = 16'h02A0;

  // Event FIFO
  localparam fw_addr_t FW_EVT_STATUS = 16'h02C0;
  localparam fw_addr_t FW_EVT_HEAD = 16'h02C4;
  localparam fw_addr_t FW_EVT_POP = 16'h02C8;

  // Acknowledgement of EVT_FUNC_RESET, the write posts
  localparam fw_addr_t FW_EVT_ACK = 16'h02CC;

  // ==========================================================================
  // Firmware register fields
  // ==========================================================================

  // Identification
  localparam logic [31:0] FW_ID_VALUE = 32'h484E_4645;
  localparam logic [31:0] FW_VERSION_VALUE = 32'h0001_0000;

  localparam int unsigned MBOX_DEPTH = 32;
  localparam int unsigned EVT_FIFO_DEPTH = 64;
  localparam int unsigned ADMIN_TAG_RSV = 2;

  localparam int unsigned DEPTHS_MBOX_LSB = 0;
  localparam int unsigned DEPTHS_EVT_LSB = 8;
  localparam int unsigned DEPTHS_RSV_LSB = 16;
  localparam int unsigned DEPTHS_FIELD_W = 8;

  // Interrupt sources
  localparam int unsigned IRQ_MBOX_BIT = 0;
  localparam int unsigned IRQ_EVT_BIT = 1;
  localparam int unsigned IRQ_XFER_BIT = 2;
  localparam int unsigned IRQ_RSC_BIT = 3;
  localparam int unsigned IRQ_QCMD_BIT = 4;
  localparam int unsigned IRQ_W = 5;

  // Tag and generation, shared by every register that names a command
  localparam int unsigned TAG_LSB = 0;
  localparam int unsigned TAG_W = 10;
  localparam int unsigned GEN_LSB = 16;
  localparam int unsigned GEN_W = 4;

  // Mailbox
  localparam int unsigned MBOX_COUNT_LSB = 0;
  localparam int unsigned MBOX_COUNT_W = 6;
  localparam int unsigned MBOX_FUNC_LSB = 24;
  localparam int unsigned MBOX_VALID_BIT = 31;
  localparam int unsigned MBOX_SQE_DW = 16;

  // Completion status, the CQE status field without the phase tag
  localparam int unsigned CPL_STATUS_LSB = 0;
  localparam int unsigned CPL_STATUS_W = 15;
  localparam int unsigned STATUS_SC_LSB = 0;
  localparam int unsigned STATUS_SCT_LSB = 8;
  localparam int unsigned STATUS_CRD_LSB = 11;
  localparam int unsigned STATUS_M_BIT = 13;
  localparam int unsigned STATUS_DNR_BIT = 14;

  // Transfer
  localparam int unsigned XFER_DIR_BIT = 24;
  localparam int unsigned XFER_HANDLE_W = 16;
  localparam int unsigned XFER_OFFSET_W = 21;
  localparam int unsigned XFER_LEN_W = 8;
  localparam int unsigned XFER_LEN_MAX = 128;
  localparam int unsigned XFER_TOTAL_W = 22;
  localparam int unsigned XFER_BUSY_BIT = 0;
  localparam int unsigned XFER_DONE_BIT = 1;
  localparam int unsigned XFER_ERROR_BIT = 2;
  localparam int unsigned XFER_REFUSED_BIT = 3;

  // Abort
  localparam int unsigned ABORT_FUNC_LSB = 24;
  localparam int unsigned ABORT_BY_FUNC_BIT = 31;

  // Resource command and response
  localparam int unsigned RSC_OP_LSB = 0;
  localparam int unsigned RSC_OP_W = 3;
  localparam int unsigned RSC_TYPE_BIT = 4;
  localparam int unsigned RSC_FUNC_LSB = 8;
  localparam int unsigned RSC_COUNT_LSB = 16;
  localparam int unsigned RSC_COUNT_W = 10;
  localparam int unsigned RSC_BUSY_BIT = 0;
  localparam int unsigned RSC_DONE_BIT = 1;
  localparam int unsigned RSC_REASON_LSB = 4;
  localparam int unsigned RSC_REASON_W = 3;

  // Query data
  localparam int unsigned RSC_DATA_COUNT_LSB = 0;
  localparam int unsigned RSC_DATA_PENDING_LSB = 16;
  localparam int unsigned RSC_DATA_FIELD_W = 10;
  localparam int unsigned RSC_DATA_PEND_BIT = 31;
  localparam int unsigned RSC_DATA_HIT_BIT = 31;

  // Slot of a queue or vector, pending its code in rsc_op_e
  localparam logic [2:0] RSC_OP_QUERY_MAP = 3'd7;

  // Queue command
  localparam int unsigned QCMD_OP_LSB = 0;
  localparam int unsigned QCMD_OP_W = 2;
  localparam int unsigned QCMD_FUNC_LSB = 8;
  localparam int unsigned QCMD_QID_LSB = 16;
  localparam int unsigned QCMD_QID_W = 10;
  localparam int unsigned QCMD_QSIZE_LSB = 0;
  localparam int unsigned QCMD_QSIZE_W = 12;
  localparam int unsigned QCMD_CQID_LSB = 16;
  localparam int unsigned QCMD_PC_BIT = 0;
  localparam int unsigned QCMD_IEN_BIT = 1;
  localparam int unsigned QCMD_PRIO_LSB = 4;
  localparam int unsigned QCMD_IV_LSB = 16;
  localparam int unsigned QCMD_IV_W = 11;
  localparam int unsigned QCMD_BUSY_BIT = 0;
  localparam int unsigned QCMD_DONE_BIT = 1;
  localparam int unsigned QCMD_REFUSED_BIT = 2;
  localparam int unsigned QCMD_STATUS_LSB = 16;

  // Per-function settings
  localparam int unsigned FUNC_SEL_W = 6;
  localparam int unsigned ARB_WEIGHT_LSB = 0;
  localparam int unsigned ARB_BURST_LSB = 8;
  localparam int unsigned ARB_BURST_W = 3;
  localparam int unsigned ARB_LPW_LSB = 0;
  localparam int unsigned ARB_MPW_LSB = 8;
  localparam int unsigned ARB_HPW_LSB = 16;
  localparam int unsigned TAG_LIMIT_W = 11;
  localparam int unsigned COAL_THR_LSB = 0;
  localparam int unsigned COAL_TIME_LSB = 8;
  localparam int unsigned PS_W = 5;
  localparam int unsigned APPLY_ARB_BIT = 0;
  localparam int unsigned APPLY_TAG_BIT = 1;
  localparam int unsigned APPLY_COAL_BIT = 2;
  localparam int unsigned APPLY_PS_BIT = 3;
  localparam int unsigned APPLY_PARK_BIT = 4;
  localparam int unsigned PARK_CAP_W = 11;
  localparam int unsigned STATE_ONLINE_BIT = 0;
  localparam int unsigned STATE_RDY_BIT = 1;
  localparam int unsigned STATE_PS_LSB = 8;
  localparam int unsigned COAL_VEC_SLOT_LSB = 0;
  localparam int unsigned COAL_VEC_SLOT_W = 10;
  localparam int unsigned COAL_VEC_CD_BIT = 16;

  // Reset values of per-function settings
  localparam logic [7:0] ARB_WEIGHT_RESET = 8'd1;
  localparam logic [2:0] ARB_BURST_RESET = 3'd3;  // eight commands
  localparam logic [7:0] ARB_PRIO_RESET = 8'd0;  // 0-based, weight 1
  localparam logic [7:0] COAL_THR_RESET = 8'd0;
  localparam logic [7:0] COAL_TIME_RESET = 8'd0;

  // One coalescing time unit of 100 us at 384 MHz
  localparam int unsigned COAL_TIME_CYCLES = 38_400;

  // Global settings
  localparam int unsigned PWR_IDLE_LSB = 0;
  localparam int unsigned PWR_IDLE_W = 16;
  localparam int unsigned PWR_APST_EN_BIT = 31;
  localparam logic [15:0] PWR_IDLE_RESET = 16'd64;
  localparam logic [31:0] PWR_APST_RESET = 32'd0;
  localparam logic [31:0] TIMEOUT_RESET = 32'd0;

  // Slot limits, a field of 0 sets no bound
  localparam int unsigned SLOT_FETCH_FUNC_LSB = 0;
  localparam int unsigned SLOT_FETCH_FUNC_W = 5;
  localparam int unsigned SLOT_FETCH_SQ_LSB = 8;
  localparam int unsigned SLOT_FETCH_SQ_W = 5;
  localparam int unsigned SLOT_READ_FUNC_LSB = 16;
  localparam int unsigned SLOT_READ_FUNC_W = 6;
  localparam logic [4:0] SLOT_FETCH_FUNC_RESET = 5'd8;
  localparam logic [4:0] SLOT_FETCH_SQ_RESET = 5'd4;
  localparam logic [5:0] SLOT_READ_FUNC_RESET = 6'd24;

  // Events
  localparam int unsigned EVT_COUNT_LSB = 0;
  localparam int unsigned EVT_COUNT_W = 7;
  localparam int unsigned EVT_CODE_LSB = 0;
  localparam int unsigned EVT_CODE_W = 5;
  localparam int unsigned EVT_VALID_BIT = 7;
  localparam int unsigned EVT_FUNC_LSB = 8;
  localparam int unsigned EVT_INFO_LSB = 16;

  // Event info fields
  localparam int unsigned INFO_QID_LSB = 0;
  localparam int unsigned INFO_QID_W = 10;
  localparam int unsigned INFO_CQ_BIT = 15;
  localparam int unsigned INFO_WHOLE_BIT = 15;
  localparam int unsigned INFO_KIND_LSB = 0;
  localparam int unsigned INFO_KIND_W = 2;

  // FW_EVT_ACK, laid out as the info field of EVT_FUNC_RESET
  localparam int unsigned EVT_ACK_TAG_LSB = 0;
  localparam int unsigned EVT_ACK_TAG_W = 10;
  localparam int unsigned EVT_ACK_GEN_LSB = 10;
  localparam int unsigned EVT_ACK_GEN_W = 4;

  // Reset kinds in EVT_RESET_DONE
  localparam logic [1:0] RESET_KIND_CC = 2'd0;
  localparam logic [1:0] RESET_KIND_FLR = 2'd1;
  localparam logic [1:0] RESET_KIND_OFFLINE = 2'd2;

  /* verilator lint_on UNUSEDPARAM */

endpackage
