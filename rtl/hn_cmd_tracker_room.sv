// ============================================================================
// hn_cmd_tracker_room.sv : places per function at the back-end port
// ============================================================================

`include "hn_assert.svh"

module hn_cmd_tracker_room
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Transfer request port
    input logic port_valid_i,
    input logic port_ready_i,

    // Request counted in the write stage, with its tag's function, or found
    // stray there
    input logic  attr_i,
    input func_t attr_func_i,
    input logic  stray_i,

    // Place freed by the PRP engine
    input logic  free_i,
    input func_t free_func_i,
    input logic  free_stray_i,

    output logic [NUM_FUNC-1:0] room_o,
    output logic                idle_o
);

  localparam int unsigned FIDX_W = $clog2(NUM_FUNC);
  localparam int unsigned CNT_W = $clog2(ROOM_TOTAL + 1);
  localparam int unsigned SUM_W = CNT_W + 1;

  // ==========================================================================
  // Counts
  // ==========================================================================
  // A request is pending from its transfer until the write stage names its
  // function, and is counted for that function from then until its place is
  // freed. Every pending request is reserved in every function's bit. A stray
  // request has no function, so it stays pending until its place is freed.

  logic [NUM_FUNC-1:0][CNT_W-1:0] count_q;
  logic [NUM_FUNC-1:0][CNT_W-1:0] count_d;
  logic               [CNT_W-1:0] total_q;
  logic               [CNT_W-1:0] total_d;
  logic               [CNT_W-1:0] pending_q;
  logic               [CNT_W-1:0] pending_base;
  logic               [CNT_W-1:0] pending_d;
  logic                           take;
  logic                           free_func;
  logic                           free_pending;
  logic               [FIDX_W-1:0] attr_fidx;
  logic               [FIDX_W-1:0] free_fidx;

  assign take         = port_valid_i && port_ready_i;
  assign free_func    = free_i && !free_stray_i;
  assign free_pending = free_i && free_stray_i;
  assign attr_fidx    = attr_func_i[FIDX_W-1:0];
  assign free_fidx    = free_func_i[FIDX_W-1:0];

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      count_d[f] = count_q[f] + CNT_W'(attr_i && (attr_fidx == FIDX_W'(f)))
                 - CNT_W'(free_func && (free_fidx == FIDX_W'(f)));
    end
  end

  assign total_d      = total_q + CNT_W'(attr_i) - CNT_W'(free_func);
  assign pending_base = pending_q - CNT_W'(attr_i) - CNT_W'(free_pending);
  assign pending_d    = pending_base + CNT_W'(take);

  // ==========================================================================
  // Room bits
  // ==========================================================================
  // Both limits are compared with and without this cycle's transfer, and the
  // transfer only selects between them, so the port's valid reaches the
  // register through one mux.

  logic [SUM_W-1:0]    total_sum;
  logic                total_ok;
  logic                total_ok_take;
  logic [NUM_FUNC-1:0] func_ok;
  logic [NUM_FUNC-1:0] func_ok_take;
  logic [NUM_FUNC-1:0] room_d;
  logic [NUM_FUNC-1:0] room_q;

  assign total_sum     = SUM_W'(total_d) + SUM_W'(pending_base);
  assign total_ok      = (32'(total_sum) < ROOM_TOTAL);
  assign total_ok_take = (32'(total_sum) + 1 < ROOM_TOTAL);

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      func_ok[f]      = (32'(SUM_W'(count_d[f]) + SUM_W'(pending_base)) < ROOM_FUNC);
      func_ok_take[f] = (32'(SUM_W'(count_d[f]) + SUM_W'(pending_base)) + 1 < ROOM_FUNC);
    end
  end

  assign room_d = !enable_i ? '0
                : take ? (func_ok_take & {NUM_FUNC{total_ok_take}})
                : (func_ok & {NUM_FUNC{total_ok}});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      total_q   <= '0;
      pending_q <= '0;
      room_q    <= '0;
    end else begin
      count_q   <= count_d;
      total_q   <= total_d;
      pending_q <= pending_d;
      room_q    <= room_d;
    end
  end

  assign room_o = room_q;
  assign idle_o = (total_q == '0) && (pending_q == '0);

  // ==========================================================================
  // Room seen by each request
  // ==========================================================================
  // The function of a request is known only in the write stage, so the room
  // bits of the cycle it was first offered are kept in order until then.
  // Requests reach the write stage in the order of their transfers.

`ifndef SYNTHESIS
  localparam int unsigned SEEN_DEPTH = 16;
  localparam int unsigned SEEN_W = $clog2(SEEN_DEPTH);

  logic                held_q;
  logic [NUM_FUNC-1:0] first_room_q;
  logic [NUM_FUNC-1:0] offer_room;
  logic [NUM_FUNC-1:0] seen_q      [SEEN_DEPTH];
  logic [  SEEN_W-1:0] seen_wptr_q;
  logic [  SEEN_W-1:0] seen_rptr_q;
  logic [    SEEN_W:0] seen_count_q;
  logic [NUM_FUNC-1:0] seen_head;

  assign offer_room = held_q ? first_room_q : room_q;
  assign seen_head  = seen_q[seen_rptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= 1'b0;
      first_room_q <= '0;
      seen_wptr_q  <= '0;
      seen_rptr_q  <= '0;
      seen_count_q <= '0;
      for (int i = 0; i < SEEN_DEPTH; i++) begin
        seen_q[i] <= '0;
      end
    end else begin
      held_q       <= port_valid_i && !port_ready_i;
      first_room_q <= offer_room;
      if (take) begin
        seen_q[seen_wptr_q] <= offer_room;
        seen_wptr_q         <= seen_wptr_q + 1'b1;
      end
      if (attr_i || stray_i) begin
        seen_rptr_q <= seen_rptr_q + 1'b1;
      end
      seen_count_q <= seen_count_q + (SEEN_W + 1)'(take) - (SEEN_W + 1)'(attr_i || stray_i);
    end
  end

  // Stray requests between the write stage and their free
  int unsigned strays_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strays_open_q <= 0;
    end else begin
      strays_open_q <= strays_open_q + 32'(stray_i) - 32'(free_pending);
    end
  end
`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_presented_with_room, attr_i |-> seen_head[attr_fidx])
  `HN_ASSERT(a_seen_order, (attr_i || stray_i) |-> (seen_count_q != '0))
  `HN_ASSERT(a_attr_or_stray, !(attr_i && stray_i))
  `HN_ASSERT(a_seen_bound, 32'(seen_count_q) <= SEEN_DEPTH)
  `HN_ASSERT(a_pending_no_underflow, (32'(attr_i) + 32'(free_pending)) <= 32'(pending_q))
  `HN_ASSERT(a_free_no_underflow, free_func |-> ((count_q[free_fidx] != '0) && (total_q != '0)))
  `HN_ASSERT(a_stray_free_known, free_pending |-> (strays_open_q != 0))
  `HN_ASSERT(a_free_func_in_build, free_i |-> (32'(free_func_i) < NUM_FUNC))
  `HN_ASSERT(a_attr_func_in_build, attr_i |-> (32'(attr_func_i) < NUM_FUNC))
  `HN_ASSERT(a_total_bound, 32'(total_q) <= ROOM_TOTAL)
  `HN_ASSERT(a_total_pending_bound, (32'(total_q) + 32'(pending_q)) <= ROOM_TOTAL)
  `HN_ASSERT(a_room_off_disabled, !enable_i |=> (room_q == '0))
  `HN_ASSERT_KNOWN(a_room_known, room_o)
  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_func_bound
    `HN_ASSERT(a_func_bound, 32'(count_q[f]) <= ROOM_FUNC)
  end
  `HN_COVER(c_func_full, enable_i && (room_q != '0) && (room_q != '1))
  `HN_COVER(c_total_full, (32'(total_q) + 32'(pending_q)) == ROOM_TOTAL)
  `HN_COVER(c_attr_free_same, attr_i && free_func && (attr_fidx == free_fidx))
  `HN_COVER(c_stray_held, strays_open_q != 0)
  `HN_COVER(c_stray_freed, free_pending)
  /* verilator lint_on SYNCASYNCNET */

endmodule
