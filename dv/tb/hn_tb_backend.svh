// ============================================================================
// hn_tb_backend.svh : flash back-end model with buffer pool
// ============================================================================

class hn_tb_be_tag;
  int unsigned tag;
  int unsigned func;
  int unsigned qid;
  hn_tb_cmd    cmd;
  int unsigned next_off;
  int unsigned chunks_open;
  bit          all_requested;
  bit          cpl_queued;
  bit          cpl_sent;
  bit          error;
  bit          aborted;
  bit          held;
  int unsigned made_off;   // bytes of the requests made, in the order of presentation
  int unsigned made_open;  // requests made and not yet done
endclass

class hn_tb_be_chunk;
  int unsigned tag;
  int unsigned offset;
  int unsigned bytes;
  bit          from_host;
  bit          firmware;
  bit          stray;
  string       forbidden;  // buffer access to this chunk is an error, for the reason given
  hn_tb_cmd    cmd;
  bit          written[int unsigned];
endclass

class hn_tb_be_abort;
  hn_pkg::be_abort_t req;
  int unsigned       tags[$];
endclass

class hn_tb_backend;

  localparam int unsigned NumHandles = 256;

  virtual hn_tb_if           vif;
  hn_tb_cfg                  cfg;
  hn_tb_model                model;

  hn_tb_be_tag               tags[int unsigned];
  int unsigned               active                 [$];
  hn_tb_be_chunk             chunk_of[int unsigned];
  bit                [255:0] buf_beat[int unsigned];
  int unsigned               free_handles           [$];
  hn_pkg::be_cpl_t           cpl_q                  [$];
  hn_tb_be_abort             abort_q                [$];
  hn_pkg::be_abort_t         ack_q                  [$];
  bit                [255:0] rdata_q                [$];
  longint                    rdata_due              [$];

  // Current requests on the output channels
  bit                        xfer_busy;
  bit                        xfer_parked;
  int unsigned               xfer_func;
  hn_pkg::be_xfer_t          xfer_cur;
  hn_tb_be_chunk             xfer_chunk;
  bit                        cpl_busy;
  bit                        ack_busy;

  // Commands whose completion is withheld until an abort names them, by count or by SQ
  int unsigned               hold_next;
  bit                        hold_queue[longint unsigned];
  bit                        race_abort;

  // The next command of this function is withheld as well, -1 for none
  int                        hold_func_next         = -1;

  // A completion sent for an abort sets the command's expected status to Command Abort
  // Requested, for tests in which a timeout may abort any command
  bit                        abort_sets_status;

  // Chunks one tag may have open at once, 0 for no limit
  int unsigned               chunk_window;

  // Commands are refused while set
  bit                        cmd_stall;

  // Aborts wait on the port while set
  bit                        abort_stall;

  // Function and sequence number of the last command taken on each tag
  int unsigned               last_func[int unsigned];
  longint unsigned           last_seq[int unsigned];

  // Requests for tags the back end does not hold, posted ahead of the chunks of live tags,
  // and the Transfer done each one got
  hn_pkg::be_xfer_t          stray_q                [$];
  hn_pkg::be_xfer_t          stray_taken            [$];
  hn_pkg::xfer_done_t        stray_done             [$];
  bit                        stray_unsent;

  // Requests made and not yet presented, oldest first, when they are presented in order
  int unsigned               made_tag               [$];
  int unsigned               made_bytes             [$];

  // Completions report Success even for a tag that saw a chunk with the error flag
  bit                        cpl_success;
  hn_pkg::be_abort_t         abort_log              [$];

  // Figures
  longint unsigned           commands;
  longint unsigned           chunks;
  longint unsigned           chunk_bytes;
  longint unsigned           room_parks;
  longint unsigned           room_put_back;

  function new(virtual hn_tb_if vif, hn_tb_cfg cfg, hn_tb_model model);
    this.vif   = vif;
    this.cfg   = cfg;
    this.model = model;
  endfunction

  function void reset();
    tags.delete();
    active.delete();
    chunk_of.delete();
    buf_beat.delete();
    free_handles.delete();
    for (int unsigned h = 1; h <= NumHandles; h++) free_handles.push_back(h * 3 + 1);
    cpl_q.delete();
    abort_q.delete();
    ack_q.delete();
    rdata_q.delete();
    rdata_due.delete();
    stray_q.delete();
    made_tag.delete();
    made_bytes.delete();
    last_func.delete();
    last_seq.delete();
    xfer_busy   = 0;
    xfer_parked = 0;
    cpl_busy    = 0;
    ack_busy    = 0;
    vif.be_cmd_ready       <= 1'b0;
    vif.be_xfer_valid      <= 1'b0;
    vif.be_xfer            <= '0;
    vif.be_buf_rd_ready    <= 1'b0;
    vif.be_buf_rdata_valid <= 1'b0;
    vif.be_buf_rdata       <= '0;
    vif.be_buf_wr_ready    <= 1'b0;
    vif.be_done_ready      <= 1'b0;
    vif.be_cpl_valid       <= 1'b0;
    vif.be_cpl             <= '0;
    vif.be_abort_ready     <= 1'b0;
    vif.be_abort_ack_valid <= 1'b0;
    vif.be_abort_ack       <= '0;
  endfunction

  function string describe();
    int unsigned open_chunks;
    int unsigned waiting;
    foreach (tags[t]) begin
      open_chunks += tags[t].chunks_open;
      if (!tags[t].aborted && tags[t].cmd != null && tags[t].next_off < tags[t].cmd.total)
        waiting++;
    end
    return $sformatf(
        {
          "back end: %0d live tags, %0d waiting for chunk requests, %0d chunks open, ",
          "%0d free handles, %0d completions queued, %0d aborts open, %0d aborts taken, ",
          "chunk request %s"
        },
        tags.size(),
        waiting,
        open_chunks,
        free_handles.size(),
        cpl_q.size(),
        abort_q.size(),
        model.aborts_seen,
        xfer_busy ? "waiting for ready" : "idle"
    );
  endfunction

  function bit idle();
    return tags.size() == 0 && cpl_q.size() == 0 && abort_q.size() == 0 && ack_q.size() == 0 &&
      !xfer_busy && stray_q.size() == 0;
  endfunction

  // ==========================================================================
  // Buffer pool, shared with the firmware model
  // ==========================================================================

  function int alloc_handle();
    int idx;
    if (free_handles.size() == 0) return -1;
    idx = $urandom % free_handles.size();
    alloc_handle = free_handles[idx];
    free_handles.delete(idx);
  endfunction

  function void free_handle(int unsigned handle);
    chunk_of.delete(handle);
    for (int b = 0; b < 16; b++) buf_beat.delete(handle * 16 + b);
    free_handles.push_back(handle);
  endfunction

  function void buf_write_byte(int unsigned handle, int unsigned index, bit [7:0] value);
    bit [255:0] beat;
    int unsigned key;
    key = handle * 16 + index / 32;
    beat = buf_beat.exists(key) ? buf_beat[key] : '0;
    beat[8*(index%32)+:8] = value;
    buf_beat[key] = beat;
  endfunction

  function bit [7:0] buf_read_byte(int unsigned handle, int unsigned index);
    int unsigned key;
    bit [255:0] beat;
    key  = handle * 16 + index / 32;
    beat = buf_beat.exists(key) ? buf_beat[key] : '0;
    return beat[8*(index%32)+:8];
  endfunction

  // ==========================================================================
  // Processes
  // ==========================================================================

  task run();
    fork
      run_cmd();
      run_xfer();
      run_buf_rd();
      run_buf_wr();
      run_done();
      run_cpl();
      run_abort();
      run_ack();
    join_none
  endtask

  function bit waiting_for_write_data();
    foreach (tags[t]) begin
      if (tags[t].cmd != null && tags[t].cmd.dir == DIR_FROM && !tags[t].cpl_queued) return 1;
    end
    return 0;
  endfunction

  task run_cmd();
    hn_tb_be_tag state;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.be_cmd_ready <= 1'b0;
        continue;
      end
      if (vif.be_cmd_valid && vif.be_cmd_ready) begin
        commands++;
        if (tags.exists(vif.be_cmd.tag)) begin
          model.fail($sformatf("back end: command on tag %0d, which is still live", vif.be_cmd.tag
                     ));
        end
        last_func[vif.be_cmd.tag] = vif.be_cmd.func;
        last_seq[vif.be_cmd.tag]  = commands;
        state = new();
        state.tag = vif.be_cmd.tag;
        state.func = vif.be_cmd.func;
        state.qid = vif.be_cmd.qid;
        state.cmd =
            model.backend_cmd(vif.be_cmd.tag, vif.be_cmd.func, vif.be_cmd.qid, vif.be_cmd.sqe);
        state.next_off = 0;
        if (hold_next != 0) begin
          hold_next--;
          state.held = 1;
        end else if (hold_queue.exists(hn_tb_model::q_key(state.func, state.qid))) begin
          state.held = 1;
        end else if (hold_func_next >= 0 && state.func == hold_func_next) begin
          hold_func_next = -1;
          state.held = 1;
        end
        tags[state.tag] = state;
        if (cfg.trace)
          $display(
              "[%0d] be cmd tag %0d func %0d qid %0d cid %0d total %0d",
              model.cycle,
              state.tag,
              state.func,
              state.qid,
              vif.be_cmd.sqe[31:16],
              (state.cmd != null) ? state.cmd.total : 0
          );
        if (state.cmd == null || state.cmd.total == 0) begin
          state.all_requested = 1;
          queue_cpl(state);
        end else begin
          active.push_back(state.tag);
        end
        model.progress();
      end
      if (cmd_stall) vif.be_cmd_ready <= 1'b0;
      else if (cfg.be_refuse_mode && waiting_for_write_data()) vif.be_cmd_ready <= 1'b0;
      else vif.be_cmd_ready <= ($urandom % 100) < cfg.be_ready_pct;
    end
  endtask

  function void queue_cpl(hn_tb_be_tag state);
    hn_pkg::be_cpl_t cpl;
    if (state.cpl_queued || (state.held && !state.aborted)) return;
    state.cpl_queued = 1;
    cpl.tag    = hn_pkg::TAG_W'(state.tag);
    cpl.status = '0;
    cpl.dw0    = 32'h0;
    if (state.aborted) begin
      cpl.status.sc = hn_pkg::SC_ABORT_REQUESTED;
      if (abort_sets_status && state.cmd != null) begin
        state.cmd.exp_sct = 3'h0;
        state.cmd.exp_sc  = hn_pkg::SC_ABORT_REQUESTED;
      end
    end else if (state.error && !cpl_success) begin
      cpl.status.sc = hn_pkg::SC_DATA_XFER_ERROR;
    end
    cpl_q.push_back(cpl);
  endfunction

  // Chunk requests, in increasing offset per tag, tags interleaved at random
  task run_xfer();
    hn_tb_be_tag state;
    int          idx;
    int unsigned remain;
    int unsigned bytes;
    int          handle;
    bit          taken;
    bit          cpl_before;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.be_xfer_valid <= 1'b0;
        continue;
      end
      taken = xfer_busy && vif.be_xfer_valid && vif.be_xfer_ready;
      if (taken) begin
        xfer_busy = 0;
        chunks++;
        chunk_bytes += xfer_chunk.bytes;
        chunk_of[xfer_cur.handle] = xfer_chunk;
        if (xfer_chunk.stray) begin
          stray_taken.push_back(xfer_cur);
          model.progress();
        end
        if (cfg.trace)
          $display(
              "[%0d] be xfer tag %0d handle %0d off %0d len %0d dir %0d",
              model.cycle,
              xfer_cur.tag,
              xfer_cur.handle,
              xfer_cur.offset,
              xfer_chunk.bytes,
              xfer_cur.dir
          );
        if (!xfer_chunk.stray) begin
          state = tags[xfer_cur.tag];
          state.chunks_open++;
          if (xfer_chunk.offset + xfer_chunk.bytes == state.cmd.total) state.all_requested = 1;
          if (state.all_requested && ($urandom % 100) < cfg.be_early_cpl) queue_cpl(state);
          model.progress();
        end
      end
      // No transfer happens while a request is parked, so its bit read before
      // this edge still holds after it
      if (xfer_parked && vif.be_xfer_room[xfer_func]) begin
        xfer_parked = 0;
        vif.be_xfer       <= xfer_cur;
        vif.be_xfer_valid <= 1'b1;
      end
      if (!xfer_busy && !xfer_parked && stray_q.size() != 0) begin
        if (!taken) post_stray();
        if (!xfer_busy) vif.be_xfer_valid <= 1'b0;
        continue;
      end
      if (cfg.be_fifo) begin
        fifo_make();
        if (!xfer_busy) fifo_post(taken);
        continue;
      end
      if (!xfer_busy && active.size() != 0 && free_handles.size() != 0) begin
        idx = cfg.be_in_order ? 0 : $urandom % active.size();
        // Entries of retired or aborted tags, or of tags already fully requested, are stale
        if (!tags.exists(
                active[idx]
            ) || tags[active[idx]].aborted ||
                tags[active[idx]].next_off >= tags[active[idx]].cmd.total) begin
          active.delete(idx);
          vif.be_xfer_valid <= 1'b0;
          continue;
        end
        state = tags[active[idx]];
        if (chunk_window != 0 && state.chunks_open >= chunk_window) begin
          vif.be_xfer_valid <= 1'b0;
          continue;
        end
        // A request of function f is presented only in a cycle in which bit f
        // is high. Only a transfer lowers a bit, so without one at this edge a
        // bit read before it still holds, and the first other tag whose
        // function has room is taken when the chosen one has none.
        if (!taken && !vif.be_xfer_room[state.func]) begin
          idx = -1;
          for (int i = 0; i < active.size(); i++) begin
            if (may_post(i)) begin
              idx = i;
              break;
            end
          end
          if (idx < 0) begin
            vif.be_xfer_valid <= 1'b0;
            continue;
          end
          state = tags[active[idx]];
        end
        cpl_before = state.cpl_queued;
        remain = state.cmd.total - state.next_off;
        bytes  = 4 * (1 + ($urandom % 128));
        if (($urandom % 4) == 0) bytes = 512;
        if (cfg.be_chunk_fixed != 0) bytes = cfg.be_chunk_fixed;
        if (cfg.be_chunk_min != 0) bytes = random_bytes();
        if (bytes > remain) bytes = remain;
        handle = alloc_handle();
        build_request(state, handle, bytes);
        if (state.next_off == state.cmd.total) begin
          active.delete(idx);
          // The completion may meet its tag's last request on the ports
          if (cfg.be_cpl_with_xfer != 0 && ($urandom % 100) < cfg.be_cpl_with_xfer) queue_cpl(state);
        end
        xfer_busy = 1;
        // After a transfer the bits of the new cycle are read at the falling
        // edge. A request whose bit fell is put back, or parked when its
        // completion is already queued with it.
        if (taken) begin
          vif.be_xfer_valid <= 1'b0;
          @(negedge vif.clk);
          if (!vif.rst_n) continue;
          if (vif.be_xfer_room[state.func]) begin
            vif.be_xfer       <= xfer_cur;
            vif.be_xfer_valid <= 1'b1;
          end else if (state.cpl_queued && !cpl_before) begin
            xfer_parked = 1;
            xfer_func   = state.func;
            room_parks++;
          end else begin
            if (state.next_off == state.cmd.total) active.push_front(state.tag);
            state.next_off = xfer_chunk.offset;
            free_handle(handle);
            xfer_busy = 0;
            room_put_back++;
          end
          continue;
        end
        vif.be_xfer       <= xfer_cur;
        vif.be_xfer_valid <= 1'b1;
      end else if (!xfer_busy) begin
        vif.be_xfer_valid <= 1'b0;
      end
    end
  endtask

  // Chunk of be_chunk_min to 512 bytes in whole dwords
  function int unsigned random_bytes();
    int unsigned low;
    low = (cfg.be_chunk_min > 512) ? 512 : 4 * ((cfg.be_chunk_min + 3) / 4);
    return low + 4 * ($urandom % ((512 - low) / 4 + 1));
  endfunction

  function void build_request(hn_tb_be_tag state, int handle, int unsigned bytes);
    xfer_chunk           = new();
    xfer_chunk.tag       = state.tag;
    xfer_chunk.offset    = state.next_off;
    xfer_chunk.bytes     = bytes;
    xfer_chunk.from_host = (state.cmd.dir == DIR_FROM);
    xfer_chunk.firmware  = 0;
    xfer_chunk.cmd       = state.cmd;
    if (!xfer_chunk.from_host) begin
      for (int unsigned i = 0; i < bytes; i++) begin
        buf_write_byte(handle, i, state.cmd.pattern(state.next_off + i));
      end
    end
    xfer_cur.tag    = hn_pkg::TAG_W'(state.tag);
    xfer_cur.dir    = xfer_chunk.from_host ? hn_pkg::DIR_FROM_HOST : hn_pkg::DIR_TO_HOST;
    xfer_cur.handle = hn_pkg::HANDLE_W'(handle);
    xfer_cur.offset = hn_pkg::XOFF_W'(state.next_off);
    xfer_cur.len_dw = hn_pkg::LEN_DW_W'(bytes / 4);
    xfer_cur.total  = hn_pkg::XTOT_W'(state.cmd.total);
    state.next_off += bytes;
  endfunction

  // ==========================================================================
  // Requests in the order they were made
  // ==========================================================================

  // Each live tag makes requests up to its chunk window, tags in the order of their
  // commands. A Transfer done frees a place, so a tag's later requests queue behind
  // those other tags made meanwhile.
  function void fifo_make();
    hn_tb_be_tag state;
    int unsigned bytes;
    foreach (active[i]) begin
      if (!tags.exists(active[i])) continue;
      state = tags[active[i]];
      while (!state.aborted && state.made_off < state.cmd.total &&
             (chunk_window == 0 || state.made_open < chunk_window)) begin
        bytes = 512;
        if (cfg.be_chunk_fixed != 0) bytes = cfg.be_chunk_fixed;
        if (cfg.be_chunk_min != 0) bytes = random_bytes();
        if (bytes > state.cmd.total - state.made_off) bytes = state.cmd.total - state.made_off;
        made_tag.push_back(state.tag);
        made_bytes.push_back(bytes);
        state.made_off += bytes;
        state.made_open++;
      end
    end
    for (int i = active.size() - 1; i >= 0; i--) begin
      if (!tags.exists(active[i]) || tags[active[i]].aborted ||
          tags[active[i]].made_off >= tags[active[i]].cmd.total)
        active.delete(i);
    end
  endfunction

  // The oldest request whose room bit is high is presented. After a transfer the bits of
  // the new cycle are read at the falling edge, as for the random order.
  task fifo_post(bit taken);
    hn_tb_be_tag state;
    int          idx;
    int          handle;
    int unsigned bytes;
    bit          cpl_before;
    for (int i = made_tag.size() - 1; i >= 0; i--) begin
      if (!tags.exists(made_tag[i]) || tags[made_tag[i]].aborted) begin
        made_tag.delete(i);
        made_bytes.delete(i);
      end
    end
    idx = -1;
    foreach (made_tag[i]) begin
      if (taken || vif.be_xfer_room[tags[made_tag[i]].func]) begin
        idx = i;
        break;
      end
    end
    if (idx < 0 || free_handles.size() == 0) begin
      vif.be_xfer_valid <= 1'b0;
      return;
    end
    state = tags[made_tag[idx]];
    bytes = made_bytes[idx];
    made_tag.delete(idx);
    made_bytes.delete(idx);
    cpl_before = state.cpl_queued;
    handle     = alloc_handle();
    build_request(state, handle, bytes);
    xfer_busy = 1;
    if (!taken) begin
      vif.be_xfer       <= xfer_cur;
      vif.be_xfer_valid <= 1'b1;
      return;
    end
    vif.be_xfer_valid <= 1'b0;
    @(negedge vif.clk);
    if (!vif.rst_n) return;
    if (vif.be_xfer_room[state.func]) begin
      vif.be_xfer       <= xfer_cur;
      vif.be_xfer_valid <= 1'b1;
    end else if (state.cpl_queued && !cpl_before) begin
      xfer_parked = 1;
      xfer_func   = state.func;
      room_parks++;
    end else begin
      made_tag.push_front(state.tag);
      made_bytes.push_front(bytes);
      state.next_off = xfer_chunk.offset;
      free_handle(handle);
      xfer_busy = 0;
      room_put_back++;
    end
  endtask

  // The back end cannot know which function the block gives a tag it does not hold, so a
  // stray request waits until every room bit is high. A tag never sent fails the test
  // unless stray_unsent is set.
  function void post_stray();
    hn_pkg::be_xfer_t request;
    int               handle;
    request = stray_q[0];
    if (!last_func.exists(request.tag) && !stray_unsent) begin
      model.fail($sformatf("back end: stray request for tag %0d, which was never sent", request.tag));
      void'(stray_q.pop_front());
      return;
    end
    for (int unsigned f = 0; f < cfg.num_func; f++) if (!vif.be_xfer_room[f]) return;
    if (free_handles.size() == 0) return;
    void'(stray_q.pop_front());
    handle               = alloc_handle();
    request.handle       = hn_pkg::HANDLE_W'(handle);
    xfer_chunk           = new();
    xfer_chunk.tag       = request.tag;
    xfer_chunk.offset    = request.offset;
    xfer_chunk.bytes     = 4 * request.len_dw;
    xfer_chunk.from_host = (request.dir == hn_pkg::DIR_FROM_HOST);
    xfer_chunk.stray     = 1;
    xfer_chunk.forbidden = $sformatf("a request for tag %0d, which the back end does not hold",
                                     request.tag);
    for (int unsigned i = 0; i < xfer_chunk.bytes; i++) buf_write_byte(handle, i, 8'h5a);
    xfer_cur  = request;
    xfer_busy = 1;
    vif.be_xfer       <= xfer_cur;
    vif.be_xfer_valid <= 1'b1;
  endfunction

  // A live tag with bytes left to request, room at the port for its function
  // and a free place in its chunk window
  function bit may_post(int idx);
    hn_tb_be_tag state;
    if (!tags.exists(active[idx])) return 0;
    state = tags[active[idx]];
    if (state.aborted || state.next_off >= state.cmd.total) return 0;
    if (chunk_window != 0 && state.chunks_open >= chunk_window) return 0;
    return vif.be_xfer_room[state.func];
  endfunction

  // Read data returns in request order, one to four cycles after the request
  task run_buf_rd();
    longint due;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.be_buf_rd_ready    <= 1'b0;
        vif.be_buf_rdata_valid <= 1'b0;
        continue;
      end
      if (vif.be_buf_rd_valid && vif.be_buf_rd_ready) begin
        if (!chunk_of.exists(vif.be_buf_rd.handle)) begin
          model.fail($sformatf(
                     "back end: buffer read of handle %0d with no chunk", vif.be_buf_rd.handle));
        end else if (chunk_of[vif.be_buf_rd.handle].forbidden != "") begin
          model.fail($sformatf("back end: buffer read of handle %0d, %s", vif.be_buf_rd.handle,
                               chunk_of[vif.be_buf_rd.handle].forbidden));
        end else if (chunk_of[vif.be_buf_rd.handle].from_host) begin
          model.fail(
              $sformatf(
              "back end: buffer read of handle %0d, a chunk from the host", vif.be_buf_rd.handle));
        end
        if (cfg.trace)
          $display(
              "[%0d] be buf rd handle %0d beat %0d",
              model.cycle,
              vif.be_buf_rd.handle,
              vif.be_buf_rd.beat
          );
        due = model.cycle + 1 + ($urandom % 4);
        if (rdata_due.size() != 0 && rdata_due[$] >= due) due = rdata_due[$] + 1;
        rdata_q.push_back(buf_beat.exists(vif.be_buf_rd.handle * 16 + vif.be_buf_rd.beat
                          ) ? buf_beat[vif.be_buf_rd.handle*16+vif.be_buf_rd.beat] : '0);
        rdata_due.push_back(due);
        model.progress();
      end
      if (rdata_due.size() != 0 && rdata_due[0] <= model.cycle + 1) begin
        vif.be_buf_rdata_valid <= 1'b1;
        vif.be_buf_rdata       <= rdata_q.pop_front();
        void'(rdata_due.pop_front());
      end else begin
        vif.be_buf_rdata_valid <= 1'b0;
      end
      vif.be_buf_rd_ready <= ($urandom % 100) < cfg.be_ready_pct;
    end
  endtask

  task run_buf_wr();
    bit [255:0] beat;
    int unsigned key;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.be_buf_wr_ready <= 1'b0;
        continue;
      end
      if (vif.be_buf_wr_valid && vif.be_buf_wr_ready) begin
        if (!chunk_of.exists(vif.be_buf_wr.handle)) begin
          model.fail($sformatf(
                     "back end: buffer write to handle %0d with no chunk", vif.be_buf_wr.handle));
        end else if (chunk_of[vif.be_buf_wr.handle].forbidden != "") begin
          model.fail($sformatf("back end: buffer write to handle %0d, %s", vif.be_buf_wr.handle,
                               chunk_of[vif.be_buf_wr.handle].forbidden));
        end else if (!chunk_of[vif.be_buf_wr.handle].from_host) begin
          model.fail(
              $sformatf(
              "back end: buffer write to handle %0d of a chunk to the host", vif.be_buf_wr.handle));
        end
        key  = vif.be_buf_wr.handle * 16 + vif.be_buf_wr.beat;
        beat = buf_beat.exists(key) ? buf_beat[key] : '0;
        for (int i = 0; i < 32; i++) begin
          if (vif.be_buf_wr.strb[i]) beat[8*i+:8] = vif.be_buf_wr.data[8*i+:8];
        end
        if (chunk_of.exists(vif.be_buf_wr.handle)) check_strobes(chunk_of[vif.be_buf_wr.handle]);
        buf_beat[key] = beat;
        model.progress();
      end
      vif.be_buf_wr_ready <= ($urandom % 100) < cfg.be_ready_pct;
    end
  endtask

  // Strobes cover the chunk's bytes only, and each byte once, so the runs of two segments
  // that share a beat are disjoint
  function void check_strobes(hn_tb_be_chunk chunk);
    int unsigned index;
    for (int i = 0; i < 32; i++) begin
      if (!vif.be_buf_wr.strb[i]) continue;
      index = 32 * vif.be_buf_wr.beat + i;
      if (index >= chunk.bytes) begin
        model.fail($sformatf("back end: buffer write of handle %0d strobes byte %0d of a %0d-byte chunk",
                             vif.be_buf_wr.handle, index, chunk.bytes));
        return;
      end
      if (chunk.written.exists(index)) begin
        model.fail($sformatf("back end: buffer write of handle %0d strobes byte %0d a second time",
                             vif.be_buf_wr.handle, index));
        return;
      end
      chunk.written[index] = 1;
    end
  endfunction

  task run_done();
    hn_tb_be_chunk chunk;
    hn_tb_be_tag   state;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.be_done_ready <= 1'b0;
        continue;
      end
      if (vif.be_done_valid && vif.be_done_ready) begin
        model.progress();
        if (cfg.trace)
          $display(
              "[%0d] be done tag %0d handle %0d error %0b",
              model.cycle,
              vif.be_done.tag,
              vif.be_done.handle,
              vif.be_done.error
          );
        if (!chunk_of.exists(vif.be_done.handle) || chunk_of[vif.be_done.handle].firmware) begin
          model.fail(
              $sformatf(
              "back end: transfer done for handle %0d with no back-end chunk", vif.be_done.handle));
        end else if (chunk_of[vif.be_done.handle].stray) begin
          chunk = chunk_of[vif.be_done.handle];
          if (chunk.tag != vif.be_done.tag || !vif.be_done.error) begin
            model.fail($sformatf(
                       "back end: Transfer done of the request for tag %0d, which the back end does not hold, names tag %0d with error flag %0b",
                       chunk.tag,
                       vif.be_done.tag,
                       vif.be_done.error
                       ));
          end
          stray_done.push_back(vif.be_done);
          free_handle(vif.be_done.handle);
        end else begin
          chunk = chunk_of[vif.be_done.handle];
          if (chunk.tag != vif.be_done.tag) begin
            model.fail($sformatf(
                       "back end: done for handle %0d names tag %0d, chunk is tag %0d",
                       vif.be_done.handle,
                       vif.be_done.tag,
                       chunk.tag
                       ));
          end
          state = tags.exists(chunk.tag) ? tags[chunk.tag] : null;
          model.chunk_end(chunk.cmd, chunk.offset, chunk.bytes, vif.be_done.error);
          if (vif.be_done.error) begin
            if (state != null) state.error = 1;
            model.chunk_error(chunk.cmd);
          end else if (chunk.from_host) begin
            // The chunk is committed, so every byte must be the host's
            for (int unsigned i = 0; i < chunk.bytes; i++) begin
              if (buf_read_byte(vif.be_done.handle, i) != chunk.cmd.pattern(chunk.offset + i)) begin
                model.fail($sformatf(
                           {
                             "back end: write data of tag %0d (function %0d SQ %0d ",
                             "CID %0d) at offset %0d is %h, host wrote %h"
                           },
                           chunk.tag,
                           chunk.cmd.func,
                           chunk.cmd.sqid,
                           chunk.cmd.cid,
                           chunk.offset + i,
                           buf_read_byte(
                               vif.be_done.handle, i
                           ),
                           chunk.cmd.pattern(
                               chunk.offset + i
                           )
                           ));
                break;
              end
            end
            model.chunk_landed(chunk.cmd, chunk.bytes);
          end
          free_handle(vif.be_done.handle);
          if (state != null) begin
            state.chunks_open--;
            if (state.made_open != 0) state.made_open--;
            if (state.all_requested && state.chunks_open == 0) queue_cpl(state);
            retire(state);
          end
        end
      end
      vif.be_done_ready <= ($urandom % 100) < cfg.be_ready_pct && !hold_done();
    end
  endtask

  // Ready is now and then low ahead of a Transfer done. A last done of a tag that meets
  // it is held for up to 16 cycles while the tag's completion is queued and sent, so that
  // the done is taken in the cycle after the completion. Any other done waits one cycle.
  int unsigned done_wait;

  function bit hold_done();
    hn_tb_be_tag state;
    if (cfg.be_done_after_cpl == 0) return 0;
    if (!vif.be_done_valid || vif.be_done_ready) begin
      done_wait = 0;
      return ($urandom % 100) < cfg.be_done_after_cpl;
    end
    if (!tags.exists(vif.be_done.tag)) return 0;
    state = tags[vif.be_done.tag];
    if (state.all_requested && state.chunks_open == 1) queue_cpl(state);
    if (!state.cpl_queued || state.cpl_sent || done_wait >= 16) return 0;
    if (vif.be_cpl_valid && vif.be_cpl_ready && vif.be_cpl.tag == vif.be_done.tag) return 0;
    done_wait++;
    return 1;
  endfunction

  // The block may take a completion while the tag's last request is still
  // offered, so a tag with a request on be_xfer is kept until it is taken
  function void retire(hn_tb_be_tag state);
    if (state.cpl_sent && state.chunks_open == 0 && !(xfer_busy && xfer_cur.tag == state.tag)) begin
      tags.delete(state.tag);
    end
  endfunction

  task run_cpl();
    hn_pkg::be_cpl_t cpl;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.be_cpl_valid <= 1'b0;
        continue;
      end
      if (cpl_busy && vif.be_cpl_valid && vif.be_cpl_ready) begin
        cpl = cpl_q.pop_front();
        cpl_busy = 0;
        if (cfg.trace) $display("[%0d] be cpl tag %0d status %h", model.cycle, cpl.tag, cpl.status);
        if (tags.exists(cpl.tag)) begin
          tags[cpl.tag].cpl_sent = 1;
          retire(tags[cpl.tag]);
        end
        model.progress();
      end
      // A completion queued with a request that waits for room is held back
      if (!cpl_busy && cpl_q.size() != 0 && ($urandom % 100) < cfg.be_ready_pct &&
          !(xfer_parked && cpl_q[0].tag == xfer_cur.tag)) begin
        cpl_busy = 1;
        vif.be_cpl       <= cpl_q[0];
        vif.be_cpl_valid <= 1'b1;
      end else if (!cpl_busy) begin
        vif.be_cpl_valid <= 1'b0;
      end
      check_aborts();
    end
  endtask

  // An abort is acknowledged once every tag it names has sent its completion
  function void check_aborts();
    bit open;
    while (abort_q.size() != 0) begin
      open = 0;
      foreach (abort_q[0].tags[i]) begin
        if (tags.exists(abort_q[0].tags[i]) && !tags[abort_q[0].tags[i]].cpl_sent) open = 1;
      end
      if (open) break;
      ack_q.push_back(abort_q[0].req);
      void'(abort_q.pop_front());
    end
  endfunction

  task run_abort();
    hn_tb_be_abort request;
    int unsigned   race_tag;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.be_abort_ready <= 1'b0;
        continue;
      end
      // In race mode a held tag completes normally in the cycle its abort is taken
      if (race_abort && vif.be_abort_valid && !vif.be_abort_ready) begin
        race_tag = vif.be_abort.tag;
        if (!vif.be_abort.whole_func && tags.exists(race_tag) && tags[race_tag].held) begin
          tags[race_tag].held = 0;
          queue_cpl(tags[race_tag]);
          // Ready is raised at the falling edge, so it meets the completion's valid
          do begin
            @(negedge vif.clk);
          end while (tags.exists(
              race_tag
          ) && !tags[race_tag].cpl_sent && vif.rst_n &&
              !(vif.be_cpl_valid && vif.be_cpl.tag == race_tag));
        end
        vif.be_abort_ready <= 1'b1;
        continue;
      end
      if (vif.be_abort_valid && vif.be_abort_ready) begin
        abort_log.push_back(vif.be_abort);
        request     = new();
        request.req = vif.be_abort;
        foreach (tags[t]) begin
          if (vif.be_abort.whole_func ? (tags[t].func == vif.be_abort.func) :
              (t == vif.be_abort.tag)) begin
            request.tags.push_back(t);
            if (!tags[t].cpl_queued) begin
              tags[t].aborted = 1;
              queue_cpl(tags[t]);
            end
          end
        end
        abort_q.push_back(request);
        if (cfg.trace)
          $display(
              "[%0d] be abort whole %0b func %0d tag %0d covers %0d tags",
              model.cycle,
              vif.be_abort.whole_func,
              vif.be_abort.func,
              vif.be_abort.tag,
              request.tags.size()
          );
        model.backend_abort(vif.be_abort);
        model.progress();
      end
      vif.be_abort_ready <= !race_abort && !abort_stall && (($urandom % 100) < cfg.be_ready_pct);
    end
  endtask

  task run_ack();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.be_abort_ack_valid <= 1'b0;
        continue;
      end
      if (ack_busy && vif.be_abort_ack_valid && vif.be_abort_ack_ready) begin
        void'(ack_q.pop_front());
        ack_busy = 0;
        model.progress();
      end
      if (!ack_busy && ack_q.size() != 0) begin
        ack_busy = 1;
        vif.be_abort_ack       <= ack_q[0];
        vif.be_abort_ack_valid <= 1'b1;
      end else if (!ack_busy) begin
        vif.be_abort_ack_valid <= 1'b0;
      end
    end
  endtask

endclass
