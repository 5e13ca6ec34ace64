// ============================================================================
// hn_prp_engine_func_order.sv : read slot wait order of each function
// ============================================================================

`include "hn_assert.svh"

module hn_prp_engine_func_order
  import hn_pkg::*;
  import hn_prp_engine_pkg::CREDIT_W;
#(
    parameter  int unsigned NUM_FUNC = 64,
    parameter  int unsigned NUM_PARK = 4,
    localparam int unsigned PARK_W   = $clog2(NUM_PARK)
) (
    input logic clk_i,
    input logic rst_ni,

    // Stage 3 lookup
    input  func_t              s3_func_i,
    input  logic               s3_replay_i,
    input  logic  [PARK_W-1:0] s3_slot_i,
    output logic               s3_behind_o,

    // Changes from stage 3, at most one a cycle, of the chunk's function.
    // The slot is the new one of a chunk that enters at its first park.
    input logic              enter_i,
    input logic              stay_i,
    input logic              leave_i,
    input logic [PARK_W-1:0] slot_i,
    input logic              short_i,
    input logic              push_i,

    // Credits and limit, for the wait bound
    input logic [        NUM_FUNC-1:0] credit_i,
    input logic [        NUM_FUNC-1:0] reads_due_i,
    input logic [    READ_LIMIT_W-1:0] read_limit_i,
    input func_t                       slot_func_i [NUM_PARK],

    output logic [NUM_PARK-1:0] member_o,
    output logic [NUM_PARK-1:0] first_o,
    output logic [NUM_PARK-1:0] wake_o
);

  // ==========================================================================
  // One linked list per function
  // ==========================================================================
  // The park slots share one next pointer each, and every function keeps a
  // tail and a flag that its list is not empty. The first slot of a list is
  // marked in a vector over the slots, so stage 3 tells the first waiter
  // from the flop of its own park slot.

  logic [NUM_FUNC-1:0] wait_q;
  logic [  PARK_W-1:0] tail_q   [NUM_FUNC];
  logic [  PARK_W-1:0] next_q   [NUM_PARK];
  logic [NUM_PARK-1:0] member_q;
  logic [NUM_PARK-1:0] first_q;
  logic                s3_wait;
  logic                s3_first;
  logic [  PARK_W-1:0] func_tail;
  logic                last;
  logic [  PARK_W-1:0] second;

  always_comb begin
    s3_wait   = 1'b0;
    func_tail = '0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (s3_func_i == func_t'(f)) begin
        s3_wait   = wait_q[f];
        func_tail = tail_q[f];
      end
    end
  end

  assign s3_first    = s3_replay_i && first_q[s3_slot_i];
  assign s3_behind_o = s3_wait && !s3_first;

  // Only the first waiter leaves, and only after a replay, so its successor
  // is read from the flops by the park slot of stage 3
  assign last   = (func_tail == s3_slot_i);
  assign second = next_q[s3_slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q   <= '0;
      member_q <= '0;
      first_q  <= '0;
      for (int f = 0; f < NUM_FUNC; f++) begin
        tail_q[f] <= '0;
      end
      for (int p = 0; p < NUM_PARK; p++) begin
        next_q[p] <= '0;
      end
    end else begin
      if (enter_i) begin
        member_q[slot_i] <= 1'b1;
        for (int f = 0; f < NUM_FUNC; f++) begin
          if (s3_func_i == func_t'(f)) begin
            tail_q[f] <= slot_i;
            wait_q[f] <= 1'b1;
          end
        end
        if (s3_wait) begin
          next_q[func_tail] <= slot_i;
        end else begin
          first_q[slot_i] <= 1'b1;
        end
      end

      if (leave_i) begin
        member_q[s3_slot_i] <= 1'b0;
        first_q[s3_slot_i]  <= 1'b0;
        if (last) begin
          for (int f = 0; f < NUM_FUNC; f++) begin
            if (s3_func_i == func_t'(f)) begin
              wait_q[f] <= 1'b0;
            end
          end
        end else begin
          first_q[second] <= 1'b1;
        end
      end
    end
  end

  assign member_o = member_q;
  assign first_o  = first_q;
  assign wake_o   = (leave_i && !last) ? (NUM_PARK'(1) << second) : '0;

  // ==========================================================================
  // Credits seen by the first waiter
  // ==========================================================================
  // Counted from the first waiter's start, last park or last pass. No other
  // chunk of its function passes a read segment meanwhile, so two credits
  // always bring its function's count down to its need. A limit lowered
  // below a function's count is excused until that count has drained.

  logic [         1:0] credits_q [NUM_FUNC];
  logic [NUM_FUNC-1:0] excused_q;
  logic [CREDIT_W-1:0] limit_q;
  logic [CREDIT_W-1:0] limit;
  logic                limit_fall;
  logic                s3_restart;

  assign limit      = ((read_limit_i == '0) || (32'(read_limit_i) > READ_SLOTS))
                    ? CREDIT_W'(READ_SLOTS) : CREDIT_W'(read_limit_i);
  assign limit_fall = (limit < limit_q);
  assign s3_restart = (enter_i && !s3_wait) || stay_i || leave_i || (push_i && s3_first);

  // A pass of the function is checked against the new limit one cycle after
  // the fall, so it ends the excuse from then on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q   <= CREDIT_W'(READ_SLOTS);
      excused_q <= '0;
      for (int f = 0; f < NUM_FUNC; f++) begin
        credits_q[f] <= '0;
      end
    end else begin
      limit_q <= limit;
      for (int f = 0; f < NUM_FUNC; f++) begin
        if (limit_fall) begin
          excused_q[f] <= reads_due_i[f];
        end else if (!reads_due_i[f] || (push_i && (s3_func_i == func_t'(f)))) begin
          excused_q[f] <= 1'b0;
        end
        if (s3_restart && (s3_func_i == func_t'(f))) begin
          credits_q[f] <= '0;
        end else if (credit_i[f] && wait_q[f] && (credits_q[f] != 2'd3)) begin
          credits_q[f] <= credits_q[f] + 2'd1;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [NUM_FUNC-1:0] first_func;
  logic                first_twice;
  logic [NUM_PARK-1:0] chain;
  logic                broken;
  logic [  PARK_W-1:0] cursor;
  logic [  PARK_W-1:0] list_tail;
  logic                reached;
  logic [         1:0] s3_credits;
  logic                s3_excused;

  // Every list runs from its first slot to its function's tail through
  // members of that function alone, and the lists hold every member
  always_comb begin
    first_func  = '0;
    first_twice = 1'b0;
    chain       = '0;
    broken      = 1'b0;
    cursor      = '0;
    list_tail   = '0;
    reached     = 1'b0;
    for (int p = 0; p < NUM_PARK; p++) begin
      if (first_q[p]) begin
        for (int f = 0; f < NUM_FUNC; f++) begin
          if (slot_func_i[p] == func_t'(f)) begin
            first_twice   = first_twice || first_func[f];
            first_func[f] = 1'b1;
            list_tail     = tail_q[f];
          end
        end
        cursor  = PARK_W'(p);
        reached = 1'b0;
        for (int step = 0; step < NUM_PARK; step++) begin
          if (!reached) begin
            chain[cursor] = 1'b1;
            broken = broken || !member_q[cursor] || (slot_func_i[cursor] != slot_func_i[p]);
            if (cursor == list_tail) begin
              reached = 1'b1;
            end else begin
              cursor = next_q[cursor];
            end
          end
        end
        broken = broken || !reached;
      end
    end
  end

  always_comb begin
    s3_credits = '0;
    s3_excused = 1'b0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (s3_func_i == func_t'(f)) begin
        s3_credits = credits_q[f];
        s3_excused = excused_q[f];
      end
    end
  end

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_func_one_change, $onehot0({enter_i, stay_i, leave_i}))
  `HN_ASSERT(a_func_enter_new, enter_i |-> !member_q[slot_i])
  `HN_ASSERT(a_func_first_only, (stay_i || leave_i) |-> (s3_first && (slot_i == s3_slot_i)))
  `HN_ASSERT(a_func_first_member, (first_q & ~member_q) == '0)
  `HN_ASSERT(a_func_first_per_func, !first_twice && (first_func == wait_q))
  `HN_ASSERT(a_func_list, !broken && (chain == member_q))
  `HN_ASSERT(a_func_no_pass, push_i |-> !s3_behind_o)
  `HN_ASSERT(a_func_order_bound, (stay_i && short_i && !s3_excused) |-> (s3_credits < 2'd2))
  `HN_COVER(c_func_two, enter_i && s3_wait)
  `HN_COVER(c_func_two_funcs, !$onehot0(wait_q))
  `HN_COVER(c_func_pass, leave_i && !last)
  `HN_COVER(c_func_stay, stay_i && short_i)
  /* verilator lint_on SYNCASYNCNET */

endmodule
