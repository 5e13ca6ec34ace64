// ============================================================================
// hn_sq_arbiter_unlink.sv : reports of deleted SQs leaving their lists
// ============================================================================

`include "hn_assert.svh"

module hn_sq_arbiter_unlink
  import hn_pkg::*;
#(
    parameter int unsigned NUM_VQ = 514
) (
    input logic clk_i,
    input logic rst_ni,

    // A deleted SQ that stage two takes off its list, reported at once
    input logic  s2_valid_i,
    input slot_t s2_slot_i,

    // Deleted SQs still listed when their function is cleared
    input logic [NUM_VQ-1:0] pend_set_i,

    output slot_t unlinked_slot_o,
    output logic  unlinked_valid_o,
    output logic  busy_o
);

  localparam int unsigned UNL_GROUP = 32;
  localparam int unsigned UNL_GROUPS = (NUM_VQ + UNL_GROUP - 1) / UNL_GROUP;
  localparam int unsigned UNL_GRP_W = (UNL_GROUPS > 1) ? $clog2(UNL_GROUPS) : 1;
  localparam int unsigned UNL_IDX_W = $clog2(UNL_GROUP);
  localparam int unsigned VQ_IDX_W = $clog2(NUM_VQ);

  // ==========================================================================
  // Unlink reports
  // ==========================================================================
  // The scan looks at one group of 32 slots a cycle and moves on when the
  // group has nothing left, so a clear of 64 queues is reported within
  // about 80 cycles.

  logic  [UNL_GROUPS*UNL_GROUP-1:0] unl_pend_q;
  logic  [           UNL_GRP_W-1:0] unl_grp_q;
  logic  [           UNL_GROUP-1:0] unl_grp_bits;
  logic  [           UNL_IDX_W-1:0] unl_grp_idx;
  logic                             unl_scan;
  logic  [            VQ_IDX_W-1:0] unl_scan_slot;
  logic                             unl_valid_q;
  slot_t                            unl_slot_q;

  assign unl_grp_bits = unl_pend_q[unl_grp_q*UNL_GROUP+:UNL_GROUP];

  always_comb begin
    unl_grp_idx = '0;
    for (int i = UNL_GROUP - 1; i >= 0; i--) begin
      if (unl_grp_bits[i]) begin
        unl_grp_idx = UNL_IDX_W'(i);
      end
    end
  end

  assign unl_scan_slot = VQ_IDX_W'({unl_grp_q, unl_grp_idx});
  assign unl_scan      = (|unl_grp_bits) && !s2_valid_i;

  // A scan report clears its bit after the marks of a clear in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unl_pend_q  <= '0;
      unl_grp_q   <= '0;
      unl_valid_q <= 1'b0;
      unl_slot_q  <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_VQ; s++) begin
        if (pend_set_i[s]) begin
          unl_pend_q[s] <= 1'b1;
        end
      end
      if (unl_scan) begin
        unl_pend_q[unl_scan_slot] <= 1'b0;
      end
      if (!(|unl_grp_bits)) begin
        unl_grp_q <= (unl_grp_q == UNL_GRP_W'(UNL_GROUPS - 1)) ? '0 : unl_grp_q + 1'b1;
      end
      unl_valid_q <= s2_valid_i || unl_scan;
      if (s2_valid_i) begin
        unl_slot_q <= s2_slot_i;
      end else if (unl_scan) begin
        unl_slot_q <= slot_t'(unl_scan_slot);
      end
    end
  end

  assign unlinked_valid_o = unl_valid_q;
  assign unlinked_slot_o  = unl_slot_q;
  assign busy_o           = unl_valid_q || (|unl_pend_q);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_scan_pending, unl_scan |-> unl_pend_q[unl_scan_slot])
  /* verilator lint_on SYNCASYNCNET */

endmodule
