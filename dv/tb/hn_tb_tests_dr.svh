// ============================================================================
// hn_tb_tests_dr.svh : gating beside a capped CQ, four stuck CQs
// ============================================================================

  task run_review_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_cap_held_gated": test_cap_held_gated();
      "top_park_cap_four":  test_park_cap_four();
      default:              found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Fetch side gated while SQs are held aside
  // ==========================================================================

  localparam int unsigned GatedCap       = 4;
  localparam int unsigned GatedSqs       = 3;
  localparam int unsigned GatedPerSq     = 12;
  localparam longint      GatedQuietMax  = 20000;
  localparam longint      GatedWindow    = 3000;

  longint gated_fell;
  longint gated_rose;

  task gated_watch();
    bit last;
    last = 1'b1;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) continue;
      if (last && !vif.unit_en[hn_pkg::UNIT_FETCH]) gated_fell = model.cycle;
      if (!last && vif.unit_en[hn_pkg::UNIT_FETCH]) gated_rose = model.cycle;
      last = vif.unit_en[hn_pkg::UNIT_FETCH];
    end
  endtask

  function int unsigned gated_waiting(int unsigned sqid);
    gated_waiting = 0;
    foreach (cap_stuck[i]) if (cap_stuck[i].sqid == sqid && !cap_stuck[i].dispatched) gated_waiting++;
  endfunction

  // CQ 1 of VF 1, shared by SQs 1 to 3, is stuck at a parking cap of 4 and its SQs are
  // held aside with entries left, while nothing else runs. The arbiter and fetch side
  // must gate and stay gated for a whole window. A head doorbell that frees one entry
  // must bring the first SQE read of a held SQ within the bound of top_wake_latency,
  // which includes the start of a stopped clock, and reaping CQ 1 must fetch every
  // held SQ and complete every command.
  task test_cap_held_gated();
    longint          bound;
    longint          quiet_from;
    longint          asked_at;
    longint          ring_at;
    longint          first;
    longint          waited;
    int unsigned     low;
    int unsigned     left;
    bit [hn_pkg::NUM_GATED-1:0] enable;

    bound = WakeDoorbellPath + WakeCplStages + WakePutBack + WakeGrantGap;
    gated_fell = -1;
    gated_rose = -1;
    cap_setup(1, GatedSqs, CapTagLimit, int'(GatedCap));
    cap_limit[1] = GatedCap;
    cap_checking = 1;
    fork
      wake_watch_reads();
      gated_watch();
    join_none

    model.step = "CQ 1 filled to its cap";
    cap_fill(GatedPerSq);
    wake_wait_full(1);

    // Quiet: every dispatched command has its CQE written or parked
    waited = 0;
    while ((!backend.idle() || axi.busy() || !mmio.idle()) && waited < GatedQuietMax) begin
      @(posedge vif.clk);
      waited++;
    end
    if (waited >= GatedQuietMax) model.fatal("the block never went quiet with CQ 1 at its cap");
    repeat (200) @(posedge vif.clk);
    cap_expect_parked(1, GatedCap, model.step);
    for (int unsigned q = 1; q <= GatedSqs; q++) begin
      left = gated_waiting(q);
      if (left == 0) model.fail($sformatf("SQ %0d has no entry left to hold aside", q));
    end

    // The window
    model.step = "fetch side gated with SQs held aside";
    quiet_from = model.cycle;
    low = 0;
    for (longint c = 0; c < GatedWindow; c++) begin
      @(posedge vif.clk);
      if (!vif.unit_en[hn_pkg::UNIT_FETCH]) low++;
    end
    enable = vif.unit_en;
    $display(
        "[%0d] %s: SQs 1 to %0d held aside (%0d, %0d and %0d entries left), fetch enable fell at %0d, low in %0d of %0d cycles, enables %b",
        model.cycle, cfg.test_name, GatedSqs, gated_waiting(1), gated_waiting(2), gated_waiting(3),
        gated_fell, low, GatedWindow, enable);
    if (low != GatedWindow) begin
      model.fail($sformatf(
                 "fetch side clock enabled in %0d of %0d cycles while its SQs are held aside and nothing else runs",
                 GatedWindow - low, GatedWindow));
    end
    if (wake_reads_between(quiet_from, model.cycle, 1, GatedSqs) != 0)
      model.fail("SQs of CQ 1 fetched while it was at its cap with no entry free");
    for (int unsigned q = 1; q <= GatedSqs; q++) begin
      if (gated_waiting(q) == 0) model.fail($sformatf("SQ %0d lost its entries while held", q));
    end

    // One entry freed wakes the fetch side and one held SQ
    model.step = "head doorbell freeing one entry";
    asked_at = model.cycle;
    cap_ring(1, 1);
    ring_at = model.cycle;
    while (wake_first_read(ring_at - 1, 1, GatedSqs) < 0 && model.cycle - ring_at < bound + 2000)
      @(posedge vif.clk);
    first = wake_first_read(ring_at - 1, 1, GatedSqs);
    $display("[%0d] %s: head doorbell at %0d, fetch enable rose at %0d, first SQE read at %0d",
             model.cycle, cfg.test_name, ring_at, gated_rose, first);
    if (first < 0) begin
      model.fail("no held SQ fetched after the head doorbell");
    end else if (first - ring_at > bound) begin
      model.fail($sformatf("first SQE read of a held SQ %0d cycles after the head doorbell, over %0d",
                           first - ring_at, bound));
    end
    if (gated_rose < asked_at) model.fail("the fetch side clock never rose after the head doorbell");

    // Reaped: every held SQ is fetched and every command completes
    cap_drain();
    for (int unsigned q = 1; q <= GatedSqs; q++) begin
      if (wake_reads_between(ring_at - 1, model.cycle, q, q) == 0)
        model.fail($sformatf("held SQ %0d never fetched after CQ 1 was reaped", q));
    end
  endtask

  // ==========================================================================
  // Four stuck CQs of one function at the reset settings
  // ==========================================================================

  localparam int unsigned FourCqs       = 4;
  localparam int unsigned FourFreeSq    = FourCqs + 1;
  localparam int unsigned FourSqSize    = 1024;
  localparam int unsigned FourDepth     = 8;
  localparam longint      FourWindow    = 3000;
  localparam longint      FourSettleMax = 20000;
  localparam longint      FourStill     = 1500;

  hn_tb_host   four_other;
  hn_tb_cmd    four_stuck[FourCqs][$];

  // Commands of the streams of one function completed in a window that ends now
  function int unsigned four_done(int unsigned func, longint from);
    four_done = 0;
    foreach (park_log[i]) begin
      if (park_log[i].func == func && park_log[i].completed && park_log[i].cpl_cycle >= from)
        four_done++;
    end
  endfunction

  function int unsigned four_open(int unsigned func);
    four_open = 0;
    foreach (park_log[i]) if (park_log[i].func == func && !park_log[i].completed) four_open++;
  endfunction

  function void four_count(int unsigned cq, output int unsigned dispatched,
                           output int unsigned posted);
    dispatched = 0;
    posted = 0;
    foreach (four_stuck[cq-1][i]) begin
      if (four_stuck[cq-1][i].dispatched) dispatched++;
      if (four_stuck[cq-1][i].completed) posted++;
    end
  endfunction

  // Tags held once the block is at rest, one for each command dispatched and not posted
  function int unsigned four_held();
    four_held = 0;
    foreach (model.open_cmds[k]) if (model.open_cmds[k].dispatched) four_held++;
  endfunction

  // Fills the SQ of a stuck CQ with flushes behind one doorbell
  task four_fill(int unsigned cq, int unsigned count);
    hn_tb_cmd    cmd;
    int unsigned tail;
    for (int unsigned n = 0; n < count; n++) begin
      cmd = park_vf.io_cmd(cq, 8'h00, 0, PRP_SINGLE, 0);
      park_vf.prepare(cmd, tail);
      four_stuck[cq-1].push_back(cmd);
    end
    park_vf.reg_wr(park_vf.sq_db(cq), tail);
  endtask

  // Waits until CQs first to last each have 15 CQEs written and the cap parked
  task four_wait_capped(int unsigned first, int unsigned last, int unsigned cap, string what);
    int unsigned dispatched;
    int unsigned posted;
    bit          all;
    longint      start;
    start = model.cycle;
    do begin
      repeat (100) @(posedge vif.clk);
      all = 1;
      for (int unsigned q = first; q <= last; q++) begin
        four_count(q, dispatched, posted);
        if (posted != CapCqRoom || dispatched - posted != cap) all = 0;
      end
    end while (!all && model.cycle - start < FourSettleMax);
    if (!all) model.fail($sformatf("%s: CQs %0d to %0d not at their cap after %0d cycles", what,
                                   first, last, FourSettleMax));
  endtask

  // Waits until no tag has been taken or given back for FourStill cycles
  task four_settle(string what);
    int unsigned held;
    longint      still_from;
    longint      start;
    start = model.cycle;
    held = four_held();
    still_from = model.cycle;
    while (model.cycle - still_from < FourStill && model.cycle - start < FourSettleMax) begin
      @(posedge vif.clk);
      if (four_held() != held) begin
        held = four_held();
        still_from = model.cycle;
      end
    end
    if (model.cycle - still_from < FourStill)
      model.fatal($sformatf("%s: tags held still changing after %0d cycles", what, FourSettleMax));
  endtask

  function void four_expect_cq(int unsigned cq, int unsigned cap, string what);
    int unsigned dispatched;
    int unsigned posted;
    four_count(cq, dispatched, posted);
    if (posted != CapCqRoom) begin
      model.fail($sformatf("%s: %0d CQEs written to 16-entry CQ %0d whose head never moved", what,
                           posted, cq));
    end
    if (dispatched - posted != cap) begin
      model.fail($sformatf("%s: CQ %0d holds %0d parked CQEs, its cap in force is %0d", what, cq,
                           dispatched - posted, cap));
    end
  endfunction

  // At the reset settings three stuck CQs of VF 1 each hold the cap in force, and the
  // other SQ of VF 1 and the SQ of VF 2 still run. A fourth stuck CQ takes the rest of
  // the tags that I/O grants may take. An I/O grant needs 2 x NUM_FUNC + 8 free tags and
  // takes at most 8, so the pool ends with 2 x NUM_FUNC to 2 x NUM_FUNC + 7 free, and the
  // I/O of both VFs stops. Admin commands are still answered, and once the host reaps
  // the four CQs every command completes and both streams run again.
  task test_park_cap_four();
    int unsigned cap;
    int unsigned floor_tags;
    int unsigned per_cq;
    int unsigned held;
    int unsigned free_tags;
    int unsigned dispatched;
    int unsigned posted;
    int unsigned fourth;
    int unsigned done_vf1;
    int unsigned done_vf2;
    longint      from;
    hn_tb_cmd    cmd;

    cap = park_cap_in_force(cfg.num_tags / 4, cfg.num_tags);
    floor_tags = 2 * cfg.num_func;
    per_cq = cap + CapCqRoom + 16;
    fw.assign_vf(1, FourFreeSq + 1, 2);
    fw.assign_vf(2, 2, 2);
    park_vf = host_of(1);
    four_other = host_of(2);
    park_vf.enable();
    four_other.enable();
    for (int unsigned q = 1; q <= FourCqs; q++) begin
      park_vf.create_cq(q, CapCqSize, 1, 1);
      park_vf.create_sq(q, FourSqSize, q);
      park_vf.hold_cq[q] = 1;
    end
    park_vf.create_cq(FourFreeSq, 64, 1, 1);
    park_vf.create_sq(FourFreeSq, 32, FourFreeSq);
    four_other.create_cq(1, 64, 1, 1);
    four_other.create_sq(1, 32, 1);

    model.step = "streams of VF 1 and VF 2 alone";
    fork
      park_stream(park_vf, FourFreeSq, FourDepth);
      park_stream(four_other, 1, FourDepth);
    join_none
    repeat (1000) @(posedge vif.clk);
    from = model.cycle;
    repeat (FourWindow) @(posedge vif.clk);
    $display("[%0d] %s: alone, VF 1 SQ %0d completes %0d and VF 2 SQ 1 %0d commands in %0d cycles",
             model.cycle, cfg.test_name, FourFreeSq, four_done(1, from), four_done(2, from),
             FourWindow);

    // Three stuck CQs
    model.step = "three CQs stuck at the reset settings";
    for (int unsigned q = 1; q < FourCqs; q++) four_fill(q, per_cq);
    four_wait_capped(1, FourCqs - 1, cap, model.step);
    for (int unsigned q = 1; q < FourCqs; q++) four_expect_cq(q, cap, model.step);
    from = model.cycle;
    repeat (FourWindow) @(posedge vif.clk);
    done_vf1 = four_done(1, from);
    done_vf2 = four_done(2, from);
    $display("[%0d] %s: three CQs stuck holding %0d tags, VF 1 SQ %0d completes %0d and VF 2 SQ 1 %0d commands in %0d cycles",
             model.cycle, cfg.test_name, (FourCqs - 1) * cap, FourFreeSq, done_vf1, done_vf2,
             FourWindow);
    if (done_vf1 == 0) model.fail($sformatf("SQ %0d of VF 1 stopped beside three stuck CQs",
                                           FourFreeSq));
    if (done_vf2 == 0) model.fail("SQ 1 of VF 2 stopped beside three stuck CQs of VF 1");

    // The fourth
    model.step = "fourth CQ stuck";
    four_fill(FourCqs, per_cq);
    four_settle(model.step);
    from = model.cycle;
    repeat (FourWindow) @(posedge vif.clk);
    held = four_held();
    free_tags = cfg.num_tags - held;
    four_count(FourCqs, dispatched, posted);
    fourth = dispatched - posted;
    done_vf1 = four_done(1, from);
    done_vf2 = four_done(2, from);
    $display("[%0d] %s: four CQs stuck, %0d tags held (CQ %0d parks %0d), %0d free, VF 1 SQ %0d completes %0d of %0d open and VF 2 SQ 1 %0d of %0d open in %0d cycles",
             model.cycle, cfg.test_name, held, FourCqs, fourth, free_tags, FourFreeSq, done_vf1,
             four_open(1), done_vf2, four_open(2), FourWindow);
    for (int unsigned q = 1; q < FourCqs; q++) four_expect_cq(q, cap, model.step);
    if (posted != CapCqRoom) begin
      model.fail($sformatf("%0d CQEs written to 16-entry CQ %0d whose head never moved", posted,
                           FourCqs));
    end
    if (held != (FourCqs - 1) * cap + fourth) begin
      model.fail($sformatf("%0d tags held with the I/O stopped, the stuck CQs park %0d",
                           held, (FourCqs - 1) * cap + fourth));
    end
    if (fourth >= cap) begin
      model.fail($sformatf("fourth stuck CQ reached its cap of %0d, the pool should have run out first",
                           cap));
    end
    if (free_tags < floor_tags || free_tags > floor_tags + 7) begin
      model.fail($sformatf("%0d free tags with the I/O stopped, expected %0d to %0d", free_tags,
                           floor_tags, floor_tags + 7));
    end
    if (done_vf1 != 0 || four_open(1) == 0) begin
      model.fail($sformatf("SQ %0d of VF 1 completes %0d commands with %0d open beside four stuck CQs",
                           FourFreeSq, done_vf1, four_open(1)));
    end
    if (done_vf2 != 0 || four_open(2) == 0) begin
      model.fail($sformatf("SQ 1 of VF 2 completes %0d commands with %0d open beside four stuck CQs of VF 1",
                           done_vf2, four_open(2)));
    end

    // Admin commands still get a tag
    model.step = "Get Features of VF 1 and VF 2 with the I/O stopped";
    cmd = four_other.admin_cmd(8'h0a);
    cmd.sqe_dw[10] = 8'h07;
    four_other.admin(cmd);
    cmd = park_vf.admin_cmd(8'h0a);
    cmd.sqe_dw[10] = 8'h07;
    park_vf.admin(cmd);

    // Reaped
    model.step = "four stuck CQs reaped";
    for (int unsigned q = 1; q <= FourCqs; q++) begin
      park_vf.hold_cq.delete(q);
      park_vf.reg_wr(park_vf.cq_db(q), park_vf.cqs[q].head);
    end
    for (int unsigned q = 1; q <= FourCqs; q++) begin
      foreach (four_stuck[q-1][i]) park_vf.wait_done(four_stuck[q-1][i]);
    end
    from = model.cycle;
    repeat (FourWindow) @(posedge vif.clk);
    done_vf1 = four_done(1, from);
    done_vf2 = four_done(2, from);
    $display("[%0d] %s: reaped, VF 1 SQ %0d completes %0d and VF 2 SQ 1 %0d commands in %0d cycles",
             model.cycle, cfg.test_name, FourFreeSq, done_vf1, done_vf2, FourWindow);
    if (done_vf1 == 0 || done_vf2 == 0) model.fail("a stream did not run again after the reap");
    park_stop_stream();
  endtask
