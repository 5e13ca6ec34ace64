// ============================================================================
// hn_sq_arbiter_hold.sv : SQs held aside by the parking cap
// ============================================================================

`include "hn_assert.svh"

module hn_sq_arbiter_hold
  import hn_pkg::*;
  import hn_sq_arbiter_pkg::*;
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
    input  logic                grant_i,
    input  logic                create_i,
    input  logic                delete_i,
    input  logic [  NUM_VQ-1:0] clear_i,
    input  logic [  NUM_VQ-1:0] limit_held_i,

    // Woken CQs
    input  cq_ref_t  [NUM_VQ-1:0] sq_cq_i,
    input  cq_room_t [NUM_VQ-1:0] cq_room_i,
    input  slot_t                 cq_wake_i,
    input  logic                  cq_wake_valid_i,
    output logic                  cq_wake_ready_o,

    // Put-backs, taken by list stage one
    output logic  ret_valid_o,
    output slot_t ret_slot_o,
    input  logic  ret_take_i,
    output logic  busy_o
);

  localparam int unsigned NUM_GROUP = (NUM_VQ + PICK_GROUP - 1) / PICK_GROUP;
  localparam int unsigned NUM_ORDER = 2 * NUM_GROUP;
  localparam int unsigned RET_DEPTH = 2;

  typedef enum logic [1:0] {
    WAKE_IDLE,
    WAKE_MATCH,
    WAKE_PUT
  } wake_state_e;

  // ==========================================================================
  // Held and turn bits
  // ==========================================================================
  // Flops, because a wake compares every held SQ with its CQ in one cycle

  logic        [  NUM_VQ-1:0] held_q;
  logic        [  NUM_VQ-1:0] turn_q;
  logic        [  NUM_VQ-1:0] match_q;
  wake_state_e                state_q;
  slot_t                      wake_cq_q;

  logic        [  NUM_VQ-1:0] match;
  logic                       all_turned;
  logic                       put;
  logic        [VQ_IDX_W-1:0] put_slot;

  assign rd_held_o = held_q[rd_slot_i];
  assign s2_held_o = held_q[s2_slot_i];

  // Held SQs of the woken CQ, registered the cycle after the wake is taken so
  // that every hold decided before it is seen. SQs held for the fetch limit
  // wait for a fetch slot instead.
  always_comb begin
    for (int unsigned s = 0; s < NUM_VQ; s++) begin
      match[s] = held_q[s] && !limit_held_i[s] && (sq_cq_i[s].slot == wake_cq_q);
    end
  end

  assign all_turned = &(turn_q | ~match);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      turn_q <= '0;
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

      if ((state_q == WAKE_MATCH) && all_turned) begin
        turn_q <= turn_q & ~match;
      end
      if (grant_i) begin
        turn_q[s2_slot_i] <= 1'b1;
      end
      if (create_i) begin
        turn_q[s2_slot_i] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Put-back order
  // ==========================================================================
  // SQs with a clear turn bit come first, then those with it set, each half
  // in slot order. Each half starts on a group of 32 slots.

  pick_word_t [ NUM_ORDER-1:0] order;
  logic                        order_any;
  logic       [PICK_GRP_W-1:0] order_grp;
  logic       [PICK_POS_W-1:0] order_pos;
  logic                        room_open;

  if (NUM_ORDER > PICK_GROUPS) begin : g_num_vq_check
    $error("hn_sq_arbiter_hold needs NUM_VQ of %0d or fewer", PICK_BITS / 2);
  end

  always_comb begin
    order = '0;
    for (int unsigned s = 0; s < NUM_VQ; s++) begin
      order[s/PICK_GROUP][s%PICK_GROUP]           = match_q[s] && held_q[s] && !turn_q[s];
      order[NUM_GROUP+s/PICK_GROUP][s%PICK_GROUP] = match_q[s] && held_q[s] && turn_q[s];
    end
  end

  assign order_any              = |order;
  assign {order_grp, order_pos} = pick_first(PICK_BITS'(order));

  always_comb begin
    logic [PICK_GRP_W-1:0] grp;
    grp = (order_grp >= PICK_GRP_W'(NUM_GROUP)) ? order_grp - PICK_GRP_W'(NUM_GROUP) : order_grp;
    put_slot = VQ_IDX_W'({grp, order_pos});
  end

  // ==========================================================================
  // Wakes and put-backs
  // ==========================================================================
  // A wake is taken only when no put-back of the last one is still queued or
  // in stage two, so its match sees their held bits cleared. Put-backs wait
  // in a queue of two, so the pick never waits on the pipeline's own take.

  slot_t [RET_DEPTH-1:0] ret_q;
  logic  [          1:0] ret_cnt_q;
  logic                  ret_in_s2_q;
  logic                  ret_push;
  logic                  take_wake;

  assign room_open = (cq_room_i[VQ_IDX_W'(wake_cq_q)] != '0);
  assign cq_wake_ready_o = (state_q == WAKE_IDLE) && (ret_cnt_q == '0) && !ret_in_s2_q;
  assign take_wake = cq_wake_valid_i && cq_wake_ready_o;
  assign put = (state_q == WAKE_PUT) && room_open && order_any && (ret_cnt_q != 2'(RET_DEPTH));
  assign ret_push = put;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= WAKE_IDLE;
      wake_cq_q   <= '0;
      match_q     <= '0;
      ret_q       <= '0;
      ret_cnt_q   <= '0;
      ret_in_s2_q <= 1'b0;
    end else begin
      unique case (state_q)
        WAKE_IDLE: begin
          if (take_wake) begin
            state_q   <= WAKE_MATCH;
            wake_cq_q <= cq_wake_i;
          end
        end
        WAKE_MATCH: begin
          state_q <= WAKE_PUT;
          match_q <= match;
        end
        default: begin
          if (!room_open || !order_any) begin
            state_q <= WAKE_IDLE;
          end
          if (put) begin
            match_q[put_slot] <= 1'b0;
          end
        end
      endcase

      // A slot deleted, created or cleared since the compare leaves the wake
      if (delete_i || create_i) begin
        match_q[s2_slot_i] <= 1'b0;
      end
      for (int unsigned s = 0; s < NUM_VQ; s++) begin
        if (clear_i[s]) begin
          match_q[s] <= 1'b0;
        end
      end

      if (ret_take_i) begin
        ret_q[0] <= ret_q[1];
      end
      if (ret_push) begin
        ret_q[1'(ret_cnt_q-2'(ret_take_i))] <= slot_t'(put_slot);
      end
      ret_cnt_q   <= ret_cnt_q + 2'(ret_push) - 2'(ret_take_i);
      ret_in_s2_q <= ret_take_i;
    end
  end

  assign ret_valid_o = (ret_cnt_q != '0);
  assign ret_slot_o  = ret_q[0];
  assign busy_o      = (state_q != WAKE_IDLE) || (ret_cnt_q != '0) || ret_in_s2_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_ret_take, ret_take_i |-> ret_valid_o)
  `HN_ASSERT(a_hold_alone, !(hold_i && unhold_i))
  `HN_ASSERT(a_hold_new, hold_i |-> !held_q[s2_slot_i])
  `HN_ASSERT(a_put_held, put |-> held_q[put_slot] && match_q[put_slot])
  `HN_ASSERT(a_limit_held, (limit_held_i & ~held_q) == '0)
  `HN_ASSERT(a_put_room, put |-> cq_room_i[VQ_IDX_W'(wake_cq_q)] != '0)
  `HN_ASSERT(a_put_cq, put |-> sq_cq_i[put_slot].slot == wake_cq_q)
  `HN_ASSERT(a_ret_fill, ret_cnt_q <= 2'(RET_DEPTH))
  `HN_ASSERT(a_wake_known, cq_wake_valid_i |-> !$isunknown(cq_wake_i))
  /* verilator lint_on SYNCASYNCNET */

  `HN_COVER(c_wake_none, (state_q == WAKE_MATCH) && !(|match))
  `HN_COVER(c_wake_turned, (state_q == WAKE_MATCH) && all_turned && (|match))
  `HN_COVER(c_wake_shut, (state_q == WAKE_PUT) && !room_open && order_any)
  `HN_COVER(c_put_turned, put && turn_q[put_slot])
  `HN_COVER(c_ret_full, ret_cnt_q == 2'(RET_DEPTH))

endmodule
