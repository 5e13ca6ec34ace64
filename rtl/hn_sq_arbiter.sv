// ============================================================================
// hn_sq_arbiter.sv : ready lists and SQ arbitration
// ============================================================================

`include "hn_assert.svh"

module hn_sq_arbiter
  import hn_pkg::*;
#(
  parameter int unsigned NUM_FUNC = 64,
  parameter int unsigned NUM_VQ   = 514
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  // SQ tail updates
  input  sq_tail_evt_t                tail_i,
  input  logic                        tail_valid_i,
  output logic                        tail_ready_o,

  // Context changes
  input  qevt_t                       qevt_i,
  input  logic                        qevt_valid_i,
  output logic                        qevt_ready_o,

  // Function state
  input  logic        [NUM_FUNC-1:0]  func_fetch_en_i,
  input  logic        [NUM_FUNC-1:0]  func_wrr_i,
  input  logic        [NUM_FUNC-1:0]  func_room_i,
  input  logic        [NUM_FUNC-1:0]  func_admin_room_i,

  // Firmware settings
  input  arb_cfg_t                    arb_cfg_i,
  input  logic                        arb_cfg_valid_i,
  output logic                        arb_cfg_ready_o,

  // Grants and tag reservations
  output grant_t                      grant_o,
  output logic                        grant_valid_o,
  input  logic                        grant_ready_i,
  output tag_rsv_t                    rsv_o,
  output logic                        rsv_valid_o,
  input  logic                        rsv_ready_i,

  // A deleted SQ has left its ready list
  output slot_t                       unlinked_slot_o,
  output logic                        unlinked_valid_o,

  output logic                        idle_o
);

endmodule
