// ============================================================================
// hn_tb_tests_life.svh : tag quarantine, parking cap and wide primary tests
// ============================================================================

  task run_life_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_quarantine":      test_quarantine();
      "top_park_cap_rate":   test_park_cap_rate();
      "top_park_cap_reap":   test_park_cap_reap();
      "top_park_cap_delete": test_park_cap_delete();
      "top_park_cap_limit":  test_park_cap_limit();
      "top_park_cap_three":  test_park_cap_three();
      "top_park_cap_admin":  test_park_cap_admin();
      "top_pf_many_queues":  test_pf_many_queues();
      default:               found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Primary with hundreds of queues
  // ==========================================================================

  // Slots of identifiers 0 to count - 1 of one function, each mapped and unique
  task many_check_map(int unsigned func, int unsigned count, ref bit [31:0] owner[int unsigned]);
    bit [31:0] data;
    for (int unsigned qid = 0; qid <= count; qid++) begin
      query(hn_pkg::RSC_QUERY_MAP, func, hn_pkg::RSC_VQ, qid, data);
      if (qid == count) begin
        if (data[hn_regs_pkg::RSC_DATA_HIT_BIT])
          model.fail($sformatf(
                     "identifier %0d of function %0d is mapped, it holds %0d", qid, func, count));
        break;
      end
      if (!data[hn_regs_pkg::RSC_DATA_HIT_BIT]) begin
        model.fail($sformatf("identifier %0d of function %0d is not mapped", qid, func));
        continue;
      end
      if (data[9:0] >= cfg.vq_flex + hn_pkg::PF_PRIV_VQ) begin
        model.fail($sformatf(
                   "identifier %0d of function %0d maps to slot %0d, past the last slot",
                   qid,
                   func,
                   data[9:0]
                   ));
      end
      if (owner.exists(data[9:0])) begin
        model.fail($sformatf(
                   "identifier %0d of function %0d maps to slot %0d, already identifier %0d of function %0d",
                   qid,
                   func,
                   data[9:0],
                   owner[data[9:0]][15:0],
                   owner[data[9:0]][31:16]
                   ));
      end
      owner[data[9:0]] = {16'(func), 16'(qid)};
    end
  endtask

  // A primary flexible allocation of 400 VQ resources, applied by the primary's FLR,
  // with traffic on its highest identifiers next to two secondaries
  task test_pf_many_queues();
    localparam int unsigned FlexVq = 400;
    localparam int unsigned VfVq = 4;
    localparam int unsigned QidEnd = hn_pkg::PF_PRIV_VQ + FlexVq;
    int unsigned        qids    [6] = '{QidEnd - 1, QidEnd - 2, QidEnd - 9, 387, 386, 70};
    hn_tb_host          pf;
    hn_tb_host          vf1;
    hn_tb_host          vf2;
    bit          [31:0] data;
    bit          [31:0] owner   [int unsigned];
    int unsigned        cycles;
    int unsigned        running;
    fw.assign_vf(1, VfVq, 2);
    fw.assign_vf(2, VfVq, 2);
    pf = host_of(0);
    pf.enable();

    // Primary Flexible Allocation through Virtualization Management, pending until an FLR
    model.step = "primary flexible allocation of 400 VQ resources";
    virt(pf, 1, 0, 0, FlexVq, 0, 0);
    query(hn_pkg::RSC_QUERY_FUNC, 0, hn_pkg::RSC_VQ, 0, data);
    if (rsc_count(
            data
        ) != 0 || !data[hn_regs_pkg::RSC_DATA_PEND_BIT] ||
            data[hn_regs_pkg::RSC_DATA_PENDING_LSB+:hn_regs_pkg::RSC_DATA_FIELD_W] != FlexVq) begin
      model.fail($sformatf("primary query reads %h with an allocation of %0d pending", data, FlexVq
                 ));
    end
    pf.create_cq(QidEnd - 1, 16, 1, 1, 3'h1, hn_pkg::SC_INVALID_QID);
    pf.alive = 0;
    model.fence(0);
    flr(0, cycles);
    $display("[%0d] FLR of function 0 applying the allocation took %0d cycles", model.cycle,
             cycles);
    check_quiet(0, "FLR");
    forget_function(0);
    query(hn_pkg::RSC_QUERY_FUNC, 0, hn_pkg::RSC_VQ, 0, data);
    if (rsc_count(data) != FlexVq || data[hn_regs_pkg::RSC_DATA_PEND_BIT]) begin
      model.fail($sformatf(
                 "primary query reads %h after the FLR, expected %0d applied", data, FlexVq));
    end

    // Every identifier on a slot of its own
    model.step = "map of 402 primary identifiers";
    many_check_map(0, QidEnd, owner);
    many_check_map(1, VfVq, owner);
    many_check_map(2, VfVq, owner);
    for (int unsigned qid = 0; qid < hn_pkg::PF_PRIV_VQ; qid++) begin
      if (!owner.exists(qid) || owner[qid] != qid)
        model.fail($sformatf("private slot %0d is not identifier %0d of the primary", qid, qid));
    end

    // Queues at the top of the range, refusals just past it
    model.step = "primary queues up to identifier 401";
    pf = host_of(0);
    pf.enable();
    pf.create_cq(QidEnd, 16, 1, 1, 3'h1, hn_pkg::SC_INVALID_QID);
    foreach (qids[i]) begin
      pf.create_cq(qids[i], 32, 1, 1);
      pf.create_sq(qids[i], 32, qids[i]);
    end
    pf.create_sq(QidEnd, 16, qids[0], 0, 3'h1, hn_pkg::SC_INVALID_QID);
    vf1 = host_of(1);
    vf2 = host_of(2);
    vf1.enable();
    vf2.enable();
    for (int unsigned q = 1; q < VfVq; q++) begin
      vf1.create_cq(q, 32, 1, 1);
      vf1.create_sq(q, 32, q);
      vf2.create_cq(q, 32, 1, 1);
      vf2.create_sq(q, 32, q);
    end

    // One command per queue, then everything at once
    foreach (qids[i]) io_one(pf, qids[i], 8'h02, 2048, 4 * (1 + $urandom % 1000));
    running = 0;
    foreach (qids[i]) begin
      automatic int unsigned qid = qids[i];
      running++;
      fork
        begin
          traffic(pf, qid, 40, 12, 8);
          running--;
        end
      join_none
    end
    for (int unsigned q = 1; q < VfVq; q++) begin
      automatic int unsigned sq = q;
      running += 2;
      fork
        begin
          traffic(vf1, sq, 40, 12, 8);
          running--;
        end
        begin
          traffic(vf2, sq, 40, 12, 8);
          running--;
        end
      join_none
    end
    while (running != 0) @(posedge vif.clk);
    $display("[%0d] %s: %0d primary queues up to identifier %0d and %0d queues of VFs 1 and 2 done",
             model.cycle, cfg.test_name, $size(qids), QidEnd - 1, 2 * (VfVq - 1));
    fw.check_pool(hn_pkg::RSC_VQ, cfg.vq_flex);
    fw.check_pool(hn_pkg::RSC_VI, cfg.vi_flex);
  endtask

  // ==========================================================================
  // Quarantine of reclaimed firmware tags
  // ==========================================================================

  localparam byte unsigned QuarMarker = 8'h3c;

  int          quar_func                    = -1;
  int          quar_tag                     = -1;
  int unsigned quar_uses[int unsigned];
  longint      quar_tag_cycles         [$];
  bit          quar_late_on;
  int          quar_handle                  = -1;
  int unsigned quar_marker_beats;
  int unsigned quar_buf_reads;

  bit          quar_admin_stop;

  // Get Features every 2,000 cycles, so admin commands draw tags from the same free list
  task quar_admin_load(hn_tb_host h);
    hn_tb_cmd cmd;
    while (!quar_admin_stop) begin
      cmd = h.admin_cmd(8'h0a);
      cmd.sqe_dw[10] = 8'h07;
      h.admin(cmd);
      repeat (2000) @(posedge vif.clk);
    end
    quar_admin_stop = 0;
  endtask

  // Back-end commands per tag of the watched function, and every use of the watched tag
  task quar_cmd_monitor();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n || !(vif.be_cmd_valid && vif.be_cmd_ready)) continue;
      if (int'(vif.be_cmd.func) == quar_func) quar_uses[vif.be_cmd.tag]++;
      if (int'(vif.be_cmd.tag) == quar_tag) quar_tag_cycles.push_back(model.cycle);
    end
  endtask

  // Host writes carrying the late transfer's data, and buffer reads of its handle
  task quar_late_monitor();
    int unsigned hits;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n || !quar_late_on) continue;
      if (vif.be_buf_rd_valid && vif.be_buf_rd_ready && int'(vif.be_buf_rd.handle) == quar_handle)
        quar_buf_reads++;
      if (vif.m_wvalid && vif.m_wready) begin
        hits = 0;
        for (int i = 0; i < 32; i++) begin
          if (vif.m_wstrb[i] && vif.m_wdata[8*i+:8] == QuarMarker) hits++;
        end
        if (hits >= 8) quar_marker_beats++;
      end
    end
  endtask

  // Runs of the marker in host pages of one function
  function int unsigned quar_marker_runs(int unsigned func);
    int unsigned run;
    quar_marker_runs = 0;
    foreach (mem.page_region[page]) begin
      if (mem.page_region[page].func != int'(func)) continue;
      run = 0;
      for (longint unsigned a = page << 12; a < (page << 12) + 4096; a++) begin
        run = (mem.rd8(a) == QuarMarker) ? run + 1 : 0;
        if (run == 8) quar_marker_runs++;
      end
    end
  endfunction

  function int unsigned quar_fewest_uses(output int unsigned tags);
    quar_fewest_uses = '1;
    tags = quar_uses.size();
    foreach (quar_uses[t]) if (quar_uses[t] < quar_fewest_uses) quar_fewest_uses = quar_uses[t];
    if (tags == 0) quar_fewest_uses = 0;
  endfunction

  // Late transfer toward the host and late CQ creation for a reclaimed command, with
  // both go writes issued back to back. The transfer buffer holds the marker.
  task quar_late_requests(hn_tb_fw_cmd cmd, output bit [31:0] xfer_status,
                          output bit [31:0] qcmd_status);
    hn_tb_be_chunk chunk;
    hn_tb_region   queue;
    int unsigned   polls;
    do begin
      quar_handle = backend.alloc_handle();
      if (quar_handle < 0) @(posedge vif.clk);
    end while (quar_handle < 0);
    chunk                         = new();
    chunk.tag                     = cmd.tag;
    chunk.bytes                   = 512;
    chunk.firmware                = 1;
    backend.chunk_of[quar_handle] = chunk;
    for (int unsigned i = 0; i < 512; i++) backend.buf_write_byte(quar_handle, i, QuarMarker);
    queue = mem.alloc(cmd.func, 4096, REGION_CQ, 1);
    fw.seq.get();
    fw.wr(hn_regs_pkg::FW_XFER_TAG, (cmd.gen << hn_regs_pkg::GEN_LSB) | cmd.tag);
    fw.wr(hn_regs_pkg::FW_XFER_HANDLE, quar_handle);
    fw.wr(hn_regs_pkg::FW_XFER_OFFSET, 0);
    fw.wr(hn_regs_pkg::FW_XFER_LEN, 128);
    fw.wr(hn_regs_pkg::FW_XFER_TOTAL, 4096);
    fw.wr(hn_regs_pkg::FW_QCMD_TAG, (cmd.gen << hn_regs_pkg::GEN_LSB) | cmd.tag);
    fw.wr(hn_regs_pkg::FW_QCMD_OP,
          (32'(hn_pkg::QCMD_CREATE_CQ) << hn_regs_pkg::QCMD_OP_LSB) |
          (cmd.func << hn_regs_pkg::QCMD_FUNC_LSB) | (32'd1 << hn_regs_pkg::QCMD_QID_LSB));
    fw.wr(hn_regs_pkg::FW_QCMD_BASE_LO, queue.base[31:0]);
    fw.wr(hn_regs_pkg::FW_QCMD_BASE_HI, queue.base[63:32]);
    fw.wr(hn_regs_pkg::FW_QCMD_SIZE, 32'd15 << hn_regs_pkg::QCMD_QSIZE_LSB);
    fw.wr(hn_regs_pkg::FW_QCMD_ATTR,
          (32'h1 << hn_regs_pkg::QCMD_PC_BIT) | (32'h1 << hn_regs_pkg::QCMD_IEN_BIT));

    quar_late_on = 1;
    fw.wr(hn_regs_pkg::FW_XFER_GO, 32'h1);
    fw.wr(hn_regs_pkg::FW_QCMD_GO, 32'h1);
    polls = 0;
    do begin
      fw.rd(hn_regs_pkg::FW_XFER_STATUS, xfer_status);
      polls++;
    end while (!(xfer_status[hn_regs_pkg::XFER_DONE_BIT] ||
                 xfer_status[hn_regs_pkg::XFER_REFUSED_BIT]) && polls < 4000);
    polls = 0;
    do begin
      fw.rd(hn_regs_pkg::FW_QCMD_STATUS, qcmd_status);
      polls++;
    end while (!qcmd_status[hn_regs_pkg::QCMD_DONE_BIT] && polls < 4000);
    fw.wr(hn_regs_pkg::FW_IRQ_STATUS,
          (32'h1 << hn_regs_pkg::IRQ_XFER_BIT) | (32'h1 << hn_regs_pkg::IRQ_QCMD_BIT));
    fw.seq.put();
    repeat (2000) @(posedge vif.clk);
    quar_late_on = 0;
    backend.free_handle(quar_handle);
  endtask

  // VF 3's Identify is held by firmware across an FLR of VF 3. Its tag stays out of use
  // until firmware acknowledges EVT_FUNC_RESET, while VF 5 reuses every tag it gets
  // more than 16 times, and late firmware requests for the command are refused.
  task test_quarantine();
    localparam int unsigned TagLimit = 32;
    localparam int unsigned Reuses = 17;
    localparam longint ReuseBudget = 1_000_000;
    localparam longint ReturnBudget = 300_000;
    hn_tb_host          vf3;
    hn_tb_host          vf5;
    hn_tb_cmd           ident;
    hn_tb_fw_cmd        held;
    bit          [31:0] xfer_status;
    bit          [31:0] qcmd_status;
    int unsigned        cycles;
    int unsigned        fewest;
    int unsigned        tags;
    int unsigned        mbox_at_flr;
    int unsigned        mbox_at_ack;
    int unsigned        waited;
    int                 seen_reclaim;
    longint             flr_cycle;
    longint             ack_cycle;
    longint             start;
    fork
      quar_cmd_monitor();
      quar_late_monitor();
    join_none
    fw.evt_ack = 1;
    fw.assign_vf(3, 2, 1);
    fw.assign_vf(5, 2, 1);
    vf3 = host_of(3);
    vf5 = host_of(5);
    vf3.enable();
    vf5.enable();
    vf5.create_cq(1, 64, 0, 1);
    vf5.create_sq(1, 32, 1);
    set_tag_limit(5, TagLimit);
    set_tag_limit(3, TagLimit);

    // The reset parking cap follows the tag limit and would hold VF 5's one CQ to 11
    // commands, so the cap is off to keep every tag of VF 5 in use
    fw.seq.get();
    fw.park_cap(5, 0);
    fw.seq.put();

    // Identify held by firmware
    model.step = "Identify of VF 3 held by firmware";
    fw.hold_admin[(3<<8)|8'h06] = 1;
    ident = vf3.admin_cmd(8'h06);
    ident.sqe_dw[10] = 1;
    vf3.build_data(ident, 4096, DIR_TO, PRP_TWO, 0);
    vf3.submit(ident);
    waited = 0;
    while (fw.held_cmds.size() == 0 && waited < 20000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (fw.held_cmds.size() == 0) model.fatal("firmware never received VF 3's Identify");
    held = fw.held_cmds[0];
    fw.ack_hold[held.tag] = 1;
    quar_tag = held.tag;
    $display("[%0d] Identify of VF 3 held by firmware on tag %0d generation %0d", model.cycle,
             held.tag, held.gen);

    // FLR of VF 3 ends without the acknowledgement
    vf3.alive = 0;
    model.fence(3);
    seen_reclaim = fw.count_events(hn_pkg::EVT_FUNC_RESET, 3);
    flr_cycle = model.cycle;
    mbox_at_flr = fw.mbox_log.size();
    quar_tag_cycles.delete();
    flr(3, cycles);
    $display("[%0d] FLR of VF 3 took %0d cycles", model.cycle, cycles);
    check_quiet(3, "FLR");
    wait_event(hn_pkg::EVT_FUNC_RESET, 3, seen_reclaim);
    if (last_info(hn_pkg::EVT_FUNC_RESET, 3) != int'({held.gen[3:0], held.tag[9:0]})) begin
      model.fail($sformatf(
                 "EVT_FUNC_RESET of VF 3 has info %h, expected tag %0d generation %0d",
                 last_info(
                     hn_pkg::EVT_FUNC_RESET, 3
                 ),
                 held.tag,
                 held.gen
                 ));
    end
    if (fw.acks_waiting.size() != 1) begin
      model.fail(
          $sformatf(
          "%0d acknowledgements wait for tag %0d, expected one", fw.acks_waiting.size(), held.tag));
    end
    forget_function(3);
    vf3 = host_of(3);
    vf3.enable();

    // An acknowledgement with the generation the tag has now is not the event's, so the
    // tag stays quarantined
    fw.wr(hn_regs_pkg::FW_EVT_ACK, 32'({4'(held.gen + 1), 10'(held.tag)}));

    // VF 5 reuses every tag it gets
    model.step = "VF 5 reuses its tags";
    quar_func  = 5;
    quar_uses.delete();
    start = model.cycle;
    fork
      load(vf5, 1, 30, 1, 8'h02);
      quar_admin_load(vf5);
    join_none
    do begin
      repeat (1000) @(posedge vif.clk);
      fewest = quar_fewest_uses(tags);
    end while (fewest < Reuses && model.cycle - start < ReuseBudget);
    quar_admin_stop = 1;
    while (quar_admin_stop) @(posedge vif.clk);
    $display("[%0d] VF 5 ran %0d tags in %0d cycles, each at least %0d times", model.cycle, tags,
             model.cycle - start, fewest);
    if (fewest < Reuses) begin
      model.fail(
          $sformatf(
          "VF 5 used some of its %0d tags only %0d times in %0d cycles", tags, fewest, ReuseBudget
          ));
    end
    if (quar_uses.exists(held.tag)) begin
      model.fail($sformatf(
                 "VF 5 got quarantined tag %0d %0d times before the acknowledgement",
                 held.tag,
                 quar_uses[held.tag]
                 ));
    end

    // Late transfer and queue creation for the reclaimed command
    model.step = "late firmware requests for the reclaimed Identify";
    quar_late_requests(held, xfer_status, qcmd_status);
    $display("[%0d] late transfer status %h, late queue command status %h", model.cycle,
             xfer_status, qcmd_status);
    if (!xfer_status[hn_regs_pkg::XFER_REFUSED_BIT] || xfer_status[hn_regs_pkg::XFER_DONE_BIT])
      model.fail($sformatf(
                 "late transfer for reclaimed tag %0d ends with status %h", held.tag, xfer_status));
    if (!qcmd_status[hn_regs_pkg::QCMD_REFUSED_BIT])
      model.fail(
          $sformatf(
          "late queue creation for reclaimed tag %0d ends with status %h", held.tag, qcmd_status));
    if (quar_buf_reads != 0 || quar_marker_beats != 0) begin
      model.fail($sformatf(
                 "late transfer read its buffer %0d times and wrote %0d host beats",
                 quar_buf_reads,
                 quar_marker_beats
                 ));
    end
    if (quar_marker_runs(5) != 0 || quar_marker_runs(3) != 0) begin
      model.fail($sformatf(
                 "late transfer data found in host memory of VF 5 (%0d) or VF 3 (%0d)",
                 quar_marker_runs(
                     5
                 ),
                 quar_marker_runs(
                     3
                 )
                 ));
    end

    // The tag is given out again only after the acknowledgement
    model.step  = "acknowledgement of EVT_FUNC_RESET";
    mbox_at_ack = fw.mbox_log.size();
    ack_cycle   = model.cycle;
    fw.release_ack(held.tag);

    // A repeated acknowledgement is dropped without PSLVERR
    fw.wr(hn_regs_pkg::FW_EVT_ACK, 32'({4'(held.gen), 10'(held.tag)}));
    foreach (quar_tag_cycles[i]) begin
      if (quar_tag_cycles[i] > flr_cycle && quar_tag_cycles[i] <= ack_cycle) begin
        model.fail($sformatf(
                   "back-end command on tag %0d at cycle %0d, before its acknowledgement",
                   held.tag,
                   quar_tag_cycles[i]
                   ));
        break;
      end
    end
    $display("[%0d] %0d mailbox entries between the FLR and the acknowledgement", model.cycle,
             mbox_at_ack - mbox_at_flr);
    for (int unsigned i = mbox_at_flr; i < mbox_at_ack; i++) begin
      if (fw.mbox_log[i].tag == held.tag) begin
        model.fail($sformatf(
                   "mailbox entry of function %0d on tag %0d before its acknowledgement",
                   fw.mbox_log[i].func,
                   held.tag
                   ));
      end
    end
    waited = 0;
    while (!(quar_tag_cycles.size() != 0 && quar_tag_cycles[$] > ack_cycle) &&
           waited < ReturnBudget) begin
      @(posedge vif.clk);
      waited++;
    end
    if (quar_tag_cycles.size() != 0 && quar_tag_cycles[$] > ack_cycle) begin
      $display("[%0d] tag %0d back on the back end %0d cycles after its acknowledgement",
               model.cycle, held.tag, quar_tag_cycles[$] - ack_cycle);
    end else begin
      model.fail($sformatf(
                 "tag %0d not used in %0d cycles after its acknowledgement", held.tag, ReturnBudget
                 ));
    end
    halt_load(5);

    // VF 3 goes on, and its CQ 1 was never created by the late request
    model.step = "VF 3 after the quarantine";
    vf3.create_cq(1, 16, 0, 1);
    vf3.create_sq(1, 16, 1);
    traffic(vf3, 1, 20, 8, 4);
  endtask

  // ==========================================================================
  // Parking cap
  // ==========================================================================

  localparam int unsigned ParkCap = 16;
  localparam int unsigned ParkTagLimit = 64;
  localparam int unsigned ParkLowLimit = 48;
  localparam int unsigned ParkStuckSqs = 15;
  localparam int unsigned ParkStuckPerSq = 6;
  localparam int unsigned ParkFreeSq = 16;
  localparam int unsigned ParkFreeDepth = 16;
  localparam longint ParkRateWindow = 20000;

  hn_tb_host   park_vf;
  hn_tb_cmd    park_stuck      [$];
  hn_tb_cmd    park_log        [$];
  bit          park_stop;
  int unsigned park_running;
  real         park_rate_alone;
  real         park_rate_stuck;

  // Single-block reads kept at a fixed depth on one SQ until stopped
  task park_stream(hn_tb_host h, int unsigned sqid, int unsigned depth);
    hn_tb_cmd open_q[$];
    hn_tb_cmd cmd;
    park_running++;
    while (!park_stop) begin
      for (int i = open_q.size() - 1; i >= 0; i--) begin
        if (open_q[i].completed) begin
          h.release_cmd(open_q[i]);
          open_q.delete(i);
        end
      end
      if (open_q.size() >= depth) begin
        @(posedge vif.clk);
        continue;
      end
      cmd = h.io_cmd(sqid, 8'h02, 512, PRP_SINGLE, 4 * ($urandom % 896));
      h.submit(cmd);
      open_q.push_back(cmd);
      park_log.push_back(cmd);
    end
    foreach (open_q[i]) h.wait_done(open_q[i]);
    park_running--;
  endtask

  task park_stop_stream();
    park_stop = 1;
    while (park_running != 0) @(posedge vif.clk);
    park_stop = 0;
  endtask

  // Commands of the stream per 1,000 cycles over one window
  task park_rate(output real rate);
    longint      from;
    int unsigned count;
    from = model.cycle;
    repeat (ParkRateWindow) @(posedge vif.clk);
    count = 0;
    foreach (park_log[i]) begin
      if (park_log[i].completed && park_log[i].cpl_cycle >= from &&
          park_log[i].cpl_cycle < from + ParkRateWindow)
        count++;
    end
    rate = 1000.0 * count / ParkRateWindow;
  endtask

  function void park_count_stuck(output int unsigned dispatched, output int unsigned posted);
    dispatched = 0;
    posted = 0;
    foreach (park_stuck[i]) begin
      if (park_stuck[i].dispatched) dispatched++;
      if (park_stuck[i].completed) posted++;
    end
  endfunction

  // Cap in force of section 6.3 of the specification for a parking cap and a tag limit.
  // Only the reset cap follows the tag limit.
  function automatic int unsigned park_cap_in_force(int unsigned cap, int unsigned limit);
    int unsigned half;
    half = (limit < 12) ? 1 : (limit - 10) / 2;
    if (cap != cfg.num_tags / 4) return cap;
    return (cap < half) ? cap : half;
  endfunction

  // VF 1 with a tag limit of 64 and a parking cap of 16: CQ 1 of 16 entries shared by
  // SQs 1 to 15 is never reaped, and SQ 16 on CQ 2 runs at depth 16 throughout. The
  // rate of SQ 16 is measured alone and then with CQ 1 stuck. With set_cap clear the
  // parking cap keeps its reset value and the tag limit is tag_limit.
  task park_setup(bit set_cap = 1'b1, int unsigned tag_limit = ParkTagLimit);
    bit          [31:0] value;
    int unsigned        dispatched;
    int unsigned        posted;
    int unsigned        dispatched_after;
    int unsigned        cap;
    hn_tb_cmd           cmd;
    fw.assign_vf(1, ParkFreeSq + 1, 3);
    park_vf = host_of(1);
    park_vf.enable();
    fw.wr(hn_regs_pkg::FW_FUNC_SEL, 1);
    fw.rd(hn_regs_pkg::FW_PARK_CAP, value);
    if (value[hn_regs_pkg::PARK_CAP_W-1:0] != cfg.num_tags / 4) begin
      model.fail($sformatf(
                 "FW_PARK_CAP reads %0d after block reset, expected %0d",
                 value[hn_regs_pkg::PARK_CAP_W-1:0],
                 cfg.num_tags / 4
                 ));
    end
    if (set_cap) begin
      fw.wr(hn_regs_pkg::FW_PARK_CAP, ParkCap);
      fw.rd(hn_regs_pkg::FW_PARK_CAP, value);
      if (value[hn_regs_pkg::PARK_CAP_W-1:0] != ParkCap) begin
        model.fail(
            $sformatf(
            "FW_PARK_CAP reads %0d after writing %0d", value[hn_regs_pkg::PARK_CAP_W-1:0], ParkCap
            ));
      end
      fw.wr(hn_regs_pkg::FW_CFG_APPLY, 32'h1 << hn_regs_pkg::APPLY_PARK_BIT);
    end
    cap = park_cap_in_force(set_cap ? ParkCap : cfg.num_tags / 4, tag_limit);
    set_tag_limit(1, tag_limit);
    park_vf.create_cq(1, 16, 1, 1);
    for (int unsigned q = 1; q <= ParkStuckSqs; q++) park_vf.create_sq(q, 16, 1);
    park_vf.create_cq(2, 64, 2, 1);
    park_vf.create_sq(ParkFreeSq, 32, 2);
    park_vf.hold_cq[1] = 1;

    // SQ 16 alone
    model.step = "SQ 16 alone";
    fork
      park_stream(park_vf, ParkFreeSq, ParkFreeDepth);
    join_none
    repeat (3000) @(posedge vif.clk);
    park_rate(park_rate_alone);

    // CQ 1 fills and reaches its cap
    model.step = "CQ 1 stuck at its parking cap";
    park_stuck.delete();
    for (int unsigned n = 0; n < ParkStuckPerSq; n++) begin
      for (int unsigned q = 1; q <= ParkStuckSqs; q++) begin
        cmd = park_vf.io_cmd(q, (n % 2) ? 8'h00 : 8'h02, 512, PRP_SINGLE, 0);
        park_vf.submit(cmd);
        park_stuck.push_back(cmd);
      end
    end
    repeat (6000) @(posedge vif.clk);
    park_count_stuck(dispatched, posted);
    park_rate(park_rate_stuck);
    park_count_stuck(dispatched_after, posted);
    $display(
        "[%0d] %s: SQ 16 completes %0.2f commands per 1000 cycles alone and %0.2f with CQ 1 stuck (%0d of %0d stuck commands dispatched, %0d posted, %0d parked)",
        model.cycle, cfg.test_name, park_rate_alone, park_rate_stuck, dispatched_after,
        park_stuck.size(), posted, dispatched_after - posted);
    if (posted != 15) begin
      model.fail($sformatf("%0d CQEs written to a 16-entry CQ whose head never moved", posted));
    end
    // The host never reaped CQ 1, so every command of its SQs that was dispatched and
    // not posted is parked and still charged to it
    if (dispatched_after - posted < cap) begin
      model.fail($sformatf(
                 "CQ 1 holds %0d parked CQEs, below its cap in force of %0d, with commands left",
                 dispatched_after - posted,
                 cap
                 ));
    end
    if (dispatched_after - posted > cap) begin
      model.fail($sformatf(
                 "CQ 1 holds %0d parked CQEs, over its cap in force of %0d",
                 dispatched_after - posted,
                 cap
                 ));
    end
    if (dispatched_after != dispatched) begin
      model.fail($sformatf(
                 "SQs of capped CQ 1 got %0d commands dispatched during the window",
                 dispatched_after - dispatched
                 ));
    end
  endtask

  // The host reaps CQ 1 and rings its head doorbell from now on
  task park_release();
    model.step = "CQ 1 reaped";
    park_vf.hold_cq.delete(1);
    park_vf.reg_wr(hn_regs_pkg::cq_head_db(1), park_vf.cqs[1].head);
    foreach (park_stuck[i]) park_vf.wait_done(park_stuck[i]);
  endtask

  task test_park_cap_rate();
    park_setup();
    park_check_rate();
    park_release();
    park_stop_stream();
  endtask

  // The parking cap at its reset value and a tag limit below it: the cap in force is half
  // of what the limit leaves for I/O grants, and it alone keeps SQ 16 running
  task test_park_cap_limit();
    park_setup(1'b0, ParkLowLimit);
    park_check_rate();

    // The admin queue runs while CQ 1 is capped
    model.step = "Get Features with CQ 1 capped at the reset cap";
    begin
      hn_tb_cmd cmd;
      cmd = park_vf.admin_cmd(8'h0a);
      cmd.sqe_dw[10] = 8'h07;
      park_vf.admin(cmd);
    end
    park_release();
    park_stop_stream();
  endtask

  // VF 1 at the reset settings with three CQs of 16 entries that are never reaped, each
  // with one SQ given more commands than the cap in force. Each CQ holds exactly the cap,
  // and SQ 4 on a reaped CQ keeps at least half its rate alone (section 9.11).
  task test_park_cap_three();
    localparam int unsigned StuckCqs = 3;
    localparam int unsigned PerCq = 300;
    localparam int unsigned FreeSq = StuckCqs + 1;
    hn_tb_cmd    stuck     [StuckCqs][$];
    hn_tb_cmd    cmd;
    int unsigned cap;
    int unsigned dispatched;
    int unsigned posted;
    cap = park_cap_in_force(cfg.num_tags / 4, cfg.num_tags);
    fw.assign_vf(1, FreeSq + 1, 2);
    park_vf = host_of(1);
    park_vf.enable();
    for (int unsigned q = 1; q <= StuckCqs; q++) begin
      park_vf.create_cq(q, 16, 1, 1);
      park_vf.create_sq(q, 1024, q);
      park_vf.hold_cq[q] = 1;
    end
    park_vf.create_cq(FreeSq, 64, 1, 1);
    park_vf.create_sq(FreeSq, 32, FreeSq);

    model.step = "SQ 4 alone";
    fork
      park_stream(park_vf, FreeSq, ParkFreeDepth);
    join_none
    repeat (3000) @(posedge vif.clk);
    park_rate(park_rate_alone);

    model.step = "three CQs stuck at the reset cap";
    for (int unsigned n = 0; n < PerCq; n++) begin
      for (int unsigned q = 1; q <= StuckCqs; q++) begin
        cmd = park_vf.io_cmd(q, 8'h02, 512, PRP_SINGLE, 0);
        park_vf.submit(cmd);
        stuck[q-1].push_back(cmd);
      end
    end
    repeat (30000) @(posedge vif.clk);
    park_rate(park_rate_stuck);
    for (int unsigned q = 1; q <= StuckCqs; q++) begin
      dispatched = 0;
      posted = 0;
      foreach (stuck[q-1][i]) begin
        if (stuck[q-1][i].dispatched) dispatched++;
        if (stuck[q-1][i].completed) posted++;
      end
      $display("[%0d] %s: CQ %0d has %0d of %0d commands dispatched, %0d posted, %0d parked",
               model.cycle, cfg.test_name, q, dispatched, PerCq, posted, dispatched - posted);
      if (posted != 15) begin
        model.fail($sformatf("%0d CQEs written to 16-entry CQ %0d whose head never moved", posted,
                             q));
      end
      if (dispatched - posted != cap) begin
        model.fail($sformatf("CQ %0d holds %0d parked CQEs, its cap in force is %0d", q,
                             dispatched - posted, cap));
      end
    end
    $display("[%0d] %s: SQ 4 completes %0.2f commands per 1000 cycles alone and %0.2f with three CQs stuck",
             model.cycle, cfg.test_name, park_rate_alone, park_rate_stuck);
    park_check_rate();

    model.step = "stuck CQs reaped";
    for (int unsigned q = 1; q <= StuckCqs; q++) begin
      park_vf.hold_cq.delete(q);
      park_vf.reg_wr(hn_regs_pkg::cq_head_db(q), park_vf.cqs[q].head);
    end
    for (int unsigned q = 1; q <= StuckCqs; q++) begin
      foreach (stuck[q-1][i]) park_vf.wait_done(stuck[q-1][i]);
    end
    park_stop_stream();
  endtask

  task park_check_rate();
    if (park_rate_stuck < 0.5 * park_rate_alone) begin
      model.fail($sformatf(
                 "the free SQ completes %0.2f commands per 1000 cycles beside stuck CQs, under half its %0.2f alone",
                 park_rate_stuck,
                 park_rate_alone
                 ));
    end
  endtask

  // Every parked CQE is posted once, in CQ 1's order, then SQs 1 to 15 run again
  task test_park_cap_reap();
    hn_tb_cq_state cq;
    int unsigned   running;
    park_setup();

    // The admin queue runs while CQ 1 is capped
    model.step = "Get Features with CQ 1 capped";
    begin
      hn_tb_cmd cmd;
      cmd = park_vf.admin_cmd(8'h0a);
      cmd.sqe_dw[10] = 8'h07;
      park_vf.admin(cmd);
    end
    park_release();
    cq = model.cqs[hn_tb_model::q_key(1, 1)];
    $display("[%0d] %s: %0d CQEs of SQs 1 to 15 posted, CQ 1 tail %0d phase %0b", model.cycle,
             cfg.test_name, park_stuck.size(), cq.tail, cq.phase);
    if (cq.tail != park_stuck.size() % 16 || cq.phase != ((park_stuck.size() / 16) % 2 == 0)) begin
      model.fail(
          $sformatf(
          "CQ 1 ends at tail %0d phase %0b after %0d CQEs", cq.tail, cq.phase, park_stuck.size()));
    end
    running = ParkStuckSqs;
    for (int unsigned q = 1; q <= ParkStuckSqs; q++) begin
      automatic int unsigned sq = q;
      fork
        begin
          traffic(park_vf, sq, 8, 4, 2);
          running--;
        end
      join_none
    end
    while (running != 0) @(posedge vif.clk);
    park_stop_stream();
  endtask

  // SQs 1 to 15 and CQ 1 deleted through the admin queue while CQ 1 is capped
  task test_park_cap_delete();
    int unsigned seen_db;
    park_setup();
    model.step = "delete SQs 1 to 15 and CQ 1 while capped";
    for (int unsigned q = 1; q <= ParkStuckSqs; q++) begin
      park_vf.delete_sq(q);
      forget_sq(1, q);
    end
    park_vf.delete_cq(1);
    park_vf.hold_cq.delete(1);
    seen_db = fw.count_events(hn_pkg::EVT_INVALID_DB_REG, 1);
    park_vf.reg_wr(hn_regs_pkg::cq_head_db(1), 1);
    wait_event(hn_pkg::EVT_INVALID_DB_REG, 1, seen_db);

    // SQ 16 and a new SQ on CQ 2 go on
    model.step = "SQ 16 and a new SQ 1 on CQ 2";
    park_vf.create_sq(1, 32, 2);
    traffic(park_vf, 1, 60, 16, 4);
    park_stop_stream();
    traffic(park_vf, ParkFreeSq, 40, 16, 4);
    $display("[%0d] %s: %0d commands of SQ 16 completed in all", model.cycle, cfg.test_name,
             park_log.size());
  endtask

  // Commands of one function's streams per 1,000 cycles, over the window that ends now
  function automatic real park_rate_of(int unsigned func, longint from);
    int unsigned count;
    count = 0;
    foreach (park_log[i]) begin
      if (park_log[i].func == func && park_log[i].completed && park_log[i].cpl_cycle >= from &&
          park_log[i].cpl_cycle < from + ParkRateWindow)
        count++;
    end
    return 1000.0 * count / ParkRateWindow;
  endfunction

  function automatic void park_count_admin(hn_tb_cmd cmds[$], output int unsigned dispatched,
                                           output int unsigned posted);
    dispatched = 0;
    posted = 0;
    foreach (cmds[i]) begin
      if (cmds[i].dispatched) dispatched++;
      if (cmds[i].completed) posted++;
    end
  endfunction

  // VF 1's host fills its admin SQ of 32 entries and stops reaping its admin CQ while
  // SQ 1 of VF 1 and SQ 1 of VF 2 run. The admin CQ holds at most ADMIN_CQ_CAP answered
  // commands, the two I/O streams keep at least half their rates alone, and after the
  // host reaps every admin CQE is written once, in submission order.
  task test_park_cap_admin();
    localparam int unsigned AdminDepth = 32;
    localparam int unsigned AdminCmds = (AdminDepth - 1) + hn_pkg::ADMIN_CQ_CAP + 10;
    hn_tb_host   vf2;
    hn_tb_cmd    admin_q    [$];
    hn_tb_cmd    cmd;
    real         alone      [2];
    real         stuck      [2];
    longint      from;
    int unsigned dispatched;
    int unsigned dispatched_after;
    int unsigned posted;
    fw.assign_vf(1, 2, 2);
    fw.assign_vf(2, 2, 2);
    park_vf = host_of(1);
    vf2 = host_of(2);
    park_vf.enable(AdminDepth);
    vf2.enable();
    park_vf.create_cq(1, 64, 1, 1);
    park_vf.create_sq(1, 32, 1);
    vf2.create_cq(1, 64, 1, 1);
    vf2.create_sq(1, 32, 1);

    model.step = "I/O of VF 1 and VF 2 alone";
    fork
      park_stream(park_vf, 1, ParkFreeDepth);
      park_stream(vf2, 1, ParkFreeDepth);
    join_none
    repeat (3000) @(posedge vif.clk);
    from = model.cycle;
    repeat (ParkRateWindow) @(posedge vif.clk);
    alone[0] = park_rate_of(1, from);
    alone[1] = park_rate_of(2, from);

    // The host reads CQEs of its admin CQ but never rings its head doorbell, so the
    // block sees the CQ full after AdminDepth - 1 CQEs
    model.step = "admin CQ of VF 1 stuck";
    park_vf.hold_cq[0] = 1;
    for (int unsigned n = 0; n < AdminCmds; n++) begin
      cmd = park_vf.admin_cmd(8'h0a);
      cmd.sqe_dw[10] = 8'h07;
      park_vf.submit(cmd);
      admin_q.push_back(cmd);
    end
    repeat (6000) @(posedge vif.clk);
    park_count_admin(admin_q, dispatched, posted);
    from = model.cycle;
    repeat (ParkRateWindow) @(posedge vif.clk);
    stuck[0] = park_rate_of(1, from);
    stuck[1] = park_rate_of(2, from);
    park_count_admin(admin_q, dispatched_after, posted);
    $display("[%0d] %s: %0d of %0d admin commands answered, %0d posted, %0d held by the admin CQ",
             model.cycle, cfg.test_name, dispatched_after, AdminCmds, posted,
             dispatched_after - posted);
    $display("[%0d] %s: VF 1 SQ 1 completes %0.2f commands per 1000 cycles alone and %0.2f beside its stuck admin CQ, VF 2 SQ 1 %0.2f and %0.2f",
             model.cycle, cfg.test_name, alone[0], stuck[0], alone[1], stuck[1]);
    if (posted != AdminDepth - 1) begin
      model.fail($sformatf("%0d CQEs written to a %0d-entry admin CQ whose head never moved",
                           posted, AdminDepth));
    end
    if (dispatched_after - posted > hn_pkg::ADMIN_CQ_CAP) begin
      model.fail($sformatf("the stuck admin CQ holds %0d answered commands, over its cap of %0d",
                           dispatched_after - posted, hn_pkg::ADMIN_CQ_CAP));
    end
    if (dispatched_after - posted < hn_pkg::ADMIN_CQ_CAP) begin
      model.fail($sformatf(
                 "the stuck admin CQ holds %0d answered commands, below its cap of %0d, with commands left",
                 dispatched_after - posted, hn_pkg::ADMIN_CQ_CAP));
    end
    if (dispatched_after != dispatched) begin
      model.fail($sformatf("the admin SQ of a capped admin CQ got %0d commands dispatched",
                           dispatched_after - dispatched));
    end
    for (int f = 0; f < 2; f++) begin
      if (stuck[f] < 0.5 * alone[f]) begin
        model.fail($sformatf(
                   "SQ 1 of VF %0d completes %0.2f commands per 1000 cycles beside a stuck admin CQ, under half its %0.2f alone",
                   f + 1, stuck[f], alone[f]));
      end
    end

    // The model checks the entry and phase of every CQE and refuses a second CQE for a
    // command. Two CQEs are never written in one cycle, so the order shows in cpl_cycle.
    model.step = "admin CQ of VF 1 reaped";
    park_vf.hold_cq.delete(0);
    park_vf.reg_wr(hn_regs_pkg::cq_head_db(0), park_vf.cqs[0].head);
    foreach (admin_q[i]) park_vf.wait_done(admin_q[i]);
    for (int i = 1; i < admin_q.size(); i++) begin
      if (admin_q[i].cpl_cycle <= admin_q[i-1].cpl_cycle) begin
        model.fail($sformatf("admin CID %0d written at cycle %0d, not after CID %0d at %0d",
                             admin_q[i].cid, admin_q[i].cpl_cycle, admin_q[i-1].cid,
                             admin_q[i-1].cpl_cycle));
        break;
      end
    end
    foreach (admin_q[i]) begin
      if (admin_q[i].cqe_status != 0) begin
        model.fail($sformatf("admin CID %0d completed with status %h", admin_q[i].cid,
                             admin_q[i].cqe_status));
        break;
      end
    end
    cmd = park_vf.admin_cmd(8'h0a);
    cmd.sqe_dw[10] = 8'h07;
    park_vf.admin(cmd);
    park_stop_stream();
  endtask

