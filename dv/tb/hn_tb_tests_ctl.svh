// ============================================================================
// hn_tb_tests_ctl.svh : CC writes, master readies and firmware transfers
// ============================================================================

  task run_ctl_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_cc_clear_after_offline": test_cc_clear_after_offline();
      "top_cc_write_in_reset":      test_cc_write_in_reset();
      "top_master_ready_reset":     test_master_ready_reset();
      "top_fw_xfer_free_tag":       test_fw_xfer_free_tag();
      default:                      found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================

  localparam int unsigned CcBLimit = 64;
  localparam int unsigned CcHeldFor = 3000;

  // Waits for the B response of every posted host slave write
  task wait_b(string what, int unsigned limit = CcBLimit);
    longint start;
    start = model.cycle;
    while (mmio.writes_open != 0 && model.cycle - start < limit) @(posedge vif.clk);
    if (mmio.writes_open != 0) begin
      model.fail($sformatf("%s: no B response within %0d cycles", what, limit));
    end
  endtask

  // Like wait_event, with a limit that covers a reset held by the host
  task wait_event_long(int unsigned code, int unsigned func, int seen, int unsigned limit);
    longint start;
    start = model.cycle;
    while (fw.count_events(code, func) <= seen && model.cycle - start < limit) begin
      @(posedge vif.clk);
    end
    if (fw.count_events(code, func) <= seen) begin
      model.fail($sformatf("no firmware event %0d for function %0d in %0d cycles", code, func,
                           limit));
    end
  endtask

  function longint event_cycle(int unsigned code, int unsigned func);
    event_cycle = -1;
    foreach (fw.events[i]) begin
      if (fw.events[i].code == code && fw.events[i].func == func) event_cycle = fw.events[i].cycle;
    end
  endfunction

  // A write of one function's data read held by the host, so that its reset waits
  task hold_data_read(hn_tb_host h, int unsigned sqid, output hn_tb_cmd victim);
    longint start;
    axi.hold_read(h.func, READ_DATA, CcHeldFor, model.cycle);
    victim = h.io_cmd(sqid, 8'h01, 4096, PRP_SINGLE, 0);
    h.submit(victim);
    start = model.cycle;
    while (axi.held_txn == null && model.cycle - start < 5000) @(posedge vif.clk);
    if (axi.held_txn == null) model.fatal("the data read to hold was never issued");
  endtask

  // ==========================================================================
  // CC.EN 1 to 0 after a secondary offline
  // ==========================================================================

  task test_cc_clear_after_offline();
    hn_tb_host          pf;
    hn_tb_host          vf;
    bit          [63:0] cc;
    bit          [31:0] csts;
    int                 seen_disable;
    int                 seen_done;
    fw.assign_vf(1, 4, 4);
    pf = host_of(0);
    vf = host_of(1);
    pf.enable();
    vf.enable();
    vf.create_cq(1, 32, 1, 1);
    vf.create_sq(1, 32, 1);
    traffic(vf, 1, 20, 8, 4);

    // Offline ends with CC.EN still 1
    model.step = "secondary offline";
    seen_done = fw.count_events(hn_pkg::EVT_RESET_DONE, 1);
    vf.alive = 0;
    fork
      fence_at_go(1);
    join_none
    virt(pf, 7, 0, 1, 0, 0, 0);
    wait_event(hn_pkg::EVT_RESET_DONE, 1, seen_done);
    forget_function(1);
    mmio.read(1, 0, hn_regs_pkg::REG_CC, cc);
    if (!cc[hn_regs_pkg::CC_EN_BIT]) model.fail("CC.EN of VF 1 reads 0 after the offline");

    // Online, then the host clears CC.EN
    model.step = "CC.EN 1 to 0 after offline and online";
    virt(pf, 9, 0, 1, 0, 0, 0);
    seen_disable = fw.count_events(hn_pkg::EVT_CC_DISABLE, 1);
    seen_done = fw.count_events(hn_pkg::EVT_RESET_DONE, 1);
    mmio.write(1, 0, hn_regs_pkg::REG_CC, cc[31:0] & ~(32'h1 << hn_regs_pkg::CC_EN_BIT));
    expect_reset_events(1, hn_pkg::EVT_CC_DISABLE, seen_disable, seen_done,
                        hn_regs_pkg::RESET_KIND_CC);
    if (event_cycle(hn_pkg::EVT_CC_DISABLE, 1) > event_cycle(hn_pkg::EVT_RESET_DONE, 1)) begin
      model.fail("EVT_RESET_DONE of VF 1 came before its EVT_CC_DISABLE");
    end
    read_csts(1, csts);
    if (csts[3:0] != 0) model.fail($sformatf("CSTS of VF 1 reads %h after the reset", csts));

    // The same after a failed enable
    model.step = "CC.EN 1 to 0 after a failed enable";
    mmio.write(1, 0, hn_regs_pkg::REG_CC,
               (32'h1 << hn_regs_pkg::CC_EN_BIT) | (32'h1 << hn_regs_pkg::CC_CSS_LSB));
    repeat (200) @(posedge vif.clk);
    read_csts(1, csts);
    if (!csts[hn_regs_pkg::CSTS_CFS_BIT]) model.fail("an enable with CC.CSS 1 left CSTS.CFS 0");
    seen_disable = fw.count_events(hn_pkg::EVT_CC_DISABLE, 1);
    seen_done = fw.count_events(hn_pkg::EVT_RESET_DONE, 1);
    mmio.write(1, 0, hn_regs_pkg::REG_CC, 0);
    expect_reset_events(1, hn_pkg::EVT_CC_DISABLE, seen_disable, seen_done,
                        hn_regs_pkg::RESET_KIND_CC);

    // The function runs again
    model.step = "enable after the resets";
    vf = host_of(1);
    vf.enable();
    vf.create_cq(1, 32, 1, 1);
    vf.create_sq(1, 32, 1);
    traffic(vf, 1, 20, 8, 4);
  endtask

  // ==========================================================================
  // CC writes during a controller reset
  // ==========================================================================

  task test_cc_write_in_reset();
    hn_tb_host          pf;
    hn_tb_host          f;
    hn_tb_host          g;
    hn_tb_cmd           victim;
    hn_tb_cmd           probe;
    bit          [63:0] cc;
    bit          [63:0] value;
    bit          [31:0] csts;
    int unsigned        cycles;
    int                 seen_disable;
    int                 seen_done;
    int                 seen_enable;
    int                 seen_shn;
    longint             start;
    fw.assign_vf(1, 4, 4);
    fw.assign_vf(2, 4, 4);
    pf = host_of(0);
    pf.enable();
    f = host_of(1);
    f.enable();
    f.create_cq(1, 32, 1, 1);
    f.create_sq(1, 32, 1);
    g = host_of(2);
    g.enable();
    g.create_cq(1, 32, 1, 1);
    g.create_sq(1, 32, 1);

    // CC.EN 1 to 0 with a data read of VF 1 held, then an enable 100 cycles later
    model.step = "enable written during a controller reset";
    hold_data_read(f, 1, victim);
    f.reg_rd(hn_regs_pkg::REG_CC, cc);
    seen_disable = fw.count_events(hn_pkg::EVT_CC_DISABLE, 1);
    seen_done = fw.count_events(hn_pkg::EVT_RESET_DONE, 1);
    seen_enable = fw.count_events(hn_pkg::EVT_CC_ENABLE, 1);
    f.alive = 0;
    model.fence(1);
    mmio.write(1, 0, hn_regs_pkg::REG_CC, cc[31:0] & ~(32'h1 << hn_regs_pkg::CC_EN_BIT));
    wait_b("CC.EN 1 to 0");
    repeat (100) @(posedge vif.clk);
    mmio.write(1, 0, hn_regs_pkg::REG_CC, cc[31:0]);
    wait_b("CC.EN 0 to 1 during the reset");

    // Other functions run on
    model.step = "other functions during the reset";
    start = model.cycle;
    mmio.read(2, 0, hn_regs_pkg::REG_CSTS, value);
    if (model.cycle - start > CcBLimit) begin
      model.fail($sformatf("a CSTS read of VF 2 took %0d cycles", model.cycle - start));
    end
    probe = g.io_cmd(1, 8'h02, 512, PRP_SINGLE, 0);
    start = model.cycle;
    g.submit(probe);
    while (!probe.completed && model.cycle - start < 1000) @(posedge vif.clk);
    if (!probe.completed) model.fail("a command of VF 2 waited for the reset of VF 1");
    if (axi.held_back >= 0) model.fail("the held read returned before the checks ended");

    // The enable takes effect after the reset, with its own event
    model.step = "deferred enable";
    wait_event_long(hn_pkg::EVT_RESET_DONE, 1, seen_done, 4 * CcHeldFor);
    wait_event_long(hn_pkg::EVT_CC_ENABLE, 1, seen_enable, 2000);
    if (fw.count_events(hn_pkg::EVT_CC_DISABLE, 1) != seen_disable + 1) begin
      model.fail("the controller reset of VF 1 posted no single EVT_CC_DISABLE");
    end
    if (last_info(hn_pkg::EVT_RESET_DONE, 1) != int'(hn_regs_pkg::RESET_KIND_CC)) begin
      model.fail("EVT_RESET_DONE of VF 1 does not give the controller reset kind");
    end
    if (event_cycle(hn_pkg::EVT_CC_ENABLE, 1) < event_cycle(hn_pkg::EVT_RESET_DONE, 1)) begin
      model.fail("VF 1 became ready before its reset ended");
    end
    read_csts(1, csts);
    if (!csts[hn_regs_pkg::CSTS_RDY_BIT]) model.fail("the enable written during the reset was lost");
    forget_function(1);

    // A clean reset and enable, and traffic on both
    model.step = "VF 1 enabled again";
    f = host_of(1);
    ctrl_reset(f, cycles);
    forget_function(1);
    f = host_of(1);
    f.enable();
    f.create_cq(1, 32, 1, 1);
    f.create_sq(1, 32, 1);
    fork
      traffic(f, 1, 20, 8, 4);
      traffic(g, 1, 20, 8, 4);
    join

    // The last write wins: EN 1 then 0 during the reset leaves the function disabled
    model.step = "last CC write during a reset wins";
    hold_data_read(f, 1, victim);
    f.reg_rd(hn_regs_pkg::REG_CC, cc);
    seen_disable = fw.count_events(hn_pkg::EVT_CC_DISABLE, 1);
    seen_done = fw.count_events(hn_pkg::EVT_RESET_DONE, 1);
    seen_enable = fw.count_events(hn_pkg::EVT_CC_ENABLE, 1);
    f.alive = 0;
    model.fence(1);
    mmio.write(1, 0, hn_regs_pkg::REG_CC, cc[31:0] & ~(32'h1 << hn_regs_pkg::CC_EN_BIT));
    wait_b("CC.EN 1 to 0");
    repeat (100) @(posedge vif.clk);
    mmio.write(1, 0, hn_regs_pkg::REG_CC, cc[31:0]);
    wait_b("CC.EN 0 to 1 during the reset");
    repeat (50) @(posedge vif.clk);
    mmio.write(1, 0, hn_regs_pkg::REG_CC, cc[31:0] & ~(32'h1 << hn_regs_pkg::CC_EN_BIT));
    wait_b("CC.EN 1 to 0 during the reset");
    wait_event_long(hn_pkg::EVT_RESET_DONE, 1, seen_done, 4 * CcHeldFor);
    repeat (500) @(posedge vif.clk);
    if (fw.count_events(hn_pkg::EVT_CC_ENABLE, 1) != seen_enable) begin
      model.fail("an enable overwritten during the reset was applied");
    end
    if (fw.count_events(hn_pkg::EVT_CC_DISABLE, 1) != seen_disable + 1) begin
      model.fail("a disable written during the reset started a second reset");
    end
    read_csts(1, csts);
    if (csts[hn_regs_pkg::CSTS_RDY_BIT]) model.fail("VF 1 is ready after its last write cleared EN");
    forget_function(1);

    // A shutdown written during the reset runs once it ends
    model.step = "shutdown written during a reset";
    f = host_of(1);
    f.enable();
    f.create_cq(1, 32, 1, 1);
    f.create_sq(1, 32, 1);
    hold_data_read(f, 1, victim);
    f.reg_rd(hn_regs_pkg::REG_CC, cc);
    seen_done = fw.count_events(hn_pkg::EVT_RESET_DONE, 1);
    seen_shn = fw.count_events(hn_pkg::EVT_SHUTDOWN, 1);
    f.alive = 0;
    model.fence(1);
    cc[31:0] = cc[31:0] & ~(32'h1 << hn_regs_pkg::CC_EN_BIT);
    mmio.write(1, 0, hn_regs_pkg::REG_CC, cc[31:0]);
    wait_b("CC.EN 1 to 0");
    repeat (100) @(posedge vif.clk);
    mmio.write(1, 0, hn_regs_pkg::REG_CC, cc[31:0] | (32'h1 << hn_regs_pkg::CC_SHN_LSB));
    wait_b("CC.SHN 01b during the reset");
    if (fw.count_events(hn_pkg::EVT_SHUTDOWN, 1) != seen_shn) begin
      model.fail("the shutdown written during the reset ran before the reset ended");
    end
    wait_event_long(hn_pkg::EVT_RESET_DONE, 1, seen_done, 4 * CcHeldFor);
    wait_event_long(hn_pkg::EVT_SHUTDOWN, 1, seen_shn, 2000);
    repeat (200) @(posedge vif.clk);
    read_csts(1, csts);
    if (csts[3:2] != 2'b10 || csts[hn_regs_pkg::CSTS_RDY_BIT]) begin
      model.fail($sformatf("CSTS of VF 1 reads %h after the deferred shutdown", csts));
    end
    forget_function(1);

    // An FLR drops an enable written during the reset
    model.step = "FLR after an enable written during a reset";
    f = host_of(1);
    f.enable();
    f.create_cq(1, 32, 1, 1);
    f.create_sq(1, 32, 1);
    hold_data_read(f, 1, victim);
    f.reg_rd(hn_regs_pkg::REG_CC, cc);
    seen_enable = fw.count_events(hn_pkg::EVT_CC_ENABLE, 1);
    f.alive = 0;
    model.fence(1);
    mmio.write(1, 0, hn_regs_pkg::REG_CC, cc[31:0] & ~(32'h1 << hn_regs_pkg::CC_EN_BIT));
    wait_b("CC.EN 1 to 0");
    repeat (100) @(posedge vif.clk);
    mmio.write(1, 0, hn_regs_pkg::REG_CC, cc[31:0]);
    wait_b("CC.EN 0 to 1 during the reset");
    flr(1, cycles);
    repeat (500) @(posedge vif.clk);
    if (fw.count_events(hn_pkg::EVT_CC_ENABLE, 1) != seen_enable) begin
      model.fail("an enable written before the FLR was applied after it");
    end
    mmio.read(1, 0, hn_regs_pkg::REG_CC, value);
    if (value[31:0] != 0) model.fail($sformatf("CC of VF 1 reads %h after the FLR", value[31:0]));
    read_csts(1, csts);
    if (csts[3:0] != 0) model.fail($sformatf("CSTS of VF 1 reads %h after the FLR", csts));
    forget_function(1);
    traffic(g, 1, 20, 8, 4);
  endtask

  // ==========================================================================
  // Host master readies in block reset
  // ==========================================================================

  int unsigned ready_checks;

  // RREADY and BREADY must be low in every cycle of reset and in the first after it
  task watch_master_readies();
    bit low_before;
    low_before = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n || low_before) begin
        ready_checks++;
        if (vif.m_rready !== 1'b0 || vif.m_bready !== 1'b0) begin
          model.fail($sformatf("host master RREADY %b BREADY %b %s", vif.m_rready, vif.m_bready,
                               vif.rst_n ? "in the first cycle after reset" : "in reset"));
        end
      end
      low_before = !vif.rst_n;
    end
  endtask

  task test_master_ready_reset();
    ready_checks = 0;
    fork
      watch_master_readies();
    join_none
    test_reset_traffic();
    if (ready_checks < 5) model.fail($sformatf("only %0d reset cycles were checked", ready_checks));
  endtask

  // ==========================================================================
  // Firmware transfers for tags without a live command
  // ==========================================================================

  int unsigned xfer_host_accesses;
  int unsigned xfer_buf_accesses;

  task watch_xfer_accesses();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) continue;
      if ((vif.m_arvalid && vif.m_arready) || (vif.m_awvalid && vif.m_awready)) begin
        xfer_host_accesses++;
      end
      if ((vif.be_buf_rd_valid && vif.be_buf_rd_ready) ||
          (vif.be_buf_wr_valid && vif.be_buf_wr_ready)) begin
        xfer_buf_accesses++;
      end
    end
  endtask

  // One 16-byte transfer of buffer handle 9 at offset 0
  task fw_xfer_try(int unsigned tag, int unsigned gen, bit from_host, output bit [31:0] status);
    int unsigned polls;
    fw.seq.get();
    fw.wr(hn_regs_pkg::FW_XFER_TAG,
          (32'(from_host) << hn_regs_pkg::XFER_DIR_BIT) | (32'(gen) << hn_regs_pkg::GEN_LSB) | tag);
    fw.wr(hn_regs_pkg::FW_XFER_HANDLE, 9);
    fw.wr(hn_regs_pkg::FW_XFER_OFFSET, 0);
    fw.wr(hn_regs_pkg::FW_XFER_LEN, 4);
    fw.wr(hn_regs_pkg::FW_XFER_TOTAL, 16);
    fw.wr(hn_regs_pkg::FW_XFER_GO, 32'h1);
    polls = 0;
    do begin
      fw.rd(hn_regs_pkg::FW_XFER_STATUS, status);
      polls++;
    end while (!(status[hn_regs_pkg::XFER_DONE_BIT] || status[hn_regs_pkg::XFER_REFUSED_BIT]) &&
               polls < 400);
    fw.wr(hn_regs_pkg::FW_IRQ_STATUS, 32'h1 << hn_regs_pkg::IRQ_XFER_BIT);
    fw.seq.put();
  endtask

  function bit tag_held_by_fw(int unsigned tag);
    tag_held_by_fw = 0;
    foreach (fw.held_aer[i]) if (fw.held_aer[i].tag == tag) tag_held_by_fw = 1;
    foreach (fw.held_cmds[i]) if (fw.held_cmds[i].tag == tag) tag_held_by_fw = 1;
  endfunction

  // Every generation of a set of tags with no command must be refused
  task sweep_free_tags(string when);
    int unsigned tags[$];
    bit   [31:0] status;
    int unsigned accepted;
    int unsigned tried;
    model.step = $sformatf("firmware transfers on free tags %s", when);
    tags = '{0, 1, 2, 3, 4, 5, 6, 7, 40, cfg.num_tags - 1};
    accepted = 0;
    tried = 0;
    xfer_host_accesses = 0;
    xfer_buf_accesses = 0;
    foreach (tags[i]) begin
      if (tag_held_by_fw(tags[i])) continue;
      for (int unsigned gen = 0; gen < 16; gen++) begin
        fw_xfer_try(tags[i], gen, (gen + i) % 2, status);
        tried++;
        if (!status[hn_regs_pkg::XFER_REFUSED_BIT]) begin
          accepted++;
          if (accepted <= 4)
            model.fail($sformatf("%s: transfer for free tag %0d generation %0d not refused (status %h)",
                                 when, tags[i], gen, status));
        end
      end
    end
    repeat (200) @(posedge vif.clk);
    $display("[%0d] %s: %0d transfers on free tags, %0d accepted, %0d host and %0d buffer accesses",
             model.cycle, when, tried, accepted, xfer_host_accesses, xfer_buf_accesses);
    if (tried < 100) model.fail($sformatf("%s: only %0d transfers tried", when, tried));
    if (xfer_host_accesses != 0 || xfer_buf_accesses != 0) begin
      model.fail($sformatf("%s: refused transfers made %0d host and %0d buffer accesses", when,
                           xfer_host_accesses, xfer_buf_accesses));
    end
  endtask

  task test_fw_xfer_free_tag();
    hn_tb_host h;
    hn_tb_cmd  cmd;
    fork
      watch_xfer_accesses();
    join_none

    // From power-up, before any command
    sweep_free_tags("after power-up");

    // After I/O commands have freed their tags
    h = host_of(0);
    h.enable();
    h.create_cq(1, 32, 1, 1);
    h.create_sq(1, 32, 1);
    traffic(h, 1, 40, 8, 4);
    repeat (2000) @(posedge vif.clk);
    sweep_free_tags("after 40 commands");

    // After a block reset, whose context rows keep their generations
    model.step = "block reset";
    h.alive = 0;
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
    sweep_free_tags("after block reset");

    // Transfers of live admin commands still run
    model.step = "admin commands with data after the sweeps";
    h = host_of(0);
    h.enable();
    h.identify(1, cmd);
    h.create_cq(1, 32, 1, 1);
    h.create_sq(1, 32, 1);
    traffic(h, 1, 20, 8, 4);
  endtask
