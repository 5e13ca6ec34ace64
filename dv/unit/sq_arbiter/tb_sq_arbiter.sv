// ============================================================================
// tb_sq_arbiter.sv : SQ arbiter parking cap and CQ wake unit testbench
// ============================================================================

`include "hn_assert.svh"
`include "hn_unit_duts.svh"

module tb_sq_arbiter;
  import hn_pkg::*;

  localparam int unsigned NUM_FUNC = 4;
`ifdef HN_UNIT_LARGE
  localparam int unsigned NUM_VQ = 130;
  localparam int unsigned SqStride = 19;
  localparam int unsigned CqStride = 8;
`else
  localparam int unsigned NUM_VQ = 20;
  localparam int unsigned SqStride = 1;
  localparam int unsigned CqStride = 1;
`endif
  localparam int unsigned NUM_SQ = 7;
  localparam int unsigned NUM_CQ = 16;
  localparam int unsigned ENTRIES = 64;

  // SQ 0 is the admin SQ of function 1 on CQ 0, which has the admin cap. SQs
  // 1 to 4 of function 1 share CQ 10, SQ 5 of function 1 has CQ 11 to
  // itself, and SQ 6 of function 2 has CQ 12. SQ i sits in slot i x SqStride
  // and CQ c in slot c x CqStride, so the large form spreads them over
  // several groups of 32 slots.
  localparam int unsigned SharedCq = 10;
  localparam int unsigned SharedCap = 13;
  localparam int unsigned OwnCq = 11;
  localparam int unsigned OtherCq = 12;
  localparam int unsigned OtherCap = 20;

  // Section 6.3: the first held SQ of a CQ is on its ready list within 16
  // cycles, counted from the first cycle in which the room of the CQ is above
  // 0, when no other wake is in progress. A push in stage two lists the SQ
  // from the next cycle.
  localparam int unsigned WakeBound = 16;

  // A held SQ whose CQ has room for longer than this has missed its wake
  localparam int unsigned LiveBound = 80;

  // Cycles between two rooms of one opened on a CQ in steps
  localparam int unsigned StepGap = 120;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk;
  logic rst_n;

  sq_tail_evt_t tail;
  logic tail_valid;
  logic tail_ready;
  qevt_t qevt;
  logic qevt_valid;
  logic qevt_ready;
  logic [NUM_FUNC-1:0] fetch_en;
  logic [NUM_FUNC-1:0] func_wrr;
  logic [NUM_FUNC-1:0] fetch_room;
  fetch_slot_t [FETCH_SLOTS-1:0] slot_sq;
  dest_room_t dest_room;

  // Both destinations always have room
  assign dest_room = '1;
  logic [FETCH_LIMIT_W-1:0] sq_limit;
  arb_cfg_t arb_cfg;
  grant_t grant;
  logic grant_valid;
  logic grant_ready;
  logic grant_ready_draw;
  tag_rsv_t rsv;
  logic rsv_valid;
  logic rsv_ready;
  cq_charge_t charge;
  logic charge_valid;
  logic charge_ready;
  slot_t unlinked_slot;
  logic unlinked_valid;
  cq_ref_t [NUM_VQ-1:0] sq_cq;
  cq_room_t [NUM_VQ-1:0] cq_room;
  slot_t cq_wake;
  logic cq_wake_valid;
  logic cq_wake_ready;
  logic idle;

  // Round robin only, fetch limits off
  assign func_wrr   = '0;
  assign fetch_room = '1;
  assign slot_sq    = '0;
  assign sq_limit   = '0;

  `HN_UNIT_SQ_ARBITER(u_dut, qevt_ready, idle)

  // The completion engine's wake bits, fed by the room model below. The
  // model registers its room events with the rooms, as the charge ports do.
  logic  [NUM_CQ-1:0] open_ev;
  slot_t [NUM_CQ-1:0] open_cq;
  slot_t              eng_wake;
  logic               eng_wake_valid;
  logic               eng_wake_ready;
  logic               wake_busy;

  hn_cpl_engine_wake #(
      .NUM_VQ  (NUM_VQ),
      .NUM_PORT(NUM_CQ)
  ) u_wake (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .open_i         (open_ev),
      .open_cq_i      (open_cq),
      .cq_valid_i     ('1),
      .cq_wake_o      (eng_wake),
      .cq_wake_valid_o(eng_wake_valid),
      .cq_wake_ready_i(eng_wake_ready),
      .busy_o         (wake_busy)
  );

  // The channel crosses two clock enables at the top. The completion side's
  // enable is drawn at random and qualifies both sides, so a transfer needs
  // it. A wake forced by the testbench takes the channel in place of the
  // engine's.
  logic  cpl_en;
  logic  force_valid;
  slot_t force_cq;

  assign cq_wake        = force_valid ? force_cq : eng_wake;
  assign cq_wake_valid  = (force_valid || eng_wake_valid) && cpl_en;
  assign eng_wake_ready = cq_wake_ready && cpl_en && !force_valid;

  localparam int unsigned FAIL_LIMIT = 20;

  `include "hn_unit_util.svh"

  // A grant of SQ grant_hold_sq stays offered while grant_hold is set
  int grant_hold_sq;

  assign grant_ready = grant_ready_draw
                    && !(grant_hold && grant_valid && int'(grant.slot) == sq_slot(
      grant_hold_sq
  ));

  // The charged and stale bits of an offered grant may change
  grant_t grant_fixed;

  always_comb begin
    grant_fixed         = grant;
    grant_fixed.charged = 1'b0;
    grant_fixed.stale   = 1'b0;
  end

  `HN_ASSERT_HANDSHAKE(grant_hs, grant_valid, grant_ready, grant_fixed, clk, rst_n)
  `HN_ASSERT_HANDSHAKE(rsv_hs, rsv_valid, rsv_ready, rsv, clk, rst_n)
  `HN_ASSERT_HANDSHAKE(charge_hs, charge_valid, charge_ready, charge, clk, rst_n)

  // ==========================================================================
  // Model
  // ==========================================================================

  typedef enum int {
    REAP_NONE,
    REAP_RANDOM,
    REAP_STEP
  } reap_e;

  bit sq_live[NUM_SQ];
  int sq_func[NUM_SQ];
  int sq_cq_of[NUM_SQ];
  int sq_tail[NUM_SQ];
  int sq_head[NUM_SQ];
  int sq_grants[NUM_SQ];
  int sq_last_grant[NUM_SQ];
  int sq_gone_cycle[NUM_SQ];
  int sq_unlinked[NUM_SQ];
  int sq_held_open[NUM_SQ];
  int sq_last_event[NUM_SQ];
  int grant_first;
  bit grant_shown;
  int stale_grants;
  int uncharged_grants;
  int cq_last_create[NUM_CQ];

  int cap[NUM_CQ];
  int charge_of[NUM_CQ];
  int charge_max[NUM_CQ];
  reap_e reap[NUM_CQ];
  int reap_pct;
  int step_last[NUM_CQ];
  bit step_now[NUM_CQ];
  int last_open[NUM_CQ];

  int wake_takes;
  int puts;
  int put_take[NUM_SQ];
  int put_cycle[NUM_SQ];
  int put_count[NUM_SQ];

  int lat_open[NUM_CQ];
  int lat_takes[NUM_CQ];
  bit lat_armed[NUM_CQ];
  int lat_min;
  int lat_max;
  int lat_count;

  sq_tail_evt_t tail_queue[$];
  bit feed;
  bit cpl_en_random;
  bit grant_hold;

  function automatic int sq_slot(int s);
    return s * SqStride;
  endfunction

  function automatic int cq_slot(int c);
    return c * CqStride;
  endfunction

  // Queue in a slot, or count when none sits there
  function automatic int queue_of_slot(slot_t slot, int stride, int count);
    for (int i = 0; i < count; i++) begin
      if (i * stride == int'(slot)) return i;
    end
    return count;
  endfunction

  function automatic int sq_of_slot(slot_t slot);
    return queue_of_slot(slot, SqStride, NUM_SQ);
  endfunction

  function automatic int cq_of_slot(slot_t slot);
    return queue_of_slot(slot, CqStride, NUM_CQ);
  endfunction

  // Room of section 6.3 of the specification: 8 while the cap is off,
  // otherwise the cap less the charge, at most 8
  function automatic int room_of(int c);
    if (cap[c] == 0) return MAX_BURST_SQE;
    if (charge_of[c] >= cap[c]) return 0;
    return (cap[c] - charge_of[c] > MAX_BURST_SQE) ? MAX_BURST_SQE : cap[c] - charge_of[c];
  endfunction

  function automatic bit held(int s);
    return u_dut.u_hold.held_q[sq_slot(s)];
  endfunction

  function automatic bit turn(int s);
    return u_dut.u_hold.turn_q[sq_slot(s)];
  endfunction

  always_comb begin
    for (int v = 0; v < NUM_VQ; v++) begin
      sq_cq[v] = '0;
      sq_cq[v].gen = cq_gen_t'(1);
    end
    for (int s = 0; s < NUM_SQ; s++) begin
      sq_cq[sq_slot(s)].slot = slot_t'(cq_slot(sq_cq_of[s]));
    end
    for (int c = 0; c < NUM_CQ; c++) begin
      open_cq[c] = slot_t'(cq_slot(c));
    end
  end

  // Rooms change at the clock edge that takes a charge or a completion, as
  // the completion engine's flops do, and each room that opens raises an
  // event in the same edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      cq_room <= '0;
      open_ev <= '0;
      for (int c = 0; c < NUM_CQ; c++) cq_room[cq_slot(c)] <= cq_room_t'(room_of(c));
    end else begin
      int room_before[NUM_CQ];
      for (int c = 0; c < NUM_CQ; c++) room_before[c] = room_of(c);

      // The grant register holds the grant of a waiting charge, since no
      // grant is loaded before the charge of the last one is taken
      if (charge_valid && charge_ready) begin
        int s;
        int c;
        s = sq_of_slot(grant.slot);
        c = cq_of_slot(charge.cq);
        if (s >= NUM_SQ || c >= NUM_CQ) begin
          fail($sformatf("charge for slot %0d of CQ slot %0d", grant.slot, charge.cq));
        end else begin
          if (charge.count != grant.count) fail("charge count differs from its grant");
          if (c != sq_cq_of[s]) fail("charge names another CQ than its SQ's");
          if (int'(charge.func) != sq_func[s]) fail("charge names another function");
          charge_of[c] += int'(charge.count);
          if (charge_of[c] > charge_max[c]) charge_max[c] = charge_of[c];
          if (cap[c] != 0 && charge_of[c] > cap[c]) begin
            fail($sformatf(
                 "CQ %0d charged to %0d over its cap of %0d by a grant of %0d to SQ %0d",
                 c,
                 charge_of[c],
                 cap[c],
                 charge.count,
                 s
                 ));
          end
        end
      end

      // Commands of each reaped CQ finish at random, or one at a time once
      // the CQ is at its cap and every live SQ of it is held. A step can
      // also be asked for at one edge.
      for (int c = 0; c < NUM_CQ; c++) begin
        bit all_held;
        all_held = 1'b1;
        for (int s = 0; s < NUM_SQ; s++) begin
          if (sq_live[s] && sq_cq_of[s] == c && !held(s)) all_held = 1'b0;
        end
        if (reap[c] == REAP_RANDOM && charge_of[c] > 0 && chance(reap_pct)) charge_of[c]--;
        if (room_of(
                c
            ) == 0 && charge_of[c] > 0 && (step_now[c] || (reap[c] == REAP_STEP && all_held &&
                                                           cycle - step_last[c] >= StepGap))) begin
          charge_of[c]--;
          step_last[c] = cycle;
          step_now[c]  = 1'b0;
        end
      end

      for (int c = 0; c < NUM_CQ; c++) begin
        open_ev[c] <= (room_before[c] == 0) && (room_of(c) != 0);
        cq_room[cq_slot(c)] <= cq_room_t'(room_of(c));
        if (room_before[c] == 0 && room_of(c) != 0) last_open[c] = cycle;
      end
    end
  end

  // A context event that names the SQ slot or the function of a grant marks
  // the grant stale, from the cycle the grant is loaded, which is the one
  // before it is first shown, to the cycle before it is taken. A creation of
  // its CQ slot in that time makes it uncharged.
  always @(posedge clk) begin
    if (rst_n && qevt_valid && qevt_ready && qevt.op == QEVT_CREATE_CQ) begin
      for (int c = 0; c < NUM_CQ; c++) begin
        if (int'(qevt.slot) == cq_slot(c)) cq_last_create[c] <= cycle;
      end
    end
    if (rst_n && qevt_valid && qevt_ready) begin
      for (int s = 0; s < NUM_SQ; s++) begin
        if (((qevt.op == QEVT_CREATE_SQ || qevt.op == QEVT_DELETE_SQ) && int'(qevt.slot) == sq_slot(
                s
            )) || (qevt.op == QEVT_CLEAR_FUNC && int'(qevt.func) == sq_func[s])) begin
          sq_last_event[s] <= cycle;
        end
      end
    end
  end

  // Grants, reservations and charges are taken at random
  always @(posedge clk) begin
    if (!rst_n) begin
      grant_ready_draw <= 1'b0;
      rsv_ready    <= 1'b0;
      charge_ready <= 1'b0;
      grant_shown  <= 1'b0;
    end else begin
      if (grant_valid && !grant_shown) grant_first = cycle;
      grant_shown <= grant_valid && !grant_ready;
      if (grant_valid && grant_ready) begin
        int s;
        int c;
        bit stale_due;
        bit uncharged_due;
        s = sq_of_slot(grant.slot);
        c = cq_of_slot(grant.cq.slot);
        uncharged_due = (c < NUM_CQ) && cq_last_create[c] >= grant_first - 1
                     && cq_last_create[c] < cycle;
        if (grant.charged == uncharged_due) begin
          fail($sformatf(
               "grant of CQ %0d shown at cycle %0d is %0scharged, CQ created at %0d",
               c,
               grant_first,
               grant.charged ? "" : "not ",
               cq_last_create[c]
               ));
        end
        if (!grant.charged) uncharged_grants++;
        stale_due = (s < NUM_SQ) && sq_last_event[s] >= grant_first - 1 && sq_last_event[s] < cycle;
        if (s >= NUM_SQ) begin
          fail($sformatf("grant of slot %0d, which was never created", grant.slot));
        end else if (grant.stale != stale_due) begin
          fail($sformatf(
               "grant of SQ %0d shown at cycle %0d is %0sstale, its last event at %0d",
               s,
               grant_first,
               grant.stale ? "" : "not ",
               sq_last_event[s]
               ));
        end else if (grant.stale) begin
          // A stale grant is dropped by the fetch unit and moves no head here
          stale_grants++;
        end else begin
          if (!sq_live[s]) begin
            fail($sformatf("grant of SQ %0d, deleted or cleared at cycle %0d", s, sq_gone_cycle[s]
                 ));
          end
          if (int'(grant.head) != sq_head[s])
            fail($sformatf("SQ %0d granted at head %0d, expected %0d", s, grant.head, sq_head[s]));
          if (grant.cq != sq_cq[sq_slot(s)]) fail($sformatf("grant of SQ %0d names another CQ", s));
          if (s == 0 && grant.count != 4'd1) fail("admin grant of more than one SQE");
          if (grant.count == '0 || grant.count > 4'(MAX_BURST_SQE))
            fail("grant count out of range");
          if (cap[sq_cq_of[s]] != 0 && int'(grant.count) > cap[sq_cq_of[s]])
            fail("grant larger than the cap");
          sq_head[s] = (sq_head[s] + int'(grant.count)) % ENTRIES;
          sq_grants[s]++;
          sq_last_grant[s] = cycle;
        end
      end
      if (rsv_valid && rsv_ready && (rsv.count != grant.count || rsv.func != grant.func)) begin
        fail("reservation differs from its grant");
      end
      grant_ready_draw <= chance(70);
      rsv_ready    <= chance(70);
      charge_ready <= chance(70);
    end
  end

  // Tails move forward while the SQ has fewer than half its entries rung
  always @(posedge clk) begin
    if (!rst_n) begin
      tail_valid <= 1'b0;
    end else begin
      if (tail_valid && tail_ready) void'(tail_queue.pop_front());
      if (feed) begin
        for (int s = 0; s < NUM_SQ; s++) begin
          int rung;
          rung = (sq_tail[s] - sq_head[s] + ENTRIES) % ENTRIES;
          if (sq_live[s] && rung < ENTRIES / 2 && tail_queue.size() < 4 && chance(
                  (s == 0) ? 2 : 20
              )) begin
            sq_tail_evt_t t;
            sq_tail[s] = (sq_tail[s] + ((s == 0) ? 1 : 16)) % ENTRIES;
            t.slot = slot_t'(sq_slot(s));
            t.tail = qptr_t'(sq_tail[s]);
            tail_queue.push_back(t);
          end
        end
      end
      if (!tail_valid || tail_ready) begin
        tail_valid <= tail_queue.size() > 0;
        if (tail_queue.size() > 0) tail <= tail_queue[0];
      end
    end
  end

  // ==========================================================================
  // Wake checks
  // ==========================================================================
  // Every put-back is of a held SQ of the woken CQ, which the arbiter
  // asserts itself. Here each put-back is recorded with the wake it belongs
  // to, a held SQ whose CQ has room must not wait past LiveBound, and the
  // time from a room that opens to the first put-back on the ready list is
  // measured for the wakes that meet no other wake, with the enables on.

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_en <= 1'b1;
    end else begin
      cpl_en <= cpl_en_random ? chance(75) : 1'b1;
      if (cq_wake_valid && cq_wake_ready) wake_takes <= wake_takes + 1;
      if (u_dut.u_hold.put) begin
        int s;
        s = sq_of_slot(slot_t'(u_dut.u_hold.put_slot));
        puts <= puts + 1;
        if (s < NUM_SQ) begin
          put_take[s]  <= wake_takes;
          put_cycle[s] <= cycle;
          put_count[s] <= put_count[s] + 1;
        end else begin
          fail($sformatf("put-back of slot %0d, which holds no SQ", u_dut.u_hold.put_slot));
        end
      end

      for (int s = 0; s < NUM_SQ; s++) begin
        if (held(s) && cq_room[cq_slot(sq_cq_of[s])] != '0) begin
          sq_held_open[s] <= sq_held_open[s] + 1;
          if (sq_held_open[s] == LiveBound) begin
            fail($sformatf(
                 "SQ %0d held for %0d cycles while CQ %0d has room", s, LiveBound, sq_cq_of[s]));
          end
        end else begin
          sq_held_open[s] <= 0;
        end
      end

      for (int c = 0; c < NUM_CQ; c++) begin
        if (lat_armed[c] && cq_room[cq_slot(c)] == '0) lat_armed[c] <= 1'b0;
        if (open_ev[c] && !lat_armed[c] && !cpl_en_random && !u_dut.u_hold.busy_o
            && !u_wake.offer_valid_q && u_wake.wake_q == '0 && !force_valid) begin
          bit any_held;
          any_held = 1'b0;
          for (int s = 0; s < NUM_SQ; s++) begin
            if (sq_cq_of[s] == c && held(s)) any_held = 1'b1;
          end
          if (any_held) begin
            lat_armed[c] <= 1'b1;
            lat_open[c]  <= cycle;
            lat_takes[c] <= wake_takes;
          end
        end
      end
      if (u_dut.u_stage2.push_return) begin
        int s;
        int c;
        s = sq_of_slot(u_dut.u_stage2.op2_q.slot);
        c = (s < NUM_SQ) ? sq_cq_of[s] : NUM_CQ;
        // Only a wake that ran alone counts
        if (c < NUM_CQ && lat_armed[c] && wake_takes != lat_takes[c] + 1) begin
          lat_armed[c] <= 1'b0;
        end else if (c < NUM_CQ && lat_armed[c]) begin
          int lat;
          lat = cycle + 1 - lat_open[c];
          lat_armed[c] <= 1'b0;
          lat_count <= lat_count + 1;
          if (lat < lat_min) lat_min <= lat;
          if (lat > lat_max) lat_max <= lat;
          if (lat > WakeBound) begin
            fail($sformatf("first put-back of CQ %0d came %0d cycles after its room opened", c, lat
                 ));
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && unlinked_valid) begin
      int s;
      s = sq_of_slot(unlinked_slot);
      if (s >= NUM_SQ) fail($sformatf("unlinked for slot %0d", unlinked_slot));
      else begin
        if (sq_live[s]) fail($sformatf("unlinked for live SQ %0d", s));
        sq_unlinked[s]++;
      end
    end
  end

  // ==========================================================================
  // Steps
  // ==========================================================================

  // Inputs change at the falling edge, so the handshake seen there is the
  // one the next rising edge takes
  task automatic send_qevt(qevt_t e);
    @(negedge clk);
    qevt = e;
    qevt_valid = 1'b1;
    while (!qevt_ready) @(negedge clk);
    @(negedge clk);
    qevt_valid = 1'b0;
  endtask

  task automatic create_sq(int s, int func, int cq, bit admin);
    qevt_t e;
    e = '0;
    e.op = QEVT_CREATE_SQ;
    e.slot = slot_t'(sq_slot(s));
    e.func = func_t'(func);
    e.qid = qid_t'(admin ? 0 : s);
    e.qsize = qptr_t'(ENTRIES - 1);
    e.cq_slot = slot_t'(cq_slot(cq));
    e.is_admin = admin;
    sq_func[s] = func;
    sq_cq_of[s] = cq;
    sq_head[s] = 0;
    sq_tail[s] = 0;
    sq_unlinked[s] = 0;
    sq_live[s] = 1'b1;
    send_qevt(e);
  endtask

  task automatic delete_sq(int s);
    qevt_t e;
    e = '0;
    e.op = QEVT_DELETE_SQ;
    e.slot = slot_t'(sq_slot(s));
    e.func = func_t'(sq_func[s]);
    sq_live[s] = 1'b0;
    sq_gone_cycle[s] = cycle;
    send_qevt(e);
  endtask

  task automatic clear_func(int func);
    qevt_t e;
    e = '0;
    e.op = QEVT_CLEAR_FUNC;
    e.func = func_t'(func);
    for (int s = 0; s < NUM_SQ; s++) begin
      if (sq_func[s] == func && sq_live[s]) begin
        sq_live[s] = 1'b0;
        sq_gone_cycle[s] = cycle;
      end
    end
    send_qevt(e);
  endtask

  // Tail events of a deleted SQ that still wait must reach the arbiter before
  // the slot is created again
  task automatic drain_tails(int s);
    int start;
    start = cycle;
    while (tail_queue.find_first_index(
    t
    ) with (int'(t.slot) == sq_slot(
        s
    )).size() != 0 && cycle - start < 200) begin
      @(posedge clk);
    end
  endtask

  task automatic wait_unlinked(int s);
    int start;
    start = cycle;
    while (sq_unlinked[s] == 0 && cycle - start < 400) @(posedge clk);
    if (sq_unlinked[s] != 1) fail($sformatf("SQ %0d unlinked %0d times", s, sq_unlinked[s]));
  endtask

  task automatic wait_held(int first, int last, int limit);
    int start;
    bit all;
    start = cycle;
    do begin
      @(posedge clk);
      all = 1'b1;
      for (int s = first; s <= last; s++) if (sq_live[s] && !held(s)) all = 1'b0;
    end while (!all && cycle - start < limit);
    if (!all) fail($sformatf("SQs %0d to %0d not all held after %0d cycles", first, last, limit));
  endtask

  // A wake forced onto the channel in place of the engine's
  task automatic force_wake(int c);
    @(negedge clk);
    force_cq = slot_t'(cq_slot(c));
    force_valid = 1'b1;
    while (!(cq_wake_valid && cq_wake_ready)) @(negedge clk);
    @(negedge clk);
    force_valid = 1'b0;
  endtask

  task automatic wait_wakes_done(int limit);
    int start;
    start = cycle;
    while ((wake_busy || u_dut.u_hold.busy_o || force_valid) && cycle - start < limit) begin
      @(posedge clk);
    end
    if (cycle - start >= limit) fail("wakes still busy");
  endtask

  function automatic int grants_of(int first, int last);
    int n;
    n = 0;
    for (int s = first; s <= last; s++) n += sq_grants[s];
    return n;
  endfunction

  task automatic set_up();
    tail = '0;
    tail_valid = 1'b0;
    qevt = '0;
    qevt_valid = 1'b0;
    arb_cfg = '0;
    fetch_en = 4'b0110;
    feed = 1'b0;
    cpl_en_random = 1'b1;
    grant_hold = 1'b0;
    force_valid = 1'b0;
    force_cq = '0;
    reap_pct = 15;
    lat_min = 1000000;
    lat_max = 0;
    for (int c = 0; c < NUM_CQ; c++) begin
      cap[c]  = 0;
      reap[c] = REAP_RANDOM;
    end
    cap[0] = ADMIN_CQ_CAP;
    cap[SharedCq] = SharedCap;
    cap[OtherCq] = OtherCap;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    create_sq(0, 1, 0, 1'b1);
    for (int s = 1; s <= 4; s++) create_sq(s, 1, SharedCq, 1'b0);
    create_sq(5, 1, OwnCq, 1'b0);
    create_sq(6, 2, OtherCq, 1'b0);
    feed = 1'b1;
  endtask

  task automatic finish();
    // Drain: no more tails, every CQ reaped, and the unit goes idle
    feed = 1'b0;
    for (int c = 0; c < NUM_CQ; c++) reap[c] = REAP_RANDOM;
    repeat (3000) @(posedge clk);
    for (int s = 0; s < NUM_SQ; s++) begin
      if (sq_live[s] && sq_head[s] != sq_tail[s]) fail($sformatf("SQ %0d left with entries", s));
      if (held(s)) fail($sformatf("SQ %0d still held after the drain", s));
    end
    if (!idle) fail("idle_o low after the drain");
    if (lat_count > 0) begin
      $display(
          "tb_sq_arbiter: room open to first SQ listed again: %0d to %0d cycles over %0d wakes",
          lat_min, lat_max, lat_count);
    end
    $display("tb_sq_arbiter: %0d wakes taken, %0d put-backs, %0d stale grants, %0d errors",
             wake_takes, puts, stale_grants, errors);
    finish_test();
  endtask

  // ==========================================================================
  // Parking cap and turns
  // ==========================================================================

  task automatic test_park_cap();
    int base;
    int shared_before;
    int stuck_start;
    int turn_grants[NUM_SQ];
    int spread;

    // Every SQ is granted while its CQ is reaped, and no CQ passes its cap
    repeat (20000) @(posedge clk);
    for (int s = 0; s < NUM_SQ; s++) begin
      if (sq_grants[s] == 0) fail($sformatf("SQ %0d never granted while every CQ is reaped", s));
    end
    $display(
        "tb_sq_arbiter: reaped phase: grants %0d %0d %0d %0d %0d %0d %0d, largest charge of CQ %0d is %0d of %0d",
        sq_grants[0], sq_grants[1], sq_grants[2], sq_grants[3], sq_grants[4], sq_grants[5],
        sq_grants[6], SharedCq, charge_max[SharedCq], SharedCap);
    if (charge_max[SharedCq] != SharedCap) fail("the shared CQ never reached its cap");

    // CQ 10 stops being reaped: its SQs stop once it reaches its cap, and the
    // other SQs of the function, the admin SQ and the other function go on
    reap[SharedCq] = REAP_NONE;
    repeat (500) @(posedge clk);
    stuck_start = cycle;
    shared_before = grants_of(1, 4);
    base = grants_of(5, 6) + sq_grants[0];
    repeat (10000) @(posedge clk);
    if (charge_of[SharedCq] != SharedCap) begin
      fail($sformatf(
           "stuck CQ holds a charge of %0d, its cap is %0d", charge_of[SharedCq], SharedCap));
    end
    if (grants_of(1, 4) != shared_before) fail("SQs of a capped CQ granted");
    if (sq_grants[5] == 0 || sq_grants[6] == 0 || grants_of(5, 6) + sq_grants[0] - base < 100) begin
      fail($sformatf(
           "other SQs took only %0d grants beside a stuck CQ", grants_of(5, 6) + sq_grants[0] - base
           ));
    end
    for (int s = 0; s <= 6; s++) begin
      if (s >= 1 && s <= 4) continue;
      if (sq_last_grant[s] < stuck_start)
        fail($sformatf("SQ %0d not granted beside a stuck CQ", s));
    end
    $display("tb_sq_arbiter: stuck phase: %0d grants beside CQ %0d at a charge of %0d", grants_of(
             5, 6) + sq_grants[0] - base, SharedCq, charge_of[SharedCq]);

    // The room of CQ 10 opens by one at a time, StepGap cycles apart. Each
    // wake then opens a room of one, which the SQ put back first takes, and
    // the turn bits make each of SQs 1 to 4 that SQ exactly once between two
    // clears of the bits. A window thus holds whole rounds, in which each SQ
    // is granted once, and part of a round at each end, in which an SQ is
    // granted at most once, so the grants of two SQs differ by at most 2.
    wait_held(1, 4, 2000);
    cpl_en_random  = 1'b0;
    reap[SharedCq] = REAP_STEP;
    repeat (4 * StepGap) @(posedge clk);
    for (int s = 0; s < NUM_SQ; s++) turn_grants[s] = sq_grants[s];
    repeat (200 * StepGap) @(posedge clk);
    for (int a = 1; a <= 4; a++) begin
      turn_grants[a] = sq_grants[a] - turn_grants[a];
      if (turn_grants[a] == 0) fail($sformatf("SQ %0d of the shared CQ never granted", a));
    end
    spread = 0;
    for (int a = 1; a <= 4; a++) begin
      for (int b = 1; b <= 4; b++) begin
        if (turn_grants[a] - turn_grants[b] > spread) spread = turn_grants[a] - turn_grants[b];
      end
    end
    cpl_en_random = 1'b1;
    $display("tb_sq_arbiter: turns phase: grants of SQs 1 to 4 are %0d %0d %0d %0d, spread %0d",
             turn_grants[1], turn_grants[2], turn_grants[3], turn_grants[4], spread);
    if (spread > 2) fail($sformatf("grants of SQs sharing a capped CQ differ by %0d", spread));

    // The CQ is reaped again, and every held SQ is granted
    reap[SharedCq] = REAP_RANDOM;
    base = cycle;
    repeat (600) @(posedge clk);
    for (int s = 1; s <= 4; s++) begin
      if (sq_last_grant[s] < base)
        fail($sformatf("held SQ %0d not granted after its CQ opened", s));
    end

    // The admin CQ stops being reaped: the admin SQ stops at the admin cap, and
    // the I/O SQs of its function and the other function go on
    reap[0] = REAP_NONE;
    repeat (3000) @(posedge clk);
    stuck_start = cycle;
    shared_before = sq_grants[0];
    base = grants_of(1, 6);
    repeat (10000) @(posedge clk);
    if (charge_of[0] != ADMIN_CQ_CAP) begin
      fail($sformatf(
           "stuck admin CQ holds a charge of %0d, the admin cap is %0d", charge_of[0], ADMIN_CQ_CAP
           ));
    end
    if (sq_grants[0] != shared_before) fail("admin SQ of a capped admin CQ granted");
    for (int s = 1; s <= 6; s++) begin
      if (sq_last_grant[s] < stuck_start)
        fail($sformatf("SQ %0d not granted beside a stuck admin CQ", s));
    end
    $display("tb_sq_arbiter: admin phase: %0d I/O grants beside the admin CQ at a charge of %0d",
             grants_of(1, 6) - base, charge_of[0]);

    // The admin CQ is reaped again, and the admin SQ returns
    reap[0] = REAP_RANDOM;
    base = cycle;
    repeat (600) @(posedge clk);
    if (sq_last_grant[0] < base) fail("held admin SQ not granted after its CQ opened");
  endtask

  // ==========================================================================
  // Wake cases
  // ==========================================================================

  // Stops CQ 10 and waits until its live SQs are all held
  task automatic stick_shared();
    reap[SharedCq] = REAP_NONE;
    wait_held(1, 4, 4000);
    wait_wakes_done(200);
  endtask

  // Opens a room of one on CQ c at the next edge
  task automatic open_one(int c);
    int start;
    start = cycle;
    step_now[c] = 1'b1;
    @(posedge clk);
    while (step_now[c] && cycle - start < 100) @(posedge clk);
    if (step_now[c]) fail($sformatf("CQ %0d had room before a room of one was opened", c));
    step_now[c] = 1'b0;
  endtask

  task automatic test_wake_cases();
    int takes;
    int count;
    int held_at;
    int hold_sq;
    int start;

    cpl_en_random = 1'b0;
    repeat (2000) @(posedge clk);

    // A wake for a CQ with no held SQ puts nothing back
    stick_shared();
    count = put_count[5];
    force_wake(OwnCq);
    wait_wakes_done(50);
    if (put_count[5] != count) fail("put-back after a wake of a CQ with no held SQ");
    if (!cq_wake_ready) fail("arbiter not ready after a wake with nothing held");
    $display("tb_sq_arbiter: wake of a CQ with no held SQ at cycle %0d", cycle);

    // A wake whose room is 0 when it is served puts nothing back, and the
    // held SQs stay held until the room opens
    count = put_count[1] + put_count[2] + put_count[3] + put_count[4];
    force_wake(SharedCq);
    repeat (40) @(posedge clk);
    if (put_count[1] + put_count[2] + put_count[3] + put_count[4] != count)
      fail("put-back from a wake whose CQ had no room");
    for (int s = 1; s <= 4; s++) if (!held(s)) fail($sformatf("SQ %0d left the hold", s));
    count = grants_of(1, 4);
    open_one(SharedCq);
    repeat (400) @(posedge clk);
    if (grants_of(1, 4) != count + 1) begin
      fail($sformatf("a room of one on CQ %0d gave %0d grants", SharedCq, grants_of(1, 4) - count));
    end
    wait_held(1, 4, 2000);
    $display("tb_sq_arbiter: wake with no room at cycle %0d", cycle);

    // A hold decided in the cycle the wake is taken is seen by that wake. The
    // room opens at the same edge, before the engine's own wake for it.
    hold_sq = NUM_SQ;
    for (int round = 0; round < 8 && hold_sq == NUM_SQ; round++) begin
      open_one(SharedCq);
      start = cycle;
      while (cycle - start < 400) begin
        @(negedge clk);
        if (u_dut.u_stage2.pop_hold && sq_of_slot(
                u_dut.u_stage2.op2_q.slot
            ) inside {[1 : 4]} && cq_wake_ready && !eng_wake_valid && !wake_busy) begin
          hold_sq = sq_of_slot(u_dut.u_stage2.op2_q.slot);
          held_at = cycle;
          takes = wake_takes;
          force_cq = slot_t'(cq_slot(SharedCq));
          force_valid = 1'b1;
          step_now[SharedCq] = 1'b1;
          @(negedge clk);
          force_valid = 1'b0;
          break;
        end
      end
      wait_wakes_done(200);
      wait_held(1, 4, 2000);
    end
    if (hold_sq == NUM_SQ) begin
      fail("no hold met a wake");
    end else begin
      $display("tb_sq_arbiter: SQ %0d held in the cycle of wake %0d, put back by wake %0d",
               hold_sq, takes + 1, put_take[hold_sq]);
      if (put_take[hold_sq] != takes + 1 || put_cycle[hold_sq] < held_at) begin
        fail($sformatf(
             "SQ %0d held in the cycle of wake %0d was put back by wake %0d",
             hold_sq,
             takes + 1,
             put_take[hold_sq]
             ));
      end
    end

    // A held SQ deleted before its wake is never put back, and a new SQ in
    // its slot starts with a clear turn bit
    delete_sq(2);
    drain_tails(2);
    wait_unlinked(2);
    if (held(2)) fail("deleted SQ still held");
    count = put_count[2];
    open_one(SharedCq);
    wait_wakes_done(200);
    repeat (100) @(posedge clk);
    if (put_count[2] != count) fail("deleted SQ put back");
    create_sq(2, 1, SharedCq, 1'b0);
    repeat (3) @(posedge clk);
    if (turn(2)) fail("new SQ starts with its turn bit set");
    $display("tb_sq_arbiter: SQ 2 deleted while held at cycle %0d", cycle);
    wait_held(1, 4, 4000);

    // A held SQ deleted while it is put back, with the deletion in each of
    // the cycles from the pick to stage two
    for (int delay = 0; delay < 4; delay++) begin
      bit met;
      met = 1'b0;
      open_one(SharedCq);
      start = cycle;
      while (!met && cycle - start < 200) begin
        @(negedge clk);
        if (u_dut.u_hold.put && sq_of_slot(slot_t'(u_dut.u_hold.put_slot)) == 3) met = 1'b1;
      end
      if (!met) begin
        fail("SQ 3 not put back");
      end else begin
        repeat (delay) @(posedge clk);
        delete_sq(3);
        drain_tails(3);
        wait_unlinked(3);
        wait_wakes_done(200);
        repeat (50) @(posedge clk);
        create_sq(3, 1, SharedCq, 1'b0);
      end
      wait_held(1, 4, 4000);
    end

    $display("tb_sq_arbiter: SQ 3 deleted while put back, delays 0 to 3, at cycle %0d", cycle);

    // A grant held in the output register while its SQ is deleted, and a
    // grant loaded in the cycle its SQ is deleted, both leave stale
    count = stale_grants;
    @(negedge clk);
    grant_hold_sq = 5;
    grant_hold = 1'b1;
    start = cycle;
    while (!(grant_valid && int'(grant.slot) == sq_slot(5)) && cycle - start < 2000) @(negedge clk);
    if (!(grant_valid && int'(grant.slot) == sq_slot(5))) fail("no grant of SQ 5 to hold");
    delete_sq(5);
    @(negedge clk);
    grant_hold = 1'b0;
    wait_unlinked(5);
    drain_tails(5);
    repeat (20) @(posedge clk);
    if (stale_grants != count + 1) fail("grant held across its SQ's deletion not stale");
    create_sq(5, 1, OwnCq, 1'b0);
    count = stale_grants;
    start = cycle;
    begin
      bit met;
      met = 1'b0;
      while (!met && cycle - start < 4000) begin
        @(negedge clk);
        if (u_dut.u_stage2.pop_grant && int'(u_dut.u_stage2.op2_q.slot) == sq_slot(6)) begin
          qevt = '0;
          qevt.op = QEVT_DELETE_SQ;
          qevt.slot = slot_t'(sq_slot(6));
          qevt.func = func_t'(sq_func[6]);
          qevt_valid = 1'b1;
          sq_live[6] = 1'b0;
          sq_gone_cycle[6] = cycle;
          met = 1'b1;
          @(negedge clk);
          qevt_valid = 1'b0;
        end
      end
      if (!met) fail("no grant of SQ 6 to delete in its load cycle");
    end
    wait_unlinked(6);
    drain_tails(6);
    repeat (20) @(posedge clk);
    if (stale_grants != count + 1) fail("grant loaded in the cycle of its SQ's deletion not stale");
    create_sq(6, 2, OtherCq, 1'b0);
    $display("tb_sq_arbiter: grants held and loaded across a deletion left stale at cycle %0d",
             cycle);

    // A grant held while its CQ slot is created again leaves uncharged
    count = uncharged_grants;
    @(negedge clk);
    grant_hold_sq = 5;
    grant_hold = 1'b1;
    start = cycle;
    while (!(grant_valid && int'(grant.slot) == sq_slot(5)) && cycle - start < 2000) @(negedge clk);
    if (!(grant_valid && int'(grant.slot) == sq_slot(5))) fail("no grant of SQ 5 to hold");
    begin
      qevt_t e;
      e = '0;
      e.op = QEVT_CREATE_CQ;
      e.slot = slot_t'(cq_slot(OwnCq));
      e.func = func_t'(1);
      send_qevt(e);
    end
    @(negedge clk);
    grant_hold = 1'b0;
    repeat (20) @(posedge clk);
    if (uncharged_grants != count + 1) fail("grant held across a creation of its CQ charged");
    $display("tb_sq_arbiter: grant held across a creation of its CQ left uncharged at cycle %0d",
             cycle);

    // A function clear in the middle of a wake
    fetch_en[1] = 1'b0;
    begin
      bit met;
      met = 1'b0;
      open_one(SharedCq);
      start = cycle;
      while (!met && cycle - start < 200) begin
        @(negedge clk);
        if (u_dut.u_hold.put) met = 1'b1;
      end
      if (!met) fail("no put-back to clear the function in");
      clear_func(1);
      for (int s = 0; s <= 5; s++) drain_tails(s);
      wait_wakes_done(200);
      repeat (50) @(posedge clk);
      for (int s = 0; s <= 5; s++) begin
        if (held(s)) fail($sformatf("SQ %0d of a cleared function still held", s));
        if (sq_unlinked[s] != 0) fail($sformatf("unlinked for SQ %0d after a clear", s));
      end
    end
    charge_of[SharedCq] = 0;
    fetch_en[1] = 1'b1;
    create_sq(0, 1, 0, 1'b1);
    for (int s = 1; s <= 4; s++) create_sq(s, 1, SharedCq, 1'b0);
    create_sq(5, 1, OwnCq, 1'b0);
    count = grants_of(0, 5);
    repeat (1000) @(posedge clk);
    if (grants_of(0, 5) == count) fail("no grant after the function came back");
    $display("tb_sq_arbiter: function cleared during a wake at cycle %0d", cycle);

    // Two CQs woken back to back: both rooms open at the same edge, and each
    // CQ's first held SQ is put back
    stick_shared();
    reap[OtherCq] = REAP_NONE;
    wait_held(6, 6, 4000);
    wait_wakes_done(200);
    takes = wake_takes;
    count = grants_of(1, 4);
    step_now[SharedCq] = 1'b1;
    step_now[OtherCq] = 1'b1;
    @(posedge clk);
    start = cycle;
    wait_wakes_done(200);
    if (wake_takes != takes + 2) fail($sformatf("%0d wakes for two CQs", wake_takes - takes));
    if (put_take[6] <= takes || put_cycle[6] < start) fail("SQ 6 not put back");
    if (put_cycle[6] - start > 2 * WakeBound) begin
      fail($sformatf("second CQ put back %0d cycles after its room opened", put_cycle[6] - start));
    end
    repeat (400) @(posedge clk);
    if (grants_of(1, 4) != count + 1) fail("no grant from the room of the shared CQ");
    if (sq_last_grant[6] < start) fail("no grant from the room of the other CQ");
    $display("tb_sq_arbiter: two CQs woken back to back, second put back after %0d cycles",
             put_cycle[6] - start);
    reap[OtherCq]  = REAP_RANDOM;
    reap[SharedCq] = REAP_RANDOM;
    repeat (1000) @(posedge clk);
    cpl_en_random = 1'b1;
  endtask

  // ==========================================================================
  // Cost of a wake with a room of one
  // ==========================================================================
  // A wake puts back every SQ held aside for its CQ, and the room falls only
  // at a grant. With a room of one and n SQs held, one SQ is granted and the
  // other n - 1 are held again, each a turn of function 1 without a grant.
  // The granted SQ is held once more when its next turn finds the CQ capped
  // again, so a wake costs exactly n turns.

  localparam int CostRounds = 24;

  int cap_holds[NUM_SQ];

  always @(posedge clk) begin
    if (rst_n && u_dut.u_stage2.pop_hold_cap) begin
      int s;
      s = sq_of_slot(u_dut.u_stage2.op2_q.slot);
      if (s < NUM_SQ) cap_holds[s] <= cap_holds[s] + 1;
    end
  end

  task automatic test_wake_cost();
    int held_n;
    int puts_before[NUM_SQ];
    int grants_before[NUM_SQ];
    int holds_before[NUM_SQ];
    int granted;
    int again;
    int turns;
    int worst;

    cpl_en_random = 1'b0;
    repeat (2000) @(posedge clk);
    stick_shared();
    held_n = 4;
    worst  = 0;
    for (int round = 0; round < CostRounds; round++) begin
      for (int s = 1; s <= held_n; s++) begin
        puts_before[s]   = put_count[s];
        grants_before[s] = sq_grants[s];
        holds_before[s]  = cap_holds[s];
      end
      open_one(SharedCq);
      wait_wakes_done(200);
      wait_held(1, held_n, 2000);
      repeat (50) @(posedge clk);
      granted = 0;
      again   = 0;
      turns   = 0;
      for (int s = 1; s <= held_n; s++) begin
        int puts_of;
        int grants_of_sq;
        int holds_of;
        puts_of      = put_count[s] - puts_before[s];
        grants_of_sq = sq_grants[s] - grants_before[s];
        holds_of     = cap_holds[s] - holds_before[s];
        if (puts_of != 1) fail($sformatf("round %0d: SQ %0d put back %0d times", round, s, puts_of));
        if (holds_of != 1) begin
          fail($sformatf("round %0d: SQ %0d held %0d times after one wake", round, s, holds_of));
        end
        granted += grants_of_sq;
        if (grants_of_sq == 0 && holds_of > 0) again++;
        turns += holds_of;
      end
      if (granted != 1) fail($sformatf("round %0d: %0d grants from a room of one", round, granted));
      if (again != held_n - 1) begin
        fail($sformatf("round %0d: %0d SQs held again without a grant, expected %0d", round, again,
                       held_n - 1));
      end
      if (turns > worst) worst = turns;
    end
    $display("tb_sq_arbiter: %0d wakes with a room of one and %0d SQs held, %0d held again without a grant in each, at most %0d turns without a grant a wake",
             CostRounds, held_n, held_n - 1, worst);
    reap[SharedCq] = REAP_RANDOM;
    repeat (1000) @(posedge clk);
    cpl_en_random = 1'b1;
  endtask

  initial begin
    string name;
    if (!$value$plusargs("HN_TEST=%s", name)) name = "park_cap";
    set_up();
    if (name == "park_cap") begin
      test_park_cap();
    end else if (name == "wake") begin
      test_wake_cases();
    end else if (name == "wake_cost") begin
      test_wake_cost();
    end else begin
      fail($sformatf("unknown test %s", name));
    end
    finish();
  end

endmodule
