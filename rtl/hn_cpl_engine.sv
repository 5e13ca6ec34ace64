// ============================================================================
// hn_cpl_engine.sv : completion engine admission, queues and tag return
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

    // Consumed SQ head, read register in the fetch unit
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

    // Charges, parking cap and the levels the arbiter reads
    input  cq_charge_t                 charge_i,
    input  logic                       charge_valid_i,
    output logic                       charge_ready_o,
    input  tag_rsv_t                   rsv_rel_i,
    input  cq_ref_t                    rsv_rel_cq_i,
    input  logic                       rsv_rel_charged_i,
    input  logic                       rsv_rel_valid_i,
    input  tag_cfg_t                   tag_cfg_i,
    input  logic                       tag_cfg_valid_i,
    input  park_cap_cfg_t              park_cap_cfg_i,
    input  logic                       park_cap_cfg_valid_i,
    output logic                       park_cap_cfg_ready_o,
    output cq_ref_t       [NUM_VQ-1:0] sq_cq_o,
    output cq_room_t      [NUM_VQ-1:0] cq_room_o,
    output slot_t                      cq_wake_o,
    output logic                       cq_wake_valid_o,
    input  logic                       cq_wake_ready_i,

    // CQE write errors
    output logic    fatal_valid_o,
    output func_t   fatal_func_o,
    output fw_evt_t evt_o,
    output logic    evt_valid_o,
    input  logic    evt_ready_i,

    output logic idle_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned SIDX_W = $clog2(NUM_VQ);
  localparam int unsigned TIDX_W = $clog2(NUM_TAGS);
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned FREE_DEPTH = 4;
  localparam int unsigned OPS_DEPTH = 4;
  localparam int unsigned CRED_W = 3;

  // ==========================================================================
  // SQ map and pipeline registers
  // ==========================================================================
  // The map is written at admission, so every later completion of a new SQ
  // finds its CQ.

  slot_t                     sq_cq_q         [NUM_VQ];  // the arbiter reads every SQ slot
  cq_gen_t                   sq_gen_q        [NUM_VQ];  // the arbiter reads every SQ slot

  cpl_pipe_t                 p1_q;
  logic                      p1_valid_q;
  cpl_pipe_t                 p2_q;
  logic                      p2_valid_q;
  cpl_cfg_t                  p2_cfg_q;
  cpl_park_t                 p2_park_q;

  logic                      rot_busy;
  logic                      p3_busy;
  logic                      do_post;
  tag_t                      post_tag;
  func_t                     post_func;
  qid_t                      post_sqid;
  qptr_t                     post_tail;
  logic                      post_admin;
  logic       [   CQE_W-1:0] cqe;
  logic                      do_free;
  tag_t                      free_tag;
  logic                      do_ops;
  cpl_op_e                   ops_op;
  logic                      do_clear;
  logic                      do_delete_sq;
  logic                      park_we;
  tag_t                      park_wtag;
  cpl_park_t                 park_wdata;
  logic       [NUM_FUNC-1:0] walk_mask;
  logic                      walk_match;
  logic                      walk_flush;
  logic       [NUM_FUNC-1:0] walk_recap_mask;
  logic       [NUM_FUNC-1:0] recap_req;
  logic                      walk_idle;
  logic                      charge_dec;
  logic                      charge_recap;
  logic                      charge_create;
  logic                      charge_admin;
  func_t                     charge_func;
  park_cnt_t                 p2_charge;
  logic                      charge_busy;
  logic       [  NUM_VQ-1:0] cq_valid;
  cq_gen_t                   p2_gen;

  // RAM clear after reset, and the epoch and generation of P2 and of a
  // give-back, from hn_cpl_engine_gen
  logic                      init_done;
  logic                      init_we;
  slot_t                     init_addr;
  cpl_epoch_t                p2_epoch;
  logic                      p2_keep;
  logic                      p2_sq_gone;
  logic                      rel_gen_ok;

  // ==========================================================================
  // P0: admission
  // ==========================================================================
  // Every operation reserves, on entry, a place in each queue it may write,
  // so the stages after P0 never stall. A release or flush chain keeps the
  // ops queue place it was started with until it ends.

  logic       [  CRED_W-1:0] job_cred_q;
  logic       [  CRED_W-1:0] free_cred_q;
  logic       [  CRED_W-1:0] ops_cred_q;
  logic                      job_ok;
  logic                      free_ok;
  logic                      ops_ok;

  cpl_ops_t                  ops_head;
  logic                      ops_empty;
  logic                      ops_need_ok;
  logic                      take_qevt;
  logic                      take_ops;
  logic                      take_head;
  logic                      take_cpl;
  logic                      take_walk;
  logic                      take_any;
  logic                      walk_want;
  logic                      walk_turn;
  logic                      walk_ok;
  logic                      walk_first;
  slot_t                     walk_cq;

  cpl_pipe_t                 p0;
  logic       [  SIDX_W-1:0] p0_cq;
  tag_t                      ops_snap_tag;
  logic                      ops_snap_valid;

  assign job_ok = (job_cred_q != '0);
  assign free_ok = (free_cred_q != '0);
  assign ops_ok = (ops_cred_q != '0);

  assign ops_need_ok = (ops_head.op == CPL_OP_RELEASE) ? (job_ok && free_ok) : free_ok;

  // A recap takes no queue place, a flush of the fence walk takes two. On its
  // turn the walk goes first. The ops queue still goes while the walk waits
  // for its places, because only the chains can give them back.
  assign walk_ok = !walk_flush || (free_ok && ops_ok);
  assign walk_first = walk_turn && walk_ok;

  // An SQ deletion holds context events and completions until its rotation ends
  assign qevt_ready_o = ops_ok && !rot_busy && init_done && !walk_turn;
  assign take_qevt = qevt_valid_i;
  assign take_ops = !take_qevt && !ops_empty && ops_need_ok && !walk_first;
  assign cq_head_ready_o = !take_qevt && !take_ops && ops_ok && init_done && !walk_turn;
  assign take_head = cq_head_valid_i && cq_head_ready_o;
  assign cpl_ready_o     = !take_qevt && !take_ops && !cq_head_valid_i && !rot_busy
                         && job_ok && free_ok && init_done && !walk_turn;
  assign take_cpl = cpl_valid_i && cpl_ready_o;
  assign take_walk       = walk_want && walk_ok && init_done && !take_qevt && !take_ops
                         && (walk_turn || (!cq_head_valid_i && !cpl_valid_i));
  assign take_any = take_qevt || take_ops || take_head || take_cpl || take_walk;

  always_comb begin
    p0      = '0;
    p0.qevt = qevt_i;
    p0.cpl  = cpl_i;
    p0.head = cq_head_i.head;
    if (take_qevt) begin
      p0.op       = CPL_OP_QEVT;
      p0.cq       = qevt_i.slot;
      p0.cred_ops = 1'b1;
      if (qevt_i.op == QEVT_DELETE_SQ) begin
        p0.cq = sq_cq_q[qevt_i.slot[SIDX_W-1:0]];
      end
      // The row of the CQ gives the new SQ its generation at P2
      if (qevt_i.op == QEVT_CREATE_SQ) begin
        p0.cq = qevt_i.cq_slot;
      end
    end else if (take_ops) begin
      p0.op        = ops_head.op;
      p0.cq        = ops_head.cq;
      p0.cred_job  = (ops_head.op == CPL_OP_RELEASE);
      p0.cred_free = 1'b1;
      p0.cred_ops  = 1'b1;
    end else if (take_head) begin
      p0.op       = CPL_OP_HEAD;
      p0.cq       = cq_head_i.slot;
      p0.cred_ops = 1'b1;
    end else if (take_cpl) begin
      p0.op        = CPL_OP_CPL;
      p0.cq        = sq_cq_q[cpl_i.sq_slot[SIDX_W-1:0]];
      p0.cred_job  = 1'b1;
      p0.cred_free = 1'b1;
    end else if (walk_flush) begin
      p0.op        = CPL_OP_FLUSH;
      p0.cq        = walk_cq;
      p0.cred_free = 1'b1;
      p0.cred_ops  = 1'b1;
    end else begin
      p0.op = CPL_OP_RECAP;
      p0.cq = walk_cq;
    end
    p0.snap_valid = ops_snap_valid;
    p0.snap_tag   = ops_snap_tag;
  end

  assign p0_cq = p0.cq[SIDX_W-1:0];

  // ==========================================================================
  // Configuration and parked CQE RAMs
  // ==========================================================================

  cpl_cfg_t cfg_wdata;
  cpl_cfg_t cfg_rdata;
  logic cfg_we;
  cpl_park_t park_rdata;
  logic park_re;

  assign cfg_we = take_qevt && (qevt_i.op == QEVT_CREATE_CQ);
  assign cfg_wdata = '{
          base: qevt_i.base_page,
          qsize: qevt_i.qsize,
          vi: qevt_i.vi_slot,
          ien: qevt_i.ien
      };
  assign park_re = !ops_empty && ((ops_head.op == CPL_OP_RELEASE) || (ops_head.op == CPL_OP_ROTATE))
                 && ops_snap_valid;

  hn_ram_1r1w #(
      .DEPTH(NUM_VQ),
      .WIDTH($bits(cpl_cfg_t))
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
      .WIDTH($bits(cpl_park_t))
  ) u_park_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (park_re),
      .raddr_i(ops_snap_tag[TIDX_W-1:0]),
      .rdata_o(park_rdata),
      .we_i   (park_we),
      .waddr_i(park_wtag[TIDX_W-1:0]),
      .wdata_i(park_wdata)
  );

  // Tags above the RAM depth do not exist in the small build
  logic unused_park_tag;

  assign unused_park_tag = ^park_wtag;

  // ==========================================================================
  // P1: context read
  // ==========================================================================

  // The fetch unit registers the consumed head of this slot, and P2 takes it
  // from that register
  assign chead_rd_slot_o = p1_q.cpl.sq_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_q       <= '0;
      p1_valid_q <= 1'b0;
      p2_q       <= '0;
      p2_valid_q <= 1'b0;
      p2_cfg_q   <= '0;
      p2_park_q  <= '0;
    end else begin
      p1_valid_q <= take_any;
      if (take_any) begin
        p1_q <= p0;
      end
      p2_valid_q <= p1_valid_q;
      if (p1_valid_q) begin
        p2_q      <= p1_q;
        p2_cfg_q  <= cfg_rdata;
        p2_park_q <= park_rdata;
      end
    end
  end

  // The SQ generation is written at P2 from the CQ row, two cycles after the
  // CQ slot. The arbiter reads the pair only for a pop of the SQ, which
  // follows its tail event and link, at least three cycles after the creation.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_VQ; s++) begin
        sq_cq_q[s]  <= '0;
        sq_gen_q[s] <= '0;
      end
    end else begin
      if (take_qevt && (qevt_i.op == QEVT_CREATE_SQ)) begin
        sq_cq_q[qevt_i.slot[SIDX_W-1:0]] <= qevt_i.cq_slot;
      end
      if (p2_valid_q && (p2_q.op == CPL_OP_QEVT) && (p2_q.qevt.op == QEVT_CREATE_SQ)) begin
        sq_gen_q[p2_q.qevt.slot[SIDX_W-1:0]] <= p2_gen;
      end
    end
  end

  // ==========================================================================
  // P2 and P3
  // ==========================================================================

  hn_cpl_engine_cq #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_VQ  (NUM_VQ),
      .NUM_TAGS(NUM_TAGS)
  ) u_cq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .func_fence_i     (func_fence_i),
      .init_we_i        (init_we),
      .init_addr_i      (init_addr),
      .p0_take_i        (take_any),
      .p0_cq_i          (p0.cq),
      .ops_cq_i         (ops_head.cq),
      .p1_valid_i       (p1_valid_q),
      .p1_cq_i          (p1_q.cq),
      .ops_snap_valid_o (ops_snap_valid),
      .ops_snap_tag_o   (ops_snap_tag),
      .rot_begin_i      (take_qevt && (qevt_i.op == QEVT_DELETE_SQ)),
      .rot_cq_i         (p0.cq),
      .rot_busy_o       (rot_busy),
      .p2_valid_i       (p2_valid_q),
      .p2_i             (p2_q),
      .p2_qsize_i       (p2_cfg_q.qsize),
      .p2_chead_i       (chead_rd_i),
      .p2_park_i        (p2_park_q),
      .p2_keep_i        (p2_keep),
      .p2_epoch_i       (p2_epoch),
      .p2_sq_gone_i     (p2_sq_gone),
      .p2_gen_o         (p2_gen),
      .do_post_o        (do_post),
      .post_tag_o       (post_tag),
      .post_func_o      (post_func),
      .post_sqid_o      (post_sqid),
      .post_tail_o      (post_tail),
      .post_admin_o     (post_admin),
      .cqe_o            (cqe),
      .do_free_o        (do_free),
      .free_tag_o       (free_tag),
      .do_ops_o         (do_ops),
      .ops_op_o         (ops_op),
      .do_clear_o       (do_clear),
      .do_delete_sq_o   (do_delete_sq),
      .park_we_o        (park_we),
      .park_wtag_o      (park_wtag),
      .park_wdata_o     (park_wdata),
      .p3_busy_o        (p3_busy),
      .walk_cq_i        (walk_cq),
      .walk_mask_i      (walk_mask),
      .walk_recap_mask_i(walk_recap_mask),
      .walk_match_o     (walk_match),
      .walk_flush_o     (walk_flush),
      .charge_dec_o     (charge_dec),
      .charge_recap_o   (charge_recap),
      .charge_create_o  (charge_create),
      .charge_admin_o   (charge_admin),
      .charge_func_o    (charge_func),
      .charge_i         (p2_charge),
      .cq_valid_o       (cq_valid)
  );

  always_comb begin
    for (int s = 0; s < NUM_VQ; s++) begin
      sq_cq_o[s].slot = sq_cq_q[s];
      sq_cq_o[s].gen  = sq_gen_q[s];
    end
  end

  // ==========================================================================
  // Charges
  // ==========================================================================
  // Both charge inputs are taken in every cycle. A reservation given back
  // for an earlier CQ in its slot is dropped, because the creation of the
  // CQ now there set its charge to 0.

  logic unused_rel;
  logic rel_charged;

  // Rooms that open, one event per port of the charge unit
  localparam int unsigned CHARGE_PORTS = 3;

  logic  [CHARGE_PORTS-1:0] room_open;
  slot_t [CHARGE_PORTS-1:0] room_open_cq;
  logic                     wake_busy;

  assign unused_rel = rsv_rel_i.release_rsv;

  // An uncharged give-back left the charge when its CQ slot was created
  assign rel_charged = rsv_rel_valid_i && rsv_rel_charged_i;

  assign charge_ready_o = 1'b1;
  assign park_cap_cfg_ready_o = 1'b1;

  hn_cpl_engine_gen #(
      .NUM_VQ(NUM_VQ)
  ) u_gen (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (init_done),
      .init_we_o      (init_we),
      .init_addr_o    (init_addr),
      .p1_valid_i     (p1_valid_q),
      .p1_i           (p1_q),
      .p1_park_sq_i   (park_rdata.sq_slot),
      .p2_delete_sq_i (do_delete_sq),
      .p2_create_sq_i (p2_valid_q && (p2_q.op == CPL_OP_QEVT) && (p2_q.qevt.op == QEVT_CREATE_SQ)),
      .p2_sq_i        (p2_q.qevt.slot),
      .p2_park_epoch_i(p2_park_q.epoch),
      .p2_epoch_o     (p2_epoch),
      .p2_keep_o      (p2_keep),
      .p2_sq_gone_o   (p2_sq_gone),
      .rel_valid_i    (rel_charged),
      .rel_cq_i       (rsv_rel_cq_i),
      .create_i       (charge_create),
      .create_cq_i    (p2_q.cq),
      .create_gen_i   (p2_gen),
      .rel_gen_ok_o   (rel_gen_ok)
  );

  hn_cpl_engine_charge #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_VQ  (NUM_VQ),
      .NUM_TAGS(NUM_TAGS)
  ) u_charge (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .charge_i            (charge_i),
      .charge_valid_i      (charge_valid_i),
      .rel_cq_i            (rsv_rel_cq_i.slot),
      .rel_func_i          (rsv_rel_i.func),
      .rel_count_i         (rsv_rel_i.count),
      .rel_valid_i         (rel_charged),
      .rel_gen_ok_i        (rel_gen_ok),
      .p2_cq_i             (p2_q.cq),
      .p2_func_i           (charge_func),
      .p2_dec_i            (charge_dec),
      .p2_recap_i          (charge_recap),
      .p2_create_i         (charge_create),
      .p2_admin_i          (charge_admin),
      .park_cap_cfg_i      (park_cap_cfg_i),
      .park_cap_cfg_valid_i(park_cap_cfg_valid_i),
      .tag_cfg_i           (tag_cfg_i),
      .tag_cfg_valid_i     (tag_cfg_valid_i),
      .recap_req_o         (recap_req),
      .cq_room_o           (cq_room_o),
      .room_open_o         (room_open),
      .room_open_cq_o      (room_open_cq),
      .p2_charge_o         (p2_charge),
      .busy_o              (charge_busy)
  );

  // ==========================================================================
  // CQ wakes
  // ==========================================================================

  hn_cpl_engine_wake #(
      .NUM_VQ  (NUM_VQ),
      .NUM_PORT(CHARGE_PORTS)
  ) u_wake (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .open_i         (room_open),
      .open_cq_i      (room_open_cq),
      .cq_valid_i     (cq_valid),
      .cq_wake_o      (cq_wake_o),
      .cq_wake_valid_o(cq_wake_valid_o),
      .cq_wake_ready_i(cq_wake_ready_i),
      .busy_o         (wake_busy)
  );

  // ==========================================================================
  // Ops queue and credits
  // ==========================================================================

  cpl_ops_t ops_in;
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
  hn_fifo #(
      .DEPTH(OPS_DEPTH),
      .WIDTH($bits(cpl_ops_t))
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
  hn_fifo #(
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
  // Fence and parking cap walk
  // ==========================================================================

  hn_cpl_engine_walk #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_VQ  (NUM_VQ)
  ) u_walk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .func_fence_i     (func_fence_i),
      .walk_cq_o        (walk_cq),
      .recap_req_i      (recap_req),
      .walk_mask_o      (walk_mask),
      .walk_recap_mask_o(walk_recap_mask),
      .walk_match_i     (walk_match),
      .walk_want_o      (walk_want),
      .walk_turn_o      (walk_turn),
      .take_walk_i      (take_walk),
      .admit_i          (take_any),
      .idle_o           (walk_idle)
  );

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
      .job_tail_i   (post_tail),
      .job_cqe_i    (cqe),
      .job_vi_i     (p2_cfg_q.vi),
      .job_ien_i    (p2_cfg_q.ien),
      .job_admin_i  (post_admin),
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

  assign idle_o = init_done && !p1_valid_q && !p2_valid_q && !p3_busy && !rot_busy && ops_empty && !wake_busy
                && !charge_busy
                && free_pipe_empty
                && !tf_valid_q && write_idle && coal_idle && walk_idle;


  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_tag_free_hs, tag_free_valid_o, tag_free_ready_i, tag_free_o)
  `HN_ASSERT_KNOWN(a_cpl_ready_known, cpl_ready_o)
  `HN_ASSERT(a_ops_no_overflow, do_ops |-> !ops_full || take_ops)
  `HN_ASSERT(a_job_credit, job_cred_q + CRED_W'(job_count) <= CRED_W'(JOB_DEPTH))
  `HN_COVER(c_back_to_back, p2_valid_q && p1_valid_q && (p1_q.cq == p2_q.cq) && do_post)

  // A give-back taken in the cycle of a CQ creation, or before, reaches the
  // charge a cycle after it is taken. The creation sets the charge to 0 from
  // P2 through the same register, three cycles after it is taken.
  `HN_ASSERT(a_create_after_give_back, cfg_we |-> ##2 (charge_create && (p2_q.cq == $past(qevt_i.slot, 2))))

  // No context event is taken on the turn of the walk
  `HN_ASSERT(a_walk_turn_alone, walk_turn |-> !qevt_valid_i)

  // Nothing reaches the unit before its RAMs are cleared
  `HN_ASSERT(a_init_quiet, !init_done |-> !(qevt_valid_i || charge_valid_i || rsv_rel_valid_i))

`ifndef SYNTHESIS
  // A set wake bit is loaded into the offer, or dropped with its CQ, within
  // 6 x NUM_VQ cycles of being set, not counting cycles with a context event.
  // The bits and the load are read from the wake part, which sees no context
  // event.
  localparam int unsigned WAKE_BOUND = 6 * NUM_VQ;

  int unsigned wake_age_q[NUM_VQ];
  logic        wake_late;
  slot_t       wake_late_cq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_VQ; s++) begin
        wake_age_q[s] <= 0;
      end
    end else begin
      for (int s = 0; s < NUM_VQ; s++) begin
        if (!u_wake.wake_q[s] || !cq_valid[s]
            || (u_wake.load && (u_wake.load_slot == slot_t'(s)))) begin
          wake_age_q[s] <= 0;
        end else if (!take_qevt) begin
          wake_age_q[s] <= wake_age_q[s] + 1;
        end
      end
    end
  end

  always_comb begin
    wake_late    = 1'b0;
    wake_late_cq = '0;
    for (int s = 0; s < NUM_VQ; s++) begin
      if (u_wake.wake_q[s] && (wake_age_q[s] > WAKE_BOUND)) begin
        wake_late    = 1'b1;
        wake_late_cq = slot_t'(s);
      end
    end
  end

  a_wake_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wake_late)
  else $error("%m: wake bit of CQ %0d not taken within %0d cycles", wake_late_cq, WAKE_BOUND);
`endif

  /* verilator lint_on SYNCASYNCNET */

endmodule
