// ============================================================================
// tb_sq_fetch_limit.sv : fetch slot limits of the arbiter and fetch unit
// ============================================================================

`include "hn_assert.svh"
`include "hn_unit_duts.svh"

module tb_sq_fetch_limit;
  import hn_pkg::*;

  localparam int unsigned NUM_FUNC = 4;
  localparam int unsigned NUM_VQ = 20;
  localparam int unsigned NUM_SQ = 7;
  localparam int unsigned ENTRIES = 64;
  localparam int unsigned DEPTH = 40;

  // SQ 0 is the admin SQ of function 1, SQs 1 and 2 are its I/O SQs. SQ 3
  // belongs to function 2. Function 3 uses weighted round robin with the
  // urgent SQ 4 and the medium SQ 5. SQ 6 belongs to function 0. SQ s sits
  // in slot s and completes into CQ slot 10 + s.
  localparam int SqFunc[NUM_SQ] = '{1, 1, 1, 2, 3, 3, 0};
  localparam int SqQid[NUM_SQ] = '{0, 1, 2, 1, 1, 2, 1};
  localparam qprio_e SqPrio[NUM_SQ] = '{
      PRIO_MEDIUM, PRIO_MEDIUM, PRIO_MEDIUM, PRIO_MEDIUM, PRIO_URGENT, PRIO_MEDIUM, PRIO_MEDIUM
  };

  // ==========================================================================
  // Clock, reset and DUTs
  // ==========================================================================

  logic clk;
  logic rst_n;

  sq_tail_evt_t tail;
  logic tail_valid;
  logic tail_ready;
  qevt_t qevt;
  logic qevt_valid;
  logic qevt_ready_arb;
  logic qevt_ready_fetch;
  logic [NUM_FUNC-1:0] fetch_en;
  logic [NUM_FUNC-1:0] func_wrr;
  arb_cfg_t arb_cfg;
  logic [NUM_FUNC-1:0] fence;
  grant_t grant;
  logic grant_valid;
  logic grant_ready;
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
  logic [NUM_FUNC-1:0] fetch_room;
  fetch_slot_t [FETCH_SLOTS-1:0] slot_sq;
  dest_room_t dest_room;
  disp_free_t disp_free;
  logic [FETCH_LIMIT_W-1:0] func_limit;
  logic [FETCH_LIMIT_W-1:0] sq_limit;
  axi_a_t ar;
  logic ar_valid;
  logic ar_ready;
  axi_r_t r;
  logic r_valid;
  logic r_ready;
  sqe_land_t sqe;
  logic sqe_valid;
  logic sqe_ready;
  tag_rsv_t rsv_rel;
  cq_ref_t rsv_rel_cq;
  logic rsv_rel_charged;
  logic rsv_rel_valid;
  logic rsv_rel_ready;
  slot_t chead_slot;
  qptr_t chead;
  logic fatal_valid;
  func_t fatal_func;
  fw_evt_t evt;
  logic evt_valid;
  logic evt_ready;
  logic arb_idle;
  logic fetch_idle;

  // Function 3 weighted, no wakes
  assign func_wrr      = 4'b1000;
  assign arb_cfg       = '0;
  assign cq_wake       = '0;
  assign cq_wake_valid = 1'b0;

  `HN_UNIT_SQ_ARBITER(u_arb, qevt_ready_arb, arb_idle)

  // Consumed heads unread, events always taken
  assign chead_slot = '0;
  assign evt_ready  = 1'b1;

  `HN_UNIT_SQ_FETCH(u_fetch, qevt_ready_fetch, fetch_idle)

  localparam int unsigned FAIL_LIMIT = 20;

  `include "hn_unit_util.svh"

  // Every SQ completes into a CQ of its own, with the parking cap off
  always_comb begin
    for (int v = 0; v < NUM_VQ; v++) begin
      sq_cq[v]      = '0;
      sq_cq[v].slot = slot_t'(10 + v);
      sq_cq[v].gen  = cq_gen_t'(1);
      cq_room[v]    = cq_room_t'(MAX_BURST_SQE);
    end
  end

  // ==========================================================================
  // Checks and counters
  // ==========================================================================

  int last_progress;

  int tail_of[NUM_SQ];
  int next_index[NUM_SQ];
  int handed[NUM_SQ];
  int granted[NUM_SQ];
  int ar_waiting[NUM_SQ];
  int max_sq_slots[NUM_SQ];
  int incarnation_from[NUM_SQ];
  bit live[NUM_SQ];
  bit posting;

  // Grants of each function and SQ after a limit write that were decided
  // before it, and may pass the new limit once
  bit allow_func[NUM_FUNC];
  bit allow_sq[NUM_SQ];
  int over_allowed;

  function automatic int held_by_sq(int s);
    int n;
    n = 0;
    for (int i = 0; i < FETCH_SLOTS; i++) if (slot_sq[i].valid && int'(slot_sq[i].sq) == s) n++;
    return n;
  endfunction

  function automatic int held_by_func(int f);
    int n;
    n = 0;
    for (int s = 0; s < NUM_SQ; s++) if (SqFunc[s] == f) n += held_by_sq(s);
    return n;
  endfunction

  // Section 9.13 of the interface specification: a grant is accepted only
  // while its function holds fewer than FETCH_FUNC slots and its SQ fewer
  // than FETCH_SQ, except one grant of each decided before a lower limit
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int s = 0; s < NUM_SQ; s++) begin
        if (held_by_sq(s) > max_sq_slots[s]) max_sq_slots[s] = held_by_sq(s);
      end
      if (grant_valid && grant_ready) begin
        int s;
        int f;
        bit over;
        s = int'(grant.slot);
        f = int'(grant.func);
        granted[s] += int'(grant.count);
        ar_waiting[s]++;
        last_progress = cycle;
        over = (func_limit != 0) && (held_by_func(f) >= int'(func_limit));
        if (over && !allow_func[f]) begin
          fail($sformatf("grant of function %0d accepted while it holds %0d slots, limit %0d", f,
                         held_by_func(f), func_limit));
        end
        over_allowed += over ? 1 : 0;
        allow_func[f] = 1'b0;
        over = (sq_limit != 0) && (held_by_sq(s) >= int'(sq_limit));
        if (over && !allow_sq[s]) begin
          fail($sformatf("grant of SQ %0d accepted while it holds %0d slots, limit %0d", s,
                         held_by_sq(s), sq_limit));
        end
        over_allowed += over ? 1 : 0;
        allow_sq[s] = 1'b0;
      end
      if (sqe_valid && sqe_ready) begin
        int s;
        s = int'(sqe.slot);
        last_progress = cycle;
        if (live[s] && cycle >= incarnation_from[s]) begin
          if (int'(sqe.index) != next_index[s]) begin
            fail($sformatf("SQ %0d handed off index %0d, expected %0d", s, sqe.index,
                           next_index[s]));
          end
          next_index[s] = (next_index[s] + 1) % ENTRIES;
          handed[s]++;
        end
      end
      if (rsv_rel_valid && rsv_rel_ready) last_progress = cycle;
      if (evt_valid) fail($sformatf("fetch error event %s with no error", evt.code.name()));
    end
  end

  task automatic set_limits(int func_value, int sq_value);
    @(negedge clk);
    if (func_value < int'(func_limit) || func_limit == 0) begin
      foreach (allow_func[f]) allow_func[f] = 1'b1;
    end
    if (sq_value < int'(sq_limit) || sq_limit == 0) begin
      foreach (allow_sq[s]) allow_sq[s] = 1'b1;
    end
    func_limit = 5'(func_value);
    sq_limit   = 5'(sq_value);
  endtask

  // ==========================================================================
  // Host: doorbells and reads
  // ==========================================================================
  // Each SQ keeps up to DEPTH entries posted beyond those handed off, one
  // entry a doorbell, so a held read lets its SQ be granted one SQE at a
  // time. The host posts slowly enough that the single hand-off, which takes
  // landed slots in fixed priority, is never the bottleneck.

  sq_tail_evt_t tail_queue[$];
  int post_pct;
  int hold_sq;
  int hold_cycles;
  bit hold_seen;
  int hold_started;
  int lat_max;

  function automatic longint unsigned base_of(int s);
    return (longint'(64'h8_0000) + 64 * s) << 12;
  endfunction

  always @(negedge clk) begin
    if (rst_n && posting) begin
      for (int s = 0; s < NUM_SQ; s++) begin
        int posted;
        posted = (tail_of[s] - next_index[s] + ENTRIES) % ENTRIES;
        if (live[s] && posted < DEPTH && chance(post_pct)) begin
          tail_of[s] = (tail_of[s] + 1) % ENTRIES;
          tail_queue.push_back('{slot: slot_t'(s), tail: qptr_t'(tail_of[s])});
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_valid <= 1'b0;
    end else begin
      if (tail_valid && tail_ready) void'(tail_queue.pop_front());
      tail_valid <= (tail_queue.size() != 0);
      if (tail_queue.size() != 0) tail <= tail_queue[0];
    end
  end

  function automatic bit tail_queued(int s);
    foreach (tail_queue[i]) if (int'(tail_queue[i].slot) == s) return 1'b1;
    return 1'b0;
  endfunction

  // The fetch unit takes every beat as it comes, so a beat is counted as
  // it is presented
  typedef struct {
    int beats;
    int beat;
    int ready_at;
  } read_t;

  read_t reads[int];

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_ready <= 1'b0;
      r_valid  <= 1'b0;
    end else begin
      if (r_valid && !r_ready) fail("R beat not taken");
      if (ar_valid && ar_ready) begin
        read_t rd;
        int s;
        s = int'((ar.addr - base_of(0)) >> 18);
        ar_waiting[s]--;
        rd.beats = int'(ar.len) + 1;
        rd.beat = 0;
        rd.ready_at = cycle + $urandom_range(lat_max, 10);
        if (s == hold_sq && !hold_seen) begin
          rd.ready_at = cycle + hold_cycles;
          hold_seen = 1'b1;
          hold_started = cycle;
        end
        if (reads.exists(int'(ar.id))) fail($sformatf("AR ID %h reused while open", ar.id));
        reads[int'(ar.id)] = rd;
      end
      ar_ready <= chance(80);
      r_valid  <= 1'b0;
      begin
        int ids[$];
        ids.delete();
        foreach (reads[id]) if (reads[id].ready_at <= cycle) ids.push_back(id);
        if (ids.size() != 0 && chance(80)) begin
          int id;
          id = ids[$urandom_range(ids.size() - 1)];
          r.id    <= M_ID_W'(id);
          r.data  <= {8{32'(id)}};
          r.resp  <= AXI_RESP_OKAY;
          r.last  <= (reads[id].beat + 1 == reads[id].beats);
          r_valid <= 1'b1;
          reads[id].beat++;
          if (reads[id].beat == reads[id].beats) reads.delete(id);
        end
      end
    end
  end

  // Tracker and completion engine takers. A test may take the SQE and
  // give-back registers itself, one cycle at a time.
  bit takers_direct;
  bit sqe_take_now;
  bit rel_take_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsv_ready <= 1'b0;
      charge_ready <= 1'b0;
      sqe_ready <= 1'b0;
      rsv_rel_ready <= 1'b0;
    end else begin
      rsv_ready <= chance(70);
      charge_ready <= chance(80);
      sqe_ready <= takers_direct ? sqe_take_now : chance(80);
      rsv_rel_ready <= takers_direct ? rel_take_now : chance(80);
    end
  end

  // Dispatch queues of the tracker
  `include "hn_unit_disp.svh"

  // Fetch slots held by each destination, and the most seen since a reset
  // of the counts
  int dest_most[2];

  always @(posedge clk) begin
    if (rst_n) begin
      int held[2];
      held = '{0, 0};
      for (int i = 0; i < FETCH_SLOTS; i++) begin
        if (slot_sq[i].valid) held[SqQid[slot_sq[i].sq] == 0]++;
      end
      if (held[1] > ADMIN_FETCH_SLOTS) fail($sformatf("admin reads hold %0d fetch slots", held[1]));
      if (held[0] > IO_FETCH_SLOTS) fail($sformatf("I/O reads hold %0d fetch slots", held[0]));
      foreach (held[d]) if (held[d] > dest_most[d]) dest_most[d] = held[d];
    end
  end

  // ==========================================================================
  // Queue events
  // ==========================================================================

  task automatic send_qevt(qevt_t value);
    @(negedge clk);
    qevt = value;
    qevt_valid = 1'b1;
    @(negedge clk);
    qevt_valid = 1'b0;
  endtask

  task automatic create_sq(int s);
    qevt_t value;
    value = '0;
    value.op = QEVT_CREATE_SQ;
    value.slot = slot_t'(s);
    value.func = func_t'(SqFunc[s]);
    value.qid = qid_t'(SqQid[s]);
    value.base_page = hpage_t'(base_of(s) >> 12);
    value.qsize = qptr_t'(ENTRIES - 1);
    value.cq_slot = slot_t'(10 + s);
    value.is_admin = (SqQid[s] == 0);
    value.prio = SqPrio[s];
    send_qevt(value);
    tail_of[s] = 0;
    next_index[s] = 0;
    incarnation_from[s] = cycle;
    live[s] = 1'b1;
    ar_waiting[s] = 0;
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  int window;

  task automatic measure(output int counts[NUM_SQ]);
    int start[NUM_SQ];
    foreach (start[s]) start[s] = handed[s];
    repeat (window) @(posedge clk);
    foreach (counts[s]) counts[s] = handed[s] - start[s];
  endtask

  // One read of SQ s is held for the length of the window. Every SQ of
  // another function must keep at least half the rate it had without the
  // hold. The other SQs of the function of s share what is left of its
  // limit, so they are only required to keep others_pct percent.
  task automatic hold_phase(string name, int s, int others_pct);
    int base[NUM_SQ];
    int held[NUM_SQ];
    measure(base);
    hold_sq = s;
    hold_cycles = window + 200;
    hold_seen = 1'b0;
    wait (hold_seen);
    repeat (100) @(posedge clk);
    measure(held);
    for (int q = 0; q < NUM_SQ; q++) begin
      $display("tb_sq_fetch_limit: %s: SQ %0d of function %0d, %0d SQEs without the hold, %0d with it",
               name, q, SqFunc[q], base[q], held[q]);
      if (q == s) continue;
      if (SqFunc[q] != SqFunc[s] && 2 * held[q] < base[q]) begin
        fail($sformatf("%s: SQ %0d of function %0d kept %0d of %0d SQEs", name, q, SqFunc[q],
                       held[q], base[q]));
      end
      if (SqFunc[q] == SqFunc[s] && 100 * held[q] < others_pct * base[q]) begin
        fail($sformatf("%s: SQ %0d of the same function kept %0d of %0d SQEs", name, q, held[q],
                       base[q]));
      end
    end
    while (cycle < hold_started + hold_cycles + 50) @(posedge clk);
    hold_sq = -1;
  endtask

  task automatic drain();
    int start;
    posting = 1'b0;
    start = cycle;
    for (int s = 0; s < NUM_SQ; s++) begin
      while (live[s] && next_index[s] != tail_of[s]) begin
        @(posedge clk);
        if (cycle - last_progress > 3000) begin
          fail($sformatf("SQ %0d stuck at %0d of tail %0d", s, next_index[s], tail_of[s]));
          return;
        end
      end
    end
    repeat (50) @(posedge clk);
    if (!arb_idle || !fetch_idle) fail("units not idle after the drain");
    $display("tb_sq_fetch_limit: drained in %0d cycles", cycle - start);
    posting = 1'b1;
  endtask

  // ==========================================================================
  // Credit of a function at its fetch limit
  // ==========================================================================
  // A function skipped at its FETCH_FUNC limit keeps its deficit and takes
  // part in refills up to two quanta, while a function whose SQs with
  // entries are all held aside holds one quantum. Function 2 has SQ 3 alone
  // at weight 1, so its quantum is 8. The credit is read from the arbiter,
  // and a refill seen at one falling edge is applied at the next rising
  // edge.

  localparam int Quantum = 8;
  localparam int CreditSettle = 20;
  localparam int CreditMinRefills = 3;

  function automatic int credit_of(int f);
    return int'($signed(u_arb.u_select.credit_q[f]));
  endfunction

  task automatic credit_phase(string name, bit at_func_limit, int length);
    int refills;
    int prev;
    int expected;
    int now;
    bit refill;
    bit setup_bad;
    hold_sq = 3;
    hold_cycles = length;
    hold_seen = 1'b0;
    wait (hold_seen);
    repeat (CreditSettle) @(posedge clk);

    // SQ 3 is listed again once an entry is posted behind the held read, and
    // no grant empties it while the read is held
    if (at_func_limit) begin
      while (!u_arb.u_select.work_q[2] && cycle < hold_started + 1000) @(posedge clk);
      if (!u_arb.u_select.work_q[2]) fail($sformatf("%s: SQ 3 never listed", name));
      repeat (2) @(posedge clk);
    end

    // SQ 3 leaves its list when its next turn finds it at the limit
    if (!at_func_limit) begin
      while (!u_arb.u_limit.limit_held_q[3] && cycle < hold_started + 1000) @(posedge clk);
      if (!u_arb.u_limit.limit_held_q[3]) fail($sformatf("%s: SQ 3 never held aside", name));
      repeat (3) @(posedge clk);
    end

    refills = 0;
    setup_bad = 1'b0;
    @(negedge clk);
    while (cycle < hold_started + hold_cycles - CreditSettle) begin
      prev = credit_of(2);
      refill = u_arb.u_select.refill_q;
      if (at_func_limit && (fetch_room[2] || !u_arb.u_select.work_q[2])) setup_bad = 1'b1;
      if (!at_func_limit && !u_arb.u_limit.limit_held_q[3]) setup_bad = 1'b1;
      @(negedge clk);
      now = credit_of(2);
      if (refill) refills++;
      if (at_func_limit) begin
        expected = refill ? prev + Quantum : prev;
        if (expected > 2 * Quantum) expected = 2 * Quantum;
      end else begin
        expected = Quantum;
      end
      if (now != expected) begin
        fail($sformatf("%s: credit of function 2 went from %0d to %0d%s, expected %0d", name,
                       prev, now, refill ? " at a refill" : "", expected));
      end
    end
    now = credit_of(2);
    $display("tb_sq_fetch_limit: %s: %0d refills during the hold, credit of function 2 ends at %0d",
             name, refills, now);
    if (setup_bad) begin
      fail($sformatf("%s: %0s during the hold", name,
                     at_func_limit ? "SQ 3 unlisted or function 2 below its limit" :
                         "SQ 3 put back"));
    end
    if (refills < CreditMinRefills) begin
      fail($sformatf("%s: only %0d refills during the hold, at least %0d needed", name, refills,
                     CreditMinRefills));
    end
    if (at_func_limit && now != 2 * Quantum) begin
      fail($sformatf("%s: credit of function 2 is %0d after %0d refills, expected two quanta",
                     name, now, refills));
    end
    while (cycle < hold_started + hold_cycles + 50) @(posedge clk);
    hold_sq = -1;
  endtask

  // ==========================================================================
  // Meetings of slot releases
  // ==========================================================================
  // The SQE and give-back registers are taken by the test, so that the
  // hand-off and the release of fetch slots happen in cycles it chooses.

  bit sqe_valid_prev;
  bit sqe_ready_prev;
  bit rel_valid_prev;
  bit rel_ready_prev;
  int meet_count;
  int meet_cycle;

  always @(posedge clk) begin
    sqe_valid_prev <= sqe_valid;
    sqe_ready_prev <= sqe_ready;
    rel_valid_prev <= rsv_rel_valid;
    rel_ready_prev <= rsv_rel_ready;
  end

  // A hold at the SQ limit in the cycle a fetch slot of the same SQ is seen
  // freed. The hold wins, so in the next cycle the SQ is still held aside
  // with no put-back pending, and only a later release puts it back.
  bit meet_armed;
  int meet_slot;

  always @(posedge clk) begin
    if (rst_n && meet_armed) begin
      meet_armed = 1'b0;
      if (!u_arb.u_limit.limit_held_q[meet_slot] || u_arb.u_limit.pend_q[meet_slot]) begin
        fail($sformatf("hold meets release: SQ %0d held %0b, put-back pending %0b after the meet",
                       meet_slot, u_arb.u_limit.limit_held_q[meet_slot],
                       u_arb.u_limit.pend_q[meet_slot]));
      end
    end
    if (rst_n && u_arb.u_limit.hold_i && (|u_arb.u_limit.fall)
        && ((u_arb.u_limit.prev_q[u_arb.u_limit.fall_lo].sq == u_arb.u_limit.s2_slot_i)
            || (u_arb.u_limit.prev_q[u_arb.u_limit.fall_hi].sq == u_arb.u_limit.s2_slot_i))) begin
      meet_count++;
      meet_cycle = cycle;
      meet_slot  = int'(u_arb.u_limit.s2_slot_i);
      meet_armed = 1'b1;
    end
  end

  // Entries posted one doorbell at a time, each waiting for its grant when
  // one_grant is set, so that every entry is fetched into a slot of its own
  task automatic post(int s, int entries, bit one_grant);
    repeat (entries) begin
      int taken;
      taken = granted[s];
      tail_of[s] = (tail_of[s] + 1) % ENTRIES;
      tail_queue.push_back('{slot: slot_t'(s), tail: qptr_t'(tail_of[s])});
      while (one_grant && granted[s] == taken) @(negedge clk);
    end
  endtask

  task automatic wait_landed(int s, int slots);
    int start;
    start = cycle;
    // A slot is shown a cycle before its AR, so the grants still waiting
    // for their AR are counted too
    while (!(held_by_sq(s) == slots && ar_waiting[s] == 0 && reads.size() == 0
             && tail_queue.size() == 0)) begin
      @(negedge clk);
      if (cycle - start > 2000) begin
        fail($sformatf("SQ %0d holds %0d slots with %0d reads open, expected %0d landed", s,
                       held_by_sq(s), reads.size(), slots));
        return;
      end
    end
    repeat (20) @(negedge clk);
  endtask

  // The SQE register is taken in one cycle, and the give-back register
  // offset cycles later
  task automatic take_both(int offset);
    sqe_take_now = 1'b1;
    @(negedge clk);
    sqe_take_now = 1'b0;
    repeat (offset - 1) @(negedge clk);
    rel_take_now = 1'b1;
    @(negedge clk);
    rel_take_now = 1'b0;
  endtask

  // One destination stops taking commands. The SQs of the other keep at
  // least half their rate, the stopped one's SQs hand nothing off once its
  // places are used, and its reads stop at their share of the fetch slots.
  task automatic dest_phase(string name, int admin);
    int base[NUM_SQ];
    int stopped[NUM_SQ];
    int cap;
    cap = admin ? ADMIN_FETCH_SLOTS : IO_FETCH_SLOTS;
    measure(base);
    dest_most = '{0, 0};
    disp_take_pct[admin] = 0;
    repeat (500) @(posedge clk);
    measure(stopped);
    for (int q = 0; q < NUM_SQ; q++) begin
      $display("tb_sq_fetch_limit: %s: SQ %0d of function %0d, %0d SQEs before, %0d while stopped",
               name, q, SqFunc[q], base[q], stopped[q]);
      if ((SqQid[q] == 0) != admin && 2 * stopped[q] < base[q]) begin
        fail($sformatf("%s: SQ %0d kept %0d of %0d SQEs", name, q, stopped[q], base[q]));
      end
      if ((SqQid[q] == 0) == admin && stopped[q] != 0) begin
        fail($sformatf("%s: SQ %0d handed off %0d SQEs with no place", name, q, stopped[q]));
      end
    end
    $display("tb_sq_fetch_limit: %s: the stopped destination held up to %0d fetch slots", name,
             dest_most[admin]);
    if (dest_most[admin] < cap - DEST_ROOM_AHEAD) begin
      fail($sformatf("%s: the stopped destination held only %0d fetch slots", name,
                     dest_most[admin]));
    end
    disp_take_pct[admin] = 100;
    drain();
  endtask

  task automatic delete_sq(int s);
    qevt_t value;
    value = '0;
    value.op = QEVT_DELETE_SQ;
    value.slot = slot_t'(s);
    value.func = func_t'(SqFunc[s]);
    live[s] = 1'b0;
    send_qevt(value);
    while (!(unlinked_valid && int'(unlinked_slot) == s)) @(negedge clk);
  endtask

  // SQ 2 of function 1 takes three slots: the first is handed off and held
  // in the SQE register, and the deletion of the SQ drops the other two.
  // One give-back fills the give-back register and the other waits behind
  // it. A read of SQ 1 of the same function then waits for the SQE register.
  // With the right offset its hand-off and the waiting give-back free both
  // slots of the function in one cycle, and the arbiter sees two fetch slots
  // fall at once.
  task automatic two_falls_try(int offset, output bit met);
    met = 1'b0;
    drain();
    posting = 1'b0;
    set_limits(2, 4);
    @(negedge clk);
    takers_direct = 1'b1;
    sqe_take_now = 1'b0;
    rel_take_now = 1'b0;

    post(2, 3, 1'b1);
    wait_landed(2, 2);
    delete_sq(2);
    repeat (20) @(negedge clk);
    if (held_by_func(1) != 1 || !rsv_rel_valid) begin
      fail($sformatf("two falls: function 1 holds %0d slots, give-back offered %0b", held_by_func(1),
                     rsv_rel_valid));
    end

    post(1, 1, 1'b1);
    wait_landed(1, 1);
    if (held_by_func(1) != 2 || fetch_room[1]) begin
      fail($sformatf("two falls: function 1 shows %0d slots and room %0b at a limit of 2",
                     held_by_func(1), fetch_room[1]));
    end

    take_both(offset);
    for (int c = 0; c < 8 && !met; c++) begin
      if (sqe_valid && (!sqe_valid_prev || sqe_ready_prev) && int'(sqe.slot) == 1
          && rsv_rel_valid && (!rel_valid_prev || rel_ready_prev) && int'(rsv_rel.func) == 1) begin
        met = 1'b1;
        if (held_by_func(1) != 0) begin
          fail($sformatf("two falls: %0d slots of function 1 shown after both were freed",
                         held_by_func(1)));
        end
        @(negedge clk);
        if (!fetch_room[1]) fail("two falls: room of function 1 not back the cycle after");
      end else begin
        @(negedge clk);
      end
    end

    takers_direct = 1'b0;
    repeat (20) @(negedge clk);
    create_sq(2);
    set_limits(8, 4);
    posting = 1'b1;
    drain();
  endtask

  // SQ 6 holds four slots at a limit of four and is held aside, its first
  // SQE in the SQE register. The limit falls to one, and the register is
  // taken twice, gap cycles apart. Each take frees a slot, whose release
  // puts the SQ back, and the pop that follows holds it again. With the
  // right gap the second release is seen in the cycle of that hold. The
  // hold must win: the pending put-back of the SQ is cleared, so it waits
  // for the next release, and every entry of the SQ is still handed off.
  task automatic hold_meet_try(int gap, output bit met);
    int meets;
    met = 1'b0;
    drain();
    posting = 1'b0;
    @(negedge clk);
    takers_direct = 1'b1;
    sqe_take_now = 1'b0;
    rel_take_now = 1'b1;

    post(6, 5, 1'b1);
    post(6, 3, 1'b0);
    wait_landed(6, 4);
    set_limits(8, 1);
    repeat (10) @(negedge clk);
    meets = meet_count;
    sqe_take_now = 1'b1;
    @(negedge clk);
    sqe_take_now = 1'b0;
    repeat (gap - 1) @(negedge clk);
    sqe_take_now = 1'b1;
    @(negedge clk);
    sqe_take_now = 1'b0;
    repeat (40) @(negedge clk);
    if (meet_count != meets) begin
      met = 1'b1;
      if (meet_slot != 6) fail($sformatf("hold meets release: met on SQ %0d", meet_slot));
      if (held_by_sq(6) != 2 || !u_arb.u_limit.limit_held_q[6] || u_arb.u_limit.put_valid_o) begin
        fail($sformatf("hold meets release: SQ 6 holds %0d slots, held %0b, put-back %0b",
                       held_by_sq(6), u_arb.u_limit.limit_held_q[6], u_arb.u_limit.put_valid_o));
      end
    end

    takers_direct = 1'b0;
    set_limits(8, 4);
    posting = 1'b1;
    drain();
  endtask

  initial begin
    string test;
    cycle = 0;
    errors = 0;
    last_progress = 0;
    window = 3000;
    lat_max = 120;
    post_pct = 3;
    hold_sq = -1;
    posting = 1'b0;
    fetch_en = '1;
    fence = '0;
    func_limit = 5'(8);
    sq_limit = 5'(4);
    qevt = '0;
    qevt_valid = 1'b0;
    tail = '0;
    r = '0;
    foreach (live[s]) live[s] = 1'b0;
    takers_direct = 1'b0;
    sqe_take_now = 1'b0;
    rel_take_now = 1'b0;
    meet_count = 0;
    meet_armed = 1'b0;
    if (!$value$plusargs("HN_TEST=%s", test)) test = "limits";
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    for (int s = 0; s < NUM_SQ; s++) create_sq(s);
    posting = 1'b1;
    repeat (500) @(posedge clk);

    if (test == "limits") begin
      // Reset values: an I/O SQ, the admin SQ and an only urgent SQ each
      // with a read held
      hold_phase("I/O read of function 1 held", 1, 25);
      hold_phase("admin read of function 1 held", 0, 25);
      hold_phase("urgent read of function 3 held", 4, 25);
      drain();

      // Tight limits, then firmware lowers and raises them under traffic
      set_limits(2, 1);
      hold_phase("I/O read held at limits 2 and 1", 1, 0);
      set_limits(1, 1);
      repeat (1500) @(posedge clk);
      set_limits(16, 3);
      repeat (1500) @(posedge clk);
      set_limits(3, 0);
      repeat (1500) @(posedge clk);
      drain();

      // No bound: one held read takes every slot its SQ can get
      set_limits(0, 0);
      hold_sq = 6;
      hold_cycles = 2500;
      hold_seen = 1'b0;
      wait (hold_seen);
      while (cycle < hold_started + hold_cycles + 50) @(posedge clk);
      hold_sq = -1;
      if (max_sq_slots[6] <= 4) begin
        fail($sformatf("with no bound SQ 6 held at most %0d slots", max_sq_slots[6]));
      end
      set_limits(8, 4);
      drain();

      // An SQ held aside at its limit is deleted and created again while
      // its read is held, so its stale slots count against the new SQ
      hold_sq = 3;
      hold_cycles = 2000;
      hold_seen = 1'b0;
      wait (hold_seen);
      repeat (400) @(posedge clk);
      begin
        qevt_t value;
        value = '0;
        value.op = QEVT_DELETE_SQ;
        value.slot = slot_t'(3);
        value.func = func_t'(SqFunc[3]);
        live[3] = 1'b0;
        while (tail_queued(3)) @(posedge clk);
        repeat (4) @(posedge clk);
        send_qevt(value);
        while (!(unlinked_valid && int'(unlinked_slot) == 3)) @(posedge clk);
        repeat (60) @(posedge clk);
        create_sq(3);
      end
      repeat (300) @(posedge clk);
      if (held_by_sq(3) == 0) fail("the stale slots of SQ 3 left before the host answered");
      while (cycle < hold_started + hold_cycles + 50) @(posedge clk);
      hold_sq = -1;
      drain();
    end else if (test == "credit") begin
      // One held read puts function 2 at a function limit of 1, then SQ 3
      // is held aside at an SQ limit of 1 with no function limit. Under an
      // SQ limit of 1 the other functions seldom use up their credit, so
      // the second hold is longer to see as many refills.
      set_limits(1, 0);
      repeat (500) @(posedge clk);
      credit_phase("function 2 at its fetch limit", 1'b1, 3000);
      drain();
      set_limits(0, 1);
      repeat (500) @(posedge clk);
      credit_phase("SQ 3 held aside at its SQ limit", 1'b0, 12000);
      set_limits(8, 4);
      drain();
    end else if (test == "dest") begin
      set_limits(0, 0);
      repeat (500) @(posedge clk);
      dest_phase("mailbox stopped", 1);
      repeat (500) @(posedge clk);
      dest_phase("back end stopped", 0);
      set_limits(8, 4);
      repeat (500) @(posedge clk);
      drain();
    end else if (test == "meet") begin
      bit met;
      int tries;
      met = 1'b0;
      for (tries = 1; tries <= 4 && !met; tries++) two_falls_try(tries, met);
      if (!met) fail("two fetch slots of one function were never freed in one cycle");
      else $display("tb_sq_fetch_limit: two slots of function 1 freed in one cycle, offset %0d", tries - 1);
      met = 1'b0;
      for (tries = 2; tries <= 20 && !met; tries++) hold_meet_try(tries, met);
      if (!met) fail("a hold at the SQ limit never met a release of the same SQ");
      else $display("tb_sq_fetch_limit: hold met a release with the SQE register taken %0d cycles apart", tries - 1);
    end else begin
      fail($sformatf("unknown test %s", test));
    end

    $display("tb_sq_fetch_limit: %0d grants accepted over a lowered limit, each allowed once",
             over_allowed);
    for (int s = 0; s < NUM_SQ; s++) begin
      $display("tb_sq_fetch_limit: SQ %0d: %0d SQEs granted, %0d handed off, at most %0d slots",
               s, granted[s], handed[s], max_sq_slots[s]);
    end
    finish_test();
  end

  // Watchdog
  always @(posedge clk) begin
    if (rst_n && cycle - last_progress > 20000) begin
      fail("watchdog: no grant or hand-off for 20,000 cycles");
      $finish;
    end
    if (cycle > 400000) begin
      fail("cycle limit");
      $finish;
    end
  end

endmodule
