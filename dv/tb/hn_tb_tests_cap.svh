// ============================================================================
// hn_tb_tests_cap.svh : parking cap return and holding tests
// ============================================================================

  task run_cap_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_cap_return": test_cap_return();
      default:          found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Set-up and allowances
  // ==========================================================================

  localparam int unsigned CapFunc = 1;
  localparam int unsigned CapTagLimit = 64;
  localparam int unsigned CapValue = 16;
  localparam int unsigned CapCqSize = 16;
  localparam int unsigned CapStuckSqs = 15;
  localparam int unsigned CapPerSq = 6;
  localparam int unsigned CapFreeSq = 16;
  localparam int unsigned CapFreeCq = 2;
  localparam int unsigned CapFreeDepth = 16;
  localparam longint CapSettle = 6000;
  localparam longint CapWindow = 20000;

  // A CQE of a full CQ leaves room for one less than its size
  localparam int unsigned CapCqRoom = CapCqSize - 1;

  // Cycles allowed on top of the return scan for the head doorbell to reach the completion
  // engine and for the returned SQ's grant to reach the host port. The deepest wake latency
  // covers a doorbell's whole path to its SQE read, and the fetch side may be gated while
  // every SQ of the function is held.
  localparam longint CapPathAllowance = 40;

  hn_tb_host   cap_vf;
  hn_tb_cmd    cap_stuck                   [$];
  hn_tb_cmd    cap_free_log                [$];
  bit          cap_stop;
  int unsigned cap_running;

  // Head of each CQ as the block last saw it on a doorbell
  int unsigned cap_rung_head[int unsigned];

  // SQE reads of the SQs that complete into the stuck CQ
  longint      cap_sq_reads                [$];

  // VQ slots of the build, which set the return scan
  function int unsigned cap_num_vq();
    return cfg.vq_flex + hn_pkg::PF_PRIV_VQ;
  endfunction

  // ==========================================================================
  // Monitors and streams
  // ==========================================================================

  // Records the cycle of every SQE read of the function's SQs first to last
  task cap_watch_reads(int unsigned func, int unsigned first, int unsigned last);
    hn_tb_region region;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n || !(vif.m_arvalid && vif.m_arready)) continue;
      region = mem.region_of(vif.m_araddr);
      if (region == null || region.kind != REGION_SQ || region.func != int'(func)) continue;
      if (region.qid >= int'(first) && region.qid <= int'(last))
        cap_sq_reads.push_back(model.cycle);
    end
  endtask

  function int unsigned cap_reads_since(longint from);
    cap_reads_since = 0;
    foreach (cap_sq_reads[i]) if (cap_sq_reads[i] >= from) cap_reads_since++;
  endfunction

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

  // Commands of the free SQ completed per 1,000 cycles over one window
  task cap_rate(output real rate);
    longint      from;
    int unsigned count;
    from = model.cycle;
    repeat (CapWindow) @(posedge vif.clk);
    count = 0;
    foreach (cap_free_log[i]) begin
      if (cap_free_log[i].completed && cap_free_log[i].cpl_cycle >= from &&
          cap_free_log[i].cpl_cycle < from + CapWindow)
        count++;
    end
    rate = 1000.0 * count / CapWindow;
  endtask

  function void cap_count(output int unsigned dispatched, output int unsigned posted);
    dispatched = 0;
    posted = 0;
    foreach (cap_stuck[i]) begin
      if (cap_stuck[i].dispatched) dispatched++;
      if (cap_stuck[i].completed) posted++;
    end
  endfunction

  // ==========================================================================
  // Set-up
  // ==========================================================================

  // VF 1 with CQ 1 of 16 entries shared by SQs 1 to 15, and SQ 16 on CQ 2. The host reads
  // CQ 1 but rings its head doorbell only when a test does.
  task cap_setup(int unsigned tag_limit, int cap);
    fw.assign_vf(CapFunc, CapFreeSq + 1, 3);
    cap_vf = host_of(CapFunc);
    cap_vf.enable();
    if (cap >= 0) fw.park_cap(CapFunc, cap);
    set_tag_limit(CapFunc, tag_limit);
    cap_vf.create_cq(1, CapCqSize, 1, 1);
    for (int unsigned q = 1; q <= CapStuckSqs; q++) cap_vf.create_sq(q, 16, 1);
    cap_vf.create_cq(CapFreeCq, 64, 2, 1);
    cap_vf.create_sq(CapFreeSq, 32, CapFreeCq);
    cap_vf.hold_cq[1] = 1;
    cap_rung_head[1]  = 0;
    fork
      cap_watch_reads(CapFunc, 1, CapStuckSqs);
    join_none
  endtask

  // A batch of flushes and single-block reads on each SQ of CQ 1
  task cap_fill(int unsigned per_sq);
    hn_tb_cmd cmd;
    for (int unsigned n = 0; n < per_sq; n++) begin
      for (int unsigned q = 1; q <= CapStuckSqs; q++) begin
        cmd = cap_vf.io_cmd(q, (n % 2) ? 8'h00 : 8'h02, 512, PRP_SINGLE, 0);
        cap_vf.submit(cmd);
        cap_stuck.push_back(cmd);
      end
    end
  endtask

  // Rings the head doorbell of CQ 1 to free count more entries, after the host has read them
  task cap_ring(int unsigned count);
    int unsigned head;
    int unsigned waited;
    head   = (cap_rung_head[1] + count) % CapCqSize;
    waited = 0;
    while (((cap_vf.cqs[1].head + CapCqSize - cap_rung_head[1]) % CapCqSize) < count &&
           waited < 1000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (((cap_vf.cqs[1].head + CapCqSize - cap_rung_head[1]) % CapCqSize) < count) begin
      model.fail($sformatf(
                 "host has read %0d entries of CQ 1 past its doorbell, wants to free %0d",
                 (cap_vf.cqs[1].head + CapCqSize - cap_rung_head[1]) % CapCqSize,
                 count
                 ));
    end
    cap_vf.reg_wr(cap_vf.cq_db(1), head);
    cap_rung_head[1] = head;
  endtask

  // Waits until CQ 1 has taken posted CQEs in all, or a time-out
  task cap_wait_posted(int unsigned posted);
    int unsigned dispatched;
    int unsigned seen;
    int unsigned waited;
    waited = 0;
    do begin
      @(posedge vif.clk);
      cap_count(dispatched, seen);
      waited++;
    end while (seen < posted && waited < 5000);
    if (seen < posted) begin
      model.fail($sformatf(
                 "%0d CQEs posted on CQ 1 after its head doorbell, expected %0d", seen, posted));
    end
  endtask

  // The host reaps CQ 1 from now on, and every command of its SQs completes
  task cap_drain();
    model.step = "CQ 1 reaped";
    cap_vf.hold_cq.delete(1);
    cap_vf.reg_wr(cap_vf.cq_db(1), cap_vf.cqs[1].head);
    foreach (cap_stuck[i]) cap_vf.wait_done(cap_stuck[i]);
    repeat (200) @(posedge vif.clk);
    cap_rung_head[1] = cap_vf.cqs[1].head;
  endtask

  // ==========================================================================
  // Return of held SQs
  // ==========================================================================

  // CQ 1 reaches its cap with SQs 1 to 15 still holding entries. The head doorbell is then
  // rung in steps that keep the parked count at or above the cap, during which no SQ of
  // CQ 1 may be fetched, and a last step that brings the count to one below the cap. The
  // first SQE read of SQs 1 to 15 after that doorbell must come within the return scan
  // of 2 x NUM_VQ cycles plus the doorbell and fetch paths.
  task cap_return_round(string what, output longint latency);
    int unsigned dispatched;
    int unsigned posted;
    int unsigned parked;
    int unsigned need;
    int unsigned step_free;
    longint      held_from;
    longint      start;
    longint      bound;

    model.step = $sformatf("CQ 1 stuck at its cap, %s", what);
    cap_fill(CapPerSq);
    repeat (CapSettle) @(posedge vif.clk);
    cap_count(dispatched, posted);
    parked = dispatched - posted;
    $display("[%0d] %s: %s, %0d of %0d commands of SQs 1 to 15 dispatched, %0d posted, %0d parked",
             model.cycle, cfg.test_name, what, dispatched, cap_stuck.size(), posted, parked);
    if (dispatched == cap_stuck.size()) begin
      model.fail("every command of SQs 1 to 15 was dispatched, so no SQ of CQ 1 is held");
      latency = 0;
      return;
    end
    if (parked < CapValue) begin
      model.fail($sformatf(
                 "SQs of CQ 1 are held with %0d CQEs parked, below the cap of %0d", parked, CapValue
                 ));
      latency = 0;
      return;
    end

    // Steps that leave the count at or above the cap
    held_from = model.cycle;
    need = parked - (CapValue - 1);
    while (need > CapCqRoom) begin
      model.step = $sformatf("CQ 1 freed by %0d entries, still at its cap", CapCqRoom);
      cap_ring(CapCqRoom);
      posted += CapCqRoom;
      need -= CapCqRoom;
      cap_wait_posted(posted);
      repeat (500) @(posedge vif.clk);
    end
    if (cap_reads_since(held_from) != 0) begin
      model.fail($sformatf(
                 "%0d SQE reads of SQs 1 to 15 while CQ 1 held %0d or more parked CQEs, cap %0d",
                 cap_reads_since(
                     held_from
                 ),
                 CapValue,
                 CapValue
                 ));
    end

    // The step that brings the count below the cap
    model.step = $sformatf("CQ 1 freed by %0d entries, below its cap", need);
    step_free  = need;
    cap_ring(step_free);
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
    cap_setup(CapTagLimit, CapValue);
    fw.rd(hn_regs_pkg::FW_NUM_VQ, value);
    if (value != cap_num_vq()) begin
      model.fail($sformatf("FW_NUM_VQ reads %0d, the build has %0d VQ slots", value, cap_num_vq()));
    end

    // SQ 16 keeps the function's fetch side busy in the first round
    fork
      cap_stream(cap_vf, CapFreeSq, CapFreeDepth);
    join_none
    repeat (2000) @(posedge vif.clk);
    cap_return_round("SQ 16 busy", busy_latency);
    cap_stop_stream();

    // Nothing else of the function runs in the second
    cap_vf.hold_cq[1] = 1;
    cap_return_round("SQ 16 idle", idle_latency);
    $display(
        "[%0d] %s: held SQs fetched again %0d cycles after the doorbell with SQ 16 busy and %0d with it idle",
        model.cycle, cfg.test_name, busy_latency, idle_latency);
  endtask
