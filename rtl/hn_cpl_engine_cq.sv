// ============================================================================
// hn_cpl_engine_cq.sv : CQ pointers, wait lists and CQE build
// ============================================================================

`include "hn_assert.svh"

module hn_cpl_engine_cq
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64,
    parameter int unsigned NUM_VQ   = 514,
    parameter int unsigned NUM_TAGS = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_FUNC-1:0] func_fence_i,

    // Row RAM clear after reset
    input logic  init_we_i,
    input slot_t init_addr_i,

    // CQ state read at admission and taken in P1
    input  logic  p0_take_i,
    input  slot_t p0_cq_i,
    input  slot_t ops_cq_i,
    input  logic  p1_valid_i,
    input  slot_t p1_cq_i,
    output logic  ops_snap_valid_o,
    output tag_t  ops_snap_tag_o,

    // SQ deletion taken at admission
    input  logic  rot_begin_i,
    input  slot_t rot_cq_i,
    output logic  rot_busy_o,

    // Operation in P2
    input logic      p2_valid_i,
    input cpl_pipe_t p2_i,
    input qptr_t     p2_qsize_i,
    input qptr_t     p2_chead_i,
    input cpl_park_t  p2_park_i,
    input logic       p2_keep_i,
    input cpl_epoch_t p2_epoch_i,
    input logic       p2_sq_gone_i,
    output cq_gen_t   p2_gen_o,

    // Actions of P2
    output logic                  do_post_o,
    output tag_t                  post_tag_o,
    output func_t                 post_func_o,
    output qid_t                  post_sqid_o,
    output qptr_t                 post_tail_o,
    output logic                  post_admin_o,
    output logic      [CQE_W-1:0] cqe_o,
    output logic                  do_free_o,
    output tag_t                  free_tag_o,
    output logic                  do_ops_o,
    output cpl_op_e               ops_op_o,
    output logic                  do_clear_o,
    output logic                  do_delete_sq_o,
    output logic                  park_we_o,
    output tag_t                  park_wtag_o,
    output cpl_park_t             park_wdata_o,
    output logic                  p3_busy_o,

    // Fence walk lookup
    input  slot_t                walk_cq_i,
    input  logic  [NUM_FUNC-1:0] walk_mask_i,
    input  logic  [NUM_FUNC-1:0] walk_recap_mask_i,
    output logic                 walk_match_o,
    output logic                 walk_flush_o,

    // Charge changes of P2
    output logic      charge_dec_o,
    output logic      charge_recap_o,
    output logic      charge_create_o,
    output logic      charge_admin_o,
    output func_t     charge_func_o,
    input  park_cnt_t charge_i,

    // Valid CQs, for the wake bits
    output logic [NUM_VQ-1:0] cq_valid_o
);

  localparam int unsigned FIDX_W = $clog2(NUM_FUNC);
  localparam int unsigned SIDX_W = $clog2(NUM_VQ);
  localparam int unsigned TIDX_W = $clog2(NUM_TAGS);

  // ==========================================================================
  // CQ state
  // ==========================================================================
  // The P2 stage alone writes the CQ pointers and the wait lists. The new
  // head of a list after a pop comes from the link RAM one cycle later and is
  // forwarded to P0 and P2 in that cycle.

  logic                     cq_valid_q   [NUM_VQ];  // cleared for every CQ of a function at once
  func_t                    cq_func_q    [NUM_VQ];  // compared for every CQ at a function clear
  logic                     wl_valid_q   [NUM_VQ];  // read for the walk, ops head and P2 in a cycle
  tag_t                     wl_head_q    [NUM_VQ];  // read for two CQs, written at P2 and P3

  logic                     p3_head_we_q;
  slot_t                    p3_cq_q;
  logic                     rot_busy_q;
  logic                     rot_run_q;
  slot_t                    rot_cq_q;
  tag_t                     rot_stop_q;
  tag_t                     link_rdata;

  cpl_cq_row_t              row_rdata;
  cpl_cq_row_t              row_next;
  logic                     row_we;
  cpl_cq_row_t              p1_row;
  cpl_cq_row_t              p2_row_q;
  logic                     fwd_valid_q;
  slot_t                    fwd_cq_q;
  cpl_cq_row_t              fwd_row_q;


  // ==========================================================================
  // P0 snapshot and walk lookup
  // ==========================================================================

  logic        [SIDX_W-1:0] c0;
  logic        [SIDX_W-1:0] co;
  logic        [SIDX_W-1:0] cw;

  assign c0 = p0_cq_i[SIDX_W-1:0];
  // The list head is noted for the operation at the head of the ops queue,
  // whether or not it is admitted, so the parked CQE read does not wait for
  // the admission priority
  assign co = ops_cq_i[SIDX_W-1:0];
  assign ops_snap_valid_o = wl_valid_q[co];
  assign ops_snap_tag_o = (p3_head_we_q && (p3_cq_q == ops_cq_i)) ? link_rdata : wl_head_q[co];

  assign cw = walk_cq_i[SIDX_W-1:0];
  assign walk_flush_o = walk_mask_i[cq_func_q[cw][FIDX_W-1:0]] && wl_valid_q[cw];
  assign walk_match_o = cq_valid_q[cw]
                      && (walk_flush_o || walk_recap_mask_i[cq_func_q[cw][FIDX_W-1:0]]);

  // ==========================================================================
  // P2: pointers, full test, parking and release
  // ==========================================================================

  logic    [SIDX_W-1:0] c2;
  logic                 s_valid;
  logic                 s_fenced;
  logic                 s_wl_valid;
  tag_t                 s_wl_head;
  tag_t                 s_wl_tail;
  qptr_t                s_tail_next;
  logic                 s_phase_next;
  logic                 s_full;

  logic                 do_post;
  logic                 post_parked;
  logic                 do_park;
  logic                 do_pop;
  logic                 do_free;
  tag_t                 free_tag;
  logic                 do_ops;
  cpl_op_e              ops_op;
  logic                 set_rel_pend;
  logic                 clr_rel_pend;
  logic                 set_head;
  logic                 do_create;
  logic                 do_delete_cq;
  logic                 do_delete_sq;
  logic                 do_clear;
  logic                 do_recap;
  logic                 do_append;
  logic                 rot_here;
  logic                 rot_start;
  logic                 rot_end;
  tag_t                 link_wdata;
  logic                 link_we;
  logic                 link_re;

  assign c2           = p2_i.cq[SIDX_W-1:0];
  assign s_valid      = cq_valid_q[c2];
  assign s_fenced     = func_fence_i[cq_func_q[c2][FIDX_W-1:0]];
  assign s_wl_valid   = wl_valid_q[c2];
  assign s_wl_head    = (p3_head_we_q && (p3_cq_q == p2_i.cq)) ? link_rdata : wl_head_q[c2];
  assign s_wl_tail    = p2_row_q.wl_tail;
  assign s_tail_next  = (p2_row_q.tail == p2_qsize_i) ? '0 : p2_row_q.tail + 1'b1;
  assign s_phase_next = (p2_row_q.tail == p2_qsize_i) ? !p2_row_q.phase : p2_row_q.phase;
  assign s_full       = (s_tail_next == p2_row_q.head);
  assign rot_here     = rot_run_q && (rot_cq_q == p2_i.cq);

  always_comb begin
    do_post      = 1'b0;
    post_parked  = 1'b0;
    do_park      = 1'b0;
    do_pop       = 1'b0;
    do_free      = 1'b0;
    free_tag     = p2_i.cpl.tag;
    do_ops       = 1'b0;
    ops_op       = CPL_OP_RELEASE;
    set_rel_pend = 1'b0;
    clr_rel_pend = 1'b0;
    set_head     = 1'b0;
    do_create    = 1'b0;
    do_delete_cq = 1'b0;
    do_delete_sq = 1'b0;
    do_clear     = 1'b0;
    do_recap     = 1'b0;
    do_append    = 1'b0;
    rot_start    = 1'b0;
    rot_end      = 1'b0;

    if (p2_valid_i) begin
      unique case (p2_i.op)
        CPL_OP_CPL: begin
          // A completion that arrives after its SQ's deletion started is dropped
          if (!s_valid || s_fenced || p2_i.cpl.drop || p2_sq_gone_i) begin
            do_free = 1'b1;
          end else if (s_wl_valid || s_full) begin
            do_park = 1'b1;
          end else begin
            do_post = 1'b1;
          end
        end

        CPL_OP_HEAD: begin
          set_head = 1'b1;
          if (s_valid && s_wl_valid && !p2_row_q.rel_pend) begin
            do_ops       = 1'b1;
            ops_op       = CPL_OP_RELEASE;
            set_rel_pend = 1'b1;
          end
        end

        CPL_OP_RELEASE: begin
          free_tag = s_wl_head;
          if (!s_wl_valid) begin
            clr_rel_pend = 1'b1;
          end else if (!s_valid || s_fenced) begin
            do_pop  = 1'b1;
            do_free = 1'b1;
          end else if (rot_here || !p2_i.snap_valid || (p2_i.snap_tag != s_wl_head)) begin
            // The head moved after P0 read its CQE, or a rotation is reordering
            // the list, so wait and read again
            do_ops = 1'b1;
          end else if (!p2_keep_i) begin
            do_pop  = 1'b1;
            do_free = 1'b1;
          end else if (s_full) begin
            clr_rel_pend = 1'b1;
          end else begin
            do_pop      = 1'b1;
            do_post     = 1'b1;
            post_parked = 1'b1;
          end
          if (do_pop) begin
            if (s_wl_head != s_wl_tail) begin
              do_ops = 1'b1;
            end else begin
              clr_rel_pend = 1'b1;
            end
          end
        end

        CPL_OP_FLUSH: begin
          free_tag = s_wl_head;
          if (s_wl_valid) begin
            do_pop  = 1'b1;
            do_free = 1'b1;
            if (s_wl_head != s_wl_tail) begin
              do_ops = 1'b1;
              ops_op = CPL_OP_FLUSH;
            end
          end
        end

        CPL_OP_ROTATE: begin
          free_tag = s_wl_head;
          if (!s_wl_valid || !s_valid || s_fenced) begin
            // A flush takes over the whole list
            rot_end = 1'b1;
          end else if (!p2_i.snap_valid || (p2_i.snap_tag != s_wl_head)) begin
            do_ops = 1'b1;
            ops_op = CPL_OP_ROTATE;
          end else begin
            if (!p2_keep_i) begin
              do_pop  = 1'b1;
              do_free = 1'b1;
            end else if (s_wl_head != s_wl_tail) begin
              do_pop    = 1'b1;
              do_append = 1'b1;
            end
            if ((s_wl_head == rot_stop_q) || (s_wl_head == s_wl_tail)) begin
              rot_end = 1'b1;
            end else begin
              do_ops = 1'b1;
              ops_op = CPL_OP_ROTATE;
            end
          end
        end

        // A new cap in force is applied to the CQ's charge as it stands
        CPL_OP_RECAP: do_recap = s_valid;

        CPL_OP_QEVT: begin
          unique case (p2_i.qevt.op)
            QEVT_CREATE_CQ:  do_create = 1'b1;
            QEVT_DELETE_SQ: begin
              // Rotate the CQ's list once, so parked CQEs of the SQ leave at
              // once and the others keep their order
              do_delete_sq = 1'b1;
              if (s_valid && s_wl_valid && !s_fenced) begin
                rot_start = 1'b1;
                do_ops    = 1'b1;
                ops_op    = CPL_OP_ROTATE;
              end else begin
                rot_end = 1'b1;
              end
            end
            QEVT_DELETE_CQ: begin
              do_delete_cq = 1'b1;
              if (s_wl_valid) begin
                do_ops = 1'b1;
                ops_op = CPL_OP_FLUSH;
              end
            end
            QEVT_CLEAR_FUNC: do_clear = 1'b1;
            default: begin
            end
          endcase
        end

        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // CQ state RAM
  // ==========================================================================
  // The row is read at P0 and written at P2. An operation in P1 takes the
  // row written by P2 in the same cycle, or the one written in the cycle
  // before, which its read missed, before the RAM data. Back-to-back
  // operations on one CQ therefore see each other without a stall.

  logic        [SIDX_W-1:0] row_waddr;
  cpl_cq_row_t              row_wdata;

  assign row_waddr = init_we_i ? init_addr_i[SIDX_W-1:0] : c2;
  assign row_wdata = init_we_i ? '0 : row_next;

  hn_ram_1r1w #(
      .DEPTH(NUM_VQ),
      .WIDTH($bits(cpl_cq_row_t))
  ) u_row_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (p0_take_i),
      .raddr_i(c0),
      .rdata_o(row_rdata),
      .we_i   (row_we || init_we_i),
      .waddr_i(row_waddr),
      .wdata_i(row_wdata)
  );

  always_comb begin
    if (row_we && (p2_i.cq == p1_cq_i)) begin
      p1_row = row_next;
    end else if (fwd_valid_q && (fwd_cq_q == p1_cq_i)) begin
      p1_row = fwd_row_q;
    end else begin
      p1_row = row_rdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_row_q    <= '0;
      fwd_valid_q <= 1'b0;
      fwd_cq_q    <= '0;
      fwd_row_q   <= '0;
    end else begin
      if (p1_valid_i) begin
        p2_row_q <= p1_row;
      end
      fwd_valid_q <= row_we;
      if (row_we) begin
        fwd_cq_q  <= p2_i.cq;
        fwd_row_q <= row_next;
      end
    end
  end

  always_comb begin
    row_next = p2_row_q;
    if (do_post) begin
      row_next.tail  = s_tail_next;
      row_next.phase = s_phase_next;
    end
    if (set_head) begin
      row_next.head = p2_i.head;
    end
    if (do_park) begin
      row_next.wl_tail = p2_i.cpl.tag;
    end
    if (do_append) begin
      row_next.wl_tail = s_wl_head;
    end
    if (set_rel_pend) begin
      row_next.rel_pend = 1'b1;
    end
    if (clr_rel_pend) begin
      row_next.rel_pend = 1'b0;
    end
    if (do_create) begin
      row_next.head     = '0;
      row_next.tail     = '0;
      row_next.phase    = 1'b1;
      row_next.rel_pend = 1'b0;
      row_next.gen      = p2_row_q.gen + 1'b1;
      row_next.admin    = (p2_i.qevt.qid == '0);
    end
  end

  assign row_we = do_post || set_head || do_park || do_append || set_rel_pend || clr_rel_pend
                || do_create;

  // ==========================================================================
  // Charge
  // ==========================================================================
  // A completion that is not parked leaves the charge of its CQ, and so does
  // every CQE that leaves the wait list, unless a rotation links it again.

  assign charge_dec_o    = (p2_valid_i && (p2_i.op == CPL_OP_CPL) && !do_park)
                         || (do_pop && !do_append);
  assign charge_recap_o = do_recap;
  assign charge_create_o = do_create;
  assign charge_admin_o = (p2_i.qevt.qid == '0);
  assign charge_func_o = do_create ? p2_i.qevt.func : cq_func_q[c2];

  always_comb begin
    for (int c = 0; c < NUM_VQ; c++) begin
      cq_valid_o[c] = cq_valid_q[c];
    end
  end

  // Park entry and link writes
  assign park_we_o = do_park;
  assign park_wtag_o = p2_i.cpl.tag;
  assign park_wdata_o = '{
          func: p2_i.cpl.func,
          sq_slot: p2_i.cpl.sq_slot,
          sqid: p2_i.cpl.sqid,
          cid: p2_i.cpl.cid,
          status: p2_i.cpl.status,
          dw0: p2_i.cpl.dw0,
          sq_head: p2_chead_i,
          epoch: p2_epoch_i
      };
  assign link_we = (do_park && s_wl_valid) || do_append;
  assign link_re = do_pop;
  assign link_wdata = do_append ? s_wl_head : p2_i.cpl.tag;

  // Slot and epoch of a parked CQE are checked in P1, and the walk slot is
  // narrower than a slot in the small build
  logic unused_bits;

  assign unused_bits = ^{p2_park_i.sq_slot, p2_park_i.epoch, walk_cq_i, p0_cq_i, init_addr_i};

  hn_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(TAG_W)
  ) u_link_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (link_re),
      .raddr_i(s_wl_head[TIDX_W-1:0]),
      .rdata_o(link_rdata),
      .we_i   (link_we),
      .waddr_i(s_wl_tail[TIDX_W-1:0]),
      .wdata_i(link_wdata)
  );

  // ==========================================================================
  // CQE build
  // ==========================================================================


  always_comb begin
    qid_t           sqid;
    qptr_t          sq_head;
    cid_t           cid;
    status_t        status;
    logic    [31:0] dw0;
    if (post_parked) begin
      sqid        = p2_park_i.sqid;
      sq_head     = p2_park_i.sq_head;
      cid         = p2_park_i.cid;
      status      = p2_park_i.status;
      dw0         = p2_park_i.dw0;
      post_tag_o  = s_wl_head;
      post_func_o = p2_park_i.func;
    end else begin
      sqid        = p2_i.cpl.sqid;
      sq_head     = p2_chead_i;
      cid         = p2_i.cpl.cid;
      status      = p2_i.cpl.status;
      dw0         = p2_i.cpl.dw0;
      post_tag_o  = p2_i.cpl.tag;
      post_func_o = p2_i.cpl.func;
    end
    post_sqid_o = sqid;
    cqe_o = {status, p2_row_q.phase, cid, 16'(sqid), 16'(sq_head), 32'h0, dw0};
  end

  // ==========================================================================
  // State update
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_VQ; c++) begin
        cq_valid_q[c] <= 1'b0;
        cq_func_q[c]  <= '0;
        wl_valid_q[c] <= 1'b0;
        wl_head_q[c]  <= '0;
      end
      p3_head_we_q <= 1'b0;
      p3_cq_q      <= '0;
      rot_busy_q   <= 1'b0;
      rot_run_q    <= 1'b0;
      rot_cq_q     <= '0;
      rot_stop_q   <= '0;
    end else begin
      // Rotation after an SQ deletion
      if (rot_begin_i) begin
        rot_busy_q <= 1'b1;
        rot_cq_q   <= rot_cq_i;
      end
      if (rot_start) begin
        rot_run_q  <= 1'b1;
        rot_stop_q <= s_wl_tail;
      end
      if (rot_end) begin
        rot_busy_q <= 1'b0;
        rot_run_q  <= 1'b0;
      end

      // New list head from the link RAM
      p3_head_we_q <= do_pop && (s_wl_head != s_wl_tail);
      p3_cq_q      <= p2_i.cq;
      if (p3_head_we_q) begin
        wl_head_q[p3_cq_q[SIDX_W-1:0]] <= link_rdata;
      end

      if (do_park) begin
        wl_valid_q[c2] <= 1'b1;
        if (!s_wl_valid) begin
          wl_head_q[c2] <= p2_i.cpl.tag;
        end
      end
      if (do_pop && (s_wl_head == s_wl_tail)) begin
        wl_valid_q[c2] <= 1'b0;
      end

      // Context events
      if (do_create) begin
        cq_valid_q[c2] <= 1'b1;
        cq_func_q[c2]  <= p2_i.qevt.func;
        wl_valid_q[c2] <= 1'b0;
      end
      if (do_delete_cq) begin
        cq_valid_q[c2] <= 1'b0;
      end
      if (do_clear) begin
        for (int c = 0; c < NUM_VQ; c++) begin
          if (cq_func_q[c] == p2_i.qevt.func) begin
            cq_valid_q[c] <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign do_post_o      = do_post;
  assign post_tail_o    = p2_row_q.tail;
  assign post_admin_o   = p2_row_q.admin;
  assign p2_gen_o       = p2_row_q.gen;
  assign do_free_o      = do_free;
  assign free_tag_o     = free_tag;
  assign do_ops_o       = do_ops;
  assign ops_op_o       = ops_op;
  assign do_clear_o     = do_clear;
  assign do_delete_sq_o = do_delete_sq;
  assign p3_busy_o      = p3_head_we_q;
  assign rot_busy_o     = rot_busy_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  // A function is cleared only after its reset freed every parked tag
  logic clear_lists_busy;

  always_comb begin
    clear_lists_busy = 1'b0;
    for (int c = 0; c < NUM_VQ; c++) begin
      if (wl_valid_q[c] && (cq_func_q[c] == p2_i.qevt.func)) begin
        clear_lists_busy = 1'b1;
      end
    end
  end

  `HN_ASSERT(a_one_action, $onehot0({do_post, do_park, do_free && !do_pop}))
  `HN_ASSERT(a_pop_has_entry, do_pop |-> s_wl_valid)
  `HN_ASSERT(a_park_order, (do_park && !s_full) |-> (p2_row_q.rel_pend || s_fenced))
  `HN_ASSERT(a_post_credit, do_post |-> p2_i.cred_job)
  `HN_ASSERT(a_free_credit, do_free |-> p2_i.cred_free)
  `HN_ASSERT(a_ops_credit, do_ops |-> p2_i.cred_ops)
  `HN_ASSERT(a_clear_lists_empty, do_clear |-> !clear_lists_busy)
  `HN_ASSERT(a_rotate_alone, rot_here |-> !do_park && !(do_post && post_parked))
  `HN_ASSERT(a_rotate_credit, do_append |-> p2_i.cred_ops)
  `HN_ASSERT(a_rotate_one, rot_begin_i |-> !rot_busy_q)
  `HN_COVER(c_rotate_free, (p2_i.op == CPL_OP_ROTATE) && do_free)
  `HN_COVER(c_rotate_keep, do_append)
  `HN_COVER(c_park, do_park)
  `HN_COVER(c_release, post_parked)


`ifndef SYNTHESIS
  // Shadow of the wait lists: which tags are parked and how many per CQ
  logic        shadow_parked_q   [NUM_TAGS];
  int unsigned shadow_count_q    [  NUM_VQ];
  int unsigned shadow_rot_left_q;
  logic        rot_last;

  assign rot_last = (p2_i.op == CPL_OP_ROTATE) && rot_end && s_wl_valid && s_valid && !s_fenced;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        shadow_parked_q[t] <= 1'b0;
      end
      for (int c = 0; c < NUM_VQ; c++) begin
        shadow_count_q[c] <= 0;
      end
      shadow_rot_left_q <= 0;
    end else begin
      if (do_park) begin
        shadow_parked_q[p2_i.cpl.tag[TIDX_W-1:0]] <= 1'b1;
      end
      if (do_pop && !do_append) begin
        shadow_parked_q[s_wl_head[TIDX_W-1:0]] <= 1'b0;
      end
      if (do_park) begin
        shadow_count_q[c2] <= shadow_count_q[c2] + 1;
      end else if (do_pop && !do_append) begin
        shadow_count_q[c2] <= shadow_count_q[c2] - 1;
      end
      if (rot_start) begin
        shadow_rot_left_q <= shadow_count_q[c2];
      end else if ((p2_i.op == CPL_OP_ROTATE) && (do_pop || rot_last)) begin
        shadow_rot_left_q <= shadow_rot_left_q - 1;
      end
    end
  end

  // Generation and admin mark of each CQ, to check the row forwarding
  cq_gen_t shadow_gen_q  [NUM_VQ];
  logic    shadow_admin_q[NUM_VQ];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_VQ; c++) begin
        shadow_gen_q[c]   <= '0;
        shadow_admin_q[c] <= 1'b0;
      end
    end else if (do_create) begin
      shadow_gen_q[c2]   <= shadow_gen_q[c2] + 1'b1;
      shadow_admin_q[c2] <= (p2_i.qevt.qid == '0);
    end
  end

  `HN_ASSERT(a_row_fwd_gen, (p2_valid_i && (32'(c2) < NUM_VQ))
                            |-> ((p2_row_q.gen == shadow_gen_q[c2])
                                 && (p2_row_q.admin == shadow_admin_q[c2])))

  // No tag is parked twice or freed twice, and lists match their counts
  `HN_ASSERT(a_park_once, do_park |-> !shadow_parked_q[p2_i.cpl.tag[TIDX_W-1:0]])
  `HN_ASSERT(a_pop_parked, do_pop |-> shadow_parked_q[s_wl_head[TIDX_W-1:0]])
  `HN_ASSERT(a_free_not_parked, (do_free && !do_pop) |-> !shadow_parked_q[p2_i.cpl.tag[TIDX_W-1:0]])
  `HN_ASSERT(a_wait_count, p2_valid_i |-> (wl_valid_q[c2] == (shadow_count_q[c2] != 0)))
  // Parked CQEs are part of the charge
  `HN_ASSERT(a_park_charged, (p2_valid_i && s_valid) |-> (shadow_count_q[c2] <= 32'(charge_i)))
  `HN_ASSERT(
      a_single_entry,
      (p2_valid_i && wl_valid_q[c2] && (shadow_count_q[c2] == 1)) |-> (s_wl_head == s_wl_tail))

  // A rotation visits exactly the entries present when it started, in order
  `HN_ASSERT(
      a_rotate_left,
      ((p2_i.op == CPL_OP_ROTATE) && p2_valid_i && (do_pop || rot_last)) |-> (shadow_rot_left_q != 0))
  `HN_ASSERT(a_rotate_order, (p2_valid_i && rot_last) |-> (shadow_rot_left_q == 1))
  `HN_ASSERT(a_rotate_stop, (p2_valid_i && rot_last) |-> (s_wl_head == rot_stop_q))

  // SQ slot and CQ of each parked CQE, and whether its SQ slot was deleted
  // after it was parked
  slot_t shadow_sq_q    [NUM_TAGS];
  slot_t shadow_cq_q    [NUM_TAGS];
  logic  shadow_stale_q [NUM_TAGS];
  slot_t shadow_delete_q;
  logic  stale_parked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        shadow_sq_q[t]    <= '0;
        shadow_cq_q[t]    <= '0;
        shadow_stale_q[t] <= 1'b0;
      end
      shadow_delete_q <= '0;
    end else begin
      if (do_park) begin
        shadow_sq_q[p2_i.cpl.tag[TIDX_W-1:0]]    <= p2_i.cpl.sq_slot;
        shadow_cq_q[p2_i.cpl.tag[TIDX_W-1:0]]    <= p2_i.cq;
        shadow_stale_q[p2_i.cpl.tag[TIDX_W-1:0]] <= 1'b0;
      end
      if (do_delete_sq) begin
        shadow_delete_q <= p2_i.qevt.slot;
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (shadow_sq_q[t] == p2_i.qevt.slot) begin
            shadow_stale_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  // Stale CQEs may stay only while their own deletion rotates the list, or
  // on a CQ that is deleted or fenced, whose flush frees them. The epoch is
  // then never the only guard, whatever the count of deletions.
  always_comb begin
    stale_parked = 1'b0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (shadow_parked_q[t] && shadow_stale_q[t]
          && !(rot_busy_q && (shadow_sq_q[t] == shadow_delete_q))
          && cq_valid_q[shadow_cq_q[t][SIDX_W-1:0]]
          && !func_fence_i[cq_func_q[shadow_cq_q[t][SIDX_W-1:0]][FIDX_W-1:0]]) begin
        stale_parked = 1'b1;
      end
    end
  end

  `HN_ASSERT(a_no_stale_parked, !stale_parked)
  `HN_ASSERT(a_no_stale_post, (do_post && post_parked) |-> !shadow_stale_q[s_wl_head[TIDX_W-1:0]])
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
