// ============================================================================
// hn_tb_tests_mix.svh : mixed random traffic with resets, holds and limits
// ============================================================================

  task run_mix_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_mix": test_mix();
      default:   found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned MixVfs          = 5;
  localparam int unsigned MixVfQueues     = 4;
  localparam int unsigned MixVfVectors    = 3;
  localparam longint      MixMaskMargin   = 100;
  localparam longint      MixMaskEarly    = 1000;
  localparam longint      MixMsgWait      = 3000;
  localparam longint      MixHoldWait     = 5000;
  localparam int unsigned MixTimeout      = 6000;
  localparam longint      MixDrainLimit   = 200000;
  localparam longint      MixEventWait    = 40000;

  // FW_SLOT_LIMIT: reset value, one slot each, no bound, above the pool and uneven
  localparam bit [31:0] MixSlotValues[6] = '{
      32'h0018_0408, 32'h0001_0101, 32'h0000_0000, 32'h003f_1f1f, 32'h0001_0002, 32'h0028_0310
  };
  localparam bit [31:0] MixSlotFields = 32'h003f_1f1f;

  // Length of the mixed phase, the progress bound and the longest read hold, from plusargs
  longint      mix_cycles;
  longint      mix_bound;
  longint      mix_hold_max;

  // Roles of the functions
  int unsigned mix_funcs[$];
  int unsigned mix_flr_func;
  int unsigned mix_cc_func;
  int unsigned mix_irq_func;
  int unsigned mix_queue_func;

  // Streams and actors
  bit          mix_over;
  bit          mix_stop_sq[longint unsigned];
  int unsigned mix_sq_running[longint unsigned];
  bit          mix_stop_admin[int unsigned];
  int unsigned mix_admin_running[int unsigned];
  int unsigned mix_actors;
  bit          mix_resetting[int unsigned];
  longint      mix_active_since[int unsigned];
  bit [31:0]   mix_slot_limit;

  // The host's read hold, shared by the hold actor and the resets
  semaphore    mix_hold_lock;

  // Commands taken back by a reset or a deletion, with a digest of their data pages
  hn_tb_cmd    mix_taken[$];
  bit [31:0]   mix_digest[$];

  // Figures
  int unsigned mix_flrs;
  int unsigned mix_cc_resets;
  int unsigned mix_deletions;
  int unsigned mix_masks;
  int unsigned mix_holds;
  int unsigned mix_limit_writes;
  int unsigned mix_timeouts;
  int unsigned mix_host_aborts;
  int unsigned mix_admin_done;
  int unsigned mix_deleted_open;
  int unsigned mix_pending_seen;
  int unsigned mix_reset_holds;
  int unsigned mix_storms;
  int unsigned mix_storm_aborts;
  longint      mix_worst_gap[int unsigned];

  // ==========================================================================
  // Set-up
  // ==========================================================================

  // I/O queues of one function: the primary has one I/O queue pair, a VF three SQs on two CQs
  task mix_queues(hn_tb_host h);
    h.create_cq(1, 64, 1, 1);
    h.create_sq(1, 32, 1, $urandom % 4);
    if (h.func == 0) return;
    h.create_sq(2, 16, 1, $urandom % 4);
    h.create_cq(2, 32, 2, 1);
    h.create_sq(3, 16, 2, $urandom % 4);
  endtask

  function int unsigned mix_sq_count(int unsigned func);
    return (func == 0) ? 1 : 3;
  endfunction

  task mix_start(hn_tb_host h);
    for (int unsigned q = 1; q <= mix_sq_count(h.func); q++) mix_start_sq(h, q);
    mix_stop_admin[h.func] = 0;
    fork
      mix_admin(h);
    join_none
    mix_resetting[h.func]    = 0;
    mix_active_since[h.func] = model.cycle;
  endtask

  task mix_start_sq(hn_tb_host h, int unsigned sqid);
    longint unsigned key;
    key = hn_tb_model::q_key(h.func, sqid);
    mix_stop_sq[key] = 0;
    fork
      mix_stream(h, sqid);
    join_none
  endtask

  // Stops the streams of one function and returns once none will submit again
  task mix_halt(int unsigned func);
    longint unsigned key;
    for (int unsigned q = 1; q <= mix_sq_count(func); q++) begin
      mix_stop_sq[hn_tb_model::q_key(func, q)] = 1;
    end
    mix_stop_admin[func] = 1;
    for (int unsigned q = 1; q <= mix_sq_count(func); q++) begin
      key = hn_tb_model::q_key(func, q);
      while (mix_sq_running.exists(key) && mix_sq_running[key] != 0) @(posedge vif.clk);
    end
    while (mix_admin_running.exists(func) && mix_admin_running[func] != 0) @(posedge vif.clk);
  endtask

  task mix_halt_sq(int unsigned func, int unsigned sqid);
    longint unsigned key;
    key = hn_tb_model::q_key(func, sqid);
    mix_stop_sq[key] = 1;
    while (mix_sq_running.exists(key) && mix_sq_running[key] != 0) @(posedge vif.clk);
  endtask

  // ==========================================================================
  // Streams
  // ==========================================================================

  // Random reads, writes and flushes on one SQ. A command is built only when the host sees
  // room in the SQ, so a stream never blocks in the driver and stops at once.
  task mix_stream(hn_tb_host h, int unsigned sqid);
    hn_tb_cmd        open_q[$];
    hn_tb_cmd        cmd;
    hn_tb_hq         sq;
    longint unsigned key;
    int unsigned     depth;
    int unsigned     bytes;
    int unsigned     offset;
    int unsigned     room;
    bit        [7:0] opcode;
    key = hn_tb_model::q_key(h.func, sqid);
    if (!mix_sq_running.exists(key)) mix_sq_running[key] = 0;
    mix_sq_running[key]++;
    sq    = h.sqs[sqid];
    depth = 1 + $urandom % 3;
    while (!mix_stop_sq[key]) begin
      for (int i = open_q.size() - 1; i >= 0; i--) begin
        if (open_q[i].completed) begin
          h.release_cmd(open_q[i]);
          open_q.delete(i);
        end
      end
      room = (sq.head + sq.size - sq.tail - 1) % sq.size;
      if (open_q.size() >= depth || room == 0) begin
        @(posedge vif.clk);
        continue;
      end

      // Mostly up to 4 KiB, now and then up to 16 KiB through a long or chained list
      bytes = 512 * (1 + $urandom % 8);
      if (($urandom % 16) == 0) bytes = 512 * (9 + $urandom % 24);
      offset = (($urandom % 3) == 0) ? 0 : 4 * ($urandom % 1024);
      case ($urandom % 8)
        0:       opcode = 8'h00;
        1, 2, 3: opcode = 8'h01;
        default: opcode = 8'h02;
      endcase
      cmd = h.io_cmd(sqid, opcode, bytes,
                     hn_tb_host::fit_form(bytes, offset, prp_form_e'($urandom % 4)), offset);
      h.submit(cmd);
      open_q.push_back(cmd);
      repeat ($urandom % 64) @(posedge vif.clk);
    end
    mix_sq_running[key]--;
  endtask

  // Admin commands that firmware answers: Identify with data at a dword offset, Get
  // Features and an opcode firmware does not know
  task mix_admin(hn_tb_host h);
    hn_tb_cmd    cmd;
    int unsigned func;
    int unsigned gap;
    func = h.func;
    if (!mix_admin_running.exists(func)) mix_admin_running[func] = 0;
    mix_admin_running[func]++;
    while (!mix_stop_admin[func]) begin
      gap = 500 + $urandom % 2000;
      for (int unsigned i = 0; i < gap && !mix_stop_admin[func]; i++) @(posedge vif.clk);
      if (mix_stop_admin[func]) break;
      case ($urandom % 4)
        0: begin
          cmd = h.admin_cmd(8'h06);
          cmd.sqe_dw[10] = 1;
          h.build_data(cmd, 4096, DIR_TO, PRP_TWO, 4 * ($urandom % 1024));
        end
        1: begin
          cmd = h.admin_cmd(8'h0a);
          cmd.sqe_dw[10] = 8'h07;
        end
        2: begin
          cmd = h.admin_cmd(8'h0a);
          cmd.sqe_dw[10] = 8'h01;
        end
        default: begin
          cmd = h.admin_cmd(8'hc5);
          cmd.exp_sc = hn_pkg::SC_INVALID_OPCODE;
        end
      endcase
      h.submit(cmd);
      while (!cmd.completed && !mix_stop_admin[func]) @(posedge vif.clk);
      if (cmd.completed) begin
        mix_admin_done++;
        h.release_cmd(cmd);
      end
    end
    mix_admin_running[func]--;
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================

  function int unsigned mix_open_of_sq(int unsigned func, int unsigned sqid);
    mix_open_of_sq = 0;
    foreach (model.open_cmds[k]) begin
      if (model.open_cmds[k].func == func && model.open_cmds[k].sqid == sqid) mix_open_of_sq++;
    end
  endfunction

  // Admin commands wait for the one firmware model of every function, so only I/O counts
  function int unsigned mix_open_of(int unsigned func);
    mix_open_of = 0;
    foreach (model.open_cmds[k]) begin
      if (model.open_cmds[k].func == func && model.open_cmds[k].sqid != 0) mix_open_of++;
    end
  endfunction

  // Open commands of one function and their tags in the back end, for a failure report
  function void mix_describe(int unsigned func);
    foreach (model.open_cmds[k]) begin
      if (model.open_cmds[k].func != func) continue;
      $display("  open: SQ %0d CID %0d entry %0d opcode %h, %0d bytes, submitted at %0d, dispatched %0b",
               model.open_cmds[k].sqid, model.open_cmds[k].cid, model.open_cmds[k].sq_index,
               model.open_cmds[k].opcode, model.open_cmds[k].total,
               model.open_cmds[k].submit_cycle, model.open_cmds[k].dispatched);
    end
    foreach (backend.tags[t]) begin
      if (backend.tags[t].func != func) continue;
      $display("  back end: tag %0d SQ %0d requested %0d, %0d chunks open, all requested %0b, completion queued %0b sent %0b, held %0b, aborted %0b",
               t, backend.tags[t].qid, backend.tags[t].next_off, backend.tags[t].chunks_open,
               backend.tags[t].all_requested, backend.tags[t].cpl_queued, backend.tags[t].cpl_sent,
               backend.tags[t].held, backend.tags[t].aborted);
    end
    $display("  %s, FW_SLOT_LIMIT %h", backend.describe(), mix_slot_limit);
    $display("  host memory: %0d reads and %0d writes outstanding, hold of function %0d issued at %0d back at %0d",
             axi.rd_outstanding, axi.wr_outstanding, axi.hold_func, axi.held_issued, axi.held_back);
  endfunction

  // Every function outside a reset with commands open completes one within the bound
  task mix_progress_watch();
    longint last;
    longint gap;
    forever begin
      repeat (100) @(posedge vif.clk);
      foreach (mix_funcs[i]) begin
        automatic int unsigned f = mix_funcs[i];
        if (mix_resetting[f] || mix_open_of(f) == 0) begin
          mix_active_since[f] = model.cycle;
          continue;
        end
        last = mix_active_since[f];
        if (model.last_io_cpl.exists(f) && model.last_io_cpl[f] > last) last = model.last_io_cpl[f];
        gap = model.cycle - last;
        if (gap > mix_worst_gap[f]) mix_worst_gap[f] = gap;
        if (gap > mix_bound) begin
          mix_describe(f);
          model.fail($sformatf(
                     "function %0d has %0d I/O commands open and completed none for %0d cycles, bound %0d (step: %s)",
                     f, mix_open_of(f), gap, mix_bound, model.step));
          mix_active_since[f] = model.cycle;
        end
      end
    end
  endtask

  function bit [31:0] mix_pages_digest(hn_tb_cmd cmd);
    bit [31:0] digest;
    digest = 32'h811c_9dc5;
    foreach (cmd.pages[p]) begin
      for (longint unsigned a = cmd.pages[p].base; a < cmd.pages[p].base + cmd.pages[p].size;
           a++) begin
        digest = (digest ^ 32'(model.mem.rd8(a))) * 32'h0100_0193;
      end
    end
    return digest;
  endfunction

  // Data pages of commands to the host that were taken back are written no more
  function void mix_keep_taken(hn_tb_cmd cmds[$]);
    foreach (cmds[i]) begin
      if (cmds[i].dir != DIR_TO) continue;
      model.check_guard(cmds[i]);
      mix_taken.push_back(cmds[i]);
      mix_digest.push_back(mix_pages_digest(cmds[i]));
    end
  endfunction

  function void mix_check_taken();
    foreach (mix_taken[i]) begin
      if (mix_pages_digest(mix_taken[i]) != mix_digest[i]) begin
        model.fail($sformatf(
                   "data pages of function %0d SQ %0d CID %0d were written after the command was taken back",
                   mix_taken[i].func, mix_taken[i].sqid, mix_taken[i].cid));
      end
    end
  endfunction

  function int unsigned mix_func_aborts(int unsigned func);
    mix_func_aborts = 0;
    foreach (backend.abort_log[i]) begin
      if (backend.abort_log[i].whole_func && backend.abort_log[i].func == func) mix_func_aborts++;
    end
  endfunction

  task mix_check_slot_limit(string when);
    bit [31:0] value;
    fw.rd(hn_regs_pkg::FW_SLOT_LIMIT, value);
    if ((value & MixSlotFields) != mix_slot_limit) begin
      model.fail($sformatf("FW_SLOT_LIMIT reads %h %s, %h was written", value, when,
                           mix_slot_limit));
    end
  endtask

  // Firmware drains events between admin commands, and a queue deletion can keep it for
  // thousands of cycles, so events are waited for longer than in the reset tests
  task mix_wait_event(int unsigned code, int unsigned func, int seen, string what);
    longint waited;
    waited = 0;
    while (fw.count_events(code, func) <= seen && waited < MixEventWait) begin
      @(posedge vif.clk);
      waited++;
    end
    if (fw.count_events(code, func) <= seen)
      model.fail($sformatf("no event %0d for function %0d %0d cycles %s", code, func, waited, what));
  endtask

  task mix_reset_events(int unsigned func, int unsigned start_code, int start_seen,
                        int done_seen, bit [1:0] kind);
    mix_wait_event(start_code, func, start_seen, "after its reset started");
    mix_wait_event(hn_pkg::EVT_RESET_DONE, func, done_seen, "after its reset ended");
    if (last_info(hn_pkg::EVT_RESET_DONE, func) != int'(kind)) begin
      model.fail($sformatf("EVT_RESET_DONE of function %0d has info %h, expected kind %0d", func,
                           last_info(hn_pkg::EVT_RESET_DONE, func), kind));
    end
  endtask

  // Forgets a function after its reset ended, with its commands as taken back
  task mix_forget(int unsigned func);
    hn_tb_cmd taken[$];
    model.retire_function(func, taken);
    mix_keep_taken(taken);
    model.clear_irq(func);
    forget_function(func);
  endtask

  // ==========================================================================
  // Read holds
  // ==========================================================================

  // Holds one read of the function when the hold is free, so that its reset meets the read
  task mix_hold_own(int unsigned func, output bit holding);
    longint armed;
    holding = 0;
    if (($urandom % 2) == 0 || !mix_hold_lock.try_get()) return;
    armed = model.cycle;
    axi.hold_read(func, read_kind_e'($urandom % 3), 500 + $urandom % (mix_hold_max - 499), armed);
    while (axi.held_issued < 0 && model.cycle < armed + MixHoldWait) @(posedge vif.clk);
    if (axi.held_issued < 0) begin
      axi.hold_func = -1;
      mix_hold_lock.put();
      return;
    end
    holding = 1;
    mix_holds++;
    mix_reset_holds++;
  endtask

  task mix_hold_end(bit holding);
    if (!holding) return;
    if (axi.held_back < 0) model.fail("a held read of a reset function is still out after the reset");
    while (axi.held_back < 0) @(posedge vif.clk);
    mix_hold_lock.put();
  endtask

  // ==========================================================================
  // Actors
  // ==========================================================================

  task mix_pause(longint low, longint high);
    longint finish_at;
    finish_at = model.cycle + low + $urandom % (high - low + 1);
    while (model.cycle < finish_at && !mix_over) @(posedge vif.clk);
  endtask

  // FLR of one VF, its streams stopped at the strobe
  task mix_flr_actor();
    hn_tb_host   h;
    bit          holding;
    int unsigned func;
    int unsigned cycles;
    int unsigned aborts;
    int          seen_start;
    int          seen_done;
    func = mix_flr_func;
    mix_pause(3000, 8000);
    while (!mix_over) begin
      mix_hold_own(func, holding);
      mix_resetting[func] = 1;
      model.step = $sformatf("FLR of function %0d in traffic", func);
      seen_start = fw.count_events(hn_pkg::EVT_FLR, func);
      seen_done = fw.count_events(hn_pkg::EVT_RESET_DONE, func);
      aborts = mix_func_aborts(func);
      for (int unsigned q = 1; q <= mix_sq_count(func); q++) begin
        mix_stop_sq[hn_tb_model::q_key(func, q)] = 1;
      end
      mix_stop_admin[func] = 1;
      host[func].alive = 0;
      model.fence(func);
      dma_fence[func] = model.cycle;
      flr(func, cycles);
      $display("[%0d] %s: FLR of function %0d took %0d cycles", model.cycle, cfg.test_name, func,
               cycles);
      mix_flrs++;
      mix_halt(func);
      check_quiet(func, "FLR");
      mix_hold_end(holding);
      mix_reset_events(func, hn_pkg::EVT_FLR, seen_start, seen_done, hn_regs_pkg::RESET_KIND_FLR);
      if (mix_func_aborts(func) != aborts + 1) begin
        model.fail($sformatf("FLR of function %0d sent %0d whole-function aborts, expected one",
                             func, mix_func_aborts(func) - aborts));
      end
      mix_check_slot_limit($sformatf("after the FLR of function %0d", func));
      dma_fence.delete(func);
      mix_forget(func);
      h = host_of(func);
      h.enable();
      mix_queues(h);
      mix_start(h);
      mix_pause(4000, 10000);
    end
    mix_actors--;
  endtask

  // CC.EN 1 to 0 of another VF, fenced from the cycle the write is taken
  task mix_cc_actor();
    hn_tb_host   h;
    bit          holding;
    int unsigned func;
    int unsigned aborts;
    int          seen_start;
    int          seen_done;
    bit   [63:0] cc;
    bit   [63:0] csts;
    longint      start;
    func = mix_cc_func;
    mix_pause(3000, 8000);
    while (!mix_over) begin
      mix_hold_own(func, holding);
      h = host[func];
      mix_resetting[func] = 1;
      model.step = $sformatf("controller reset of function %0d in traffic", func);
      seen_start = fw.count_events(hn_pkg::EVT_CC_DISABLE, func);
      seen_done = fw.count_events(hn_pkg::EVT_RESET_DONE, func);
      aborts = mix_func_aborts(func);
      for (int unsigned q = 1; q <= mix_sq_count(func); q++) begin
        mix_stop_sq[hn_tb_model::q_key(func, q)] = 1;
      end
      mix_stop_admin[func] = 1;
      h.reg_rd(hn_regs_pkg::REG_CC, cc);
      h.alive = 0;
      start = model.cycle;
      h.reg_wr(hn_regs_pkg::REG_CC, cc[31:0] & ~(32'h1 << hn_regs_pkg::CC_EN_BIT));
      model.fence(func);
      dma_fence[func] = model.cycle;
      do begin
        h.reg_rd(hn_regs_pkg::REG_CSTS, csts);
      end while (csts[hn_regs_pkg::CSTS_RDY_BIT] && model.cycle - start < 300000);
      if (csts[hn_regs_pkg::CSTS_RDY_BIT]) begin
        model.fatal($sformatf("CSTS.RDY of function %0d stays 1 after CC.EN 1 to 0", func));
      end
      $display("[%0d] %s: controller reset of function %0d took %0d cycles", model.cycle,
               cfg.test_name, func, model.cycle - start);
      mix_cc_resets++;
      mix_halt(func);
      mix_check_slot_limit($sformatf("after the controller reset of function %0d", func));
      check_quiet(func, "controller reset");
      mix_hold_end(holding);
      check_after_ctrl_reset(h);
      mix_reset_events(func, hn_pkg::EVT_CC_DISABLE, seen_start, seen_done,
                       hn_regs_pkg::RESET_KIND_CC);
      if (mix_func_aborts(func) != aborts + 1) begin
        model.fail($sformatf(
                   "controller reset of function %0d sent %0d whole-function aborts, expected one",
                   func, mix_func_aborts(func) - aborts));
      end
      dma_fence.delete(func);
      mix_forget(func);
      h = host_of(func);
      h.enable();
      mix_queues(h);
      mix_start(h);
      mix_pause(4000, 10000);
    end
    mix_actors--;
  endtask

  // Deletion and re-creation of an SQ with commands in flight, or of an SQ and its CQ
  task mix_queue_actor();
    hn_tb_host       h;
    hn_tb_cmd        taken[$];
    hn_tb_cmd        burst[$];
    int unsigned     room;
    longint          waited;
    int unsigned     func;
    int unsigned     sqid;
    int              seen_db;
    longint unsigned key;
    func = mix_queue_func;
    h = host[func];
    mix_pause(2000, 6000);
    while (!mix_over) begin
      sqid = ($urandom % 2) ? 2 : 3;
      model.step = $sformatf("deletion of function %0d SQ %0d in traffic", func, sqid);
      mix_halt_sq(func, sqid);

      // The stream's commands end first, because firmware waits for the deletion and the
      // deletion for every command fetched from the SQ
      waited = 0;
      while (mix_open_of_sq(func, sqid) != 0 && waited < MixDrainLimit) begin
        @(posedge vif.clk);
        waited++;
      end
      if (mix_open_of_sq(func, sqid) != 0) begin
        mix_describe(func);
        model.fail($sformatf("function %0d SQ %0d still has %0d commands open %0d cycles after its stream stopped",
                             func, sqid, mix_open_of_sq(func, sqid), waited));
      end

      // Doorbells just ahead of the deletion, fetched or not by its start
      burst.delete();
      room = (h.sqs[sqid].head + h.sqs[sqid].size - h.sqs[sqid].tail - 1) % h.sqs[sqid].size;
      if (room > 6) room = 6;
      room = $urandom % (room + 1);
      for (int unsigned n = 0; n < room; n++) begin
        burst.push_back(h.io_cmd(sqid, ($urandom % 2) ? 8'h02 : 8'h01, 512 * (1 + $urandom % 8),
                                 PRP_LIST, 4 * ($urandom % 1024)));
      end
      if (burst.size() != 0) h.submit_burst(burst);
      h.delete_sq(sqid);
      taken.delete();
      foreach (model.open_cmds[k]) begin
        if (model.open_cmds[k].func == func && model.open_cmds[k].sqid == sqid)
          taken.push_back(model.open_cmds[k]);
      end
      forget_sq(func, sqid);
      mix_keep_taken(taken);
      seen_db = fw.count_events(hn_pkg::EVT_INVALID_DB_REG, func);
      h.reg_wr(h.sq_db(sqid), 1);
      mix_wait_event(hn_pkg::EVT_INVALID_DB_REG, func, seen_db, "after a doorbell to the deleted SQ");
      if (sqid == 3) begin
        h.delete_cq(2);
        h.create_cq(2, 32, 2, 1);
      end
      h.create_sq(sqid, 16, (sqid == 3) ? 2 : 1, $urandom % 4);
      mix_deletions++;
      mix_deleted_open += taken.size();
      $display("[%0d] %s: function %0d SQ %0d%s deleted with %0d commands open, %0d rung just ahead, and created again",
               model.cycle, cfg.test_name, func, sqid, (sqid == 3) ? " and CQ 2" : "",
               taken.size(), burst.size());
      mix_start_sq(h, sqid);
      mix_pause(3000, 8000);
    end
    mix_actors--;
  endtask

  // Vector mask or Function Mask held for a while in traffic
  task mix_irq_actor();
    hn_tb_host   h;
    int unsigned func;
    int unsigned vectors[$];
    bit          by_vector;
    longint      wide_from;
    longint      narrow_from;
    longint      narrow_to;
    longint      sent [$];
    int unsigned events;
    bit   [63:0] pba;
    func = mix_irq_func;
    h = host[func];
    mix_pause(1000, 4000);
    while (!mix_over) begin
      by_vector = $urandom % 3 != 0;
      vectors.delete();
      if (by_vector) vectors.push_back(1 + $urandom % 2);
      else for (int unsigned v = 0; v < MixVfVectors; v++) vectors.push_back(v);
      model.step = by_vector ? $sformatf("function %0d vector %0d masked", func, vectors[0]) :
          $sformatf("function %0d Function Mask set", func);
      wide_from = model.cycle - MixMaskEarly;
      if (by_vector) set_vector_mask(func, vectors[0], 1);
      else begin
        vif.cfg_msix_fmask[func] <= 1'b1;
        @(posedge vif.clk);
      end
      narrow_from = model.cycle + MixMaskMargin;
      mix_pause(1500, 3500);
      repeat (MixMaskMargin) @(posedge vif.clk);

      // A vector with an event surely seen masked reads pending
      read_pba(func, pba);
      foreach (vectors[i]) begin
        events = model.irq_events_in(hn_tb_model::q_key(func, vectors[i]), narrow_from,
                                     model.cycle - MixMaskMargin);
        if (events != 0) mix_pending_seen++;
        if (events != 0 && !pba[vectors[i]]) begin
          model.fail($sformatf("PBA of function %0d reads %h with %0d events on masked vector %0d",
                               func, pba, events, vectors[i]));
        end
      end
      sent.delete();
      foreach (vectors[i]) begin
        sent.push_back(model.msg_count.exists(hn_tb_model::q_key(func, vectors[i])) ?
                       model.msg_count[hn_tb_model::q_key(func, vectors[i])] : 0);
      end
      narrow_to = model.cycle - MixMaskMargin;
      if (by_vector) set_vector_mask(func, vectors[0], 0);
      else begin
        vif.cfg_msix_fmask[func] <= 1'b0;
        @(posedge vif.clk);
      end
      foreach (vectors[i]) begin
        model.irq_window(func, vectors[i], wide_from, narrow_from, narrow_to,
                         model.cycle + MixMaskMargin);
      end
      mix_masks++;

      // Each vector with an event seen masked sends its message at the unmask
      foreach (vectors[i]) begin
        automatic longint unsigned k = hn_tb_model::q_key(func, vectors[i]);
        longint waited;
        events = model.irq_events_in(k, narrow_from, narrow_to);
        if (events == 0) continue;
        waited = 0;
        while ((!model.msg_count.exists(k) || model.msg_count[k] == sent[i]) &&
               waited < MixMsgWait) begin
          @(posedge vif.clk);
          waited++;
        end
        if (!model.msg_count.exists(k) || model.msg_count[k] == sent[i]) begin
          model.fail($sformatf(
                     "function %0d vector %0d sent no message %0d cycles after its unmask, %0d events while masked",
                     func, vectors[i], MixMsgWait, events));
        end
      end
      mix_pause(2000, 5000);
    end
    mix_actors--;
  endtask

  // A command withheld by the back end, aborted by the timeout or by a host Abort
  task mix_abort_actor();
    hn_tb_cmd    victim;
    bit   [31:0] dw0;
    int          tag;
    int unsigned aborts;
    int unsigned func;
    bit          by_timeout;
    longint      waited;
    mix_pause(2000, 6000);
    while (!mix_over) begin
      if (($urandom % 3) == 0) begin
        mix_timeout_storm();
        mix_pause(2000, 5000);
        continue;
      end
      by_timeout = $urandom % 2;
      func = by_timeout ? 0 : mix_irq_func;
      model.step = $sformatf("%s of a withheld command of function %0d",
                             by_timeout ? "timeout" : "host Abort", func);
      tag = -1;
      backend.hold_func_next = func;
      waited = 0;
      while (tag < 0 && waited < 20000) begin
        @(posedge vif.clk);
        waited++;
        foreach (backend.tags[t]) begin
          if (backend.tags[t].held && backend.tags[t].func == func && backend.tags[t].cmd != null &&
              !backend.tags[t].aborted)
            tag = t;
        end
      end
      if (tag < 0) begin
        backend.hold_func_next = -1;
        model.fail($sformatf("no command of function %0d reached the back end in %0d cycles", func,
                             waited));
        break;
      end
      victim = backend.tags[tag].cmd;
      victim.exp_sct = 3'h0;
      victim.exp_sc  = hn_pkg::SC_ABORT_REQUESTED;
      aborts = backend.abort_log.size();
      if (by_timeout) begin
        fw.wr(hn_regs_pkg::FW_TIMEOUT, MixTimeout);
      end else begin
        host_abort(host[func], victim, dw0);
        if (dw0[0]) model.fail("host Abort reports its withheld target as not aborted");
      end
      waited = 0;
      while (!victim.completed && waited < MixTimeout + 2 * cfg.num_tags + 20000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (by_timeout) fw.wr(hn_regs_pkg::FW_TIMEOUT, 0);
      if (!victim.completed) begin
        model.fail($sformatf("withheld function %0d SQ %0d CID %0d not aborted after %0d cycles",
                             func, victim.sqid, victim.cid, waited));
        break;
      end
      begin
        bit found;
        found = 0;
        for (int i = aborts; i < backend.abort_log.size(); i++) begin
          if (!backend.abort_log[i].whole_func && backend.abort_log[i].tag == tag) found = 1;
        end
        if (!found) model.fail($sformatf("no single-tag abort of the withheld tag %0d", tag));
      end
      if (by_timeout) begin
        bit     named;
        longint waited_event;
        named = 0;
        waited_event = 0;
        while (!named && waited_event < MixEventWait) begin
          foreach (fw.events[i]) begin
            if (fw.events[i].code == hn_pkg::EVT_CMD_TIMEOUT && fw.events[i].func == func &&
                fw.events[i].info == tag)
              named = 1;
          end
          if (!named) begin
            repeat (10) @(posedge vif.clk);
            waited_event += 10;
          end
        end
        if (!named) begin
          model.fail($sformatf("no EVT_CMD_TIMEOUT names the withheld tag %0d after %0d cycles",
                               tag, waited_event));
        end
        mix_timeouts++;
      end else begin
        mix_host_aborts++;
      end
      $display("[%0d] %s: withheld tag %0d of function %0d ended by %s after %0d cycles",
               model.cycle, cfg.test_name, tag, func, by_timeout ? "the timeout" : "a host Abort",
               waited);
      mix_pause(3000, 8000);
    end
    mix_actors--;
  endtask

  // A short timeout for a while, so that commands everywhere are aborted in flight
  task mix_timeout_storm();
    int unsigned aborts;
    int unsigned timeout;
    longint      finish_at;
    timeout = 200 + $urandom % 600;
    model.step = $sformatf("timeout of %0d cycles on every command", timeout);
    aborts = backend.abort_log.size();
    fw.wr(hn_regs_pkg::FW_TIMEOUT, timeout);
    finish_at = model.cycle + 1000 + $urandom % 2000;
    while (model.cycle < finish_at) @(posedge vif.clk);
    fw.wr(hn_regs_pkg::FW_TIMEOUT, 0);
    for (int i = aborts; i < backend.abort_log.size(); i++) begin
      if (!backend.abort_log[i].whole_func) mix_storm_aborts++;
    end
    mix_storms++;
    $display("[%0d] %s: timeout of %0d cycles for a while, %0d single-tag aborts so far",
             model.cycle, cfg.test_name, timeout, mix_storm_aborts);
  endtask

  // FW_SLOT_LIMIT rewritten while traffic runs
  task mix_limit_actor();
    bit [31:0] value;
    mix_pause(1000, 3000);
    while (!mix_over) begin
      value = MixSlotValues[$urandom%6];
      if (($urandom % 4) == 0) begin
        value = {10'h0, 6'($urandom % 40), 3'h0, 5'($urandom % 20), 3'h0, 5'($urandom % 20)};
      end
      fw.wr(hn_regs_pkg::FW_SLOT_LIMIT, value);
      mix_slot_limit = value & MixSlotFields;
      mix_limit_writes++;
      mix_check_slot_limit("after its write");
      if (cfg.trace) $display("[%0d] FW_SLOT_LIMIT %h", model.cycle, value);

      // A read limit of a few slots paces every function that streams data reads (section 6.2
      // of the specification), so such a limit stays on for a shorter while
      if (value[21:16] inside {[1:4]}) mix_pause(500, 1500);
      else mix_pause(1000, 4000);
    end

    // The drain runs at the reset limits, so a command is not paced by one slot there
    fw.wr(hn_regs_pkg::FW_SLOT_LIMIT, 32'h0018_0408);
    mix_slot_limit = 32'h0018_0408;
    mix_actors--;
  endtask

  // The host holds one SQE or data read of a function now and then
  task mix_hold_actor();
    int unsigned func;
    read_kind_e  kind;
    longint      armed;
    longint      cycles;
    bit          missed;
    mix_pause(1500, 4000);
    while (!mix_over) begin
      mix_hold_lock.get();
      func   = mix_funcs[$urandom%mix_funcs.size()];
      kind   = read_kind_e'($urandom % 3);
      cycles = 500 + $urandom % (mix_hold_max - 499);
      armed  = model.cycle;
      axi.hold_read(func, kind, cycles, armed);
      while (axi.held_issued < 0 && model.cycle < armed + MixHoldWait) @(posedge vif.clk);
      missed = (axi.held_issued < 0);
      if (missed) begin
        axi.hold_func = -1;
      end else begin
        mix_holds++;
        if (cfg.trace)
          $display("[%0d] %s read of function %0d held %0d cycles", model.cycle, kind.name(),
                   func, cycles);
        while (axi.held_back < 0 && model.cycle < axi.held_issued + cycles + 50000)
          @(posedge vif.clk);
        if (axi.held_back < 0) model.fail("a held host read never returned");
      end
      mix_hold_lock.put();

      // A hold that met no read is tried again soon on another draw
      if (missed) mix_pause(100, 400);
      else mix_pause(1000, 5000);
    end
    mix_actors--;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  task test_mix();
    hn_tb_host   h;
    int unsigned vfs[$];
    int unsigned running;
    longint      start;
    bit   [31:0] value;
    mix_cycles   = perf_plusarg("HN_MIX_CYCLES", 30000);
    mix_bound    = perf_plusarg("HN_MIX_BOUND", 12000);
    mix_hold_max = perf_plusarg("HN_MIX_HOLD", 3000);
    model.irq_track = 1;
    fw.qcmd_polls = 40000;
    model.guard_always = 1;
    mix_hold_lock = new(1);
    fw.events_between = 1;
    backend.abort_sets_status = 1;
    mix_slot_limit = 32'h0018_0408;
    fork
      fence_monitor();
    join_none

    // Roles of the VFs drawn from the seed
    for (int unsigned f = 1; f <= MixVfs; f++) vfs.push_back(f);
    vfs.shuffle();
    mix_flr_func   = vfs[0];
    mix_cc_func    = vfs[1];
    mix_irq_func   = vfs[2];
    mix_queue_func = vfs[3];
    $display("%s: FLR of VF %0d, controller reset of VF %0d, masks and host Aborts on VF %0d, queue deletion on VF %0d, VF %0d plain",
             cfg.test_name, mix_flr_func, mix_cc_func, mix_irq_func, mix_queue_func, vfs[4]);

    model.step = "mixed set-up";
    mix_funcs.push_back(0);
    for (int unsigned f = 1; f <= MixVfs; f++) begin
      fw.assign_vf(f, MixVfQueues, MixVfVectors);
      mix_funcs.push_back(f);
    end
    running = mix_funcs.size();
    foreach (mix_funcs[i]) begin
      automatic hn_tb_host hf = host_of(mix_funcs[i]);
      fork
        begin
          hf.enable();
          mix_queues(hf);
          running--;
        end
      join_none
    end
    while (running != 0) @(posedge vif.clk);
    foreach (mix_funcs[i]) begin
      mix_worst_gap[mix_funcs[i]] = 0;
      mix_start(host[mix_funcs[i]]);
    end
    fork
      mix_progress_watch();
    join_none

    // Mixed phase
    start    = model.cycle;
    mix_over = 0;
    mix_actors = 7;
    fork
      mix_flr_actor();
      mix_cc_actor();
      mix_queue_actor();
      mix_irq_actor();
      mix_abort_actor();
      mix_limit_actor();
      mix_hold_actor();
    join_none
    while (model.cycle < start + mix_cycles) @(posedge vif.clk);
    mix_over = 1;
    model.step = "mixed phase ends";
    while (mix_actors != 0) @(posedge vif.clk);

    // Every stream stops and the block drains to idle
    model.step = "drain to idle";
    foreach (mix_funcs[i]) begin
      mix_resetting[mix_funcs[i]] = 0;
      mix_halt(mix_funcs[i]);
    end
    mix_wait_idle("after the mixed phase");

    // Back from idle on every function
    repeat (3000) @(posedge vif.clk);
    model.step = "traffic after idle";
    running = mix_funcs.size();
    foreach (mix_funcs[i]) begin
      automatic hn_tb_host hf = host[mix_funcs[i]];
      fork
        begin
          hn_tb_cmd cmd;
          hf.identify(1, cmd);
          traffic(hf, 1, 12, 6, 8);
          running--;
        end
      join_none
    end
    while (running != 0) @(posedge vif.clk);
    mix_wait_idle("after the traffic that followed idle");

    mix_check_taken();
    fw.check_pool(hn_pkg::RSC_VQ, cfg.vq_flex);
    fw.check_pool(hn_pkg::RSC_VI, cfg.vi_flex);
    fw.rd(hn_regs_pkg::FW_EVT_STATUS, value);
    $display(
        "[%0d] %s: %0d FLRs, %0d controller resets, %0d queue deletions with %0d commands open, %0d mask windows with %0d vectors pending, %0d held reads (%0d at a reset), %0d FW_SLOT_LIMIT writes, %0d timeouts, %0d host Aborts, %0d short timeouts with %0d aborts, %0d admin commands, %0d taken back at the mailbox, %0d commands taken back",
        model.cycle, cfg.test_name, mix_flrs, mix_cc_resets, mix_deletions, mix_deleted_open, mix_masks, mix_pending_seen, mix_holds,
        mix_reset_holds, mix_limit_writes, mix_timeouts, mix_host_aborts, mix_storms, mix_storm_aborts, mix_admin_done, model.late_mailbox,
        mix_taken.size());
    if (cfg.sgl_pct != 0) begin
      $display("[%0d] %s: %0d SGL commands completed, %0d of them with an error status",
               model.cycle, cfg.test_name, model.sgl_cqes, model.sgl_failed);
      if (model.sgl_cqes == 0) model.fail("no SGL command completed in the mixed traffic");
    end
    foreach (mix_funcs[i]) begin
      $display("%s: function %0d longest time without a completion while commands were open %0d cycles, bound %0d",
               cfg.test_name, mix_funcs[i], mix_worst_gap[mix_funcs[i]], mix_bound);
    end
    if (mix_flrs == 0 || mix_cc_resets == 0 || mix_deletions == 0 || mix_masks == 0 ||
        mix_holds == 0 || mix_limit_writes == 0 || mix_timeouts + mix_host_aborts == 0) begin
      model.fail("the mixed phase was too short for one round of every event");
    end
  endtask

  // Every command completes, and the host memory, back end and slave go quiet
  task mix_wait_idle(string when);
    longint waited;
    waited = 0;
    while ((model.open_count() != 0 || axi.busy() || !backend.idle() || !mmio.idle()) &&
           waited < MixDrainLimit) begin
      @(posedge vif.clk);
      waited++;
    end
    if (model.open_count() != 0) begin
      model.fail($sformatf("%0d commands still open %0d cycles %s", model.open_count(), waited,
                           when));
    end
    if (axi.busy() || !backend.idle())
      model.fail($sformatf("the block is not idle %0d cycles %s", waited, when));
    $display("[%0d] %s: idle %s after %0d cycles", model.cycle, cfg.test_name, when, waited);
  endtask
