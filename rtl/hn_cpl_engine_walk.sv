// ============================================================================
// hn_cpl_engine_walk.sv : fence and parking cap walk over the CQs
// ============================================================================

`include "hn_assert.svh"

module hn_cpl_engine_walk
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64,
    parameter int unsigned NUM_VQ   = 514
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_FUNC-1:0] func_fence_i,
    input logic [NUM_FUNC-1:0] recap_req_i,

    // CQ under the walk and its lookup
    output slot_t                walk_cq_o,
    output logic  [NUM_FUNC-1:0] walk_mask_o,
    output logic  [NUM_FUNC-1:0] walk_recap_mask_o,
    input  logic                 walk_match_i,

    // Flush request at admission
    output logic walk_want_o,
    input  logic take_walk_i,

    output logic idle_o
);

  localparam int unsigned SIDX_W = $clog2(NUM_VQ);

  // ==========================================================================
  // Walk
  // ==========================================================================
  // On a fence the walk visits every CQ once, one a cycle, and starts a
  // flush chain on each CQ of a fenced function that has parked CQEs. A new
  // parking cap sends one recap operation through the pipeline for each CQ of
  // its function that has parked CQEs, in the same walk.

  logic [NUM_FUNC-1:0] fence_q;
  logic [NUM_FUNC-1:0] fence_rise;
  logic [NUM_FUNC-1:0] walk_req_q;
  logic [NUM_FUNC-1:0] walk_mask_q;
  logic                walk_active_q;
  logic [  SIDX_W-1:0] walk_ptr_q;
  logic                walk_step;
  logic [NUM_FUNC-1:0] recap_req_q;
  logic [NUM_FUNC-1:0] recap_mask_q;

  assign fence_rise = func_fence_i & ~fence_q;
  assign walk_want_o = walk_active_q && walk_match_i;
  assign walk_cq_o = slot_t'(walk_ptr_q);
  assign walk_mask_o = walk_mask_q;
  assign walk_recap_mask_o = recap_mask_q;
  assign walk_step = walk_active_q && (!walk_match_i || take_walk_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q       <= '0;
      walk_req_q    <= '0;
      walk_mask_q   <= '0;
      walk_active_q <= 1'b0;
      walk_ptr_q    <= '0;
      recap_req_q   <= '0;
      recap_mask_q  <= '0;
    end else begin
      fence_q <= func_fence_i;
      if (!walk_active_q && ((walk_req_q != '0) || (recap_req_q != '0))) begin
        walk_mask_q   <= walk_req_q;
        walk_req_q    <= fence_rise;
        recap_mask_q  <= recap_req_q;
        recap_req_q   <= recap_req_i;
        walk_active_q <= 1'b1;
        walk_ptr_q    <= '0;
      end else begin
        walk_req_q  <= walk_req_q | fence_rise;
        recap_req_q <= recap_req_q | recap_req_i;
      end
      if (walk_step) begin
        if (walk_ptr_q == SIDX_W'(NUM_VQ - 1)) begin
          walk_active_q <= 1'b0;
        end else begin
          walk_ptr_q <= walk_ptr_q + 1'b1;
        end
      end
    end
  end

  // A cap setting that arrives wakes the unit at the top, so its request
  // needs to count for idle only once it is registered
  assign idle_o = !walk_active_q && (walk_req_q == '0) && (recap_req_q == '0)
                && (fence_q == func_fence_i);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_take_wanted, take_walk_i |-> walk_want_o)
  `HN_ASSERT(a_ptr_range, walk_ptr_q < SIDX_W'(NUM_VQ))
  /* verilator lint_on SYNCASYNCNET */

endmodule
