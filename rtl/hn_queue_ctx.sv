// ============================================================================
// hn_queue_ctx.sv : SQ and CQ contexts and doorbell pipeline
// ============================================================================

`include "hn_assert.svh"

module hn_queue_ctx
  import hn_pkg::*;
#(
  parameter int unsigned NUM_FUNC = 64,
  parameter int unsigned NUM_VQ   = 514
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             test_en_i,
  input  logic        [NUM_CTX_BANKS-1:0]  bank_en_i,

  // Doorbells
  input  db_req_t                          db_i,
  input  logic                             db_valid_i,
  output logic                             db_ready_o,
  input  logic        [NUM_FUNC-1:0]       func_fence_i,
  input  logic        [NUM_FUNC-1:0]       func_rdy_i,

  // Map lookups
  output map_req_t                         vq_req_o,
  output logic                             vq_req_valid_o,
  input  logic                             vq_req_ready_i,
  input  map_rsp_t                         vq_rsp_i,
  output map_req_t                         vi_req_o,
  output logic                             vi_req_valid_o,
  input  logic                             vi_req_ready_i,
  input  map_rsp_t                         vi_rsp_i,

  // Pointer updates
  output sq_tail_evt_t                     sq_tail_o,
  output logic                             sq_tail_valid_o,
  input  logic                             sq_tail_ready_i,
  output cq_head_evt_t                     cq_head_o,
  output logic                             cq_head_valid_o,
  input  logic                             cq_head_ready_i,

  // Context change broadcast
  output qevt_t                            qevt_o,
  output logic                             qevt_valid_o,
  input  logic                             qevt_ready_i,

  // Admin queues and function clear
  input  qctl_req_t                        qctl_i,
  input  logic                             qctl_valid_i,
  output logic                             qctl_ready_o,
  output logic                             qctl_done_o,
  output logic                             qctl_ok_o,

  // Firmware queue commands
  input  qcmd_t                            qcmd_i,
  input  logic                             qcmd_valid_i,
  output logic                             qcmd_ready_o,
  output status_t                          qcmd_status_o,
  output logic                             qcmd_done_o,

  // SQ deletion handshakes
  input  slot_t                            arb_unlinked_slot_i,
  input  logic                             arb_unlinked_valid_i,
  output slot_t                            sq_drain_slot_o,
  output logic                             sq_drain_valid_o,
  input  logic                             sq_drain_ready_i,
  input  logic                             sq_drain_done_i,

  // Firmware events
  output fw_evt_t                          evt_o,
  output logic                             evt_valid_o,
  input  logic                             evt_ready_i,

  output logic                             idle_o
);

endmodule
