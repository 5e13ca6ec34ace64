// ============================================================================
// hn_sq_arbiter_hold.sv : SQs held aside by the parking cap
// ============================================================================

`include "hn_assert.svh"

module hn_sq_arbiter_hold
  import hn_pkg::*;
#(
    parameter  int unsigned NUM_VQ   = 514,
    localparam int unsigned VQ_IDX_W = $clog2(NUM_VQ)
) (
    input logic clk_i,
    input logic rst_ni,

    // Held bits, set and cleared by list stage two
    input  logic [VQ_IDX_W-1:0] rd_slot_i,
    output logic                rd_held_o,
    input  logic [VQ_IDX_W-1:0] s2_slot_i,
    output logic                s2_held_o,
    input  logic                hold_i,
    input  logic                unhold_i,
    input  logic [  NUM_VQ-1:0] clear_i,

    // Return scan
    input  cq_ref_t  [NUM_VQ-1:0] sq_cq_i,
    input  cq_room_t [NUM_VQ-1:0] cq_room_i,
    input  logic                  cap_wake_i,
    output logic                  ret_valid_o,
    output slot_t                 ret_slot_o,
    input  logic                  ret_take_i,
    output logic                  busy_o
);

  // ==========================================================================
  // Held bits and return scan
  // ==========================================================================
  // A pop that finds the CQ of an I/O SQ capped takes the SQ off its list
  // and holds it aside. After each wake from a CQ leaving its cap, the return
  // scan visits every slot once, one a cycle, reads the room of a held slot's
  // CQ in the next cycle, and queues a return for it once the CQ has room.
  // The scan stops while a return waits.

  logic  [  NUM_VQ-1:0] held_q;
  logic  [VQ_IDX_W-1:0] ret_ptr_q;
  logic                 ret_seen_q;
  slot_t                ret_seen_slot_q;
  logic  [VQ_IDX_W-1:0] ret_seen_cq_q;
  logic                 ret_found;
  logic  [  VQ_IDX_W:0] ret_pass_q;
  logic                 ret_valid_q;
  slot_t                ret_slot_q;

  assign rd_held_o = held_q[rd_slot_i];
  assign s2_held_o = held_q[s2_slot_i];
  assign ret_found = ret_seen_q && held_q[VQ_IDX_W'(ret_seen_slot_q)]
                   && (cq_room_i[ret_seen_cq_q] != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q          <= '0;
      ret_ptr_q       <= '0;
      ret_seen_q      <= 1'b0;
      ret_seen_slot_q <= '0;
      ret_seen_cq_q   <= '0;
      ret_valid_q     <= 1'b0;
      ret_slot_q      <= '0;
      ret_pass_q      <= '0;
    end else begin
      if (hold_i) begin
        held_q[s2_slot_i] <= 1'b1;
      end
      if (unhold_i) begin
        held_q[s2_slot_i] <= 1'b0;
      end
      for (int unsigned s = 0; s < NUM_VQ; s++) begin
        if (clear_i[s]) begin
          held_q[s] <= 1'b0;
        end
      end

      if (ret_take_i) begin
        ret_valid_q <= 1'b0;
      end
      // One more slot than a full pass, so the last one read is also decided
      if (cap_wake_i) begin
        ret_pass_q <= (VQ_IDX_W + 1)'(NUM_VQ + 1);
      end else if (!ret_valid_q && (ret_pass_q != '0)) begin
        ret_pass_q <= ret_pass_q - 1'b1;
      end
      if (!ret_valid_q && (ret_pass_q != '0)) begin
        ret_seen_q      <= held_q[ret_ptr_q];
        ret_seen_slot_q <= slot_t'(ret_ptr_q);
        ret_seen_cq_q   <= VQ_IDX_W'(sq_cq_i[ret_ptr_q].slot);
        ret_ptr_q       <= (ret_ptr_q == VQ_IDX_W'(NUM_VQ - 1)) ? '0 : ret_ptr_q + 1'b1;
        if (ret_found) begin
          ret_valid_q <= 1'b1;
          ret_slot_q  <= ret_seen_slot_q;
        end
      end
    end
  end

  assign ret_valid_o = ret_valid_q;
  assign ret_slot_o  = ret_slot_q;
  assign busy_o      = (ret_pass_q != '0) || ret_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_ret_take, ret_take_i |-> ret_valid_q)
  `HN_ASSERT(a_hold_alone, !(hold_i && unhold_i))
  /* verilator lint_on SYNCASYNCNET */

endmodule
