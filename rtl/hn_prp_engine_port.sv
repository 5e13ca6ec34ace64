// ============================================================================
// hn_prp_engine_port.sv : list read port, read credits and room strobe
// ============================================================================

`include "hn_assert.svh"

module hn_prp_engine_port
  import hn_pkg::*;
  import hn_prp_engine_pkg::CREDIT_W;
#(
    parameter int unsigned NUM_FUNC = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // List reads of the PRP lines and the descriptor lines
    input  axi_a_t prp_ar_i,
    input  logic   prp_ar_valid_i,
    input  logic   prp_ar_pend_i,
    output logic   prp_ar_grant_o,
    input  axi_a_t desc_ar_i,
    input  logic   desc_ar_valid_i,
    input  logic   desc_ar_pend_i,
    output logic   desc_ar_grant_o,
    output axi_a_t ar_o,
    output logic   ar_valid_o,
    input  logic   ar_ready_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the ID routes a beat
    input  axi_r_t r_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   r_valid_i,
    output logic   r_ready_o,
    output logic   prp_r_valid_o,
    output logic   desc_r_valid_o,

    // Read segments passed to the segment queue, and their credits
    input  func_t                s3_func_i,
    input  logic [         1:0]  s3_need_i,
    input  logic [         1:0]  s3_hold_i,
    input  logic                 s3_hold_func_i,
    output logic                 func_short_o,
    output logic                 total_short_o,
    input  logic [         1:0]  push_reads_i,
    input  logic                 rd_credit_i,
    input  func_t                rd_credit_func_i,
    input  logic [READ_LIMIT_W-1:0] read_limit_i,
    input  logic [NUM_FUNC-1:0]  func_fence_i,
    output logic [NUM_FUNC-1:0]  credit_vec_o,
    output logic                 reads_any_o,
    output logic [NUM_FUNC-1:0]  reads_due_o,
    output logic                 limit_one_o,

    // Segments leaving the segment queue
    /* verilator lint_off UNUSEDSIGNAL */
    input seg_t seg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic seg_fire_i,

    output logic  room_free_o,
    output func_t room_free_func_o,
    output logic  room_free_stray_o,

    output logic busy_o
);

  // ==========================================================================
  // Read address
  // ==========================================================================
  // The two sources take turns. An address that has been presented is held
  // until it is taken. The turn is chosen from the queued reads rather than
  // the valids, which keeps the fence check of each source off the address
  // multiplexer. A source whose head is dropped by the fence loses its cycle.

  logic hold_q;
  logic hold_desc_q;
  logic turn_desc_q;
  logic sel_desc;

  assign sel_desc = hold_q ? hold_desc_q
                           : (desc_ar_pend_i && (!prp_ar_pend_i || turn_desc_q));

  assign ar_o            = sel_desc ? desc_ar_i : prp_ar_i;
  assign ar_valid_o      = sel_desc ? desc_ar_valid_i : prp_ar_valid_i;
  assign prp_ar_grant_o  = !sel_desc;
  assign desc_ar_grant_o = sel_desc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q      <= 1'b0;
      hold_desc_q <= 1'b0;
      turn_desc_q <= 1'b0;
    end else begin
      hold_q      <= ar_valid_o && !ar_ready_i;
      hold_desc_q <= sel_desc;
      if (ar_valid_o && ar_ready_i) begin
        turn_desc_q <= !sel_desc;
      end
    end
  end

  // Descriptor lines answer on IDs with bit 4 of the line field set
  assign r_ready_o      = 1'b1;
  assign desc_r_valid_o = r_valid_i && r_i.id[M_ID_W-3];
  assign prp_r_valid_o  = r_valid_i && !r_i.id[M_ID_W-3];

  // ==========================================================================
  // Read credits
  // ==========================================================================
  // A read segment that moves data counts against its function, and against
  // the read slots of all functions, from its push into the segment queue
  // until the data mover returns its credit at the segment's end.

  logic [CREDIT_W-1:0] reads_q[NUM_FUNC];
  logic [CREDIT_W-1:0] total_q;
  logic [CREDIT_W-1:0] limit_q;
  logic                limit_one_q;
  logic [CREDIT_W-1:0] limit;
  logic [CREDIT_W-1:0] s3_reads;

  // A limit of 0, or one above the slots, leaves only the bound of the
  // slots. The limit is registered to keep the level's input delay off the
  // stage 3 decision. A change made while the clock is stopped is taken in
  // the first cycle it runs, before a request can reach stage 3.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q     <= CREDIT_W'(READ_SLOTS);
      limit_one_q <= 1'b0;
    end else begin
      limit_q     <= ((read_limit_i == '0) || (32'(read_limit_i) > READ_SLOTS))
                   ? CREDIT_W'(READ_SLOTS) : CREDIT_W'(read_limit_i);
      limit_one_q <= (read_limit_i == READ_LIMIT_W'(1));
    end
  end

  assign limit       = limit_q;
  assign limit_one_o = limit_one_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        reads_q[f] <= '0;
      end
      total_q <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        reads_q[f] <= reads_q[f] + ((s3_func_i == func_t'(f)) ? CREDIT_W'(push_reads_i) : '0)
                    - CREDIT_W'(credit_vec_o[f]);
      end
      total_q <= total_q + CREDIT_W'(push_reads_i) - CREDIT_W'(rd_credit_i);
    end
  end

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      credit_vec_o[f] = rd_credit_i && (rd_credit_func_i == func_t'(f));
    end
  end

  assign reads_any_o = (total_q != '0);

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      reads_due_o[f] = (reads_q[f] != '0);
    end
  end

  always_comb begin
    s3_reads = '0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (s3_func_i == func_t'(f)) begin
        s3_reads = reads_q[f];
      end
    end
  end

  // The counts are taken as they stand, so a credit of this cycle helps
  // only the next one, and a segment never passes past a bound. A chunk
  // without a read segment is never short, also of a function whose count
  // stands above a lowered limit. The slots held for the head of the wait
  // order count as short of the slots of all, never of the function, so a
  // chunk held by them waits in that order.
  logic       need_any;
  logic       hold_any;
  logic [2:0] need_held;

  assign need_any      = (s3_need_i != '0);
  assign hold_any      = need_any && (s3_hold_i != '0);
  assign need_held     = 3'(s3_need_i) + 3'(s3_hold_i);
  assign func_short_o  = need_any && (((CREDIT_W + 1)'(s3_reads) + (CREDIT_W + 1)'(s3_need_i))
                                      > (CREDIT_W + 1)'(limit));
  assign total_short_o = (need_any && (((CREDIT_W + 1)'(total_q) + (CREDIT_W + 1)'(need_held))
                                       > (CREDIT_W + 1)'(READ_SLOTS)))
                       || (hold_any && s3_hold_func_i
                           && (((CREDIT_W + 1)'(s3_reads) + (CREDIT_W + 1)'(need_held))
                               > (CREDIT_W + 1)'(limit)));

  // ==========================================================================
  // Room strobe
  // ==========================================================================
  // A back-end chunk frees its place when its last segment leaves for the
  // data mover. Every chunk has exactly one last segment. A stray request's
  // place belongs to no function in the tracker, which the strobe tells.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_free_o       <= 1'b0;
      room_free_func_o  <= '0;
      room_free_stray_o <= 1'b0;
    end else begin
      room_free_o       <= seg_fire_i && seg_i.last && !seg_i.from_fw;
      room_free_func_o  <= seg_i.func;
      room_free_stray_o <= seg_i.skip == CHUNK_STRAY;
    end
  end

  assign busy_o = room_free_o;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [NUM_FUNC-1:0] fence_q;
  logic                credit_over;
  logic                credit_under;
  logic                reset_open;
  logic [CREDIT_W+6:0] reads_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q <= '0;
    end else begin
      fence_q <= func_fence_i;
    end
  end

  // A function's count must not exceed the bound in force when its last
  // segment passed. A lowered limit can leave it above the new one.
  always_comb begin
    credit_over  = 1'b0;
    credit_under = 1'b0;
    reset_open   = 1'b0;
    reads_sum    = '0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      if ((s3_func_i == func_t'(f)) && (push_reads_i != '0)
          && ((32'(reads_q[f]) + 32'(push_reads_i)) > 32'(limit))) begin
        credit_over = 1'b1;
      end
      if (32'(reads_q[f]) > READ_SLOTS) begin
        credit_over = 1'b1;
      end
      if (credit_vec_o[f] && (reads_q[f] == '0)) begin
        credit_under = 1'b1;
      end
      if (fence_q[f] && !func_fence_i[f] && (reads_q[f] != '0)) begin
        reset_open = 1'b1;
      end
      reads_sum = reads_sum + (CREDIT_W + 7)'(reads_q[f]);
    end
  end

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_ar_hs, ar_valid_o, ar_ready_i, ar_o)
  `HN_ASSERT(a_read_func_bound, !credit_over)
  `HN_ASSERT(a_read_total_bound, ((32'(total_q) + 32'(push_reads_i)) <= READ_SLOTS) || (push_reads_i == '0))
  `HN_ASSERT(a_read_total_range, 32'(total_q) <= READ_SLOTS)
  `HN_ASSERT(a_read_hold, ((push_reads_i != '0) && (s3_hold_i != '0))
                          |-> ((32'(total_q) + 32'(push_reads_i) + 32'(s3_hold_i)) <= READ_SLOTS))
  `HN_ASSERT(a_credit_known, !credit_under)
  `HN_ASSERT(a_credit_total_known, !(rd_credit_i && (total_q == '0)))
  `HN_ASSERT(a_read_sum, reads_sum == (CREDIT_W + 7)'(total_q))
  `HN_ASSERT(a_reset_no_reads, !reset_open)
  `HN_ASSERT(a_r_prp_id, r_valid_i |-> (r_i.id[M_ID_W-1-:2] == MID_PRP))
  `HN_ASSERT(a_limit_one, limit_one_q == (limit_q == CREDIT_W'(1)))
  `HN_ASSERT(a_hold_source, hold_q |-> (sel_desc ? desc_ar_valid_i : prp_ar_valid_i))
  `HN_ASSERT_KNOWN(a_room_known, room_free_o)
  `HN_ASSERT(a_stray_free_func, (room_free_o && room_free_stray_o) |-> (room_free_func_o == '0))
  `HN_COVER(c_stray_free, room_free_o && room_free_stray_o)
  `HN_COVER(c_credit_func_full, (push_reads_i != '0) && ((s3_reads + CREDIT_W'(push_reads_i)) == limit))
  `HN_COVER(c_credit_total_full, total_q == CREDIT_W'(READ_SLOTS))
  `HN_COVER(c_func_short, func_short_o && (s3_need_i != '0))
  `HN_COVER(c_total_short, total_short_o && !func_short_o && (s3_need_i != '0))
  `HN_COVER(c_both_sources, prp_ar_valid_i && desc_ar_valid_i)
  `HN_ASSERT(a_pend_valid, (prp_ar_valid_i -> prp_ar_pend_i) && (desc_ar_valid_i -> desc_ar_pend_i))
  /* verilator lint_on SYNCASYNCNET */

endmodule
