// ============================================================================
// hn_msix.sv : MSI-X tables, pending bits and messages
// ============================================================================

`include "hn_assert.svh"

module hn_msix
  import hn_pkg::*;
#(
  parameter int unsigned NUM_FUNC = 64,
  parameter int unsigned NUM_VI   = 514
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  // MSI-X BAR accesses
  input  msix_bar_req_t               bar_req_i,
  input  logic                        bar_req_valid_i,
  output logic                        bar_req_ready_o,
  output msix_bar_rsp_t               bar_rsp_o,
  output logic                        bar_rsp_valid_o,

  // VI map lookup, response one cycle after acceptance
  output map_req_t                    vi_req_o,
  output logic                        vi_req_valid_o,
  input  logic                        vi_req_ready_i,
  input  map_rsp_t                    vi_rsp_i,

  // Entry initialization and function reset
  input  slot_t                       vi_init_slot_i,
  input  logic                        vi_init_valid_i,
  output logic                        vi_init_ready_o,
  input  func_t                       func_reset_i,
  input  logic                        func_reset_valid_i,
  output logic                        func_reset_ready_o,

  // Vector events
  input  vec_evt_t                    vec_i,
  input  logic                        vec_valid_i,
  output logic                        vec_ready_o,

  // Configuration space state
  input  logic        [NUM_FUNC-1:0]  cfg_msix_enable_i,
  input  logic        [NUM_FUNC-1:0]  cfg_msix_fmask_i,
  input  logic        [NUM_FUNC-1:0]  func_fence_i,

  // Messages
  output logic                        msg_valid_o,
  input  logic                        msg_ready_i,
  output func_t                       msg_func_o,
  output logic        [63:0]          msg_addr_o,
  output logic        [31:0]          msg_data_o,

  output logic                        idle_o
);

endmodule
