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

    // Request at admission, and the turn it is given after 8 yielded cycles
    output logic walk_want_o,
    output logic walk_turn_o,
    input  logic take_walk_i,
    input  logic admit_i,

    output logic idle_o
);

  localparam int unsigned SIDX_W = $clog2(NUM_VQ);
  localparam int unsigned MAX_YIELD = 8;
  localparam int unsigned WAIT_W = $clog2(MAX_YIELD + 1);

  // ==========================================================================
  // Walk
  // ==========================================================================
  // On a fence the walk visits every CQ once, one a cycle, and starts a
  // flush chain on each CQ of a fenced function that has parked CQEs. A new
  // parking cap sends one recap operation through the pipeline for each valid
  // CQ of its function, in the same walk. An operation of the walk yields to
  // the others for at most MAX_YIELD cycles and then takes the next turn.

  logic [NUM_FUNC-1:0] fence_q;
  logic [NUM_FUNC-1:0] fence_rise;
  logic [NUM_FUNC-1:0] walk_req_q;
  logic [NUM_FUNC-1:0] walk_mask_q;
  logic                walk_active_q;
  logic [  SIDX_W-1:0] walk_ptr_q;
  logic                walk_step;
  logic [NUM_FUNC-1:0] recap_req_q;
  logic [NUM_FUNC-1:0] recap_mask_q;
  logic [  WAIT_W-1:0] wait_q;

  assign fence_rise = func_fence_i & ~fence_q;
  assign walk_want_o = walk_active_q && walk_match_i;
  assign walk_cq_o = slot_t'(walk_ptr_q);
  assign walk_mask_o = walk_mask_q;
  assign walk_recap_mask_o = recap_mask_q;
  assign walk_step = walk_active_q && (!walk_match_i || take_walk_i);
  // The turn is decoded from the count alone, to keep the walk lookup off the
  // ready outputs. A turn whose CQ no longer wants the pipeline costs a cycle.
  assign walk_turn_o = (wait_q == WAIT_W'(MAX_YIELD));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q       <= '0;
      walk_req_q    <= '0;
      walk_mask_q   <= '0;
      walk_active_q <= 1'b0;
      walk_ptr_q    <= '0;
      recap_req_q   <= '0;
      recap_mask_q  <= '0;
      wait_q        <= '0;
    end else begin
      if (!walk_want_o || take_walk_i) begin
        wait_q <= '0;
      end else if (wait_q != WAIT_W'(MAX_YIELD)) begin
        wait_q <= wait_q + 1'b1;
      end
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

`ifndef SYNTHESIS
  // A walk of caps alone ends within 9 x NUM_VQ cycles of its start. Cycles
  // in which the pipeline admits nothing are not counted. A walk that also
  // carries a fence can wait for queue places at its flushes.
  int unsigned walk_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_age_q <= 0;
    end else if (!walk_active_q) begin
      walk_age_q <= 0;
    end else if (admit_i) begin
      walk_age_q <= walk_age_q + 1;
    end
  end

  `HN_ASSERT(a_walk_bound, (walk_active_q && (walk_mask_q == '0)) |-> (walk_age_q < 9 * NUM_VQ))
  `HN_ASSERT(a_walk_turn, (walk_turn_o && walk_want_o && (walk_mask_q == '0)) |-> take_walk_i)
  `HN_COVER(c_walk_turn, walk_turn_o && take_walk_i)
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
