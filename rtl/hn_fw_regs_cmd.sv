// ============================================================================
// hn_fw_regs_cmd.sv : firmware transfer, resource and queue commands
// ============================================================================

`include "hn_assert.svh"

module hn_fw_regs_cmd
  import hn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register access
    input  logic [APB_ADDR_W-1:0] raddr_i,
    output logic [APB_DATA_W-1:0] rdata_o,
    input  logic [APB_ADDR_W-1:0] waddr_i,
    input  logic [APB_DATA_W-1:0] wdata_i,
    input  logic                  wr_i,
    output logic                  werr_o,

    // Firmware data transfers
    output fw_xfer_t fw_xfer_o,
    output logic     fw_xfer_valid_o,
    input  logic     fw_xfer_ready_i,
    input  logic     fw_xfer_refused_i,
    input  logic     fw_done_error_i,
    input  logic     fw_done_valid_i,

    // Resource commands
    output rsc_cmd_t rsc_cmd_o,
    output logic     rsc_cmd_valid_o,
    input  logic     rsc_cmd_ready_i,
    input  rsc_rsp_t rsc_rsp_i,
    input  logic     rsc_rsp_valid_i,

    // Tag generation check and queue commands
    output gen_chk_t gen_chk_o,
    output logic     gen_chk_valid_o,
    input  logic     gen_chk_ready_i,
    input  logic     gen_chk_ok_i,
    input  logic     gen_chk_rsp_valid_i,
    output qcmd_t    qcmd_o,
    output logic     qcmd_valid_o,
    input  logic     qcmd_ready_i,
    input  status_t  qcmd_status_i,
    input  logic     qcmd_done_i,

    // Ends, for the interrupt status
    output logic xfer_end_o,
    output logic rsc_end_o,
    output logic qcmd_end_o
);

  // ==========================================================================
  // States and signals
  // ==========================================================================

  typedef enum logic [2:0] {
    QC_IDLE    = 3'd0,
    QC_CHECK   = 3'd1,
    QC_CHK_RSP = 3'd2,
    QC_SEND    = 3'd3,
    QC_WAIT    = 3'd4
  } qc_state_e;

  // Transfer
  tag_t                       xfer_tag_q;
  gen_t                       xfer_gen_q;
  xfer_dir_e                  xfer_dir_q;
  handle_t                    xfer_handle_q;
  logic        [  XOFF_W-1:0] xfer_offset_q;
  logic        [LEN_DW_W-1:0] xfer_len_q;
  logic        [  XTOT_W-1:0] xfer_total_q;
  fw_xfer_t                   xfer_req_q;
  logic                       xfer_send_q;
  logic                       xfer_busy_q;
  logic                       xfer_done_q;
  logic                       xfer_error_q;
  logic                       xfer_refused_q;
  logic                       xfer_end;

  // Resource command
  logic        [        31:0] rsc_reg_q;
  rsc_cmd_t                   rsc_req_q;
  logic                       rsc_send_q;
  logic                       rsc_busy_q;
  logic                       rsc_done_q;
  rsc_reason_e                rsc_reason_q;
  logic        [        31:0] rsc_data_q;

  // Queue command
  tag_t                       qc_tag_q;
  gen_t                       qc_gen_q;
  qcmd_op_e                   qc_op_q;
  func_t                      qc_func_q;
  qid_t                       qc_qid_q;
  logic        [       31:12] qc_base_lo_q;
  logic        [        31:0] qc_base_hi_q;
  qptr_t                      qc_qsize_q;
  qid_t                       qc_cqid_q;
  logic                       qc_pc_q;
  logic                       qc_ien_q;
  qprio_e                     qc_prio_q;
  logic        [        10:0] qc_iv_q;
  qcmd_t                      qc_req_q;
  gen_chk_t                   qc_chk_q;
  qc_state_e                  qc_state_q;
  logic                       qc_done_q;
  logic                       qc_refused_q;
  status_t                    qc_status_q;
  logic                       qc_end;

  // ==========================================================================
  // Read data and go errors
  // ==========================================================================

  always_comb begin
    rdata_o = '0;
    unique case (raddr_i)
      hn_regs_pkg::FW_XFER_TAG: begin
        rdata_o[hn_regs_pkg::TAG_LSB+:TAG_W] = xfer_tag_q;
        rdata_o[hn_regs_pkg::GEN_LSB+:GEN_W] = xfer_gen_q;
        rdata_o[hn_regs_pkg::XFER_DIR_BIT]   = xfer_dir_q;
      end
      hn_regs_pkg::FW_XFER_HANDLE:  rdata_o = 32'(xfer_handle_q);
      hn_regs_pkg::FW_XFER_OFFSET:  rdata_o = 32'(xfer_offset_q);
      hn_regs_pkg::FW_XFER_LEN:     rdata_o = 32'(xfer_len_q);
      hn_regs_pkg::FW_XFER_TOTAL:   rdata_o = 32'(xfer_total_q);
      hn_regs_pkg::FW_XFER_STATUS: begin
        rdata_o[hn_regs_pkg::XFER_BUSY_BIT]    = xfer_busy_q;
        rdata_o[hn_regs_pkg::XFER_DONE_BIT]    = xfer_done_q;
        rdata_o[hn_regs_pkg::XFER_ERROR_BIT]   = xfer_error_q;
        rdata_o[hn_regs_pkg::XFER_REFUSED_BIT] = xfer_refused_q;
      end
      hn_regs_pkg::FW_RSC_CMD:      rdata_o = rsc_reg_q;
      hn_regs_pkg::FW_RSC_STATUS: begin
        rdata_o[hn_regs_pkg::RSC_BUSY_BIT]                              = rsc_busy_q;
        rdata_o[hn_regs_pkg::RSC_DONE_BIT]                              = rsc_done_q;
        rdata_o[hn_regs_pkg::RSC_REASON_LSB+:hn_regs_pkg::RSC_REASON_W] = rsc_reason_q;
      end
      hn_regs_pkg::FW_RSC_DATA:     rdata_o = rsc_data_q;
      hn_regs_pkg::FW_QCMD_TAG: begin
        rdata_o[hn_regs_pkg::TAG_LSB+:TAG_W] = qc_tag_q;
        rdata_o[hn_regs_pkg::GEN_LSB+:GEN_W] = qc_gen_q;
      end
      hn_regs_pkg::FW_QCMD_OP: begin
        rdata_o[hn_regs_pkg::QCMD_OP_LSB+:hn_regs_pkg::QCMD_OP_W] = qc_op_q;
        rdata_o[hn_regs_pkg::QCMD_FUNC_LSB+:FUNC_W]               = qc_func_q;
        rdata_o[hn_regs_pkg::QCMD_QID_LSB+:QID_W]                 = qc_qid_q;
      end
      hn_regs_pkg::FW_QCMD_BASE_LO: rdata_o[31:12] = qc_base_lo_q;
      hn_regs_pkg::FW_QCMD_BASE_HI: rdata_o = qc_base_hi_q;
      hn_regs_pkg::FW_QCMD_SIZE: begin
        rdata_o[hn_regs_pkg::QCMD_QSIZE_LSB+:QPTR_W] = qc_qsize_q;
        rdata_o[hn_regs_pkg::QCMD_CQID_LSB+:QID_W]   = qc_cqid_q;
      end
      hn_regs_pkg::FW_QCMD_ATTR: begin
        rdata_o[hn_regs_pkg::QCMD_PC_BIT]                         = qc_pc_q;
        rdata_o[hn_regs_pkg::QCMD_IEN_BIT]                        = qc_ien_q;
        rdata_o[hn_regs_pkg::QCMD_PRIO_LSB+:2]                    = qc_prio_q;
        rdata_o[hn_regs_pkg::QCMD_IV_LSB+:hn_regs_pkg::QCMD_IV_W] = qc_iv_q;
      end
      hn_regs_pkg::FW_QCMD_STATUS: begin
        rdata_o[hn_regs_pkg::QCMD_BUSY_BIT]       = (qc_state_q != QC_IDLE);
        rdata_o[hn_regs_pkg::QCMD_DONE_BIT]       = qc_done_q;
        rdata_o[hn_regs_pkg::QCMD_REFUSED_BIT]    = qc_refused_q;
        rdata_o[hn_regs_pkg::QCMD_STATUS_LSB+:15] = qc_status_q;
      end
      default:                      rdata_o = '0;
    endcase
  end

  always_comb begin
    werr_o = 1'b0;
    unique case (waddr_i)
      hn_regs_pkg::FW_XFER_GO:
      werr_o = xfer_busy_q || (xfer_len_q == '0)
               || (32'(xfer_len_q) > hn_regs_pkg::XFER_LEN_MAX)
               || (xfer_offset_q[1:0] != 2'b00);
      hn_regs_pkg::FW_RSC_GO: werr_o = rsc_busy_q;
      hn_regs_pkg::FW_QCMD_GO: werr_o = (qc_state_q != QC_IDLE);
      default: werr_o = 1'b0;
    endcase
  end

  // ==========================================================================
  // Firmware transfer
  // ==========================================================================

  assign xfer_end = (xfer_send_q && fw_xfer_ready_i && fw_xfer_refused_i)
                    || (xfer_busy_q && !xfer_send_q && fw_done_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xfer_tag_q     <= '0;
      xfer_gen_q     <= '0;
      xfer_dir_q     <= DIR_TO_HOST;
      xfer_handle_q  <= '0;
      xfer_offset_q  <= '0;
      xfer_len_q     <= '0;
      xfer_total_q   <= '0;
      xfer_req_q     <= '0;
      xfer_send_q    <= 1'b0;
      xfer_busy_q    <= 1'b0;
      xfer_done_q    <= 1'b0;
      xfer_error_q   <= 1'b0;
      xfer_refused_q <= 1'b0;
    end else begin
      if (wr_i) begin
        unique case (waddr_i)
          hn_regs_pkg::FW_XFER_TAG: begin
            xfer_tag_q <= wdata_i[hn_regs_pkg::TAG_LSB+:TAG_W];
            xfer_gen_q <= wdata_i[hn_regs_pkg::GEN_LSB+:GEN_W];
            xfer_dir_q <= xfer_dir_e'(wdata_i[hn_regs_pkg::XFER_DIR_BIT]);
          end
          hn_regs_pkg::FW_XFER_HANDLE: xfer_handle_q <= wdata_i[HANDLE_W-1:0];
          hn_regs_pkg::FW_XFER_OFFSET: xfer_offset_q <= wdata_i[XOFF_W-1:0];
          hn_regs_pkg::FW_XFER_LEN:    xfer_len_q    <= wdata_i[LEN_DW_W-1:0];
          hn_regs_pkg::FW_XFER_TOTAL:  xfer_total_q  <= wdata_i[XTOT_W-1:0];
          default: ;
        endcase
      end

      if (wr_i && (waddr_i == hn_regs_pkg::FW_XFER_GO)) begin
        xfer_req_q.gen         <= xfer_gen_q;
        xfer_req_q.xfer.tag    <= xfer_tag_q;
        xfer_req_q.xfer.dir    <= xfer_dir_q;
        xfer_req_q.xfer.handle <= xfer_handle_q;
        xfer_req_q.xfer.offset <= xfer_offset_q;
        xfer_req_q.xfer.len_dw <= xfer_len_q;
        xfer_req_q.xfer.total  <= xfer_total_q;
        xfer_send_q            <= 1'b1;
        xfer_busy_q            <= 1'b1;
        xfer_done_q            <= 1'b0;
        xfer_error_q           <= 1'b0;
        xfer_refused_q         <= 1'b0;
      end else if (xfer_send_q && fw_xfer_ready_i) begin
        xfer_send_q <= 1'b0;
        if (fw_xfer_refused_i) begin
          xfer_busy_q    <= 1'b0;
          xfer_refused_q <= 1'b1;
        end
      end else if (xfer_busy_q && !xfer_send_q && fw_done_valid_i) begin
        xfer_busy_q  <= 1'b0;
        xfer_done_q  <= 1'b1;
        xfer_error_q <= fw_done_error_i;
      end
    end
  end

  assign fw_xfer_o       = xfer_req_q;
  assign fw_xfer_valid_o = xfer_send_q;

  // ==========================================================================
  // Resource command
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsc_reg_q    <= '0;
      rsc_req_q    <= '0;
      rsc_send_q   <= 1'b0;
      rsc_busy_q   <= 1'b0;
      rsc_done_q   <= 1'b0;
      rsc_reason_q <= RSC_OK;
      rsc_data_q   <= '0;
    end else begin
      if (wr_i && (waddr_i == hn_regs_pkg::FW_RSC_CMD)) begin
        rsc_reg_q <= '0;
        rsc_reg_q[hn_regs_pkg::RSC_OP_LSB+:hn_regs_pkg::RSC_OP_W]    <=
          wdata_i[hn_regs_pkg::RSC_OP_LSB+:hn_regs_pkg::RSC_OP_W];
        rsc_reg_q[hn_regs_pkg::RSC_TYPE_BIT] <= wdata_i[hn_regs_pkg::RSC_TYPE_BIT];
        rsc_reg_q[hn_regs_pkg::RSC_FUNC_LSB+:FUNC_W] <= wdata_i[hn_regs_pkg::RSC_FUNC_LSB+:FUNC_W];
        rsc_reg_q[hn_regs_pkg::RSC_COUNT_LSB+:hn_regs_pkg::RSC_COUNT_W] <=
          wdata_i[hn_regs_pkg::RSC_COUNT_LSB+:hn_regs_pkg::RSC_COUNT_W];
      end

      if (wr_i && (waddr_i == hn_regs_pkg::FW_RSC_GO)) begin
        rsc_req_q.op    <= rsc_op_e'(rsc_reg_q[hn_regs_pkg::RSC_OP_LSB+:hn_regs_pkg::RSC_OP_W]);
        rsc_req_q.rtype <= rsc_type_e'(rsc_reg_q[hn_regs_pkg::RSC_TYPE_BIT]);
        rsc_req_q.func  <= rsc_reg_q[hn_regs_pkg::RSC_FUNC_LSB+:FUNC_W];
        rsc_req_q.count <= rsc_reg_q[hn_regs_pkg::RSC_COUNT_LSB+:SLOT_W];
        rsc_send_q      <= 1'b1;
        rsc_busy_q      <= 1'b1;
        rsc_done_q      <= 1'b0;
      end else begin
        if (rsc_send_q && rsc_cmd_ready_i) begin
          rsc_send_q <= 1'b0;
        end
        if (rsc_busy_q && rsc_rsp_valid_i) begin
          rsc_busy_q   <= 1'b0;
          rsc_done_q   <= 1'b1;
          rsc_reason_q <= rsc_rsp_i.reason;
          if ((rsc_req_q.op == RSC_QUERY_FUNC) || (rsc_req_q.op == RSC_QUERY_POOL)
              || (rsc_req_q.op == rsc_op_e'(3'd7))) begin
            rsc_data_q <= rsc_rsp_i.data;
          end
        end
      end
    end
  end

  assign rsc_cmd_o = rsc_req_q;
  assign rsc_cmd_valid_o = rsc_send_q;

  // ==========================================================================
  // Queue command
  // ==========================================================================
  // The admin command's tag and generation are checked first, so a command
  // taken back by a reset cannot change another tenant's queues.

  assign qc_end = ((qc_state_q == QC_CHK_RSP) && gen_chk_rsp_valid_i && !gen_chk_ok_i)
                  || ((qc_state_q == QC_WAIT) && qcmd_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qc_tag_q     <= '0;
      qc_gen_q     <= '0;
      qc_op_q      <= QCMD_CREATE_SQ;
      qc_func_q    <= '0;
      qc_qid_q     <= '0;
      qc_base_lo_q <= '0;
      qc_base_hi_q <= '0;
      qc_qsize_q   <= '0;
      qc_cqid_q    <= '0;
      qc_pc_q      <= 1'b0;
      qc_ien_q     <= 1'b0;
      qc_prio_q    <= PRIO_URGENT;
      qc_iv_q      <= '0;
      qc_req_q     <= '0;
      qc_chk_q     <= '0;
      qc_state_q   <= QC_IDLE;
      qc_done_q    <= 1'b0;
      qc_refused_q <= 1'b0;
      qc_status_q  <= STATUS_OK;
    end else begin
      if (wr_i) begin
        unique case (waddr_i)
          hn_regs_pkg::FW_QCMD_TAG: begin
            qc_tag_q <= wdata_i[hn_regs_pkg::TAG_LSB+:TAG_W];
            qc_gen_q <= wdata_i[hn_regs_pkg::GEN_LSB+:GEN_W];
          end
          hn_regs_pkg::FW_QCMD_OP: begin
            qc_op_q   <= qcmd_op_e'(wdata_i[hn_regs_pkg::QCMD_OP_LSB+:hn_regs_pkg::QCMD_OP_W]);
            qc_func_q <= wdata_i[hn_regs_pkg::QCMD_FUNC_LSB+:FUNC_W];
            qc_qid_q  <= wdata_i[hn_regs_pkg::QCMD_QID_LSB+:QID_W];
          end
          hn_regs_pkg::FW_QCMD_BASE_LO: qc_base_lo_q <= wdata_i[31:12];
          hn_regs_pkg::FW_QCMD_BASE_HI: qc_base_hi_q <= wdata_i;
          hn_regs_pkg::FW_QCMD_SIZE: begin
            qc_qsize_q <= wdata_i[hn_regs_pkg::QCMD_QSIZE_LSB+:QPTR_W];
            qc_cqid_q  <= wdata_i[hn_regs_pkg::QCMD_CQID_LSB+:QID_W];
          end
          hn_regs_pkg::FW_QCMD_ATTR: begin
            qc_pc_q   <= wdata_i[hn_regs_pkg::QCMD_PC_BIT];
            qc_ien_q  <= wdata_i[hn_regs_pkg::QCMD_IEN_BIT];
            qc_prio_q <= qprio_e'(wdata_i[hn_regs_pkg::QCMD_PRIO_LSB+:2]);
            qc_iv_q   <= wdata_i[hn_regs_pkg::QCMD_IV_LSB+:hn_regs_pkg::QCMD_IV_W];
          end
          default: ;
        endcase
      end

      unique case (qc_state_q)
        QC_IDLE: begin
          if (wr_i && (waddr_i == hn_regs_pkg::FW_QCMD_GO)) begin
            qc_chk_q.tag       <= qc_tag_q;
            qc_chk_q.gen       <= qc_gen_q;
            qc_req_q.op        <= qc_op_q;
            qc_req_q.func      <= qc_func_q;
            qc_req_q.qid       <= qc_qid_q;
            qc_req_q.base_page <= {qc_base_hi_q, qc_base_lo_q};
            qc_req_q.qsize     <= qc_qsize_q;
            qc_req_q.cqid      <= qc_cqid_q;
            qc_req_q.prio      <= qc_prio_q;
            qc_req_q.iv        <= qc_iv_q;
            qc_req_q.ien       <= qc_ien_q;
            qc_req_q.pc        <= qc_pc_q;
            qc_done_q          <= 1'b0;
            qc_refused_q       <= 1'b0;
            qc_state_q         <= QC_CHECK;
          end
        end
        QC_CHECK: begin
          if (gen_chk_ready_i) begin
            qc_state_q <= QC_CHK_RSP;
          end
        end
        QC_CHK_RSP: begin
          if (gen_chk_rsp_valid_i) begin
            if (gen_chk_ok_i) begin
              qc_state_q <= QC_SEND;
            end else begin
              qc_refused_q <= 1'b1;
              qc_state_q   <= QC_IDLE;
            end
          end
        end
        QC_SEND: begin
          if (qcmd_ready_i) begin
            qc_state_q <= QC_WAIT;
          end
        end
        QC_WAIT: begin
          if (qcmd_done_i) begin
            qc_done_q   <= 1'b1;
            qc_status_q <= qcmd_status_i;
            qc_state_q  <= QC_IDLE;
          end
        end
        default: begin
          qc_state_q <= QC_IDLE;
        end
      endcase
    end
  end

  assign gen_chk_o       = qc_chk_q;
  assign gen_chk_valid_o = (qc_state_q == QC_CHECK);
  assign qcmd_o          = qc_req_q;
  assign qcmd_valid_o    = (qc_state_q == QC_SEND);


  assign xfer_end_o      = xfer_end;
  assign rsc_end_o       = rsc_busy_q && rsc_rsp_valid_i;
  assign qcmd_end_o      = qc_end;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_gen_chk_hs, gen_chk_valid_o, gen_chk_ready_i, gen_chk_o)
  `HN_ASSERT_HANDSHAKE(a_xfer_hs, fw_xfer_valid_o, fw_xfer_ready_i, fw_xfer_o)
  `HN_ASSERT_HANDSHAKE(a_rsc_hs, rsc_cmd_valid_o, rsc_cmd_ready_i, rsc_cmd_o)
  `HN_ASSERT_HANDSHAKE(a_qcmd_hs, qcmd_valid_o, qcmd_ready_i, qcmd_o)

  // One response per request, only while waiting for it
  `HN_ASSERT(a_rsc_rsp_busy, rsc_rsp_valid_i |-> rsc_busy_q && !rsc_send_q)
  `HN_ASSERT(a_qcmd_done_wait, qcmd_done_i |-> (qc_state_q == QC_WAIT))
  `HN_ASSERT(a_fw_done_busy, fw_done_valid_i |-> xfer_busy_q && !xfer_send_q)
  `HN_ASSERT(a_gen_rsp_wait, gen_chk_rsp_valid_i |-> (qc_state_q == QC_CHK_RSP))
  `HN_ASSERT(a_refused_ready, fw_xfer_refused_i && xfer_send_q |-> fw_xfer_ready_i)
  /* verilator lint_on SYNCASYNCNET */

endmodule
