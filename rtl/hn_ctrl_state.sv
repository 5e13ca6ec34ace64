// ============================================================================
// hn_ctrl_state.sv : per-function enable, reset and quiesce
// ============================================================================

`include "hn_assert.svh"

module hn_ctrl_state
  import hn_pkg::*;
#(
  parameter int unsigned NUM_FUNC = 64
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,

  // Register decode
  input  cc_evt_t                          cc_evt_i,
  input  logic                             cc_evt_valid_i,
  output logic                             cc_evt_ready_o,
  output logic        [NUM_FUNC-1:0]       csts_rdy_o,
  output logic        [NUM_FUNC-1:0]       csts_cfs_o,
  output logic        [NUM_FUNC-1:0][1:0]  csts_shst_o,
  output func_t                            regs_reset_func_o,
  output logic                             regs_reset_valid_o,
  input  logic                             regs_reset_ready_i,

  // Function level reset
  input  logic        [NUM_FUNC-1:0]       flr_i,
  output logic        [NUM_FUNC-1:0]       flr_done_o,

  // Function state
  output logic        [NUM_FUNC-1:0]       func_fence_o,
  output logic        [NUM_FUNC-1:0]       func_fetch_en_o,
  output logic        [NUM_FUNC-1:0]       func_wrr_o,
  output logic        [NUM_FUNC-1:0]       func_online_o,

  // Fatal errors
  input  logic                             fatal_fetch_valid_i,
  input  func_t                            fatal_fetch_func_i,
  input  logic                             fatal_cpl_valid_i,
  input  func_t                            fatal_cpl_func_i,

  // Quiesce
  input  logic        [NUM_FUNC-1:0]       trk_busy_i,
  input  logic        [NUM_FUNC-1:0]       trk_drain_busy_i,
  input  logic        [NUM_FUNC-1:0]       dma_busy_i,

  // Queue context control
  output qctl_req_t                        qctl_o,
  output logic                             qctl_valid_o,
  input  logic                             qctl_ready_i,
  input  logic                             qctl_done_i,
  input  logic                             qctl_ok_i,

  // MSI-X state of a reset function
  output func_t                            msix_reset_func_o,
  output logic                             msix_reset_valid_o,
  input  logic                             msix_reset_ready_i,

  // Online and offline from the resource manager
  input  online_req_t                      online_req_i,
  input  logic                             online_valid_i,
  output logic                             online_ready_o,
  output logic                             online_done_o,

  // Primary allocation apply at its controller-level reset
  output logic                             pf_alloc_apply_o,

  // Firmware
  input  logic                             shn_ack_valid_i,
  input  func_t                            shn_ack_func_i,
  output fw_evt_t                          evt_o,
  output logic                             evt_valid_o,
  input  logic                             evt_ready_i
);

endmodule
