// ============================================================================
// hn_tb_tests_cov2.svh : directed tests for the design's cover points
// ============================================================================

  task run_cov2_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_cov2_bar":            test_cov2_bar();
      "top_cov2_stray":          test_cov2_stray();
      "top_cov2_evt_drop":       test_cov2_evt_drop();
      "top_cov2_del_flr":        test_cov2_del_flr();
      "top_cov2_full_hold":      test_cov2_full_hold();
      "top_cov2_quiet":          test_cov2_quiet();
      "top_cov2_local_read":     test_cov2_local_read();
      "top_cov2_late_give_back": test_cov2_late_give_back();
      default:                   found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Host slave
  // ==========================================================================

  // One read burst of len + 1 beats of 8 bytes, returned beat by beat
  task burst_read(int func, bit bar, int unsigned addr, int unsigned len,
                  output bit [63:0] beats[$]);
    int unsigned waited;
    int unsigned beat;
    mmio.wait_writes();
    mmio.lock.get();
    beats.delete();
    @(posedge vif.clk);
    vif.s_arvalid <= 1'b1;
    vif.s_arid    <= 8'h5A;
    vif.s_araddr  <= hn_pkg::S_ADDR_W'(addr);
    vif.s_arlen   <= 8'(len);
    vif.s_arsize  <= 3'd3;
    vif.s_arburst <= 2'b01;
    vif.s_aruser  <= {bar, hn_pkg::FUNC_W'(func)};
    waited = 0;
    do begin
      @(posedge vif.clk);
      if (++waited > 20000) model.fatal("host slave never takes the burst read");
    end while (!vif.s_arready);
    vif.s_arvalid <= 1'b0;
    beat = 0;
    while (beat <= len) begin
      if (vif.s_rvalid && vif.s_rready) begin
        if (vif.s_rid != 8'h5A) model.fail($sformatf("burst beat %0d has ID %h", beat, vif.s_rid));
        if (vif.s_rresp != 2'b00)
          model.fail($sformatf("burst beat %0d answered %0d", beat, vif.s_rresp));
        if (vif.s_rlast != (beat == len))
          model.fail($sformatf("burst beat %0d of %0d has RLAST %b", beat, len + 1, vif.s_rlast));
        beats.push_back(vif.s_rdata[8*((addr+8*beat)%32)+:64]);
        beat++;
      end
      if (beat <= len) begin
        @(posedge vif.clk);
        if (++waited > 40000) model.fatal("host slave never ends the burst read");
      end
    end
    mmio.lock.put();
  endtask

  // A burst over the controller registers, and doorbell pairs in one 8-byte write
  task test_cov2_bar();
    hn_tb_host       pf;
    hn_tb_hq         cq;
    hn_tb_cmd        cmds[$];
    bit       [63:0] beats[$];
    bit       [63:0] single;
    int unsigned     tail;
    int unsigned     head;
    int              reg_events;
    int              value_events;
    pf = host_of(0);
    pf.enable();

    // Eight beats from CAP on, each its own access at its own qword
    model.step = "read burst over the register BAR";
    burst_read(0, 0, 0, 7, beats);
    if (beats.size() != 8) model.fail($sformatf("burst of 8 beats returned %0d", beats.size()));
    if (beats[0] != (64'h0000_0020_1403_0FFF | (64'(cfg.dstrd) << 32)))
      model.fail($sformatf("burst beat 0 reads CAP %h", beats[0]));
    if (beats[1] != 64'h0000_0000_0001_0300)
      model.fail($sformatf("burst beat 1 reads VS and INTMS %h", beats[1]));
    for (int b = 2; b < 8; b++) begin
      pf.reg_rd(8 * b, single, 8);
      if (beats[b] != single)
        model.fail($sformatf("burst beat %0d at %h reads %h, single read %h", b, 8 * b, beats[b],
                             single));
    end
    if (beats[2][63:32] == '0 || beats[3][63:32] != 64'(1))
      model.fail($sformatf("burst reads CC %h and CSTS %h of an enabled function",
                           beats[2][63:32], beats[3][63:32]));

    // The same burst on the MSI-X BAR covers entries 0 and 1, then the next two
    model.step = "read burst over the MSI-X table";
    burst_read(0, 1, 0, 3, beats);
    for (int b = 0; b < 4; b++) begin
      mmio.read(0, 1, 8 * b, single, 8);
      if (beats[b] != single)
        model.fail($sformatf("MSI-X burst beat %0d reads %h, single read %h", b, beats[b], single));
    end

    pf.create_cq(1, 4, 1, 1);
    pf.create_sq(1, 8, 1);
    cq = pf.cqs[1];
    if (pf.cq_db(1) != pf.sq_db(1) + 4 || pf.sq_db(1) % 8 != 0)
      model.fatal("the doorbell pair test needs DSTRD = 0");
    reg_events   = fw.count_events(hn_pkg::EVT_INVALID_DB_REG, 0);
    value_events = fw.count_events(hn_pkg::EVT_INVALID_DB_VALUE, 0);

    // SQ tail and an unchanged CQ head in one write
    model.step = "SQ tail in a doorbell pair";
    pf.hold_cq[1] = 1'b1;
    head = cq.head;
    for (int c = 0; c < 3; c++) begin
      cmds.push_back(pf.io_cmd(1, 8'h02, 512, PRP_SINGLE, 0));
      pf.prepare(cmds[c], tail);
    end
    mmio.write(0, 0, pf.sq_db(1), {32'(head), 32'(tail)}, 8);
    foreach (cmds[c]) pf.wait_done(cmds[c]);

    // The CQ of three entries is now full until its head doorbell, sent in a pair
    model.step = "CQ head in a doorbell pair";
    while (cq.head != (head + 3) % cq.size) @(posedge vif.clk);
    mmio.write(0, 0, pf.sq_db(1), {32'(cq.head), 32'(tail)}, 8);
    cmds.delete();
    for (int c = 0; c < 3; c++) begin
      cmds.push_back(pf.io_cmd(1, 8'h01, 1024, PRP_SINGLE, 0));
      pf.submit(cmds[c]);
    end
    foreach (cmds[c]) pf.wait_done(cmds[c], 20000);
    pf.hold_cq.delete(1);
    while (cq.head != (head + 6) % cq.size) @(posedge vif.clk);
    pf.reg_wr(pf.cq_db(1), cq.head);

    repeat (200) @(posedge vif.clk);
    if (fw.count_events(hn_pkg::EVT_INVALID_DB_REG, 0) != reg_events ||
        fw.count_events(hn_pkg::EVT_INVALID_DB_VALUE, 0) != value_events)
      model.fail("a doorbell pair posted an invalid doorbell event");
    traffic(pf, 1, 20, 3, 4);
  endtask

  // ==========================================================================
  // Stray back-end completions
  // ==========================================================================

  task stray_cpl(int unsigned tag);
    hn_pkg::be_cpl_t cpl;
    int              seen;
    int unsigned     waited;
    hn_tb_fw_event   evt;
    cpl.tag    = hn_pkg::tag_t'(tag);
    cpl.status = '0;
    cpl.dw0    = 32'hDEAD_0000 | tag;
    seen = fw.count_events(hn_pkg::EVT_STRAY_CPL);
    backend.cpl_q.push_back(cpl);
    waited = 0;
    while (fw.count_events(hn_pkg::EVT_STRAY_CPL) == seen && waited < 5000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (fw.count_events(hn_pkg::EVT_STRAY_CPL) != seen + 1) begin
      model.fail($sformatf("stray completion of tag %0d posted %0d events", tag,
                           fw.count_events(hn_pkg::EVT_STRAY_CPL) - seen));
      return;
    end
    foreach (fw.events[i]) if (fw.events[i].code == hn_pkg::EVT_STRAY_CPL) evt = fw.events[i];
    if (evt.func != 0 || evt.info != tag)
      model.fail($sformatf("stray completion of tag %0d: event function %0d info %h", tag,
                           evt.func, evt.info));
  endtask

  task test_cov2_stray();
    hn_tb_host   pf;
    hn_tb_cmd    aer;
    hn_tb_fw_cmd held;
    int unsigned waited;
    pf = host_of(0);
    pf.enable();
    pf.create_cq(1, 16, 1, 1);
    pf.create_sq(1, 16, 1);
    traffic(pf, 1, 10, 4, 4);
    drain();

    // A tag nobody holds
    model.step = "stray completion of a free tag";
    stray_cpl(cfg.num_tags - 1);

    // The tag of a request that firmware holds, which must stay held
    model.step = "stray completion of a tag firmware holds";
    aer = pf.admin_cmd(8'h0c);
    aer.check_status = 0;
    pf.submit(aer);
    waited = 0;
    while (fw.held_aer.size() == 0 && waited < 20000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (fw.held_aer.size() == 0) model.fatal("firmware never holds the event request");
    held = fw.held_aer[0];
    stray_cpl(held.tag);
    repeat (500) @(posedge vif.clk);
    if (aer.completed) model.fail("a stray back-end completion completed a firmware command");

    // The held request is answered by the next doorbell error, and I/O goes on
    model.step = "held request after the stray completion";
    pf.reg_wr(pf.sq_db(5), 1);
    pf.wait_done(aer);
    if (aer.cqe_dw0[23:16] != 8'h01)
      model.fail($sformatf("event request completed with %h", aer.cqe_dw0));
    traffic(pf, 1, 20, 6, 4);
  endtask

  // ==========================================================================
  // Invalid doorbell events against a full event FIFO
  // ==========================================================================

  task test_cov2_evt_drop();
    hn_tb_host   pf;
    hn_tb_cmd    cmd;
    bit   [31:0] count;
    int          seen;
    int          taken;
    int unsigned writes;
    pf = host_of(0);
    pf.enable();
    pf.create_cq(1, 16, 1, 1);
    pf.create_sq(1, 16, 1);

    // Firmware stops reading events, and bad doorbells fill the FIFO and go on
    model.step = "bad doorbells against a full event FIFO";
    fw.stop = 1'b1;
    repeat (100) @(posedge vif.clk);
    seen   = fw.count_events(hn_pkg::EVT_INVALID_DB_REG, 0);
    writes = 80;
    for (int w = 0; w < writes; w++) pf.reg_wr(pf.sq_db(5), 1);
    repeat (200) @(posedge vif.clk);
    fw.rd(hn_regs_pkg::FW_EVT_STATUS, count);
    if (count[6:0] != 7'd64)
      model.fail($sformatf("FW_EVT_STATUS counts %0d events after %0d bad doorbells", count[6:0],
                           writes));

    // The doorbell path is not held by the full FIFO
    model.step = "I/O with the event FIFO full";
    cmd = pf.io_cmd(1, 8'h02, 2048, PRP_SINGLE, 0);
    pf.submit(cmd);
    pf.wait_done(cmd, 20000);

    // Firmware drains what was posted; the rest was dropped
    model.step = "firmware drains the events";
    fw.stop = 1'b0;
    repeat (3000) @(posedge vif.clk);
    taken = fw.count_events(hn_pkg::EVT_INVALID_DB_REG, 0) - seen;
    $display("[%0d] %s: %0d bad doorbells, %0d events posted", model.cycle, cfg.test_name, writes,
             taken);
    if (taken < 64 || taken >= writes)
      model.fail($sformatf("%0d bad doorbells against a full FIFO gave %0d events", writes, taken));
    fw.rd(hn_regs_pkg::FW_EVT_STATUS, count);
    if (count[6:0] != 0) model.fail($sformatf("FW_EVT_STATUS counts %0d after the drain", count[6:0]));

    // Events are posted again once there is room
    seen = fw.count_events(hn_pkg::EVT_INVALID_DB_VALUE, 0);
    pf.reg_wr(pf.sq_db(1), 16);
    wait_event(hn_pkg::EVT_INVALID_DB_VALUE, 0, seen);
    traffic(pf, 1, 20, 6, 4);
  endtask

  // ==========================================================================
  // SQ deletion overtaken by an FLR
  // ==========================================================================

  // Returns at the first read of FW_QCMD_STATUS that shows done or refused
  task watch_qcmd_end(output bit [31:0] status, input int unsigned limit);
    int unsigned waited;
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (!(vif.psel && vif.penable && vif.pready && !vif.pwrite &&
                 vif.paddr == hn_regs_pkg::FW_QCMD_STATUS &&
                 (vif.prdata[hn_regs_pkg::QCMD_DONE_BIT] ||
                  vif.prdata[hn_regs_pkg::QCMD_REFUSED_BIT])) && waited < limit);
    status = (waited < limit) ? vif.prdata : 32'h0;
  endtask

  task test_cov2_del_flr();
    hn_tb_host              pf;
    hn_tb_host              vf;
    hn_tb_cmd               cmd;
    process                 deleter;
    bit              [31:0] qstatus;
    int unsigned            waited;
    int                     seen;
    longint unsigned        stale   [$];
    int unsigned            del_delay;
    bit                     load_ended;
    if (!$value$plusargs("HN_DEL_DELAY=%d", del_delay)) del_delay = 16;
    fw.assign_vf(1, 4, 4);
    pf = host_of(0);
    vf = host_of(1);
    pf.enable();
    pf.create_cq(1, 64, 1, 1);
    pf.create_sq(1, 64, 1);
    vf.enable();
    vf.create_cq(1, 16, 1, 1);
    vf.create_sq(1, 16, 1);
    vf.create_sq(2, 16, 1);
    traffic(vf, 1, 10, 4, 4);

    // Two held commands take every tag of the secondary, so SQ 1 stays listed
    model.step = "SQ 1 listed with no tag to fetch into";
    set_tag_limit(1, 2);
    backend.hold_queue[hn_tb_model::q_key(1, 2)] = 1'b1;
    for (int c = 0; c < 2; c++) begin
      cmd = vf.io_cmd(2, 8'h02, 1024, PRP_SINGLE, 0);
      vf.submit(cmd);
    end
    repeat (300) @(posedge vif.clk);
    for (int c = 0; c < 3; c++) begin
      cmd = vf.io_cmd(1, 8'h02, 1024, PRP_SINGLE, 0);
      vf.submit(cmd);
    end
    load_ended = 1'b0;
    fork
      begin
        traffic(pf, 1, 300, 60, 1);
        load_ended = 1'b1;
      end
    join_none
    repeat (300) @(posedge vif.clk);
    fork
      begin
        deleter = process::self();
        vf.delete_sq(1);
      end
    join_none
    wait_qcmd_go(hn_pkg::QCMD_DELETE_SQ, 1, 1);
    repeat (del_delay) @(posedge vif.clk);

    // The FLR clears the function while the deletion is still pending
    model.step = "FLR of function 1 during the SQ deletion";
    seen = fw.count_events(hn_pkg::EVT_RESET_DONE, 1);
    vf.alive = 0;
    mmio.lock.get();
    if (deleter != null) deleter.kill();
    mmio.lock.put();
    model.fence(1);
    vif.flr[1] <= 1'b1;
    @(posedge vif.clk);
    vif.flr[1] <= 1'b0;
    backend.hold_queue.delete(hn_tb_model::q_key(1, 2));
    fork
      watch_qcmd_end(qstatus, 100000);
      begin
        waited = 0;
        do begin
          @(posedge vif.clk);
          waited++;
        end while (!vif.flr_done[1] && waited < 100000);
      end
    join
    if (!vif.flr_done[1]) model.fatal("flr_done_o of function 1 never pulses");
    // A deletion checked after the fence ends with Invalid Queue Identifier, and one checked
    // before it with Success
    if (!qstatus[hn_regs_pkg::QCMD_DONE_BIT] || qstatus[hn_regs_pkg::QCMD_REFUSED_BIT] ||
        !(qstatus[hn_regs_pkg::QCMD_STATUS_LSB+:11] inside {11'h0,
          {hn_pkg::SCT_CMD_SPECIFIC, hn_pkg::SC_INVALID_QID}}))
      model.fail($sformatf("SQ deletion overtaken by the FLR ends with status word %h", qstatus));
    $display("[%0d] %s: FLR took %0d cycles, deletion status word %h", model.cycle,
             cfg.test_name, waited, qstatus);
    wait_event(hn_pkg::EVT_RESET_DONE, 1, seen);
    wait (load_ended);

    model.clear_function(1);
    model.unfence(1);
    foreach (model.cqe_count[k]) if ((k >> 16) == 1) stale.push_back(k);
    foreach (stale[i]) begin
      model.cqe_count.delete(stale[i]);
      if (model.msg_count.exists(stale[i])) model.msg_count.delete(stale[i]);
    end
    host.delete(1);

    // The cleared slots are free again, and both functions run
    model.step = "function 1 after the FLR";
    set_tag_limit(1, cfg.num_tags);
    vf = host_of(1);
    vf.enable();
    vf.create_cq(1, 16, 1, 1);
    vf.create_sq(1, 16, 1);
    fork
      traffic(vf, 1, 20, 6, 4);
      traffic(pf, 1, 20, 6, 4);
    join
  endtask

  // ==========================================================================
  // Every event source waiting on a full event FIFO
  // ==========================================================================

  task test_cov2_full_hold();
    hn_tb_host          pf;
    hn_tb_host          vf[4];
    hn_tb_cmd           fetch_cmd;
    hn_tb_cmd           write_cmd;
    hn_pkg::be_cpl_t    cpl;
    bit          [31:0] count;
    bit          [31:0] csts;
    int unsigned        cycles;
    int                 fetch_seen;
    int                 write_seen;
    int                 stray_seen;
    int                 disable_seen;
    int                 done_seen;
    bit                 reset_ended;
    pf = host_of(0);
    pf.enable();
    pf.create_cq(1, 16, 1, 1);
    pf.create_sq(1, 16, 1);
    for (int f = 1; f <= 3; f++) begin
      fw.assign_vf(f, 3, 2);
      vf[f] = host_of(f);
      vf[f].enable();
      vf[f].create_cq(1, 32, 1, 1);
      vf[f].create_sq(1, 16, 1);
      io_one(vf[f], 1, 8'h02, 2048, 0);
    end
    fetch_seen   = fw.count_events(hn_pkg::EVT_SQE_FETCH_ERROR, 1);
    write_seen   = fw.count_events(hn_pkg::EVT_CQE_WRITE_ERROR, 2);
    stray_seen   = fw.count_events(hn_pkg::EVT_STRAY_CPL);
    disable_seen = fw.count_events(hn_pkg::EVT_CC_DISABLE, 3);
    done_seen    = fw.count_events(hn_pkg::EVT_RESET_DONE, 3);

    // Firmware stops reading events, and bad doorbells fill the FIFO
    model.step = "event FIFO filled by bad doorbells";
    fw.stop = 1'b1;
    repeat (100) @(posedge vif.clk);
    for (int w = 0; w < 70; w++) pf.reg_wr(pf.sq_db(5), 1);
    repeat (200) @(posedge vif.clk);
    fw.rd(hn_regs_pkg::FW_EVT_STATUS, count);
    if (count[6:0] != 7'd64)
      model.fail($sformatf("FW_EVT_STATUS counts %0d events after 70 bad doorbells", count[6:0]));

    // Fetch error, CQE write error, controller reset and stray completion behind it
    model.step = "one event of each source behind the full FIFO";
    mem.inject_error(vf[1].sqs[1].region.base, hn_pkg::AXI_RESP_SLVERR);
    fetch_cmd = vf[1].io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
    vf[1].submit(fetch_cmd);
    mem.inject_error(vf[2].cqs[1].region.base, hn_pkg::AXI_RESP_DECERR);
    write_cmd = vf[2].io_cmd(1, 8'h02, 1024, PRP_SINGLE, 0);
    vf[2].submit(write_cmd);
    vf[3].alive = 0;
    reset_ended = 1'b0;
    fork
      begin
        ctrl_reset(vf[3], cycles);
        reset_ended = 1'b1;
      end
    join_none
    cpl.tag    = hn_pkg::tag_t'(cfg.num_tags - 1);
    cpl.status = '0;
    cpl.dw0    = '0;
    backend.cpl_q.push_back(cpl);
    repeat (1500) @(posedge vif.clk);
    cpl.tag = hn_pkg::tag_t'(cfg.num_tags - 2);
    backend.cpl_q.push_back(cpl);
    repeat (500) @(posedge vif.clk);
    fw.rd(hn_regs_pkg::FW_EVT_STATUS, count);
    if (count[6:0] != 7'd64)
      model.fail($sformatf("FW_EVT_STATUS counts %0d events with the FIFO held full", count[6:0]));
    if (fw.count_events(hn_pkg::EVT_SQE_FETCH_ERROR, 1) != fetch_seen)
      model.fail("an event was taken while firmware was stopped");

    // Firmware drains the FIFO, and every held event follows
    model.step = "held events after the drain";
    fw.stop = 1'b0;
    wait_event(hn_pkg::EVT_SQE_FETCH_ERROR, 1, fetch_seen);
    wait_event(hn_pkg::EVT_CQE_WRITE_ERROR, 2, write_seen);
    wait_event(hn_pkg::EVT_CC_DISABLE, 3, disable_seen);
    wait_event(hn_pkg::EVT_RESET_DONE, 3, done_seen);
    wait_event(hn_pkg::EVT_STRAY_CPL, 0, stray_seen + 1);
    mem.clear_errors();
    if (last_info(hn_pkg::EVT_SQE_FETCH_ERROR, 1) != 1)
      model.fail($sformatf("SQE fetch error event has info %h, expected SQ 1",
                           last_info(hn_pkg::EVT_SQE_FETCH_ERROR, 1)));
    if (last_info(hn_pkg::EVT_CQE_WRITE_ERROR, 2) != 1)
      model.fail($sformatf("CQE write error event has info %h, expected SQ 1",
                           last_info(hn_pkg::EVT_CQE_WRITE_ERROR, 2)));
    if (last_info(hn_pkg::EVT_RESET_DONE, 3) != 0)
      model.fail($sformatf("EVT_RESET_DONE of function 3 has info %h, expected a controller reset",
                           last_info(hn_pkg::EVT_RESET_DONE, 3)));
    read_csts(1, csts);
    if (!csts[hn_regs_pkg::CSTS_CFS_BIT]) model.fail("CSTS.CFS of VF 1 is 0 after its fetch error");
    read_csts(2, csts);
    if (!csts[hn_regs_pkg::CSTS_CFS_BIT]) model.fail("CSTS.CFS of VF 2 is 0 after its write error");
    wait (reset_ended);

    // Controller resets clear the fatal states, and every function runs again
    model.step = "functions after the held events";
    for (int f = 1; f <= 2; f++) begin
      vf[f].alive = 0;
      ctrl_reset(vf[f], cycles);
      check_after_ctrl_reset(vf[f]);
    end
    for (int f = 1; f <= 3; f++) begin
      forget_function(f);
      vf[f] = host_of(f);
      vf[f].enable();
      vf[f].create_cq(1, 32, 1, 1);
      vf[f].create_sq(1, 16, 1);
      traffic(vf[f], 1, 10, 4, 4);
    end
    traffic(pf, 1, 20, 6, 4);
  endtask

  // ==========================================================================
  // Host memory errors answered after an FLR has fenced the function
  // ==========================================================================

  // Returns at the AR or AW handshake of the function on the page of base
  task wait_host_access(bit write, int unsigned func, longint unsigned base);
    int unsigned waited;
    bit          hit;
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
      if (write)
        hit = vif.m_awvalid && vif.m_awready && vif.m_awuser == func &&
            (vif.m_awaddr >> 12) == (base >> 12);
      else
        hit = vif.m_arvalid && vif.m_arready && vif.m_aruser == func &&
            (vif.m_araddr >> 12) == (base >> 12);
    end while (!hit && waited < 20000);
    if (!hit) model.fatal($sformatf("no host %s of function %0d at %h", write ? "write" : "read",
                                    func, base));
  endtask

  task test_cov2_quiet();
    hn_tb_host          pf;
    hn_tb_host          vf[3];
    hn_tb_cmd           cmd;
    int unsigned        cycles;
    int                 seen;
    int                 done_seen;
    pf = host_of(0);
    pf.enable();
    pf.create_cq(1, 16, 1, 1);
    pf.create_sq(1, 16, 1);
    for (int f = 1; f <= 2; f++) begin
      fw.assign_vf(f, 3, 2);
      vf[f] = host_of(f);
      vf[f].enable();
      vf[f].create_cq(1, 32, 1, 1);
      vf[f].create_sq(1, 16, 1);
      io_one(vf[f], 1, 8'h02, 2048, 0);
    end

    for (int f = 1; f <= 2; f++) begin
      longint unsigned page;
      int unsigned     code;

      // The read of the SQE, or the write of the CQE, fails after the FLR has started
      model.step = $sformatf("host memory error of function %0d answered after its fence", f);
      code = (f == 1) ? hn_pkg::EVT_SQE_FETCH_ERROR : hn_pkg::EVT_CQE_WRITE_ERROR;
      page = (f == 1) ? vf[f].sqs[1].region.base : vf[f].cqs[1].region.base;
      seen = fw.count_events(code, f);
      done_seen = fw.count_events(hn_pkg::EVT_RESET_DONE, f);
      mem.inject_error(page, hn_pkg::AXI_RESP_SLVERR);
      cmd = vf[f].io_cmd(1, (f == 1) ? 8'h00 : 8'h02, (f == 1) ? 0 : 512, PRP_SINGLE, 0);
      vf[f].submit(cmd);
      wait_host_access(f == 2, f, page);
      vf[f].alive = 0;
      model.fence(f);
      flr(f, cycles);
      wait_event(hn_pkg::EVT_RESET_DONE, f, done_seen);
      repeat (1000) @(posedge vif.clk);
      mem.clear_errors();

      // No fatal status and no error event for a function being reset
      if (fw.count_events(code, f) != seen)
        model.fail($sformatf("function %0d: error event %0d for an access answered after its fence",
                             f, code));
      if (last_info(hn_pkg::EVT_RESET_DONE, f) != 1)
        model.fail($sformatf("EVT_RESET_DONE of function %0d has info %h, expected an FLR", f,
                             last_info(hn_pkg::EVT_RESET_DONE, f)));
      $display("[%0d] %s: FLR of function %0d took %0d cycles", model.cycle, cfg.test_name, f,
               cycles);
      forget_function(f);
      vf[f] = host_of(f);
      vf[f].enable();
      vf[f].create_cq(1, 32, 1, 1);
      vf[f].create_sq(1, 16, 1);
      traffic(vf[f], 1, 10, 4, 4);
    end
    traffic(pf, 1, 20, 6, 4);
  endtask

  // ==========================================================================
  // Read of a fenced function answered by the host master behind a burst
  // ==========================================================================

  task test_cov2_local_read();
    hn_tb_host          pf;
    hn_tb_host          vf;
    hn_tb_cmd           cmd;
    int unsigned        cycles;
    int unsigned        saved_ready;
    int unsigned        saved_valid;
    int                 done_seen;
    int                 fetch_seen;
    int unsigned        reads;
    int unsigned        late_reads;
    bit                 flr_ended;
    pf = host_of(0);
    vf = host_of(1);
    fw.assign_vf(1, 3, 2);
    pf.enable();
    pf.create_cq(1, 16, 1, 1);
    pf.create_sq(1, 16, 1);
    vf.enable();
    vf.create_cq(1, 32, 1, 1);
    vf.create_sq(1, 16, 1);
    io_one(vf, 1, 8'h01, 4096, 0);

    // Data reads of the secondary return slowly, and then no AR is taken
    model.step = "data reads of function 1 held at the host master";
    saved_ready = cfg.ready_pct;
    saved_valid = cfg.valid_pct;
    cfg.valid_pct = 10;
    for (int c = 0; c < 8; c++) begin
      cmd = vf.io_cmd(1, 8'h01, 4096, PRP_SINGLE, 0);
      vf.submit(cmd);
    end
    reads = 0;
    while (reads < 6) begin
      @(posedge vif.clk);
      if (vif.m_arvalid && vif.m_arready && vif.m_aruser == 1 && vif.m_arlen != 0) reads++;
    end
    cfg.ready_pct = 0;
    repeat (100) @(posedge vif.clk);

    // The FLR fences the reads still waiting in the units
    model.step = "FLR of function 1 with reads waiting";
    done_seen  = fw.count_events(hn_pkg::EVT_RESET_DONE, 1);
    fetch_seen = fw.count_events(hn_pkg::EVT_SQE_FETCH_ERROR, 1);
    vf.alive = 0;
    model.fence(1);
    late_reads = 0;
    flr_ended  = 1'b0;
    fork
      begin
        flr(1, cycles);
        flr_ended = 1'b1;
      end
      begin
        repeat (20) @(posedge vif.clk);
        cfg.ready_pct = saved_ready;
      end
      while (!flr_ended) begin
        @(posedge vif.clk);
        if (vif.m_arvalid && vif.m_arready && vif.m_aruser == 1) late_reads++;
      end
    join

    // Only the read already presented at the port before the fence may be taken
    if (late_reads > 1)
      model.fail($sformatf("%0d host reads of function 1 taken during its FLR", late_reads));
    cfg.valid_pct = saved_valid;
    wait_event(hn_pkg::EVT_RESET_DONE, 1, done_seen);
    if (last_info(hn_pkg::EVT_RESET_DONE, 1) != 1)
      model.fail($sformatf("EVT_RESET_DONE of function 1 has info %h, expected an FLR",
                           last_info(hn_pkg::EVT_RESET_DONE, 1)));
    if (fw.count_events(hn_pkg::EVT_SQE_FETCH_ERROR, 1) != fetch_seen)
      model.fail("a read answered for a fenced function posted an SQE fetch error");
    $display("[%0d] %s: FLR took %0d cycles", model.cycle, cfg.test_name, cycles);

    forget_function(1);
    vf = host_of(1);
    vf.enable();
    vf.create_cq(1, 32, 1, 1);
    vf.create_sq(1, 16, 1);
    fork
      traffic(vf, 1, 20, 6, 4);
      traffic(pf, 1, 20, 6, 4);
    join
  endtask

  // ==========================================================================
  // Give-back of a slow SQE read after its SQ and CQ are deleted
  // ==========================================================================

  task test_cov2_late_give_back();
    hn_tb_host          pf;
    hn_tb_cmd           cmd;
    int unsigned        commands;
    longint             start;
    pf = host_of(0);
    pf.enable();
    fw.park_cap(0, 1);
    pf.create_cq(1, 16, 1, 1);
    pf.create_sq(1, 16, 1);
    io_one(pf, 1, 8'h02, 512, 0);

    // The grant fills the cap of CQ 1, and its SQE read is held by the host
    model.step = "SQE read of SQ 1 held by the host";
    axi.slow_func   = 0;
    axi.slow_qid    = 1;
    axi.slow_cycles = 6000;
    commands = backend.commands;
    start = model.cycle;
    cmd = pf.io_cmd(1, 8'h02, 512, PRP_SINGLE, 0);
    pf.submit(cmd);
    repeat (200) @(posedge vif.clk);

    // Both queues are deleted while the read is out
    model.step = "SQ 1 and CQ 1 deleted with an SQE read out";
    pf.delete_sq(1);
    pf.delete_cq(1);
    $display("[%0d] %s: SQ 1 and CQ 1 deleted %0d cycles after the submission", model.cycle,
             cfg.test_name, model.cycle - start);
    while (model.cycle - start < 7000) @(posedge vif.clk);
    repeat (500) @(posedge vif.clk);
    if (backend.commands != commands || cmd.dispatched || cmd.completed)
      model.fail("an SQE read after its SQ was deleted became a command");
    forget_sq(0, 1);

    // The slot is created again with an empty charge, so the cap of 1 still passes I/O
    model.step = "queues created again after the late give-back";
    pf.create_cq(1, 16, 1, 1);
    pf.create_sq(1, 16, 1);
    traffic(pf, 1, 20, 4, 4);
    fw.park_cap(0, cfg.num_tags / 4);
    traffic(pf, 1, 20, 6, 4);
  endtask
