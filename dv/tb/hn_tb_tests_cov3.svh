// ============================================================================
// hn_tb_tests_cov3.svh : directed tests for the remaining cover points
// ============================================================================

  task run_cov3_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_cov3_del_clear": test_cov3_del_clear();
      default:              found = 1'b0;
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
