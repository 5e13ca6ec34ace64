// ============================================================================
// hn_tb_tests_misc.svh : doorbell stride and write error tests
// ============================================================================

  task run_misc_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_invalid_db_stride": test_invalid_db_stride();
      "top_write_error":       test_write_error();
      "top_write_error_status": test_write_error_status();
      default:                 found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Doorbell stride
  // ==========================================================================

  // The invalid doorbell cases at the build's stride, then the unused bytes between doorbells
  task test_invalid_db_stride();
    hn_tb_host pf;
    hn_tb_host vf;
    test_invalid_db();
    pf = host_of(0);
    vf = host_of(1);
    if (pf.db_stride <= 4) begin
      model.fail($sformatf("a doorbell stride of %0d bytes leaves no bytes between doorbells",
                           pf.db_stride));
      return;
    end
    doorbell_gaps(pf, 2);
    doorbell_gaps(vf, 4);
    traffic(pf, 1, 20, 6, 4);
    traffic(vf, 1, 20, 6, 4);
  endtask

  // Each unused dword after the doorbells of queues 0 to last_qid is written with a tail that SQ 1
  // would take, and reads 0. The writes are dropped: no event, no fetch and no change of SQ 1.
  task doorbell_gaps(hn_tb_host h, int unsigned last_qid);
    int              reg_events;
    int              value_events;
    longint          fetched;
    longint unsigned key;
    int unsigned     addrs[$];
    int unsigned     doorbell;
    bit       [63:0] value;
    bit       [31:0] tail;
    model.step = $sformatf("function %0d: writes between doorbells", h.func);
    key          = hn_tb_model::q_key(h.func, 1);
    fetched      = model.last_sq_read.exists(key) ? model.last_sq_read[key] : -1;
    reg_events   = fw.count_events(hn_pkg::EVT_INVALID_DB_REG, h.func);
    value_events = fw.count_events(hn_pkg::EVT_INVALID_DB_VALUE, h.func);
    tail         = (h.sqs[1].tail + 1) % h.sqs[1].size;
    for (int unsigned qid = 0; qid <= last_qid; qid++) begin
      for (int cq = 0; cq < 2; cq++) begin
        doorbell = cq ? h.cq_db(qid) : h.sq_db(qid);
        for (int unsigned offset = 4; offset < h.db_stride; offset += 4) begin
          addrs.push_back(doorbell + offset);
        end
      end
    end
    foreach (addrs[i]) h.reg_wr(addrs[i], tail);
    h.reg_wr(h.sq_db(1) + 8, {tail, tail}, 8);
    mmio.wait_writes();
    foreach (addrs[i]) begin
      h.reg_rd(addrs[i], value);
      if (value != 0) begin
        model.fail($sformatf("function %0d: unused doorbell offset %h reads %h", h.func, addrs[i],
                             value));
      end
    end
    repeat (1000) @(posedge vif.clk);
    if (fw.count_events(hn_pkg::EVT_INVALID_DB_REG, h.func) != reg_events ||
        fw.count_events(hn_pkg::EVT_INVALID_DB_VALUE, h.func) != value_events) begin
      model.fail($sformatf("function %0d: a write between doorbells posted a doorbell event",
                           h.func));
    end
    if ((model.last_sq_read.exists(key) ? model.last_sq_read[key] : -1) != fetched) begin
      model.fail($sformatf("function %0d: SQ 1 was fetched after writes between doorbells only",
                           h.func));
    end
    $display("[%0d] %s: %0d unused doorbell dwords of function %0d written and read back",
             model.cycle, cfg.test_name, addrs.size(), h.func);
  endtask

  // ==========================================================================
  // Host errors on writes
  // ==========================================================================

  // Tags of commands under test with an injected host error
  bit     error_tags[int unsigned];
  longint first_error_r = -1;

  // True when a host burst touches bytes offset to offset + bytes - 1 of the command's data
  function bit data_overlaps(hn_tb_cmd cmd, int unsigned offset, int unsigned bytes,
                             longint unsigned addr, int unsigned beats);
    longint unsigned burst_end;
    longint unsigned seg_start;
    longint unsigned low;
    longint unsigned high;
    burst_end = (addr & ~64'h1f) + 32 * beats;
    seg_start = 0;
    foreach (cmd.seg_addr[s]) begin
      low  = (offset > seg_start) ? offset : seg_start;
      high = (offset + bytes < seg_start + cmd.seg_len[s]) ? offset + bytes :
          seg_start + cmd.seg_len[s];
      if (low < high) begin
        low  = cmd.seg_addr[s] + (low - seg_start);
        high = cmd.seg_addr[s] + (high - seg_start);
        if (low < burst_end && addr < high) return 1;
      end
      seg_start += cmd.seg_len[s];
    end
    return 0;
  endfunction

  // No chunk outside a command with an injected error may end with the error flag, and none
  // may do so before the host has answered any data access with an error
  task watch_error_flags();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) continue;
      if (vif.m_rvalid && vif.m_rready && vif.m_rresp != hn_pkg::AXI_RESP_OKAY &&
          vif.m_rid[hn_pkg::M_ID_W-1-:2] == hn_pkg::MID_DATA && first_error_r < 0) begin
        first_error_r = model.cycle;
      end
      if (vif.be_done_valid && vif.be_done_ready && vif.be_done.error) begin
        if (!error_tags.exists(vif.be_done.tag)) begin
          model.fail($sformatf(
                     "transfer done with the error flag on tag %0d, which met no host error",
                     vif.be_done.tag
                     ));
        end else if (first_error_r < 0) begin
          model.fail($sformatf(
                     "transfer done with the error flag on tag %0d before any host error response",
                     vif.be_done.tag
                     ));
        end
      end
    end
  endtask

  // State of the write under test, shared with its watcher
  bit          watch_stop;
  int          watch_tag;
  bit          watch_error_known;
  int unsigned watch_late_chunks;
  int unsigned watch_late_flagged;
  int unsigned watch_late_open;
  int unsigned watch_requested_before;
  longint      watch_error_cycle;
  longint      watch_cpl_cycle;

  // Follows the chunks of one command on the back-end and host master ports. Every chunk
  // requested once a Transfer done with the error flag has been seen must end with the flag and
  // must not be read from the host.
  task watch_write_error(hn_tb_cmd cmd);
    int unsigned     late_offset[int unsigned];
    int unsigned     late_bytes [int unsigned];
    int unsigned     requested;
    longint unsigned ar_addr;
    int unsigned     ar_beats;
    while (!watch_stop) begin
      @(posedge vif.clk);

      // Tag of the command, until the tag is given to another command
      if (vif.be_cmd_valid && vif.be_cmd_ready) begin
        if (vif.be_cmd.func == cmd.func && vif.be_cmd.qid == cmd.sqid &&
            vif.be_cmd.sqe[31:16] == cmd.cid && watch_tag < 0) begin
          watch_tag = vif.be_cmd.tag;
          error_tags[watch_tag] = 1;
        end else if (int'(vif.be_cmd.tag) == watch_tag) begin
          error_tags.delete(watch_tag);
          watch_tag = -2;
        end
      end
      if (watch_tag < 0) continue;

      if (vif.be_cpl_valid && vif.be_cpl_ready && vif.be_cpl.tag == watch_tag &&
          watch_cpl_cycle < 0) begin
        watch_cpl_cycle = model.cycle;
      end

      // Requests are taken before the Transfer done of the same cycle is known
      if (vif.be_xfer_valid && vif.be_xfer_ready && vif.be_xfer.tag == watch_tag) begin
        requested++;
        if (watch_error_known) begin
          late_offset[vif.be_xfer.handle] = vif.be_xfer.offset;
          late_bytes[vif.be_xfer.handle]  = 4 * vif.be_xfer.len_dw;
          watch_late_chunks++;
        end
      end

      if (vif.m_arvalid && vif.m_arready) begin
        ar_addr  = vif.m_araddr;
        ar_beats = vif.m_arlen + 1;
        foreach (late_offset[handle]) begin
          if (data_overlaps(cmd, late_offset[handle], late_bytes[handle], ar_addr, ar_beats)) begin
            model.fail($sformatf(
                       {
                         "host read at %h of %0d beats for the chunk at offset %0d of tag %0d, ",
                         "requested after the error"
                       },
                       ar_addr,
                       ar_beats,
                       late_offset[handle],
                       watch_tag
                       ));
          end
        end
      end

      if (vif.be_done_valid && vif.be_done_ready && vif.be_done.tag == watch_tag) begin
        if (late_offset.exists(vif.be_done.handle)) begin
          if (!vif.be_done.error) begin
            model.fail($sformatf(
                       {
                         "chunk at offset %0d of tag %0d, requested after the error, ended ",
                         "without the error flag"
                       },
                       late_offset[vif.be_done.handle],
                       watch_tag
                       ));
          end else begin
            watch_late_flagged++;
          end
          late_offset.delete(vif.be_done.handle);
          late_bytes.delete(vif.be_done.handle);
        end
        if (vif.be_done.error && !watch_error_known) begin
          watch_error_known      = 1;
          watch_requested_before = requested;
          watch_error_cycle      = model.cycle;
        end
      end
      watch_late_open = late_offset.size();
    end
  endtask

  // One write command whose data page bad_page answers every read with resp
  task write_error_case(hn_tb_host h, int unsigned sqid, int unsigned bytes, prp_form_e form,
                        int unsigned bad_page, bit [1:0] resp);
    hn_tb_cmd    cmd;
    int unsigned expected_late;
    model.step = $sformatf(
        "write of %0d bytes with error response %0d on page %0d", bytes, resp, bad_page);
    cmd = h.io_cmd(sqid, 8'h01, bytes, form, 0);
    cmd.exp_sc = hn_pkg::SC_DATA_XFER_ERROR;
    mem.inject_error(cmd.pages[bad_page].base, resp);
    watch_stop             = 0;
    watch_tag              = -1;
    watch_error_known      = 0;
    watch_late_chunks      = 0;
    watch_late_flagged     = 0;
    watch_late_open        = 0;
    watch_requested_before = 0;
    watch_error_cycle      = -1;
    watch_cpl_cycle        = -1;
    fork
      watch_write_error(cmd);
    join_none

    h.submit(cmd);
    h.wait_done(cmd);
    watch_stop = 1;
    @(posedge vif.clk);
    if (watch_tag >= 0) error_tags.delete(watch_tag);
    mem.clear_errors();

    // With at most the window open, the error is seen before the request after the window
    expected_late = 0;
    if (backend.chunk_window != 0) begin
      expected_late = bytes / 512 - (bad_page * 4096 / 512 + backend.chunk_window);
    end
    $display("[%0d] %s: %0d of %0d chunks requested after the error, %0d of them flagged",
             model.cycle, cfg.test_name, watch_late_chunks, bytes / 512, watch_late_flagged);
    if (watch_tag == -1) begin
      model.fail("the write command with a host error never reached the back end");
    end
    if (!watch_error_known) model.fail("no chunk of the write command ended with the error flag");
    if (watch_late_open != 0) begin
      model.fail($sformatf("%0d chunks requested after the error got no transfer done",
                           watch_late_open));
    end
    if (watch_late_chunks < expected_late) begin
      model.fail($sformatf(
                 "only %0d chunks requested after the error (%0d before it), expected at least %0d",
                 watch_late_chunks,
                 watch_requested_before,
                 expected_late
                 ));
    end
  endtask

  // The back end completes every command with Success, so Data Transfer Error in the CQE must be
  // the block's own status, taken whether the completion came after the error or ahead of it
  task test_write_error_status();
    hn_tb_host h;
    fw.assign_vf(1, 4, 4);
    h = host_of(1);
    h.enable();
    h.create_cq(1, 64, 1, 1);
    h.create_sq(1, 16, 1);
    fork
      watch_error_flags();
    join_none
    backend.cpl_success = 1;

    // Completion once every chunk is done, so after the error
    cfg.be_early_cpl     = 0;
    backend.chunk_window = 2;
    write_error_case(h, 1, 8 * 4096, PRP_LIST, 1, hn_pkg::AXI_RESP_SLVERR);
    if (watch_cpl_cycle < watch_error_cycle) begin
      model.fail($sformatf("completion at cycle %0d came ahead of the error at cycle %0d",
                           watch_cpl_cycle, watch_error_cycle));
    end

    // Completion as soon as the last chunk is requested, error on the last page
    cfg.be_early_cpl     = 100;
    backend.chunk_window = 0;
    write_error_case(h, 1, 4 * 4096, PRP_LIST, 3, hn_pkg::AXI_RESP_DECERR);
    if (watch_cpl_cycle < 0 || watch_cpl_cycle > watch_error_cycle) begin
      model.fail($sformatf("completion at cycle %0d did not come ahead of the error at cycle %0d",
                           watch_cpl_cycle, watch_error_cycle));
    end
    $display("[%0d] %s: completion %0d cycles ahead of the error in the second case", model.cycle,
             cfg.test_name, watch_error_cycle - watch_cpl_cycle);
    backend.cpl_success = 0;
    cfg.be_early_cpl = 50;
    traffic(h, 1, 20, 8, 8);
  endtask

  task test_write_error();
    hn_tb_host h;
    fw.assign_vf(1, 4, 4);
    h = host_of(1);
    h.enable();
    h.create_cq(1, 64, 1, 1);
    h.create_sq(1, 16, 1);
    h.create_sq(2, 32, 1);
    fork
      watch_error_flags();
    join_none
    io_one(h, 1, 8'h01, 8192, 0);

    // Two chunks of a tag open at once, so most of each command is requested after its error
    backend.chunk_window = 2;
    write_error_case(h, 1, 16 * 4096, PRP_LIST, 1, hn_pkg::AXI_RESP_SLVERR);
    write_error_case(h, 1, 8 * 4096, PRP_LIST, 0, hn_pkg::AXI_RESP_DECERR);
    write_error_case(h, 1, 2 * 4096, PRP_TWO, 1, hn_pkg::AXI_RESP_SLVERR);

    // The same beside clean traffic on another SQ
    fork
      traffic(h, 2, 60, 12, 8);
      begin
        write_error_case(h, 1, 12 * 4096, PRP_CHAIN, 2, hn_pkg::AXI_RESP_DECERR);
        write_error_case(h, 1, 4 * 4096, PRP_LIST, 3, hn_pkg::AXI_RESP_SLVERR);
      end
    join
    backend.chunk_window = 0;

    // The queue keeps working
    traffic(h, 1, 20, 8, 8);
  endtask
