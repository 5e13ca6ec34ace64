// ============================================================================
// hn_tb_tests_vi_turns.svh : MSI-X accesses while VI slots are given
// ============================================================================

  task run_vi_turns_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_vi_turns_write": test_vi_turns(0, 0);
      "top_vi_turns_read":  test_vi_turns(1, 0);
      "top_vi_turns_flr":   test_vi_turns(0, 1);
      default:              found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Stimulus timing
  // ==========================================================================

  localparam int unsigned GrantOpDelay       = 13;     // first access after the op's first APB access
  localparam int unsigned GrantFlrDelay      = 15;     // first access after the FLR strobe
  localparam int unsigned GrantDoorbellDelay = 4;      // doorbell after its MSI-X access
  localparam int unsigned GrantGapMax        = 6;      // cycles from one answer to the next access
  localparam int unsigned GrantIdleSamples   = 4;
  localparam int unsigned GrantCap           = 200000; // edges before a probe counts as lost
  localparam int unsigned GrantFlrVectors    = 500;    // growth of the primary on the large build

  // ==========================================================================
  // Host slave probe
  // ==========================================================================

  // Ticks count the rising edges seen by the probe. An offer is the first edge at which a
  // valid is seen for a new request, and an answer the edge of the B or last R handshake.
  longint          probe_tick;
  int unsigned     probe_lane;
  longint          probe_offer  [int unsigned];
  longint          probe_answer [int unsigned];
  bit       [31:0] probe_rdata  [int unsigned];
  bit              probe_aw_held;
  bit              probe_ar_held;
  bit              probe_mar_held;
  longint          probe_sqe;
  longint          probe_sqe_from;
  longint          probe_apb;
  longint          probe_strobe;
  longint          probe_flr_done;
  bit              probe_ready;
  bit              probe_op_done;

  // Results of the last probe run
  longint          probe_lat    [$];
  longint          probe_db_offer;
  longint          probe_db_answer;
  longint          probe_db_ahead;
  longint          probe_first;
  longint          probe_last;

  function void probe_sample(int unsigned sq_func);
    hn_tb_region region;
    probe_tick++;
    if (vif.s_awvalid && !probe_aw_held) probe_offer[vif.s_awid] = probe_tick;
    probe_aw_held = vif.s_awvalid && !vif.s_awready;
    if (vif.s_arvalid && !probe_ar_held) probe_offer[vif.s_arid] = probe_tick;
    probe_ar_held = vif.s_arvalid && !vif.s_arready;
    if (vif.s_bvalid && vif.s_bready) probe_answer[vif.s_bid] = probe_tick;
    if (vif.s_rvalid && vif.s_rready && vif.s_rlast) begin
      probe_answer[vif.s_rid] = probe_tick;
      probe_rdata[vif.s_rid]  = vif.s_rdata[8*probe_lane+:32];
    end
    if (vif.m_arvalid && !probe_mar_held && probe_sqe < 0 && probe_sqe_from >= 0) begin
      region = mem.region_of(vif.m_araddr);
      if (region != null && region.kind == REGION_SQ && region.func == int'(sq_func) &&
          region.qid == 1)
        probe_sqe = probe_tick;
    end
    probe_mar_held = vif.m_arvalid && !vif.m_arready;
    if (probe_apb < 0 && vif.psel && !vif.penable && vif.pwrite &&
        vif.paddr == hn_regs_pkg::FW_RSC_CMD)
      probe_apb = probe_tick;
    if (probe_flr_done < 0 && probe_strobe >= 0 && vif.flr_done[0]) probe_flr_done = probe_tick;
  endfunction

  function void probe_drive_aw(bit [7:0] id, bit bar, int unsigned func, int unsigned addr,
                               bit [31:0] data);
    vif.s_awvalid <= 1'b1;
    vif.s_awid    <= id;
    vif.s_awaddr  <= hn_pkg::S_ADDR_W'(addr);
    vif.s_awlen   <= 8'd0;
    vif.s_awsize  <= 3'd2;
    vif.s_awburst <= 2'b01;
    vif.s_awuser  <= {bar, hn_pkg::FUNC_W'(func)};
    vif.s_wvalid  <= 1'b1;
    vif.s_wdata   <= hn_pkg::DATA_W'(data) << (8 * (addr % 32));
    vif.s_wstrb   <= 32'hf << (addr % 32);
    vif.s_wlast   <= 1'b1;
  endfunction

  function void probe_drive_ar(bit [7:0] id, int unsigned func, int unsigned addr);
    vif.s_arvalid <= 1'b1;
    vif.s_arid    <= id;
    vif.s_araddr  <= hn_pkg::S_ADDR_W'(addr);
    vif.s_arlen   <= 8'd0;
    vif.s_arsize  <= 3'd2;
    vif.s_arburst <= 2'b01;
    vif.s_aruser  <= {1'b1, hn_pkg::FUNC_W'(func)};
  endfunction

  function bit [7:0] probe_id();
    probe_id = mmio.next_id;
    mmio.next_id++;
    probe_offer.delete(probe_id);
    probe_answer.delete(probe_id);
    probe_rdata.delete(probe_id);
  endfunction

  // MSI-X accesses of VF g's vector 1 Message Data, each offered 1 to GrantGapMax cycles
  // after the answers before it, and the SQ 1 tail doorbell of VF h GrantDoorbellDelay
  // cycles after access number db_round (none when negative). Start 0 is at once and makes
  // the given count of accesses, or rings the doorbell alone for a count of 0. Start 1 is
  // GrantOpDelay after the first FW_RSC_CMD write and runs until probe_op_done. Start 2
  // strobes the FLR of the primary, starts GrantFlrDelay later and runs until flr_done_o.
  task probe_run(int unsigned start, bit is_read, int unsigned g, int unsigned h,
                 int unsigned accesses, int db_round, bit [31:0] tail);
    int unsigned        addr;
    int unsigned        edges;
    int                 issued;
    int                 current;
    longint             due;
    longint             db_due;
    bit          [ 7:0] id;
    bit          [ 7:0] db_id;
    bit                 open;
    bit                 db_open;
    bit                 stopped;
    bit                 aw_on;
    bit                 w_on;
    bit                 ar_on;
    bit          [31:0] value;

    addr  = hn_regs_pkg::MSIX_TABLE_BASE + 16 + hn_regs_pkg::MSIX_DATA;
    value = hn_tb_model::msix_data(g, 1);
    mmio.lock.get();
    mmio.in_flight  = 1;
    probe_lane      = addr % 32;
    probe_tick      = 0;
    probe_aw_held   = 0;
    probe_ar_held   = 0;
    probe_mar_held  = 0;
    probe_sqe       = -1;
    probe_sqe_from  = -1;
    probe_apb       = -1;
    probe_strobe    = -1;
    probe_flr_done  = -1;
    probe_db_offer  = -1;
    probe_db_answer = -1;
    probe_db_ahead  = -1;
    probe_first     = -1;
    probe_last      = -1;
    probe_lat.delete();
    issued  = 0;
    current = -1;
    edges   = 0;
    open    = 0;
    db_open = 0;
    aw_on   = 0;
    w_on    = 0;
    ar_on   = 0;
    db_due  = -1;
    due     = (start == 0) ? 1 : -1;
    @(posedge vif.clk);
    probe_ready = 1;
    if (start == 2) vif.flr[0] <= 1'b1;

    forever begin
      @(posedge vif.clk);
      edges++;
      probe_sample(h);
      model.progress();
      if (start == 2 && probe_strobe < 0) begin
        vif.flr[0]   <= 1'b0;
        probe_strobe = probe_tick;
        due          = probe_strobe + GrantFlrDelay;
      end
      if (start == 1 && due < 0 && probe_apb >= 0 && issued == 0) due = probe_apb + GrantOpDelay;

      // Handshakes of this edge
      if (vif.s_awvalid && vif.s_awready) begin
        vif.s_awvalid <= 1'b0;
        aw_on = 0;
      end
      if (vif.s_wvalid && vif.s_wready) begin
        vif.s_wvalid <= 1'b0;
        w_on = 0;
      end
      if (vif.s_arvalid && vif.s_arready) begin
        vif.s_arvalid <= 1'b0;
        ar_on = 0;
      end

      // Answers
      if (open && probe_answer.exists(id)) begin
        open = 0;
        probe_lat.push_back(probe_answer[id] - probe_offer[id]);
        probe_last = probe_answer[id];
        if (is_read && probe_rdata[id] != value) begin
          model.fail($sformatf("Message Data of VF %0d vector 1 reads %h in access %0d, programmed %h",
                               g, probe_rdata[id], current, value));
        end
        if (current == db_round && !is_read) probe_db_ahead = probe_answer[id];
        due = probe_tick + 1 + $urandom_range(GrantGapMax - 1, 0);
      end
      if (db_open && probe_answer.exists(db_id)) begin
        db_open         = 0;
        probe_db_offer  = probe_offer[db_id];
        probe_db_answer = probe_answer[db_id];
        due             = probe_tick + 1 + $urandom_range(GrantGapMax - 1, 0);
      end

      // End of the run, once every answer and the SQE read behind the doorbell are in
      case (start)
        0:       stopped = issued >= ((accesses == 0) ? 1 : accesses);
        1:       stopped = probe_op_done;
        default: stopped = probe_flr_done >= 0;
      endcase
      if (stopped && !open && !db_open && !(db_due >= 0 && probe_sqe < 0)) break;
      if (edges > GrantCap) begin
        model.fatal($sformatf("MSI-X probe still open after %0d cycles (access %s, doorbell %s, SQE read %s)",
                              GrantCap, open ? "open" : "answered", db_open ? "open" : "answered",
                              probe_sqe < 0 ? "not seen" : "seen"));
      end

      // Next MSI-X access, or the doorbell alone
      if (!stopped && !open && !db_open && due >= 0 && probe_tick + 1 >= due && !aw_on && !w_on &&
          !ar_on) begin
        if (start == 0 && accesses == 0) begin
          db_due = probe_tick + 1;
        end else begin
          id = probe_id();
          if (is_read) begin
            probe_drive_ar(id, g, addr);
            ar_on = 1;
          end else begin
            probe_drive_aw(id, 1'b1, g, addr, value);
            mmio.writes_open++;
            aw_on = 1;
            w_on  = 1;
          end
          if (probe_first < 0) probe_first = probe_tick + 1;
          current = issued;
          if (current == db_round) db_due = probe_tick + 1 + GrantDoorbellDelay;
          open = 1;
        end
        issued++;
        due = -1;
      end

      // The doorbell once its cycle has come and both write channels are free
      if (db_due >= 0 && !db_open && probe_sqe_from < 0 && probe_tick + 1 >= db_due && !aw_on &&
          !w_on) begin
        db_id = probe_id();
        probe_drive_aw(db_id, 1'b0, h, host_of(h).sq_db(1), tail);
        mmio.writes_open++;
        db_open        = 1;
        aw_on          = 1;
        w_on           = 1;
        probe_sqe_from = probe_tick + 1;
      end
    end
    mmio.in_flight = 0;
    probe_ready    = 0;
    mmio.lock.put();
  endtask

  // ==========================================================================
  // Set-up helpers
  // ==========================================================================

  // Every free VI slot is given to a spare VF, its entry written unmasked with a nonzero
  // address and data, and given back, so that a slot handed out later carries old content
  task grant_dirty_pool(int unsigned spares[$]);
    hn_pkg::rsc_reason_e        reason;
    bit                  [31:0] data;
    bit                  [63:0] value;
    int unsigned                free;
    int unsigned                count;
    int unsigned                base;
    model.step = "old content in every free VI slot";
    fw.rsc(hn_pkg::RSC_QUERY_POOL, 0, hn_pkg::RSC_VI, 0, reason, data);
    free = data[hn_regs_pkg::RSC_DATA_COUNT_LSB+:hn_regs_pkg::RSC_DATA_FIELD_W];
    foreach (spares[i]) begin
      if (free == 0) break;
      count = (free > hn_pkg::VF_MAX_VI) ? hn_pkg::VF_MAX_VI : free;
      fw.assign_vf(spares[i], 2, count);
      for (int unsigned v = 0; v < count; v++) begin
        base = msix_entry_addr(v);
        mmio.write(spares[i], 1, base + hn_regs_pkg::MSIX_ADDR_LO,
                   {32'h0000_00c0 | spares[i], 32'hdead_0000 | (v << 4)}, 8);
        mmio.write(spares[i], 1, base + hn_regs_pkg::MSIX_DATA, {32'h0, 32'hc0de_0000 | v}, 8);
      end
      mmio.wait_writes();
      mmio.read(spares[i], 1, msix_entry_addr(count - 1) + hn_regs_pkg::MSIX_DATA, value, 8);
      if (value != {32'h0, 32'hc0de_0000 | (count - 1)}) begin
        model.fail($sformatf("VF %0d vector %0d reads %h after it was written", spares[i],
                             count - 1, value));
      end
      fw.rsc_expect(hn_pkg::RSC_OFFLINE, spares[i], hn_pkg::RSC_VQ, 0, hn_pkg::RSC_OK);
      fw.rsc_expect(hn_pkg::RSC_SET_COUNT, spares[i], hn_pkg::RSC_VI, 0, hn_pkg::RSC_OK);
      fw.rsc_expect(hn_pkg::RSC_SET_COUNT, spares[i], hn_pkg::RSC_VQ, 0, hn_pkg::RSC_OK);
      model.dma_forbidden[spares[i]] = 1;
      free -= count;
    end
    if (free != 0) model.fatal($sformatf("%0d free VI slots left without old content", free));
  endtask

  // Vectors first to first + count - 1 of a function read masked with address and data 0
  task grant_check_reset(int unsigned func, int unsigned first, int unsigned count, string when);
    bit [63:0] value;
    int unsigned wrong;
    wrong = 0;
    for (int unsigned v = first; v < first + count; v++) begin
      mmio.read(func, 1, msix_entry_addr(v) + hn_regs_pkg::MSIX_ADDR_LO, value, 8);
      if (value != 0) begin
        if (wrong++ < 8)
          model.fail($sformatf("%s: vector %0d of function %0d reads address %h, expected 0",
                               when, v, func, value));
      end
      mmio.read(func, 1, msix_entry_addr(v) + hn_regs_pkg::MSIX_DATA, value, 8);
      if (value != (64'h1 << (32 + hn_regs_pkg::MSIX_VCTRL_MASK_BIT))) begin
        if (wrong++ < 8)
          model.fail($sformatf("%s: vector %0d of function %0d reads data and control %h, expected masked with data 0",
                               when, v, func, value));
      end
    end
    $display("[%0d] %s: vectors %0d to %0d of function %0d checked, %0d wrong", model.cycle, when,
             first, first + count - 1, func, wrong);
  endtask

  // ==========================================================================
  // MSI-X accesses and a doorbell while VI slots are given
  // ==========================================================================

  // VFs g and h hold 2 VQ and 2 VI resources each with one I/O queue pair and both
  // vectors programmed, and VF w is offline with none. After idle figures of both probes,
  // VI slots are given to VF w by RSC_SET_COUNT, or to the primary by RSC_PRIMARY_SET and
  // its FLR, while the host writes or reads Message Data of VF g's vector 1 back to back
  // and rings VF h's SQ 1 doorbell behind one of those accesses.
  task test_vi_turns(bit is_read, bit flr_case);
    int unsigned         vfs     [$];
    int unsigned         spares  [$];
    int unsigned         g;
    int unsigned         h;
    int unsigned         w;
    int unsigned         pair    [2];
    int unsigned         tail;
    int unsigned         count;
    int unsigned         held;
    int                  db_round;
    longint              idle_msix;
    longint              idle_msix_min;
    longint              idle_db;
    longint              idle_db_min;
    longint              worst;
    longint              worst_at;
    longint              db_from;
    longint              db_fetch;
    longint              span;
    hn_pkg::rsc_reason_e reason;
    bit           [31:0] data;
    bit           [63:0] pba;
    hn_tb_host           hosts   [int unsigned];
    hn_tb_cmd            probe;
    string               what;
    string               lats;

    // Roles drawn from the seed
    for (int unsigned f = 1; f < cfg.num_func; f++) vfs.push_back(f);
    vfs.shuffle();
    g = vfs[0];
    h = vfs[1];
    w = vfs[2];
    for (int unsigned i = 3; i < vfs.size(); i++) spares.push_back(vfs[i]);
    what = is_read ? "read" : "write";
    $display("%s: MSI-X %ss of VF %0d, doorbells of VF %0d, slots to %s", cfg.test_name, what,
             g, h, flr_case ? "the primary" : $sformatf("VF %0d", w));

    // Set-up
    model.step = "set-up";
    fw.assign_vf(g, 2, 2);
    fw.assign_vf(h, 2, 2);
    grant_dirty_pool(spares);
    hosts[0] = host_of(0);
    hosts[0].enable();
    pair = '{g, h};
    foreach (pair[i]) begin
      hosts[pair[i]] = host_of(pair[i]);
      hosts[pair[i]].enable();
      hosts[pair[i]].create_cq(1, 16, 1, 1);
      hosts[pair[i]].create_sq(1, 16, 1);
      hosts[pair[i]].program_vector(0);
      hosts[pair[i]].program_vector(1);
      io_one(hosts[pair[i]], 1, 8'h02, 1024, 0);
    end
    repeat (200) @(posedge vif.clk);

    // Idle figures
    model.step = "idle figures";
    idle_msix     = -1;
    idle_msix_min = -1;
    idle_db       = -1;
    idle_db_min   = -1;
    for (int unsigned n = 0; n < GrantIdleSamples; n++) begin
      probe_run(0, is_read, g, h, 1, -1, 0);
      if (probe_lat.size() != 1) model.fatal("idle MSI-X probe got no answer");
      if (probe_lat[0] > idle_msix) idle_msix = probe_lat[0];
      if (idle_msix_min < 0 || probe_lat[0] < idle_msix_min) idle_msix_min = probe_lat[0];
      repeat (50) @(posedge vif.clk);
      probe = hosts[h].io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
      hosts[h].prepare(probe, tail);
      probe_run(0, is_read, g, h, 0, -1, tail);
      if (probe_sqe < 0) model.fatal("idle doorbell probe saw no SQE read");
      db_fetch = probe_sqe - probe_db_offer;
      if (db_fetch > idle_db) idle_db = db_fetch;
      if (idle_db_min < 0 || db_fetch < idle_db_min) idle_db_min = db_fetch;
      hosts[h].wait_done(probe);
      repeat (50) @(posedge vif.clk);
    end
    $display("[%0d] %s: idle MSI-X %s %0d to %0d cycles from offer to answer, idle doorbell to SQE read offer %0d to %0d cycles",
             model.cycle, cfg.test_name, what, idle_msix_min, idle_msix, idle_db_min, idle_db);

    // Slots given while the probe runs
    probe = hosts[h].io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
    hosts[h].prepare(probe, tail);
    probe_op_done = 0;
    probe_ready   = 0;
    if (flr_case) begin
      model.step = "pending primary allocation";
      fw.rsc(hn_pkg::RSC_QUERY_FUNC, 0, hn_pkg::RSC_VI, 0, reason, data);
      held = data[hn_regs_pkg::RSC_DATA_COUNT_LSB+:hn_regs_pkg::RSC_DATA_FIELD_W];
      fw.rsc(hn_pkg::RSC_QUERY_POOL, 0, hn_pkg::RSC_VI, 0, reason, data);
      count = data[hn_regs_pkg::RSC_DATA_COUNT_LSB+:hn_regs_pkg::RSC_DATA_FIELD_W];
      // The large build's pool has room for the growth, the small one's gives all it has
      count = held + ((count >= GrantFlrVectors) ? GrantFlrVectors : count);
      fw.rsc_expect(hn_pkg::RSC_PRIMARY_SET, 0, hn_pkg::RSC_VI, count, hn_pkg::RSC_OK);
      db_round = $urandom_range(3, 0);
      model.step = $sformatf("MSI-X %ss during the FLR of the primary, doorbell behind access %0d",
                             what, db_round);
      hosts[0].alive = 0;
      model.fence(0);
      probe_run(2, is_read, g, h, 1, db_round, tail);
      check_quiet(0, "FLR");
      forget_function(0);
      span = probe_flr_done - probe_strobe;
    end else begin
      // The op can end before a second access is answered, so the doorbell goes behind
      // the first
      count    = hn_pkg::VF_MAX_VI;
      db_round = 0;
      model.step = $sformatf("MSI-X %ss during RSC_SET_COUNT of %0d VI for VF %0d, doorbell behind access %0d",
                             what, count, w, db_round);
      fork
        probe_run(1, is_read, g, h, 1, db_round, tail);
      join_none
      while (!probe_ready) @(posedge vif.clk);
      fw.rsc(hn_pkg::RSC_SET_COUNT, w, hn_pkg::RSC_VI, count, reason, data);
      probe_op_done = 1;
      while (probe_ready) @(posedge vif.clk);
      if (reason != hn_pkg::RSC_OK)
        model.fail($sformatf("RSC_SET_COUNT of %0d VI for VF %0d ends %s", count, w, reason.name()));
      span = probe_last - probe_apb;
    end

    // A doorbell that was never rung is rung now, so that its command completes
    if (probe_sqe_from < 0) begin
      model.fail($sformatf("only %0d MSI-X %ss were made, the doorbell was due behind access %0d",
                           probe_lat.size(), what, db_round));
      hosts[h].reg_wr(hosts[h].sq_db(1), tail);
    end
    hosts[h].wait_done(probe);

    // MSI-X figures
    worst    = -1;
    worst_at = -1;
    foreach (probe_lat[i]) begin
      if (probe_lat[i] > worst) begin
        worst    = probe_lat[i];
        worst_at = i;
      end
    end
    $display("[%0d] %s: %0d MSI-X %ss over %0d cycles, the first %0d cycles after the %s, answered in %0d cycles at most (access %0d), idle %0d",
             model.cycle, cfg.test_name, probe_lat.size(), what, span,
             probe_first - (flr_case ? probe_strobe : probe_apb),
             flr_case ? "FLR strobe" : "first APB access", worst, worst_at, idle_msix);
    lats = "";
    foreach (probe_lat[i]) lats = {lats, $sformatf(" %0d", probe_lat[i])};
    $display("[%0d] %s: MSI-X %s answers in cycles:%s", model.cycle, cfg.test_name, what, lats);

    // Doorbell figures
    db_from  = (probe_db_ahead > probe_db_offer) ? probe_db_ahead : probe_db_offer;
    db_fetch = (probe_sqe < 0) ? -1 : probe_sqe - db_from;
    $display("[%0d] %s: doorbell of VF %0d offered %0d cycles after its MSI-X %s, answered %0d cycles after it, SQE read offered %0d cycles after %s, idle %0d to %0d",
             model.cycle, cfg.test_name, h, probe_db_offer - probe_first, what,
             probe_db_answer - probe_db_offer, db_fetch,
             (probe_db_ahead > probe_db_offer) ? "the B of the MSI-X write ahead" : "its offer",
             idle_db_min, idle_db);

    // State of the slots given
    if (flr_case) begin
      model.step = "primary after its FLR";
      fw.rsc(hn_pkg::RSC_QUERY_FUNC, 0, hn_pkg::RSC_VI, 0, reason, data);
      if (data[hn_regs_pkg::RSC_DATA_PEND_BIT] ||
          data[hn_regs_pkg::RSC_DATA_COUNT_LSB+:hn_regs_pkg::RSC_DATA_FIELD_W] != count) begin
        model.fail($sformatf("primary VI query reads %h after its FLR, expected %0d flexible and none pending",
                             data, count));
      end
      grant_check_reset(0, 0, hn_pkg::PF_PRIV_VI + count, "after the FLR");
      for (int unsigned q = 0; q < (hn_pkg::PF_PRIV_VI + count + 63) / 64; q++) begin
        mmio.read(0, 1, hn_regs_pkg::MSIX_PBA_BASE + 8 * q, pba, 8);
        if (pba != 0) model.fail($sformatf("PBA qword %0d of the primary reads %h after its FLR", q, pba));
      end
    end else begin
      model.step = $sformatf("VF %0d after RSC_SET_COUNT", w);
      fw.rsc(hn_pkg::RSC_QUERY_FUNC, w, hn_pkg::RSC_VI, 0, reason, data);
      if (data[hn_regs_pkg::RSC_DATA_COUNT_LSB+:hn_regs_pkg::RSC_DATA_FIELD_W] != count)
        model.fail($sformatf("VF %0d holds %0d VI resources, expected %0d", w,
                             data[hn_regs_pkg::RSC_DATA_COUNT_LSB+:hn_regs_pkg::RSC_DATA_FIELD_W],
                             count));
      grant_check_reset(w, 0, count, "after RSC_SET_COUNT");
    end
    fw.check_pool(hn_pkg::RSC_VI, cfg.vi_flex);

    // VFs g and h run on
    model.step = "traffic after the slots were given";
    check_msix_entry(g, 1, hn_tb_model::msix_addr(g, 1), hn_tb_model::msix_data(g, 1), 0,
                     "after the probe");
    fork
      traffic(hosts[g], 1, 12, 4, 4);
      traffic(hosts[h], 1, 12, 4, 4);
    join

    // Latency checks last, because a run stops at its first failure
    model.step = "latency checks";
    foreach (probe_lat[i]) begin
      // "An access is therefore held for at most 27 + 4 × 4 = 43 cycles by the requests and steps ahead of it" (section 4)
      if (probe_lat[i] > idle_msix + 27 + 4 * 4) begin
        model.fail($sformatf("MSI-X %s %0d of VF %0d answered in %0d cycles, idle %0d plus 43 is %0d",
                             what, i, g, probe_lat[i], idle_msix, idle_msix + 27 + 4 * 4));
      end
    end

    if (probe_sqe < 0) begin
      model.fail($sformatf("no SQE read of VF %0d SQ 1 after its doorbell", h));
    end else begin
      // "A register or doorbell write behind an MSI-X write waits for it, because writes take effect in the order of their AW handshakes (section 3.4)." (section 4)
      if (db_fetch > idle_db) begin
        model.fail($sformatf("SQE read of VF %0d offered %0d cycles after its doorbell could go, idle %0d",
                             h, db_fetch, idle_db));
      end
    end
  endtask
