// ============================================================================
// hn_tb_tests_chain.svh : PRP chain entry offsets and read slot order
// ============================================================================

  task run_chain_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_prp_chain_offset": test_prp_chain_offset();
      "top_read_order":       test_read_order();
      default:                found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Limits
  // ==========================================================================

  localparam int unsigned ChainWait         = 40000;  // cycles for one command
  localparam int unsigned ChainRandomCases  = 8;
  localparam int unsigned OrderPassBound    = 32;     // read slots of the block
  localparam int unsigned OrderLatencyBound = 20000;  // cycles from take to Transfer done
  localparam int unsigned OrderSqs          = 4;
  localparam int unsigned OrderDepth        = 32;

  // ==========================================================================
  // Chaining entry with a page offset
  // ==========================================================================

  // Offsets of the chaining entry in the page it points to, 0 being the good control,
  // and PRP2 offsets that leave one, two or four entries on the first list page
  int unsigned chain_offsets[$] = '{'h0, 'h8, 'h100, 'h4, 'hffc, 'h800, 'hff8};
  int unsigned chain_starts [$] = '{'hff8, 'hff0, 'hfe0};

  // PRP1 on a whole page, the first list page from PRP2 to its last entry, which chains to
  // the second list page at the given offset. The entries of the second page start at its
  // offset 0 whatever the chaining entry says.
  task chain_case(hn_tb_host h, bit [7:0] opcode, int unsigned start, int unsigned pages,
                  int unsigned chain_off);
    hn_tb_cmd        cmd;
    hn_tb_region     built;
    hn_tb_region     first;
    hn_tb_region     second;
    longint unsigned prp2;
    longint unsigned walk_pages[$];
    longint unsigned walk_lists[$];
    int unsigned     slots;
    int unsigned     fault_at;
    int unsigned     expect_at;
    bit      [  7:0] sc;
    bit      [  7:0] expect_sc;
    cmd    = h.io_cmd(1, opcode, pages * 4096, PRP_LIST, 0);
    built  = mem.region_of({cmd.sqe_dw[9], cmd.sqe_dw[8]});
    first  = mem.alloc(h.func, 4096, REGION_PRP_LIST, -1, cmd.serial);
    second = mem.alloc(h.func, 4096, REGION_PRP_LIST, -1, cmd.serial);
    slots  = (4096 - start) / 8;
    for (int unsigned s = 0; s + 1 < slots; s++) begin
      mem.wr64(first.base + start + 8 * s, cmd.pages[1+s].base);
    end
    mem.wr64(first.base + 12'hff8, second.base + chain_off);
    for (int unsigned p = slots; p < pages; p++) begin
      mem.wr64(second.base + 8 * (p - slots), cmd.pages[p].base);
    end
    prp2          = first.base + start;
    cmd.sqe_dw[8] = prp2[31:0];
    cmd.sqe_dw[9] = prp2[63:32];
    cmd.prp_walk  = 1;

    // The reference walk fails exactly the data behind the chaining entry
    expect_sc = (chain_off == 0) ? 8'h00 : hn_pkg::SC_PRP_OFFSET_INVALID;
    expect_at = (chain_off == 0) ? pages * 4096 : slots * 4096;
    sc = model.prp_walk(cmd, fault_at, walk_pages, walk_lists);
    if (sc != expect_sc || fault_at != expect_at) begin
      model.fail($sformatf("reference walk of PRP2 %h, chaining entry %h: SC %h at data offset %0d, expected SC %h at %0d",
                           prp2, second.base + chain_off, sc, fault_at, expect_sc, expect_at));
    end

    model.step = $sformatf(
        "function %0d opcode %h of %0d pages, PRP2 at list offset %h, chaining entry %h (offset %h)",
        h.func, opcode, pages, start, second.base + chain_off, chain_off);
    if (cfg.trace) $display("[%0d] %s", model.cycle, model.step);
    h.submit(cmd);
    h.wait_done(cmd, ChainWait);
    h.release_cmd(cmd);
    if (built != null) mem.release_region(built);
    mem.release_region(first);
    mem.release_region(second);
  endtask

  // Every start and offset in both directions, in an order and with page counts drawn
  // from the seed, then random dword offsets
  task test_prp_chain_offset();
    hn_tb_host   h;
    int unsigned only;
    int unsigned cases[$];
    int unsigned start;
    int unsigned slots;
    int unsigned pages;
    int unsigned offset;
    bit          limited;
    h = host_of(0);
    h.enable();
    h.create_cq(1, 32, 1, 1);
    h.create_sq(1, 32, 1);
    io_one(h, 1, 8'h02, 3 * 4096, 0);
    limited = $value$plusargs("HN_CHAIN_OFFSET=%h", only);

    foreach (chain_offsets[o]) begin
      if (limited && chain_offsets[o] != 0 && chain_offsets[o] != only) continue;
      foreach (chain_starts[s]) for (int d = 0; d < 2; d++) cases.push_back(o * 64 + s * 2 + d);
    end
    cases.shuffle();
    foreach (cases[c]) begin
      start = chain_starts[(cases[c] / 2) % 32];
      slots = (4096 - start) / 8;
      pages = slots + 2 + $urandom % (6 - slots);
      chain_case(h, (cases[c] % 2) ? 8'h01 : 8'h02, start, pages, chain_offsets[cases[c] / 64]);
    end

    if (!limited) begin
      for (int n = 0; n < ChainRandomCases; n++) begin
        start  = chain_starts[$urandom % chain_starts.size()];
        slots  = (4096 - start) / 8;
        pages  = slots + 2 + $urandom % (6 - slots);
        offset = 4 * (1 + $urandom % 1023);
        chain_case(h, ($urandom % 2) ? 8'h01 : 8'h02, start, pages, offset);
      end
    end
    $display("[%0d] %s: %0d commands with a chaining entry, %0d with a random offset",
             model.cycle, cfg.test_name, cases.size(), limited ? 0 : ChainRandomCases);
    traffic(h, 1, 20, 8, 8);
  endtask

  // ==========================================================================
  // Read slot order inside one function
  // ==========================================================================

  // Every chunk taken at the back-end port, in take order
  typedef struct {
    int unsigned func;
    int unsigned tag;
    int unsigned serial;
    int unsigned offset;
    int unsigned bytes;
    longint      taken;
    longint      first_read;
    longint      done;
    int unsigned passed;
  } order_chunk_t;

  order_chunk_t    order_chunks   [$];
  int unsigned     order_by_handle[int unsigned];
  int unsigned     order_unread   [$];
  int unsigned     order_cont_seq [int unsigned];
  longint unsigned order_cont_addr[int unsigned];
  bit              order_watch;

  function string order_chunk_text(int unsigned seq);
    return $sformatf("chunk %0d (tag %0d, offset %0d, %0d bytes) taken at cycle %0d", seq,
                     order_chunks[seq].tag, order_chunks[seq].offset, order_chunks[seq].bytes,
                     order_chunks[seq].taken);
  endfunction

  // A data read opens the first read of the chunk whose first byte it covers, unless it
  // carries on the read of its ID across a 512-byte boundary. Each chunk of the same
  // function taken earlier and still without a first read is passed by it.
  function void order_data_read(int unsigned id, longint unsigned addr, int unsigned beats);
    hn_tb_region     region;
    longint unsigned page_base;
    longint unsigned burst_end;
    longint unsigned chunk_end;
    int unsigned     offset;
    int              seq;
    int              pos;
    seq = -1;
    if (order_cont_seq.exists(id) && order_cont_addr[id] == addr) begin
      seq = order_cont_seq[id];
    end else begin
      region = mem.region_of(addr);
      if (region == null || region.kind != REGION_DATA) begin
        model.fail($sformatf("data read at %h, outside every data page", addr));
        return;
      end
      page_base = addr & ~64'hfff;
      offset    = addr - page_base;
      pos       = -1;
      foreach (order_unread[u]) begin
        if (order_chunks[order_unread[u]].serial == region.cmd_serial &&
            order_chunks[order_unread[u]].offset >= offset &&
            order_chunks[order_unread[u]].offset < offset + 32) begin
          pos = u;
          break;
        end
      end
      if (pos < 0) begin
        model.fail($sformatf("data read at %h (ID %h, %0d beats) starts no chunk without a read",
                             addr, id, beats));
        return;
      end
      seq = order_unread[pos];
      order_unread.delete(pos);
      order_chunks[seq].first_read = model.cycle;
      foreach (order_unread[u]) begin
        if (order_unread[u] > seq) break;
        if (order_chunks[order_unread[u]].func == order_chunks[seq].func)
          order_chunks[order_unread[u]].passed++;
      end
    end

    // The rest of the chunk, if any, follows on the same ID
    page_base = addr & ~64'hfff;
    burst_end = (addr & ~64'h1f) + 32 * beats;
    chunk_end = page_base + order_chunks[seq].offset + order_chunks[seq].bytes;
    if (burst_end < chunk_end) begin
      order_cont_seq[id]  = seq;
      order_cont_addr[id] = burst_end;
    end else if (order_cont_seq.exists(id)) begin
      order_cont_seq.delete(id);
      order_cont_addr.delete(id);
    end
  endfunction

  task order_monitor();
    order_chunk_t chunk;
    int unsigned  seq;
    forever begin
      @(posedge vif.clk);
      if (!order_watch) continue;

      // Takes at the back-end port
      if (vif.be_xfer_valid && vif.be_xfer_ready) begin
        if (!backend.tags.exists(vif.be_xfer.tag) || backend.tags[vif.be_xfer.tag].cmd == null) begin
          model.fail($sformatf("transfer request for tag %0d, which the back end does not hold",
                               vif.be_xfer.tag));
        end else begin
          chunk.func       = backend.tags[vif.be_xfer.tag].func;
          chunk.tag        = vif.be_xfer.tag;
          chunk.serial     = backend.tags[vif.be_xfer.tag].cmd.serial;
          chunk.offset     = vif.be_xfer.offset;
          chunk.bytes      = 4 * vif.be_xfer.len_dw;
          chunk.taken      = model.cycle;
          chunk.first_read = -1;
          chunk.done       = -1;
          chunk.passed     = 0;
          order_by_handle[vif.be_xfer.handle] = order_chunks.size();
          order_unread.push_back(order_chunks.size());
          order_chunks.push_back(chunk);
        end
      end

      // Data reads, whose IDs have 00 in their top bits
      if (vif.m_arvalid && vif.m_arready && vif.m_arid[hn_pkg::M_ID_W-1-:2] == 2'b00)
        order_data_read(vif.m_arid, vif.m_araddr, vif.m_arlen + 1);

      // Transfer done
      if (vif.be_done_valid && vif.be_done_ready && order_by_handle.exists(vif.be_done.handle)) begin
        seq = order_by_handle[vif.be_done.handle];
        order_by_handle.delete(vif.be_done.handle);
        order_chunks[seq].done = model.cycle;
      end
    end
  endtask

  // Keeps depth commands open on one SQ until count have been submitted
  task order_stream(hn_tb_host h, int unsigned sqid, int unsigned count, int unsigned depth);
    hn_tb_cmd    open_q[$];
    hn_tb_cmd    cmd;
    int unsigned sent;
    int unsigned tail;
    sent = 0;
    while (sent < count || open_q.size() != 0) begin
      for (int i = open_q.size() - 1; i >= 0; i--) begin
        if (open_q[i].completed) begin
          h.release_cmd(open_q[i]);
          open_q.delete(i);
        end
      end
      if (sent < count && open_q.size() < depth) begin
        while (sent < count && open_q.size() < depth) begin
          cmd = h.io_cmd(sqid, 8'h01, 4096, PRP_SINGLE, 0);
          h.prepare(cmd, tail);
          open_q.push_back(cmd);
          sent++;
        end
        h.reg_wr(h.sq_db(sqid), tail);
      end
      @(posedge vif.clk);
    end
  endtask

  // Four SQs of one function, each on its own CQ, kept at depth 32 with 4 KiB writes
  task test_read_order();
    hn_tb_host   h;
    int unsigned func;
    int unsigned count;
    int unsigned running;
    int unsigned worst_pass;
    int unsigned worst_latency;
    int unsigned latency;
    int          worst_pass_seq;
    int          worst_latency_seq;
    int          first_pass_seq;
    int          first_latency_seq;
    bit   [31:0] limit;
    longint      start;
    func  = perf_plusarg("HN_ORDER_FUNC", 0);
    count = perf_plusarg("HN_ORDER_CMDS", 150);

    // Queues of the function
    model.step = $sformatf("queues of function %0d", func);
    if (func == 0) begin
      fw.rsc_expect(hn_pkg::RSC_PRIMARY_RESTORE, 0, hn_pkg::RSC_VQ, OrderSqs - 1, hn_pkg::RSC_OK);
      fw.rsc_expect(hn_pkg::RSC_PRIMARY_RESTORE, 0, hn_pkg::RSC_VI, OrderSqs - 1, hn_pkg::RSC_OK);
    end else begin
      fw.assign_vf(func, OrderSqs + 1, OrderSqs + 1);
    end
    h = host_of(func);
    h.enable();
    for (int unsigned q = 1; q <= OrderSqs; q++) begin
      h.create_cq(q, 64, q, 1);
      h.create_sq(q, 64, q);
    end
    if ($value$plusargs("HN_SLOT_LIMIT=%h", limit)) fw.wr(hn_regs_pkg::FW_SLOT_LIMIT, limit);
    fw.rd(hn_regs_pkg::FW_SLOT_LIMIT, limit);
    backend.chunk_window = 4;

    // Streams
    model.step = $sformatf("%0d SQs of function %0d at depth %0d, FW_SLOT_LIMIT %h", OrderSqs,
                           func, OrderDepth, limit);
    fork
      order_monitor();
    join_none
    order_watch = 1;
    start       = model.cycle;
    running     = OrderSqs;
    for (int unsigned q = 1; q <= OrderSqs; q++) begin
      automatic int unsigned sqid = q;
      fork
        begin
          order_stream(h, sqid, count, OrderDepth);
          running--;
        end
      join_none
    end
    while (running != 0) @(posedge vif.clk);
    repeat (200) @(posedge vif.clk);
    order_watch = 0;

    // Figures of every chunk
    worst_pass        = 0;
    worst_latency     = 0;
    worst_pass_seq    = -1;
    worst_latency_seq = -1;
    first_pass_seq    = -1;
    first_latency_seq = -1;
    foreach (order_chunks[c]) begin
      if (order_chunks[c].done < 0) begin
        model.fail($sformatf("%s never got its Transfer done", order_chunk_text(c)));
        continue;
      end
      if (order_chunks[c].first_read < 0) begin
        model.fail($sformatf("%s ended without a data read", order_chunk_text(c)));
        continue;
      end
      latency = order_chunks[c].done - order_chunks[c].taken;
      if (order_chunks[c].passed > worst_pass || worst_pass_seq < 0) begin
        worst_pass     = order_chunks[c].passed;
        worst_pass_seq = c;
      end
      if (latency > worst_latency || worst_latency_seq < 0) begin
        worst_latency     = latency;
        worst_latency_seq = c;
      end
      if (first_pass_seq < 0 && order_chunks[c].passed > OrderPassBound) first_pass_seq = c;
      if (first_latency_seq < 0 && latency > OrderLatencyBound) first_latency_seq = c;
    end
    $display("[%0d] %s: function %0d, FW_SLOT_LIMIT %h, %0d commands and %0d chunks in %0d cycles",
             model.cycle, cfg.test_name, func, limit, OrderSqs * count, order_chunks.size(),
             model.cycle - start);
    if (worst_pass_seq >= 0) begin
      $display("[%0d] %s: worst passed-by %0d, %s, first read at cycle %0d", model.cycle,
               cfg.test_name, worst_pass, order_chunk_text(worst_pass_seq),
               order_chunks[worst_pass_seq].first_read);
      $display("[%0d] %s: worst take to Transfer done %0d cycles, %s, first read at cycle %0d, done at cycle %0d",
               model.cycle, cfg.test_name, worst_latency, order_chunk_text(worst_latency_seq),
               order_chunks[worst_latency_seq].first_read, order_chunks[worst_latency_seq].done);
    end
    if (first_pass_seq >= 0) begin
      model.fail($sformatf(
                 "%s was passed by %0d later chunks of its function before its first data read at cycle %0d, bound %0d",
                 order_chunk_text(first_pass_seq), order_chunks[first_pass_seq].passed,
                 order_chunks[first_pass_seq].first_read, OrderPassBound));
    end
    if (first_latency_seq >= 0) begin
      model.fail($sformatf(
                 "%s got its Transfer done at cycle %0d, %0d cycles after its take, bound %0d",
                 order_chunk_text(first_latency_seq), order_chunks[first_latency_seq].done,
                 order_chunks[first_latency_seq].done - order_chunks[first_latency_seq].taken,
                 OrderLatencyBound));
    end
  endtask
