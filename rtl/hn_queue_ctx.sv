// ============================================================================
// hn_queue_ctx.sv : SQ and CQ contexts and doorbell pipeline
// ============================================================================

`include "hn_assert.svh"

module hn_queue_ctx
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64,
    parameter int unsigned NUM_VQ   = 514
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     test_en_i,
    input logic [NUM_CTX_BANKS-1:0] bank_en_i,

    // Doorbells
    input  db_req_t                db_i,
    input  logic                   db_valid_i,
    output logic                   db_ready_o,
    input  logic    [NUM_FUNC-1:0] func_fence_i,
    input  logic    [NUM_FUNC-1:0] func_rdy_i,

    // Map lookups
    output map_req_t vq_req_o,
    output logic     vq_req_valid_o,
    input  logic     vq_req_ready_i,
    input  map_rsp_t vq_rsp_i,
    output map_req_t vi_req_o,
    output logic     vi_req_valid_o,
    input  logic     vi_req_ready_i,
    input  map_rsp_t vi_rsp_i,

    // Pointer updates
    output sq_tail_evt_t sq_tail_o,
    output logic         sq_tail_valid_o,
    input  logic         sq_tail_ready_i,
    output cq_head_evt_t cq_head_o,
    output logic         cq_head_valid_o,
    input  logic         cq_head_ready_i,

    // Context change broadcast
    output qevt_t qevt_o,
    output logic  qevt_valid_o,
    input  logic  qevt_ready_i,

    // Admin queues and function clear
    input  qctl_req_t qctl_i,
    input  logic      qctl_valid_i,
    output logic      qctl_ready_o,
    output logic      qctl_done_o,
    output logic      qctl_ok_o,

    // Firmware queue commands
    input  qcmd_t   qcmd_i,
    input  logic    qcmd_valid_i,
    output logic    qcmd_ready_o,
    output status_t qcmd_status_o,
    output logic    qcmd_done_o,

    // SQ deletion handshakes
    input  slot_t arb_unlinked_slot_i,
    input  logic  arb_unlinked_valid_i,
    output slot_t sq_drain_slot_o,
    output logic  sq_drain_valid_o,
    input  logic  sq_drain_ready_i,
    input  logic  sq_drain_done_i,

    // Firmware events
    output fw_evt_t evt_o,
    output logic    evt_valid_o,
    input  logic    evt_ready_i,

    output logic idle_o
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned BANK_W = $clog2(NUM_CTX_BANKS);
  localparam int unsigned BANK_SLOTS = (NUM_VQ + NUM_CTX_BANKS - 1) / NUM_CTX_BANKS;
  localparam int unsigned BANK_DEPTH = 2 * BANK_SLOTS;
  localparam int unsigned BANK_AW = $clog2(BANK_DEPTH);
  localparam int unsigned FIDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned IV_LIMIT = 1 << QID_W;
  localparam int unsigned SIDX_W = $clog2(NUM_VQ);

  typedef logic [BANK_AW-1:0] bank_addr_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [FIDX_W-1:0] fidx_t;
  typedef logic [SIDX_W-1:0] sidx_t;

  // One row per queue. The link is the CQ slot of an SQ or the vector slot of
  // a CQ, and the flag is the admin bit of an SQ or the interrupt enable of a CQ.
  typedef struct packed {
    qptr_t  qsize;
    slot_t  link;
    slot_t  bound;
    qprio_e prio;
    logic   flag;
  } ctx_t;

  localparam int unsigned CTX_W = $bits(ctx_t);

  typedef enum logic [2:0] {
    JOB_CREATE_SQ  = 3'd0,
    JOB_CREATE_CQ  = 3'd1,
    JOB_DELETE_SQ  = 3'd2,
    JOB_DELETE_CQ  = 3'd3,
    JOB_ADMIN      = 3'd4,
    JOB_CLEAR      = 3'd5,
    JOB_DEL_FINISH = 3'd6
  } job_e;

  typedef enum logic [3:0] {
    ST_IDLE    = 4'd0,
    ST_DRAIN   = 4'd1,
    ST_LOOK_A  = 4'd2,
    ST_CAP_A   = 4'd3,
    ST_LOOK_B  = 4'd4,
    ST_CAP_B   = 4'd5,
    ST_READ    = 4'd6,
    ST_CHECK   = 4'd7,
    ST_WRITE_A = 4'd8,
    ST_WRITE_B = 4'd9,
    ST_EVT_A   = 4'd10,
    ST_EVT_B   = 4'd11,
    ST_DONE    = 4'd12
  } eng_state_e;

  function automatic bank_addr_t slot_row(input slot_t slot, input logic is_cq);
    return bank_addr_t'({slot >> BANK_W, is_cq});
  endfunction

  function automatic status_t cmd_status(input logic [7:0] sc);
    status_t status;
    status     = '0;
    status.dnr = 1'b1;
    status.sct = SCT_CMD_SPECIFIC;
    status.sc  = sc;
    return status;
  endfunction

  // ==========================================================================
  // Signals
  // ==========================================================================

  // Queue state in flops
  logic       [       NUM_VQ-1:0] sq_valid_q;
  logic       [       NUM_VQ-1:0] cq_valid_q;
  func_t      [       NUM_VQ-1:0] slot_func_q;

  // Context banks
  logic                           banks_on;
  logic       [NUM_CTX_BANKS-1:0] bank_clk;
  logic       [NUM_CTX_BANKS-1:0] bank_req;
  logic       [NUM_CTX_BANKS-1:0] bank_we;
  bank_addr_t [NUM_CTX_BANKS-1:0] bank_addr;
  ctx_t       [NUM_CTX_BANKS-1:0] bank_rdata;
  logic                           rd_req;
  logic                           rd_we;
  slot_t                          rd_slot;
  logic                           rd_is_cq;
  ctx_t                           rd_wdata;

  // Doorbell pipeline
  logic                           db_open;
  logic                           db_empty;
  map_req_t                       db_map_req;
  logic                           db_map_valid;
  logic                           db_rd;
  slot_t                          db_slot;
  logic                           db_is_cq;
  qptr_t      [NUM_CTX_BANKS-1:0] bank_qsize;

  // Command engine
  eng_state_e                     state_q;
  eng_state_e                     state_d;
  job_e                           job_q;
  // The opcode of a command is carried by the job
  /* verilator lint_off UNUSEDSIGNAL */
  qcmd_t                          cmd_q;
  qctl_req_t                      ctl_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           own;
  logic                           maps_up_q;
  logic                           look_a_pend_q;
  logic                           look_b_pend_q;
  logic                           look_b_vi_q;
  logic                           a_hit_q;
  slot_t                          a_slot_q;
  logic                           b_hit_q;
  slot_t                          b_slot_q;
  bank_t                          eng_bank_q;
  ctx_t                           eng_ctx;
  status_t                        status_q;
  status_t                        status_d;
  logic                           ok_q;
  logic                           ok_d;
  func_t                          job_func;
  fidx_t                          job_fidx;
  logic                           job_fn_bad;
  logic                           eng_vq_valid;
  logic                           need_b_vq;
  logic                           need_b_vi;
  map_req_t                       eng_vq_req;
  logic                           start_ctl;
  logic                           start_cmd;
  logic                           start_fin;
  logic                           set_sq;
  logic                           set_cq;
  logic                           clr_sq;
  logic                           clr_cq;
  logic                           clr_func;
  sidx_t                          flag_slot;

  // Pending SQ deletion
  logic                           del_pend_q;
  slot_t                          del_slot_q;
  slot_t                          del_cq_q;
  func_t                          del_func_q;
  logic                           del_unlinked_q;
  logic                           del_drain_sent_q;
  logic                           del_drained_q;
  logic                           del_start;

  // ==========================================================================
  // Context banks
  // ==========================================================================
  // Banks are picked by the slot's low bits. Each bank holds the SQ row and
  // the CQ row of its slots and runs on its own gated clock.

  assign banks_on = &(bank_en_i |{NUM_CTX_BANKS{test_en_i}});

  for (genvar b = 0; b < NUM_CTX_BANKS; b++) begin : g_bank
    hn_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (bank_en_i[b]),
        .test_en_i(test_en_i),
        .clk_o    (bank_clk[b])
    );

    hn_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(CTX_W)
    ) u_ram (
        .clk_i  (bank_clk[b]),
        .rst_ni (rst_ni),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(rd_wdata),
        .rdata_o(bank_rdata[b])
    );
  end

  // The engine takes the banks only while the doorbell pipeline is empty
  always_comb begin
    rd_req   = 1'b0;
    rd_we    = 1'b0;
    rd_slot  = db_slot;
    rd_is_cq = db_is_cq;
    if (own) begin
      rd_req   = eng_rd_req(state_q, job_q, a_hit_q, b_hit_q);
      rd_we    = (state_q == ST_WRITE_A) || (state_q == ST_WRITE_B);
      rd_slot  = eng_slot(state_q, job_q, a_slot_q, b_slot_q, del_cq_q);
      rd_is_cq = eng_is_cq(state_q, job_q);
    end else begin
      rd_req = db_rd;
    end
  end

  for (genvar b = 0; b < NUM_CTX_BANKS; b++) begin : g_bank_port
    assign bank_req[b]  = rd_req && (rd_slot[BANK_W-1:0] == bank_t'(b));
    assign bank_we[b]   = rd_we;
    assign bank_addr[b] = slot_row(rd_slot, rd_is_cq);
  end

  // ==========================================================================
  // Doorbell pipeline
  // ==========================================================================

  assign db_open = maps_up_q && (state_q == ST_IDLE) && banks_on;

  for (genvar b = 0; b < NUM_CTX_BANKS; b++) begin : g_qsize
    assign bank_qsize[b] = bank_rdata[b].qsize;
  end

  hn_queue_ctx_db #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_VQ  (NUM_VQ)
  ) u_db (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .db_i           (db_i),
      .db_valid_i     (db_valid_i),
      .db_ready_o     (db_ready_o),
      .open_i         (db_open),
      .func_fence_i   (func_fence_i),
      .func_rdy_i     (func_rdy_i),
      .vq_req_o       (db_map_req),
      .vq_req_valid_o (db_map_valid),
      .vq_req_ready_i (vq_req_ready_i && !own),
      .vq_rsp_i       (vq_rsp_i),
      .sq_valid_i     (sq_valid_q),
      .cq_valid_i     (cq_valid_q),
      .slot_func_i    (slot_func_q),
      .ctx_rd_o       (db_rd),
      .ctx_slot_o     (db_slot),
      .ctx_is_cq_o    (db_is_cq),
      .bank_qsize_i   (bank_qsize),
      .sq_tail_o      (sq_tail_o),
      .sq_tail_valid_o(sq_tail_valid_o),
      .sq_tail_ready_i(sq_tail_ready_i),
      .cq_head_o      (cq_head_o),
      .cq_head_valid_o(cq_head_valid_o),
      .cq_head_ready_i(cq_head_ready_i),
      .evt_o          (evt_o),
      .evt_valid_o    (evt_valid_o),
      .evt_ready_i    (evt_ready_i),
      .empty_o        (db_empty)
  );

  // ==========================================================================
  // Command engine sequencing
  // ==========================================================================
  // One job at a time. The engine holds new doorbells off, waits until every
  // earlier doorbell has left the unit, and only then reads or changes queue
  // state, so a doorbell is seen wholly before or wholly after a command.

  function automatic logic eng_rd_req(input eng_state_e state, input job_e job, input logic a_hit,
                                      input logic b_hit);
    logic req;
    req = 1'b0;
    if (state == ST_READ) begin
      unique case (job)
        JOB_CREATE_SQ:  req = b_hit;
        JOB_DELETE_SQ:  req = a_hit;
        JOB_DELETE_CQ:  req = a_hit;
        JOB_DEL_FINISH: req = 1'b1;
        default:        req = 1'b0;
      endcase
    end else if (state == ST_WRITE_A) begin
      req = 1'b1;
    end else if (state == ST_WRITE_B) begin
      req = 1'b1;
    end
    return req;
  endfunction

  function automatic slot_t eng_slot(input eng_state_e state, input job_e job, input slot_t a_slot,
                                     input slot_t b_slot, input slot_t del_cq);
    slot_t slot;
    slot = a_slot;
    if (job == JOB_DEL_FINISH) begin
      slot = del_cq;
    end else if ((job == JOB_CREATE_SQ) && (state != ST_WRITE_A)) begin
      slot = b_slot;
    end
    return slot;
  endfunction

  function automatic logic eng_is_cq(input eng_state_e state, input job_e job);
    logic is_cq;
    unique case (job)
      JOB_CREATE_SQ: is_cq = (state != ST_WRITE_A);
      JOB_DELETE_SQ: is_cq = 1'b0;
      JOB_ADMIN:     is_cq = (state == ST_WRITE_A);
      default:       is_cq = 1'b1;
    endcase
    return is_cq;
  endfunction

  assign own = (state_q != ST_IDLE) && (state_q != ST_DRAIN);
  assign job_func   = (job_q == JOB_ADMIN) || (job_q == JOB_CLEAR) ? ctl_q.func
                    : (job_q == JOB_DEL_FINISH) ? del_func_q : cmd_q.func;
  assign job_fidx = fidx_t'(job_func);
  assign job_fn_bad = (32'(job_func) >= NUM_FUNC) || func_fence_i[job_fidx]
                      || !func_rdy_i[job_fidx];
  assign eng_ctx = bank_rdata[eng_bank_q];

  assign need_b_vq = (job_q == JOB_CREATE_SQ);
  assign need_b_vi  = (job_q == JOB_ADMIN)
                    || ((job_q == JOB_CREATE_CQ) && (32'(cmd_q.iv) < IV_LIMIT));

  assign start_fin = del_pend_q && del_unlinked_q && del_drained_q;
  assign start_ctl = qctl_valid_i && qctl_ready_o;
  assign start_cmd = qcmd_valid_i && qcmd_ready_o;

  // The map port stays closed from reset until the maps are swept, so its
  // first ready marks the end of initialization.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maps_up_q <= 1'b0;
    end else if (vq_req_ready_i) begin
      maps_up_q <= 1'b1;
    end
  end

  assign qctl_ready_o = maps_up_q && (state_q == ST_IDLE) && !start_fin;
  assign qcmd_ready_o = maps_up_q && (state_q == ST_IDLE) && !start_fin && !qctl_valid_i
                        && !del_pend_q;

  // Lookup requests
  always_comb begin
    eng_vq_valid    = 1'b0;
    eng_vq_req.func = job_func;
    eng_vq_req.qid  = (job_q == JOB_ADMIN) ? '0 : cmd_q.qid;
    vi_req_valid_o  = 1'b0;
    vi_req_o.func   = job_func;
    vi_req_o.qid    = (job_q == JOB_ADMIN) ? '0 : qid_t'(cmd_q.iv);
    if (state_q == ST_LOOK_A) begin
      eng_vq_valid = 1'b1;
    end
    if (state_q == ST_LOOK_B) begin
      eng_vq_valid   = need_b_vq;
      eng_vq_req.qid = cmd_q.cqid;
      vi_req_valid_o = need_b_vi;
    end
  end

  assign vq_req_valid_o = own ? eng_vq_valid : db_map_valid;
  assign vq_req_o       = own ? eng_vq_req : db_map_req;

  always_comb begin
    state_d   = state_q;
    status_d  = status_q;
    ok_d      = ok_q;
    set_sq    = 1'b0;
    set_cq    = 1'b0;
    clr_sq    = 1'b0;
    clr_cq    = 1'b0;
    clr_func  = 1'b0;
    del_start = 1'b0;
    flag_slot = sidx_t'(a_slot_q);

    unique case (state_q)
      ST_IDLE: begin
        status_d = STATUS_OK;
        ok_d     = 1'b1;
        if (start_fin || start_ctl || start_cmd) begin
          state_d = ST_DRAIN;
        end
      end

      ST_DRAIN: begin
        if (db_empty && banks_on) begin
          unique case (job_q)
            JOB_CLEAR:      state_d = ST_CHECK;
            JOB_DEL_FINISH: state_d = ST_READ;
            default:        state_d = ST_LOOK_A;
          endcase
        end
      end

      ST_LOOK_A: begin
        if (vq_req_ready_i) begin
          state_d = ST_CAP_A;
        end
      end

      ST_CAP_A: begin
        state_d = ST_LOOK_B;
      end

      // Second lookup, the SQ's CQ or the CQ's vector
      ST_LOOK_B: begin
        if ((need_b_vq && vq_req_ready_i) || (need_b_vi && vi_req_ready_i)) begin
          state_d = ST_CAP_B;
        end else if (!need_b_vq && !need_b_vi) begin
          state_d = ST_READ;
        end
      end

      ST_CAP_B: begin
        state_d = ST_READ;
      end

      ST_READ: begin
        state_d = ST_CHECK;
      end

      ST_CHECK: begin
        state_d = ST_WRITE_A;
        unique case (job_q)
          JOB_CREATE_SQ: begin
            if (job_fn_bad || (cmd_q.qid == '0) || !a_hit_q || sq_valid_q[sidx_t'(a_slot_q)]) begin
              status_d = cmd_status(SC_INVALID_QID);
            end else if (cmd_q.qsize == '0) begin
              status_d = cmd_status(SC_INVALID_QSIZE);
            end else if ((cmd_q.cqid == '0) || !b_hit_q || !cq_valid_q[sidx_t'(b_slot_q)]
                         || (slot_func_q[sidx_t'(b_slot_q)] != cmd_q.func)) begin
              status_d = cmd_status(SC_CQ_INVALID);
            end else if (!cmd_q.pc) begin
              status_d     = cmd_status(SC_INVALID_FIELD);
              status_d.sct = SCT_GENERIC;
            end
          end

          JOB_CREATE_CQ: begin
            if (job_fn_bad || (cmd_q.qid == '0) || !a_hit_q || cq_valid_q[sidx_t'(a_slot_q)]) begin
              status_d = cmd_status(SC_INVALID_QID);
            end else if (cmd_q.qsize == '0) begin
              status_d = cmd_status(SC_INVALID_QSIZE);
            end else if ((32'(cmd_q.iv) >= IV_LIMIT) || !b_hit_q) begin
              status_d = cmd_status(SC_INVALID_IV);
            end else if (!cmd_q.pc) begin
              status_d     = cmd_status(SC_INVALID_FIELD);
              status_d.sct = SCT_GENERIC;
            end
          end

          JOB_DELETE_SQ: begin
            if (job_fn_bad || (cmd_q.qid == '0) || !a_hit_q || !sq_valid_q[sidx_t'(a_slot_q)]) begin
              status_d = cmd_status(SC_INVALID_QID);
            end else begin
              clr_sq  = 1'b1;
              state_d = ST_EVT_A;
            end
          end

          JOB_DELETE_CQ: begin
            if (job_fn_bad || (cmd_q.qid == '0) || !a_hit_q || !cq_valid_q[sidx_t'(a_slot_q)]) begin
              status_d = cmd_status(SC_INVALID_QID);
            end else if (eng_ctx.bound != '0) begin
              status_d = cmd_status(SC_INVALID_QDELETE);
            end else begin
              clr_cq  = 1'b1;
              state_d = ST_EVT_A;
            end
          end

          JOB_ADMIN: begin
            ok_d = a_hit_q && b_hit_q;
          end

          JOB_CLEAR: begin
            clr_func = 1'b1;
            state_d  = ST_EVT_A;
          end

          default: begin
            // A CQ cleared by a function reset has no count left to lower
            if (!cq_valid_q[sidx_t'(del_cq_q)] || (slot_func_q[sidx_t'(del_cq_q)] != del_func_q)) begin
              state_d = ST_DONE;
            end
          end
        endcase
        if ((status_d != STATUS_OK) || !ok_d) begin
          state_d = ST_DONE;
        end
      end

      ST_WRITE_A: begin
        unique case (job_q)
          JOB_CREATE_SQ: begin
            set_sq  = 1'b1;
            state_d = ST_WRITE_B;
          end
          JOB_CREATE_CQ: begin
            set_cq  = 1'b1;
            state_d = ST_EVT_A;
          end
          JOB_ADMIN: begin
            set_cq  = 1'b1;
            state_d = ST_WRITE_B;
          end
          default: begin
            state_d = ST_DONE;
          end
        endcase
      end

      ST_WRITE_B: begin
        if (job_q == JOB_ADMIN) begin
          set_sq = 1'b1;
        end
        state_d = ST_EVT_A;
      end

      ST_EVT_A: begin
        if (qevt_ready_i) begin
          if (job_q == JOB_ADMIN) begin
            state_d = ST_EVT_B;
          end else if (job_q == JOB_DELETE_SQ) begin
            del_start = 1'b1;
            state_d   = ST_IDLE;
          end else begin
            state_d = ST_DONE;
          end
        end
      end

      ST_EVT_B: begin
        if (qevt_ready_i) begin
          state_d = ST_DONE;
        end
      end

      ST_DONE: begin
        state_d = ST_IDLE;
      end

      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  // Context row written by the engine
  always_comb begin
    rd_wdata = '0;
    unique case (job_q)
      JOB_CREATE_SQ: begin
        if (state_q == ST_WRITE_A) begin
          rd_wdata.qsize = cmd_q.qsize;
          rd_wdata.link  = b_slot_q;
          rd_wdata.prio  = cmd_q.prio;
          rd_wdata.flag  = 1'b0;
        end else begin
          rd_wdata       = eng_ctx;
          rd_wdata.bound = eng_ctx.bound + 1'b1;
        end
      end
      JOB_CREATE_CQ: begin
        rd_wdata.qsize = cmd_q.qsize;
        rd_wdata.link  = b_slot_q;
        rd_wdata.flag  = cmd_q.ien;
      end
      JOB_ADMIN: begin
        if (state_q == ST_WRITE_A) begin
          rd_wdata.qsize = ctl_q.acqs;
          rd_wdata.link  = b_slot_q;
          rd_wdata.bound = slot_t'(1);
          rd_wdata.flag  = 1'b1;
        end else begin
          rd_wdata.qsize = ctl_q.asqs;
          rd_wdata.link  = a_slot_q;
          rd_wdata.prio  = PRIO_URGENT;
          rd_wdata.flag  = 1'b1;
        end
      end
      default: begin
        rd_wdata       = eng_ctx;
        rd_wdata.bound = eng_ctx.bound - 1'b1;
      end
    endcase
  end

  // ==========================================================================
  // Command engine registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      job_q         <= JOB_CLEAR;
      cmd_q         <= '0;
      ctl_q         <= '0;
      status_q      <= STATUS_OK;
      ok_q          <= 1'b0;
      look_a_pend_q <= 1'b0;
      look_b_pend_q <= 1'b0;
      look_b_vi_q   <= 1'b0;
      a_hit_q       <= 1'b0;
      a_slot_q      <= '0;
      b_hit_q       <= 1'b0;
      b_slot_q      <= '0;
      eng_bank_q    <= '0;
    end else begin
      state_q  <= state_d;
      status_q <= status_d;
      ok_q     <= ok_d;

      if (state_q == ST_IDLE) begin
        if (start_fin) begin
          job_q <= JOB_DEL_FINISH;
        end else if (start_ctl) begin
          job_q <= (qctl_i.op == QCTL_CREATE_ADMIN) ? JOB_ADMIN : JOB_CLEAR;
          ctl_q <= qctl_i;
        end else if (start_cmd) begin
          unique case (qcmd_i.op)
            QCMD_CREATE_SQ: job_q <= JOB_CREATE_SQ;
            QCMD_CREATE_CQ: job_q <= JOB_CREATE_CQ;
            QCMD_DELETE_SQ: job_q <= JOB_DELETE_SQ;
            default:        job_q <= JOB_DELETE_CQ;
          endcase
          cmd_q <= qcmd_i;
        end
      end

      // Lookup responses arrive the cycle after acceptance
      look_a_pend_q <= (state_q == ST_LOOK_A) && vq_req_ready_i;
      look_b_pend_q <= (state_q == ST_LOOK_B)
                       && ((need_b_vq && vq_req_ready_i) || (need_b_vi && vi_req_ready_i));
      look_b_vi_q <= need_b_vi;
      if (state_q == ST_IDLE) begin
        a_hit_q <= 1'b0;
        b_hit_q <= 1'b0;
      end
      if (look_a_pend_q) begin
        a_hit_q  <= vq_rsp_i.hit;
        a_slot_q <= vq_rsp_i.slot;
      end
      if (look_b_pend_q) begin
        b_hit_q  <= look_b_vi_q ? vi_rsp_i.hit : vq_rsp_i.hit;
        b_slot_q <= look_b_vi_q ? vi_rsp_i.slot : vq_rsp_i.slot;
      end
      if (own && rd_req && !rd_we) begin
        eng_bank_q <= rd_slot[BANK_W-1:0];
      end
    end
  end

  assign qcmd_done_o   = (state_q == ST_DONE) && (job_q != JOB_ADMIN) && (job_q != JOB_CLEAR);
  assign qcmd_status_o = status_q;
  assign qctl_done_o   = (state_q == ST_DONE) && ((job_q == JOB_ADMIN) || (job_q == JOB_CLEAR));
  assign qctl_ok_o     = ok_q;

  // ==========================================================================
  // Context broadcast
  // ==========================================================================

  always_comb begin
    qevt_o       = '0;
    qevt_o.slot  = a_slot_q;
    qevt_o.func  = job_func;
    qevt_o.qid   = cmd_q.qid;
    qevt_valid_o = (state_q == ST_EVT_A) || (state_q == ST_EVT_B);
    unique case (job_q)
      JOB_CREATE_SQ: begin
        qevt_o.op        = QEVT_CREATE_SQ;
        qevt_o.base_page = cmd_q.base_page;
        qevt_o.qsize     = cmd_q.qsize;
        qevt_o.cq_slot   = b_slot_q;
        qevt_o.prio      = cmd_q.prio;
      end
      JOB_CREATE_CQ: begin
        qevt_o.op        = QEVT_CREATE_CQ;
        qevt_o.base_page = cmd_q.base_page;
        qevt_o.qsize     = cmd_q.qsize;
        qevt_o.vi_slot   = b_slot_q;
        qevt_o.ien       = cmd_q.ien;
      end
      JOB_DELETE_SQ: begin
        qevt_o.op = QEVT_DELETE_SQ;
      end
      JOB_DELETE_CQ: begin
        qevt_o.op = QEVT_DELETE_CQ;
      end
      JOB_ADMIN: begin
        qevt_o.qid      = '0;
        qevt_o.is_admin = 1'b1;
        qevt_o.prio     = PRIO_URGENT;
        if (state_q == ST_EVT_A) begin
          qevt_o.op        = QEVT_CREATE_CQ;
          qevt_o.base_page = ctl_q.acq_page;
          qevt_o.qsize     = ctl_q.acqs;
          qevt_o.vi_slot   = b_slot_q;
          qevt_o.ien       = 1'b1;
        end else begin
          qevt_o.op        = QEVT_CREATE_SQ;
          qevt_o.base_page = ctl_q.asq_page;
          qevt_o.qsize     = ctl_q.asqs;
          qevt_o.cq_slot   = a_slot_q;
        end
      end
      default: begin
        qevt_o.op   = QEVT_CLEAR_FUNC;
        qevt_o.slot = '0;
        qevt_o.qid  = '0;
      end
    endcase
  end

  // ==========================================================================
  // Queue state flops
  // ==========================================================================
  // A function clear drops every valid bit of the function in one cycle, so
  // it needs no map walk and holds even when the function's map changes.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_valid_q  <= '0;
      cq_valid_q  <= '0;
      slot_func_q <= '0;
    end else begin
      if (set_sq) begin
        sq_valid_q[flag_slot]  <= 1'b1;
        slot_func_q[flag_slot] <= job_func;
      end
      if (set_cq) begin
        cq_valid_q[flag_slot]  <= 1'b1;
        slot_func_q[flag_slot] <= job_func;
      end
      if (clr_sq) begin
        sq_valid_q[flag_slot] <= 1'b0;
      end
      if (clr_cq) begin
        cq_valid_q[flag_slot] <= 1'b0;
      end
      if (clr_func) begin
        for (int s = 0; s < NUM_VQ; s++) begin
          if (slot_func_q[s] == job_func) begin
            sq_valid_q[s] <= 1'b0;
            cq_valid_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Pending SQ deletion
  // ==========================================================================
  // The command answers only after the arbiter has unlinked the slot and the
  // tracker has drained it. A clear of the function empties its lists, which
  // stands for the unlink.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      del_pend_q       <= 1'b0;
      del_slot_q       <= '0;
      del_cq_q         <= '0;
      del_func_q       <= '0;
      del_unlinked_q   <= 1'b0;
      del_drain_sent_q <= 1'b0;
      del_drained_q    <= 1'b0;
    end else begin
      if (del_start) begin
        del_pend_q       <= 1'b1;
        del_slot_q       <= a_slot_q;
        del_cq_q         <= eng_ctx.link;
        del_func_q       <= cmd_q.func;
        del_unlinked_q   <= 1'b0;
        del_drain_sent_q <= 1'b0;
        del_drained_q    <= 1'b0;
      end else if (del_pend_q) begin
        if (arb_unlinked_valid_i && (arb_unlinked_slot_i == del_slot_q)) begin
          del_unlinked_q <= 1'b1;
        end
        if (clr_func && (job_func == del_func_q)) begin
          del_unlinked_q <= 1'b1;
        end
        if (sq_drain_valid_o && sq_drain_ready_i) begin
          del_drain_sent_q <= 1'b1;
        end
        if (sq_drain_done_i && (del_drain_sent_q || (sq_drain_valid_o && sq_drain_ready_i))) begin
          del_drained_q <= 1'b1;
        end
        if ((state_q == ST_DONE) && (job_q == JOB_DEL_FINISH)) begin
          del_pend_q <= 1'b0;
        end
      end
    end
  end

  assign sq_drain_valid_o = del_pend_q && del_unlinked_q && !del_drain_sent_q;
  assign sq_drain_slot_o = del_slot_q;

  assign idle_o = db_empty && !evt_valid_o && (state_q == ST_IDLE) && !del_pend_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_vq_req_hs, vq_req_valid_o, vq_req_ready_i, vq_req_o)
  `HN_ASSERT_HANDSHAKE(a_vi_req_hs, vi_req_valid_o, vi_req_ready_i, vi_req_o)
  `HN_ASSERT_HANDSHAKE(a_qevt_hs, qevt_valid_o, qevt_ready_i, qevt_o)
  `HN_ASSERT_HANDSHAKE(a_drain_hs, sq_drain_valid_o, sq_drain_ready_i, sq_drain_slot_o)

  // The engine works only on an empty pipeline
  `HN_ASSERT(a_own_empty, own |-> db_empty)
  `HN_ASSERT(a_qevt_empty, qevt_valid_o |-> db_empty)
  `HN_ASSERT(a_bank_on, |bank_req |-> banks_on)
  `HN_ASSERT(a_bank_one, $onehot0(bank_req))

  // A queue is created only once and deleted only while it exists
  `HN_ASSERT(a_set_sq_new, set_sq && (job_q != JOB_ADMIN) |-> !sq_valid_q[flag_slot])
  `HN_ASSERT(a_set_cq_new, set_cq && (job_q != JOB_ADMIN) |-> !cq_valid_q[flag_slot])
  `HN_ASSERT(a_clr_sq_valid, clr_sq |-> sq_valid_q[flag_slot])
  `HN_ASSERT(a_clr_cq_valid, clr_cq |-> cq_valid_q[flag_slot])
  `HN_ASSERT(a_one_drain, sq_drain_valid_o |-> del_pend_q)
  `HN_ASSERT(a_slot_range, own && rd_req |-> (32'(rd_slot) < NUM_VQ))
  `HN_ASSERT_KNOWN(a_qevt_valid_known, qevt_valid_o)
  `HN_COVER(c_del_clear, clr_func && del_pend_q)
  /* verilator lint_on SYNCASYNCNET */

endmodule
