// ============================================================================
// hn_sq_arbiter.sv : ready lists and SQ arbitration
// ============================================================================

`include "hn_assert.svh"

module hn_sq_arbiter
  import hn_pkg::*;
  import hn_sq_arbiter_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64,
    parameter int unsigned NUM_VQ   = 514
) (
    input logic clk_i,
    input logic rst_ni,

    // SQ tail updates
    input  sq_tail_evt_t tail_i,
    input  logic         tail_valid_i,
    output logic         tail_ready_o,

    // Context changes
    input  qevt_t qevt_i,
    input  logic  qevt_valid_i,
    output logic  qevt_ready_o,

    // Function state
    input logic [NUM_FUNC-1:0] func_fetch_en_i,
    input logic [NUM_FUNC-1:0] func_wrr_i,
    input logic [NUM_FUNC-1:0] func_room_i,
    input logic [NUM_FUNC-1:0] func_admin_room_i,

    // Fetch slot limits
    input logic        [     NUM_FUNC-1:0] fetch_room_i,
    input fetch_slot_t [  FETCH_SLOTS-1:0] slot_sq_i,
    input dest_room_t                      dest_room_i,
    input logic        [FETCH_LIMIT_W-1:0] cfg_fetch_sq_limit_i,

    // Firmware settings
    input  arb_cfg_t arb_cfg_i,
    input  logic     arb_cfg_valid_i,
    output logic     arb_cfg_ready_o,

    // Grants and tag reservations
    output grant_t     grant_o,
    output logic       grant_valid_o,
    input  logic       grant_ready_i,
    output tag_rsv_t   rsv_o,
    output logic       rsv_valid_o,
    input  logic       rsv_ready_i,
    output cq_charge_t charge_o,
    output logic       charge_valid_o,
    input  logic       charge_ready_i,

    // A deleted SQ has left its ready list
    output slot_t unlinked_slot_o,
    output logic  unlinked_valid_o,

    // CQ of every SQ, room of every CQ under its parking cap, woken CQs
    input  cq_ref_t  [NUM_VQ-1:0] sq_cq_i,
    input  cq_room_t [NUM_VQ-1:0] cq_room_i,
    input  slot_t                 cq_wake_i,
    input  logic                  cq_wake_valid_i,
    output logic                  cq_wake_ready_o,

    output logic idle_o
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================

  localparam int unsigned FIDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned VQ_IDX_W = $clog2(NUM_VQ);
  localparam int unsigned TFIFO_DEPTH = 2;

  typedef logic [FIDX_W-1:0] fidx_t;
  typedef logic [VQ_IDX_W-1:0] vqidx_t;

  typedef struct packed {
    op_e   kind;
    slot_t slot;
    fidx_t func;
    qptr_t tail;
    cls_e  cls;
    logic  drain;
    qptr_t qsize;
    qid_t  qid;
  } op_t;

  // The small build leaves the top function bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fidx_t fidx(func_t func);
    return func[FIDX_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic ready_q;

  assign qevt_ready_o    = ready_q;
  assign arb_cfg_ready_o = ready_q;

  // Fields of other context events
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_qevt;
  assign unused_qevt = ^{qevt_i.base_page, qevt_i.cq_slot, qevt_i.vi_slot, qevt_i.ien};
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Room of each destination
  // ==========================================================================
  // An admin list needs room in the mailbox path and the fetch slots it may
  // hold, an I/O list the same toward the back end, so a destination that
  // stops taking commands stops only its own grants.

  logic [NUM_FUNC-1:0] io_room;
  logic [NUM_FUNC-1:0] admin_room;

  assign io_room    = func_room_i & {NUM_FUNC{dest_room_i.io}};
  assign admin_room = func_admin_room_i & {NUM_FUNC{dest_room_i.admin}};

  // ==========================================================================
  // State
  // ==========================================================================

  logic         [   NUM_FUNC-1:0][NUM_CLASS-1:0] lvalid;
  logic         [   NUM_FUNC-1:0]                dead_listed;
  logic         [     NUM_VQ-1:0]                clear_match;
  logic         [     NUM_VQ-1:0]                unl_set;
  logic                                          unl_busy;
  logic                                          unl_s2;

  // Operation in stage two
  logic                                          s2_valid;
  logic                                          s2_pop;
  logic                                          s2_push;
  logic                                          s2_create;
  logic                                          s2_delete;
  slot_t                                         s2_slot;
  fidx_t                                         s2_func;

  // SQs held aside while their CQ is at its parking cap
  logic                                          s1_held;
  logic                                          s2_held;
  logic                                          ret_valid;
  slot_t                                         ret_slot;
  logic                                          ret_take;
  logic                                          hold_busy;
  logic                                          pop_hold;
  logic                                          s2_unhold;

  // SQs held aside at their fetch limit
  logic                                          limit_full;
  logic                                          hold_limit;
  logic         [     NUM_VQ-1:0]                limit_held;
  logic                                          lim_valid;
  slot_t                                         lim_slot;
  logic                                          lim_take;
  logic                                          lim_busy;

  // Grant of stage two
  logic                                          grant_load;
  qid_t                                          grant_qid;
  cq_ref_t                                       grant_cq;
  qptr_t                                         grant_head;
  logic         [            3:0]                grant_count;

  // ==========================================================================
  // Tail event queue
  // ==========================================================================
  // Tail events wait in a two-entry queue, so their ready never depends on a
  // context event arriving in the same cycle.

  sq_tail_evt_t [TFIFO_DEPTH-1:0]                tfifo_q;
  logic         [            1:0]                tfifo_cnt_q;
  logic                                          tfifo_push;
  logic                                          tfifo_pop;

  assign tail_ready_o = ready_q && (tfifo_cnt_q != 2'(TFIFO_DEPTH));
  assign tfifo_push   = tail_valid_i && tail_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tfifo_q     <= '0;
      tfifo_cnt_q <= '0;
    end else begin
      if (tfifo_pop) begin
        tfifo_q[0] <= tfifo_q[1];
      end
      if (tfifo_push) begin
        tfifo_q[1'(tfifo_cnt_q-2'(tfifo_pop))] <= tail_i;
      end
      tfifo_cnt_q <= tfifo_cnt_q + 2'(tfifo_push) - 2'(tfifo_pop);
    end
  end

  // ==========================================================================
  // Function and class selection
  // ==========================================================================

  logic                      pop_valid;
  fidx_t                     pop_func;
  logic  [         2:0]      pop_cls_raw;
  cls_e                      pop_cls;
  logic                      pop_drain;
  logic                      pop_go;
  logic  [NUM_FUNC-1:0][2:0] burst;
  logic                      sel_idle;
  logic                      debit_valid_q;
  fidx_t                     debit_func_q;
  logic  [         3:0]      debit_count_q;
  logic                      s2_no_grant;
  logic                      grant_valid_q;
  logic                      rsv_valid_q;
  logic                      charge_valid_q;

  assign pop_cls = cls_e'(pop_cls_raw);

  hn_sq_arbiter_select #(
      .NUM_FUNC (NUM_FUNC),
      .NUM_CLASS(NUM_CLASS)
  ) u_select (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .func_fetch_en_i  (func_fetch_en_i),
      .func_room_i      (io_room),
      .func_admin_room_i(admin_room),
      .fetch_room_i     (fetch_room_i),
      .list_valid_i     (lvalid),
      .dead_listed_i    (dead_listed),
      .arb_cfg_i        (arb_cfg_i),
      .arb_cfg_valid_i  (arb_cfg_valid_i && arb_cfg_ready_o),
      .burst_o          (burst),
      .pop_valid_o      (pop_valid),
      .pop_func_o       (pop_func),
      .pop_cls_o        (pop_cls_raw),
      .pop_drain_o      (pop_drain),
      .pop_take_i       (pop_go),
      .debit_valid_i    (debit_valid_q),
      .debit_func_i     (debit_func_q),
      .debit_count_i    (debit_count_q),
      .no_grant_i       (s2_no_grant),
      .no_grant_func_i  (s2_func),
      .rsv_taken_i      (rsv_valid_q && rsv_ready_i),
      .rsv_func_i       (fidx(rsv_o.func)),
      .idle_o           (sel_idle)
  );

  // ==========================================================================
  // List stage one: operation select
  // ==========================================================================
  // One operation a cycle, context events first, then pops, then put-backs
  // of wakes and of the fetch limit, then tail events. Context events are
  // never held. The slot state of the operation is read by
  // hn_sq_arbiter_stage2 in this cycle.

  logic  op_valid;
  op_t   op;
  logic  pop_stall;
  logic  out_free;
  slot_t pop_head;

  // A pop waits for the charge of the last grant to be taken, so its CQ's
  // room includes that grant when the pop reaches stage two
  assign out_free  = (!grant_valid_q || grant_ready_i) && (!rsv_valid_q || rsv_ready_i)
                  && (!charge_valid_q || charge_ready_i)
                  && !s2_pop;

  // A tail event in stage two may push its slot onto the empty list that a
  // pop is about to read. Whether it pushes depends on the fetch head read
  // from the slot RAM, so a pop of an empty list waits a cycle behind any
  // tail event instead of taking the head from stage two. Tail events are
  // held in that cycle too, so the pop goes in the next one. A return pushes
  // like a tail event and is handled the same way.
  assign pop_stall = s2_push && !lvalid[pop_func][pop_cls];
  assign pop_go = ready_q && pop_valid && !qevt_valid_i && out_free && !pop_stall;
  assign ret_take = ready_q && ret_valid && !qevt_valid_i && !pop_go
                 && !(pop_valid && out_free && pop_stall);
  assign lim_take = ready_q && lim_valid && !qevt_valid_i && !pop_go && !ret_take
                 && !(pop_valid && out_free && pop_stall);
  assign tfifo_pop = ready_q && (tfifo_cnt_q != '0) && !qevt_valid_i && !pop_go && !ret_take
                  && !lim_take && !(pop_valid && out_free && pop_stall);


  // Class of a new SQ: admin, its priority under weighted round robin, or
  // medium under plain round robin
  always_comb begin
    op       = '0;
    op_valid = 1'b1;
    if (qevt_valid_i) begin
      op.slot  = qevt_i.slot;
      op.func  = fidx(qevt_i.func);
      op.qsize = qevt_i.qsize;
      op.qid   = qevt_i.qid;
      if (qevt_i.is_admin) begin
        op.cls = CLS_ADMIN;
      end else if (func_wrr_i[fidx(qevt_i.func)]) begin
        op.cls = cls_e'(CLS_URGENT + {1'b0, qevt_i.prio});
      end else begin
        op.cls = CLS_MEDIUM;
      end
      unique case (qevt_i.op)
        QEVT_CREATE_SQ:  op.kind = OP_CREATE;
        QEVT_DELETE_SQ:  op.kind = OP_DELETE;
        QEVT_CLEAR_FUNC: op.kind = OP_CLEAR;
        default:         op_valid = 1'b0;
      endcase
    end else if (pop_go) begin
      op.kind  = OP_POP;
      op.slot  = pop_head;
      op.func  = pop_func;
      op.cls   = pop_cls;
      op.drain = pop_drain;
    end else if (ret_take) begin
      op.kind = OP_RETURN;
      op.slot = ret_slot;
    end else if (lim_take) begin
      op.kind = OP_RETURN;
      op.slot = lim_slot;
    end else if (tfifo_pop) begin
      op.kind = OP_TAIL;
      op.slot = tfifo_q[0].slot;
      op.tail = tfifo_q[0].tail;
    end else begin
      op_valid = 1'b0;
    end
  end

  hn_sq_arbiter_stage2 #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_VQ  (NUM_VQ)
  ) u_stage2 (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .op_valid_i       (op_valid),
      .op_kind_i        (op.kind),
      .op_slot_i        (op.slot),
      .op_func_i        (op.func),
      .op_tail_i        (op.tail),
      .op_cls_i         (op.cls),
      .op_drain_i       (op.drain),
      .op_qsize_i       (op.qsize),
      .op_qid_i         (op.qid),
      .op_held_i        (s1_held),
      .func_fetch_en_i  (func_fetch_en_i),
      .func_room_i      (io_room),
      .func_admin_room_i(admin_room),
      .burst_i          (burst),
      .sq_cq_i          (sq_cq_i),
      .cq_room_i        (cq_room_i),
      .pop_func_i       (pop_func),
      .pop_cls_i        (pop_cls),
      .pop_head_o       (pop_head),
      .list_valid_o     (lvalid),
      .dead_listed_o    (dead_listed),
      .s2_valid_o       (s2_valid),
      .s2_pop_o         (s2_pop),
      .s2_push_o        (s2_push),
      .s2_create_o      (s2_create),
      .s2_delete_o      (s2_delete),
      .s2_slot_o        (s2_slot),
      .s2_func_o        (s2_func),
      .hold_o           (pop_hold),
      .unhold_o         (s2_unhold),
      .s2_held_i        (s2_held),
      .limit_full_i     (limit_full),
      .hold_limit_o     (hold_limit),
      .grant_o          (grant_load),
      .grant_qid_o      (grant_qid),
      .grant_cq_o       (grant_cq),
      .grant_head_o     (grant_head),
      .grant_count_o    (grant_count),
      .no_grant_o       (s2_no_grant),
      .unlinked_o       (unl_s2),
      .clear_match_o    (clear_match),
      .unlink_set_o     (unl_set)
  );

  // ==========================================================================
  // Parking cap and unlink reports
  // ==========================================================================

  hn_sq_arbiter_hold #(
      .NUM_VQ(NUM_VQ)
  ) u_hold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_slot_i      (vqidx_t'(op.slot)),
      .rd_held_o      (s1_held),
      .s2_slot_i      (vqidx_t'(s2_slot)),
      .s2_held_o      (s2_held),
      .hold_i         (pop_hold),
      .unhold_i       (s2_unhold),
      .grant_i        (grant_load),
      .create_i       (s2_create),
      .delete_i       (s2_delete),
      .clear_i        (clear_match),
      .limit_held_i   (limit_held),
      .sq_cq_i        (sq_cq_i),
      .cq_room_i      (cq_room_i),
      .cq_wake_i      (cq_wake_i),
      .cq_wake_valid_i(cq_wake_valid_i),
      .cq_wake_ready_o(cq_wake_ready_o),
      .ret_valid_o    (ret_valid),
      .ret_slot_o     (ret_slot),
      .ret_take_i     (ret_take),
      .busy_o         (hold_busy)
  );

  hn_sq_arbiter_limit #(
      .NUM_VQ(NUM_VQ)
  ) u_limit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_sq_i   (slot_sq_i),
      .limit_i     (cfg_fetch_sq_limit_i),
      .s2_slot_i   (s2_slot),
      .full_o      (limit_full),
      .hold_i      (hold_limit),
      .unhold_i    (s2_unhold),
      .clear_i     (clear_match),
      .limit_held_o(limit_held),
      .put_valid_o (lim_valid),
      .put_slot_o  (lim_slot),
      .put_take_i  (lim_take),
      .busy_o      (lim_busy)
  );

  hn_sq_arbiter_unlink #(
      .NUM_VQ(NUM_VQ)
  ) u_unlink (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s2_valid_i      (unl_s2),
      .s2_slot_i       (s2_slot),
      .pend_set_i      (unl_set),
      .unlinked_slot_o (unlinked_slot_o),
      .unlinked_valid_o(unlinked_valid_o),
      .busy_o          (unl_busy)
  );

  // ==========================================================================
  // Grant, reservation and charge outputs
  // ==========================================================================

  hn_sq_arbiter_out #(
      .NUM_FUNC(NUM_FUNC)
  ) u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (grant_load),
      .slot_i        (s2_slot),
      .func_i        (s2_func),
      .qid_i         (grant_qid),
      .cq_i          (grant_cq),
      .head_i        (grant_head),
      .count_i       (grant_count),
      .qevt_op_i     (qevt_i.op),
      .qevt_slot_i   (qevt_i.slot),
      .qevt_func_i   (qevt_i.func),
      .qevt_valid_i  (qevt_valid_i),
      .grant_o       (grant_o),
      .grant_valid_o (grant_valid_q),
      .grant_ready_i (grant_ready_i),
      .rsv_o         (rsv_o),
      .rsv_valid_o   (rsv_valid_q),
      .rsv_ready_i   (rsv_ready_i),
      .charge_o      (charge_o),
      .charge_valid_o(charge_valid_q),
      .charge_ready_i(charge_ready_i),
      .debit_valid_o (debit_valid_q),
      .debit_func_o  (debit_func_q),
      .debit_count_o (debit_count_q)
  );

  assign grant_valid_o = grant_valid_q;
  assign rsv_valid_o = rsv_valid_q;
  assign charge_valid_o = charge_valid_q;

  // ==========================================================================
  // Idle
  // ==========================================================================
  // Idle means every ready list is empty and nothing is queued, held or
  // waiting at an output. A listed SQ keeps the unit awake even while its
  // function has no room, because a change of room does not wake the unit.

  assign idle_o = !(|lvalid) && (tfifo_cnt_q == '0) && !s2_valid && sel_idle
               && !grant_valid_q && !rsv_valid_q && !unl_busy
               && !debit_valid_q && !hold_busy && !charge_valid_q && !lim_busy;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_KNOWN(a_grant_valid_known, grant_valid_o)
  `HN_ASSERT_KNOWN(a_rsv_valid_known, rsv_valid_o)
  `HN_ASSERT_KNOWN(a_unlinked_known, unlinked_valid_o)

  // Tail queue
  `HN_ASSERT(a_tfifo_overflow, tfifo_push |-> tfifo_cnt_q != 2'(TFIFO_DEPTH) || tfifo_pop)
  `HN_ASSERT(a_tfifo_underflow, tfifo_pop |-> tfifo_cnt_q != '0)

  // One pop in flight, and a grant only into free output registers
  `HN_ASSERT(a_one_pop, pop_go |-> !s2_pop)
  `HN_ASSERT(a_grant_free, grant_load |-> !grant_valid_q && !rsv_valid_q && !charge_valid_q)
  `HN_ASSERT(a_pop_stall_once, pop_valid && out_free && pop_stall |=> !pop_stall)

  // The fetch slots hold every earlier grant when a pop reaches stage two
  `HN_ASSERT(a_pop_after_grant, s2_pop |-> !grant_valid_q)
  /* verilator lint_on SYNCASYNCNET */

  `HN_COVER(c_pop_stall, pop_valid && out_free && pop_stall)
  `HN_COVER(c_admin_dest_full, !dest_room_i.admin && (|func_admin_room_i))
  `HN_COVER(c_io_dest_full, !dest_room_i.io && (|func_room_i))

endmodule
