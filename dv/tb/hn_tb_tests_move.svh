// ============================================================================
// hn_tb_tests_move.svh : MSI-X and doorbell waits beside resource moves
// ============================================================================

  task run_move_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_move_vi_shrink": test_move_vi_shrink();
      "top_move_vi_flr":    test_move_vi_flr();
      "top_move_query":     test_move_query();
      "top_move_doorbell":  test_move_doorbell();
      default:              found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Limits
  // ==========================================================================

  localparam int unsigned MoveMsixAhead   = 43;     // requests and steps ahead of an MSI-X access, section 4
  localparam int unsigned MoveDbAhead     = 1;      // one slot moved ahead of a doorbell lookup, section 9.8
  localparam int unsigned MoveGapMin      = 1;
  localparam int unsigned MoveGapMax      = 6;
  localparam int unsigned MoveDbGapMin    = 8;
  localparam int unsigned MoveDbGapMax    = 16;
  localparam int unsigned MoveWarmUp      = 4;      // accesses of a stream before the op
  localparam int unsigned MoveBaseCount   = 40;     // accesses of a baseline stream
  localparam int unsigned MoveRounds      = 3;
  localparam int unsigned MoveQueryCycles = 3000;
  localparam int unsigned MoveVfCount     = 64;     // flexible resources one secondary can hold
  localparam int unsigned MovePfLow       = 8;
  localparam int unsigned MoveSqDepth     = 1024;
  localparam int unsigned MoveCqDepth     = 4096;
  localparam int unsigned MoveAnswerCap   = 20000;

  // ==========================================================================
  // State
  // ==========================================================================

  int unsigned move_g;
  int unsigned move_h;
  int unsigned move_w;
  int unsigned move_base_msix;
  int unsigned move_base_db;

  // MSI-X write stream
  bit          move_msix_stop;
  bit          move_msix_running;
  int          move_msix_lat[$];
  longint      move_msix_at [$];

  // Doorbell stream and its monitor
  bit          move_db_stop;
  bit          move_db_running;
  bit          move_db_watch;
  longint      move_edge;
  longint      move_db_offer[$];
  int unsigned move_db_entry[$];
  longint      move_db_cycle[$];
  int          move_db_lat  [$];
  hn_tb_cmd    move_db_cmds [$];

  // Figures of every stream since the baselines, with the cycle of each offer
  int          move_sum_lat [$];
  longint      move_sum_at  [$];

  // Expected VI map: counts given by the test, slots read once while idle
  int unsigned move_vi_count[int unsigned];
  bit   [9:0]  move_vi_slot [longint unsigned];

  // ==========================================================================
  // Set-up and baselines
  // ==========================================================================

  // The primary, VFs g and h with 2 VQ and 2 VI resources and one I/O queue pair each,
  // and VF w offline. A primary flexible VI allocation is restored first when asked.
  task move_set_up(int unsigned pf_flex_vi);
    int unsigned vfs[$];
    hn_tb_host   each;
    for (int unsigned f = 1; f < cfg.num_func; f++) vfs.push_back(f);
    vfs.shuffle();
    move_g = vfs[0];
    move_h = vfs[1];
    move_w = vfs[2];
    $display("%s: MSI-X writes of VF %0d, doorbells of VF %0d, moves of VF %0d", cfg.test_name,
             move_g, move_h, move_w);

    model.step = "set-up";
    if (pf_flex_vi != 0)
      fw.rsc_expect(hn_pkg::RSC_PRIMARY_RESTORE, 0, hn_pkg::RSC_VI, pf_flex_vi, hn_pkg::RSC_OK);
    fw.assign_vf(move_g, 2, 2);
    fw.assign_vf(move_h, 2, 2);
    move_vi_count.delete();
    move_vi_count[0]      = hn_pkg::PF_PRIV_VI + pf_flex_vi;
    move_vi_count[move_g] = 2;
    move_vi_count[move_h] = 2;
    move_vi_count[move_w] = 0;

    host_of(0).enable();
    each = host_of(move_g);
    each.enable();
    each.create_cq(1, 16, 1, 1);
    each.create_sq(1, 16, 1);
    io_one(each, 1, 8'h02, 1024, 0);
    io_one(each, 1, 8'h01, 1024, 0);
    each = host_of(move_h);
    each.enable();
    each.create_cq(1, MoveCqDepth, 1, 1);
    each.create_sq(1, MoveSqDepth, 1);
    io_one(each, 1, 8'h02, 1024, 0);
    io_one(each, 1, 8'h01, 1024, 0);
    repeat (100) @(posedge vif.clk);
  endtask

  // Largest of a stream's figures after its first MoveWarmUp. The first access after an idle
  // spell can be later by the wake of a gated unit (section 10), so it is left out.
  function int unsigned move_settled_max(int figures[$], output int unsigned smallest);
    move_settled_max = 0;
    smallest = '1;
    foreach (figures[i]) begin
      if (i < MoveWarmUp) continue;
      if (figures[i] > move_settled_max) move_settled_max = figures[i];
      if (figures[i] < smallest) smallest = figures[i];
    end
  endfunction

  function string move_list(int figures[$]);
    move_list = "";
    foreach (figures[i]) move_list = {move_list, (i == 0) ? "" : " ", $sformatf("%0d", figures[i])};
  endfunction

  // Doorbell to SQE read of VF h, or MSI-X write of VF g, measured with nothing else running
  task move_baseline(bit doorbells);
    int unsigned smallest;
    model.step = "baseline";
    if (doorbells) begin
      move_db_start();
      while (move_db_offer.size() < MoveBaseCount) @(posedge vif.clk);
      move_db_end();
      move_base_db = move_settled_max(move_db_lat, smallest);
      $display("[%0d] %s baseline: doorbell of VF %0d to SQE read offer %0d to %0d cycles, all: %s",
               model.cycle, cfg.test_name, move_h, smallest, move_base_db,
               move_list(move_db_lat));
      move_sum_lat.delete();
      move_sum_at.delete();
    end else begin
      move_msix_lat.delete();
      move_msix_at.delete();
      move_msix_start(move_g);
      while (move_msix_lat.size() < MoveBaseCount) @(posedge vif.clk);
      move_msix_end();
      move_base_msix = move_settled_max(move_msix_lat, smallest);
      $display("[%0d] %s baseline: MSI-X write of VF %0d offer to B %0d to %0d cycles, all: %s",
               model.cycle, cfg.test_name, move_g, smallest, move_base_msix,
               move_list(move_msix_lat));
      move_msix_lat.delete();
      move_msix_at.delete();
    end
  endtask

  // ==========================================================================
  // MSI-X write stream
  // ==========================================================================

  // Message Data writes of vector 1, each offered 1 to 6 cycles after the B response of the
  // write before, with the host slave held. Latencies count from the edge that samples
  // AWVALID and WVALID to the edge of the B handshake.
  task move_msix_stream(int unsigned func);
    bit          [7:0] id;
    bit                aw_done;
    bit                w_done;
    bit                b_done;
    int unsigned       edges;
    int unsigned       addr;
    move_msix_running = 1;
    addr = msix_entry_addr(1) + hn_regs_pkg::MSIX_DATA;
    mmio.wait_writes();
    mmio.lock.get();
    mmio.in_flight = 1;
    @(posedge vif.clk);
    while (!move_msix_stop) begin
      id = mmio.next_id;
      mmio.next_id++;
      drive_aw(id, 1'b1, func, addr);
      drive_w(addr, hn_tb_model::msix_data(func, 1));
      mmio.writes_open++;
      move_msix_at.push_back(model.cycle + 1);
      aw_done = 0;
      w_done  = 0;
      b_done  = 0;
      edges   = 0;
      while (!b_done) begin
        @(posedge vif.clk);
        edges++;
        model.progress();
        if (vif.s_awvalid && vif.s_awready) begin
          aw_done = 1;
          vif.s_awvalid <= 1'b0;
        end
        if (vif.s_wvalid && vif.s_wready) begin
          w_done = 1;
          vif.s_wvalid <= 1'b0;
        end
        if (vif.s_bvalid && vif.s_bready && vif.s_bid == id) b_done = 1;
        if (edges > MoveAnswerCap) begin
          model.fatal($sformatf("MSI-X write of function %0d not answered in %0d cycles (AW %s, W %s)",
                                func, MoveAnswerCap, aw_done ? "taken" : "waiting",
                                w_done ? "taken" : "waiting"));
        end
      end
      move_msix_lat.push_back(int'(edges) - 1);
      repeat (MoveGapMin - 1 + $urandom % (MoveGapMax - MoveGapMin + 1)) @(posedge vif.clk);
    end
    mmio.in_flight = 0;
    mmio.lock.put();
    move_msix_running = 0;
  endtask

  task move_msix_start(int unsigned func);
    move_msix_stop = 0;
    fork
      move_msix_stream(func);
    join_none
    wait (move_msix_running);
    while (move_msix_lat.size() < MoveWarmUp) @(posedge vif.clk);
  endtask

  task move_msix_end();
    move_msix_stop = 1;
    while (move_msix_running) @(posedge vif.clk);
  endtask

  // ==========================================================================
  // Doorbell stream
  // ==========================================================================

  // Doorbell offers and SQE read offers of one SQ, counted on one edge counter. A doorbell
  // carries one new entry, and its latency runs to the first SQE read offer that covers it.
  task move_db_monitor(int unsigned func, int unsigned db_addr, longint unsigned base,
                       int unsigned size);
    bit                aw_held;
    bit                ar_held;
    bit          [31:0] tail;
    longint unsigned   first;
    int unsigned       count;
    int unsigned       matched;
    aw_held = 0;
    ar_held = 0;
    while (move_db_watch) begin
      @(posedge vif.clk);
      move_edge++;
      if (vif.s_awvalid && !aw_held && vif.s_awuser == {1'b0, hn_pkg::FUNC_W'(func)} &&
          vif.s_awaddr == hn_pkg::S_ADDR_W'(db_addr)) begin
        tail = vif.s_wdata[8*(db_addr%32)+:32];
        move_db_offer.push_back(move_edge);
        move_db_entry.push_back((tail + size - 1) % size);
        move_db_cycle.push_back(model.cycle);
      end
      aw_held = vif.s_awvalid && !vif.s_awready;
      if (vif.m_arvalid && !ar_held && vif.m_arid[6:4] == 3'b010 && vif.m_aruser == func &&
          vif.m_araddr >= base && vif.m_araddr < base + 64 * size) begin
        first   = (vif.m_araddr - base) / 64;
        count   = (vif.m_arlen + 1) / 2;
        matched = move_db_lat.size();
        while (matched < move_db_entry.size() &&
               ((move_db_entry[matched] + size - first) % size) < count) begin
          move_db_lat.push_back(int'(move_edge - move_db_offer[matched]));
          matched++;
        end
      end
      ar_held = vif.m_arvalid && !vif.m_arready;
    end
  endtask

  // SQ 1 tail doorbells of VF h, each with one new flush, each offered a few cycles after
  // the B response of the doorbell before, with the host slave held
  task move_db_stream();
    hn_tb_host         hh;
    hn_tb_cmd          cmd;
    bit          [7:0] id;
    bit                aw_done;
    bit                w_done;
    bit                b_done;
    int unsigned       edges;
    int unsigned       tail;
    int unsigned       addr;
    move_db_running = 1;
    hh   = host_of(move_h);
    addr = hh.sq_db(1);
    mmio.wait_writes();
    mmio.lock.get();
    mmio.in_flight = 1;
    @(posedge vif.clk);
    while (!move_db_stop) begin
      cmd = hh.io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
      hh.prepare(cmd, tail);
      move_db_cmds.push_back(cmd);
      id = mmio.next_id;
      mmio.next_id++;
      drive_aw(id, 1'b0, move_h, addr);
      drive_w(addr, tail);
      mmio.writes_open++;
      aw_done = 0;
      w_done  = 0;
      b_done  = 0;
      edges   = 0;
      while (!b_done) begin
        @(posedge vif.clk);
        edges++;
        model.progress();
        if (vif.s_awvalid && vif.s_awready) begin
          aw_done = 1;
          vif.s_awvalid <= 1'b0;
        end
        if (vif.s_wvalid && vif.s_wready) begin
          w_done = 1;
          vif.s_wvalid <= 1'b0;
        end
        if (vif.s_bvalid && vif.s_bready && vif.s_bid == id) b_done = 1;
        if (edges > MoveAnswerCap) begin
          model.fatal($sformatf("doorbell of function %0d not answered in %0d cycles (AW %s, W %s)",
                                move_h, MoveAnswerCap, aw_done ? "taken" : "waiting",
                                w_done ? "taken" : "waiting"));
        end
      end
      repeat (MoveDbGapMin - 1 + $urandom % (MoveDbGapMax - MoveDbGapMin + 1)) @(posedge vif.clk);
    end
    mmio.in_flight = 0;
    mmio.lock.put();
    move_db_running = 0;
  endtask

  task move_db_start();
    hn_tb_host hh;
    hh = host_of(move_h);
    move_db_offer.delete();
    move_db_entry.delete();
    move_db_cycle.delete();
    move_db_lat.delete();
    move_db_watch = 1;
    move_db_stop  = 0;
    fork
      move_db_monitor(move_h, hh.sq_db(1), hh.sqs[1].region.base, hh.sqs[1].size);
      move_db_stream();
    join_none
    wait (move_db_running);
    while (move_db_offer.size() < MoveWarmUp) @(posedge vif.clk);
  endtask

  // Stops the stream and waits until every doorbell has its SQE read and every command
  // has completed
  task move_db_end();
    int unsigned waited;
    move_db_stop = 1;
    while (move_db_running) @(posedge vif.clk);
    waited = 0;
    while (move_db_lat.size() < move_db_offer.size() && waited < MoveAnswerCap) begin
      @(posedge vif.clk);
      waited++;
    end
    move_db_watch = 0;
    @(posedge vif.clk);
    if (move_db_lat.size() < move_db_offer.size()) begin
      model.fail($sformatf("%0d of %0d doorbells of VF %0d have no SQE read after %0d cycles",
                           move_db_offer.size() - move_db_lat.size(), move_db_offer.size(),
                           move_h, MoveAnswerCap));
    end
    foreach (move_db_lat[i]) begin
      move_sum_lat.push_back(move_db_lat[i]);
      move_sum_at.push_back(move_db_cycle[i]);
    end
    foreach (move_db_cmds[i]) host_of(move_h).wait_done(move_db_cmds[i]);
    move_db_cmds.delete();
  endtask

  // ==========================================================================
  // Latency checks
  // ==========================================================================

  // Worst latency of a stream, the number over the bound, and how many offers fell in the
  // windows of the ops
  function void move_tally(int lat[$], longint at[$], longint from[$], longint to[$],
                           int unsigned base, int unsigned bound, output int unsigned worst,
                           output int unsigned over, output int unsigned during);
    int unsigned excess[int];
    string       text;
    worst  = 0;
    over   = 0;
    during = 0;
    foreach (lat[i]) begin
      foreach (from[w]) if (at[i] >= from[w] && at[i] <= to[w]) during++;
      if (lat[i] > worst) worst = lat[i];
      if (lat[i] > bound) over++;
      excess[lat[i] - int'(base)] = excess.exists(lat[i] - int'(base)) ?
          excess[lat[i] - int'(base)] + 1 : 1;
    end
    text = "";
    foreach (excess[e]) text = {text, $sformatf(" %0d:%0d", e, excess[e])};
    $display("%s: excess over the baseline %0d, cycles:count%s", cfg.test_name, base, text);
  endfunction

  task move_msix_check(longint from[$], longint to[$]);
    int unsigned worst;
    int unsigned over;
    int unsigned during;
    move_tally(move_msix_lat, move_msix_at, from, to, move_base_msix,
               move_base_msix + MoveMsixAhead, worst, over, during);
    $display("[%0d] %s: %0d MSI-X writes of VF %0d, %0d offered during the op, longest %0d cycles offer to B (baseline %0d, bound %0d), %0d over",
             model.cycle, cfg.test_name, move_msix_lat.size(), move_g, during, worst,
             move_base_msix, move_base_msix + MoveMsixAhead, over);
    if (during == 0) model.fail("no MSI-X write was offered while the op ran");
    // Section 4: "An access is therefore held for at most 27 + 4 × 4 = 43 cycles by the requests and steps ahead of it"
    if (worst > move_base_msix + MoveMsixAhead) begin
      model.fail($sformatf("MSI-X write of VF %0d answered %0d cycles after its offer, over the baseline %0d plus %0d (%0d of %0d writes over)",
                           move_g, worst, move_base_msix, MoveMsixAhead, over,
                           move_msix_lat.size()));
    end
  endtask

  task move_db_check(longint from[$], longint to[$]);
    int unsigned worst;
    int unsigned over;
    int unsigned during;
    move_tally(move_sum_lat, move_sum_at, from, to, move_base_db, move_base_db + MoveDbAhead,
               worst, over, during);
    $display("[%0d] %s: %0d doorbells of VF %0d, %0d offered during the ops, longest %0d cycles to the SQE read offer (baseline %0d, bound %0d), %0d over",
             model.cycle, cfg.test_name, move_sum_lat.size(), move_h, during, worst, move_base_db,
             move_base_db + MoveDbAhead, over);
    if (during == 0) model.fail("no doorbell was offered while the ops ran");
    // Section 9.8: "such a lookup waits for at most one slot moved"
    if (worst > move_base_db + MoveDbAhead) begin
      model.fail($sformatf("doorbell of VF %0d reached its SQE read %0d cycles after its offer, over the baseline %0d plus %0d (%0d of %0d doorbells over)",
                           move_h, worst, move_base_db, MoveDbAhead, over, move_sum_lat.size()));
    end
  endtask

  // ==========================================================================
  // VI map model
  // ==========================================================================

  function longint unsigned move_key(int unsigned func, int unsigned id);
    return (longint'(func) << 16) | longint'(id);
  endfunction

  // One RSC_QUERY_MAP answer against the counts given and the slots read while idle
  function void move_map_check(int unsigned func, int unsigned id, hn_pkg::rsc_reason_e reason,
                               bit [31:0] data, string when);
    int unsigned count;
    if (func >= cfg.num_func) begin
      // Section 9.8: RSC_QUERY_MAP is refused with "INVALID_CTRL if func is not below NUM_FUNC"
      if (reason != hn_pkg::RSC_ERR_INVALID_CTRL) begin
        model.fail($sformatf("%s: VI map query of function %0d ends with %s, expected INVALID_CTRL",
                             when, func, reason.name()));
      end
      return;
    end
    if (reason != hn_pkg::RSC_OK) begin
      model.fail($sformatf("%s: VI map query of function %0d identifier %0d ends with %s",
                           when, func, id, reason.name()));
      return;
    end
    count = move_vi_count.exists(func) ? move_vi_count[func] : 0;
    // Section 9.8: "The function's identifiers 0 to count - 1 are mapped"
    if (data[hn_regs_pkg::RSC_DATA_HIT_BIT] != (id < count)) begin
      model.fail($sformatf("%s: identifier %0d of function %0d reads %h, it holds %0d VI resources",
                           when, id, func, data, count));
      return;
    end
    if (id >= count || !move_vi_slot.exists(move_key(func, id))) return;
    // Section 9.8: "Data bit 31 is 1 when identifier count of func is mapped, and bits 9:0 are its slot"
    if (data[9:0] != move_vi_slot[move_key(func, id)]) begin
      model.fail($sformatf("%s: identifier %0d of function %0d maps to slot %0d, it mapped to %0d while idle",
                           when, id, func, data[9:0], move_vi_slot[move_key(func, id)]));
    end
  endfunction

  // Slots of every identifier of the functions named, read while nothing moves
  task move_map_learn(int unsigned funcs[$]);
    hn_pkg::rsc_reason_e        reason;
    bit                  [31:0] data;
    bit                  [31:0] owner [int unsigned];
    int unsigned                count;
    move_vi_slot.delete();
    foreach (funcs[i]) begin
      count = move_vi_count.exists(funcs[i]) ? move_vi_count[funcs[i]] : 0;
      for (int unsigned id = 0; id <= count; id++) begin
        fw.rsc(hn_pkg::RSC_QUERY_MAP, funcs[i], hn_pkg::RSC_VI, id, reason, data);
        move_map_check(funcs[i], id, reason, data, "idle map");
        if (id == count || !data[hn_regs_pkg::RSC_DATA_HIT_BIT]) continue;
        if (data[9:0] >= hn_pkg::PF_PRIV_VI + cfg.vi_flex) begin
          model.fail($sformatf("identifier %0d of function %0d maps to slot %0d, past the last slot",
                               id, funcs[i], data[9:0]));
        end
        // Section 1.1: private resources of the primary are "Slots 0 and 1, the primary's queues 0 and 1 and vectors 0 and 1"
        if ((funcs[i] == 0 && id < hn_pkg::PF_PRIV_VI) != (data[9:0] < hn_pkg::PF_PRIV_VI) ||
            (funcs[i] == 0 && id < hn_pkg::PF_PRIV_VI && data[9:0] != id)) begin
          model.fail($sformatf("identifier %0d of function %0d maps to slot %0d", id, funcs[i],
                               data[9:0]));
        end
        // Section 9.8: "a flexible slot has one owner at a time"
        if (owner.exists(data[9:0])) begin
          model.fail($sformatf("identifier %0d of function %0d maps to slot %0d, already identifier %0d of function %0d",
                               id, funcs[i], data[9:0], owner[data[9:0]][15:0],
                               owner[data[9:0]][31:16]));
        end
        owner[data[9:0]] = {16'(funcs[i]), 16'(id)};
        move_vi_slot[move_key(funcs[i], id)] = data[9:0];
      end
    end
  endtask

  // ==========================================================================
  // Traffic after the ops
  // ==========================================================================

  task move_traffic_after();
    model.step = "traffic after the ops";
    fork
      traffic(host_of(move_g), 1, 12, 4, 8);
      traffic(host_of(move_h), 1, 12, 4, 8);
    join
  endtask

  // ==========================================================================
  // Case 1: VF VI shrink beside MSI-X writes
  // ==========================================================================

  task test_move_vi_shrink();
    longint      from[$];
    longint      to  [$];
    bit   [31:0] data;
    move_set_up(0);
    move_baseline(0);
    for (int unsigned round = 0; round < MoveRounds; round++) begin
      model.step = $sformatf("VF %0d given %0d VI resources while idle", move_w, MoveVfCount);
      fw.rsc_expect(hn_pkg::RSC_SET_COUNT, move_w, hn_pkg::RSC_VI, MoveVfCount, hn_pkg::RSC_OK);
      repeat (100) @(posedge vif.clk);

      model.step = $sformatf("round %0d: VI count of VF %0d to 0 beside MSI-X writes of VF %0d",
                             round, move_w, move_g);
      move_msix_start(move_g);
      from.push_back(model.cycle);
      fw.rsc_expect(hn_pkg::RSC_SET_COUNT, move_w, hn_pkg::RSC_VI, 0, hn_pkg::RSC_OK);
      to.push_back(model.cycle);
      move_msix_end();
      $display("[%0d] %s: round %0d, the shrink of %0d VI resources took %0d cycles", model.cycle,
               cfg.test_name, round, MoveVfCount, to[round] - from[round]);
      query(hn_pkg::RSC_QUERY_FUNC, move_w, hn_pkg::RSC_VI, 0, data);
      if (data[9:0] != 0)
        model.fail($sformatf("VF %0d holds %0d VI resources after its count was set to 0",
                             move_w, data[9:0]));
    end
    fw.check_pool(hn_pkg::RSC_VI, cfg.vi_flex);
    move_traffic_after();
    move_msix_check(from, to);
  endtask

  // ==========================================================================
  // Case 2: primary VI shrink at its FLR beside MSI-X writes
  // ==========================================================================

  task test_move_vi_flr();
    int unsigned        pf_vi;
    int unsigned        waited;
    bit                 seen;
    longint             strobe;
    longint             done;
    bit          [31:0] data;
    pf_vi = (cfg.vi_flex > 256) ? 400 : cfg.vi_flex - 8;
    move_set_up(pf_vi);
    query(hn_pkg::RSC_QUERY_FUNC, 0, hn_pkg::RSC_VI, 0, data);
    if (data[9:0] != pf_vi)
      model.fail($sformatf("primary holds %0d flexible VI resources after a restore of %0d",
                           data[9:0], pf_vi));
    move_baseline(0);

    model.step = $sformatf("primary allocation of %0d VI resources pending", MovePfLow);
    fw.rsc_expect(hn_pkg::RSC_PRIMARY_SET, 0, hn_pkg::RSC_VI, MovePfLow, hn_pkg::RSC_OK);

    model.step = $sformatf("FLR of the primary beside MSI-X writes of VF %0d", move_g);
    host[0].alive = 0;
    model.fence(0);
    move_msix_start(move_g);
    vif.flr[0] <= 1'b1;
    @(posedge vif.clk);
    strobe = model.cycle;
    vif.flr[0] <= 1'b0;
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
      seen = vif.flr_done[0];
    end while (!seen && waited < 300000);
    done = model.cycle;
    move_msix_end();
    if (!seen) model.fatal("flr_done_o of the primary never pulses");
    $display("[%0d] %s: FLR of the primary from %0d to %0d flexible VI resources took %0d cycles",
             model.cycle, cfg.test_name, pf_vi, MovePfLow, done - strobe);
    check_quiet(0, "FLR");
    forget_function(0);

    // Section 9.8: "A pending primary allocation is applied during the primary's FLR"
    query(hn_pkg::RSC_QUERY_FUNC, 0, hn_pkg::RSC_VI, 0, data);
    if (data[9:0] != MovePfLow || data[hn_regs_pkg::RSC_DATA_PEND_BIT]) begin
      model.fail($sformatf("primary VI query reads %h after its FLR, expected %0d applied", data,
                           MovePfLow));
    end
    fw.check_pool(hn_pkg::RSC_VI, cfg.vi_flex);
    host_of(0).enable();
    move_traffic_after();
    move_msix_check('{strobe}, '{done});
  endtask

  // ==========================================================================
  // Case 3: VI map queries beside MSI-X writes
  // ==========================================================================

  task test_move_query();
    hn_pkg::rsc_reason_e        reason;
    bit                  [31:0] data;
    int unsigned                funcs [$];
    int unsigned                other;
    int unsigned                func;
    int unsigned                id;
    int unsigned                count;
    int unsigned                queries;
    longint                     from;
    longint                     to;
    move_set_up(0);
    fw.rsc_expect(hn_pkg::RSC_SET_COUNT, move_w, hn_pkg::RSC_VI, MoveVfCount, hn_pkg::RSC_OK);
    move_vi_count[move_w] = MoveVfCount;
    do other = 1 + $urandom % (cfg.num_func - 1);
    while (other inside {move_g, move_h, move_w});
    funcs = '{0, move_g, move_h, move_w, other};
    model.step = "VI map read while idle";
    move_map_learn(funcs);
    move_baseline(0);

    model.step = $sformatf("VI map queries beside MSI-X writes of VF %0d", move_g);
    move_msix_start(move_g);
    from    = model.cycle;
    queries = 0;
    while (model.cycle - from < MoveQueryCycles) begin
      func  = funcs[$urandom % funcs.size()];
      count = move_vi_count.exists(func) ? move_vi_count[func] : 0;
      id    = (count == 0) ? 0 : $urandom % count;
      case ($urandom % 8)
        0: id = $urandom % 1024;
        1: id = count;
        2: if (cfg.num_func < 64) func = cfg.num_func + $urandom % (64 - cfg.num_func);
        default: ;
      endcase
      fw.rsc(hn_pkg::RSC_QUERY_MAP, func, hn_pkg::RSC_VI, id, reason, data);
      move_map_check(func, id, reason, data, "query beside MSI-X writes");
      queries++;
    end
    to = model.cycle;
    move_msix_end();
    $display("[%0d] %s: %0d VI map queries in %0d cycles", model.cycle, cfg.test_name, queries,
             to - from);
    fw.check_pool(hn_pkg::RSC_VI, cfg.vi_flex);
    move_traffic_after();
    move_msix_check('{from}, '{to});
  endtask

  // ==========================================================================
  // Case 4: VQ moves beside doorbells
  // ==========================================================================

  task test_move_doorbell();
    longint      from[$];
    longint      to  [$];
    bit   [31:0] data;
    move_set_up(0);
    move_baseline(1);
    for (int unsigned round = 0; round < MoveRounds; round++) begin
      model.step = $sformatf("round %0d: VQ count of VF %0d to %0d and back beside doorbells of VF %0d",
                             round, move_w, MoveVfCount, move_h);
      move_db_start();
      from.push_back(model.cycle);
      fw.rsc_expect(hn_pkg::RSC_SET_COUNT, move_w, hn_pkg::RSC_VQ, MoveVfCount, hn_pkg::RSC_OK);
      query(hn_pkg::RSC_QUERY_FUNC, move_w, hn_pkg::RSC_VQ, 0, data);
      if (data[9:0] != MoveVfCount)
        model.fail($sformatf("VF %0d holds %0d VQ resources after its count was set to %0d",
                             move_w, data[9:0], MoveVfCount));
      fw.rsc_expect(hn_pkg::RSC_SET_COUNT, move_w, hn_pkg::RSC_VQ, 0, hn_pkg::RSC_OK);
      to.push_back(model.cycle);
      move_db_end();
      $display("[%0d] %s: round %0d, the two VQ ops took %0d cycles", model.cycle, cfg.test_name,
               round, to[round] - from[round]);
      query(hn_pkg::RSC_QUERY_FUNC, move_w, hn_pkg::RSC_VQ, 0, data);
      if (data[9:0] != 0)
        model.fail($sformatf("VF %0d holds %0d VQ resources after its count was set to 0",
                             move_w, data[9:0]));
      repeat (100) @(posedge vif.clk);
    end
    fw.check_pool(hn_pkg::RSC_VQ, cfg.vq_flex);
    move_traffic_after();
    move_db_check(from, to);
  endtask
