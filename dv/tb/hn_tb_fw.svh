// ============================================================================
// hn_tb_fw.svh : firmware model on the APB register block
// ============================================================================

class hn_tb_fw_cmd;
  int unsigned tag;
  int unsigned gen;
  int unsigned func;
  bit [31:0] dw[16];
endclass

class hn_tb_fw_event;
  int unsigned code;
  int unsigned func;
  int unsigned info;
  longint      cycle;
endclass

class hn_tb_fw;

  virtual hn_tb_if vif;
  hn_tb_cfg        cfg;
  hn_tb_model      model;
  hn_tb_backend    backend;
  semaphore        lock;
  semaphore        seq;

  hn_tb_fw_event   events                    [$];
  hn_tb_fw_cmd     held_aer                  [$];
  hn_tb_fw_cmd     mbox_log                  [$];
  int unsigned     nsq_granted[int unsigned];
  bit              use_irq                        = 1;
  bit              stop;
  int unsigned     admin_handled;

  // Drains the event FIFO again after each mailbox command, so that a busy mailbox does not
  // keep events waiting
  bit              events_between;

  // Status polls of a queue command before it is reported as never done
  int unsigned     qcmd_polls                     = 4000;

  // Feature values kept per function, because the staging registers are shared
  int unsigned     arb_feature[int unsigned];
  int unsigned     arb_weight[int unsigned];
  int unsigned     coal_value[int unsigned];
  bit              cd_vector[int unsigned];

  // Admin commands kept unanswered, counted per function and opcode
  int unsigned     hold_admin[int unsigned];
  hn_tb_fw_cmd     held_cmds                 [$];

  // Acknowledgement of EVT_FUNC_RESET, held back for the tags a test names
  bit              evt_ack                        = 1;
  bit              ack_hold[int unsigned];
  int unsigned     acks_waiting              [$];

  function new(virtual hn_tb_if vif, hn_tb_cfg cfg, hn_tb_model model, hn_tb_backend backend);
    this.vif     = vif;
    this.cfg     = cfg;
    this.model   = model;
    this.backend = backend;
    lock         = new(1);
    seq          = new(1);
  endfunction

  function void reset();
    events.delete();
    held_aer.delete();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endfunction

  // ==========================================================================
  // APB access
  // ==========================================================================

  task apb(bit write, hn_regs_pkg::fw_addr_t addr, bit [31:0] wdata, output bit [31:0] rdata,
           output bit slverr);
    int unsigned wait_cycles;
    lock.get();
    @(posedge vif.clk);
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= wdata;
    vif.pstrb   <= write ? 4'hf : 4'h0;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    wait_cycles = 0;
    do begin
      @(posedge vif.clk);
      wait_cycles++;
      if (wait_cycles > 10000) begin
        model.fatal($sformatf("APB access to %h gets no PREADY", addr));
      end
    end while (!vif.pready);
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    lock.put();
  endtask

  task wr(hn_regs_pkg::fw_addr_t addr, bit [31:0] data);
    bit [31:0] unused;
    bit        err;
    apb(1, addr, data, unused, err);
    if (err) model.fail($sformatf("APB write to %h answered PSLVERR", addr));
  endtask

  task rd(hn_regs_pkg::fw_addr_t addr, output bit [31:0] data);
    bit err;
    apb(0, addr, 0, data, err);
    if (err) model.fail($sformatf("APB read of %h answered PSLVERR", addr));
  endtask

  // Parking cap of one function, staged and applied
  task park_cap(int unsigned func, int unsigned cap);
    wr(hn_regs_pkg::FW_FUNC_SEL, func);
    wr(hn_regs_pkg::FW_PARK_CAP, cap);
    wr(hn_regs_pkg::FW_CFG_APPLY, 32'h1 << hn_regs_pkg::APPLY_PARK_BIT);
  endtask

  // ==========================================================================
  // Resource and queue commands
  // ==========================================================================

  task rsc(hn_pkg::rsc_op_e op, int unsigned func, hn_pkg::rsc_type_e rtype, int unsigned count,
           output hn_pkg::rsc_reason_e reason, output bit [31:0] data);
    bit [31:0] status;
    int unsigned polls;
    seq.get();
    wr(hn_regs_pkg::FW_RSC_CMD,
       (32'(op) << hn_regs_pkg::RSC_OP_LSB) |
       (32'(rtype) << hn_regs_pkg::RSC_TYPE_BIT) | (func << hn_regs_pkg::RSC_FUNC_LSB) |
       (count << hn_regs_pkg::RSC_COUNT_LSB));
    wr(hn_regs_pkg::FW_RSC_GO, 32'h1);
    polls = 0;
    do begin
      rd(hn_regs_pkg::FW_RSC_STATUS, status);
      polls++;
    end while (status[hn_regs_pkg::RSC_BUSY_BIT] && polls < 2000);
    if (status[hn_regs_pkg::RSC_BUSY_BIT])
      model.fail($sformatf("resource command %s stays busy", op.name()));
    reason = hn_pkg::rsc_reason_e'(status[hn_regs_pkg::RSC_REASON_LSB+:hn_regs_pkg::RSC_REASON_W]);
    rd(hn_regs_pkg::FW_RSC_DATA, data);
    wr(hn_regs_pkg::FW_IRQ_STATUS, 32'h1 << hn_regs_pkg::IRQ_RSC_BIT);
    seq.put();
  endtask

  task rsc_expect(hn_pkg::rsc_op_e op, int unsigned func, hn_pkg::rsc_type_e rtype,
                  int unsigned count, hn_pkg::rsc_reason_e expect_reason);
    hn_pkg::rsc_reason_e        reason;
    bit                  [31:0] data;
    rsc(op, func, rtype, count, reason, data);
    if (reason != expect_reason) begin
      model.fail($sformatf(
                 "resource command %s function %0d %s count %0d: reason %s, expected %s",
                 op.name(),
                 func,
                 rtype.name(),
                 count,
                 reason.name(),
                 expect_reason.name()
                 ));
    end
  endtask

  // Returns the NVMe status, or all ones when the command was refused
  task qcmd(hn_tb_fw_cmd cmd, hn_pkg::qcmd_op_e op, int unsigned qid, longint unsigned base,
            int unsigned qsize, int unsigned cqid, int unsigned prio, int unsigned iv, bit ien,
            bit pc, output bit [15:0] status);
    bit [31:0] value;
    int unsigned polls;
    seq.get();
    wr(hn_regs_pkg::FW_QCMD_TAG, (cmd.gen << hn_regs_pkg::GEN_LSB) | cmd.tag);
    wr(hn_regs_pkg::FW_QCMD_OP,
       (32'(op) << hn_regs_pkg::QCMD_OP_LSB) |
       (cmd.func << hn_regs_pkg::QCMD_FUNC_LSB) | (qid << hn_regs_pkg::QCMD_QID_LSB));
    wr(hn_regs_pkg::FW_QCMD_BASE_LO, base[31:0]);
    wr(hn_regs_pkg::FW_QCMD_BASE_HI, base[63:32]);
    wr(hn_regs_pkg::FW_QCMD_SIZE,
       (qsize << hn_regs_pkg::QCMD_QSIZE_LSB) | (cqid << hn_regs_pkg::QCMD_CQID_LSB));
    wr(hn_regs_pkg::FW_QCMD_ATTR,
       (32'(pc) << hn_regs_pkg::QCMD_PC_BIT) |
       (32'(ien) << hn_regs_pkg::QCMD_IEN_BIT) | (prio << hn_regs_pkg::QCMD_PRIO_LSB) |
       (iv << hn_regs_pkg::QCMD_IV_LSB));
    wr(hn_regs_pkg::FW_QCMD_GO, 32'h1);
    polls = 0;
    do begin
      rd(hn_regs_pkg::FW_QCMD_STATUS, value);
      polls++;
    end while (!(value[hn_regs_pkg::QCMD_DONE_BIT] || value[hn_regs_pkg::QCMD_REFUSED_BIT]) &&
               polls < qcmd_polls);
    if (!(value[hn_regs_pkg::QCMD_DONE_BIT] || value[hn_regs_pkg::QCMD_REFUSED_BIT]))
      model.fail($sformatf("queue command %s never done", op.name()));
    wr(hn_regs_pkg::FW_IRQ_STATUS, 32'h1 << hn_regs_pkg::IRQ_QCMD_BIT);
    seq.put();
    if (cfg.trace)
      $display(
          "[%0d] fw queue command %s func %0d qid %0d status word %h",
          model.cycle,
          op.name(),
          cmd.func,
          qid,
          value
      );
    if (value[hn_regs_pkg::QCMD_REFUSED_BIT]) status = 16'hffff;
    else status = {1'b0, value[hn_regs_pkg::QCMD_STATUS_LSB+:15]};
  endtask

  // ==========================================================================
  // Data and completions
  // ==========================================================================

  // Moves the command's data in 512-byte chunks through back-end buffers
  task transfer(hn_tb_fw_cmd cmd, hn_tb_cmd ref_cmd, bit from_host, output bit ok);
    int                 handle;
    int unsigned        bytes;
    bit          [31:0] status;
    int unsigned        polls;
    ok = 1;
    for (int unsigned offset = 0; offset < ref_cmd.total; offset += bytes) begin
      bytes = ref_cmd.total - offset;
      if (bytes > 512) bytes = 512;
      do begin
        handle = backend.alloc_handle();
        if (handle < 0) @(posedge vif.clk);
      end while (handle < 0);
      begin
        hn_tb_be_chunk chunk;
        chunk                    = new();
        chunk.tag                = cmd.tag;
        chunk.offset             = offset;
        chunk.bytes              = bytes;
        chunk.from_host          = from_host;
        chunk.firmware           = 1;
        chunk.cmd                = ref_cmd;
        backend.chunk_of[handle] = chunk;
      end
      if (!from_host) begin
        for (int unsigned i = 0; i < bytes; i++) begin
          backend.buf_write_byte(handle, i, ref_cmd.pattern(offset + i));
        end
      end
      seq.get();
      wr(hn_regs_pkg::FW_XFER_TAG,
         (32'(from_host) << hn_regs_pkg::XFER_DIR_BIT) |
         (cmd.gen << hn_regs_pkg::GEN_LSB) | cmd.tag);
      wr(hn_regs_pkg::FW_XFER_HANDLE, handle);
      wr(hn_regs_pkg::FW_XFER_OFFSET, offset);
      wr(hn_regs_pkg::FW_XFER_LEN, bytes / 4);
      wr(hn_regs_pkg::FW_XFER_TOTAL, ref_cmd.total);
      wr(hn_regs_pkg::FW_XFER_GO, 32'h1);
      polls = 0;
      do begin
        rd(hn_regs_pkg::FW_XFER_STATUS, status);
        polls++;
      end while (!(status[hn_regs_pkg::XFER_DONE_BIT] || status[hn_regs_pkg::XFER_REFUSED_BIT]) &&
                 polls < 4000);
      wr(hn_regs_pkg::FW_IRQ_STATUS, 32'h1 << hn_regs_pkg::IRQ_XFER_BIT);
      seq.put();
      if (!(status[hn_regs_pkg::XFER_DONE_BIT] || status[hn_regs_pkg::XFER_REFUSED_BIT])) begin
        model.fail($sformatf("firmware transfer of tag %0d offset %0d never done", cmd.tag, offset
                   ));
        ok = 0;
      end else if (status[hn_regs_pkg::XFER_ERROR_BIT] || status[hn_regs_pkg::XFER_REFUSED_BIT]) begin
        ok = 0;
      end else if (from_host) begin
        for (int unsigned i = 0; i < bytes; i++) begin
          if (backend.buf_read_byte(handle, i) != ref_cmd.pattern(offset + i)) begin
            model.fail($sformatf(
                       "firmware transfer of tag %0d: byte %0d is %h, host wrote %h",
                       cmd.tag,
                       offset + i,
                       backend.buf_read_byte(
                           handle, i
                       ),
                       ref_cmd.pattern(
                           offset + i
                       )
                       ));
            break;
          end
        end
        ref_cmd.landed += bytes;
      end
      backend.free_handle(handle);
      if (!ok) break;
    end
  endtask

  task complete(hn_tb_fw_cmd cmd, bit [14:0] status, bit [31:0] dw0);
    seq.get();
    wr(hn_regs_pkg::FW_CPL_TAG, (cmd.gen << hn_regs_pkg::GEN_LSB) | cmd.tag);
    wr(hn_regs_pkg::FW_CPL_DW0, dw0);
    wr(hn_regs_pkg::FW_CPL_STATUS, 32'(status));
    seq.put();
  endtask

  static function bit [14:0] nvme_status(bit [2:0] sct, bit [7:0] sc);
    return {4'b0, sct, sc};
  endfunction

  // ==========================================================================
  // Main loop
  // ==========================================================================

  task run();
    bit [31:0] irq;
    bit [31:0] count;
    forever begin
      if (use_irq) begin
        do @(posedge vif.clk); while (!(vif.rst_n && vif.fw_irq) && !stop);
      end else begin
        repeat (16) @(posedge vif.clk);
      end
      if (stop) begin
        @(posedge vif.clk);
        continue;
      end
      // Status is cleared before the queues are drained, so a later arrival raises it again
      rd(hn_regs_pkg::FW_IRQ_STATUS, irq);
      wr(hn_regs_pkg::FW_IRQ_STATUS,
         irq & ((32'h1 << hn_regs_pkg::IRQ_MBOX_BIT) | (32'h1 << hn_regs_pkg::IRQ_EVT_BIT)));
      rd(hn_regs_pkg::FW_EVT_STATUS, count);
      while (count[hn_regs_pkg::EVT_COUNT_LSB+:hn_regs_pkg::EVT_COUNT_W] != 0) begin
        take_event();
        rd(hn_regs_pkg::FW_EVT_STATUS, count);
      end
      rd(hn_regs_pkg::FW_MBOX_STATUS, count);
      while (count[hn_regs_pkg::MBOX_COUNT_LSB+:hn_regs_pkg::MBOX_COUNT_W] != 0) begin
        take_command();
        if (events_between) begin
          rd(hn_regs_pkg::FW_EVT_STATUS, count);
          while (count[hn_regs_pkg::EVT_COUNT_LSB+:hn_regs_pkg::EVT_COUNT_W] != 0) begin
            take_event();
            rd(hn_regs_pkg::FW_EVT_STATUS, count);
          end
        end
        rd(hn_regs_pkg::FW_MBOX_STATUS, count);
      end
    end
  endtask

  task init();
    bit [31:0] value;
    rd(hn_regs_pkg::FW_ID, value);
    if (value != hn_regs_pkg::FW_ID_VALUE) model.fail($sformatf("FW_ID reads %h", value));
    rd(hn_regs_pkg::FW_NUM_FUNC, value);
    if (value != cfg.num_func)
      model.fail($sformatf("FW_NUM_FUNC reads %0d, build has %0d", value, cfg.num_func));
    rd(hn_regs_pkg::FW_NUM_TAGS, value);
    if (value != cfg.num_tags)
      model.fail($sformatf("FW_NUM_TAGS reads %0d, build has %0d", value, cfg.num_tags));
    wr(hn_regs_pkg::FW_IRQ_ENABLE,
       (32'h1 << hn_regs_pkg::IRQ_MBOX_BIT) | (32'h1 << hn_regs_pkg::IRQ_EVT_BIT));
  endtask

  task take_event();
    bit            [31:0] head;
    hn_tb_fw_event        evt;
    hn_tb_fw_cmd          aer;
    rd(hn_regs_pkg::FW_EVT_HEAD, head);
    wr(hn_regs_pkg::FW_EVT_POP, 32'h1);
    if (!head[hn_regs_pkg::EVT_VALID_BIT]) begin
      model.fail("event FIFO counts an event but its head is not valid");
      return;
    end
    evt       = new();
    evt.code  = head[hn_regs_pkg::EVT_CODE_LSB+:hn_regs_pkg::EVT_CODE_W];
    evt.func  = head[hn_regs_pkg::EVT_FUNC_LSB+:6];
    evt.info  = head[hn_regs_pkg::EVT_INFO_LSB+:16];
    evt.cycle = model.cycle;
    if (cfg.trace)
      $display(
          "[%0d] fw event code %0d func %0d info %h", model.cycle, evt.code, evt.func, evt.info
      );
    events.push_back(evt);
    if (evt.code == hn_pkg::EVT_SHUTDOWN) wr(hn_regs_pkg::FW_SHN_ACK, evt.func);
    if (evt.code == hn_pkg::EVT_FUNC_RESET) begin
      // The event names the reclaimed command by tag and generation
      for (int i = held_aer.size() - 1; i >= 0; i--) begin
        if (held_aer[i].func == evt.func && held_aer[i].tag == evt.info[9:0] &&
            held_aer[i].gen == evt.info[13:10])
          held_aer.delete(i);
      end
      for (int i = held_cmds.size() - 1; i >= 0; i--) begin
        if (held_cmds[i].func == evt.func && held_cmds[i].tag == evt.info[9:0] &&
            held_cmds[i].gen == evt.info[13:10])
          held_cmds.delete(i);
      end
      // The tag stays quarantined until the event is acknowledged
      if (evt_ack) ack_reset(evt.info);
    end
    // Doorbell errors complete a held Asynchronous Event Request of the function
    if (evt.code == hn_pkg::EVT_INVALID_DB_REG || evt.code == hn_pkg::EVT_INVALID_DB_VALUE) begin
      foreach (held_aer[i]) begin
        if (held_aer[i].func == evt.func) begin
          aer = held_aer[i];
          held_aer.delete(i);
          complete(aer, 0, {
                   8'h0, 8'h01, (evt.code == hn_pkg::EVT_INVALID_DB_REG) ? 8'h00 : 8'h01, 8'h00});
          break;
        end
      end
    end
  endtask

  task ack_reset(bit [15:0] info);
    if (ack_hold.exists(info[9:0])) acks_waiting.push_back(info);
    else wr(hn_regs_pkg::FW_EVT_ACK, 32'(info[13:0]));
  endtask

  // Writes the acknowledgements held back for one tag
  task release_ack(int unsigned tag);
    ack_hold.delete(tag);
    for (int i = 0; i < acks_waiting.size(); i++) begin
      if (acks_waiting[i][9:0] == tag) begin
        wr(hn_regs_pkg::FW_EVT_ACK, 32'(acks_waiting[i][13:0]));
        acks_waiting.delete(i);
        i--;
      end
    end
  endtask

  function int count_events(int unsigned code, int func = -1);
    count_events = 0;
    foreach (events[i]) begin
      if (events[i].code == code && (func < 0 || events[i].func == func)) count_events++;
    end
  endfunction

  task take_command();
    bit [31:0] head;
    hn_tb_fw_cmd cmd;
    bit [511:0] sqe;
    rd(hn_regs_pkg::FW_MBOX_HEAD, head);
    if (!head[hn_regs_pkg::MBOX_VALID_BIT]) begin
      model.fail("mailbox counts a command but its head is not valid");
      wr(hn_regs_pkg::FW_MBOX_POP, 32'h1);
      return;
    end
    cmd      = new();
    cmd.tag  = head[hn_regs_pkg::TAG_LSB+:hn_regs_pkg::TAG_W];
    cmd.gen  = head[hn_regs_pkg::GEN_LSB+:hn_regs_pkg::GEN_W];
    cmd.func = head[hn_regs_pkg::MBOX_FUNC_LSB+:6];
    for (int i = 0; i < 16; i++) begin
      rd(hn_regs_pkg::fw_addr_t'(hn_regs_pkg::FW_MBOX_SQE + 4 * i), cmd.dw[i]);
      sqe[32*i+:32] = cmd.dw[i];
    end
    wr(hn_regs_pkg::FW_MBOX_POP, 32'h1);
    if (cfg.trace)
      $display(
          "[%0d] fw mailbox tag %0d gen %0d func %0d opcode %h cid %0d",
          model.cycle,
          cmd.tag,
          cmd.gen,
          cmd.func,
          cmd.dw[0][7:0],
          cmd.dw[0][31:16]
      );
    mbox_log.push_back(cmd);
    admin_handled++;
    handle_admin(cmd, model.mailbox_cmd(cmd.func, sqe));
  endtask

  // ==========================================================================
  // Admin commands
  // ==========================================================================

  task handle_admin(hn_tb_fw_cmd cmd, hn_tb_cmd ref_cmd);
    bit [ 7:0] opcode;
    bit [15:0] qstatus;
    bit        ok;
    bit [31:0] dw0;
    bit [14:0] status;
    opcode = cmd.dw[0][7:0];
    dw0    = 0;
    status = 0;
    if (hold_admin.exists((cmd.func << 8) | opcode) && hold_admin[(cmd.func<<8)|opcode] != 0) begin
      hold_admin[(cmd.func<<8)|opcode]--;
      held_cmds.push_back(cmd);
      return;
    end
    case (opcode)
      8'h06: begin
        if (ref_cmd == null) status = nvme_status(0, hn_pkg::SC_INVALID_FIELD);
        else begin
          transfer(cmd, ref_cmd, 0, ok);
          if (!ok) status = nvme_status(0, hn_pkg::SC_DATA_XFER_ERROR);
        end
      end
      8'h05, 8'h01: begin
        if (opcode == 8'h05) begin
          qcmd(cmd, hn_pkg::QCMD_CREATE_CQ, cmd.dw[10][15:0], {cmd.dw[7], cmd.dw[6]},
               cmd.dw[10][31:16], 0, 0, cmd.dw[11][31:16], cmd.dw[11][1], cmd.dw[11][0], qstatus);
        end else begin
          qcmd(cmd, hn_pkg::QCMD_CREATE_SQ, cmd.dw[10][15:0], {cmd.dw[7], cmd.dw[6]},
               cmd.dw[10][31:16], cmd.dw[11][31:16], cmd.dw[11][2:1], 0, 0, cmd.dw[11][0], qstatus);
        end
        if (qstatus == 16'hffff) return;
        status = qstatus[14:0];
      end
      8'h00, 8'h04: begin
        qcmd(cmd, (opcode == 8'h00) ? hn_pkg::QCMD_DELETE_SQ : hn_pkg::QCMD_DELETE_CQ,
             cmd.dw[10][15:0], 0, 0, 0, 0, 0, 0, 0, qstatus);
        if (qstatus == 16'hffff) return;
        status = qstatus[14:0];
      end
      8'h09, 8'h0a: features(cmd, opcode == 8'h09, status, dw0);
      8'h1c: virt_mgmt(cmd, status, dw0);
      8'h0c: begin
        held_aer.push_back(cmd);
        return;
      end
      8'h08: abort_cmd(cmd, dw0);
      default: status = nvme_status(0, hn_pkg::SC_INVALID_OPCODE);
    endcase
    complete(cmd, status, dw0);
  endtask

  // Host Abort: the target's tag comes from the commands the back end holds
  task abort_cmd(hn_tb_fw_cmd cmd, output bit [31:0] dw0);
    int target;
    target = -1;
    foreach (backend.tags[t]) begin
      if (backend.tags[t].func == cmd.func && backend.tags[t].qid == cmd.dw[10][15:0] &&
          backend.tags[t].cmd != null && backend.tags[t].cmd.cid == cmd.dw[10][31:16] &&
          !backend.tags[t].cpl_sent) begin
        target = t;
      end
    end
    dw0 = (target < 0) ? 32'h1 : 32'h0;
    if (target >= 0) wr(hn_regs_pkg::FW_ABORT, (cmd.func << hn_regs_pkg::ABORT_FUNC_LSB) | target);
  endtask

  task features(hn_tb_fw_cmd cmd, bit set, output bit [14:0] status, output bit [31:0] dw0);
    bit                  [ 7:0] fid;
    hn_pkg::rsc_reason_e        reason;
    bit                  [31:0] data;
    int unsigned                nq;
    fid    = cmd.dw[10][7:0];
    status = 0;
    dw0    = 0;
    case (fid)
      8'h07: begin
        rsc(hn_pkg::RSC_QUERY_FUNC, cmd.func, hn_pkg::RSC_VQ, 0, reason, data);
        nq = data[hn_regs_pkg::RSC_DATA_COUNT_LSB+:hn_regs_pkg::RSC_DATA_FIELD_W];
        if (cmd.func == 0) nq += hn_pkg::PF_PRIV_VQ;
        nq = (nq > 1) ? nq - 1 : 1;
        if (set) begin
          if (cmd.dw[11][15:0] == 16'hffff || cmd.dw[11][31:16] == 16'hffff) begin
            status = nvme_status(0, hn_pkg::SC_INVALID_FIELD);
          end else begin
            if (cmd.dw[11][15:0] + 1 < nq) nq = cmd.dw[11][15:0] + 1;
            nsq_granted[cmd.func] = nq;
          end
        end else if (nsq_granted.exists(cmd.func)) begin
          nq = nsq_granted[cmd.func];
        end
        dw0 = {16'(nq - 1), 16'(nq - 1)};
      end
      8'h01: begin
        if (set) arbitration_set(cmd.func, cmd.dw[11]);
        else dw0 = arbitration_of(cmd.func);
      end
      8'h08: begin
        if (set) coalescing_set(cmd.func, cmd.dw[11][15:0]);
        else if (coal_value.exists(cmd.func)) dw0 = coal_value[cmd.func];
      end
      8'h09:   vector_config(cmd.func, set, cmd.dw[11], status, dw0);
      default: status = nvme_status(0, hn_pkg::SC_INVALID_FIELD);
    endcase
  endtask

  // ==========================================================================
  // Per-function settings behind Set Features
  // ==========================================================================

  function bit [31:0] arbitration_of(int unsigned func);
    if (arb_feature.exists(func)) return arb_feature[func];
    return 32'(hn_regs_pkg::ARB_BURST_RESET);
  endfunction

  // Restages both arbitration registers, since one apply sends the pair
  task apply_arbitration(int unsigned func);
    bit [31:0] feature;
    bit [ 7:0] weight;
    feature = arbitration_of(func);
    weight  = arb_weight.exists(func) ? arb_weight[func] : hn_regs_pkg::ARB_WEIGHT_RESET;
    seq.get();
    wr(hn_regs_pkg::FW_FUNC_SEL, func);
    wr(hn_regs_pkg::FW_ARB_CFG,
       (32'(weight) << hn_regs_pkg::ARB_WEIGHT_LSB) |
       (32'(feature[2:0]) << hn_regs_pkg::ARB_BURST_LSB));
    wr(hn_regs_pkg::FW_ARB_PRIO,
       (32'(feature[15:8]) << hn_regs_pkg::ARB_LPW_LSB) |
       (32'(feature[23:16]) << hn_regs_pkg::ARB_MPW_LSB) |
       (32'(feature[31:24]) << hn_regs_pkg::ARB_HPW_LSB));
    wr(hn_regs_pkg::FW_CFG_APPLY, 32'h1 << hn_regs_pkg::APPLY_ARB_BIT);
    seq.put();
  endtask

  // Arbitration feature: AB in bits 2:0, LPW, MPW and HPW in the upper bytes
  task arbitration_set(int unsigned func, bit [31:0] value);
    arb_feature[func] = value & 32'hffff_ff07;
    apply_arbitration(func);
  endtask

  // Function weight of the fair share across functions
  task set_weight(int unsigned func, bit [7:0] weight);
    arb_weight[func] = weight;
    apply_arbitration(func);
  endtask

  task coalescing_set(int unsigned func, bit [15:0] value);
    coal_value[func] = value;
    seq.get();
    wr(hn_regs_pkg::FW_FUNC_SEL, func);
    wr(hn_regs_pkg::FW_COAL_CFG,
       (32'(value[7:0]) << hn_regs_pkg::COAL_THR_LSB) |
       (32'(value[15:8]) << hn_regs_pkg::COAL_TIME_LSB));
    wr(hn_regs_pkg::FW_CFG_APPLY, 32'h1 << hn_regs_pkg::APPLY_COAL_BIT);
    seq.put();
  endtask

  // Interrupt Vector Configuration: the vector's VI slot comes from the resource map
  task vector_config(int unsigned func, bit set, bit [31:0] value, output bit [14:0] status,
                     output bit [31:0] dw0);
    hn_pkg::rsc_reason_e        reason;
    bit                  [31:0] data;
    int unsigned                key;
    status = 0;
    dw0    = 0;
    rsc(hn_pkg::RSC_QUERY_MAP, func, hn_pkg::RSC_VI, value[15:0], reason, data);
    if (reason != hn_pkg::RSC_OK || !data[hn_regs_pkg::RSC_DATA_HIT_BIT]) begin
      status = nvme_status(0, hn_pkg::SC_INVALID_FIELD);
      return;
    end
    key = (func << 16) | value[15:0];
    if (set) begin
      cd_vector[key] = value[16];
      seq.get();
      wr(hn_regs_pkg::FW_COAL_VEC,
         (32'(data[hn_regs_pkg::RSC_DATA_COUNT_LSB+:hn_regs_pkg::RSC_DATA_FIELD_W]) <<
          hn_regs_pkg::COAL_VEC_SLOT_LSB) |
         (32'(value[16]) << hn_regs_pkg::COAL_VEC_CD_BIT));
      seq.put();
    end else begin
      dw0 = {15'h0, cd_vector.exists(key) ? cd_vector[key] : 1'b0, value[15:0]};
    end
  endtask

  // Virtualization Management onto resource commands
  task virt_mgmt(hn_tb_fw_cmd cmd, output bit [14:0] status, output bit [31:0] dw0);
    bit                  [ 3:0] act;
    bit                  [ 2:0] rt;
    int unsigned                cntlid;
    int unsigned                nr;
    hn_pkg::rsc_reason_e        reason;
    bit                  [31:0] data;
    act    = cmd.dw[10][3:0];
    rt     = cmd.dw[10][10:8];
    cntlid = cmd.dw[10][31:16];
    nr     = cmd.dw[11][15:0];
    dw0    = 0;
    status = 0;
    if (cmd.func != 0) begin
      status = nvme_status(0, hn_pkg::SC_INVALID_OPCODE);
      return;
    end
    if (cntlid >= cfg.num_func) begin
      status = nvme_status(1, hn_pkg::SC_INVALID_CTRL_ID);
      return;
    end
    case (act)
      4'h1: rsc(hn_pkg::RSC_PRIMARY_SET, 0, hn_pkg::rsc_type_e'(rt[0]), nr, reason, data);
      4'h7: rsc(hn_pkg::RSC_OFFLINE, cntlid, hn_pkg::RSC_VQ, 0, reason, data);
      4'h8: rsc(hn_pkg::RSC_SET_COUNT, cntlid, hn_pkg::rsc_type_e'(rt[0]), nr, reason, data);
      4'h9: rsc(hn_pkg::RSC_ONLINE, cntlid, hn_pkg::RSC_VQ, 0, reason, data);
      default: begin
        status = nvme_status(0, hn_pkg::SC_INVALID_FIELD);
        return;
      end
    endcase
    case (reason)
      hn_pkg::RSC_OK:               dw0 = (act == 4'h8 || act == 4'h1) ? nr : 0;
      hn_pkg::RSC_ERR_NOT_OFFLINE:  status = nvme_status(1, hn_pkg::SC_INVALID_SEC_STATE);
      hn_pkg::RSC_ERR_TOO_MANY:     status = nvme_status(1, hn_pkg::SC_INVALID_NUM_RSC);
      hn_pkg::RSC_ERR_TOO_FEW:      status = nvme_status(1, hn_pkg::SC_INVALID_SEC_STATE);
      hn_pkg::RSC_ERR_INVALID_CTRL: status = nvme_status(1, hn_pkg::SC_INVALID_CTRL_ID);
      default:                      status = nvme_status(0, 8'h0c);
    endcase
  endtask

  // ==========================================================================
  // Resource set-up and checks
  // ==========================================================================

  task assign_vf(int unsigned func, int unsigned vq, int unsigned vi);
    rsc_expect(hn_pkg::RSC_SET_COUNT, func, hn_pkg::RSC_VQ, vq, hn_pkg::RSC_OK);
    rsc_expect(hn_pkg::RSC_SET_COUNT, func, hn_pkg::RSC_VI, vi, hn_pkg::RSC_OK);
    rsc_expect(hn_pkg::RSC_ONLINE, func, hn_pkg::RSC_VQ, 0, hn_pkg::RSC_OK);
    model.dma_forbidden[func] = 0;
  endtask

  // Counts held by every function plus the free pool add up to the pool
  task check_pool(hn_pkg::rsc_type_e rtype, int unsigned flex);
    hn_pkg::rsc_reason_e        reason;
    bit                  [31:0] data;
    int unsigned                total;
    int unsigned                count;
    rsc(hn_pkg::RSC_QUERY_POOL, 0, rtype, 0, reason, data);
    total = data[hn_regs_pkg::RSC_DATA_COUNT_LSB+:hn_regs_pkg::RSC_DATA_FIELD_W];
    for (int unsigned f = 0; f < cfg.num_func; f++) begin
      rsc(hn_pkg::RSC_QUERY_FUNC, f, rtype, 0, reason, data);
      count = data[hn_regs_pkg::RSC_DATA_COUNT_LSB+:hn_regs_pkg::RSC_DATA_FIELD_W];
      if (f != 0 && count > hn_pkg::VF_MAX_VQ) begin
        model.fail($sformatf("function %0d holds %0d %s resources", f, count, rtype.name()));
      end
      total += count;
    end
    if (total != flex) begin
      model.fail($sformatf(
                 "%s pool: free plus held is %0d, the pool has %0d", rtype.name(), total, flex));
    end
  endtask

endclass
