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

  // ==========================================================================
  // Line contents
  // ==========================================================================
  // A line holds up to four whole descriptors from its base address. The
  // cursor is the address of the first descriptor not yet taken, kept as
  // its low bits and whether its page is the base page or the next one.

  logic        [NUM_DLINES-1:0] live;
  logic        [NUM_DLINES-1:0] full;
  tag_t                         tag_q     [NUM_DLINES];
  logic        [NUM_DLINES-1:0] fenced_q;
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
      match[l] = live[l] && (tag_q[l] == lk_tag_i) && (cur_lo_q[l] == lk_lo_i)
               && ((cur_sel_q[l] ? hi_inc_q[l] : hi_q[l]) == lk_hi_i);
    end
  end

  always_comb begin
    hit_o      = (match != '0);
    hit_full_o = 1'b0;
    hit_line_o = '0;
    hit_pos_o  = '0;
    for (int l = 0; l < NUM_DLINES; l++) begin
      if (match[l]) begin
        hit_full_o = full[l];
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
  // Line states and descriptor reads
  // ==========================================================================
  // A demand takes a free line first, then a landed line that no parked
  // chunk waits for and that the walk does not point at. A read ahead takes
  // only a free line. A line that crosses 4 KiB is read as two bursts, the
  // second to the next page. While the first chunk of the exhaustion order
  // waits there, only it allocates, and no line is read ahead.

  logic [   DLINE_W-1:0] fq_head;
  logic                  phase;
  logic                  fence_cut;
  logic [   DLINE_W-1:0] r_line;
  logic                  r_done;
  logic                  cut_done;
  logic                  unused_drop;
  logic [NUM_DLINES-1:0] keep;
  logic                  line_ok;
  logic                  func_full;
  logic                  unused_free_any;

  assign r_line = r_i.id[DLINE_W-1:0];
  assign r_done = r_valid_i && ((beat_q[r_line] + 2'd1) == beats_q[r_line]);

  always_comb begin
    keep = '0;
    if (keep_valid_i) begin
      keep[keep_line_i] = 1'b1;
    end
  end

  hn_prp_engine_line #(
      .NUM_FUNC  (NUM_FUNC),
      .NUM_LINES (NUM_DLINES),
      .FUNC_READS(FUNC_READS)
  ) u_line (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .live_o            (live),
      .pend_o            (pend_o),
      .full_o            (full),
      .tag_o             (tag_q),
      .alloc_valid_i     (alloc_req_i),
      .alloc_demand_i    (alloc_demand_i),
      .alloc_held_i      (alloc_demand_i ? alloc_hold_i : exh_gate_i),
      .alloc_tag_i       (lk_tag_i),
      .alloc_func_i      (func_i),
      .keep_i            (keep),
      .other_reads_i     (other_reads_i),
      .reads_o           (reads_o),
      .func_full_o       (func_full),
      .line_ok_o         (line_ok),
      .free_any_o        (unused_free_any),
      .alloc_fire_o      (alloc_fire_o),
      .alloc_line_o      (alloc_line_o),
      .mark_valid_i      (mark_valid_i),
      .mark_line_i       (mark_line_i),
      .free_valid_i      (use_valid_i && (use_free_i || rd_end_o)),
      .free_line_i       (rd_line_i),
      .clr_demand_valid_i(clr_demand_valid_i),
      .clr_demand_tag_i  (clr_demand_tag_i),
      .inval_a_valid_i   (inval_a_valid_i),
      .inval_a_tag_i     (inval_a_tag_i),
      .inval_b_valid_i   (inval_b_valid_i),
      .inval_b_tag_i     (inval_b_tag_i),
      .func_fence_i      (func_fence_i),
      .two_i             (beats1_q[fq_head] != beats_q[fq_head]),
      .drop_full_i       (1'b0),
      .head_o            (fq_head),
      .phase_o           (phase),
      .fence_drop_o      (unused_drop),
      .fence_cut_o       (fence_cut),
      .ar_valid_o        (ar_valid_o),
      .ar_pend_o         (ar_pend_o),
      .ar_user_o         (ar_o.user),
      .ar_grant_i        (ar_grant_i),
      .ar_ready_i        (ar_ready_i),
      .r_valid_i         (r_valid_i),
      .r_line_i          (r_line),
      .land_i            (r_done),
      .land_free_i       (1'b0),
      .cut_done_i        (cut_done),
      .event_o           (event_o),
      .end_a_valid_o     (end_a_valid_o),
      .end_a_func_o      (end_a_func_o),
      .end_b_valid_o     (end_b_valid_o),
      .end_b_func_o      (end_b_func_o),
      .busy_o            (busy_o)
  );

  assign bound_o = alloc_req_i && func_full;

  assign ar_o.id   = {MID_PRP, 2'b10, (M_ID_W - 4)'(fq_head)};
  assign ar_o.addr = phase ? {hi_inc_q[fq_head], 12'b0} : {hi_q[fq_head], lo_q[fq_head][8:2], 5'b0};
  assign ar_o.len  = phase ? 8'(2'(beats_q[fq_head] - beats1_q[fq_head] - 2'd1))
                           : 8'(2'(beats1_q[fq_head] - 2'd1));

  // ==========================================================================
  // Landing
  // ==========================================================================
  // Beat b of a line holds qwords 4b to 4b+3 counted from the beat of its
  // base. Qword k past the base is half k mod 2 of descriptor k / 2: the
  // address first, then length and identifier.

  logic [           3:0] qw_valid;
  logic [           1:0] qw_desc  [4];
  logic [           3:0] qw_half;
  logic [DLINE_DESC-1:0] r_touch;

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
  logic [1:0] head_landed;

  assign head_landed = beat_q[fq_head] + 2'((r_valid_i && (r_line == fq_head)) ? 1 : 0);
  assign cut_done    = fence_cut && (head_landed == beats1_q[fq_head]);

  // ==========================================================================
  // Line content update
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < NUM_DLINES; l++) begin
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
      fenced_q  <= '0;
      cur_sel_q <= '0;
    end else begin
      // Take of a descriptor
      if (use_valid_i) begin
        cpos_q[rd_line_i]    <= {1'b0, rd_pos_i} + 3'd1;
        cur_lo_q[rd_line_i]  <= rd_next_lo_o;
        cur_sel_q[rd_line_i] <= next_sum[12];
      end

      // Cut by the fence after the first burst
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
      end

      // New line
      if (alloc_fire_o) begin
        fenced_q[alloc_line_o]  <= 1'b0;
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
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_ar_hs, ar_valid_o && ar_grant_i, ar_ready_i, ar_o)
  `HN_ASSERT(a_r_beats, r_valid_i |-> (beat_q[r_line] < beats_q[r_line]))
  `HN_ASSERT(a_r_last, r_valid_i |-> (r_i.last == (r_done || ((beat_q[r_line] + 2'd1) == beats1_q[r_line]))))
  `HN_ASSERT(a_one_match, $onehot0(match))
  `HN_ASSERT(a_use_full, use_valid_i |-> full[rd_line_i])
  `HN_ASSERT(a_alloc_no_hit, alloc_fire_o |-> !hit_o)
  `HN_ASSERT(a_ar_in_page, ar_valid_o |-> ((13'(ar_o.addr[11:0]) + ((13'(ar_o.len) + 13'd1) << 5)) <= 13'd4096))
  `HN_ASSERT(a_line_beats, alloc_fire_o |-> ((new_beats != 3'd0) && (new_beats <= 3'd3) && (new_beats1 != 3'd0)))
  `HN_COVER(c_two_bursts, ar_valid_o && ar_grant_i && ar_ready_i && phase)
  `HN_COVER(c_dline_exhaust, alloc_req_i && alloc_demand_i && !func_full && !line_ok)
  `HN_COVER(c_dline_bound, bound_o)
  `HN_COVER(c_dline_stale_land, r_done && !live[r_line])
  /* verilator lint_on SYNCASYNCNET */

endmodule
