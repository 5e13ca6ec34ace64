// ============================================================================
// hn_prp_engine_lines.sv : PRP list line cache and list reads
// ============================================================================

`include "hn_assert.svh"

module hn_prp_engine_lines
  import hn_pkg::*;
#(
    parameter  int unsigned NUM_FUNC  = 64,
    parameter  int unsigned NUM_LINES = 8,
    parameter  int unsigned FUNC_READS = 2,
    localparam int unsigned LINE_W    = $clog2(NUM_LINES),
    localparam int unsigned IDX_W     = 10,
    localparam int unsigned LSLOT_W   = 61
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup of the current line and the line after it
    input  tag_t                        lk_tag_i,
    input  logic          [  IDX_W-1:0] lk_idx_cur_i,
    input  logic          [  IDX_W-1:0] lk_idx_next_i,
    input  logic                        lk_link_i,
    input  logic          [        2:0] lk_pos_a_i,
    input  logic          [        2:0] lk_pos_b_i,
    output logic                        cur_full_o,
    output hpage_t                      cur_page_a_o,
    output chunk_status_e               cur_err_a_o,
    output hpage_t                      cur_page_b_o,
    output chunk_status_e               cur_err_b_o,
    output logic          [LSLOT_W-1:0] cur_next_slot_o,
    output chunk_status_e               cur_next_err_o,
    output logic                        nxt_full_o,
    output hpage_t                      nxt_page_o,
    output chunk_status_e               nxt_err_o,

    // Line demand of the chunk in stage 3
    input  logic                  chunk_valid_i,
    input  logic                  emit_i,
    input  logic                  need_cur_i,
    input  logic                  need_next_i,
    input  logic                  more_i,
    input  func_t                 func_i,
    input  logic  [  LSLOT_W-1:0] cur_slot_i,
    input  logic  [          3:0] cur_cnt_i,
    input  logic                  cur_chain_i,
    input  logic  [          3:0] next_cnt_i,
    input  logic                  next_chain_i,
    output logic  [NUM_LINES-1:0] wait_o,
    output logic                  prefetch_o,
    output logic                  alloc_o,

    // Waits without a line
    input  logic                  alloc_hold_i,
    input  logic                  exh_gate_i,
    output logic                  bound_o,
    output logic                  exhaust_o,
    output logic                  event_o,
    output logic                  end_a_valid_o,
    output func_t                 end_a_func_o,
    output logic                  end_b_valid_o,
    output func_t                 end_b_func_o,

    // Tag maintenance
    input logic link_free_i,
    input logic clr_demand_valid_i,
    input tag_t clr_demand_tag_i,
    input logic inval_valid_i,
    input tag_t inval_tag_i,

    input logic [NUM_FUNC-1:0] func_fence_i,

    // Descriptor reads of the chunk's function, under the same bound
    input  logic [LINE_W:0] other_reads_i,
    output logic [LINE_W:0] reads_o,

    output logic [NUM_LINES-1:0] pend_o,

    // List reads
    output axi_a_t ar_o,
    output logic   ar_valid_o,
    output logic   ar_pend_o,
    input  logic   ar_grant_i,
    input  logic   ar_ready_i,
    input  axi_r_t r_i,
    input  logic   r_valid_i,

    output logic busy_o
);

  // ==========================================================================
  // Line state
  // ==========================================================================

  localparam int unsigned FENCE_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned LINE_SLOTS = 8;
  localparam int unsigned FQ_W = LINE_W + 1;

  typedef enum logic [1:0] {
    LINE_FREE = 2'd0,
    LINE_PEND = 2'd1,
    LINE_FULL = 2'd2
  } line_state_e;

  line_state_e                   state_q    [NUM_LINES];
  logic          [NUM_LINES-1:0] stale_q;
  logic          [NUM_LINES-1:0] demand_q;
  logic          [NUM_LINES-1:0] chain_q;
  logic          [NUM_LINES-1:0] half_q;
  logic          [NUM_LINES-1:0] link_q;
  logic          [NUM_LINES-1:0] fold_q;
  logic          [NUM_LINES-1:0] expect_q;
  logic          [   LINE_W-1:0] fold_line_q[NUM_LINES];
  tag_t                          tag_q      [NUM_LINES];
  func_t                         func_q     [NUM_LINES];
  logic          [    IDX_W-1:0] idx_q      [NUM_LINES];
  logic          [  LSLOT_W-1:0] slot_q     [NUM_LINES];
  logic          [          3:0] cnt_q      [NUM_LINES];
  logic          [  LSLOT_W-1:0] next_slot_q[NUM_LINES];
  chunk_status_e                 next_err_q [NUM_LINES];
  hpage_t                        page_q     [NUM_LINES] [LINE_SLOTS];
  chunk_status_e                 err_q      [NUM_LINES] [LINE_SLOTS];

  // ==========================================================================
  // Lookup
  // ==========================================================================
  // A link line has the index of the entries that follow its chain pointer,
  // as does the line that holds them once read. A chunk on a link line
  // looks up link lines only, and every other lookup skips them but for a
  // folded link line still pending.

  logic          [NUM_LINES-1:0] cur_match;
  logic          [NUM_LINES-1:0] nxt_match;
  logic                          cur_hit;
  logic                          nxt_hit;
  logic          [   LINE_W-1:0] cur_line;
  logic          [   LINE_W-1:0] nxt_line;

  always_comb begin
    for (int l = 0; l < NUM_LINES; l++) begin
      cur_match[l] = (state_q[l] != LINE_FREE) && !stale_q[l] && !fold_q[l]
                   && (link_q[l] == lk_link_i) && (tag_q[l] == lk_tag_i)
                   && (idx_q[l] == lk_idx_cur_i);
      nxt_match[l] = (state_q[l] != LINE_FREE) && !stale_q[l] && (!link_q[l] || fold_q[l])
                   && (tag_q[l] == lk_tag_i) && (idx_q[l] == lk_idx_next_i);
    end
  end

  always_comb begin
    cur_hit         = |cur_match;
    nxt_hit         = |nxt_match;
    cur_full_o      = 1'b0;
    nxt_full_o      = 1'b0;
    cur_line        = '0;
    nxt_line        = '0;
    cur_page_a_o    = '0;
    cur_page_b_o    = '0;
    cur_err_a_o     = CHUNK_OK;
    cur_err_b_o     = CHUNK_OK;
    cur_next_slot_o = '0;
    cur_next_err_o  = CHUNK_OK;
    nxt_page_o      = '0;
    nxt_err_o       = CHUNK_OK;
    for (int l = 0; l < NUM_LINES; l++) begin
      if (cur_match[l]) begin
        cur_full_o      = (state_q[l] == LINE_FULL);
        cur_line        = LINE_W'(l);
        cur_page_a_o    = page_q[l][lk_pos_a_i];
        cur_err_a_o     = err_q[l][lk_pos_a_i];
        cur_page_b_o    = page_q[l][lk_pos_b_i];
        cur_err_b_o     = err_q[l][lk_pos_b_i];
        cur_next_slot_o = next_slot_q[l];
        cur_next_err_o  = next_err_q[l];
      end
      if (nxt_match[l]) begin
        nxt_full_o = (state_q[l] == LINE_FULL);
        nxt_line   = LINE_W'(l);
        nxt_page_o = page_q[l][slot_q[l][2:0]];
        nxt_err_o  = err_q[l][slot_q[l][2:0]];
      end
    end
  end

  // ==========================================================================
  // Allocation
  // ==========================================================================
  // A free line is taken first. Otherwise a landed line that no parked chunk
  // waits for is evicted, never one of the two lines of the current lookup.

  logic [NUM_LINES-1:0] free_vec;
  logic [NUM_LINES-1:0] evict_vec;
  logic                 alloc_ok;
  logic [   LINE_W-1:0] alloc_line;

  always_comb begin
    for (int l = 0; l < NUM_LINES; l++) begin
      free_vec[l]  = (state_q[l] == LINE_FREE);
      evict_vec[l] = (state_q[l] == LINE_FULL) && !demand_q[l] && !cur_match[l] && !nxt_match[l];
    end
  end

  always_comb begin
    alloc_ok   = 1'b0;
    alloc_line = '0;
    for (int l = NUM_LINES - 1; l >= 0; l--) begin
      if (evict_vec[l]) begin
        alloc_ok   = 1'b1;
        alloc_line = LINE_W'(l);
      end
    end
    for (int l = NUM_LINES - 1; l >= 0; l--) begin
      if (free_vec[l]) begin
        alloc_ok   = 1'b1;
        alloc_line = LINE_W'(l);
      end
    end
  end

  // Reads outstanding of the chunk's function
  logic [NUM_LINES-1:0] func_pend;
  logic [   LINE_W:0] func_reads;
  logic               func_full;

  always_comb begin
    func_reads = '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      func_pend[l] = (state_q[l] == LINE_PEND) && (func_q[l] == func_i);
      func_reads   = func_reads + (LINE_W + 1)'(func_pend[l]);
    end
  end

  assign func_full = ((func_reads + other_reads_i) >= (LINE_W + 1)'(FUNC_READS));
  assign reads_o   = func_reads;

  // One line fetch at most per chunk: the current line, else the next line
  // on demand, else the next line ahead of use. A read ahead only takes a
  // free line, so it never evicts another tag's line. Neither is made at
  // the function's read bound, and while a chunk waits at exhaustion only
  // that first waiter allocates. A line of no entries is a link line,
  // which holds a chain pointer alone and is read only on demand. As the
  // next line it is folded: its chain pointer replaces the current line's
  // next address when it lands, and the link line is freed.
  logic               n_err_only;
  logic               next_demand;
  logic               alloc_valid;
  logic               alloc_demand;
  logic [  IDX_W-1:0] alloc_idx;
  logic [LSLOT_W-1:0] alloc_slot;
  logic [        3:0] alloc_cnt;
  logic               alloc_chain;
  logic               alloc_fold;
  logic               alloc_fire;

  assign n_err_only = cur_full_o && (cur_next_err_o != CHUNK_OK);
  assign next_demand = need_next_i && cur_full_o && !n_err_only && !nxt_hit;
  assign prefetch_o = chunk_valid_i && emit_i && cur_full_o && (cur_next_err_o == CHUNK_OK)
                    && !nxt_hit && more_i && (free_vec != '0) && !func_full && !exh_gate_i;

  always_comb begin
    alloc_valid  = 1'b0;
    alloc_demand = 1'b1;
    alloc_idx    = lk_idx_cur_i;
    alloc_slot   = cur_slot_i;
    alloc_cnt    = cur_cnt_i;
    alloc_chain  = cur_chain_i;
    alloc_fold   = 1'b0;
    if (chunk_valid_i) begin
      if (need_cur_i && !cur_hit) begin
        alloc_valid = 1'b1;
      end else if (next_demand || prefetch_o) begin
        alloc_valid  = 1'b1;
        alloc_demand = next_demand;
        alloc_idx    = lk_idx_next_i;
        alloc_slot   = cur_next_slot_o;
        alloc_cnt    = next_cnt_i;
        alloc_chain  = next_chain_i;
        alloc_fold   = 1'b1;
      end
    end
    if ((alloc_cnt == 4'd0) && !(alloc_chain && alloc_demand)) begin
      alloc_valid = 1'b0;
    end
  end

  assign alloc_fire = alloc_valid && alloc_ok && !func_full && !(alloc_demand && alloc_hold_i);
  assign bound_o    = alloc_valid && alloc_demand && func_full;
  assign alloc_o    = alloc_fire && alloc_demand;
  assign exhaust_o  = alloc_valid && alloc_demand && !func_full && (!alloc_ok || alloc_hold_i);

  // Lines a parked chunk waits for
  always_comb begin
    wait_o = '0;
    if (need_cur_i && cur_hit && !cur_full_o) begin
      wait_o[cur_line] = 1'b1;
    end
    if (need_next_i && nxt_hit && !nxt_full_o) begin
      wait_o[nxt_line] = 1'b1;
    end
    if (alloc_fire && alloc_demand) begin
      wait_o[alloc_line] = 1'b1;
    end
  end

  // ==========================================================================
  // Fetch queue
  // ==========================================================================
  // Holds line numbers in allocation order. A line is queued at most once, so
  // NUM_LINES entries never overflow.

  logic [LINE_W-1:0] fq_q        [NUM_LINES];
  logic [LINE_W-1:0] fq_rd_q;
  logic [LINE_W-1:0] fq_wr_q;
  logic [  FQ_W-1:0] fq_cnt_q;
  logic              fq_pop;
  logic [LINE_W-1:0] fq_head;
  logic              head_fenced;
  logic              fence_drop;
  logic              shown_q;

  assign fq_head     = fq_q[fq_rd_q];
  assign head_fenced = func_fence_i[FENCE_W'(func_q[fq_head])];
  assign fence_drop  = (fq_cnt_q != '0) && !shown_q && head_fenced;
  assign fq_pop      = (ar_valid_o && ar_grant_i && ar_ready_i) || fence_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fq_rd_q  <= '0;
      fq_wr_q  <= '0;
      fq_cnt_q <= '0;
      shown_q  <= 1'b0;
    end else begin
      if (alloc_fire) begin
        fq_wr_q <= fq_wr_q + 1'b1;
      end
      if (fq_pop) begin
        fq_rd_q <= fq_rd_q + 1'b1;
      end
      fq_cnt_q <= fq_cnt_q + FQ_W'(alloc_fire) - FQ_W'(fq_pop);
      shown_q  <= ar_valid_o && ar_grant_i && !ar_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      fq_q[fq_wr_q] <= alloc_line;
    end
  end

  // ==========================================================================
  // List read address
  // ==========================================================================
  // The read starts at the 32-byte beat holding the first slot and runs to
  // the end of the 64-byte line, so it is one or two beats. The fence is
  // checked when the read is first presented; once shown it is held.

  assign ar_valid_o = (fq_cnt_q != '0) && (shown_q || !head_fenced);
  assign ar_pend_o  = (fq_cnt_q != '0);
  assign ar_o.id = {MID_PRP, (M_ID_W - 2)'(fq_head)};
  assign ar_o.addr = {slot_q[fq_head][LSLOT_W-1:2], 5'b0};
  assign ar_o.len   = (!slot_q[fq_head][2]
                       && ((4'(slot_q[fq_head][2:0]) + cnt_q[fq_head] + 4'(chain_q[fq_head]))
                           > 4'd4)) ? 8'd1 : 8'd0;
  assign ar_o.user = M_USER_W'(func_q[fq_head]);

  // ==========================================================================
  // Line state update
  // ==========================================================================

  logic [LINE_W-1:0] r_line;

  assign r_line = r_i.id[LINE_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < NUM_LINES; l++) begin
        state_q[l]     <= LINE_FREE;
        tag_q[l]       <= '0;
        func_q[l]      <= '0;
        idx_q[l]       <= '0;
        slot_q[l]      <= '0;
        cnt_q[l]       <= '0;
        next_slot_q[l] <= '0;
        next_err_q[l]  <= CHUNK_OK;
      end
      stale_q  <= '0;
      demand_q <= '0;
      chain_q  <= '0;
      half_q   <= '0;
      link_q   <= '0;
      fold_q   <= '0;
      expect_q <= '0;
      for (int l = 0; l < NUM_LINES; l++) begin
        fold_line_q[l] <= '0;
      end
    end else begin
      // Demand clear and invalidation of a reused tag
      for (int l = 0; l < NUM_LINES; l++) begin
        if (clr_demand_valid_i && (tag_q[l] == clr_demand_tag_i)) begin
          demand_q[l] <= 1'b0;
        end
        if (inval_valid_i && (tag_q[l] == inval_tag_i)) begin
          if (state_q[l] == LINE_FULL) begin
            state_q[l] <= LINE_FREE;
          end else if (state_q[l] == LINE_PEND) begin
            stale_q[l] <= 1'b1;
          end
        end
      end

      // Fenced head: no read, every entry carries the fence
      if (fence_drop) begin
        state_q[fq_head]    <= (stale_q[fq_head] || fold_q[fq_head]) ? LINE_FREE : LINE_FULL;
        stale_q[fq_head]    <= 1'b0;
        next_err_q[fq_head] <= CHUNK_FENCED;
      end

      // Link line of the walk, passed
      if (link_free_i) begin
        state_q[cur_line] <= LINE_FREE;
      end

      // Folded link line: the chain pointer goes to the line that expects it
      for (int l = 0; l < NUM_LINES; l++) begin
        if (expect_q[l] && fence_drop && (fold_line_q[l] == fq_head)) begin
          expect_q[l]   <= 1'b0;
          next_err_q[l] <= CHUNK_FENCED;
        end
        if (expect_q[l] && r_valid_i && (fold_line_q[l] == r_line)) begin
          expect_q[l]    <= 1'b0;
          next_slot_q[l] <= r_i.data[(3*64)+3+:LSLOT_W];
          if (r_i.resp != AXI_RESP_OKAY) begin
            next_err_q[l] <= CHUNK_DATA_ERR;
          end else if (r_i.data[(3*64)+:3] != 3'b0) begin
            next_err_q[l] <= CHUNK_PRP_ERR;
          end
        end
      end

      // Landing
      if (r_valid_i) begin
        half_q[r_line] <= 1'b1;
        if (chain_q[r_line] && half_q[r_line]) begin
          next_slot_q[r_line] <= r_i.data[(3*64)+3+:LSLOT_W];
          if (r_i.resp != AXI_RESP_OKAY) begin
            next_err_q[r_line] <= CHUNK_DATA_ERR;
          end else if (r_i.data[(3*64)+:3] != 3'b0) begin
            next_err_q[r_line] <= CHUNK_PRP_ERR;
          end
        end
        if (r_i.last) begin
          state_q[r_line] <= (stale_q[r_line] || fold_q[r_line]) ? LINE_FREE : LINE_FULL;
          stale_q[r_line] <= 1'b0;
        end
      end

      // New line
      if (alloc_fire) begin
        state_q[alloc_line]     <= LINE_PEND;
        stale_q[alloc_line]     <= 1'b0;
        demand_q[alloc_line]    <= alloc_demand;
        chain_q[alloc_line]     <= alloc_chain;
        half_q[alloc_line]      <= alloc_slot[2];
        tag_q[alloc_line]       <= lk_tag_i;
        func_q[alloc_line]      <= func_i;
        idx_q[alloc_line]       <= alloc_idx;
        slot_q[alloc_line]      <= alloc_slot;
        cnt_q[alloc_line]       <= alloc_cnt;
        next_slot_q[alloc_line] <= {alloc_slot[LSLOT_W-1:3] + 1'b1, 3'b0};
        next_err_q[alloc_line]  <= CHUNK_OK;
        link_q[alloc_line]      <= (alloc_cnt == 4'd0);
        fold_q[alloc_line]      <= alloc_fold && (alloc_cnt == 4'd0);
        expect_q[alloc_line]    <= 1'b0;
        if (alloc_fold && (alloc_cnt == 4'd0)) begin
          expect_q[cur_line]    <= 1'b1;
          fold_line_q[cur_line] <= alloc_line;
        end
      end
    end
  end

  // Entries, no reset: an entry is read only once its line has landed
  always_ff @(posedge clk_i) begin
    if (fence_drop) begin
      for (int p = 0; p < LINE_SLOTS; p++) begin
        err_q[fq_head][p] <= CHUNK_FENCED;
      end
    end
    if (r_valid_i) begin
      for (int k = 0; k < 4; k++) begin
        page_q[r_line][{half_q[r_line], 2'(k)}] <= r_i.data[(k*64)+12+:52];
        if (r_i.resp != AXI_RESP_OKAY) begin
          err_q[r_line][{half_q[r_line], 2'(k)}] <= CHUNK_DATA_ERR;
        end else if (r_i.data[(k*64)+:12] != 12'b0) begin
          err_q[r_line][{half_q[r_line], 2'(k)}] <= CHUNK_PRP_ERR;
        end else begin
          err_q[r_line][{half_q[r_line], 2'(k)}] <= CHUNK_OK;
        end
      end
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================

  always_comb begin
    for (int l = 0; l < NUM_LINES; l++) begin
      pend_o[l] = (state_q[l] == LINE_PEND);
    end
  end

  assign busy_o = (|pend_o) || (fq_cnt_q != '0);

  // Line events: a read lands or is dropped, a landed line is freed, or a
  // demand mark is cleared
  logic demand_fall;
  logic inval_free;

  always_comb begin
    demand_fall = 1'b0;
    inval_free  = 1'b0;
    for (int l = 0; l < NUM_LINES; l++) begin
      if (clr_demand_valid_i && (tag_q[l] == clr_demand_tag_i) && demand_q[l]) begin
        demand_fall = 1'b1;
      end
      if (inval_valid_i && (tag_q[l] == inval_tag_i) && (state_q[l] == LINE_FULL)) begin
        inval_free = 1'b1;
      end
    end
  end

  assign event_o = (r_valid_i && r_i.last) || fence_drop || demand_fall || inval_free || link_free_i;

  // Reads that end, with their functions, for chunks waiting at the bound
  assign end_a_valid_o = r_valid_i && r_i.last;
  assign end_a_func_o  = func_q[r_line];
  assign end_b_valid_o = fence_drop;
  assign end_b_func_o  = func_q[fq_head];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_ar_hs, ar_valid_o && ar_grant_i, ar_ready_i, ar_o)
  `HN_ASSERT(a_r_known_line, r_valid_i |-> (state_q[r_line] == LINE_PEND))
  `HN_ASSERT(a_r_id_prp, r_valid_i |-> (r_i.id[M_ID_W-1-:2] == MID_PRP))
  `HN_ASSERT(a_fq_no_overflow, alloc_fire |-> (fq_cnt_q < FQ_W'(NUM_LINES)))
  `HN_ASSERT(a_one_cur_match, $onehot0(cur_match))
  `HN_ASSERT(a_one_nxt_match, $onehot0(nxt_match))
  `HN_ASSERT(a_ar_not_fenced,
             (ar_valid_o && !shown_q) |-> !func_fence_i[FENCE_W'(ar_o.user[FUNC_W-1:0])])
  `HN_ASSERT_KNOWN(a_ar_valid_known, ar_valid_o)
  `HN_ASSERT(a_func_reads, alloc_fire |-> ((func_reads + other_reads_i) < (LINE_W + 1)'(FUNC_READS)))
  `HN_ASSERT(a_bound_no_fetch, (bound_o || exhaust_o) |-> !alloc_fire)
  `HN_ASSERT(a_func_reads_max, (func_reads + other_reads_i) <= (LINE_W + 1)'(FUNC_READS))
  `HN_ASSERT(a_link_free_full, link_free_i |-> (cur_full_o && (cnt_q[cur_line] == 4'd0) && chain_q[cur_line]))
  `HN_ASSERT(a_fold_one_beat, (r_valid_i && fold_q[r_line]) |-> r_i.last)
  `HN_ASSERT(a_fold_from_full, (alloc_fire && alloc_fold && (alloc_cnt == 4'd0)) |-> (cur_full_o && !expect_q[cur_line]))
  `HN_COVER(c_fold, r_valid_i && fold_q[r_line])
  `HN_COVER(c_bound, bound_o)
  `HN_COVER(c_exhaust, exhaust_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
