// ============================================================================
// hn_cpl_engine.sv : CQE build, CQ pointers, parking and coalescing
// ============================================================================

`include "hn_assert.svh"

module hn_cpl_engine
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64,
    parameter int unsigned NUM_VQ   = 514,
    parameter int unsigned NUM_VI   = 514,
    parameter int unsigned NUM_TAGS = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    // Completions from the tracker
    input  cpl_req_t cpl_i,
    input  logic     cpl_valid_i,
    output logic     cpl_ready_o,

    // Context changes and CQ head updates
    input  qevt_t                       qevt_i,
    input  logic                        qevt_valid_i,
    output logic                        qevt_ready_o,
    input  cq_head_evt_t                cq_head_i,
    input  logic                        cq_head_valid_i,
    output logic                        cq_head_ready_o,
    input  logic         [NUM_FUNC-1:0] func_fence_i,

    // Consumed SQ head, combinational read in the fetch unit
    output slot_t chead_rd_slot_o,
    input  qptr_t chead_rd_i,

    // CQE writes
    output axi_a_t aw_o,
    output logic   aw_valid_o,
    input  logic   aw_ready_i,
    output axi_w_t w_o,
    output logic   w_valid_o,
    input  logic   w_ready_i,
    input  axi_b_t b_i,
    input  logic   b_valid_i,
    output logic   b_ready_o,

    // Tags and vectors
    output tag_t     tag_free_o,
    output logic     tag_free_valid_o,
    input  logic     tag_free_ready_i,
    output vec_evt_t vec_o,
    output logic     vec_valid_o,
    input  logic     vec_ready_i,

    // Coalescing settings
    input  coal_cfg_t     coal_cfg_i,
    input  logic          coal_cfg_valid_i,
    output logic          coal_cfg_ready_o,
    input  coal_vec_cfg_t coal_vec_cfg_i,
    input  logic          coal_vec_cfg_valid_i,
    output logic          coal_vec_cfg_ready_o,

    // CQE write errors
    output logic    fatal_valid_o,
    output func_t   fatal_func_o,
    output fw_evt_t evt_o,
    output logic    evt_valid_o,
    input  logic    evt_ready_i,

    output logic idle_o
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned FIDX_W = $clog2(NUM_FUNC);
  localparam int unsigned SIDX_W = $clog2(NUM_VQ);
  localparam int unsigned TIDX_W = $clog2(NUM_TAGS);
  localparam int unsigned EPOCH_W = 4;
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned FREE_DEPTH = 4;
  localparam int unsigned OPS_DEPTH = 4;
  localparam int unsigned CRED_W = 3;

  typedef enum logic [2:0] {
    OP_CPL     = 3'd0,
    OP_HEAD    = 3'd1,
    OP_RELEASE = 3'd2,
    OP_FLUSH   = 3'd3,
    OP_QEVT    = 3'd4,
    OP_ROTATE  = 3'd5
  } op_e;

  typedef struct packed {
    op_e                op;
    slot_t              cq;
    cpl_req_t           cpl;
    qptr_t              head;
    qevt_t              qevt;
    logic [EPOCH_W-1:0] epoch;
    logic               snap_valid;
    tag_t               snap_tag;
    logic               cred_job;
    logic               cred_free;
    logic               cred_ops;
  } pipe_t;

  typedef struct packed {
    hpage_t base;
    qptr_t  qsize;
    slot_t  vi;
    logic   ien;
  } cfg_t;

  typedef struct packed {
    func_t              func;
    slot_t              sq_slot;
    qid_t               sqid;
    cid_t               cid;
    status_t            status;
    logic [31:0]        dw0;
    qptr_t              sq_head;
    logic [EPOCH_W-1:0] epoch;
  } park_t;

  typedef struct packed {
    op_e   op;
    slot_t cq;
  } ops_t;

  // ==========================================================================
  // CQ and SQ state
  // ==========================================================================
  // The P2 stage alone writes the CQ pointers and the wait lists, so two
  // back-to-back operations on one CQ see each other without a stall. The
  // new head of a list after a pop comes from the link RAM one cycle later
  // and is forwarded to P0 and P2 in that cycle.

  logic                cq_valid_q    [NUM_VQ];
  func_t               cq_func_q     [NUM_VQ];
  logic                cq_admin_q    [NUM_VQ];
  qptr_t               head_q        [NUM_VQ];
  qptr_t               tail_q        [NUM_VQ];
  logic                phase_q       [NUM_VQ];
  logic                wl_valid_q    [NUM_VQ];
  tag_t                wl_head_q     [NUM_VQ];
  tag_t                wl_tail_q     [NUM_VQ];
  logic                rel_pend_q    [NUM_VQ];
  slot_t               sq_cq_q       [NUM_VQ];
  logic  [EPOCH_W-1:0] sq_epoch_q    [NUM_VQ];

  pipe_t               p1_q;
  logic                p1_valid_q;
  pipe_t               p2_q;
  logic                p2_valid_q;
  cfg_t                p2_cfg_q;
  qptr_t               p2_chead_q;
  park_t               p2_park_q;
  logic                p2_keep_q;
  logic                p3_head_we_q;
  slot_t               p3_cq_q;
  logic                rot_busy_q;
  logic                rot_run_q;
  slot_t               rot_cq_q;
  tag_t                rot_stop_q;

  tag_t                link_rdata;

  // ==========================================================================
  // P0: admission
  // ==========================================================================
  // Every operation reserves, on entry, a place in each queue it may write,
  // so the stages after P0 never stall. A release or flush chain keeps the
  // ops queue place it was started with until it ends.

  logic  [ CRED_W-1:0] job_cred_q;
  logic  [ CRED_W-1:0] free_cred_q;
  logic  [ CRED_W-1:0] ops_cred_q;
  logic                job_ok;
  logic                free_ok;
  logic                ops_ok;

  ops_t                ops_head;
  logic                ops_empty;
  logic                ops_need_ok;
  logic                take_qevt;
  logic                take_ops;
  logic                take_head;
  logic                take_cpl;
  logic                take_walk;
  logic                take_any;
  logic                walk_want;
  slot_t               walk_cq;

  pipe_t               p0;
  logic  [ SIDX_W-1:0] p0_cq;
  tag_t                p0_snap_tag;
  logic                p0_snap_valid;

  assign job_ok = (job_cred_q != '0);
  assign free_ok = (free_cred_q != '0);
  assign ops_ok = (ops_cred_q != '0);

  assign ops_need_ok = (ops_head.op == OP_RELEASE) ? (job_ok && free_ok) : free_ok;

  // An SQ deletion holds context events and completions until its rotation ends
  assign qevt_ready_o = ops_ok && !rot_busy_q;
  assign take_qevt = qevt_valid_i;
  assign take_ops = !take_qevt && !ops_empty && ops_need_ok;
  assign cq_head_ready_o = !take_qevt && !take_ops && ops_ok;
  assign take_head = cq_head_valid_i && cq_head_ready_o;
  assign cpl_ready_o     = !take_qevt && !take_ops && !cq_head_valid_i && !rot_busy_q
                         && job_ok && free_ok;
  assign take_cpl = cpl_valid_i && cpl_ready_o;
  assign take_walk       = walk_want && !take_qevt && !take_ops && !cq_head_valid_i
                         && !cpl_valid_i && free_ok && ops_ok;
  assign take_any = take_qevt || take_ops || take_head || take_cpl || take_walk;

  always_comb begin
    p0      = '0;
    p0.qevt = qevt_i;
    p0.cpl  = cpl_i;
    p0.head = cq_head_i.head;
    if (take_qevt) begin
      p0.op       = OP_QEVT;
      p0.cq       = qevt_i.slot;
      p0.cred_ops = 1'b1;
      if (qevt_i.op == QEVT_DELETE_SQ) begin
        p0.cq = sq_cq_q[qevt_i.slot[SIDX_W-1:0]];
      end
    end else if (take_ops) begin
      p0.op        = ops_head.op;
      p0.cq        = ops_head.cq;
      p0.cred_job  = (ops_head.op == OP_RELEASE);
      p0.cred_free = 1'b1;
      p0.cred_ops  = 1'b1;
    end else if (take_head) begin
      p0.op       = OP_HEAD;
      p0.cq       = cq_head_i.slot;
      p0.cred_ops = 1'b1;
    end else if (take_cpl) begin
      p0.op        = OP_CPL;
      p0.cq        = sq_cq_q[cpl_i.sq_slot[SIDX_W-1:0]];
      p0.epoch     = sq_epoch_q[cpl_i.sq_slot[SIDX_W-1:0]];
      p0.cred_job  = 1'b1;
      p0.cred_free = 1'b1;
    end else begin
      p0.op        = OP_FLUSH;
      p0.cq        = walk_cq;
      p0.cred_free = 1'b1;
      p0.cred_ops  = 1'b1;
    end
    p0.snap_valid = p0_snap_valid;
    p0.snap_tag   = p0_snap_tag;
  end

  assign p0_cq         = p0.cq[SIDX_W-1:0];
  assign p0_snap_valid = wl_valid_q[p0_cq];
  assign p0_snap_tag   = (p3_head_we_q && (p3_cq_q == p0.cq)) ? link_rdata : wl_head_q[p0_cq];

  // ==========================================================================
  // Configuration and parked CQE RAMs
  // ==========================================================================

  cfg_t  cfg_wdata;
  cfg_t  cfg_rdata;
  logic  cfg_we;
  park_t park_wdata;
  park_t park_rdata;
  logic  park_we;
  tag_t  park_wtag;
  logic  park_re;

  assign cfg_we = take_qevt && (qevt_i.op == QEVT_CREATE_CQ);
  assign cfg_wdata = '{
          base: qevt_i.base_page,
          qsize: qevt_i.qsize,
          vi: qevt_i.vi_slot,
          ien: qevt_i.ien
      };
  assign park_re = take_ops && ((ops_head.op == OP_RELEASE) || (ops_head.op == OP_ROTATE))
                 && p0_snap_valid;

  hn_ram_1r1w #(
      .DEPTH(NUM_VQ),
      .WIDTH($bits(cfg_t))
  ) u_cfg_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (take_any && !cfg_we),
      .raddr_i(p0_cq),
      .rdata_o(cfg_rdata),
      .we_i   (cfg_we),
      .waddr_i(p0_cq),
      .wdata_i(cfg_wdata)
  );

  hn_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH($bits(park_t))
  ) u_park_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (park_re),
      .raddr_i(p0_snap_tag[TIDX_W-1:0]),
      .rdata_o(park_rdata),
      .we_i   (park_we),
      .waddr_i(park_wtag[TIDX_W-1:0]),
      .wdata_i(park_wdata)
  );

  // ==========================================================================
  // P1: context read
  // ==========================================================================

  logic p1_keep;

  assign chead_rd_slot_o = p1_q.cpl.sq_slot;

  // A parked CQE whose SQ was deleted after it was parked is discarded
  assign p1_keep = (park_rdata.epoch == sq_epoch_q[park_rdata.sq_slot[SIDX_W-1:0]])
                 && !(p2_valid_q && (p2_q.op == OP_QEVT) && (p2_q.qevt.op == QEVT_DELETE_SQ)
                      && (p2_q.qevt.slot == park_rdata.sq_slot));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_q       <= '0;
      p1_valid_q <= 1'b0;
      p2_q       <= '0;
      p2_valid_q <= 1'b0;
      p2_cfg_q   <= '0;
      p2_chead_q <= '0;
      p2_park_q  <= '0;
      p2_keep_q  <= 1'b0;
    end else begin
      p1_valid_q <= take_any;
      if (take_any) begin
        p1_q <= p0;
      end
      p2_valid_q <= p1_valid_q;
      if (p1_valid_q) begin
        p2_q       <= p1_q;
        p2_cfg_q   <= cfg_rdata;
        p2_chead_q <= chead_rd_i;
        p2_park_q  <= park_rdata;
        p2_keep_q  <= p1_keep;
      end
    end
  end

  // ==========================================================================
  // P2: pointers, full test, parking and release
  // ==========================================================================

  logic  [SIDX_W-1:0] c2;
  logic               s_valid;
  logic               s_fenced;
  logic               s_wl_valid;
  tag_t               s_wl_head;
  tag_t               s_wl_tail;
  qptr_t              s_tail_next;
  logic               s_phase_next;
  logic               s_full;

  logic               do_post;
  logic               post_parked;
  logic               do_park;
  logic               do_pop;
  logic               do_free;
  tag_t               free_tag;
  logic               do_ops;
  op_e                ops_op;
  logic               set_rel_pend;
  logic               clr_rel_pend;
  logic               set_head;
  logic               do_create;
  logic               do_delete_cq;
  logic               do_delete_sq;
  logic               do_clear;
  logic               do_append;
  logic               rot_here;
  logic               rot_start;
  logic               rot_end;
  tag_t               link_wdata;
  logic               link_we;
  logic               link_re;

  assign c2           = p2_q.cq[SIDX_W-1:0];
  assign s_valid      = cq_valid_q[c2];
  assign s_fenced     = func_fence_i[cq_func_q[c2][FIDX_W-1:0]];
  assign s_wl_valid   = wl_valid_q[c2];
  assign s_wl_head    = (p3_head_we_q && (p3_cq_q == p2_q.cq)) ? link_rdata : wl_head_q[c2];
  assign s_wl_tail    = wl_tail_q[c2];
  assign s_tail_next  = (tail_q[c2] == p2_cfg_q.qsize) ? '0 : tail_q[c2] + 1'b1;
  assign s_phase_next = (tail_q[c2] == p2_cfg_q.qsize) ? !phase_q[c2] : phase_q[c2];
  assign s_full       = (s_tail_next == head_q[c2]);
  assign rot_here     = rot_run_q && (rot_cq_q == p2_q.cq);

  always_comb begin
    do_post      = 1'b0;
    post_parked  = 1'b0;
    do_park      = 1'b0;
    do_pop       = 1'b0;
    do_free      = 1'b0;
    free_tag     = p2_q.cpl.tag;
    do_ops       = 1'b0;
    ops_op       = OP_RELEASE;
    set_rel_pend = 1'b0;
    clr_rel_pend = 1'b0;
    set_head     = 1'b0;
    do_create    = 1'b0;
    do_delete_cq = 1'b0;
    do_delete_sq = 1'b0;
    do_clear     = 1'b0;
    do_append    = 1'b0;
    rot_start    = 1'b0;
    rot_end      = 1'b0;

    if (p2_valid_q) begin
      unique case (p2_q.op)
        OP_CPL: begin
          if (!s_valid || s_fenced || p2_q.cpl.drop) begin
            do_free = 1'b1;
          end else if (s_wl_valid || s_full) begin
            do_park = 1'b1;
          end else begin
            do_post = 1'b1;
          end
        end

        OP_HEAD: begin
          set_head = 1'b1;
          if (s_valid && s_wl_valid && !rel_pend_q[c2]) begin
            do_ops       = 1'b1;
            ops_op       = OP_RELEASE;
            set_rel_pend = 1'b1;
          end
        end

        OP_RELEASE: begin
          free_tag = s_wl_head;
          if (!s_wl_valid) begin
            clr_rel_pend = 1'b1;
          end else if (!s_valid || s_fenced) begin
            do_pop  = 1'b1;
            do_free = 1'b1;
          end else if (rot_here || !p2_q.snap_valid || (p2_q.snap_tag != s_wl_head)) begin
            // The head moved after P0 read its CQE, or a rotation is reordering
            // the list, so wait and read again
            do_ops = 1'b1;
          end else if (!p2_keep_q) begin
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

        OP_FLUSH: begin
          free_tag = s_wl_head;
          if (s_wl_valid) begin
            do_pop  = 1'b1;
            do_free = 1'b1;
            if (s_wl_head != s_wl_tail) begin
              do_ops = 1'b1;
              ops_op = OP_FLUSH;
            end
          end
        end

        OP_ROTATE: begin
          free_tag = s_wl_head;
          if (!s_wl_valid || !s_valid || s_fenced) begin
            // A flush takes over the whole list
            rot_end = 1'b1;
          end else if (!p2_q.snap_valid || (p2_q.snap_tag != s_wl_head)) begin
            do_ops = 1'b1;
            ops_op = OP_ROTATE;
          end else begin
            if (!p2_keep_q) begin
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
              ops_op = OP_ROTATE;
            end
          end
        end

        OP_QEVT: begin
          unique case (p2_q.qevt.op)
            QEVT_CREATE_CQ:  do_create = 1'b1;
            QEVT_DELETE_SQ: begin
              // Rotate the CQ's list once, so parked CQEs of the SQ leave at
              // once and the others keep their order
              do_delete_sq = 1'b1;
              if (s_valid && s_wl_valid && !s_fenced) begin
                rot_start = 1'b1;
                do_ops    = 1'b1;
                ops_op    = OP_ROTATE;
              end else begin
                rot_end = 1'b1;
              end
            end
            QEVT_DELETE_CQ: begin
              do_delete_cq = 1'b1;
              if (s_wl_valid) begin
                do_ops = 1'b1;
                ops_op = OP_FLUSH;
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

  // Park entry and link writes
  assign park_we = do_park;
  assign park_wtag = p2_q.cpl.tag;
  assign park_wdata = '{
          func: p2_q.cpl.func,
          sq_slot: p2_q.cpl.sq_slot,
          sqid: p2_q.cpl.sqid,
          cid: p2_q.cpl.cid,
          status: p2_q.cpl.status,
          dw0: p2_q.cpl.dw0,
          sq_head: p2_chead_q,
          epoch: p2_q.epoch
      };
  assign link_we = (do_park && s_wl_valid) || do_append;
  assign link_re = do_pop;
  assign link_wdata = do_append ? s_wl_head : p2_q.cpl.tag;

  // Slot and epoch of a parked CQE are checked in P1
  logic unused_park;

  assign unused_park = ^{p2_park_q.sq_slot, p2_park_q.epoch, park_wtag};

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

  logic  [CQE_W-1:0] cqe;
  tag_t              post_tag;
  func_t             post_func;
  qid_t              post_sqid;

  always_comb begin
    qid_t           sqid;
    qptr_t          sq_head;
    cid_t           cid;
    status_t        status;
    logic    [31:0] dw0;
    if (post_parked) begin
      sqid      = p2_park_q.sqid;
      sq_head   = p2_park_q.sq_head;
      cid       = p2_park_q.cid;
      status    = p2_park_q.status;
      dw0       = p2_park_q.dw0;
      post_tag  = s_wl_head;
      post_func = p2_park_q.func;
    end else begin
      sqid      = p2_q.cpl.sqid;
      sq_head   = p2_chead_q;
      cid       = p2_q.cpl.cid;
      status    = p2_q.cpl.status;
      dw0       = p2_q.cpl.dw0;
      post_tag  = p2_q.cpl.tag;
      post_func = p2_q.cpl.func;
    end
    post_sqid = sqid;
    cqe = {status, phase_q[c2], cid, 16'(sqid), 16'(sq_head), 32'h0, dw0};
  end

  // ==========================================================================
  // State update
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_VQ; c++) begin
        cq_valid_q[c] <= 1'b0;
        cq_func_q[c]  <= '0;
        cq_admin_q[c] <= 1'b0;
        head_q[c]     <= '0;
        tail_q[c]     <= '0;
        phase_q[c]    <= 1'b1;
        wl_valid_q[c] <= 1'b0;
        wl_head_q[c]  <= '0;
        wl_tail_q[c]  <= '0;
        rel_pend_q[c] <= 1'b0;
        sq_cq_q[c]    <= '0;
        sq_epoch_q[c] <= '0;
      end
      p3_head_we_q <= 1'b0;
      p3_cq_q      <= '0;
      rot_busy_q   <= 1'b0;
      rot_run_q    <= 1'b0;
      rot_cq_q     <= '0;
      rot_stop_q   <= '0;
    end else begin
      // Rotation after an SQ deletion
      if (take_qevt && (qevt_i.op == QEVT_DELETE_SQ)) begin
        rot_busy_q <= 1'b1;
        rot_cq_q   <= p0.cq;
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
      p3_cq_q      <= p2_q.cq;
      if (p3_head_we_q) begin
        wl_head_q[p3_cq_q[SIDX_W-1:0]] <= link_rdata;
      end

      // SQ to CQ map, written at admission so that later completions see it
      if (take_qevt && (qevt_i.op == QEVT_CREATE_SQ)) begin
        sq_cq_q[qevt_i.slot[SIDX_W-1:0]] <= qevt_i.cq_slot;
      end

      if (do_post) begin
        tail_q[c2]  <= s_tail_next;
        phase_q[c2] <= s_phase_next;
      end
      if (set_head) begin
        head_q[c2] <= p2_q.head;
      end
      if (do_park) begin
        wl_valid_q[c2] <= 1'b1;
        wl_tail_q[c2]  <= p2_q.cpl.tag;
        if (!s_wl_valid) begin
          wl_head_q[c2] <= p2_q.cpl.tag;
        end
      end
      if (do_pop && (s_wl_head == s_wl_tail)) begin
        wl_valid_q[c2] <= 1'b0;
      end
      if (do_append) begin
        wl_tail_q[c2] <= s_wl_head;
      end
      if (set_rel_pend) begin
        rel_pend_q[c2] <= 1'b1;
      end
      if (clr_rel_pend) begin
        rel_pend_q[c2] <= 1'b0;
      end

      // Context events
      if (do_create) begin
        cq_valid_q[c2] <= 1'b1;
        cq_func_q[c2]  <= p2_q.qevt.func;
        cq_admin_q[c2] <= (p2_q.qevt.qid == '0);
        head_q[c2]     <= '0;
        tail_q[c2]     <= '0;
        phase_q[c2]    <= 1'b1;
        wl_valid_q[c2] <= 1'b0;
        rel_pend_q[c2] <= 1'b0;
      end
      if (do_delete_cq) begin
        cq_valid_q[c2] <= 1'b0;
      end
      if (do_delete_sq) begin
        sq_epoch_q[p2_q.qevt.slot[SIDX_W-1:0]] <= sq_epoch_q[p2_q.qevt.slot[SIDX_W-1:0]] + 1'b1;
      end
      if (do_clear) begin
        for (int c = 0; c < NUM_VQ; c++) begin
          if (cq_func_q[c] == p2_q.qevt.func) begin
            cq_valid_q[c] <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Ops queue and credits
  // ==========================================================================

  ops_t ops_in;
  logic ops_full;
  logic free_pipe_empty;
  tag_t free_pipe_tag;
  logic free_pipe_pop;
  logic job_pop;
  logic ops_release;
  logic job_release;
  logic free_release;

  assign ops_in = '{op: ops_op, cq: p2_q.cq};

  // Unused FIFO outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */
  hn_cmd_tracker_fifo #(
      .DEPTH(OPS_DEPTH),
      .WIDTH($bits(ops_t))
  ) u_ops_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (do_ops),
      .data_i (ops_in),
      .pop_i  (take_ops),
      .data_o (ops_head),
      .empty_o(ops_empty),
      .full_o (ops_full),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Unused FIFO outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */
  hn_cmd_tracker_fifo #(
      .DEPTH(FREE_DEPTH),
      .WIDTH(TAG_W)
  ) u_free_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (do_free),
      .data_i (free_tag),
      .pop_i  (free_pipe_pop),
      .data_o (free_pipe_tag),
      .empty_o(free_pipe_empty),
      .full_o (),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ops_release  = p2_valid_q && p2_q.cred_ops && !do_ops;
  assign job_release  = p2_valid_q && p2_q.cred_job && !do_post;
  assign free_release = p2_valid_q && p2_q.cred_free && !do_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_cred_q  <= CRED_W'(JOB_DEPTH);
      free_cred_q <= CRED_W'(FREE_DEPTH);
      ops_cred_q  <= CRED_W'(OPS_DEPTH);
    end else begin
      job_cred_q <= job_cred_q - CRED_W'(take_any && p0.cred_job) + CRED_W'(job_pop)
                  + CRED_W'(job_release);
      free_cred_q <= free_cred_q - CRED_W'(take_any && p0.cred_free) + CRED_W'(free_pipe_pop)
                   + CRED_W'(free_release);
      // A chain taken from the ops queue brings its own place with it
      ops_cred_q <= ops_cred_q - CRED_W'(take_any && p0.cred_ops && !take_ops)
                  + CRED_W'(ops_release);
    end
  end

  // ==========================================================================
  // Fence walk
  // ==========================================================================
  // On a fence the walk visits every CQ once, one a cycle, and starts a
  // flush chain on each CQ of a fenced function that has parked CQEs.

  logic [NUM_FUNC-1:0] fence_q;
  logic [NUM_FUNC-1:0] fence_rise;
  logic [NUM_FUNC-1:0] walk_req_q;
  logic [NUM_FUNC-1:0] walk_mask_q;
  logic                walk_active_q;
  logic [  SIDX_W-1:0] walk_ptr_q;
  logic                walk_match;
  logic                walk_step;

  assign fence_rise = func_fence_i & ~fence_q;
  assign walk_match = cq_valid_q[walk_ptr_q] && wl_valid_q[walk_ptr_q]
                    && walk_mask_q[cq_func_q[walk_ptr_q][FIDX_W-1:0]];
  assign walk_want = walk_active_q && walk_match;
  assign walk_cq = slot_t'(walk_ptr_q);
  assign walk_step = walk_active_q && (!walk_match || take_walk);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q       <= '0;
      walk_req_q    <= '0;
      walk_mask_q   <= '0;
      walk_active_q <= 1'b0;
      walk_ptr_q    <= '0;
    end else begin
      fence_q <= func_fence_i;
      if (!walk_active_q && (walk_req_q != '0)) begin
        walk_mask_q   <= walk_req_q;
        walk_req_q    <= fence_rise;
        walk_active_q <= 1'b1;
        walk_ptr_q    <= '0;
      end else begin
        walk_req_q <= walk_req_q | fence_rise;
      end
      if (walk_step) begin
        if (walk_ptr_q == SIDX_W'(NUM_VQ - 1)) begin
          walk_active_q <= 1'b0;
        end else begin
          walk_ptr_q <= walk_ptr_q + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // CQE writes
  // ==========================================================================

  logic                               wr_free_valid;
  tag_t                               wr_free_tag;
  logic                               wr_free_pop;
  logic                               coal_ready;
  logic                               coal_event;
  vec_evt_t                           coal_vec;
  logic                               coal_admin;
  logic                               write_idle;
  logic                               coal_idle;
  logic     [$clog2(JOB_DEPTH+1)-1:0] job_count;

  hn_cpl_engine_write #(
      .NUM_FUNC (NUM_FUNC),
      .JOB_DEPTH(JOB_DEPTH)
  ) u_write (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .func_fence_i (func_fence_i),
      .job_push_i   (do_post),
      .job_tag_i    (post_tag),
      .job_func_i   (post_func),
      .job_sqid_i   (post_sqid),
      .job_base_i   (p2_cfg_q.base),
      .job_tail_i   (tail_q[c2]),
      .job_cqe_i    (cqe),
      .job_vi_i     (p2_cfg_q.vi),
      .job_ien_i    (p2_cfg_q.ien),
      .job_admin_i  (cq_admin_q[c2]),
      .job_pop_o    (job_pop),
      .job_count_o  (job_count),
      .aw_o         (aw_o),
      .aw_valid_o   (aw_valid_o),
      .aw_ready_i   (aw_ready_i),
      .w_o          (w_o),
      .w_valid_o    (w_valid_o),
      .w_ready_i    (w_ready_i),
      .b_i          (b_i),
      .b_valid_i    (b_valid_i),
      .b_ready_o    (b_ready_o),
      .free_valid_o (wr_free_valid),
      .free_tag_o   (wr_free_tag),
      .free_pop_i   (wr_free_pop),
      .coal_ready_i (coal_ready),
      .coal_event_o (coal_event),
      .coal_vec_o   (coal_vec),
      .coal_admin_o (coal_admin),
      .fatal_valid_o(fatal_valid_o),
      .fatal_func_o (fatal_func_o),
      .evt_o        (evt_o),
      .evt_valid_o  (evt_valid_o),
      .evt_ready_i  (evt_ready_i),
      .idle_o       (write_idle)
  );

  hn_cpl_engine_coal #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_VI  (NUM_VI)
  ) u_coal (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .coal_cfg_i          (coal_cfg_i),
      .coal_cfg_valid_i    (coal_cfg_valid_i),
      .coal_cfg_ready_o    (coal_cfg_ready_o),
      .coal_vec_cfg_i      (coal_vec_cfg_i),
      .coal_vec_cfg_valid_i(coal_vec_cfg_valid_i),
      .coal_vec_cfg_ready_o(coal_vec_cfg_ready_o),
      .ready_o             (coal_ready),
      .event_i             (coal_event),
      .event_vec_i         (coal_vec),
      .event_admin_i       (coal_admin),
      .clear_i             (do_clear),
      .clear_func_i        (p2_q.qevt.func),
      .vec_o               (vec_o),
      .vec_valid_o         (vec_valid_o),
      .vec_ready_i         (vec_ready_i),
      .idle_o              (coal_idle)
  );

  // ==========================================================================
  // Tag free merge
  // ==========================================================================

  tag_t tf_q;
  logic tf_valid_q;
  logic tf_prio_q;
  logic tf_load;
  logic tf_from_write;

  assign tf_load       = (!tf_valid_q || tag_free_ready_i) && (wr_free_valid || !free_pipe_empty);
  assign tf_from_write = wr_free_valid && (tf_prio_q || free_pipe_empty);
  assign wr_free_pop   = tf_load && tf_from_write;
  assign free_pipe_pop = tf_load && !tf_from_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tf_q       <= '0;
      tf_valid_q <= 1'b0;
      tf_prio_q  <= 1'b0;
    end else begin
      if (tf_load) begin
        tf_q       <= tf_from_write ? wr_free_tag : free_pipe_tag;
        tf_valid_q <= 1'b1;
        tf_prio_q  <= !tf_from_write;
      end else if (tag_free_ready_i) begin
        tf_valid_q <= 1'b0;
      end
    end
  end

  assign tag_free_o = tf_q;
  assign tag_free_valid_o = tf_valid_q;

  // ==========================================================================
  // Idle
  // ==========================================================================
  // Parked CQEs do not keep the unit awake, because only a head doorbell,
  // a fence or a context change can release them, and each of those wakes it.

  assign idle_o = !p1_valid_q && !p2_valid_q && !p3_head_we_q && !rot_busy_q && ops_empty
                && free_pipe_empty
                && !tf_valid_q && write_idle && coal_idle && !walk_active_q
                && (walk_req_q == '0) && (fence_q == func_fence_i);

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
      if (wl_valid_q[c] && (cq_func_q[c] == p2_q.qevt.func)) begin
        clear_lists_busy = 1'b1;
      end
    end
  end

  `HN_ASSERT_HANDSHAKE(a_tag_free_hs, tag_free_valid_o, tag_free_ready_i, tag_free_o)
  `HN_ASSERT_KNOWN(a_cpl_ready_known, cpl_ready_o)
  `HN_ASSERT(a_ops_no_overflow, do_ops |-> !ops_full || take_ops)
  `HN_ASSERT(a_job_credit, job_cred_q + CRED_W'(job_count) <= CRED_W'(JOB_DEPTH))
  `HN_ASSERT(a_one_action, $onehot0({do_post, do_park, do_free && !do_pop}))
  `HN_ASSERT(a_pop_has_entry, do_pop |-> s_wl_valid)
  `HN_ASSERT(a_park_order, (do_park && !s_full) |-> (rel_pend_q[c2] || s_fenced))
  `HN_ASSERT(a_post_credit, do_post |-> p2_q.cred_job)
  `HN_ASSERT(a_free_credit, do_free |-> p2_q.cred_free)
  `HN_ASSERT(a_ops_credit, do_ops |-> p2_q.cred_ops)
  `HN_ASSERT(a_clear_lists_empty, do_clear |-> !clear_lists_busy)
  `HN_ASSERT(a_rotate_alone, rot_here |-> !do_park && !(do_post && post_parked))
  `HN_ASSERT(a_rotate_credit, do_append |-> p2_q.cred_ops)
  `HN_ASSERT(a_rotate_one, (take_qevt && (qevt_i.op == QEVT_DELETE_SQ)) |-> !rot_busy_q)
  `HN_COVER(c_rotate_free, (p2_q.op == OP_ROTATE) && do_free)
  `HN_COVER(c_rotate_keep, do_append)
  `HN_COVER(c_park, do_park)
  `HN_COVER(c_release, post_parked)
  `HN_COVER(c_back_to_back, p2_valid_q && p1_valid_q && (p1_q.cq == p2_q.cq) && do_post)

`ifndef SYNTHESIS
  // Shadow of the wait lists: which tags are parked and how many per CQ
  logic        shadow_parked_q   [NUM_TAGS];
  int unsigned shadow_count_q    [  NUM_VQ];
  int unsigned shadow_rot_left_q;
  logic        rot_last;

  assign rot_last = (p2_q.op == OP_ROTATE) && rot_end && s_wl_valid && s_valid && !s_fenced;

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
        shadow_parked_q[p2_q.cpl.tag[TIDX_W-1:0]] <= 1'b1;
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
      end else if ((p2_q.op == OP_ROTATE) && (do_pop || rot_last)) begin
        shadow_rot_left_q <= shadow_rot_left_q - 1;
      end
    end
  end

  // No tag is parked twice or freed twice, and lists match their counts
  `HN_ASSERT(a_park_once, do_park |-> !shadow_parked_q[p2_q.cpl.tag[TIDX_W-1:0]])
  `HN_ASSERT(a_pop_parked, do_pop |-> shadow_parked_q[s_wl_head[TIDX_W-1:0]])
  `HN_ASSERT(a_free_not_parked, (do_free && !do_pop) |-> !shadow_parked_q[p2_q.cpl.tag[TIDX_W-1:0]])
  `HN_ASSERT(a_wait_count, p2_valid_q |-> (wl_valid_q[c2] == (shadow_count_q[c2] != 0)))
  `HN_ASSERT(
      a_single_entry,
      (p2_valid_q && wl_valid_q[c2] && (shadow_count_q[c2] == 1)) |-> (s_wl_head == s_wl_tail))

  // A rotation visits exactly the entries present when it started, in order
  `HN_ASSERT(
      a_rotate_left,
      ((p2_q.op == OP_ROTATE) && p2_valid_q && (do_pop || rot_last)) |-> (shadow_rot_left_q != 0))
  `HN_ASSERT(a_rotate_order, (p2_valid_q && rot_last) |-> (shadow_rot_left_q == 1))
  `HN_ASSERT(a_rotate_stop, (p2_valid_q && rot_last) |-> (s_wl_head == rot_stop_q))
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
