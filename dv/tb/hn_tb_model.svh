// ============================================================================
// hn_tb_model.svh : transaction-level reference model and scoreboard
// ============================================================================

typedef enum int {
  DIR_NONE,
  DIR_TO,    // device to host, an NVMe read
  DIR_FROM   // host to device, an NVMe write
} data_dir_e;

class hn_tb_cmd;
  int unsigned            serial;
  int unsigned            func;
  int unsigned            sqid;
  int unsigned            cid;
  int unsigned            sq_index;
  bit              [ 7:0] opcode;
  bit              [31:0] sqe_dw       [16];
  int unsigned            total;
  data_dir_e              dir;
  longint unsigned        seg_addr     [ $];
  int unsigned            seg_len      [ $];
  hn_tb_region            pages        [ $];

  // Expected outcome; check_status 0 leaves the status to the test
  bit                     check_status       = 1;
  bit              [ 2:0] exp_sct;
  bit              [ 7:0] exp_sc;

  // Progress
  bit                     dispatched;
  bit                     completed;
  longint                 submit_cycle;
  longint                 cpl_cycle;
  int unsigned            acked;
  int unsigned            landed;
  bit                     chunk_err;

  // Completion seen by the host
  bit              [31:0] cqe_dw0;
  bit              [14:0] cqe_status;

  // SGL commands, and commands the block completes at dispatch
  bit                     sgl;
  bit                     no_dispatch;
  bit                     abort_seen;
  hn_tb_region            sgl_regions  [ $];
  longint unsigned        desc_at      [ $];
  hn_tb_sgl_chunk         chunks       [ $];
  hn_tb_sgl_read          desc_reads   [ $];
  longint unsigned        data_read_at [ $];
  int unsigned            data_read_beats[$];
  bit              [ 7:0] sgl_sc;
  int unsigned            chunks_failed;

  // PRP commands whose status, chunk flags and host accesses are checked against a walk
  // of their entries in host memory
  bit                     prp_walk;
  longint unsigned        list_read_at [ $];

  function bit [7:0] pattern(int unsigned offset);
    bit [31:0] mix;
    mix = serial * 32'h9e37_79b9 + offset * 32'h0001_0193;
    return mix[23:16] ^ mix[7:0] ^ 8'(offset >> 9);
  endfunction
endclass

class hn_tb_sq_state;
  int unsigned size;
  int unsigned cqid;
  int unsigned head;
  bit          landed  [];
  hn_tb_cmd    at_index[];
endclass

class hn_tb_cq_state;
  int unsigned size;
  int unsigned vector;
  bit          ien;
  int unsigned tail;
  bit          phase;
  hn_tb_region region;
endclass

// ============================================================================
// Interrupt coalescing and vector masking, predicted per vector
// ============================================================================

class hn_tb_coal_msg;
  int unsigned func;
  int unsigned vector;
  longint      due;
  longint      latest;
  longint      oldest;
  string       cause;
endclass

class hn_tb_coal;

  localparam longint TimeUnit = 38400;  // 100 us at 384 MHz

  int unsigned     thr[int unsigned];
  int unsigned     time_units[int unsigned];
  bit              disabled[longint unsigned];
  bit              masked[longint unsigned];
  bit              pending[longint unsigned];
  longint          pending_oldest[longint unsigned];
  int unsigned     held[longint unsigned];
  longint          first_held[longint unsigned];
  hn_tb_coal_msg   expected                         [$];
  longint unsigned events[longint unsigned];
  longint unsigned fires[longint unsigned];

  // Cycles a message may come after its cause, and a time fire before its full time
  longint          late;
  longint          time_late;
  longint          time_early;

  // Time fires seen before the model's own fire, inside the allowed window
  longint unsigned early[longint unsigned];

  static function longint unsigned key(int unsigned func, int unsigned vector);
    return (longint'(func) << 16) | longint'(vector);
  endfunction

  function void configure(int unsigned func, int unsigned threshold, int unsigned aggregation);
    thr[func]        = threshold;
    time_units[func] = aggregation;
  endfunction

  function void set_disabled(int unsigned func, int unsigned vector, bit value);
    disabled[key(func, vector)] = value;
  endfunction

  function bit immediate(int unsigned func, int unsigned vector);
    if (vector == 0) return 1;
    if (disabled.exists(key(func, vector)) && disabled[key(func, vector)]) return 1;
    if (!thr.exists(func)) return 1;
    return thr[func] == 0 || time_units[func] == 0;
  endfunction

  function void fire(longint unsigned k, longint cycle, longint oldest, string cause);
    hn_tb_coal_msg msg;
    fires[k]++;
    if (masked.exists(k) && masked[k]) begin
      if (!pending.exists(k) || !pending[k]) pending_oldest[k] = oldest;
      pending[k] = 1;
      return;
    end
    msg        = new();
    msg.func   = k >> 16;
    msg.vector = k & 16'hffff;
    msg.due    = cycle;
    msg.latest = cycle + ((cause == "time") ? time_late : late);
    msg.oldest = oldest;
    msg.cause  = cause;
    expected.push_back(msg);
  endfunction

  // One vector event, at the B response of a CQE
  function void event_at(int unsigned func, int unsigned vector, longint cycle);
    longint unsigned k;
    k = key(func, vector);
    events[k]++;
    if (immediate(func, vector)) begin
      fire(k, cycle, cycle, "event");
      return;
    end
    if (!held.exists(k) || held[k] == 0) begin
      held[k]       = 0;
      first_held[k] = cycle;
    end
    held[k]++;
    if (held[k] >= thr[func] + 1) begin
      fire(k, cycle, first_held[k], "threshold");
      held[k] = 0;
    end
  endfunction

  function void tick(longint cycle);
    int unsigned func;
    foreach (held[k]) begin
      if (held[k] == 0) continue;
      func = k >> 16;
      if (cycle - first_held[k] >= longint'(time_units[func]) * TimeUnit) begin
        fire(k, cycle, first_held[k], "time");
        held[k] = 0;
      end
    end
  endfunction

  // An unmasked vector with its pending bit set sends its message at once
  function void set_mask(int unsigned func, int unsigned vector, bit value, longint cycle);
    longint unsigned k;
    hn_tb_coal_msg   msg;
    k         = key(func, vector);
    masked[k] = value;
    if (value || !pending.exists(k) || !pending[k]) return;
    pending[k] = 0;
    msg        = new();
    msg.func   = func;
    msg.vector = vector;
    msg.due    = cycle;
    msg.latest = cycle + late;
    msg.oldest = pending_oldest[k];
    msg.cause  = "unmask";
    expected.push_back(msg);
  endfunction

  // Predicted messages are kept in one list, oldest first
  function int unsigned waiting(longint unsigned k);
    waiting = 0;
    foreach (expected[i]) if (key(expected[i].func, expected[i].vector) == k) waiting++;
  endfunction

  function hn_tb_coal_msg take(longint unsigned k);
    foreach (expected[i]) begin
      if (key(expected[i].func, expected[i].vector) == k) begin
        take = expected[i];
        expected.delete(i);
        return take;
      end
    end
    return null;
  endfunction

  // Takes an unpredicted message as the time fire of the events the vector holds, when it
  // comes inside the window before the full time
  function bit early_fire(longint unsigned k, longint cycle, output longint oldest);
    longint full;
    if (!held.exists(k) || held[k] == 0 || immediate(k >> 16, k & 16'hffff)) return 0;
    full = first_held[k] + longint'(time_units[k>>16]) * TimeUnit;
    if (cycle < full - time_early) return 0;
    oldest  = first_held[k];
    held[k] = 0;
    fires[k]++;
    early[k]++;
    return 1;
  endfunction

  // A function clear drops held events and pending bits without a message
  function void clear_function(int unsigned func);
    foreach (held[k]) if ((k >> 16) == func) held[k] = 0;
    foreach (pending[k]) if ((k >> 16) == func) pending[k] = 0;
  endfunction

  function bit holding();
    foreach (held[k]) if (held[k] != 0) return 1;
    return 0;
  endfunction

  function bit pending_of(int unsigned func, int unsigned vector);
    longint unsigned k;
    k = key(func, vector);
    return pending.exists(k) && pending[k];
  endfunction

endclass

// A mask of one vector between two pairs of cycles. Events of CQEs written inside the narrow
// pair were surely seen masked, and only those inside the wide pair can have been.
class hn_tb_irq_window;
  longint wide_from;
  longint narrow_from;
  longint narrow_to;
  longint wide_to;
endclass

class hn_tb_model;

  // Cycles a reset or offline request may take to fence new DMA
  localparam int unsigned FenceGrace = 32;

  virtual hn_tb_if vif;
  hn_tb_cfg        cfg;
  hn_tb_mem        mem;

  longint          cycle;
  longint unsigned progress_count;
  int unsigned     errors;
  int unsigned     serial_next                     = 1;
  string           step                            = "reset";

  hn_tb_cmd        open_cmds[longint unsigned];
  hn_tb_cmd        by_serial[int unsigned];
  hn_tb_cmd        dispatched_tag[int unsigned];
  hn_tb_sq_state   sqs[longint unsigned];
  hn_tb_cq_state   cqs[longint unsigned];
  longint          fence_since[int unsigned];
  bit              dma_forbidden[int unsigned];

  // Interrupts per function and vector
  longint unsigned cqe_count[longint unsigned];
  longint unsigned msg_count[longint unsigned];
  bit              irq_exact                       = 1;

  // Cycle of the latest SQE read per function and SQ
  longint          last_sq_read[longint unsigned];

  // Cycle of the latest CQE of an I/O command per function
  longint          last_io_cpl[int unsigned];

  // Pages of a read that ends with an error status are checked outside the transfer too
  bit              guard_always;

  // Commands a function reset took back, which may still reach firmware
  hn_tb_cmd        gone_cmds[longint unsigned];
  longint unsigned late_mailbox;

  // Cycles of CQEs with interrupts per function and vector, and the mask windows a test
  // declares on them
  bit              irq_track;
  longint          irq_cqe_cycles[longint unsigned][$];
  hn_tb_irq_window irq_windows[longint unsigned][$];

  // Figures
  longint unsigned completions;
  longint unsigned read_bytes;
  longint unsigned write_bytes;
  longint unsigned aborts_seen;
  longint unsigned sgl_cqes;
  longint unsigned sgl_failed;
  longint unsigned sgl_bytes_checked;
  longint unsigned sgl_reads_checked;

  function new(virtual hn_tb_if vif, hn_tb_cfg cfg, hn_tb_mem mem);
    this.vif = vif;
    this.cfg = cfg;
    this.mem = mem;
    for (int unsigned f = 1; f < cfg.num_func; f++) dma_forbidden[f] = 1;
  endfunction

  function void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // Ends the test at a step nothing after can recover from
  function void fatal(string msg);
    errors++;
    $fatal(1, "[%0d] %s", cycle, msg);
  endfunction

  function void progress();
    progress_count++;
  endfunction

  static function longint unsigned cmd_key(int unsigned func, int unsigned sqid, int unsigned cid);
    return (longint'(func) << 32) | (longint'(sqid) << 16) | longint'(cid);
  endfunction

  static function longint unsigned q_key(int unsigned func, int unsigned qid);
    return (longint'(func) << 16) | longint'(qid);
  endfunction

  // ==========================================================================
  // Queue bookkeeping from the host driver
  // ==========================================================================

  function void add_sq(int unsigned func, int unsigned qid, int unsigned size, int unsigned cqid);
    hn_tb_sq_state sq;
    sq                    = new();
    sq.size               = size;
    sq.cqid               = cqid;
    sq.head               = 0;
    sq.landed             = new[size];
    sq.at_index           = new[size];
    sqs[q_key(func, qid)] = sq;
  endfunction

  function void add_cq(int unsigned func, int unsigned qid, int unsigned size, int unsigned vector,
                       bit ien, hn_tb_region region);
    hn_tb_cq_state cq;
    cq                    = new();
    cq.size               = size;
    cq.vector             = vector;
    cq.ien                = ien;
    cq.tail               = 0;
    cq.phase              = 1;
    cq.region             = region;
    cqs[q_key(func, qid)] = cq;
  endfunction

  function void drop_sq(int unsigned func, int unsigned qid);
    sqs.delete(q_key(func, qid));
  endfunction

  function void drop_cq(int unsigned func, int unsigned qid);
    cqs.delete(q_key(func, qid));
  endfunction

  // Everything of one function is forgotten after its controller reset
  function void clear_function(int unsigned func);
    longint unsigned stale[$];
    foreach (sqs[k]) if ((k >> 16) == func) stale.push_back(k);
    foreach (stale[i]) sqs.delete(stale[i]);
    stale.delete();
    foreach (cqs[k]) if ((k >> 16) == func) stale.push_back(k);
    foreach (stale[i]) cqs.delete(stale[i]);
    stale.delete();
    foreach (open_cmds[k]) if (open_cmds[k].func == func) stale.push_back(k);
    foreach (stale[i]) begin
      by_serial.delete(open_cmds[stale[i]].serial);
      open_cmds.delete(stale[i]);
    end
  endfunction

  // As clear_function, keeping the open commands as taken back. An admin command that the
  // mailbox had taken before the fence still reaches firmware (section 13 of the
  // specification), and its CQE never reaches the host.
  function void retire_function(int unsigned func, ref hn_tb_cmd taken[$]);
    foreach (open_cmds[k]) begin
      if (open_cmds[k].func == func) begin
        gone_cmds[k] = open_cmds[k];
        taken.push_back(open_cmds[k]);
      end
    end
    clear_function(func);
  endfunction

  function hn_tb_cmd new_cmd(int unsigned func, int unsigned sqid);
    hn_tb_cmd cmd;
    cmd              = new();
    cmd.serial       = serial_next++;
    cmd.func         = func;
    cmd.sqid         = sqid;
    cmd.submit_cycle = cycle;
    return cmd;
  endfunction

  // The driver wrote an SQE and is about to ring its doorbell
  function void submitted(hn_tb_cmd cmd);
    longint unsigned key;
    hn_tb_sq_state   sq;
    key = cmd_key(cmd.func, cmd.sqid, cmd.cid);
    if (open_cmds.exists(key))
      fail($sformatf("testbench reused CID %0d on function %0d SQ %0d", cmd.cid, cmd.func, cmd.sqid
           ));
    dispatch_check(cmd);
    open_cmds[key] = cmd;
    by_serial[cmd.serial] = cmd;
    sq = sqs[q_key(cmd.func, cmd.sqid)];
    sq.landed[cmd.sq_index] = 0;
    sq.at_index[cmd.sq_index] = cmd;
  endfunction

  function int unsigned open_count();
    return open_cmds.size();
  endfunction

  // FUSE not 0, PSDT 11b, or any PSDT on an admin command completes at dispatch with
  // Invalid Field in Command. PSDT 01b or 10b on an I/O command carries an SGL.
  function void dispatch_check(hn_tb_cmd cmd);
    bit [1:0] psdt;
    psdt = cmd.sqe_dw[0][15:14];
    cmd.sgl = 0;
    cmd.no_dispatch = 0;
    if (cmd.sqe_dw[0][9:8] != 0 || psdt == 2'b11 || (cmd.sqid == 0 && psdt != 2'b00)) begin
      cmd.no_dispatch = 1;
      cmd.exp_sct     = hn_pkg::SCT_GENERIC;
      cmd.exp_sc      = hn_pkg::SC_INVALID_FIELD;
    end else if (psdt != 2'b00) begin
      cmd.sgl = 1;
    end
  endfunction

  // ==========================================================================
  // Host memory traffic
  // ==========================================================================

  function void dma_issue(int unsigned func, longint unsigned addr, bit is_write);
    hn_tb_region region;
    region = mem.region_of(addr);
    if (!is_write && region != null && region.kind == REGION_SQ) begin
      last_sq_read[q_key(region.func, region.qid)] = cycle;
    end
    if (dma_forbidden.exists(func) && dma_forbidden[func]) begin
      fail($sformatf(
           "%s DMA at %h by function %0d, which is offline", is_write ? "write" : "read", addr, func
           ));
    end
    if (fence_since.exists(func) && cycle - fence_since[func] > FenceGrace) begin
      fail($sformatf(
           "%s DMA at %h by function %0d, %0d cycles into its reset",
           is_write ? "write" : "read",
           addr,
           func,
           cycle - fence_since[func]
           ));
    end
  endfunction

  function void read_done(int unsigned func, longint unsigned addr, int unsigned beats,
                          bit [1:0] resp);
    hn_tb_region region;
    hn_tb_sq_state sq;
    longint unsigned first;
    longint unsigned last;
    region = mem.region_of(addr);
    if (region == null || region.kind != REGION_SQ || resp != 2'b00) return;
    if (!sqs.exists(q_key(region.func, region.qid))) return;
    sq    = sqs[q_key(region.func, region.qid)];
    first = (addr - region.base + 63) / 64;
    last  = ((addr & ~64'h1f) + beats * 32 - region.base) / 64;
    for (longint unsigned i = first; i < last && i < sq.size; i++) sq.landed[i] = 1;
  endfunction

  // Descriptor and data reads of SGL commands, kept for the check at the CQE
  function void host_read(int unsigned func, int unsigned id, longint unsigned addr,
                          int unsigned beats, bit [1:0] resp);
    hn_tb_region   region;
    hn_tb_cmd      cmd;
    hn_tb_sgl_read read;
    longint unsigned burst_end;
    region = mem.region_of(addr);
    if (region == null || region.cmd_serial < 0 || !by_serial.exists(region.cmd_serial)) return;
    cmd = by_serial[region.cmd_serial];
    if (cmd.prp_walk) begin
      if (region.kind == REGION_PRP_LIST) cmd.list_read_at.push_back(addr);
      else if (region.kind == REGION_DATA && id[hn_pkg::M_ID_W-1-:2] == hn_pkg::MID_DATA) begin
        cmd.data_read_at.push_back(addr);
        cmd.data_read_beats.push_back(beats);
      end
      return;
    end
    if (!cmd.sgl) return;
    if (region.kind == REGION_SGL) begin
      if (id[hn_pkg::M_ID_W-1-:2] != hn_pkg::MID_PRP) begin
        fail($sformatf("descriptor read at %h of function %0d SQ %0d CID %0d uses ID %h",
                       addr, cmd.func, cmd.sqid, cmd.cid, id));
      end
      burst_end  = (addr & ~64'h1f) + 32 * beats;
      read       = new();
      read.addr  = addr;
      read.beats = beats;
      read.last  = burst_end;
      read.error = (resp != 2'b00);
      cmd.desc_reads.push_back(read);
    end else if (region.kind == REGION_DATA && id[hn_pkg::M_ID_W-1-:2] == hn_pkg::MID_DATA) begin
      cmd.data_read_at.push_back(addr);
      cmd.data_read_beats.push_back(beats);
    end
  endfunction

  function void write_acked(int serial, int unsigned bytes);
    if (by_serial.exists(serial)) by_serial[serial].acked += bytes;
  endfunction

  function void write_beat(int unsigned func, longint unsigned beat_addr, bit [255:0] data,
                           bit [31:0] strb);
    hn_tb_region region;
    region = mem.region_of(beat_addr);
    if (region == null || region.kind != REGION_CQ) return;
    for (int half = 0; half < 2; half++) begin
      if (strb[16*half+:16] == 16'hffff) begin
        cqe_written(region, beat_addr + 16 * half, data[128*half+:128]);
      end else if (strb[16*half+:16] != 16'h0) begin
        fail($sformatf(
             "partial CQE write at %h, strobes %h", beat_addr + 16 * half, strb[16*half+:16]));
      end
    end
  endfunction

  // ==========================================================================
  // Completion checks
  // ==========================================================================

  function void cqe_written(hn_tb_region region, longint unsigned addr, bit [127:0] cqe);
    hn_tb_cq_state          cq;
    hn_tb_sq_state          sq;
    hn_tb_cmd               cmd;
    int unsigned            index;
    int unsigned            sqid;
    int unsigned            sqhd;
    int unsigned            cid;
    bit              [14:0] status;
    bit                     phase;
    longint unsigned        key;
    cq = cqs.exists(q_key(region.func, region.qid)) ? cqs[q_key(region.func, region.qid)] : null;
    index = (addr - region.base) / 16;
    sqhd = cqe[79:64];
    sqid = cqe[95:80];
    cid = cqe[111:96];
    phase = cqe[112];
    status = cqe[127:113];
    progress();
    if (cq == null) begin
      fail($sformatf(
           "CQE written to function %0d CQ %0d, which does not exist", region.func, region.qid));
      return;
    end
    if (index != cq.tail) begin
      fail($sformatf(
           "CQE of function %0d CQ %0d at entry %0d, expected entry %0d",
           region.func,
           region.qid,
           index,
           cq.tail
           ));
    end
    if (phase != cq.phase) begin
      fail($sformatf(
           "CQE of function %0d CQ %0d entry %0d has phase %0b, expected %0b",
           region.func,
           region.qid,
           index,
           phase,
           cq.phase
           ));
    end
    cq.tail++;
    if (cq.tail == cq.size) begin
      cq.tail  = 0;
      cq.phase = !cq.phase;
    end
    if (cq.ien) cqe_count[q_key(region.func, cq.vector)]++;
    if (cq.ien && irq_track) irq_cqe_cycles[q_key(region.func, cq.vector)].push_back(cycle);
    if (sqid != 0) last_io_cpl[region.func] = cycle;
    key = cmd_key(region.func, sqid, cid);
    if (!open_cmds.exists(key)) begin
      fail($sformatf(
           "CQE on function %0d CQ %0d for SQ %0d CID %0d, no such command open",
           region.func,
           region.qid,
           sqid,
           cid
           ));
      return;
    end
    cmd = open_cmds[key];
    open_cmds.delete(key);
    by_serial.delete(cmd.serial);
    if (cfg.trace)
      $display(
          "[%0d] CQE func %0d sq %0d cid %0d sqhd %0d status %h",
          cycle,
          cmd.func,
          cmd.sqid,
          cid,
          sqhd,
          status
      );
    cmd.completed  = 1;
    cmd.cpl_cycle  = cycle;
    cmd.cqe_dw0    = cqe[31:0];
    cmd.cqe_status = status;
    completions++;
    if (!sqs.exists(q_key(cmd.func, cmd.sqid))) begin
      fail($sformatf("CQE for function %0d SQ %0d, which is not created", cmd.func, cmd.sqid));
      return;
    end
    sq = sqs[q_key(cmd.func, cmd.sqid)];
    if (sq.cqid != region.qid) begin
      fail($sformatf(
           "CQE for function %0d SQ %0d posted on CQ %0d, the SQ uses CQ %0d",
           cmd.func,
           cmd.sqid,
           region.qid,
           sq.cqid
           ));
    end
    check_sq_head(cmd, sq, sqhd);
    if (cmd.sgl) begin
      check_sgl(cmd, status);
      return;
    end
    if (cmd.prp_walk) begin
      check_prp(cmd, status);
      return;
    end
    check_status(cmd, status);
    check_data(cmd, status);
    if (cmd.no_dispatch && cmd.dir == DIR_TO) check_guard(cmd);
    if (guard_always && cmd.dir == DIR_TO && status[10:0] != 0) check_guard(cmd);
  endfunction

  // The reported head may only pass entries whose fetch has landed
  function void check_sq_head(hn_tb_cmd cmd, hn_tb_sq_state sq, int unsigned sqhd);
    int unsigned i;
    if (sqhd >= sq.size) begin
      fail($sformatf(
           "CQE of function %0d SQ %0d reports SQ head %0d, queue size %0d",
           cmd.func,
           cmd.sqid,
           sqhd,
           sq.size
           ));
      return;
    end
    i = sq.head;
    while (i != sqhd) begin
      if (!sq.landed[i]) begin
        fail($sformatf(
             {
               "CQE of function %0d SQ %0d CID %0d reports SQ head %0d, but entry %0d ",
               "was not fetched yet"
             },
             cmd.func,
             cmd.sqid,
             cmd.cid,
             sqhd,
             i
             ));
        break;
      end
      sq.landed[i] = 0;
      i = (i + 1) % sq.size;
    end
    sq.head = sqhd;
  endfunction

  function void check_status(hn_tb_cmd cmd, bit [14:0] status);
    bit [14:0] expect_status;
    if (!cmd.check_status) return;
    expect_status = {4'b0, cmd.exp_sct, cmd.exp_sc};
    if (cmd.chunk_err && cmd.exp_sc == 0) expect_status = {4'b0, 3'h0, hn_pkg::SC_DATA_XFER_ERROR};
    if (status[10:0] != expect_status[10:0]) begin
      fail($sformatf(
           "function %0d SQ %0d CID %0d opcode %h completed with SCT %0h SC %h, expected SCT %0h SC %h",
           cmd.func,
           cmd.sqid,
           cmd.cid,
           cmd.opcode,
           status[10:8],
           status[7:0],
           expect_status[10:8],
           expect_status[7:0]
           ));
    end
  endfunction

  // Data must be complete and acknowledged when the CQE is written
  function void check_data(hn_tb_cmd cmd, bit [14:0] status);
    longint unsigned offset;
    if (status[10:0] != 0) return;
    if (cmd.dir == DIR_TO) begin
      if (cmd.acked < cmd.total) begin
        fail($sformatf(
             "CQE of function %0d SQ %0d CID %0d before its data: %0d of %0d bytes acknowledged",
             cmd.func,
             cmd.sqid,
             cmd.cid,
             cmd.acked,
             cmd.total
             ));
      end
      offset = 0;
      foreach (cmd.seg_addr[s]) begin
        for (int unsigned i = 0; i < cmd.seg_len[s]; i++) begin
          if (mem.rd8(cmd.seg_addr[s] + i) != cmd.pattern(offset + i)) begin
            fail($sformatf(
                 "function %0d SQ %0d CID %0d: host byte at %h (offset %0d) is %h, expected %h",
                 cmd.func,
                 cmd.sqid,
                 cmd.cid,
                 cmd.seg_addr[s] + i,
                 offset + i,
                 mem.rd8(
                     cmd.seg_addr[s] + i
                 ),
                 cmd.pattern(
                     offset + i
                 )
                 ));
            return;
          end
        end
        offset += cmd.seg_len[s];
      end
      check_guard(cmd);
      read_bytes += cmd.total;
    end else if (cmd.dir == DIR_FROM) begin
      if (cmd.landed < cmd.total) begin
        fail($sformatf(
             "function %0d SQ %0d CID %0d completed with %0d of %0d bytes in the back end",
             cmd.func,
             cmd.sqid,
             cmd.cid,
             cmd.landed,
             cmd.total
             ));
      end
      write_bytes += cmd.total;
    end
  endfunction

  // Bytes of the data pages outside the transfer keep their fill
  function void check_guard(hn_tb_cmd cmd);
    foreach (cmd.pages[p]) begin
      for (longint unsigned a = cmd.pages[p].base; a < cmd.pages[p].base + cmd.pages[p].size;
           a++) begin
        if (mem.rd8(a) != hn_tb_mem::FillByte && !in_segments(cmd, a)) begin
          fail($sformatf(
               "function %0d SQ %0d CID %0d: host byte at %h outside the transfer was written",
               cmd.func,
               cmd.sqid,
               cmd.cid,
               a
               ));
          return;
        end
      end
    end
  endfunction

  function bit in_segments(hn_tb_cmd cmd, longint unsigned addr);
    foreach (cmd.seg_addr[s]) begin
      if (addr >= cmd.seg_addr[s] && addr < cmd.seg_addr[s] + cmd.seg_len[s]) return 1;
    end
    return 0;
  endfunction

  // ==========================================================================
  // SGL commands
  // ==========================================================================

  function bit part_has_error(hn_tb_sgl_part parts[$]);
    foreach (parts[i]) begin
      if (!parts[i].bucket && mem.resp_of(parts[i].addr, parts[i].len) != 2'b00) return 1;
    end
    return 0;
  endfunction

  // The SGL is walked from host memory over the chunks in offset order. Each chunk must end
  // as the walk says, the status must be that of a failed chunk, and the bytes moved, the
  // data reads and the descriptor reads must be those the walk gives.
  function void check_sgl(hn_tb_cmd cmd, bit [14:0] status);
    hn_tb_sgl_walk   walk;
    hn_tb_sgl_chunk  order   [$];
    hn_tb_sgl_chunk  chunk;
    hn_tb_sgl_part   must    [$];
    hn_tb_sgl_part   may     [$];
    bit              allowed_addr[longint unsigned];
    bit      [  7:0] allowed [$];
    bit      [  7:0] sc;
    bit              data_error;
    bit              ok;
    int unsigned     covered;
    int unsigned     n;
    int unsigned     moved;
    longint unsigned addr;
    longint unsigned burst_end;
    string           who;
    string           why;
    sgl_cqes++;
    if (status[10:0] != 0) sgl_failed++;
    who  = $sformatf("function %0d SQ %0d CID %0d", cmd.func, cmd.sqid, cmd.cid);
    walk = new(mem, {cmd.sqe_dw[9], cmd.sqe_dw[8], cmd.sqe_dw[7], cmd.sqe_dw[6]},
               cmd.dir == DIR_TO);
    foreach (cmd.desc_reads[i]) walk.reads.push_back(cmd.desc_reads[i]);

    // Chunks by offset
    foreach (cmd.chunks[i]) begin
      chunk = cmd.chunks[i];
      n = order.size();
      while (n > 0 && order[n-1].offset > chunk.offset) n--;
      order.insert(n, chunk);
    end

    // Walk
    covered    = 0;
    data_error = 0;
    foreach (order[i]) begin
      if (order[i].offset != covered) begin
        fail($sformatf("%s: chunk at offset %0d follows the bytes up to %0d", who,
                       order[i].offset, covered));
        return;
      end
      covered = order[i].offset + order[i].len;
      if (order[i].error) cmd.chunks_failed++;
      if (walk.failed) begin
        if (!order[i].error) begin
          fail($sformatf(
               "%s: chunk at offset %0d ended without the error flag after the fault at offset %0d (%s)",
               who, order[i].offset, walk.fault_offset, hn_tb_sgl_walk::status_name(walk.status)));
          return;
        end
        continue;
      end
      sc = walk.take(order[i].len, order[i].error);
      if (sc != 0) begin
        if (!order[i].error) begin
          fail($sformatf(
               "%s: chunk at offset %0d of %0d bytes ended without the error flag, the walk fails it at offset %0d with %s",
               who, order[i].offset, order[i].len, walk.fault_offset,
               hn_tb_sgl_walk::status_name(sc)));
          return;
        end
        foreach (walk.parts[p]) may.push_back(walk.parts[p]);
        allowed.push_back(sc);
      end else if (order[i].error) begin
        // An abort leaves open whether a chunk still in the walk is ended
        if (cmd.abort_seen) allowed.push_back(hn_pkg::SC_ABORT_REQUESTED);
        if (!data_error && !part_has_error(walk.parts) && !cmd.abort_seen) begin
          fail($sformatf(
               "%s: chunk at offset %0d of %0d bytes ended with the error flag, the walk passes it",
               who, order[i].offset, order[i].len));
          return;
        end
        data_error = 1;
        foreach (walk.parts[p]) may.push_back(walk.parts[p]);
        allowed.push_back(hn_pkg::SC_DATA_XFER_ERROR);
      end else begin
        foreach (walk.parts[p]) must.push_back(walk.parts[p]);
      end
    end
    cmd.sgl_sc = (allowed.size() != 0) ? allowed[0] : 8'h00;

    // The rest of the transfer, for the descriptors that reads ahead may fetch
    while (!walk.failed && covered < cmd.total) begin
      n = cmd.total - covered;
      if (n > 512) n = 512;
      void'(walk.take(n, 0));
      covered += n;
    end
    walk.allow_after_fault();

    // Status
    if (allowed.size() != 0) begin
      ok = 0;
      foreach (allowed[a]) if (status[10:0] == {hn_pkg::SCT_GENERIC, allowed[a]}) ok = 1;
      if (!ok) begin
        fail($sformatf("%s completed with SCT %0h SC %h, the walk gives %s", who, status[10:8],
                       status[7:0], hn_tb_sgl_walk::status_name(allowed[0])));
        return;
      end
      if (cmd.check_status && cmd.exp_sc != 0 && cmd.exp_sc != hn_pkg::SC_ABORT_REQUESTED) begin
        ok = 0;
        foreach (allowed[a]) if (cmd.exp_sc == allowed[a]) ok = 1;
        if (!ok) begin
          fail($sformatf("%s: the test expects %s, the walk gives %s", who,
                         hn_tb_sgl_walk::status_name(cmd.exp_sc),
                         hn_tb_sgl_walk::status_name(allowed[0])));
          return;
        end
      end
    end else begin
      check_status(cmd, status);
      if (cmd.check_status && cmd.exp_sc != 0 && cmd.exp_sc != hn_pkg::SC_ABORT_REQUESTED) begin
        fail($sformatf("%s: the test expects %s, the walk over %0d chunks finds no fault", who,
                       hn_tb_sgl_walk::status_name(cmd.exp_sc), order.size()));
        return;
      end
    end

    // Descriptor reads
    sgl_reads_checked += cmd.desc_reads.size() + cmd.data_read_at.size();
    foreach (cmd.desc_reads[r]) begin
      why = walk.check_read(cmd.desc_reads[r].addr, cmd.desc_reads[r].beats);
      if (why != "") begin
        fail($sformatf("%s: descriptor read at %h of %0d beats %s", who, cmd.desc_reads[r].addr,
                       cmd.desc_reads[r].beats, why));
        return;
      end
    end

    // Bytes to the host
    if (cmd.dir == DIR_TO) begin
      moved = 0;
      foreach (must[p]) begin
        if (must[p].bucket) continue;
        moved += must[p].len;
        sgl_bytes_checked += must[p].len;
        for (int unsigned i = 0; i < must[p].len; i++) begin
          addr = must[p].addr + i;
          allowed_addr[addr] = 1;
          if (mem.rd8(addr) != cmd.pattern(must[p].offset + i)) begin
            fail($sformatf("%s: host byte at %h (offset %0d) is %h, expected %h", who, addr,
                           must[p].offset + i, mem.rd8(addr), cmd.pattern(must[p].offset + i)));
            return;
          end
        end
      end
      foreach (may[p]) begin
        if (may[p].bucket) continue;
        for (int unsigned i = 0; i < may[p].len; i++) begin
          addr = may[p].addr + i;
          allowed_addr[addr] = 1;
          if (mem.rd8(addr) != cmd.pattern(may[p].offset + i) &&
              mem.rd8(addr) != hn_tb_mem::FillByte) begin
            fail($sformatf(
                 "%s: host byte at %h (offset %0d) of a failed chunk is %h, neither its data %h nor unwritten",
                 who, addr, may[p].offset + i, mem.rd8(addr), cmd.pattern(may[p].offset + i)));
            return;
          end
        end
      end
      foreach (cmd.pages[p]) begin
        for (addr = cmd.pages[p].base; addr < cmd.pages[p].base + cmd.pages[p].size; addr++) begin
          if (mem.rd8(addr) != hn_tb_mem::FillByte && !allowed_addr.exists(addr)) begin
            fail($sformatf("%s: host byte at %h, outside the bytes the walk gives, was written",
                           who, addr));
            return;
          end
        end
      end
      if (status[10:0] == 0 && cmd.acked < moved) begin
        fail($sformatf("%s: CQE before its data, %0d of %0d bytes acknowledged", who, cmd.acked,
                       moved));
      end
      if (status[10:0] == 0) read_bytes += cmd.total;
      return;
    end

    // Bytes from the host: data reads lie in the parts the walk gives
    foreach (cmd.data_read_at[r]) begin
      addr      = cmd.data_read_at[r];
      burst_end = (addr & ~64'h1f) + 32 * cmd.data_read_beats[r];
      ok        = 0;
      foreach (must[p]) begin
        if (!must[p].bucket && must[p].addr <= addr && addr < must[p].addr + must[p].len &&
            burst_end <= ((must[p].addr + must[p].len + 31) & ~64'h1f))
          ok = 1;
      end
      foreach (may[p]) begin
        if (!may[p].bucket && may[p].addr <= addr && addr < may[p].addr + may[p].len &&
            burst_end <= ((may[p].addr + may[p].len + 31) & ~64'h1f))
          ok = 1;
      end
      if (!ok) begin
        fail($sformatf("%s: data read at %h of %0d beats lies in no part of the walk", who, addr,
                       cmd.data_read_beats[r]));
        return;
      end
    end
    foreach (must[p]) if (!must[p].bucket) sgl_bytes_checked += must[p].len;
    if (status[10:0] == 0 && cmd.dir == DIR_FROM) begin
      if (cmd.landed < cmd.total) begin
        fail($sformatf("%s completed with %0d of %0d bytes in the back end", who, cmd.landed,
                       cmd.total));
      end
      write_bytes += cmd.total;
    end
  endfunction

  // ==========================================================================
  // PRP commands
  // ==========================================================================

  // Walks PRP1, PRP2 and the lists in host memory as section 6.2 of the specification
  // gives them. Returns the status code, with the data offset of the first bad entry
  // (the total when there is none), the data pages up to it and the list pages read.
  function bit [7:0] prp_walk(hn_tb_cmd cmd, output int unsigned fault_at,
                              ref longint unsigned pages[$], ref longint unsigned lists[$]);
    longint unsigned prp1;
    longint unsigned prp2;
    longint unsigned entry;
    longint unsigned value;
    int unsigned     done;
    int unsigned     steps;
    prp1     = {cmd.sqe_dw[7], cmd.sqe_dw[6]};
    prp2     = {cmd.sqe_dw[9], cmd.sqe_dw[8]};
    fault_at = 0;
    if (prp1[1:0] != 0) return hn_pkg::SC_PRP_OFFSET_INVALID;
    pages.push_back(prp1);
    done     = 4096 - prp1[11:0];
    fault_at = cmd.total;
    if (done >= cmd.total) return 8'h00;

    // Second page
    fault_at = done;
    if (cmd.total - done <= 4096) begin
      if (prp2[11:0] != 0) return hn_pkg::SC_PRP_OFFSET_INVALID;
      pages.push_back(prp2);
      fault_at = cmd.total;
      return 8'h00;
    end

    // List, whose last entry on a page chains while more than one page remains. A
    // chaining entry is a PRP entry, so it needs a page offset of 0 like a data entry.
    if (prp2[2:0] != 0) return hn_pkg::SC_PRP_OFFSET_INVALID;
    entry = prp2;
    steps = 0;
    while (done < cmd.total) begin
      if (lists.size() == 0 || lists[$] != (entry & ~64'hfff)) lists.push_back(entry & ~64'hfff);
      value = mem.rd64(entry);
      if (value[11:0] != 0) return hn_pkg::SC_PRP_OFFSET_INVALID;
      if (entry[11:0] == 12'hff8 && cmd.total - done > 4096) begin
        entry = value;
        steps++;
        if (steps > cmd.total / 8) begin
          fail($sformatf("function %0d SQ %0d CID %0d: PRP list chains in a loop", cmd.func,
                         cmd.sqid, cmd.cid));
          return 8'h00;
        end
        continue;
      end
      pages.push_back(value);
      done += 4096;
      fault_at = done;
      entry += 8;
    end
    fault_at = cmd.total;
    return 8'h00;
  endfunction

  // Data offset of a host address in the pages of a command, -1 outside them. A read
  // rounded down to 32 bytes below PRP1 counts as offset 0.
  function longint prp_offset_of(hn_tb_cmd cmd, longint unsigned addr);
    longint unsigned start;
    start = 0;
    foreach (cmd.seg_addr[s]) begin
      if ((addr >> 12) == (cmd.seg_addr[s] >> 12)) begin
        if (addr < cmd.seg_addr[s]) return start;
        return start + (addr - cmd.seg_addr[s]);
      end
      start += cmd.seg_len[s];
    end
    return -1;
  endfunction

  // Chunks wholly ahead of the first bad entry move their data, every other chunk ends
  // with the error flag, and no data or list access goes past that entry
  function void check_prp(hn_tb_cmd cmd, bit [14:0] status);
    longint unsigned pages   [$];
    longint unsigned lists   [$];
    hn_tb_sgl_chunk  order   [$];
    hn_tb_sgl_chunk  chunk;
    bit      [  7:0] sc;
    bit      [  7:0] value;
    int unsigned     fault_at;
    int unsigned     covered;
    int unsigned     n;
    int unsigned     start;
    int unsigned     offset;
    longint          at;
    longint unsigned addr;
    bit              reached;
    string           who;
    who = $sformatf("function %0d SQ %0d CID %0d opcode %h", cmd.func, cmd.sqid, cmd.cid,
                    cmd.opcode);
    sc  = prp_walk(cmd, fault_at, pages, lists);
    foreach (pages[p]) begin
      if (p >= cmd.seg_addr.size() || pages[p] != cmd.seg_addr[p]) begin
        fail($sformatf("%s: the walk gives data page %0d at %h, the host laid it at %h", who, p,
                       pages[p], (p < cmd.seg_addr.size()) ? cmd.seg_addr[p] : 0));
        return;
      end
    end

    // Status
    if (sc != 0) begin
      if (status[10:0] != {hn_pkg::SCT_GENERIC, sc}) begin
        fail($sformatf(
             "%s completed with SCT %0h SC %h, expected SCT 0 SC %h for the bad PRP entry at data offset %0d",
             who, status[10:8], status[7:0], sc, fault_at));
      end
    end else begin
      check_status(cmd, status);
    end

    // Chunks by offset
    foreach (cmd.chunks[i]) begin
      chunk = cmd.chunks[i];
      n = order.size();
      while (n > 0 && order[n-1].offset > chunk.offset) n--;
      order.insert(n, chunk);
    end
    covered = 0;
    foreach (order[i]) begin
      if (order[i].offset != covered) begin
        fail($sformatf("%s: chunk at offset %0d follows the bytes up to %0d", who,
                       order[i].offset, covered));
        return;
      end
      covered += order[i].len;
      if (order[i].offset + order[i].len > fault_at && !order[i].error) begin
        fail($sformatf(
             "%s: chunk at offset %0d of %0d bytes ended without the error flag, the PRP entry of data offset %0d is bad",
             who, order[i].offset, order[i].len, fault_at));
        return;
      end
      if (order[i].offset + order[i].len <= fault_at && order[i].error &&
          cmd.exp_sc != hn_pkg::SC_DATA_XFER_ERROR) begin
        fail($sformatf(
             "%s: chunk at offset %0d of %0d bytes ended with the error flag ahead of the first bad PRP entry (data offset %0d)",
             who, order[i].offset, order[i].len, fault_at));
        return;
      end
    end
    if (cmd.dir != DIR_NONE && covered != cmd.total) begin
      fail($sformatf("%s: chunks cover %0d of %0d bytes at the CQE", who, covered, cmd.total));
      return;
    end

    // Pages behind the bad entry, and list pages the walk does not reach, see no access
    foreach (cmd.list_read_at[r]) begin
      reached = 0;
      foreach (lists[l]) if ((cmd.list_read_at[r] & ~64'hfff) == lists[l]) reached = 1;
      if (!reached) begin
        fail($sformatf(
             "%s: PRP list read at %h, in a page that no good entry points to (first bad entry at data offset %0d)",
             who, cmd.list_read_at[r], fault_at));
        return;
      end
    end
    foreach (cmd.data_read_at[r]) begin
      at = prp_offset_of(cmd, cmd.data_read_at[r]);
      if (at < 0 || at >= fault_at) begin
        fail($sformatf(
             "%s: data read at %h of %0d beats, data offset %0d, at or behind the bad PRP entry of data offset %0d",
             who, cmd.data_read_at[r], cmd.data_read_beats[r], at, fault_at));
        return;
      end
    end

    // Bytes to the host: those of chunks that moved are the data, those of failed chunks
    // ahead of the bad entry may be unwritten, and none behind it is written
    if (cmd.dir == DIR_TO) begin
      start = 0;
      n     = 0;
      foreach (cmd.seg_addr[s]) begin
        for (int unsigned i = 0; i < cmd.seg_len[s]; i++) begin
          offset = start + i;
          addr   = cmd.seg_addr[s] + i;
          value  = mem.rd8(addr);
          while (n + 1 < order.size() && offset >= order[n].offset + order[n].len) n++;
          if (offset >= fault_at) begin
            if (value != hn_tb_mem::FillByte) begin
              fail($sformatf(
                   "%s: host byte at %h (data offset %0d) is %h, written behind the bad PRP entry of data offset %0d",
                   who, addr, offset, value, fault_at));
              return;
            end
          end else if (value != cmd.pattern(offset) &&
                       (order.size() == 0 || !order[n].error || value != hn_tb_mem::FillByte)) begin
            fail($sformatf("%s: host byte at %h (data offset %0d) is %h, expected %h", who,
                           addr, offset, value, cmd.pattern(offset)));
            return;
          end
        end
        start += cmd.seg_len[s];
      end
      check_guard(cmd);
    end
    check_data(cmd, status);
  endfunction

  // ==========================================================================
  // Back end, mailbox and interrupts
  // ==========================================================================

  function hn_tb_cmd lookup_sqe(int unsigned func, int unsigned qid, bit [511:0] sqe, string who);
    longint unsigned key;
    hn_tb_cmd        cmd;
    key = cmd_key(func, qid, sqe[31:16]);
    if (!open_cmds.exists(key) && qid == 0 && gone_cmds.exists(key)) begin
      late_mailbox++;
      return null;
    end
    if (!open_cmds.exists(key)) begin
      fail($sformatf(
           "%s got function %0d SQ %0d CID %0d opcode %h, which the host has not open",
           who,
           func,
           qid,
           sqe[31:16],
           sqe[7:0]
           ));
      return null;
    end
    cmd = open_cmds[key];
    if (cmd.dispatched) begin
      fail($sformatf("%s got function %0d SQ %0d CID %0d a second time", who, func, qid, cmd.cid));
    end
    if (cmd.no_dispatch) begin
      fail($sformatf(
           "%s got function %0d SQ %0d CID %0d with PSDT %0d FUSE %0d, which completes at dispatch",
           who, func, qid, cmd.cid, sqe[15:14], sqe[9:8]));
    end
    for (int i = 0; i < 16; i++) begin
      if (sqe[32*i+:32] != cmd.sqe_dw[i]) begin
        fail($sformatf(
             "%s got function %0d SQ %0d CID %0d with dword %0d %h, host wrote %h",
             who,
             func,
             qid,
             cmd.cid,
             i,
             sqe[32*i+:32],
             cmd.sqe_dw[i]
             ));
        break;
      end
    end
    cmd.dispatched = 1;
    return cmd;
  endfunction

  function hn_tb_cmd backend_cmd(int unsigned tag, int unsigned func, int unsigned qid,
                                 bit [511:0] sqe);
    hn_tb_cmd cmd;
    if (qid == 0)
      fail($sformatf("admin command opcode %h of function %0d sent to the back end", sqe[7:0], func
           ));
    if (sqe[15:14] == 2'b11 || sqe[9:8] != 0) begin
      fail($sformatf("command with PSDT %0d FUSE %0d sent to the back end", sqe[15:14], sqe[9:8]));
    end
    cmd = lookup_sqe(func, qid, sqe, "back end");
    if (cmd != null) dispatched_tag[tag] = cmd;
    return cmd;
  endfunction

  function hn_tb_cmd mailbox_cmd(int unsigned func, bit [511:0] sqe);
    if (sqe[15:14] != 0) begin
      fail($sformatf("admin command opcode %h of function %0d with PSDT %0d reached the mailbox",
                     sqe[7:0], func, sqe[15:14]));
    end
    return lookup_sqe(func, 0, sqe, "firmware mailbox");
  endfunction

  function void chunk_error(hn_tb_cmd cmd);
    if (cmd != null) cmd.chunk_err = 1;
  endfunction

  function void chunk_landed(hn_tb_cmd cmd, int unsigned bytes);
    if (cmd != null) cmd.landed += bytes;
  endfunction

  function void backend_abort(hn_pkg::be_abort_t request);
    aborts_seen++;
    if (!request.whole_func && dispatched_tag.exists(request.tag))
      dispatched_tag[request.tag].abort_seen = 1;
  endfunction

  // Every chunk of an SGL command as it ends, walked at the command's CQE
  function void chunk_end(hn_tb_cmd cmd, int unsigned offset, int unsigned bytes, bit error);
    hn_tb_sgl_chunk chunk;
    if (cmd == null || !(cmd.sgl || cmd.prp_walk)) return;
    chunk        = new();
    chunk.offset = offset;
    chunk.len    = bytes;
    chunk.error  = error;
    chunk.order  = cmd.chunks.size();
    cmd.chunks.push_back(chunk);
  endfunction

  // Message address and data name the function and vector they were programmed for
  static function longint unsigned msix_addr(int unsigned func, int unsigned vector);
    return 64'h0000_00fe_e000_0000 | (longint'(func) << 12) | (longint'(vector) << 4);
  endfunction

  static function bit [31:0] msix_data(int unsigned func, int unsigned vector);
    return 32'h5a00_0000 | (func << 16) | vector;
  endfunction

  function void msix_message(int unsigned func, bit [63:0] addr, bit [31:0] data);
    int unsigned     vector;
    longint unsigned key;
    vector = data[15:0];
    if (data[31:24] != 8'h5a || data[23:16] != func) begin
      fail($sformatf("MSI-X message of function %0d carries data %h", func, data));
      return;
    end
    if (addr != msix_addr(func, vector)) begin
      fail($sformatf(
           "MSI-X message of function %0d vector %0d at %h, programmed %h",
           func,
           vector,
           addr,
           msix_addr(
               func, vector
           )
           ));
    end
    key = q_key(func, vector);
    msg_count[key]++;
    if (!cqe_count.exists(key) || msg_count[key] > cqe_count[key]) begin
      fail($sformatf(
           "MSI-X message %0d of function %0d vector %0d comes before its CQE",
           msg_count[key],
           func,
           vector
           ));
    end
  endfunction

  // ==========================================================================
  // Resets
  // ==========================================================================

  function void fence(int unsigned func);
    fence_since[func] = cycle;
  endfunction

  function void unfence(int unsigned func);
    fence_since.delete(func);
  endfunction

  // ==========================================================================
  // Masked vectors
  // ==========================================================================

  function void irq_window(int unsigned func, int unsigned vector, longint wide_from,
                           longint narrow_from, longint narrow_to, longint wide_to);
    hn_tb_irq_window window;
    window             = new();
    window.wide_from   = wide_from;
    window.narrow_from = narrow_from;
    window.narrow_to   = narrow_to;
    window.wide_to     = wide_to;
    irq_windows[q_key(func, vector)].push_back(window);
  endfunction

  function int unsigned irq_events_in(longint unsigned key, longint from, longint to);
    irq_events_in = 0;
    if (!irq_cqe_cycles.exists(key)) return 0;
    foreach (irq_cqe_cycles[key][i]) begin
      if (irq_cqe_cycles[key][i] >= from && irq_cqe_cycles[key][i] <= to) irq_events_in++;
    end
  endfunction

  function void clear_irq(int unsigned func);
    longint unsigned stale[$];
    foreach (irq_cqe_cycles[k]) if ((k >> 16) == func) stale.push_back(k);
    foreach (stale[i]) irq_cqe_cycles.delete(stale[i]);
    stale.delete();
    foreach (irq_windows[k]) if ((k >> 16) == func) stale.push_back(k);
    foreach (stale[i]) irq_windows.delete(stale[i]);
  endfunction

  // Events of one masked interval merge into one message (section 4.1 of the
  // specification), so each window with n events sends n - 1 fewer messages than CQEs
  function bit irq_window_check(longint unsigned k);
    longint unsigned fewest;
    longint unsigned most;
    longint unsigned merged_most;
    longint unsigned merged_least;
    longint unsigned sent;
    int unsigned     wide;
    int unsigned     narrow;
    if (!irq_windows.exists(k)) return 0;
    merged_most  = 0;
    merged_least = 0;
    foreach (irq_windows[k][w]) begin
      wide   = irq_events_in(k, irq_windows[k][w].wide_from, irq_windows[k][w].wide_to);
      narrow = irq_events_in(k, irq_windows[k][w].narrow_from, irq_windows[k][w].narrow_to);
      if (wide > 1) merged_most += wide - 1;
      if (narrow > 1) merged_least += narrow - 1;
    end
    sent   = msg_count.exists(k) ? msg_count[k] : 0;
    fewest = (cqe_count[k] > merged_most) ? cqe_count[k] - merged_most : 0;
    most   = (cqe_count[k] > merged_least) ? cqe_count[k] - merged_least : 0;
    if (sent < fewest || sent > most) begin
      fail($sformatf(
           "function %0d vector %0d: %0d CQEs and %0d MSI-X messages, expected %0d to %0d over %0d mask windows",
           k >> 16,
           k & 16'hffff,
           cqe_count[k],
           sent,
           fewest,
           most,
           irq_windows[k].size()
           ));
    end
    return 1;
  endfunction

  // ==========================================================================
  // End of test
  // ==========================================================================

  function void final_check();
    foreach (open_cmds[k]) begin
      fail($sformatf(
           "function %0d SQ %0d CID %0d opcode %h never completed (dispatched %0b)",
           open_cmds[k].func,
           open_cmds[k].sqid,
           open_cmds[k].cid,
           open_cmds[k].opcode,
           open_cmds[k].dispatched
           ));
    end
    if (irq_exact) begin
      foreach (cqe_count[k]) begin
        if (irq_window_check(k)) continue;
        if (!msg_count.exists(k) || msg_count[k] != cqe_count[k]) begin
          fail($sformatf(
               "function %0d vector %0d: %0d CQEs but %0d MSI-X messages",
               k >> 16,
               k & 16'hffff,
               cqe_count[k],
               msg_count.exists(
                   k
               ) ? msg_count[k] : 0
               ));
        end
      end
    end
  endfunction

endclass
