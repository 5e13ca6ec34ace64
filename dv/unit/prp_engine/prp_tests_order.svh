// ============================================================================
// prp_tests_order.svh : read slot wait order of each function
// ============================================================================
// Included at the end of tb_prp_engine, which calls order_test_known and
// run_order_test from its test select.

  // ==========================================================================
  // Wait order monitor
  // ==========================================================================
  // A chunk begins to wait when stage 3 parks it for a read slot of its
  // function or of all functions. It keeps its place while it parks again for
  // a read slot, and while it has passed part of its reads (the first half of
  // a split chunk, or earlier segments of an SGL chunk). It leaves when its
  // reads have passed or when it parks for another reason. Chunks of one
  // function must take read slots in the order in which they began to wait,
  // and no chunk of the function that is not waiting may take one while
  // another waits. With bound_check set, a waiting PRP chunk with k chunks of
  // its function ahead of it is never found short again after 2 (k + 1)
  // credits of its function.

  bit order_check;
  bit order_bound_check;
  int order_waiters[NUM_FUNC][$];
  int order_since  [int];
  int order_ahead  [int];
  int order_credits[int];
  int order_waits;
  int order_passes;
  int order_reparks;
  int order_place_peak;
  int order_credit_peak;
  int order_wait_cycles;

  initial order_check = $test$plusargs("HN_ORDER_CHECK");

  function automatic int order_find(int func, int handle);
    for (int i = 0; i < order_waiters[func].size(); i++) begin
      if (order_waiters[func][i] == handle) return i;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && order_check) begin
      int    handle;
      int    func;
      int    place;
      bit    push;
      bit    slot_park;
      bit    other_park;
      bit    partial;
      bit    ends;
      handle = int'(u_dut.s3_q.req.xfer.handle);
      func   = int'(u_dut.s3_q.row.func);
      push   = u_dut.s3_valid_q && u_dut.out_push && (u_dut.push_reads != '0);
      slot_park = u_dut.s3_valid_q && u_dut.go_park && u_dut.park_kick
                  && (u_dut.park_kind == hn_prp_engine_pkg::KICK_CREDIT
                      || u_dut.park_kind == hn_prp_engine_pkg::KICK_TOTAL);
      partial = u_dut.s3_sgl ? !u_dut.sgl_done : u_dut.half_go;
      other_park = u_dut.s3_valid_q && u_dut.go_park && !slot_park && !u_dut.half_go;
      ends   = u_dut.s3_valid_q && (push || (u_dut.s3_sgl && u_dut.sgl_done)) && !partial;
      place  = u_dut.s3_valid_q ? order_find(func, handle) : -1;

      // Reads passed
      if (push) begin
        order_passes++;
        if (place > 0) begin
          fail($sformatf("chunk %0d of function %0d takes a read slot ahead of %0d chunks that began to wait before it, first chunk %0d since cycle %0d",
                         handle, func, place, order_waiters[func][0],
                         order_since[order_waiters[func][0]]));
        end else if (place < 0 && order_waiters[func].size() != 0) begin
          fail($sformatf("chunk %0d of function %0d takes a read slot while chunk %0d waits since cycle %0d",
                         handle, func, order_waiters[func][0],
                         order_since[order_waiters[func][0]]));
        end
      end

      // Parks for a read slot: a new waiter joins the tail
      if (slot_park) begin
        if (place < 0) begin
          order_since[handle]   = cycle;
          order_ahead[handle]   = order_waiters[func].size();
          order_credits[handle] = 0;
          order_waiters[func].push_back(handle);
          order_waits++;
          if (order_ahead[handle] > order_place_peak) order_place_peak = order_ahead[handle];
        end else begin
          order_reparks++;
          if (order_bound_check && u_dut.park_kind == hn_prp_engine_pkg::KICK_CREDIT
              && order_credits[handle] >= 2 * (order_ahead[handle] + 1)) begin
            fail($sformatf("chunk %0d of function %0d short of its read slots after %0d credits of its function, bound %0d with %0d chunks ahead",
                           handle, func, order_credits[handle], 2 * (order_ahead[handle] + 1),
                           order_ahead[handle]));
          end
        end
      end

      // Leaves the order
      if (place >= 0 && (ends || other_park)) begin
        if (order_credits[handle] > order_credit_peak) order_credit_peak = order_credits[handle];
        order_waiters[func].delete(order_find(func, handle));
      end

      // Credits seen by the waiters of the credit's function
      if (rd_credit) begin
        for (int i = 0; i < order_waiters[int'(rd_credit_func)].size(); i++) begin
          order_credits[order_waiters[int'(rd_credit_func)][i]]++;
        end
      end
      foreach (order_waiters[f]) if (order_waiters[f].size() != 0) order_wait_cycles++;
    end
  end

  // ==========================================================================
  // One function past its read limit
  // ==========================================================================
  // Function 1 keeps 4 KiB write commands live, most with PRP1 page aligned
  // and some at an offset of 256 bytes so that their chunks split. Up to four
  // chunks of 512 bytes or of 128 to 512 bytes are open per command and eight
  // per function, as the room bit allows, and credits come back one host read
  // latency later, so the function holds its limit and its chunks wait. With
  // two functions, function 2 sends one 512-byte chunk at a time while it is
  // below its limit, and must pass at once beside the waiters of function 1.

  localparam int unsigned ORDER_FUNC     = 1;
  localparam int unsigned ORDER_OTHER    = 2;
  localparam int unsigned ORDER_LIVE     = 12;
  localparam int unsigned ORDER_PER_CMD  = 4;
  localparam int unsigned ORDER_ROOM     = 8;
  localparam int unsigned ORDER_CHUNKS   = 600;
  localparam int unsigned ORDER_PASS_MAX = 40;

  function automatic bit order_test_known(string test);
    return (test == "func_order") || (test == "func_order_two");
  endfunction

  task automatic run_order_test(string test);
    phase_func_order(test == "func_order_two");
  endtask

  task automatic phase_func_order(bit two);
    prp_cmd live[$];
    prp_cmd other;
    int     cmd_open[int];
    int     open_tag[int];
    int     free_tags[$];
    int     spent_tags[$];
    int     issued;
    int     other_chunks;
    int     other_worst;
    int     other_parks;
    int     start;

    order_check       = 1'b1;
    order_bound_check = 1'b1;
    for (int t = 128; t < int'(NUM_TAGS); t++) free_tags.push_back(t);
    issued            = 0;
    other_chunks      = 0;
    other_worst       = 0;
    other_parks       = 0;
    other             = null;
    start             = cycle;

    fork
      // Function 2 never parks for a read slot
      forever begin
        @(posedge clk);
        if (u_dut.s3_valid_q && u_dut.go_park && int'(u_dut.s3_q.row.func) == ORDER_OTHER) begin
          other_parks++;
          fail($sformatf("chunk %0d of function %0d parks below its read limit",
                         u_dut.s3_q.req.xfer.handle, ORDER_OTHER));
        end
      end
    join_none

    while (issued < int'(ORDER_CHUNKS)) begin
      @(negedge clk);
      if (cycle - last_progress > 20000) begin
        fail("no progress while requests are queued");
        break;
      end

      // Chunks done free their command's turn
      begin
        int done_handles[$];
        foreach (open_tag[h]) if (chunks[h].done >= 0) done_handles.push_back(h);
        foreach (done_handles[i]) begin
          cmd_open[open_tag[done_handles[i]]]--;
          open_tag.delete(done_handles[i]);
        end
      end

      // Commands fully requested leave, their tags are taken again once
      // their chunks are done, and new commands take their place
      for (int i = live.size() - 1; i >= 0; i--) begin
        if (live[i].next_off >= live[i].total) begin
          spent_tags.push_back(int'(live[i].tag));
          live.delete(i);
        end
      end
      for (int i = spent_tags.size() - 1; i >= 0; i--) begin
        if (cmd_open[spent_tags[i]] == 0) begin
          free_tags.push_back(spent_tags[i]);
          spent_tags.delete(i);
        end
      end
      while (live.size() < int'(ORDER_LIVE) && free_tags.size() != 0) begin
        prp_cmd c;
        int     tag;
        tag = free_tags.pop_front();
        c = make_cmd(tag, ORDER_FUNC, 4096, ($urandom_range(3) == 0) ? 256 : 0, 0, DIR_FROM_HOST);
        cmd_open[tag] = 0;
        send_ctx(c);
        live.push_back(c);
      end

      // Function 2, one chunk at a time below its limit
      if (two && open_of(ORDER_OTHER) == 0 && reads_open[ORDER_OTHER] + 2 <= func_limit) begin
        if (other == null || other.next_off >= other.total) begin
          if (other != null) spent_tags.push_back(int'(other.tag));
          other = make_cmd(free_tags.pop_front(), ORDER_OTHER, 4096, 0, 0, DIR_FROM_HOST);
          cmd_open[int'(other.tag)] = 0;
          send_ctx(other);
        end
        open_tag[next_handle] = int'(other.tag);
        cmd_open[int'(other.tag)]++;
        request_next(other, CHUNK);
        other_chunks++;
        continue;
      end

      // Function 1, within its room and four chunks a command
      if (req_q.size() > 2 || live.size() == 0) continue;
      if (open_of(ORDER_FUNC) >= int'(ORDER_ROOM)) continue;
      begin
        int pick;
        pick = $urandom_range(live.size() - 1);
        if (cmd_open[int'(live[pick].tag)] >= int'(ORDER_PER_CMD)) continue;
        open_tag[next_handle] = int'(live[pick].tag);
        cmd_open[int'(live[pick].tag)]++;
        request_next(live[pick], ($urandom_range(1) == 0) ? CHUNK : 4 * $urandom_range(128, 32));
        issued++;
      end
    end

    wait_accepted(20000, "function order");
    while (chunks_open != 0 && cycle - last_progress < 20000) @(posedge clk);
    if (chunks_open != 0) fail($sformatf("%0d chunks not done", chunks_open));
    disable fork;

    foreach (chunks[h]) begin
      if (chunks[h].func == int'(ORDER_OTHER) && chunks[h].done >= 0
          && chunks[h].done - chunks[h].accepted > other_worst) begin
        other_worst = chunks[h].done - chunks[h].accepted;
      end
    end
    $display("tb_prp_engine: order: %0d chunks in %0d cycles, %0d waits, %0d parks again, %0d passes, peak place %0d, peak %0d credits seen by a waiter, %0d cycles with a waiter",
             issued, cycle - start, order_waits, order_reparks, order_passes, order_place_peak,
             order_credit_peak, order_wait_cycles);
    if (order_waits == 0 || order_place_peak < 2) begin
      fail("too few chunks waited for the read slots of their function");
    end
    if (two) begin
      $display("tb_prp_engine: order: %0d chunks of function %0d, worst %0d cycles from acceptance to the last segment",
               other_chunks, ORDER_OTHER, other_worst);
      if (other_chunks < 20) fail($sformatf("only %0d chunks of function %0d", other_chunks, ORDER_OTHER));
      if (other_worst > int'(ORDER_PASS_MAX)) begin
        fail($sformatf("a chunk of function %0d took %0d cycles beside the waiters, at most %0d expected",
                       ORDER_OTHER, other_worst, ORDER_PASS_MAX));
      end
    end
  endtask
