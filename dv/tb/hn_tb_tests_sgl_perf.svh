// ============================================================================
// hn_tb_tests_sgl_perf.svh : SGL targets and room bits of the transfer port
// ============================================================================

  typedef enum int {
    FORM_PRP,
    FORM_SGL_BLOCK,   // SGL1 is one data block
    FORM_SGL_SEGMENT  // SGL1 is a Last Segment of 2 KiB data blocks
  } data_form_e;

  localparam int unsigned SglBlockBytes = 2048;
  localparam int unsigned SegSlots = 64;
  localparam int unsigned SegSlotBytes = 256;  // 15 descriptors after the qword offset
  localparam int unsigned SegSlotOffset = 8;  // qword but not 16-byte aligned

  localparam bit [7:0] SglIdDataBlock = 8'h00;
  localparam bit [7:0] SglIdLastSegment = 8'h30;

  localparam int unsigned MixedWriteDepth = 3;
  localparam int unsigned MixedReadDepth = 4;
  localparam longint MixedRamp = 6000;
  localparam longint MixedWindow = 8000;
  localparam longint MixedFillWait = 4000;

  localparam int unsigned RoomBytes = 16384;
  localparam int unsigned RoomWaitLimit = 4000;
  localparam int unsigned RoomLiveCycles = 6;
  localparam int unsigned RoomResetWait = 1000;

  // Data pointer form and size by function, PRP at the caller's size when not given
  data_form_e      form_default = FORM_PRP;
  data_form_e      form_of[int unsigned];
  int unsigned     bytes_of[int unsigned];

  // SGL segments in one ring of slots per function, and the command behind each list
  hn_tb_region     seg_page[int unsigned];
  int unsigned     seg_next[int unsigned];
  hn_tb_cmd        list_owner[longint unsigned];

  task run_sgl_perf_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_sgl_perf_bw":   test_sgl_perf_bw();
      "top_sgl_perf_rate": test_sgl_perf_rate();
      "top_sgl_iso_desc":  test_sgl_iso_desc();
      "top_sgl_iso_list":  test_sgl_iso_list();
      "top_sgl_iso_data":  test_sgl_iso_data();
      "top_sgl_iso_mixed": test_iso_mixed(0);
      "top_iso_mixed":     test_iso_mixed(1);
      "top_room_bits":     test_room_bits();
      default:             found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Commands
  // ==========================================================================

  function hn_tb_cmd data_cmd(hn_tb_host h, int unsigned sqid, bit [7:0] opcode,
                              int unsigned bytes);
    hn_tb_cmd        cmd;
    data_form_e      form;
    longint unsigned list;
    hn_tb_region     region;
    form = form_of.exists(h.func) ? form_of[h.func] : form_default;
    if (bytes_of.exists(h.func)) bytes = bytes_of[h.func];
    if (form != FORM_PRP) return sgl_cmd(h, sqid, opcode, bytes, form);
    cmd = h.io_cmd(sqid, opcode, bytes, hn_tb_host::fit_form(bytes, 0, PRP_LIST), 0);
    if (cmd.pages.size() > 2) begin
      list   = {cmd.sqe_dw[9], cmd.sqe_dw[8]};
      region = mem.region_of(list);
      if (region != null) list_owner[region.base] = cmd;
    end
    return cmd;
  endfunction

  function void sgl_desc(longint unsigned addr, longint unsigned target, int unsigned len,
                         bit [7:0] id);
    mem.wr64(addr, target);
    mem.wr32(addr + 8, len);
    mem.wr32(addr + 12, {id, 24'h0});
  endfunction

  // Next slot of the function's ring whose command has completed
  function longint unsigned seg_slot(int unsigned func, hn_tb_cmd cmd);
    longint unsigned slot;
    if (!seg_page.exists(func)) begin
      seg_page[func] = mem.alloc(func, SegSlots * SegSlotBytes, REGION_PRP_LIST);
      seg_next[func] = 0;
    end
    for (int unsigned n = 0; n < SegSlots; n++) begin
      slot = seg_page[func].base + SegSlotBytes * seg_next[func] + SegSlotOffset;
      seg_next[func] = (seg_next[func] + 1) % SegSlots;
      if (!list_owner.exists(slot) || list_owner[slot].completed) begin
        list_owner[slot] = cmd;
        return slot;
      end
    end
    model.fatal($sformatf("function %0d has no free SGL segment slot", func));
    return 0;
  endfunction

  // Data blocks in pages of their own. The blocks of a segment start at a random 32-byte
  // offset, so none is 4 KiB aligned and none crosses 4 KiB.
  function hn_tb_cmd sgl_cmd(hn_tb_host h, int unsigned sqid, bit [7:0] opcode, int unsigned bytes,
                             data_form_e form);
    hn_tb_cmd        cmd;
    hn_tb_region     page;
    int unsigned     blocks;
    int unsigned     len;
    int unsigned     offset;
    longint unsigned sgl_addr;
    int unsigned     sgl_len;
    bit        [7:0] sgl_id;
    cmd = model.new_cmd(h.func, sqid);
    foreach (cmd.sqe_dw[i]) cmd.sqe_dw[i] = 0;
    cmd.sqe_dw[0]  = {16'h0, 2'b01, 6'h0, opcode};
    cmd.sqe_dw[1]  = 1;
    cmd.sqe_dw[10] = $urandom;
    cmd.sqe_dw[12] = (bytes / 512) - 1;
    cmd.total      = bytes;
    cmd.dir        = (opcode == 8'h02) ? DIR_TO : DIR_FROM;
    blocks = (form == FORM_SGL_SEGMENT) ? bytes / SglBlockBytes : 1;
    len    = bytes / blocks;
    for (int unsigned b = 0; b < blocks; b++) begin
      page   = mem.alloc(h.func, len, REGION_DATA, -1, cmd.serial);
      offset = 0;
      if (form == FORM_SGL_SEGMENT) offset = 32 * (1 + $urandom % ((4096 - len) / 32));
      cmd.pages.push_back(page);
      cmd.seg_addr.push_back(page.base + offset);
      cmd.seg_len.push_back(len);
    end

    if (form == FORM_SGL_BLOCK) begin
      sgl_addr = cmd.seg_addr[0];
      sgl_len  = cmd.seg_len[0];
      sgl_id   = SglIdDataBlock;
    end else begin
      sgl_addr = seg_slot(h.func, cmd);
      sgl_len  = 16 * blocks;
      sgl_id   = SglIdLastSegment;
      foreach (cmd.seg_addr[b])
        sgl_desc(sgl_addr + 16 * b, cmd.seg_addr[b], cmd.seg_len[b], SglIdDataBlock);
    end
    cmd.sqe_dw[6] = sgl_addr[31:0];
    cmd.sqe_dw[7] = sgl_addr[63:32];
    cmd.sqe_dw[8] = sgl_len;
    cmd.sqe_dw[9] = {sgl_id, 24'h0};

    if (cmd.dir == DIR_FROM) begin
      offset = 0;
      foreach (cmd.seg_addr[s]) begin
        for (int unsigned i = 0; i < cmd.seg_len[s]; i++)
          mem.wr8(cmd.seg_addr[s] + i, cmd.pattern(offset + i));
        offset += cmd.seg_len[s];
      end
    end
    return cmd;
  endfunction

  // Open command whose SGL segment or PRP list a read starts in. The read address may be
  // aligned down to its first beat.
  function void list_cmds(longint unsigned addr, ref hn_tb_cmd cmds[$]);
    hn_tb_region region;
    hn_tb_cmd    cmd;
    cmd = null;
    for (int unsigned skip = 0; skip < 32 && cmd == null; skip += 8) begin
      if (list_owner.exists(addr + skip)) cmd = list_owner[addr + skip];
    end
    if (cmd == null) begin
      region = mem.region_of(addr);
      if (region != null && list_owner.exists(region.base)) cmd = list_owner[region.base];
    end
    if (cmd != null && !cmd.completed) cmds.push_back(cmd);
  endfunction

  // ==========================================================================
  // Bandwidth, command rate and isolation
  // ==========================================================================

  task test_sgl_perf_bw();
    form_default = FORM_SGL_SEGMENT;
    test_perf_bw();
  endtask

  task test_sgl_perf_rate();
    form_default = FORM_SGL_BLOCK;
    test_perf_rate();
  endtask

  // The back end presents VF 1's chunks whenever its room bit is high, among those of the
  // other VFs at random, and keeps no window of open chunks per tag
  task test_sgl_iso_desc();
    form_default = FORM_SGL_SEGMENT;
    test_iso(READ_LIST, 8'h02, 4096, 0, "descriptor");
  endtask

  // A 4 KiB command needs no PRP list, so VF 1 reads 12 KiB, the least that takes one
  task test_sgl_iso_list();
    bytes_of[IsoHeldVf] = 3 * 4096;
    $display("%s: VF %0d streams %0d-byte reads with PRP lists", cfg.test_name, IsoHeldVf,
             bytes_of[IsoHeldVf]);
    test_iso(READ_LIST, 8'h02, 4096, 0, "PRP list");
  endtask

  task test_sgl_iso_data();
    form_default = FORM_SGL_BLOCK;
    test_iso(READ_DATA, 8'h01, 4096, 1, "data");
  endtask

  // ==========================================================================
  // Transfers to the host through held data reads
  // ==========================================================================

  bit              mixed_prp;
  bit              mixed_stop;
  int unsigned     mixed_running;
  longint          mixed_done[int unsigned][$];

  // Keeps depth 4 KiB commands open on one SQ, each in one page-aligned PRP with mixed_prp.
  // Otherwise writes use one SGL data block, reads a data block or a Last Segment of two
  // blocks at random.
  task mixed_stream(hn_tb_host h, int unsigned sqid, bit [7:0] opcode, int unsigned depth);
    hn_tb_cmd    open_q[$];
    hn_tb_cmd    cmd;
    hn_tb_hq     sq;
    data_form_e  form;
    int unsigned tail;
    int unsigned room;
    bit          rung;
    sq = h.sqs[sqid];
    forever begin
      for (int i = open_q.size() - 1; i >= 0; i--) begin
        if (open_q[i].completed) begin
          mixed_done[sqid].push_back(open_q[i].cpl_cycle);
          h.release_cmd(open_q[i]);
          open_q.delete(i);
        end
      end
      if (mixed_stop && open_q.size() == 0) break;

      room = (sq.head + sq.size - sq.tail - 1) % sq.size;
      rung = 0;
      while (!mixed_stop && open_q.size() < depth && room != 0) begin
        form = FORM_SGL_BLOCK;
        if (opcode == 8'h02 && $urandom_range(1) == 1) form = FORM_SGL_SEGMENT;
        if (mixed_prp) cmd = h.io_cmd(sqid, opcode, 4096, PRP_SINGLE, 0);
        else cmd = sgl_cmd(h, sqid, opcode, 4096, form);
        h.prepare(cmd, tail);
        open_q.push_back(cmd);
        room--;
        rung = 1;
      end
      if (rung) h.reg_wr(h.sq_db(sqid), tail);
      repeat (cfg.reap_poll) @(posedge vif.clk);
    end
  endtask

  function int unsigned mixed_count(int unsigned sqid, longint from);
    mixed_count = 0;
    foreach (mixed_done[sqid][i])
      if (mixed_done[sqid][i] >= from && mixed_done[sqid][i] < from + MixedWindow) mixed_count++;
  endfunction

  // VF 1 streams writes on SQ 1 and reads on SQ 2. Its data reads
  // are then parked until they fill its read limit, and its reads must keep half their
  // command rate while the writes stand still. Chunks are 512 bytes and the write blocks
  // page aligned, so three writes take exactly the 24 read slots of the reset limit. A
  // deeper write stream would leave write chunks waiting for a slot on VF 1's places at
  // the port, and those would stop the reads for a reason of their own.
  task test_iso_mixed(bit prp);
    hn_tb_host   h;
    longint      base_from;
    longint      hold_from;
    longint      armed;
    int unsigned held;
    int unsigned base_reads;
    int unsigned hold_reads;
    int unsigned base_writes;
    int unsigned hold_writes;
    int unsigned limit;
    real         share;
    string       verdict;
    limit              = hn_regs_pkg::SLOT_READ_FUNC_RESET;
    cfg.be_chunk_fixed = 512;
    mixed_prp          = prp;

    // VF 1 alone, with SQs 1 and 2 on CQ 1
    model.step = "isolation set-up";
    fw.assign_vf(IsoHeldVf, 3, 2);
    h = host_of(IsoHeldVf);
    h.enable();
    h.create_cq(1, IsoQueueSize, 1, 1);
    h.create_sq(1, IsoQueueSize, 1);
    h.create_sq(2, IsoQueueSize, 1);
    $display("[%0d] %s: VF %0d streams 4096-byte %s writes at depth %0d on SQ 1 and reads at depth %0d on SQ 2",
             model.cycle, cfg.test_name, IsoHeldVf, prp ? "PRP" : "SGL", MixedWriteDepth,
             MixedReadDepth);

    // Both streams
    mixed_stop    = 0;
    mixed_running = 2;
    mixed_done.delete();
    fork
      begin
        mixed_stream(h, 1, 8'h01, MixedWriteDepth);
        mixed_running--;
      end
      begin
        mixed_stream(h, 2, 8'h02, MixedReadDepth);
        mixed_running--;
      end
    join_none

    // Window without a hold
    model.step = "ramp";
    repeat (MixedRamp) @(posedge vif.clk);
    model.step = "window without a hold";
    base_from = model.cycle;
    repeat (MixedWindow) @(posedge vif.clk);

    // Park VF 1's data reads until they hold its whole read limit
    model.step = $sformatf("VF %0d data reads parked", IsoHeldVf);
    axi.park_reads(IsoHeldVf, READ_DATA);
    armed = model.cycle;
    do begin
      @(posedge vif.clk);
      held = axi.parked_of(IsoHeldVf, READ_DATA);
    end while (held < limit && model.cycle < armed + MixedFillWait);
    if (held < limit) begin
      model.fatal($sformatf("VF %0d has %0d data reads parked after %0d cycles, its limit is %0d",
                            IsoHeldVf, held, MixedFillWait, limit));
    end
    hold_from = model.cycle;
    $display("[%0d] %s: %0d data reads of VF %0d parked %0d cycles after the park began",
             model.cycle, cfg.test_name, held, IsoHeldVf, hold_from - armed);
    repeat (MixedWindow) @(posedge vif.clk);
    held = axi.parked_of(IsoHeldVf, READ_DATA);

    // Parked reads return and both streams drain
    model.step = "parked data reads return";
    axi.unpark_reads(IsoHeldVf, READ_DATA);
    mixed_stop = 1;
    while (mixed_running != 0) @(posedge vif.clk);

    base_reads  = mixed_count(2, base_from);
    hold_reads  = mixed_count(2, hold_from);
    base_writes = mixed_count(1, base_from);
    hold_writes = mixed_count(1, hold_from);
    $display("%s: VF %0d completed %0d reads and %0d writes in %0d cycles without the hold, %0d reads and %0d writes with %0d data reads parked",
             cfg.test_name, IsoHeldVf, base_reads, base_writes, MixedWindow, hold_reads,
             hold_writes, held);
    share = (base_reads == 0) ? 0.0 : real'(hold_reads) / real'(base_reads);
    verdict = (share >= IsoShare) ? "met" : "MISSED";
    $display(
        "FIGURE %s read command rate of VF %0d with its read slots held: measured %0.1f %% of the rate without the hold, requirement >= %0.1f %%, %s",
        cfg.test_name, IsoHeldVf, 100.0 * share, 100.0 * IsoShare, verdict);

    if (held < limit) begin
      model.fail($sformatf("VF %0d had %0d data reads parked at the end of the hold, its limit is %0d",
                           IsoHeldVf, held, limit));
    end
    if (base_reads == 0) begin
      model.fail($sformatf("VF %0d completed no read in the window without a hold", IsoHeldVf));
    end else if (share < IsoShare) begin
      model.fail($sformatf(
                 "VF %0d completed %0d reads with its read slots held, under half its %0d without the hold",
                 IsoHeldVf, hold_reads, base_reads));
    end
  endtask

  // ==========================================================================
  // Room bits
  // ==========================================================================

  // Requests taken and not yet answered by Transfer done, by function, from the port
  int unsigned     room_open[int unsigned];
  int unsigned     room_total;
  int unsigned     room_errors[int unsigned];
  int unsigned     room_tag_func[int unsigned];
  int unsigned     room_handle_func[int unsigned];
  bit [63:0]       room_bits;
  longint          room_fall[int unsigned];
  longint          room_rise[int unsigned];
  int unsigned     room_fall_open[int unsigned];
  int unsigned     room_fall_total[int unsigned];
  longint          room_last_done[int unsigned];

  // Functions whose every open request waits for a parked list read, and whether every
  // open request of the block is one of them. With exact set, no other function posts,
  // so a bit may be low only at a limit.
  bit              room_stuck[int unsigned];
  bit              room_all_stuck;
  bit              room_exact;

  function void room_clear_marks();
    room_fall.delete();
    room_rise.delete();
    room_fall_open.delete();
    room_fall_total.delete();
  endfunction

  // Bits seen at an edge show the count of the transfers before that edge
  task room_watch();
    bit [63:0]   bits;
    bit          want_low;
    int unsigned f;
    room_total = 0;
    for (int unsigned k = 0; k < cfg.num_func; k++) begin
      room_open[k]   = 0;
      room_errors[k] = 0;
    end
    room_bits = vif.be_xfer_room;
    forever begin
      @(posedge vif.clk);
      bits = vif.be_xfer_room;
      for (int unsigned k = 0; k < cfg.num_func; k++) begin
        want_low = room_open[k] >= hn_pkg::ROOM_FUNC ||
            (room_all_stuck && room_total >= hn_pkg::ROOM_TOTAL);
        if ((room_stuck.exists(k) || room_all_stuck) && want_low && bits[k]) begin
          model.fail($sformatf(
                     "room bit of function %0d is high with %0d of its requests and %0d in all held behind parked list reads",
                     k, room_open[k], room_total));
        end
        if (room_exact && !want_low && !bits[k] && room_total < hn_pkg::ROOM_TOTAL) begin
          model.fail($sformatf(
                     "room bit of function %0d is low with %0d of its requests and %0d in all open",
                     k, room_open[k], room_total));
        end
        if (room_bits[k] && !bits[k] && !room_fall.exists(k)) begin
          room_fall[k]       = model.cycle;
          room_fall_open[k]  = room_open[k];
          room_fall_total[k] = room_total;
        end
        if (!room_bits[k] && bits[k] && !room_rise.exists(k))
          room_rise[k] = model.cycle;
      end
      room_bits = bits;

      if (vif.be_cmd_valid && vif.be_cmd_ready) room_tag_func[vif.be_cmd.tag] = vif.be_cmd.func;
      if (vif.be_xfer_valid && vif.be_xfer_ready) begin
        f = room_tag_func[vif.be_xfer.tag];
        room_handle_func[vif.be_xfer.handle] = f;
        room_open[f]++;
        room_total++;
      end
      if (vif.be_done_valid && vif.be_done_ready && room_handle_func.exists(vif.be_done.handle))
      begin
        f = room_handle_func[vif.be_done.handle];
        room_handle_func.delete(vif.be_done.handle);
        room_open[f]--;
        room_total--;
        if (vif.be_done.error) room_errors[f]++;
        room_last_done[f] = model.cycle;
      end
    end
  endtask

  task room_wait_fall(int unsigned func, string what);
    longint start;
    start = model.cycle;
    while (!room_fall.exists(func) && model.cycle - start < RoomWaitLimit) @(posedge vif.clk);
    if (!room_fall.exists(func)) begin
      model.fail($sformatf("room bit of function %0d never falls %s, %0d of its requests open",
                           func, what, room_open[func]));
    end
  endtask

  function bit room_all_low();
    for (int unsigned k = 0; k < cfg.num_func; k++) if (room_bits[k]) return 0;
    return 1;
  endfunction

  function bit room_all_high();
    for (int unsigned k = 0; k < cfg.num_func; k++) if (!room_bits[k]) return 0;
    return 1;
  endfunction

  // Every bit is high within the liveness bound once nothing is open or presented
  task room_check_quiet(string what);
    int unsigned waited;
    waited = 0;
    while (room_total != 0 || vif.be_xfer_valid) @(posedge vif.clk);
    while (!room_all_high() && waited <= RoomLiveCycles) begin
      @(posedge vif.clk);
      waited++;
    end
    if (!room_all_high()) begin
      model.fail($sformatf("room bits %h %0d cycles after the port went quiet %s", room_bits,
                           RoomLiveCycles, what));
    end
  endtask

  task test_room_bits();
    hn_tb_cmd    first;
    hn_tb_cmd    second;
    hn_tb_cmd    third;
    hn_tb_cmd    other;
    longint      released;
    longint      flr_at;
    int unsigned waited;
    perf_functions(4, 16, 16);
    fork
      room_watch();
    join_none
    repeat (RoomLiveCycles + 1) @(posedge vif.clk);
    if (!room_all_high())
      model.fail($sformatf("room bits %h after initialization with no request", room_bits));

    // One function: the bit falls after exactly ROOM_FUNC requests
    model.step = "VF 1 posts behind a parked descriptor read";
    room_clear_marks();
    room_stuck[1] = 1;
    room_exact    = 1;
    axi.park_reads(1, READ_LIST);
    first = sgl_cmd(perf_hosts[1], 1, 8'h02, RoomBytes, FORM_SGL_SEGMENT);
    perf_hosts[1].submit(first);
    room_wait_fall(1, "behind a parked descriptor read");
    $display("[%0d] %s: room bit of VF 1 fell at cycle %0d with %0d of its requests open",
             model.cycle, cfg.test_name, room_fall.exists(1) ? room_fall[1] : -1,
             room_fall_open.exists(1) ? room_fall_open[1] : 0);
    if (room_fall.exists(1) && room_fall_open[1] != hn_pkg::ROOM_FUNC) begin
      model.fail($sformatf("room bit of VF 1 fell with %0d of its requests open, expected %0d",
                           room_fall_open[1], hn_pkg::ROOM_FUNC));
    end
    repeat (200) @(posedge vif.clk);
    if (room_open[1] != hn_pkg::ROOM_FUNC) begin
      model.fail($sformatf("VF 1 has %0d requests open behind its parked read, expected %0d",
                           room_open[1], hn_pkg::ROOM_FUNC));
    end

    // Another function runs past the held one
    model.step = "VF 2 runs while VF 1 is held";
    room_exact = 0;
    other = perf_hosts[2].io_cmd(1, 8'h02, 4096, PRP_SINGLE, 0);
    perf_hosts[2].submit(other);
    perf_hosts[2].wait_done(other, RoomWaitLimit);
    room_check_quiet_but(1);

    // Three functions: every bit falls at ROOM_TOTAL
    model.step = "VFs 2 and 3 post behind parked descriptor reads";
    room_clear_marks();
    room_stuck[2]  = 1;
    room_stuck[3]  = 1;
    room_all_stuck = 1;
    axi.park_reads(2, READ_LIST);
    axi.park_reads(3, READ_LIST);
    second = sgl_cmd(perf_hosts[2], 1, 8'h02, RoomBytes, FORM_SGL_SEGMENT);
    third  = sgl_cmd(perf_hosts[3], 1, 8'h02, RoomBytes, FORM_SGL_SEGMENT);
    fork
      perf_hosts[2].submit(second);
      perf_hosts[3].submit(third);
    join
    room_wait_fall(0, "with every place taken");
    repeat (200) @(posedge vif.clk);
    $display("[%0d] %s: held requests VF 1 %0d, VF 2 %0d, VF 3 %0d, %0d in all, room bits %h",
             model.cycle, cfg.test_name, room_open[1], room_open[2], room_open[3], room_total,
             room_bits);
    for (int unsigned k = 0; k < 4; k++) begin
      if (room_fall.exists(k))
        $display("%s: room bit of function %0d fell at cycle %0d with %0d of its requests and %0d in all open",
                 cfg.test_name, k, room_fall[k], room_fall_open[k], room_fall_total[k]);
    end
    if (room_total != hn_pkg::ROOM_TOTAL) begin
      model.fail($sformatf("%0d requests open behind parked reads, expected %0d", room_total,
                           hn_pkg::ROOM_TOTAL));
    end
    if (!room_all_low()) model.fail($sformatf("room bits %h with every place taken", room_bits));

    // Parked reads return and every bit rises
    model.step = "parked descriptor reads return";
    room_stuck.delete();
    room_all_stuck = 0;
    room_clear_marks();
    released = model.cycle;
    axi.unpark_reads(1, READ_LIST);
    axi.unpark_reads(2, READ_LIST);
    axi.unpark_reads(3, READ_LIST);
    perf_hosts[1].wait_done(first, RoomWaitLimit);
    perf_hosts[2].wait_done(second, RoomWaitLimit);
    perf_hosts[3].wait_done(third, RoomWaitLimit);
    room_check_quiet("after the parked reads returned");
    for (int unsigned k = 0; k < 4; k++) begin
      $display("%s: room bit of function %0d high again %0d cycles after the parked reads were let go",
               cfg.test_name, k, room_rise.exists(k) ? room_rise[k] - released : -1);
    end

    // Function reset with the requests parked: the count returns to 0 as the chunks end
    model.step = "FLR of VF 1 with its requests parked";
    room_clear_marks();
    room_stuck[1] = 1;
    room_exact    = 1;
    axi.park_reads(1, READ_LIST);
    first = sgl_cmd(perf_hosts[1], 1, 8'h02, RoomBytes, FORM_SGL_SEGMENT);
    perf_hosts[1].submit(first);
    room_wait_fall(1, "before the FLR");
    repeat (50) @(posedge vif.clk);
    room_exact = 0;
    room_stuck.delete();
    room_errors[1] = 0;
    room_flr(1, flr_at);
    $display(
        "[%0d] %s: FLR of VF 1 at cycle %0d, %0d of its requests ended with the error flag, the last at cycle %0d, room bit high again at cycle %0d",
        model.cycle, cfg.test_name, flr_at, room_errors[1],
        room_last_done.exists(1) ? room_last_done[1] : -1, room_rise.exists(1) ? room_rise[1] : -1);
    if (room_errors[1] != hn_pkg::ROOM_FUNC) begin
      model.fail($sformatf("%0d requests of VF 1 ended with the error flag after its FLR, expected %0d",
                           room_errors[1], hn_pkg::ROOM_FUNC));
    end
    room_check_quiet("after the FLR of VF 1");
  endtask

  // As room_check_quiet, for a port where one held function keeps its requests
  task room_check_quiet_but(int unsigned held);
    int unsigned waited;
    bit          high;
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
      high = 1;
      for (int unsigned k = 0; k < cfg.num_func; k++) if (k != held && !room_bits[k]) high = 0;
    end while (!high && waited <= RoomLiveCycles);
    if (!high) begin
      model.fail($sformatf("room bits %h %0d cycles after VF 2's command completed", room_bits,
                           RoomLiveCycles));
    end
  endtask

  // FLR of one function while its list reads are parked. The reads are let go once the
  // function's open requests have ended or after RoomResetWait cycles.
  task room_flr(int unsigned func, output longint flr_at);
    hn_tb_host       h;
    int unsigned     waited;
    longint unsigned stale[$];
    h = perf_hosts[func];
    h.alive = 0;
    model.fence(func);
    flr_at = model.cycle;
    vif.flr[func] <= 1'b1;
    @(posedge vif.clk);
    vif.flr[func] <= 1'b0;
    waited = 0;
    while (room_open[func] != 0 && waited < RoomResetWait) begin
      @(posedge vif.clk);
      waited++;
    end
    $display("[%0d] %s: %0d requests of function %0d open %0d cycles into its FLR with its list reads parked",
             model.cycle, cfg.test_name, room_open[func], func, waited);
    axi.unpark_reads(func, READ_LIST);
    waited = 0;
    while (!vif.flr_done[func] && waited < 200000) begin
      @(posedge vif.clk);
      waited++;
    end
    if (!vif.flr_done[func]) model.fatal($sformatf("flr_done_o of function %0d never pulses", func));
    model.clear_function(func);
    model.unfence(func);
    foreach (model.cqe_count[k]) if ((k >> 16) == func) stale.push_back(k);
    foreach (stale[i]) begin
      model.cqe_count.delete(stale[i]);
      if (model.msg_count.exists(stale[i])) model.msg_count.delete(stale[i]);
    end
    host.delete(func);
  endtask
