// ============================================================================
// tb_prp_engine.sv : PRP engine testbench with held list reads
// ============================================================================

`include "hn_assert.svh"

module tb_prp_engine;
  import hn_pkg::*;

  localparam int unsigned NUM_FUNC = 16;
  localparam int unsigned NUM_TAGS = 256;
  localparam int FAIL_LIMIT = 20;
  localparam int unsigned PAGE = 4096;
  localparam int unsigned CHUNK = 512;

  // Chunks that may wait for list reads while other functions still pass
  localparam int unsigned WAIT_LIMIT = 12;
  localparam int unsigned HOLD_CYCLES = 8000;
  localparam int unsigned FUNC_READS = 2;

  logic clk;
  logic rst_n;

  `include "hn_unit_util.svh"

  // ==========================================================================
  // DUT
  // ==========================================================================

  prp_ctx_t            ctx;
  logic                ctx_valid;
  logic                ctx_ready;
  trk_xfer_t           xfer;
  logic                xfer_valid;
  logic                xfer_ready;
  fw_xfer_t            fw_xfer;
  logic                fw_xfer_valid;
  logic                fw_xfer_ready;
  logic                fw_xfer_refused;
  logic [NUM_FUNC-1:0] fence;
  axi_a_t              ar;
  logic                ar_valid;
  logic                ar_ready;
  axi_r_t              r;
  logic                r_valid;
  logic                r_ready;
  tag_t                start_tag;
  logic                start_valid;
  logic                start_ready;
  seg_t                seg;
  logic                seg_valid;
  logic                seg_ready;
  logic                room_free;
  func_t               room_free_func;
  logic                rd_credit;
  func_t               rd_credit_func;
  logic [READ_LIMIT_W-1:0] read_limit;
  logic                idle;
  logic [NUM_TAGS-1:0] tag_live;
  bit                  fw_used;

  hn_prp_engine #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAGS(NUM_TAGS)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .ctx_i              (ctx),
      .ctx_valid_i        (ctx_valid),
      .ctx_ready_o        (ctx_ready),
      .be_xfer_i          (xfer),
      .be_xfer_valid_i    (xfer_valid),
      .be_xfer_ready_o    (xfer_ready),
      .fw_xfer_i          (fw_xfer),
      .fw_xfer_valid_i    (fw_xfer_valid),
      .fw_xfer_ready_o    (fw_xfer_ready),
      .fw_xfer_refused_o  (fw_xfer_refused),
      .tag_live_i         (tag_live),
      .func_fence_i       (fence),
      .ar_o               (ar),
      .ar_valid_o         (ar_valid),
      .ar_ready_i         (ar_ready),
      .r_i                (r),
      .r_valid_i          (r_valid),
      .r_ready_o          (r_ready),
      .chunk_start_tag_o  (start_tag),
      .chunk_start_valid_o(start_valid),
      .chunk_start_ready_i(start_ready),
      .seg_o              (seg),
      .seg_valid_o        (seg_valid),
      .seg_ready_i        (seg_ready),
      .room_free_o        (room_free),
      .room_free_func_o   (room_free_func),
      .rd_credit_i        (rd_credit),
      .rd_credit_func_i   (rd_credit_func),
      .cfg_read_func_limit_i(read_limit),
      .idle_o             (idle)
  );

  // ==========================================================================
  // Interface assertions
  // ==========================================================================

  `HN_ASSERT_HANDSHAKE(a_ar_hold, ar_valid, ar_ready, ar, clk, rst_n)
  `HN_ASSERT_HANDSHAKE(a_seg_hold, seg_valid, seg_ready, seg, clk, rst_n)
  `HN_ASSERT(a_r_always_taken, r_valid |-> r_ready, clk, rst_n)
  `HN_ASSERT(a_no_start, !start_valid || fw_used, clk, rst_n)
  `HN_ASSERT_KNOWN(a_outputs_known, {ctx_ready, xfer_ready, ar_valid, r_ready, seg_valid, idle},
                   clk, rst_n)

  // ==========================================================================
  // Commands and host memory
  // ==========================================================================
  // The expected host address of every byte comes from the page rules of the
  // specification: page 0 is PRP1's page, and byte x past it lies in data
  // entry (x - p0) / 4096.

  class prp_cmd;
    tag_t            tag;
    func_t           func;
    xfer_dir_e       dir;
    longint unsigned prp1;
    longint unsigned prp2;
    int unsigned     total;
    longint unsigned entry[$];
    int unsigned     next_off;
    int              bad_entry;
  endclass

  prp_cmd          cmds          [int];
  longint unsigned mem           [longint unsigned];
  bit              no_read_page  [longint unsigned];
  bit              loose_addr    [int];
  longint unsigned next_page;
  longint unsigned list_lo;
  longint unsigned list_hi;
  int unsigned     next_handle;

  function automatic longint unsigned alloc_page();
    next_page++;
    return next_page * PAGE;
  endfunction

  function automatic prp_cmd make_cmd(int tag, int func, int unsigned total, int unsigned prp1_off,
                                      int unsigned list_slot, xfer_dir_e dir);
    prp_cmd          c;
    int unsigned     p0;
    int unsigned     count;
    longint unsigned list;
    c           = new();
    c.tag       = tag_t'(tag);
    c.func      = func_t'(func);
    c.dir       = dir;
    c.total     = total;
    c.next_off  = 0;
    c.bad_entry = -1;
    c.prp1      = alloc_page() + prp1_off;
    p0          = PAGE - prp1_off;
    count       = (total > p0) ? (total - p0 + PAGE - 1) / PAGE : 0;
    for (int unsigned e = 0; e < count; e++) c.entry.push_back(alloc_page());
    c.prp2 = 0;
    if (total > p0 + PAGE) begin
      list = alloc_page();
      if (list_lo == 0) list_lo = list;
      list_hi = list + PAGE;
      for (int unsigned e = 0; e < count; e++) mem[(list+8*(list_slot+e))/8] = c.entry[e];
      c.prp2 = list + 8 * list_slot;
    end else if (count != 0) begin
      c.prp2 = c.entry[0];
    end
    cmds[tag] = c;
    return c;
  endfunction

  // List of a command laid out across list pages. The list pointer sits at
  // byte offset first_off of its page, and each chain pointer names byte
  // offset hops[k] of a fresh page. The last slot of a page chains while
  // more than one entry remains. A chain pointer with an offset is a bad
  // entry, so every entry after the first such chain fails and the pages
  // it and later chains name are never read.
  function automatic prp_cmd make_chain_cmd(int tag, int func, int unsigned total,
                                            int unsigned prp1_off, int unsigned first_off,
                                            int unsigned hops[$], xfer_dir_e dir);
    prp_cmd          c;
    longint unsigned at;
    int unsigned     count;
    int unsigned     e;
    int unsigned     k;
    c          = make_cmd(tag, func, total, prp1_off, 0, dir);
    count      = c.entry.size();
    at         = alloc_page() + first_off;
    list_hi    = at - first_off + PAGE;
    c.prp2     = at;
    e          = 0;
    k          = 0;
    while (e < count) begin
      if (at % PAGE == PAGE - 8 && count - e > 1) begin
        longint unsigned next;
        next      = alloc_page() + ((k < hops.size()) ? hops[k] : 0);
        list_hi   = next - next % PAGE + PAGE;
        mem[at/8] = next;
        if (c.bad_entry < 0 && next % PAGE != 0) begin
          c.bad_entry     = int'(e);
          loose_addr[tag] = 1'b1;
        end
        if (c.bad_entry >= 0) no_read_page[next/PAGE] = 1'b1;
        at = next;
        k++;
      end else begin
        mem[at/8] = c.entry[e];
        at += 8;
        e++;
      end
    end
    return c;
  endfunction

  function automatic longint unsigned addr_of(prp_cmd c, int unsigned x);
    int unsigned p0;
    p0 = PAGE - int'(c.prp1 % PAGE);
    if (x < p0) return c.prp1 + x;
    return c.entry[(x-p0)/PAGE] + (x - p0) % PAGE;
  endfunction

  function automatic int unsigned page_room(prp_cmd c, int unsigned x);
    int unsigned p0;
    p0 = PAGE - int'(c.prp1 % PAGE);
    if (x < p0) return p0 - x;
    return PAGE - (x - p0) % PAGE;
  endfunction

  // Byte x lies in a data entry at or after the command's failing entry
  function automatic bit entry_bad(prp_cmd c, int unsigned x);
    int unsigned p0;
    p0 = PAGE - int'(c.prp1 % PAGE);
    return (c.bad_entry >= 0) && (x >= p0) && ((x - p0) / PAGE >= c.bad_entry);
  endfunction

  // ==========================================================================
  // Context writes
  // ==========================================================================

  task automatic send_ctx(prp_cmd c);
    @(negedge clk);
    ctx.tag   = c.tag;
    ctx.gen   = '0;
    ctx.func  = c.func;
    ctx.sgl   = 1'b0;
    ctx.prp1  = c.prp1;
    ctx.prp2  = c.prp2;
    ctx_valid = 1'b1;
    do @(posedge clk); while (!ctx_ready);
    @(negedge clk);
    ctx_valid = 1'b0;
  endtask

  // ==========================================================================
  // Requests and expected segments
  // ==========================================================================

  typedef struct {
    trk_xfer_t xfer;
    int        queued;
  } req_rec_t;

  typedef struct {
    int func;
    int queued;
    int accepted;
    int done;
  } chunk_rec_t;

  req_rec_t   req_q    [$];
  seg_t       expected [int][$];
  chunk_rec_t chunks   [int];
  int         chunks_open;
  int         func_open[NUM_FUNC];
  int         last_progress;
  int         segs_checked;
  int         segs_multi;
  int         segs_bucket;
  int         segs_closing;

  // Request of one chunk on the next handle, and its record
  function automatic void queue_request(tag_t tag, func_t func, xfer_dir_e dir,
                                        int unsigned offset, int unsigned len, int unsigned total);
    req_rec_t rec;
    rec.xfer             = '0;
    rec.xfer.xfer.tag    = tag;
    rec.xfer.xfer.dir    = dir;
    rec.xfer.xfer.handle = handle_t'(next_handle);
    rec.xfer.xfer.offset = XOFF_W'(offset);
    rec.xfer.xfer.len_dw = LEN_DW_W'(len / 4);
    rec.xfer.xfer.total  = XTOT_W'(total);
    rec.queued           = cycle;
    req_q.push_back(rec);
    chunks[next_handle] = '{func: int'(func), queued: cycle, accepted: -1, done: -1};
    chunks_open++;
    func_open[int'(func)]++;
  endfunction

  // Queue the next chunk of a command, of at most 512 bytes
  function automatic void request_next(prp_cmd c, int unsigned want = CHUNK);
    seg_t        s0;
    seg_t        s1;
    int unsigned len;
    int unsigned room;
    len = c.total - c.next_off;
    if (len > want) len = want;
    queue_request(c.tag, c.func, c.dir, c.next_off, len, c.total);

    room       = page_room(c, c.next_off);
    s0         = '0;
    s0.tag     = c.tag;
    s0.func    = c.func;
    s0.dir     = c.dir;
    s0.handle  = handle_t'(next_handle);
    s0.haddr   = addr_of(c, c.next_off);
    s0.len     = 10'((len > room) ? room : len);
    s0.buf_off = '0;
    s0.first   = 1'b1;
    s0.last    = (len <= room);
    s0.skip    = entry_bad(c, c.next_off) ? CHUNK_PRP_ERR : CHUNK_OK;
    expected[int'(c.tag)].push_back(s0);
    if (len > room) begin
      s1         = s0;
      s1.haddr   = addr_of(c, c.next_off + room);
      s1.len     = 10'(len - room);
      s1.buf_off = 9'(room);
      s1.first   = 1'b0;
      s1.last    = 1'b1;
      s1.skip    = entry_bad(c, c.next_off + room) ? CHUNK_PRP_ERR : CHUNK_OK;
      expected[int'(c.tag)].push_back(s1);
    end

    next_handle++;
    c.next_off += len;
  endfunction

  // Request driver, in queue order
  always @(negedge clk) begin
    if (req_q.size() != 0) begin
      xfer       <= req_q[0].xfer;
      xfer_valid <= 1'b1;
    end else begin
      xfer_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && xfer_valid && xfer_ready) begin
      chunks[int'(xfer.xfer.handle)].accepted = cycle;
      void'(req_q.pop_front());
      last_progress = cycle;
    end
  end

  // Segment check
  always @(posedge clk) begin
    if (rst_n && seg_valid && seg_ready) begin
      if (expected[int'(seg.tag)].size() == 0) begin
        fail($sformatf("segment of tag %0d with nothing expected", seg.tag));
      end else begin
        seg_t want;
        want = expected[int'(seg.tag)].pop_front();
        // A failed list entry moves no data, and its address may come from
        // any cached line of its tag
        if (loose_addr.exists(int'(seg.tag)) && want.skip == CHUNK_PRP_ERR && seg.skip == CHUNK_PRP_ERR) begin
          want.haddr = seg.haddr;
        end
        if (seg !== want) begin
          fail($sformatf("tag %0d: segment %p, expected %p", seg.tag, seg, want));
        end
        segs_checked++;
        if (!seg.first) segs_multi++;
        if (seg.bucket) segs_bucket++;
        if (seg.skip != CHUNK_OK && !seg.first) segs_closing++;
        if (seg.last && chunks.exists(int'(seg.handle))) begin
          chunks[int'(seg.handle)].done = cycle;
          chunks_open--;
          func_open[chunks[int'(seg.handle)].func]--;
        end
      end
      last_progress = cycle;
    end
  end

  int seg_ready_pct;

  always @(negedge clk) begin
    seg_ready <= chance(seg_ready_pct);
  end

  // ==========================================================================
  // Read credits and back-end places
  // ==========================================================================
  // The data mover returns a read segment's credit when the segment ends,
  // that is when its read slot is freed after the host's data has landed,
  // which is modelled as a random read latency. The bounds of the read
  // limit and of the 32 read slots are checked here from the segments seen.
  // Every back-end request frees its place once, after its last segment.

  int    credit_due [$];
  func_t credit_func[$];
  int    credit_lat_min;
  int    credit_lat_max;
  int    func_limit;
  int    reads_open [NUM_FUNC];
  int    reads_all;
  int    places_open[NUM_FUNC];
  int    lasts_open [NUM_FUNC];
  int    reads_peak;
  int    reads_all_peak;
  int    func_full_cycles;
  int    total_full_cycles;
  int    park_func_credit;
  int    park_total_credit;
  int    half_passes;
  int    expect_bounds;

  always @(posedge clk) begin
    if (rst_n && seg_valid && seg_ready) begin
      if (seg.dir == DIR_FROM_HOST && seg.skip == CHUNK_OK && !seg.bucket) begin
        credit_due.push_back(cycle + $urandom_range(credit_lat_max, credit_lat_min));
        credit_func.push_back(seg.func);
        reads_open[int'(seg.func)]++;
        reads_all++;
        if (reads_open[int'(seg.func)] > reads_peak) reads_peak = reads_open[int'(seg.func)];
        if (reads_all > reads_all_peak) reads_all_peak = reads_all;
        if (reads_open[int'(seg.func)] > func_limit) begin
          fail($sformatf("function %0d has %0d read segments without credit, limit %0d", seg.func,
                         reads_open[int'(seg.func)], func_limit));
        end
        if (reads_all > int'(READ_SLOTS)) begin
          fail($sformatf("%0d read segments without credit, %0d read slots", reads_all,
                         READ_SLOTS));
        end
      end
      if (seg.last && !seg.from_fw && seg.skip != CHUNK_STRAY) lasts_open[int'(seg.func)]++;
    end
    if (rst_n && xfer_valid && xfer_ready && !xfer.stray) places_open[int'(cmds[int'(xfer.xfer.tag)].func)]++;
    if (rst_n && room_free && !u_dut.room_free_stray_o) begin
      places_open[int'(room_free_func)]--;
      lasts_open[int'(room_free_func)]--;
      if (places_open[int'(room_free_func)] < 0 || lasts_open[int'(room_free_func)] < 0) begin
        fail($sformatf("place of function %0d freed without a request or before its last segment",
                       room_free_func));
      end
    end
  end

  always @(negedge clk) begin
    rd_credit      <= 1'b0;
    rd_credit_func <= '0;
    foreach (credit_due[i]) begin
      if (credit_due[i] <= cycle) begin
        rd_credit      <= 1'b1;
        rd_credit_func <= credit_func[i];
        reads_open[int'(credit_func[i])]--;
        reads_all--;
        credit_due.delete(i);
        credit_func.delete(i);
        break;
      end
    end
  end

  // The engine may not stop while it expects a credit or holds a room strobe
  always @(posedge clk) begin
    if (rst_n && idle && (credit_due.size() != 0 || rd_credit || room_free)) begin
      fail($sformatf("idle_o with %0d credits due, credit %0b, room strobe %0b", credit_due.size(),
                     rd_credit, room_free));
    end
  end

  // Chunks parked for a credit, by the bound they met, and cycles at each
  // bound, both counted from the segments seen
  always @(posedge clk) begin
    if (rst_n && u_dut.park_new && u_dut.park_kick) begin
      if (u_dut.park_kind == hn_prp_engine_pkg::KICK_CREDIT) park_func_credit++;
      if (u_dut.park_kind == hn_prp_engine_pkg::KICK_TOTAL) park_total_credit++;
    end
    if (rst_n && u_dut.s3_valid_q && u_dut.half_go) half_passes++;
    if (rst_n) begin
      foreach (reads_open[f]) if (reads_open[f] >= func_limit) func_full_cycles++;
      if (reads_all >= int'(READ_SLOTS)) total_full_cycles++;
    end
  end

  // ==========================================================================
  // Host read slave for list reads
  // ==========================================================================

  typedef struct {
    logic [M_ID_W-1:0] id;
    longint unsigned   addr;
    int                beats;
    int                beat;
    int                ready_at;
    int                func;
    bit                held;
  } read_t;

  read_t reads[$];
  bit    err_beats[longint unsigned];
  bit    held_func[NUM_FUNC];
  int    lat_min;
  int    lat_max;
  int    reads_total;
  int    held_reads;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
    end else begin
      if (ar_valid && ar_ready) begin
        read_t rd;
        if (ar.id[M_ID_W-1-:2] != MID_PRP) fail($sformatf("AR ID %h outside the PRP range", ar.id));
        if (ar.addr < list_lo || ar.addr >= list_hi || ar.addr[4:0] != 5'b0) begin
          fail($sformatf("list read at %h", ar.addr));
        end
        if (no_read_page.exists(ar.addr / PAGE)) begin
          fail($sformatf("list read at %h, in a page named only by a bad chain pointer", ar.addr));
        end
        // A descriptor line that crosses 4 KiB is read as two bursts on one ID
        foreach (reads[i]) begin
          if (reads[i].id == ar.id && !ar.id[M_ID_W-3]) begin
            fail($sformatf("second list read on ID %h", ar.id));
          end
        end
        if ((ar.addr % PAGE) + 32 * (int'(ar.len) + 1) > PAGE) begin
          fail($sformatf("list read at %h of %0d beats crosses 4 KiB", ar.addr, int'(ar.len) + 1));
        end
        rd.id       = ar.id;
        rd.addr     = ar.addr;
        rd.beats    = int'(ar.len) + 1;
        rd.beat     = 0;
        rd.ready_at = cycle + $urandom_range(lat_max, lat_min);
        rd.func     = int'(ar.user);
        rd.held     = held_func[int'(ar.user)];
        if (rd.held) held_reads++;
        reads.push_back(rd);
        reads_total++;
      end

      if (r_valid && r_ready) begin
        foreach (reads[i]) begin
          if (reads[i].id == r.id) begin
            reads[i].beat++;
            if (reads[i].beat == reads[i].beats) reads.delete(i);
            break;
          end
        end
      end

      // Next beat: the oldest read that is due and not held, after every
      // older read of its ID
      r_valid <= 1'b0;
      foreach (reads[i]) begin
        int unsigned beat;
        longint unsigned base;
        bit older;
        beat  = reads[i].beat;
        older = 1'b0;
        for (int k = 0; k < i; k++) if (reads[k].id == reads[i].id) older = 1'b1;
        if (!reads[i].held && reads[i].ready_at <= cycle && !older) begin
          base = reads[i].addr + 32 * beat;
          r.id   <= reads[i].id;
          r.resp <= err_beats.exists(base / 32) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          r.last <= (beat + 1 == reads[i].beats);
          for (int k = 0; k < 4; k++) begin
            r.data[64*k+:64] <= mem.exists((base + 8 * k) / 8) ? mem[(base+8*k)/8] : 64'h0;
          end
          r_valid <= 1'b1;
          break;
        end
      end
    end
  end

  task automatic release_held(int func);
    held_func[func] = 1'b0;
    foreach (reads[i]) begin
      if (reads[i].func == func) begin
        reads[i].held     = 1'b0;
        reads[i].ready_at = cycle + 20;
      end
    end
  endtask

  // ==========================================================================
  // Waits
  // ==========================================================================

  task automatic wait_accepted(int limit, string what);
    int start;
    start = cycle;
    while (req_q.size() != 0 && cycle - start < limit) @(posedge clk);
    if (req_q.size() != 0) fail($sformatf("%s: %0d requests not taken", what, req_q.size()));
  endtask

  function automatic int open_of(int func);
    return func_open[func];
  endfunction

  function automatic int open_except(int func);
    return chunks_open - func_open[func];
  endfunction

  // ==========================================================================
  // Held list read beside other functions
  // ==========================================================================
  // Function 1 has three list commands whose list reads the host holds. After
  // their first eight chunks (PRP1's page), twelve chunks of them wait: eight
  // of the first command, and two of each other one, one of which meets the
  // function's read bound. Functions 2 to 8 then move a command within two
  // pages each, and functions 2 to 5 a list command each, all while the reads
  // are held.

  // Replays of the held function's chunks while its reads are held
  int held_watch;
  int held_replays;

  always @(posedge clk) begin
    if (rst_n && held_watch >= 0 && u_dut.replay_take
        && int'(u_dut.u_park.func_q[u_dut.replay_slot]) == held_watch) begin
      held_replays++;
    end
  end

  task automatic phase_held(int func_held);
    prp_cmd  held[3];
    prp_cmd  other[$];
    int      hold_start;
    int      other_start;
    int      worst;
    int      open_held;
    int      waits[3] = '{16, 10, 10};

    held_func[func_held] = 1'b1;
    held[0] = make_cmd(10, func_held, 64 * 1024, 0, 0, DIR_FROM_HOST);
    held[1] = make_cmd(11, func_held, 32 * 1024, 0, 8, DIR_FROM_HOST);
    held[2] = make_cmd(12, func_held, 32 * 1024, 0, 3, DIR_TO_HOST);
    foreach (held[i]) send_ctx(held[i]);
    hold_start = cycle;
    foreach (held[i]) begin
      for (int n = 0; n < waits[i]; n++) request_next(held[i]);
    end
    wait_accepted(400, "held function");
    repeat (200) @(posedge clk);
    open_held = open_of(func_held);
    $display("tb_prp_engine: %0d chunks of function %0d wait, %0d list reads held", open_held,
             func_held, held_reads);
    if (open_held != int'(WAIT_LIMIT)) begin
      fail($sformatf("%0d chunks of the held function wait, the set-up needs %0d", open_held,
                     WAIT_LIMIT));
    end
    // Two commands read their first line, and the third waits at the bound
    if (held_reads != int'(FUNC_READS)) begin
      fail($sformatf("%0d list reads of the held function outstanding, the bound is %0d",
                     held_reads, FUNC_READS));
    end

    // Other functions
    held_replays = 0;
    held_watch   = func_held;
    for (int f = 2; f <= 8; f++) begin
      other.push_back(make_cmd(20 + 2 * f, f, 4096, 256, 0, DIR_TO_HOST));
      if (f <= 5) other.push_back(make_cmd(21 + 2 * f, f, 16 * 1024, 0, f % 4, DIR_FROM_HOST));
    end
    foreach (other[i]) send_ctx(other[i]);
    other_start = cycle;
    for (int round = 0; round < 32; round++) begin
      foreach (other[i]) if (other[i].next_off < other[i].total) request_next(other[i]);
    end
    while (open_except(func_held) != 0 && cycle - hold_start < int'(HOLD_CYCLES)) begin
      @(posedge clk);
    end
    if (open_except(func_held) != 0) begin
      fail($sformatf("%0d chunks of other functions not done while function %0d is held",
                     open_except(func_held), func_held));
    end
    worst = 0;
    foreach (chunks[h]) begin
      if (chunks[h].func != func_held && chunks[h].done >= 0 &&
          chunks[h].done - chunks[h].queued > worst) begin
        worst = chunks[h].done - chunks[h].queued;
      end
    end
    $display("tb_prp_engine: other functions done in %0d cycles, worst chunk %0d cycles",
             cycle - other_start, worst);
    if (open_of(func_held) != open_held) begin
      fail("a chunk of the held function finished while its list reads were held");
    end

    // Release, then finish the held commands
    while (cycle - hold_start < int'(HOLD_CYCLES)) @(posedge clk);
    held_watch = -1;
    $display("tb_prp_engine: %0d replays of function %0d during the hold", held_replays,
             func_held);
    if (held_replays != 0) fail("chunks of the held function replayed while its reads were held");
    release_held(func_held);
    for (int round = 0; round < 128; round++) begin
      foreach (held[i]) if (held[i].next_off < held[i].total) request_next(held[i]);
    end
    wait_accepted(20000, "after release");
    while (chunks_open != 0 && cycle - last_progress < 5000) @(posedge clk);
    if (chunks_open != 0) fail($sformatf("%0d chunks not done after release", chunks_open));
  endtask

  // ==========================================================================
  // Many list walks with one function held for a while
  // ==========================================================================
  // Thirty commands of ten functions walk their lists at once, with PRP1 and
  // list offsets and chunk lengths drawn at random, so lines run out and
  // functions meet their read bound. Function 1's reads are held for the
  // first 3,000 cycles, and at most twelve of its chunks are queued at once.

  int exhaust_cycles;
  int bound_cycles;
  int turn_cycles;

  always @(posedge clk) begin
    if (rst_n && u_dut.s3_valid_q && u_dut.line_exhaust) exhaust_cycles++;
    if (rst_n && u_dut.s3_valid_q && u_dut.line_bound) bound_cycles++;
    if (rst_n && u_dut.u_ctx.turn_q && u_dut.u_ctx.be_can && u_dut.replay_valid) turn_cycles++;
  end

  // With tight set, every list starts in the last slot of a line and PRP1 has
  // an offset, so many chunks need two lines at once.
  task automatic phase_stress(int func_held, bit tight);
    prp_cmd cmd[$];
    int     start;
    int     pick;
    bit     left;

    held_func[func_held] = 1'b1;
    for (int i = 0; i < 30; i++) begin
      int unsigned total;
      int unsigned off;
      int unsigned slot;
      total = 4 * $urandom_range(16 * 1024, 2 * 1024);
      off   = tight ? 256 : 4 * $urandom_range(1023);
      slot  = tight ? 8 * $urandom_range(7) + 7 : $urandom_range(60);
      cmd.push_back(make_cmd(40 + i, 1 + i % 10, total, off, slot, DIR_FROM_HOST));
    end
    foreach (cmd[i]) send_ctx(cmd[i]);
    start = cycle;
    left  = 1'b1;
    while (left) begin
      @(negedge clk);
      if (cycle - last_progress > 20000) begin
        fail("no progress while requests are queued");
        break;
      end
      if ((cycle - start) % 20000 == 0) begin
        $display("tb_prp_engine: cycle %0d, %0d chunks open, %0d requests queued", cycle,
                 chunks_open, req_q.size());
      end
      if (held_func[func_held] && cycle - start >= 3000) release_held(func_held);
      if (req_q.size() > 8) continue;
      pick = $urandom_range(cmd.size() - 1);
      if (cmd[pick].next_off >= cmd[pick].total) continue;
      if (int'(cmd[pick].func) == func_held && open_of(func_held) >= int'(WAIT_LIMIT)) continue;
      request_next(cmd[pick], 4 * $urandom_range(128, 1));
      left = 1'b0;
      foreach (cmd[i]) if (cmd[i].next_off < cmd[i].total) left = 1'b1;
    end
    wait_accepted(20000, "stress");
    while (chunks_open != 0 && cycle - last_progress < 20000) @(posedge clk);
    if (chunks_open != 0) fail($sformatf("%0d chunks not done", chunks_open));
    $display("tb_prp_engine: stress in %0d cycles, %0d cycles at line exhaustion, %0d at the read bound, %0d request turns over a replay",
             cycle - start, exhaust_cycles, bound_cycles, turn_cycles);
  endtask

  // ==========================================================================
  // Lists whose pointer sits in the last slot of a page
  // ==========================================================================
  // A list pointer on slot 511 of a page, with more than one entry left,
  // names a list page that holds only the chain pointer. Commands 50 to 52
  // start their lists there, and commands 55 and 58 chain from a later slot
  // to the start of a page. Commands 53 and 54 chain onto slot 511 of a
  // fresh page, a page offset that fails every entry after the chain. With
  // split set, PRP1 has an offset of 256 bytes and chunks have random
  // lengths, so chunks cross from one list line into the line after a chain.

  int link_passes;
  int chain_crossings;

  always @(posedge clk) begin
    if (rst_n && u_dut.link_go) link_passes++;
    if (rst_n && u_dut.out_push && !u_dut.s3_sgl && u_dut.s3_q.use1_n && u_dut.s3_q.chain_c) begin
      chain_crossings++;
    end
  end

  // Lists whose chain pointer names its own slot 511. With good at 0 the
  // list pointer is that slot. Otherwise the list holds good entries up to
  // slot 510 and chains to such a slot of another page. The entries before
  // the chain move their data, and every later one fails with PRP Offset
  // Invalid, because the chain pointer has an offset.
  int looped_good[int];

  function automatic prp_cmd looped_cmd(int tag, int func, int unsigned prp1_off, int good);
    prp_cmd          c;
    longint unsigned at;
    longint unsigned loop;
    c    = make_cmd(tag, func, 16 * 1024, prp1_off, 0, DIR_FROM_HOST);
    loop = alloc_page() + PAGE - 8;
    mem[loop/8] = loop;
    if (good == 0) begin
      c.prp2 = loop;
    end else begin
      at = alloc_page() + PAGE - 8 * (good + 1);
      for (int e = 0; e < good; e++) mem[at/8+e] = c.entry[e];
      mem[at/8+good] = loop;
      c.prp2 = at;
      no_read_page[loop/PAGE] = 1'b1;
    end
    list_hi = c.prp2 - c.prp2 % PAGE + PAGE;
    looped_good[tag] = good;
    loose_addr[tag]  = 1'b1;
    return c;
  endfunction

  // Expected segments of a chunk of the looped command: page 0 as usual, a
  // failed list entry as a segment at its page offset with no page
  function automatic void request_looped(prp_cmd c);
    int unsigned p0;
    int unsigned len;
    seg_t        s;
    p0  = PAGE - int'(c.prp1 % PAGE);
    len = c.total - c.next_off;
    if (len > CHUNK) len = CHUNK;
    if (c.next_off + len <= p0 + PAGE * looped_good[int'(c.tag)]) begin
      request_next(c);
      return;
    end
    queue_request(c.tag, c.func, c.dir, c.next_off, len, c.total);
    s         = '0;
    s.tag     = c.tag;
    s.func    = c.func;
    s.dir     = c.dir;
    s.handle  = handle_t'(next_handle);
    s.first   = 1'b1;
    s.skip    = CHUNK_PRP_ERR;
    if (c.next_off < p0 + PAGE * looped_good[int'(c.tag)]) begin
      s.haddr = addr_of(c, c.next_off);
      s.len   = 10'(page_room(c, c.next_off));
      s.skip  = CHUNK_OK;
      expected[int'(c.tag)].push_back(s);
      s.skip    = CHUNK_PRP_ERR;
      s.haddr   = '0;
      s.buf_off = 9'(s.len);
      s.len     = 10'(len) - s.len;
      s.first   = 1'b0;
    end else if ((c.next_off - p0) % PAGE + len > PAGE) begin
      s.haddr = (c.next_off - p0) % PAGE;
      s.len   = 10'(PAGE - (c.next_off - p0) % PAGE);
      expected[int'(c.tag)].push_back(s);
      s.haddr   = '0;
      s.buf_off = 9'(s.len);
      s.len     = 10'(len) - s.len;
      s.first   = 1'b0;
    end else begin
      s.haddr = (c.next_off - p0) % PAGE;
      s.len   = 10'(len);
    end
    s.last = 1'b1;
    expected[int'(c.tag)].push_back(s);
    next_handle++;
    c.next_off += len;
  endfunction

  task automatic phase_list_chain(bit split);
    prp_cmd      looped[2];
    prp_cmd      cmd[$];
    int unsigned off;
    int          start;
    bit          left;

    off = split ? 256 : 0;
    cmd.push_back(make_chain_cmd(50, 1, 12 * 1024, off, PAGE - 8, '{0}, DIR_FROM_HOST));
    cmd.push_back(make_chain_cmd(51, 2, 12 * 1024, off, PAGE - 8, '{0}, DIR_TO_HOST));
    cmd.push_back(make_chain_cmd(52, 3, 64 * 1024, off, PAGE - 8, '{0}, DIR_FROM_HOST));
    cmd.push_back(make_chain_cmd(53, 4, 64 * 1024, off, PAGE - 64, '{PAGE - 8, 0}, DIR_TO_HOST));
    cmd.push_back(make_chain_cmd(54, 5, 48 * 1024, off, PAGE - 16, '{PAGE - 8, PAGE - 8, 64},
                                 DIR_FROM_HOST));
    cmd.push_back(make_chain_cmd(55, 6, 12 * 1024, off, PAGE - 16, '{0}, DIR_FROM_HOST));
    cmd.push_back(make_chain_cmd(58, 9, 64 * 1024, off, PAGE - 64, '{0}, DIR_TO_HOST));
    foreach (cmd[i]) send_ctx(cmd[i]);
    looped[0] = looped_cmd(56, 7, off, 0);
    looped[1] = looped_cmd(57, 8, off, 1);
    foreach (looped[i]) send_ctx(looped[i]);
    start = cycle;
    left  = 1'b1;
    while (left) begin
      @(negedge clk);
      if (cycle - last_progress > 20000) begin
        fail("no progress while chained list requests are queued");
        break;
      end
      if (req_q.size() > 8) continue;
      foreach (cmd[i]) begin
        if (cmd[i].next_off < cmd[i].total) begin
          request_next(cmd[i], split ? 4 * $urandom_range(128, 1) : CHUNK);
        end
      end
      left = 1'b0;
      foreach (looped[i]) begin
        if (looped[i].next_off < looped[i].total) request_looped(looped[i]);
        if (looped[i].next_off < looped[i].total) left = 1'b1;
      end
      foreach (cmd[i]) if (cmd[i].next_off < cmd[i].total) left = 1'b1;
    end
    wait_accepted(20000, "chained lists");
    while (chunks_open != 0 && cycle - last_progress < 20000) @(posedge clk);
    if (chunks_open != 0) fail($sformatf("%0d chunks not done", chunks_open));
    $display("tb_prp_engine: chained lists in %0d cycles, %0d list reads, %0d link lines passed, %0d chunks across a chain",
             cycle - start, reads_total, link_passes, chain_crossings);
    // Commands 50 to 52 and the first looped one each pass one link line
    if (link_passes != 4) fail($sformatf("%0d link lines passed, 4 in the lists", link_passes));
    if (split && chain_crossings == 0) fail("no chunk crossed from a list line into the next page");
  endtask

  // ==========================================================================
  // Chain pointers with a page offset
  // ==========================================================================
  // The list starts on slot 511, 510 or 508 of page L, so its last slot
  // chains after zero, one or three data entries. The chain pointer names
  // page M plus a nonzero offset, while M holds the remaining entries from
  // its slot 0. Every segment from the first entry after the chain on fails
  // with PRP Offset Invalid, the segments before it move their data, and
  // page M is never read.

  function automatic prp_cmd offset_chain_cmd(int tag, int func, int unsigned pages,
                                              int unsigned first_off, int unsigned hop,
                                              xfer_dir_e dir);
    prp_cmd          c;
    longint unsigned at;
    longint unsigned page_m;
    int unsigned     good;
    c      = make_cmd(tag, func, pages * PAGE, 0, 0, dir);
    at     = alloc_page() + first_off;
    page_m = alloc_page();
    good   = (PAGE - 8 - first_off) / 8;
    for (int unsigned e = 0; e < good; e++) mem[at/8+e] = c.entry[e];
    mem[at/8+good] = page_m + hop;
    for (int unsigned e = good; e < c.entry.size(); e++) mem[page_m/8+(e-good)] = c.entry[e];
    c.prp2                    = at;
    c.bad_entry               = int'(good);
    list_hi                   = page_m + PAGE;
    no_read_page[page_m/PAGE] = 1'b1;
    loose_addr[tag]           = 1'b1;
    return c;
  endfunction

  task automatic phase_chain_offset(bit split);
    int unsigned firsts[3] = '{PAGE - 8, PAGE - 16, PAGE - 32};
    int unsigned hops[6]   = '{'h8, 'h100, 'h4, 'hffc, 'h800, 'hff8};
    prp_cmd      cmd[$];
    int          start;
    bit          left;

    foreach (firsts[i]) begin
      foreach (hops[k]) begin
        int unsigned n;
        int unsigned fewest;
        n      = 6 * i + k;
        // The list page chains only with at least two entries past its data
        fewest = (PAGE - 8 - firsts[i]) / 8 + 3;
        cmd.push_back(offset_chain_cmd(60 + n, 1 + n % 10, $urandom_range(7, fewest), firsts[i],
                                       hops[k], (n % 2 == 0) ? DIR_FROM_HOST : DIR_TO_HOST));
      end
    end
    foreach (cmd[i]) send_ctx(cmd[i]);
    start = cycle;
    left  = 1'b1;
    while (left) begin
      @(negedge clk);
      if (cycle - last_progress > 20000) begin
        fail("no progress while chain offset requests are queued");
        break;
      end
      if (req_q.size() > 8) continue;
      left = 1'b0;
      foreach (cmd[i]) begin
        if (cmd[i].next_off < cmd[i].total) begin
          request_next(cmd[i], split ? 4 * $urandom_range(128, 1) : CHUNK);
        end
        if (cmd[i].next_off < cmd[i].total) left = 1'b1;
      end
    end
    wait_accepted(20000, "chain offsets");
    while (chunks_open != 0 && cycle - last_progress < 20000) @(posedge clk);
    if (chunks_open != 0) fail($sformatf("%0d chunks not done", chunks_open));
    $display("tb_prp_engine: %0d lists with a chain offset in %0d cycles, %0d list reads",
             cmd.size(), cycle - start, reads_total);
  endtask

  // ==========================================================================
  // SGL commands and the walk model
  // ==========================================================================
  // The expected segments come from a walk of the descriptor list in the
  // testbench, written from the rules of the interface: a chunk takes its
  // bytes from the current descriptor and then from the descriptors that
  // follow, each part in one data block and one 4 KiB page is one segment,
  // a bit bucket part is a bucket segment toward the host and no bytes from
  // the host, and the first fault closes the chunk and fails every later one.

  localparam logic [7:0] D_DATA = 8'h00;
  localparam logic [7:0] D_BUCKET = 8'h10;
  localparam logic [7:0] D_SEG = 8'h20;
  localparam logic [7:0] D_LAST = 8'h30;

  typedef struct {
    logic [7:0]      ident;
    longint unsigned addr;
    longint unsigned len;
    longint unsigned at;
    bit              last_in_seg;
    bit              in_last_seg;
    bit              fenced;
  } desc_t;

  class sgl_cmd;
    tag_t            tag;
    func_t           func;
    xfer_dir_e       dir;
    int unsigned     total;
    int unsigned     next_off;
    desc_t           sgl1;
    desc_t           flat[$];
    int              pos;
    longint unsigned cur_addr;
    longint unsigned cur_len;
    bit              bucket;
    chunk_status_e   err;
  endclass

  sgl_cmd scmds[int];
  int     sgl_exhaust_cycles;

  function automatic void put_desc(longint unsigned at, logic [7:0] ident, longint unsigned addr,
                                   longint unsigned len);
    mem[at/8]   = addr;
    mem[at/8+1] = {ident, 24'h0, len[31:0]};
  endfunction

  function automatic desc_t mk(logic [7:0] ident, longint unsigned addr, longint unsigned len);
    desc_t d;
    d.ident       = ident;
    d.addr        = addr;
    d.len         = len;
    d.at          = 0;
    d.last_in_seg = 1'b0;
    d.in_last_seg = 1'b0;
    d.fenced      = 1'b0;
    return d;
  endfunction

  // Two fresh pages for a segment, so that it may cross 4 KiB
  function automatic longint unsigned seg_area();
    longint unsigned a;
    a = alloc_page();
    void'(alloc_page());
    if (list_lo == 0) list_lo = a;
    list_hi = a + 2 * PAGE;
    return a;
  endfunction

  // Writes a segment at address at and appends it to the walk. The pointer
  // that names it was taken already, as SGL1 or as the last descriptor of
  // the previous segment.
  function automatic void put_segment(sgl_cmd c, longint unsigned at, desc_t d[$], bit last_seg);
    foreach (d[i]) begin
      d[i].at          = at + 16 * i;
      d[i].last_in_seg = (i == d.size() - 1);
      d[i].in_last_seg = last_seg;
      put_desc(d[i].at, d[i].ident, d[i].addr, d[i].len);
      c.flat.push_back(d[i]);
    end
  endfunction

  function automatic sgl_cmd new_sgl(int tag, int func, int unsigned total, xfer_dir_e dir);
    sgl_cmd c;
    c          = new();
    c.tag      = tag_t'(tag);
    c.func     = func_t'(func);
    c.dir      = dir;
    c.total    = total;
    c.next_off = 0;
    c.pos      = 0;
    c.cur_len  = 0;
    c.bucket   = 1'b0;
    c.err      = CHUNK_OK;
    scmds[tag] = c;
    // The slave's range check of list reads
    cmds[tag]  = new();
    cmds[tag].func = func_t'(func);
    return c;
  endfunction

  // SGL1 is taken into the walk when the context is written, and checked
  // when the first chunk needs its bytes
  function automatic void set_sgl1(sgl_cmd c, desc_t d);
    c.sgl1 = d;
    if (d.ident[3:0] != 4'h0 || d.ident[7:4] > 4'h3) begin
      c.err = CHUNK_SGL_TYPE;
    end else if (d.ident == D_DATA) begin
      if (d.addr % 4 != 0 || d.len % 4 != 0) c.err = CHUNK_SGL_GRAN;
      c.cur_addr = d.addr;
      c.cur_len  = d.len;
    end else if (d.ident == D_BUCKET) begin
      if (d.len % 4 != 0) c.err = CHUNK_SGL_GRAN;
      c.bucket  = 1'b1;
      c.cur_len = (c.dir == DIR_TO_HOST) ? d.len : 0;
    end else begin
      if (d.addr % 8 != 0 || d.len == 0 || d.len % 16 != 0) c.err = CHUNK_SGL_SEG;
    end
  endfunction

  function automatic bit desc_bad_read(desc_t d);
    return err_beats.exists(d.at / 32) || err_beats.exists((d.at + 8) / 32);
  endfunction

  // Status of taking descriptor d into the walk, with the chunk's count
  function automatic chunk_status_e take_check(sgl_cmd c, desc_t d, int count);
    if (count >= 256) return CHUNK_SGL_NUM;
    if (d.fenced) return CHUNK_FENCED;
    if (desc_bad_read(d)) return CHUNK_DATA_ERR;
    if (d.ident[3:0] != 4'h0 || d.ident[7:4] > 4'h3) return CHUNK_SGL_TYPE;
    if (d.ident == D_DATA && (d.addr % 4 != 0 || d.len % 4 != 0)) return CHUNK_SGL_GRAN;
    if (d.ident == D_BUCKET && d.len % 4 != 0) return CHUNK_SGL_GRAN;
    if (d.ident == D_SEG || d.ident == D_LAST) begin
      if (!d.last_in_seg || d.in_last_seg || d.addr % 8 != 0 || d.len == 0 || d.len % 16 != 0) begin
        return CHUNK_SGL_SEG;
      end
    end
    return CHUNK_OK;
  endfunction

  function automatic seg_t sgl_seg(sgl_cmd c, int unsigned handle, longint unsigned haddr,
                                   int unsigned len, int unsigned buf_off, bit last, bit bucket,
                                   chunk_status_e skip);
    seg_t s;
    s         = '0;
    s.tag     = c.tag;
    s.func    = c.func;
    s.dir     = c.dir;
    s.handle  = handle_t'(handle);
    s.haddr   = haddr;
    s.len     = 10'(len);
    s.buf_off = 9'(buf_off);
    s.first   = (buf_off == 0);
    s.last    = last;
    s.bucket  = bucket;
    s.skip    = skip;
    return s;
  endfunction

  // Expected segments of the next chunk of c
  function automatic void model_chunk(sgl_cmd c, int unsigned handle, int unsigned len);
    int unsigned     progress;
    int unsigned     n;
    int              count;
    chunk_status_e   status;
    progress = 0;
    count    = 0;
    status   = c.err;
    if (status != CHUNK_OK) begin
      expected[int'(c.tag)].push_back(sgl_seg(c, handle, 0, len, 0, 1'b1, 1'b0, status));
      return;
    end
    while (progress < len) begin
      if (c.cur_len == 0) begin
        desc_t d;
        if (c.pos >= c.flat.size()) begin
          status = CHUNK_SGL_LEN;
          break;
        end
        d      = c.flat[c.pos];
        status = take_check(c, d, count);
        if (status != CHUNK_OK) break;
        count++;
        c.pos++;
        if (d.ident == D_DATA) begin
          c.cur_addr = d.addr;
          c.cur_len  = d.len;
          c.bucket   = 1'b0;
        end else if (d.ident == D_BUCKET) begin
          c.cur_len = (c.dir == DIR_TO_HOST) ? d.len : 0;
          c.bucket  = 1'b1;
        end
        continue;
      end
      n = len - progress;
      if (c.cur_len < n) n = int'(c.cur_len);
      if (!c.bucket && PAGE - (c.cur_addr % PAGE) < n) n = PAGE - int'(c.cur_addr % PAGE);
      expected[int'(c.tag)].push_back(sgl_seg(c, handle, c.bucket ? 0 : c.cur_addr, n, progress,
                                              progress + n == len, c.bucket, CHUNK_OK));
      c.cur_addr += n;
      c.cur_len  -= n;
      progress   += n;
    end
    if (status != CHUNK_OK) begin
      expected[int'(c.tag)].push_back(sgl_seg(c, handle, 0, len - progress, progress, 1'b1, 1'b0,
                                              status));
      c.err = status;
    end
  endfunction

  task automatic send_sgl_ctx(sgl_cmd c);
    @(negedge clk);
    ctx.tag   = c.tag;
    ctx.gen   = '0;
    ctx.func  = c.func;
    ctx.sgl   = 1'b1;
    ctx.prp1  = c.sgl1.addr;
    ctx.prp2  = {c.sgl1.ident, 24'h0, c.sgl1.len[31:0]};
    ctx_valid = 1'b1;
    do @(posedge clk); while (!ctx_ready);
    @(negedge clk);
    ctx_valid = 1'b0;
  endtask

  function automatic void request_sgl(sgl_cmd c, int unsigned want = CHUNK);
    int unsigned len;
    len = c.total - c.next_off;
    if (len > want) len = want;
    queue_request(c.tag, c.func, c.dir, c.next_off, len, c.total);
    model_chunk(c, next_handle, len);
    next_handle++;
    c.next_off += len;
  endfunction

  // ==========================================================================
  // Random SGLs
  // ==========================================================================
  // Data blocks of 0 to 5,000 bytes, some a few bytes long and some ending
  // near a 4 KiB boundary, bit buckets, and segments of one to six
  // descriptors at any qword address, some across 4 KiB. The list describes
  // four descriptors more than the transfer needs.

  longint unsigned data_next;

  function automatic longint unsigned data_addr(int unsigned len);
    longint unsigned a;
    int              pick;
    pick = $urandom_range(3);
    if (pick == 0) a = (data_next / PAGE + 1) * PAGE - 256;
    else if (pick == 1) a = data_next + 4 * $urandom_range(1023);
    else a = (data_next / PAGE + 1) * PAGE - 4 * $urandom_range(16, 1);
    data_next = a + len + 4 * $urandom_range(64);
    return a;
  endfunction

  function automatic desc_t random_piece(xfer_dir_e dir);
    int unsigned len;
    int          pick;
    pick = $urandom_range(15);
    if (pick == 0) len = 0;
    else if (pick <= 3) len = 4 * $urandom_range(16, 1);
    else if (pick <= 11) len = 4 * $urandom_range(1250, 17);
    else len = 4 * $urandom_range(256, 64);
    if ($urandom_range(7) == 0) return mk(D_BUCKET, 0, len);
    return mk(D_DATA, data_addr(len), len);
  endfunction

  // Bytes a piece gives the transfer
  function automatic int unsigned piece_bytes(desc_t d, xfer_dir_e dir);
    if (d.ident == D_BUCKET && dir == DIR_FROM_HOST) return 0;
    return int'(d.len);
  endfunction

  function automatic longint unsigned seg_addr(int unsigned count, int mode);
    longint unsigned a;
    a = seg_area();
    if (mode >= 0) return a + ((mode < 8) ? (PAGE - 64) : 512) + 8 * (mode % 8);
    return a + 8 * $urandom_range(1000);
  endfunction

  // SGL for a transfer of total bytes. With offset_mode at 0 or more, every
  // segment starts at qword offset offset_mode mod 8 of a 64-byte line, near
  // the end of its page so that its lines cross 4 KiB.
  function automatic sgl_cmd make_sgl(int tag, int func, int unsigned total, xfer_dir_e dir,
                                      int offset_mode = -1);
    sgl_cmd          c;
    desc_t           pieces[$];
    int unsigned     have;
    int              extra;
    int              k;
    c     = new_sgl(tag, func, total, dir);
    have  = 0;
    extra = 4;
    while (have < total || extra > 0) begin
      desc_t d;
      d = random_piece(dir);
      pieces.push_back(d);
      if (have >= total) extra--;
      have += piece_bytes(d, dir);
    end

    // One data block alone, now and then
    if (offset_mode < 0 && $urandom_range(7) == 0 && dir == DIR_TO_HOST) begin
      int unsigned len;
      len = 4 * $urandom_range(total / 4 + 64, total / 4);
      set_sgl1(c, mk(D_DATA, data_addr(len), len));
      return c;
    end

    // Segments, each ending with a pointer to the next while pieces remain
    k = 0;
    begin
      longint unsigned at;
      int unsigned     n;
      bit              last;
      n    = $urandom_range(6, 1);
      if (n > pieces.size()) n = pieces.size();
      last = (n == pieces.size()) && $urandom_range(1);
      at   = seg_addr(n, offset_mode);
      set_sgl1(c, mk(last ? D_LAST : D_SEG, at, 16 * n));
      while (1) begin
        desc_t           d[$];
        int unsigned     rest;
        int unsigned     n_next;
        longint unsigned at_next;
        bit              last_next;
        rest = pieces.size() - k;
        if (n >= rest || last) begin
          for (int i = 0; i < int'(n) && k < pieces.size(); i++) d.push_back(pieces[k++]);
          put_segment(c, at, d, last);
          break;
        end
        for (int i = 0; i < int'(n) - 1; i++) d.push_back(pieces[k++]);
        n_next    = $urandom_range(6, 1);
        if (n_next > pieces.size() - k) n_next = pieces.size() - k;
        last_next = (n_next == pieces.size() - k) && $urandom_range(1);
        at_next   = seg_addr(n_next, offset_mode);
        d.push_back(mk(last_next ? D_LAST : D_SEG, at_next, 16 * n_next));
        put_segment(c, at, d, last);
        at   = at_next;
        n    = n_next;
        last = last_next;
      end
    end
    return c;
  endfunction

  // Commands of several functions walk at once with chunks of random size,
  // several chunks of one tag back to back. With hold_func at 0 or more,
  // that function's list reads are held for the first 3,000 cycles.
  task automatic phase_sgl_random(int ncmd, int hold_func, int offset_mode, bit burst = 1'b0);
    sgl_cmd c[$];
    int     start;
    bit     left;
    if (hold_func >= 0) held_func[hold_func] = 1'b1;
    for (int i = 0; i < ncmd; i++) begin
      int unsigned total;
      total = 4 * $urandom_range(4096, 16);
      c.push_back(make_sgl(80 + i, 1 + i % 9, total, (i % 3 == 0) ? DIR_FROM_HOST : DIR_TO_HOST,
                           (offset_mode >= 0) ? (offset_mode + i) % 16 : -1));
    end
    foreach (c[i]) send_sgl_ctx(c[i]);
    start = cycle;
    left  = 1'b1;

    // Every command asks for its first line at once, so that lines run out
    // when there are more commands than lines
    if (burst) begin
      foreach (c[i]) if (hold_func < 0 || int'(c[i].func) != hold_func) request_sgl(c[i]);
    end
    while (left) begin
      int pick;
      @(negedge clk);
      if (cycle - last_progress > 20000) begin
        fail("no progress while SGL requests are queued");
        break;
      end
      if (hold_func >= 0 && held_func[hold_func] && cycle - start >= 3000) release_held(hold_func);
      if (req_q.size() > 8) continue;
      pick = $urandom_range(c.size() - 1);
      if (c[pick].next_off >= c[pick].total) continue;
      if (hold_func >= 0 && int'(c[pick].func) == hold_func && open_of(hold_func) >= 8) continue;
      repeat ($urandom_range(3, 1)) begin
        if (c[pick].next_off < c[pick].total) request_sgl(c[pick], 4 * $urandom_range(128, 1));
      end
      left = 1'b0;
      foreach (c[i]) if (c[i].next_off < c[i].total) left = 1'b1;
    end
    wait_accepted(20000, "SGL random");
    while (chunks_open != 0 && cycle - last_progress < 20000) @(posedge clk);
    if (chunks_open != 0) fail($sformatf("%0d SGL chunks not done", chunks_open));
    $display("tb_prp_engine: %0d SGL commands in %0d cycles, %0d list reads, %0d cycles at line exhaustion",
             ncmd, cycle - start, reads_total, sgl_exhaust_cycles);
  endtask

  always @(posedge clk) begin
    if (rst_n && u_dut.u_walk.dalloc_req && u_dut.u_walk.dalloc_demand && !u_dut.u_walk.dalloc_fire
        && !u_dut.u_walk.dbound) begin
      sgl_exhaust_cycles++;
    end
  end

  // ==========================================================================
  // Descriptor line exhaustion under steady SGL traffic
  // ==========================================================================
  // Seven functions keep every descriptor line busy with back-to-back chunks
  // of two commands each, of 32-byte data blocks, so each chunk reads four
  // lines and each function keeps two line reads outstanding. One chunk of an eighth function then
  // meets descriptor line exhaustion. It must get its line within its first
  // park and the parks again of the exhaustion order's bound, and end within
  // WAIT_CYCLES.

  localparam int unsigned DESC_TRIES = hn_prp_engine_pkg::EXH_TRIES + 1;
  localparam int unsigned WAIT_CYCLES = 20000;

  // One last segment of data blocks of block bytes each
  function automatic sgl_cmd block_sgl(int tag, int func, int unsigned total, int unsigned block,
                                       xfer_dir_e dir);
    sgl_cmd          c;
    desc_t           d[$];
    longint unsigned at;
    int unsigned     n;
    int unsigned     pages;
    c     = new_sgl(tag, func, total, dir);
    n     = total / block;
    pages = (16 * n + PAGE - 1) / PAGE;
    at    = alloc_page();
    for (int unsigned i = 1; i < pages; i++) void'(alloc_page());
    if (list_lo == 0) list_lo = at;
    list_hi = at + pages * PAGE;
    for (int unsigned i = 0; i < n; i++) d.push_back(mk(D_DATA, data_addr(block), block));
    set_sgl1(c, mk(D_LAST, at, 16 * n));
    put_segment(c, at, d, 1'b1);
    return c;
  endfunction

  // Most parks again at exhaustion of a first waiter, for either kind of line
  int tries_peak;

  always @(posedge clk) begin
    if (rst_n && int'(u_dut.u_park.u_prp_order.tries_q) > tries_peak) begin
      tries_peak = int'(u_dut.u_park.u_prp_order.tries_q);
    end
    if (rst_n && int'(u_dut.u_park.u_desc_order.tries_q) > tries_peak) begin
      tries_peak = int'(u_dut.u_park.u_desc_order.tries_q);
    end
  end

  int wait_watch;
  int wait_tries;
  int wait_lines;
  int wait_first;

  always @(posedge clk) begin
    if (rst_n && wait_watch >= 0 && u_dut.s3_valid_q && u_dut.s3_q.req.xfer.tag == tag_t'(wait_watch)) begin
      if (u_dut.go_park && u_dut.park_kick && u_dut.park_kind == hn_prp_engine_pkg::KICK_DEXH) begin
        if (wait_lines == 0) wait_tries++;
      end
      if (u_dut.u_walk.dalloc_fire && u_dut.u_walk.dalloc_demand) begin
        if (wait_lines == 0) wait_first = cycle;
        wait_lines++;
      end
    end
  end

  task automatic phase_desc_wait();
    sgl_cmd busy[$];
    sgl_cmd late;
    int     handle;
    int     start;
    int     worst;

    for (int f = 1; f <= 7; f++) begin
      busy.push_back(block_sgl(130 + f, f, 64 * 1024, 32, DIR_TO_HOST));
      busy.push_back(block_sgl(150 + f, f, 64 * 1024, 32, DIR_TO_HOST));
    end
    late = block_sgl(140, 8, 512, 32, DIR_TO_HOST);
    foreach (busy[i]) send_sgl_ctx(busy[i]);
    send_sgl_ctx(late);

    // Steady state first, then the late chunk, with the traffic going on
    start      = cycle;
    handle     = -1;
    wait_watch = -1;
    while (cycle - start < 3000 + int'(WAIT_CYCLES)) begin
      @(negedge clk);
      if (cycle - start >= 3000 && handle < 0) begin
        handle     = next_handle;
        wait_watch = int'(late.tag);
        request_sgl(late);
      end
      if (handle >= 0 && chunks[handle].done >= 0) break;
      if (req_q.size() > 4) continue;
      foreach (busy[i]) begin
        if (func_open[int'(busy[i].func)] < 4 && busy[i].next_off < busy[i].total) begin
          request_sgl(busy[i]);
        end
      end
    end
    wait_watch = -1;
    if (handle < 0) begin
      fail("late chunk never requested");
    end else begin
      $display("tb_prp_engine: late chunk: %0d tries at descriptor line exhaustion before its first line, first line %0d cycles after its request, done %0d cycles after it, %0d lines",
               wait_tries, (wait_lines != 0) ? wait_first - chunks[handle].queued : -1,
               (chunks[handle].done >= 0) ? chunks[handle].done - chunks[handle].queued : -1,
               wait_lines);
      if (wait_lines == 0) fail($sformatf("late chunk got no descriptor line in %0d cycles", WAIT_CYCLES));
      if (wait_tries > int'(DESC_TRIES)) begin
        fail($sformatf("late chunk tried %0d times at descriptor line exhaustion, bound %0d",
                       wait_tries, DESC_TRIES));
      end
      if (chunks[handle].done < 0) fail($sformatf("late chunk not done in %0d cycles", WAIT_CYCLES));
    end
    worst = 0;
    foreach (chunks[h]) if (chunks[h].done >= 0 && chunks[h].done - chunks[h].queued > worst) worst = chunks[h].done - chunks[h].queued;
    $display("tb_prp_engine: %0d chunks of the busy functions, worst chunk %0d cycles, %0d cycles at descriptor line exhaustion",
             next_handle - 2, worst, sgl_exhaust_cycles);
    if (sgl_exhaust_cycles == 0) fail("the busy functions never met descriptor line exhaustion");
    wait_accepted(20000, "descriptor wait");
    while (chunks_open != 0 && cycle - last_progress < 20000) @(posedge clk);
    if (chunks_open != 0) fail($sformatf("%0d chunks not done", chunks_open));
    // Read-aheads of chunks never requested still land
    while (reads.size() != 0 && cycle - last_progress < 4000) @(posedge clk);
  endtask

  // ==========================================================================
  // SGL faults
  // ==========================================================================
  // One command per fault of the interface, each checked with segments
  // already sent by the failing chunk where the fault allows it, and a later
  // chunk that fails with the same status.

  task automatic run_cmds(sgl_cmd c[$], int unsigned chunk);
    foreach (c[i]) send_sgl_ctx(c[i]);
    foreach (c[i]) begin
      while (c[i].next_off < c[i].total) request_sgl(c[i], chunk);
    end
    // A looped list takes one line read for each of its 256 descriptors
    wait_accepted(200000, "SGL faults");
    while (chunks_open != 0 && cycle - last_progress < 200000) @(posedge clk);
    if (chunks_open != 0) begin
      foreach (chunks[h]) if (chunks[h].done < 0) $display("open chunk %0d of function %0d", h, chunks[h].func);
      fail($sformatf("%0d SGL chunks not done", chunks_open));
    end
  endtask

  function automatic sgl_cmd one_segment(int tag, int func, int unsigned total, xfer_dir_e dir,
                                         desc_t d[$], bit last = 1'b1);
    sgl_cmd          c;
    longint unsigned at;
    c  = new_sgl(tag, func, total, dir);
    at = seg_area();
    set_sgl1(c, mk(last ? D_LAST : D_SEG, at, 16 * d.size()));
    put_segment(c, at, d, last);
    return c;
  endfunction

  task automatic phase_sgl_faults();
    sgl_cmd          c[$];
    desc_t           d[$];
    sgl_cmd          x;
    longint unsigned at;

    // Type: SGL1 keyed, and a transport descriptor after two blocks
    x = new_sgl(100, 2, 2048, DIR_TO_HOST);
    set_sgl1(x, mk(8'h40, 0, 2048));
    c.push_back(x);
    d = '{mk(D_DATA, data_addr(600), 600), mk(D_DATA, data_addr(200), 200), mk(8'h50, 0, 512),
          mk(D_DATA, data_addr(4096), 4096)};
    c.push_back(one_segment(101, 2, 2048, DIR_TO_HOST, d));
    d = '{mk(D_DATA, data_addr(700), 700), mk(8'h01, data_addr(512), 512)};
    c.push_back(one_segment(102, 3, 2048, DIR_FROM_HOST, d));

    // Segment descriptor: not last of its segment, inside the last segment,
    // bad length, bad address
    d = '{mk(D_DATA, data_addr(600), 600), mk(D_SEG, seg_area(), 32), mk(D_DATA, data_addr(2048), 2048)};
    c.push_back(one_segment(103, 2, 2048, DIR_TO_HOST, d, 1'b0));
    d = '{mk(D_DATA, data_addr(600), 600), mk(D_SEG, seg_area(), 32)};
    c.push_back(one_segment(104, 3, 2048, DIR_TO_HOST, d, 1'b1));
    d = '{mk(D_DATA, data_addr(600), 600), mk(D_LAST, seg_area(), 24)};
    c.push_back(one_segment(105, 4, 2048, DIR_FROM_HOST, d, 1'b0));
    d = '{mk(D_DATA, data_addr(600), 600), mk(D_LAST, seg_area() + 4, 32)};
    c.push_back(one_segment(106, 4, 2048, DIR_TO_HOST, d, 1'b0));
    x = new_sgl(107, 5, 1024, DIR_TO_HOST);
    set_sgl1(x, mk(D_LAST, seg_area(), 0));
    c.push_back(x);

    // Granularity: data length, data address, bucket length, SGL1 data
    d = '{mk(D_DATA, data_addr(300), 300), mk(D_DATA, data_addr(6), 6)};
    c.push_back(one_segment(108, 5, 2048, DIR_TO_HOST, d));
    d = '{mk(D_DATA, data_addr(300), 300), mk(D_DATA, data_addr(64) + 2, 64)};
    c.push_back(one_segment(109, 6, 2048, DIR_FROM_HOST, d));
    d = '{mk(D_BUCKET, 0, 100), mk(D_BUCKET, 0, 2)};
    c.push_back(one_segment(110, 6, 2048, DIR_FROM_HOST, d));
    x = new_sgl(111, 7, 1024, DIR_TO_HOST);
    set_sgl1(x, mk(D_DATA, data_addr(1024) + 1, 1024));
    c.push_back(x);

    // Length: the list ends before the transfer, in a last segment and in a
    // segment that ends with a data block
    d = '{mk(D_DATA, data_addr(1000), 1000), mk(D_BUCKET, 0, 500)};
    c.push_back(one_segment(112, 7, 2048, DIR_TO_HOST, d));
    d = '{mk(D_DATA, data_addr(1000), 1000), mk(D_BUCKET, 0, 2000)};
    c.push_back(one_segment(113, 8, 2048, DIR_FROM_HOST, d, 1'b0));
    x = new_sgl(114, 8, 1024, DIR_FROM_HOST);
    set_sgl1(x, mk(D_BUCKET, 0, 4096));
    c.push_back(x);

    // Count: a segment that names itself, and 300 zero-length blocks
    x  = new_sgl(115, 9, 1024, DIR_TO_HOST);
    at = seg_area();
    set_sgl1(x, mk(D_SEG, at, 16));
    put_desc(at, D_SEG, at, 16);
    for (int i = 0; i < 300; i++) begin
      desc_t p;
      p = mk(D_SEG, at, 16);
      p.at = at;
      p.last_in_seg = 1'b1;
      x.flat.push_back(p);
    end
    c.push_back(x);
    d.delete();
    d.push_back(mk(D_DATA, data_addr(256), 256));
    for (int i = 0; i < 299; i++) d.push_back(mk(D_DATA, data_addr(4), 0));
    d.push_back(mk(D_DATA, data_addr(2048), 2048));
    c.push_back(one_segment(116, 9, 2048, DIR_FROM_HOST, d));

    // Error response on the second line of a chunk split across lines:
    // eight blocks of 1,000 bytes, chunk 7 sends 416 bytes from block 3
    d.delete();
    for (int i = 0; i < 8; i++) d.push_back(mk(D_DATA, data_addr(1000), 1000));
    x = one_segment(117, 10, 8000, DIR_TO_HOST, d);
    for (int i = 4; i < 8; i++) err_beats[x.flat[i].at / 32] = 1'b1;
    c.push_back(x);

    run_cmds(c, 512);
    err_beats.delete();
  endtask

  // ==========================================================================
  // Fence while parked, and a late line for a reused tag
  // ==========================================================================
  // Function 11's second descriptor line is held. Chunk 7 of its command
  // sends 416 bytes from block 3 and parks on that line. The function is
  // fenced, the line lands, and the chunk closes with the fence status. Tag
  // 121's read-ahead line is held while its command stops, the tag's context
  // is written again for a new SGL, and the late line is dropped.

  task automatic phase_sgl_reuse();
    sgl_cmd      a;
    sgl_cmd      b;
    sgl_cmd      n;
    desc_t       d[$];
    int          hold_start;

    d.delete();
    for (int i = 0; i < 8; i++) d.push_back(mk(D_DATA, data_addr(1000), 1000));
    a = one_segment(120, 11, 8000, DIR_FROM_HOST, d);
    for (int i = 4; i < 8; i++) a.flat[i].fenced = 1'b1;
    d.delete();
    for (int i = 0; i < 8; i++) d.push_back(mk(D_DATA, data_addr(1000), 1000));
    b = one_segment(121, 12, 8000, DIR_TO_HOST, d);
    send_sgl_ctx(a);
    send_sgl_ctx(b);

    // First lines land, then every further read of both functions is held
    for (int k = 0; k < 5; k++) request_sgl(a);
    request_sgl(b);
    request_sgl(b);
    wait_accepted(2000, "before the hold");
    while (chunks_open != 0 && cycle - last_progress < 2000) @(posedge clk);
    held_func[11] = 1'b1;
    held_func[12] = 1'b1;
    for (int k = 0; k < 4; k++) request_sgl(a);
    request_sgl(b);
    request_sgl(b);
    request_sgl(b);
    request_sgl(b);
    wait_accepted(2000, "during the hold");
    hold_start = cycle;
    while (cycle - hold_start < 2000) @(posedge clk);
    if (open_of(11) != 2) fail($sformatf("%0d chunks of function 11 wait, 2 expected", open_of(11)));

    // Fence function 11, then let its line land
    fence[11] = 1'b1;
    repeat (20) @(posedge clk);
    release_held(11);
    while ((open_of(11) != 0 || reads_open[11] != 0) && cycle - hold_start < 6000) @(posedge clk);
    if (open_of(11) != 0 || reads_open[11] != 0) fail("fenced chunks of function 11 not done");
    fence[11] = 1'b0;

    // Tag 121 is finished as far as its chunks go; its context is written
    // again while its read-ahead line is still held
    while (open_of(12) != 0 && cycle - hold_start < 8000) @(posedge clk);
    if (open_of(12) != 0) fail("chunks of function 12 not done before the reuse");
    if (reads.size() == 0) fail("no descriptor read of tag 121 held before the reuse");
    d = '{mk(D_DATA, data_addr(3000), 3000), mk(D_BUCKET, 0, 1000), mk(D_DATA, data_addr(4000), 4000)};
    n = one_segment(121, 12, 6000, DIR_TO_HOST, d);
    send_sgl_ctx(n);
    held_func[12] = 1'b0;
    for (int k = 0; k < 12; k++) request_sgl(n);
    wait_accepted(4000, "after the reuse");
    repeat (100) @(posedge clk);
    release_held(12);
    while (chunks_open != 0 && cycle - last_progress < 5000) @(posedge clk);
    if (chunks_open != 0) fail($sformatf("%0d chunks not done after the reuse", chunks_open));
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string test;

    cycle         = 0;
    errors        = 0;
    next_page     = 16;
    next_handle   = 1;
    chunks_open   = 0;
    foreach (func_open[f]) func_open[f] = 0;
    last_progress = 0;
    reads_total   = 0;
    exhaust_cycles = 0;
    turn_cycles   = 0;
    held_watch    = -1;
    held_replays  = 0;
    bound_cycles  = 0;
    held_reads    = 0;
    list_lo       = 0;
    list_hi       = 0;
    data_next     = 64'h1_2345_0000;
    sgl_exhaust_cycles = 0;
    link_passes   = 0;
    chain_crossings = 0;
    wait_watch    = -1;
    tries_peak    = 0;
    wait_tries    = 0;
    wait_lines    = 0;
    wait_first    = 0;
    if (!$value$plusargs("HN_LAT_MIN=%d", lat_min)) lat_min = 384;
    if (!$value$plusargs("HN_LAT_MAX=%d", lat_max)) lat_max = 384;
    if (!$value$plusargs("HN_SEG_READY_PCT=%d", seg_ready_pct)) seg_ready_pct = 100;
    // Without a credit latency of its own, a segment ends one host read
    // latency after it passed, plus the buffer write
    if (!$value$plusargs("HN_CREDIT_LAT_MIN=%d", credit_lat_min)) credit_lat_min = lat_min;
    if (!$value$plusargs("HN_CREDIT_LAT=%d", credit_lat_max)) credit_lat_max = lat_max + 32;
    if (credit_lat_max < credit_lat_min) credit_lat_max = credit_lat_min;
    if (!$value$plusargs("HN_READ_LIMIT=%d", func_limit)) func_limit = 24;
    read_limit = READ_LIMIT_W'(func_limit);
    if (func_limit == 0 || func_limit > int'(READ_SLOTS)) func_limit = READ_SLOTS;
    if (!$value$plusargs("HN_CREDIT_BOUNDS=%d", expect_bounds)) expect_bounds = 0;
    foreach (reads_open[f]) begin
      reads_open[f]  = 0;
      places_open[f] = 0;
      lasts_open[f]  = 0;
    end
    reads_peak        = 0;
    reads_all         = 0;
    reads_all_peak    = 0;
    func_full_cycles  = 0;
    total_full_cycles = 0;
    park_func_credit  = 0;
    park_total_credit = 0;
    half_passes       = 0;
    if (!$value$plusargs("HN_TEST=%s", test)) test = "held";
    ctx           = '0;
    ctx_valid     = 1'b0;
    fw_xfer       = '0;
    fw_xfer_valid = 1'b0;
    fence         = '0;
    tag_live      = '0;
    fw_used       = 1'b0;
    ar_ready      = 1'b1;
    start_ready   = 1'b1;
    rst_n         = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    if (test == "held") begin
      phase_held(1);
    end else if (test == "stress") begin
      phase_stress(1, 1'b0);
    end else if (test == "stress_tight") begin
      phase_stress(1, 1'b1);
    end else if (test == "list_chain") begin
      phase_list_chain(1'b0);
    end else if (test == "list_chain_split") begin
      phase_list_chain(1'b1);
    end else if (test == "chain_offset") begin
      phase_chain_offset(1'b0);
    end else if (test == "chain_offset_split") begin
      phase_chain_offset(1'b1);
    end else if (test == "sgl_walk") begin
      phase_sgl_random(12, -1, -1);
    end else if (test == "sgl_offsets") begin
      phase_sgl_random(16, -1, 0);
    end else if (test == "sgl_exhaust") begin
      phase_sgl_random(30, 1, -1, 1'b1);
    end else if (test == "desc_wait") begin
      phase_desc_wait();
    end else if (test == "sgl_faults") begin
      phase_sgl_faults();
    end else if (test == "sgl_reuse") begin
      phase_sgl_reuse();
    end else if (test == "stray") begin
      phase_stray();
    end else if (order_test_known(test)) begin
      run_order_test(test);
    end else begin
      fail($sformatf("unknown test %s", test));
    end

    // The last segments' credits come back one read latency later
    begin
      int drain_start;
      drain_start = cycle;
      while (credit_due.size() != 0 && cycle - drain_start < credit_lat_max + 4096) begin
        @(posedge clk);
      end
    end
    repeat (50) @(posedge clk);
    foreach (expected[t]) begin
      if (expected[t].size() != 0) fail($sformatf("tag %0d: %0d segments missing", t,
                                                 expected[t].size()));
    end
    if (reads.size() != 0) fail($sformatf("%0d list reads open", reads.size()));
    foreach (places_open[f]) begin
      if (places_open[f] != 0) fail($sformatf("function %0d: %0d places not freed", f,
                                             places_open[f]));
    end
    if (credit_due.size() != 0) fail($sformatf("%0d read credits not returned", credit_due.size()));
    if (!idle) fail("idle_o low at the end");
    $display("tb_prp_engine: peak %0d read segments of all, %0d cycles of a function at its limit, %0d cycles at the read slots, %0d chunks parked at the function limit, %0d at the slots, %0d split chunks passed in halves",
             reads_all_peak, func_full_cycles, total_full_cycles, park_func_credit,
             park_total_credit, half_passes);
    // A run that holds credits long must show the engine waiting at the
    // bounds it names: bit 0 the function's limit, bit 1 the read slots,
    // bit 2 split chunks passed in halves at a limit of 1
    if (expect_bounds[0] && (park_func_credit == 0 || func_full_cycles == 0)) begin
      fail("no chunk parked at the function's read limit");
    end
    if (expect_bounds[1] && (park_total_credit == 0 || total_full_cycles == 0)) begin
      fail("no chunk parked at the read slots of all functions");
    end
    if (expect_bounds[2] && (half_passes == 0)) begin
      fail("no split chunk passed its segments in halves");
    end
    $display("tb_prp_engine: %0d chunks, %0d list reads, %0d errors, at most %0d parks again of a first waiter at exhaustion",
             next_handle - 1, reads_total, errors, tries_peak);
    $display("tb_prp_engine: %0d segments checked, %0d not first, %0d bucket, %0d closing, peak %0d read segments of a function",
             segs_checked, segs_multi, segs_bucket, segs_closing, reads_peak);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  always @(posedge clk) cycle <= cycle + 1;

  `include "prp_engine/prp_tests_stray.svh"
`include "prp_engine/prp_tests_order.svh"

endmodule
