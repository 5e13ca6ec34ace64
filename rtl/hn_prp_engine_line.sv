// ============================================================================
// hn_prp_engine_line.sv : line states, allocation and reads of a line cache
// ============================================================================

`include "hn_assert.svh"

module hn_prp_engine_line
  import hn_pkg::*;
#(
    parameter  int unsigned NUM_FUNC   = 64,
    parameter  int unsigned NUM_LINES  = 8,
    parameter  int unsigned FUNC_READS = 2,
    localparam int unsigned LINE_W     = $clog2(NUM_LINES),
    localparam int unsigned READS_W    = LINE_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Line states, for the lookups of the cache
    output logic [NUM_LINES-1:0] live_o,
    output logic [NUM_LINES-1:0] pend_o,
    output logic [NUM_LINES-1:0] full_o,
    output tag_t                 tag_o [NUM_LINES],

    // Allocation
    input  logic                  alloc_valid_i,
    input  logic                  alloc_demand_i,
    input  logic                  alloc_held_i,
    input  tag_t                  alloc_tag_i,
    input  func_t                 alloc_func_i,
    input  logic  [NUM_LINES-1:0] keep_i,
    input  logic  [  READS_W-1:0] other_reads_i,
    output logic  [  READS_W-1:0] reads_o,
    output logic                  func_full_o,
    output logic                  line_ok_o,
    output logic                  free_any_o,
    output logic                  alloc_fire_o,
    output logic  [   LINE_W-1:0] alloc_line_o,

    // Demand marks, frees and invalidation
    input logic              mark_valid_i,
    input logic [LINE_W-1:0] mark_line_i,
    input logic              free_valid_i,
    input logic [LINE_W-1:0] free_line_i,
    input logic              clr_demand_valid_i,
    input tag_t              clr_demand_tag_i,
    input logic              inval_a_valid_i,
    input tag_t              inval_a_tag_i,
    input logic              inval_b_valid_i,
    input tag_t              inval_b_tag_i,

    input logic [NUM_FUNC-1:0] func_fence_i,

    // Read queue. A head line read as two bursts gives two address beats,
    // and the fence can cut it after the first.
    input  logic                two_i,
    input  logic                drop_full_i,
    output logic [  LINE_W-1:0] head_o,
    output logic                phase_o,
    output logic                fence_drop_o,
    output logic                fence_cut_o,
    output logic                ar_valid_o,
    output logic                ar_pend_o,
    output logic [M_USER_W-1:0] ar_user_o,
    input  logic                ar_grant_i,
    input  logic                ar_ready_i,

    // Read ends
    input logic              r_valid_i,
    input logic [LINE_W-1:0] r_line_i,
    input logic              land_i,
    input logic              land_free_i,
    input logic              cut_done_i,

    // Line events and read ends
    output logic  event_o,
    output logic  end_a_valid_o,
    output func_t end_a_func_o,
    output logic  end_b_valid_o,
    output func_t end_b_func_o,

    output logic busy_o
);

  localparam int unsigned FENCE_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned FQ_W = LINE_W + 1;

  typedef enum logic [1:0] {
    LINE_FREE = 2'd0,
    LINE_PEND = 2'd1,
    LINE_FULL = 2'd2
  } line_state_e;

  // ==========================================================================
  // Line state
  // ==========================================================================

  line_state_e                 state_q  [NUM_LINES];
  logic        [NUM_LINES-1:0] stale_q;
  logic        [NUM_LINES-1:0] demand_q;
  tag_t                        tag_q    [NUM_LINES];
  func_t                       func_q   [NUM_LINES];

  always_comb begin
    for (int l = 0; l < NUM_LINES; l++) begin
      live_o[l] = (state_q[l] != LINE_FREE) && !stale_q[l];
      pend_o[l] = (state_q[l] == LINE_PEND);
      full_o[l] = (state_q[l] == LINE_FULL);
      tag_o[l]  = tag_q[l];
    end
  end

  // ==========================================================================
  // Allocation
  // ==========================================================================
  // A free line is taken first. A demand may also evict a landed line that
  // no parked chunk waits for and that the cache keeps for the lookup of the
  // chunk in stage 3.

  logic [NUM_LINES-1:0] free_vec;
  logic [NUM_LINES-1:0] evict_vec;
  logic [  READS_W-1:0] func_reads;

  always_comb begin
    for (int l = 0; l < NUM_LINES; l++) begin
      free_vec[l]  = (state_q[l] == LINE_FREE);
      evict_vec[l] = (state_q[l] == LINE_FULL) && !demand_q[l] && !keep_i[l];
    end
  end

  always_comb begin
    line_ok_o    = 1'b0;
    alloc_line_o = '0;
    if (alloc_demand_i) begin
      for (int l = NUM_LINES - 1; l >= 0; l--) begin
        if (evict_vec[l]) begin
          line_ok_o    = 1'b1;
          alloc_line_o = LINE_W'(l);
        end
      end
    end
    for (int l = NUM_LINES - 1; l >= 0; l--) begin
      if (free_vec[l]) begin
        line_ok_o    = 1'b1;
        alloc_line_o = LINE_W'(l);
      end
    end
  end

  // Reads outstanding of the chunk's function
  always_comb begin
    func_reads = '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      func_reads = func_reads + READS_W'((state_q[l] == LINE_PEND) && (func_q[l] == alloc_func_i));
    end
  end

  assign reads_o      = func_reads;
  assign func_full_o  = ((func_reads + other_reads_i) >= READS_W'(FUNC_READS));
  assign free_any_o   = (free_vec != '0);
  assign alloc_fire_o = alloc_valid_i && line_ok_o && !func_full_o && !alloc_held_i;

  // ==========================================================================
  // Read queue
  // ==========================================================================
  // Line numbers in allocation order, each queued once. The fence is checked
  // when a read is first presented, and once shown the read is held.

  logic [LINE_W-1:0] fq_q        [NUM_LINES];
  logic [LINE_W-1:0] fq_rd_q;
  logic [LINE_W-1:0] fq_wr_q;
  logic [  FQ_W-1:0] fq_cnt_q;
  logic              phase_q;
  logic              shown_q;
  logic              head_fenced;
  logic              ar_fire;
  logic              fq_pop;

  assign head_o       = fq_q[fq_rd_q];
  assign phase_o      = phase_q;
  assign head_fenced  = func_fence_i[FENCE_W'(func_q[head_o])];
  assign fence_drop_o = (fq_cnt_q != '0) && !shown_q && head_fenced && !phase_q;
  assign fence_cut_o  = (fq_cnt_q != '0) && !shown_q && head_fenced && phase_q;
  assign ar_fire      = ar_valid_o && ar_grant_i && ar_ready_i;
  assign fq_pop       = (ar_fire && (phase_q || !two_i)) || fence_drop_o || fence_cut_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fq_rd_q  <= '0;
      fq_wr_q  <= '0;
      fq_cnt_q <= '0;
      phase_q  <= 1'b0;
      shown_q  <= 1'b0;
    end else begin
      if (alloc_fire_o) begin
        fq_wr_q <= fq_wr_q + 1'b1;
      end
      if (fq_pop) begin
        fq_rd_q <= fq_rd_q + 1'b1;
        phase_q <= 1'b0;
      end else if (ar_fire) begin
        phase_q <= 1'b1;
      end
      fq_cnt_q <= fq_cnt_q + FQ_W'(alloc_fire_o) - FQ_W'(fq_pop);
      shown_q  <= ar_valid_o && ar_grant_i && !ar_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_fire_o) begin
      fq_q[fq_wr_q] <= alloc_line_o;
    end
  end

  assign ar_valid_o = (fq_cnt_q != '0) && (shown_q || !head_fenced);
  assign ar_pend_o  = (fq_cnt_q != '0);
  assign ar_user_o  = M_USER_W'(func_q[head_o]);

  // ==========================================================================
  // Line state update
  // ==========================================================================

  function automatic logic inval_hit(input tag_t tag, input logic a_valid, input tag_t a_tag,
                                     input logic b_valid, input tag_t b_tag);
    return (a_valid && (tag == a_tag)) || (b_valid && (tag == b_tag));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < NUM_LINES; l++) begin
        state_q[l] <= LINE_FREE;
        tag_q[l]   <= '0;
        func_q[l]  <= '0;
      end
      stale_q  <= '0;
      demand_q <= '0;
    end else begin
      // Demand clear, then invalidation of a written or ended tag
      for (int l = 0; l < NUM_LINES; l++) begin
        if (clr_demand_valid_i && (tag_q[l] == clr_demand_tag_i)) begin
          demand_q[l] <= 1'b0;
        end
        if (inval_hit(
                tag_q[l], inval_a_valid_i, inval_a_tag_i, inval_b_valid_i, inval_b_tag_i
            )) begin
          if (state_q[l] == LINE_FULL) begin
            state_q[l] <= LINE_FREE;
          end else if (state_q[l] == LINE_PEND) begin
            stale_q[l] <= 1'b1;
          end
        end
      end
      if (mark_valid_i) begin
        demand_q[mark_line_i] <= 1'b1;
      end
      if (free_valid_i) begin
        state_q[free_line_i] <= LINE_FREE;
      end

      // Fenced head: dropped, or kept with fenced entries, or cut after its
      // first burst
      if (fence_drop_o) begin
        state_q[head_o] <= (drop_full_i && !stale_q[head_o]) ? LINE_FULL : LINE_FREE;
        stale_q[head_o] <= 1'b0;
      end

      // Landing
      if (land_i) begin
        state_q[r_line_i] <= (stale_q[r_line_i] || land_free_i) ? LINE_FREE : LINE_FULL;
        stale_q[r_line_i] <= 1'b0;
      end
      if (cut_done_i) begin
        state_q[head_o] <= stale_q[head_o] ? LINE_FREE : LINE_FULL;
        stale_q[head_o] <= 1'b0;
      end

      // New line
      if (alloc_fire_o) begin
        state_q[alloc_line_o] <= LINE_PEND;
        stale_q[alloc_line_o] <= inval_hit(
            alloc_tag_i, inval_a_valid_i, inval_a_tag_i, inval_b_valid_i, inval_b_tag_i
        );
        demand_q[alloc_line_o] <= alloc_demand_i;
        tag_q[alloc_line_o] <= alloc_tag_i;
        func_q[alloc_line_o] <= alloc_func_i;
      end
    end
  end

  // ==========================================================================
  // Status and line events
  // ==========================================================================
  // A line event is a read that ends, is dropped or cut, a landed line that
  // is freed, or a demand mark that falls.

  logic demand_fall;
  logic inval_free;

  always_comb begin
    demand_fall = 1'b0;
    inval_free  = 1'b0;
    for (int l = 0; l < NUM_LINES; l++) begin
      if (clr_demand_valid_i && (tag_q[l] == clr_demand_tag_i) && demand_q[l]) begin
        demand_fall = 1'b1;
      end
      if (inval_hit(
              tag_q[l], inval_a_valid_i, inval_a_tag_i, inval_b_valid_i, inval_b_tag_i
          ) && (state_q[l] == LINE_FULL)) begin
        inval_free = 1'b1;
      end
    end
  end

  assign busy_o = (pend_o != '0) || (fq_cnt_q != '0);
  assign event_o = land_i || fence_drop_o || cut_done_i || demand_fall || inval_free
                 || free_valid_i;

  assign end_a_valid_o = land_i;
  assign end_a_func_o = func_q[r_line_i];
  assign end_b_valid_o = fence_drop_o || cut_done_i;
  assign end_b_func_o = func_q[head_o];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_r_known_line, r_valid_i |-> (state_q[r_line_i] == LINE_PEND))
  `HN_ASSERT(a_fq_no_overflow, alloc_fire_o |-> (fq_cnt_q < FQ_W'(NUM_LINES)))
  `HN_ASSERT(a_ar_not_fenced,
             (ar_valid_o && !shown_q) |-> !func_fence_i[FENCE_W'(ar_user_o[FUNC_W-1:0])])
  `HN_ASSERT_KNOWN(a_ar_valid_known, ar_valid_o)
  `HN_ASSERT(a_func_reads, alloc_fire_o |-> ((func_reads + other_reads_i) < READS_W'(FUNC_READS)))
  `HN_ASSERT(a_func_reads_max, (func_reads + other_reads_i) <= READS_W'(FUNC_READS))
  `HN_ASSERT(a_alloc_not_kept,
             alloc_fire_o |-> !(keep_i[alloc_line_o] && (state_q[alloc_line_o] == LINE_FULL)))
  `HN_ASSERT(a_alloc_not_waited,
             alloc_fire_o |-> !((state_q[alloc_line_o] == LINE_FULL) && demand_q[alloc_line_o]))
  `HN_ASSERT(a_free_full, free_valid_i |-> (state_q[free_line_i] == LINE_FULL))
  `HN_ASSERT(a_one_burst, !two_i |-> !phase_q)
  /* verilator lint_on SYNCASYNCNET */

endmodule
