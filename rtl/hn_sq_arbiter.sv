// ============================================================================
// hn_sq_arbiter.sv : ready lists and SQ arbitration
// ============================================================================

`include "hn_assert.svh"

module hn_sq_arbiter
  import hn_pkg::*;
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
  localparam int unsigned NUM_CLASS = 5;
  localparam int unsigned DEAD_W = $clog2(VF_MAX_VQ + 1);
  localparam int unsigned TFIFO_DEPTH = 2;

  typedef logic [FIDX_W-1:0] fidx_t;
  typedef logic [VQ_IDX_W-1:0] vqidx_t;

  typedef enum logic [2:0] {
    CLS_ADMIN  = 3'd0,
    CLS_URGENT = 3'd1,
    CLS_HIGH   = 3'd2,
    CLS_MEDIUM = 3'd3,
    CLS_LOW    = 3'd4
  } cls_e;

  typedef enum logic [2:0] {
    OP_TAIL,
    OP_CREATE,
    OP_DELETE,
    OP_CLEAR,
    OP_POP,
    OP_RETURN
  } op_e;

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

  // Per-SQ flags in flops, because a function clear touches every slot
  typedef struct packed {
    fidx_t func;
    cls_e  cls;
    logic  valid;
    logic  dead;
    logic  listed;
  } sq_flag_t;

  // Per-SQ pointers and creation fields in the slot RAM
  typedef struct packed {
    qptr_t qsize;
    qid_t  qid;
    qptr_t tail;
    qptr_t head;
  } sq_row_t;

  // Slot state as one operation sees it
  typedef struct packed {
    qptr_t tail;
    qptr_t head;
    fidx_t func;
    cls_e  cls;
    logic  valid;
    logic  dead;
    logic  listed;
  } sq_state_t;

  localparam int unsigned ROW_W = $bits(sq_row_t);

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

  // ==========================================================================
  // State
  // ==========================================================================

  sq_flag_t [  NUM_VQ-1:0]                sq_q;
  slot_t    [NUM_FUNC-1:0][NUM_CLASS-1:0] lhead_q;
  slot_t    [NUM_FUNC-1:0][NUM_CLASS-1:0] ltail_q;
  logic     [NUM_FUNC-1:0][NUM_CLASS-1:0] lvalid_q;
  logic     [NUM_FUNC-1:0][   DEAD_W-1:0] dead_cnt_q;
  logic     [NUM_FUNC-1:0]                dead_listed;
  logic     [  NUM_VQ-1:0]                clear_match;
  logic     [  NUM_VQ-1:0]                unl_set;
  logic                                   unl_busy;

  // SQs held aside while their CQ is at its parking cap
  logic                                   s1_held;
  logic                                   s2_held;
  logic                                   held2_q;
  logic                                   held2;
  logic                                   held_next;
  logic                                   held_fwd_data_q;
  logic                                   s2_return;
  cq_ref_t                                cq2_q;
  cq_room_t                               room2;
  logic                                   ret_valid;
  slot_t                                  ret_slot;
  logic                                   ret_take;
  logic                                   hold_busy;
  logic                                   pop_hold;
  logic                                   s2_unhold;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      dead_listed[f] = (dead_cnt_q[f] != '0);
    end
  end

  // ==========================================================================
  // Tail event queue
  // ==========================================================================
  // Tail events wait in a two-entry queue, so their ready never depends on a
  // context event arriving in the same cycle.

  sq_tail_evt_t [TFIFO_DEPTH-1:0] tfifo_q;
  logic         [            1:0] tfifo_cnt_q;
  logic                           tfifo_push;
  logic                           tfifo_pop;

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

  logic                      op2_valid_q;
  op_t                       op2_q;
  logic                      pop_valid;
  fidx_t                     pop_func;
  logic  [         2:0]      pop_cls_raw;
  cls_e                      pop_cls;
  logic                      pop_drain;
  logic                      pop_go;
  logic  [NUM_FUNC-1:0][2:0] burst;
  logic                      sel_idle;
  logic                      grant_load;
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
      .func_room_i      (func_room_i),
      .func_admin_room_i(func_admin_room_i),
      .list_valid_i     (lvalid_q),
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
      .no_grant_func_i  (op2_q.func),
      .rsv_taken_i      (rsv_valid_q && rsv_ready_i),
      .rsv_func_i       (fidx(rsv_o.func)),
      .idle_o           (sel_idle)
  );

  // ==========================================================================
  // List stage one: operation select and reads
  // ==========================================================================
  // One operation a cycle, context events first, then pops, then tail
  // events. Context events are never held. The slot state is read here, with
  // the result of stage two forwarded when it works on the same slot.

  logic      op_valid;
  op_t       op;
  sq_flag_t  flag2_q;
  sq_flag_t  flag2;
  sq_flag_t  flag2_kept;
  logic      flag_fwd_q;
  sq_flag_t  flag_fwd_data_q;
  logic      flag_clear_q;
  fidx_t     flag_clear_func_q;
  logic      pop_stall;
  logic      out_free;
  slot_t     pop_head;
  vqidx_t    rd_addr;
  vqidx_t    s2_slot;
  sq_flag_t  s1_flag;

  logic      link_we;
  vqidx_t    link_waddr;
  slot_t     link_wdata;
  slot_t     link_rdata;
  logic      link_fwd_q;
  slot_t     link_fwd_data_q;

  logic      row_we;
  sq_row_t   row_wdata;
  sq_row_t   row_rdata;
  logic      row_fwd_q;
  sq_row_t   row_fwd_data_q;
  sq_row_t   s2_row;

  logic      s2_writes;
  logic      s2_tail;
  sq_state_t s_state;
  sq_state_t s2_next;
  logic      s2_clear;
  fidx_t     s2_lfunc;
  cls_e      s2_lcls;

  // A pop waits for the charge of the last grant to be taken, so its CQ's
  // room includes that grant when the pop reaches stage two
  assign out_free  = (!grant_valid_q || grant_ready_i) && (!rsv_valid_q || rsv_ready_i)
                  && (!charge_valid_q || charge_ready_i)
                  && !(op2_valid_q && op2_q.kind == OP_POP);

  // A tail event in stage two may push its slot onto the empty list that a
  // pop is about to read. Whether it pushes depends on the fetch head read
  // from the slot RAM, so a pop of an empty list waits a cycle behind any
  // tail event instead of taking the head from stage two. Tail events are
  // held in that cycle too, so the pop goes in the next one. A return pushes
  // like a tail event and is handled the same way.
  assign pop_stall = (s2_tail || s2_return) && !lvalid_q[pop_func][pop_cls];
  assign pop_go = ready_q && pop_valid && !qevt_valid_i && out_free && !pop_stall;
  assign ret_take = ready_q && ret_valid && !qevt_valid_i && !pop_go
                 && !(pop_valid && out_free && pop_stall);
  assign tfifo_pop = ready_q && (tfifo_cnt_q != '0) && !qevt_valid_i && !pop_go && !ret_take
                  && !(pop_valid && out_free && pop_stall);

  assign pop_head = lhead_q[pop_func][pop_cls];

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
    end else if (tfifo_pop) begin
      op.kind = OP_TAIL;
      op.slot = tfifo_q[0].slot;
      op.tail = tfifo_q[0].tail;
    end else begin
      op_valid = 1'b0;
    end
  end

  assign rd_addr = vqidx_t'(op.slot);

  // Flags written by stage two to the slot being read are forwarded from a
  // register in the next cycle, as the row is, to keep the burst size off
  // this read. A function clear in stage two is applied to the flags read
  // here in the next cycle as well. A clear never writes a slot, so the two
  // cannot meet.
  assign s1_flag = sq_q[rd_addr];

  // The held bit goes the same way as the flags, from hn_sq_arbiter_hold

  // The slot RAM is read here and written back by stage two. A write to the
  // slot being read returns the old row, so the new one is forwarded.
  hn_ram_1r1w #(
      .DEPTH(NUM_VQ),
      .WIDTH(ROW_W)
  ) u_row_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (op_valid),
      .raddr_i(rd_addr),
      .rdata_o(row_rdata),
      .we_i   (row_we),
      .waddr_i(s2_slot),
      .wdata_i(row_wdata)
  );

  hn_ram_1r1w #(
      .DEPTH(NUM_VQ),
      .WIDTH(SLOT_W)
  ) u_link_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (op_valid),
      .raddr_i(rd_addr),
      .rdata_o(link_rdata),
      .we_i   (link_we),
      .waddr_i(link_waddr),
      .wdata_i(link_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q           <= 1'b0;
      op2_valid_q       <= 1'b0;
      op2_q             <= '0;
      flag2_q           <= '0;
      flag_fwd_q        <= 1'b0;
      flag_fwd_data_q   <= '0;
      flag_clear_q      <= 1'b0;
      flag_clear_func_q <= '0;
      held2_q           <= 1'b0;
      held_fwd_data_q   <= 1'b0;
      cq2_q             <= '0;
      link_fwd_q        <= 1'b0;
      link_fwd_data_q   <= '0;
      row_fwd_q         <= 1'b0;
      row_fwd_data_q    <= '0;
    end else begin
      ready_q     <= 1'b1;
      op2_valid_q <= op_valid;
      if (op_valid) begin
        op2_q   <= op;
        flag2_q <= s1_flag;
        held2_q <= s1_held;
        cq2_q   <= sq_cq_i[rd_addr];
      end
      flag_fwd_q <= s2_writes && (s2_slot == rd_addr);
      flag_clear_q <= s2_clear;
      flag_clear_func_q <= op2_q.func;
      flag_fwd_data_q <= sq_flag_t'({
        s2_next.func, s2_next.cls, s2_next.valid, s2_next.dead, s2_next.listed
      });
      held_fwd_data_q <= held_next;
      link_fwd_q <= link_we && (link_waddr == rd_addr);
      link_fwd_data_q <= link_wdata;
      row_fwd_q <= row_we && (s2_slot == rd_addr);
      row_fwd_data_q <= row_wdata;
    end
  end

  // ==========================================================================
  // List stage two: membership, grant and list update
  // ==========================================================================

  slot_t             s2_next_link;
  logic              list_valid;
  logic              list_single;
  vqidx_t            list_tail;

  logic              s2_create;
  logic              s2_delete;
  logic              s2_pop;
  logic              room;
  logic              pop_discard;
  logic              pop_rotate;
  logic              pop_remove;
  logic              pop_grant;
  logic              push_new;
  logic              push_return;

  logic   [QPTR_W:0] lin_avail;
  logic   [     6:0] to_page;
  logic   [     3:0] burst_lim;
  logic              io_cls;
  logic   [     3:0] count;
  logic   [QPTR_W:0] head_sum;
  qptr_t             new_head;
  logic              unl_s2;

  assign s2_slot      = vqidx_t'(op2_q.slot);
  assign s2_next_link = link_fwd_q ? link_fwd_data_q : link_rdata;
  assign s2_row       = row_fwd_q ? row_fwd_data_q : row_rdata;

  always_comb begin
    flag2_kept = flag2_q;
    if (flag_clear_q && flag2_q.func == flag_clear_func_q) begin
      flag2_kept.listed = 1'b0;
      flag2_kept.valid  = 1'b0;
    end
  end

  assign flag2 = flag_fwd_q ? flag_fwd_data_q : flag2_kept;

  always_comb begin
    held2 = flag_fwd_q ? held_fwd_data_q : held2_q;
    if (!flag_fwd_q && flag_clear_q && flag2_q.func == flag_clear_func_q) begin
      held2 = 1'b0;
    end
  end

  always_comb begin
    s_state        = '0;
    s_state.tail   = s2_row.tail;
    s_state.head   = s2_row.head;
    s_state.func   = flag2.func;
    s_state.cls    = flag2.cls;
    s_state.valid  = flag2.valid;
    s_state.dead   = flag2.dead;
    s_state.listed = flag2.listed;
  end

  assign s2_tail     = op2_valid_q && op2_q.kind == OP_TAIL;
  assign s2_create   = op2_valid_q && op2_q.kind == OP_CREATE;
  assign s2_delete   = op2_valid_q && op2_q.kind == OP_DELETE;
  assign s2_clear    = op2_valid_q && op2_q.kind == OP_CLEAR;
  assign s2_pop      = op2_valid_q && op2_q.kind == OP_POP;
  assign s2_return   = op2_valid_q && op2_q.kind == OP_RETURN;

  // A pop works on its own list, a push on the list of its slot
  assign s2_lfunc    = s2_pop ? op2_q.func : s_state.func;
  assign s2_lcls     = s2_pop ? op2_q.cls : s_state.cls;
  assign list_valid  = lvalid_q[s2_lfunc][s2_lcls];
  assign list_tail   = vqidx_t'(ltail_q[s2_lfunc][s2_lcls]);
  assign list_single = lhead_q[s2_lfunc][s2_lcls] == ltail_q[s2_lfunc][s2_lcls];

  // Burst size: entries up to the tail or the queue end, the 4 KiB page,
  // the arbitration burst, and one for an admin SQ
  always_comb begin
    lin_avail = (s_state.tail >= s_state.head)
              ? {1'b0, s_state.tail} - {1'b0, s_state.head}
              : {1'b0, s2_row.qsize} + 1'b1 - {1'b0, s_state.head};
    to_page = 7'd64 - {1'b0, s_state.head[5:0]};
    burst_lim = (burst[op2_q.func] >= 3'd3) ? 4'(MAX_BURST_SQE) : 4'(1 << burst[op2_q.func]);
    if (!io_cls) begin
      burst_lim = 4'd1;
    end else if (room2 < burst_lim) begin
      burst_lim = room2;
    end
    count = burst_lim;
    if (lin_avail < (QPTR_W + 1)'(count)) begin
      count = 4'(lin_avail);
    end
    if (to_page < 7'(count)) begin
      count = 4'(to_page);
    end
    head_sum = {1'b0, s_state.head} + (QPTR_W + 1)'(count);
    new_head = (head_sum == {1'b0, s2_row.qsize} + 1'b1) ? '0 : head_sum[QPTR_W-1:0];
  end

  assign room = (op2_q.cls == CLS_ADMIN) ? func_admin_room_i[op2_q.func] : func_room_i[op2_q.func];

  // Room of the SQ's CQ under its parking cap, read as the slot RAM is
  assign io_cls = (op2_q.cls != CLS_ADMIN);
  assign room2 = cq_room_i[vqidx_t'(cq2_q.slot)];

  always_comb begin
    pop_discard = s2_pop && list_valid
               && (s_state.dead || !s_state.valid || s_state.func != op2_q.func);
    pop_hold = s2_pop && list_valid && !pop_discard && (room2 == '0);
    pop_grant   = s2_pop && list_valid && !pop_discard && !op2_q.drain
               && func_fetch_en_i[op2_q.func] && room && (count != '0) && !pop_hold;
    pop_rotate  = s2_pop && list_valid && !pop_discard && !pop_hold
               && (pop_grant ? (new_head != s_state.tail)
                             : (op2_q.drain || !func_fetch_en_i[op2_q.func] || !room));
    pop_remove = s2_pop && list_valid && !pop_rotate;
    push_return = s2_return && held2 && s_state.valid && !s_state.dead && !s_state.listed
               && (s_state.tail != s_state.head);
    push_new    = (s2_tail && s_state.valid && !s_state.dead && !s_state.listed && !held2
                   && (op2_q.tail != s_state.head)) || push_return;
    s2_unhold = held2 && (s2_return || s2_delete || s2_create);
    held_next = (held2 || pop_hold) && !s2_unhold;

    s2_no_grant = s2_pop && !op2_q.drain && !pop_grant;
    s2_writes = s2_tail || s2_create || s2_delete || (s2_pop && list_valid) || s2_return;
  end

  // Slot state after this operation
  always_comb begin
    s2_next = s_state;
    if (s2_tail) begin
      s2_next.tail = op2_q.tail;
      if (push_new) begin
        s2_next.listed = 1'b1;
      end
    end
    if (s2_create) begin
      s2_next.tail   = '0;
      s2_next.head   = '0;
      s2_next.func   = op2_q.func;
      s2_next.cls    = op2_q.cls;
      s2_next.valid  = 1'b1;
      s2_next.dead   = 1'b0;
      s2_next.listed = 1'b0;
    end
    if (s2_delete) begin
      s2_next.dead = 1'b1;
    end
    if (pop_grant) begin
      s2_next.head = new_head;
    end
    if (pop_remove) begin
      s2_next.listed = 1'b0;
    end
    if (push_return) begin
      s2_next.listed = 1'b1;
    end
  end

  // Link writes: a push appends after the old tail, and a rotation moves the
  // popped head behind the tail
  always_comb begin
    link_we    = 1'b0;
    link_waddr = list_tail;
    link_wdata = op2_q.slot;
    if ((push_new && list_valid) || (pop_rotate && !list_single)) begin
      link_we = 1'b1;
    end
  end

  // Creation fields are written by a create and carried over by the rest
  always_comb begin
    row_we    = s2_writes;
    row_wdata = s2_row;
    if (s2_create) begin
      row_wdata.qsize = op2_q.qsize;
      row_wdata.qid   = op2_q.qid;
    end
    row_wdata.tail = s2_next.tail;
    row_wdata.head = s2_next.head;
  end

  assign grant_load = pop_grant;
  assign unl_s2     = (s2_delete && !s_state.listed) || (pop_discard && s_state.dead);

  // ==========================================================================
  // State update
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_VQ; s++) begin
        sq_q[s] <= '0;
      end
      lhead_q    <= '0;
      ltail_q    <= '0;
      lvalid_q   <= '0;
      dead_cnt_q <= '0;
    end else begin
      if (s2_writes) begin
        sq_q[s2_slot] <= sq_flag_t'({
          s2_next.func, s2_next.cls, s2_next.valid, s2_next.dead, s2_next.listed
        });
      end
      if (s2_delete && s_state.listed && !s_state.dead) begin
        dead_cnt_q[s_state.func] <= dead_cnt_q[s_state.func] + 1'b1;
      end
      if (pop_discard && s_state.dead) begin
        dead_cnt_q[op2_q.func] <= dead_cnt_q[op2_q.func] - 1'b1;
      end

      // List heads and tails
      if (push_new) begin
        ltail_q[s2_lfunc][s2_lcls] <= op2_q.slot;
        if (!list_valid) begin
          lhead_q[s2_lfunc][s2_lcls]  <= op2_q.slot;
          lvalid_q[s2_lfunc][s2_lcls] <= 1'b1;
        end
      end
      if (pop_rotate && !list_single) begin
        lhead_q[s2_lfunc][s2_lcls] <= s2_next_link;
        ltail_q[s2_lfunc][s2_lcls] <= op2_q.slot;
      end
      if (pop_remove) begin
        if (list_single) begin
          lvalid_q[s2_lfunc][s2_lcls] <= 1'b0;
        end else begin
          lhead_q[s2_lfunc][s2_lcls] <= s2_next_link;
        end
      end

      // A function clear drops its lists and its SQs in one step. Deleted
      // SQs still listed are left to the unlink scan.
      if (s2_clear) begin
        lvalid_q[op2_q.func]   <= '0;
        dead_cnt_q[op2_q.func] <= '0;
        for (int unsigned s = 0; s < NUM_VQ; s++) begin
          if (clear_match[s]) begin
            sq_q[s].listed <= 1'b0;
            sq_q[s].valid  <= 1'b0;
          end
        end
      end
    end
  end

  // Slots of a function being cleared, and its deleted slots still listed
  always_comb begin
    for (int unsigned s = 0; s < NUM_VQ; s++) begin
      clear_match[s] = s2_clear && (sq_q[s].func == op2_q.func);
      unl_set[s]     = clear_match[s] && sq_q[s].dead && sq_q[s].listed;
    end
  end

  // ==========================================================================
  // Parking cap and unlink reports
  // ==========================================================================

  hn_sq_arbiter_hold #(
      .NUM_VQ(NUM_VQ)
  ) u_hold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_slot_i      (rd_addr),
      .rd_held_o      (s1_held),
      .s2_slot_i      (s2_slot),
      .s2_held_o      (s2_held),
      .hold_i         (pop_hold),
      .unhold_i       (s2_unhold),
      .grant_i        (pop_grant),
      .create_i       (s2_create),
      .delete_i       (s2_delete),
      .clear_i        (clear_match),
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

  hn_sq_arbiter_unlink #(
      .NUM_VQ(NUM_VQ)
  ) u_unlink (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s2_valid_i      (unl_s2),
      .s2_slot_i       (op2_q.slot),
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
      .slot_i        (op2_q.slot),
      .func_i        (op2_q.func),
      .qid_i         (s2_row.qid),
      .cq_i          (cq2_q),
      .head_i        (s_state.head),
      .count_i       (count),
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

  assign idle_o = !(|lvalid_q) && (tfifo_cnt_q == '0) && !op2_valid_q && sel_idle
               && !grant_valid_q && !rsv_valid_q && !unl_busy
               && !debit_valid_q && !hold_busy && !charge_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Every live SQ with entries is on a ready list. The pointers sit in RAM,
  // so the invariant is checked on each slot write. A function clear only
  // drops valid bits, which keeps it.
  logic r2_ok;

  assign r2_ok = !s2_next.valid || s2_next.dead || (s2_next.tail == s2_next.head) || s2_next.listed
              || held_next;

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_KNOWN(a_grant_valid_known, grant_valid_o)
  `HN_ASSERT_KNOWN(a_rsv_valid_known, rsv_valid_o)
  `HN_ASSERT_KNOWN(a_unlinked_known, unlinked_valid_o)

  // Tail queue
  `HN_ASSERT(a_tfifo_overflow, tfifo_push |-> tfifo_cnt_q != 2'(TFIFO_DEPTH) || tfifo_pop)
  `HN_ASSERT(a_tfifo_underflow, tfifo_pop |-> tfifo_cnt_q != '0)

  // Grants stay inside one wrap and one 4 KiB page of the queue
  `HN_ASSERT(a_grant_count, grant_load |-> count inside {[4'd1 : 4'(MAX_BURST_SQE)]})
  `HN_ASSERT(a_grant_page, grant_load |-> {1'b0, s_state.head[5:0]} + 7'(count) <= 7'd64)
  `HN_ASSERT(a_grant_wrap, grant_load |-> head_sum <= {1'b0, s2_row.qsize} + 1'b1)
  `HN_ASSERT(a_grant_avail, grant_load |-> s_state.tail != s_state.head)
  `HN_ASSERT(a_grant_enabled, grant_load |-> func_fetch_en_i[op2_q.func])
  `HN_ASSERT(a_grant_free, grant_load |-> !grant_valid_q && !rsv_valid_q && !charge_valid_q)

  // A grant never passes the room of its CQ
  `HN_ASSERT(a_grant_room, grant_load |-> count <= room2)

  // One pop in flight, the popped slot is the list head, one list per slot
  `HN_ASSERT(a_one_pop, pop_go |-> !(op2_valid_q && op2_q.kind == OP_POP))
  `HN_ASSERT(a_pop_head, s2_pop && list_valid |-> op2_q.slot == lhead_q[s2_lfunc][s2_lcls])
  `HN_ASSERT(a_pop_listed, s2_pop && list_valid |-> s_state.listed)
  `HN_ASSERT(a_push_once, push_new |-> !s_state.listed)
  `HN_ASSERT(a_create_unlisted, s2_create |-> !s_state.listed)
  `HN_ASSERT(a_delete_once, s2_delete |-> !s_state.dead)
  `HN_ASSERT(a_dead_count, pop_discard && s_state.dead |-> dead_cnt_q[op2_q.func] != '0)
  `HN_ASSERT(a_state_fresh, op2_valid_q && op2_q.kind != OP_CLEAR |-> flag2 == sq_q[s2_slot])
  `HN_ASSERT(a_pop_stall_once, pop_valid && out_free && pop_stall |=> !pop_stall)
  `HN_ASSERT(a_r2_listed, s2_writes |-> r2_ok)
  `HN_ASSERT(a_held_fresh, op2_valid_q && op2_q.kind != OP_CLEAR |-> held2 == s2_held)
  `HN_ASSERT(a_held_unlisted, pop_hold |-> pop_remove && !pop_grant)
  `HN_ASSERT(a_admin_one, pop_grant && !io_cls |-> count == 4'd1)
  /* verilator lint_on SYNCASYNCNET */

  `HN_COVER(c_pop_rotate, pop_rotate && pop_grant)
  `HN_COVER(c_pop_discard_dead, pop_discard && s_state.dead)
  `HN_COVER(c_link_fwd, link_fwd_q && s2_pop)
  `HN_COVER(c_pop_stall, pop_valid && out_free && pop_stall)
  `HN_COVER(c_state_fwd, flag_fwd_q && op2_valid_q)
  `HN_COVER(c_row_fwd, row_fwd_q && op2_valid_q)
  `HN_COVER(c_pop_hold, pop_hold)
  `HN_COVER(c_pop_hold_admin, pop_hold && !io_cls)
  `HN_COVER(c_return_push, push_return)
  `HN_COVER(c_grant_room, grant_load && io_cls && (count == room2) && (room2 < 4'(MAX_BURST_SQE)))

endmodule
