// ============================================================================
// hn_tb_tests_cov3.svh : directed tests for the remaining cover points
// ============================================================================

  task run_cov3_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_cov3_del_clear":    test_cov3_del_clear();
      "top_cov3_unlink_clear": test_cov3_unlink_clear();
      default:                 found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Function clear during a pending SQ deletion
  // ==========================================================================

  // Lets the back end complete the commands it holds for one SQ
  function void release_held(int unsigned func, int unsigned qid);
    backend.hold_queue.delete(hn_tb_model::q_key(func, qid));
    foreach (backend.tags[t]) begin
      if (backend.tags[t].func == func && backend.tags[t].qid == qid && backend.tags[t].held) begin
        backend.tags[t].held = 0;
        if (backend.tags[t].all_requested && backend.tags[t].chunks_open == 0)
          backend.queue_cpl(backend.tags[t]);
      end
    end
  endfunction

  // The back end holds two commands of VF 1 SQ 1, so the deletion of that SQ
  // waits for its drain. An FLR of VF 2 clears VF 2 in the queue contexts
  // meanwhile. The FLR must end while the deletion still waits, and the
  // deletion must end with success only after the back end completes the
  // held commands, whose CQEs are discarded.
  task test_cov3_del_clear();
    hn_tb_host          vf1;
    hn_tb_host          vf2;
    hn_tb_cmd           cmd;
    hn_tb_cmd           held[$];
    bit          [31:0] qstatus;
    bit                 deleted;
    bit                 ended;
    longint             go_cycle;
    longint             reset_end;
    int unsigned        cycles;
    int                 seen_done;
    fw.assign_vf(1, 4, 4);
    fw.assign_vf(2, 2, 2);
    vf1 = host_of(1);
    vf2 = host_of(2);
    vf1.enable();
    vf1.create_cq(1, 16, 1, 1);
    vf1.create_sq(1, 16, 1);
    vf1.create_sq(2, 16, 1);
    vf2.enable();
    vf2.create_cq(1, 16, 1, 1);
    vf2.create_sq(1, 16, 1);
    fork
      traffic(vf1, 1, 10, 4, 4);
      traffic(vf2, 1, 10, 4, 4);
    join

    // Two commands of SQ 1 held by the back end
    model.step = "commands of VF 1 SQ 1 held by the back end";
    backend.hold_queue[hn_tb_model::q_key(1, 1)] = 1'b1;
    for (int c = 0; c < 2; c++) begin
      cmd = vf1.io_cmd(1, 8'h02, 1024, PRP_SINGLE, 0);
      vf1.submit(cmd);
      held.push_back(cmd);
    end
    repeat (2000) @(posedge vif.clk);
    foreach (held[i]) begin
      if (!held[i].dispatched || held[i].completed)
        model.fatal($sformatf("VF 1 CID %0d is not held by the back end", held[i].cid));
    end

    // The deletion waits for the drain of SQ 1
    model.step = "deletion of VF 1 SQ 1 waits for its commands";
    deleted = 1'b0;
    ended   = 1'b0;
    fork
      begin
        vf1.delete_sq(1);
        deleted = 1'b1;
      end
      begin
        watch_qcmd_end(qstatus, 400000);
        ended = 1'b1;
      end
    join_none
    wait_qcmd_go(hn_pkg::QCMD_DELETE_SQ, 1, 1);
    go_cycle = model.cycle;
    repeat (200) @(posedge vif.clk);
    if (ended || deleted) model.fatal("the deletion of VF 1 SQ 1 ended with its commands held");

    // VF 2 is reset and cleared while the deletion waits. flr_done_o pulses
    // only after the clear of the function in the queue contexts.
    seen_done = fw.count_events(hn_pkg::EVT_RESET_DONE, 2);
    vf2.alive = 0;
    model.fence(2);
    flr(2, cycles);
    reset_end = model.cycle;
    if (ended || deleted) begin
      model.fail("the deletion of VF 1 SQ 1 ended at the clear of VF 2, before its drain");
    end
    foreach (held[i]) begin
      if (held[i].completed)
        model.fail($sformatf("held VF 1 CID %0d completed during the FLR of VF 2", held[i].cid));
    end
    $display("[%0d] %s: FLR of VF 2 took %0d cycles and ended %0d cycles after the deletion's go",
             model.cycle, cfg.test_name, cycles, reset_end - go_cycle);

    // The back end completes the held commands, and then the deletion ends
    model.step = "held commands of VF 1 SQ 1 let go";
    repeat (500) @(posedge vif.clk);
    if (ended || deleted) model.fail("the deletion of VF 1 SQ 1 ended before its drain");
    release_held(1, 1);
    while (!deleted && model.cycle < reset_end + 40000) @(posedge vif.clk);
    if (!ended || !deleted) model.fatal("the deletion of VF 1 SQ 1 never ended");
    foreach (held[i]) begin
      if (held[i].completed)
        model.fail($sformatf("VF 1 CID %0d of the deleted SQ 1 completed to the host", held[i].cid));
    end
    foreach (backend.tags[t]) begin
      if (backend.tags[t].func == 1 && backend.tags[t].qid == 1)
        model.fail($sformatf("tag %0d of the deleted VF 1 SQ 1 is still open", t));
    end
    forget_sq(1, 1);
    if (!qstatus[hn_regs_pkg::QCMD_DONE_BIT] || qstatus[hn_regs_pkg::QCMD_REFUSED_BIT] ||
        qstatus[hn_regs_pkg::QCMD_STATUS_LSB+:11] != 11'h0)
      model.fail($sformatf("deletion of VF 1 SQ 1 ends with status word %h", qstatus));
    wait_event(hn_pkg::EVT_RESET_DONE, 2, seen_done);
    if (last_info(hn_pkg::EVT_RESET_DONE, 2) != int'(hn_regs_pkg::RESET_KIND_FLR))
      model.fail($sformatf("EVT_RESET_DONE of VF 2 has info %h, expected an FLR",
                           last_info(hn_pkg::EVT_RESET_DONE, 2)));
    forget_function(2);

    // VF 1 keeps SQ 2, and VF 2 runs again
    model.step = "VF 1 SQ 2 and VF 2 after the deletion";
    vf2 = host_of(2);
    vf2.enable();
    vf2.create_cq(1, 16, 1, 1);
    vf2.create_sq(1, 16, 1);
    fork
      traffic(vf1, 2, 20, 6, 4);
      traffic(vf2, 1, 20, 6, 4);
    join
  endtask

  // ==========================================================================
  // Clear of the deleted SQ's own function before its unlink
  // ==========================================================================

  // Writes the commands into one SQ and rings its doorbell once
  task submit_at_once(hn_tb_host h, int unsigned sqid, int unsigned count, ref hn_tb_cmd cmds[$]);
    hn_tb_cmd    cmd;
    int unsigned tail;
    for (int c = 0; c < count; c++) begin
      cmd = h.io_cmd(sqid, 8'h02, 512, PRP_SINGLE, 0);
      h.prepare(cmd, tail);
      cmds.push_back(cmd);
    end
    h.reg_wr(h.sq_db(sqid), tail);
  endtask

  function bit sq_read_since(int unsigned func, int unsigned qid, longint cycle);
    longint unsigned key;
    key = hn_tb_model::q_key(func, qid);
    return model.last_sq_read.exists(key) && model.last_sq_read[key] >= cycle;
  endfunction

  // The arbiter pops a deleted SQ that is still listed as soon as a pop can
  // start, and a pop waits while the grant register is full. The host parks
  // every SQE read of VFs 2 and 3, which then hold all 16 fetch slots at the
  // reset slot limits, and a grant of VF 4 waits for a slot. I/O reads hold
  // at most 15 slots, so each holder first parks two admin reads and then
  // six I/O reads, which leaves the I/O room open for VF 4. VF 1 SQ 1 is
  // listed with no tag to fetch into, and firmware deletes it. The deletion
  // must still wait with SQ 1 holding no tag, and end with success after the
  // FLR of VF 1 and before VF 4 SQ 1 is read. Every parked command and the
  // waiting one must complete once the host answers.
  task test_cov3_unlink_clear();
    localparam int unsigned Holders   = 2;
    localparam int unsigned FillDepth = 32;
    hn_tb_host          vf1;
    hn_tb_host          vf4;
    hn_tb_host          holder    [Holders];
    hn_tb_cmd           cmd;
    hn_tb_cmd           listed    [$];
    hn_tb_cmd           parked    [$];
    hn_tb_cmd           admin_parked[$];
    hn_tb_cmd           waiting;
    hn_tb_cmd           delete_cmd;
    hn_tb_fw_cmd        delete_req;
    bit          [15:0] qstatus;
    bit                 ended;
    longint             fill_start;
    longint             wait_start;
    longint             go_cycle;
    longint             flr_start;
    longint             end_cycle;
    int unsigned        cycles;
    int unsigned        waited;
    int unsigned        prior;
    int                 seen_done;

    // Functions and queues
    for (int unsigned f = 1; f <= 4; f++) fw.assign_vf(f, 4, 4);
    vf1 = host_of(1);
    vf1.enable();
    vf1.create_cq(1, 16, 1, 1);
    vf1.create_sq(1, 16, 1);
    for (int h = 0; h < Holders; h++) begin
      holder[h] = host_of(2 + h);
      holder[h].enable();
      holder[h].create_cq(1, 64, 1, 1);
      holder[h].create_cq(2, 64, 1, 1);
      holder[h].create_sq(1, 64, 1);
      holder[h].create_sq(2, 64, 2);
    end
    vf4 = host_of(4);
    vf4.enable();
    vf4.create_cq(1, 16, 1, 1);
    vf4.create_sq(1, 16, 1);
    fork
      traffic(vf1, 1, 10, 4, 4);
      traffic(holder[0], 1, 10, 4, 4);
      traffic(holder[1], 2, 10, 4, 4);
      traffic(vf4, 1, 10, 4, 4);
    join

    // A tag limit of 2 leaves VF 1 only its admin reserve, so SQ 1 stays listed
    model.step = "VF 1 SQ 1 listed with no tag to fetch into";
    set_tag_limit(1, 2);
    for (int c = 0; c < 3; c++) begin
      cmd = vf1.io_cmd(1, 8'h02, 1024, PRP_SINGLE, 0);
      vf1.submit(cmd);
      listed.push_back(cmd);
    end

    // Firmware keeps the Delete SQ until the fetch slots are full
    model.step = "Delete SQ of VF 1 SQ 1 taken by firmware";
    prior = fw.held_cmds.size();
    fw.hold_admin[(1<<8)|8'h00] = 1;
    delete_cmd = vf1.admin_cmd(8'h00);
    delete_cmd.sqe_dw[10] = 1;
    vf1.submit(delete_cmd);
    waited = 0;
    while (fw.held_cmds.size() == prior && waited < 20000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (fw.held_cmds.size() == prior) model.fatal("firmware never received the Delete SQ of VF 1");
    delete_req = fw.held_cmds[$];
    foreach (listed[i]) begin
      if (listed[i].dispatched)
        model.fatal($sformatf("VF 1 SQ 1 CID %0d was fetched with no tag left", listed[i].cid));
    end

    // Parked SQE reads of VFs 2 and 3 take every fetch slot
    model.step = "every fetch slot held by VFs 2 and 3";
    fill_start = model.cycle;
    for (int h = 0; h < Holders; h++) axi.park_sqe[2 + h] = 1'b1;
    for (int h = 0; h < Holders; h++) begin
      for (int c = 0; c < 2; c++) begin
        cmd = holder[h].admin_cmd(8'h0a);
        cmd.sqe_dw[10] = 8'h07;
        holder[h].submit(cmd);
        admin_parked.push_back(cmd);
      end
    end
    waited = 0;
    while (axi.parked.size() < 2 * Holders && waited < 20000) begin
      @(posedge vif.clk);
      waited++;
    end
    for (int h = 0; h < Holders; h++) begin
      for (int unsigned q = 1; q <= 2; q++) submit_at_once(holder[h], q, FillDepth, parked);
    end
    waited = 0;
    while (axi.parked.size() < 16 && waited < 20000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (axi.parked.size() != 16)
      model.fatal($sformatf("%0d SQE reads of VFs 2 and 3 parked, expected 16", axi.parked.size()));
    $display("[%0d] %s: 16 SQE reads parked %0d cycles after the first doorbell", model.cycle,
             cfg.test_name, model.cycle - fill_start);

    // A grant of VF 4 waits for a fetch slot
    model.step = "grant of VF 4 waits for a fetch slot";
    wait_start = model.cycle;
    waiting = vf4.io_cmd(1, 8'h02, 512, PRP_SINGLE, 0);
    vf4.submit(waiting);
    repeat (300) @(posedge vif.clk);
    if (sq_read_since(4, 1, wait_start))
      model.fatal("VF 4 SQ 1 was read with every fetch slot held");

    // The deletion waits for its unlink alone, since SQ 1 holds no tag
    model.step = "deletion of VF 1 SQ 1 waits for its unlink";
    ended = 1'b0;
    fork
      begin
        fw.qcmd(delete_req, hn_pkg::QCMD_DELETE_SQ, 1, 0, 0, 0, 0, 0, 0, 0, qstatus);
        end_cycle = model.cycle;
        ended     = 1'b1;
      end
    join_none
    wait_qcmd_go(hn_pkg::QCMD_DELETE_SQ, 1, 1);
    go_cycle = model.cycle;
    repeat (500) @(posedge vif.clk);
    if (ended) model.fatal("the deletion of VF 1 SQ 1 ended before the clear of VF 1");
    foreach (backend.tags[t]) begin
      if (backend.tags[t].func == 1 && backend.tags[t].qid == 1)
        model.fatal($sformatf("tag %0d of VF 1 SQ 1 is open at the deletion", t));
    end

    // The FLR of VF 1 clears the function while the deletion waits
    seen_done = fw.count_events(hn_pkg::EVT_RESET_DONE, 1);
    vf1.alive = 0;
    model.fence(1);
    flr_start = model.cycle;
    flr(1, cycles);
    waited = 0;
    while (!ended && waited < 20000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (!ended) model.fatal("the deletion of VF 1 SQ 1 never ended after the FLR of VF 1");
    if (qstatus != 16'h0)
      model.fail($sformatf("deletion of VF 1 SQ 1 ends with status %h, expected success", qstatus));
    if (sq_read_since(4, 1, wait_start))
      model.fail("VF 4 SQ 1 was read before the deletion of VF 1 SQ 1 ended");
    foreach (listed[i]) begin
      if (listed[i].dispatched || listed[i].completed)
        model.fail($sformatf("VF 1 SQ 1 CID %0d of the deleted SQ reached the back end",
                             listed[i].cid));
    end
    foreach (backend.tags[t]) begin
      if (backend.tags[t].func == 1)
        model.fail($sformatf("tag %0d of VF 1 is still open after its FLR", t));
    end
    wait_event(hn_pkg::EVT_RESET_DONE, 1, seen_done);
    if (last_info(hn_pkg::EVT_RESET_DONE, 1) != int'(hn_regs_pkg::RESET_KIND_FLR))
      model.fail($sformatf("EVT_RESET_DONE of VF 1 has info %h, expected an FLR",
                           last_info(hn_pkg::EVT_RESET_DONE, 1)));
    $display("[%0d] %s: FLR of VF 1 started %0d cycles after the deletion's go and took %0d cycles, the deletion ended %0d cycles into it with status %h",
             model.cycle, cfg.test_name, flr_start - go_cycle, cycles, end_cycle - flr_start,
             qstatus);
    forget_function(1);
    set_tag_limit(1, cfg.num_tags);

    // The host answers, and every parked and waiting command completes
    model.step = "parked SQE reads of VFs 2 and 3 answered";
    axi.release_parked();
    foreach (parked[i]) holder[parked[i].func-2].wait_done(parked[i], 40000);
    foreach (admin_parked[i]) holder[admin_parked[i].func-2].wait_done(admin_parked[i], 40000);
    vf4.wait_done(waiting, 40000);
    foreach (parked[i]) holder[parked[i].func-2].release_cmd(parked[i]);

    // Every function runs again
    model.step = "VFs 1 to 4 after the deletion";
    vf1 = host_of(1);
    vf1.enable();
    vf1.create_cq(1, 16, 1, 1);
    vf1.create_sq(1, 16, 1);
    fork
      traffic(vf1, 1, 20, 6, 4);
      traffic(holder[0], 2, 20, 6, 4);
      traffic(holder[1], 1, 20, 6, 4);
      traffic(vf4, 1, 20, 6, 4);
    join
  endtask
