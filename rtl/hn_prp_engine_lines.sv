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

  localparam int unsigned LINE_SLOTS = 8;

  logic          [NUM_LINES-1:0] live;
  logic          [NUM_LINES-1:0] full;
  tag_t                          tag_q      [NUM_LINES];
  logic          [NUM_LINES-1:0] chain_q;
  logic          [NUM_LINES-1:0] half_q;
  logic          [NUM_LINES-1:0] link_q;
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
  // looks up link lines only, and every other lookup skips them.

  logic          [NUM_LINES-1:0] cur_match;
  logic          [NUM_LINES-1:0] nxt_match;
  logic                          cur_hit;
  logic                          nxt_hit;
  logic          [   LINE_W-1:0] cur_line;
  logic          [   LINE_W-1:0] nxt_line;

  always_comb begin
    for (int l = 0; l < NUM_LINES; l++) begin
      cur_match[l] = live[l] && (link_q[l] == lk_link_i) && (tag_q[l] == lk_tag_i)
                   && (idx_q[l] == lk_idx_cur_i);
      nxt_match[l] = live[l] && !link_q[l] && (tag_q[l] == lk_tag_i) && (idx_q[l] == lk_idx_next_i);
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
        cur_full_o      = full[l];
        cur_line        = LINE_W'(l);
        cur_page_a_o    = page_q[l][lk_pos_a_i];
        cur_err_a_o     = err_q[l][lk_pos_a_i];
        cur_page_b_o    = page_q[l][lk_pos_b_i];
        cur_err_b_o     = err_q[l][lk_pos_b_i];
        cur_next_slot_o = next_slot_q[l];
        cur_next_err_o  = next_err_q[l];
      end
      if (nxt_match[l]) begin
        nxt_full_o = full[l];
        nxt_line   = LINE_W'(l);
        nxt_page_o = page_q[l][slot_q[l][2:0]];
        nxt_err_o  = err_q[l][slot_q[l][2:0]];
      end
    end
  end

  // ==========================================================================
  // Line demand
  // ==========================================================================
  // One line fetch at most per chunk: the current line, else the next line
  // on demand, else the next line ahead of use. A read ahead only takes a
  // free line, so it never evicts another tag's line, and neither evicts
  // the two lines of the current lookup. Neither is made at the function's
  // read bound, and while a chunk waits at exhaustion only that first
  // waiter allocates. A line of no entries is a link line, which holds a
  // chain pointer alone and is read only on demand. It can only be the first
  // line of a list, named by PRP2 on the last slot of its page, because a
  // chain pointer with a page offset fails every entry after it.
  logic               n_err_only;
  logic               next_demand;
  logic               alloc_valid;
  logic               alloc_demand;
  logic [  IDX_W-1:0] alloc_idx;
  logic [LSLOT_W-1:0] alloc_slot;
  logic [        3:0] alloc_cnt;
  logic               alloc_chain;
  logic               alloc_fire;
  logic [ LINE_W-1:0] alloc_line;
  logic               alloc_ok;
  logic               func_full;
  logic               free_any;

  assign n_err_only  = cur_full_o && (cur_next_err_o != CHUNK_OK);
  assign next_demand = need_next_i && cur_full_o && !n_err_only && !nxt_hit;
  assign prefetch_o = chunk_valid_i && emit_i && cur_full_o && (cur_next_err_o == CHUNK_OK)
                    && !nxt_hit && more_i && free_any && !func_full && !exh_gate_i;

  always_comb begin
    alloc_valid  = 1'b0;
    alloc_demand = 1'b1;
    alloc_idx    = lk_idx_cur_i;
    alloc_slot   = cur_slot_i;
    alloc_cnt    = cur_cnt_i;
    alloc_chain  = cur_chain_i;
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
      end
    end
    if ((alloc_cnt == 4'd0) && !(alloc_chain && alloc_demand)) begin
      alloc_valid = 1'b0;
    end
  end

  assign bound_o   = alloc_valid && alloc_demand && func_full;
  assign exhaust_o = alloc_valid && alloc_demand && !func_full && (!alloc_ok || alloc_hold_i);
  assign alloc_o   = alloc_fire && alloc_demand;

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
  // Line states and list reads
  // ==========================================================================

  logic [ LINE_W-1:0] fq_head;
  logic               fence_drop;
  logic [ LINE_W-1:0] r_line;
  logic               unused_phase;
  logic               unused_cut;

  assign r_line = r_i.id[LINE_W-1:0];

  hn_prp_engine_line #(
      .NUM_FUNC  (NUM_FUNC),
      .NUM_LINES (NUM_LINES),
      .FUNC_READS(FUNC_READS)
  ) u_line (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .live_o            (live),
      .pend_o            (pend_o),
      .full_o            (full),
      .tag_o             (tag_q),
      .alloc_valid_i     (alloc_valid),
      .alloc_demand_i    (alloc_demand),
      .alloc_held_i      (alloc_demand && alloc_hold_i),
      .alloc_tag_i       (lk_tag_i),
      .alloc_func_i      (func_i),
      .keep_i            (cur_match | nxt_match),
      .other_reads_i     (other_reads_i),
      .reads_o           (reads_o),
      .func_full_o       (func_full),
      .line_ok_o         (alloc_ok),
      .free_any_o        (free_any),
      .alloc_fire_o      (alloc_fire),
      .alloc_line_o      (alloc_line),
      .mark_valid_i      (1'b0),
      .mark_line_i       ('0),
      .free_valid_i      (link_free_i),
      .free_line_i       (cur_line),
      .clr_demand_valid_i(clr_demand_valid_i),
      .clr_demand_tag_i  (clr_demand_tag_i),
      .inval_a_valid_i   (inval_valid_i),
      .inval_a_tag_i     (inval_tag_i),
      .inval_b_valid_i   (1'b0),
      .inval_b_tag_i     ('0),
      .func_fence_i      (func_fence_i),
      .two_i             (1'b0),
      .drop_full_i       (1'b1),
      .head_o            (fq_head),
      .phase_o           (unused_phase),
      .fence_drop_o      (fence_drop),
      .fence_cut_o       (unused_cut),
      .ar_valid_o        (ar_valid_o),
      .ar_pend_o         (ar_pend_o),
      .ar_user_o         (ar_o.user),
      .ar_grant_i        (ar_grant_i),
      .ar_ready_i        (ar_ready_i),
      .r_valid_i         (r_valid_i),
      .r_line_i          (r_line),
      .land_i            (r_valid_i && r_i.last),
      .land_free_i       (1'b0),
      .cut_done_i        (1'b0),
      .event_o           (event_o),
      .end_a_valid_o     (end_a_valid_o),
      .end_a_func_o      (end_a_func_o),
      .end_b_valid_o     (end_b_valid_o),
      .end_b_func_o      (end_b_func_o),
      .busy_o            (busy_o)
  );

  // The read starts at the 32-byte beat holding the first slot and runs to
  // the end of the 64-byte line, so it is one or two beats
  assign ar_o.id   = {MID_PRP, (M_ID_W - 2)'(fq_head)};
  assign ar_o.addr = {slot_q[fq_head][LSLOT_W-1:2], 5'b0};
  assign ar_o.len  = (!slot_q[fq_head][2]
                      && ((4'(slot_q[fq_head][2:0]) + cnt_q[fq_head] + 4'(chain_q[fq_head]))
                          > 4'd4)) ? 8'd1 : 8'd0;

  // ==========================================================================
  // Line contents
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < NUM_LINES; l++) begin
        idx_q[l]       <= '0;
        slot_q[l]      <= '0;
        cnt_q[l]       <= '0;
        next_slot_q[l] <= '0;
        next_err_q[l]  <= CHUNK_OK;
      end
      chain_q <= '0;
      half_q  <= '0;
      link_q  <= '0;
    end else begin
      if (fence_drop) begin
        next_err_q[fq_head] <= CHUNK_FENCED;
      end

      // Chain pointer, in the last slot of the line. It is a list entry, so
      // any page offset fails it, a qword offset included.
      if (r_valid_i) begin
        half_q[r_line] <= 1'b1;
        if (chain_q[r_line] && half_q[r_line]) begin
          next_slot_q[r_line] <= r_i.data[(3*64)+3+:LSLOT_W];
          if (r_i.resp != AXI_RESP_OKAY) begin
            next_err_q[r_line] <= CHUNK_DATA_ERR;
          end else if (r_i.data[(3*64)+:12] != 12'b0) begin
            next_err_q[r_line] <= CHUNK_PRP_ERR;
          end
        end
      end

      if (alloc_fire) begin
        chain_q[alloc_line]     <= alloc_chain;
        half_q[alloc_line]      <= alloc_slot[2];
        idx_q[alloc_line]       <= alloc_idx;
        slot_q[alloc_line]      <= alloc_slot;
        cnt_q[alloc_line]       <= alloc_cnt;
        next_slot_q[alloc_line] <= {alloc_slot[LSLOT_W-1:3] + 1'b1, 3'b0};
        next_err_q[alloc_line]  <= CHUNK_OK;
        link_q[alloc_line]      <= (alloc_cnt == 4'd0);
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
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_ar_hs, ar_valid_o && ar_grant_i, ar_ready_i, ar_o)
  `HN_ASSERT(a_r_id_prp, r_valid_i |-> (r_i.id[M_ID_W-1-:2] == MID_PRP))
  `HN_ASSERT(a_one_cur_match, $onehot0(cur_match))
  `HN_ASSERT(a_one_nxt_match, $onehot0(nxt_match))
  `HN_ASSERT(a_bound_no_fetch, (bound_o || exhaust_o) |-> !alloc_fire)
  `HN_ASSERT(a_link_free_full, link_free_i |-> (cur_full_o && (cnt_q[cur_line] == 4'd0) && chain_q[cur_line]))
  `HN_ASSERT(a_link_first, (alloc_fire && (alloc_cnt == 4'd0)) |-> (alloc_idx == '0))
  `HN_ASSERT(a_chain_page,
             (cur_full_o && chain_q[cur_line] && (cur_next_err_o == CHUNK_OK)) |-> (cur_next_slot_o[8:0] == 9'b0))
  `HN_COVER(c_chain_qword_offset,
            r_valid_i && chain_q[r_line] && half_q[r_line] && (r_i.resp == AXI_RESP_OKAY)
            && (r_i.data[(3*64)+:3] == 3'b0) && (r_i.data[(3*64)+3+:9] != 9'b0))
  `HN_COVER(c_bound, bound_o)
  `HN_COVER(c_exhaust, exhaust_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
