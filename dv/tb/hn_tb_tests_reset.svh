// ============================================================================
// hn_tb_tests_reset.svh : reset, error and review-case tests
// ============================================================================

  task run_reset_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_ctrl_reset":           test_ctrl_reset();
      "top_shutdown":             test_shutdown();
      "top_offline":              test_offline();
      "top_queue_delete":         test_queue_delete();
      "top_timeout_abort":        test_timeout_abort();
      "top_flr_aer":              test_flr_aer();
      "top_errors":               test_errors();
      "top_review_lists":         test_review_lists();
      "top_review_stale_write":   test_review_stale_write();
      "top_review_restore":       test_review_restore();
      "top_review_admin_reserve": test_review_admin_reserve();
      "top_flr_many":             test_flr_many();
      default:                    found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Background load
  // ==========================================================================

  bit          load_halt[int unsigned];
  int unsigned load_running[int unsigned];

  // Random commands on one SQ until the load of the function is halted.
  // Commands still open at the halt are left to the reset or the drain.
  task load(hn_tb_host h, int unsigned sqid, int unsigned depth, int unsigned max_blocks,
            bit [7:0] only_opcode = 8'hff);
    hn_tb_cmd    open_q[$];
    hn_tb_cmd    cmd;
    int unsigned bytes;
    int unsigned offset;
    bit [7:0]    opcode;
    if (!load_running.exists(h.func)) load_running[h.func] = 0;
    load_running[h.func]++;
    while (!(load_halt.exists(
        h.func
    ) && load_halt[h.func])) begin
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
      bytes  = 512 * (1 + ($urandom % max_blocks));
      offset = (($urandom % 3) == 0) ? 0 : 4 * ($urandom % 1024);
      case ($urandom % 8)
        0:       opcode = 8'h00;
        1, 2, 3: opcode = 8'h01;
        default: opcode = 8'h02;
      endcase
      if (only_opcode != 8'hff) opcode = only_opcode;
      cmd = h.io_cmd(
          sqid,
          opcode,
          bytes,
          hn_tb_host::fit_form(
              bytes, offset, prp_form_e'($urandom % 4)
          ),
          offset
      );
      h.submit(cmd);
      open_q.push_back(cmd);
    end
    load_running[h.func]--;
  endtask

  task halt_load(int unsigned func);
    load_halt[func] = 1;
    while (load_running.exists(func) && load_running[func] != 0) @(posedge vif.clk);
  endtask

  // ==========================================================================
  // Reset helpers
  // ==========================================================================

  // The models forget a function once its reset has ended
  function void forget_function(int unsigned func);
    longint unsigned stale[$];
    model.clear_function(func);
    model.unfence(func);
    foreach (model.cqe_count[k]) if ((k >> 16) == func) stale.push_back(k);
    foreach (model.msg_count[k]) begin
      if ((k >> 16) == func && !model.cqe_count.exists(k)) stale.push_back(k);
    end
    foreach (stale[i]) begin
      if (model.cqe_count.exists(stale[i])) model.cqe_count.delete(stale[i]);
      if (model.msg_count.exists(stale[i])) model.msg_count.delete(stale[i]);
    end
    if (host.exists(func)) begin
      host[func].alive = 0;
      host.delete(func);
    end
    load_halt[func] = 0;
  endfunction

  // Drops the model's open commands of one SQ after its deletion
  function void forget_sq(int unsigned func, int unsigned sqid);
    longint unsigned stale[$];
    foreach (model.open_cmds[k]) begin
      if (model.open_cmds[k].func == func && model.open_cmds[k].sqid == sqid) stale.push_back(k);
    end
    foreach (stale[i]) begin
      model.by_serial.delete(model.open_cmds[stale[i]].serial);
      model.open_cmds.delete(stale[i]);
    end
  endfunction

  // Nothing of the function may be left in the models of the ports when its reset ends
  function void check_quiet(int unsigned func, string what);
    foreach (backend.tags[t]) begin
      if (backend.tags[t].func == func) begin
        model.fail($sformatf(
                   "%s of function %0d ended while the back end holds its tag %0d (completion sent %0b, %0d chunks open)",
                   what,
                   func,
                   t,
                   backend.tags[t].cpl_sent,
                   backend.tags[t].chunks_open
                   ));
      end
    end
    foreach (backend.abort_q[i]) begin
      if (backend.abort_q[i].req.func == func) begin
        model.fail($sformatf(
                   "%s of function %0d ended before its abort was acknowledged", what, func));
      end
    end
    foreach (backend.ack_q[i]) begin
      if (backend.ack_q[i].func == func) begin
        model.fail($sformatf(
                   "%s of function %0d ended before its abort acknowledgement was taken", what, func
                   ));
      end
    end
    for (int i = 0; i < hn_tb_axi_host::NumIds; i++) begin
      for (int j = 0; j < axi.rd_q[i].size(); j++) begin
        if (axi.rd_q[i][j].func == func) begin
          model.fail($sformatf(
                     "%s of function %0d ended with a host read at %h in flight",
                     what,
                     func,
                     axi.rd_q[i][j].addr
                     ));
        end
      end
      for (int j = 0; j < axi.b_q[i].size(); j++) begin
        if (axi.b_q[i][j].func == func) begin
          model.fail($sformatf(
                     "%s of function %0d ended with a host write at %h in flight",
                     what,
                     func,
                     axi.b_q[i][j].addr
                     ));
        end
      end
    end
    foreach (axi.aw_q[i]) begin
      if (axi.aw_q[i].func == func) begin
        model.fail($sformatf(
                   "%s of function %0d ended with a host write at %h in flight",
                   what,
                   func,
                   axi.aw_q[i].addr
                   ));
      end
    end
  endfunction

  // CC.EN 1 to 0, returning when CSTS.RDY reads 0
  task ctrl_reset(hn_tb_host h, output int unsigned cycles);
    bit     [63:0] cc;
    bit     [63:0] csts;
    longint        start;
    model.step = $sformatf("controller reset of function %0d", h.func);
    h.reg_rd(hn_regs_pkg::REG_CC, cc);
    model.fence(h.func);
    start = model.cycle;
    h.reg_wr(hn_regs_pkg::REG_CC, cc[31:0] & ~(32'h1 << hn_regs_pkg::CC_EN_BIT));
    do begin
      h.reg_rd(hn_regs_pkg::REG_CSTS, csts);
    end while (csts[hn_regs_pkg::CSTS_RDY_BIT] && model.cycle - start < 300000);
    if (csts[hn_regs_pkg::CSTS_RDY_BIT]) begin
      model.fatal($sformatf("CSTS.RDY of function %0d stays 1 after CC.EN 1 to 0", h.func));
    end
    cycles = model.cycle - start;
  endtask

  // The reset of a resource command starts at its go write
  task fence_at_go(int unsigned func);
    do begin
      @(posedge vif.clk);
    end while (!(vif.psel && vif.penable && vif.pready && vif.pwrite &&
                 vif.paddr == hn_regs_pkg::FW_RSC_GO));
    model.fence(func);
  endtask

  // FLR strobe, returning at flr_done_o
  task flr(int unsigned func, output int unsigned cycles);
    bit [31:0] value;
    bit        first;
    model.step = $sformatf("FLR of function %0d", func);
    vif.flr[func] <= 1'b1;
    @(posedge vif.clk);
    vif.flr[func] <= 1'b0;
    cycles = 0;
    do begin
      @(posedge vif.clk);
      cycles++;
    end while (!vif.flr_done[func] && cycles < 300000);
    if (!vif.flr_done[func])
      model.fatal($sformatf("flr_done_o of function %0d never pulses", func));
    first_read(func, hn_regs_pkg::REG_CC, value, first);
    if (first) begin
      $display("[%0d] CC of function %0d read from the first cycle after flr_done_o", model.cycle,
               func);
    end
    if (value != 0) begin
      model.fail($sformatf(
                 "CC of function %0d reads %h %s after its FLR",
                 func,
                 value,
                 first ? "in the first cycle" : "right"
                 ));
    end
    first_read(func, hn_regs_pkg::REG_CSTS, value, first);
    if (value != 0)
      model.fail($sformatf("CSTS of function %0d reads %h after its FLR", func, value));
  endtask

  // A register read presented in the cycle after the caller returns, when the slave port
  // is free, and through the usual path otherwise
  task first_read(int unsigned func, hn_regs_pkg::host_addr_t addr, output bit [31:0] value,
                  output bit first);
    bit          [255:0] beat;
    bit          [ 63:0] data;
    int unsigned         waited;
    first = mmio.lock.try_get();
    if (!first) begin
      mmio.read(func, 0, addr, data);
      value = data[31:0];
      return;
    end
    vif.s_arvalid <= 1'b1;
    vif.s_arid    <= mmio.next_id;
    vif.s_araddr  <= addr;
    vif.s_arlen   <= 8'd0;
    vif.s_arsize  <= 3'd2;
    vif.s_arburst <= 2'b01;
    vif.s_aruser  <= {1'b0, hn_pkg::FUNC_W'(func)};
    mmio.next_id++;
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (!vif.s_arready && waited < 20000);
    vif.s_arvalid <= 1'b0;
    while (!vif.s_rvalid && waited < 40000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (!vif.s_rvalid) model.fatal($sformatf("host slave never answers the read of %h", addr));
    beat  = vif.s_rdata;
    value = beat[8*(addr%32)+:32];
    mmio.lock.put();
  endtask

  // The first accesses after a controller reset see its end state
  task check_after_ctrl_reset(hn_tb_host h);
    bit [63:0] value;
    h.reg_rd(hn_regs_pkg::REG_CSTS, value);
    if (value[31:0] != 0) begin
      model.fail(
          $sformatf(
          "CSTS of function %0d reads %h right after its controller reset", h.func, value[31:0]));
    end
    h.reg_rd(hn_regs_pkg::REG_CC, value);
    if (value[hn_regs_pkg::CC_EN_BIT] ||
        value[hn_regs_pkg::CC_IOSQES_LSB+:hn_regs_pkg::CC_IOSQES_W] != 6) begin
      model.fail($sformatf(
                 "CC of function %0d reads %h after its controller reset", h.func, value[31:0]));
    end
    h.reg_rd(hn_regs_pkg::REG_AQA, value);
    if (value[31:0] == 0) begin
      model.fail($sformatf("AQA of function %0d was not kept by its controller reset", h.func));
    end
  endtask

  function int last_info(int unsigned code, int unsigned func);
    last_info = -1;
    foreach (fw.events[i]) begin
      if (fw.events[i].code == code && fw.events[i].func == func) last_info = fw.events[i].info;
    end
  endfunction

  task expect_reset_events(int unsigned func, int unsigned start_code, int start_seen,
                           int done_seen, bit [1:0] kind);
    wait_event(start_code, func, start_seen);
    wait_event(hn_pkg::EVT_RESET_DONE, func, done_seen);
    if (last_info(hn_pkg::EVT_RESET_DONE, func) != int'(kind)) begin
      model.fail($sformatf(
                 "EVT_RESET_DONE of function %0d has info %h, expected kind %0d",
                 func,
                 last_info(
                     hn_pkg::EVT_RESET_DONE, func
                 ),
                 kind
                 ));
    end
  endtask

  task set_tag_limit(int unsigned func, int unsigned limit);
    fw.wr(hn_regs_pkg::FW_FUNC_SEL, func);
    fw.wr(hn_regs_pkg::FW_TAG_LIMIT, limit);
    fw.wr(hn_regs_pkg::FW_CFG_APPLY, 32'h1 << hn_regs_pkg::APPLY_TAG_BIT);
  endtask

  task query(hn_pkg::rsc_op_e op, int unsigned func, hn_pkg::rsc_type_e rtype, int unsigned count,
             output bit [31:0] data);
    hn_pkg::rsc_reason_e reason;
    fw.rsc(op, func, rtype, count, reason, data);
    if (reason != hn_pkg::RSC_OK) begin
      model.fail($sformatf("%s of function %0d refused with %s", op.name(), func, reason.name()));
    end
  endtask

  task read_csts(int unsigned func, output bit [31:0] csts);
    bit [63:0] value;
    mmio.read(func, 0, hn_regs_pkg::REG_CSTS, value);
    csts = value[31:0];
  endtask

  // Commands completed on every CQ of one function, counted from the scoreboard
  function longint unsigned cqes_of(int unsigned func);
    cqes_of = 0;
    foreach (model.cqe_count[k]) if ((k >> 16) == func) cqes_of += model.cqe_count[k];
  endfunction

  task wait_quiet(int unsigned limit = 50000);
    int unsigned waited;
    int unsigned still;
    longint unsigned last;
    waited = 0;
    still  = 0;
    last   = model.progress_count;
    while (still < 500 && waited < limit) begin
      @(posedge vif.clk);
      waited++;
      if (model.progress_count != last) begin
        last  = model.progress_count;
        still = 0;
      end else begin
        still++;
      end
    end
  endtask

  // ==========================================================================
  // Fence and chunk monitors
  // ==========================================================================

  longint      dma_fence[int unsigned];
  longint      chunk_fence[int unsigned];
  int unsigned cut_chunks;
  int unsigned late_chunks;

  // No host request of a fenced function may start after the fence settles. A request
  // presented before the fence may wait for its ready, as AXI requires.
  task fence_monitor();
    bit ar_pending;
    bit aw_pending;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        ar_pending = 0;
        aw_pending = 0;
        continue;
      end
      if (vif.m_arvalid && !ar_pending && dma_fence.exists(
              int'(vif.m_aruser)
          ) &&
              model.cycle - dma_fence[int'(vif.m_aruser)] > longint'(hn_tb_model::FenceGrace)) begin
        model.fail($sformatf(
                   "host read at %h started for function %0d %0d cycles into its reset",
                   vif.m_araddr,
                   vif.m_aruser,
                   model.cycle - dma_fence[int'(vif.m_aruser)]
                   ));
      end
      if (vif.m_awvalid && !aw_pending && dma_fence.exists(
              int'(vif.m_awuser)
          ) &&
              model.cycle - dma_fence[int'(vif.m_awuser)] > longint'(hn_tb_model::FenceGrace)) begin
        model.fail($sformatf(
                   "host write at %h started for function %0d %0d cycles into its reset",
                   vif.m_awaddr,
                   vif.m_awuser,
                   model.cycle - dma_fence[int'(vif.m_awuser)]
                   ));
      end
      ar_pending = vif.m_arvalid && !vif.m_arready;
      aw_pending = vif.m_awvalid && !vif.m_awready;
    end
  endtask

  // A chunk done without error must have had its full data, and a chunk of a fenced
  // function taken after the fence settles must end with the error flag
  task chunk_monitor();
    int unsigned written  [int unsigned];
    int unsigned bytes    [int unsigned];
    longint      accepted [int unsigned];
    int          func_of  [int unsigned];
    bit          from_host[int unsigned];
    int unsigned handle;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) continue;
      if (vif.be_buf_wr_valid && vif.be_buf_wr_ready && written.exists(vif.be_buf_wr.handle)) begin
        written[vif.be_buf_wr.handle] += $countones(vif.be_buf_wr.strb);
      end
      if (vif.be_done_valid && vif.be_done_ready && accepted.exists(vif.be_done.handle)) begin
        handle = vif.be_done.handle;
        if (from_host[handle] && !vif.be_done.error && written[handle] != bytes[handle]) begin
          model.fail($sformatf(
                     "chunk of handle %0d (tag %0d) done without error after %0d of its %0d bytes",
                     handle,
                     vif.be_done.tag,
                     written[handle],
                     bytes[handle]
                     ));
        end
        if (func_of[handle] >= 0 && chunk_fence.exists(func_of[handle])) begin
          if (vif.be_done.error) cut_chunks++;
          else if (accepted[handle] - chunk_fence[func_of[handle]] >
                   longint'(hn_tb_model::FenceGrace)) begin
            late_chunks++;
            model.fail($sformatf(
                       "chunk of handle %0d (tag %0d) taken %0d cycles into the reset of function %0d ends without the error flag",
                       handle,
                       vif.be_done.tag,
                       accepted[handle] - chunk_fence[func_of[handle]],
                       func_of[handle]
                       ));
          end
        end
        written.delete(handle);
        bytes.delete(handle);
        accepted.delete(handle);
        func_of.delete(handle);
        from_host.delete(handle);
      end
      if (vif.be_xfer_valid && vif.be_xfer_ready) begin
        handle = vif.be_xfer.handle;
        written[handle] = 0;
        bytes[handle] = 4 * vif.be_xfer.len_dw;
        accepted[handle] = model.cycle;
        from_host[handle] = (vif.be_xfer.dir == hn_pkg::DIR_FROM_HOST);
        func_of[handle] = backend.tags.exists(vif.be_xfer.tag) ?
            int'(backend.tags[vif.be_xfer.tag].func) : -1;
      end
    end
  endtask

  // Firmware transfer with the tag and generation of a command a reset took back
  task late_transfer(hn_tb_fw_cmd cmd, output bit [31:0] status);
    int          handle;
    int unsigned polls;
    do begin
      handle = backend.alloc_handle();
      if (handle < 0) @(posedge vif.clk);
    end while (handle < 0);
    fw.seq.get();
    fw.wr(hn_regs_pkg::FW_XFER_TAG, (cmd.gen << hn_regs_pkg::GEN_LSB) | cmd.tag);
    fw.wr(hn_regs_pkg::FW_XFER_HANDLE, handle);
    fw.wr(hn_regs_pkg::FW_XFER_OFFSET, 0);
    fw.wr(hn_regs_pkg::FW_XFER_LEN, 16);
    fw.wr(hn_regs_pkg::FW_XFER_TOTAL, 64);
    fw.wr(hn_regs_pkg::FW_XFER_GO, 32'h1);
    polls = 0;
    do begin
      fw.rd(hn_regs_pkg::FW_XFER_STATUS, status);
      polls++;
    end while (!(status[hn_regs_pkg::XFER_DONE_BIT] || status[hn_regs_pkg::XFER_REFUSED_BIT]) &&
               polls < 4000);
    fw.wr(hn_regs_pkg::FW_IRQ_STATUS, 32'h1 << hn_regs_pkg::IRQ_XFER_BIT);
    fw.seq.put();
    backend.free_handle(handle);
  endtask

  // ==========================================================================
  // Controller reset
  // ==========================================================================

  // CC.EN 1 to 0 on VF 1 in mid-traffic while the primary runs on
  task test_ctrl_reset();
    hn_tb_host   pf;
    hn_tb_host   vf;
    int unsigned cycles;
    int unsigned open;
    int          seen_disable;
    int          seen_done;
    int          seen_db;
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
      load(pf, 1, 24, 8);
      load(vf, 1, 24, 16);
      load(vf, 2, 24, 16);
    join_none
    for (int round = 0; round < 3; round++) begin
      repeat (2500 + $urandom % 1500) @(posedge vif.clk);
      halt_load(1);
      open = open_of(1);
      seen_disable = fw.count_events(hn_pkg::EVT_CC_DISABLE, 1);
      seen_done = fw.count_events(hn_pkg::EVT_RESET_DONE, 1);
      vf.alive = 0;
      ctrl_reset(vf, cycles);
      $display("[%0d] controller reset %0d of function 1 took %0d cycles with %0d commands open",
               model.cycle, round, cycles, open);
      check_quiet(1, "controller reset");
      check_after_ctrl_reset(vf);
      expect_reset_events(1, hn_pkg::EVT_CC_DISABLE, seen_disable, seen_done,
                          hn_regs_pkg::RESET_KIND_CC);
      forget_function(1);

      // Queues are gone, before and after the new enable
      seen_db = fw.count_events(hn_pkg::EVT_INVALID_DB_REG, 1);
      vf.reg_wr(hn_regs_pkg::sq_tail_db(1), 1);
      wait_event(hn_pkg::EVT_INVALID_DB_REG, 1, seen_db);
      vf = host_of(1);
      vf.enable();
      seen_db = fw.count_events(hn_pkg::EVT_INVALID_DB_REG, 1);
      vf.reg_wr(hn_regs_pkg::sq_tail_db(2), 1);
      wait_event(hn_pkg::EVT_INVALID_DB_REG, 1, seen_db);
      vf.create_cq(1, 64, 1, 1);
      vf.create_sq(1, 32, 1);
      vf.create_sq(2, 32, 1);
      fork
        load(vf, 1, 24, 16);
        load(vf, 2, 24, 16);
      join_none
    end
    repeat (3000) @(posedge vif.clk);
    halt_load(1);
    halt_load(0);
  endtask

  // ==========================================================================
  // Shutdown
  // ==========================================================================

  // CC.SHN with Asynchronous Event Requests held by firmware
  task test_shutdown();
    hn_tb_host          pf;
    hn_tb_cmd           aer          [2];
    bit          [63:0] cc;
    bit          [31:0] csts;
    int unsigned        cycles;
    int unsigned        polls;
    int                 seen_shn;
    int                 seen_reclaim;
    bit                 saw_busy;
    pf = host_of(0);
    pf.enable();
    pf.create_cq(1, 64, 1, 1);
    pf.create_sq(1, 64, 1);
    for (int i = 0; i < 2; i++) begin
      aer[i] = pf.admin_cmd(8'h0c);
      aer[i].check_status = 0;
      pf.submit(aer[i]);
    end
    fork
      load(pf, 1, 32, 16);
    join_none
    repeat (3000 + $urandom % 1000) @(posedge vif.clk);
    if (fw.held_aer.size() != 2) begin
      model.fail($sformatf(
                 "firmware holds %0d Asynchronous Event Requests, expected 2", fw.held_aer.size()));
    end

    // Shutdown in mid-traffic
    halt_load(0);
    model.step = "shutdown of function 0";
    seen_shn   = fw.count_events(hn_pkg::EVT_SHUTDOWN, 0);
    pf.reg_rd(hn_regs_pkg::REG_CC, cc);
    pf.reg_wr(hn_regs_pkg::REG_CC,
              cc[31:0] | (32'(hn_regs_pkg::CC_SHN_NORMAL) << hn_regs_pkg::CC_SHN_LSB));
    read_csts(0, csts);
    if (csts[hn_regs_pkg::CSTS_SHST_LSB+:2] != 2'b01) begin
      model.fail($sformatf("CSTS reads %h right after CC.SHN, expected SHST 01b", csts));
    end
    polls = 0;
    saw_busy = 0;
    do begin
      read_csts(0, csts);
      if (!csts[hn_regs_pkg::CSTS_RDY_BIT]) model.fail("CSTS.RDY falls during a shutdown");
      if (csts[hn_regs_pkg::CSTS_SHST_LSB+:2] == 2'b01) saw_busy = 1;
      if (csts[hn_regs_pkg::CSTS_SHST_LSB+:2] == 2'b10 && fw.count_events(
              hn_pkg::EVT_SHUTDOWN, 0
          ) == seen_shn) begin
        model.fail("CSTS.SHST reads 10b before firmware saw EVT_SHUTDOWN");
      end
      polls++;
      repeat (8) @(posedge vif.clk);
    end while (csts[hn_regs_pkg::CSTS_SHST_LSB+:2] != 2'b10 && polls < 20000);
    if (csts[hn_regs_pkg::CSTS_SHST_LSB+:2] != 2'b10) begin
      model.fatal($sformatf("CSTS.SHST never reads 10b (CSTS %h)", csts));
    end
    if (!saw_busy) model.fail("CSTS.SHST never read 01b during the drain");
    $display("[%0d] shutdown of function 0 drained after %0d polls with %0d commands open",
             model.cycle, polls, open_of(0));

    // Everything fetched has completed except the held requests
    check_quiet(0, "shutdown");
    foreach (model.open_cmds[k]) begin
      if (model.open_cmds[k].func == 0 && model.open_cmds[k].dispatched &&
          model.open_cmds[k].opcode != 8'h0c) begin
        model.fail($sformatf(
                   "SQ %0d CID %0d opcode %h was still open at CSTS.SHST 10b",
                   model.open_cmds[k].sqid,
                   model.open_cmds[k].cid,
                   model.open_cmds[k].opcode
                   ));
      end
    end
    if (fw.held_aer.size() != 2 || aer[0].completed || aer[1].completed) begin
      model.fail("the shutdown drain disturbed the held Asynchronous Event Requests");
    end

    // Controller reset after the shutdown takes the requests back
    seen_reclaim = fw.count_events(hn_pkg::EVT_FUNC_RESET, 0);
    pf.alive = 0;
    ctrl_reset(pf, cycles);
    check_quiet(0, "controller reset after shutdown");
    check_after_ctrl_reset(pf);
    wait_event(hn_pkg::EVT_FUNC_RESET, 0, seen_reclaim + 1);
    if (fw.held_aer.size() != 0) model.fail("held requests were not taken back by the reset");
    forget_function(0);
    pf = host_of(0);
    pf.enable();
    pf.create_cq(1, 32, 1, 1);
    pf.create_sq(1, 32, 1);
    traffic(pf, 1, 40, 16, 8);
  endtask

  // ==========================================================================
  // Secondary offline
  // ==========================================================================

  task test_offline();
    hn_tb_host          pf;
    hn_tb_host          vf;
    bit          [31:0] data;
    bit          [31:0] csts;
    int unsigned        open;
    int                 seen_done;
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
      load(pf, 1, 16, 8);
      load(vf, 1, 24, 16);
      load(vf, 2, 24, 16);
    join_none
    repeat (2000) @(posedge vif.clk);

    // Allocation is refused while the secondary is online
    virt(pf, 8, 0, 1, 6, 1, hn_pkg::SC_INVALID_SEC_STATE);
    virt(pf, 8, 1, 1, 3, 1, hn_pkg::SC_INVALID_SEC_STATE);
    fw.rsc_expect(hn_pkg::RSC_SET_COUNT, 1, hn_pkg::RSC_VQ, 6, hn_pkg::RSC_ERR_NOT_OFFLINE);
    query(hn_pkg::RSC_QUERY_FUNC, 1, hn_pkg::RSC_VQ, 0, data);
    if (data[9:0] != 4) model.fail($sformatf("VF 1 holds %0d VQ after refusals", data[9:0]));
    repeat (1000 + $urandom % 1000) @(posedge vif.clk);

    // Offline through Virtualization Management in mid-traffic
    halt_load(1);
    open = open_of(1);
    seen_done = fw.count_events(hn_pkg::EVT_RESET_DONE, 1);
    vf.alive = 0;
    fork
      fence_at_go(1);
    join_none
    virt(pf, 7, 0, 1, 0, 0, 0);
    check_quiet(1, "secondary offline");
    model.dma_forbidden[1] = 1;
    read_csts(1, csts);
    if (csts[hn_regs_pkg::CSTS_RDY_BIT]) model.fail("CSTS.RDY of VF 1 is 1 after it went offline");
    fw.rd(hn_regs_pkg::FW_ONLINE_LO, data);
    if (data[1]) model.fail("FW_ONLINE_LO shows VF 1 online after Secondary Offline");
    wait_event(hn_pkg::EVT_RESET_DONE, 1, seen_done);
    if (last_info(hn_pkg::EVT_RESET_DONE, 1) != int'(hn_regs_pkg::RESET_KIND_OFFLINE))
      model.fail("EVT_RESET_DONE of the offline does not give the offline kind");
    $display("[%0d] VF 1 offline with %0d commands open", model.cycle, open);
    forget_function(1);

    // Resources change while offline
    virt(pf, 8, 0, 1, 6, 0, 0);
    virt(pf, 8, 1, 1, 3, 0, 0);
    query(hn_pkg::RSC_QUERY_FUNC, 1, hn_pkg::RSC_VQ, 0, data);
    if (data[9:0] != 6) model.fail($sformatf("VF 1 holds %0d VQ, assigned 6", data[9:0]));
    query(hn_pkg::RSC_QUERY_FUNC, 1, hn_pkg::RSC_VI, 0, data);
    if (data[9:0] != 3) model.fail($sformatf("VF 1 holds %0d VI, assigned 3", data[9:0]));

    // An enable written while offline is ignored
    vf = host_of(1);
    vf.reg_wr(hn_regs_pkg::REG_CC, 0);
    repeat (200) @(posedge vif.clk);
    vf.reg_wr(hn_regs_pkg::REG_CC,
              (32'h1 << hn_regs_pkg::CC_EN_BIT) |
              (32'd6 << hn_regs_pkg::CC_IOSQES_LSB) | (32'd4 << hn_regs_pkg::CC_IOCQES_LSB));
    repeat (2000) @(posedge vif.clk);
    read_csts(1, csts);
    if (csts[hn_regs_pkg::CSTS_RDY_BIT]) model.fail("VF 1 became ready while offline");
    vf.reg_wr(hn_regs_pkg::REG_CC, 0);
    repeat (200) @(posedge vif.clk);

    // Online again with the new resources
    virt(pf, 9, 0, 1, 0, 0, 0);
    model.dma_forbidden[1] = 0;
    fw.rd(hn_regs_pkg::FW_ONLINE_LO, data);
    if (!data[1]) model.fail("FW_ONLINE_LO shows VF 1 offline after Secondary Online");
    vf.enable();
    vf.create_cq(1, 32, 2, 1);
    vf.create_sq(5, 32, 1);
    vf.create_sq(1, 16, 1);
    fork
      traffic(vf, 5, 40, 16, 8);
      traffic(vf, 1, 20, 8, 4);
    join
    halt_load(0);
    fw.check_pool(hn_pkg::RSC_VQ, cfg.vq_flex);
    fw.check_pool(hn_pkg::RSC_VI, cfg.vi_flex);
  endtask

  // ==========================================================================
  // Queue deletion
  // ==========================================================================

  // Delete an SQ whose CQEs are parked on a full shared CQ
  task test_queue_delete();
    hn_tb_host   vf;
    hn_tb_cmd    cmds    [4][$];
    hn_tb_cmd    cmd;
    int unsigned posted;
    int          seen_db;
    fw.assign_vf(1, 5, 3);
    vf = host_of(1);
    vf.enable();
    vf.create_cq(1, 4, 1, 1);
    for (int q = 1; q <= 3; q++) vf.create_sq(q, 16, 1);

    // Fill the CQ and park the rest
    vf.hold_cq[1] = 1;
    for (int n = 0; n < 5; n++) begin
      for (int q = 1; q <= 3; q++) begin
        cmd = vf.io_cmd(q, ($urandom % 2) ? 8'h00 : 8'h02, 512 * (1 + $urandom % 2), PRP_SINGLE, 0);
        vf.submit(cmd);
        cmds[q].push_back(cmd);
      end
    end
    wait_quiet();
    posted = 0;
    for (int q = 1; q <= 3; q++) begin
      for (int i = 0; i < cmds[q].size(); i++) if (cmds[q][i].completed) posted++;
    end
    if (posted != 3) begin
      model.fail($sformatf("%0d CQEs written to a 4-entry CQ whose head never moved", posted));
    end

    // Delete SQ 2 with its CQEs parked
    model.step = "delete SQ 2 with parked CQEs";
    vf.delete_sq(2);
    forget_sq(1, 2);
    seen_db = fw.count_events(hn_pkg::EVT_INVALID_DB_REG, 1);
    vf.reg_wr(hn_regs_pkg::sq_tail_db(2), 1);
    wait_event(hn_pkg::EVT_INVALID_DB_REG, 1, seen_db);
    if (last_info(hn_pkg::EVT_INVALID_DB_REG, 1) != 2) begin
      model.fail($sformatf(
                 "invalid doorbell event for the deleted SQ has info %h",
                 last_info(
                     hn_pkg::EVT_INVALID_DB_REG, 1
                 )
                 ));
    end

    // The other SQs of the CQ run on
    model.step = "release the shared CQ";
    vf.hold_cq.delete(1);
    vf.reg_wr(hn_regs_pkg::cq_head_db(1), vf.cqs[1].head);
    for (int i = 0; i < cmds[1].size(); i++) vf.wait_done(cmds[1][i]);
    for (int i = 0; i < cmds[3].size(); i++) vf.wait_done(cmds[3][i]);
    fork
      traffic(vf, 1, 30, 2, 4);
      traffic(vf, 3, 30, 2, 4);
    join
  endtask

  // ==========================================================================
  // Timeout and aborts
  // ==========================================================================

  function int tag_of(hn_tb_cmd cmd);
    tag_of = -1;
    foreach (model.dispatched_tag[t]) if (model.dispatched_tag[t] == cmd) tag_of = t;
  endfunction

  task wait_dispatched(hn_tb_cmd cmd);
    int unsigned waited;
    waited = 0;
    while (!cmd.dispatched && waited < 20000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (!cmd.dispatched) model.fatal($sformatf("CID %0d never reaches the back end", cmd.cid));
  endtask

  task host_abort(hn_tb_host h, hn_tb_cmd victim, output bit [31:0] dw0);
    hn_tb_cmd cmd;
    cmd = h.admin_cmd(8'h08);
    cmd.sqe_dw[10] = {16'(victim.cid), 16'(victim.sqid)};
    h.admin(cmd);
    dw0 = cmd.cqe_dw0;
  endtask

  longint      cpl_cycle_of[int unsigned];
  int unsigned race_same;
  int unsigned race_apart;

  // Counts races where the completion and the abort of a tag are taken in one cycle
  task race_monitor();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) continue;
      if (vif.be_cpl_valid && vif.be_cpl_ready) cpl_cycle_of[vif.be_cpl.tag] = model.cycle;
      if (vif.be_abort_valid && vif.be_abort_ready && !vif.be_abort.whole_func &&
          backend.race_abort && cpl_cycle_of.exists(
              vif.be_abort.tag
          )) begin
        if (cpl_cycle_of[vif.be_abort.tag] == model.cycle) race_same++;
        else race_apart++;
      end
    end
  endtask

  task test_timeout_abort();
    hn_tb_host          pf;
    hn_tb_cmd           victim;
    hn_tb_cmd           burst          [$];
    bit          [31:0] dw0;
    longint             dispatch_cycle;
    int                 tag;
    int                 seen_timeout;
    int                 seen_abort;
    int unsigned        aborts;
    localparam int unsigned Timeout = 4000;
    fork
      race_monitor();
    join_none
    pf = host_of(0);
    pf.enable();
    pf.create_cq(1, 64, 1, 1);
    pf.create_sq(1, 64, 1);

    // A command the back end never completes times out
    model.step = "timeout";
    fw.wr(hn_regs_pkg::FW_TIMEOUT, Timeout);
    seen_timeout = fw.count_events(hn_pkg::EVT_CMD_TIMEOUT, 0);
    seen_abort = fw.count_events(hn_pkg::EVT_ABORT_DONE, 0);
    aborts = backend.abort_log.size();
    backend.hold_next = 1;
    victim = pf.io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
    victim.exp_sc = hn_pkg::SC_ABORT_REQUESTED;
    pf.submit(victim);
    wait_dispatched(victim);
    dispatch_cycle = model.cycle;
    tag = tag_of(victim);
    traffic(pf, 1, 30, 8, 4);
    pf.wait_done(victim);
    wait_event(hn_pkg::EVT_ABORT_DONE, 0, seen_abort);
    if (fw.count_events(hn_pkg::EVT_CMD_TIMEOUT, 0) != seen_timeout + 1) begin
      model.fail($sformatf(
                 "%0d timeout events, expected one",
                 fw.count_events(
                     hn_pkg::EVT_CMD_TIMEOUT, 0
                 ) - seen_timeout
                 ));
    end
    if (last_info(hn_pkg::EVT_CMD_TIMEOUT, 0) != tag) begin
      model.fail($sformatf(
                 "timeout event names tag %0d, the held command has tag %0d",
                 last_info(
                     hn_pkg::EVT_CMD_TIMEOUT, 0
                 ),
                 tag
                 ));
    end
    foreach (fw.events[i]) begin
      if (fw.events[i].code == hn_pkg::EVT_CMD_TIMEOUT && fw.events[i].func == 0 &&
          (fw.events[i].cycle < dispatch_cycle + Timeout - 64 ||
           fw.events[i].cycle > dispatch_cycle + Timeout + 2 * cfg.num_tags + 400)) begin
        model.fail($sformatf(
                   "timeout event %0d cycles after dispatch, timeout %0d",
                   fw.events[i].cycle - dispatch_cycle,
                   Timeout
                   ));
      end
    end
    if (backend.abort_log.size() != aborts + 1 || backend.abort_log[$].whole_func ||
        backend.abort_log[$].tag != tag) begin
      model.fail($sformatf(
                 "the timeout sent %0d aborts, expected one for tag %0d",
                 backend.abort_log.size() - aborts,
                 tag
                 ));
    end
    if (last_info(hn_pkg::EVT_ABORT_DONE, 0) != tag) begin
      model.fail(
          $sformatf(
          "EVT_ABORT_DONE has info %h, expected tag %0d", last_info(hn_pkg::EVT_ABORT_DONE, 0), tag
          ));
    end
    fw.wr(hn_regs_pkg::FW_TIMEOUT, 0);

    // Host Abort through firmware
    model.step = "host Abort";
    aborts = backend.abort_log.size();
    backend.hold_next = 1;
    victim = pf.io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
    victim.exp_sc = hn_pkg::SC_ABORT_REQUESTED;
    pf.submit(victim);
    wait_dispatched(victim);
    tag = tag_of(victim);
    host_abort(pf, victim, dw0);
    if (dw0[0]) model.fail("Abort reports its target as not aborted");
    pf.wait_done(victim);
    if (backend.abort_log.size() != aborts + 1 || backend.abort_log[$].tag != tag) begin
      model.fail("the host Abort did not reach the back end as one single-tag abort");
    end

    // Completion in the cycle of the abort, tags recycled at once
    backend.race_abort = 1;
    for (int round = 0; round < 6; round++) begin
      model.step = $sformatf("completion racing abort, round %0d", round);
      backend.hold_next = 1;
      victim = pf.io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
      pf.submit(victim);
      wait_dispatched(victim);
      if (round % 2) fw.wr(hn_regs_pkg::FW_TIMEOUT, 300);
      else host_abort(pf, victim, dw0);
      pf.wait_done(victim);
      fw.wr(hn_regs_pkg::FW_TIMEOUT, 0);
      burst.delete();
      for (int n = 0; n < 16; n++) begin
        burst.push_back(pf.io_cmd(1, ($urandom % 2) ? 8'h00 : 8'h02, 512, PRP_SINGLE, 0));
      end
      pf.submit_burst(burst);
      foreach (burst[i]) pf.wait_done(burst[i]);
    end
    backend.race_abort = 0;
    $display("[%0d] completion and abort taken in one cycle %0d times, apart %0d times",
             model.cycle, race_same, race_apart);
    if (race_same == 0)
      model.fail("no completion met its abort in one cycle, so the case was not reached");
    traffic(pf, 1, 40, 16, 8);
  endtask

  // ==========================================================================
  // Function reset with everything that holds a tag (R6)
  // ==========================================================================

  task test_flr_aer();
    hn_tb_host          pf;
    hn_tb_host          vf;
    hn_tb_cmd           aer;
    hn_tb_cmd           cmd;
    hn_tb_cmd           burst        [$];
    hn_tb_fw_cmd        held         [$];
    bit          [31:0] status;
    bit          [31:0] csts;
    int unsigned        cycles;
    int unsigned        ready_pct;
    int                 seen_start;
    int                 seen_done;
    int                 seen_reclaim;
    int unsigned        polls;
    fork
      fence_monitor();
    join_none
    fw.assign_vf(1, 4, 2);
    pf = host_of(0);
    pf.enable();
    pf.create_cq(1, 64, 1, 1);
    pf.create_sq(1, 64, 1);
    fork
      load(pf, 1, 16, 8);
    join_none
    for (int phase = 0; phase < 2; phase++) begin
      vf = host_of(1);
      vf.enable();
      vf.create_cq(1, 4, 1, 1);
      vf.create_sq(1, 32, 1);
      vf.create_cq(2, 64, 1, 1);
      vf.create_sq(2, 64, 2);

      // Two requests held by firmware
      for (int i = 0; i < 2; i++) begin
        aer = vf.admin_cmd(8'h0c);
        aer.check_status = 0;
        vf.submit(aer);
      end

      // A full CQ with parked CQEs
      vf.hold_cq[1] = 1;
      for (int n = 0; n < 12; n++) begin
        cmd = vf.io_cmd(1, ($urandom % 2) ? 8'h00 : 8'h02, 512, PRP_SINGLE, 0);
        vf.submit(cmd);
      end
      repeat (3000) @(posedge vif.clk);
      held.delete();
      foreach (fw.held_aer[i]) if (fw.held_aer[i].func == 1) held.push_back(fw.held_aer[i]);
      if (held.size() != 2) begin
        model.fail($sformatf("firmware holds %0d requests of VF 1, expected 2", held.size()));
      end

      // Granted fetches that cannot issue under AR backpressure
      ready_pct = cfg.ready_pct;
      cfg.ready_pct = 0;
      burst.delete();
      for (int n = 0; n < 40; n++) burst.push_back(vf.io_cmd(2, 8'h02, 1024, PRP_SINGLE, 0));
      vf.submit_burst(burst);
      repeat (40) @(posedge vif.clk);

      // Reset
      vf.alive = 0;
      dma_fence[1] = model.cycle;
      seen_reclaim = fw.count_events(hn_pkg::EVT_FUNC_RESET, 1);
      seen_done = fw.count_events(hn_pkg::EVT_RESET_DONE, 1);
      if (phase == 0) begin
        model.step = "controller reset of VF 1 with held tags";
        seen_start = fw.count_events(hn_pkg::EVT_CC_DISABLE, 1);
        mmio.write(1, 0, hn_regs_pkg::REG_CC,
                   (32'd6 << hn_regs_pkg::CC_IOSQES_LSB) | (32'd4 << hn_regs_pkg::CC_IOCQES_LSB));
        repeat (400) @(posedge vif.clk);
        cfg.ready_pct = ready_pct;
        polls = 0;
        do begin
          read_csts(1, csts);
          polls++;
        end while (csts[hn_regs_pkg::CSTS_RDY_BIT] && polls < 50000);
        if (csts[hn_regs_pkg::CSTS_RDY_BIT])
          model.fatal("CSTS.RDY of VF 1 stays 1 after CC.EN 1 to 0");
        check_quiet(1, "controller reset");
        expect_reset_events(1, hn_pkg::EVT_CC_DISABLE, seen_start, seen_done,
                            hn_regs_pkg::RESET_KIND_CC);
      end else begin
        seen_start = fw.count_events(hn_pkg::EVT_FLR, 1);
        fork
          begin
            repeat (400) @(posedge vif.clk);
            cfg.ready_pct = ready_pct;
          end
        join_none
        flr(1, cycles);
        cfg.ready_pct = ready_pct;
        check_quiet(1, "FLR");
        expect_reset_events(1, hn_pkg::EVT_FLR, seen_start, seen_done, hn_regs_pkg::RESET_KIND_FLR);
      end
      wait_event(hn_pkg::EVT_FUNC_RESET, 1, seen_reclaim + 1);
      foreach (held[i]) begin
        bit found;
        found = 0;
        foreach (fw.events[e]) begin
          if (fw.events[e].code == hn_pkg::EVT_FUNC_RESET && fw.events[e].func == 1 &&
              fw.events[e].info == held[i].tag) begin
            found = 1;
          end
        end
        if (!found) model.fail($sformatf("no EVT_FUNC_RESET for held tag %0d", held[i].tag));
      end
      dma_fence.delete(1);
      forget_function(1);

      // Late firmware requests for the reclaimed tags are refused
      model.step = "late firmware requests after the reset";
      vf = host_of(1);
      vf.enable();
      if (held.size() == 2) begin
        fw.complete(held[0], 0, 0);
        late_transfer(held[1], status);
        if (!status[hn_regs_pkg::XFER_REFUSED_BIT]) begin
          model.fail(
              $sformatf(
              "late firmware transfer of reclaimed tag %0d ends with status %h", held[1].tag, status
              ));
        end
      end
      repeat (1000) @(posedge vif.clk);
      vf.alive = 0;
      ctrl_reset(vf, cycles);
      forget_function(1);
    end
    halt_load(0);
  endtask

  // ==========================================================================
  // Errors
  // ==========================================================================

  task test_errors();
    hn_tb_host          pf;
    hn_tb_host          vf1;
    hn_tb_host          vf2;
    hn_tb_cmd           cmd;
    hn_tb_cmd           later;
    bit          [31:0] csts;
    longint             last_read;
    int unsigned        cycles;
    int                 seen;
    fw.assign_vf(1, 3, 2);
    fw.assign_vf(2, 3, 2);
    pf  = host_of(0);
    vf1 = host_of(1);
    vf2 = host_of(2);
    pf.enable();
    pf.create_cq(1, 64, 1, 1);
    pf.create_sq(1, 64, 1);
    vf1.enable();
    vf1.create_cq(1, 32, 1, 1);
    vf1.create_sq(1, 16, 1);
    vf1.create_sq(2, 16, 1);
    vf2.enable();
    vf2.create_cq(1, 32, 1, 1);
    vf2.create_sq(1, 16, 1);
    fork
      load(pf, 1, 16, 8);
    join_none
    io_one(vf1, 2, 8'h02, 2048, 0);

    // SQE fetch error on VF 1
    model.step = "SQE fetch error";
    seen = fw.count_events(hn_pkg::EVT_SQE_FETCH_ERROR, 1);
    mem.inject_error(vf1.sqs[1].region.base, hn_pkg::AXI_RESP_SLVERR);
    cmd = vf1.io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
    vf1.submit(cmd);
    wait_event(hn_pkg::EVT_SQE_FETCH_ERROR, 1, seen);
    mem.clear_errors();
    if (last_info(hn_pkg::EVT_SQE_FETCH_ERROR, 1) != 1) begin
      model.fail($sformatf(
                 "SQE fetch error event has info %h, expected SQ 1",
                 last_info(
                     hn_pkg::EVT_SQE_FETCH_ERROR, 1
                 )
                 ));
    end
    read_csts(1, csts);
    if (!csts[hn_regs_pkg::CSTS_CFS_BIT])
      model.fail("CSTS.CFS of VF 1 is 0 after an SQE fetch error");
    read_csts(0, csts);
    if (csts[hn_regs_pkg::CSTS_CFS_BIT])
      model.fail("CSTS.CFS of the primary set by an error of VF 1");
    read_csts(2, csts);
    if (csts[hn_regs_pkg::CSTS_CFS_BIT]) model.fail("CSTS.CFS of VF 2 set by an error of VF 1");

    // Fetching stops for VF 1 only
    last_read = model.last_sq_read.exists(hn_tb_model::q_key(1, 2)) ?
        model.last_sq_read[hn_tb_model::q_key(1, 2)] : -1;
    later = vf1.io_cmd(2, 8'h00, 0, PRP_SINGLE, 0);
    vf1.submit(later);
    io_one(vf2, 1, 8'h02, 4096, 0);
    repeat (2000) @(posedge vif.clk);
    if (later.dispatched || (model.last_sq_read.exists(
            hn_tb_model::q_key(1, 2)
        ) && model.last_sq_read[hn_tb_model::q_key(
            1, 2
        )] != last_read)) begin
      model.fail("VF 1 still fetches after its SQE fetch error");
    end

    // A controller reset clears CSTS.CFS
    vf1.alive = 0;
    ctrl_reset(vf1, cycles);
    check_quiet(1, "controller reset after a fetch error");
    check_after_ctrl_reset(vf1);
    forget_function(1);
    vf1 = host_of(1);
    vf1.enable();
    vf1.create_cq(1, 32, 1, 1);
    vf1.create_sq(1, 16, 1);
    traffic(vf1, 1, 20, 8, 4);

    // CQE write error on VF 2
    model.step = "CQE write error";
    seen = fw.count_events(hn_pkg::EVT_CQE_WRITE_ERROR, 2);
    mem.inject_error(vf2.cqs[1].region.base, hn_pkg::AXI_RESP_DECERR);
    cmd = vf2.io_cmd(1, 8'h02, 1024, PRP_SINGLE, 0);
    vf2.submit(cmd);
    wait_event(hn_pkg::EVT_CQE_WRITE_ERROR, 2, seen);
    mem.clear_errors();
    if (last_info(hn_pkg::EVT_CQE_WRITE_ERROR, 2) != 1) begin
      model.fail($sformatf(
                 "CQE write error event has info %h, expected SQ 1",
                 last_info(
                     hn_pkg::EVT_CQE_WRITE_ERROR, 2
                 )
                 ));
    end
    read_csts(2, csts);
    if (!csts[hn_regs_pkg::CSTS_CFS_BIT])
      model.fail("CSTS.CFS of VF 2 is 0 after a CQE write error");
    read_csts(0, csts);
    if (csts[hn_regs_pkg::CSTS_CFS_BIT])
      model.fail("CSTS.CFS of the primary set by an error of VF 2");
    read_csts(1, csts);
    if (csts[hn_regs_pkg::CSTS_CFS_BIT]) model.fail("CSTS.CFS of VF 1 set by an error of VF 2");
    later = vf2.io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
    vf2.submit(later);
    repeat (2000) @(posedge vif.clk);
    if (later.dispatched) model.fail("VF 2 still fetches after its CQE write error");
    traffic(vf1, 1, 20, 8, 4);

    vf2.alive = 0;
    ctrl_reset(vf2, cycles);
    check_quiet(2, "controller reset after a CQE write error");
    check_after_ctrl_reset(vf2);
    forget_function(2);
    vf2 = host_of(2);
    vf2.enable();
    vf2.create_cq(1, 32, 1, 1);
    vf2.create_sq(1, 16, 1);
    traffic(vf2, 1, 20, 8, 4);
    halt_load(0);
  endtask

  // ==========================================================================
  // Specification review cases
  // ==========================================================================

  // VF 1 offline with several SQs on its ready list, a slot moved to VF 2
  task test_review_lists();
    hn_tb_host          pf;
    hn_tb_host          vf1;
    hn_tb_host          vf2;
    hn_tb_cmd           cmd;
    bit          [31:0] data;
    int unsigned        old_slot[$];
    int unsigned        moved;
    int unsigned        free_vq;
    int unsigned        filler;
    int unsigned        count;
    fw.assign_vf(1, 5, 2);
    pf  = host_of(0);
    vf1 = host_of(1);
    pf.enable();
    vf1.enable();
    vf1.create_cq(1, 64, 1, 1);
    for (int q = 1; q <= 4; q++) vf1.create_sq(q, 16, 1);
    for (int q = 0; q < 5; q++) begin
      query(hn_pkg::RSC_QUERY_MAP, 1, hn_pkg::RSC_VQ, q, data);
      old_slot.push_back(data[9:0]);
    end

    // A tag limit below 10 holds every I/O grant, so the SQs stay listed
    set_tag_limit(1, 0);
    for (int q = 1; q <= 4; q++) begin
      for (int n = 0; n < 3; n++) begin
        cmd = vf1.io_cmd(q, 8'h00, 0, PRP_SINGLE, 0);
        vf1.submit(cmd);
      end
    end
    repeat (1000) @(posedge vif.clk);
    foreach (model.open_cmds[k]) begin
      if (model.open_cmds[k].func == 1 && model.open_cmds[k].dispatched)
        model.fail("VF 1 got an I/O grant with a tag limit of 0");
    end

    // Offline with the SQs linked
    model.step = "VF 1 offline with listed SQs";
    vf1.alive  = 0;
    fork
      fence_at_go(1);
    join_none
    fw.rsc_expect(hn_pkg::RSC_OFFLINE, 1, hn_pkg::RSC_VQ, 0, hn_pkg::RSC_OK);
    check_quiet(1, "secondary offline");
    forget_function(1);
    model.dma_forbidden[1] = 1;

    // Take the rest of the pool, so the slots VF 1 gives back are the only free ones
    query(hn_pkg::RSC_QUERY_POOL, 0, hn_pkg::RSC_VQ, 0, data);
    free_vq = data[9:0];
    filler  = 3;
    while (free_vq != 0 && filler < cfg.num_func) begin
      count = (free_vq > hn_pkg::VF_MAX_VQ) ? hn_pkg::VF_MAX_VQ : free_vq;
      fw.rsc_expect(hn_pkg::RSC_SET_COUNT, filler, hn_pkg::RSC_VQ, count, hn_pkg::RSC_OK);
      free_vq -= count;
      filler++;
    end
    fw.rsc_expect(hn_pkg::RSC_SET_COUNT, 1, hn_pkg::RSC_VQ, 2, hn_pkg::RSC_OK);
    fw.rsc_expect(hn_pkg::RSC_SET_COUNT, 2, hn_pkg::RSC_VQ, 3, hn_pkg::RSC_OK);
    fw.rsc_expect(hn_pkg::RSC_SET_COUNT, 2, hn_pkg::RSC_VI, 1, hn_pkg::RSC_OK);
    fw.rsc_expect(hn_pkg::RSC_ONLINE, 2, hn_pkg::RSC_VQ, 0, hn_pkg::RSC_OK);
    model.dma_forbidden[2] = 0;
    moved = 0;
    for (int q = 0; q < 3; q++) begin
      query(hn_pkg::RSC_QUERY_MAP, 2, hn_pkg::RSC_VQ, q, data);
      foreach (old_slot[i]) if (i >= 2 && old_slot[i] == data[9:0]) moved++;
    end
    $display("[%0d] %0d of VF 2's slots were VF 1's listed slots", model.cycle, moved);
    if (moved == 0) model.fail("no slot of VF 1 moved to VF 2, so the case was not reached");

    // The moved slots are rung on VF 2
    model.step = "VF 2 on slots taken from VF 1";
    vf2 = host_of(2);
    vf2.enable();
    vf2.create_cq(1, 32, 0, 1);
    vf2.create_sq(1, 16, 1);
    vf2.create_sq(2, 16, 1);
    fork
      traffic(vf2, 1, 30, 8, 4);
      traffic(vf2, 2, 30, 8, 4);
    join

    // VF 1 back online loses no SQ
    model.step = "VF 1 back online";
    set_tag_limit(1, cfg.num_tags);
    fw.rsc_expect(hn_pkg::RSC_ONLINE, 1, hn_pkg::RSC_VQ, 0, hn_pkg::RSC_OK);
    model.dma_forbidden[1] = 0;

    // CC.EN is still 1 from before the offline, so it is cleared ahead of the enable
    vf1 = host_of(1);
    vf1.reg_wr(hn_regs_pkg::REG_CC, 0);
    vf1.wait_rdy(0);
    vf1.enable();
    vf1.create_cq(1, 32, 1, 1);
    vf1.create_sq(1, 16, 1);
    traffic(vf1, 1, 30, 8, 4);
    fork
      traffic(vf2, 1, 20, 8, 4);
      traffic(vf1, 1, 20, 8, 4);
    join
  endtask

  // Write commands cut by an FLR: every chunk after the fence ends with the error flag
  task test_review_stale_write();
    hn_tb_host   pf;
    hn_tb_host   vf;
    int unsigned cycles;
    int unsigned open;
    fork
      chunk_monitor();
    join_none
    fw.assign_vf(1, 3, 2);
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
      load(pf, 1, 16, 8);
      load(vf, 1, 28, 16, 8'h01);
      load(vf, 2, 28, 16, 8'h01);
    join_none
    for (int round = 0; round < 2; round++) begin
      repeat (3000 + $urandom % 1000) @(posedge vif.clk);
      halt_load(1);
      open = open_of(1);
      vf.alive = 0;
      cut_chunks = 0;
      model.fence(1);
      chunk_fence[1] = model.cycle;
      flr(1, cycles);
      $display("[%0d] FLR of VF 1 took %0d cycles with %0d write commands open, %0d chunks cut",
               model.cycle, cycles, open, cut_chunks);
      check_quiet(1, "FLR");
      if (cut_chunks == 0) model.fail("the FLR cut no write chunk, so the case was not reached");
      chunk_fence.delete(1);
      forget_function(1);
      vf = host_of(1);
      vf.enable();
      vf.create_cq(1, 64, 1, 1);
      vf.create_sq(1, 32, 1);
      vf.create_sq(2, 32, 1);
      fork
        load(vf, 1, 28, 16, 8'h01);
        load(vf, 2, 28, 16, 8'h01);
      join_none
    end
    repeat (2000) @(posedge vif.clk);
    halt_load(1);
    halt_load(0);
  endtask

  // Primary restore before the first enable, pending allocation across CC.EN 1 to 0
  task test_review_restore();
    hn_tb_host          pf;
    bit          [31:0] data;
    int unsigned        pool;
    int unsigned        cycles;
    query(hn_pkg::RSC_QUERY_POOL, 0, hn_pkg::RSC_VQ, 0, data);
    pool = data[9:0];

    // Restore applies at once before the first enable
    model.step = "primary restore";
    fw.rsc_expect(hn_pkg::RSC_PRIMARY_RESTORE, 0, hn_pkg::RSC_VQ, 4, hn_pkg::RSC_OK);
    query(hn_pkg::RSC_QUERY_FUNC, 0, hn_pkg::RSC_VQ, 0, data);
    if (data[9:0] != 4 || data[hn_regs_pkg::RSC_DATA_PEND_BIT]) begin
      model.fail($sformatf("primary query reads %h after a restore of 4", data));
    end
    query(hn_pkg::RSC_QUERY_POOL, 0, hn_pkg::RSC_VQ, 0, data);
    if (data[9:0] != pool - 4) begin
      model.fail($sformatf("pool holds %0d after a restore of 4 from %0d", data[9:0], pool));
    end
    pf = host_of(0);
    pf.enable();
    pf.create_cq(1, 16, 1, 1);
    pf.create_sq(5, 16, 1);
    io_one(pf, 5, 8'h02, 2048, 0);

    // Refused after the first enable
    fw.rsc_expect(hn_pkg::RSC_PRIMARY_RESTORE, 0, hn_pkg::RSC_VQ, 6, hn_pkg::RSC_ERR_SEQUENCE);

    // A primary allocation stays pending across CC.EN 1 to 0
    model.step = "pending primary allocation";
    virt(pf, 1, 0, 0, 6, 0, 0);
    query(hn_pkg::RSC_QUERY_FUNC, 0, hn_pkg::RSC_VQ, 0, data);
    if (data[9:0] != 4 || !data[hn_regs_pkg::RSC_DATA_PEND_BIT] ||
        data[hn_regs_pkg::RSC_DATA_PENDING_LSB+:hn_regs_pkg::RSC_DATA_FIELD_W] != 6) begin
      model.fail($sformatf("primary query reads %h with an allocation of 6 pending", data));
    end
    pf.alive = 0;
    ctrl_reset(pf, cycles);
    check_quiet(0, "controller reset");
    check_after_ctrl_reset(pf);
    forget_function(0);
    query(hn_pkg::RSC_QUERY_FUNC, 0, hn_pkg::RSC_VQ, 0, data);
    if (data[9:0] != 4 || !data[hn_regs_pkg::RSC_DATA_PEND_BIT]) begin
      model.fail($sformatf(
                 "primary query reads %h after CC.EN 1 to 0, the allocation must wait", data));
    end
    pf = host_of(0);
    pf.enable();
    pf.create_cq(1, 16, 1, 1);
    pf.create_sq(7, 16, 1, 0, 1, hn_pkg::SC_INVALID_QID);
    pf.create_sq(5, 16, 1);
    io_one(pf, 5, 8'h01, 2048, 0);

    // Applied at the next FLR of function 0
    model.step = "FLR of function 0 applies the allocation";
    pf.alive   = 0;
    model.fence(0);
    flr(0, cycles);
    check_quiet(0, "FLR");
    forget_function(0);
    query(hn_pkg::RSC_QUERY_FUNC, 0, hn_pkg::RSC_VQ, 0, data);
    if (data[9:0] != 6 || data[hn_regs_pkg::RSC_DATA_PEND_BIT]) begin
      model.fail($sformatf("primary query reads %h after the FLR, expected 6 applied", data));
    end
    pf = host_of(0);
    pf.enable();
    pf.create_cq(1, 16, 1, 1);
    pf.create_sq(7, 16, 1);
    traffic(pf, 7, 30, 8, 8);
    fw.check_pool(hn_pkg::RSC_VQ, cfg.vq_flex);
  endtask

  // CQEs parked on one full CQ hold every I/O tag, and an admin Delete SQ still runs
  task test_review_admin_reserve();
    hn_tb_host   vf;
    hn_tb_cmd    cmds[$];
    hn_tb_cmd    cmd;
    int unsigned dispatched;
    int unsigned posted;
    fw.assign_vf(1, 3, 2);
    vf = host_of(1);
    vf.enable();
    set_tag_limit(1, 16);
    vf.create_cq(1, 4, 1, 1);
    vf.create_sq(1, 64, 1);
    vf.hold_cq[1] = 1;
    for (int n = 0; n < 40; n++) begin
      cmd = vf.io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
      vf.submit(cmd);
      cmds.push_back(cmd);
    end
    wait_quiet();
    dispatched = 0;
    posted = 0;
    foreach (cmds[i]) begin
      if (cmds[i].dispatched) dispatched++;
      if (cmds[i].completed) posted++;
    end
    $display(
        "[%0d] VF 1: %0d of 40 commands dispatched, %0d CQEs written, the rest parked or unfetched",
        model.cycle, dispatched, posted);
    if (dispatched == cmds.size())
      model.fail("every command was dispatched, so the tags never ran out");

    // The admin queue is still fetched
    model.step = "admin Delete SQ with every I/O tag parked";
    vf.delete_sq(1);
    forget_sq(1, 1);
    vf.hold_cq.delete(1);
    vf.reg_wr(hn_regs_pkg::cq_head_db(1), vf.cqs[1].head);
    set_tag_limit(1, cfg.num_tags);
    vf.create_sq(1, 16, 1);
    traffic(vf, 1, 30, 8, 4);
  endtask

  // ==========================================================================
  // FLR with hundreds of commands in flight
  // ==========================================================================

  task test_flr_many();
    hn_tb_host       pf;
    hn_tb_host       vf1;
    hn_tb_host       vf2;
    int unsigned     in_flight;
    int unsigned     waited;
    int unsigned     cycles;
    longint unsigned others_before;
    fork
      fence_monitor();
    join_none
    fw.assign_vf(1, 9, 2);
    fw.assign_vf(2, 3, 2);
    pf  = host_of(0);
    vf1 = host_of(1);
    vf2 = host_of(2);
    pf.enable();
    pf.create_cq(1, 64, 1, 1);
    pf.create_sq(1, 64, 1);
    vf2.enable();
    vf2.create_cq(1, 64, 1, 1);
    vf2.create_sq(1, 64, 1);
    vf1.enable();
    vf1.create_cq(1, 1024, 1, 1);
    for (int q = 1; q <= 8; q++) vf1.create_sq(q, 64, 1);
    fork
      load(pf, 1, 24, 8);
      load(vf2, 1, 24, 8);
    join_none
    for (int q = 1; q <= 8; q++) begin
      automatic int sq = q;
      fork
        load(vf1, sq, 62, 32);
      join_none
    end

    // Wait for hundreds of VF 1 commands in the block
    waited = 0;
    do begin
      repeat (100) @(posedge vif.clk);
      waited += 100;
      in_flight = 0;
      foreach (model.open_cmds[k]) begin
        if (model.open_cmds[k].func == 1 && model.open_cmds[k].dispatched) in_flight++;
      end
    end while (in_flight < 300 && waited < 40000);
    halt_load(1);
    in_flight = 0;
    foreach (model.open_cmds[k]) begin
      if (model.open_cmds[k].func == 1 && model.open_cmds[k].dispatched) in_flight++;
    end
    if (in_flight < 200) begin
      model.fail($sformatf(
                 "only %0d commands of VF 1 in flight at its FLR, expected hundreds", in_flight));
    end

    // FLR while the others run on
    vf1.alive = 0;
    model.fence(1);
    dma_fence[1]  = model.cycle;
    others_before = cqes_of(0) + cqes_of(2);
    flr(1, cycles);
    $display(
        "[%0d] FLR of VF 1 took %0d cycles with %0d commands in flight, others completed %0d meanwhile",
        model.cycle, cycles, in_flight, cqes_of(0) + cqes_of(2) - others_before);
    if (cqes_of(0) + cqes_of(2) == others_before && cycles > 2000)
      model.fail("the other functions completed nothing during the FLR");
    check_quiet(1, "FLR");
    dma_fence.delete(1);
    forget_function(1);

    vf1 = host_of(1);
    vf1.enable();
    vf1.create_cq(1, 64, 1, 1);
    vf1.create_sq(1, 64, 1);
    traffic(vf1, 1, 40, 16, 8);
    halt_load(0);
    halt_load(2);
  endtask
