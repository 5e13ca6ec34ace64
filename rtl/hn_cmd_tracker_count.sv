// ============================================================================
// hn_cmd_tracker_count.sv : tag counts, reservations, room and drain
// ============================================================================

`include "hn_assert.svh"

module hn_cmd_tracker_count
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64,
    parameter int unsigned NUM_VQ   = 514,
    parameter int unsigned NUM_TAGS = 1024
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,

    // Reservations and limits
    input  tag_rsv_t arb_rsv_i,
    input  logic     arb_rsv_valid_i,
    output logic     arb_rsv_ready_o,
    input  tag_rsv_t fetch_rel_i,
    input  logic     fetch_rel_valid_i,
    output logic     fetch_rel_ready_o,
    input  tag_cfg_t tag_cfg_i,
    input  logic     tag_cfg_valid_i,

    // Tag allocation and free
    input logic alloc_i,
    input func_t alloc_func_i,
    input slot_t alloc_slot_i,
    input logic free_i,
    input func_t free_func_i,
    input logic aer_hold_i,  // an Asynchronous Event Request reaches firmware
    input func_t aer_hold_func_i,
    input logic aer_unhold_i,  // its tag is freed
    input func_t aer_unhold_func_i,
    input logic sq_dec_i,
    input slot_t sq_dec_slot_i,
    input logic quar_inc_i,
    input logic quar_dec_i,

    // Function state
    input logic [NUM_FUNC-1:0] func_pending_i,  // abort or fence work left
    input logic [NUM_FUNC-1:0] func_reclaim_i,  // firmware-held tags not yet taken back
    output logic [NUM_FUNC-1:0] func_room_o,
    output logic [NUM_FUNC-1:0] func_admin_room_o,
    output logic [NUM_FUNC-1:0] func_empty_o,  // no tag held or reserved
    output logic [NUM_FUNC-1:0] trk_busy_o,
    output logic [NUM_FUNC-1:0] trk_drain_busy_o,

    // SQ drain
    input  slot_t sq_drain_slot_i,
    input  logic  sq_drain_valid_i,
    output logic  sq_drain_ready_o,
    output logic  sq_drain_done_o,

    output logic timed_busy_o,  // a command that can time out is in flight
    output logic drain_busy_o
);

  localparam int unsigned FIDX_W = $clog2(NUM_FUNC);
  localparam int unsigned SIDX_W = $clog2(NUM_VQ);
  localparam int unsigned CNT_W = $clog2(NUM_TAGS + 1);
  localparam int unsigned SUM_W = CNT_W + 2;
  localparam int unsigned ADMIN_RSV = 2;
  localparam int unsigned ROOM_TAGS = 8;

  logic  [FIDX_W-1:0] free_fidx;
  logic               drain_active_q;
  slot_t              drain_slot_q;
  logic               drain_done;

  assign free_fidx = free_func_i[FIDX_W-1:0];

  // ==========================================================================
  // Counts
  // ==========================================================================

  logic [   CNT_W-1:0] used_q          [NUM_FUNC];
  logic [   CNT_W-1:0] aer_used_q      [NUM_FUNC];
  logic [   CNT_W-1:0] rsv_q           [NUM_FUNC];
  logic [        10:0] limit_q         [NUM_FUNC];
  logic [   CNT_W-1:0] sq_count_q      [  NUM_VQ];
  logic [   CNT_W-1:0] used_total_q;
  logic [   CNT_W-1:0] rsv_total_q;
  logic [   CNT_W-1:0] aer_total_q;
  logic [   CNT_W-1:0] quar_total_q;

  logic                arb_fire;
  logic                rel_fire;
  logic [  FIDX_W-1:0] alloc_fidx;
  logic [  SIDX_W-1:0] alloc_sidx;
  logic [  SIDX_W-1:0] dec_sidx;
  logic [  FIDX_W-1:0] aer_hold_fidx;
  logic [  FIDX_W-1:0] aer_unhold_fidx;
  logic [NUM_FUNC-1:0] alloc_hit;
  logic [NUM_FUNC-1:0] free_hit;

  assign arb_rsv_ready_o = ready_i;
  assign fetch_rel_ready_o = ready_i;
  assign arb_fire = arb_rsv_valid_i && arb_rsv_ready_o;
  assign rel_fire = fetch_rel_valid_i && fetch_rel_ready_o;
  assign alloc_fidx = alloc_func_i[FIDX_W-1:0];
  assign alloc_sidx = alloc_slot_i[SIDX_W-1:0];
  assign dec_sidx = sq_dec_slot_i[SIDX_W-1:0];
  assign aer_hold_fidx = aer_hold_func_i[FIDX_W-1:0];
  assign aer_unhold_fidx = aer_unhold_func_i[FIDX_W-1:0];

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      alloc_hit[f] = alloc_i && (alloc_fidx == FIDX_W'(f));
      free_hit[f]  = free_i && (free_fidx == FIDX_W'(f));
    end
  end

  function automatic logic [CNT_W-1:0] rsv_delta(input tag_rsv_t rsv, input logic fire,
                                                 input func_t f, input logic add);
    if (fire && (rsv.func == f) && (rsv.release_rsv != add)) begin
      return CNT_W'(rsv.count);
    end
    return '0;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        used_q[f]     <= '0;
        aer_used_q[f] <= '0;
        rsv_q[f]      <= '0;
        limit_q[f]    <= 11'(NUM_TAGS);
      end
      for (int s = 0; s < NUM_VQ; s++) begin
        sq_count_q[s] <= '0;
      end
      used_total_q <= '0;
      rsv_total_q  <= '0;
      aer_total_q  <= '0;
      quar_total_q <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        used_q[f] <= used_q[f] + CNT_W'(alloc_hit[f]) - CNT_W'(free_hit[f]);
        aer_used_q[f] <= aer_used_q[f] + CNT_W'(aer_hold_i && (aer_hold_fidx == FIDX_W'(f)))
                       - CNT_W'(aer_unhold_i && (aer_unhold_fidx == FIDX_W'(f)));
        rsv_q[f] <= rsv_q[f] + rsv_delta(
            arb_rsv_i, arb_fire, func_t'(f), 1'b1
        ) + rsv_delta(
            fetch_rel_i, rel_fire, func_t'(f), 1'b1
        ) - rsv_delta(
            arb_rsv_i, arb_fire, func_t'(f), 1'b0
        ) - rsv_delta(
            fetch_rel_i, rel_fire, func_t'(f), 1'b0
        ) - CNT_W'(alloc_hit[f]);
        if (tag_cfg_valid_i && ready_i && (tag_cfg_i.func == func_t'(f))) begin
          limit_q[f] <= tag_cfg_i.limit;
        end
      end

      for (int s = 0; s < NUM_VQ; s++) begin
        sq_count_q[s] <= sq_count_q[s] + CNT_W'(alloc_i && (alloc_sidx == SIDX_W'(s)))
                       - CNT_W'(sq_dec_i && (dec_sidx == SIDX_W'(s)));
      end

      used_total_q <= used_total_q + CNT_W'(alloc_i) - CNT_W'(free_i);
      aer_total_q <= aer_total_q + CNT_W'(aer_hold_i) - CNT_W'(aer_unhold_i);
      quar_total_q <= quar_total_q + CNT_W'(quar_inc_i) - CNT_W'(quar_dec_i);
      rsv_total_q  <= rsv_total_q
                    + (arb_fire && !arb_rsv_i.release_rsv ? CNT_W'(arb_rsv_i.count) : '0)
                    + (rel_fire && !fetch_rel_i.release_rsv ? CNT_W'(fetch_rel_i.count) : '0)
                    - (arb_fire && arb_rsv_i.release_rsv ? CNT_W'(arb_rsv_i.count) : '0)
                    - (rel_fire && fetch_rel_i.release_rsv ? CNT_W'(fetch_rel_i.count) : '0)
                    - CNT_W'(alloc_i);
    end
  end

  // ==========================================================================
  // Room, busy and drain
  // ==========================================================================
  // Room is registered from the counts, so a reservation taken in cycle n is
  // seen in func_room_o from cycle n+2.

  logic [NUM_FUNC-1:0] room_q;
  logic [NUM_FUNC-1:0] admin_room_q;
  logic                io_pool_room;
  logic                admin_pool_room;

  // The last ADMIN_RSV tags of every limit, and ADMIN_RSV tags per function
  // of the pool, are kept for admin commands. Quarantined tags are in no
  // function's count and are not free.
  assign io_pool_room = (SUM_W'(used_total_q) + SUM_W'(rsv_total_q) + SUM_W'(quar_total_q)
                         + SUM_W'(ROOM_TAGS) + SUM_W'(ADMIN_RSV * NUM_FUNC)) <= SUM_W'(NUM_TAGS);
  assign admin_pool_room = (SUM_W'(used_total_q) + SUM_W'(rsv_total_q) + SUM_W'(quar_total_q))
                         < SUM_W'(NUM_TAGS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q       <= '0;
      admin_room_q <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        room_q[f] <= ready_i && io_pool_room
                   && ((SUM_W'(used_q[f]) + SUM_W'(rsv_q[f]) + SUM_W'(ROOM_TAGS + ADMIN_RSV))
                       <= SUM_W'(limit_q[f]));
        admin_room_q[f] <= ready_i && admin_pool_room
                         && ((SUM_W'(used_q[f]) + SUM_W'(rsv_q[f]) + SUM_W'(1)) <= SUM_W'(limit_q[f]));
      end
    end
  end

  assign func_room_o       = room_q;
  assign func_admin_room_o = admin_room_q;

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      func_empty_o[f] = (rsv_q[f] == '0) && (used_q[f] == '0);
      trk_busy_o[f] = func_pending_i[f] || !func_empty_o[f] || func_reclaim_i[f];
      trk_drain_busy_o[f] = func_pending_i[f] || (rsv_q[f] != '0) || (used_q[f] != aer_used_q[f]);
    end
  end

  // SQ drain

  assign drain_done       = drain_active_q && (sq_count_q[drain_slot_q[SIDX_W-1:0]] == '0);
  assign sq_drain_ready_o = ready_i && !drain_active_q;
  assign sq_drain_done_o  = drain_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_active_q <= 1'b0;
      drain_slot_q   <= '0;
    end else begin
      if (sq_drain_valid_i && sq_drain_ready_o) begin
        drain_active_q <= 1'b1;
        drain_slot_q   <= sq_drain_slot_i;
      end else if (drain_done) begin
        drain_active_q <= 1'b0;
      end
    end
  end

  assign timed_busy_o = (used_total_q != aer_total_q);
  assign drain_busy_o = drain_active_q;

  // Index bits above the small build's counts
  logic unused_slot;

  assign unused_slot = ^{sq_dec_slot_i, drain_slot_q, alloc_func_i, alloc_slot_i, free_func_i,
                         aer_hold_func_i, aer_unhold_func_i};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HN_ASSERT(a_used_total, used_total_q <= CNT_W'(NUM_TAGS))
  `HN_ASSERT(a_quar_range, (SUM_W'(used_total_q) + SUM_W'(quar_total_q)) <= SUM_W'(NUM_TAGS))
  `HN_ASSERT(a_quar_no_underflow, quar_dec_i |-> (quar_total_q != '0))
  `HN_ASSERT(a_quar_one_way, !(quar_inc_i && quar_dec_i))
  `HN_ASSERT(a_alloc_reserved, alloc_i |-> (rsv_q[alloc_fidx] != '0))
  `HN_ASSERT(a_rsv_no_underflow,
             rel_fire |-> (rsv_q[fetch_rel_i.func[FIDX_W-1:0]] >= CNT_W'(fetch_rel_i.count)))
  `HN_ASSERT(a_free_counted, free_i |-> (used_q[free_fidx] != '0))
  `HN_ASSERT(a_aer_unhold_counted, aer_unhold_i |-> (aer_used_q[aer_unhold_fidx] != '0))
  `HN_ASSERT(a_aer_within_used, aer_total_q <= used_total_q)
  `HN_ASSERT(a_sq_dec_counted, sq_dec_i |-> (sq_count_q[dec_sidx] != '0))
  `HN_ASSERT_KNOWN(a_busy_known, trk_busy_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
