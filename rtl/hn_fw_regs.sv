// ============================================================================
// hn_fw_regs.sv : firmware APB registers, mailbox and events
// ============================================================================

`include "hn_assert.svh"

module hn_fw_regs
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC    = 64,
    parameter int unsigned NUM_VQ      = 514,
    parameter int unsigned NUM_VI      = 514,
    parameter int unsigned NUM_TAGS    = 1024,
    parameter int unsigned NUM_EVT_SRC = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // APB
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // PPROT is ignored
    input  logic [             2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    pready_o,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pslverr_o,
    output logic                    fw_irq_o,

    // Mailbox and firmware completions
    input  mbox_cmd_t mbox_i,
    input  logic      mbox_valid_i,
    output logic      mbox_ready_o,
    output fw_cpl_t   fw_cpl_o,
    output logic      fw_cpl_valid_o,
    input  logic      fw_cpl_ready_i,
    output fw_abort_t fw_abort_o,
    output logic      fw_abort_valid_o,
    input  logic      fw_abort_ready_i,
    output evt_ack_t  evt_ack_o,
    output logic      evt_ack_valid_o,
    input  logic      evt_ack_ready_i,

    // Tag generation check
    output gen_chk_t gen_chk_o,
    output logic     gen_chk_valid_o,
    input  logic     gen_chk_ready_i,
    input  logic     gen_chk_ok_i,
    input  logic     gen_chk_rsp_valid_i,

    // Firmware data transfers
    output fw_xfer_t   fw_xfer_o,
    output logic       fw_xfer_valid_o,
    input  logic       fw_xfer_ready_i,
    input  logic       fw_xfer_refused_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // One firmware chunk is in flight at a time, so only its error flag is read
    input  xfer_done_t fw_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       fw_done_valid_i,
    output logic       fw_done_ready_o,

    // Resource commands
    output rsc_cmd_t rsc_cmd_o,
    output logic     rsc_cmd_valid_o,
    input  logic     rsc_cmd_ready_i,
    input  rsc_rsp_t rsc_rsp_i,
    input  logic     rsc_rsp_valid_i,

    // Queue commands
    output qcmd_t   qcmd_o,
    output logic    qcmd_valid_o,
    input  logic    qcmd_ready_i,
    input  status_t qcmd_status_i,
    input  logic    qcmd_done_i,

    // Settings
    output arb_cfg_t             arb_cfg_o,
    output logic                 arb_cfg_valid_o,
    input  logic                 arb_cfg_ready_i,
    output tag_cfg_t             tag_cfg_o,
    output logic                 tag_cfg_valid_o,
    input  logic                 tag_cfg_ready_i,
    output logic          [31:0] timeout_o,
    output coal_cfg_t            coal_cfg_o,
    output logic                 coal_cfg_valid_o,
    input  logic                 coal_cfg_ready_i,
    output coal_vec_cfg_t        coal_vec_cfg_o,
    output logic                 coal_vec_cfg_valid_o,
    input  logic                 coal_vec_cfg_ready_i,
    output park_cap_cfg_t        park_cap_cfg_o,
    output logic                 park_cap_cfg_valid_o,
    input  logic                 park_cap_cfg_ready_i,
    output pwr_cfg_t             pwr_cfg_o,
    output ps_cfg_t              ps_cfg_o,
    output logic                 ps_cfg_valid_o,
    input  logic                 ps_cfg_ready_i,

    // Shutdown acknowledge
    output logic  shn_ack_valid_o,
    output func_t shn_ack_func_o,

    // Events
    input  fw_evt_t [NUM_EVT_SRC-1:0] evt_i,
    input  logic    [NUM_EVT_SRC-1:0] evt_valid_i,
    output logic    [NUM_EVT_SRC-1:0] evt_ready_o,

    // Status for read-back
    input logic [NUM_FUNC-1:0]      func_online_i,
    input logic [NUM_FUNC-1:0]      func_rdy_i,
    input logic [NUM_FUNC-1:0][4:0] func_ps_i
);

  // ==========================================================================
  // Sizes and register identifiers
  // ==========================================================================

  localparam int unsigned MBOX_DEPTH = hn_regs_pkg::MBOX_DEPTH;
  localparam int unsigned EVT_DEPTH = hn_regs_pkg::EVT_FIFO_DEPTH;
  localparam int unsigned MBOX_CNT_W = $clog2(MBOX_DEPTH) + 1;
  localparam int unsigned EVT_CNT_W = $clog2(EVT_DEPTH) + 1;
  localparam int unsigned FIDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned NUM_APPLY = 5;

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

  // ==========================================================================
  // Signals
  // ==========================================================================

  // APB access
  logic                               init_done_q;
  logic                               setup;
  logic                               access;
  reg_e                               reg_q;
  logic                               static_err_q;
  logic      [                   3:0] sqe_dw_q;
  logic                               dyn_err;
  logic                               err;
  logic                               post_wait;
  logic                               post_sent_q;
  logic                               post_taken;
  logic                               done_acc;
  logic                               wr;
  logic      [                  31:0] rdata_q;
  logic      [                  31:0] rdata_d;
  logic      [        MBOX_CNT_W-1:0] mbox_snap_q;
  logic      [         EVT_CNT_W-1:0] evt_snap_q;

  // Interrupt
  logic      [hn_regs_pkg::IRQ_W-1:0] irq_status_q;
  logic      [hn_regs_pkg::IRQ_W-1:0] irq_enable_q;
  logic      [hn_regs_pkg::IRQ_W-1:0] irq_set;

  // Mailbox and events
  logic                               mbox_rd;
  mbox_cmd_t                          mbox_head;
  logic                               mbox_pop;
  logic      [        MBOX_CNT_W-1:0] mbox_count;
  logic                               mbox_push;
  logic                               evt_rd;
  fw_evt_t                            evt_head;
  logic                               evt_pop;
  logic      [         EVT_CNT_W-1:0] evt_count;
  logic                               evt_push;

  // Completion post
  tag_t                               cpl_tag_q;
  gen_t                               cpl_gen_q;
  logic      [                  31:0] cpl_dw0_q;

  // Commands
  logic      [                  31:0] cmd_rdata;
  logic                               cmd_werr;
  logic                               xfer_end;
  logic                               rsc_end;
  logic                               qc_end;
  logic      [        APB_ADDR_W-1:0] addr_q;

  // Settings
  func_t                              func_sel_q;
  logic      [                   7:0] arb_weight_q;
  logic      [                   2:0] arb_burst_q;
  logic      [                   7:0] arb_lpw_q;
  logic      [                   7:0] arb_mpw_q;
  logic      [                   7:0] arb_hpw_q;
  logic      [                  10:0] tag_limit_q;
  park_cnt_t                          park_cap_q;
  logic      [                   7:0] coal_thr_q;
  logic      [                   7:0] coal_time_q;
  logic      [                   4:0] ps_q;
  logic      [                  31:0] timeout_q;
  logic      [                  15:0] pwr_idle_q;
  logic                               apst_en_q;
  logic      [                  31:0] apst_idle_q;
  logic      [         NUM_APPLY-1:0] apply_sent_q;
  logic      [         NUM_APPLY-1:0] apply_want;
  logic      [         NUM_APPLY-1:0] apply_want_q;
  logic      [         NUM_APPLY-1:0] apply_ready;
  logic      [         NUM_APPLY-1:0] apply_valid;
  logic      [                  63:0] online_all;
  logic      [                  63:0] rdy_all;
  logic      [            FIDX_W-1:0] sel_idx;

  // ==========================================================================
  // APB access phases
  // ==========================================================================
  // The setup phase decodes the address and registers the read data, so
  // every register answers in the first access cycle. Mailbox and event
  // reads start their RAM read in the setup phase for the same reason.

  assign setup = psel_i && !penable_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_q        <= R_NONE;
      addr_q       <= '0;
      static_err_q <= 1'b0;
      sqe_dw_q     <= '0;
      rdata_q      <= '0;
      mbox_snap_q  <= '0;
      evt_snap_q   <= '0;
      apply_want_q <= '0;
    end else if (setup) begin
      reg_q <= decode(paddr_i);
      addr_q <= paddr_i;
      static_err_q <= (decode(
          paddr_i
      ) == R_NONE) || (pwrite_i && (reg_access(
          decode(paddr_i)
      ) == ACC_RO)) || (pwrite_i && (pstrb_i != '1));
      sqe_dw_q <= paddr_i[5:2];
      rdata_q <= rdata_d;
      mbox_snap_q <= mbox_count;
      evt_snap_q <= evt_count;
      apply_want_q <= apply_want;
    end
  end

  assign mbox_rd = setup && !pwrite_i && ((decode(
      paddr_i
  ) == R_MBOX_HEAD) || (decode(
      paddr_i
  ) == R_MBOX_SQE));
  assign evt_rd = setup && !pwrite_i && (decode(paddr_i) == R_EVT_HEAD);

  // Errors that depend on the state at the access
  always_comb begin
    dyn_err = 1'b0;
    if (pwrite_i) begin
      unique case (reg_q)
        R_MBOX_POP: dyn_err = (mbox_count == '0);
        R_EVT_POP: dyn_err = (evt_count == '0);
        R_XFER_GO, R_RSC_GO, R_QCMD_GO: dyn_err = cmd_werr;
        default: dyn_err = 1'b0;
      endcase
    end
  end

  assign err = static_err_q || dyn_err;

  // Posting writes end in the cycle after every request has been taken.
  // PREADY then follows registered flags only, never the readies of other
  // units, which can depend on the back end's inputs in the same cycle.
  always_comb begin
    post_wait = 1'b0;
    if (access && pwrite_i && !err) begin
      unique case (reg_q)
        R_CPL_STATUS, R_ABORT, R_COAL_VEC, R_EVT_ACK: post_wait = !post_sent_q;
        R_CFG_APPLY:                                  post_wait = |(apply_want_q & ~apply_sent_q);
        default:                                      post_wait = 1'b0;
      endcase
    end
  end

  // The resource manager takes no command until its maps are swept, so its
  // first ready marks the end of block initialization. APB waits until then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else if (rsc_cmd_ready_i) begin
      init_done_q <= 1'b1;
    end
  end

  assign access    = init_done_q && psel_i && penable_i;
  assign pready_o  = access && !post_wait;
  assign done_acc  = access && !post_wait;
  assign pslverr_o = done_acc && err;
  assign wr        = done_acc && pwrite_i && !err;

  // A read never waits and never takes a dynamic error, so the read data is
  // gated without post_wait and dyn_err, which follow the readies of other
  // units
  always_comb begin
    prdata_o = '0;
    if (access && !pwrite_i && !static_err_q) begin
      unique case (reg_q)
        R_MBOX_HEAD: begin
          if (mbox_snap_q != '0) begin
            prdata_o[hn_regs_pkg::TAG_LSB+:TAG_W]        = mbox_head.tag;
            prdata_o[hn_regs_pkg::GEN_LSB+:GEN_W]        = mbox_head.gen;
            prdata_o[hn_regs_pkg::MBOX_FUNC_LSB+:FUNC_W] = mbox_head.func;
            prdata_o[hn_regs_pkg::MBOX_VALID_BIT]        = 1'b1;
          end
        end
        R_MBOX_SQE: begin
          if (mbox_snap_q != '0) begin
            prdata_o = mbox_head.sqe[32*sqe_dw_q+:32];
          end
        end
        R_EVT_HEAD: begin
          if (evt_snap_q != '0) begin
            prdata_o[hn_regs_pkg::EVT_CODE_LSB+:hn_regs_pkg::EVT_CODE_W] = evt_head.code;
            prdata_o[hn_regs_pkg::EVT_VALID_BIT]                         = 1'b1;
            prdata_o[hn_regs_pkg::EVT_FUNC_LSB+:FUNC_W]                  = evt_head.func;
            prdata_o[hn_regs_pkg::EVT_INFO_LSB+:16]                      = evt_head.info;
          end
        end
        default: prdata_o = rdata_q;
      endcase
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  assign online_all = 64'(func_online_i);
  assign rdy_all    = 64'(func_rdy_i);
  assign sel_idx    = FIDX_W'(func_sel_q);

  always_comb begin
    rdata_d = '0;
    unique case (decode(
        paddr_i
    ))
      R_ID: rdata_d = hn_regs_pkg::FW_ID_VALUE;
      R_VERSION: rdata_d = hn_regs_pkg::FW_VERSION_VALUE;
      R_NUM_FUNC: rdata_d = 32'(NUM_FUNC);
      R_NUM_VQ: rdata_d = 32'(NUM_VQ);
      R_NUM_VI: rdata_d = 32'(NUM_VI);
      R_NUM_TAGS: rdata_d = 32'(NUM_TAGS);
      R_DEPTHS: begin
        rdata_d[hn_regs_pkg::DEPTHS_MBOX_LSB+:8] = 8'(MBOX_DEPTH);
        rdata_d[hn_regs_pkg::DEPTHS_EVT_LSB+:8]  = 8'(EVT_DEPTH);
        rdata_d[hn_regs_pkg::DEPTHS_RSV_LSB+:8]  = 8'(hn_regs_pkg::ADMIN_TAG_RSV);
      end
      R_IRQ_STATUS: rdata_d = 32'(irq_status_q);
      R_IRQ_ENABLE: rdata_d = 32'(irq_enable_q);
      R_MBOX_STATUS: rdata_d = 32'(mbox_count);
      R_CPL_TAG: begin
        rdata_d[hn_regs_pkg::TAG_LSB+:TAG_W] = cpl_tag_q;
        rdata_d[hn_regs_pkg::GEN_LSB+:GEN_W] = cpl_gen_q;
      end
      R_CPL_DW0: rdata_d = cpl_dw0_q;
      R_XFER_TAG, R_XFER_HANDLE, R_XFER_OFFSET, R_XFER_LEN, R_XFER_TOTAL, R_XFER_STATUS,
      R_RSC_CMD, R_RSC_STATUS, R_RSC_DATA, R_QCMD_TAG, R_QCMD_OP, R_QCMD_BASE_LO,
      R_QCMD_BASE_HI, R_QCMD_SIZE, R_QCMD_ATTR, R_QCMD_STATUS:
      rdata_d = cmd_rdata;
      R_FUNC_SEL: rdata_d = 32'(func_sel_q);
      R_ARB_CFG: begin
        rdata_d[hn_regs_pkg::ARB_WEIGHT_LSB+:8]                       = arb_weight_q;
        rdata_d[hn_regs_pkg::ARB_BURST_LSB+:hn_regs_pkg::ARB_BURST_W] = arb_burst_q;
      end
      R_ARB_PRIO: begin
        rdata_d[hn_regs_pkg::ARB_LPW_LSB+:8] = arb_lpw_q;
        rdata_d[hn_regs_pkg::ARB_MPW_LSB+:8] = arb_mpw_q;
        rdata_d[hn_regs_pkg::ARB_HPW_LSB+:8] = arb_hpw_q;
      end
      R_TAG_LIMIT: rdata_d = 32'(tag_limit_q);
      R_PARK_CAP: rdata_d = 32'(park_cap_q);
      R_COAL_CFG: begin
        rdata_d[hn_regs_pkg::COAL_THR_LSB+:8]  = coal_thr_q;
        rdata_d[hn_regs_pkg::COAL_TIME_LSB+:8] = coal_time_q;
      end
      R_PS_SET: rdata_d = 32'(ps_q);
      R_FUNC_STATE: begin
        if (32'(func_sel_q) < NUM_FUNC) begin
          rdata_d[hn_regs_pkg::STATE_ONLINE_BIT]                = func_online_i[sel_idx];
          rdata_d[hn_regs_pkg::STATE_RDY_BIT]                   = func_rdy_i[sel_idx];
          rdata_d[hn_regs_pkg::STATE_PS_LSB+:hn_regs_pkg::PS_W] = func_ps_i[sel_idx];
        end
      end
      R_TIMEOUT: rdata_d = timeout_q;
      R_PWR_IDLE: begin
        rdata_d[hn_regs_pkg::PWR_IDLE_LSB+:hn_regs_pkg::PWR_IDLE_W] = pwr_idle_q;
        rdata_d[hn_regs_pkg::PWR_APST_EN_BIT]                       = apst_en_q;
      end
      R_PWR_APST: rdata_d = apst_idle_q;
      R_ONLINE_LO: rdata_d = online_all[31:0];
      R_ONLINE_HI: rdata_d = online_all[63:32];
      R_RDY_LO: rdata_d = rdy_all[31:0];
      R_RDY_HI: rdata_d = rdy_all[63:32];
      R_EVT_STATUS: rdata_d = 32'(evt_count);
      default: rdata_d = '0;
    endcase
  end

  // ==========================================================================
  // Interrupt
  // ==========================================================================
  // A set in the cycle of a write-1-to-clear wins, so no push goes unsignalled.

  assign irq_set[hn_regs_pkg::IRQ_MBOX_BIT] = mbox_push;
  assign irq_set[hn_regs_pkg::IRQ_EVT_BIT]  = evt_push;
  assign irq_set[hn_regs_pkg::IRQ_XFER_BIT] = xfer_end;
  assign irq_set[hn_regs_pkg::IRQ_RSC_BIT]  = rsc_end;
  assign irq_set[hn_regs_pkg::IRQ_QCMD_BIT] = qc_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      if (wr && (reg_q == R_IRQ_STATUS)) begin
        irq_status_q <= (irq_status_q & ~pwdata_i[hn_regs_pkg::IRQ_W-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      if (wr && (reg_q == R_IRQ_ENABLE)) begin
        irq_enable_q <= pwdata_i[hn_regs_pkg::IRQ_W-1:0];
      end
    end
  end

  assign fw_irq_o = |(irq_status_q & irq_enable_q);

  // ==========================================================================
  // Mailbox and event FIFO
  // ==========================================================================

  assign mbox_pop = wr && (reg_q == R_MBOX_POP);
  assign evt_pop  = wr && (reg_q == R_EVT_POP);

  hn_fw_regs_mbox #(
      .DEPTH(MBOX_DEPTH)
  ) u_mbox (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .mbox_i      (mbox_i),
      .mbox_valid_i(mbox_valid_i),
      .mbox_ready_o(mbox_ready_o),
      .rd_i        (mbox_rd),
      .head_o      (mbox_head),
      .pop_i       (mbox_pop),
      .count_o     (mbox_count),
      .push_o      (mbox_push)
  );

  hn_fw_regs_evt #(
      .NUM_SRC(NUM_EVT_SRC),
      .DEPTH  (EVT_DEPTH)
  ) u_evt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .evt_i      (evt_i),
      .evt_valid_i(evt_valid_i),
      .evt_ready_o(evt_ready_o),
      .rd_i       (evt_rd),
      .head_o     (evt_head),
      .pop_i      (evt_pop),
      .count_o    (evt_count),
      .push_o     (evt_push)
  );

  // ==========================================================================
  // Completion post and abort
  // ==========================================================================
  // Both are posting writes: the request is valid for the access phase and
  // PREADY waits for its receiver, so the APB master holds the payload.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_tag_q <= '0;
      cpl_gen_q <= '0;
      cpl_dw0_q <= '0;
    end else if (wr) begin
      if (reg_q == R_CPL_TAG) begin
        cpl_tag_q <= pwdata_i[hn_regs_pkg::TAG_LSB+:TAG_W];
        cpl_gen_q <= pwdata_i[hn_regs_pkg::GEN_LSB+:GEN_W];
      end
      if (reg_q == R_CPL_DW0) begin
        cpl_dw0_q <= pwdata_i;
      end
    end
  end

  assign fw_cpl_valid_o = access && pwrite_i && !err && (reg_q == R_CPL_STATUS) && !post_sent_q;
  assign fw_cpl_o.tag = cpl_tag_q;
  assign fw_cpl_o.gen = cpl_gen_q;
  assign fw_cpl_o.status = pwdata_i[hn_regs_pkg::CPL_STATUS_LSB+:hn_regs_pkg::CPL_STATUS_W];
  assign fw_cpl_o.dw0 = cpl_dw0_q;

  assign fw_abort_valid_o = access && pwrite_i && !err && (reg_q == R_ABORT) && !post_sent_q;
  assign fw_abort_o.by_func = pwdata_i[hn_regs_pkg::ABORT_BY_FUNC_BIT];
  assign fw_abort_o.func = pwdata_i[hn_regs_pkg::ABORT_FUNC_LSB+:FUNC_W];
  assign fw_abort_o.tag = pwdata_i[hn_regs_pkg::TAG_LSB+:TAG_W];

  assign coal_vec_cfg_valid_o = access && pwrite_i && !err && (reg_q == R_COAL_VEC) && !post_sent_q;
  assign coal_vec_cfg_o.vi_slot = pwdata_i[hn_regs_pkg::COAL_VEC_SLOT_LSB+:SLOT_W];
  assign coal_vec_cfg_o.cd = pwdata_i[hn_regs_pkg::COAL_VEC_CD_BIT];

  // Acknowledgement of a reset event, taken whatever it names
  assign evt_ack_valid_o = access && pwrite_i && !err && (reg_q == R_EVT_ACK) && !post_sent_q;
  assign evt_ack_o.tag = pwdata_i[hn_regs_pkg::EVT_ACK_TAG_LSB+:TAG_W];
  assign evt_ack_o.gen = pwdata_i[hn_regs_pkg::EVT_ACK_GEN_LSB+:GEN_W];

  assign post_taken = (fw_cpl_valid_o && fw_cpl_ready_i) || (fw_abort_valid_o && fw_abort_ready_i)
                    || (coal_vec_cfg_valid_o && coal_vec_cfg_ready_i)
                    || (evt_ack_valid_o && evt_ack_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_sent_q <= 1'b0;
    end else if (done_acc) begin
      post_sent_q <= 1'b0;
    end else if (post_taken) begin
      post_sent_q <= 1'b1;
    end
  end

  assign shn_ack_valid_o = wr && (reg_q == R_SHN_ACK);
  assign shn_ack_func_o  = pwdata_i[FUNC_W-1:0];

  // ==========================================================================
  // Commands
  // ==========================================================================

  hn_fw_regs_cmd u_cmd (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .raddr_i            (paddr_i),
      .rdata_o            (cmd_rdata),
      .waddr_i            (addr_q),
      .wdata_i            (pwdata_i),
      .wr_i               (wr),
      .werr_o             (cmd_werr),
      .fw_xfer_o          (fw_xfer_o),
      .fw_xfer_valid_o    (fw_xfer_valid_o),
      .fw_xfer_ready_i    (fw_xfer_ready_i),
      .fw_xfer_refused_i  (fw_xfer_refused_i),
      .fw_done_error_i    (fw_done_i.error),
      .fw_done_valid_i    (fw_done_valid_i),
      .rsc_cmd_o          (rsc_cmd_o),
      .rsc_cmd_valid_o    (rsc_cmd_valid_o),
      .rsc_cmd_ready_i    (rsc_cmd_ready_i),
      .rsc_rsp_i          (rsc_rsp_i),
      .rsc_rsp_valid_i    (rsc_rsp_valid_i),
      .gen_chk_o          (gen_chk_o),
      .gen_chk_valid_o    (gen_chk_valid_o),
      .gen_chk_ready_i    (gen_chk_ready_i),
      .gen_chk_ok_i       (gen_chk_ok_i),
      .gen_chk_rsp_valid_i(gen_chk_rsp_valid_i),
      .qcmd_o             (qcmd_o),
      .qcmd_valid_o       (qcmd_valid_o),
      .qcmd_ready_i       (qcmd_ready_i),
      .qcmd_status_i      (qcmd_status_i),
      .qcmd_done_i        (qcmd_done_i),
      .xfer_end_o         (xfer_end),
      .rsc_end_o          (rsc_end),
      .qcmd_end_o         (qc_end)
  );

  assign fw_done_ready_o = 1'b1;

  // ==========================================================================
  // Settings
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      func_sel_q   <= '0;
      arb_weight_q <= hn_regs_pkg::ARB_WEIGHT_RESET;
      arb_burst_q  <= hn_regs_pkg::ARB_BURST_RESET;
      arb_lpw_q    <= hn_regs_pkg::ARB_PRIO_RESET;
      arb_mpw_q    <= hn_regs_pkg::ARB_PRIO_RESET;
      arb_hpw_q    <= hn_regs_pkg::ARB_PRIO_RESET;
      tag_limit_q  <= 11'(NUM_TAGS);
      park_cap_q   <= park_cnt_t'(NUM_TAGS / 4);
      coal_thr_q   <= hn_regs_pkg::COAL_THR_RESET;
      coal_time_q  <= hn_regs_pkg::COAL_TIME_RESET;
      ps_q         <= '0;
      timeout_q    <= hn_regs_pkg::TIMEOUT_RESET;
      pwr_idle_q   <= hn_regs_pkg::PWR_IDLE_RESET;
      apst_en_q    <= 1'b0;
      apst_idle_q  <= hn_regs_pkg::PWR_APST_RESET;
    end else if (wr) begin
      unique case (reg_q)
        R_FUNC_SEL:  func_sel_q <= pwdata_i[FUNC_W-1:0];
        R_ARB_CFG: begin
          arb_weight_q <= pwdata_i[hn_regs_pkg::ARB_WEIGHT_LSB+:8];
          arb_burst_q  <= pwdata_i[hn_regs_pkg::ARB_BURST_LSB+:hn_regs_pkg::ARB_BURST_W];
        end
        R_ARB_PRIO: begin
          arb_lpw_q <= pwdata_i[hn_regs_pkg::ARB_LPW_LSB+:8];
          arb_mpw_q <= pwdata_i[hn_regs_pkg::ARB_MPW_LSB+:8];
          arb_hpw_q <= pwdata_i[hn_regs_pkg::ARB_HPW_LSB+:8];
        end
        R_TAG_LIMIT: tag_limit_q <= pwdata_i[hn_regs_pkg::TAG_LIMIT_W-1:0];
        R_PARK_CAP:  park_cap_q <= pwdata_i[hn_regs_pkg::PARK_CAP_W-1:0];
        R_COAL_CFG: begin
          coal_thr_q  <= pwdata_i[hn_regs_pkg::COAL_THR_LSB+:8];
          coal_time_q <= pwdata_i[hn_regs_pkg::COAL_TIME_LSB+:8];
        end
        R_PS_SET:    ps_q <= pwdata_i[hn_regs_pkg::PS_W-1:0];
        R_TIMEOUT:   timeout_q <= pwdata_i;
        R_PWR_IDLE: begin
          pwr_idle_q <= pwdata_i[hn_regs_pkg::PWR_IDLE_LSB+:hn_regs_pkg::PWR_IDLE_W];
          apst_en_q  <= pwdata_i[hn_regs_pkg::PWR_APST_EN_BIT];
        end
        R_PWR_APST:  apst_idle_q <= pwdata_i;
        default: ;
      endcase
    end
  end

  // Apply groups, each its own handshake within one posting write. The
  // groups are taken from PWDATA in the setup phase, so PREADY does not
  // follow PWDATA.
  assign apply_want[hn_regs_pkg::APPLY_ARB_BIT] = pwdata_i[hn_regs_pkg::APPLY_ARB_BIT];
  assign apply_want[hn_regs_pkg::APPLY_TAG_BIT] = pwdata_i[hn_regs_pkg::APPLY_TAG_BIT];
  assign apply_want[hn_regs_pkg::APPLY_COAL_BIT] = pwdata_i[hn_regs_pkg::APPLY_COAL_BIT];
  assign apply_want[hn_regs_pkg::APPLY_PS_BIT] = pwdata_i[hn_regs_pkg::APPLY_PS_BIT];
  assign apply_want[hn_regs_pkg::APPLY_PARK_BIT] = pwdata_i[hn_regs_pkg::APPLY_PARK_BIT];

  assign apply_ready[hn_regs_pkg::APPLY_ARB_BIT] = arb_cfg_ready_i;
  assign apply_ready[hn_regs_pkg::APPLY_TAG_BIT] = tag_cfg_ready_i;
  assign apply_ready[hn_regs_pkg::APPLY_COAL_BIT] = coal_cfg_ready_i;
  assign apply_ready[hn_regs_pkg::APPLY_PS_BIT] = ps_cfg_ready_i;
  assign apply_ready[hn_regs_pkg::APPLY_PARK_BIT] = park_cap_cfg_ready_i;

  assign apply_valid = {NUM_APPLY{access && pwrite_i && !err && (reg_q == R_CFG_APPLY)}}
                       & apply_want_q & ~apply_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_sent_q <= '0;
    end else if (done_acc) begin
      apply_sent_q <= '0;
    end else begin
      apply_sent_q <= apply_sent_q | (apply_valid & apply_ready);
    end
  end

  assign arb_cfg_valid_o       = apply_valid[hn_regs_pkg::APPLY_ARB_BIT];
  assign arb_cfg_o.func        = func_sel_q;
  assign arb_cfg_o.weight      = arb_weight_q;
  assign arb_cfg_o.burst       = arb_burst_q;
  assign arb_cfg_o.lpw         = arb_lpw_q;
  assign arb_cfg_o.mpw         = arb_mpw_q;
  assign arb_cfg_o.hpw         = arb_hpw_q;

  assign tag_cfg_valid_o       = apply_valid[hn_regs_pkg::APPLY_TAG_BIT];
  assign tag_cfg_o.func        = func_sel_q;
  assign tag_cfg_o.limit       = tag_limit_q;

  assign coal_cfg_valid_o      = apply_valid[hn_regs_pkg::APPLY_COAL_BIT];
  assign coal_cfg_o.func       = func_sel_q;
  assign coal_cfg_o.thr        = coal_thr_q;
  assign coal_cfg_o.time_100us = coal_time_q;

  assign ps_cfg_valid_o        = apply_valid[hn_regs_pkg::APPLY_PS_BIT];
  assign ps_cfg_o.func         = func_sel_q;
  assign ps_cfg_o.ps           = ps_q;

  assign park_cap_cfg_valid_o  = apply_valid[hn_regs_pkg::APPLY_PARK_BIT];
  assign park_cap_cfg_o.func   = func_sel_q;
  assign park_cap_cfg_o.cap    = park_cap_q;

  assign timeout_o             = timeout_q;
  assign pwr_cfg_o.idle_cycles = pwr_idle_q;
  assign pwr_cfg_o.apst_idle   = apst_idle_q;
  assign pwr_cfg_o.apst_en     = apst_en_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_cpl_hs, fw_cpl_valid_o, fw_cpl_ready_i, fw_cpl_o)
  `HN_ASSERT_HANDSHAKE(a_abort_hs, fw_abort_valid_o, fw_abort_ready_i, fw_abort_o)
  `HN_ASSERT_HANDSHAKE(a_evt_ack_hs, evt_ack_valid_o, evt_ack_ready_i, evt_ack_o)
  `HN_ASSERT_HANDSHAKE(a_arb_cfg_hs, arb_cfg_valid_o, arb_cfg_ready_i, arb_cfg_o)
  `HN_ASSERT_HANDSHAKE(a_tag_cfg_hs, tag_cfg_valid_o, tag_cfg_ready_i, tag_cfg_o)
  `HN_ASSERT_HANDSHAKE(a_coal_cfg_hs, coal_cfg_valid_o, coal_cfg_ready_i, coal_cfg_o)
  `HN_ASSERT_HANDSHAKE(a_coal_vec_hs, coal_vec_cfg_valid_o, coal_vec_cfg_ready_i, coal_vec_cfg_o)
  `HN_ASSERT_HANDSHAKE(a_park_cap_hs, park_cap_cfg_valid_o, park_cap_cfg_ready_i, park_cap_cfg_o)
  `HN_ASSERT_HANDSHAKE(a_ps_cfg_hs, ps_cfg_valid_o, ps_cfg_ready_i, ps_cfg_o)

  // The APB master holds an access until PREADY
  `HN_ASSUME(m_apb_hold, psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable
                         ({paddr_i, pwrite_i, pwdata_i, pstrb_i}))
  `HN_ASSUME(m_apb_setup, psel_i && penable_i |-> $past(psel_i))

  `HN_ASSERT(a_one_post, $onehot0({fw_cpl_valid_o, fw_abort_valid_o, coal_vec_cfg_valid_o,
                                   evt_ack_valid_o, |apply_valid}))
  `HN_ASSERT_KNOWN(a_pready_known, pready_o)
  `HN_ASSERT_KNOWN(a_irq_known, fw_irq_o)
  `HN_COVER(c_post_wait, access && post_wait)
  `HN_ASSERT(a_read_no_wait, access && !pwrite_i |-> !post_wait && !dyn_err)
  `HN_ASSERT(a_post_sent_once, post_sent_q |-> !post_taken)
  /* verilator lint_on SYNCASYNCNET */

endmodule
