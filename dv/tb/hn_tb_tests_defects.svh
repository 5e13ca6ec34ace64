// ============================================================================
// hn_tb_tests_defects.svh : top-level cases of reported defects
// ============================================================================

  task run_defect_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_prp_last_qword":            test_prp_last_qword();
      "top_ctl_disable_after_offline": test_ctl_disable_after_offline();
      "top_mbox_full_io":              test_mbox_full_io();
      "top_be_stall_admin":            test_be_stall(0);
      "top_be_stall_abort":            test_be_stall(1);
      "top_ctl_cc_in_reset":           test_ctl_cc_in_reset();
      "top_fw_xfer_refused":           test_fw_xfer_refused();
      "top_ctl_ready_in_reset":        test_ctl_ready_in_reset();
      "top_wait_stray":                test_wait_stray();
      default:                         found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Limits
  // ==========================================================================

  localparam int unsigned DefectCcResponse = 64;     // B of a CC write, cycles
  localparam int unsigned DefectReadAnswer = 200;    // register read of another function
  localparam int unsigned DefectOtherCmd   = 3000;   // command of another function
  localparam int unsigned DefectMboxIo     = 10000;  // I/O command beside a full mailbox
  localparam int unsigned DefectStall      = 20000;  // back-end command stall
  localparam int unsigned DefectStallAdmin = 3000;   // admin command into the stall
  localparam int unsigned DefectStrayDone  = 5000;
  localparam int unsigned DefectStrayEvent = 2000;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Waits for a command up to a bound and fails with the reason given
  task wait_bounded(hn_tb_cmd cmd, int unsigned limit, string why);
    int unsigned waited;
    waited = 0;
    while (!cmd.completed && waited < limit) begin
      @(posedge vif.clk);
      waited++;
    end
    if (!cmd.completed) begin
      model.fail($sformatf("function %0d SQ %0d CID %0d opcode %h not complete %s", cmd.func,
                           cmd.sqid, cmd.cid, cmd.opcode, why));
    end
  endtask

  // Register write on the host slave that returns the cycles to its B response. The write
  // holds the slave, so a write the block never answers ends the test.
  task timed_write(int unsigned func, int unsigned addr, bit [31:0] data, output int b_cycles);
    bit     [7:0] id;
    longint       start;
    mmio.lock.get();
    @(posedge vif.clk);
    id = mmio.next_id;
    mmio.next_id++;
    mmio.writes_open++;
    vif.s_awvalid <= 1'b1;
    vif.s_awid    <= id;
    vif.s_awaddr  <= hn_pkg::S_ADDR_W'(addr);
    vif.s_awlen   <= 8'd0;
    vif.s_awsize  <= 3'd2;
    vif.s_awburst <= 2'b01;
    vif.s_awuser  <= {1'b0, hn_pkg::FUNC_W'(func)};
    vif.s_wvalid  <= 1'b1;
    vif.s_wdata   <= hn_pkg::DATA_W'(data) << (8 * (addr % 32));
    vif.s_wstrb   <= 32'hf << (addr % 32);
    vif.s_wlast   <= 1'b1;
    start    = model.cycle;
    b_cycles = -1;
    while (b_cycles < 0) begin
      @(posedge vif.clk);
      if (vif.s_awvalid && vif.s_awready) vif.s_awvalid <= 1'b0;
      if (vif.s_wvalid && vif.s_wready) vif.s_wvalid <= 1'b0;
      if (vif.s_bvalid && vif.s_bready && vif.s_bid == id) b_cycles = int'(model.cycle - start);
      if (b_cycles < 0 && model.cycle - start > 5000) begin
        model.fatal($sformatf(
                    "write of %h to register %h of function %0d has no B response after 5000 cycles (AW %s, W %s)",
                    data, addr, func, vif.s_awvalid ? "waiting" : "taken",
                    vif.s_wvalid ? "waiting" : "taken"));
      end
    end
    mmio.lock.put();
  endtask

  task read_timed(int unsigned func, int unsigned addr, output bit [31:0] value,
                  output int unsigned cycles);
    bit     [63:0] data;
    longint        start;
    start = model.cycle;
    mmio.read(func, 0, addr, data);
    value  = data[31:0];
    cycles = model.cycle - start;
  endtask

  // ==========================================================================
  // PRP list pointer at the last qword of its page
  // ==========================================================================

  // Shapes of the list: PRP2 at the last qword chaining to a second page, PRP2 one qword
  // earlier with the last entry a data page, and PRP2 one qword earlier chaining
  task prp_shape(hn_tb_host h, bit [7:0] opcode, int unsigned shape);
    hn_tb_cmd        cmd;
    hn_tb_region     first;
    hn_tb_region     second;
    longint unsigned prp2;
    int unsigned     bytes;
    bytes = (shape == 2) ? 4 * 4096 : 3 * 4096;
    cmd   = h.io_cmd(1, opcode, bytes, PRP_LIST, 0);
    first  = mem.alloc(h.func, 4096, REGION_PRP_LIST, -1, cmd.serial);
    second = mem.alloc(h.func, 4096, REGION_PRP_LIST, -1, cmd.serial);
    case (shape)
      0: begin
        prp2 = first.base + 12'hff8;
        mem.wr64(first.base + 12'hff8, second.base);
        mem.wr64(second.base, cmd.pages[1].base);
        mem.wr64(second.base + 8, cmd.pages[2].base);
      end
      1: begin
        prp2 = first.base + 12'hff0;
        mem.wr64(first.base + 12'hff0, cmd.pages[1].base);
        mem.wr64(first.base + 12'hff8, cmd.pages[2].base);
      end
      default: begin
        prp2 = first.base + 12'hff0;
        mem.wr64(first.base + 12'hff0, cmd.pages[1].base);
        mem.wr64(first.base + 12'hff8, second.base);
        mem.wr64(second.base, cmd.pages[2].base);
        mem.wr64(second.base + 8, cmd.pages[3].base);
      end
    endcase
    cmd.sqe_dw[8] = prp2[31:0];
    cmd.sqe_dw[9] = prp2[63:32];
    model.step = $sformatf("function %0d opcode %h of %0d bytes, PRP2 %h, list shape %0d",
                           h.func, opcode, bytes, prp2, shape);
    cmd.check_status = 0;
    h.submit(cmd);
    h.wait_done(cmd, 20000);
    if (cmd.cqe_status[10:0] != 0) begin
      model.fail($sformatf("opcode %h of %0d bytes with PRP2 %h (list shape %0d) completed with SCT %0h SC %h, expected success",
                           opcode, bytes, prp2, shape, cmd.cqe_status[10:8], cmd.cqe_status[7:0]));
    end
    h.release_cmd(cmd);
    mem.release_region(first);
    mem.release_region(second);
  endtask

  task test_prp_last_qword();
    hn_tb_host h;
    h = host_of(0);
    h.enable();
    h.create_cq(1, 32, 1, 1);
    h.create_sq(1, 32, 1);
    io_one(h, 1, 8'h02, 3 * 4096, 0);
    for (int shape = 0; shape < 3; shape++) begin
      prp_shape(h, 8'h02, shape);
      prp_shape(h, 8'h01, shape);
    end
    traffic(h, 1, 20, 8, 8);
  endtask

  // ==========================================================================
  // CC.EN 1 to 0 after an offline and online
  // ==========================================================================

  task test_ctl_disable_after_offline();
    hn_tb_host          vf;
    hn_pkg::rsc_reason_e reason;
    bit          [31:0] data;
    bit          [63:0] cc;
    bit          [31:0] csts;
    int                 seen_disable;
    int                 seen_done;
    fw.assign_vf(1, 4, 4);
    vf = host_of(1);
    vf.enable();
    vf.create_cq(1, 16, 1, 1);
    vf.create_sq(1, 16, 1);
    traffic(vf, 1, 10, 4, 4);

    // Offline keeps CC, so EN stays 1 while CSTS.RDY reads 0
    model.step = "offline and online of VF 1";
    seen_done = fw.count_events(hn_pkg::EVT_RESET_DONE, 1);
    vf.alive = 0;
    model.fence(1);
    fw.rsc_expect(hn_pkg::RSC_OFFLINE, 1, hn_pkg::RSC_VQ, 0, hn_pkg::RSC_OK);
    wait_event(hn_pkg::EVT_RESET_DONE, 1, seen_done);
    model.dma_forbidden[1] = 1;
    forget_function(1);
    vf = host_of(1);
    vf.reg_rd(hn_regs_pkg::REG_CC, cc);
    if (!cc[hn_regs_pkg::CC_EN_BIT])
      model.fail($sformatf("CC of VF 1 reads %h after its offline, which keeps CC", cc[31:0]));
    read_csts(1, csts);
    if (csts[hn_regs_pkg::CSTS_RDY_BIT]) model.fail("CSTS.RDY of VF 1 reads 1 after its offline");
    fw.rsc_expect(hn_pkg::RSC_ONLINE, 1, hn_pkg::RSC_VQ, 0, hn_pkg::RSC_OK);
    model.dma_forbidden[1] = 0;

    // The disable is a controller reset with its two events
    model.step = "CC.EN 1 to 0 of VF 1 after online";
    seen_disable = fw.count_events(hn_pkg::EVT_CC_DISABLE, 1);
    seen_done    = fw.count_events(hn_pkg::EVT_RESET_DONE, 1);
    vf.reg_wr(hn_regs_pkg::REG_CC, cc[31:0] & ~(32'h1 << hn_regs_pkg::CC_EN_BIT));
    expect_reset_events(1, hn_pkg::EVT_CC_DISABLE, seen_disable, seen_done,
                        hn_regs_pkg::RESET_KIND_CC);
    read_csts(1, csts);
    if (csts[hn_regs_pkg::CSTS_RDY_BIT])
      model.fail("CSTS.RDY of VF 1 reads 1 after the controller reset ended");
    vf.reg_rd(hn_regs_pkg::REG_CC, cc);
    if (cc[hn_regs_pkg::CC_EN_BIT])
      model.fail($sformatf("CC of VF 1 reads %h after EN was written 0", cc[31:0]));

    // The function runs again
    forget_function(1);
    vf = host_of(1);
    vf.enable();
    vf.create_cq(1, 16, 1, 1);
    vf.create_sq(1, 16, 1);
    traffic(vf, 1, 10, 4, 4);
    fw.rsc(hn_pkg::RSC_QUERY_FUNC, 1, hn_pkg::RSC_VQ, 0, reason, data);
    if (data[9:0] != 4) model.fail($sformatf("VF 1 holds %0d VQ resources, expected 4", data[9:0]));
  endtask

  // ==========================================================================
  // Full mailbox
  // ==========================================================================

  task test_mbox_full_io();
    hn_tb_host          hosts [3];
    hn_tb_cmd           admin [$];
    hn_tb_cmd           io    [3][$];
    hn_tb_cmd           cmd;
    bit          [31:0] status;
    longint             start;
    longint             io_end;
    int unsigned        running;
    fw.assign_vf(1, 4, 4);
    fw.assign_vf(2, 4, 4);
    for (int f = 0; f < 3; f++) begin
      hosts[f] = host_of(f);
      hosts[f].enable();
      hosts[f].create_cq(1, 32, 1, 1);
      hosts[f].create_sq(1, 32, 1);
    end
    repeat (500) @(posedge vif.clk);

    // Firmware stops popping, then 48 admin commands for a mailbox of 32
    model.step = "48 admin commands with firmware stopped";
    fw.stop = 1;
    repeat (100) @(posedge vif.clk);
    foreach (hosts[f]) begin
      automatic int unsigned func = (f == 2) ? 0 : f + 1;
      for (int n = 0; n < 16; n++) begin
        cmd = hosts[func].admin_cmd(8'h0a);
        cmd.sqe_dw[10] = 8'h01;
        hosts[func].submit(cmd);
        admin.push_back(cmd);
      end
    end
    repeat (2000) @(posedge vif.clk);
    fw.rd(hn_regs_pkg::FW_MBOX_STATUS, status);
    $display("[%0d] %s: mailbox holds %0d commands with 48 submitted", model.cycle,
             cfg.test_name, status[hn_regs_pkg::MBOX_COUNT_LSB+:hn_regs_pkg::MBOX_COUNT_W]);
    if (status[hn_regs_pkg::MBOX_COUNT_LSB+:hn_regs_pkg::MBOX_COUNT_W] != 32)
      model.fail($sformatf("mailbox holds %0d commands with 48 submitted and none popped",
                           status[hn_regs_pkg::MBOX_COUNT_LSB+:hn_regs_pkg::MBOX_COUNT_W]));

    // Every I/O command completes while the mailbox stays full
    model.step = "I/O beside the full mailbox";
    start = model.cycle;
    foreach (hosts[f]) begin
      for (int n = 0; n < 8 + $urandom % 13; n++) begin
        cmd = hosts[f].io_cmd(1, ($urandom % 2) ? 8'h01 : 8'h02, 512 * (1 + $urandom % 8),
                              PRP_LIST, 0);
        hosts[f].submit(cmd);
        io[f].push_back(cmd);
      end
    end
    running = 3;
    foreach (hosts[f]) begin
      automatic int func = f;
      fork
        begin
          foreach (io[func][i]) begin
            wait_bounded(io[func][i], (model.cycle < start + DefectMboxIo) ?
                         int'(start + DefectMboxIo - model.cycle) : 0,
                         $sformatf("after the I/O burst started %0d cycles earlier, while the mailbox is full",
                                   model.cycle - start));
          end
          running--;
        end
      join_none
    end
    while (running != 0) @(posedge vif.clk);
    io_end = model.cycle;
    $display("[%0d] %s: %0d, %0d and %0d I/O commands completed in %0d cycles beside the full mailbox",
             model.cycle, cfg.test_name, io[0].size(), io[1].size(), io[2].size(), io_end - start);
    fw.rd(hn_regs_pkg::FW_MBOX_STATUS, status);
    if (status[hn_regs_pkg::MBOX_COUNT_LSB+:hn_regs_pkg::MBOX_COUNT_W] != 32)
      model.fail($sformatf("mailbox holds %0d commands after the I/O, none popped",
                           status[hn_regs_pkg::MBOX_COUNT_LSB+:hn_regs_pkg::MBOX_COUNT_W]));
    foreach (admin[i]) begin
      if (admin[i].completed)
        model.fail($sformatf("admin command CID %0d of function %0d completed with firmware stopped",
                             admin[i].cid, admin[i].func));
    end

    // Firmware pops again and every admin command completes
    model.step = "firmware drains the mailbox";
    fw.stop = 0;
    foreach (admin[i]) hosts[admin[i].func].wait_done(admin[i], 40000);
    foreach (hosts[f]) traffic(hosts[f], 1, 8, 4, 4);
  endtask

  // ==========================================================================
  // Back end refusing commands
  // ==========================================================================

  // Function 1 has I/O queued behind the stall. The admin command comes from idle
  // function 2, or is function 1's Abort of a command the back end holds.
  task test_be_stall(bit with_abort);
    hn_tb_host          busy;
    hn_tb_host          idle;
    hn_tb_cmd           victim;
    hn_tb_cmd           queued [$];
    hn_tb_cmd           cmd;
    longint             stall_start;
    longint             admin_start;
    int unsigned        mbox_before;
    bit                 in_mbox;
    fw.assign_vf(1, 4, 4);
    fw.assign_vf(2, 4, 4);
    busy = host_of(1);
    idle = host_of(2);
    busy.enable();
    busy.create_cq(1, 64, 1, 1);
    busy.create_sq(1, 64, 1);
    idle.enable();
    idle.create_cq(1, 16, 1, 1);
    idle.create_sq(1, 16, 1);
    traffic(busy, 1, 10, 4, 4);
    if (with_abort) begin
      backend.hold_next = 1;
      victim = busy.io_cmd(1, 8'h01, 4096, PRP_SINGLE, 0);
      victim.exp_sc = hn_pkg::SC_ABORT_REQUESTED;
      busy.submit(victim);
      wait_dispatched(victim);
    end

    // Stall with I/O queued
    model.step = "back end refuses commands";
    backend.cmd_stall = 1;
    stall_start = model.cycle;
    for (int n = 0; n < 32; n++) begin
      cmd = busy.io_cmd(1, ($urandom % 2) ? 8'h01 : 8'h02, 512 * (1 + $urandom % 8), PRP_LIST, 0);
      busy.submit(cmd);
      queued.push_back(cmd);
    end
    while (model.cycle < stall_start + DefectStallAdmin) @(posedge vif.clk);

    // Admin command into the stall
    model.step = with_abort ? "Abort of the held command in the stall" :
        "admin command in the stall";
    mbox_before = fw.mbox_log.size();
    if (with_abort) begin
      cmd = busy.admin_cmd(8'h08);
      cmd.sqe_dw[10] = {16'(victim.cid), 16'(victim.sqid)};
      busy.submit(cmd);
    end else begin
      cmd = idle.admin_cmd(8'h0a);
      cmd.sqe_dw[10] = 8'h01;
      idle.submit(cmd);
    end
    admin_start = model.cycle;
    while (!(cmd.completed && (!with_abort || victim.completed)) &&
           model.cycle < stall_start + DefectStall) @(posedge vif.clk);
    in_mbox = 0;
    for (int i = mbox_before; i < fw.mbox_log.size(); i++) begin
      if (fw.mbox_log[i].func == cmd.func && fw.mbox_log[i].dw[0][31:16] == cmd.cid) in_mbox = 1;
    end
    if (!cmd.completed) begin
      model.fail($sformatf(
                 "admin opcode %h of function %0d not complete %0d cycles after its doorbell, with the back end refusing commands (%s the mailbox)",
                 cmd.opcode, cmd.func, model.cycle - admin_start, in_mbox ? "it reached" : "it never reached"));
    end else begin
      $display("[%0d] %s: admin opcode %h completed %0d cycles after its doorbell, %0d into the stall",
               model.cycle, cfg.test_name, cmd.opcode, cmd.cpl_cycle - admin_start,
               cmd.cpl_cycle - stall_start);
    end
    if (with_abort) begin
      if (!victim.completed)
        model.fail("the held command was not completed by its Abort during the stall");
      if (cmd.completed && cmd.cqe_dw0[0])
        model.fail("Abort reports the held command as not aborted");
    end

    // The stall ends and everything queued completes
    while (model.cycle < stall_start + DefectStall) @(posedge vif.clk);
    backend.cmd_stall = 0;
    model.step = "back end takes commands again";
    foreach (queued[i]) busy.wait_done(queued[i]);
    traffic(busy, 1, 10, 4, 4);
    traffic(idle, 1, 10, 4, 4);
  endtask

  // ==========================================================================
  // CC writes while a controller reset waits for the back end
  // ==========================================================================

  task test_ctl_cc_in_reset();
    hn_tb_host          pf;
    hn_tb_host          reset_host;
    hn_tb_host          other;
    hn_tb_cmd           held;
    hn_tb_cmd           cmd;
    bit          [63:0] cc;
    bit          [31:0] value;
    int                 b_disable;
    int                 b_enable;
    int unsigned        read_cycles;
    int                 seen_done;
    int                 seen_enable;
    int unsigned        cycles;
    fw.assign_vf(1, 4, 4);
    fw.assign_vf(2, 4, 4);
    pf         = host_of(0);
    reset_host = host_of(1);
    other      = host_of(2);
    pf.enable();
    reset_host.enable();
    reset_host.create_cq(1, 16, 1, 1);
    reset_host.create_sq(1, 16, 1);
    other.enable();
    other.create_cq(1, 16, 1, 1);
    other.create_sq(1, 16, 1);
    traffic(other, 1, 8, 4, 4);

    // One command of VF 1 held by the back end, which also holds back the reset's abort
    model.step = "VF 1 command held by the back end";
    backend.hold_next = 1;
    held = reset_host.io_cmd(1, 8'h02, 4096, PRP_SINGLE, 0);
    reset_host.submit(held);
    wait_dispatched(held);
    backend.abort_stall = 1;

    // Disable, then enable 100 cycles later, both answered at once
    model.step = "CC writes of VF 1 during its reset";
    reset_host.reg_rd(hn_regs_pkg::REG_CC, cc);
    seen_done   = fw.count_events(hn_pkg::EVT_RESET_DONE, 1);
    seen_enable = fw.count_events(hn_pkg::EVT_CC_ENABLE, 1);
    reset_host.alive = 0;
    model.fence(1);
    timed_write(1, hn_regs_pkg::REG_CC, cc[31:0] & ~(32'h1 << hn_regs_pkg::CC_EN_BIT), b_disable);
    $display("[%0d] %s: CC write of VF 1 with EN 0 answered in %0d cycles", model.cycle,
             cfg.test_name, b_disable);
    repeat (100) @(posedge vif.clk);
    timed_write(1, hn_regs_pkg::REG_CC, cc[31:0], b_enable);
    $display("[%0d] %s: CC writes of VF 1 answered in %0d and %0d cycles", model.cycle,
             cfg.test_name, b_disable, b_enable);
    if (b_disable > DefectCcResponse || b_enable > DefectCcResponse) begin
      model.fail($sformatf("CC writes of VF 1 during its reset answered after %0d and %0d cycles, expected within %0d",
                           b_disable, b_enable, DefectCcResponse));
    end

    // Other functions run on
    model.step = "VF 2 command and a PF register read during the reset of VF 1";
    cmd = other.io_cmd(1, 8'h02, 4096, PRP_SINGLE, 0);
    other.submit(cmd);
    wait_bounded(cmd, DefectOtherCmd,
                 $sformatf("%0d cycles after its doorbell, during the reset of VF 1", DefectOtherCmd));
    read_timed(0, hn_regs_pkg::REG_CSTS, value, read_cycles);
    if (read_cycles > DefectReadAnswer) begin
      model.fail($sformatf("CSTS read of the PF during the reset of VF 1 answered after %0d cycles",
                           read_cycles));
    end
    if (!value[hn_regs_pkg::CSTS_RDY_BIT]) model.fail("CSTS.RDY of the PF reads 0");
    if (fw.count_events(hn_pkg::EVT_RESET_DONE, 1) != seen_done)
      model.fail("the reset of VF 1 ended while the back end held its command and abort");

    // The back end lets go, the reset ends and the enable written in it takes effect
    model.step = "VF 1 reset ends";
    backend.abort_stall = 0;
    wait_event(hn_pkg::EVT_RESET_DONE, 1, seen_done);
    if (last_info(hn_pkg::EVT_RESET_DONE, 1) != int'(hn_regs_pkg::RESET_KIND_CC))
      model.fail("EVT_RESET_DONE of VF 1 does not give the controller reset kind");
    wait_event(hn_pkg::EVT_CC_ENABLE, 1, seen_enable);
    read_csts(1, value);
    if (!value[hn_regs_pkg::CSTS_RDY_BIT])
      model.fail("CSTS.RDY of VF 1 reads 0 after its reset with the enable written during it");
    check_quiet(1, "controller reset");
    forget_function(1);

    // VF 1 runs again from a clean enable
    reset_host = host_of(1);
    ctrl_reset(reset_host, cycles);
    forget_function(1);
    reset_host = host_of(1);
    reset_host.enable();
    reset_host.create_cq(1, 16, 1, 1);
    reset_host.create_sq(1, 16, 1);
    fork
      traffic(reset_host, 1, 10, 4, 4);
      traffic(other, 1, 10, 4, 4);
    join
  endtask

  // ==========================================================================
  // Firmware transfers naming a tag that is not live
  // ==========================================================================

  bit          xfer_watch;
  int unsigned xfer_accesses;

  task xfer_access_monitor();
    forever begin
      @(posedge vif.clk);
      if (!xfer_watch || !vif.rst_n) continue;
      if (vif.m_arvalid || vif.m_awvalid || vif.be_buf_rd_valid || vif.be_buf_wr_valid) begin
        if (xfer_accesses == 0) begin
          $display("[%0d] %s: host master or buffer request where none may be made: m_ar %b at %h, m_aw %b at %h, buffer read %b, buffer write %b",
                   model.cycle, cfg.test_name, vif.m_arvalid, vif.m_araddr, vif.m_awvalid,
                   vif.m_awaddr, vif.be_buf_rd_valid, vif.be_buf_wr_valid);
        end
        xfer_accesses++;
      end
    end
  endtask

  task refused_xfer(int unsigned tag, int unsigned gen, bit from_host, string what);
    int          handle;
    int unsigned polls;
    bit   [31:0] status;
    do begin
      handle = backend.alloc_handle();
      if (handle < 0) @(posedge vif.clk);
    end while (handle < 0);
    model.step = $sformatf("firmware transfer %s, tag %0d generation %0d, %s", what, tag, gen,
                           from_host ? "from the host" : "to the host");
    begin
      hn_tb_be_chunk chunk;
      chunk                    = new();
      chunk.tag                = tag;
      chunk.bytes              = 16;
      chunk.from_host          = from_host;
      chunk.firmware           = 1;
      chunk.forbidden          = $sformatf("a firmware transfer %s naming tag %0d generation %0d, which is not live",
                                           what, tag, gen);
      backend.chunk_of[handle] = chunk;
    end
    xfer_accesses = 0;
    xfer_watch    = 1;
    fw.seq.get();
    fw.wr(hn_regs_pkg::FW_XFER_TAG,
          (32'(from_host) << hn_regs_pkg::XFER_DIR_BIT) | (gen << hn_regs_pkg::GEN_LSB) | tag);
    fw.wr(hn_regs_pkg::FW_XFER_HANDLE, handle);
    fw.wr(hn_regs_pkg::FW_XFER_OFFSET, 0);
    fw.wr(hn_regs_pkg::FW_XFER_LEN, 4);
    fw.wr(hn_regs_pkg::FW_XFER_TOTAL, 16);
    fw.wr(hn_regs_pkg::FW_XFER_GO, 32'h1);
    polls = 0;
    do begin
      fw.rd(hn_regs_pkg::FW_XFER_STATUS, status);
      polls++;
    end while (!(status[hn_regs_pkg::XFER_DONE_BIT] || status[hn_regs_pkg::XFER_REFUSED_BIT]) &&
               polls < 4000);
    fw.wr(hn_regs_pkg::FW_IRQ_STATUS, 32'h1 << hn_regs_pkg::IRQ_XFER_BIT);
    fw.seq.put();
    repeat (200) @(posedge vif.clk);
    xfer_watch = 0;
    backend.free_handle(handle);
    if (!status[hn_regs_pkg::XFER_REFUSED_BIT] || status[hn_regs_pkg::XFER_DONE_BIT]) begin
      model.fail($sformatf("firmware transfer %s (tag %0d generation %0d, %s) ends with FW_XFER_STATUS %h, expected refused",
                           what, tag, gen, from_host ? "from the host" : "to the host", status));
    end
    if (xfer_accesses != 0) begin
      model.fail($sformatf("firmware transfer %s (tag %0d generation %0d) made %0d cycles of host master or buffer requests",
                           what, tag, gen, xfer_accesses));
    end
  endtask

  task test_fw_xfer_refused();
    hn_tb_host   h;
    hn_tb_fw_cmd first;
    hn_tb_fw_cmd earlier[$];
    process      traffic_load;
    fork
      xfer_access_monitor();
    join_none
    h = host_of(0);
    h.enable();
    h.create_cq(1, 32, 1, 1);
    h.create_sq(1, 32, 1);
    traffic(h, 1, 40, 8, 4);
    repeat (2000) @(posedge vif.clk);

    // The tag of the first admin command, one generation on
    first = fw.mbox_log[0];
    $display("[%0d] %s: first admin command had tag %0d generation %0d", model.cycle,
             cfg.test_name, first.tag, first.gen);
    refused_xfer(first.tag, (first.gen + 1) % 16, 0, "after 40 commands");
    refused_xfer(first.tag, (first.gen + 1) % 16, 1, "after 40 commands");

    // Block reset in mid-traffic
    model.step = "block reset in traffic";
    fork
      begin
        traffic_load = process::self();
        traffic(h, 1, 400, 24, 16);
      end
    join_none
    repeat (1000) @(posedge vif.clk);
    for (int n = 0; n < 4; n++) begin
      hn_tb_cmd cmd;
      cmd = h.admin_cmd(8'h0a);
      cmd.sqe_dw[10] = 8'h01;
      h.admin(cmd);
    end
    repeat (1000 + $urandom % 1000) @(posedge vif.clk);
    foreach (fw.mbox_log[i]) earlier.push_back(fw.mbox_log[i]);
    h.alive = 0;
    mmio.lock.get();
    if (traffic_load != null) traffic_load.kill();
    mmio.lock.put();
    fw.stop = 1;
    fw.seq.get();
    fw.lock.get();
    block_reset(8);
    fw.lock.put();
    fw.seq.put();
    model.clear_function(0);
    model.cqe_count.delete();
    model.msg_count.delete();
    host.delete();
    fw.init();
    fw.stop = 0;

    // Tags and generations of the admin commands before the reset, named once the block
    // has run 40 commands and gone idle again
    h = host_of(0);
    h.enable();
    h.create_cq(1, 32, 1, 1);
    h.create_sq(1, 32, 1);
    traffic(h, 1, 40, 8, 4);
    repeat (2000) @(posedge vif.clk);
    for (int i = earlier.size() - 1; i >= 0 && i >= earlier.size() - 6; i--) begin
      $display("[%0d] %s: admin command before the reset had tag %0d generation %0d",
               model.cycle, cfg.test_name, earlier[i].tag, earlier[i].gen);
      refused_xfer(earlier[i].tag, earlier[i].gen, 0, "after block reset");
      refused_xfer(earlier[i].tag, earlier[i].gen, 1, "after block reset");
    end
    traffic(h, 1, 20, 8, 4);
  endtask

  // ==========================================================================
  // Host master readies in block reset
  // ==========================================================================

  int unsigned ready_reset_cycles;
  int unsigned ready_first_cycles;

  task ready_monitor();
    bit in_reset;
    in_reset = 0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        in_reset = 1;
        ready_reset_cycles++;
        if (vif.m_rready !== 1'b0 || vif.m_bready !== 1'b0) begin
          model.fail($sformatf("m_axi_rready_o %b, m_axi_bready_o %b during block reset",
                               vif.m_rready, vif.m_bready));
        end
      end else if (in_reset) begin
        in_reset = 0;
        ready_first_cycles++;
        if (vif.m_rready !== 1'b0 || vif.m_bready !== 1'b0) begin
          model.fail($sformatf("m_axi_rready_o %b, m_axi_bready_o %b in the first cycle after block reset",
                               vif.m_rready, vif.m_bready));
        end
      end
    end
  endtask

  task test_ctl_ready_in_reset();
    fork
      ready_monitor();
    join_none
    test_reset_traffic();
    $display("[%0d] %s: host master readies checked in %0d reset cycles and %0d first cycles",
             model.cycle, cfg.test_name, ready_reset_cycles, ready_first_cycles);
    if (ready_reset_cycles == 0 || ready_first_cycles == 0)
      model.fail("no block reset in traffic was checked");
  endtask

  // ==========================================================================
  // Transfer requests for tags the back end does not hold
  // ==========================================================================

  task flush_stream(hn_tb_host h, int unsigned count);
    hn_tb_cmd open_q[$];
    hn_tb_cmd cmd;
    for (int unsigned n = 0; n < count; n++) begin
      while (open_q.size() >= 12) begin
        @(posedge vif.clk);
        for (int i = open_q.size() - 1; i >= 0; i--) if (open_q[i].completed) open_q.delete(i);
      end
      cmd = h.io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
      h.submit(cmd);
      open_q.push_back(cmd);
    end
    foreach (open_q[i]) h.wait_done(open_q[i]);
  endtask

  int unsigned stray_tags[$];

  // One request of 512 bytes at offset 0 of a 4 KiB transfer
  task post_stray(int unsigned tag, bit from_host, string what);
    hn_pkg::be_xfer_t request;
    int unsigned      done_before;
    int unsigned      waited;
    model.step = $sformatf("transfer request for tag %0d, %s", tag, what);
    request        = '0;
    request.tag    = hn_pkg::TAG_W'(tag);
    request.dir    = from_host ? hn_pkg::DIR_FROM_HOST : hn_pkg::DIR_TO_HOST;
    request.offset = '0;
    request.len_dw = hn_pkg::LEN_DW_W'(128);
    request.total  = hn_pkg::XTOT_W'(4096);
    done_before    = backend.stray_done.size();
    backend.stray_q.push_back(request);
    stray_tags.push_back(tag);
    waited = 0;
    while (backend.stray_done.size() == done_before && waited < DefectStrayDone) begin
      @(posedge vif.clk);
      waited++;
    end
    if (backend.stray_done.size() == done_before)
      model.fail($sformatf("request for tag %0d, %s, gets no Transfer done in %0d cycles (%s, room bits %h)",
                           tag, what, DefectStrayDone,
                           (backend.stray_q.size() != 0) ? "not presented" : "presented",
                           vif.be_xfer_room));
    else
      $display("[%0d] %s: request for tag %0d (%s) done after %0d cycles with error flag %0b",
               model.cycle, cfg.test_name, tag, what, waited, backend.stray_done[$].error);
  endtask

  // A tag sent before, which the back end does not hold now
  function int free_tag();
    int unsigned candidates[$];
    foreach (backend.last_func[t]) if (!backend.tags.exists(t)) candidates.push_back(t);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom % candidates.size()];
  endfunction

  // Holds the command port until it offers a tag that was sent before, preferably of
  // another function, and posts a request for that tag while its command waits
  task stray_on_offered(bit from_host);
    int unsigned tag;
    bit          posted;
    for (int attempt = 0; attempt < 60 && !posted; attempt++) begin
      backend.cmd_stall = 1;
      while (!vif.be_cmd_valid) @(posedge vif.clk);
      repeat (2) @(posedge vif.clk);
      tag = vif.be_cmd.tag;
      if (backend.last_func.exists(tag) &&
          (attempt >= 40 || backend.last_func[tag] != vif.be_cmd.func)) begin
        $display("[%0d] %s: tag %0d offered for function %0d, last sent for function %0d",
                 model.cycle, cfg.test_name, tag, vif.be_cmd.func, backend.last_func[tag]);
        post_stray(tag, from_host, "its new command offered and not taken");
        posted = 1;
      end
      backend.cmd_stall = 0;
      repeat (20 + $urandom % 40) @(posedge vif.clk);
    end
    if (!posted) model.fail("the command port never offered a tag that was sent before");
  endtask

  // Requests for the free tags sent least and most recently, count of each
  task stray_recent(int unsigned count);
    int unsigned free_tags[$];
    int unsigned picked[$];
    foreach (backend.last_func[t]) if (!backend.tags.exists(t)) free_tags.push_back(t);
    free_tags.sort(t) with (backend.last_seq[t]);
    for (int i = 0; i < free_tags.size() && i < count; i++) picked.push_back(free_tags[i]);
    for (int i = free_tags.size() - 1; i >= 0 && i >= free_tags.size() - count; i--) begin
      if (!(free_tags[i] inside {picked})) picked.push_back(free_tags[i]);
    end
    foreach (picked[i]) post_stray(picked[i], i % 2, "a free tag after commands completed at dispatch");
  endtask

  hn_tb_cmd dispatch_free[$];

  task test_wait_stray();
    int          tag;
    int unsigned events_seen[int unsigned];
    hn_tb_cmd    probe;
    int unsigned running;
    perf_functions(4, 16, 16);
    fork
      room_watch();
      xfer_access_monitor();
    join_none

    // Every tag sent once, so a stray request has a function for the room rule
    model.step = "flush commands over the tag space";
    running = 4;
    foreach (perf_hosts[f]) begin
      automatic hn_tb_host h = perf_hosts[f];
      fork
        begin
          flush_stream(h, cfg.num_tags / 4 + 16);
          running--;
        end
      join_none
    end
    while (running != 0) @(posedge vif.clk);

    // Requests for tags the back end does not hold, in mid-traffic
    fork
      load(perf_hosts[1], 1, 12, 8);
      load(perf_hosts[2], 1, 12, 8);
      load(perf_hosts[3], 1, 12, 8);
    join_none
    repeat (1500) @(posedge vif.clk);
    for (int n = 0; n < 4; n++) begin
      tag = free_tag();
      if (tag < 0) model.fatal("no free tag that was sent before");
      post_stray(tag, n % 2, "a free tag");
      repeat (100 + $urandom % 200) @(posedge vif.clk);
    end
    stray_on_offered(0);
    stray_on_offered(1);
    repeat (1000) @(posedge vif.clk);

    // Tags taken last by commands that complete at dispatch, PSDT 11b, on function 3. Their
    // tags are not seen at the ports, so both the least and the most recently sent free tags
    // are named, which covers a free list taken from either end.
    model.step = "commands of function 3 that complete at dispatch";
    halt_load(3);
    for (int n = 0; n < 32; n++) begin
      hn_tb_cmd cmd;
      cmd = perf_hosts[3].io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
      cmd.sqe_dw[0][15:14] = 2'b11;
      perf_hosts[3].submit(cmd);
      dispatch_free.push_back(cmd);
    end
    foreach (dispatch_free[i]) perf_hosts[3].wait_done(dispatch_free[i]);
    stray_recent(24);

    halt_load(1);
    halt_load(2);
    drain();

    // With the block idle, a request for a free tag makes no host request
    for (int dir = 0; dir < 2; dir++) begin
      tag = free_tag();
      xfer_accesses = 0;
      xfer_watch    = 1;
      post_stray(tag, dir, "a free tag, the block idle");
      repeat (200) @(posedge vif.clk);
      xfer_watch = 0;
      if (xfer_accesses != 0)
        model.fail($sformatf("request for free tag %0d with the block idle made %0d cycles of host master requests",
                             tag, xfer_accesses));
    end

    // Counts are exact again: each bit falls at exactly ROOM_FUNC parked requests
    model.step = "room bits after the stray requests";
    room_check_quiet("after the stray requests");
    for (int unsigned f = 0; f < 4; f++) begin
      model.step = $sformatf("room bit of function %0d after the stray requests", f);
      room_clear_marks();
      room_stuck[f] = 1;
      room_exact    = 1;
      axi.park_reads(f, READ_LIST);
      probe = sgl_cmd(perf_hosts[f], 1, 8'h02, RoomBytes, FORM_SGL_SEGMENT);
      perf_hosts[f].submit(probe);
      room_wait_fall(f, "behind a parked descriptor read after the stray requests");
      if (room_fall.exists(f) && room_fall_open[f] != hn_pkg::ROOM_FUNC) begin
        model.fail($sformatf("room bit of function %0d fell with %0d of its requests open after the stray requests, expected %0d",
                             f, room_fall_open[f], hn_pkg::ROOM_FUNC));
      end
      repeat (50) @(posedge vif.clk);
      room_exact = 0;
      room_stuck.delete();
      axi.unpark_reads(f, READ_LIST);
      perf_hosts[f].wait_done(probe, RoomWaitLimit);
      room_check_quiet($sformatf("after the probe of function %0d", f));
    end

    // A firmware event names each tag
    model.step = "events of the stray requests";
    foreach (stray_tags[i]) begin
      int unsigned waited;
      int unsigned count;
      waited = 0;
      do begin
        count = 0;
        foreach (fw.events[e])
          if (fw.events[e].code == hn_pkg::EVT_STRAY_CPL && fw.events[e].info[15]
              && fw.events[e].info[9:0] == stray_tags[i])
            count++;
        if (count > (events_seen.exists(stray_tags[i]) ? events_seen[stray_tags[i]] : 0)) break;
        @(posedge vif.clk);
        waited++;
      end while (waited < DefectStrayEvent);
      if (count <= (events_seen.exists(stray_tags[i]) ? events_seen[stray_tags[i]] : 0))
        model.fail($sformatf("no EVT_STRAY_CPL names tag %0d of a request the back end did not hold",
                             stray_tags[i]));
      events_seen[stray_tags[i]] = (events_seen.exists(stray_tags[i]) ? events_seen[stray_tags[i]] : 0) + 1;
    end
    foreach (perf_hosts[f]) traffic(perf_hosts[f], 1, 10, 4, 4);
  endtask
