// ============================================================================
// hn_prp_engine_park.sv : park slots for chunks waiting on list lines
// ============================================================================

`include "hn_assert.svh"

module hn_prp_engine_park
  import hn_pkg::*;
  import hn_prp_engine_pkg::kick_e;
  import hn_prp_engine_pkg::KICK_BOUND;
  import hn_prp_engine_pkg::KICK_EXH;
  import hn_prp_engine_pkg::KICK_CREDIT;
  import hn_prp_engine_pkg::KICK_DEXH;
  import hn_prp_engine_pkg::KICK_TOTAL;
  import hn_prp_engine_pkg::EXH_TRIES;
#(
    parameter  int unsigned NUM_FUNC  = 64,
    parameter  int unsigned NUM_LINES = 8,
    parameter  int unsigned NUM_PARK  = 4,
    parameter  int unsigned NUM_HELD  = 3,
    parameter  int unsigned REQ_W     = 8,
    localparam int unsigned PARK_W    = $clog2(NUM_PARK),
    localparam int unsigned COUNT_W   = $clog2(NUM_PARK + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Replay toward stage 0
    input  logic [NUM_LINES-1:0] line_pend_i,
    input  logic [ NUM_HELD-1:0] held_valid_i,
    input  tag_t [ NUM_HELD-1:0] held_tag_i,
    output logic                 replay_valid_o,
    output logic [   PARK_W-1:0] replay_slot_o,
    output logic [    REQ_W-1:0] replay_req_o,
    input  logic                 replay_take_i,
    output logic [  COUNT_W-1:0] free_count_o,

    // Stage 3 lookup and updates
    input  tag_t                 s3_tag_i,
    input  logic                 s3_replay_i,
    input  logic [   PARK_W-1:0] s3_slot_i,
    output logic                 older_parked_o,
    input  logic                 park_new_i,
    input  logic [    REQ_W-1:0] park_req_i,
    input  logic [NUM_LINES-1:0] park_wait_i,
    input  logic                 repark_i,
    input  logic                 release_i,

    // Waits without a line: read bound, line exhaustion, read credit
    input  logic                 line_event_i,
    input  logic                 dline_event_i,
    input  func_t                s3_func_i,
    input  logic [ NUM_FUNC-1:0] read_end_i,
    input  logic [ NUM_FUNC-1:0] credit_i,
    input  logic                 credit_any_i,
    input  logic [ NUM_FUNC-1:0] reads_due_i,
    input  logic                 reads_any_i,
    input  logic                 park_kick_i,
    input  kick_e                park_kind_i,
    input  logic                 park_exh_i,
    input  logic                 park_dexh_i,
    input  logic                 alloc_i,
    input  logic                 dalloc_i,
    input  logic [          1:0] park_need_i,
    input  logic                 head_push_i,
    input  logic                 park_half_i,
    input  logic                 func_short_i,
    input  logic                 reads_push_i,
    input  logic [READ_LIMIT_W-1:0] read_limit_i,
    output logic                 exh_gate_o,
    output logic                 exh_none_o,
    output logic                 exh_oldest_o,
    output logic                 exh_head_o,
    output logic                 dexh_gate_o,
    output logic                 dexh_head_o,

    // Order of the function in stage 3, and head of the read slot wait order
    output logic                 func_behind_o,
    output logic                 order_valid_o,
    output logic [   PARK_W-1:0] order_slot_o,
    output func_t                order_func_o,
    output logic [          1:0] order_need_o,

    // Context writes, checked against parked tags
    input logic ctx_take_i,
    input tag_t ctx_tag_i,

    output logic empty_o
);

  // ==========================================================================
  // Slots
  // ==========================================================================

  logic [ NUM_PARK-1:0] valid_q;
  logic [ NUM_PARK-1:0] busy_q;
  logic [    REQ_W-1:0] req_q    [NUM_PARK];
  tag_t                 tag_q    [NUM_PARK];
  logic [NUM_LINES-1:0] wait_q   [NUM_PARK];
  logic [ NUM_PARK-1:0] ahead_q  [NUM_PARK];
  logic [ NUM_PARK-1:0] kick_q;
  logic [ NUM_PARK-1:0] event_q;
  kick_e                kind_q   [NUM_PARK];
  func_t                func_q   [NUM_PARK];

  logic [ NUM_PARK-1:0] elig;
  logic [   PARK_W-1:0] new_slot;
  logic [ NUM_PARK-1:0] same_tag;
  logic [ NUM_PARK-1:0] prp_hold;
  logic [ NUM_PARK-1:0] desc_hold;
  logic                 prp_leave;
  logic                 desc_leave;
  /* verilator lint_off UNUSEDSIGNAL */
  // Descriptor chunks keep no demand marks at exhaustion
  logic                 desc_none;
  logic                 desc_oldest;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ NUM_PARK-1:0] order_member;
  logic [ NUM_PARK-1:0] order_hot;
  logic [ NUM_PARK-1:0] func_member;
  logic [ NUM_PARK-1:0] func_first;
  logic [ NUM_PARK-1:0] func_next;

  // ==========================================================================
  // Replay choice
  // ==========================================================================
  // A parked chunk replays when it is the oldest parked chunk of its tag, its
  // tag is not in the pipeline and none of the lines it waits for is pending.
  // A chunk parked without a line to wait for replays only after an event
  // since it parked. Chunks that met exhaustion of either kind of line keep
  // their order of that kind until they are emitted, and of those that wait
  // at exhaustion only the first waiter is offered, so the others take no
  // stage 0 cycles.
  // Chunks that wait for read slots are kept in the order of their function
  // and those short of the slots of all also in the read slot order
  // (sections below). Only the first of each order is offered.

  always_comb begin
    for (int p = 0; p < NUM_PARK; p++) begin
      elig[p] = valid_q[p] && !busy_q[p] && ((wait_q[p] & line_pend_i) == '0)
              && ((ahead_q[p] & valid_q) == '0) && (!kick_q[p] || event_q[p])
              && !prp_hold[p] && !desc_hold[p]
              && !(order_member[p] && !order_hot[p])
              && !(func_member[p] && !func_first[p]);
      for (int h = 0; h < NUM_HELD; h++) begin
        if (held_valid_i[h] && (held_tag_i[h] == tag_q[p])) begin
          elig[p] = 1'b0;
        end
      end
    end

    replay_slot_o = '0;
    for (int p = NUM_PARK - 1; p >= 0; p--) begin
      if (elig[p]) begin
        replay_slot_o = PARK_W'(p);
      end
    end
  end

  assign replay_valid_o = (elig != '0);
  assign replay_req_o   = req_q[replay_slot_o];

  // The free count is kept in a register, because stage 0 compares it
  // with the new requests ahead and a count over the slots would not fit
  // there. A slot is taken and one freed only by stage 3, never both.
  logic [COUNT_W-1:0] free_q;
  logic [COUNT_W-1:0] free_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= COUNT_W'(NUM_PARK);
    end else begin
      free_q <= free_q - COUNT_W'(park_new_i) + COUNT_W'(release_i);
    end
  end

  assign free_count_o = free_q;

  always_comb begin
    free_sum = '0;
    for (int p = 0; p < NUM_PARK; p++) begin
      free_sum = free_sum + COUNT_W'(!valid_q[p]);
    end
  end

  // ==========================================================================
  // Stage 3 lookup
  // ==========================================================================
  // A new chunk waits behind any parked chunk of its tag, and a replayed one
  // behind the parked chunks that are older than it.

  always_comb begin
    for (int p = 0; p < NUM_PARK; p++) begin
      same_tag[p] = valid_q[p] && (tag_q[p] == s3_tag_i);
    end
  end

  assign older_parked_o = s3_replay_i ? ((ahead_q[s3_slot_i] & valid_q) != '0) : (same_tag != '0);

  always_comb begin
    new_slot = '0;
    for (int p = NUM_PARK - 1; p >= 0; p--) begin
      if (!valid_q[p]) begin
        new_slot = PARK_W'(p);
      end
    end
  end

  // ==========================================================================
  // Exhaustion orders
  // ==========================================================================
  // One order for PRP list lines and one for descriptor lines. The first
  // waiter alone may allocate lines of its kind while others wait there.
  // Of the PRP chunks at exhaustion only the oldest of the order keeps its
  // demand marks. A descriptor chunk keeps none, because it needs one line
  // at a time.

  hn_prp_engine_order #(
      .NUM_PARK (NUM_PARK),
      .TRIES_MAX(EXH_TRIES)
  ) u_prp_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_q),
      .kick_i     (kick_q),
      .s3_replay_i(s3_replay_i),
      .s3_slot_i  (s3_slot_i),
      .new_slot_i (new_slot),
      .park_new_i (park_new_i),
      .repark_i   (repark_i),
      .release_i  (release_i),
      .exh_i      (park_exh_i),
      .alloc_i    (alloc_i),
      .gate_o     (exh_gate_o),
      .none_o     (exh_none_o),
      .oldest_o   (exh_oldest_o),
      .head_o     (exh_head_o),
      .hold_o     (prp_hold),
      .leave_o    (prp_leave)
  );

  hn_prp_engine_order #(
      .NUM_PARK (NUM_PARK),
      .TRIES_MAX(EXH_TRIES)
  ) u_desc_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_q),
      .kick_i     (kick_q),
      .s3_replay_i(s3_replay_i),
      .s3_slot_i  (s3_slot_i),
      .new_slot_i (new_slot),
      .park_new_i (park_new_i),
      .repark_i   (repark_i),
      .release_i  (release_i),
      .exh_i      (park_dexh_i),
      .alloc_i    (dalloc_i),
      .gate_o     (dexh_gate_o),
      .none_o     (desc_none),
      .oldest_o   (desc_oldest),
      .head_o     (dexh_head_o),
      .hold_o     (desc_hold),
      .leave_o    (desc_leave)
  );

  // ==========================================================================
  // Function wait order
  // ==========================================================================
  // A chunk that parks for read slots joins its function's list, as does
  // every chunk of the function with a read segment that reaches stage 3
  // while the list holds a chunk and that is not the first of it. Only the
  // first waiter replays, and it leaves when its reads have passed or when
  // it parks for another reason. A split chunk whose first half passed at a
  // limit of 1 stays first.

  logic credit_kick;
  logic func_keep;
  logic func_enter;
  logic func_stay;
  logic func_leave;

  assign credit_kick = park_kick_i && ((park_kind_i == KICK_CREDIT) || (park_kind_i == KICK_TOTAL));
  assign func_keep   = credit_kick || park_half_i;
  assign func_enter  = (park_new_i && credit_kick)
                     || (repark_i && credit_kick && !func_member[s3_slot_i]);
  assign func_stay   = repark_i && func_keep && func_member[s3_slot_i];
  assign func_leave  = func_member[s3_slot_i] && (release_i || (repark_i && !func_keep));

  hn_prp_engine_func_order #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_PARK(NUM_PARK)
  ) u_func_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .s3_func_i   (s3_func_i),
      .s3_replay_i (s3_replay_i),
      .s3_slot_i   (s3_slot_i),
      .s3_behind_o (func_behind_o),
      .enter_i     (func_enter),
      .stay_i      (func_stay),
      .leave_i     (func_leave),
      .slot_i      (park_new_i ? new_slot : s3_slot_i),
      .short_i     (func_short_i),
      .push_i      (reads_push_i),
      .credit_i    (credit_i),
      .reads_due_i (reads_due_i),
      .read_limit_i(read_limit_i),
      .slot_func_i (func_q),
      .member_o    (func_member),
      .first_o     (func_first),
      .wake_o      (func_next)
  );

  // ==========================================================================
  // Read slot wait order
  // ==========================================================================
  // A first waiter of its function that parks short of the read slots of
  // all functions joins the tail, and leaves only as the head, when it
  // passes or parks for another reason. Stage 3 keeps the head's need of
  // read slots free from every other chunk, so the head passes once two
  // credits have returned.

  logic total_kick;
  logic order_enter;
  logic order_stay;
  logic order_leave;

  assign total_kick  = park_kick_i && (park_kind_i == KICK_TOTAL);
  assign order_enter = (park_new_i && total_kick)
                     || (repark_i && total_kick && !order_member[s3_slot_i]);
  assign order_stay  = repark_i && total_kick && order_member[s3_slot_i];
  assign order_leave = order_member[s3_slot_i] && (release_i || (repark_i && !total_kick));

  hn_prp_engine_read_order #(
      .NUM_PARK(NUM_PARK)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enter_i     (order_enter),
      .stay_i      (order_stay),
      .leave_i     (order_leave),
      .slot_i      (park_new_i ? new_slot : s3_slot_i),
      .func_i      (s3_func_i),
      .need_i      (park_need_i),
      .head_push_i (head_push_i),
      .credit_i    (credit_any_i),
      .member_o    (order_member),
      .head_hot_o  (order_hot),
      .head_valid_o(order_valid_o),
      .head_slot_o (order_slot_o),
      .head_func_o (order_func_o),
      .head_need_o (order_need_o)
  );

  // ==========================================================================
  // Slot updates
  // ==========================================================================

  // A wait bit is dropped once its line is no longer pending, so a line
  // allocated again later never holds a chunk that was waiting for the old
  // read. The head of the exhaustion wait leaving it counts as a line event
  // for the others. A chunk at its function's read bound wakes only when a
  // read of that function ends, so held chunks stay out of stage 0. A chunk
  // waiting for a read credit wakes on a credit of its function or when it
  // becomes the first of its function, and one in the read slot order on
  // any credit or when the head leaves.
  logic                wake;
  logic                dwake;
  logic                line_event_q;
  logic                dline_event_q;
  logic [NUM_PARK-1:0] func_wake;
  logic                park_event;

  // The line events arrive late with the R beat, so they are registered
  // and wake the slots a cycle later. A chunk that parks in the event's
  // cycle holds its slot by then, so it is woken as well.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_event_q  <= 1'b0;
      dline_event_q <= 1'b0;
    end else begin
      line_event_q  <= line_event_i;
      dline_event_q <= dline_event_i;
    end
  end

  assign wake       = line_event_q || prp_leave;
  assign dwake      = dline_event_q || desc_leave;

  // Each wait kind has its own wake: a read end of the function, a PRP line
  // event, a read credit of the function, any credit or a head leaving the
  // order, or a descriptor line event
  function automatic logic kind_wake(input kick_e kind, input func_t func, input logic line_wake,
                                     input logic dline_wake, input logic [NUM_FUNC-1:0] read_end,
                                     input logic [NUM_FUNC-1:0] credit, input logic credit_any,
                                     input logic order_wake);
    logic hit;
    logic func_credit;
    logic func_end;
    func_credit = 1'b0;
    func_end    = 1'b0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (func == func_t'(f)) begin
        func_credit = credit[f];
        func_end    = read_end[f];
      end
    end
    case (kind)
      KICK_EXH:    hit = line_wake;
      KICK_CREDIT: hit = func_credit;
      KICK_TOTAL:  hit = credit_any || order_wake;
      KICK_DEXH:   hit = dline_wake;
      default:     hit = func_end;
    endcase
    return hit;
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_PARK; p++) begin
      func_wake[p] = kind_wake(kind_q[p], func_q[p], wake, dwake, read_end_i, credit_i,
                               credit_any_i, order_leave) || func_next[p];
    end
  end

  assign park_event   = kind_wake(park_kind_i, s3_func_i, line_event_q, dline_event_q, read_end_i,
                                  credit_i, credit_any_i, 1'b0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      busy_q  <= '0;
      kick_q  <= '0;
      event_q <= '0;
      for (int p = 0; p < NUM_PARK; p++) begin
        req_q[p]       <= '0;
        tag_q[p]       <= '0;
        wait_q[p]      <= '0;
        ahead_q[p]     <= '0;
        func_q[p]      <= '0;
        kind_q[p]      <= KICK_BOUND;
      end
    end else begin
      for (int p = 0; p < NUM_PARK; p++) begin
        wait_q[p] <= wait_q[p] & line_pend_i;
      end
      for (int p = 0; p < NUM_PARK; p++) begin
        if (func_wake[p]) begin
          event_q[p] <= 1'b1;
        end
      end

      if (replay_take_i) begin
        busy_q[replay_slot_o] <= 1'b1;
      end

      if (repark_i) begin
        req_q[s3_slot_i]   <= park_req_i;
        busy_q[s3_slot_i]  <= 1'b0;
        wait_q[s3_slot_i]  <= park_wait_i;
        kick_q[s3_slot_i]  <= park_kick_i;
        event_q[s3_slot_i] <= park_event;
        kind_q[s3_slot_i]  <= park_kind_i;
      end

      if (release_i) begin
        valid_q[s3_slot_i] <= 1'b0;
        busy_q[s3_slot_i]  <= 1'b0;
        kick_q[s3_slot_i]  <= 1'b0;
      end

      if (park_new_i) begin
        for (int p = 0; p < NUM_PARK; p++) begin
          ahead_q[p][new_slot] <= 1'b0;
        end
        valid_q[new_slot]     <= 1'b1;
        busy_q[new_slot]      <= 1'b0;
        req_q[new_slot]       <= park_req_i;
        tag_q[new_slot]       <= s3_tag_i;
        wait_q[new_slot]      <= park_wait_i;
        ahead_q[new_slot]     <= same_tag;
        kick_q[new_slot]      <= park_kick_i;
        event_q[new_slot]     <= park_event;
        func_q[new_slot]      <= s3_func_i;
        kind_q[new_slot]      <= park_kind_i;
      end
    end
  end

  // A registered event left over while the clock is stopped would wake a
  // later chunk for nothing, so the slots count as busy until it is taken
  assign empty_o = (valid_q == '0) && !line_event_q && !dline_event_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic ctx_tag_parked;
  logic ahead_other_tag;
  logic credit_lost;
  logic [NUM_PARK-1:0] credit_outside;

  // Every chunk parked for read slots is in its function's order, and only
  // its first waiter may wait for the slots of all
  always_comb begin
    for (int p = 0; p < NUM_PARK; p++) begin
      credit_outside[p] = valid_q[p] && kick_q[p]
                        && (((kind_q[p] == KICK_CREDIT) && !func_member[p])
                            || ((kind_q[p] == KICK_TOTAL) && !func_first[p]));
    end
  end

  // A chunk that waits for a credit as the first of its function has one due
  // of its function, or of any function when it heads the read slot order.
  // Every credit wakes the chunks that wait for it, and the others of either
  // order wake when the head before them leaves, so such a wait always ends
  // in a replay.
  always_comb begin
    credit_lost = 1'b0;
    for (int p = 0; p < NUM_PARK; p++) begin
      if (valid_q[p] && !busy_q[p] && kick_q[p] && !event_q[p]) begin
        for (int f = 0; f < NUM_FUNC; f++) begin
          if ((kind_q[p] == KICK_CREDIT) && func_first[p] && (func_q[p] == func_t'(f))
              && !reads_due_i[f]) begin
            credit_lost = 1'b1;
          end
        end
        if ((kind_q[p] == KICK_TOTAL) && order_hot[p] && !reads_any_i) begin
          credit_lost = 1'b1;
        end
      end
    end
  end

  always_comb begin
    ahead_other_tag = 1'b0;
    for (int p = 0; p < NUM_PARK; p++) begin
      for (int q = 0; q < NUM_PARK; q++) begin
        if (valid_q[p] && valid_q[q] && ahead_q[p][q] && (tag_q[p] != tag_q[q])) begin
          ahead_other_tag = 1'b1;
        end
      end
    end
  end

  always_comb begin
    ctx_tag_parked = 1'b0;
    for (int p = 0; p < NUM_PARK; p++) begin
      if (valid_q[p] && (tag_q[p] == ctx_tag_i)) begin
        ctx_tag_parked = 1'b1;
      end
    end
  end

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_park_room, park_new_i |-> !valid_q[new_slot])
  `HN_ASSERT(a_free_count, free_q == free_sum)
  `HN_ASSERT(a_park_one_change, !(park_new_i && release_i))
  `HN_ASSERT(a_slot_range, (repark_i || release_i) |-> (32'(s3_slot_i) < NUM_PARK))
  `HN_ASSERT(a_repark_busy, (repark_i || release_i) |-> (valid_q[s3_slot_i] && busy_q[s3_slot_i]))
  `HN_ASSERT(a_no_ctx_for_parked, ctx_take_i |-> !ctx_tag_parked)
  `HN_ASSERT(a_ahead_same_tag, !ahead_other_tag)
  `HN_ASSERT(a_credit_wait_due, !credit_lost)
  `HN_ASSERT(a_kick_waits, replay_take_i |-> (!kick_q[replay_slot_o] || event_q[replay_slot_o]))
  `HN_ASSERT(a_order_kind, (order_member & ~(valid_q & kick_q)) == '0)
  `HN_ASSERT(a_order_first, replay_take_i |-> (!order_member[replay_slot_o] || order_hot[replay_slot_o]))
  `HN_ASSERT(a_func_first_replay, replay_take_i |-> (!func_member[replay_slot_o] || func_first[replay_slot_o]))
  `HN_ASSERT(a_func_member_valid, (func_member & ~valid_q) == '0)
  `HN_ASSERT(a_order_in_func, (order_member & ~func_first) == '0)
  `HN_ASSERT(a_credit_in_func, credit_outside == '0)
  `HN_ASSERT(a_kind_exh, (park_new_i || repark_i) |-> (park_exh_i == (park_kick_i && (park_kind_i == KICK_EXH))))
  `HN_ASSERT(a_kind_dexh, (park_new_i || repark_i) |-> (park_dexh_i == (park_kick_i && (park_kind_i == KICK_DEXH))))
  `HN_ASSERT(a_one_order, !(park_exh_i && park_dexh_i))
  `HN_COVER(c_park_full, valid_q == '1)
  `HN_COVER(c_park_credit, park_new_i && park_kick_i && (park_kind_i == KICK_CREDIT))
  `HN_COVER(c_park_total, park_kick_i && (park_kind_i == KICK_TOTAL))
  `HN_COVER(c_func_behind, park_new_i && park_kick_i && (park_kind_i == KICK_CREDIT) && !func_short_i)
  `HN_COVER(c_park_dexh, park_new_i && park_kick_i && (park_kind_i == KICK_DEXH))
  /* verilator lint_on SYNCASYNCNET */

endmodule
