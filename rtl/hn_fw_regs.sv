// ============================================================================
// hn_fw_regs.sv : firmware APB registers, mailbox and events
// ============================================================================

`include "hn_assert.svh"

module hn_fw_regs
  import hn_pkg::*;
  import hn_fw_regs_pkg::*;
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
    output arb_cfg_t                          arb_cfg_o,
    output logic                              arb_cfg_valid_o,
    input  logic                              arb_cfg_ready_i,
    output tag_cfg_t                          tag_cfg_o,
    output logic                              tag_cfg_valid_o,
    input  logic                              tag_cfg_ready_i,
    output logic          [             31:0] timeout_o,
    output logic          [FETCH_LIMIT_W-1:0] cfg_fetch_func_limit_o,
    output logic          [FETCH_LIMIT_W-1:0] cfg_fetch_sq_limit_o,
    output logic          [ READ_LIMIT_W-1:0] cfg_read_func_limit_o,
    output coal_cfg_t                         coal_cfg_o,
    output logic                              coal_cfg_valid_o,
    input  logic                              coal_cfg_ready_i,
    output coal_vec_cfg_t                     coal_vec_cfg_o,
    output logic                              coal_vec_cfg_valid_o,
    input  logic                              coal_vec_cfg_ready_i,
    output park_cap_cfg_t                     park_cap_cfg_o,
    output logic                              park_cap_cfg_valid_o,
    input  logic                              park_cap_cfg_ready_i,
    output pwr_cfg_t                          pwr_cfg_o,
    output ps_cfg_t                           ps_cfg_o,
    output logic                              ps_cfg_valid_o,
    input  logic                              ps_cfg_ready_i,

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
  // Sizes
  // ==========================================================================

  localparam int unsigned MBOX_DEPTH = hn_regs_pkg::MBOX_DEPTH;
  localparam int unsigned EVT_DEPTH = hn_regs_pkg::EVT_FIFO_DEPTH;
  localparam int unsigned MBOX_CNT_W = $clog2(MBOX_DEPTH) + 1;
  localparam int unsigned EVT_CNT_W = $clog2(EVT_DEPTH) + 1;

  // ==========================================================================
  // Signals
  // ==========================================================================

  // APB access
  logic                               init_done_q;
  logic                               setup;
  logic                               access;
  reg_e                               reg_q;
  reg_e                               setup_reg;
  access_e                            setup_access;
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
  logic                               post_go;
  logic      [                  31:0] cfg_rdata;
  logic                               apply_wait;
  logic                               apply_valid;

  // ==========================================================================
  // APB access phases
  // ==========================================================================
  // The setup phase decodes the address and registers the read data, so
  // every register answers in the first access cycle. Mailbox and event
  // reads start their RAM read in the setup phase for the same reason.

  assign setup = psel_i && !penable_i;

  hn_fw_regs_dec u_dec (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .addr_i  (paddr_i),
      .reg_o   (setup_reg),
      .access_o(setup_access)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_q        <= R_NONE;
      addr_q       <= '0;
      static_err_q <= 1'b0;
      sqe_dw_q     <= '0;
      rdata_q      <= '0;
      mbox_snap_q  <= '0;
      evt_snap_q   <= '0;
    end else if (setup) begin
      reg_q <= setup_reg;
      addr_q <= paddr_i;
      static_err_q <= (setup_reg == R_NONE) || (pwrite_i && (setup_access == ACC_RO))
                      || (pwrite_i && (pstrb_i != '1));
      sqe_dw_q <= paddr_i[5:2];
      rdata_q <= rdata_d;
      mbox_snap_q <= mbox_count;
      evt_snap_q <= evt_count;
    end
  end

  assign mbox_rd = setup && !pwrite_i && ((setup_reg == R_MBOX_HEAD) || (setup_reg == R_MBOX_SQE));
  assign evt_rd  = setup && !pwrite_i && (setup_reg == R_EVT_HEAD);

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
        R_CFG_APPLY:                                  post_wait = apply_wait;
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

  always_comb begin
    rdata_d = '0;
    unique case (setup_reg)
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
      R_FUNC_SEL, R_ARB_CFG, R_ARB_PRIO, R_TAG_LIMIT, R_PARK_CAP, R_COAL_CFG, R_PS_SET,
      R_FUNC_STATE, R_TIMEOUT, R_PWR_IDLE, R_PWR_APST, R_ONLINE_LO, R_ONLINE_HI, R_RDY_LO,
      R_RDY_HI, R_SLOT_LIMIT:
      rdata_d = cfg_rdata;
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

  assign post_go = access && pwrite_i && !err;

  hn_fw_regs_cfg #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAGS(NUM_TAGS)
  ) u_cfg (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .setup_i             (setup),
      .rreg_i              (setup_reg),
      .rdata_o             (cfg_rdata),
      .wreg_i              (reg_q),
      .wdata_i             (pwdata_i),
      .wr_i                (wr),
      .post_i              (post_go),
      .done_i              (done_acc),
      .apply_wait_o        (apply_wait),
      .apply_valid_o       (apply_valid),
      .arb_cfg_o           (arb_cfg_o),
      .arb_cfg_valid_o     (arb_cfg_valid_o),
      .arb_cfg_ready_i     (arb_cfg_ready_i),
      .tag_cfg_o           (tag_cfg_o),
      .tag_cfg_valid_o     (tag_cfg_valid_o),
      .tag_cfg_ready_i     (tag_cfg_ready_i),
      .timeout_o           (timeout_o),
      .fetch_func_limit_o  (cfg_fetch_func_limit_o),
      .fetch_sq_limit_o    (cfg_fetch_sq_limit_o),
      .read_func_limit_o   (cfg_read_func_limit_o),
      .coal_cfg_o          (coal_cfg_o),
      .coal_cfg_valid_o    (coal_cfg_valid_o),
      .coal_cfg_ready_i    (coal_cfg_ready_i),
      .park_cap_cfg_o      (park_cap_cfg_o),
      .park_cap_cfg_valid_o(park_cap_cfg_valid_o),
      .park_cap_cfg_ready_i(park_cap_cfg_ready_i),
      .pwr_cfg_o           (pwr_cfg_o),
      .ps_cfg_o            (ps_cfg_o),
      .ps_cfg_valid_o      (ps_cfg_valid_o),
      .ps_cfg_ready_i      (ps_cfg_ready_i),
      .func_online_i       (func_online_i),
      .func_rdy_i          (func_rdy_i),
      .func_ps_i           (func_ps_i)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_cpl_hs, fw_cpl_valid_o, fw_cpl_ready_i, fw_cpl_o)
  `HN_ASSERT_HANDSHAKE(a_abort_hs, fw_abort_valid_o, fw_abort_ready_i, fw_abort_o)
  `HN_ASSERT_HANDSHAKE(a_evt_ack_hs, evt_ack_valid_o, evt_ack_ready_i, evt_ack_o)
  `HN_ASSERT_HANDSHAKE(a_coal_vec_hs, coal_vec_cfg_valid_o, coal_vec_cfg_ready_i, coal_vec_cfg_o)

  // The APB master holds an access until PREADY
  `HN_ASSUME(m_apb_hold, psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable
                         ({paddr_i, pwrite_i, pwdata_i, pstrb_i}))
  `HN_ASSUME(m_apb_setup, psel_i && penable_i |-> $past(psel_i))

  `HN_ASSERT(a_one_post, $onehot0({fw_cpl_valid_o, fw_abort_valid_o, coal_vec_cfg_valid_o,
                                   evt_ack_valid_o, apply_valid}))
  `HN_ASSERT_KNOWN(a_pready_known, pready_o)
  `HN_ASSERT_KNOWN(a_irq_known, fw_irq_o)
  `HN_COVER(c_post_wait, access && post_wait)
  `HN_ASSERT(a_read_no_wait, access && !pwrite_i |-> !post_wait && !dyn_err)
  `HN_ASSERT(a_post_sent_once, post_sent_q |-> !post_taken)
  /* verilator lint_on SYNCASYNCNET */

endmodule
