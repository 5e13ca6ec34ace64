// ============================================================================
// hn_cpl_engine.sv : CQE build, CQ pointers, parking and coalescing
// ============================================================================

`include "hn_assert.svh"

module hn_cpl_engine
  import hn_pkg::*;
#(
  parameter int unsigned NUM_FUNC = 64,
  parameter int unsigned NUM_VQ   = 514,
  parameter int unsigned NUM_VI   = 514,
  parameter int unsigned NUM_TAGS = 1024
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  // Completions from the tracker
  input  cpl_req_t                    cpl_i,
  input  logic                        cpl_valid_i,
  output logic                        cpl_ready_o,

  // Context changes and CQ head updates
  input  qevt_t                       qevt_i,
  input  logic                        qevt_valid_i,
  output logic                        qevt_ready_o,
  input  cq_head_evt_t                cq_head_i,
  input  logic                        cq_head_valid_i,
  output logic                        cq_head_ready_o,
  input  logic        [NUM_FUNC-1:0]  func_fence_i,

  // Consumed SQ head, combinational read in the fetch unit
  output slot_t                       chead_rd_slot_o,
  input  qptr_t                       chead_rd_i,

  // CQE writes
  output axi_a_t                      aw_o,
  output logic                        aw_valid_o,
  input  logic                        aw_ready_i,
  output axi_w_t                      w_o,
  output logic                        w_valid_o,
  input  logic                        w_ready_i,
  input  axi_b_t                      b_i,
  input  logic                        b_valid_i,
  output logic                        b_ready_o,

  // Tags and vectors
  output tag_t                        tag_free_o,
  output logic                        tag_free_valid_o,
  input  logic                        tag_free_ready_i,
  output vec_evt_t                    vec_o,
  output logic                        vec_valid_o,
  input  logic                        vec_ready_i,

  // Coalescing settings
  input  coal_cfg_t                   coal_cfg_i,
  input  logic                        coal_cfg_valid_i,
  output logic                        coal_cfg_ready_o,
  input  coal_vec_cfg_t               coal_vec_cfg_i,
  input  logic                        coal_vec_cfg_valid_i,
  output logic                        coal_vec_cfg_ready_o,

  // CQE write errors
  output logic                        fatal_valid_o,
  output func_t                       fatal_func_o,
  output fw_evt_t                     evt_o,
  output logic                        evt_valid_o,
  input  logic                        evt_ready_i,

  output logic                        idle_o
);

endmodule
