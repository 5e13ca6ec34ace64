// ============================================================================
// hn_tb_tests_cap.svh : parking cap return and charge tests
// ============================================================================

  task run_cap_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_cap_return":       test_cap_return();
      "top_cap_charge":       test_cap_charge();
      "top_cap_charge_reap":  test_cap_charge_reap();
      "top_cap_reset_limit":  test_cap_reset_limit();
      "top_cap_multi":        test_cap_multi();
      "top_cap_change":       test_cap_change();
      "top_cap_delete":       test_cap_delete();
      "top_cap_admin":        test_cap_admin();
      "top_cap_late_return":  test_cap_late_return();
      "top_cap_return_multi": test_cap_return_multi();
      "top_cap_flr":          test_cap_flr();
      default:                found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Set-up and allowances
  // ==========================================================================

  localparam int unsigned CapFunc = 1;
  localparam int unsigned CapTagLimit = 64;
  localparam int unsigned CapValue = 16;
  localparam int unsigned CapCqSize = 16;
  localparam int unsigned CapSqSize = 16;
  localparam int unsigned CapFreeDepth = 16;
  localparam longint CapSettle = 6000;
  localparam longint CapWindow = 20000;
  localparam longint CapSlice = 2000;
  localparam int unsigned CapLowLimit = 40;
  localparam int unsigned CapRaised = 32;
  localparam int unsigned CapAdminCap = 4;
  localparam int unsigned CapSlowRead = 8000;
  localparam int unsigned CapMultiRounds = 6;

  // A full CQ holds one entry less than its size
  localparam int unsigned CapCqRoom = CapCqSize - 1;

  // A function that holds more than its tag limit less this gets no I/O grant
  localparam int unsigned CapIoMargin = 10;

  // Cycles allowed on top of the return scan for the head doorbell to reach the completion
  // engine and for the returned SQ's grant to reach the host port. The deepest wake latency
  // covers a doorbell's whole path to its SQE read, and the fetch side may be gated while
  // every SQ of the function is held.
  localparam longint CapPathAllowance = 40;

  // Stuck CQs 1 to cap_cqs, each shared by cap_sqs_per SQs, and one free SQ on the next CQ
  int unsigned cap_cqs;
  int unsigned cap_sqs_per;
  int unsigned cap_free_sq;
  int unsigned cap_free_cq;

  hn_tb_host   cap_vf;
  hn_tb_cmd    cap_stuck                   [$];
  hn_tb_cmd    cap_free_log                [$];
  bit          cap_stop;
  int unsigned cap_running;

  // Head of each CQ as the block last saw it on a doorbell
  int unsigned cap_rung_head[int unsigned];

  // SQE reads of the SQs of the stuck CQs, and those wider than the cap
  longint      cap_sq_reads                [$];
  int unsigned cap_sq_read_cqs             [$];
  int unsigned cap_wide_reads;

  // Charge check: the most commands each stuck CQ may hold beside the CQEs being written
  bit          cap_checking;
  int unsigned cap_limit[int unsigned];
  int unsigned cap_held_max[int unsigned];
  int unsigned cap_over[int unsigned];

  // SQs being deleted, whose parked CQEs leave the charge before the testbench learns of it
  bit          cap_deleting[int unsigned];

  // SQ head check: commands whose SQE and every earlier one had landed at dispatch
  bit          cap_head_due[int unsigned];
  int unsigned cap_head_checked;

  // CQEs seen in host memory after a reap begins
  bit          cap_seen[int unsigned];
  int unsigned cap_unknown;

  // VQ slots of the build, which set the return scan
  function int unsigned cap_num_vq();
    return cfg.vq_flex + hn_pkg::PF_PRIV_VQ;
  endfunction

  // Cap in force for a parking cap and a tag limit, 0 when the cap is off. Only the reset
  // value of the parking cap follows the tag limit.
  function int unsigned cap_in_force(int unsigned cap, int unsigned tag_limit);
    int unsigned half;
    if (cap != cfg.num_tags / 4) return cap;
    half = (tag_limit < CapIoMargin + 2) ? 1 : (tag_limit - CapIoMargin) / 2;
    return (cap < half) ? cap : half;
  endfunction

  function int unsigned cap_cq_of(int unsigned sqid);
    return (sqid - 1) / cap_sqs_per + 1;
  endfunction

  function bit cap_is_stuck_sq(int unsigned sqid);
    return sqid >= 1 && sqid <= cap_cqs * cap_sqs_per;
  endfunction

  // ==========================================================================
  // Monitors and streams
  // ==========================================================================

  // Records the cycle of every SQE read of an SQ of a stuck CQ. One read carries one
  // grant, which never takes more entries than the cap in force.
  task cap_watch_reads();
    hn_tb_region region;
    int unsigned entries;
    int unsigned cq;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n || !(vif.m_arvalid && vif.m_arready)) continue;
      region = mem.region_of(vif.m_araddr);
      if (region == null || region.kind != REGION_SQ || region.func != int'(CapFunc)) continue;
      if (region.qid < 1 || !cap_is_stuck_sq(region.qid)) continue;
      entries = (vif.m_arlen + 1) / 2;
      cq = cap_cq_of(region.qid);
      cap_sq_reads.push_back(model.cycle);
      cap_sq_read_cqs.push_back(cq);
      if (cap_checking && entries > cap_limit[cq]) begin
        if (cap_wide_reads == 0) begin
          model.fail($sformatf(
                     "SQE read of %0d entries for SQ %0d of CQ %0d, whose cap in force is %0d",
                     entries,
                     region.qid,
                     cq,
                     cap_limit[cq]
                     ));
        end
        cap_wide_reads++;
      end
    end
  endtask

  function int unsigned cap_reads_since(longint from);
    cap_reads_since = 0;
    foreach (cap_sq_reads[i]) if (cap_sq_reads[i] >= from) cap_reads_since++;
  endfunction

  // Entries of a CQ free in the block's view, which bound the CQEs being written
  function int unsigned cap_cq_free(int unsigned cq);
    hn_tb_cq_state state;
    int unsigned   used;
    if (!model.cqs.exists(hn_tb_model::q_key(CapFunc, cq))) return CapCqRoom;
    state = model.cqs[hn_tb_model::q_key(CapFunc, cq)];
    used  = (state.tail + CapCqSize - cap_rung_head[cq]) % CapCqSize;
    return CapCqRoom - used;
  endfunction

  // Every cycle, the commands of each stuck CQ that the back end has received and whose
  // CQE is not yet in host memory. They are the charge, less commands not yet dispatched,
  // plus CQEs handed to the write and not yet written, of which there can be no more than
  // the entries the CQ had free.
  task cap_watch_charge();
    int unsigned held[int unsigned];
    int unsigned bound;
    hn_tb_cmd    cmd;
    forever begin
      @(negedge vif.clk);
      if (!cap_checking) continue;
      for (int unsigned c = 1; c <= cap_cqs; c++) held[c] = 0;
      foreach (model.open_cmds[k]) begin
        cmd = model.open_cmds[k];
        if (cmd.func == CapFunc && cmd.dispatched && cap_is_stuck_sq(
                cmd.sqid
            ) && !cap_deleting.exists(
                cmd.sqid
            ))
          held[cap_cq_of(cmd.sqid)]++;
      end
      for (int unsigned c = 1; c <= cap_cqs; c++) begin
        if (held[c] > cap_held_max[c]) cap_held_max[c] = held[c];
        bound = cap_limit[c] + cap_cq_free(c);
        if (held[c] > bound) begin
          if (cap_over[c] == 0) begin
            model.fail($sformatf(
                       "CQ %0d holds %0d commands dispatched and not yet posted, over %0d (cap in force %0d, %0d entries free)",
                       c,
                       held[c],
                       bound,
                       cap_limit[c],
                       cap_cq_free(
                           c
                       )
                       ));
          end
          cap_over[c]++;
        end
      end
    end
  endtask

  // Marks each command of a stuck CQ whose SQE and every earlier SQE of its SQ had landed
  // when it was dispatched, so its CQE must report a head past its own entry
  task cap_watch_dispatch();
    longint unsigned key;
    hn_tb_cmd        cmd;
    hn_tb_sq_state   sq;
    int unsigned     index;
    bit              all_landed;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n || !(vif.be_cmd_valid && vif.be_cmd_ready)) continue;
      if (vif.be_cmd.func != CapFunc || !cap_is_stuck_sq(vif.be_cmd.qid)) continue;
      key = hn_tb_model::cmd_key(CapFunc, vif.be_cmd.qid, vif.be_cmd.sqe[31:16]);
      if (!model.open_cmds.exists(key)) continue;
      cmd = model.open_cmds[key];
      sq = model.sqs[hn_tb_model::q_key(CapFunc, cmd.sqid)];
      index = sq.head;
      all_landed = 1;
      forever begin
        if (!sq.landed[index]) begin
          all_landed = 0;
          break;
        end
        if (index == cmd.sq_index) break;
        index = (index + 1) % sq.size;
      end
      if (all_landed) cap_head_due[cmd.serial] = 1;
    end
  endtask

  // Single-block reads kept at a fixed depth on one SQ until stopped
  task cap_stream(hn_tb_host h, int unsigned sqid, int unsigned depth);
    hn_tb_cmd open_q[$];
    hn_tb_cmd cmd;
    cap_running++;
    while (!cap_stop) begin
      for (int i = open_q.size() - 1; i >= 0; i--) begin
        if (open_q[i].completed) begin
          h.release_cmd(open_q[i]);
          open_q.delete(i);
        end
      end
      if (open_q.size() >= depth) begin
        @(posedge vif.clk);
        continue;
      end
      cmd = h.io_cmd(sqid, 8'h02, 512, PRP_SINGLE, 4 * ($urandom % 896));
      h.submit(cmd);
      open_q.push_back(cmd);
      cap_free_log.push_back(cmd);
    end
    foreach (open_q[i]) h.wait_done(open_q[i]);
    cap_running--;
  endtask

  task cap_stop_stream();
    cap_stop = 1;
    while (cap_running != 0) @(posedge vif.clk);
    cap_stop = 0;
  endtask

  // Commands of the free SQ completed per 1,000 cycles over one window, and the most
  // cycles between two of its completions
  task cap_rate(output real rate, output longint gap);
    longint      from;
    longint      last;
    int unsigned count;
    from = model.cycle;
    repeat (CapWindow) @(posedge vif.clk);
    count = 0;
    last  = from;
    gap   = 0;
    foreach (cap_free_log[i]) begin
      if (cap_free_log[i].completed && cap_free_log[i].cpl_cycle >= from &&
          cap_free_log[i].cpl_cycle < from + CapWindow) begin
        count++;
        if (cap_free_log[i].cpl_cycle - last > gap) gap = cap_free_log[i].cpl_cycle - last;
        last = cap_free_log[i].cpl_cycle;
      end
    end
    if (from + CapWindow - last > gap) gap = from + CapWindow - last;
    rate = 1000.0 * count / CapWindow;
  endtask

  // Commands of one stuck CQ (0 for all) that were dispatched, and whose CQEs were posted
  function void cap_count(int unsigned cq, output int unsigned dispatched,
                          output int unsigned posted);
    dispatched = 0;
    posted = 0;
    foreach (cap_stuck[i]) begin
      if (cq != 0 && cap_cq_of(cap_stuck[i].sqid) != cq) continue;
      if (cap_stuck[i].dispatched) dispatched++;
      if (cap_stuck[i].completed) posted++;
    end
  endfunction

  function int unsigned cap_parked(int unsigned cq);
    int unsigned dispatched;
    int unsigned posted;
    cap_count(cq, dispatched, posted);
    return dispatched - posted;
  endfunction

  // ==========================================================================
  // Set-up
  // ==========================================================================

  // VF 1 with CQs 1 to cqs of 16 entries, each shared by sqs_per SQs of 16 entries, and a
  // free SQ on a CQ of its own. The host reads the stuck CQs but rings their head
  // doorbells only when a test does. A negative cap leaves the parking cap at reset.
  task cap_setup(int unsigned cqs, int unsigned sqs_per, int unsigned tag_limit, int cap);
    cap_cqs     = cqs;
    cap_sqs_per = sqs_per;
    cap_free_sq = cqs * sqs_per + 1;
    cap_free_cq = cqs + 1;
    fw.assign_vf(CapFunc, cap_free_sq + 1, 3);
    cap_vf = host_of(CapFunc);
    cap_vf.enable();
    if (cap >= 0) fw.park_cap(CapFunc, cap);
    set_tag_limit(CapFunc, tag_limit);
    for (int unsigned c = 1; c <= cqs; c++) begin
      cap_limit[c]    = cap_in_force(CapValue, tag_limit);
      cap_held_max[c] = 0;
      cap_over[c]     = 0;
    end
    cap_queues();
    fork
      cap_watch_reads();
      cap_watch_charge();
      cap_watch_dispatch();
    join_none
  endtask

  // Stuck CQs held from the host's doorbell, their SQs, and the free SQ with its CQ
  task cap_queues();
    for (int unsigned c = 1; c <= cap_cqs; c++) begin
      cap_vf.create_cq(c, CapCqSize, 1, 1);
      cap_vf.hold_cq[c] = 1;
      cap_rung_head[c]  = 0;
    end
    for (int unsigned q = 1; q < cap_free_sq; q++) cap_vf.create_sq(q, CapSqSize, cap_cq_of(q));
    cap_vf.create_cq(cap_free_cq, 64, 2, 1);
    cap_vf.create_sq(cap_free_sq, 32, cap_free_cq);
  endtask

  // A batch of flushes and single-block reads on each SQ of the stuck CQs
  task cap_fill(int unsigned per_sq);
    hn_tb_cmd cmd;
    for (int unsigned n = 0; n < per_sq; n++) begin
      for (int unsigned q = 1; q < cap_free_sq; q++) begin
        cmd = cap_vf.io_cmd(q, (n % 2) ? 8'h00 : 8'h02, 512, PRP_SINGLE, 0);
        cap_vf.submit(cmd);
        cap_stuck.push_back(cmd);
      end
    end
  endtask

  // Rings the head doorbell of a CQ to free count more entries, once the host has read them
  task cap_ring(int unsigned cq, int unsigned count);
    int unsigned head;
    int unsigned waited;
    int unsigned read;
    head   = (cap_rung_head[cq] + count) % CapCqSize;
    waited = 0;
    do begin
      read = (cap_vf.cqs[cq].head + CapCqSize - cap_rung_head[cq]) % CapCqSize;
      if (read >= count) break;
      @(posedge vif.clk);
      waited++;
    end while (waited < 1000);
    if (read < count) begin
      model.fail($sformatf(
                 "host has read %0d entries of CQ %0d past its doorbell, wants to free %0d",
                 read,
                 cq,
                 count
                 ));
    end
    cap_rung_head[cq] = head;
    cap_vf.reg_wr(cap_vf.cq_db(cq), head);
  endtask

  // Waits until the stuck CQs have posted CQEs in all, or a time-out
  task cap_wait_posted(int unsigned cq, int unsigned posted);
    int unsigned dispatched;
    int unsigned seen;
    int unsigned waited;
    waited = 0;
    do begin
      @(posedge vif.clk);
      cap_count(cq, dispatched, seen);
      waited++;
    end while (seen < posted && waited < 5000);
    if (seen < posted) begin
      model.fail($sformatf(
                 "%0d CQEs posted on CQ %0d after its head doorbell, expected %0d", seen, cq, posted
                 ));
    end
  endtask

  // The host reaps every stuck CQ from now on, and every command of their SQs completes
  task cap_drain();
    model.step   = "stuck CQs reaped";
    cap_checking = 0;
    for (int unsigned c = 1; c <= cap_cqs; c++) begin
      cap_vf.hold_cq.delete(c);
      cap_vf.reg_wr(cap_vf.cq_db(c), cap_vf.cqs[c].head);
    end
    foreach (cap_stuck[i]) cap_vf.wait_done(cap_stuck[i]);
    repeat (200) @(posedge vif.clk);
    for (int unsigned c = 1; c <= cap_cqs; c++) cap_rung_head[c] = cap_vf.cqs[c].head;
  endtask

  // Fails unless each stuck CQ parks exactly the cap in force once it has settled
  function void cap_expect_parked(int unsigned cq, int unsigned expected, string what);
    int unsigned dispatched;
    int unsigned posted;
    cap_count(cq, dispatched, posted);
    $display("[%0d] %s: %s, CQ %0d has %0d commands dispatched, %0d posted, %0d parked",
             model.cycle, cfg.test_name, what, cq, dispatched, posted, dispatched - posted);
    if (dispatched - posted != expected) begin
      model.fail($sformatf(
                 "%s: CQ %0d parks %0d CQEs once settled, the cap in force is %0d",
                 what,
                 cq,
                 dispatched - posted,
                 expected
                 ));
    end
  endfunction

  // Fails when the free SQ went a whole slice without a completion
  function void cap_expect_running(longint gap, real rate, string what);
    $display(
        "[%0d] %s: %s, SQ %0d completes %0.2f commands per 1000 cycles, longest gap %0d cycles",
        model.cycle, cfg.test_name, what, cap_free_sq, rate, gap);
    if (gap > CapSlice) begin
      model.fail($sformatf(
                 "%s: SQ %0d went %0d cycles without a completion beside the stuck CQs",
                 what,
                 cap_free_sq,
                 gap
                 ));
    end
  endfunction

  // ==========================================================================
  // Return of held SQs
  // ==========================================================================

  // CQ 1 reaches its cap with SQs 1 to 15 still holding entries. The head doorbell is then
  // rung in steps that keep the parked count at or above the cap, during which no SQ of
  // CQ 1 may be fetched, and a last step that brings the count to one below the cap. The
  // first SQE read of SQs 1 to 15 after that doorbell must come within the return scan
  // of 2 x NUM_VQ cycles plus the doorbell and fetch paths.
  task cap_return_round(string what, int unsigned cap, output longint latency);
    int unsigned dispatched;
    int unsigned posted;
    int unsigned parked;
    int unsigned need;
    int unsigned step_free;
    longint      held_from;
    longint      start;
    longint      bound;

    model.step = $sformatf("CQ 1 stuck at its cap, %s", what);
    latency = 0;
    cap_fill(6);
    repeat (CapSettle) @(posedge vif.clk);
    cap_count(1, dispatched, posted);
    parked = dispatched - posted;
    $display("[%0d] %s: %s, %0d of %0d commands of SQs 1 to 15 dispatched, %0d posted, %0d parked",
             model.cycle, cfg.test_name, what, dispatched, cap_stuck.size(), posted, parked);
    if (dispatched == cap_stuck.size()) begin
      model.fail("every command of SQs 1 to 15 was dispatched, so no SQ of CQ 1 is held");
      return;
    end
    if (parked < cap) begin
      model.fail($sformatf(
                 "SQs of CQ 1 are held with %0d CQEs parked, below the cap of %0d", parked, cap));
      return;
    end

    // Steps that leave the count at or above the cap
    held_from = model.cycle;
    need = parked - (cap - 1);
    while (need > CapCqRoom) begin
      model.step = $sformatf("CQ 1 freed by %0d entries, still at its cap", CapCqRoom);
      cap_ring(1, CapCqRoom);
      posted += CapCqRoom;
      need -= CapCqRoom;
      cap_wait_posted(1, posted);
      repeat (500) @(posedge vif.clk);
    end
    if (cap_reads_since(held_from) != 0) begin
      model.fail($sformatf(
                 "%0d SQE reads of SQs 1 to 15 while CQ 1 held %0d or more parked CQEs, cap %0d",
                 cap_reads_since(
                     held_from
                 ),
                 cap,
                 cap
                 ));
    end

    // The step that brings the count below the cap
    model.step = $sformatf("CQ 1 freed by %0d entries, below its cap", need);
    step_free  = need;
    cap_ring(1, step_free);
    start = model.cycle;
    bound = 2 * longint'(cap_num_vq()) + CapPathAllowance;
    while (cap_reads_since(
        start
    ) == 0 && model.cycle - start <= bound + 1000) begin
      @(posedge vif.clk);
    end
    latency = -1;
    foreach (cap_sq_reads[i]) begin
      if (cap_sq_reads[i] >= start) begin
        latency = cap_sq_reads[i] - start;
        break;
      end
    end
    if (latency < 0) begin
      model.fail($sformatf(
                 "no SQ of CQ 1 fetched in %0d cycles after CQ 1 fell below its cap", bound + 1000
                 ));
    end else begin
      $display(
          "[%0d] %s: %s, first SQE read of a held SQ %0d cycles after the head doorbell that freed %0d entries, bound %0d",
          model.cycle, cfg.test_name, what, latency, step_free, bound);
      if (latency > bound) begin
        model.fail($sformatf(
                   "held SQs of CQ 1 fetched %0d cycles after it fell below its cap, over %0d",
                   latency,
                   bound
                   ));
      end
    end
    cap_drain();
  endtask

  task test_cap_return();
    bit     [31:0] value;
    longint        busy_latency;
    longint        idle_latency;
    cap_setup(1, 15, CapTagLimit, CapValue);
    fw.rd(hn_regs_pkg::FW_NUM_VQ, value);
    if (value != cap_num_vq()) begin
      model.fail($sformatf("FW_NUM_VQ reads %0d, the build has %0d VQ slots", value, cap_num_vq()));
    end

    // SQ 16 keeps the function's fetch side busy in the first round
    fork
      cap_stream(cap_vf, cap_free_sq, CapFreeDepth);
    join_none
    repeat (2000) @(posedge vif.clk);
    cap_return_round("SQ 16 busy", CapValue, busy_latency);
    cap_stop_stream();

    // Nothing else of the function runs in the second
    cap_vf.hold_cq[1] = 1;
    cap_return_round("SQ 16 idle", CapValue, idle_latency);
    $display(
        "[%0d] %s: held SQs fetched again %0d cycles after the doorbell with SQ 16 busy and %0d with it idle",
        model.cycle, cfg.test_name, busy_latency, idle_latency);
  endtask

  // Four CQs stuck at a cap of 12. In each round the head doorbell of every CQ frees one
  // entry, at random spacings of up to NUM_VQ cycles, so one CQ can fall below its cap
  // while the return scan for another is under way. Each CQ's SQs are then fetched
  // exactly once, for the one entry of room, within the return scan of its own doorbell.
  task test_cap_return_multi();
    localparam int unsigned Cqs = 4;
    longint      rung  [Cqs+1];
    longint      first [Cqs+1];
    int unsigned reads [Cqs+1];
    longint      bound;
    longint      worst;
    longint      from;
    int unsigned limit;
    limit = 12;
    cap_setup(Cqs, 3, CapTagLimit, limit);
    for (int unsigned c = 1; c <= Cqs; c++) cap_limit[c] = limit;
    cap_checking = 1;
    bound = 2 * longint'(cap_num_vq()) + CapPathAllowance;

    model.step = "four CQs stuck at a cap of 12";
    cap_fill(CapSqSize - 1);
    repeat (CapSettle) @(posedge vif.clk);
    for (int unsigned c = 1; c <= Cqs; c++) cap_expect_parked(c, limit, model.step);

    worst = 0;
    for (int unsigned round = 0; round < CapMultiRounds; round++) begin
      model.step = $sformatf("staggered doorbells, round %0d", round);
      from = model.cycle;
      for (int unsigned c = 1; c <= Cqs; c++) begin
        repeat ($urandom_range(0, cap_num_vq())) @(posedge vif.clk);
        cap_ring(c, 1);
        rung[c] = model.cycle;
      end
      repeat (bound + 200) @(posedge vif.clk);
      for (int unsigned c = 1; c <= Cqs; c++) begin
        first[c] = -1;
        reads[c] = 0;
      end
      foreach (cap_sq_reads[i]) begin
        if (cap_sq_reads[i] < from) continue;
        reads[cap_sq_read_cqs[i]]++;
        if (cap_sq_reads[i] < rung[cap_sq_read_cqs[i]]) begin
          model.fail($sformatf(
                     "round %0d: SQE read for CQ %0d at %0d, before its doorbell at %0d",
                     round,
                     cap_sq_read_cqs[i],
                     cap_sq_reads[i],
                     rung[cap_sq_read_cqs[i]]
                     ));
        end else if (first[cap_sq_read_cqs[i]] < 0) begin
          first[cap_sq_read_cqs[i]] = cap_sq_reads[i];
        end
      end
      for (int unsigned c = 1; c <= Cqs; c++) begin
        if (first[c] < 0) begin
          model.fail($sformatf("round %0d: no SQ of CQ %0d fetched after its doorbell", round, c));
          continue;
        end
        if (first[c] - rung[c] > worst) worst = first[c] - rung[c];
        if (first[c] - rung[c] > bound) begin
          model.fail($sformatf(
                     "round %0d: SQs of CQ %0d fetched %0d cycles after its doorbell, over %0d",
                     round,
                     c,
                     first[c] - rung[c],
                     bound
                     ));
        end
        if (reads[c] != 1) begin
          model.fail($sformatf(
                     "round %0d: %0d SQE reads for CQ %0d, which had room for one entry",
                     round,
                     reads[c],
                     c
                     ));
        end
      end
    end
    $display(
        "[%0d] %s: %0d rounds of four staggered doorbells, held SQs fetched at most %0d cycles after their doorbell, bound %0d",
        model.cycle, cfg.test_name, CapMultiRounds, worst, bound);
    for (int unsigned c = 1; c <= Cqs; c++) cap_expect_parked(c, limit, "after the rounds");
    cap_drain();
  endtask

  // ==========================================================================
  // Charge of a stuck CQ
  // ==========================================================================

  // VF 1 at a tag limit of 64 and a parking cap of 16, so the cap in force is 16. CQ 1 of
  // SQs 1 to 15 is never reaped while SQ 16 runs at depth 16 on CQ 2. The commands that
  // CQ 1 holds stay within the cap at every cycle, it parks exactly the cap once settled,
  // SQ 16 keeps at least half the rate it has alone, and the admin queue still runs.
  task cap_charge_phase();
    hn_tb_cmd    cmd;
    int unsigned limit;
    real         rate_alone;
    real         rate_stuck;
    longint      gap;
    limit = cap_in_force(CapValue, CapTagLimit);
    cap_setup(1, 15, CapTagLimit, CapValue);
    cap_limit[1] = limit;

    model.step   = "SQ 16 alone";
    fork
      cap_stream(cap_vf, cap_free_sq, CapFreeDepth);
    join_none
    repeat (3000) @(posedge vif.clk);
    cap_rate(rate_alone, gap);

    model.step   = "CQ 1 stuck";
    cap_checking = 1;
    cap_fill(6);
    repeat (CapSettle) @(posedge vif.clk);
    cap_rate(rate_stuck, gap);
    cap_expect_parked(1, limit, "CQ 1 stuck");

    model.step = "admin command with CQ 1 stuck";
    cmd = cap_vf.admin_cmd(8'h0a);
    cmd.sqe_dw[10] = 8'h07;
    cap_vf.admin(cmd);
    $display(
        "[%0d] %s: SQ 16 completes %0.2f commands per 1000 cycles alone and %0.2f with CQ 1 stuck, CQ 1 held at most %0d commands (cap in force %0d)",
        model.cycle, cfg.test_name, rate_alone, rate_stuck, cap_held_max[1], limit);
    if (rate_stuck < 0.5 * rate_alone) begin
      model.fail($sformatf(
                 "SQ 16 completes %0.2f commands per 1000 cycles with CQ 1 stuck, under half its %0.2f alone",
                 rate_stuck,
                 rate_alone
                 ));
    end
  endtask

  task test_cap_charge();
    cap_charge_phase();
    cap_drain();
    cap_stop_stream();
  endtask

  // CQEs of the stuck SQs as they appear in host memory, in CQ order by phase
  task cap_watch_cqes(int unsigned cq);
    hn_tb_cq_state         state;
    hn_tb_cmd              cmd;
    int unsigned           tail;
    bit                    phase;
    bit            [127:0] cqe;
    int unsigned           sqid;
    int unsigned           sqhd;
    int unsigned           cid;
    int unsigned           prev_head[int unsigned];
    int unsigned           sq_tail;
    state = model.cqs[hn_tb_model::q_key(CapFunc, cq)];
    tail  = state.tail;
    phase = state.phase;
    forever begin
      @(negedge vif.clk);
      for (int d = 0; d < 4; d++) cqe[32*d+:32] = mem.rd32(state.region.base + 16 * tail + 4 * d);
      if (cqe[112] != phase) continue;
      sqhd = cqe[79:64];
      sqid = cqe[95:80];
      cid  = cqe[111:96];
      tail++;
      if (tail == CapCqSize) begin
        tail  = 0;
        phase = !phase;
      end
      cmd = null;
      foreach (cap_stuck[i]) begin
        if (cap_stuck[i].sqid == sqid && cap_stuck[i].cid == cid && !cap_seen.exists(
                cap_stuck[i].serial
            )) begin
          cmd = cap_stuck[i];
          break;
        end
      end
      if (cmd == null) begin
        cap_unknown++;
        model.fail(
            $sformatf(
            "CQE on CQ %0d for SQ %0d CID %0d, which has no command waiting for it", cq, sqid, cid
            ));
        continue;
      end
      cap_seen[cmd.serial] = 1;
      sq_tail = cap_vf.sqs[sqid].tail;

      // The head never moves back, and never passes the tail
      if (prev_head.exists(
              sqid
          ) && (sqhd + CapSqSize - prev_head[sqid]) % CapSqSize >
              (sq_tail + CapSqSize - prev_head[sqid]) % CapSqSize) begin
        model.fail($sformatf(
                   "CQE of SQ %0d CID %0d reports SQ head %0d, behind %0d or past the tail %0d",
                   sqid,
                   cid,
                   sqhd,
                   prev_head[sqid],
                   sq_tail
                   ));
      end
      prev_head[sqid] = sqhd;

      // Its own entry is consumed once it and every earlier one have landed
      if (cap_head_due.exists(cmd.serial)) begin
        cap_head_checked++;
        if ((cmd.sq_index + CapSqSize - sqhd) % CapSqSize < (sq_tail + CapSqSize - sqhd) % CapSqSize)
        begin
          model.fail($sformatf(
                     "CQE of SQ %0d CID %0d at entry %0d reports SQ head %0d, not past its own entry",
                     sqid,
                     cid,
                     cmd.sq_index,
                     sqhd
                     ));
        end
      end
    end
  endtask

  // After the charge phase the host reads CQ 1 and rings its doorbell again. Every parked
  // CQE is posted exactly once, and reports an SQ head past its own entry when that entry
  // and every earlier one had landed at its dispatch. The model checks entry and phase.
  task test_cap_charge_reap();
    int unsigned dispatched;
    int unsigned posted;
    int unsigned running;
    process      watcher;
    cap_charge_phase();
    cap_count(1, dispatched, posted);

    model.step = "CQ 1 reaped after its charge phase";
    fork
      begin
        watcher = process::self();
        cap_watch_cqes(1);
      end
    join_none
    cap_drain();
    repeat (100) @(posedge vif.clk);
    if (watcher != null) watcher.kill();
    $display(
        "[%0d] %s: %0d CQEs of SQs 1 to 15 posted after the reap began (%0d were parked), %0d unknown, %0d SQ heads checked past their own entry",
        model.cycle, cfg.test_name, cap_seen.size(), dispatched - posted, cap_unknown,
        cap_head_checked);
    foreach (cap_stuck[i]) begin
      if (!cap_stuck[i].completed) begin
        model.fail($sformatf("SQ %0d CID %0d never posted", cap_stuck[i].sqid, cap_stuck[i].cid));
      end
    end
    if (cap_seen.size() + posted != cap_stuck.size()) begin
      model.fail($sformatf(
                 "%0d CQEs of SQs 1 to 15 after the reap began, expected %0d of %0d commands",
                 cap_seen.size(),
                 cap_stuck.size() - posted,
                 cap_stuck.size()
                 ));
    end
    if (cap_head_checked == 0) begin
      model.fail("no CQE after the reap could be checked for its SQ head");
    end

    // SQs 1 to 15 run again
    model.step = "SQs 1 to 15 after the reap";
    running = 15;
    for (int unsigned q = 1; q <= 15; q++) begin
      automatic int unsigned sq = q;
      fork
        begin
          traffic(cap_vf, sq, 8, 4, 2);
          running--;
        end
      join_none
    end
    while (running != 0) @(posedge vif.clk);
    cap_stop_stream();
  endtask

  // ==========================================================================
  // Reset cap below the tag limit
  // ==========================================================================

  // The parking cap stays at its reset value and the tag limit is below it, so the cap in
  // force is (L - 10) / 2. One stuck CQ holds no more than that, parks exactly that once
  // settled, and the function's free SQ keeps completing. A lower tag limit then lowers
  // the cap in force of the stuck CQ, and raising it again restores it.
  task test_cap_reset_limit();
    int unsigned        tag_limit;
    int unsigned        limit;
    int unsigned        low;
    int unsigned        dispatched;
    int unsigned        posted;
    int unsigned        free;
    string              what;
    bit          [31:0] value;
    real                rate;
    longint             gap;
    tag_limit = CapTagLimit;
    void'($value$plusargs("HN_CAP_TAG_LIMIT=%d", tag_limit));
    limit = cap_in_force(cfg.num_tags / 4, tag_limit);
    cap_setup(1, 15, tag_limit, -1);
    fw.wr(hn_regs_pkg::FW_FUNC_SEL, CapFunc);
    fw.rd(hn_regs_pkg::FW_PARK_CAP, value);
    if (value[hn_regs_pkg::PARK_CAP_W-1:0] != cfg.num_tags / 4) begin
      model.fail($sformatf(
                 "FW_PARK_CAP reads %0d after block reset, expected %0d",
                 value[hn_regs_pkg::PARK_CAP_W-1:0],
                 cfg.num_tags / 4
                 ));
    end
    $display("[%0d] %s: tag limit %0d, reset parking cap %0d, cap in force %0d", model.cycle,
             cfg.test_name, tag_limit, cfg.num_tags / 4, limit);
    cap_limit[1] = limit;
    cap_checking = 1;

    model.step   = "CQ 1 stuck at the reset cap";
    fork
      cap_stream(cap_vf, cap_free_sq, CapFreeDepth);
    join_none
    cap_fill(6);
    repeat (CapSettle * 2) @(posedge vif.clk);
    cap_rate(rate, gap);
    cap_expect_parked(1, limit, "CQ 1 stuck at the reset cap");
    cap_expect_running(gap, rate, "CQ 1 stuck at the reset cap");
    cap_stop_stream();

    // The tag limit alone moves the cap in force, down while CQ 1 is stuck and back up
    if (tag_limit > CapLowLimit) begin
      low        = cap_in_force(cfg.num_tags / 4, CapLowLimit);
      what       = $sformatf("tag limit lowered to %0d", CapLowLimit);
      model.step = what;
      set_tag_limit(CapFunc, CapLowLimit);
      cap_expect_held(3000, what);
      cap_count(1, dispatched, posted);
      free = dispatched - posted - (low - 1);
      cap_ring(1, free);
      posted += free;
      cap_wait_posted(1, posted);
      cap_limit[1] = low;
      repeat (CapSettle) @(posedge vif.clk);
      cap_expect_parked(1, low, what);

      what         = $sformatf("tag limit raised to %0d", tag_limit);
      model.step   = what;
      cap_limit[1] = limit;
      set_tag_limit(CapFunc, tag_limit);
      repeat (CapSettle) @(posedge vif.clk);
      cap_expect_parked(1, limit, what);
    end
    cap_drain();
  endtask

  // ==========================================================================
  // Several stuck CQs
  // ==========================================================================

  // Stuck CQs 1 to k of one function, each shared by its own SQs, and a free SQ. Each
  // stuck CQ holds at most the cap in force C, so together at most k x C, and the free SQ
  // keeps its grants while L - 10 - k x C is 0 or more, which always holds for one or two.
  task test_cap_multi();
    int unsigned cqs;
    int unsigned cap;
    int unsigned limit;
    int unsigned total;
    real         rate;
    longint      gap;
    cqs = 2;
    cap = cfg.num_tags / 4;
    void'($value$plusargs("HN_CAP_STUCK=%d", cqs));
    void'($value$plusargs("HN_CAP_VALUE=%d", cap));
    limit = cap_in_force(cap, CapTagLimit);
    if (CapTagLimit - CapIoMargin < cqs * limit) begin
      model.fail($sformatf(
                 "set-up: %0d stuck CQs at a cap of %0d leave no grant promised at tag limit %0d",
                 cqs,
                 limit,
                 CapTagLimit
                 ));
    end
    cap_setup(cqs, 12 / cqs, CapTagLimit, (cap == cfg.num_tags / 4) ? -1 : int'(cap));
    for (int unsigned c = 1; c <= cqs; c++) cap_limit[c] = limit;
    $display("[%0d] %s: %0d stuck CQs of %0d SQs, tag limit %0d, cap in force %0d, free SQ %0d",
             model.cycle, cfg.test_name, cqs, cap_sqs_per, CapTagLimit, limit, cap_free_sq);
    cap_checking = 1;

    model.step   = $sformatf("%0d CQs stuck", cqs);
    fork
      cap_stream(cap_vf, cap_free_sq, CapFreeDepth);
    join_none
    cap_fill((60 / cap_sqs_per < CapSqSize - 1) ? 60 / cap_sqs_per : CapSqSize - 1);
    repeat (CapSettle * 2) @(posedge vif.clk);
    cap_rate(rate, gap);
    total = 0;
    for (int unsigned c = 1; c <= cqs; c++) begin
      $display("[%0d] %s: CQ %0d parks %0d CQEs, held at most %0d commands", model.cycle,
               cfg.test_name, c, cap_parked(c), cap_held_max[c]);
      total += cap_parked(c);
    end
    if (total > cqs * limit) begin
      model.fail($sformatf(
                 "%0d stuck CQs park %0d CQEs in all, over %0d x %0d", cqs, total, cqs, limit));
    end
    cap_expect_running(gap, rate, $sformatf("%0d CQs stuck", cqs));
    cap_drain();
    cap_stop_stream();
  endtask

  // ==========================================================================
  // Cap changed while a CQ is stuck
  // ==========================================================================

  // Waits and fails on any SQE read of a stuck CQ's SQs in the meantime
  task cap_expect_held(longint cycles, string what);
    longint from;
    from = model.cycle;
    repeat (cycles) @(posedge vif.clk);
    if (cap_reads_since(from) != 0) begin
      model.fail($sformatf(
                 "%s: %0d SQE reads of SQs of CQ 1, which is at or above its cap",
                 what,
                 cap_reads_since(
                     from
                 )
                 ));
    end
  endtask

  // CQ 1 stuck at a cap of 16 holds 16. The cap is lowered to 8: CQ 1 stays capped while
  // the host frees 4 entries, and returns once it frees 5 more, to hold 8. The cap is
  // raised to 32, above the (L - 10) / 2 that only the reset value follows, and CQ 1
  // returns to hold 32. It is then turned off and CQ 1 takes more.
  task test_cap_change();
    int unsigned posted;
    int unsigned dispatched;
    int unsigned held;
    longint      from;
    cap_setup(1, 15, CapTagLimit, CapValue);
    cap_limit[1] = cap_in_force(CapValue, CapTagLimit);
    cap_checking = 1;
    fork
      cap_stream(cap_vf, cap_free_sq, CapFreeDepth);
    join_none

    model.step = "CQ 1 stuck at a cap of 16";
    cap_fill(6);
    repeat (CapSettle) @(posedge vif.clk);
    cap_expect_parked(1, cap_in_force(CapValue, CapTagLimit), "cap of 16");
    cap_count(1, dispatched, posted);

    // Lowered below what CQ 1 holds
    model.step = "cap lowered to 8";
    fw.park_cap(CapFunc, 8);
    cap_expect_held(3000, "cap lowered to 8");
    cap_expect_parked(1, cap_in_force(CapValue, CapTagLimit), "cap lowered to 8");
    cap_ring(1, 4);
    posted += 4;
    cap_wait_posted(1, posted);
    cap_expect_held(3000, "cap of 8 with 12 parked");
    cap_ring(1, 5);
    posted += 5;
    cap_wait_posted(1, posted);
    cap_limit[1] = cap_in_force(8, CapTagLimit);
    repeat (CapSettle) @(posedge vif.clk);
    cap_expect_parked(1, cap_in_force(8, CapTagLimit), "cap of 8 after 9 entries freed");

    // Raised again while CQ 1 is stuck
    model.step   = $sformatf("cap raised to %0d", CapRaised);
    cap_limit[1] = cap_in_force(CapRaised, CapTagLimit);
    fw.park_cap(CapFunc, CapRaised);
    from = model.cycle;
    repeat (CapSettle) @(posedge vif.clk);
    if (cap_reads_since(from) == 0) model.fail("no SQ of CQ 1 fetched after the cap was raised");
    cap_expect_parked(1, cap_in_force(CapRaised, CapTagLimit), $sformatf(
                      "cap raised to %0d", CapRaised));

    // Turned off
    model.step   = "cap turned off";
    cap_limit[1] = CapTagLimit;
    fw.park_cap(CapFunc, 0);
    repeat (CapSettle) @(posedge vif.clk);
    held = cap_parked(1);
    $display("[%0d] %s: CQ 1 parks %0d CQEs with the cap off", model.cycle, cfg.test_name, held);
    if (held <= cap_in_force(CapRaised, CapTagLimit)) begin
      model.fail($sformatf(
                 "CQ 1 parks %0d CQEs with the cap turned off, no more than under the cap of %0d",
                 held,
                 CapRaised
                 ));
    end
    if (held > CapTagLimit - hn_regs_pkg::ADMIN_TAG_RSV) begin
      model.fail($sformatf(
                 "CQ 1 parks %0d CQEs, over the %0d I/O tags of VF 1",
                 held,
                 CapTagLimit - hn_regs_pkg::ADMIN_TAG_RSV
                 ));
    end
    cap_drain();
    cap_stop_stream();
  endtask

  // ==========================================================================
  // Deletion while a CQ is stuck
  // ==========================================================================

  // Deletes an SQ of a stuck CQ and forgets its commands, which never complete
  task cap_delete_sq(int unsigned sqid);
    hn_tb_cmd kept[$];
    cap_deleting[sqid] = 1;
    cap_vf.delete_sq(sqid);
    forget_sq(CapFunc, sqid);
    foreach (cap_stuck[i]) if (cap_stuck[i].sqid != sqid) kept.push_back(cap_stuck[i]);
    cap_stuck = kept;
  endtask

  // CQ 1 stuck at a cap of 16. The SQ with the most parked CQEs is deleted, which
  // discards them and takes them off the charge, so the other SQs fill CQ 1 back to
  // exactly the cap. The other SQs and CQ 1 are then deleted and created again, and the
  // new CQ 1 fills to the cap from an empty charge.
  task test_cap_delete();
    int unsigned limit;
    int unsigned dispatched;
    int unsigned posted;
    int unsigned gone;
    int unsigned victim;
    int unsigned parked[int unsigned];
    string       what;
    limit = cap_in_force(CapValue, CapTagLimit);
    cap_setup(1, 15, CapTagLimit, CapValue);
    cap_limit[1] = limit;
    cap_checking = 1;
    fork
      cap_stream(cap_vf, cap_free_sq, CapFreeDepth);
    join_none

    what       = "CQ 1 stuck before the deletions";
    model.step = what;
    cap_fill(6);
    repeat (CapSettle) @(posedge vif.clk);
    cap_expect_parked(1, limit, what);

    // The SQ of the stuck CQ with the most parked CQEs
    foreach (cap_stuck[i]) begin
      if (cap_stuck[i].dispatched && !cap_stuck[i].completed) begin
        if (!parked.exists(cap_stuck[i].sqid)) parked[cap_stuck[i].sqid] = 0;
        parked[cap_stuck[i].sqid]++;
      end
    end
    victim = 1;
    gone   = 0;
    foreach (parked[q]) begin
      if (parked[q] > gone) begin
        victim = q;
        gone   = parked[q];
      end
    end
    what       = $sformatf("SQ %0d deleted", victim);
    model.step = what;
    cap_delete_sq(victim);
    repeat (CapSettle) @(posedge vif.clk);
    $display("[%0d] %s: SQ %0d deleted with %0d of its CQEs parked", model.cycle,
             cfg.test_name, victim, gone);
    if (gone == 0) model.fail("no SQ had a parked CQE to discard, so the deletion tests nothing");
    cap_expect_parked(1, limit, what);

    // The rest of its SQs and the CQ itself, then all created again
    what       = "CQ 1 deleted and created again";
    model.step = what;
    for (int unsigned q = 1; q <= 15; q++) if (q != victim) cap_delete_sq(q);
    cap_vf.delete_cq(1);
    cap_vf.create_cq(1, CapCqSize, 1, 1);
    cap_rung_head[1] = 0;
    for (int unsigned q = 1; q <= 15; q++) cap_vf.create_sq(q, CapSqSize, 1);
    cap_deleting.delete();
    cap_fill(6);
    repeat (CapSettle) @(posedge vif.clk);
    cap_count(1, dispatched, posted);
    if (posted != CapCqRoom) begin
      model.fail($sformatf(
                 "new CQ 1 took %0d CQEs before it was full, it has room for %0d", posted, CapCqRoom
                 ));
    end
    cap_expect_parked(1, limit, what);
    cap_drain();
    cap_stop_stream();
  endtask

  // ==========================================================================
  // Admin CQ
  // ==========================================================================

  // The host stops reaping the admin CQ of VF 1, whose parking cap is 4. Admin commands
  // are still fetched and handed to firmware with more than 4 CQEs parked, because the
  // parking cap bounds the I/O CQs only and the 12 parked here stay below the admin cap of
  // 16, and each is posted once the host reaps again.
  task test_cap_admin();
    hn_tb_host   vf;
    hn_tb_cmd    cmds      [$];
    hn_tb_cmd    cmd;
    int unsigned delivered;
    int unsigned posted;
    int unsigned room;
    fw.assign_vf(CapFunc, 2, 2);
    vf = host_of(CapFunc);
    vf.enable();
    fw.park_cap(CapFunc, CapAdminCap);
    room = vf.cqs[0].size - 1;

    model.step = "admin CQ not reaped";
    vf.hold_cq[0] = 1;
    for (int unsigned n = 0; n < room + 3 * CapAdminCap; n++) begin
      cmd = vf.admin_cmd(8'h0a);
      cmd.sqe_dw[10] = 8'h07;
      vf.submit(cmd);
      cmds.push_back(cmd);
    end
    repeat (CapSettle) @(posedge vif.clk);
    delivered = 0;
    posted = 0;
    foreach (cmds[i]) begin
      if (cmds[i].dispatched) delivered++;
      if (cmds[i].completed) posted++;
    end
    $display(
        "[%0d] %s: %0d admin commands submitted, %0d handed to firmware, %0d posted, %0d parked at a parking cap of %0d",
        model.cycle, cfg.test_name, cmds.size(), delivered, posted, delivered - posted,
        CapAdminCap);
    if (delivered != cmds.size()) begin
      model.fail($sformatf(
                 "%0d of %0d admin commands handed to firmware while the admin CQ is not reaped",
                 delivered,
                 cmds.size()
                 ));
    end
    if (posted != room) begin
      model.fail(
          $sformatf(
          "%0d CQEs posted on an admin CQ with room for %0d whose head never moved", posted, room));
    end

    model.step = "admin CQ reaped";
    vf.hold_cq.delete(0);
    vf.reg_wr(vf.cq_db(0), vf.cqs[0].head);
    foreach (cmds[i]) vf.wait_done(cmds[i]);
  endtask

  // ==========================================================================
  // Reservations given back after the CQ is created again
  // ==========================================================================

  // Cycles of the first SQE read of an SQ issued from now on and of its last beat
  longint cap_slow_issued;
  longint cap_slow_back;

  task cap_watch_slow_read(int unsigned sqid);
    hn_tb_region region;
    int unsigned id;
    cap_slow_issued = -1;
    cap_slow_back   = -1;
    while (cap_slow_issued < 0) begin
      @(posedge vif.clk);
      if (!(vif.m_arvalid && vif.m_arready)) continue;
      region = mem.region_of(vif.m_araddr);
      if (region == null || region.kind != REGION_SQ || region.func != int'(CapFunc) ||
          region.qid != int'(sqid))
        continue;
      cap_slow_issued = model.cycle;
      id = vif.m_arid;
    end
    while (cap_slow_back < 0) begin
      @(posedge vif.clk);
      if (vif.m_rvalid && vif.m_rready && vif.m_rlast && vif.m_rid == id)
        cap_slow_back = model.cycle;
    end
  endtask

  // A fetch of 8 SQEs of SQ 1 stays out for 8,000 cycles. SQs 1 to 3 and their CQ 1 are
  // deleted and created again meanwhile, and the new CQ 1 is granted up to its cap before
  // the read returns. The reservations given back for the dropped SQEs belong to the old
  // CQ, so the new CQ 1 holds no more than its cap after the return, and parks exactly
  // the cap once settled.
  task test_cap_late_return();
    int unsigned limit;
    int unsigned tail;
    longint      created;
    hn_tb_cmd    cmd;
    limit = cap_in_force(CapValue, CapTagLimit);
    cap_setup(1, 3, CapTagLimit, CapValue);
    cap_limit[1] = limit;
    cap_checking = 1;
    fork
      cap_stream(cap_vf, cap_free_sq, CapFreeDepth);
    join_none
    repeat (1000) @(posedge vif.clk);

    // One grant of 8 SQEs whose read is slow
    model.step = "slow fetch of SQ 1";
    axi.slow_qid    = 1;
    axi.slow_cycles = CapSlowRead;
    axi.slow_func   = int'(CapFunc);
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

    // The SQs and their CQ go and come back while the read is out
    model.step  = "CQ 1 deleted and created again with a fetch out";
    for (int unsigned q = 1; q <= 3; q++) cap_delete_sq(q);
    cap_vf.delete_cq(1);
    cap_vf.create_cq(1, CapCqSize, 1, 1);
    cap_rung_head[1] = 0;
    for (int unsigned q = 1; q <= 3; q++) cap_vf.create_sq(q, CapSqSize, 1);
    cap_deleting.delete();
    created = model.cycle;
    cap_fill(11);
    while (cap_slow_back < 0 && model.cycle < cap_slow_issued + 2 * CapSlowRead) @(posedge vif.clk);
    $display(
        "[%0d] %s: slow SQE read issued at %0d, CQ 1 created again at %0d, read back at %0d, %0d commands of the new CQ 1 then dispatched and not posted",
        model.cycle, cfg.test_name, cap_slow_issued, created, cap_slow_back, cap_parked(1));
    if (cap_slow_issued < 0 || cap_slow_back < 0) begin
      model.fail("the slow SQE read of SQ 1 was never issued or never returned");
    end else if (cap_slow_back < created) begin
      model.fail($sformatf(
                 "the slow SQE read returned at %0d, before CQ 1 was created again at %0d",
                 cap_slow_back,
                 created
                 ));
    end
    repeat (CapSettle) @(posedge vif.clk);
    cap_expect_parked(1, limit, "after the old read returned");
    cap_drain();
    cap_stop_stream();
  endtask

  // ==========================================================================
  // Function reset while a CQ is stuck
  // ==========================================================================

  // CQ 1 stuck at a cap of 16 when VF 1 gets an FLR. The reset flushes the parked CQEs,
  // leaves no SQ held aside and keeps the settings, so the queues created after it fill
  // CQ 1 to the same cap.
  task test_cap_flr();
    int unsigned     limit;
    int unsigned     waited;
    longint unsigned stale  [$];
    limit = cap_in_force(CapValue, CapTagLimit);
    cap_setup(1, 15, CapTagLimit, CapValue);
    cap_limit[1] = limit;
    cap_checking = 1;

    model.step   = "CQ 1 stuck before the FLR";
    cap_fill(6);
    repeat (CapSettle) @(posedge vif.clk);
    cap_expect_parked(1, limit, "before the FLR");

    model.step   = "FLR of VF 1 with CQ 1 stuck";
    cap_checking = 0;
    cap_vf.alive = 0;
    model.fence(CapFunc);
    vif.flr[CapFunc] <= 1'b1;
    @(posedge vif.clk);
    vif.flr[CapFunc] <= 1'b0;
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (!vif.flr_done[CapFunc] && waited < 200000);
    if (!vif.flr_done[CapFunc]) model.fatal("flr_done_o of VF 1 never pulses with CQ 1 stuck");
    $display("[%0d] %s: FLR of VF 1 took %0d cycles with %0d CQEs parked on CQ 1", model.cycle,
             cfg.test_name, waited, cap_parked(1));
    model.clear_function(CapFunc);
    model.unfence(CapFunc);
    foreach (model.cqe_count[k]) if ((k >> 16) == CapFunc) stale.push_back(k);
    foreach (stale[i]) begin
      model.cqe_count.delete(stale[i]);
      if (model.msg_count.exists(stale[i])) model.msg_count.delete(stale[i]);
    end
    host.delete(CapFunc);
    cap_stuck.delete();

    model.step = "CQ 1 stuck after the FLR";
    cap_vf = host_of(CapFunc);
    cap_vf.enable();
    cap_queues();
    cap_checking = 1;
    cap_fill(6);
    repeat (CapSettle) @(posedge vif.clk);
    cap_expect_parked(1, limit, "after the FLR");
    cap_drain();
  endtask
