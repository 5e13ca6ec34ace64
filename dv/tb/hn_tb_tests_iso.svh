// ============================================================================
// hn_tb_tests_iso.svh : function isolation from a held host read
// ============================================================================

  task run_iso_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_iso_fetch": test_iso(READ_SQE, 8'h02, 512);
      "top_iso_data":  test_iso(READ_DATA, 8'h01, 4096);
      "top_wait_slots": test_wait_slots();
      default:         found = 1'b0;
    endcase
  endtask

  localparam int unsigned IsoVfs = 8;
  localparam int unsigned IsoHeldVf = 1;
  localparam int unsigned IsoDepth = 16;
  localparam int unsigned IsoQueueSize = 64;
  localparam longint IsoWarmup = 4000;
  localparam longint IsoWarmupData = 24000;
  localparam longint IsoHold = 8000;
  localparam real IsoShare = 0.5;
  localparam longint IsoFetchWait = 2000;
  localparam longint IsoReturnLimit = 100000;
  localparam longint WaitWindow = 40000;

  bit          iso_stop;
  int unsigned iso_running;
  bit          iso_paused[IsoVfs+1];
  bit          iso_paced [IsoVfs+1];
  int unsigned iso_open  [IsoVfs+1];
  longint      iso_done  [IsoVfs+1][$];
  longint      iso_taken [IsoVfs+1][$];
  longint      iso_sqe_reads [IsoVfs+1][$];
  longint      iso_data_reads[IsoVfs+1][$];
  int unsigned iso_data_bytes[IsoVfs+1][$];

  // ==========================================================================
  // Set-up and streams
  // ==========================================================================

  // VFs 1 to 8, each online and enabled with SQ 1 on CQ 1
  task iso_functions(output hn_tb_host hosts[$]);
    int unsigned running;
    model.step = "isolation set-up";
    for (int unsigned f = 1; f <= IsoVfs; f++) fw.assign_vf(f, 2, 2);
    hosts.delete();
    for (int unsigned f = 1; f <= IsoVfs; f++) hosts.push_back(host_of(f));

    // Background processes of the environment share this process, so count the branches
    running = IsoVfs;
    foreach (hosts[i]) begin
      automatic hn_tb_host h = hosts[i];
      fork
        begin
          h.enable();
          h.create_cq(1, IsoQueueSize, 1, 1);
          h.create_sq(1, IsoQueueSize, 1);
          running--;
        end
      join_none
    end
    while (running != 0) @(posedge vif.clk);
  endtask

  // Keeps IsoDepth commands open on SQ 1, refilled with one doorbell at each poll. Refills
  // stop at the free entries the host sees, because a held SQE read keeps the consumed head
  // back and a blocked prepare would keep the entries before it from their doorbell. A
  // paced stream rings one doorbell a command and waits for that entry's SQE read first,
  // so that every entry is fetched on a grant of its own.
  task iso_stream(hn_tb_host h, bit [7:0] opcode, int unsigned bytes);
    hn_tb_cmd    open_q[$];
    hn_tb_cmd    cmd;
    hn_tb_hq     sq;
    int unsigned tail;
    int unsigned room;
    int unsigned fetched;
    bit          rung;
    longint      rung_at;
    sq = h.sqs[1];
    forever begin
      for (int i = open_q.size() - 1; i >= 0; i--) begin
        if (open_q[i].completed) begin
          iso_done[h.func].push_back(open_q[i].cpl_cycle);
          h.release_cmd(open_q[i]);
          open_q.delete(i);
        end
      end
      iso_open[h.func] = open_q.size();
      if (iso_stop && open_q.size() == 0) break;

      room = (sq.head + sq.size - sq.tail - 1) % sq.size;
      rung = 0;
      while (!iso_stop && !iso_paused[h.func] && open_q.size() < IsoDepth && room != 0) begin
        cmd = data_cmd(h, 1, opcode, bytes);
        h.prepare(cmd, tail);
        open_q.push_back(cmd);
        room--;
        rung = 1;
        if (iso_paced[h.func]) begin
          fetched = iso_sqe_reads[h.func].size();
          rung_at = model.cycle;
          h.reg_wr(h.sq_db(1), tail);
          rung = 0;
          while (iso_sqe_reads[h.func].size() == fetched && model.cycle < rung_at + IsoFetchWait)
            @(posedge vif.clk);
        end
      end
      if (rung) h.reg_wr(h.sq_db(1), tail);
      iso_open[h.func] = open_q.size();
      repeat (cfg.reap_poll) @(posedge vif.clk);
    end
  endtask

  task iso_start(hn_tb_host hosts[$], bit [7:0] opcode, int unsigned bytes);
    iso_stop    = 0;
    iso_running = hosts.size();
    for (int unsigned f = 0; f <= IsoVfs; f++) begin
      iso_paused[f] = 0;
      iso_paced[f]  = 0;
      iso_open[f]   = 0;
      iso_done[f].delete();
    end
    foreach (hosts[i]) begin
      automatic hn_tb_host h = hosts[i];
      fork
        begin
          iso_stream(h, opcode, bytes);
          iso_running--;
        end
      join_none
    end
  endtask

  task iso_finish();
    iso_stop   = 1;
    model.step = "isolation streams drain";
    while (iso_running != 0) @(posedge vif.clk);
  endtask

  // Host reads of each kind and back-end commands, by function
  task iso_watch();
    for (int unsigned f = 0; f <= IsoVfs; f++) begin
      iso_taken[f].delete();
      iso_sqe_reads[f].delete();
      iso_data_reads[f].delete();
      iso_data_bytes[f].delete();
    end
    forever begin
      @(posedge vif.clk);
      if (vif.m_arvalid && vif.m_arready && vif.m_aruser <= IsoVfs) begin
        if (hn_tb_axi_host::is_kind(vif.m_arid, READ_SQE))
          iso_sqe_reads[vif.m_aruser].push_back(model.cycle);
        if (hn_tb_axi_host::is_kind(vif.m_arid, READ_DATA)) begin
          iso_data_reads[vif.m_aruser].push_back(model.cycle);
          iso_data_bytes[vif.m_aruser].push_back(32 * (vif.m_arlen + 1));
        end
      end
      if (vif.m_awvalid && vif.m_awready && vif.m_awuser <= IsoVfs &&
          hn_tb_axi_host::is_kind(vif.m_awid, READ_DATA)) begin
        iso_data_reads[vif.m_awuser].push_back(model.cycle);
        iso_data_bytes[vif.m_awuser].push_back(32 * (vif.m_awlen + 1));
      end
      if (vif.be_cmd_valid && vif.be_cmd_ready && vif.be_cmd.func <= IsoVfs)
        iso_taken[vif.be_cmd.func].push_back(model.cycle);
    end
  endtask

  // Events in the IsoHold cycles from the given cycle
  function int unsigned iso_count(longint cycles[$], longint from);
    iso_count = 0;
    foreach (cycles[i]) if (cycles[i] >= from && cycles[i] < from + IsoHold) iso_count++;
  endfunction

  function real iso_rate(longint cycles[$], longint from);
    return 1000.0 * real'(iso_count(cycles, from)) / real'(IsoHold);
  endfunction

  function real iso_lower(real worst, real held, real free);
    real share;
    share = (free == 0.0) ? 0.0 : held / free;
    return (worst < 0.0 || share < worst) ? share : worst;
  endfunction

  function void iso_judge(int unsigned func, string unit, real held, real free, string what);
    if (free == 0.0) begin
      model.fail($sformatf("VF %0d: no %s in the window without a hold", func, unit));
    end else if (held / free < IsoShare) begin
      model.fail($sformatf(
                 "VF %0d ran at %0.2f %s while the %s read of VF %0d was held, under half its %0.2f without the hold",
                 func, held, unit, what, IsoHeldVf, free));
    end
  endfunction

  // Data of the reads or writes a function issued in the window, in whole beats
  function longint unsigned iso_bytes(int unsigned func, longint from);
    iso_bytes = 0;
    for (int i = 0; i < iso_data_reads[func].size(); i++) begin
      if (iso_data_reads[func][i] >= from && iso_data_reads[func][i] < from + IsoHold)
        iso_bytes += iso_data_bytes[func][i];
    end
  endfunction

  // Commands each of VFs first to IsoVfs completed from one cycle to another, against
  // half the mean of those VFs, which all run the same stream. Below IsoProgressMin
  // commands a VF on the mean, one completion more or less decides the comparison, so
  // the data each VF moved in those cycles is compared instead.
  localparam real IsoProgressMin = 4.0;

  function void iso_progress(int unsigned first, longint from, longint to);
    int unsigned      count[IsoVfs+1];
    longint           gap  [IsoVfs+1];
    longint unsigned  bytes[IsoVfs+1];
    longint           last;
    real              mean;
    real              mean_bytes;
    mean       = 0.0;
    mean_bytes = 0.0;
    for (int unsigned f = first; f <= IsoVfs; f++) begin
      count[f] = 0;
      gap[f]   = 0;
      bytes[f] = 0;
      last     = from;
      foreach (iso_done[f][i]) begin
        if (iso_done[f][i] < from || iso_done[f][i] >= to) continue;
        count[f]++;
        if (iso_done[f][i] - last > gap[f]) gap[f] = iso_done[f][i] - last;
        last = iso_done[f][i];
      end
      if (to - last > gap[f]) gap[f] = to - last;
      for (int i = 0; i < iso_data_reads[f].size(); i++) begin
        if (iso_data_reads[f][i] >= from && iso_data_reads[f][i] < to)
          bytes[f] += iso_data_bytes[f][i];
      end
      mean       += real'(count[f]);
      mean_bytes += real'(bytes[f]);
    end
    mean       = mean / real'(IsoVfs - first + 1);
    mean_bytes = mean_bytes / real'(IsoVfs - first + 1);
    for (int unsigned f = first; f <= IsoVfs; f++) begin
      $display("%s: VF %0d completed %0d commands and moved %0d data bytes from cycle %0d to %0d, longest wait %0d cycles",
               cfg.test_name, f, count[f], bytes[f], from, to, gap[f]);
    end
    if (mean >= IsoProgressMin) begin
      for (int unsigned f = first; f <= IsoVfs; f++) begin
        if (real'(count[f]) < IsoShare * mean) begin
          model.fail($sformatf(
                     "VF %0d completed %0d commands from cycle %0d to %0d, under half the mean %0.1f of VFs %0d to %0d",
                     f, count[f], from, to, mean, first, IsoVfs));
        end
      end
    end else begin
      $display("%s: a mean of %0.1f commands is too few to compare, so data bytes are compared",
               cfg.test_name, mean);
      if (mean_bytes == 0.0) begin
        model.fail($sformatf("VFs %0d to %0d moved no data from cycle %0d to %0d", first, IsoVfs,
                             from, to));
      end
      for (int unsigned f = first; f <= IsoVfs; f++) begin
        if (real'(bytes[f]) < IsoShare * mean_bytes) begin
          model.fail($sformatf(
                     "VF %0d moved %0d data bytes from cycle %0d to %0d, under half the mean %0.1f of VFs %0d to %0d",
                     f, bytes[f], from, to, mean_bytes, first, IsoVfs));
        end
      end
    end
  endfunction

  // ==========================================================================
  // Commands behind the held read
  // ==========================================================================

  // The SQEs an SQE read covers, or the command a data read belongs to
  function void iso_held_cmds(hn_tb_axi_txn txn, output hn_tb_cmd cmds[$]);
    hn_tb_region     region;
    hn_tb_sq_state   sq;
    longint unsigned first;
    longint unsigned last;
    cmds.delete();
    region = mem.region_of(txn.addr);
    if (region == null) return;
    if (region.kind == REGION_SQ) begin
      if (!model.sqs.exists(hn_tb_model::q_key(region.func, region.qid))) return;
      sq    = model.sqs[hn_tb_model::q_key(region.func, region.qid)];
      first = (txn.addr - region.base) / 64;
      last  = ((txn.addr & ~64'h1f) + txn.beats * 32 - region.base) / 64;
      for (longint unsigned i = first; i < last && i < sq.size; i++) begin
        if (sq.at_index[i] != null && !sq.at_index[i].completed) cmds.push_back(sq.at_index[i]);
      end
    end else if ((region.kind == REGION_DATA || region.kind == REGION_SGL ||
                  region.kind == REGION_PRP_LIST) && model.by_serial.exists(region.cmd_serial)) begin
      cmds.push_back(model.by_serial[region.cmd_serial]);
    end else if (region.kind == REGION_PRP_LIST) begin
      list_cmds(txn.addr, cmds);
    end
  endfunction

  // ==========================================================================
  // Isolation test
  // ==========================================================================

  // VFs 1 to 8 stream at depth 16 with the default slot limits, and each VF's rate is
  // measured over a window. The next read of VF 1 of the given kind is then held for
  // IsoHold cycles, and VFs 2 to 8 must keep half their rate over the hold. Before an SQE
  // read is held, VF 1 drains and starts again paced. Its 15 other SQEs are then fetched
  // one grant each within a few hundred cycles, where a steady stream would take a whole
  // round of its completions, most of the hold, to fetch them.
  task test_iso(read_kind_e kind, bit [7:0] opcode, int unsigned bytes, bit hold_every = 0,
                string what_held = "");
    hn_tb_host   hosts[$];
    hn_tb_cmd    held[$];
    string       what;
    string       direction;
    string       moved;
    string       role;
    string       verdict;
    longint      base_from;
    longint      armed;
    longint      held_for;
    longint      hold_from;
    longint      hold_to;
    longint      first_done;
    longint      last_read;
    longint      last_done;
    bit          all_done;
    real         base_done [IsoVfs+1];
    real         hold_done [IsoVfs+1];
    real         base_taken[IsoVfs+1];
    real         hold_taken[IsoVfs+1];
    real         base_data [IsoVfs+1];
    real         hold_data [IsoVfs+1];
    real         worst;
    what = "SQE";
    if (kind == READ_DATA) what = "data";
    if (kind == READ_LIST) what = "list";
    if (what_held != "") what = what_held;

    // A shorter hold on HN_ISO_HOLD keeps the same windows, as a control run
    held_for = perf_plusarg("HN_ISO_HOLD", IsoHold);
    iso_functions(hosts);
    direction = "reads";
    moved     = "written to the host";
    if (opcode == 8'h01) begin
      direction = "writes";
      moved     = "read from the host";
    end
    $display("[%0d] %s: VFs 1 to %0d enabled, each streaming %0d-byte %s at depth %0d",
             model.cycle, cfg.test_name, IsoVfs, bytes, direction, IsoDepth);
    fork
      iso_watch();
    join_none
    iso_start(hosts, opcode, bytes);

    // Window without a hold. The ramp of 4 KiB commands is longer, because one completes
    // only after about 18,000 cycles in this load.
    model.step = "ramp";
    repeat ((kind == READ_SQE) ? IsoWarmup : IsoWarmupData) @(posedge vif.clk);
    model.step = "window without a hold";
    base_from = model.cycle;
    repeat (IsoHold) @(posedge vif.clk);

    // For an SQE read, VF 1 drains and starts again paced
    if (kind == READ_SQE) begin
      model.step = $sformatf("VF %0d drains", IsoHeldVf);
      iso_paused[IsoHeldVf] = 1;
      while (iso_open[IsoHeldVf] != 0) @(posedge vif.clk);
    end
    model.step = $sformatf("waiting for the %s read of VF %0d", what, IsoHeldVf);
    armed = model.cycle;
    axi.hold_read(IsoHeldVf, kind, held_for, armed, hold_every);
    if (kind == READ_SQE) begin
      iso_paced[IsoHeldVf]  = 1;
      iso_paused[IsoHeldVf] = 0;
    end
    while (axi.held_issued < 0 && model.cycle < armed + IsoHold) @(posedge vif.clk);
    if (axi.held_issued < 0) begin
      model.fatal($sformatf("VF %0d issued no %s read within %0d cycles", IsoHeldVf, what,
                            IsoHold));
    end
    hold_from = axi.held_issued;
    hold_to   = hold_from + held_for;
    iso_held_cmds(axi.held_txn, held);
    if (held.size() == 0) begin
      model.fail($sformatf("the held %s read at %h names no open command of VF %0d", what,
                           axi.held_txn.addr, IsoHeldVf));
    end
    model.step = $sformatf("%s read of VF %0d held", what, IsoHeldVf);
    while (model.cycle < hold_to) @(posedge vif.clk);

    // Held read back and its commands complete
    model.step = "held read returns";
    do begin
      @(posedge vif.clk);
      all_done = axi.held_back >= 0;
      foreach (held[i]) all_done &= held[i].completed;
    end while (!all_done && model.cycle < hold_to + IsoReturnLimit);
    first_done = -1;
    last_done  = -1;
    foreach (held[i]) begin
      if (!held[i].completed) begin
        model.fail($sformatf(
                   "VF %0d CID %0d behind the held %s read is not complete %0d cycles after the hold",
                   IsoHeldVf, held[i].cid, what, IsoReturnLimit));
        continue;
      end
      if (held[i].cpl_cycle < hold_to) begin
        model.fail($sformatf(
                   "VF %0d CID %0d behind the held %s read completed at %0d, in the hold that ends at %0d",
                   IsoHeldVf, held[i].cid, what, held[i].cpl_cycle, hold_to));
      end
      if (first_done < 0 || held[i].cpl_cycle < first_done) first_done = held[i].cpl_cycle;
      if (held[i].cpl_cycle > last_done) last_done = held[i].cpl_cycle;
    end
    $display(
        "[%0d] %s: VF %0d %s read ID %h at %h of %0d beats held from cycle %0d to %0d, back at %0d, %0d commands behind it completed from %0d to %0d",
        model.cycle, cfg.test_name, IsoHeldVf, what, axi.held_txn.id, axi.held_txn.addr,
        axi.held_txn.beats, hold_from, hold_to, axi.held_back, held.size(), first_done, last_done);
    if (hold_every) begin
      $display("%s: %0d %s reads of VF %0d held until cycle %0d", cfg.test_name, axi.held_count,
               what, IsoHeldVf, hold_to);
    end
    if (kind == READ_SQE) begin
      last_read = hold_from;
      for (int i = 0; i < iso_sqe_reads[IsoHeldVf].size(); i++) begin
        if (iso_sqe_reads[IsoHeldVf][i] < hold_from + IsoHold)
          last_read = iso_sqe_reads[IsoHeldVf][i];
      end
      $display("%s: VF %0d issued %0d SQE reads in the hold, the last %0d cycles into it",
               cfg.test_name, IsoHeldVf, iso_count(iso_sqe_reads[IsoHeldVf], hold_from),
               last_read - hold_from);
    end
    while (model.cycle < hold_from + IsoHold) @(posedge vif.clk);
    iso_finish();

    // Rates over the two windows, all printed before the first failure
    $display("%s: window without a hold from cycle %0d, hold from cycle %0d, %0d cycles each",
             cfg.test_name, base_from, hold_from, IsoHold);
    for (int unsigned f = 1; f <= IsoVfs; f++) begin
      base_done[f]  = iso_rate(iso_done[f], base_from);
      hold_done[f]  = iso_rate(iso_done[f], hold_from);
      base_taken[f] = iso_rate(iso_taken[f], base_from);
      hold_taken[f] = iso_rate(iso_taken[f], hold_from);
      base_data[f]  = real'(iso_bytes(f, base_from)) / real'(IsoHold);
      hold_data[f]  = real'(iso_bytes(f, hold_from)) / real'(IsoHold);
      role = "";
      if (f == IsoHeldVf) role = ", holder";
      if (kind == READ_SQE) begin
        $display(
            "%s: VF %0d commands per 1,000 cycles completed %0.2f against %0.2f without the hold, taken by the back end %0.2f against %0.2f, SQE reads %0d against %0d%s",
            cfg.test_name, f, hold_done[f], base_done[f], hold_taken[f], base_taken[f],
            iso_count(iso_sqe_reads[f], hold_from), iso_count(iso_sqe_reads[f], base_from), role);
      end else begin
        $display(
            "%s: VF %0d data %s %0.2f against %0.2f bytes per cycle without the hold, commands per 1,000 cycles completed %0.2f against %0.2f%s",
            cfg.test_name, f, moved, hold_data[f], base_data[f], hold_done[f], base_done[f], role);
      end
    end

    worst = -1.0;
    for (int unsigned f = 1; f <= IsoVfs; f++) begin
      if (f == IsoHeldVf) continue;
      if (kind == READ_SQE) begin
        worst = iso_lower(worst, hold_done[f], base_done[f]);
        worst = iso_lower(worst, hold_taken[f], base_taken[f]);
      end else begin
        worst = iso_lower(worst, hold_data[f], base_data[f]);
      end
    end
    verdict = "MISSED";
    if (worst >= IsoShare) verdict = "met";
    $display(
        "FIGURE %s lowest rate of VFs 2 to %0d during the hold: measured %0.1f %% of the rate without it, requirement >= %0.1f %%, %s",
        cfg.test_name, IsoVfs, 100.0 * worst, 100.0 * IsoShare, verdict);
    iso_progress(IsoHeldVf + 1, base_from, hold_from + IsoHold);

    for (int unsigned f = 1; f <= IsoVfs; f++) begin
      if (f == IsoHeldVf) continue;
      if (kind == READ_SQE) begin
        iso_judge(f, "commands completed per 1,000 cycles", hold_done[f], base_done[f], what);
        iso_judge(f, "commands taken by the back end per 1,000 cycles", hold_taken[f],
                  base_taken[f], what);
      end else begin
        iso_judge(f, {"bytes per cycle ", moved}, hold_data[f], base_data[f], what);
      end
    end
  endtask

  // ==========================================================================
  // Read slot waits
  // ==========================================================================

  // VFs 1 to 8 stream 4 KiB writes at depth 16 with no hold, and the back end posts every
  // request its room bit allows. The read slots are the bottleneck, so chunks wait for
  // them in the PRP engine, and each VF must keep half the mean command rate.
  task test_wait_slots();
    hn_tb_host hosts[$];
    longint    from;
    iso_functions(hosts);
    $display("[%0d] %s: VFs 1 to %0d enabled, each streaming 4096-byte writes at depth %0d",
             model.cycle, cfg.test_name, IsoVfs, IsoDepth);
    fork
      iso_watch();
    join_none
    iso_start(hosts, 8'h01, 4096);
    model.step = "ramp";
    repeat (IsoWarmupData) @(posedge vif.clk);
    model.step = "read slot wait window";
    from = model.cycle;
    repeat (WaitWindow) @(posedge vif.clk);
    iso_finish();
    iso_progress(1, from, from + WaitWindow);
  endtask
