// ============================================================================
// hn_tb_tests_wake.svh : CQ wake, SQ turn and cap walk tests
// ============================================================================

  task run_wake_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_wake_turns":          test_wake_turns();
      "top_wake_latency":        test_wake_latency();
      "top_wake_stale_giveback": test_wake_stale_giveback();
      "top_wake_walk":           test_wake_walk();
      "top_wake_sq_delete":      test_wake_sq_delete();
      "top_wake_flr":            test_wake_flr();
      "top_wake_cq_recreate":    test_wake_cq_recreate();
      "top_wake_grant_delete":   test_wake_grant_delete();
      default:                   found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Figures of the specification
  // ==========================================================================

  // First put-back after a change of room, with no other wake in progress
  localparam longint WakePutBack = 16;

  // Doorbell W handshake to ARVALID of the SQE read from the deepest gated state. It
  // covers the slave and doorbell path, the grant and the read issue.
  localparam longint WakeDoorbellPath = 40;

  // Two stages of the CQ pipeline to the hand-off of a parked CQE, and the charge
  // decrement applied a cycle after it is registered
  localparam longint WakeCplStages = 3;

  // Longest gap between two grants of the arbiter
  localparam longint WakeGrantGap = 4;

  // Cycles of the cap walk for each CQ slot, and the cycles after it in which the room of
  // its last CQ is written
  localparam longint WakeWalkPerSlot = 9;
  localparam longint WakeWalkEnd = 2;

  // ==========================================================================
  // Set-up
  // ==========================================================================

  localparam int unsigned WakeFunc = 1;
  localparam int unsigned WakeSqDepth = 15;
  localparam longint WakeHoldMax = 400000;

  hn_tb_cmd        wake_log                      [$];
  bit              wake_stop;
  bit              wake_sq_stop[int unsigned];
  int unsigned     wake_running;

  // SQE reads of the function, each one grant
  longint          wake_rd_cycle                 [$];
  int unsigned     wake_rd_qid                   [$];
  int unsigned     wake_rd_entries               [$];
  longint unsigned wake_rd_addr                  [$];

  // SQE reads of any function issued and not yet answered, by AXI ID
  bit              wake_fetch_open[int unsigned];

  task wake_watch_reads();
    hn_tb_region region;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) continue;
      if (vif.m_rvalid && vif.m_rready && vif.m_rlast && wake_fetch_open.exists(int'(vif.m_rid)))
        wake_fetch_open.delete(int'(vif.m_rid));
      if (!(vif.m_arvalid && vif.m_arready)) continue;
      region = mem.region_of(vif.m_araddr);
      if (region != null && region.kind == REGION_SQ) wake_fetch_open[int'(vif.m_arid)] = 1;
      if (region == null || region.kind != REGION_SQ || region.func != int'(WakeFunc)) continue;
      wake_rd_cycle.push_back(model.cycle);
      wake_rd_qid.push_back(region.qid);
      wake_rd_entries.push_back((vif.m_arlen + 1) / 2);
      wake_rd_addr.push_back(vif.m_araddr);
    end
  endtask

  // First SQE read of SQs first_sq to last_sq at or after a cycle, -1 for none
  function longint wake_first_read(longint from, int unsigned first_sq, int unsigned last_sq);
    foreach (wake_rd_cycle[i]) begin
      if (wake_rd_cycle[i] >= from && wake_rd_qid[i] >= first_sq && wake_rd_qid[i] <= last_sq)
        return wake_rd_cycle[i];
    end
    return -1;
  endfunction

  function int unsigned wake_reads_between(longint from, longint to, int unsigned first_sq,
                                           int unsigned last_sq);
    wake_reads_between = 0;
    foreach (wake_rd_cycle[i]) begin
      if (wake_rd_cycle[i] >= from && wake_rd_cycle[i] < to && wake_rd_qid[i] >= first_sq &&
          wake_rd_qid[i] <= last_sq)
        wake_reads_between++;
    end
  endfunction

  // Stream of each SQ, so that one can be ended when its SQ goes
  process wake_proc[int unsigned];

  // Keeps an SQ near depth with flushes, up to 8 behind each doorbell
  task wake_stream(int unsigned sqid, int unsigned depth);
    hn_tb_cmd    open_q[$];
    hn_tb_cmd    cmd;
    int unsigned tail;
    int unsigned batch;
    hn_tb_hq     sq;
    int unsigned room;
    wake_proc[sqid] = process::self();
    wake_running++;
    sq = cap_vf.sqs[sqid];
    while (!wake_stop && !wake_sq_stop.exists(
        sqid
    )) begin
      for (int i = open_q.size() - 1; i >= 0; i--) begin
        if (open_q[i].completed) open_q.delete(i);
      end

      // Never more than the entries free in the host's view, so the stream never waits
      // inside the driver and can be stopped at any cycle
      room  = sq.size - 1 - (sq.tail + sq.size - sq.head) % sq.size;
      batch = depth - open_q.size();
      if (batch > 8) batch = 8;
      if (batch > room) batch = room;
      if (open_q.size() + 4 > depth || batch == 0) begin
        @(posedge vif.clk);
        continue;
      end
      for (int unsigned n = 0; n < batch; n++) begin
        cmd = cap_vf.io_cmd(sqid, 8'h00, 0, PRP_SINGLE, 0);
        cap_vf.prepare(cmd, tail);
        open_q.push_back(cmd);
        wake_log.push_back(cmd);
      end
      cap_vf.reg_wr(cap_vf.sq_db(sqid), tail);
    end
    if (!wake_sq_stop.exists(sqid)) foreach (open_q[i]) cap_vf.wait_done(open_q[i]);
    wake_running--;
  endtask

  task wake_start(int unsigned sqid);
    fork
      wake_stream(sqid, WakeSqDepth);
    join_none
    #0;
  endtask

  // Ends the stream of an SQ about to go, without waiting for its commands, and forgets
  // them
  task wake_end_stream(int unsigned sqid);
    hn_tb_cmd kept [$];
    longint   from;
    wake_sq_stop[sqid] = 1;
    from = model.cycle;
    while (wake_proc.exists(
        sqid
    ) && wake_proc[sqid].status() != process::FINISHED && model.cycle - from < 2000)
      @(posedge vif.clk);
    if (wake_proc.exists(sqid) && wake_proc[sqid].status() != process::FINISHED)
      model.fatal($sformatf("the stream of SQ %0d does not stop", sqid));
    wake_sq_stop.delete(sqid);
    wake_proc.delete(sqid);
    foreach (wake_log[i]) if (wake_log[i].sqid != sqid) kept.push_back(wake_log[i]);
    wake_log = kept;
  endtask

  // Waits for CQ 1 to fill, and checks that it parks exactly the cap and that its SQs are
  // no longer fetched
  task wake_settle_capped(int unsigned first_sq, int unsigned last_sq, int unsigned cap,
                          string what);
    longint from;
    wake_wait_full(1);
    repeat (CapSettle / 2) @(posedge vif.clk);
    wake_expect_parked(1, first_sq, last_sq, cap, what);
    from = model.cycle;
    repeat (2000) @(posedge vif.clk);
    if (wake_reads_between(from, model.cycle, first_sq, last_sq) != 0) begin
      model.fail($sformatf("%s: SQs of CQ 1 fetched while it is at its cap with no entry free", what
                 ));
    end
  endtask

  // Frees one entry of CQ 1 at short random spacings while wake_ring_on is set, each time
  // the host has read past the last doorbell
  bit wake_ring_on;
  bit wake_ring_busy;

  task wake_ringer();
    int unsigned read;
    wake_ring_busy = 1;
    while (wake_ring_on) begin
      repeat ($urandom_range(10, 60)) @(posedge vif.clk);
      if (!wake_ring_on) break;
      read = (cap_vf.cqs[1].head + CapCqSize - cap_rung_head[1]) % CapCqSize;
      if (read == 0) continue;
      cap_rung_head[1] = (cap_rung_head[1] + 1) % CapCqSize;
      cap_vf.reg_wr(cap_vf.cq_db(1), cap_rung_head[1]);
    end
    wake_ring_busy = 0;
  endtask

  task wake_ringer_start();
    wake_ring_on = 1;
    fork
      wake_ringer();
    join_none
  endtask

  task wake_ringer_stop();
    wake_ring_on = 0;
    while (wake_ring_busy) @(posedge vif.clk);
  endtask

  // Streams stop, every held CQ is reaped again and every command completes
  task wake_finish();
    model.step = "streams stopped and CQs reaped";
    wake_stop  = 1;
    cap_drain();
    while (wake_running != 0) @(posedge vif.clk);
    wake_stop = 0;
  endtask

  // Waits until the host has read a full CQ past its last head doorbell
  task wake_wait_full(int unsigned cq);
    int unsigned read;
    longint      from;
    from = model.cycle;
    do begin
      @(posedge vif.clk);
      read = (cap_vf.cqs[cq].head + CapCqSize - cap_rung_head[cq]) % CapCqSize;
    end while (read < CapCqRoom && model.cycle - from < 50000);
    if (read < CapCqRoom) begin
      model.fail(
          $sformatf(
          "CQ %0d holds %0d entries after %0d cycles, it never fills", cq, read, model.cycle - from
          ));
    end
  endtask

  // Commands of the listed SQs dispatched and not posted
  function int unsigned wake_parked(int unsigned first_sq, int unsigned last_sq);
    wake_parked = 0;
    foreach (wake_log[i]) begin
      if (wake_log[i].sqid < first_sq || wake_log[i].sqid > last_sq) continue;
      if (wake_log[i].dispatched && !wake_log[i].completed) wake_parked++;
    end
  endfunction

  function void wake_expect_parked(int unsigned cq, int unsigned first_sq, int unsigned last_sq,
                                   int unsigned expected, string what);
    int unsigned parked;
    parked = wake_parked(first_sq, last_sq);
    $display("[%0d] %s: %s, CQ %0d parks %0d CQEs of SQs %0d to %0d, cap in force %0d",
             model.cycle, cfg.test_name, what, cq, parked, first_sq, last_sq, expected);
    if (parked != expected) begin
      model.fail($sformatf(
                 "%s: CQ %0d parks %0d CQEs once settled, the cap in force is %0d",
                 what,
                 cq,
                 parked,
                 expected
                 ));
    end
  endfunction

  // ==========================================================================
  // SQs that share a CQ at its cap take turns
  // ==========================================================================

  // Rings the head doorbell of CQ 1 one entry at a time, rings times at random spacings,
  // and checks the share of each listed SQ of CQ 1 over that window.
  //
  // Bound on the counts. Each doorbell frees one entry, so the room of CQ 1 goes from 0
  // to 1 and one wake follows. The SQ that a wake puts back first takes that entry and
  // its grant sets its turn bit, and those put back behind it are held aside again
  // without a grant (section 7.2). The first SQ of a wake is the lowest slot with a clear
  // turn bit, and the bits are cleared only when every held SQ has its own set, so each
  // SQ is first exactly once in every run of n wakes. A window holds whole runs and a partial run at each end, so the SQEs of
  // two SQs fetched in it differ by at most 2, and the window's fetches number exactly its
  // doorbells. A command fetched before the window may complete in it, and one fetched in
  // it may complete after it. Each side holds at most C + 1 such commands, the charge and
  // one CQE handed to the write for the one free entry, so the completions of two SQs in
  // the window differ by at most 2 + 2 x (C + 1).
  task wake_turn_window(int unsigned sq_list[$], int unsigned cap, int unsigned rings);
    int unsigned fetched     [int unsigned];
    int unsigned done        [int unsigned];
    bit          listed      [int unsigned];
    int unsigned fetched_all;
    int unsigned fetch_bound;
    int unsigned done_bound;
    int unsigned low;
    int unsigned high;
    longint      from;
    longint      to;
    string       line;

    fetch_bound = 2;
    done_bound  = 2 + 2 * (cap + 1);
    foreach (sq_list[i]) begin
      listed[sq_list[i]]  = 1;
      fetched[sq_list[i]] = 0;
      done[sq_list[i]]    = 0;
    end

    model.step = $sformatf("%0d head doorbells of one entry on CQ 1", rings);
    from = model.cycle;
    for (int unsigned r = 0; r < rings; r++) begin
      repeat ($urandom_range(120, 320)) @(posedge vif.clk);
      cap_ring(1, 1);
    end
    repeat (600) @(posedge vif.clk);
    to = model.cycle;

    fetched_all = 0;
    foreach (wake_rd_cycle[i]) begin
      if (wake_rd_cycle[i] < from || wake_rd_cycle[i] >= to) continue;
      if (!listed.exists(wake_rd_qid[i])) continue;
      fetched[wake_rd_qid[i]] += wake_rd_entries[i];
      fetched_all += wake_rd_entries[i];
    end
    foreach (wake_log[i]) begin
      if (!listed.exists(wake_log[i].sqid)) continue;
      if (wake_log[i].completed && wake_log[i].cpl_cycle >= from && wake_log[i].cpl_cycle < to)
        done[wake_log[i].sqid]++;
    end

    line = "";
    foreach (sq_list[i]) begin
      line = {
        line,
        $sformatf(
            " SQ %0d: %0d fetched, %0d completed;",
            sq_list[i],
            fetched[sq_list[i]],
            done[sq_list[i]]
        )
      };
    end
    $display("[%0d] %s: %0d SQs at a cap of %0d over %0d doorbells in %0d cycles:%s", model.cycle,
             cfg.test_name, sq_list.size(), cap, rings, to - from, line);
    $display("[%0d] %s: bounds on the spread, %0d fetched and %0d completed", model.cycle,
             cfg.test_name, fetch_bound, done_bound);

    if (fetched_all != rings) begin
      model.fail($sformatf(
                 "%0d SQEs of CQ 1 fetched over %0d doorbells that each freed one entry",
                 fetched_all,
                 rings
                 ));
    end
    low  = fetched[sq_list[0]];
    high = low;
    foreach (sq_list[i]) begin
      if (fetched[sq_list[i]] < low) low = fetched[sq_list[i]];
      if (fetched[sq_list[i]] > high) high = fetched[sq_list[i]];
      if (done[sq_list[i]] == 0) begin
        model.fail($sformatf("SQ %0d completed nothing over the window", sq_list[i]));
      end
    end
    if (high - low > fetch_bound) begin
      model.fail(
          $sformatf(
          "SQEs fetched per SQ range from %0d to %0d, over the bound of %0d", low, high, fetch_bound
          ));
    end
    low  = done[sq_list[0]];
    high = low;
    foreach (sq_list[i]) begin
      if (done[sq_list[i]] < low) low = done[sq_list[i]];
      if (done[sq_list[i]] > high) high = done[sq_list[i]];
    end
    if (high - low > done_bound) begin
      model.fail($sformatf(
                 "commands completed per SQ range from %0d to %0d, over the bound of %0d",
                 low,
                 high,
                 done_bound
                 ));
    end
  endtask

  // SQs 1 to n of VF 1 share CQ 1 at a parking cap of C and are kept full of flushes. The
  // host reads CQ 1 at once but frees its entries one at a time.
  task test_wake_turns();
    int unsigned sqs;
    int unsigned cap;
    int unsigned rounds;
    int unsigned sq_list[$];

    sqs    = 4;
    cap    = 4;
    rounds = 40;
    void'($value$plusargs("HN_WAKE_SQS=%d", sqs));
    void'($value$plusargs("HN_WAKE_CAP=%d", cap));
    void'($value$plusargs("HN_WAKE_ROUNDS=%d", rounds));

    cap_setup(1, sqs, CapTagLimit, int'(cap));
    cap_limit[1] = cap;
    cap_checking = 1;
    fork
      wake_watch_reads();
    join_none

    model.step = $sformatf("%0d SQs filling CQ 1 to a cap of %0d", sqs, cap);
    for (int unsigned q = 1; q <= sqs; q++) wake_start(q);
    wake_settle_capped(1, sqs, cap, "CQ 1 filled");

    for (int unsigned q = 1; q <= sqs; q++) sq_list.push_back(q);
    wake_turn_window(sq_list, cap, rounds * sqs);
    repeat (CapSettle) @(posedge vif.clk);
    wake_expect_parked(1, 1, sqs, cap, "after the doorbells");
    wake_finish();
  endtask

  // ==========================================================================
  // Wake latency
  // ==========================================================================

  // SQs 1 to 4 of VF 1 share CQ 1, which sits at a cap of 8 with its SQs held aside. In
  // each round the host frees one entry with a head doorbell, and the first SQE read of a
  // held SQ must follow within the bound below. With +HN_WAKE_BUSY the free SQ runs at a
  // depth below the cap on its own CQ, which never caps, so no other wake is in progress
  // and the put-back SQ can find it ahead on the ready list.
  //
  // The bound adds the doorbell path of section 10 (40 cycles), two stages of the CQ
  // pipeline of section 15.2 and the charge decrement a cycle later (3), the first
  // put-back of section 6.3 (16) and one gap between grants of section 7.2 (4), and one
  // more gap with the free SQ busy. No figure of the specification covers the completion
  // engine's answer to a head doorbell beyond those two stages.
  task test_wake_latency();
    localparam int unsigned Cap = 8;
    localparam int unsigned Rounds = 12;
    bit          busy;
    longint      bound;
    longint      start;
    longint      first;
    longint      latency;
    longint      worst;
    longint      quiet_from;
    int unsigned reads;

    busy  = $test$plusargs("HN_WAKE_BUSY");
    bound = WakeDoorbellPath + WakeCplStages + WakePutBack + WakeGrantGap;
    if (busy) bound += WakeGrantGap;

    cap_setup(1, 4, CapTagLimit, int'(Cap));
    cap_limit[1] = Cap;
    cap_checking = 1;
    fork
      wake_watch_reads();
    join_none
    if (busy) begin
      fork
        cap_stream(cap_vf, cap_free_sq, Cap / 2);
      join_none
    end

    model.step = "CQ 1 filled to its cap";
    cap_fill(14);
    wake_wait_full(1);
    repeat (CapSettle / 2) @(posedge vif.clk);
    cap_expect_parked(1, Cap, model.step);

    worst = 0;
    quiet_from = model.cycle;
    for (int unsigned round = 0; round < Rounds; round++) begin
      model.step = $sformatf("wake latency, round %0d", round);
      repeat ($urandom_range(300, 1500)) @(posedge vif.clk);
      if (wake_reads_between(quiet_from, model.cycle, 1, 4) != 0) begin
        model.fail(
            $sformatf(
            "round %0d: SQs of CQ 1 fetched while it was at its cap with no entry free", round));
      end
      cap_ring(1, 1);
      start = model.cycle;
      while (wake_first_read(
          start - 1, 1, 4
      ) < 0 && model.cycle - start < bound + 2000)
      @(posedge vif.clk);
      first = wake_first_read(start - 1, 1, 4);
      if (first < 0) begin
        model.fail($sformatf("round %0d: no held SQ fetched after the head doorbell", round));
        continue;
      end
      latency = first - start;
      if (latency > worst) worst = latency;
      if (latency > bound) begin
        model.fail($sformatf(
                   "round %0d: first SQE read of a held SQ %0d cycles after the head doorbell, over %0d",
                   round,
                   latency,
                   bound
                   ));
      end
      repeat (400) @(posedge vif.clk);
      reads = wake_reads_between(start - 1, model.cycle, 1, 4);
      if (reads != 1) begin
        model.fail($sformatf(
                   "round %0d: %0d SQE reads of the held SQs after a doorbell that freed one entry",
                   round,
                   reads
                   ));
      end
      quiet_from = model.cycle;
    end
    $display(
        "[%0d] %s: head doorbell to the SQE read of a held SQ, %0d cycles at most over %0d rounds, bound %0d%s",
        model.cycle, cfg.test_name, worst, Rounds, bound, busy ? ", free SQ busy" : "");
    repeat (CapSettle) @(posedge vif.clk);
    cap_expect_parked(1, Cap, "after the rounds");
    cap_drain();
    if (busy) cap_stop_stream();
  endtask

  // ==========================================================================
  // Late give-back after many creations of a CQ slot
  // ==========================================================================

  // A read of 8 SQEs of SQ 1 is held by the host. SQs 1 to 3 and CQ 1 are deleted, CQ 1 is
  // created and deleted again several times and then created a last time with SQs 2 and
  // 3, which fill it to its cap. Only then does the held read return. A secondary's queue
  // identifiers keep their slots while it stays online, because RSC_SET_COUNT maps them
  // and is refused unless it is offline (section 9.8), and queue commands never move them
  // (section 9.7), so every creation of CQ 1 lands in the same slot. The default of 7
  // deletions makes 8 creations after the grant, which brings the slot's 2-bit generation
  // back to the one the grant named, so only the uncharged mark of section 6.3 keeps the
  // give-back off the charge of the new CQ 1. The commands outstanding to it must stay at
  // exactly the cap.
  task test_wake_stale_giveback();
    localparam int unsigned Cap = 12;
    int unsigned recreate;
    int unsigned tail;
    int unsigned entries;
    longint      created;
    hn_tb_cmd    cmd;

    recreate = 7;
    void'($value$plusargs("HN_WAKE_RECREATE=%d", recreate));
    cap_setup(1, 3, CapTagLimit, int'(Cap));
    cap_limit[1] = Cap;
    cap_checking = 1;
    fork
      wake_watch_reads();
      cap_stream(cap_vf, cap_free_sq, Cap / 2);
    join_none
    repeat (1000) @(posedge vif.clk);

    model.step = "held read of SQ 1";
    axi.slow_qid    = 1;
    axi.slow_cycles = WakeHoldMax;
    axi.slow_func   = int'(WakeFunc);
    for (int unsigned n = 0; n < 8; n++) begin
      cmd = cap_vf.io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
      cap_vf.prepare(cmd, tail);
    end
    cap_slow_issued = -1;
    cap_slow_back   = -1;
    fork
      cap_watch_slow_read(1);
    join_none
    cap_vf.reg_wr(cap_vf.sq_db(1), tail);
    while (cap_slow_issued < 0 && model.cycle < 100000) @(posedge vif.clk);
    entries = 0;
    foreach (wake_rd_cycle[i]) if (wake_rd_qid[i] == 1) entries += wake_rd_entries[i];
    if (cap_slow_issued < 0 || entries != 8) begin
      model.fatal($sformatf("the read of SQ 1 to be held carries %0d SQEs, expected 8", entries));
    end

    model.step = "SQs 1 to 3 and CQ 1 deleted with the read held";
    for (int unsigned q = 1; q <= 3; q++) cap_delete_sq(q);
    cap_vf.delete_cq(1);
    for (int unsigned k = 0; k < recreate; k++) begin
      model.step = $sformatf("CQ 1 created and deleted, time %0d", k + 1);
      cap_vf.create_cq(1, CapCqSize, 1, 1);
      cap_vf.delete_cq(1);
    end

    model.step = "CQ 1 created a last time with SQs 2 and 3";
    cap_vf.create_cq(1, CapCqSize, 1, 1);
    cap_rung_head[1] = 0;
    for (int unsigned q = 2; q <= 3; q++) cap_vf.create_sq(q, CapSqSize, 1);
    cap_deleting.delete();
    created = model.cycle;
    for (int unsigned q = 2; q <= 3; q++) begin
      automatic int unsigned sq = q;
      fork
        wake_stream(sq, WakeSqDepth);
      join_none
    end
    repeat (CapSettle) @(posedge vif.clk);
    if (cap_slow_back >= 0) begin
      model.fail($sformatf("the held read returned at %0d, before the host let it go", cap_slow_back
                 ));
    end
    wake_expect_parked(1, 2, 3, Cap, "new CQ 1 at its cap, old read still held");

    model.step = "held read let go";
    axi.release_slow();
    while (cap_slow_back < 0 && model.cycle < created + WakeHoldMax) @(posedge vif.clk);
    $display(
        "[%0d] %s: read of 8 SQEs held from %0d to %0d over %0d creations of CQ 1, the last at %0d",
        model.cycle, cfg.test_name, cap_slow_issued, cap_slow_back, recreate + 1, created);
    if (cap_slow_back < created) begin
      model.fail($sformatf(
                 "the held read returned at %0d, before the last creation of CQ 1 at %0d",
                 cap_slow_back,
                 created
                 ));
    end
    repeat (CapSettle) @(posedge vif.clk);
    wake_expect_parked(1, 2, 3, Cap, "new CQ 1 after the old read returned");
    $display("[%0d] %s: CQ 1 held at most %0d commands, cap in force %0d", model.cycle,
             cfg.test_name, cap_held_max[1], Cap);
    cap_stop = 1;
    wake_finish();
    cap_stop_stream();
  endtask

  // ==========================================================================
  // Cap walk under completion traffic
  // ==========================================================================

  // VF 1 has CQs 1 to 4 with SQs 2c - 1 and 2c on CQ c, all kept full of flushes in
  // batches of up to 8. CQ 1 is not reaped and sits at the parking cap with parked CQEs,
  // while CQs 2 to 4 are reaped and complete without pause.
  //
  // Raised: the room of the last CQ of the walk is written within 9 x NUM_VQ + 2 cycles of
  // the apply (section 6.3), CQ 1's held SQs are put back within 16 cycles of its room
  // opening, and the put-back SQ's grant reaches the host port within the doorbell path's
  // 40 cycles. The host takes every CQE write at once, so no cycle of the walk is one in
  // which the pipeline admits nothing.
  //
  // Lowered below what CQ 1 holds: once the walk has ended no grant of the function is
  // wider than the new cap, CQ 1 stays capped until its charge falls below it, and every
  // CQ that is then left unreaped parks exactly the new cap.
  task test_wake_walk();
    localparam int unsigned Cqs = 4;
    localparam int unsigned CapLow = 4;
    localparam int unsigned CapHigh = 12;
    localparam int unsigned CapLower = 3;
    longint      walk;
    longint      bound;
    longint      applied;
    longint      first;
    longint      narrow_from;
    int unsigned wide;
    int unsigned held;

    walk        = WakeWalkPerSlot * longint'(cap_num_vq()) + WakeWalkEnd;
    bound       = walk + WakePutBack + WakeDoorbellPath;

    cap_cqs     = Cqs;
    cap_sqs_per = 2;
    fw.assign_vf(WakeFunc, 2 * Cqs + 1, Cqs + 1);
    cap_vf = host_of(WakeFunc);
    cap_vf.enable();
    fw.park_cap(WakeFunc, CapLow);
    for (int unsigned c = 1; c <= Cqs; c++) begin
      cap_vf.create_cq(c, CapCqSize, c, 1);
      cap_rung_head[c] = 0;
    end
    cap_vf.hold_cq[1] = 1;
    for (int unsigned q = 1; q <= 2 * Cqs; q++) cap_vf.create_sq(q, CapSqSize, (q + 1) / 2);
    fork
      wake_watch_reads();
    join_none
    for (int unsigned q = 1; q <= 2 * Cqs; q++) begin
      automatic int unsigned sq = q;
      fork
        wake_stream(sq, WakeSqDepth);
      join_none
    end

    model.step = $sformatf("CQ 1 at a cap of %0d, CQs 2 to 4 reaped", CapLow);
    repeat (CapSettle) @(posedge vif.clk);
    wake_expect_parked(1, 1, 2, CapLow, model.step);
    if (wake_reads_between(model.cycle - 2000, model.cycle, 1, 2) != 0)
      model.fail("SQs 1 and 2 fetched while CQ 1 sits at its cap with no entry free");
    if (wake_reads_between(model.cycle - 2000, model.cycle, 3, 2 * Cqs) == 0)
      model.fail("no SQ of CQs 2 to 4 fetched while they are reaped");

    // Raised
    model.step = $sformatf("cap raised to %0d under traffic", CapHigh);
    fw.wr(hn_regs_pkg::FW_FUNC_SEL, WakeFunc);
    fw.wr(hn_regs_pkg::FW_PARK_CAP, CapHigh);
    applied = model.cycle;
    fw.wr(hn_regs_pkg::FW_CFG_APPLY, 32'h1 << hn_regs_pkg::APPLY_PARK_BIT);
    while (wake_first_read(
        applied, 1, 2
    ) < 0 && model.cycle - applied < bound + 4000)
      @(posedge vif.clk);
    first = wake_first_read(applied, 1, 2);
    if (first < 0) begin
      model.fail($sformatf(
                 "SQs of CQ 1 not fetched in %0d cycles after the cap was raised", bound + 4000));
    end else begin
      $display(
          "[%0d] %s: SQs of CQ 1 fetched %0d cycles after the raised cap was applied, bound %0d (walk %0d)",
          model.cycle, cfg.test_name, first - applied, bound, walk);
      if (first - applied > bound) begin
        model.fail($sformatf(
                   "SQs of CQ 1 fetched %0d cycles after the raised cap was applied, over %0d",
                   first - applied,
                   bound
                   ));
      end
    end
    repeat (CapSettle) @(posedge vif.clk);
    wake_expect_parked(1, 1, 2, CapHigh, model.step);

    // Lowered below what CQ 1 holds
    model.step = $sformatf("cap lowered to %0d under traffic", CapLower);
    fw.wr(hn_regs_pkg::FW_PARK_CAP, CapLower);
    applied = model.cycle;
    fw.wr(hn_regs_pkg::FW_CFG_APPLY, 32'h1 << hn_regs_pkg::APPLY_PARK_BIT);
    narrow_from = applied + walk + WakeDoorbellPath;
    repeat (walk + 2000) @(posedge vif.clk);
    if (wake_reads_between(applied, model.cycle, 1, 2) != 0)
      model.fail("SQs 1 and 2 fetched while CQ 1 holds more than the lowered cap");
    cap_ring(1, CapHigh - CapLower - 1);
    repeat (2000) @(posedge vif.clk);
    if (wake_reads_between(applied, model.cycle, 1, 2) != 0)
      model.fail($sformatf(
                 "SQs 1 and 2 fetched while CQ 1 holds %0d, at the lowered cap", CapLower + 1));
    cap_ring(1, 2);
    repeat (CapSettle) @(posedge vif.clk);
    if (wake_reads_between(applied, model.cycle, 1, 2) == 0)
      model.fail("SQs 1 and 2 not fetched after CQ 1 fell below the lowered cap");
    wake_expect_parked(1, 1, 2, CapLower, "CQ 1 after it fell below the lowered cap");

    // Every CQ left unreaped
    model.step = "CQs 2 to 4 no longer reaped";
    for (int unsigned c = 2; c <= Cqs; c++) cap_vf.hold_cq[c] = 1;
    repeat (CapSettle) @(posedge vif.clk);
    for (int unsigned c = 2; c <= Cqs; c++)
      wake_expect_parked(c, 2 * c - 1, 2 * c, CapLower, model.step);

    wide = 0;
    held = 0;
    foreach (wake_rd_cycle[i]) begin
      if (wake_rd_cycle[i] < narrow_from) continue;
      held++;
      if (wake_rd_entries[i] > CapLower) begin
        if (wide == 0) begin
          model.fail($sformatf(
                     "SQE read of %0d entries for SQ %0d at %0d, after the walk to a cap of %0d",
                     wake_rd_entries[i],
                     wake_rd_qid[i],
                     wake_rd_cycle[i],
                     CapLower
                     ));
        end
        wide++;
      end
    end
    $display("[%0d] %s: %0d SQE reads after the walk to a cap of %0d, %0d wider than it",
             model.cycle, cfg.test_name, held, CapLower, wide);
    cap_checking = 0;
    wake_finish();
  endtask

  // ==========================================================================
  // Cases of the review of the wake rules
  // ==========================================================================

  localparam int unsigned WakeCaseSqs = 4;
  localparam int unsigned WakeCaseCap = 4;
  localparam int unsigned WakeCaseRounds = 4;
  localparam int unsigned WakeCaseTurns = 20;

  task wake_case_setup();
    cap_setup(1, WakeCaseSqs, CapTagLimit, int'(WakeCaseCap));
    cap_limit[1] = WakeCaseCap;
    cap_checking = 1;
    fork
      wake_watch_reads();
    join_none
    model.step = "CQ 1 filled to its cap";
    for (int unsigned q = 1; q <= WakeCaseSqs; q++) wake_start(q);
    wake_settle_capped(1, WakeCaseSqs, WakeCaseCap, model.step);
  endtask

  // The SQs of CQ 1 share its room in turn once the case is over, and it parks the cap
  task wake_case_end();
    int unsigned sq_list[$];
    wake_settle_capped(1, WakeCaseSqs, WakeCaseCap, "CQ 1 filled again");
    for (int unsigned q = 1; q <= WakeCaseSqs; q++) sq_list.push_back(q);
    wake_turn_window(sq_list, WakeCaseCap, WakeCaseTurns * WakeCaseSqs);
    repeat (CapSettle) @(posedge vif.clk);
    wake_expect_parked(1, 1, WakeCaseSqs, WakeCaseCap, "after the doorbells");
    wake_finish();
  endtask

  // SQs 1 to 4 share CQ 1 at a cap of 4. While the host frees entries of CQ 1 at short
  // spacings, so that wakes of CQ 1 come often, SQ 2 is deleted, held aside or put back,
  // and created again on CQ 1. A deleted SQ is never fetched after its deletion has ended,
  // and the creation clears its turn bit, so SQ 2 then takes its turn with the others.
  task test_wake_sq_delete();
    longint gone;
    string  what;
    wake_case_setup();
    for (int unsigned round = 0; round < WakeCaseRounds; round++) begin
      what = $sformatf("SQ 2 deleted under wakes of CQ 1, round %0d", round);
      model.step = what;
      wake_ringer_start();
      repeat ($urandom_range(0, 300)) @(posedge vif.clk);
      wake_end_stream(2);
      cap_delete_sq(2);
      gone = model.cycle;
      repeat ($urandom_range(200, 600)) @(posedge vif.clk);
      wake_ringer_stop();
      if (wake_reads_between(gone, model.cycle, 2, 2) != 0) begin
        model.fail($sformatf("round %0d: SQ 2 fetched after its deletion ended", round));
      end
      cap_vf.create_sq(2, CapSqSize, 1);
      cap_deleting.delete(2);
      wake_start(2);
      wake_settle_capped(1, WakeCaseSqs, WakeCaseCap, what);
    end
    wake_case_end();
  endtask

  // SQs 1 to 4 share CQ 1 at a cap of 4. The host frees one entry of CQ 1 and VF 1 gets an
  // FLR 0 to 24 cycles later, while the wake of CQ 1 is in progress. After each reset the
  // queues are created again in the same slots, CQ 1 fills to the same cap, which the reset
  // keeps (section 9.9), and no SQ is left held or put back by the old wake.
  task test_wake_flr();
    int unsigned     waited;
    longint unsigned stale  [$];
    string           what;
    wake_case_setup();
    for (int unsigned round = 0; round < WakeCaseRounds; round++) begin
      what = $sformatf("FLR of VF 1 during a wake of CQ 1, round %0d", round);
      model.step = what;
      cap_ring(1, 1);
      repeat ($urandom_range(0, 24)) @(posedge vif.clk);
      vif.flr[CapFunc] <= 1'b1;
      @(posedge vif.clk);
      vif.flr[CapFunc] <= 1'b0;
      cap_checking = 0;
      model.fence(CapFunc);
      for (int unsigned q = 1; q <= WakeCaseSqs; q++) wake_end_stream(q);
      cap_vf.alive = 0;
      waited = 0;
      while (!vif.flr_done[CapFunc] && waited < 200000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (!vif.flr_done[CapFunc]) model.fatal("flr_done_o of VF 1 never pulses");
      model.clear_function(CapFunc);
      model.unfence(CapFunc);
      stale.delete();
      foreach (model.cqe_count[k]) if ((k >> 16) == CapFunc) stale.push_back(k);
      foreach (stale[i]) begin
        model.cqe_count.delete(stale[i]);
        if (model.msg_count.exists(stale[i])) model.msg_count.delete(stale[i]);
      end
      host.delete(CapFunc);
      wake_log.delete();

      cap_vf = host_of(CapFunc);
      cap_vf.enable();
      cap_queues();
      cap_checking = 1;
      for (int unsigned q = 1; q <= WakeCaseSqs; q++) wake_start(q);
      wake_settle_capped(1, WakeCaseSqs, WakeCaseCap, what);
    end
    wake_case_end();
  endtask

  // SQs 1 to 4 share CQ 1 at a cap of 4. In each round they are deleted while the host
  // frees entries of CQ 1 at short spacings, so the doorbells and the discard of their
  // parked CQEs raise the room of CQ 1 from 0 as the deletions land. CQ 1 is then deleted
  // and created again in the same slot with SQs 1 to 4, and fills to exactly its cap.
  task test_wake_cq_recreate();
    string what;
    wake_case_setup();
    for (int unsigned round = 0; round < WakeCaseRounds; round++) begin
      what = $sformatf("CQ 1 deleted and created again while woken, round %0d", round);
      model.step = what;
      wake_ringer_start();
      for (int unsigned q = 1; q <= WakeCaseSqs; q++) begin
        repeat ($urandom_range(0, 100)) @(posedge vif.clk);
        wake_end_stream(q);
        cap_delete_sq(q);
      end
      wake_ringer_stop();
      cap_vf.delete_cq(1);
      cap_vf.create_cq(1, CapCqSize, 1, 1);
      cap_rung_head[1] = 0;
      for (int unsigned q = 1; q <= WakeCaseSqs; q++) cap_vf.create_sq(q, CapSqSize, 1);
      cap_deleting.delete();
      for (int unsigned q = 1; q <= WakeCaseSqs; q++) wake_start(q);
      wake_settle_capped(1, WakeCaseSqs, WakeCaseCap, what);
    end
    wake_case_end();
  endtask

  // SQs 1 and 2 of VF 1 share CQ 1 with the cap off and are kept full of flushes, with
  // one SQE per grant. With the row's host latency every fetch slot is taken, so the arbiter often holds a grant it
  // has made until a slot frees. SQ 2 is deleted and created again several times. Reads
  // of an SQ are issued only before its deletion ends (section 9.7), so no SQE read may
  // reach the deleted queue's memory after that, and none of its SQEs may be dispatched.
  // Admin commands of the primary kept outstanding, up to eight, until the stop bit is set
  bit wake_admin_stop;
  bit wake_admin_done;

  task wake_admin_stream(hn_tb_host pf);
    hn_tb_cmd open[$];
    hn_tb_cmd cmd;
    wake_admin_done = 0;
    while (!wake_admin_stop) begin
      while (open.size() != 0 && open[0].completed) void'(open.pop_front());
      if (open.size() < 8) begin
        cmd = pf.admin_cmd(8'h0a);
        cmd.sqe_dw[10] = 8'h07;
        pf.submit(cmd);
        open.push_back(cmd);
      end else begin
        @(posedge vif.clk);
      end
    end
    foreach (open[i]) pf.wait_done(open[i]);
    wake_admin_done = 1;
  endtask

  task test_wake_grant_delete();
    localparam int unsigned Rounds = 8;
    localparam int unsigned FetchSlots = 16;
    longint unsigned base;
    longint          gone;
    int unsigned     late;
    int unsigned     open_now;
    int unsigned     open_most;
    hn_tb_host       pf;
    cap_setup(1, 2, CapTagLimit, 0);
    cap_vf.hold_cq.delete(1);

    // The case needs every fetch slot taken, so the slot limits are turned
    // off. I/O reads take at most 15 of the 16 slots, and admin reads of the
    // primary, held as long by the row's host latency, take the rest.
    fw.wr(hn_regs_pkg::FW_SLOT_LIMIT, 32'h0);
    pf = host_of(0);
    pf.enable();
    wake_admin_stop = 0;
    fork
      wake_admin_stream(pf);
    join_none

    // An arbitration burst of 0 makes every grant one SQE and one read
    fw.arbitration_set(WakeFunc, 32'h0);
    fork
      wake_watch_reads();
    join_none
    for (int unsigned q = 1; q <= 2; q++) wake_start(q);
    repeat (4000) @(posedge vif.clk);

    for (int unsigned round = 0; round < Rounds; round++) begin
      model.step = $sformatf("SQ 2 deleted with every fetch slot taken, round %0d", round);
      repeat ($urandom_range(0, 400)) @(posedge vif.clk);

      // The deletion is meant to meet every fetch slot taken
      for (int unsigned spin = 0; spin < 2000 && wake_fetch_open.size() < FetchSlots; spin++) begin
        @(posedge vif.clk);
      end
      base     = cap_vf.sqs[2].region.base;
      open_now = wake_fetch_open.size();
      if (open_now > open_most) open_most = open_now;
      $display("[%0d] %s: round %0d, %0d SQE reads outstanding as SQ 2 is deleted", model.cycle,
               cfg.test_name, round, open_now);
      wake_end_stream(2);
      cap_delete_sq(2);
      gone = model.cycle;
      $display("[%0d] %s: round %0d, deletion of SQ 2 ended", model.cycle, cfg.test_name, round);
      repeat (3000) @(posedge vif.clk);
      late = 0;
      foreach (wake_rd_cycle[i]) begin
        if (wake_rd_cycle[i] > gone && wake_rd_addr[i] >= base &&
            wake_rd_addr[i] < base + 64 * CapSqSize)
          late++;
      end
      if (late != 0) begin
        model.fail(
            $sformatf(
            "round %0d: %0d SQE reads of deleted SQ 2 issued after its deletion ended", round, late
            ));
      end
      cap_vf.create_sq(2, CapSqSize, 1);
      cap_deleting.delete(2);
      wake_start(2);
    end
    $display(
        "[%0d] %s: SQ 2 deleted and created again %0d times, at most %0d SQE reads outstanding",
        model.cycle, cfg.test_name, Rounds, open_most);
    if (open_most < FetchSlots) begin
      model.fail($sformatf(
                 "set-up: at most %0d SQE reads outstanding at a deletion, so the %0d fetch slots were never all taken",
                 open_most,
                 FetchSlots
                 ));
    end
    wake_admin_stop = 1;
    while (!wake_admin_done) @(posedge vif.clk);
    wake_finish();
  endtask
