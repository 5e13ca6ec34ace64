// ============================================================================
// hn_sq_arbiter_stage2.sv : list stage two, slot state and grant decision
// ============================================================================

`include "hn_assert.svh"

module hn_sq_arbiter_stage2
  import hn_pkg::*;
  import hn_sq_arbiter_pkg::*;
#(
    parameter  int unsigned NUM_FUNC = 64,
    parameter  int unsigned NUM_VQ   = 514,
    localparam int unsigned FIDX_W   = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1,
    localparam int unsigned VQ_IDX_W = $clog2(NUM_VQ)
) (
    input logic clk_i,
    input logic rst_ni,

    // Operation selected in stage one
    input logic               op_valid_i,
    input op_e                op_kind_i,
    input slot_t              op_slot_i,
    input logic  [FIDX_W-1:0] op_func_i,
    input qptr_t              op_tail_i,
    input cls_e               op_cls_i,
    input logic               op_drain_i,
    input qptr_t              op_qsize_i,
    input qid_t               op_qid_i,
    input logic               op_held_i,

    // Function state, settings and the rooms of the CQs
    input logic     [NUM_FUNC-1:0]      func_fetch_en_i,
    input logic     [NUM_FUNC-1:0]      func_room_i,
    input logic     [NUM_FUNC-1:0]      func_admin_room_i,
    input logic     [NUM_FUNC-1:0][2:0] burst_i,
    input cq_ref_t  [  NUM_VQ-1:0]      sq_cq_i,
    input cq_room_t [  NUM_VQ-1:0]      cq_room_i,

    // List a pop request names, and the lists of every function
    input  logic  [  FIDX_W-1:0]                pop_func_i,
    input  cls_e                                pop_cls_i,
    output slot_t                               pop_head_o,
    output logic  [NUM_FUNC-1:0][NUM_CLASS-1:0] list_valid_o,
    output logic  [NUM_FUNC-1:0]                dead_listed_o,

    // Operation in stage two
    output logic               s2_valid_o,
    output logic               s2_pop_o,
    output logic               s2_push_o,
    output logic               s2_create_o,
    output logic               s2_delete_o,
    output slot_t              s2_slot_o,
    output logic  [FIDX_W-1:0] s2_func_o,

    // Held bits, checked against their own copy in the hold unit
    output logic hold_o,
    output logic unhold_o,
    input  logic s2_held_i,

    // The SQ of stage two holds FETCH_SQ fetch slots or more
    input  logic limit_full_i,
    output logic hold_limit_o,

    // Grant, and pops that end without one
    output logic          grant_o,
    output qid_t          grant_qid_o,
    output cq_ref_t       grant_cq_o,
    output qptr_t         grant_head_o,
    output logic    [3:0] grant_count_o,
    output logic          no_grant_o,

    // Deleted SQs that leave their lists, and slots of a cleared function
    output logic              unlinked_o,
    output logic [NUM_VQ-1:0] clear_match_o,
    output logic [NUM_VQ-1:0] unlink_set_o
);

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

  // ==========================================================================
  // Stage registers and forwarding
  // ==========================================================================
  // The slot flags are read from flops in stage one and registered, and the
  // slot row is read from the slot RAM. Flags written by stage two to the
  // slot being read are forwarded from a register in the next cycle, as the
  // row is, to keep the burst size off this read. A function clear in stage
  // two is applied to the flags read in the next cycle as well. A clear never
  // writes a slot, so the two cannot meet.

  sq_flag_t  [NUM_VQ-1:0] sq_q;
  logic                   op2_valid_q;
  op_t                    op2_q;
  sq_flag_t               flag2_q;
  sq_flag_t               flag2;
  sq_flag_t               flag2_kept;
  logic                   flag_fwd_q;
  sq_flag_t               flag_fwd_data_q;
  logic                   flag_clear_q;
  fidx_t                  flag_clear_func_q;
  logic                   held2_q;
  logic                   held2;
  logic                   held_next;
  logic                   held_fwd_data_q;
  cq_ref_t                cq2_q;
  cq_room_t               room2;
  vqidx_t                 rd_addr;
  vqidx_t                 s2_slot;

  logic                   link_we;
  vqidx_t                 link_waddr;
  slot_t                  link_wdata;
  slot_t                  s2_next_link;
  logic                   row_we;
  sq_row_t                row_wdata;
  sq_row_t                s2_row;

  logic                   s2_writes;
  logic                   s2_tail;
  logic                   s2_create;
  logic                   s2_delete;
  logic                   s2_clear;
  logic                   s2_pop;
  logic                   s2_return;
  sq_state_t              s_state;
  sq_state_t              s2_next;
  fidx_t                  s2_lfunc;
  cls_e                   s2_lcls;

  assign rd_addr = vqidx_t'(op_slot_i);
  assign s2_slot = vqidx_t'(op2_q.slot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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
    end else begin
      op2_valid_q <= op_valid_i;
      if (op_valid_i) begin
        op2_q <= '{
            kind: op_kind_i,
            slot: op_slot_i,
            func: op_func_i,
            tail: op_tail_i,
            cls: op_cls_i,
            drain: op_drain_i,
            qsize: op_qsize_i,
            qid: op_qid_i
        };
        flag2_q <= sq_q[rd_addr];
        held2_q <= op_held_i;
        cq2_q <= sq_cq_i[rd_addr];
      end
      flag_fwd_q <= s2_writes && (s2_slot == rd_addr);
      flag_clear_q <= s2_clear;
      flag_clear_func_q <= op2_q.func;
      flag_fwd_data_q <= sq_flag_t'({
        s2_next.func, s2_next.cls, s2_next.valid, s2_next.dead, s2_next.listed
      });
      held_fwd_data_q <= held_next;
    end
  end

  // The slot RAM is read in stage one and written back here
  hn_sq_arbiter_rams #(
      .NUM_VQ(NUM_VQ),
      .ROW_W (ROW_W)
  ) u_rams (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .re_i        (op_valid_i),
      .raddr_i     (rd_addr),
      .row_o       (s2_row),
      .link_o      (s2_next_link),
      .row_we_i    (row_we),
      .row_waddr_i (s2_slot),
      .row_wdata_i (row_wdata),
      .link_we_i   (link_we),
      .link_waddr_i(link_waddr),
      .link_wdata_i(link_wdata)
  );

  always_comb begin
    flag2_kept = flag2_q;
    if (flag_clear_q && flag2_q.func == flag_clear_func_q) begin
      flag2_kept.listed = 1'b0;
      flag2_kept.valid  = 1'b0;
    end
  end

  assign flag2 = flag_fwd_q ? flag_fwd_data_q : flag2_kept;

  // The held bit goes the same way as the flags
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

  // ==========================================================================
  // Membership and grant
  // ==========================================================================

  logic             list_valid;
  logic             list_single;
  slot_t            list_head;

  // The small build leaves the top slot bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t            list_tail;
  /* verilator lint_on UNUSEDSIGNAL */

  logic             room;
  logic             pop_discard;
  logic             pop_hold;
  logic             pop_hold_cap;
  logic             pop_hold_limit;
  logic             pop_ready;
  logic             pop_rotate;
  logic             pop_remove;
  logic             pop_grant;
  logic             push_new;
  logic             push_return;
  logic             s2_unhold;

  logic  [QPTR_W:0] lin_avail;
  logic  [     6:0] to_page;
  logic  [     3:0] burst_lim;
  logic             io_cls;
  logic  [     3:0] count;
  logic  [QPTR_W:0] head_sum;
  qptr_t            new_head;

  assign s2_tail   = op2_valid_q && op2_q.kind == OP_TAIL;
  assign s2_create = op2_valid_q && op2_q.kind == OP_CREATE;
  assign s2_delete = op2_valid_q && op2_q.kind == OP_DELETE;
  assign s2_clear  = op2_valid_q && op2_q.kind == OP_CLEAR;
  assign s2_pop    = op2_valid_q && op2_q.kind == OP_POP;
  assign s2_return = op2_valid_q && op2_q.kind == OP_RETURN;

  // A pop works on its own list, a push on the list of its slot
  assign s2_lfunc  = s2_pop ? op2_q.func : s_state.func;
  assign s2_lcls   = s2_pop ? op2_q.cls : s_state.cls;

  // Burst size: entries up to the tail or the queue end, the 4 KiB page,
  // the arbitration burst, and one for an admin SQ
  always_comb begin
    lin_avail = (s_state.tail >= s_state.head)
              ? {1'b0, s_state.tail} - {1'b0, s_state.head}
              : {1'b0, s2_row.qsize} + 1'b1 - {1'b0, s_state.head};
    to_page = 7'd64 - {1'b0, s_state.head[5:0]};
    burst_lim = (burst_i[op2_q.func] >= 3'd3) ? 4'(MAX_BURST_SQE) : 4'(1 << burst_i[op2_q.func]);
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
    pop_hold_cap = s2_pop && list_valid && !pop_discard && (room2 == '0);
    pop_ready = s2_pop && list_valid && !pop_discard && !op2_q.drain
             && func_fetch_en_i[op2_q.func] && room && (count != '0) && !pop_hold_cap;

    // An SQ at its fetch limit is held aside like one whose CQ is capped
    pop_hold_limit = pop_ready && limit_full_i;
    pop_hold = pop_hold_cap || pop_hold_limit;
    pop_grant = pop_ready && !limit_full_i;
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

    no_grant_o = s2_pop && !op2_q.drain && !pop_grant;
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
    link_waddr = vqidx_t'(list_tail);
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

  // ==========================================================================
  // Slot flags and lists
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_VQ; s++) begin
        sq_q[s] <= '0;
      end
    end else begin
      if (s2_writes) begin
        sq_q[s2_slot] <= sq_flag_t'({
          s2_next.func, s2_next.cls, s2_next.valid, s2_next.dead, s2_next.listed
        });
      end

      // A function clear drops its SQs with its lists in one step
      if (s2_clear) begin
        for (int unsigned s = 0; s < NUM_VQ; s++) begin
          if (clear_match_o[s]) begin
            sq_q[s].listed <= 1'b0;
            sq_q[s].valid  <= 1'b0;
          end
        end
      end
    end
  end

  hn_sq_arbiter_lists #(
      .NUM_FUNC (NUM_FUNC),
      .NUM_CLASS(NUM_CLASS)
  ) u_lists (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pop_func_i      (pop_func_i),
      .pop_cls_i       (pop_cls_i),
      .pop_head_o      (pop_head_o),
      .s2_func_i       (s2_lfunc),
      .s2_cls_i        (s2_lcls),
      .s2_list_valid_o (list_valid),
      .s2_list_head_o  (list_head),
      .s2_list_tail_o  (list_tail),
      .s2_list_single_o(list_single),
      .push_i          (push_new),
      .rotate_i        (pop_rotate),
      .remove_i        (pop_remove),
      .slot_i          (op2_q.slot),
      .next_link_i     (s2_next_link),
      .clear_i         (s2_clear),
      .clear_func_i    (op2_q.func),
      .dead_inc_i      (s2_delete && s_state.listed && !s_state.dead),
      .dead_inc_func_i (s_state.func),
      .dead_dec_i      (pop_discard && s_state.dead),
      .dead_dec_func_i (op2_q.func),
      .list_valid_o    (list_valid_o),
      .dead_listed_o   (dead_listed_o)
  );

  // Slots of a function being cleared, and its deleted slots still listed
  always_comb begin
    for (int unsigned s = 0; s < NUM_VQ; s++) begin
      clear_match_o[s] = s2_clear && (sq_q[s].func == op2_q.func);
      unlink_set_o[s]  = clear_match_o[s] && sq_q[s].dead && sq_q[s].listed;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign s2_valid_o    = op2_valid_q;
  assign s2_pop_o      = s2_pop;
  assign s2_push_o     = s2_tail || s2_return;
  assign s2_create_o   = s2_create;
  assign s2_delete_o   = s2_delete;
  assign s2_slot_o     = op2_q.slot;
  assign s2_func_o     = op2_q.func;
  assign hold_o        = pop_hold;
  assign hold_limit_o  = pop_hold_limit;
  assign unhold_o      = s2_unhold;
  assign grant_o       = pop_grant;
  assign grant_qid_o   = s2_row.qid;
  assign grant_cq_o    = cq2_q;
  assign grant_head_o  = s_state.head;
  assign grant_count_o = count;
  assign unlinked_o    = (s2_delete && !s_state.listed) || (pop_discard && s_state.dead);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Every live SQ with entries is on a ready list. The pointers sit in RAM,
  // so the invariant is checked on each slot write. A function clear only
  // drops valid bits, which keeps it. A slot held aside by the parking cap
  // is listed or held, never both.
  logic r2_ok;

  assign r2_ok = !s2_next.valid || s2_next.dead || (s2_next.tail == s2_next.head) || s2_next.listed
              || held_next;

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  // Grants stay inside one wrap and one 4 KiB page of the queue
  `HN_ASSERT(a_grant_count, pop_grant |-> count inside {[4'd1 : 4'(MAX_BURST_SQE)]})
  `HN_ASSERT(a_grant_page, pop_grant |-> {1'b0, s_state.head[5:0]} + 7'(count) <= 7'd64)
  `HN_ASSERT(a_grant_wrap, pop_grant |-> head_sum <= {1'b0, s2_row.qsize} + 1'b1)
  `HN_ASSERT(a_grant_avail, pop_grant |-> s_state.tail != s_state.head)
  `HN_ASSERT(a_grant_enabled, pop_grant |-> func_fetch_en_i[op2_q.func])

  // A grant never passes the room of its CQ
  `HN_ASSERT(a_grant_room, pop_grant |-> count <= room2)

  // The popped slot is the list head, one list per slot
  `HN_ASSERT(a_pop_head, s2_pop && list_valid |-> op2_q.slot == list_head)
  `HN_ASSERT(a_pop_listed, s2_pop && list_valid |-> s_state.listed)
  `HN_ASSERT(a_push_once, push_new |-> !s_state.listed)
  `HN_ASSERT(a_create_unlisted, s2_create |-> !s_state.listed)
  `HN_ASSERT(a_delete_once, s2_delete |-> !s_state.dead)
  `HN_ASSERT(a_state_fresh, op2_valid_q && op2_q.kind != OP_CLEAR |-> flag2 == sq_q[s2_slot])
  `HN_ASSERT(a_r2_listed, s2_writes |-> r2_ok)
  `HN_ASSERT(a_held_fresh, op2_valid_q && op2_q.kind != OP_CLEAR |-> held2 == s2_held_i)
  `HN_ASSERT(a_held_unlisted, pop_hold |-> pop_remove && !pop_grant)
  `HN_ASSERT(a_admin_one, pop_grant && !io_cls |-> count == 4'd1)
  /* verilator lint_on SYNCASYNCNET */

  `HN_COVER(c_pop_rotate, pop_rotate && pop_grant)
  `HN_COVER(c_pop_discard_dead, pop_discard && s_state.dead)
  `HN_COVER(c_state_fwd, flag_fwd_q && op2_valid_q)
  `HN_COVER(c_pop_hold, pop_hold)
  `HN_COVER(c_pop_hold_admin, pop_hold && !io_cls)
  `HN_COVER(c_pop_hold_limit, pop_hold_limit)
  `HN_COVER(c_pop_hold_limit_admin, pop_hold_limit && !io_cls)
  `HN_COVER(c_return_push, push_return)
  `HN_COVER(c_grant_room, pop_grant && io_cls && (count == room2) && (room2 < 4'(MAX_BURST_SQE)))

endmodule
