// ============================================================================
// hn_prp_engine_read_order.sv : wait order of chunks short of read slots
// ============================================================================

`include "hn_assert.svh"

module hn_prp_engine_read_order
  import hn_pkg::*;
#(
    parameter  int unsigned NUM_PARK = 4,
    localparam int unsigned PARK_W   = $clog2(NUM_PARK)
) (
    input logic clk_i,
    input logic rst_ni,

    // Changes from stage 3, at most one a cycle
    input logic               enter_i,
    input logic               stay_i,
    input logic               leave_i,
    input logic  [PARK_W-1:0] slot_i,
    input func_t              func_i,
    input logic  [       1:0] need_i,

    // Passes of the head and credits
    input logic head_push_i,
    input logic credit_i,

    output logic  [NUM_PARK-1:0] member_o,
    output logic  [NUM_PARK-1:0] head_hot_o,
    output logic                 head_valid_o,
    output logic  [  PARK_W-1:0] head_slot_o,
    output func_t                head_func_o,
    output logic  [         1:0] head_need_o
);

  // ==========================================================================
  // Linked list of waiting slots
  // ==========================================================================

  logic  [NUM_PARK-1:0] member_q;
  logic  [  PARK_W-1:0] next_q       [NUM_PARK];
  func_t                func_q       [NUM_PARK];
  logic  [         1:0] need_q       [NUM_PARK];
  logic                 head_valid_q;
  logic  [  PARK_W-1:0] head_q;
  logic  [  PARK_W-1:0] tail_q;
  func_t                head_func_q;
  logic  [         1:0] head_need_q;
  logic  [NUM_PARK-1:0] head_hot_q;
  logic                 last;
  logic  [  PARK_W-1:0] second;

  // The slot behind the head is read from flops only, so the new head is
  // ready at the edge that takes the old one out
  assign last   = (head_q == tail_q);
  assign second = next_q[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q     <= '0;
      head_valid_q <= 1'b0;
      head_q       <= '0;
      tail_q       <= '0;
      head_func_q  <= '0;
      head_need_q  <= '0;
      head_hot_q   <= '0;
      for (int p = 0; p < NUM_PARK; p++) begin
        next_q[p] <= '0;
        func_q[p] <= '0;
        need_q[p] <= '0;
      end
    end else begin
      if (enter_i) begin
        member_q[slot_i] <= 1'b1;
        func_q[slot_i]   <= func_i;
        need_q[slot_i]   <= need_i;
        tail_q           <= slot_i;
        if (head_valid_q) begin
          next_q[tail_q] <= slot_i;
        end else begin
          head_valid_q <= 1'b1;
          head_q       <= slot_i;
          head_func_q  <= func_i;
          head_need_q  <= need_i;
          head_hot_q   <= NUM_PARK'(1) << slot_i;
        end
      end

      if (stay_i) begin
        need_q[slot_i] <= need_i;
        head_need_q    <= need_i;
      end

      if (leave_i) begin
        member_q[head_q] <= 1'b0;
        if (last) begin
          head_valid_q <= 1'b0;
          head_hot_q   <= '0;
        end else begin
          head_q      <= second;
          head_func_q <= func_q[second];
          head_need_q <= need_q[second];
          head_hot_q  <= NUM_PARK'(1) << second;
        end
      end
    end
  end

  assign member_o     = member_q;
  assign head_hot_o   = head_hot_q;
  assign head_valid_o = head_valid_q;
  assign head_slot_o  = head_q;
  assign head_func_o  = head_func_q;
  assign head_need_o  = head_need_q;

  // ==========================================================================
  // Credits seen by the head
  // ==========================================================================
  // Counted from the head's last park or pass. Others leave the head's need
  // free, so two credits are always enough for it.

  logic [1:0] credits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '0;
    end else if (enter_i || stay_i || leave_i || head_push_i) begin
      credits_q <= '0;
    end else if (credit_i && head_valid_q && (credits_q != 2'd3)) begin
      credits_q <= credits_q + 2'd1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [NUM_PARK-1:0] chain;
  logic [  PARK_W-1:0] cursor;
  logic                reached;

  // The list from the head reaches the tail through the members alone
  always_comb begin
    chain   = '0;
    cursor  = head_q;
    reached = !head_valid_q;
    for (int step = 0; step < NUM_PARK; step++) begin
      if (!reached) begin
        chain[cursor] = 1'b1;
        if (cursor == tail_q) begin
          reached = 1'b1;
        end else begin
          cursor = next_q[cursor];
        end
      end
    end
  end

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_order_one_change, $onehot0({enter_i, stay_i, leave_i}))
  `HN_ASSERT(a_order_enter_new, enter_i |-> !member_q[slot_i])
  `HN_ASSERT(a_order_head_only, (stay_i || leave_i) |-> (head_valid_q && (slot_i == head_q)))
  `HN_ASSERT(a_order_head_member, head_valid_q == (member_q != '0))
  `HN_ASSERT(a_order_head_hot, head_hot_q == (head_valid_q ? (NUM_PARK'(1) << head_q) : '0))
  `HN_ASSERT(a_order_list, reached && (chain == member_q))
  `HN_ASSERT(a_order_bound, stay_i |-> (credits_q < 2'd2))
  `HN_COVER(c_order_two, !$onehot0(member_q))
  `HN_COVER(c_order_head_pass, leave_i && !last)
  `HN_COVER(c_order_stay, stay_i)
  /* verilator lint_on SYNCASYNCNET */

endmodule
