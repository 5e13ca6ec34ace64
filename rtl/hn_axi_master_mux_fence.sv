// ============================================================================
// hn_axi_master_mux_fence.sv : fence checks of one address channel
// ============================================================================

`include "hn_assert.svh"

module hn_axi_master_mux_fence
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64,
    parameter int unsigned NUM_SRC  = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Unit addresses
    input logic  [NUM_SRC-1:0] src_valid_i,
    input logic  [NUM_SRC-1:0] src_ready_i,
    input func_t [NUM_SRC-1:0] src_func_i,

    // Port address
    input logic  port_valid_i,
    input logic  port_ready_i,
    input func_t port_func_i,

    input logic [NUM_FUNC-1:0] func_fence_i
);

  // The checks read every input; synthesis keeps nothing of this module
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDPARAM */
`ifndef SYNTHESIS
  // A unit checks the fence when it first presents an address, and may then
  // hold its valid even if the fence rises. The mux answers such a request
  // itself, so the unit check is made on the first cycle of each valid only.
  // A port address that is new in a cycle was taken in the one before, and
  // its function must not have been fenced then.
  logic [ NUM_SRC-1:0] src_held_q;
  logic                port_held_q;
  logic [NUM_FUNC-1:0] fence_q;
  logic                port_fenced;
  logic                port_was_fenced;

  assign port_fenced     = func_fenced(NUM_FUNC_MAX'(func_fence_i), port_func_i, NUM_FUNC);
  assign port_was_fenced = func_fenced(NUM_FUNC_MAX'(fence_q), port_func_i, NUM_FUNC);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_held_q  <= '0;
      port_held_q <= 1'b0;
      fence_q     <= '0;
    end else begin
      src_held_q  <= src_valid_i & ~src_ready_i;
      port_held_q <= port_valid_i && !port_ready_i;
      fence_q     <= func_fence_i;
    end
  end

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
    `HN_ASSERT(a_unit_fence, src_valid_i[s] && !src_held_q[s] |->
               !func_fenced(NUM_FUNC_MAX'(func_fence_i), src_func_i[s], NUM_FUNC))
  end

  // No address enters the port stage for a fenced function, and a fenced
  // function at the handshake was already in the stage at the rise
  `HN_ASSERT(a_port_fence, port_valid_i && !port_held_q |-> !port_was_fenced)
  `HN_ASSERT(a_port_fire_fence,
             port_valid_i && port_ready_i && port_fenced |-> port_held_q || !port_was_fenced)
  /* verilator lint_on SYNCASYNCNET */
`endif
  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
