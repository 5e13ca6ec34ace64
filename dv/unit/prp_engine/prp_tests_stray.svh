// ============================================================================
// prp_tests_stray.svh : stray transfer requests beside live traffic
// ============================================================================
// Included at the end of tb_prp_engine, so that its processes follow those of
// the other tests and leave their stimulus as it was.

  // ==========================================================================
  // Stray requests and their checks
  // ==========================================================================
  // A stray request (stray and failed set, as the tracker forwards it) must
  // pass as one segment of the whole chunk with CHUNK_STRAY, function 0 and
  // no address, whatever the row of its tag holds. It frees its place with
  // the stray flag, reads no list or descriptor and writes no walk state.

  localparam int unsigned STRAY_WAIT = 20000;

  int stray_places;
  int stray_lasts;
  int stray_sent;
  int stray_freed;
  int stray_rows[string];
  int idle_reads;
  int idle_writes;
  bit stray_idle;
  int fw_starts[$];
  int stray_replays;

  // Places, frees and last segments of stray requests
  always @(posedge clk) begin
    if (rst_n && xfer_valid && xfer_ready && xfer.stray) begin
      stray_places++;
      stray_sent++;
    end
    if (rst_n && seg_valid && seg_ready && seg.skip == CHUNK_STRAY && seg.last) stray_lasts++;
    if (rst_n && room_free && u_dut.room_free_stray_o) begin
      stray_places--;
      stray_lasts--;
      stray_freed++;
      if (room_free_func != '0) begin
        fail($sformatf("stray place freed with function %0d", room_free_func));
      end
      if (stray_places < 0 || stray_lasts < 0) begin
        fail("stray place freed without a stray request or before its last segment");
      end
    end
  end

  // A stray request loads no SGL walk and writes no walk state back
  always @(posedge clk) begin
    if (rst_n && u_dut.u_walk.load_i && u_dut.u_walk.s2_req_i.stray) begin
      fail($sformatf("stray request of tag %0d loads the SGL walk", u_dut.u_walk.s2_req_i.xfer.tag));
    end
    if (rst_n && u_dut.u_seg.s3_valid_i && u_dut.u_seg.s3_i.req.stray && u_dut.u_seg.wb_load) begin
      fail($sformatf("stray request of tag %0d writes walk state back",
                     u_dut.u_seg.s3_i.req.xfer.tag));
    end
  end

  // Strays parked behind an older chunk of their tag
  always @(posedge clk) begin
    if (rst_n && u_dut.u_seg.push_i && u_dut.u_seg.s3_i.req.stray && u_dut.u_seg.s3_i.req.replay) begin
      stray_replays++;
    end
  end

  // With only stray requests in flight, no list read and no context write
  always @(posedge clk) begin
    if (rst_n && stray_idle && ar_valid && ar_ready) idle_reads++;
    if (rst_n && stray_idle && u_dut.u_ctx.ram_req && u_dut.u_ctx.ram_we) idle_writes++;
  end

  // Firmware chunk starts, in the order of the firmware requests
  always @(posedge clk) begin
    if (rst_n && start_valid && start_ready) begin
      if (fw_starts.size() == 0) begin
        fail($sformatf("chunk_start of tag %0d without a firmware request", start_tag));
      end else if (int'(start_tag) != fw_starts.pop_front()) begin
        fail($sformatf("chunk_start of tag %0d out of order", start_tag));
      end
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================

  // Stray request for tag at a random offset of 0 to 4,092 bytes, with 1 to
  // 128 dwords, in either direction, and a total mostly short of its end
  function automatic void queue_stray(int tag, string row);
    int unsigned offset;
    int unsigned len;
    int unsigned total;
    xfer_dir_e   dir;
    seg_t        s;

    offset = 4 * $urandom_range(1023);
    len    = 4 * $urandom_range(128, 1);
    dir    = ($urandom_range(1) == 1) ? DIR_FROM_HOST : DIR_TO_HOST;
    case ($urandom_range(3))
      0: total = offset;
      1: total = offset + len - 4;
      2: total = 4 * $urandom_range(offset / 4);
      default: total = 4 * $urandom_range(1 << 19, (offset + len) / 4 + 1);
    endcase
    queue_request(tag_t'(tag), '0, dir, offset, len, total);
    req_q[$].xfer.stray  = 1'b1;
    req_q[$].xfer.failed = 1'b1;

    s         = '0;
    s.tag     = tag_t'(tag);
    s.dir     = dir;
    s.handle  = handle_t'(next_handle);
    s.len     = 10'(len);
    s.first   = 1'b1;
    s.last    = 1'b1;
    s.skip    = CHUNK_STRAY;
    expected[tag].push_back(s);
    next_handle++;
    if (stray_rows.exists(row)) stray_rows[row]++;
    else stray_rows[row] = 1;
  endfunction

  // Expected segments of a PRP chunk of len bytes at the command's offset
  function automatic void expect_prp(prp_cmd c, int unsigned handle, int unsigned len, bit from_fw);
    seg_t        s0;
    seg_t        s1;
    int unsigned room;
    room       = page_room(c, c.next_off);
    s0         = '0;
    s0.tag     = c.tag;
    s0.func    = c.func;
    s0.dir     = c.dir;
    s0.handle  = handle_t'(handle);
    s0.from_fw = from_fw;
    s0.haddr   = addr_of(c, c.next_off);
    s0.len     = 10'((len > room) ? room : len);
    s0.first   = 1'b1;
    s0.last    = (len <= room);
    s0.skip    = CHUNK_OK;
    expected[int'(c.tag)].push_back(s0);
    if (len > room) begin
      s1         = s0;
      s1.haddr   = addr_of(c, c.next_off + room);
      s1.len     = 10'(len - room);
      s1.buf_off = 9'(room);
      s1.first   = 1'b0;
      s1.last    = 1'b1;
      expected[int'(c.tag)].push_back(s1);
    end
  endfunction

  // One firmware chunk of c, which must be accepted, then its end
  task automatic fw_chunk(prp_cmd c, gen_t gen);
    int unsigned len;
    int          handle;
    int          start;
    len    = c.total - c.next_off;
    if (len > CHUNK) len = CHUNK;
    handle = next_handle++;
    expect_prp(c, handle, len, 1'b1);
    chunks[handle] = '{func: int'(c.func), queued: cycle, accepted: -1, done: -1};
    chunks_open++;
    func_open[int'(c.func)]++;
    fw_starts.push_back(int'(c.tag));

    @(negedge clk);
    fw_xfer                 = '0;
    fw_xfer.gen             = gen;
    fw_xfer.xfer.tag        = c.tag;
    fw_xfer.xfer.dir        = c.dir;
    fw_xfer.xfer.handle     = handle_t'(handle);
    fw_xfer.xfer.offset     = XOFF_W'(c.next_off);
    fw_xfer.xfer.len_dw     = LEN_DW_W'(len / 4);
    fw_xfer.xfer.total      = XTOT_W'(c.total);
    fw_xfer_valid           = 1'b1;
    do @(posedge clk); while (!fw_xfer_ready);
    if (fw_xfer_refused) fail($sformatf("firmware chunk of live tag %0d refused", c.tag));
    chunks[handle].accepted = cycle;
    @(negedge clk);
    fw_xfer_valid = 1'b0;
    c.next_off += len;
    start = cycle;
    while (chunks[handle].done < 0 && cycle - start < int'(STRAY_WAIT)) @(posedge clk);
    if (chunks[handle].done < 0) fail($sformatf("firmware chunk of tag %0d not done", c.tag));
  endtask

  task automatic wait_done(string what);
    wait_accepted(int'(STRAY_WAIT), what);
    while (chunks_open != 0 && cycle - last_progress < int'(STRAY_WAIT)) @(posedge clk);
    if (chunks_open != 0) fail($sformatf("%s: %0d chunks not done", what, chunks_open));
  endtask

  // Strays alone on an idle engine, a few cycles or 1,000 cycles apart
  task automatic idle_strays(int tags[$], string rows[$]);
    int start;
    start = cycle;
    while ((credit_due.size() != 0 || reads.size() != 0) && cycle - start < int'(STRAY_WAIT)) begin
      @(posedge clk);
    end
    stray_idle  = 1'b1;
    idle_reads  = 0;
    idle_writes = 0;
    foreach (tags[i]) begin
      queue_stray(tags[i], rows[i]);
      repeat (($urandom_range(1) == 1) ? $urandom_range(6, 1) : 1000) @(posedge clk);
    end
    wait_done("idle strays");
    repeat (20) @(posedge clk);
    stray_idle = 1'b0;
    if (idle_reads != 0) fail($sformatf("%0d list reads while only stray requests ran", idle_reads));
    if (idle_writes != 0) begin
      fail($sformatf("%0d context writes while only stray requests ran", idle_writes));
    end
    if (stray_places != 0) fail($sformatf("%0d stray places not freed", stray_places));
    if (!idle) fail("idle_o low after the stray requests");
  endtask

  // ==========================================================================
  // Stray phase
  // ==========================================================================
  // Strays meet rows never written since reset (tags 144 and up), rows of
  // finished PRP commands (20 to 22), rows of SGL commands that ended in the
  // middle of their walk or with a fault (90 to 92), and the row of a
  // firmware transfer (30), while firmware holds the tag and after its
  // generation has moved on. Live PRP and SGL commands of other tags run
  // beside them, and the two half-finished commands 22 and 91 go on past
  // strays of their own tags, which must leave their walks as they were.

  task automatic phase_stray();
    int      fresh[$]  = '{144, 145, 160, 200, 201, 230, 250, 255};
    string   rows[$];
    prp_cmd  prp_done[2];
    prp_cmd  prp_half;
    sgl_cmd  sgl_done;
    sgl_cmd  sgl_half;
    sgl_cmd  sgl_fault;
    prp_cmd  fw;
    prp_cmd  live[$];
    sgl_cmd  slive[$];
    int      old_tags[$];
    string   old_rows[$];
    int      start;

    fw_used = 1'b1;

    // Rows never written, on an idle engine
    foreach (fresh[i]) rows.push_back("reset");
    idle_strays(fresh, rows);

    // Rows of finished and half-finished commands
    prp_done[0] = make_cmd(20, 3, 24 * 1024, 256, 5, DIR_FROM_HOST);
    prp_done[1] = make_cmd(21, 15, 8 * 1024, 0, 0, DIR_TO_HOST);
    prp_half    = make_cmd(22, 5, 64 * 1024, 512, 7, DIR_FROM_HOST);
    sgl_done    = make_sgl(90, 7, 6000, DIR_FROM_HOST);
    sgl_half    = make_sgl(91, 9, 12000, DIR_TO_HOST);
    sgl_fault   = new_sgl(92, 2, 2048, DIR_TO_HOST);
    set_sgl1(sgl_fault, mk(8'h40, 0, 2048));
    foreach (prp_done[i]) send_ctx(prp_done[i]);
    send_ctx(prp_half);
    send_sgl_ctx(sgl_done);
    send_sgl_ctx(sgl_half);
    send_sgl_ctx(sgl_fault);
    foreach (prp_done[i]) while (prp_done[i].next_off < prp_done[i].total) request_next(prp_done[i], 4 * $urandom_range(128, 1));
    while (prp_half.next_off < prp_half.total / 2) request_next(prp_half, 4 * $urandom_range(128, 1));
    while (sgl_done.next_off < sgl_done.total) request_sgl(sgl_done, 4 * $urandom_range(128, 1));
    while (sgl_half.next_off < 5003) request_sgl(sgl_half, 4 * $urandom_range(128, 1));
    while (sgl_fault.next_off < sgl_fault.total) request_sgl(sgl_fault, CHUNK);
    wait_done("commands before the strays");

    // Firmware transfer row, walked by firmware up to its second list line
    fw = make_cmd(30, 4, 40 * 1024, 128, 2, DIR_FROM_HOST);
    @(negedge clk);
    ctx.tag   = fw.tag;
    ctx.gen   = gen_t'(5);
    ctx.func  = fw.func;
    ctx.sgl   = 1'b0;
    ctx.prp1  = fw.prp1;
    ctx.prp2  = fw.prp2;
    ctx_valid = 1'b1;
    do @(posedge clk); while (!ctx_ready);
    @(negedge clk);
    ctx_valid = 1'b0;
    tag_live[30] = 1'b1;
    repeat (12) fw_chunk(fw, gen_t'(5));

    // Live traffic, strays of every kind of row, and the firmware command
    // going on beside them
    for (int i = 0; i < 4; i++) begin
      live.push_back(make_cmd(40 + i, 1 + i, 4 * $urandom_range(8 * 1024, 1024),
                              4 * $urandom_range(1023), $urandom_range(60),
                              i % 2 ? DIR_TO_HOST : DIR_FROM_HOST));
      slive.push_back(make_sgl(80 + i, 6 + i, 4 * $urandom_range(3000, 500),
                               i % 2 ? DIR_FROM_HOST : DIR_TO_HOST));
    end
    foreach (live[i]) send_ctx(live[i]);
    foreach (slive[i]) send_sgl_ctx(slive[i]);
    old_tags = '{20, 21, 90, 92, 144, 145, 160, 200, 201, 230, 250, 255};
    old_rows = '{"prp", "prp", "sgl", "sgl", "reset", "reset", "reset", "reset", "reset", "reset",
                 "reset", "reset"};
    start    = cycle;
    fork
      begin
        bit left;
        left = 1'b1;
        while (left) begin
          int pick;
          @(negedge clk);
          if (cycle - last_progress > int'(STRAY_WAIT)) begin
            fail("no progress while strays and live requests are queued");
            break;
          end
          if (req_q.size() > 8) continue;
          pick = $urandom_range(9);
          if (pick < 3) begin
            int k;
            k = $urandom_range(old_tags.size() - 1);
            queue_stray(old_tags[k], old_rows[k]);
          end else if (pick == 3) begin
            if ($urandom_range(1) == 1) begin
              queue_stray(22, "prp");
              if (prp_half.next_off < prp_half.total) request_next(prp_half, 4 * $urandom_range(128, 1));
            end else begin
              queue_stray(91, "sgl");
              if (sgl_half.next_off < sgl_half.total) request_sgl(sgl_half, 4 * $urandom_range(128, 1));
            end
          end else if (pick < 7) begin
            pick = $urandom_range(live.size() - 1);
            if (live[pick].next_off < live[pick].total) request_next(live[pick], 4 * $urandom_range(128, 1));
          end else begin
            pick = $urandom_range(slive.size() - 1);
            if (slive[pick].next_off < slive[pick].total) request_sgl(slive[pick], 4 * $urandom_range(128, 1));
          end
          left = (prp_half.next_off < prp_half.total) || (sgl_half.next_off < sgl_half.total);
          foreach (live[i]) if (live[i].next_off < live[i].total) left = 1'b1;
          foreach (slive[i]) if (slive[i].next_off < slive[i].total) left = 1'b1;
        end
      end
      begin
        // A stray of the firmware tag follows each firmware chunk, and the
        // next chunk waits for it, so the tag's segments keep their order
        while (fw.next_off < fw.total) begin
          int handle;
          repeat ($urandom_range(200, 1)) @(posedge clk);
          fw_chunk(fw, gen_t'(5));
          handle = next_handle;
          queue_stray(30, "firmware");
          while (chunks[handle].done < 0 && cycle - start < 20 * int'(STRAY_WAIT)) @(posedge clk);
        end
      end
    join
    wait_done("strays beside live traffic");
    $display("tb_prp_engine: strays beside live traffic in %0d cycles", cycle - start);

    // The firmware command ends and its tag gets the next generation
    tag_live[30] = 1'b0;
    @(negedge clk);
    ctx       = '0;
    ctx.tag   = tag_t'(30);
    ctx.gen   = gen_t'(6);
    ctx_valid = 1'b1;
    do @(posedge clk); while (!ctx_ready);
    @(negedge clk);
    ctx_valid = 1'b0;

    // Every kind of row again on an idle engine
    old_tags = '{20, 21, 22, 30, 90, 91, 92, 144, 255, 22, 91, 30};
    old_rows = '{"prp", "prp", "prp", "firmware", "sgl", "sgl", "sgl", "reset", "reset", "prp",
                 "sgl", "firmware"};
    idle_strays(old_tags, old_rows);

    foreach (stray_rows[r]) $display("tb_prp_engine: %0d strays on %s rows", stray_rows[r], r);
    $display("tb_prp_engine: %0d strays sent, %0d places freed with the stray flag, %0d parked behind their tag",
             stray_sent, stray_freed, stray_replays);
    if (stray_freed != stray_sent) fail("not every stray request freed its place as stray");
    if (stray_replays == 0) fail("no stray request parked behind an older chunk of its tag");
    if (fw_starts.size() != 0) fail($sformatf("%0d firmware chunk starts missing", fw_starts.size()));
  endtask
