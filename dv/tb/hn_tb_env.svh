// ============================================================================
// hn_tb_env.svh : testbench environment, watchdog and tests
// ============================================================================

class hn_tb_env;

  virtual hn_tb_if vif;
  hn_tb_cfg        cfg;
  hn_tb_mem        mem;
  hn_tb_model      model;
  hn_tb_axi_host   axi;
  hn_tb_mmio       mmio;
  hn_tb_msix_sink  msix;
  hn_tb_backend    backend;
  hn_tb_fw         fw;
  hn_tb_host       host[int unsigned];

  function new(virtual hn_tb_if vif, int unsigned num_func, int unsigned vq_flex,
               int unsigned vi_flex, int unsigned num_tags);
    this.vif     = vif;
    cfg          = new();
    cfg.num_func = num_func;
    cfg.vq_flex  = vq_flex;
    cfg.vi_flex  = vi_flex;
    cfg.num_tags = num_tags;
    cfg.read_plusargs();
    mem     = new();
    model   = new(vif, cfg, mem);
    axi     = new(vif, cfg, mem, model);
    mmio    = new(vif, model);
    msix    = new(vif, cfg, model);
    backend = new(vif, cfg, model);
    fw      = new(vif, cfg, model, backend);
  endfunction

  function hn_tb_host host_of(int unsigned func);
    if (!host.exists(func)) host[func] = new(vif, cfg, mem, model, mmio, func);
    return host[func];
  endfunction

  // ==========================================================================
  // Reset and processes
  // ==========================================================================

  // The host slave is taken first, so that an access in progress ends before the reset
  task block_reset(int unsigned cycles = 8, bit early_read = 0);
    mmio.lock.get();
    drive_reset(cycles, early_read);
    mmio.lock.put();
  endtask

  task drive_reset(int unsigned cycles, bit early_read);
    int unsigned waited;
    vif.rst_n <= 1'b0;
    axi.reset();
    mmio.reset();
    msix.reset();
    backend.reset();
    fw.reset();
    vif.cfg_msix_enable <= '0;
    vif.cfg_msix_fmask  <= '0;
    vif.flr             <= '0;
    repeat (cycles) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    if (!early_read) return;

    // CSTS read presented in the first cycle out of reset
    vif.s_arvalid <= 1'b1;
    vif.s_arid    <= 8'h77;
    vif.s_araddr  <= hn_regs_pkg::REG_CSTS;
    vif.s_arlen   <= 8'd0;
    vif.s_arsize  <= 3'd2;
    vif.s_aruser  <= '0;
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (!vif.s_arready && waited < 10000);
    vif.s_arvalid <= 1'b0;
    if (!vif.s_arready) begin
      model.fail("a read presented in the first cycle after block reset is never accepted");
      return;
    end
    if (waited > 8192)
      model.fail($sformatf("host slave takes %0d cycles to leave initialization", waited));
    while (!vif.s_rvalid && waited < 20000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (!vif.s_rvalid) model.fail("the first read after block reset gets no data");
    else if (vif.s_rid != 8'h77 || vif.s_rdata[8*(hn_regs_pkg::REG_CSTS%32)] != 1'b0) begin
      model.fail($sformatf(
                 "first read after block reset: ID %h, CSTS %h",
                 vif.s_rid,
                 vif.s_rdata[8*(hn_regs_pkg::REG_CSTS%32)+:32]
                 ));
    end
    @(posedge vif.clk);
  endtask

  task count_cycles();
    forever begin
      @(posedge vif.clk);
      model.cycle++;
    end
  endtask

  // Fails the test on a stall or when the cycle budget runs out
  task watchdog();
    longint unsigned last_count;
    longint          last_cycle;
    forever begin
      @(posedge vif.clk);
      if (model.progress_count != last_count) begin
        last_count = model.progress_count;
        last_cycle = model.cycle;
      end
      if (model.cycle - last_cycle > cfg.idle_limit) begin
        $display("%s", backend.describe());
        $display("host memory: %0d reads and %0d writes outstanding", axi.rd_outstanding,
                 axi.wr_outstanding);
        $fatal(1, "[%0d] watchdog: no progress for %0d cycles (%0d commands open, step: %s)",
               model.cycle, cfg.idle_limit, model.open_count(), model.step);
      end
      if (model.cycle > cfg.max_cycles) begin
        $fatal(1, "[%0d] watchdog: cycle limit %0d reached (%0d commands open, step: %s)",
               model.cycle, cfg.max_cycles, model.open_count(), model.step);
      end
    end
  endtask

  // Waits for every command to complete and every model to go quiet
  task drain(int unsigned limit = 200000);
    int unsigned waited;
    waited = 0;
    while ((model.open_count() != 0 || axi.busy() || !backend.idle() || !mmio.idle()) &&
           waited < limit) begin
      @(posedge vif.clk);
      waited++;
    end
    repeat (200) @(posedge vif.clk);
  endtask

  task end_of_test();
    drain();
    if (axi.busy()) model.fail("host memory still has DMA outstanding at the end of the test");
    if (!backend.idle()) model.fail("back end still has work open at the end of the test");
    model.final_check();
    $display(
        "[%0d] %s figures: %0d completions, %0d bytes to host, %0d bytes from host, %0d chunks, %0d MSI-X messages, %0d admin commands in firmware",
        model.cycle, cfg.test_name, model.completions, model.read_bytes, model.write_bytes,
        backend.chunks, msix.messages, fw.admin_handled);
    if (backend.room_put_back != 0 || backend.room_parks != 0)
      $display("[%0d] %s back end: %0d requests put back and %0d parked while their room bit was low",
               model.cycle, cfg.test_name, backend.room_put_back, backend.room_parks);
    // Assertion failures also fail the run through the exit code
    if (model.errors == 0) $display("scoreboard clean: %s", cfg.test_name);
    else $fatal(1, "scoreboard failed: %s with %0d errors", cfg.test_name, model.errors);
  endtask

  task run_test();
    vif.rst_n <= 1'b0;
    fork
      count_cycles();
      watchdog();
      axi.run();
      mmio.run();
      msix.run();
      backend.run();
    join_none
    block_reset();
    model.step = "firmware init";
    fw.use_irq = !cfg.fw_poll;
    fw.init();
    fork
      fw.run();
    join_none
    case (cfg.test_name)
      "top_smoke":         test_smoke();
      "top_pf_vf1":        test_pf_vf1();
      "top_admin":         test_admin();
      "top_invalid_db":    test_invalid_db();
      "top_reset_traffic": test_reset_traffic();
      "top_dma_error":     test_dma_error();
      "top_flr_traffic":   test_flr_traffic();
      "top_msix_mask":     test_msix_mask();
      "top_wake":          test_wake();
      "top_r1_sq_head":    test_r1_sq_head();
      "top_r2_doorbells":  test_r2_doorbells();
      "top_r3_shared_cq":  test_r3_shared_cq();
      "top_r4_refuse":     test_r4_refuse();
      "top_r5_db_storm":   test_r5_db_storm();
      "top_r9_offsets":    test_r9_offsets();
      default: begin
        bit found;
        found = 1'b0;
        run_perf_test(cfg.test_name, found);
        if (!found) run_cap_test(cfg.test_name, found);
        if (!found) run_reset_test(cfg.test_name, found);
        if (!found) run_more_test(cfg.test_name, found);
        if (!found) run_arb_test(cfg.test_name, found);
        if (!found) run_misc_test(cfg.test_name, found);
        if (!found) run_cov_test(cfg.test_name, found);
        if (!found) run_life_test(cfg.test_name, found);
        if (!found) run_trk_test(cfg.test_name, found);
        if (!found) run_wake_test(cfg.test_name, found);
        if (!found) run_iso_test(cfg.test_name, found);
        if (!found) run_cov2_test(cfg.test_name, found);
        if (!found) run_review_test(cfg.test_name, found);
        if (!found) run_cov3_test(cfg.test_name, found);
        if (!found) run_mix_test(cfg.test_name, found);
        if (!found) run_sgl_test(cfg.test_name, found);
        if (!found) run_sgl_perf_test(cfg.test_name, found);
        if (!found) run_defect_test(cfg.test_name, found);
        if (!found) run_ctl_test(cfg.test_name, found);
        if (!found) run_chain_test(cfg.test_name, found);
        if (!found) run_refuse_test(cfg.test_name, found);
        if (!found) run_flr_turns_test(cfg.test_name, found);
        if (!found) run_vi_turns_test(cfg.test_name, found);
        if (!found) run_move_test(cfg.test_name, found);
`ifdef HN_TB_REGS
        if (!found) run_regs_test(cfg.test_name, found);
`endif
        if (!found) model.fail($sformatf("unknown test %s", cfg.test_name));
      end
    endcase
    end_of_test();
  endtask

  // ==========================================================================
  // Traffic
  // ==========================================================================

  // Random reads and writes on one SQ, at most depth outstanding
  task traffic(hn_tb_host h, int unsigned sqid, int unsigned count, int unsigned depth,
               int unsigned max_blocks = 16);
    hn_tb_cmd    open_q[$];
    hn_tb_cmd    cmd;
    int unsigned bytes;
    int unsigned offset;
    bit [7:0]    opcode;
    prp_form_e   form;
    model.step = $sformatf("traffic on function %0d SQ %0d", h.func, sqid);
    for (int unsigned n = 0; n < count; n++) begin
      while (open_q.size() >= depth) begin
        @(posedge vif.clk);
        foreach (open_q[i]) begin
          if (open_q[i].completed) begin
            h.release_cmd(open_q[i]);
            open_q.delete(i);
            break;
          end
        end
      end
      bytes  = 512 * (1 + ($urandom % max_blocks));
      offset = 4 * ($urandom % 1024);
      if (($urandom % 3) == 0) offset = 0;
      form = hn_tb_host::fit_form(bytes, offset, prp_form_e'($urandom % 4));
      case ($urandom % 8)
        0: opcode = 8'h00;
        1, 2, 3: opcode = 8'h01;
        default: opcode = 8'h02;
      endcase
      cmd = h.io_cmd(sqid, opcode, bytes, form, offset);
      h.submit(cmd);
      open_q.push_back(cmd);
    end
    foreach (open_q[i]) h.wait_done(open_q[i]);
  endtask

  task io_one(hn_tb_host h, int unsigned sqid, bit [7:0] opcode, int unsigned bytes,
              int unsigned offset);
    hn_tb_cmd cmd;
    model.step = $sformatf(
        "function %0d SQ %0d opcode %h of %0d bytes at offset %0d",
        h.func,
        sqid,
        opcode,
        bytes,
        offset
    );
    cmd = h.io_cmd(sqid, opcode, bytes, hn_tb_host::fit_form(bytes, offset, PRP_LIST), offset);
    h.submit(cmd);
    h.wait_done(cmd);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task test_smoke();
    hn_tb_host h;
    hn_tb_cmd  cmd;
    h = host_of(0);
    h.enable();
    h.identify(1, cmd);
    h.create_cq(1, 64, 1, 1);
    h.create_sq(1, 64, 1);
    io_one(h, 1, 8'h02, 4096, 0);
    io_one(h, 1, 8'h01, 4096, 0);
  endtask

  task test_pf_vf1();
    hn_tb_host pf;
    hn_tb_host vf;
    hn_tb_cmd  cmd;
    fw.assign_vf(1, 4, 4);
    pf = host_of(0);
    vf = host_of(1);
    fork
      begin
        pf.enable();
        pf.create_cq(1, 32, 1, 1);
        pf.create_sq(1, 32, 1);
      end
      begin
        vf.enable();
        vf.identify(1, cmd);
        vf.create_cq(1, 16, 1, 1);
        vf.create_sq(1, 16, 1);
        vf.create_cq(2, 64, 2, 1);
        vf.create_sq(2, 64, 2);
        vf.create_sq(3, 8, 2);
      end
    join
    // Every PRP form at a dword offset, then random traffic on all queues
    for (int form = 0; form < 4; form++) begin
      io_one(pf, 1, 8'h02, (form + 1) * 4096 + 512, 4 * (1 + $urandom % 1000));
      io_one(vf, 2, 8'h01, (form + 1) * 4096 + 1024, 4 * (1 + $urandom % 1000));
    end
    io_one(vf, 1, 8'h02, 64 * 512, 4092);
    fork
      traffic(pf, 1, 120, 24, 24);
      traffic(vf, 1, 60, 12, 8);
      traffic(vf, 2, 80, 32, 40);
      traffic(vf, 3, 40, 7, 4);
    join
    fw.check_pool(hn_pkg::RSC_VQ, cfg.vq_flex);
    fw.check_pool(hn_pkg::RSC_VI, cfg.vi_flex);
  endtask

  task test_admin();
    hn_tb_host                  h;
    hn_tb_cmd                   cmd;
    hn_pkg::rsc_reason_e        reason;
    bit                  [31:0] data;
    h = host_of(0);
    h.enable();
    h.identify(1, cmd);
    h.identify(0, cmd);

    // Number of Queues
    cmd = h.admin_cmd(8'h09);
    cmd.sqe_dw[10] = 8'h07;
    cmd.sqe_dw[11] = {16'd7, 16'd7};
    h.admin(cmd);
    if (cmd.cqe_dw0 != 32'h0) begin
      model.fail($sformatf(
                 "Set Features Number of Queues on the primary granted %h, it has one I/O queue",
                 cmd.cqe_dw0
                 ));
    end
    cmd = h.admin_cmd(8'h0a);
    cmd.sqe_dw[10] = 8'h07;
    h.admin(cmd);

    // Arbitration round trip
    cmd = h.admin_cmd(8'h09);
    cmd.sqe_dw[10] = 8'h01;
    cmd.sqe_dw[11] = 32'h0704_0302;
    h.admin(cmd);
    cmd = h.admin_cmd(8'h0a);
    cmd.sqe_dw[10] = 8'h01;
    h.admin(cmd);
    if (cmd.cqe_dw0 != 32'h0704_0302) begin
      model.fail($sformatf("Get Features Arbitration returns %h after setting 07040302", cmd.cqe_dw0
                 ));
    end

    // Interrupt Coalescing round trip
    cmd = h.admin_cmd(8'h09);
    cmd.sqe_dw[10] = 8'h08;
    cmd.sqe_dw[11] = 32'h0000_0a03;
    h.admin(cmd);
    cmd = h.admin_cmd(8'h0a);
    cmd.sqe_dw[10] = 8'h08;
    h.admin(cmd);
    if (cmd.cqe_dw0[15:0] != 16'h0a03) begin
      model.fail($sformatf(
                 "Get Features Interrupt Coalescing returns %h after setting 0a03", cmd.cqe_dw0));
    end
    cmd = h.admin_cmd(8'h09);
    cmd.sqe_dw[10] = 8'h08;
    h.admin(cmd);

    // Queue creation, refusals and deletion
    h.create_cq(1, 16, 1, 1);
    h.create_sq(1, 16, 1);
    io_one(h, 1, 8'h02, 2048, 64);
    h.create_sq(5, 16, 1, 0, 1, hn_pkg::SC_INVALID_QID);
    h.delete_sq(1);
    h.delete_cq(1);
    h.create_sq(1, 16, 1, 0, 1, hn_pkg::SC_CQ_INVALID);
    h.create_cq(1, 16, 1, 1);
    h.create_sq(1, 16, 1);
    io_one(h, 1, 8'h01, 2048, 0);

    // Virtualization Management: assign, refusals, online, offline
    virt(h, 8, 0, 2, 3, 0, 0);
    virt(h, 8, 1, 2, 2, 0, 0);
    virt(h, 8, 0, 3, 1, 0, 0);
    virt(h, 9, 0, 3, 0, 1, hn_pkg::SC_INVALID_SEC_STATE);
    virt(h, 8, 0, 4, hn_pkg::VF_MAX_VQ + 1, 1, hn_pkg::SC_INVALID_NUM_RSC);
    virt(h, 9, 0, 2, 0, 0, 0);
    virt(h, 8, 0, 2, 4, 1, hn_pkg::SC_INVALID_SEC_STATE);
    virt(h, 7, 0, 2, 0, 0, 0);
    virt(h, 8, 0, 2, 4, 0, 0);
    virt(h, 8, 0, cfg.num_func, 2, 1, hn_pkg::SC_INVALID_CTRL_ID);

    // The same refusals straight from the resource block
    fw.rsc_expect(hn_pkg::RSC_SET_COUNT, 0, hn_pkg::RSC_VQ, 2, hn_pkg::RSC_ERR_INVALID_CTRL);
    fw.rsc_expect(hn_pkg::RSC_SET_COUNT, 3, hn_pkg::RSC_VQ, cfg.vq_flex + 1,
                  hn_pkg::RSC_ERR_TOO_MANY);
    fw.rsc_expect(hn_pkg::RSC_ONLINE, 3, hn_pkg::RSC_VQ, 0, hn_pkg::RSC_ERR_TOO_FEW);
    fw.rsc(hn_pkg::RSC_QUERY_FUNC, 2, hn_pkg::RSC_VQ, 0, reason, data);
    if (data[9:0] != 4) model.fail($sformatf("VF 2 holds %0d VQ resources, expected 4", data[9:0]));
    fw.check_pool(hn_pkg::RSC_VQ, cfg.vq_flex);
    fw.check_pool(hn_pkg::RSC_VI, cfg.vi_flex);
  endtask

  task virt(hn_tb_host h, int unsigned act, int unsigned rt, int unsigned cntlid, int unsigned nr,
            bit [2:0] sct, bit [7:0] sc);
    hn_tb_cmd cmd;
    cmd            = h.admin_cmd(8'h1c);
    cmd.sqe_dw[10] = {16'(cntlid), 5'h0, 3'(rt), 4'h0, 4'(act)};
    cmd.sqe_dw[11] = nr;
    cmd.exp_sct    = sct;
    cmd.exp_sc     = sc;
    h.admin(cmd);
  endtask

  task test_invalid_db();
    hn_tb_host pf;
    hn_tb_host vf;
    hn_tb_cmd  aer;
    hn_tb_cmd  cmd;
    int        seen;
    fw.assign_vf(1, 4, 4);
    pf = host_of(0);
    vf = host_of(1);
    pf.enable();
    pf.create_cq(1, 16, 1, 1);
    pf.create_sq(1, 16, 1);
    vf.enable();
    vf.create_cq(1, 16, 1, 1);
    vf.create_sq(1, 16, 1);
    aer = pf.admin_cmd(8'h0c);
    aer.check_status = 0;
    pf.submit(aer);
    repeat (2000) @(posedge vif.clk);

    // Beyond the primary's queues
    seen = fw.count_events(hn_pkg::EVT_INVALID_DB_REG, 0);
    pf.reg_wr(pf.sq_db(5), 1);
    wait_event(hn_pkg::EVT_INVALID_DB_REG, 0, seen);
    pf.wait_done(aer);
    if (aer.cqe_dw0[23:16] != 8'h01 || aer.cqe_dw0[2:0] != 3'h0 || aer.cqe_dw0[15:8] != 8'h00) begin
      model.fail($sformatf(
                 "Asynchronous Event Request completed with %h, expected an invalid doorbell register event",
                 aer.cqe_dw0
                 ));
    end

    // A queue the secondary holds but has not created, SQ and CQ
    seen = fw.count_events(hn_pkg::EVT_INVALID_DB_REG, 1);
    vf.reg_wr(vf.sq_db(2), 3);
    wait_event(hn_pkg::EVT_INVALID_DB_REG, 1, seen);
    seen = fw.count_events(hn_pkg::EVT_INVALID_DB_REG, 1);
    vf.reg_wr(vf.cq_db(3), 1);
    wait_event(hn_pkg::EVT_INVALID_DB_REG, 1, seen);

    // Tail value at the queue size
    seen = fw.count_events(hn_pkg::EVT_INVALID_DB_VALUE, 0);
    pf.reg_wr(pf.sq_db(1), 16);
    wait_event(hn_pkg::EVT_INVALID_DB_VALUE, 0, seen);
    seen = fw.count_events(hn_pkg::EVT_INVALID_DB_VALUE, 1);
    vf.reg_wr(vf.cq_db(1), 200);
    wait_event(hn_pkg::EVT_INVALID_DB_VALUE, 1, seen);

    // The queues still work and nothing was fetched from the dropped writes
    io_one(pf, 1, 8'h02, 1024, 8);
    io_one(vf, 1, 8'h01, 1024, 0);
    traffic(pf, 1, 20, 6, 4);
    traffic(vf, 1, 20, 6, 4);
  endtask

  task wait_event(int unsigned code, int unsigned func, int seen);
    int unsigned waited;
    waited = 0;
    while (fw.count_events(
        code, func
    ) <= seen && waited < 5000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (fw.count_events(code, func) <= seen) begin
      model.fail($sformatf("no firmware event %0d for function %0d", code, func));
    end
  endtask

  task test_reset_traffic();
    hn_tb_host h;
    bit [63:0] value;
    bit [31:0] apb_value;
    process    load;
    h = host_of(0);
    h.enable();
    h.create_cq(1, 32, 1, 1);
    h.create_sq(1, 32, 1);
    fork
      begin
        load = process::self();
        traffic(h, 1, 400, 24, 16);
      end
    join_none
    repeat (3000 + $urandom % 2000) @(posedge vif.clk);
    if (cfg.reset_at_write != 0) begin
      do @(mmio.write_start); while (mmio.write_addr != cfg.reset_at_write);
      $display("[%0d] block reset starts with the write to %h", model.cycle, mmio.write_addr);
    end

    // Block reset in mid-traffic; the models forget everything
    model.step = "block reset in traffic";
    h.alive = 0;

    // The load is stopped between slave accesses, so that it never dies holding the slave
    mmio.lock.get();
    if (load != null) load.kill();
    mmio.lock.put();
    fw.stop = 1;
    fw.seq.get();
    fw.lock.get();
    block_reset(4 + $urandom % 8, 1);
    fw.lock.put();
    fw.seq.put();
    model.clear_function(0);
    model.cqe_count.delete();
    model.msg_count.delete();
    host.delete();

    // An access in the first cycle out of reset, on the slave and on APB
    mmio.read(0, 0, hn_regs_pkg::REG_CSTS, value);
    if (value[hn_regs_pkg::CSTS_RDY_BIT]) model.fail("CSTS.RDY is 1 after block reset");
    mmio.read(0, 0, hn_regs_pkg::REG_CC, value);
    if (value[31:0] != 0) model.fail($sformatf("CC reads %h after block reset", value[31:0]));
    fw.rd(hn_regs_pkg::FW_ID, apb_value);
    if (apb_value != hn_regs_pkg::FW_ID_VALUE) model.fail("FW_ID wrong after block reset");

    // The block runs again
    fw.init();
    fw.stop = 0;
    h = host_of(0);
    h.enable();
    h.create_cq(1, 32, 1, 1);
    h.create_sq(1, 32, 1);
    traffic(h, 1, 60, 16, 8);
  endtask

  // ==========================================================================
  // Design review cases
  // ==========================================================================

  // Small full SQ, slow reordered reads, refilled on every CQE
  task test_r1_sq_head();
    hn_tb_host h;
    h = host_of(0);
    h.enable();
    h.create_cq(1, 16, 1, 1);
    h.create_sq(1, 8, 1);
    traffic(h, 1, 160, 7, 8);
  endtask

  // Doorbells back to back on one SQ, and landing while its last entries are granted
  task test_r2_doorbells();
    hn_tb_host h;
    hn_tb_cmd  burst[$];
    hn_tb_cmd  all  [$];
    h = host_of(0);
    h.enable();
    h.create_cq(1, 64, 1, 1);
    h.create_sq(1, 64, 1);
    for (int round = 0; round < 40; round++) begin
      burst.delete();
      for (int n = 0; n < 1 + $urandom % 8; n++) begin
        burst.push_back(h.io_cmd(
                        1,
                        ($urandom % 2) ? 8'h02 : 8'h00,
                        512 * (1 + $urandom % 2),
                        PRP_SINGLE,
                        4 * ($urandom % 64)
                        ));
      end
      h.submit_burst(burst);
      foreach (burst[i]) all.push_back(burst[i]);
      repeat ($urandom % 40) @(posedge vif.clk);
    end
    foreach (all[i]) h.wait_done(all[i]);
  endtask

  // A 4-entry CQ shared by 16 SQs, reaped at random moments
  task test_r3_shared_cq();
    hn_tb_host   vf;
    int unsigned running;
    fw.assign_vf(1, 17, 2);
    vf = host_of(1);
    vf.enable();
    vf.create_cq(1, 4, 1, 1);
    for (int q = 1; q <= 16; q++) vf.create_sq(q, 8, 1);
    // Background processes of the environment share this process, so count the streams
    running = 16;
    for (int q = 1; q <= 16; q++) begin
      automatic int sq = q;
      fork
        begin
          traffic(vf, sq, 12, 3, 2);
          running--;
        end
      join_none
    end
    while (running != 0) @(posedge vif.clk);
  endtask

  // Back end refusing commands while it waits for write data
  task test_r4_refuse();
    hn_tb_host pf;
    hn_tb_host vf;
    fw.assign_vf(1, 3, 3);
    pf = host_of(0);
    vf = host_of(1);
    pf.enable();
    pf.create_cq(1, 64, 1, 1);
    pf.create_sq(1, 64, 1);
    vf.enable();
    vf.create_cq(1, 64, 1, 1);
    vf.create_sq(1, 64, 1);
    vf.create_sq(2, 64, 1);
    fork
      traffic(pf, 1, 80, 48, 16);
      traffic(vf, 1, 60, 40, 16);
      traffic(vf, 2, 60, 40, 4);
    join
  endtask

  // A doorbell every cycle across many SQs during traffic
  task test_r5_db_storm();
    hn_tb_host   pf;
    hn_tb_host   vf;
    hn_tb_cmd    all[$];
    hn_tb_cmd    cmd;
    int unsigned funcs[$];
    int unsigned addrs[$];
    bit [31:0]   tails[$];
    int unsigned tail;
    fw.assign_vf(1, 13, 2);
    pf = host_of(0);
    vf = host_of(1);
    pf.enable();
    pf.create_cq(1, 256, 1, 1);
    pf.create_sq(1, 64, 1);
    vf.enable();
    vf.create_cq(1, 256, 1, 1);
    for (int q = 1; q <= 12; q++) vf.create_sq(q, 32, 1);
    for (int round = 0; round < 12; round++) begin
      funcs.delete();
      addrs.delete();
      tails.delete();
      for (int q = 0; q <= 12; q++) begin
        cmd = (q == 0) ? pf.io_cmd(1, 8'h02, 512, PRP_SINGLE, 0) :
            vf.io_cmd(q, ($urandom % 2) ? 8'h01 : 8'h02, 512, PRP_SINGLE, 4 * q);
        if (q == 0) pf.prepare(cmd, tail);
        else vf.prepare(cmd, tail);
        funcs.push_back((q == 0) ? 0 : 1);
        addrs.push_back((q == 0) ? pf.sq_db(1) : vf.sq_db(q));
        tails.push_back(tail);
        all.push_back(cmd);
      end
      mmio.write_stream(funcs, addrs, tails);
      repeat ($urandom % 20) @(posedge vif.clk);
    end
    foreach (all[i]) begin
      if (all[i].func == 0) pf.wait_done(all[i]);
      else vf.wait_done(all[i]);
    end
  endtask

  // 512-byte chunks at every dword offset of PRP1, with bandwidth figures
  task test_r9_offsets();
    hn_tb_host h;
    hn_tb_cmd  open_q[$];
    hn_tb_cmd  cmd;
    longint    start;
    longint unsigned bytes;
    h = host_of(0);
    h.enable();
    h.create_cq(1, 128, 1, 1);
    h.create_sq(1, 128, 1);
    for (int phase = 0; phase < 2; phase++) begin
      start = model.cycle;
      bytes = 0;
      for (int off = 0; off < 1024; off++) begin
        while (open_q.size() >= 64) begin
          @(posedge vif.clk);
          for (int i = open_q.size() - 1; i >= 0; i--) begin
            if (open_q[i].completed) begin
              h.release_cmd(open_q[i]);
              open_q.delete(i);
            end
          end
        end
        cmd = h.io_cmd(
            1,
            (phase == 0) ? 8'h02 : 8'h01,
            2048,
            hn_tb_host::fit_form(
                2048, 4 * off, PRP_LIST
            ),
            4 * off
        );
        h.submit(cmd);
        open_q.push_back(cmd);
        bytes += 2048;
      end
      foreach (open_q[i]) h.wait_done(open_q[i]);
      open_q.delete();
      $display("[%0d] %s: %0d bytes %s host in %0d cycles, %0.2f bytes per cycle", model.cycle,
               cfg.test_name, bytes, (phase == 0) ? "to the" : "from the", model.cycle - start,
               real'(bytes) / real'(model.cycle - start));
    end
  endtask

  // ==========================================================================
  // Host memory errors
  // ==========================================================================

  task error_io(hn_tb_host h, bit [7:0] opcode, int unsigned bytes, prp_form_e form,
                int unsigned bad_page, bit [1:0] resp, bit on_list = 0);
    hn_tb_cmd    cmd;
    hn_tb_region region;
    model.step = $sformatf(
        "error response %0d on %s of opcode %h",
        resp,
        on_list ? "the PRP list" : "a data page",
        opcode
    );
    cmd = h.io_cmd(1, opcode, bytes, form, 4 * ($urandom % 1024));
    cmd.exp_sc = hn_pkg::SC_DATA_XFER_ERROR;
    if (on_list) begin
      region = mem.region_of({cmd.sqe_dw[9], cmd.sqe_dw[8]});
      mem.inject_error(region.base, resp);
    end else begin
      mem.inject_error(cmd.pages[bad_page].base, resp);
    end
    h.submit(cmd);
    h.wait_done(cmd);
    mem.clear_errors();
  endtask

  task test_dma_error();
    hn_tb_host h;
    hn_tb_cmd  cmd;
    cfg.be_early_cpl = 0;
    h = host_of(0);
    h.enable();
    h.create_cq(1, 32, 1, 1);
    h.create_sq(1, 32, 1);
    io_one(h, 1, 8'h02, 8192, 0);

    // Errors on data reads, data writes and PRP list reads
    error_io(h, 8'h01, 8192, PRP_LIST, 1, hn_pkg::AXI_RESP_SLVERR);
    error_io(h, 8'h02, 8192, PRP_LIST, 0, hn_pkg::AXI_RESP_DECERR);
    error_io(h, 8'h01, 4096, PRP_SINGLE, 0, hn_pkg::AXI_RESP_DECERR);
    error_io(h, 8'h02, 16384, PRP_LIST, 2, hn_pkg::AXI_RESP_SLVERR);
    error_io(h, 8'h02, 16384, PRP_LIST, 0, hn_pkg::AXI_RESP_SLVERR, 1);
    error_io(h, 8'h01, 20480, PRP_CHAIN, 0, hn_pkg::AXI_RESP_DECERR, 1);

    // PRP2 pointing into a page at a nonzero offset
    model.step = "PRP entry with a bad offset";
    cmd = h.io_cmd(1, 8'h02, 4096, PRP_TWO, 2048);
    cmd.sqe_dw[8] = cmd.sqe_dw[8] + 32'h40;
    cmd.exp_sc = hn_pkg::SC_PRP_OFFSET_INVALID;
    h.submit(cmd);
    h.wait_done(cmd);

    // The queue keeps working
    traffic(h, 1, 40, 8, 8);
  endtask

  // ==========================================================================
  // Function level reset
  // ==========================================================================

  // FLR of a secondary in mid-traffic while the primary runs on
  task test_flr_traffic();
    hn_tb_host              pf;
    hn_tb_host              vf;
    process                 load;
    int unsigned            waited;
    bit              [63:0] value;
    longint unsigned        stale  [$];
    fw.assign_vf(1, 4, 4);
    pf = host_of(0);
    vf = host_of(1);
    pf.enable();
    pf.create_cq(1, 64, 1, 1);
    pf.create_sq(1, 64, 1);
    vf.enable();
    vf.create_cq(1, 64, 1, 1);
    vf.create_sq(1, 32, 1);
    vf.create_sq(2, 32, 1);
    fork
      begin
        load = process::self();
        fork
          traffic(vf, 1, 400, 31, 16);
          traffic(vf, 2, 400, 31, 16);
        join
      end
    join_none
    fork
      traffic(pf, 1, 150, 24, 8);
      begin
        repeat (2500 + $urandom % 1500) @(posedge vif.clk);
        model.step = "FLR of function 1";
        vf.alive = 0;
        mmio.lock.get();
        if (load != null) load.kill();
        mmio.lock.put();
        model.fence(1);
        vif.flr[1] <= 1'b1;
        @(posedge vif.clk);
        vif.flr[1] <= 1'b0;
        waited = 0;
        do begin
          @(posedge vif.clk);
          waited++;
        end while (!vif.flr_done[1] && waited < 200000);
        if (!vif.flr_done[1]) model.fatal("flr_done_o of function 1 never pulses");
        $display("[%0d] FLR of function 1 took %0d cycles with %0d of its commands open",
                 model.cycle, waited, open_of(1));
        model.clear_function(1);
        model.unfence(1);
        foreach (model.cqe_count[k]) if ((k >> 16) == 1) stale.push_back(k);
        foreach (stale[i]) begin
          model.cqe_count.delete(stale[i]);
          if (model.msg_count.exists(stale[i])) model.msg_count.delete(stale[i]);
        end
        host.delete(1);

        // Registers are back at reset values and the function starts again
        vf = host_of(1);
        vf.reg_rd(hn_regs_pkg::REG_CC, value);
        if (value[31:0] != 0)
          model.fail($sformatf("CC of function 1 reads %h after FLR", value[31:0]));
        vf.reg_rd(hn_regs_pkg::REG_CSTS, value);
        if (value[0]) model.fail("CSTS.RDY of function 1 is 1 after FLR");
        vf.enable();
        vf.create_cq(1, 16, 1, 1);
        vf.create_sq(1, 16, 1);
        traffic(vf, 1, 30, 8, 8);
      end
    join
  endtask

  function int unsigned open_of(int unsigned func);
    open_of = 0;
    foreach (model.open_cmds[k]) if (model.open_cmds[k].func == func) open_of++;
  endfunction

  // ==========================================================================
  // MSI-X masking
  // ==========================================================================

  // Vector mask and function mask hold the message as a pending bit
  task test_msix_mask();
    hn_tb_host              h;
    bit              [63:0] pba;
    longint unsigned        key;
    longint unsigned        sent;
    h = host_of(0);
    h.enable();
    h.create_cq(1, 16, 1, 1);
    h.create_sq(1, 16, 1);
    io_one(h, 1, 8'h02, 512, 0);
    key = hn_tb_model::q_key(0, 1);
    for (int round = 0; round < 2; round++) begin
      model.step = round ? "function mask" : "vector mask";
      repeat (50) @(posedge vif.clk);
      sent = model.msg_count[key];
      if (round == 0)
        mmio.write(0, 1, hn_regs_pkg::MSIX_TABLE_BASE + 16 + hn_regs_pkg::MSIX_VCTRL, 1);
      else vif.cfg_msix_fmask[0] <= 1'b1;
      mmio.wait_writes();
      io_one(h, 1, 8'h01, 1024, 0);
      repeat (200) @(posedge vif.clk);
      if (model.msg_count[key] != sent) model.fail("MSI-X message sent while its vector is masked");
      mmio.read(0, 1, hn_regs_pkg::MSIX_PBA_BASE, pba, 8);
      if (!pba[1])
        model.fail($sformatf("PBA reads %h while vector 1 is masked with an event", pba));
      if (round == 0)
        mmio.write(0, 1, hn_regs_pkg::MSIX_TABLE_BASE + 16 + hn_regs_pkg::MSIX_VCTRL, 0);
      else vif.cfg_msix_fmask[0] <= 1'b0;
      mmio.wait_writes();
      repeat (200) @(posedge vif.clk);
      if (model.msg_count[key] != sent + 1) begin
        model.fail($sformatf(
                   "%0d MSI-X messages after unmasking, expected one", model.msg_count[key] - sent
                   ));
      end
      mmio.read(0, 1, hn_regs_pkg::MSIX_PBA_BASE, pba, 8);
      if (pba[1]) model.fail($sformatf("PBA reads %h after the pending message was sent", pba));
    end
  endtask

  // ==========================================================================
  // Wake latency
  // ==========================================================================

  // Cycles from the doorbell's W handshake to the AR of its SQE read
  task wake_once(hn_tb_host h, output longint latency);
    hn_tb_cmd        cmd;
    int unsigned     tail;
    longint          start;
    longint unsigned key;
    cmd = h.io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
    h.prepare(cmd, tail);
    key = hn_tb_model::q_key(h.func, 1);
    h.reg_wr(h.sq_db(1), tail);
    start = model.cycle;
    while (!(model.last_sq_read.exists(
        key
    ) && model.last_sq_read[key] >= start - 1) && model.cycle - start < 1000) begin
      @(posedge vif.clk);
    end
    latency = model.cycle - start;
    if (model.last_sq_read.exists(key) && model.last_sq_read[key] >= start - 1) begin
      latency = model.last_sq_read[key] - start;
    end
    h.wait_done(cmd);
  endtask

  task test_wake();
    hn_tb_host h;
    longint    latency;
    longint    worst_active;
    longint    worst_idle;
    bit [31:0] state;
    h = host_of(0);
    h.enable();
    h.create_cq(1, 16, 1, 1);
    h.create_sq(1, 16, 1);

    // Autonomous transitions after 1,000 idle cycles reach the deepest state within 3,000
    fw.wr(hn_regs_pkg::FW_PWR_APST, 32'd1000);
    fw.wr(hn_regs_pkg::FW_PWR_IDLE,
          (32'h1 << hn_regs_pkg::PWR_APST_EN_BIT) | 32'(hn_regs_pkg::PWR_IDLE_RESET));
    for (int n = 0; n < 8; n++) begin
      repeat (3000) @(posedge vif.clk);
      fw.wr(hn_regs_pkg::FW_FUNC_SEL, 0);
      fw.rd(hn_regs_pkg::FW_FUNC_STATE, state);
      if (state[hn_regs_pkg::STATE_PS_LSB+:hn_regs_pkg::PS_W] == 0) begin
        model.fail("function 0 is still in power state 0 after 3000 idle cycles with APST on");
      end
      wake_once(h, latency);
      if (latency > worst_idle) worst_idle = latency;
      repeat (4) @(posedge vif.clk);
      wake_once(h, latency);
      if (latency > worst_active) worst_active = latency;
    end
    $display(
        "[%0d] %s: doorbell to SQE read %0d cycles at most from active, %0d after 3000 idle cycles",
        model.cycle, cfg.test_name, worst_active, worst_idle);
    if (worst_active > 24)
      model.fail($sformatf("wake latency from active is %0d cycles, over 24", worst_active));
    if (worst_idle > 40)
      model.fail($sformatf("wake latency after idle is %0d cycles, over 40", worst_idle));
  endtask

  // ==========================================================================
  // Target and reset tests
  // ==========================================================================

  `include "hn_tb_tests_perf.svh"
  `include "hn_tb_tests_cap.svh"
  `include "hn_tb_tests_reset.svh"
  `include "hn_tb_tests_more.svh"
  `include "hn_tb_tests_arb.svh"
  `include "hn_tb_tests_misc.svh"
  `include "hn_tb_tests_cov.svh"
  `include "hn_tb_tests_life.svh"
  `include "hn_tb_tests_trk.svh"
  `include "hn_tb_tests_wake.svh"
  `include "hn_tb_tests_iso.svh"
  `include "hn_tb_tests_cov2.svh"
  `include "hn_tb_tests_dr.svh"
  `include "hn_tb_tests_cov3.svh"
  `include "hn_tb_tests_mix.svh"
  `include "hn_tb_tests_sgl.svh"
  `include "hn_tb_tests_sgl_perf.svh"
  `include "hn_tb_tests_defects.svh"
  `include "hn_tb_tests_ctl.svh"
  `include "hn_tb_tests_chain.svh"
  `include "hn_tb_tests_refuse.svh"
  `include "hn_tb_tests_flr_turns.svh"
  `include "hn_tb_tests_vi_turns.svh"
  `include "hn_tb_tests_move.svh"
`ifdef HN_TB_REGS
  `include "hn_tb_tests_regs.svh"
`endif

endclass
