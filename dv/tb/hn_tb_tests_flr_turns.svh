// ============================================================================
// hn_tb_tests_flr_turns.svh : host MSI-X accesses beside an FLR table reset
// ============================================================================

  task run_flr_turns_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_flr_turns": test_flr_turns();
      "top_flr_clear": test_flr_clear();
      "top_flr_scan":  test_flr_scan();
      default:         found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Limits
  // ==========================================================================

  // One MSI-X unit request on a valid vector, with a VI lookup that waits its turn
  localparam int unsigned TurnsRequest = 9;

  // Requests a host MSI-X access can find ahead of its own: two sweep requests and one
  // host request of the other engine
  localparam int unsigned TurnsAhead = 3;

  // AW handshake to B of an MSI-X write, and AR to R of an MSI-X read
  localparam int unsigned TurnsMsixWait = 4 + (TurnsAhead + 1) * TurnsRequest;

  // One step of the pending-bit clear of a reset, with a VI lookup that waits its turn
  localparam int unsigned TurnsClearStep = 3;

  // MSI-X write or read during the pending-bit clear, each request also waiting for one
  // step of the clear
  localparam int unsigned TurnsClearWait = 4 + (TurnsAhead + 1) * (TurnsRequest + TurnsClearStep);

  // One step of an unmask scan: a VI lookup that waits its turn, its response and the
  // message read
  localparam int unsigned TurnsScanStep = 4;

  // MSI-X write during an unmask scan, each request also waiting for one step of the scan
  localparam int unsigned TurnsScanWait = 4 + (TurnsAhead + 1) * (TurnsRequest + TurnsScanStep);

  // Doorbell AW and W presented to accepted
  localparam int unsigned TurnsDbTake = 4;

  // Doorbell write to SQE read on an active function
  localparam int unsigned TurnsFetch = 24;

  // ==========================================================================
  // Host slave monitor
  // ==========================================================================

  longint turns_aw_cycle[int unsigned];
  longint turns_b_cycle [int unsigned];
  bit     turns_watch;
  longint turns_clear_start;
  longint turns_clear_end;

  task turns_monitor();
    bit clear_q;
    clear_q = 0;
    turns_clear_start = -1;
    turns_clear_end = -1;
    while (turns_watch) begin
      @(posedge vif.clk);
      if (vif.s_awvalid && vif.s_awready) turns_aw_cycle[vif.s_awid] = model.cycle;
      if (vif.s_bvalid && vif.s_bready) turns_b_cycle[vif.s_bid] = model.cycle;
      if (vif.msix_reset && !clear_q) turns_clear_start = model.cycle;
      if (!vif.msix_reset && clear_q) turns_clear_end = model.cycle;
      clear_q = vif.msix_reset;
    end
  endtask

  // Posted write that returns its AXI ID
  task turns_write(int unsigned func, bit bar, int unsigned addr, bit [31:0] data,
                   output bit [7:0] id);
    mmio.lock.get();
    id = mmio.next_id;
    mmio.lock.put();
    mmio.write(func, bar, addr, data);
  endtask

  task turns_wait_b(bit [7:0] id, int unsigned limit, string what, output longint cycles);
    int unsigned waited;
    waited = 0;
    while (!turns_b_cycle.exists(id) && waited < 30000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (!turns_b_cycle.exists(id) || !turns_aw_cycle.exists(id)) begin
      model.fail($sformatf("%s has no B response", what));
      cycles = -1;
      return;
    end
    cycles = turns_b_cycle[id] - turns_aw_cycle[id];
    $display("[%0d] %s: B %0d cycles after AW", model.cycle, what, cycles);
    if (cycles > limit) begin
      model.fail($sformatf("%s answered %0d cycles after its AW handshake, over %0d", what,
                           cycles, limit));
    end
  endtask

  task turns_read(int unsigned func, int unsigned addr, bit [63:0] expected, string what);
    bit     [63:0] value;
    longint        start;
    longint        cycles;
    mmio.wait_writes();
    start = model.cycle;
    mmio.read(func, 1, addr, value);
    cycles = model.cycle - start;
    $display("[%0d] %s: %0d cycles, reads %h", model.cycle, what, cycles, value[31:0]);
    if (value != expected) model.fail($sformatf("%s reads %h, expected %h", what, value, expected));
    // The call presents AR one cycle after it starts and sees R one cycle late
    if (cycles > TurnsMsixWait + 2) begin
      model.fail($sformatf("%s took %0d cycles, over %0d", what, cycles, TurnsMsixWait + 2));
    end
  endtask

  // ==========================================================================
  // FLR beside MSI-X and doorbell traffic of other functions
  // ==========================================================================

  // The function given by +HN_FLR_FUNC is reset (0 or 3). While its MSI-X table is
  // reset, VF 1 masks a vector through its MSI-X BAR, VF 2 rings a doorbell four cycles
  // later, VF 1's table is read, and the function under reset writes its own table.
  task test_flr_turns();
    localparam int unsigned VfVectors = 2;
    localparam int unsigned Masked = 1;
    localparam int unsigned Ringer = 2;
    int unsigned        target;
    int unsigned        delay;
    int unsigned        held;
    int unsigned        cycles;
    int unsigned        tail;
    bit                 flr_running;
    bit          [ 7:0] mx_id;
    bit          [ 7:0] db_id;
    bit          [63:0] pba;
    longint             flr_start;
    longint             db_start;
    longint             mx_b;
    longint             db_b;
    longint             fetch;
    longint unsigned    key;
    hn_tb_host          hosts    [int unsigned];
    hn_tb_cmd           cmd;

    target = 0;
    void'($value$plusargs("HN_FLR_FUNC=%d", target));
    if (target != 0 && target != 3) model.fatal("+HN_FLR_FUNC must be 0 or 3");
    held = (target == 0) ? hn_pkg::PF_PRIV_VI : VfVectors;

    // Primary and VFs with one I/O queue pair and two vectors each
    model.step = "setup";
    for (int unsigned f = 1; f <= 3; f++) fw.assign_vf(f, 2, VfVectors);
    for (int unsigned f = 0; f <= 3; f++) begin
      hosts[f] = host_of(f);
      hosts[f].enable();
      hosts[f].create_cq(1, 16, 1, 1);
      hosts[f].create_sq(1, 16, 1);
      hosts[f].program_vector(0);
      io_one(hosts[f], 1, 8'h02, 1024, 0);
    end
    for (int unsigned v = 0; v < held; v++) begin
      check_msix_entry(target, v, hn_tb_model::msix_addr(target, v),
                       hn_tb_model::msix_data(target, v), 0, "before the FLR");
    end

    turns_watch = 1;
    fork
      turns_monitor();
    join_none

    // FLR, then the MSI-X write and the doorbell
    hosts[target].alive = 0;
    model.fence(target);
    delay = 10 + $urandom % 191;
    flr_running = 1;
    flr_start = model.cycle;
    fork
      begin
        flr(target, cycles);
        flr_running = 0;
      end
    join_none
    repeat (delay) @(posedge vif.clk);
    model.step = $sformatf("MSI-X write %0d cycles into the FLR of function %0d", delay, target);
    cmd = hosts[Ringer].io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
    hosts[Ringer].prepare(cmd, tail);
    key = hn_tb_model::q_key(Ringer, 1);
    fork
      turns_write(Masked, 1, msix_entry_addr(1) + hn_regs_pkg::MSIX_VCTRL,
                  32'h1 << hn_regs_pkg::MSIX_VCTRL_MASK_BIT, mx_id);
      begin
        repeat (4) @(posedge vif.clk);
        db_start = model.cycle;
        turns_write(Ringer, 0, hosts[Ringer].sq_db(1), tail, db_id);
        @(posedge vif.clk);
        if (!turns_aw_cycle.exists(db_id)) begin
          model.fail($sformatf("doorbell of function %0d returned before its AW handshake", Ringer));
        end else if (turns_aw_cycle[db_id] - db_start > TurnsDbTake) begin
          model.fail($sformatf("doorbell of function %0d taken %0d cycles after it was presented",
                               Ringer, turns_aw_cycle[db_id] - db_start));
        end
      end
    join
    turns_wait_b(mx_id, TurnsMsixWait, "MSI-X write of function 1", mx_b);
    turns_wait_b(db_id, TurnsMsixWait + 2, "doorbell of function 2", db_b);
    while (!(model.last_sq_read.exists(key) && model.last_sq_read[key] >= db_start) &&
           model.cycle - db_start < 30000) begin
      @(posedge vif.clk);
    end
    fetch = model.cycle - db_start;
    if (model.last_sq_read.exists(key) && model.last_sq_read[key] >= db_start) begin
      fetch = model.last_sq_read[key] - db_start;
    end
    $display("[%0d] doorbell of function %0d to SQE read: %0d cycles", model.cycle, Ringer, fetch);
    if (fetch > TurnsMsixWait + TurnsFetch) begin
      model.fail($sformatf("command of function %0d fetched %0d cycles after its doorbell, over %0d",
                           Ringer, fetch, TurnsMsixWait + TurnsFetch));
    end
    hosts[Ringer].wait_done(cmd);

    // Reads of another function's table and a write to the table under reset
    model.step = "MSI-X accesses during the table reset";
    turns_read(Masked, msix_entry_addr(1) + hn_regs_pkg::MSIX_VCTRL,
               64'h1 << hn_regs_pkg::MSIX_VCTRL_MASK_BIT, "vector control of function 1");
    turns_read(Masked, msix_entry_addr(0) + hn_regs_pkg::MSIX_DATA,
               64'(hn_tb_model::msix_data(Masked, 0)), "message data of function 1");
    mmio.write(target, 1, msix_entry_addr(0) + hn_regs_pkg::MSIX_ADDR_LO, 32'hC0DE_0040);
    mmio.write(target, 1, msix_entry_addr(0) + hn_regs_pkg::MSIX_VCTRL, 0);
    mmio.wait_writes();
    if (!flr_running) begin
      model.fail($sformatf("the FLR of function %0d ended %0d cycles after it started, before the accesses made in its table reset",
                           target, model.cycle - flr_start));
    end
    while (flr_running) @(posedge vif.clk);
    turns_watch = 0;
    $display("[%0d] FLR of function %0d took %0d cycles", model.cycle, target, cycles);
    check_quiet(target, "FLR");
    forget_function(target);

    // Every entry of the reset function in its reset state
    model.step = $sformatf("MSI-X table of function %0d after its FLR", target);
    for (int unsigned v = 0; v < held; v++) check_msix_entry(target, v, 64'h0, 32'h0, 1, "after FLR");
    read_pba(target, pba);
    if (pba != 0) model.fail($sformatf("PBA of function %0d reads %h after its FLR", target, pba));

    // The mask holds: an event on vector 1 of function 1 is left pending
    model.step = "masked vector of function 1";
    check_msix_entry(Masked, 1, hn_tb_model::msix_addr(Masked, 1),
                     hn_tb_model::msix_data(Masked, 1), 1, "masked during the FLR");
    io_one(hosts[Masked], 1, 8'h01, 1024, 0);
    repeat (200) @(posedge vif.clk);
    read_pba(Masked, pba);
    if (pba[VfVectors-1:0] != 2'b10) begin
      model.fail($sformatf("PBA of function 1 reads %h after an event on masked vector 1", pba));
    end
    set_vector_mask(Masked, 1, 0);
    repeat (200) @(posedge vif.clk);
    read_pba(Masked, pba);
    if (pba != 0) model.fail($sformatf("PBA of function 1 reads %h after unmasking", pba));

    // The reset function runs again beside the others
    model.step = "traffic after the FLR";
    hosts[target] = host_of(target);
    hosts[target].enable();
    hosts[target].create_cq(1, 16, 1, 1);
    hosts[target].create_sq(1, 16, 1);
    fork
      traffic(hosts[target], 1, 20, 8, 8);
      traffic(hosts[Masked], 1, 20, 8, 8);
      traffic(hosts[Ringer], 1, 20, 8, 8);
    join
  endtask

  // ==========================================================================
  // FLR pending-bit clear beside MSI-X and doorbell traffic of other functions
  // ==========================================================================

  // The function given by +HN_FLR_FUNC (0 or 3) holds as many vectors as the build
  // allows and has a pending vector. While the MSI-X unit clears its pending bits, VF 1
  // masks a vector through its MSI-X BAR, VF 2 rings a doorbell four cycles later, and
  // the PBAs of VF 1 and of the function under reset are read.
  task test_flr_clear();
    localparam int unsigned Writer = 1;
    localparam int unsigned Ringer = 2;
    int unsigned        target;
    int unsigned        held;
    int unsigned        cycles;
    int unsigned        tail;
    int unsigned        waited;
    bit                 flr_running;
    bit          [ 7:0] mx_id;
    bit          [ 7:0] db_id;
    bit          [63:0] pba;
    longint             db_start;
    longint             mx_b;
    longint             db_b;
    longint             read_start;
    hn_tb_host          hosts    [int unsigned];
    hn_tb_cmd           cmd;

    target = 0;
    void'($value$plusargs("HN_FLR_FUNC=%d", target));
    if (target != 0 && target != 3) model.fatal("+HN_FLR_FUNC must be 0 or 3");

    // Every flexible vector the others leave goes to the function under reset
    model.step = "setup";
    if (target == 0) begin
      held = hn_pkg::PF_PRIV_VI + cfg.vi_flex - 2;
      fw.rsc_expect(hn_pkg::RSC_PRIMARY_RESTORE, 0, hn_pkg::RSC_VI, cfg.vi_flex - 2,
                    hn_pkg::RSC_OK);
    end else begin
      held = hn_pkg::VF_MAX_VI;
      fw.assign_vf(target, 2, held);
    end
    fw.assign_vf(Writer, 2, 1);
    fw.assign_vf(Ringer, 2, 1);
    for (int unsigned f = 0; f <= 3; f++) begin
      if (f == 3 && target != 3) continue;
      hosts[f] = host_of(f);
      hosts[f].enable();
      hosts[f].create_cq(1, 16, f == target ? 1 : 0, 1);
      hosts[f].create_sq(1, 16, 1);
      hosts[f].program_vector(0);
      io_one(hosts[f], 1, 8'h02, 1024, 0);
    end

    // Vector 1 of the function under reset is masked, so its next event stays pending
    set_vector_mask(target, 1, 1);
    io_one(hosts[target], 1, 8'h02, 1024, 0);
    repeat (200) @(posedge vif.clk);
    read_pba(target, pba);
    if (pba[1:0] != 2'b10) begin
      model.fail($sformatf("PBA of function %0d reads %h before its FLR, expected bit 1 only",
                           target, pba));
    end

    turns_watch = 1;
    fork
      turns_monitor();
    join_none

    // FLR, and the MSI-X write and doorbell once the pending-bit clear has started
    hosts[target].alive = 0;
    model.fence(target);
    flr_running = 1;
    fork
      begin
        flr(target, cycles);
        flr_running = 0;
      end
    join_none
    waited = 0;
    while (turns_clear_start < 0 && waited < 100000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (turns_clear_start < 0) model.fatal("the pending-bit clear of the FLR never starts");
    repeat (40) @(posedge vif.clk);
    model.step = $sformatf("MSI-X write during the pending-bit clear of function %0d", target);
    cmd = hosts[Ringer].io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
    hosts[Ringer].prepare(cmd, tail);
    fork
      turns_write(Writer, 1, msix_entry_addr(0) + hn_regs_pkg::MSIX_VCTRL,
                  32'h1 << hn_regs_pkg::MSIX_VCTRL_MASK_BIT, mx_id);
      begin
        repeat (4) @(posedge vif.clk);
        db_start = model.cycle;
        turns_write(Ringer, 0, hosts[Ringer].sq_db(1), tail, db_id);
        @(posedge vif.clk);
        if (!turns_aw_cycle.exists(db_id)) begin
          model.fail($sformatf("doorbell of function %0d returned before its AW handshake", Ringer));
        end else if (turns_aw_cycle[db_id] - db_start > TurnsDbTake) begin
          model.fail($sformatf("doorbell of function %0d taken %0d cycles after it was presented",
                               Ringer, turns_aw_cycle[db_id] - db_start));
        end
      end
    join
    turns_wait_b(mx_id, TurnsClearWait, "MSI-X write of function 1", mx_b);
    turns_wait_b(db_id, TurnsClearWait + 2, "doorbell of function 2", db_b);
    if (turns_b_cycle.exists(mx_id) && turns_clear_end >= 0
        && turns_clear_end <= turns_b_cycle[mx_id]) begin
      model.fail($sformatf("the pending-bit clear of function %0d ended at %0d, before the MSI-X write was answered at %0d",
                           target, turns_clear_end, turns_b_cycle[mx_id]));
    end
    hosts[Ringer].wait_done(cmd);

    // PBA reads beside the clear, the function under reset reading 0 throughout
    model.step = "PBA reads during the pending-bit clear";
    read_start = model.cycle;
    read_pba(target, pba);
    $display("[%0d] PBA of function %0d: %0d cycles, reads %h, clear %s", model.cycle, target,
             model.cycle - read_start, pba, turns_clear_end < 0 ? "running" : "ended");
    if (pba != 0) model.fail($sformatf("PBA of function %0d reads %h during its FLR", target, pba));
    // After the clear a PBA read walks every vector the function holds, so only a read
    // answered during the clear is held to the access bound
    if (turns_clear_end < 0 && model.cycle - read_start > TurnsClearWait + 2) begin
      model.fail($sformatf("PBA read of function %0d took %0d cycles, over %0d", target,
                           model.cycle - read_start, TurnsClearWait + 2));
    end
    read_start = model.cycle;
    read_pba(Writer, pba);
    if (pba != 0) model.fail($sformatf("PBA of function %0d reads %h", Writer, pba));
    if (model.cycle - read_start > TurnsClearWait + 2) begin
      model.fail($sformatf("PBA read of function %0d took %0d cycles, over %0d", Writer,
                           model.cycle - read_start, TurnsClearWait + 2));
    end

    while (flr_running) @(posedge vif.clk);
    turns_watch = 0;
    $display("[%0d] FLR of function %0d took %0d cycles, pending-bit clear %0d cycles",
             model.cycle, target, cycles, turns_clear_end - turns_clear_start);
    if (turns_clear_end < 0) model.fail("the pending-bit clear was not seen to end");
    check_quiet(target, "FLR");
    forget_function(target);

    // Pending bits and table of the reset function, and the mask written during the clear
    model.step = $sformatf("function %0d after its FLR", target);
    read_pba(target, pba);
    if (pba != 0) model.fail($sformatf("PBA of function %0d reads %h after its FLR", target, pba));
    for (int unsigned v = 0; v < 2; v++) check_msix_entry(target, v, 64'h0, 32'h0, 1, "after FLR");
    check_msix_entry(target, held - 1, 64'h0, 32'h0, 1, "after FLR");
    check_msix_entry(Writer, 0, hn_tb_model::msix_addr(Writer, 0),
                     hn_tb_model::msix_data(Writer, 0), 1, "masked during the FLR");

    // The reset function runs again beside the others
    model.step = "traffic after the FLR";
    set_vector_mask(Writer, 0, 0);
    hosts[target] = host_of(target);
    hosts[target].enable();
    hosts[target].create_cq(1, 16, 0, 1);
    hosts[target].create_sq(1, 16, 1);
    hosts[target].program_vector(0);
    fork
      traffic(hosts[target], 1, 20, 8, 8);
      traffic(hosts[Writer], 1, 20, 8, 8);
      traffic(hosts[Ringer], 1, 20, 8, 8);
    join
  endtask

  // ==========================================================================
  // Unmask scan beside MSI-X and doorbell traffic of other functions
  // ==========================================================================

  // The primary holds every flexible vector the others leave and has three pending
  // vectors, the last one at its highest vector, held by Function Mask. While the MSI-X
  // unit scans the primary after Function Mask falls, VF 1 masks a vector through its
  // MSI-X BAR and VF 2 rings a doorbell four cycles later. Every pending vector of the
  // primary sends exactly one message.
  task test_flr_scan();
    localparam int unsigned Writer = 1;
    localparam int unsigned Ringer = 2;
    localparam int unsigned Queues = 3;
    int unsigned        held;
    int unsigned        tail;
    int unsigned        vectors [Queues];
    longint unsigned    sent    [Queues];
    longint unsigned    key;
    longint unsigned    last_key;
    longint             last_sent;
    bit          [ 7:0] mx_id;
    bit          [ 7:0] db_id;
    bit          [63:0] pba;
    longint             db_start;
    longint             open_cycle;
    longint             mx_b;
    longint             db_b;
    hn_tb_host          hosts   [int unsigned];
    hn_tb_cmd           cmd;

    // Every flexible vector the others leave goes to the primary
    model.step = "setup";
    held = hn_pkg::PF_PRIV_VI + cfg.vi_flex - 2;
    fw.rsc_expect(hn_pkg::RSC_PRIMARY_RESTORE, 0, hn_pkg::RSC_VQ, Queues - 1, hn_pkg::RSC_OK);
    fw.rsc_expect(hn_pkg::RSC_PRIMARY_RESTORE, 0, hn_pkg::RSC_VI, cfg.vi_flex - 2,
                  hn_pkg::RSC_OK);
    fw.assign_vf(Writer, 2, 1);
    fw.assign_vf(Ringer, 2, 1);
    vectors[0] = 1;
    vectors[1] = held / 2;
    vectors[2] = held - 1;
    hosts[0] = host_of(0);
    hosts[0].enable();
    for (int unsigned q = 1; q <= Queues; q++) begin
      hosts[0].create_cq(q, 16, vectors[q-1], 1);
      hosts[0].create_sq(q, 16, q);
      hosts[0].program_vector(vectors[q-1]);
    end
    for (int unsigned f = Writer; f <= Ringer; f++) begin
      hosts[f] = host_of(f);
      hosts[f].enable();
      hosts[f].create_cq(1, 16, 0, 1);
      hosts[f].create_sq(1, 16, 1);
      hosts[f].program_vector(0);
      io_one(hosts[f], 1, 8'h02, 1024, 0);
    end

    // One event on each vector while Function Mask is set
    model.step = "events under Function Mask";
    vif.cfg_msix_fmask[0] <= 1'b1;
    @(posedge vif.clk);
    for (int unsigned q = 1; q <= Queues; q++) io_one(hosts[0], q, 8'h02, 1024, 0);
    repeat (200) @(posedge vif.clk);
    foreach (vectors[i]) begin
      key = hn_tb_model::q_key(0, vectors[i]);
      sent[i] = model.msg_count.exists(key) ? model.msg_count[key] : 0;
    end
    read_pba(0, pba);
    if (pba[1] != 1'b1) model.fail($sformatf("PBA of the primary reads %h, vector 1 not pending", pba));
    last_key = hn_tb_model::q_key(0, vectors[Queues-1]);

    turns_watch = 1;
    fork
      turns_monitor();
    join_none

    // Function Mask falls, and the MSI-X write and doorbell come during the scan
    model.step = "MSI-X write during the unmask scan of the primary";
    cmd = hosts[Ringer].io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
    hosts[Ringer].prepare(cmd, tail);
    vif.cfg_msix_fmask[0] <= 1'b0;
    @(posedge vif.clk);
    open_cycle = model.cycle;
    last_sent = -1;
    fork
      begin
        while ((!model.msg_count.exists(last_key) || model.msg_count[last_key] == sent[Queues-1])
               && model.cycle - open_cycle < 30000) begin
          @(posedge vif.clk);
        end
        last_sent = model.cycle;
      end
    join_none
    repeat (40) @(posedge vif.clk);
    fork
      turns_write(Writer, 1, msix_entry_addr(0) + hn_regs_pkg::MSIX_VCTRL,
                  32'h1 << hn_regs_pkg::MSIX_VCTRL_MASK_BIT, mx_id);
      begin
        repeat (4) @(posedge vif.clk);
        db_start = model.cycle;
        turns_write(Ringer, 0, hosts[Ringer].sq_db(1), tail, db_id);
        @(posedge vif.clk);
        if (!turns_aw_cycle.exists(db_id)) begin
          model.fail($sformatf("doorbell of function %0d returned before its AW handshake", Ringer));
        end else if (turns_aw_cycle[db_id] - db_start > TurnsDbTake) begin
          model.fail($sformatf("doorbell of function %0d taken %0d cycles after it was presented",
                               Ringer, turns_aw_cycle[db_id] - db_start));
        end
      end
    join
    turns_wait_b(mx_id, TurnsScanWait, "MSI-X write of function 1", mx_b);
    turns_wait_b(db_id, TurnsScanWait + 2, "doorbell of function 2", db_b);
    hosts[Ringer].wait_done(cmd);

    // The scan was still running when the write was answered
    while (last_sent < 0 && model.cycle - open_cycle < 30000) @(posedge vif.clk);
    turns_watch = 0;
    $display("[%0d] message of vector %0d sent %0d cycles after Function Mask fell", model.cycle,
             vectors[Queues-1], last_sent - open_cycle);
    if (last_sent < 0) model.fail($sformatf("vector %0d sent no message", vectors[Queues-1]));
    else if (turns_b_cycle.exists(mx_id) && last_sent <= turns_b_cycle[mx_id]) begin
      model.fail($sformatf("the scan sent its last message at %0d, before the MSI-X write was answered at %0d",
                           last_sent, turns_b_cycle[mx_id]));
    end

    // Exactly one message for each pending vector
    model.step = "messages of the scan";
    repeat (2000) @(posedge vif.clk);
    foreach (vectors[i]) begin
      key = hn_tb_model::q_key(0, vectors[i]);
      if (!model.msg_count.exists(key) || model.msg_count[key] != sent[i] + 1) begin
        model.fail($sformatf("vector %0d of the primary sent %0d messages after Function Mask fell, expected one",
                             vectors[i], model.msg_count.exists(key) ? model.msg_count[key] - sent[i] : 0));
      end
    end
    read_pba(0, pba);
    if (pba != 0) model.fail($sformatf("PBA of the primary reads %h after the scan", pba));
    check_msix_entry(Writer, 0, hn_tb_model::msix_addr(Writer, 0),
                     hn_tb_model::msix_data(Writer, 0), 1, "masked during the scan");

    // Traffic of every function after the scan
    model.step = "traffic after the scan";
    set_vector_mask(Writer, 0, 0);
    fork
      traffic(hosts[0], 1, 20, 8, 8);
      traffic(hosts[Writer], 1, 20, 8, 8);
      traffic(hosts[Ringer], 1, 20, 8, 8);
    join
  endtask
