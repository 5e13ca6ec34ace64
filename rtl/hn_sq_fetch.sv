// ============================================================================
// hn_sq_fetch.sv : SQE fetch slots and consumed heads
// ============================================================================

`include "hn_assert.svh"

module hn_sq_fetch
  import hn_pkg::*;
#(
  parameter int unsigned NUM_FUNC = 64,
  parameter int unsigned NUM_VQ   = 514
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  // Grants
  input  grant_t                      grant_i,
  input  logic                        grant_valid_i,
  output logic                        grant_ready_o,

  // Context changes
  input  qevt_t                       qevt_i,
  input  logic                        qevt_valid_i,
  output logic                        qevt_ready_o,
  input  logic        [NUM_FUNC-1:0]  func_fence_i,

  // Host reads
  output axi_a_t                      ar_o,
  output logic                        ar_valid_o,
  input  logic                        ar_ready_i,
  input  axi_r_t                      r_i,
  input  logic                        r_valid_i,
  output logic                        r_ready_o,

  // Landed SQEs and reservations given back
  output sqe_land_t                   sqe_o,
  output logic                        sqe_valid_o,
  input  logic                        sqe_ready_i,
  output tag_rsv_t                    rsv_rel_o,
  output logic                        rsv_rel_valid_o,
  input  logic                        rsv_rel_ready_i,

  // Consumed head read, combinational from the address
  input  slot_t                       chead_rd_slot_i,
  output qptr_t                       chead_rd_o,

  // Fetch errors
  output logic                        fatal_valid_o,
  output func_t                       fatal_func_o,
  output fw_evt_t                     evt_o,
  output logic                        evt_valid_o,
  input  logic                        evt_ready_i,

  output logic                        idle_o
);

endmodule
