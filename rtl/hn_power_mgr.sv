// ============================================================================
// hn_power_mgr.sv : power states, idle timers and clock enables
// ============================================================================

`include "hn_assert.svh"

module hn_power_mgr
  import hn_pkg::*;
#(
  parameter int unsigned NUM_FUNC = 64
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,

  // Unit activity
  input  logic        [NUM_GATED-1:0]      unit_idle_i,
  input  logic        [NUM_GATED-1:0]      unit_wake_i,
  input  logic                             db_wake_i,
  input  logic                             qctx_idle_i,
  input  logic                             qctx_wake_i,

  // Clock enables
  output logic        [NUM_GATED-1:0]      unit_en_o,
  output logic        [NUM_CTX_BANKS-1:0]  bank_en_o,

  // Function state and settings
  input  logic        [NUM_FUNC-1:0]       func_rdy_i,
  input  logic        [NUM_FUNC-1:0]       func_db_i,
  input  pwr_cfg_t                         pwr_cfg_i,
  input  ps_cfg_t                          ps_cfg_i,
  input  logic                             ps_cfg_valid_i,
  output logic                             ps_cfg_ready_o,
  output logic        [NUM_FUNC-1:0][4:0]  func_ps_o
);

endmodule
