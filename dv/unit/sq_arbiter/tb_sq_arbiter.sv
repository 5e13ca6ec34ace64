// ============================================================================
// tb_sq_arbiter.sv : SQ arbiter parking cap unit testbench
// ============================================================================

`include "hn_assert.svh"

module tb_sq_arbiter;
  import hn_pkg::*;

  localparam int unsigned NUM_FUNC = 4;
  localparam int unsigned NUM_VQ = 20;
  localparam int unsigned NUM_SQ = 7;
  localparam int unsigned NUM_CQ_SLOT = 16;
  localparam int unsigned ENTRIES = 64;

  // SQ slot 0 is the admin SQ of function 1 on CQ slot 0, which has the admin
  // cap. SQs 1 to 4 of function 1 share CQ 10, SQ 5 of function 1 has CQ 11
  // to itself, and SQ 6 of function 2 has CQ 12.
  localparam int unsigned SharedCq = 10;
  localparam int unsigned SharedCap = 13;
  localparam int unsigned OwnCq = 11;
  localparam int unsigned OtherCq = 12;
  localparam int unsigned OtherCap = 20;

  // A held SQ returns within one pass of the return scan after the wake
  localparam int unsigned ReturnBound = 2 * NUM_VQ + 40;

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
  arb_cfg_t arb_cfg;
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
  logic cap_wake;
  logic idle;

  hn_sq_arbiter #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_VQ  (NUM_VQ)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .tail_i           (tail),
      .tail_valid_i     (tail_valid),
      .tail_ready_o     (tail_ready),
      .qevt_i           (qevt),
      .qevt_valid_i     (qevt_valid),
      .qevt_ready_o     (qevt_ready),
      .func_fetch_en_i  (fetch_en),
      .func_wrr_i       ('0),
      .func_room_i      ('1),
      .func_admin_room_i('1),
      .arb_cfg_i        (arb_cfg),
      .arb_cfg_valid_i  (1'b0),
      .arb_cfg_ready_o  (),
      .grant_o          (grant),
      .grant_valid_o    (grant_valid),
      .grant_ready_i    (grant_ready),
      .rsv_o            (rsv),
      .rsv_valid_o      (rsv_valid),
      .rsv_ready_i      (rsv_ready),
      .charge_o         (charge),
      .charge_valid_o   (charge_valid),
      .charge_ready_i   (charge_ready),
      .unlinked_slot_o  (unlinked_slot),
      .unlinked_valid_o (unlinked_valid),
      .sq_cq_i          (sq_cq),
      .cq_room_i        (cq_room),
      .cap_wake_i       (cap_wake),
      .idle_o           (idle)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  `HN_ASSERT_HANDSHAKE(grant_hs, grant_valid, grant_ready, grant, clk, rst_n)
  `HN_ASSERT_HANDSHAKE(rsv_hs, rsv_valid, rsv_ready, rsv, clk, rst_n)
  `HN_ASSERT_HANDSHAKE(charge_hs, charge_valid, charge_ready, charge, clk, rst_n)

  // ==========================================================================
  // Model
  // ==========================================================================

  int cycle;
  int errors;

  int sq_func[NUM_SQ];
  int sq_cq_of[NUM_SQ];
  int sq_tail[NUM_SQ];
  int sq_head[NUM_SQ];
  int sq_grants[NUM_SQ];
  int sq_last_grant[NUM_SQ];

  int cap[NUM_CQ_SLOT];
  int charge_of[NUM_CQ_SLOT];
  int charge_max[NUM_CQ_SLOT];
  bit reap[NUM_CQ_SLOT];
  int reap_pct;
  int last_wake;

  sq_tail_evt_t tail_queue[$];
  bit feed;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors >= 20) begin
      $display("TEST FAILED: stopped after %0d errors", errors);
      $finish;
    end
  endtask

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  // Room of section 6.3 of the specification: 8 while the cap is off,
  // otherwise the cap less the charge, at most 8
  function automatic int room_of(int c);
    if (cap[c] == 0) return MAX_BURST_SQE;
    if (charge_of[c] >= cap[c]) return 0;
    return (cap[c] - charge_of[c] > MAX_BURST_SQE) ? MAX_BURST_SQE : cap[c] - charge_of[c];
  endfunction

  function automatic int sq_of_slot(slot_t s);
    return int'(s);
  endfunction

  always_comb begin
    for (int s = 0; s < NUM_VQ; s++) begin
      sq_cq[s].slot = slot_t'((s < NUM_SQ) ? sq_cq_of[s] : 0);
      sq_cq[s].gen  = cq_gen_t'(1);
    end
  end

  // Rooms change at the clock edge that takes a charge or a completion, as
  // the completion engine's flops do, and a room that opens wakes the
  // arbiter for one pass of its return scan
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      cap_wake <= 1'b0;
      for (int c = 0; c < NUM_VQ; c++) cq_room[c] <= cq_room_t'((c < NUM_CQ_SLOT) ? room_of(c) : 0);
    end else begin
      int room_before[NUM_CQ_SLOT];
      bit opened;
      for (int c = 0; c < NUM_CQ_SLOT; c++) room_before[c] = room_of(c);

      // The grant register holds the grant of a waiting charge, since no
      // grant is loaded before the charge of the last one is taken
      if (charge_valid && charge_ready) begin
        int s;
        s = sq_of_slot(grant.slot);
        if (charge.count != grant.count) fail("charge count differs from its grant");
        if (int'(charge.cq) != sq_cq_of[s]) fail("charge names another CQ than its SQ's");
        if (int'(charge.func) != sq_func[s]) fail("charge names another function");
        charge_of[charge.cq] += int'(charge.count);
        if (charge_of[charge.cq] > charge_max[charge.cq])
          charge_max[charge.cq] = charge_of[charge.cq];
        if (cap[charge.cq] != 0 && charge_of[charge.cq] > cap[charge.cq]) begin
          fail($sformatf(
               "CQ %0d charged to %0d over its cap of %0d by a grant of %0d to SQ %0d",
               charge.cq,
               charge_of[charge.cq],
               cap[charge.cq],
               charge.count,
               s
               ));
        end
      end

      // Commands of each reaped CQ finish at random
      for (int c = 0; c < NUM_CQ_SLOT; c++) begin
        if (reap[c] && charge_of[c] > 0 && chance(reap_pct)) charge_of[c]--;
      end

      opened = 1'b0;
      for (int c = 0; c < NUM_CQ_SLOT; c++) begin
        if (room_before[c] == 0 && room_of(c) != 0) opened = 1'b1;
        cq_room[c] <= cq_room_t'(room_of(c));
      end
      cap_wake <= opened;
      if (opened) last_wake = cycle;
    end
  end

  // Grants, reservations and charges are taken at random
  always @(posedge clk) begin
    if (!rst_n) begin
      grant_ready  <= 1'b0;
      rsv_ready    <= 1'b0;
      charge_ready <= 1'b0;
    end else begin
      if (grant_valid && grant_ready) begin
        int s;
        s = sq_of_slot(grant.slot);
        if (s >= NUM_SQ) begin
          fail($sformatf("grant of slot %0d, which was never created", grant.slot));
        end else begin
          if (int'(grant.head) != sq_head[s])
            fail($sformatf("SQ %0d granted at head %0d, expected %0d", s, grant.head, sq_head[s]));
          if (grant.cq != sq_cq[s]) fail($sformatf("grant of SQ %0d names another CQ", s));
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
      grant_ready  <= chance(70);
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
          if (rung < ENTRIES / 2 && tail_queue.size() < 4 && chance((s == 0) ? 2 : 20)) begin
            sq_tail_evt_t t;
            sq_tail[s] = (sq_tail[s] + ((s == 0) ? 1 : 16)) % ENTRIES;
            t.slot = slot_t'(s);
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
  // Phases
  // ==========================================================================

  task automatic create_sq(int s, int func, int cq, bit admin);
    qevt_t e;
    e = '0;
    e.op = QEVT_CREATE_SQ;
    e.slot = slot_t'(s);
    e.func = func_t'(func);
    e.qid = qid_t'(admin ? 0 : s);
    e.qsize = qptr_t'(ENTRIES - 1);
    e.cq_slot = slot_t'(cq);
    e.is_admin = admin;
    sq_func[s] = func;
    sq_cq_of[s] = cq;
    qevt <= e;
    qevt_valid <= 1'b1;
    do @(posedge clk); while (!qevt_ready);
    qevt_valid <= 1'b0;
  endtask

  function automatic int grants_of(int first, int last);
    int n;
    n = 0;
    for (int s = first; s <= last; s++) n += sq_grants[s];
    return n;
  endfunction

  initial begin
    int base;
    int shared_before;
    int stuck_start;
    tail = '0;
    tail_valid = 1'b0;
    qevt = '0;
    qevt_valid = 1'b0;
    arb_cfg = '0;
    fetch_en = 4'b0110;
    feed = 1'b0;
    reap_pct = 15;
    last_wake = 0;
    for (int c = 0; c < NUM_CQ_SLOT; c++) begin
      cap[c]  = 0;
      reap[c] = 1'b1;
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

    // Every SQ is granted while its CQ is reaped, and no CQ passes its cap
    feed = 1'b1;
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
    reap[SharedCq] = 1'b0;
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

    // The CQ is reaped again, and every held SQ returns within one return scan
    reap[SharedCq] = 1'b1;
    base = cycle;
    while (last_wake < base) @(posedge clk);
    repeat (ReturnBound) @(posedge clk);
    repeat (400) @(posedge clk);
    for (int s = 1; s <= 4; s++) begin
      if (sq_last_grant[s] < base)
        fail($sformatf("held SQ %0d not granted after its CQ opened", s));
    end

    // The admin CQ stops being reaped: the admin SQ stops at the admin cap, and
    // the I/O SQs of its function and the other function go on
    reap[0] = 1'b0;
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
    reap[0] = 1'b1;
    base = cycle;
    while (last_wake < base) @(posedge clk);
    repeat (ReturnBound) @(posedge clk);
    repeat (400) @(posedge clk);
    if (sq_last_grant[0] < base) fail("held admin SQ not granted after its CQ opened");

    // Drain: no more tails, every CQ reaped, and the unit goes idle
    feed = 1'b0;
    repeat (3000) @(posedge clk);
    for (int s = 0; s < NUM_SQ; s++) begin
      if (sq_head[s] != sq_tail[s]) fail($sformatf("SQ %0d left with entries", s));
    end
    if (!idle) fail("idle_o low after the drain");
    $display("tb_sq_arbiter: %0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
