// ============================================================================
// hn_sq_arbiter_lists.sv : ready list heads, tails and deleted counts
// ============================================================================

`include "hn_assert.svh"

module hn_sq_arbiter_lists
  import hn_pkg::*;
#(
    parameter  int unsigned NUM_FUNC  = 64,
    parameter  int unsigned NUM_CLASS = 5,
    localparam int unsigned FIDX_W    = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1,
    localparam int unsigned CLS_W     = 3,
    localparam int unsigned DEAD_W    = $clog2(VF_MAX_VQ + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Head of the list a pop request names
    input  logic  [FIDX_W-1:0] pop_func_i,
    input  logic  [ CLS_W-1:0] pop_cls_i,
    output slot_t              pop_head_o,

    // List of the operation in stage two
    input  logic  [FIDX_W-1:0] s2_func_i,
    input  logic  [ CLS_W-1:0] s2_cls_i,
    output logic               s2_list_valid_o,
    output slot_t              s2_list_head_o,
    output slot_t              s2_list_tail_o,
    output logic               s2_list_single_o,

    // List updates of stage two
    input logic               push_i,
    input logic               rotate_i,
    input logic               remove_i,
    input slot_t              slot_i,
    input slot_t              next_link_i,
    input logic               clear_i,
    input logic  [FIDX_W-1:0] clear_func_i,

    // Deleted slots still listed, counted per function
    input logic              dead_inc_i,
    input logic [FIDX_W-1:0] dead_inc_func_i,
    input logic              dead_dec_i,
    input logic [FIDX_W-1:0] dead_dec_func_i,

    output logic [NUM_FUNC-1:0][NUM_CLASS-1:0] list_valid_o,
    output logic [NUM_FUNC-1:0]                dead_listed_o
);

  // ==========================================================================
  // List state
  // ==========================================================================

  slot_t [NUM_FUNC-1:0][NUM_CLASS-1:0] lhead_q;
  slot_t [NUM_FUNC-1:0][NUM_CLASS-1:0] ltail_q;
  logic  [NUM_FUNC-1:0][NUM_CLASS-1:0] lvalid_q;
  logic  [NUM_FUNC-1:0][   DEAD_W-1:0] dead_cnt_q;

  assign pop_head_o       = lhead_q[pop_func_i][pop_cls_i];
  assign s2_list_valid_o  = lvalid_q[s2_func_i][s2_cls_i];
  assign s2_list_head_o   = lhead_q[s2_func_i][s2_cls_i];
  assign s2_list_tail_o   = ltail_q[s2_func_i][s2_cls_i];
  assign s2_list_single_o = lhead_q[s2_func_i][s2_cls_i] == ltail_q[s2_func_i][s2_cls_i];
  assign list_valid_o     = lvalid_q;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      dead_listed_o[f] = (dead_cnt_q[f] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lhead_q    <= '0;
      ltail_q    <= '0;
      lvalid_q   <= '0;
      dead_cnt_q <= '0;
    end else begin
      if (dead_inc_i) begin
        dead_cnt_q[dead_inc_func_i] <= dead_cnt_q[dead_inc_func_i] + 1'b1;
      end
      if (dead_dec_i) begin
        dead_cnt_q[dead_dec_func_i] <= dead_cnt_q[dead_dec_func_i] - 1'b1;
      end

      // List heads and tails
      if (push_i) begin
        ltail_q[s2_func_i][s2_cls_i] <= slot_i;
        if (!s2_list_valid_o) begin
          lhead_q[s2_func_i][s2_cls_i]  <= slot_i;
          lvalid_q[s2_func_i][s2_cls_i] <= 1'b1;
        end
      end
      if (rotate_i && !s2_list_single_o) begin
        lhead_q[s2_func_i][s2_cls_i] <= next_link_i;
        ltail_q[s2_func_i][s2_cls_i] <= slot_i;
      end
      if (remove_i) begin
        if (s2_list_single_o) begin
          lvalid_q[s2_func_i][s2_cls_i] <= 1'b0;
        end else begin
          lhead_q[s2_func_i][s2_cls_i] <= next_link_i;
        end
      end

      // A function clear drops its lists. Deleted SQs still listed are left
      // to the unlink scan.
      if (clear_i) begin
        lvalid_q[clear_func_i]   <= '0;
        dead_cnt_q[clear_func_i] <= '0;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_dead_count, dead_dec_i |-> dead_cnt_q[dead_dec_func_i] != '0)
  `HN_ASSERT(a_one_update, $onehot0({push_i, rotate_i, remove_i, clear_i}))
  `HN_ASSERT(a_pop_listed, rotate_i || remove_i |-> s2_list_valid_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
