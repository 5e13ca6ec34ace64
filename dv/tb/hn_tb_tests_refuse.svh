// ============================================================================
// hn_tb_tests_refuse.svh : FLR beside MSI-X accesses, refused transfers
// ============================================================================

  task run_refuse_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_flr_msix_bar_pf": test_flr_beside_msix(0);
      "top_flr_msix_bar_vf": test_flr_beside_msix(1);
      "top_stray_idle":  test_stray_idle();
      "top_stray_mixed": test_stray_mixed();
      default:           found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Limits
  // ==========================================================================

  localparam int unsigned FlrDoorbellAnswer = 64;     // B of another function's doorbell
  localparam int unsigned FlrDoorbellFetch  = 200;    // doorbell to its SQE read
  localparam int unsigned FlrMsixAnswer     = 56;     // MSI-X BAR access beside an FLR, interface section 4
  localparam int unsigned FlrOtherCmd       = 3000;   // command of another function
  localparam int unsigned FlrUnmaskMessage  = 200;    // pending message after the unmask
  localparam int unsigned FlrAnswerCap      = 60000;  // an access still open here is lost
  localparam int unsigned FlrDoorbellDelay  = 4;      // doorbell after the MSI-X access
  localparam int unsigned StrayCount        = 8;
  localparam int unsigned StraySmallTag     = 144;

  // ==========================================================================
  // Host slave beside an FLR
  // ==========================================================================

  longint flr_done_at[int unsigned];

  task flr_done_monitor();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) continue;
      for (int unsigned f = 0; f < cfg.num_func; f++)
        if (vif.flr_done[f]) flr_done_at[f] = model.cycle;
    end
  endtask

  // One MSI-X BAR access of function msix_func at once and the SQ 1 tail doorbell of
  // function db_func FlrDoorbellDelay cycles later, each on its channel as soon as the
  // channel is free. The caller holds the host slave lock. Latencies count the cycles
  // from the one in which the access was due to the one of its response.
  task msix_beside_doorbell(int unsigned msix_func, bit is_read, int unsigned addr,
                            bit [31:0] wdata, int unsigned db_func, int unsigned db_addr,
                            bit [31:0] tail, output bit [31:0] rdata, output int msix_cycles,
                            output int db_cycles, output longint db_due);
    bit     [7:0] msix_id;
    bit     [7:0] db_id;
    bit           msix_aw;
    bit           msix_w;
    bit           db_aw_on;
    bit           db_w_on;
    bit           db_aw;
    bit           db_w;
    int unsigned  edges;
    msix_id = mmio.next_id;
    db_id   = mmio.next_id + 1;
    mmio.next_id += 2;
    msix_cycles = -1;
    db_cycles   = -1;
    rdata       = '0;
    @(posedge vif.clk);
    mmio.in_flight = 1;
    if (is_read) begin
      vif.s_arvalid <= 1'b1;
      vif.s_arid    <= msix_id;
      vif.s_araddr  <= hn_pkg::S_ADDR_W'(addr);
      vif.s_arlen   <= 8'd0;
      vif.s_arsize  <= 3'd2;
      vif.s_arburst <= 2'b01;
      vif.s_aruser  <= {1'b1, hn_pkg::FUNC_W'(msix_func)};
      msix_aw = 1;
      msix_w  = 1;
    end else begin
      drive_aw(msix_id, 1'b1, msix_func, addr);
      drive_w(addr, wdata);
      mmio.writes_open++;
      msix_aw = 0;
      msix_w  = 0;
    end
    db_aw_on = 0;
    db_w_on  = 0;
    db_aw    = 0;
    db_w     = 0;
    edges    = 0;
    db_due   = -1;
    while ((msix_cycles < 0 || db_cycles < 0) && edges < FlrAnswerCap) begin
      @(posedge vif.clk);
      edges++;
      model.progress();
      if (edges == 1 + FlrDoorbellDelay) db_due = model.cycle;

      // Handshakes of this edge
      if (vif.s_arvalid && vif.s_arready) vif.s_arvalid <= 1'b0;
      if (vif.s_awvalid && vif.s_awready) begin
        vif.s_awvalid <= 1'b0;
        if (!msix_aw) msix_aw = 1;
        else db_aw = 1;
      end
      if (vif.s_wvalid && vif.s_wready) begin
        vif.s_wvalid <= 1'b0;
        if (!msix_w) msix_w = 1;
        else db_w = 1;
      end
      if (vif.s_bvalid && vif.s_bready && vif.s_bid == msix_id && !is_read)
        msix_cycles = int'(edges) - 1;
      if (vif.s_rvalid && vif.s_rready && vif.s_rid == msix_id && is_read) begin
        msix_cycles = int'(edges) - 1;
        rdata       = vif.s_rdata[8*(addr%32)+:32];
      end
      if (vif.s_bvalid && vif.s_bready && vif.s_bid == db_id)
        db_cycles = int'(edges) - 1 - int'(FlrDoorbellDelay);

      // The doorbell follows once its cycle has come and the channel is free
      if (edges >= FlrDoorbellDelay && !db_aw_on && msix_aw) begin
        drive_aw(db_id, 1'b0, db_func, db_addr);
        mmio.writes_open++;
        db_aw_on = 1;
      end
      if (edges >= FlrDoorbellDelay && !db_w_on && msix_w) begin
        drive_w(db_addr, tail);
        db_w_on = 1;
      end
    end
    mmio.in_flight = 0;
    if (msix_cycles < 0 || db_cycles < 0) begin
      model.fatal($sformatf(
                  "MSI-X %s of function %0d or doorbell of function %0d not answered in %0d cycles (MSI-X %s, doorbell AW %s, W %s)",
                  is_read ? "read" : "write", msix_func, db_func, FlrAnswerCap,
                  (msix_cycles < 0) ? "open" : "answered", db_aw ? "taken" : "waiting",
                  db_w ? "taken" : "waiting"));
    end
  endtask

  function void drive_aw(bit [7:0] id, bit bar, int unsigned func, int unsigned addr);
    vif.s_awvalid <= 1'b1;
    vif.s_awid    <= id;
    vif.s_awaddr  <= hn_pkg::S_ADDR_W'(addr);
    vif.s_awlen   <= 8'd0;
    vif.s_awsize  <= 3'd2;
    vif.s_awburst <= 2'b01;
    vif.s_awuser  <= {bar, hn_pkg::FUNC_W'(func)};
  endfunction

  function void drive_w(int unsigned addr, bit [31:0] data);
    vif.s_wvalid <= 1'b1;
    vif.s_wdata  <= hn_pkg::DATA_W'(data) << (8 * (addr % 32));
    vif.s_wstrb  <= 32'hf << (addr % 32);
    vif.s_wlast  <= 1'b1;
  endfunction

  // Commands one after another, each within the bound for another function's command
  task bounded_cmds(hn_tb_host h, int unsigned count, string why);
    hn_tb_cmd    cmd;
    int unsigned bytes;
    int unsigned offset;
    for (int unsigned n = 0; n < count; n++) begin
      bytes  = 512 * (1 + $urandom % 8);
      offset = 4 * ($urandom % 1024);
      cmd    = h.io_cmd(1, ($urandom % 2) ? 8'h02 : 8'h01, bytes,
                        hn_tb_host::fit_form(bytes, offset, PRP_LIST), offset);
      h.submit(cmd);
      wait_bounded(cmd, FlrOtherCmd, why);
      h.wait_done(cmd);
      h.release_cmd(cmd);
    end
  endtask

  task flr_set_up(hn_tb_host h);
    h.enable();
    h.create_cq(1, 16, 1, 1);
    h.create_sq(1, 16, 1);
  endtask

  // Every entry of the function reads masked with address and data 0, and no bit pends
  task check_msix_reset(int unsigned func, int unsigned vectors);
    bit [63:0] value;
    for (int unsigned v = 0; v < vectors; v++) begin
      for (int unsigned d = 0; d < 4; d++) begin
        mmio.read(func, 1, hn_regs_pkg::MSIX_TABLE_BASE + 16 * v + 4 * d, value);
        if (value[31:0] != ((d == 3) ? 32'h1 : 32'h0)) begin
          model.fail($sformatf("MSI-X entry %0d of function %0d reads %h at dword %0d after its FLR, expected %h",
                               v, func, value[31:0], d, (d == 3) ? 32'h1 : 32'h0));
        end
      end
    end
    mmio.read(func, 1, hn_regs_pkg::MSIX_PBA_BASE, value, 8);
    if (value != 0)
      model.fail($sformatf("PBA of function %0d reads %h after its FLR", func, value));
    mmio.read(func, 0, hn_regs_pkg::REG_CC, value);
    if (value[31:0] != 0)
      model.fail($sformatf("CC of function %0d reads %h after its FLR", func, value[31:0]));
    mmio.read(func, 0, hn_regs_pkg::REG_CSTS, value);
    if (value[31:0] != 0)
      model.fail($sformatf("CSTS of function %0d reads %h after its FLR", func, value[31:0]));
  endtask

  // FLR of function reset_func, an MSI-X BAR access of VF g and a doorbell of VF h inside it
  task flr_round(int unsigned reset_func, int unsigned g, int unsigned h, bit is_read,
                 output longint mask_at);
    hn_tb_host   hh;
    hn_tb_cmd    probe;
    int unsigned tail;
    int unsigned delay;
    int unsigned vctrl;
    int          msix_cycles;
    int          db_cycles;
    longint      db_due;
    longint      strobe;
    longint      fetch;
    bit   [31:0] rdata;
    bit   [31:0] expected;
    hh    = host_of(h);
    vctrl = hn_regs_pkg::MSIX_TABLE_BASE + 16 + hn_regs_pkg::MSIX_VCTRL;
    delay = 10 + $urandom % 191;
    probe = hh.io_cmd(1, 8'h00, 0, PRP_SINGLE, 0);
    hh.prepare(probe, tail);
    mmio.wait_writes();

    // Strobe, then the two accesses with the host slave held for them
    model.step = $sformatf("FLR of function %0d with an MSI-X %s of VF %0d %0d cycles in",
                           reset_func, is_read ? "read" : "write", g, delay);
    host[reset_func].alive = 0;
    mmio.lock.get();
    model.fence(reset_func);
    flr_done_at.delete(reset_func);
    vif.flr[reset_func] <= 1'b1;
    @(posedge vif.clk);
    strobe = model.cycle;
    vif.flr[reset_func] <= 1'b0;
    repeat (delay - 1) @(posedge vif.clk);
    msix_beside_doorbell(g, is_read, is_read ? hn_regs_pkg::MSIX_TABLE_BASE + 16 +
                         hn_regs_pkg::MSIX_DATA : vctrl, 32'h1, h, hh.sq_db(1), tail, rdata,
                         msix_cycles, db_cycles, db_due);
    mmio.lock.put();
    mask_at = model.cycle;
    while (!(model.last_sq_read.exists(hn_tb_model::q_key(h, 1)) &&
             model.last_sq_read[hn_tb_model::q_key(h, 1)] >= db_due) &&
           model.cycle - db_due < FlrAnswerCap)
      @(posedge vif.clk);
    fetch = model.last_sq_read.exists(hn_tb_model::q_key(h, 1)) ?
        model.last_sq_read[hn_tb_model::q_key(h, 1)] - db_due : -1;
    $display("[%0d] %s: FLR of function %0d, MSI-X %s of VF %0d %0d cycles after the strobe answered in %0d cycles, doorbell of VF %0d answered in %0d cycles and fetched after %0d, reset %s",
             model.cycle, cfg.test_name, reset_func, is_read ? "read" : "write", g, delay,
             msix_cycles, h, db_cycles, fetch,
             flr_done_at.exists(reset_func) ? $sformatf("ended %0d cycles after the strobe",
                                                        flr_done_at[reset_func] - strobe) :
                                              "still running");
    if (db_cycles > FlrDoorbellAnswer) begin
      model.fail($sformatf("SQ 1 doorbell of VF %0d answered %0d cycles after it was due, during the FLR of function %0d with an MSI-X %s of VF %0d in flight, limit %0d",
                           h, db_cycles, reset_func, is_read ? "read" : "write", g,
                           FlrDoorbellAnswer));
    end
    if (fetch < 0 || fetch > FlrDoorbellFetch) begin
      model.fail($sformatf("command of VF %0d fetched %0d cycles after its doorbell was due, during the FLR of function %0d, limit %0d",
                           h, fetch, reset_func, FlrDoorbellFetch));
    end
    if (msix_cycles > FlrMsixAnswer) begin
      model.fail($sformatf("MSI-X %s of VF %0d answered %0d cycles after it was presented, during the FLR of function %0d, limit %0d",
                           is_read ? "read" : "write", g, msix_cycles, reset_func,
                           FlrMsixAnswer));
    end
    expected = hn_tb_model::msix_data(g, 1);
    if (is_read && rdata != expected) begin
      model.fail($sformatf("Message Data of VF %0d vector 1 reads %h during the FLR of function %0d, programmed %h",
                           g, rdata, reset_func, expected));
    end
    wait_bounded(probe, FlrOtherCmd, $sformatf("within %0d cycles of its doorbell", FlrOtherCmd));
    hh.wait_done(probe);
  endtask

  task wait_flr_done(int unsigned func);
    int unsigned waited;
    waited = 0;
    while (!flr_done_at.exists(func) && waited < 300000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (!flr_done_at.exists(func))
      model.fatal($sformatf("flr_done_o of function %0d never pulses", func));
  endtask

  // The primary and VFs g and h, each with one I/O queue pair on vector 1, and an FLR of
  // the primary or of a third VF, twice: once with a write of VF g's MSI-X BAR inside it,
  // which masks vector 1, and once with a read
  task test_flr_beside_msix(bit vf_reset);
    int unsigned     vfs[$];
    int unsigned     g;
    int unsigned     h;
    int unsigned     reset_func;
    int unsigned     running;
    int unsigned     funcs[$];
    int unsigned     vctrl;
    int unsigned     waited;
    longint          mask_from;
    longint          mask_at;
    longint          unmask_from;
    longint          unmask_to;
    longint unsigned key;
    longint unsigned sent;
    bit       [63:0] pba;
    hn_tb_host       gh;
    hn_tb_host       hh;
    model.irq_track = 1;
    fork
      flr_done_monitor();
    join_none

    // Roles drawn from the seed
    for (int unsigned f = 1; f < cfg.num_func; f++) vfs.push_back(f);
    vfs.shuffle();
    g          = vfs[0];
    h          = vfs[1];
    reset_func = vf_reset ? vfs[2] : 0;
    $display("%s: FLR of function %0d, MSI-X accesses of VF %0d, doorbells of VF %0d",
             cfg.test_name, reset_func, g, h);
    funcs = '{0, g, h};
    if (vf_reset) funcs.push_back(reset_func);
    model.step = "set-up";
    foreach (funcs[i]) if (funcs[i] != 0) fw.assign_vf(funcs[i], 2, 2);
    running = funcs.size();
    foreach (funcs[i]) begin
      automatic hn_tb_host each = host_of(funcs[i]);
      fork
        begin
          flr_set_up(each);
          bounded_cmds(each, 3, "in the set-up");
          running--;
        end
      join_none
    end
    while (running != 0) @(posedge vif.clk);
    gh    = host_of(g);
    hh    = host_of(h);
    key   = hn_tb_model::q_key(g, 1);
    vctrl = hn_regs_pkg::MSIX_TABLE_BASE + 16 + hn_regs_pkg::MSIX_VCTRL;
    repeat (100) @(posedge vif.clk);

    // Write round: vector 1 of VF g masked inside the FLR
    mask_from = model.cycle;
    flr_round(reset_func, g, h, 0, mask_at);
    sent = model.msg_count.exists(key) ? model.msg_count[key] : 0;
    model.step = $sformatf("commands of VFs %0d and %0d during the FLR of function %0d", g, h,
                           reset_func);
    fork
      bounded_cmds(gh, 3, $sformatf("with the FLR of function %0d running", reset_func));
      bounded_cmds(hh, 3, $sformatf("with the FLR of function %0d running", reset_func));
    join
    repeat (50) @(posedge vif.clk);
    if ((model.msg_count.exists(key) ? model.msg_count[key] : 0) != sent)
      model.fail($sformatf("VF %0d vector 1 sent a message while masked", g));
    mmio.read(g, 1, hn_regs_pkg::MSIX_PBA_BASE, pba, 8);
    if (!pba[1])
      model.fail($sformatf("PBA of VF %0d reads %h with vector 1 masked after three events", g,
                           pba));

    model.step = $sformatf("end of the FLR of function %0d", reset_func);
    wait_flr_done(reset_func);
    check_quiet(reset_func, "FLR");
    check_msix_reset(reset_func, 2);

    // The unmask sends the pending message
    model.step = $sformatf("unmask of VF %0d vector 1", g);
    unmask_from = model.cycle;
    mmio.write(g, 1, vctrl, 0);
    mmio.wait_writes();
    unmask_to = model.cycle;
    waited = 0;
    while (model.msg_count[key] == sent && waited < FlrUnmaskMessage) begin
      @(posedge vif.clk);
      waited++;
    end
    repeat (50) @(posedge vif.clk);
    if (model.msg_count[key] != sent + 1) begin
      model.fail($sformatf("VF %0d vector 1 sent %0d messages in %0d cycles after its unmask, expected one",
                           g, model.msg_count[key] - sent, FlrUnmaskMessage));
    end
    mmio.read(g, 1, hn_regs_pkg::MSIX_PBA_BASE, pba, 8);
    if (pba[1]) model.fail($sformatf("PBA of VF %0d reads %h after the unmask", g, pba));
    model.irq_window(g, 1, mask_from, mask_at, unmask_from, unmask_to + FlrUnmaskMessage);
    forget_function(reset_func);
    flr_set_up(host_of(reset_func));
    bounded_cmds(host_of(reset_func), 3, "after its FLR");

    // Read round
    flr_round(reset_func, g, h, 1, mask_at);
    model.step = $sformatf("commands of VFs %0d and %0d during the second FLR of function %0d",
                           g, h, reset_func);
    fork
      bounded_cmds(gh, 3, $sformatf("with the FLR of function %0d running", reset_func));
      bounded_cmds(hh, 3, $sformatf("with the FLR of function %0d running", reset_func));
    join
    wait_flr_done(reset_func);
    check_quiet(reset_func, "FLR");
    check_msix_reset(reset_func, 2);
    forget_function(reset_func);

    // Every function runs on
    model.step = "traffic after the resets";
    flr_set_up(host_of(reset_func));
    fork
      traffic(host_of(reset_func), 1, 12, 4, 8);
      traffic(gh, 1, 12, 4, 8);
      traffic(hh, 1, 12, 4, 8);
    join
  endtask

  // ==========================================================================
  // Transfer requests for tags that hold no command
  // ==========================================================================

  // Any direction, a dword offset within the first page, 1 to 128 dwords, and a total
  // past the end of the chunk
  function hn_pkg::be_xfer_t stray_request(int unsigned tag);
    hn_pkg::be_xfer_t request;
    int unsigned      offset;
    int unsigned      len_dw;
    offset         = 4 * ($urandom % 1024);
    len_dw         = 1 + $urandom % 128;
    request        = '0;
    request.tag    = hn_pkg::TAG_W'(tag);
    request.dir    = ($urandom % 2) ? hn_pkg::DIR_FROM_HOST : hn_pkg::DIR_TO_HOST;
    request.offset = hn_pkg::XOFF_W'(offset);
    request.len_dw = hn_pkg::LEN_DW_W'(len_dw);
    request.total  = hn_pkg::XTOT_W'(offset + 4 * len_dw + 4 * (1 + $urandom % 4096));
    return request;
  endfunction

  // A tag the back end does not hold, neither offered on the command port nor named by an
  // earlier request of this test, never sent to the back end or sent before as asked
  function int stray_tag(bit unsent);
    int unsigned candidates[$];
    for (int unsigned t = 0; t < cfg.num_tags; t++) begin
      if (backend.tags.exists(t) || (t inside {stray_tags})) continue;
      if (vif.be_cmd_valid && vif.be_cmd.tag == t) continue;
      if (backend.last_func.exists(t) == unsent) continue;
      candidates.push_back(t);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom % candidates.size()];
  endfunction

  function int any_stray_tag();
    bit unsent;
    unsent = $urandom % 2;
    any_stray_tag = stray_tag(unsent);
    if (any_stray_tag < 0) any_stray_tag = stray_tag(!unsent);
  endfunction

  // Gaps between requests: some a few cycles, some 1,000 cycles
  function void stray_gaps(ref int unsigned gaps[$]);
    gaps.delete();
    for (int unsigned n = 1; n < StrayCount; n++) gaps.push_back((n % 2) ? 1 + $urandom % 6 : 1000);
    gaps.shuffle();
  endfunction

  task post_request(hn_pkg::be_xfer_t request);
    $display("[%0d] %s: request for tag %0d (%s), %s, offset %0d, %0d dwords, total %0d",
             model.cycle, cfg.test_name, request.tag,
             backend.last_func.exists(request.tag) ?
                 $sformatf("last sent for function %0d", backend.last_func[request.tag]) :
                 "never sent",
             (request.dir == hn_pkg::DIR_FROM_HOST) ? "from the host" : "to the host",
             request.offset, request.len_dw, request.total);
    backend.stray_q.push_back(request);
    stray_tags.push_back(request.tag);
  endtask

  task wait_stray_done(int unsigned expected, string what);
    int unsigned waited;
    waited = 0;
    while (backend.stray_done.size() < expected && waited < DefectStrayDone) begin
      @(posedge vif.clk);
      waited++;
    end
    if (backend.stray_done.size() < expected) begin
      model.fail($sformatf("%0d of %0d requests %s got Transfer done in %0d cycles (%0d taken, room bits %h)",
                           backend.stray_done.size(), expected, what, DefectStrayDone,
                           backend.stray_taken.size(), vif.be_xfer_room));
    end
  endtask

  // Each refused request is named by one EVT_STRAY_CPL with function 0 and bit 15 set
  task check_stray_events();
    int unsigned named[int unsigned];
    int unsigned want[int unsigned];
    int unsigned waited;
    bit          missing;
    model.step = "events of the refused requests";
    foreach (stray_tags[i]) want[stray_tags[i]] = want.exists(stray_tags[i]) ? want[stray_tags[i]] + 1 : 1;
    waited = 0;
    do begin
      named.delete();
      foreach (fw.events[e]) begin
        if (fw.events[e].code != hn_pkg::EVT_STRAY_CPL || !fw.events[e].info[15]) continue;
        if (fw.events[e].func != 0) begin
          model.fail($sformatf("EVT_STRAY_CPL of tag %0d names function %0d", fw.events[e].info[9:0],
                               fw.events[e].func));
        end
        named[fw.events[e].info[9:0]] = named.exists(fw.events[e].info[9:0]) ?
            named[fw.events[e].info[9:0]] + 1 : 1;
      end
      missing = 0;
      foreach (want[t]) if (!named.exists(t) || named[t] < want[t]) missing = 1;
      if (missing) @(posedge vif.clk);
      waited++;
    end while (missing && waited < DefectStrayEvent);
    foreach (want[t]) begin
      if (!named.exists(t) || named[t] != want[t]) begin
        model.fail($sformatf("%0d EVT_STRAY_CPL events name tag %0d, expected %0d",
                             named.exists(t) ? named[t] : 0, t, want[t]));
      end
    end
    foreach (named[t]) begin
      if (!want.exists(t))
        model.fail($sformatf("EVT_STRAY_CPL names tag %0d, for which no request was made", t));
    end
  endtask

  // Each bit falls at exactly ROOM_FUNC requests of its function, so no place is left held
  task room_probe(hn_tb_host h);
    hn_tb_cmd probe;
    model.step = $sformatf("room bit of function %0d after the refused requests", h.func);
    room_clear_marks();
    room_stuck[h.func] = 1;
    room_exact         = 1;
    axi.park_reads(h.func, READ_LIST);
    probe = sgl_cmd(h, 1, 8'h02, RoomBytes, FORM_SGL_SEGMENT);
    h.submit(probe);
    room_wait_fall(h.func, "behind a parked descriptor read after the refused requests");
    if (room_fall.exists(h.func) && room_fall_open[h.func] != hn_pkg::ROOM_FUNC) begin
      model.fail($sformatf("room bit of function %0d fell with %0d of its requests open after the refused requests, expected %0d",
                           h.func, room_fall_open[h.func], hn_pkg::ROOM_FUNC));
    end
    repeat (50) @(posedge vif.clk);
    room_exact = 0;
    room_stuck.delete();
    axi.unpark_reads(h.func, READ_LIST);
    h.wait_done(probe, RoomWaitLimit);
    room_check_quiet($sformatf("after the probe of function %0d", h.func));
  endtask

  // The primary and one VF with a queue pair each, and I/O on both
  task stray_set_up(output hn_tb_host pf, output hn_tb_host vf);
    int unsigned running;
    int unsigned v;
    v = 1 + $urandom % (cfg.num_func - 1);
    $display("%s: the primary and VF %0d", cfg.test_name, v);
    fw.assign_vf(v, 2, 2);
    pf = host_of(0);
    vf = host_of(v);
    fork
      flr_set_up(pf);
      flr_set_up(vf);
    join
    model.step = "I/O on both functions";
    fork
      traffic(pf, 1, 30, 8, 8);
      traffic(vf, 1, 30, 8, 8);
    join
    $display("[%0d] %s: %0d of %0d tags sent to the back end", model.cycle, cfg.test_name,
             backend.last_func.size(), cfg.num_tags);
  endtask

  task test_stray_idle();
    hn_tb_host        pf;
    hn_tb_host        vf;
    hn_pkg::be_xfer_t request;
    int unsigned      gaps[$];
    int               tag;
    backend.stray_unsent = 1;
    fork
      room_watch();
      xfer_access_monitor();
    join_none
    stray_set_up(pf, vf);
    drain();
    repeat (500) @(posedge vif.clk);
    room_check_quiet("before the requests");

    // Requests with the block idle
    model.step = "requests for tags that hold no command, the block idle";
    stray_gaps(gaps);
    xfer_accesses = 0;
    xfer_watch    = 1;
    for (int unsigned n = 0; n < StrayCount; n++) begin
      tag = (n == 0) ? stray_tag(1) : any_stray_tag();
      if (n == 0 && cfg.num_tags == 256) begin
        if (backend.tags.exists(StraySmallTag))
          model.fatal($sformatf("tag %0d is held with the block idle", StraySmallTag));
        tag = StraySmallTag;
      end
      if (tag < 0) model.fatal("no tag left that holds no command");
      post_request(stray_request(tag));
      if (n + 1 < StrayCount) repeat (gaps[n]) @(posedge vif.clk);
    end
    wait_stray_done(StrayCount, "for tags that hold no command");
    repeat (200) @(posedge vif.clk);
    xfer_watch = 0;
    if (xfer_accesses != 0) begin
      model.fail($sformatf("requests for tags that hold no command made %0d cycles of host master or buffer requests with the block idle",
                           xfer_accesses));
    end
    foreach (backend.stray_done[i]) begin
      if (!backend.stray_done[i].error)
        model.fail($sformatf("Transfer done of tag %0d without the error flag", backend.stray_done[i].tag));
    end
    check_stray_events();

    // Bits back at their values, each falling at exactly ROOM_FUNC places
    model.step = "room bits after the refused requests";
    room_check_quiet("after the refused requests");
    room_probe(pf);
    room_probe(vf);

    // Both functions run on with correct data
    model.step = "I/O after the refused requests";
    fork
      traffic(pf, 1, 30, 8, 8);
      traffic(vf, 1, 30, 8, 8);
    join
  endtask

  // Requests for tags free at the time, mixed into traffic of both functions. Commands
  // wait on the port while a request is chosen and presented, so that its tag stays free.
  task test_stray_mixed();
    hn_tb_host   pf;
    hn_tb_host   vf;
    int unsigned gaps[$];
    int unsigned taken;
    int unsigned waited;
    int          tag;
    backend.stray_unsent = 1;
    fork
      room_watch();
    join_none
    stray_set_up(pf, vf);
    fork
      load(pf, 1, 12, 8);
      load(vf, 1, 12, 8);
    join_none
    repeat (1000) @(posedge vif.clk);

    model.step = "requests for free tags in traffic";
    stray_gaps(gaps);
    for (int unsigned n = 0; n < StrayCount; n++) begin
      backend.cmd_stall = 1;
      repeat (2) @(posedge vif.clk);
      tag = any_stray_tag();
      if (tag < 0) model.fatal("no tag left that holds no command");
      taken = backend.stray_taken.size();
      post_request(stray_request(tag));
      waited = 0;
      while (backend.stray_taken.size() == taken && waited < DefectStrayDone) begin
        @(posedge vif.clk);
        waited++;
      end
      backend.cmd_stall = 0;
      if (backend.stray_taken.size() == taken)
        model.fail($sformatf("request for tag %0d not taken in %0d cycles", tag, DefectStrayDone));
      if (n + 1 < StrayCount) repeat (gaps[n]) @(posedge vif.clk);
    end
    wait_stray_done(StrayCount, "for free tags in traffic");
    repeat (1000) @(posedge vif.clk);
    halt_load(0);
    halt_load(vf.func);
    drain();
    check_stray_events();
    model.step = "room bits after the refused requests";
    room_check_quiet("after the refused requests");
    room_probe(pf);
    room_probe(vf);
    model.step = "I/O after the refused requests";
    fork
      traffic(pf, 1, 30, 8, 8);
      traffic(vf, 1, 30, 8, 8);
    join
  endtask
