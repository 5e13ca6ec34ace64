// ============================================================================
// hn_prp_engine_desc.sv : SGL descriptor lines and their reads
// ============================================================================

`include "hn_assert.svh"

module hn_prp_engine_desc
  import hn_pkg::*;
  import hn_prp_engine_pkg::*;
#(
    parameter  int unsigned NUM_FUNC = 64,
    localparam int unsigned READS_W  = DLINE_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup of the next descriptor of the walk in stage 3
    input  tag_t               lk_tag_i,
    input  hpage_t             lk_hi_i,
    input  logic         [8:0] lk_lo_i,
    output logic               hit_o,
    output logic               hit_full_o,
    output logic [DLINE_W-1:0] hit_line_o,
    output logic [        1:0] hit_pos_o,

    // Descriptor at the walk's line pointer
    input  logic   [DLINE_W-1:0] rd_line_i,
    input  logic   [        1:0] rd_pos_i,
    output haddr_t               rd_addr_o,
    output logic   [       31:0] rd_len_o,
    output logic   [        7:0] rd_ident_o,
    output logic                 rd_err_o,
    output logic                 rd_fenced_o,
    output logic                 rd_end_o,
    output hpage_t               rd_next_hi_o,
    output logic   [        8:0] rd_next_lo_o,

    // Take of the descriptor at the line pointer
    input logic use_valid_i,
    input logic use_free_i,

    // Allocation for the walk
    input  logic                alloc_req_i,
    input  logic                alloc_demand_i,
    input  func_t               func_i,
    input  hpage_t              alloc_hi_i,
    input  logic [         8:0] alloc_lo_i,
    input  logic [  LEFT_W-1:0] alloc_left_i,
    input  logic                alloc_hold_i,
    input  logic                exh_gate_i,
    input  logic                keep_valid_i,
    input  logic [ DLINE_W-1:0] keep_line_i,
    input  logic [READS_W-1:0]  other_reads_i,
    output logic [READS_W-1:0]  reads_o,
    output logic                alloc_fire_o,
    output logic [ DLINE_W-1:0] alloc_line_o,
    output logic                bound_o,

    // Demand marks and invalidation
    input logic               mark_valid_i,
    input logic [DLINE_W-1:0] mark_line_i,
    input logic               clr_demand_valid_i,
    input tag_t               clr_demand_tag_i,
    input logic               inval_a_valid_i,
    input tag_t               inval_a_tag_i,
    input logic               inval_b_valid_i,
    input tag_t               inval_b_tag_i,

    input logic [NUM_FUNC-1:0] func_fence_i,

    output logic [NUM_DLINES-1:0] pend_o,
    output logic                  event_o,
    output logic                  end_a_valid_o,
    output func_t                 end_a_func_o,
    output logic                  end_b_valid_o,
    output func_t                 end_b_func_o,

    // Descriptor reads
    output axi_a_t ar_o,
    output logic   ar_valid_o,
    output logic   ar_pend_o,
    input  logic   ar_grant_i,
    input  logic   ar_ready_i,
    input  axi_r_t r_i,
    input  logic   r_valid_i,

    output logic busy_o
);

  localparam int unsigned FENCE_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned FQ_W = DLINE_W + 1;

  typedef enum logic [1:0] {
    LINE_FREE = 2'd0,
    LINE_PEND = 2'd1,
    LINE_FULL = 2'd2
  } line_state_e;

  // ==========================================================================
  // Line state
  // ==========================================================================
  // A line holds up to four whole descriptors from its base address. The
  // cursor is the address of the first descriptor not yet taken, kept as
  // its low bits and whether its page is the base page or the next one.

  line_state_e                  state_q   [NUM_DLINES];
  logic        [NUM_DLINES-1:0] stale_q;
  logic        [NUM_DLINES-1:0] demand_q;
  logic        [NUM_DLINES-1:0] fenced_q;
  tag_t                         tag_q     [NUM_DLINES];
  func_t                        func_q    [NUM_DLINES];
  hpage_t                       hi_q      [NUM_DLINES];
  hpage_t                       hi_inc_q  [NUM_DLINES];
  logic        [           8:0] lo_q      [NUM_DLINES];
  logic        [           2:0] cnt_q     [NUM_DLINES];
  logic        [           2:0] cpos_q    [NUM_DLINES];
  logic        [           8:0] cur_lo_q  [NUM_DLINES];
  logic        [NUM_DLINES-1:0] cur_sel_q;
  logic        [           1:0] beat_q    [NUM_DLINES];
  logic        [           1:0] beats_q   [NUM_DLINES];
  logic        [           1:0] beats1_q  [NUM_DLINES];

  haddr_t                       d_addr_q  [NUM_DLINES] [DLINE_DESC];
  logic        [          31:0] d_len_q   [NUM_DLINES] [DLINE_DESC];
  logic        [           7:0] d_ident_q [NUM_DLINES] [DLINE_DESC];
  logic        [DLINE_DESC-1:0] d_err_q   [NUM_DLINES];

  // ==========================================================================
  // Lookup
  // ==========================================================================

  logic [NUM_DLINES-1:0] match;

  always_comb begin
    for (int l = 0; l < NUM_DLINES; l++) begin
      match[l] = (state_q[l] != LINE_FREE) && !stale_q[l] && (tag_q[l] == lk_tag_i)
               && (cur_lo_q[l] == lk_lo_i) && ((cur_sel_q[l] ? hi_inc_q[l] : hi_q[l]) == lk_hi_i);
    end
  end

  always_comb begin
    hit_o      = (match != '0);
    hit_full_o = 1'b0;
    hit_line_o = '0;
    hit_pos_o  = '0;
    for (int l = 0; l < NUM_DLINES; l++) begin
      if (match[l]) begin
        hit_full_o = (state_q[l] == LINE_FULL);
        hit_line_o = DLINE_W'(l);
        hit_pos_o  = cpos_q[l][1:0];
      end
    end
  end

  // ==========================================================================
  // Descriptor read
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  // Descriptors are 16 bytes on a qword address, so the low bits stay 0
  logic [12:0] next_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_addr_o    = d_addr_q[rd_line_i][rd_pos_i];
  assign rd_len_o     = d_len_q[rd_line_i][rd_pos_i];
  assign rd_ident_o   = d_ident_q[rd_line_i][rd_pos_i];
  assign rd_err_o     = d_err_q[rd_line_i][rd_pos_i];
  assign rd_fenced_o  = fenced_q[rd_line_i];
  assign rd_end_o     = ({1'b0, rd_pos_i} + 3'd1) == cnt_q[rd_line_i];
  assign next_sum     = {1'b0, lo_q[rd_line_i], 3'b0} + {6'b0, 3'({1'b0, rd_pos_i} + 3'd1), 4'b0};
  assign rd_next_lo_o = next_sum[11:3];
  assign rd_next_hi_o = next_sum[12] ? hi_inc_q[rd_line_i] : hi_q[rd_line_i];

  // ==========================================================================
  // Allocation
  // ==========================================================================
  // A demand takes a free line first, then a landed line that no parked
  // chunk waits for and that the walk does not point at. A read ahead takes
  // only a free line.

  logic [NUM_DLINES-1:0] free_vec;
  logic [NUM_DLINES-1:0] evict_vec;
  logic                  line_ok;
  logic [   DLINE_W-1:0] line_pick;
  logic [   READS_W-1:0] func_reads;
  logic                  func_full;

  always_comb begin
    for (int l = 0; l < NUM_DLINES; l++) begin
      free_vec[l]  = (state_q[l] == LINE_FREE);
      evict_vec[l] = (state_q[l] == LINE_FULL) && !demand_q[l]
                   && !(keep_valid_i && (keep_line_i == DLINE_W'(l)));
    end
  end

  always_comb begin
    line_ok   = 1'b0;
    line_pick = '0;
    if (alloc_demand_i) begin
      for (int l = NUM_DLINES - 1; l >= 0; l--) begin
        if (evict_vec[l]) begin
          line_ok   = 1'b1;
          line_pick = DLINE_W'(l);
        end
      end
    end
    for (int l = NUM_DLINES - 1; l >= 0; l--) begin
      if (free_vec[l]) begin
        line_ok   = 1'b1;
        line_pick = DLINE_W'(l);
      end
    end
  end

  always_comb begin
    func_reads = '0;
    for (int l = 0; l < NUM_DLINES; l++) begin
      func_reads = func_reads + READS_W'((state_q[l] == LINE_PEND) && (func_q[l] == func_i));
    end
  end

  assign reads_o      = func_reads;
  assign func_full    = ((func_reads + other_reads_i) >= READS_W'(FUNC_READS));
  // While the first chunk of the exhaustion order waits there, only it
  // allocates, and no line is read ahead
  assign alloc_fire_o = alloc_req_i && line_ok && !func_full
                      && !(alloc_demand_i ? alloc_hold_i : exh_gate_i);
  assign alloc_line_o = line_pick;
  assign bound_o      = alloc_req_i && func_full;


  // Line geometry: the lesser of four and the descriptors left, read from
  // the beat of its base to the beat of its last byte, split at 4 KiB
  logic [ 2:0] new_cnt;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the beat of the last byte is needed
  logic [12:0] new_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ 7:0] new_last_beat;
  logic [ 2:0] new_beats;
  logic [ 2:0] new_beats1;

  always_comb begin
    new_cnt       = (alloc_left_i[LEFT_W-1:2] != '0) ? 3'd4 : {1'b0, alloc_left_i[1:0]};
    new_end       = {1'b0, alloc_lo_i, 3'b0} + {6'b0, new_cnt, 4'b0} - 13'd1;
    new_last_beat = new_end[12:5];
    new_beats     = 3'(new_last_beat - {1'b0, alloc_lo_i[8:2]} + 8'd1);
    new_beats1    = new_end[12] ? 3'(8'd128 - {1'b0, alloc_lo_i[8:2]}) : new_beats;
  end

  // ==========================================================================
  // Fetch queue
  // ==========================================================================
  // Line numbers in allocation order, each queued once. A line that crosses
  // 4 KiB is read as two bursts, the second to the next page.

  logic [DLINE_W-1:0] fq_q     [NUM_DLINES];
  logic [DLINE_W-1:0] fq_rd_q;
  logic [DLINE_W-1:0] fq_wr_q;
  logic [   FQ_W-1:0] fq_cnt_q;
  logic               phase_q;
  logic               shown_q;
  logic [DLINE_W-1:0] fq_head;
  logic               head_fenced;
  logic               two;
  logic               fence_drop;
  logic               fence_cut;
  logic               ar_fire;
  logic               fq_pop;

  assign fq_head     = fq_q[fq_rd_q];
  assign head_fenced = func_fence_i[FENCE_W'(func_q[fq_head])];
  assign two         = (beats1_q[fq_head] != beats_q[fq_head]);
  assign fence_drop  = (fq_cnt_q != '0) && !shown_q && head_fenced && !phase_q;
  assign fence_cut   = (fq_cnt_q != '0) && !shown_q && head_fenced && phase_q;
  assign ar_fire     = ar_valid_o && ar_grant_i && ar_ready_i;
  assign fq_pop      = (ar_fire && (phase_q || !two)) || fence_drop || fence_cut;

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
  assign ar_o.id    = {MID_PRP, 2'b10, (M_ID_W - 4)'(fq_head)};
  assign ar_o.addr  = phase_q ? {hi_inc_q[fq_head], 12'b0}
                              : {hi_q[fq_head], lo_q[fq_head][8:2], 5'b0};
  assign ar_o.len   = phase_q ? 8'(2'(beats_q[fq_head] - beats1_q[fq_head] - 2'd1))
                              : 8'(2'(beats1_q[fq_head] - 2'd1));
  assign ar_o.user  = M_USER_W'(func_q[fq_head]);

  // ==========================================================================
  // Landing
  // ==========================================================================
  // Beat b of a line holds qwords 4b to 4b+3 counted from the beat of its
  // base. Qword k past the base is half k mod 2 of descriptor k / 2: the
  // address first, then length and identifier.

  logic [  DLINE_W-1:0] r_line;
  logic                 r_done;
  logic [          3:0] qw_valid;
  logic [          1:0] qw_desc  [4];
  logic [          3:0] qw_half;
  logic [DLINE_DESC-1:0] r_touch;

  assign r_line = r_i.id[DLINE_W-1:0];
  assign r_done = r_valid_i && ((beat_q[r_line] + 2'd1) == beats_q[r_line]);

  always_comb begin
    r_touch = '0;
    for (int j = 0; j < 4; j++) begin
      logic [4:0] rel;
      rel         = {1'b0, beat_q[r_line], 2'(j)} - {3'b0, lo_q[r_line][1:0]};
      qw_valid[j] = !rel[4] && (rel[3:0] < {cnt_q[r_line], 1'b0});
      qw_desc[j]  = rel[2:1];
      qw_half[j]  = rel[0];
      if (qw_valid[j]) begin
        r_touch[rel[2:1]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i) begin
      for (int j = 0; j < 4; j++) begin
        if (qw_valid[j] && !qw_half[j]) begin
          d_addr_q[r_line][qw_desc[j]] <= r_i.data[64*j+:64];
        end
        if (qw_valid[j] && qw_half[j]) begin
          d_len_q[r_line][qw_desc[j]]   <= r_i.data[64*j+:32];
          d_ident_q[r_line][qw_desc[j]] <= r_i.data[64*j+56+:8];
        end
      end
    end
  end

  // A line cut by the fence after its first burst ends when that burst has
  // landed, which may already be the case
  logic       cut_done;
  logic [1:0] head_landed;

  assign head_landed = beat_q[fq_head] + 2'((r_valid_i && (r_line == fq_head)) ? 1 : 0);
  assign cut_done    = fence_cut && (head_landed == beats1_q[fq_head]);

  // ==========================================================================
  // Line state update
  // ==========================================================================

  logic [DLINE_W-1:0] use_line;
  logic [        1:0] use_pos;

  assign use_line = rd_line_i;
  assign use_pos  = rd_pos_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < NUM_DLINES; l++) begin
        state_q[l]  <= LINE_FREE;
        tag_q[l]    <= '0;
        func_q[l]   <= '0;
        hi_q[l]     <= '0;
        hi_inc_q[l] <= '0;
        lo_q[l]     <= '0;
        cnt_q[l]    <= '0;
        cpos_q[l]   <= '0;
        cur_lo_q[l] <= '0;
        beat_q[l]   <= '0;
        beats_q[l]  <= '0;
        beats1_q[l] <= '0;
        d_err_q[l]  <= '0;
      end
      stale_q   <= '0;
      demand_q  <= '0;
      fenced_q  <= '0;
      cur_sel_q <= '0;
    end else begin
      // Demand clear, then invalidation of an ended tag
      for (int l = 0; l < NUM_DLINES; l++) begin
        if (clr_demand_valid_i && (tag_q[l] == clr_demand_tag_i)) begin
          demand_q[l] <= 1'b0;
        end
        if ((inval_a_valid_i && (tag_q[l] == inval_a_tag_i))
            || (inval_b_valid_i && (tag_q[l] == inval_b_tag_i))) begin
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

      // Take of a descriptor
      if (use_valid_i) begin
        cpos_q[use_line]    <= {1'b0, use_pos} + 3'd1;
        cur_lo_q[use_line]  <= rd_next_lo_o;
        cur_sel_q[use_line] <= next_sum[12];
        if (use_free_i || rd_end_o) begin
          state_q[use_line] <= LINE_FREE;
        end
      end

      // Fenced head: the line is dropped, or cut after its first burst
      if (fence_drop) begin
        state_q[fq_head] <= LINE_FREE;
        stale_q[fq_head] <= 1'b0;
      end
      if (fence_cut) begin
        beats_q[fq_head]  <= beats1_q[fq_head];
        fenced_q[fq_head] <= 1'b1;
      end

      // Landing
      if (r_valid_i) begin
        beat_q[r_line] <= beat_q[r_line] + 2'd1;
        if (r_i.resp != AXI_RESP_OKAY) begin
          d_err_q[r_line] <= d_err_q[r_line] | r_touch;
        end
        if (r_done) begin
          state_q[r_line] <= stale_q[r_line] ? LINE_FREE : LINE_FULL;
          stale_q[r_line] <= 1'b0;
        end
      end
      if (cut_done) begin
        state_q[fq_head] <= stale_q[fq_head] ? LINE_FREE : LINE_FULL;
        stale_q[fq_head] <= 1'b0;
      end

      // New line
      if (alloc_fire_o) begin
        state_q[alloc_line_o]   <= LINE_PEND;
        stale_q[alloc_line_o]   <= ((inval_a_valid_i && (inval_a_tag_i == lk_tag_i))
                                   || (inval_b_valid_i && (inval_b_tag_i == lk_tag_i)));
        demand_q[alloc_line_o]  <= alloc_demand_i;
        fenced_q[alloc_line_o]  <= 1'b0;
        tag_q[alloc_line_o]     <= lk_tag_i;
        func_q[alloc_line_o]    <= func_i;
        hi_q[alloc_line_o]      <= alloc_hi_i;
        hi_inc_q[alloc_line_o]  <= alloc_hi_i + 1'b1;
        lo_q[alloc_line_o]      <= alloc_lo_i;
        cnt_q[alloc_line_o]     <= new_cnt;
        cpos_q[alloc_line_o]    <= '0;
        cur_lo_q[alloc_line_o]  <= alloc_lo_i;
        cur_sel_q[alloc_line_o] <= 1'b0;
        beat_q[alloc_line_o]    <= '0;
        beats_q[alloc_line_o]   <= new_beats[1:0];
        beats1_q[alloc_line_o]  <= new_beats1[1:0];
        d_err_q[alloc_line_o]   <= '0;
      end
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================

  always_comb begin
    for (int l = 0; l < NUM_DLINES; l++) begin
      pend_o[l] = (state_q[l] == LINE_PEND);
    end
  end

  assign busy_o = (|pend_o) || (fq_cnt_q != '0);

  // Line events: a read ends or is dropped, a landed line is freed, or a
  // demand mark is cleared
  logic demand_fall;
  logic inval_free;

  always_comb begin
    demand_fall = 1'b0;
    inval_free  = 1'b0;
    for (int l = 0; l < NUM_DLINES; l++) begin
      if (clr_demand_valid_i && (tag_q[l] == clr_demand_tag_i) && demand_q[l]) begin
        demand_fall = 1'b1;
      end
      if (((inval_a_valid_i && (tag_q[l] == inval_a_tag_i))
           || (inval_b_valid_i && (tag_q[l] == inval_b_tag_i))) && (state_q[l] == LINE_FULL)) begin
        inval_free = 1'b1;
      end
    end
  end

  assign event_o = r_done || fence_drop || cut_done || demand_fall || inval_free
                 || (use_valid_i && (use_free_i || rd_end_o));

  assign end_a_valid_o = r_done;
  assign end_a_func_o  = func_q[r_line];
  assign end_b_valid_o = fence_drop || cut_done;
  assign end_b_func_o  = func_q[fq_head];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_ar_hs, ar_valid_o && ar_grant_i, ar_ready_i, ar_o)
  `HN_ASSERT(a_r_known_line, r_valid_i |-> (state_q[r_line] == LINE_PEND))
  `HN_ASSERT(a_r_beats, r_valid_i |-> (beat_q[r_line] < beats_q[r_line]))
  `HN_ASSERT(a_r_last, r_valid_i |-> (r_i.last == (r_done || ((beat_q[r_line] + 2'd1) == beats1_q[r_line]))))
  `HN_ASSERT(a_fq_no_overflow, alloc_fire_o |-> (fq_cnt_q < FQ_W'(NUM_DLINES)))
  `HN_ASSERT(a_one_match, $onehot0(match))
  `HN_ASSERT(a_use_full, use_valid_i |-> (state_q[use_line] == LINE_FULL))
  `HN_ASSERT(a_alloc_not_kept, alloc_fire_o |-> !(keep_valid_i && (keep_line_i == alloc_line_o)))
  `HN_ASSERT(a_alloc_not_waited, alloc_fire_o |-> !(state_q[alloc_line_o] == LINE_FULL && demand_q[alloc_line_o]))
  `HN_ASSERT(a_alloc_no_hit, alloc_fire_o |-> !hit_o)
  `HN_ASSERT(a_ar_in_page, ar_valid_o |-> ((13'(ar_o.addr[11:0]) + ((13'(ar_o.len) + 13'd1) << 5)) <= 13'd4096))
  `HN_ASSERT(a_ar_not_fenced,
             (ar_valid_o && !shown_q) |-> !func_fence_i[FENCE_W'(ar_o.user[FUNC_W-1:0])])
  `HN_ASSERT(a_line_beats, alloc_fire_o |-> ((new_beats != 3'd0) && (new_beats <= 3'd3) && (new_beats1 != 3'd0)))
  `HN_ASSERT_KNOWN(a_ar_valid_known, ar_valid_o)
  `HN_COVER(c_two_bursts, ar_fire && phase_q)
  `HN_COVER(c_dline_exhaust, alloc_req_i && alloc_demand_i && !func_full && !line_ok)
  `HN_COVER(c_dline_bound, bound_o)
  `HN_COVER(c_dline_stale_land, r_done && stale_q[r_line])
  /* verilator lint_on SYNCASYNCNET */

endmodule
