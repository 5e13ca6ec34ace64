// ============================================================================
// hn_tb_tests_cov.svh : collision tests of the coverage plan
// ============================================================================

  task run_cov_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_cov_gen":      test_cov_gen();
      "top_cov_fence":    test_cov_fence();
      "top_cov_shutdown": test_cov_shutdown();
      "top_cov_queue":    test_cov_queue();
      "top_cov_msix":     test_cov_msix();
      "top_cov_rsc_msix": test_cov_rsc_msix();
      default:            found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Bus watches
  // ==========================================================================

  // Returns at the edge that completes an APB write to the address
  task wait_apb_write(hn_regs_pkg::fw_addr_t addr, output bit [31:0] data);
    int unsigned waited;
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (!(vif.psel && vif.penable && vif.pready && vif.pwrite && vif.paddr == addr) &&
               waited < 200000);
    if (waited >= 200000) model.fatal($sformatf("no APB write to %h", addr));
    data = vif.pwdata;
  endtask

  // Returns at the edge that completes FW_QCMD_GO of the given op and function
  task wait_qcmd_go(hn_pkg::qcmd_op_e op, int unsigned func, int unsigned qid);
    bit [31:0] op_word;
    bit        match;
    op_word = 0;
    do begin
      @(posedge vif.clk);
      if (vif.psel && vif.penable && vif.pready && vif.pwrite &&
          vif.paddr == hn_regs_pkg::FW_QCMD_OP) begin
        op_word = vif.pwdata;
      end
      match = vif.psel && vif.penable && vif.pready && vif.pwrite &&
          vif.paddr == hn_regs_pkg::FW_QCMD_GO &&
          op_word[hn_regs_pkg::QCMD_OP_LSB+:hn_regs_pkg::QCMD_OP_W] == op &&
          op_word[hn_regs_pkg::QCMD_FUNC_LSB+:hn_pkg::FUNC_W] == func &&
          op_word[hn_regs_pkg::QCMD_QID_LSB+:hn_regs_pkg::QCMD_QID_W] == qid;
    end while (!match);
  endtask

  // Flags and cycles set by the forked watches of a test
  bit          cov_done;
  bit          cov_stop;
  longint      cov_w_cycle;
  longint      cov_go_cycle;
  int unsigned cov_pulses;

  task wait_done_flag(string what);
    int unsigned waited;
    waited = 0;
    while (!cov_done && waited < 20000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (!cov_done) model.fatal($sformatf("%s never happened", what));
  endtask

  // The CQE lands in host memory at its W beat, ahead of the B response
  task wait_landed(hn_tb_cmd cmd);
    int unsigned waited;
    waited = 0;
    while (!cmd.completed && waited < 20000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (!cmd.completed) model.fatal($sformatf("CQE of CID %0d never lands", cmd.cid));
  endtask

  task wait_mbox(int unsigned logged);
    int unsigned waited;
    waited = 0;
    while (fw.mbox_log.size() <= logged && waited < 20000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (fw.mbox_log.size() <= logged) model.fatal("firmware never takes the admin command");
  endtask

  function hn_tb_fw_cmd held_request(int unsigned func);
    held_request = null;
    foreach (fw.held_aer[i]) if (fw.held_aer[i].func == func) held_request = fw.held_aer[i];
  endfunction

  task wait_held_request(int unsigned func, output hn_tb_fw_cmd cmd);
    int unsigned waited;
    waited = 0;
    cmd = held_request(func);
    while (cmd == null && waited < 20000) begin
      @(posedge vif.clk);
      waited++;
      cmd = held_request(func);
    end
    if (cmd == null)
      model.fatal($sformatf("firmware holds no Asynchronous Event Request of function %0d", func));
  endtask

  // Firmware answers a held request itself, as it would for a reportable event
  task answer_held_request(hn_tb_fw_cmd cmd);
    foreach (fw.held_aer[i]) begin
      if (fw.held_aer[i] == cmd) begin
        fw.held_aer.delete(i);
        break;
      end
    end
    fw.complete(cmd, 0, 0);
  endtask

  // Polls a firmware status register until one of the end bits is set
  task poll_end(hn_regs_pkg::fw_addr_t addr, bit [31:0] end_mask, output bit [31:0] status);
    int unsigned polls;
    polls = 0;
    do begin
      fw.rd(addr, status);
      polls++;
    end while ((status & end_mask) == 0 && polls < 4000);
    if ((status & end_mask) == 0) model.fail($sformatf("firmware register %h never ends", addr));
  endtask

  function bit [31:0] qcmd_end_mask();
    return (32'h1 << hn_regs_pkg::QCMD_DONE_BIT) | (32'h1 << hn_regs_pkg::QCMD_REFUSED_BIT);
  endfunction

  // ==========================================================================
  // Tag freed and generation check (S1)
  // ==========================================================================

  // A queue command with the tag of a completed admin command, started around the
  // B response of that command's CQE. The B channel is held until the release.
  task gen_check_at_free(hn_tb_fw_cmd cmd, int offset, output bit [31:0] status,
                         output longint go_cycle, output longint b_cycle);
    int unsigned waited;
    fw.seq.get();
    fw.wr(hn_regs_pkg::FW_QCMD_TAG, (cmd.gen << hn_regs_pkg::GEN_LSB) | cmd.tag);
    fw.wr(hn_regs_pkg::FW_QCMD_OP,
          (32'(hn_pkg::QCMD_DELETE_SQ) << hn_regs_pkg::QCMD_OP_LSB) |
          (cmd.func << hn_regs_pkg::QCMD_FUNC_LSB));
    fork
      begin
        if (offset > 0) repeat (offset) @(posedge vif.clk);
        fw.wr(hn_regs_pkg::FW_QCMD_GO, 32'h1);
        go_cycle = model.cycle;
      end
      begin
        if (offset < 0) repeat (-offset) @(posedge vif.clk);
        cfg.valid_pct = 100;
        waited = 0;
        do begin
          @(posedge vif.clk);
          waited++;
        end while (!(vif.m_bvalid && vif.m_bready) && waited < 1000);
        if (waited >= 1000) model.fatal("the held CQE write gets no B response");
        b_cycle = model.cycle;
      end
    join
    poll_end(hn_regs_pkg::FW_QCMD_STATUS, qcmd_end_mask(), status);
    fw.wr(hn_regs_pkg::FW_IRQ_STATUS, 32'h1 << hn_regs_pkg::IRQ_QCMD_BIT);
    fw.seq.put();
  endtask

  task test_cov_gen();
    hn_tb_host          pf;
    hn_tb_cmd           cmd;
    hn_tb_cmd           aer;
    hn_tb_fw_cmd        taken;
    hn_tb_fw_cmd        held;
    bit          [15:0] qstatus;
    bit          [31:0] status;
    longint             go_cycle;
    longint             b_cycle;
    int                 offsets      [$];
    int unsigned        logged;
    int unsigned        saved_valid;
    int unsigned        refused;
    int unsigned        passed;
    pf = host_of(0);
    pf.enable();

    // A queue command on the tag of a request firmware still holds passes the check
    model.step = "queue command on a held request";
    aer = pf.admin_cmd(8'h0c);
    aer.check_status = 0;
    pf.submit(aer);
    wait_held_request(0, held);
    fw.qcmd(held, hn_pkg::QCMD_DELETE_SQ, 0, 0, 0, 0, 0, 0, 0, 0, qstatus);
    if (qstatus[10:0] != {hn_pkg::SCT_CMD_SPECIFIC, hn_pkg::SC_INVALID_QID}) begin
      model.fail($sformatf("Delete SQ of QID 0 on a held request's tag ends with %h", qstatus));
    end
    offsets.push_back(-40);
    for (int o = -16; o <= 24; o++) offsets.push_back(o);
    offsets.push_back(60);

    // Each round: Get Features completed by firmware, then a queue command on its tag
    refused = 0;
    passed = 0;
    foreach (offsets[i]) begin
      model.step = $sformatf("queue command on a completed tag, offset %0d", offsets[i]);
      cmd = pf.admin_cmd(8'h0a);
      cmd.sqe_dw[10] = 32'h01;
      logged = fw.mbox_log.size();
      pf.submit(cmd);
      wait_mbox(logged);
      taken = fw.mbox_log[$];
      saved_valid = cfg.valid_pct;
      cfg.valid_pct = 0;
      wait_landed(cmd);
      repeat (16) @(posedge vif.clk);
      gen_check_at_free(taken, offsets[i], status, go_cycle, b_cycle);
      cfg.valid_pct = saved_valid;
      $display("[%0d] %s: go %0d cycles from the B response, status %h", model.cycle,
               model.step, go_cycle - b_cycle, status);

      // The command stopped being live when its completion was taken, before the free
      if (status[hn_regs_pkg::QCMD_REFUSED_BIT]) begin
        refused++;
      end else begin
        passed++;
        model.fail($sformatf(
                   "queue command on a completed command passed, %0d cycles from the B response",
                   go_cycle - b_cycle
                   ));
      end
    end
    $display("[%0d] %s: %0d queue commands passed, %0d refused", model.cycle, cfg.test_name,
             passed, refused);

    // Late transfer and completion with the generation the tag had
    model.step = "late firmware requests on a freed tag";
    late_transfer(taken, status);
    if (!status[hn_regs_pkg::XFER_REFUSED_BIT]) begin
      model.fail($sformatf("late firmware transfer of freed tag %0d ends with status %h",
                           taken.tag, status));
    end
    fw.complete(taken, 0, 32'h1234);
    repeat (500) @(posedge vif.clk);

    // The admin queue still works, and firmware answers the held request
    pf.create_cq(1, 16, 1, 1);
    pf.create_sq(1, 16, 1);
    traffic(pf, 1, 20, 8, 4);
    answer_held_request(held);
    pf.wait_done(aer);
  endtask

  // ==========================================================================
  // Requests that meet a function reset
  // ==========================================================================

  task flr_strobe(int unsigned func);
    vif.flr[func] <= 1'b1;
    @(posedge vif.clk);
    vif.flr[func] <= 1'b0;
  endtask

  task count_flr_done(int unsigned func);
    while (!cov_stop) begin
      @(posedge vif.clk);
      if (vif.flr_done[func]) cov_pulses++;
    end
  endtask

  task expect_db_dropped(hn_tb_host h, int unsigned addr, bit [31:0] value, int unsigned info);
    int seen;
    seen = fw.count_events(hn_pkg::EVT_INVALID_DB_REG, h.func);
    h.reg_wr(addr, value);
    wait_event(hn_pkg::EVT_INVALID_DB_REG, h.func, seen);
    if (last_info(hn_pkg::EVT_INVALID_DB_REG, h.func) != int'(info)) begin
      model.fail($sformatf(
                 "invalid doorbell event of function %0d has info %h, expected %h",
                 h.func,
                 last_info(
                     hn_pkg::EVT_INVALID_DB_REG, h.func
                 ),
                 info
                 ));
    end
  endtask

  // VF 1 is reset with the back end stopped, so the reset stays in its quiesce while
  // doorbells, firmware requests, a timeout and an FLR meet it
  task test_cov_fence();
    localparam int unsigned Timeout = 1000;
    hn_tb_host             pf;
    hn_tb_host             vf;
    hn_tb_cmd              pf_aer;
    hn_tb_cmd              vf_aer;
    hn_tb_cmd              held;
    hn_tb_cmd              probe;
    hn_tb_cmd              cmd;
    hn_tb_fw_cmd           pf_held;
    hn_tb_fw_cmd           vf_held;
    hn_tb_fw_cmd           borrowed;
    hn_tb_region           region;
    bit             [15:0] qstatus;
    bit             [31:0] value;
    bit             [31:0] csts;
    bit             [63:0] cc;
    bit                    first;
    int unsigned           tail;
    int unsigned           waited;
    int unsigned           saved_ready;
    int                    seen_disable;
    int                    seen_timeout;
    int                    seen_reclaim;
    int                    seen_done;
    int                    held_tag;
    fw.assign_vf(1, 4, 4);
    pf = host_of(0);
    vf = host_of(1);
    pf.enable();
    pf.create_cq(1, 16, 1, 1);
    pf.create_sq(1, 16, 1);
    vf.enable();
    vf.create_cq(1, 16, 1, 1);
    vf.create_sq(1, 16, 1);
    io_one(vf, 1, 8'h02, 2048, 0);

    // Requests held by firmware on both functions, and a command held by the back end
    pf_aer = pf.admin_cmd(8'h0c);
    pf_aer.check_status = 0;
    pf.submit(pf_aer);
    vf_aer = vf.admin_cmd(8'h0c);
    vf_aer.check_status = 0;
    vf.submit(vf_aer);
    wait_held_request(0, pf_held);
    wait_held_request(1, vf_held);
    backend.hold_next = 1;
    held = vf.io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
    vf.submit(held);
    wait_dispatched(held);
    held_tag = tag_of(held);

    // Controller reset of VF 1 with the back end stopped
    model.step = "controller reset of VF 1 with the back end stopped";
    saved_ready = cfg.be_ready_pct;
    cfg.be_ready_pct = 0;
    repeat (20) @(posedge vif.clk);
    seen_disable = fw.count_events(hn_pkg::EVT_CC_DISABLE, 1);
    seen_reclaim = fw.count_events(hn_pkg::EVT_FUNC_RESET, 1);
    seen_done = fw.count_events(hn_pkg::EVT_RESET_DONE, 1);
    seen_timeout = fw.count_events(hn_pkg::EVT_CMD_TIMEOUT, 1);
    vf.alive = 0;
    model.fence(1);
    vf.reg_rd(hn_regs_pkg::REG_CC, cc);
    vf.reg_wr(hn_regs_pkg::REG_CC, cc[31:0] & ~(32'h1 << hn_regs_pkg::CC_EN_BIT));
    wait_event(hn_pkg::EVT_CC_DISABLE, 1, seen_disable);
    fw.wr(hn_regs_pkg::FW_TIMEOUT, Timeout);

    // A doorbell of the fenced function is dropped
    model.step = "doorbell of fenced VF 1";
    probe = vf.io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
    vf.prepare(probe, tail);
    expect_db_dropped(vf, vf.sq_db(1), tail, 1);

    // A queue command for the fenced function, on a live tag of the primary
    model.step = "queue command for fenced VF 1";
    borrowed      = new();
    borrowed.tag  = pf_held.tag;
    borrowed.gen  = pf_held.gen;
    borrowed.func = 1;
    region        = mem.alloc(1, 16 * 16, REGION_CQ, 2);
    fw.qcmd(borrowed, hn_pkg::QCMD_CREATE_CQ, 2, region.base, 15, 0, 0, 1, 1, 1, qstatus);
    if (qstatus == 16'hffff) begin
      model.fail("a queue command on a live tag of the primary was refused");
    end else if (qstatus[10:0] != 0 &&
                 qstatus[10:0] != {hn_pkg::SCT_CMD_SPECIFIC, hn_pkg::SC_INVALID_QID}) begin
      model.fail($sformatf("queue command for fenced VF 1 ends with status %h", qstatus));
    end
    $display("[%0d] queue command for fenced VF 1 ends with status %h", model.cycle, qstatus);

    // Firmware completions while VF 1 is fenced
    model.step = "firmware completions during the fence";
    fw.complete(vf_held, 0, 32'h0);
    cmd = pf.admin_cmd(8'h0a);
    cmd.sqe_dw[10] = 32'h01;
    pf.admin(cmd);

    // The reset is still in its quiesce, with CSTS.RDY kept
    read_csts(1, csts);
    if (!csts[hn_regs_pkg::CSTS_RDY_BIT])
      model.fail("CSTS.RDY of VF 1 reads 0 while its abort is not acknowledged");

    // FLR joins the running reset
    model.step = "FLR of VF 1 during its controller reset";
    cov_pulses = 0;
    cov_stop = 0;
    fork
      count_flr_done(1);
    join_none
    flr_strobe(1);

    // The held command passes the timeout during the quiesce
    waited = 0;
    while (fw.count_events(hn_pkg::EVT_CMD_TIMEOUT, 1) == seen_timeout &&
           waited < Timeout + 2 * cfg.num_tags + 1000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (fw.count_events(hn_pkg::EVT_CMD_TIMEOUT, 1) != seen_timeout) begin
      if (last_info(hn_pkg::EVT_CMD_TIMEOUT, 1) != held_tag) begin
        model.fail($sformatf("timeout event names tag %0d, the held command has tag %0d",
                             last_info(hn_pkg::EVT_CMD_TIMEOUT, 1), held_tag));
      end
      $display("[%0d] timeout event of VF 1 posted during its reset", model.cycle);
    end else begin
      $display("[%0d] no timeout event of VF 1 during its reset", model.cycle);
    end
    if (cov_pulses != 0) model.fail("flr_done_o pulsed while the reset waits for its abort");

    // Back end runs again and the joined reset ends
    cfg.be_ready_pct = saved_ready;
    waited = 0;
    while (cov_pulses == 0 && waited < 100000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (cov_pulses == 0) model.fatal("flr_done_o of VF 1 never pulses after the FLR joined its reset");
    first_read(1, hn_regs_pkg::REG_CC, value, first);
    if (value != 0) model.fail($sformatf("CC of VF 1 reads %h after the joined FLR", value));
    first_read(1, hn_regs_pkg::REG_AQA, value, first);
    if (value != 0) model.fail($sformatf("AQA of VF 1 reads %h after the joined FLR", value));
    read_csts(1, csts);
    if (csts != 0) model.fail($sformatf("CSTS of VF 1 reads %h after the joined FLR", csts));
    repeat (2000) @(posedge vif.clk);
    cov_stop = 1;
    if (cov_pulses != 1) model.fail($sformatf("flr_done_o of VF 1 pulsed %0d times", cov_pulses));
    fw.wr(hn_regs_pkg::FW_TIMEOUT, 0);
    wait_event(hn_pkg::EVT_RESET_DONE, 1, seen_done);
    wait_event(hn_pkg::EVT_FUNC_RESET, 1, seen_reclaim);
    if (last_info(hn_pkg::EVT_FUNC_RESET, 1) != int'({vf_held.gen[3:0], vf_held.tag[9:0]})) begin
      model.fail($sformatf(
                 "EVT_FUNC_RESET of VF 1 has info %h, the held request was tag %0d generation %0d",
                 last_info(
                     hn_pkg::EVT_FUNC_RESET, 1
                 ),
                 vf_held.tag,
                 vf_held.gen
                 ));
    end
    if (vf_aer.completed || held.completed || probe.completed)
      model.fail("a command of VF 1 completed to the host across its reset");
    check_quiet(1, "joined reset");
    forget_function(1);

    // No queue of VF 1 survives, the one of the fenced queue command included
    model.step = "VF 1 after the joined reset";
    vf = host_of(1);
    vf.enable();
    expect_db_dropped(vf, vf.sq_db(1), 1, 1);
    expect_db_dropped(vf, vf.cq_db(2), 0, 16'h8002);
    vf.create_cq(1, 16, 1, 1);
    vf.create_sq(1, 16, 1);
    fork
      traffic(vf, 1, 20, 8, 4);
      traffic(pf, 1, 20, 8, 4);
    join

    // The primary's held request is answered by firmware
    answer_held_request(pf_held);
    pf.wait_done(pf_aer);
  endtask

  // ==========================================================================
  // CC.EN 1 to 0 during a shutdown
  // ==========================================================================

  task test_cov_shutdown();
    hn_tb_host          vf;
    hn_tb_cmd           held;
    bit          [63:0] cc;
    bit          [31:0] csts;
    int unsigned        polls;
    int                 seen_shn;
    int                 seen_disable;
    int                 seen_done;
    fw.assign_vf(1, 3, 2);
    vf = host_of(1);
    vf.enable();
    vf.create_cq(1, 16, 1, 1);
    vf.create_sq(1, 16, 1);
    io_one(vf, 1, 8'h02, 1024, 0);

    // A command held by the back end keeps the shutdown drain from ending
    backend.hold_next = 1;
    held = vf.io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
    vf.submit(held);
    wait_dispatched(held);
    model.step = "shutdown of VF 1 with a held command";
    seen_shn = fw.count_events(hn_pkg::EVT_SHUTDOWN, 1);
    vf.reg_rd(hn_regs_pkg::REG_CC, cc);
    cc[31:0] = cc[31:0] | (32'(hn_regs_pkg::CC_SHN_NORMAL) << hn_regs_pkg::CC_SHN_LSB);
    vf.reg_wr(hn_regs_pkg::REG_CC, cc[31:0]);
    read_csts(1, csts);
    if (csts[hn_regs_pkg::CSTS_SHST_LSB+:2] != hn_pkg::SHST_OCCUR)
      model.fail($sformatf("CSTS of VF 1 reads %h right after CC.SHN", csts));
    repeat (1000) @(posedge vif.clk);
    read_csts(1, csts);
    if (csts[hn_regs_pkg::CSTS_SHST_LSB+:2] != hn_pkg::SHST_OCCUR ||
        !csts[hn_regs_pkg::CSTS_RDY_BIT]) begin
      model.fail($sformatf("CSTS of VF 1 reads %h while a command is still held", csts));
    end
    if (fw.count_events(hn_pkg::EVT_SHUTDOWN, 1) != seen_shn)
      model.fail("EVT_SHUTDOWN of VF 1 posted while a command is still held");

    // Controller reset takes over
    model.step = "CC.EN 1 to 0 during the shutdown of VF 1";
    seen_disable = fw.count_events(hn_pkg::EVT_CC_DISABLE, 1);
    seen_done = fw.count_events(hn_pkg::EVT_RESET_DONE, 1);
    vf.alive = 0;
    model.fence(1);
    vf.reg_wr(hn_regs_pkg::REG_CC, cc[31:0] & ~(32'h1 << hn_regs_pkg::CC_EN_BIT));
    polls = 0;
    do begin
      read_csts(1, csts);
      polls++;
    end while (csts[hn_regs_pkg::CSTS_RDY_BIT] && polls < 20000);
    if (csts[hn_regs_pkg::CSTS_RDY_BIT]) model.fatal("CSTS.RDY of VF 1 stays 1 after CC.EN 1 to 0");
    if (csts != 0) model.fail($sformatf("CSTS of VF 1 reads %h after the controller reset", csts));
    expect_reset_events(1, hn_pkg::EVT_CC_DISABLE, seen_disable, seen_done,
                        hn_regs_pkg::RESET_KIND_CC);
    if (held.completed) model.fail("the held command completed to the host across the reset");
    check_quiet(1, "controller reset during shutdown");
    forget_function(1);

    // VF 1 runs again with CSTS.SHST at 00b
    vf = host_of(1);
    vf.reg_wr(hn_regs_pkg::REG_CC, 0);
    vf.enable();
    read_csts(1, csts);
    if (csts[hn_regs_pkg::CSTS_SHST_LSB+:2] != hn_pkg::SHST_NORMAL)
      model.fail($sformatf("CSTS of VF 1 reads %h after the new enable", csts));
    vf.create_cq(1, 16, 1, 1);
    vf.create_sq(1, 16, 1);
    traffic(vf, 1, 20, 8, 4);
  endtask

  // ==========================================================================
  // Queue creation and deletion against doorbells and FLR
  // ==========================================================================

  // Sends an SQ tail doorbell a given number of cycles after a firmware register write
  task doorbell_after(hn_tb_host h, hn_regs_pkg::fw_addr_t trigger, int unsigned delay,
                      int unsigned sqid, int unsigned value);
    bit [31:0] unused;
    wait_apb_write(trigger, unused);
    repeat (delay) @(posedge vif.clk);
    h.reg_wr(h.sq_db(sqid), value);
    cov_w_cycle = model.cycle;
    cov_done = 1;
  endtask

  task watch_go();
    bit [31:0] unused;
    wait_apb_write(hn_regs_pkg::FW_QCMD_GO, unused);
    cov_go_cycle = model.cycle;
  endtask

  function hn_tb_cmd raw_create_sq(hn_tb_host h, int unsigned qid, int unsigned depth,
                                   int unsigned cqid);
    hn_tb_cmd    cmd;
    hn_tb_region region;
    region         = mem.alloc(h.func, depth * 64, REGION_SQ, qid);
    cmd            = h.admin_cmd(8'h01);
    cmd.sqe_dw[6]  = region.base[31:0];
    cmd.sqe_dw[7]  = region.base[63:32];
    cmd.sqe_dw[10] = {16'(depth - 1), 16'(qid)};
    cmd.sqe_dw[11] = {16'(cqid), 15'h0, 1'b1};
    cmd.check_status = 0;
    return cmd;
  endfunction

  task test_cov_queue();
    hn_tb_host          pf;
    hn_tb_host          vf;
    hn_tb_cmd           cmd;
    hn_tb_cmd           probe;
    bit                 dropped;
    bit          [31:0] value;
    bit                 first;
    longint             cpl_cycle;
    int unsigned        tail;
    int unsigned        cycles;
    int unsigned        drops;
    int unsigned        takes;
    int                 seen;
    pf = host_of(0);
    pf.enable();
    pf.create_cq(1, 64, 1, 1);

    // Doorbell to SQ 1 of the primary around its creation
    drops = 0;
    takes = 0;
    for (int unsigned delay = 0; delay < 22; delay++) begin
      model.step = $sformatf("doorbell %0d cycles into the creation of SQ 1", delay);
      cov_done = 0;
      seen = fw.count_events(hn_pkg::EVT_INVALID_DB_REG, 0);
      fork
        doorbell_after(pf, hn_regs_pkg::FW_QCMD_BASE_LO, delay, 1, 0);
        watch_go();
      join_none
      pf.create_sq(1, 16, 1);
      cpl_cycle = model.cycle;
      wait_done_flag("doorbell to SQ 1");
      repeat (100) @(posedge vif.clk);
      dropped = fw.count_events(hn_pkg::EVT_INVALID_DB_REG, 0) > seen;
      if (dropped) drops++;
      else takes++;
      if (cov_w_cycle + 8 < cov_go_cycle && !dropped)
        model.fail("a doorbell ahead of the creation's queue command was taken");
      if (cov_w_cycle > cpl_cycle && dropped)
        model.fail("a doorbell after the creation completed was dropped");
      if (dropped && last_info(hn_pkg::EVT_INVALID_DB_REG, 0) != 1) begin
        model.fail($sformatf("invalid doorbell event has info %h, expected SQ 1",
                             last_info(hn_pkg::EVT_INVALID_DB_REG, 0)));
      end
      io_one(pf, 1, 8'h00, 0, 0);
      pf.delete_sq(1);
    end
    $display("[%0d] doorbells around SQ creation: %0d dropped, %0d taken", model.cycle, drops,
             takes);
    if (drops == 0 || takes == 0) model.fail("the doorbell sweep never crossed the creation");

    // Tail doorbell to SQ 1 just after its deletion command
    drops = 0;
    for (int unsigned delay = 0; delay < 10; delay++) begin
      model.step = $sformatf("doorbell %0d cycles after the deletion of SQ 1", delay);
      pf.create_sq(1, 16, 1);
      probe = pf.io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
      pf.prepare(probe, tail);
      cov_done = 0;
      seen = fw.count_events(hn_pkg::EVT_INVALID_DB_REG, 0);
      fork
        doorbell_after(pf, hn_regs_pkg::FW_QCMD_GO, delay, 1, tail);
      join_none
      pf.delete_sq(1);
      wait_done_flag("doorbell to SQ 1");
      repeat (300) @(posedge vif.clk);
      if (fw.count_events(hn_pkg::EVT_INVALID_DB_REG, 0) > seen) drops++;
      if (probe.completed) model.fail("a CQE was posted for a command of a deleted SQ");
      forget_sq(0, 1);
    end
    $display("[%0d] doorbells after SQ deletion: %0d of 10 dropped", model.cycle, drops);
    pf.create_sq(1, 16, 1);
    traffic(pf, 1, 20, 8, 4);

    // FLR of VF 1 while its SQ creation runs
    fw.assign_vf(1, 4, 2);
    for (int unsigned delay = 0; delay < 6; delay++) begin
      model.step = $sformatf("FLR of VF 1 %0d cycles into an SQ creation", delay);
      vf = host_of(1);
      vf.enable();
      vf.create_cq(1, 16, 1, 1);
      cmd = raw_create_sq(vf, 1, 16, 1);
      cov_done = 0;
      fork
        begin
          wait_qcmd_go(hn_pkg::QCMD_CREATE_SQ, 1, 1);
          repeat (delay) @(posedge vif.clk);
          vf.alive = 0;
          model.fence(1);
          flr_strobe(1);
          cov_done = 1;
        end
      join_none
      vf.submit(cmd);
      wait_done_flag("FLR strobe");
      cycles = 0;
      while (!vif.flr_done[1] && cycles < 100000) begin
        @(posedge vif.clk);
        cycles++;
      end
      if (!vif.flr_done[1]) model.fatal("flr_done_o of VF 1 never pulses");
      first_read(1, hn_regs_pkg::REG_CC, value, first);
      if (value != 0) model.fail($sformatf("CC of VF 1 reads %h after its FLR", value));
      repeat (200) @(posedge vif.clk);
      if (cmd.completed) model.fail("the SQ creation cut by the FLR completed to the host");
      check_quiet(1, "FLR during an SQ creation");
      forget_function(1);

      // Neither queue survives
      vf = host_of(1);
      vf.enable();
      expect_db_dropped(vf, vf.sq_db(1), 0, 1);
      expect_db_dropped(vf, vf.cq_db(1), 0, 16'h8001);
      vf.alive = 0;
      ctrl_reset(vf, cycles);
      forget_function(1);
    end
    vf = host_of(1);
    vf.enable();
    vf.create_cq(1, 16, 1, 1);
    vf.create_sq(1, 16, 1);
    traffic(vf, 1, 20, 8, 4);
  endtask

  // ==========================================================================
  // MSI-X masks and resource changes against vector events
  // ==========================================================================

  task msg_check(longint unsigned key, longint unsigned prior, string what);
    bit [63:0] pba;
    repeat (150) @(posedge vif.clk);
    if (!model.msg_count.exists(key) || model.msg_count[key] != prior + 1) begin
      model.fail($sformatf("%s: %0d messages for one event", what,
                           model.msg_count.exists(key) ? model.msg_count[key] - prior : 0));
    end
    read_pba(0, pba);
    if (pba[1]) model.fail($sformatf("%s: PBA reads %h after the message was sent", what, pba));
  endtask

  function longint unsigned msgs_of(longint unsigned key);
    return model.msg_count.exists(key) ? model.msg_count[key] : 0;
  endfunction

  // RSC_SET_COUNT of VF 2's VI resources with a read of its table entry 3 started a
  // number of cycles after a firmware register write
  task vi_change_read(hn_regs_pkg::fw_addr_t trigger, int unsigned delay, int unsigned target);
    bit [63:0] value;
    bit [31:0] unused;
    model.step = $sformatf("MSI-X read %0d cycles after a change of VF 2 to %0d VI", delay,
                           target);
    cov_done = 0;
    fork
      begin
        wait_apb_write(trigger, unused);
        repeat (delay) @(posedge vif.clk);
        mmio.read(2, 1, msix_entry_addr(3) + hn_regs_pkg::MSIX_VCTRL, value);
        cov_done = 1;
      end
    join_none
    fw.rsc_expect(hn_pkg::RSC_SET_COUNT, 2, hn_pkg::RSC_VI, target, hn_pkg::RSC_OK);
    wait_done_flag("MSI-X read of VF 2");

    // Either order is allowed: the entry is absent, or new and masked
    if (value[31:0] != 0 && value[31:0] != (32'h1 << hn_regs_pkg::MSIX_VCTRL_MASK_BIT))
      model.fail($sformatf("%s: vector control reads %h", model.step, value[31:0]));
    check_msix_entry(2, 3, 64'h0, 32'h0, target == 4, "after the VI change");
    check_msix_entry(2, 1, 64'h0, 32'h0, 1, "after the VI change");
  endtask

  task test_cov_msix();
    hn_tb_host              pf;
    hn_tb_host              vf;
    hn_tb_cmd               cmd;
    longint unsigned        key;
    longint unsigned        prior;
    bit              [31:0] status;
    bit              [31:0] data;
    bit              [31:0] unused;
    bit                     slverr;
    pf = host_of(0);
    pf.enable();
    pf.create_cq(1, 64, 1, 1);
    pf.create_sq(1, 64, 1);
    io_one(pf, 1, 8'h00, 0, 0);
    key = hn_tb_model::q_key(0, 1);

    // Head doorbells wait to the end of each sweep, so the slave port is free
    pf.hold_cq[1] = 1;

    // Entry unmask written around the vector event
    for (int unsigned delay = 0; delay < 20; delay++) begin
      model.step = $sformatf("unmask %0d cycles after the CQE", delay);
      set_vector_mask(0, 1, 1);
      prior = msgs_of(key);
      cmd = pf.io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
      pf.submit(cmd);
      wait_landed(cmd);
      repeat (delay) @(posedge vif.clk);
      mmio.write(0, 1, msix_entry_addr(1) + hn_regs_pkg::MSIX_VCTRL, 0);
      mmio.wait_writes();
      msg_check(key, prior, model.step);
    end
    pf.reg_wr(pf.cq_db(1), pf.cqs[1].head);

    // Function Mask set or cleared around the vector event
    for (int unsigned delay = 0; delay < 24; delay++) begin
      model.step = $sformatf("Function Mask %s %0d cycles after the CQE",
                             delay % 2 ? "cleared" : "set", delay / 2);
      prior = msgs_of(key);
      if (delay % 2) vif.cfg_msix_fmask[0] <= 1'b1;
      cmd = pf.io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
      pf.submit(cmd);
      wait_landed(cmd);
      repeat (delay / 2) @(posedge vif.clk);
      vif.cfg_msix_fmask[0] <= !(delay % 2);
      repeat (60) @(posedge vif.clk);
      vif.cfg_msix_fmask[0] <= 1'b0;
      msg_check(key, prior, model.step);
    end
    pf.reg_wr(pf.cq_db(1), pf.cqs[1].head);
    pf.hold_cq.delete(1);

    // VI count of offline VF 2 changed while its table is read
    for (int unsigned round = 0; round < 12; round++) begin
      vi_change_read(hn_regs_pkg::FW_RSC_GO, round / 2, (round % 2) ? 2 : 4);
    end

    // A second go while the resource command runs, then Secondary Online
    model.step = "resource go while busy";
    fw.seq.get();
    fw.wr(hn_regs_pkg::FW_RSC_CMD,
          (32'(hn_pkg::RSC_SET_COUNT) << hn_regs_pkg::RSC_OP_LSB) |
          (32'(hn_pkg::RSC_VQ) << hn_regs_pkg::RSC_TYPE_BIT) |
          (32'd2 << hn_regs_pkg::RSC_FUNC_LSB) | (32'd3 << hn_regs_pkg::RSC_COUNT_LSB));
    fw.wr(hn_regs_pkg::FW_RSC_GO, 32'h1);
    fw.apb(1, hn_regs_pkg::FW_RSC_GO, 32'h1, unused, slverr);
    poll_end(hn_regs_pkg::FW_RSC_STATUS, 32'h1 << hn_regs_pkg::RSC_DONE_BIT, status);
    if (status[hn_regs_pkg::RSC_BUSY_BIT] ||
        status[hn_regs_pkg::RSC_REASON_LSB+:hn_regs_pkg::RSC_REASON_W] != hn_pkg::RSC_OK)
      model.fail($sformatf("RSC_SET_COUNT of VF 2 ends with status %h", status));
    fw.wr(hn_regs_pkg::FW_IRQ_STATUS, 32'h1 << hn_regs_pkg::IRQ_RSC_BIT);
    fw.seq.put();
    $display("[%0d] second resource go %s", model.cycle,
             slverr ? "answered PSLVERR" : "taken after the first ended");
    fw.rsc_expect(hn_pkg::RSC_ONLINE, 2, hn_pkg::RSC_VQ, 0, hn_pkg::RSC_OK);
    model.dma_forbidden[2] = 0;
    query(hn_pkg::RSC_QUERY_FUNC, 2, hn_pkg::RSC_VQ, 0, data);
    if (data[9:0] != 3) model.fail($sformatf("VF 2 holds %0d VQ, assigned 3", data[9:0]));
    fw.rd(hn_regs_pkg::FW_ONLINE_LO, data);
    if (!data[2]) model.fail("FW_ONLINE_LO shows VF 2 offline after RSC_ONLINE");
    vf = host_of(2);
    vf.enable();
    vf.create_cq(1, 16, 1, 1);
    vf.create_sq(1, 16, 1);
    fork
      traffic(vf, 1, 20, 8, 4);
      traffic(pf, 1, 20, 8, 4);
    join
    fw.check_pool(hn_pkg::RSC_VI, cfg.vi_flex);
  endtask

  // Table reads of VF 2 from before the go of its VI change to after it, first while
  // the count falls from 4 to 2, then while it grows from 2 to 4
  task test_cov_rsc_msix();
    hn_tb_host pf;
    pf = host_of(0);
    pf.enable();
    for (int unsigned phase = 0; phase < 2; phase++) begin
      for (int unsigned delay = 0; delay < 9; delay++) begin
        fw.rsc_expect(hn_pkg::RSC_SET_COUNT, 2, hn_pkg::RSC_VI, phase ? 2 : 4, hn_pkg::RSC_OK);
        vi_change_read(hn_regs_pkg::FW_RSC_CMD, delay, phase ? 4 : 2);
      end
    end
    fw.check_pool(hn_pkg::RSC_VI, cfg.vi_flex);
  endtask

