// ============================================================================
// hn_tb_tests_arb.svh : arbitration and interrupt coalescing tests
// ============================================================================

  // Requirement figure
  localparam real ArbShareError = 0.10;  // relative to the expected share

  // ==========================================================================
  // Allowances and sizes
  // ==========================================================================

  // Fetches granted before a doorbell reaches the arbiter may still go out ahead of its SQ
  localparam int unsigned ArbOrderSlack = 3;

  // An SQ counts as backlogged while this many rung entries are still unfetched
  localparam int unsigned ArbMinBacklog = 8;

  // Each SQ keeps more commands open than the tag pool holds, because a lone backlogged SQ
  // can hold nearly every tag
  localparam int unsigned ArbSqSize = 2048;
  localparam int unsigned ArbDepth = 1280;
  localparam int unsigned ArbBatch = 32;

  // Cycles from a predicted vector event to its message on the MSI-X port. A time fire may
  // also wait behind other messages.
  localparam longint CoalLate = 96;
  localparam longint CoalTimeLate = 16;
  localparam longint CoalEarly = 2;

  typedef struct {
    longint      cycle;
    int unsigned func;
    int unsigned qid;
    int unsigned count;
  } arb_fetch_t;

  // Fetch monitor
  arb_fetch_t      arb_log                            [$];
  longint unsigned arb_fetched[longint unsigned];
  longint unsigned arb_rung[longint unsigned];
  longint unsigned arb_in_window[longint unsigned];
  longint          arb_min_backlog[longint unsigned];
  int unsigned     arb_burst_limit[int unsigned];
  int unsigned     arb_burst_max[longint unsigned];
  longint unsigned arb_watched                        [$];
  bit              arb_counting;

  // Streams
  bit              arb_stop[longint unsigned];
  int unsigned     arb_running;

  // Coalescing
  hn_tb_coal       coal;
  int unsigned     coal_cqe_ids[int unsigned]             [$];
  longint          coal_worst_wait[longint unsigned];
  longint unsigned coal_seen[longint unsigned];
  longint          coal_first_early[longint unsigned];

  task run_arb_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_arb_wrr":    test_arb_wrr();
      "top_arb_rr":     test_arb_rr();
      "top_arb_mixed":  test_arb_mixed();
      "top_coalescing": test_coalescing();
      default:          found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // SQE fetch monitor
  // ==========================================================================

  // Every SQE read burst on the host master port, by the SQ region it reads
  task arb_watch();
    hn_tb_region     region;
    arb_fetch_t      fetch;
    longint unsigned key;
    longint          backlog;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n && vif.m_arvalid && vif.m_arready &&
          vif.m_arid[hn_pkg::M_ID_W-1-:2] == 2'b01) begin
        region = mem.region_of(vif.m_araddr);
        if (region != null && region.kind == REGION_SQ) begin
          fetch.cycle = model.cycle;
          fetch.func  = region.func;
          fetch.qid   = region.qid;
          fetch.count = (int'(vif.m_arlen) + 1) * 32 / 64;
          arb_log.push_back(fetch);
          key = hn_tb_model::q_key(fetch.func, fetch.qid);
          arb_fetched[key] += fetch.count;
          if (arb_counting && arb_in_window.exists(key)) arb_in_window[key] += fetch.count;
          if (!arb_burst_max.exists(key) || fetch.count > arb_burst_max[key])
            arb_burst_max[key] = fetch.count;
          if (fetch.qid != 0 && arb_burst_limit.exists(
                  fetch.func
              ) && fetch.count > arb_burst_limit[fetch.func]) begin
            model.fail($sformatf(
                       "function %0d SQ %0d: one fetch of %0d SQEs, the arbitration burst allows %0d",
                       fetch.func,
                       fetch.qid,
                       fetch.count,
                       arb_burst_limit[fetch.func]
                       ));
          end
        end
      end
      if (arb_counting) begin
        foreach (arb_watched[i]) begin
          key     = arb_watched[i];
          backlog = longint'(arb_rung[key]) - longint'(arb_fetched[key]);
          if (backlog < arb_min_backlog[key]) arb_min_backlog[key] = backlog;
        end
      end
    end
  endtask

  function void arb_track(int unsigned func, int unsigned qid);
    longint unsigned key;
    key = hn_tb_model::q_key(func, qid);
    if (!arb_fetched.exists(key)) arb_fetched[key] = 0;
    if (!arb_rung.exists(key)) arb_rung[key] = 0;
  endfunction

  // Counts the SQEs fetched from each watched SQ over a window
  task arb_window(longint unsigned keys[$], int unsigned cycles);
    arb_in_window.delete();
    arb_min_backlog.delete();
    arb_watched = keys;
    foreach (keys[i]) begin
      arb_in_window[keys[i]]   = 0;
      arb_min_backlog[keys[i]] = longint'(1) << 40;
    end
    model.step   = $sformatf("arbitration window of %0d cycles", cycles);
    arb_counting = 1;
    repeat (cycles) @(posedge vif.clk);
    arb_counting = 0;
    foreach (keys[i]) begin
      if (arb_min_backlog[keys[i]] < 0) begin
        model.fail($sformatf(
                   "function %0d SQ %0d: %0d SQEs fetched beyond the tail rung by the host",
                   keys[i] >> 16,
                   keys[i] & 16'hffff,
                   -arb_min_backlog[keys[i]]
                   ));
      end else if (arb_min_backlog[keys[i]] < ArbMinBacklog) begin
        model.fail($sformatf(
                   "function %0d SQ %0d ran down to %0d unfetched SQEs in the window, so it was not kept backlogged",
                   keys[i] >> 16,
                   keys[i] & 16'hffff,
                   arb_min_backlog[keys[i]]
                   ));
      end
    end
  endtask

  // ==========================================================================
  // Saturating streams of flush commands
  // ==========================================================================

  // Keeps depth flushes open on one SQ, rung in batches so every grant can be whole
  task arb_stream(hn_tb_host h, int unsigned sqid, int unsigned depth);
    hn_tb_cmd        open_q[$];
    hn_tb_cmd        cmd;
    int unsigned     tail;
    int unsigned     added;
    longint unsigned key;
    key = hn_tb_model::q_key(h.func, sqid);
    arb_track(h.func, sqid);
    arb_stop[key] = 0;
    forever begin
      while (open_q.size() != 0 && open_q[0].completed) void'(open_q.pop_front());
      if (arb_stop[key] && open_q.size() == 0) break;

      if (!arb_stop[key] && open_q.size() + ArbBatch <= depth) begin
        added = 0;
        while (open_q.size() < depth) begin
          cmd = h.io_cmd(sqid, 8'h00, 0, PRP_SINGLE, 0);
          h.prepare(cmd, tail);
          open_q.push_back(cmd);
          added++;
        end
        h.reg_wr(h.sq_db(sqid), tail);
        arb_rung[key] += added;
      end
      repeat (cfg.reap_poll) @(posedge vif.clk);
    end
  endtask

  task arb_start(hn_tb_host h, int unsigned sqid);
    arb_running++;
    fork
      begin
        arb_stream(h, sqid, ArbDepth);
        arb_running--;
      end
    join_none
  endtask

  task arb_stop_all();
    foreach (arb_stop[k]) arb_stop[k] = 1;
    model.step = "arbitration streams drain";
    while (arb_running != 0) @(posedge vif.clk);
  endtask

  // ==========================================================================
  // Share checks
  // ==========================================================================

  // Each group's share of the SQEs fetched from all groups against its expected share
  function void arb_shares(string what, string names[$], longint unsigned counts[$],
                           real weights[$]);
    longint unsigned total;
    real             weight_sum;
    real             share;
    real             expect_share;
    real             error;
    real             worst;
    total      = 0;
    weight_sum = 0.0;
    foreach (counts[i]) total += counts[i];
    foreach (weights[i]) weight_sum += weights[i];
    if (total == 0) begin
      model.fail($sformatf("%s: no SQE fetched in the window", what));
      return;
    end
    worst = 0.0;
    foreach (counts[i]) begin
      share        = real'(counts[i]) / real'(total);
      expect_share = weights[i] / weight_sum;
      error        = (share - expect_share) / expect_share;
      if (error < 0.0) error = -error;
      if (error > worst) worst = error;
      $display("%s: %s %s, %0d SQEs, share %0.4f against %0.4f, off by %0.1f%%", cfg.test_name,
               what, names[i], counts[i], share, expect_share, 100.0 * error);
      if (error > ArbShareError) begin
        model.fail($sformatf(
                   "%s: %s has share %0.4f, expected %0.4f within %0.0f%%",
                   what,
                   names[i],
                   share,
                   expect_share,
                   100.0 * ArbShareError
                   ));
      end
    end
    $display("FIGURE %s %s worst deviation: measured %0.2f %%, requirement <= %0.2f %%, %s",
             cfg.test_name, what, 100.0 * worst, 100.0 * ArbShareError,
             (worst <= ArbShareError) ? "met" : "MISSED");
  endfunction

  function longint unsigned arb_count(int unsigned func, int unsigned qid);
    longint unsigned key;
    key = hn_tb_model::q_key(func, qid);
    return arb_in_window.exists(key) ? arb_in_window[key] : 0;
  endfunction

  // ==========================================================================
  // Order checks
  // ==========================================================================

  // I/O fetches of the function from log entry first on, up to the first fetch of SQ qid
  function int arb_fetches_before(int unsigned first, int unsigned func, int unsigned qid,
                                  output int unsigned at);
    arb_fetches_before = 0;
    at = arb_log.size();
    for (int unsigned i = first; i < arb_log.size(); i++) begin
      if (arb_log[i].func != func) continue;
      if (arb_log[i].qid == qid) begin
        at = i;
        return arb_fetches_before;
      end
      arb_fetches_before++;
    end
    return -1;
  endfunction

  // Admin commands while every I/O SQ is saturated: the admin SQ is fetched next
  task arb_admin_first(hn_tb_host h, int unsigned rounds, bit [31:0] arb_value);
    hn_tb_cmd    cmd;
    int unsigned first;
    int unsigned at;
    int          ahead;
    int          worst;
    worst = 0;
    for (int unsigned n = 0; n < rounds; n++) begin
      model.step = $sformatf("function %0d admin command %0d under load", h.func, n);
      cmd = h.admin_cmd(8'h0a);
      cmd.sqe_dw[10] = 8'h01;
      first = arb_log.size();
      h.submit(cmd);
      h.wait_done(cmd);
      ahead = arb_fetches_before(first, h.func, 0, at);
      if (ahead < 0) begin
        model.fail($sformatf("function %0d: admin SQE fetch not seen on the host port", h.func));
      end else begin
        if (ahead > worst) worst = ahead;
        if (ahead > ArbOrderSlack) begin
          model.fail(
              $sformatf(
              "function %0d: %0d I/O fetches went ahead of a waiting admin SQE", h.func, ahead));
        end
      end
      if (cmd.cqe_dw0 != arb_value) begin
        model.fail($sformatf(
                   "function %0d: Get Features Arbitration returns %h, set %h",
                   h.func,
                   cmd.cqe_dw0,
                   arb_value
                   ));
      end
      repeat (200 + $urandom % 200) @(posedge vif.clk);
    end
    $display("%s: function %0d admin SQE fetched after at most %0d I/O fetches (allowance %0d)",
             cfg.test_name, h.func, worst, ArbOrderSlack);
  endtask

  // Bursts on an idle urgent SQ while the weighted SQs are saturated
  task arb_urgent_first(hn_tb_host h, int unsigned urgent_sq, int unsigned rounds,
                        int unsigned burst);
    hn_tb_cmd        cmds    [$];
    int unsigned     tail;
    int unsigned     first;
    int unsigned     at;
    int              ahead;
    int              worst;
    int unsigned     between;
    longint unsigned key;
    longint unsigned target;
    key = hn_tb_model::q_key(h.func, urgent_sq);
    arb_track(h.func, urgent_sq);
    worst = 0;
    for (int unsigned n = 0; n < rounds; n++) begin
      model.step = $sformatf("urgent burst %0d", n);
      cmds.delete();
      for (int unsigned c = 0; c < burst; c++) begin
        cmds.push_back(h.io_cmd(urgent_sq, 8'h00, 0, PRP_SINGLE, 0));
        h.prepare(cmds[c], tail);
      end
      first  = arb_log.size();
      target = arb_fetched[key] + burst;
      h.reg_wr(h.sq_db(urgent_sq), tail);
      arb_rung[key] += burst;
      while (arb_fetched[key] < target) @(posedge vif.clk);
      ahead = arb_fetches_before(first, h.func, urgent_sq, at);
      if (ahead > worst) worst = ahead;
      if (ahead > ArbOrderSlack) begin
        model.fail(
            $sformatf(
            "function %0d: %0d weighted fetches went ahead of a waiting urgent SQ", h.func, ahead));
      end

      // Once the urgent SQ is served it keeps the turn until it is empty
      between = 0;
      for (int unsigned i = at; i < arb_log.size(); i++) begin
        if (arb_log[i].func == h.func && arb_log[i].qid != urgent_sq && arb_log[i].qid != 0)
          between++;
      end
      if (between != 0) begin
        model.fail($sformatf(
                   "function %0d: %0d weighted fetches between the fetches of one urgent burst",
                   h.func,
                   between
                   ));
      end
      foreach (cmds[c]) h.wait_done(cmds[c]);
      repeat (300 + $urandom % 300) @(posedge vif.clk);
    end
    $display("%s: urgent SQ fetched after at most %0d weighted fetches (allowance %0d)",
             cfg.test_name, worst, ArbOrderSlack);
  endtask

  // ==========================================================================
  // Set-up
  // ==========================================================================

  // NVMe Arbitration feature value
  static function bit [31:0] arb_feature(int unsigned hpw, int unsigned mpw, int unsigned lpw,
                                         int unsigned burst);
    return {8'(hpw), 8'(mpw), 8'(lpw), 5'h0, 3'(burst)};
  endfunction

  task arb_set_features(hn_tb_host h, bit [31:0] value);
    hn_tb_cmd cmd;
    cmd = h.admin_cmd(8'h09);
    cmd.sqe_dw[10] = 8'h01;
    cmd.sqe_dw[11] = value;
    h.admin(cmd);
    arb_burst_limit[h.func] = (value[2:0] >= 3) ? 8 : (1 << value[2:0]);
  endtask

  // One CQ without interrupts and one SQ per entry of prios, SQ n at QPRIO prios[n-1].
  // The shares of section 7.2 hold among SQs whose CQ is below its parking cap, and these
  // SQs together keep more commands open than any cap, so the cap is turned off.
  task arb_queues(hn_tb_host h, int unsigned prios[$]);
    fw.seq.get();
    fw.park_cap(h.func, 0);
    fw.seq.put();
    h.create_cq(1, 4096, 1, 0);
    foreach (prios[i]) begin
      h.create_sq(i + 1, ArbSqSize, 1, prios[i]);
      arb_track(h.func, i + 1);
    end
  endtask

  // ==========================================================================
  // Weighted round robin with urgent class
  // ==========================================================================

  // SQs 1 and 6 urgent, SQ 2 high, SQs 3 and 4 medium, SQ 5 low
  task test_arb_wrr();
    hn_tb_host              h;
    bit              [31:0] feature;
    int unsigned            warmup;
    int unsigned            window;
    longint unsigned        keys        [$];
    longint unsigned        high_sqes;
    longint unsigned        medium_sqes;
    longint unsigned        low_sqes;
    longint unsigned        weighted;
    warmup  = perf_plusarg("HN_ARB_WARMUP", 3000);
    window  = perf_plusarg("HN_ARB_WINDOW", 20000);
    feature = arb_feature(5, 2, 0, 2);
    fork
      arb_watch();
    join_none
    fw.assign_vf(1, 7, 2);
    h = host_of(1);
    h.enable(32, 1);
    arb_set_features(h, feature);
    arb_queues(h, '{0, 1, 2, 2, 3, 0});

    // The shares are those of the classes alone. With the slot limits on, an
    // SQ at FETCH_SQ is held aside and its share moves to the other classes.
    fw.wr(hn_regs_pkg::FW_SLOT_LIMIT, 32'h0);

    // Weighted classes alone
    for (int unsigned q = 2; q <= 5; q++) begin
      arb_start(h, q);
      keys.push_back(hn_tb_model::q_key(1, q));
    end
    repeat (warmup) @(posedge vif.clk);
    arb_window(keys, window);
    high_sqes   = arb_count(1, 2);
    medium_sqes = arb_count(1, 3) + arb_count(1, 4);
    low_sqes    = arb_count(1, 5);
    arb_shares("class", '{"high", "medium", "low"}, '{high_sqes, medium_sqes, low_sqes},
               '{6.0, 3.0, 1.0});
    arb_shares("medium SQ", '{"SQ 3", "SQ 4"}, '{arb_count(1, 3), arb_count(1, 4)}, '{1.0, 1.0});
    $display("[%0d] %s: %0d SQEs in %0d cycles, HPW 5, MPW 2, LPW 0, burst 4", model.cycle,
             cfg.test_name, high_sqes + medium_sqes + low_sqes, window);

    // New weights set under load
    feature = arb_feature(0, 1, 3, 2);
    arb_set_features(h, feature);
    repeat (warmup) @(posedge vif.clk);
    arb_window(keys, window);
    high_sqes   = arb_count(1, 2);
    medium_sqes = arb_count(1, 3) + arb_count(1, 4);
    low_sqes    = arb_count(1, 5);
    arb_shares("class after the change", '{"high", "medium", "low"},
               '{high_sqes, medium_sqes, low_sqes}, '{1.0, 2.0, 4.0});
    $display("[%0d] %s: %0d SQEs in %0d cycles, HPW 0, MPW 1, LPW 3, burst 4", model.cycle,
             cfg.test_name, high_sqes + medium_sqes + low_sqes, window);

    // Urgent bursts, then two saturated urgent SQs in round robin
    arb_urgent_first(h, 1, 6, 8);
    arb_start(h, 1);
    arb_start(h, 6);
    repeat (1000) @(posedge vif.clk);
    keys.push_back(hn_tb_model::q_key(1, 1));
    keys.push_back(hn_tb_model::q_key(1, 6));
    arb_window(keys, window / 2);
    weighted = arb_count(1, 2) + arb_count(1, 3) + arb_count(1, 4) + arb_count(1, 5);
    $display("[%0d] %s: saturated urgent SQs took %0d and %0d SQEs, the weighted classes %0d",
             model.cycle, cfg.test_name, arb_count(1, 1), arb_count(1, 6), weighted);
    arb_shares("urgent SQ", '{"SQ 1", "SQ 6"}, '{arb_count(1, 1), arb_count(1, 6)}, '{1.0, 1.0});
    if (weighted != 0) begin
      model.fail($sformatf(
                 "weighted classes took %0d SQEs while the urgent SQs were backlogged", weighted));
    end

    // The admin SQ goes ahead of the urgent one
    arb_admin_first(h, 4, feature);
    arb_stop_all();
    arb_burst_report(1);
  endtask

  function void arb_burst_report(int unsigned func);
    foreach (arb_burst_max[k]) begin
      if ((k >> 16) != func || (k & 16'hffff) == 0) continue;
      $display("%s: function %0d SQ %0d largest fetch %0d SQEs, limit %0d", cfg.test_name, func,
               k & 16'hffff, arb_burst_max[k], arb_burst_limit[func]);
    end
  endfunction

  // ==========================================================================
  // Round robin
  // ==========================================================================

  // The same SQs and settings as top_arb_wrr under CC.AMS = 000b share equally
  task test_arb_rr();
    hn_tb_host              h;
    bit              [31:0] feature;
    int unsigned            warmup;
    int unsigned            window;
    longint unsigned        keys    [$];
    string                  names   [$];
    longint unsigned        counts  [$];
    real                    weights [$];
    warmup  = perf_plusarg("HN_ARB_WARMUP", 3000);
    window  = perf_plusarg("HN_ARB_WINDOW", 20000);
    feature = arb_feature(5, 2, 0, 7);
    fork
      arb_watch();
    join_none
    fw.assign_vf(1, 6, 2);
    h = host_of(1);
    h.enable(32, 0);
    arb_set_features(h, feature);
    arb_queues(h, '{0, 1, 2, 2, 3});
    for (int unsigned q = 1; q <= 5; q++) begin
      arb_start(h, q);
      keys.push_back(hn_tb_model::q_key(1, q));
    end
    repeat (warmup) @(posedge vif.clk);
    arb_window(keys, window);
    for (int unsigned q = 1; q <= 5; q++) begin
      names.push_back($sformatf("SQ %0d", q));
      counts.push_back(arb_count(1, q));
      weights.push_back(1.0);
    end
    arb_shares("SQ", names, counts, weights);
    arb_admin_first(h, 4, feature);
    arb_stop_all();
    arb_burst_report(1);
  endtask

  // ==========================================================================
  // Both levels at once
  // ==========================================================================

  // VF 1 in WRR with weight 1, VF 2 in round robin with weight 3
  task test_arb_mixed();
    hn_tb_host              wrr;
    hn_tb_host              rr;
    bit              [31:0] feature;
    int unsigned            warmup;
    int unsigned            window;
    int unsigned            running;
    longint unsigned        keys      [$];
    longint unsigned        wrr_total;
    longint unsigned        rr_total;
    warmup  = perf_plusarg("HN_ARB_WARMUP", 3000);
    window  = perf_plusarg("HN_ARB_WINDOW", 40000);
    feature = arb_feature(2, 1, 0, 2);
    fork
      arb_watch();
    join_none
    fw.assign_vf(1, 4, 2);
    fw.assign_vf(2, 4, 2);
    wrr = host_of(1);
    rr = host_of(2);
    running = 2;
    fork
      begin
        wrr.enable(32, 1);
        arb_set_features(wrr, feature);
        arb_queues(wrr, '{1, 2, 3});
        running--;
      end
      begin
        rr.enable(32, 0);
        arb_queues(rr, '{0, 1, 3});
        running--;
      end
    join_none
    while (running != 0) @(posedge vif.clk);
    arb_burst_limit[2] = 8;
    fw.set_weight(1, 1);
    fw.set_weight(2, 3);

    for (int unsigned q = 1; q <= 3; q++) begin
      arb_start(wrr, q);
      arb_start(rr, q);
      keys.push_back(hn_tb_model::q_key(1, q));
      keys.push_back(hn_tb_model::q_key(2, q));
    end
    repeat (warmup) @(posedge vif.clk);
    arb_window(keys, window);
    wrr_total = arb_count(1, 1) + arb_count(1, 2) + arb_count(1, 3);
    rr_total  = arb_count(2, 1) + arb_count(2, 2) + arb_count(2, 3);
    arb_shares("function", '{"VF 1", "VF 2"}, '{wrr_total, rr_total}, '{1.0, 3.0});
    arb_shares("VF 1 class", '{"high", "medium", "low"},
               '{arb_count(1, 1), arb_count(1, 2), arb_count(1, 3)}, '{3.0, 2.0, 1.0});
    arb_shares("VF 2 SQ", '{"SQ 1 urgent", "SQ 2 high", "SQ 3 low"},
               '{arb_count(2, 1), arb_count(2, 2), arb_count(2, 3)}, '{1.0, 1.0, 1.0});
    $display("[%0d] %s: %0d SQEs in %0d cycles", model.cycle, cfg.test_name, wrr_total + rr_total,
             window);
    arb_admin_first(wrr, 2, feature);
    arb_stop_all();
    arb_burst_report(1);
    arb_burst_report(2);
  endtask

  // ==========================================================================
  // Interrupt coalescing
  // ==========================================================================

  // CQE write B responses raise vector events, and every message is matched to its prediction
  task coal_watch();
    hn_tb_region     region;
    hn_tb_cq_state   cq;
    hn_tb_coal_msg   msg;
    longint unsigned key;
    longint unsigned cq_key;
    int unsigned     id;
    longint          wait_cycles;
    longint          oldest;
    bit              predicted;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) continue;
      if (vif.m_awvalid && vif.m_awready && vif.m_awid[hn_pkg::M_ID_W-1-:2] == 2'b01) begin
        region = mem.region_of(vif.m_awaddr);
        if (region != null && region.kind == REGION_CQ) begin
          coal_cqe_ids[vif.m_awid].push_back(int'(hn_tb_model::q_key(region.func, region.qid)));
        end
      end
      if (vif.m_bvalid && vif.m_bready && vif.m_bid[hn_pkg::M_ID_W-1-:2] == 2'b01) begin
        id = vif.m_bid;
        if (coal_cqe_ids.exists(id) && coal_cqe_ids[id].size() != 0) begin
          cq_key = coal_cqe_ids[id].pop_front();
          if (model.cqs.exists(cq_key)) begin
            cq = model.cqs[cq_key];
            if (cq.ien) coal.event_at(cq_key >> 16, cq.vector, model.cycle);
          end
        end
      end
      if (vif.msix_valid && vif.msix_ready) begin
        key = hn_tb_coal::key(vif.msix_func, vif.msix_data[15:0]);
        coal_seen[key]++;
        predicted = coal.waiting(key) != 0;
        if (!predicted && coal.early_fire(key, model.cycle, oldest)) begin
          wait_cycles = model.cycle - oldest;
          if (!coal_worst_wait.exists(key) || wait_cycles > coal_worst_wait[key])
            coal_worst_wait[key] = wait_cycles;
          if (!coal_first_early.exists(key) || wait_cycles < coal_first_early[key])
            coal_first_early[key] = wait_cycles;
        end else if (!predicted) begin
          model.fail($sformatf(
                     "function %0d vector %0d: MSI-X message that the model does not predict",
                     key >> 16,
                     key & 16'hffff
                     ));
        end else begin
          msg = coal.take(key);
          if (model.cycle < msg.due - CoalEarly) begin
            model.fail($sformatf(
                       "function %0d vector %0d: message at %0d, predicted (%s) from %0d",
                       msg.func,
                       msg.vector,
                       model.cycle,
                       msg.cause,
                       msg.due
                       ));
          end
          // A pending message waits for the host to unmask, which is not the coalescing time
          wait_cycles = model.cycle - msg.oldest;
          if (msg.cause != "unmask") begin
            if (!coal_worst_wait.exists(key) || wait_cycles > coal_worst_wait[key])
              coal_worst_wait[key] = wait_cycles;
          end
          if (cfg.trace)
            $display(
                "[%0d] coalescing: function %0d vector %0d message (%s), due %0d, oldest event %0d",
                model.cycle,
                msg.func,
                msg.vector,
                msg.cause,
                msg.due,
                msg.oldest
            );
        end
      end
      coal.tick(model.cycle);

      // A predicted message that is not seen in time is reported once
      for (int i = coal.expected.size() - 1; i >= 0; i--) begin
        if (model.cycle > coal.expected[i].latest) begin
          msg = coal.expected[i];
          coal.expected.delete(i);
          model.fail($sformatf(
                     "function %0d vector %0d: message (%s) due at %0d not sent by %0d",
                     msg.func,
                     msg.vector,
                     msg.cause,
                     msg.due,
                     model.cycle
                     ));
        end
      end
    end
  endtask

  task coal_set(hn_tb_host h, int unsigned thr, int unsigned aggregation);
    hn_tb_cmd cmd;
    cmd = h.admin_cmd(8'h09);
    cmd.sqe_dw[10] = 8'h08;
    cmd.sqe_dw[11] = {16'h0, 8'(aggregation), 8'(thr)};
    h.admin(cmd);
    coal.configure(h.func, thr, aggregation);
    cmd = h.admin_cmd(8'h0a);
    cmd.sqe_dw[10] = 8'h08;
    h.admin(cmd);
    if (cmd.cqe_dw0[15:0] != {8'(aggregation), 8'(thr)}) begin
      model.fail($sformatf(
                 "Get Features Interrupt Coalescing returns %h, set %h",
                 cmd.cqe_dw0,
                 {
                   8'(aggregation), 8'(thr)
                 }
                 ));
    end
  endtask

  task coal_vector(hn_tb_host h, int unsigned vector, bit disable_coalescing);
    hn_tb_cmd cmd;
    cmd = h.admin_cmd(8'h09);
    cmd.sqe_dw[10] = 8'h09;
    cmd.sqe_dw[11] = {15'h0, disable_coalescing, 16'(vector)};
    h.admin(cmd);
    coal.set_disabled(h.func, vector, disable_coalescing);
    cmd = h.admin_cmd(8'h0a);
    cmd.sqe_dw[10] = 8'h09;
    cmd.sqe_dw[11] = vector;
    h.admin(cmd);
    if (cmd.cqe_dw0[16:0] != {disable_coalescing, 16'(vector)}) begin
      model.fail($sformatf(
                 "Get Features Interrupt Vector Configuration of vector %0d returns %h",
                 vector,
                 cmd.cqe_dw0
                 ));
    end
  endtask

  // Flushes on one SQ, one doorbell for all, not waited for
  task coal_flushes(hn_tb_host h, int unsigned sqid, int unsigned count, ref hn_tb_cmd all[$]);
    hn_tb_cmd    cmd;
    int unsigned tail;
    for (int unsigned n = 0; n < count; n++) begin
      cmd = h.io_cmd(sqid, 8'h00, 0, PRP_SINGLE, 0);
      h.prepare(cmd, tail);
      all.push_back(cmd);
    end
    h.reg_wr(h.sq_db(sqid), tail);
  endtask

  // A pending message may leave before the unmask write is answered, so it is predicted first
  task coal_mask(hn_tb_host h, int unsigned vector, bit mask);
    if (!mask) coal.set_mask(h.func, vector, 0, model.cycle);
    mmio.write(h.func, 1, hn_regs_pkg::MSIX_TABLE_BASE + 16 * vector + hn_regs_pkg::MSIX_VCTRL,
               32'(mask) << hn_regs_pkg::MSIX_VCTRL_MASK_BIT);
    mmio.wait_writes();
    if (mask) coal.set_mask(h.func, vector, 1, model.cycle);
  endtask

  task coal_pending(hn_tb_host h, int unsigned vector, bit expect_set, string when);
    bit [63:0] pba;
    mmio.read(h.func, 1, hn_regs_pkg::MSIX_PBA_BASE, pba, 8);
    if (pba[vector] != expect_set) begin
      model.fail($sformatf(
                 "%s: pending bit of vector %0d reads %0b, expected %0b (PBA %h)",
                 when,
                 vector,
                 pba[vector],
                 expect_set,
                 pba
                 ));
    end
  endtask

  // Every predicted message so far has been matched
  task coal_settle(string when, int unsigned cycles);
    repeat (cycles) @(posedge vif.clk);
    foreach (coal.expected[i]) begin
      model.fail($sformatf(
                 "%s: function %0d vector %0d still waits for a predicted message (%s) due at %0d",
                 when,
                 coal.expected[i].func,
                 coal.expected[i].vector,
                 coal.expected[i].cause,
                 coal.expected[i].due
                 ));
    end
  endtask

  // Messages seen on one vector of VF 1 since the last call, against the count from section 6.4.
  // A time fire before the full time can split a group of held events, so it may add one.
  longint unsigned coal_seen_mark[longint unsigned];
  longint unsigned coal_early_mark[longint unsigned];

  function void coal_expect_seen(int unsigned vector, longint unsigned count, string what);
    longint unsigned key;
    longint unsigned seen;
    longint unsigned early;
    key   = hn_tb_coal::key(1, vector);
    seen  = coal_seen.exists(key) ? coal_seen[key] : 0;
    early = coal.early.exists(key) ? coal.early[key] : 0;
    if (coal_seen_mark.exists(key)) seen -= coal_seen_mark[key];
    if (coal_early_mark.exists(key)) early -= coal_early_mark[key];
    coal_seen_mark[key]  = coal_seen.exists(key) ? coal_seen[key] : 0;
    coal_early_mark[key] = coal.early.exists(key) ? coal.early[key] : 0;
    $display("[%0d] %s: vector %0d, %s: %0d messages, expected %0d, %0d time fires in the window",
             model.cycle, cfg.test_name, vector, what, seen, count, early);
    if (seen < count || seen > count + early) begin
      model.fail($sformatf("vector %0d, %s: %0d messages, expected %0d", vector, what, seen, count
                 ));
    end
  endfunction

  // VF 1 with CQ n on vector n: vector 1 and 2 coalesced, 3 with coalescing disabled, 4 masked
  task test_coalescing();
    hn_tb_host       h;
    hn_tb_cmd        all          [$];
    longint          start;
    longint          limit;
    longint unsigned key;
    longint unsigned events;
    longint unsigned fires;
    longint unsigned seen;
    longint          waited;
    int unsigned     reset_cycles;
    coal            = new();
    coal.late       = CoalLate;
    coal.time_late  = CoalTimeLate;
    coal.time_early = cfg.vi_flex + hn_pkg::PF_PRIV_VI + 4;
    model.irq_exact = 0;
    fork
      coal_watch();
    join_none
    fw.assign_vf(1, 5, 5);
    h = host_of(1);
    h.enable();
    for (int unsigned q = 1; q <= 4; q++) begin
      h.create_cq(q, 64, q, 1);
      h.create_sq(q, 64, q);
    end
    coal_set(h, 3, 1);
    coal_vector(h, 3, 1);
    coal_settle("set-up", 500);

    // Threshold on vector 1, every event on vector 3
    model.step = "coalescing threshold";
    coal_flushes(h, 1, 8, all);
    coal_flushes(h, 3, 5, all);
    foreach (all[i]) h.wait_done(all[i]);
    coal_settle("threshold", 2000);
    coal_expect_seen(1, 2, "eight events with THR 3");
    coal_expect_seen(3, 5, "five events with coalescing disabled");

    // Full time unit on vector 2, threshold before the time on vector 1, masked vector 4. The
    // phase starts at a random point of the 100 us period.
    model.step = "coalescing time";
    repeat ($urandom % hn_tb_coal::TimeUnit) @(posedge vif.clk);
    start = model.cycle;
    coal_mask(h, 4, 1);
    coal_flushes(h, 2, 2, all);
    coal_flushes(h, 1, 2, all);
    coal_flushes(h, 4, 8, all);
    repeat (10000) @(posedge vif.clk);
    coal_flushes(h, 1, 2, all);
    repeat (5000) @(posedge vif.clk);
    if (!coal.pending_of(1, 4)) model.fail("vector 4 is not predicted pending while masked");
    coal_pending(h, 4, 1, "vector 4 masked after its threshold");
    coal_mask(h, 4, 0);
    repeat (200) @(posedge vif.clk);
    coal_pending(h, 4, 0, "vector 4 unmasked");
    coal_flushes(h, 4, 2, all);

    // A later event joins the group held since the first one, so it does not restart the time
    repeat (5000) @(posedge vif.clk);
    coal_flushes(h, 2, 1, all);
    foreach (all[i]) h.wait_done(all[i]);
    limit = start + hn_tb_coal::TimeUnit + 2000;
    while ((model.cycle < limit || coal.holding()) && model.cycle < start + 4 * hn_tb_coal::TimeUnit)
      @(posedge vif.clk);
    coal_settle("time", 2 * CoalLate);
    if (coal.holding()) model.fail("vectors still hold events four aggregation times later");
    coal_expect_seen(1, 1, "four events in two groups 10,000 cycles apart");
    coal_expect_seen(2, 1, "events inside one aggregation time");
    coal_expect_seen(4, 2, "two thresholds while masked, then two events");

    // New settings while vectors hold events: THR is compared at the next event, and TIME
    // applies to the events already held
    model.step = "coalescing settings while held";
    coal_set(h, 3, 2);
    start = model.cycle;
    coal_flushes(h, 1, 2, all);
    coal_flushes(h, 2, 2, all);
    foreach (all[i]) h.wait_done(all[i]);
    repeat (2000) @(posedge vif.clk);
    coal_set(h, 1, 2);
    repeat (2000) @(posedge vif.clk);
    coal_expect_seen(1, 0, "two events held when THR drops to 1");
    coal_flushes(h, 1, 1, all);
    foreach (all[i]) h.wait_done(all[i]);
    coal_set(h, 1, 1);
    while (coal.holding() && model.cycle < start + 4 * hn_tb_coal::TimeUnit) @(posedge vif.clk);
    coal_settle("settings while held", 2 * CoalLate);
    coal_expect_seen(1, 1, "a third event after THR dropped to 1");
    coal_expect_seen(2, 1, "two events held when TIME dropped from 2 to 1");

    // TIME 0 fires every event whatever THR is
    model.step = "coalescing time 0";
    coal_set(h, 3, 0);
    coal_flushes(h, 1, 3, all);
    foreach (all[i]) h.wait_done(all[i]);
    coal_settle("time 0", 2000);
    coal_expect_seen(1, 3, "three events with THR 3 and TIME 0");

    // Back to the reset settings: every event fires
    model.step = "coalescing off";
    coal_set(h, 0, 0);
    coal_vector(h, 3, 0);
    coal_flushes(h, 1, 3, all);
    coal_flushes(h, 3, 3, all);
    foreach (all[i]) h.wait_done(all[i]);
    coal_settle("reset settings", 2000);
    coal_expect_seen(1, 3, "three events with THR 0 and TIME 0");
    coal_expect_seen(3, 3, "three events with THR 0 and TIME 0");

    // A controller reset drops held events without a message
    model.step = "coalescing through a controller reset";
    coal_set(h, 3, 1);
    coal_flushes(h, 1, 2, all);
    foreach (all[i]) h.wait_done(all[i]);
    repeat (500) @(posedge vif.clk);
    if (!coal.holding())
      model.fail("vector 1 is not predicted to hold two events before the reset");
    ctrl_reset(h, reset_cycles);
    coal.clear_function(1);
    model.unfence(1);
    start = model.cycle;
    while (model.cycle < start + hn_tb_coal::TimeUnit + 2000) @(posedge vif.clk);
    coal_settle("controller reset", 0);
    coal_expect_seen(1, 0, "two events held when the controller was reset");

    // Figures and the aggregation time bound
    for (int unsigned v = 0; v <= 4; v++) begin
      key    = hn_tb_coal::key(1, v);
      events = coal.events.exists(key) ? coal.events[key] : 0;
      fires  = coal.fires.exists(key) ? coal.fires[key] : 0;
      seen   = coal_seen.exists(key) ? coal_seen[key] : 0;
      waited = coal_worst_wait.exists(key) ? coal_worst_wait[key] : 0;
      $display("%s: vector %0d, %0d events, %0d fires predicted, %0d messages, longest wait %0d",
               cfg.test_name, v, events, fires, seen, waited);
      if (coal_first_early.exists(key)) begin
        $display(
            "%s: vector %0d fired on its time after %0d cycles at the earliest, window from %0d",
            cfg.test_name, v, coal_first_early[key], hn_tb_coal::TimeUnit - coal.time_early);
      end
      if (waited > hn_tb_coal::TimeUnit + CoalTimeLate) begin
        model.fail($sformatf(
                   "vector %0d: a CQE waited %0d cycles for its interrupt, aggregation time %0d",
                   v,
                   waited,
                   hn_tb_coal::TimeUnit
                   ));
      end
    end
  endtask
