// ============================================================================
// hn_sq_arbiter_limit.sv : SQ fetch limit and its put-backs
// ============================================================================

`include "hn_assert.svh"

module hn_sq_arbiter_limit
  import hn_pkg::*;
  import hn_sq_arbiter_pkg::*;
#(
    parameter  int unsigned NUM_VQ   = 514,
    localparam int unsigned VQ_IDX_W = $clog2(NUM_VQ)
) (
    input logic clk_i,
    input logic rst_ni,

    // Fetch slots and the limit
    input fetch_slot_t [  FETCH_SLOTS-1:0] slot_sq_i,
    input logic        [FETCH_LIMIT_W-1:0] limit_i,

    // List stage two
    input  slot_t              s2_slot_i,
    output logic               full_o,
    input  logic               hold_i,
    input  logic               unhold_i,
    input  logic  [NUM_VQ-1:0] clear_i,
    output logic  [NUM_VQ-1:0] limit_held_o,

    // Put-backs, taken by list stage one
    output logic  put_valid_o,
    output slot_t put_slot_o,
    input  logic  put_take_i,
    output logic  busy_o
);

  localparam int unsigned IDX_W = $clog2(FETCH_SLOTS);

  typedef logic [VQ_IDX_W-1:0] vqidx_t;
  typedef logic [IDX_W-1:0] idx_t;

  // ==========================================================================
  // Count of the stage-two SQ
  // ==========================================================================
  // Every earlier grant has been accepted when a pop reaches stage two, so
  // the fetch slots show them all.

  logic [FETCH_SLOTS-1:0] match;
  logic [            5:0] held;

  always_comb begin
    held = '0;
    for (int unsigned i = 0; i < FETCH_SLOTS; i++) begin
      match[i] = slot_sq_i[i].valid && (slot_sq_i[i].sq == s2_slot_i);
      held     = held + 6'(match[i]);
    end
  end

  assign full_o = limit_reached(held, 6'(limit_i));

  // ==========================================================================
  // Limit bits
  // ==========================================================================
  // Set with the held bit of a limit hold, cleared wherever the held bit is

  logic   [NUM_VQ-1:0] limit_held_q;
  vqidx_t              s2_idx;

  assign s2_idx = vqidx_t'(s2_slot_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_held_q <= '0;
    end else begin
      limit_held_q <= limit_held_q & ~clear_i;
      if (hold_i) begin
        limit_held_q[s2_idx] <= 1'b1;
      end
      if (unhold_i) begin
        limit_held_q[s2_idx] <= 1'b0;
      end
    end
  end

  assign limit_held_o = limit_held_q;

  // ==========================================================================
  // Released fetch slots
  // ==========================================================================
  // A valid bit that falls is a fetch slot freed in the cycle before. At most
  // two are freed in one cycle, so the lowest and the highest fall cover
  // them.

  fetch_slot_t [FETCH_SLOTS-1:0] prev_q;
  logic        [FETCH_SLOTS-1:0] fall;
  idx_t                          fall_lo;
  idx_t                          fall_hi;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_q <= '0;
    end else begin
      prev_q <= slot_sq_i;
    end
  end

  always_comb begin
    fall_lo = '0;
    fall_hi = '0;
    for (int unsigned i = 0; i < FETCH_SLOTS; i++) begin
      fall[i] = prev_q[i].valid && !slot_sq_i[i].valid;
    end
    for (int i = FETCH_SLOTS - 1; i >= 0; i--) begin
      if (fall[i]) begin
        fall_lo = idx_t'(i);
      end
    end
    for (int unsigned i = 0; i < FETCH_SLOTS; i++) begin
      if (fall[i]) begin
        fall_hi = idx_t'(i);
      end
    end
  end

  // ==========================================================================
  // Pending put-backs
  // ==========================================================================
  // A pending bit is set by a release of a fetch slot of its SQ. The hold of
  // stage two clears it and wins over a release seen in the same cycle,
  // because that slot was freed before the count the hold was decided on.

  logic   [NUM_VQ-1:0] pend_q;
  logic   [NUM_VQ-1:0] elig;
  vqidx_t              pick_slot;
  logic                put_valid_q;
  slot_t               put_slot_q;
  logic                load;

  if (NUM_VQ > PICK_BITS) begin : g_num_vq_check
    $error("hn_sq_arbiter_limit needs NUM_VQ of %0d or fewer", PICK_BITS);
  end

  assign elig      = pend_q & limit_held_q;
  assign pick_slot = vqidx_t'(pick_first(PICK_BITS'(elig)));
  assign load      = (|elig) && (!put_valid_q || put_take_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q      <= '0;
      put_valid_q <= 1'b0;
      put_slot_q  <= '0;
    end else begin
      if (|fall) begin
        pend_q[vqidx_t'(prev_q[fall_lo].sq)] <= 1'b1;
        pend_q[vqidx_t'(prev_q[fall_hi].sq)] <= 1'b1;
      end
      if (load) begin
        pend_q[pick_slot] <= 1'b0;
      end
      if (hold_i) begin
        pend_q[s2_idx] <= 1'b0;
      end

      if (load) begin
        put_valid_q <= 1'b1;
        put_slot_q  <= slot_t'(pick_slot);
      end else if (put_take_i) begin
        put_valid_q <= 1'b0;
      end
    end
  end

  assign put_valid_o = put_valid_q;
  assign put_slot_o  = put_slot_q;
  assign busy_o      = put_valid_q || (|elig);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_two_falls, $countones(fall) <= 2)
  `HN_ASSERT(a_fall_in_range,
             (|fall) |-> (32'(prev_q[fall_lo].sq) < NUM_VQ) && (32'(prev_q[fall_hi].sq) < NUM_VQ))
  `HN_ASSERT(a_hold_counted, hold_i |-> full_o && held != '0)
  `HN_ASSERT(a_hold_alone, !(hold_i && unhold_i))
  `HN_ASSERT(a_put_take, put_take_i |-> put_valid_o)
  `HN_ASSERT(a_put_held, load |-> limit_held_q[pick_slot] && pend_q[pick_slot])
  `HN_ASSERT_HANDSHAKE(a_put_hs, put_valid_o, put_take_i, put_slot_o)

  // An SQ held for the limit always has a way back: a fetch slot still held
  // or just freed, a pending bit, the put-back register or its put-back in
  // stage two
`ifndef SYNTHESIS
  logic [NUM_VQ-1:0] way_back;

  always_comb begin
    way_back = pend_q;
    for (int unsigned i = 0; i < FETCH_SLOTS; i++) begin
      if (slot_sq_i[i].valid) way_back[vqidx_t'(slot_sq_i[i].sq)] = 1'b1;
      if (prev_q[i].valid) way_back[vqidx_t'(prev_q[i].sq)] = 1'b1;
    end
    if (put_valid_q) way_back[vqidx_t'(put_slot_q)] = 1'b1;
    if (unhold_i) way_back[s2_idx] = 1'b1;
  end

  `HN_ASSERT(a_limit_way_back, (limit_held_q & ~way_back) == '0)
`endif
  /* verilator lint_on SYNCASYNCNET */

  `HN_COVER(
      c_hold_release_meet,
      hold_i && (|fall) && ((prev_q[fall_lo].sq == s2_slot_i) || (prev_q[fall_hi].sq == s2_slot_i)))
  `HN_COVER(c_two_falls, $countones(fall) == 2)
  `HN_COVER(c_put_wait, put_valid_o && !put_take_i)

endmodule
