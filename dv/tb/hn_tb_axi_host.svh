// ============================================================================
// hn_tb_axi_host.svh : host memory AXI slave for the DMA master
// ============================================================================

// Read sources told apart by the top bits of the master ID
typedef enum int {
  READ_SQE,
  READ_DATA,
  READ_LIST
} read_kind_e;

class hn_tb_axi_txn;
  int unsigned           id;
  longint unsigned       addr;
  int unsigned           beats;
  int unsigned           func;
  longint                due;
  int unsigned           beat;
  bit              [1:0] resp;
  int                    acked_serial[$];
  int unsigned           acked_bytes [$];
endclass

class hn_tb_axi_host;

  localparam int unsigned NumIds = 1 << hn_pkg::M_ID_W;

  virtual hn_tb_if vif;
  hn_tb_cfg        cfg;
  hn_tb_mem        mem;
  hn_tb_model      model;

  hn_tb_axi_txn    rd_q           [NumIds] [$];
  hn_tb_axi_txn    aw_q           [     $];
  hn_tb_axi_txn    b_q            [NumIds] [$];
  int unsigned     rd_outstanding;
  int unsigned     wr_outstanding;

  // Figures
  longint unsigned bytes_written;
  longint unsigned bytes_read;

  bit              r_busy;
  int unsigned     r_id;
  bit              b_busy;
  int unsigned     b_id;

  // One SQE read of this function and queue is held for slow_cycles
  int              slow_func = -1;
  int              slow_qid;
  longint          slow_cycles;
  hn_tb_axi_txn    slow_txn;

  // One read of a function and kind, the first at or after hold_from, held for hold_cycles
  int              hold_func = -1;
  read_kind_e      hold_kind;
  longint          hold_from;
  longint          hold_cycles;
  hn_tb_axi_txn    held_txn;
  longint          held_issued = -1;
  longint          held_back = -1;

  // List reads that cover one of these addresses answer with the paired response
  longint unsigned list_fail_at[$];
  bit        [1:0] list_fail_resp[$];

  // The first list read that covers hold_at_addr is held for hold_at_cycles, and shares
  // held_txn, held_issued and held_back with hold_read
  bit              hold_at_armed;
  longint unsigned hold_at_addr;
  longint          hold_at_cycles;

  // Every list read of this function returns no earlier than hold_list_until
  int              hold_list_func = -1;
  longint          hold_list_until;
  // Every SQE read of the functions in park_sqe waits until release_parked
  localparam longint ParkedDue = 64'h7fff_ffff_ffff_ffff;
  bit              park_sqe[int unsigned];
  // With hold_every, each later read of that function and kind issued before the first one
  // returns is held with it
  bit              hold_every;
  int unsigned     held_count;

  // Reads of a function and kind parked until the test lets them go, by func * 4 + kind
  bit              park_on[int unsigned];
  hn_tb_axi_txn    parked[$];

  function new(virtual hn_tb_if vif, hn_tb_cfg cfg, hn_tb_mem mem, hn_tb_model model);
    this.vif   = vif;
    this.cfg   = cfg;
    this.mem   = mem;
    this.model = model;
  endfunction

  function void reset();
    for (int i = 0; i < NumIds; i++) begin
      rd_q[i].delete();
      b_q[i].delete();
    end
    aw_q.delete();
    rd_outstanding = 0;
    wr_outstanding = 0;
    r_busy         = 0;
    b_busy         = 0;
    slow_txn       = null;
    hold_func      = -1;
    held_txn       = null;
    hold_at_armed  = 0;
    hold_list_func = -1;
    park_sqe.delete();
    hold_every     = 0;
    park_on.delete();
    parked.delete();
    vif.m_arready <= 1'b0;
    vif.m_awready <= 1'b0;
    vif.m_wready  <= 1'b0;
    vif.m_rvalid  <= 1'b0;
    vif.m_bvalid  <= 1'b0;
    vif.m_rid     <= '0;
    vif.m_rdata   <= '0;
    vif.m_rresp   <= '0;
    vif.m_rlast   <= 1'b0;
    vif.m_bid     <= '0;
    vif.m_bresp   <= '0;
  endfunction

  // Lets the held read return now. Later reads of its ID waited behind it, so they
  // return within the usual latency.
  function void release_slow();
    if (slow_txn == null) return;
    foreach (rd_q[slow_txn.id][i]) begin
      if (rd_q[slow_txn.id][i].due > model.cycle + cfg.lat_max)
        rd_q[slow_txn.id][i].due = model.cycle + cfg.lat_max;
    end
    slow_txn.due = model.cycle;
    slow_txn = null;
  endfunction

  // Later reads of the held read's ID keep their own latency but return after it
  function void hold_read(int unsigned func, read_kind_e kind, longint cycles, longint from = 0,
                          bit every = 0);
    hold_func   = int'(func);
    hold_kind   = kind;
    hold_cycles = cycles;
    hold_from   = from;
    hold_every  = every;
    held_txn    = null;
    held_issued = -1;
    held_back   = -1;
    held_count  = 0;
  endfunction

  static function int unsigned park_key(int unsigned func, read_kind_e kind);
    return func * 4 + int'(kind);
  endfunction

  function void park_reads(int unsigned func, read_kind_e kind);
    park_on[park_key(func, kind)] = 1;
  endfunction

  // Parked reads return from now, later reads of their IDs within the usual latency
  function void unpark_reads(int unsigned func, read_kind_e kind);
    park_on.delete(park_key(func, kind));
    for (int i = parked.size() - 1; i >= 0; i--) begin
      if (parked[i].func != func || !is_kind(parked[i].id, kind)) continue;
      foreach (rd_q[parked[i].id][n]) begin
        if (rd_q[parked[i].id][n].due > model.cycle + cfg.lat_max)
          rd_q[parked[i].id][n].due = model.cycle + cfg.lat_max;
      end
      parked[i].due = model.cycle;
      parked.delete(i);
    end
  endfunction

  function int unsigned parked_of(int unsigned func, read_kind_e kind);
    parked_of = 0;
    foreach (parked[i]) if (parked[i].func == func && is_kind(parked[i].id, kind)) parked_of++;
  endfunction

  // A list read can supply descriptors from its address up to four descriptors on or the
  // end of its beats
  static function bit list_covers(longint unsigned addr, int unsigned beats,
                                  longint unsigned at);
    longint unsigned last;
    last = (addr & ~64'h1f) + 32 * beats;
    if (addr + 64 < last) last = addr + 64;
    return addr <= at && at < last;
  endfunction

  function void fail_list_read(longint unsigned at, bit [1:0] resp = hn_pkg::AXI_RESP_SLVERR);
    list_fail_at.push_back(at);
    list_fail_resp.push_back(resp);
  endfunction

  function void clear_list_fails();
    list_fail_at.delete();
    list_fail_resp.delete();
  endfunction

  function void hold_list_at(longint unsigned at, longint cycles);
    hold_at_armed  = 1;
    hold_at_addr   = at;
    hold_at_cycles = cycles;
    held_txn       = null;
    held_issued    = -1;
    held_back      = -1;
  endfunction

  // A function has at most two list reads outstanding. The second burst of a line split at
  // 4 KiB follows its first, so it is counted with it.
  function void check_list_reads(hn_tb_axi_txn txn);
    hn_tb_axi_txn open_q[$];
    int unsigned  reads;
    bit           follows;
    open_q.push_back(txn);
    for (int i = 0; i < NumIds; i++) begin
      if (!is_kind(i, READ_LIST)) continue;
      foreach (rd_q[i][j]) if (rd_q[i][j].func == txn.func) open_q.push_back(rd_q[i][j]);
    end
    reads = 0;
    foreach (open_q[r]) begin
      follows = 0;
      foreach (open_q[q]) begin
        if (q != r && (open_q[r].addr & 64'hfff) == 0 &&
            (open_q[q].addr & ~64'h1f) + 32 * open_q[q].beats == open_q[r].addr)
          follows = 1;
      end
      if (!follows) reads++;
    end
    if (reads > 2) begin
      model.fail($sformatf("list read at %h of function %0d makes %0d list reads outstanding",
                           txn.addr, txn.func, reads));
    end
  endfunction

  // Parked reads return from now on, each with its own latency
  function void release_parked();
    park_sqe.delete();
    for (int i = 0; i < NumIds; i++) begin
      for (int j = 0; j < rd_q[i].size(); j++) begin
        if (rd_q[i][j].due == ParkedDue) rd_q[i][j].due = model.cycle + latency();
        if (j > 0 && rd_q[i][j].due < rd_q[i][j-1].due) rd_q[i][j].due = rd_q[i][j-1].due;
      end
    end
    parked.delete();
  endfunction

  static function bit is_kind(int unsigned id, read_kind_e kind);
    bit [hn_pkg::M_ID_W-1:0] value;
    value = hn_pkg::M_ID_W'(id);
    case (kind)
      READ_SQE:  return value[hn_pkg::M_ID_W-1-:3] == 3'b010;
      READ_DATA: return value[hn_pkg::M_ID_W-1-:2] == 2'b00;
      READ_LIST: return value[hn_pkg::M_ID_W-1-:2] == 2'b10;
      default:   return 0;
    endcase
  endfunction

  function bit busy();
    return (rd_outstanding != 0) || (wr_outstanding != 0);
  endfunction

  // ==========================================================================
  // Burst rules
  // ==========================================================================

  function void check_burst(string chan, longint unsigned addr, int unsigned len, int unsigned size,
                            int unsigned burst, int unsigned func, bit is_write);
    longint unsigned first;
    longint unsigned last;
    hn_tb_region     region;
    if (burst != 1) model.fail($sformatf("AXI %s burst type %0d is not INCR", chan, burst));
    if (size != 5) model.fail($sformatf("AXI %s size %0d is not 32 bytes", chan, size));
    if ((len + 1) * 32 > 512)
      model.fail($sformatf("AXI %s length %0d beats over 512 bytes", chan, len + 1));
    first = addr & ~64'h1f;
    last  = first + (len + 1) * 32 - 1;
    if ((first >> 12) != (last >> 12)) begin
      model.fail($sformatf("AXI %s burst at %h of %0d beats crosses 4 KiB", chan, addr, len + 1));
    end
    region = mem.region_of(addr);
    if (region == null) begin
      model.fail($sformatf("AXI %s to unallocated host address %h (function %0d)", chan, addr, func
                 ));
    end else if (region.func != int'(func)) begin
      model.fail($sformatf(
                 "AXI %s at %h carries function %0d, the range belongs to function %0d",
                 chan,
                 addr,
                 func,
                 region.func
                 ));
    end
    model.dma_issue(func, addr, is_write);
  endfunction

  // ==========================================================================
  // Channel processes
  // ==========================================================================

  task run();
    fork
      run_ar();
      run_r();
      run_aw();
      run_w();
      run_b();
    join_none
  endtask

  function longint latency();
    int unsigned span;
    span = cfg.lat_max - cfg.lat_min + 1;
    return longint'(cfg.lat_min + ($urandom % span));
  endfunction

  task run_ar();
    hn_tb_axi_txn txn;
    hn_tb_region  region;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.m_arready <= 1'b0;
        continue;
      end
      if (vif.m_arvalid && vif.m_arready) begin
        txn       = new();
        txn.id    = vif.m_arid;
        txn.addr  = vif.m_araddr;
        txn.beats = vif.m_arlen + 1;
        txn.func  = vif.m_aruser;
        txn.due   = model.cycle + latency();
        txn.beat  = 0;
        txn.resp  = mem.resp_of(txn.addr, txn.beats * 32);
        check_burst("AR", vif.m_araddr, vif.m_arlen, vif.m_arsize, vif.m_arburst, vif.m_aruser, 0);
        if (cfg.trace)
          $display(
              "[%0d] axi ar id %h addr %h beats %0d func %0d",
              model.cycle,
              txn.id,
              txn.addr,
              txn.beats,
              txn.func
          );
        region    = mem.region_of(txn.addr);
        // SQE reads can be made to overtake data reads
        if (cfg.sqe_fast && region != null && region.kind == REGION_SQ) begin
          txn.due = model.cycle + 4;
        end
        if (slow_func >= 0 && region != null && region.kind == REGION_SQ &&
            region.func == slow_func && region.qid == slow_qid) begin
          txn.due   = model.cycle + slow_cycles;
          slow_func = -1;
          slow_txn  = txn;
        end
        if (hold_every && held_txn != null && model.cycle >= held_issued + hold_cycles)
          hold_func = -1;
        if (hold_func >= 0 && txn.func == hold_func && model.cycle >= hold_from &&
            is_kind(txn.id, hold_kind)) begin
          held_count++;
          if (held_txn == null) begin
            txn.due     = model.cycle + hold_cycles;
            held_txn    = txn;
            held_issued = model.cycle;
          end else begin
            txn.due = held_issued + hold_cycles;
          end
          if (!hold_every) hold_func = -1;
          if (cfg.trace)
            $display("[%0d] axi ar id %h addr %h held until %0d", model.cycle, txn.id, txn.addr,
                     txn.due);
        end
        for (int unsigned k = 0; k < 3; k++) begin
          if (park_on.exists(park_key(txn.func, read_kind_e'(k))) &&
              is_kind(txn.id, read_kind_e'(k))) begin
            txn.due = longint'(1) << 62;
            parked.push_back(txn);
          end
        end
        if (is_kind(txn.id, READ_LIST)) begin
          check_list_reads(txn);
          foreach (list_fail_at[i]) begin
            if (list_covers(txn.addr, txn.beats, list_fail_at[i])) txn.resp = list_fail_resp[i];
          end
          if (hold_at_armed && list_covers(txn.addr, txn.beats, hold_at_addr)) begin
            txn.due       = model.cycle + hold_at_cycles;
            hold_at_armed = 0;
            held_txn      = txn;
            held_issued   = model.cycle;
            if (cfg.trace)
              $display("[%0d] axi ar id %h addr %h held for %0d cycles", model.cycle, txn.id,
                       txn.addr, hold_at_cycles);
          end
          if (hold_list_func == int'(txn.func) && txn.due < hold_list_until)
            txn.due = hold_list_until;
        end
        model.host_read(txn.func, txn.id, txn.addr, txn.beats, txn.resp);
        if (park_sqe.exists(txn.func) && is_kind(txn.id, READ_SQE)) begin
          txn.due = ParkedDue;
          parked.push_back(txn);
          if (cfg.trace)
            $display("[%0d] axi ar id %h addr %h parked", model.cycle, txn.id, txn.addr);
        end
        // Same-ID reads return in order, so a later one never overtakes
        if (rd_q[txn.id].size() != 0 && rd_q[txn.id][$].due > txn.due) begin
          txn.due = rd_q[txn.id][$].due;
        end
        rd_q[txn.id].push_back(txn);
        rd_outstanding++;
        model.progress();
      end
      vif.m_arready <= ($urandom % 100) < cfg.ready_pct;
    end
  endtask

  task run_r();
    int unsigned  candidates[$];
    hn_tb_axi_txn txn;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.m_rvalid <= 1'b0;
        continue;
      end
      if (r_busy && vif.m_rvalid && vif.m_rready) begin
        txn = rd_q[r_id][0];
        bytes_read += 32;
        txn.beat++;
        if (txn.beat == txn.beats) begin
          void'(rd_q[r_id].pop_front());
          rd_outstanding--;
          if (txn == held_txn) held_back = model.cycle;
          model.read_done(txn.func, txn.addr, txn.beats, txn.resp);
        end
        r_busy = 0;
        model.progress();
      end
      if (!r_busy) begin
        candidates.delete();
        for (int i = 0; i < NumIds; i++) begin
          if (rd_q[i].size() != 0 && rd_q[i][0].due <= model.cycle) candidates.push_back(i);
        end
        if (candidates.size() != 0 && ($urandom % 100) < cfg.valid_pct) begin
          r_id   = candidates[$urandom%candidates.size()];
          txn    = rd_q[r_id][0];
          r_busy = 1;
          vif.m_rvalid <= 1'b1;
          vif.m_rid    <= hn_pkg::M_ID_W'(r_id);
          vif.m_rdata  <= mem.rd_beat((txn.addr & ~64'h1f) + 32 * txn.beat);
          vif.m_rresp  <= txn.resp;
          vif.m_rlast  <= (txn.beat + 1 == txn.beats);
        end else begin
          vif.m_rvalid <= 1'b0;
        end
      end
    end
  endtask

  task run_aw();
    hn_tb_axi_txn txn;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.m_awready <= 1'b0;
        continue;
      end
      if (vif.m_awvalid && vif.m_awready) begin
        txn       = new();
        txn.id    = vif.m_awid;
        txn.addr  = vif.m_awaddr;
        txn.beats = vif.m_awlen + 1;
        txn.func  = vif.m_awuser;
        txn.beat  = 0;
        txn.resp  = mem.resp_of(txn.addr, txn.beats * 32);
        check_burst("AW", vif.m_awaddr, vif.m_awlen, vif.m_awsize, vif.m_awburst, vif.m_awuser, 1);
        if (cfg.trace)
          $display(
              "[%0d] axi aw id %h addr %h beats %0d func %0d",
              model.cycle,
              txn.id,
              txn.addr,
              txn.beats,
              txn.func
          );
        aw_q.push_back(txn);
        wr_outstanding++;
        model.progress();
      end
      vif.m_awready <= ($urandom % 100) < cfg.ready_pct;
    end
  endtask

  // W is taken only behind an accepted AW, so the beats can be checked in AW order
  task run_w();
    hn_tb_axi_txn    txn;
    longint unsigned beat_addr;
    hn_tb_region     region;
    int unsigned     count;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.m_wready <= 1'b0;
        continue;
      end
      if (vif.m_wvalid && vif.m_wready) begin
        txn       = aw_q[0];
        beat_addr = (txn.addr & ~64'h1f) + 32 * txn.beat;
        if (vif.m_wlast != (txn.beat + 1 == txn.beats)) begin
          model.fail($sformatf(
                     "AXI W beat %0d of %0d (AW %h) has WLAST %0b",
                     txn.beat + 1,
                     txn.beats,
                     txn.addr,
                     vif.m_wlast
                     ));
        end
        count = 0;
        for (int i = 0; i < 32; i++) begin
          if (vif.m_wstrb[i]) begin
            count++;
            if (beat_addr + i < txn.addr) begin
              model.fail($sformatf("AXI W strobe below the burst start %h", txn.addr));
            end
            if (txn.resp == 2'b00) mem.wr8(beat_addr + i, vif.m_wdata[8*i+:8]);
          end
        end
        bytes_written += count;
        region = mem.region_of(beat_addr);
        if (region != null && region.cmd_serial >= 0) begin
          txn.acked_serial.push_back(region.cmd_serial);
          txn.acked_bytes.push_back(count);
        end
        if (txn.resp == 2'b00) model.write_beat(txn.func, beat_addr, vif.m_wdata, vif.m_wstrb);
        txn.beat++;
        if (txn.beat == txn.beats) begin
          void'(aw_q.pop_front());
          if (cfg.b_lat != 0) txn.due = model.cycle + cfg.b_lat;
          else txn.due = model.cycle + 2 + ($urandom % 8);
          b_q[txn.id].push_back(txn);
        end
        model.progress();
      end
      vif.m_wready <= (aw_q.size() != 0) && (($urandom % 100) < cfg.ready_pct);
    end
  endtask

  task run_b();
    int unsigned  candidates[$];
    hn_tb_axi_txn txn;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.m_bvalid <= 1'b0;
        continue;
      end
      if (b_busy && vif.m_bvalid && vif.m_bready) begin
        txn = b_q[b_id].pop_front();
        wr_outstanding--;
        if (cfg.trace) $display("[%0d] axi b id %h addr %h", model.cycle, txn.id, txn.addr);
        if (txn.resp == 2'b00) begin
          foreach (txn.acked_serial[i]) model.write_acked(txn.acked_serial[i], txn.acked_bytes[i]);
        end
        b_busy = 0;
        model.progress();
      end
      if (!b_busy) begin
        candidates.delete();
        for (int i = 0; i < NumIds; i++) begin
          if (b_q[i].size() != 0 && b_q[i][0].due <= model.cycle) candidates.push_back(i);
        end
        if (candidates.size() != 0 && ($urandom % 100) < cfg.valid_pct) begin
          b_id   = candidates[$urandom%candidates.size()];
          b_busy = 1;
          vif.m_bvalid <= 1'b1;
          vif.m_bid    <= hn_pkg::M_ID_W'(b_id);
          vif.m_bresp  <= b_q[b_id][0].resp;
        end else begin
          vif.m_bvalid <= 1'b0;
        end
      end
    end
  endtask

endclass
