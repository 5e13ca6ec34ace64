// ============================================================================
// hn_prp_engine.sv : PRP and SGL walk, list reads and segment split
// ============================================================================

`include "hn_assert.svh"

module hn_prp_engine
  import hn_pkg::*;
  import hn_prp_engine_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64,
    parameter int unsigned NUM_TAGS = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    // PRP contexts from the tracker
    input  prp_ctx_t ctx_i,
    input  logic     ctx_valid_i,
    output logic     ctx_ready_o,

    // Transfer requests
    input  trk_xfer_t be_xfer_i,
    input  logic      be_xfer_valid_i,
    output logic      be_xfer_ready_o,
    input  fw_xfer_t  fw_xfer_i,
    input  logic      fw_xfer_valid_i,
    output logic      fw_xfer_ready_o,
    output logic      fw_xfer_refused_o,
    input  logic [NUM_TAGS-1:0] tag_live_i,

    input logic [NUM_FUNC-1:0] func_fence_i,

    // PRP list and SGL descriptor reads
    output axi_a_t ar_o,
    output logic   ar_valid_o,
    input  logic   ar_ready_i,
    input  axi_r_t r_i,
    input  logic   r_valid_i,
    output logic   r_ready_o,

    // Chunk accounting and segments
    output tag_t chunk_start_tag_o,
    output logic chunk_start_valid_o,
    input  logic chunk_start_ready_i,
    output seg_t seg_o,
    output logic seg_valid_o,
    input  logic seg_ready_i,

    // Back-end places and read segment credits
    output logic                    room_free_o,
    output func_t                   room_free_func_o,
    output logic                    room_free_stray_o,
    input  logic                    rd_credit_i,
    input  func_t                   rd_credit_func_i,
    input  logic [READ_LIMIT_W-1:0] cfg_read_func_limit_i,

    output logic idle_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned READS_W = $clog2(NUM_LINES) + 1;
  localparam int unsigned PAGE_BYTES = 4096;

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic                     s2_valid_q;
  req_t                     s2_req_q;
  ctx_row_t                 s2_row_q;
  logic                     s2_fenced_q;
  logic                     s2_advance;

  logic                     s3_valid_q;
  s3_t                      s3_q;
  logic                     s3_advance;
  logic                     s3_sgl;
  logic                     out_push;

  logic                     wb_valid_q;
  tag_t                     wb_tag_q;
  ctx_row_t                 wb_row_q;

  // Stages 0 and 1
  logic                     s1_valid;
  logic                     s1_push_start;
  tag_t                     s1_tag;
  logic                     ctx_take;
  logic                     replay_take;
  logic     [ NUM_HELD-1:0] busy_valid;
  tag_t     [ NUM_HELD-1:0] busy_tag;

  // Park slots
  logic                     park_empty;
  logic                     replay_valid;
  logic     [   PARK_W-1:0] replay_slot;
  req_t                     replay_req;
  logic     [PARK_FREE_W-1:0] park_free;
  logic     [NUM_LINES-1:0] wait_mask;
  logic     [ NUM_WAIT-1:0] park_wait;
  logic                     go_park;
  logic                     go_emit;
  logic                     older_parked;
  logic                     exh_gate;
  logic                     exh_head;
  logic                     exh_none;
  logic                     exh_oldest;
  logic                     dexh_gate;
  logic                     dexh_head;
  logic                     line_alloc;
  logic                     dline_alloc;
  logic                     line_event;
  logic                     end_a_valid;
  func_t                    end_a_func;
  logic                     end_b_valid;
  func_t                    end_b_func;
  logic     [ NUM_FUNC-1:0] read_end_vec;
  logic     [ NUM_FUNC-1:0] credit_vec;
  logic                     park_kick;
  kick_e                    park_kind;
  logic                     line_bound;
  logic                     line_exhaust;
  logic                     keep_marks;
  logic                     clear_marks;

  // Output queues
  logic     [          2:0] start_free;
  logic     [    SEQ_W-1:0] start_seq;
  logic                     out_full;

  // Line cache and descriptor lines
  logic     [NUM_LINES-1:0] line_pend;
  logic                     lines_busy;
  logic     [ READS_W-1:0] prp_reads;
  logic     [ READS_W-1:0] desc_reads;
  axi_a_t                   prp_ar;
  logic                     prp_ar_valid;
  logic                     prp_ar_pend;
  logic                     prp_ar_grant;
  logic                     prp_r_valid;
  axi_a_t                   desc_ar;
  logic                     desc_ar_valid;
  logic                     desc_ar_pend;
  logic                     desc_ar_grant;
  logic                     desc_r_valid;
  logic     [NUM_DLINES-1:0] dline_pend;
  logic                     dline_event;
  logic                     desc_busy;
  logic                     dend_a_valid;
  func_t                    dend_a_func;
  logic                     dend_b_valid;
  func_t                    dend_b_func;

  // Read credits
  logic                     func_short;
  logic                     total_short;
  logic     [         1:0] s3_need;
  logic     [         1:0] push_reads;
  logic                     port_busy;
  logic                     credit_wait;
  logic     [ NUM_FUNC-1:0] reads_due;
  logic                     limit_one;

  // Read slot wait orders
  logic                     func_behind_any;
  logic                     func_behind;
  logic                     order_valid;
  logic     [   PARK_W-1:0] order_slot;
  func_t                    order_func;
  logic     [          1:0] order_need;
  logic                     order_head;
  logic     [          1:0] s3_hold;
  logic                     s3_hold_func;

  // ==========================================================================
  // Stages 0 and 1: request select and context read
  // ==========================================================================

  hn_prp_engine_ctx #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAGS(NUM_TAGS)
  ) u_ctx (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ctx_i            (ctx_i),
      .ctx_valid_i      (ctx_valid_i),
      .ctx_ready_o      (ctx_ready_o),
      .ctx_take_o       (ctx_take),
      .be_xfer_i        (be_xfer_i),
      .be_xfer_valid_i  (be_xfer_valid_i),
      .be_xfer_ready_o  (be_xfer_ready_o),
      .fw_xfer_i        (fw_xfer_i),
      .fw_xfer_valid_i  (fw_xfer_valid_i),
      .fw_xfer_ready_o  (fw_xfer_ready_o),
      .fw_xfer_refused_o(fw_xfer_refused_o),
      .tag_live_i       (tag_live_i),
      .func_fence_i     (func_fence_i),
      .replay_valid_i   (replay_valid),
      .replay_slot_i    (replay_slot),
      .replay_req_i     (replay_req),
      .replay_take_o    (replay_take),
      .park_free_i      (park_free),
      .start_free_i     (start_free),
      .start_seq_i      (start_seq),
      .start_push_o     (s1_push_start),
      .start_tag_o      (s1_tag),
      .s3_valid_i       (s3_valid_q),
      .s3_tag_i         (s3_q.req.xfer.tag),
      .s3_replay_i      (s3_q.req.replay),
      .s2_advance_i     (s2_advance),
      .wb_valid_i       (wb_valid_q),
      .wb_tag_i         (wb_tag_q),
      .wb_row_i         (wb_row_q),
      .s2_valid_o       (s2_valid_q),
      .s2_req_o         (s2_req_q),
      .s2_row_o         (s2_row_q),
      .s2_fenced_o      (s2_fenced_q),
      .held_valid_o     (busy_valid),
      .held_tag_o       (busy_tag),
      .s1_valid_o       (s1_valid)
  );

  // ==========================================================================
  // Stage 2: page arithmetic
  // ==========================================================================

  s3_t                s2_calc;
  logic [LSLOT_W-1:0] cur_next_slot;
  logic [        4:0] geom_n;

  assign s2_advance = !s3_valid_q || s3_advance;

  hn_prp_engine_geom u_geom (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (s2_valid_q),
      .prp1_off_i  (s2_row_q.prp1[11:2]),
      .prp2_off_i  (s2_row_q.prp2[11:0]),
      .widx_i      (s2_row_q.widx),
      .werr_i      (s2_row_q.werr),
      .offset_i    (s2_req_q.xfer.offset),
      .len_dw_i    (s2_req_q.xfer.len_dw),
      .total_i     (s2_req_q.xfer.total),
      .in0_o       (s2_calc.in0),
      .list_o      (s2_calc.list),
      .nent_o      (s2_calc.nent),
      .off0_o      (s2_calc.off0),
      .e0_o        (s2_calc.e0),
      .e1_o        (s2_calc.e1),
      .split_o     (s2_calc.split),
      .len0_o      (s2_calc.len0),
      .len1_o      (s2_calc.len1),
      .chain_o     (s2_calc.chain_c),
      .cnt_o       (s2_calc.cnt_c),
      .link_o      (s2_calc.link),
      .idx_next_o  (s2_calc.idx_n),
      .list_err_o  (s2_calc.list_err),
      .use0_cur_o  (s2_calc.use0_c),
      .use0_next_o (s2_calc.use0_n),
      .use1_cur_o  (s2_calc.use1_c),
      .use1_next_o (s2_calc.use1_n),
      .pos0_o      (s2_calc.pos0),
      .pos1_o      (s2_calc.pos1),
      .range_err_o (s2_calc.range_err),
      .advance_o   (s2_calc.adv),
      .next_slot_i (cur_next_slot[8:0]),
      .next_rem_i  (s3_q.nent - s3_q.idx_n),
      .next_chain_o(geom_n[4]),
      .next_cnt_o  (geom_n[3:0])
  );

  assign s2_calc.req    = s2_req_q;
  assign s2_calc.row    = s2_row_q;
  assign s2_calc.fenced = s2_fenced_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_q       <= '0;
    end else if (s2_advance) begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        s3_q <= s2_calc;
      end
    end
  end

  // ==========================================================================
  // Stage 3: list lookup, emit or park
  // ==========================================================================

  logic          cur_full;
  hpage_t        cur_page_a;
  chunk_status_e cur_err_a;
  hpage_t        cur_page_b;
  chunk_status_e cur_err_b;
  chunk_status_e cur_next_err;
  logic          nxt_full;
  hpage_t        nxt_page;
  chunk_status_e nxt_err;

  logic          need_c;
  logic          need_n;
  logic          ok_c;
  logic          ok_n;
  logic          n_err_only;
  logic          prefetch;
  logic          chunk_valid;
  logic          link_go;
  out_rec_t      rec;

  hn_prp_engine_lines #(
      .NUM_FUNC  (NUM_FUNC),
      .NUM_LINES (NUM_LINES),
      .FUNC_READS(FUNC_READS)
  ) u_lines (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lk_tag_i          (s3_q.req.xfer.tag),
      .lk_idx_cur_i      (s3_q.row.widx),
      .lk_idx_next_i     (s3_q.idx_n),
      .lk_link_i         (s3_q.link),
      .lk_pos_a_i        (s3_q.pos0),
      .lk_pos_b_i        (s3_q.pos1),
      .cur_full_o        (cur_full),
      .cur_page_a_o      (cur_page_a),
      .cur_err_a_o       (cur_err_a),
      .cur_page_b_o      (cur_page_b),
      .cur_err_b_o       (cur_err_b),
      .cur_next_slot_o   (cur_next_slot),
      .cur_next_err_o    (cur_next_err),
      .nxt_full_o        (nxt_full),
      .nxt_page_o        (nxt_page),
      .nxt_err_o         (nxt_err),
      .chunk_valid_i     (chunk_valid),
      .emit_i            (go_emit),
      .need_cur_i        (need_c),
      .need_next_i       (need_n),
      .more_i            (s3_q.idx_n < s3_q.nent),
      .func_i            (s3_q.row.func),
      .cur_slot_i        (s3_q.row.prp2[63:3]),
      .cur_cnt_i         (s3_q.cnt_c),
      .cur_chain_i       (s3_q.chain_c),
      .next_cnt_i        (geom_n[3:0]),
      .next_chain_i      (geom_n[4]),
      .wait_o            (wait_mask),
      .prefetch_o        (prefetch),
      .alloc_o           (line_alloc),
      .alloc_hold_i      (exh_gate && !exh_head),
      .exh_gate_i        (exh_gate),
      .bound_o           (line_bound),
      .exhaust_o         (line_exhaust),
      .event_o           (line_event),
      .end_a_valid_o     (end_a_valid),
      .end_a_func_o      (end_a_func),
      .end_b_valid_o     (end_b_valid),
      .end_b_func_o      (end_b_func),
      .link_free_i       (link_go),
      .clr_demand_valid_i(s3_valid_q && !s3_sgl && (go_emit || clear_marks)),
      .clr_demand_tag_i  (s3_q.req.xfer.tag),
      .inval_valid_i     (ctx_take),
      .inval_tag_i       (ctx_i.tag),
      .func_fence_i      (func_fence_i),
      .other_reads_i     (desc_reads),
      .reads_o           (prp_reads),
      .pend_o            (line_pend),
      .ar_o              (prp_ar),
      .ar_valid_o        (prp_ar_valid),
      .ar_pend_o         (prp_ar_pend),
      .ar_grant_i        (prp_ar_grant),
      .ar_ready_i        (ar_ready_i),
      .r_i               (r_i),
      .r_valid_i         (prp_r_valid),
      .busy_o            (lines_busy)
  );

  // Lines the chunk needs. The line after the current one is addressed from
  // the current line, so it can only be fetched once that line has landed.
  assign need_c     = s3_q.use0_c || s3_q.use1_c || s3_q.adv || s3_q.link;
  assign need_n     = s3_q.use0_n || s3_q.use1_n;
  assign n_err_only = cur_full && (cur_next_err != CHUNK_OK);
  assign ok_c       = !need_c || cur_full;
  assign ok_n       = !need_n || nxt_full || n_err_only;

  logic direct;
  logic prp_ready;
  logic prp_credit_ok;
  logic credit_park;
  logic prp_read;
  logic prp_half;
  logic half_ok;
  logic half_go;
  req_t park_req;
  logic [1:0] prp_reads_need;

  assign s3_sgl = s3_q.row.sgl;
  assign direct = s3_q.fenced || s3_q.req.failed || !s3_q.list || (s3_q.list_err != CHUNK_OK)
                || s3_q.range_err;

  // A read segment that moves data needs a credit of its function. A PRP
  // chunk counts both of its segments before their status is known, which
  // keeps the count off the line lookup.
  assign prp_read       = (s3_q.req.xfer.dir == DIR_FROM_HOST) && !s3_q.fenced && !s3_q.req.failed;
  assign prp_reads_need = !prp_read ? 2'd0
                        : (s3_q.split && !s3_q.req.half && !limit_one) ? 2'd2 : 2'd1;
  assign s3_need        = s3_sgl ? 2'd1 : prp_reads_need;
  assign prp_credit_ok  = !func_short && !total_short && !func_behind;
  assign prp_ready      = !older_parked && (direct || (ok_c && ok_n && !s3_q.link));
  assign credit_park    = s3_valid_q && !s3_sgl && prp_ready && !prp_credit_ok;

  // A chunk with a read segment that is not the first waiter of its
  // function parks behind the waiters while there are any. The order is read
  // from flops by the chunk's function and park slot, beside the counts.
  assign func_behind = func_behind_any && (s3_need != '0);

  // Every chunk but the head of the read slot order leaves the head's need
  // free, of the slots of all and of the head's function. The head is known
  // from flops and the chunk's park slot, so the check adds no lookup.
  assign order_head   = order_valid && s3_q.req.replay && (s3_q.req.park == order_slot);
  assign s3_hold      = (order_valid && !order_head) ? order_need : 2'd0;
  assign s3_hold_func = (s3_q.row.func == order_func);

  // Both read segments of a split chunk never fit under a read limit of 1.
  // The chunk then passes its first segment alone and parks, and its replay
  // passes the second, so a function at that limit still makes progress.
  assign prp_half = prp_read && s3_q.split && !s3_q.req.half && limit_one;
  assign half_ok  = !s3_sgl && prp_ready && prp_credit_ok && prp_half;
  assign half_go  = half_ok && !out_full;

  always_comb begin
    park_req       = s3_q.req;
    park_req.half  = s3_q.req.half || half_go;
  end

  // SGL chunk in stage 3
  logic                  sgl_active;
  logic                  sgl_seg_valid;
  seg_t                  sgl_seg;
  logic                  sgl_done;
  logic                  sgl_park;
  logic                  sgl_kick;
  kick_e                 sgl_kind;
  logic [NUM_DLINES-1:0] sgl_wait;
  logic                  sgl_wb;
  ctx_row_t              sgl_wb_row;

  assign sgl_active = s3_valid_q && s3_sgl && !older_parked;

  assign go_emit = s3_sgl ? (!older_parked && sgl_done) : (prp_ready && prp_credit_ok && !prp_half);
  assign go_park = s3_sgl ? (older_parked || sgl_park) : ((!go_emit && !half_ok) || half_go);

  assign chunk_valid = s3_valid_q && !s3_sgl && !direct && !older_parked;

  // A chunk on a landed link line writes the chain target back as its
  // current line, frees the link line and parks for an immediate replay
  assign link_go     = chunk_valid && s3_q.link && cur_full;

  // A chunk parked without a line to wait for keeps its tag's demand marks
  // only as the oldest chunk of the exhaustion order
  assign keep_marks  = line_exhaust && (exh_none || exh_oldest);
  assign clear_marks = (line_bound || line_exhaust || credit_park || half_go) && !keep_marks;

  // Segment build and walk write-back
  hn_prp_engine_seg u_seg (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s3_valid_i     (s3_valid_q),
      .s3_i           (s3_q),
      .s3_sgl_i       (s3_sgl),
      .direct_i       (direct),
      .half_i         (prp_half),
      .link_i         (link_go),
      .go_emit_i      (go_emit),
      .out_full_i     (out_full),
      .cur_page_a_i   (cur_page_a),
      .cur_err_a_i    (cur_err_a),
      .cur_page_b_i   (cur_page_b),
      .cur_err_b_i    (cur_err_b),
      .cur_next_slot_i(cur_next_slot),
      .cur_next_err_i (cur_next_err),
      .nxt_page_i     (nxt_page),
      .nxt_err_i      (nxt_err),
      .n_err_only_i   (n_err_only),
      .sgl_seg_i      (sgl_seg),
      .sgl_wb_i       (sgl_wb),
      .sgl_wb_row_i   (sgl_wb_row),
      .rec_o          (rec),
      .push_i         (out_push),
      .push_reads_o   (push_reads),
      .wb_valid_o     (wb_valid_q),
      .wb_tag_o       (wb_tag_q),
      .wb_row_o       (wb_row_q)
  );

  // The SGL walk holds stage 3 for one step a cycle until its chunk ends or
  // parks. It stalls on a full segment queue itself.
  assign s3_advance = !s3_valid_q || go_park || (s3_sgl ? sgl_done : !out_full);

  // ==========================================================================
  // SGL walk and descriptor lines
  // ==========================================================================

  hn_prp_engine_walk #(
      .NUM_FUNC(NUM_FUNC)
  ) u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (s2_advance && s2_valid_q && s2_row_q.sgl),
      .s2_req_i      (s2_req_q),
      .s2_row_i      (s2_row_q),
      .s2_fenced_i   (s2_fenced_q),
      .s3_valid_i    (s3_valid_q),
      .active_i      (sgl_active),
      .s3_req_i      (s3_q.req),
      .s3_row_i      (s3_q.row),
      .out_full_i    (out_full),
      .credit_block_i(func_short || total_short || func_behind),
      .alloc_hold_i  (dexh_gate && !dexh_head),
      .exh_gate_i    (dexh_gate),
      .seg_valid_o   (sgl_seg_valid),
      .seg_o         (sgl_seg),
      .done_o        (sgl_done),
      .park_o        (sgl_park),
      .kick_o        (sgl_kick),
      .kind_o        (sgl_kind),
      .wait_o        (sgl_wait),
      .alloc_o       (dline_alloc),
      .wb_o          (sgl_wb),
      .wb_row_o      (sgl_wb_row),
      .other_reads_i (prp_reads),
      .reads_o       (desc_reads),
      .ctx_take_i    (ctx_take),
      .ctx_tag_i     (ctx_i.tag),
      .func_fence_i  (func_fence_i),
      .pend_o        (dline_pend),
      .event_o       (dline_event),
      .end_a_valid_o (dend_a_valid),
      .end_a_func_o  (dend_a_func),
      .end_b_valid_o (dend_b_valid),
      .end_b_func_o  (dend_b_func),
      .ar_o          (desc_ar),
      .ar_valid_o    (desc_ar_valid),
      .ar_pend_o     (desc_ar_pend),
      .ar_grant_i    (desc_ar_grant),
      .ar_ready_i    (ar_ready_i),
      .r_i           (r_i),
      .r_valid_i     (desc_r_valid),
      .busy_o        (desc_busy)
  );

  // ==========================================================================
  // List read port and read credits
  // ==========================================================================

  logic seg_fire;

  assign seg_fire = seg_valid_o && seg_ready_i;

  hn_prp_engine_port #(
      .NUM_FUNC(NUM_FUNC)
  ) u_port (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .prp_ar_i         (prp_ar),
      .prp_ar_valid_i   (prp_ar_valid),
      .prp_ar_pend_i    (prp_ar_pend),
      .prp_ar_grant_o   (prp_ar_grant),
      .desc_ar_i        (desc_ar),
      .desc_ar_valid_i  (desc_ar_valid),
      .desc_ar_pend_i   (desc_ar_pend),
      .desc_ar_grant_o  (desc_ar_grant),
      .ar_o             (ar_o),
      .ar_valid_o       (ar_valid_o),
      .ar_ready_i       (ar_ready_i),
      .r_i              (r_i),
      .r_valid_i        (r_valid_i),
      .r_ready_o        (r_ready_o),
      .prp_r_valid_o    (prp_r_valid),
      .desc_r_valid_o   (desc_r_valid),
      .s3_func_i        (s3_q.row.func),
      .s3_need_i        (s3_need),
      .s3_hold_i        (s3_hold),
      .s3_hold_func_i   (s3_hold_func),
      .func_short_o     (func_short),
      .total_short_o    (total_short),
      .push_reads_i     (push_reads),
      .rd_credit_i      (rd_credit_i),
      .rd_credit_func_i (rd_credit_func_i),
      .read_limit_i     (cfg_read_func_limit_i),
      .func_fence_i     (func_fence_i),
      .credit_vec_o     (credit_vec),
      .reads_any_o      (credit_wait),
      .reads_due_o      (reads_due),
      .limit_one_o      (limit_one),
      .seg_i            (seg_o),
      .seg_fire_i       (seg_fire),
      .room_free_o      (room_free_o),
      .room_free_func_o (room_free_func_o),
      .room_free_stray_o(room_free_stray_o),
      .busy_o           (port_busy)
  );

  // Ends of list reads of every kind, for chunks waiting at the read bound
  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      read_end_vec[f] = (end_a_valid && (end_a_func == func_t'(f)))
                      || (end_b_valid && (end_b_func == func_t'(f)))
                      || (dend_a_valid && (dend_a_func == func_t'(f)))
                      || (dend_b_valid && (dend_b_func == func_t'(f)));
    end
  end

  // ==========================================================================
  // Park slots
  // ==========================================================================

  logic park_new;
  logic park_again;
  logic park_release;

  assign park_kick = s3_sgl ? sgl_kick : (line_bound || line_exhaust || credit_park);
  assign park_wait = s3_sgl ? {sgl_wait, NUM_LINES'(0)} : {NUM_DLINES'(0), wait_mask};

  // A chunk short of read slots of all functions alone, or of the slots
  // kept for the head of the order, waits in that order for a credit of any
  // function. It is then the first waiter of its own function.
  always_comb begin
    if (s3_sgl) begin
      park_kind = sgl_kind;
    end else if (line_exhaust) begin
      park_kind = KICK_EXH;
    end else if (line_bound) begin
      park_kind = KICK_BOUND;
    end else begin
      park_kind = KICK_CREDIT;
    end
    if ((park_kind == KICK_CREDIT) && !func_short && !func_behind) begin
      park_kind = KICK_TOTAL;
    end
  end

  assign park_new     = s3_valid_q && go_park && !s3_q.req.replay;
  assign park_again   = s3_valid_q && go_park && s3_q.req.replay;
  assign park_release = s3_valid_q && go_emit && (s3_sgl || !out_full) && s3_q.req.replay;

  hn_prp_engine_park #(
      .NUM_FUNC (NUM_FUNC),
      .NUM_LINES(NUM_WAIT),
      .NUM_PARK (NUM_PARK),
      .NUM_HELD (NUM_HELD),
      .REQ_W    ($bits(req_t))
  ) u_park (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .line_pend_i   ({dline_pend, line_pend}),
      .held_valid_i  (busy_valid),
      .held_tag_i    (busy_tag),
      .replay_valid_o(replay_valid),
      .replay_slot_o (replay_slot),
      .replay_req_o  (replay_req),
      .replay_take_i (replay_take),
      .free_count_o  (park_free),
      .s3_tag_i      (s3_q.req.xfer.tag),
      .s3_replay_i   (s3_q.req.replay),
      .s3_slot_i     (s3_q.req.park),
      .older_parked_o(older_parked),
      .park_new_i    (park_new),
      .park_req_i    (park_req),
      .park_wait_i   (park_wait),
      .repark_i      (park_again),
      .release_i     (park_release),
      .line_event_i  (line_event),
      .dline_event_i (dline_event),
      .s3_func_i     (s3_q.row.func),
      .read_end_i    (read_end_vec),
      .credit_i      (credit_vec),
      .credit_any_i  (rd_credit_i),
      .reads_due_i   (reads_due),
      .reads_any_i   (credit_wait),
      .park_kick_i   (park_kick),
      .park_kind_i   (park_kind),
      .park_exh_i    (!s3_sgl && line_exhaust),
      .park_dexh_i   (s3_sgl && sgl_kick && (sgl_kind == KICK_DEXH)),
      .alloc_i       (!s3_sgl && line_alloc),
      .dalloc_i      (s3_sgl && dline_alloc),
      .park_need_i   (s3_need),
      .head_push_i   (s3_valid_q && order_head && (push_reads != '0)),
      .park_half_i   (s3_valid_q && half_go),
      .func_short_i  (func_short),
      .reads_push_i  (s3_valid_q && (push_reads != '0)),
      .read_limit_i  (cfg_read_func_limit_i),
      .func_behind_o (func_behind_any),
      .exh_gate_o    (exh_gate),
      .exh_none_o    (exh_none),
      .exh_oldest_o  (exh_oldest),
      .exh_head_o    (exh_head),
      .dexh_gate_o   (dexh_gate),
      .dexh_head_o   (dexh_head),
      .order_valid_o (order_valid),
      .order_slot_o  (order_slot),
      .order_func_o  (order_func),
      .order_need_o  (order_need),
      .ctx_take_i    (ctx_take),
      .ctx_tag_i     (ctx_i.tag),
      .empty_o       (park_empty)
  );

  // ==========================================================================
  // Start and segment queues
  // ==========================================================================

  logic out_busy;

  assign out_push = s3_sgl ? (s3_valid_q && sgl_seg_valid) : (s3_valid_q && (go_emit || half_ok) && !out_full);

  hn_prp_engine_out #(
      .SEQ_W(SEQ_W)
  ) u_out (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_push_i       (s1_push_start),
      .start_tag_i        (s1_tag),
      .start_seq_o        (start_seq),
      .start_free_o       (start_free),
      .chunk_start_tag_o  (chunk_start_tag_o),
      .chunk_start_valid_o(chunk_start_valid_o),
      .chunk_start_ready_i(chunk_start_ready_i),
      .rec_push_i         (out_push),
      .rec_seq_i          (rec.seq),
      .rec_seg0_i         (rec.seg0),
      .rec_has1_i         (rec.has1),
      .rec_seg1_i         (rec.seg1),
      .full_o             (out_full),
      .seg_o              (seg_o),
      .seg_valid_o        (seg_valid_o),
      .seg_ready_i        (seg_ready_i),
      .busy_o             (out_busy)
  );

  // ==========================================================================
  // Idle
  // ==========================================================================
  // Idle when no request is in the pipeline or parked, no list read is
  // pending or queued, no chunk_start or segment waits to leave, no room
  // strobe is pending and every passed read segment has returned its
  // credit. A credit strobe is masked while the clock is stopped, so the
  // engine must stay awake while it still expects one.

  assign idle_o = !s1_valid && !s2_valid_q && !s3_valid_q && !wb_valid_q && park_empty
                && !out_busy && !lines_busy && !desc_busy && !port_busy && !credit_wait;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // One tag at most in stages 1 to 3 and the write-back register
  logic tag_twice;

  always_comb begin
    tag_twice = 1'b0;
    for (int i = 0; i < NUM_HELD; i++) begin
      for (int j = i + 1; j < NUM_HELD; j++) begin
        if (busy_valid[i] && busy_valid[j] && (busy_tag[i] == busy_tag[j])) begin
          tag_twice = 1'b1;
        end
      end
    end
  end

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_tag_once, !tag_twice)
  `HN_ASSERT(a_wait_parks, (s3_valid_q && (line_bound || line_exhaust)) |-> go_park)

  // Some parked chunk is offered whenever no list read is pending or queued,
  // no read segment waits for its credit and the pipeline is empty
  logic park_stuck;

  assign park_stuck = !park_empty && !lines_busy && !desc_busy && !s1_valid && !s2_valid_q
                    && !s3_valid_q && !wb_valid_q && !replay_valid && !credit_wait;

  `HN_ASSERT(a_park_progress, park_stuck |=> !park_stuck)
  `HN_COVER(c_line_bound, s3_valid_q && line_bound)
  `HN_COVER(c_line_exhaust, s3_valid_q && line_exhaust)
  `HN_COVER(c_park_twelve, park_free <= PARK_FREE_W'(NUM_PARK - 12))
  `HN_COVER(c_park_twenty, park_free <= PARK_FREE_W'(NUM_PARK - 20))
  `HN_ASSERT_HANDSHAKE(a_start_hs, chunk_start_valid_o, chunk_start_ready_i, chunk_start_tag_o)
  `HN_ASSERT_HANDSHAKE(a_seg_hs, seg_valid_o, seg_ready_i, seg_o)
  `HN_ASSERT(
      a_seg_len,
      seg_valid_o |-> ((seg_o.len != '0) && (seg_o.len <= 10'd512) && (seg_o.len[1:0] == 2'b0) && (seg_o.buf_off[1:0] == 2'b0)))
  `HN_ASSERT(a_seg_dword, (seg_valid_o && (seg_o.skip == CHUNK_OK)) |-> (seg_o.haddr[1:0] == 2'b0))
  `HN_ASSERT(a_seg_in_page,
             seg_valid_o |-> ((13'(seg_o.haddr[11:0]) + 13'(seg_o.len)) <= 13'(PAGE_BYTES)))
  `HN_ASSERT_KNOWN(a_seg_valid_known, seg_valid_o)
  `HN_ASSERT_KNOWN(a_start_valid_known, chunk_start_valid_o)
  `HN_COVER(c_park, park_new)
  `HN_COVER(c_prefetch, prefetch)
  `HN_COVER(c_link_line, link_go)
  `HN_ASSERT(a_link_parks, link_go |-> (go_park && !line_bound && !line_exhaust && (wait_mask == '0)))
  `HN_COVER(c_walk_adv, wb_valid_q)
  `HN_COVER(c_failed_skip, out_push && s3_q.req.failed)
  `HN_COVER(c_sgl_chunk, out_push && s3_sgl && rec.seg0.last)
  `HN_COVER(c_sgl_multi, out_push && s3_sgl && !rec.seg0.first)
  `HN_COVER(c_sgl_bucket, out_push && s3_sgl && rec.seg0.bucket)
  `HN_COVER(c_prp_credit_park, park_new && credit_park)
  `HN_COVER(c_prp_half, s3_valid_q && half_go)
  `HN_COVER(c_prp_half_end, park_release && s3_q.req.half)
  `HN_ASSERT(a_half_split, (s3_valid_q && s3_q.req.half) |-> (!s3_sgl && s3_q.split))

  // Every accepted chunk passes exactly one last segment, and every
  // back-end chunk frees exactly one place
  localparam int unsigned OPEN_W = 8;

  logic [OPEN_W-1:0] open_chunks_q;
  logic [OPEN_W-1:0] open_places_q;
  logic              be_fire;
  logic              last_push;

  assign be_fire   = be_xfer_valid_i && be_xfer_ready_o;
  assign last_push = out_push && (rec.has1 ? rec.seg1.last : rec.seg0.last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_chunks_q <= '0;
      open_places_q <= '0;
    end else begin
      open_chunks_q <= open_chunks_q + OPEN_W'(be_fire) + OPEN_W'(s1_push_start) - OPEN_W'(last_push);
      open_places_q <= open_places_q + OPEN_W'(be_fire) - OPEN_W'(room_free_o);
    end
  end

  `HN_ASSERT(a_last_per_chunk, !(last_push && (open_chunks_q == '0) && !be_fire && !s1_push_start))
  `HN_ASSERT(a_room_per_request, !(room_free_o && (open_places_q == '0) && !be_fire))
  `HN_ASSERT(a_idle_closed, idle_o |-> ((open_chunks_q == '0) && (open_places_q == '0)))
  `HN_ASSERT(a_bucket_no_dma, (seg_valid_o && seg_o.bucket) |-> ((seg_o.dir == DIR_TO_HOST) && (seg_o.haddr == '0)))
  /* verilator lint_on SYNCASYNCNET */

endmodule
