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
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // APB
  input  logic        [APB_ADDR_W-1:0]        paddr_i,
  input  logic                                psel_i,
  input  logic                                penable_i,
  input  logic                                pwrite_i,
  input  logic        [APB_DATA_W-1:0]        pwdata_i,
  input  logic        [APB_DATA_W/8-1:0]      pstrb_i,
  input  logic        [2:0]                   pprot_i,
  output logic                                pready_o,
  output logic        [APB_DATA_W-1:0]        prdata_o,
  output logic                                pslverr_o,
  output logic                                fw_irq_o,

  // Mailbox and firmware completions
  input  mbox_cmd_t                           mbox_i,
  input  logic                                mbox_valid_i,
  output logic                                mbox_ready_o,
  output fw_cpl_t                             fw_cpl_o,
  output logic                                fw_cpl_valid_o,
  input  logic                                fw_cpl_ready_i,
  output fw_abort_t                           fw_abort_o,
  output logic                                fw_abort_valid_o,
  input  logic                                fw_abort_ready_i,

  // Tag generation check
  output gen_chk_t                            gen_chk_o,
  output logic                                gen_chk_valid_o,
  input  logic                                gen_chk_ready_i,
  input  logic                                gen_chk_ok_i,
  input  logic                                gen_chk_rsp_valid_i,

  // Firmware data transfers
  output fw_xfer_t                            fw_xfer_o,
  output logic                                fw_xfer_valid_o,
  input  logic                                fw_xfer_ready_i,
  input  logic                                fw_xfer_refused_i,
  input  xfer_done_t                          fw_done_i,
  input  logic                                fw_done_valid_i,
  output logic                                fw_done_ready_o,

  // Resource commands
  output rsc_cmd_t                            rsc_cmd_o,
  output logic                                rsc_cmd_valid_o,
  input  logic                                rsc_cmd_ready_i,
  input  rsc_rsp_t                            rsc_rsp_i,
  input  logic                                rsc_rsp_valid_i,

  // Queue commands
  output qcmd_t                               qcmd_o,
  output logic                                qcmd_valid_o,
  input  logic                                qcmd_ready_i,
  input  status_t                             qcmd_status_i,
  input  logic                                qcmd_done_i,

  // Settings
  output arb_cfg_t                            arb_cfg_o,
  output logic                                arb_cfg_valid_o,
  input  logic                                arb_cfg_ready_i,
  output tag_cfg_t                            tag_cfg_o,
  output logic                                tag_cfg_valid_o,
  input  logic                                tag_cfg_ready_i,
  output logic        [31:0]                  timeout_o,
  output coal_cfg_t                           coal_cfg_o,
  output logic                                coal_cfg_valid_o,
  input  logic                                coal_cfg_ready_i,
  output coal_vec_cfg_t                       coal_vec_cfg_o,
  output logic                                coal_vec_cfg_valid_o,
  input  logic                                coal_vec_cfg_ready_i,
  output pwr_cfg_t                            pwr_cfg_o,
  output ps_cfg_t                             ps_cfg_o,
  output logic                                ps_cfg_valid_o,
  input  logic                                ps_cfg_ready_i,

  // Shutdown acknowledge
  output logic                                shn_ack_valid_o,
  output func_t                               shn_ack_func_o,

  // Events
  input  fw_evt_t     [NUM_EVT_SRC-1:0]       evt_i,
  input  logic        [NUM_EVT_SRC-1:0]       evt_valid_i,
  output logic        [NUM_EVT_SRC-1:0]       evt_ready_o,

  // Status for read-back
  input  logic        [NUM_FUNC-1:0]          func_online_i,
  input  logic        [NUM_FUNC-1:0]          func_rdy_i,
  input  logic        [NUM_FUNC-1:0][4:0]     func_ps_i
);

endmodule
