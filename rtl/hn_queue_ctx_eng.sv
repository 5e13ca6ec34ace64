// ============================================================================
// hn_queue_ctx_eng.sv : queue creation and deletion engine
// ============================================================================

`include "hn_assert.svh"

module hn_queue_ctx_eng
  import hn_pkg::*;
  import hn_queue_ctx_pkg::*;
#(
    parameter  int unsigned NUM_FUNC = 64,
    parameter  int unsigned NUM_VQ   = 514,
    localparam int unsigned SIDX_W   = $clog2(NUM_VQ)
) (
    input logic clk_i,
    input logic rst_ni,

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

    input logic [NUM_FUNC-1:0] func_fence_i,
    input logic [NUM_FUNC-1:0] func_rdy_i,

    // Map lookups, the VQ map shared with the doorbell pipeline
    output map_req_t vq_req_o,
    output logic     vq_req_valid_o,
    input  logic     vq_req_ready_i,
    input  map_rsp_t vq_rsp_i,
    output map_req_t vi_req_o,
    output logic     vi_req_valid_o,
    input  logic     vi_req_ready_i,
    input  map_rsp_t vi_rsp_i,

    // Doorbell pipeline hold
    input  logic db_empty_i,
    input  logic banks_on_i,
    output logic db_open_o,
    output logic own_o,

    // Context row access
    output logic  ctx_req_o,
    output logic  ctx_we_o,
    output slot_t ctx_slot_o,
    output logic  ctx_is_cq_o,
    output ctx_t  ctx_wdata_o,
    input  ctx_t  ctx_rdata_i,

    // Queue state flops
    input  logic  [NUM_VQ-1:0] sq_valid_i,
    input  logic  [NUM_VQ-1:0] cq_valid_i,
    input  func_t [NUM_VQ-1:0] slot_func_i,
    output logic               set_sq_o,
    output logic               set_cq_o,
    output logic               clr_sq_o,
    output logic               clr_cq_o,
    output logic               clr_func_o,
    output logic  [SIDX_W-1:0] flag_slot_o,
    output func_t              job_func_o,

    // Pending SQ deletion
    input  logic  del_pend_i,
    input  logic  del_finish_i,
    input  slot_t del_cq_i,
    input  func_t del_func_i,
    output logic  del_start_o,
    output slot_t del_slot_o,
    output func_t del_cmd_func_o,
    output logic  del_done_o,

    // Context change broadcast
    output qevt_t qevt_o,
    output logic  qevt_valid_o,
    input  logic  qevt_ready_i,

    output logic idle_o
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned FIDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned IV_LIMIT = 1 << QID_W;

  typedef logic [FIDX_W-1:0] fidx_t;
  typedef logic [SIDX_W-1:0] sidx_t;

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

  eng_state_e state_q;
  eng_state_e state_d;
  job_e       job_q;
  // The opcode of a command is carried by the job
  /* verilator lint_off UNUSEDSIGNAL */
  qcmd_t      cmd_q;
  qctl_req_t  ctl_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       own;
  logic       maps_up_q;
  logic       look_a_pend_q;
  logic       look_b_pend_q;
  logic       look_b_vi_q;
  logic       a_hit_q;
  slot_t      a_slot_q;
  logic       b_hit_q;
  slot_t      b_slot_q;
  ctx_t       eng_ctx;
  status_t    status_q;
  status_t    status_d;
  logic       ok_q;
  logic       ok_d;
  func_t      job_func;
  fidx_t      job_fidx;
  logic       job_fn_bad;
  logic       eng_vq_valid;
  logic       need_b_vq;
  logic       need_b_vi;
  map_req_t   eng_vq_req;
  logic       start_ctl;
  logic       start_cmd;
  logic       start_fin;
  logic       set_sq;
  logic       set_cq;
  logic       clr_sq;
  logic       clr_cq;
  logic       clr_func;
  sidx_t      flag_slot;
  logic       del_start;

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
                    : (job_q == JOB_DEL_FINISH) ? del_func_i : cmd_q.func;
  assign job_fidx = fidx_t'(job_func);
  assign job_fn_bad = (32'(job_func) >= NUM_FUNC) || func_fence_i[job_fidx]
                      || !func_rdy_i[job_fidx];
  assign eng_ctx = ctx_rdata_i;

  assign need_b_vq = (job_q == JOB_CREATE_SQ);
  assign need_b_vi  = (job_q == JOB_ADMIN)
                    || ((job_q == JOB_CREATE_CQ) && (32'(cmd_q.iv) < IV_LIMIT));

  assign start_fin = del_finish_i;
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
                        && !del_pend_i;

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

  assign vq_req_valid_o = eng_vq_valid;
  assign vq_req_o       = eng_vq_req;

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
        if (db_empty_i && banks_on_i) begin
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
            if (job_fn_bad || (cmd_q.qid == '0) || !a_hit_q || sq_valid_i[sidx_t'(a_slot_q)]) begin
              status_d = cmd_status(SC_INVALID_QID);
            end else if (cmd_q.qsize == '0) begin
              status_d = cmd_status(SC_INVALID_QSIZE);
            end else if ((cmd_q.cqid == '0) || !b_hit_q || !cq_valid_i[sidx_t'(b_slot_q)]
                         || (slot_func_i[sidx_t'(b_slot_q)] != cmd_q.func)) begin
              status_d = cmd_status(SC_CQ_INVALID);
            end else if (!cmd_q.pc) begin
              status_d     = cmd_status(SC_INVALID_FIELD);
              status_d.sct = SCT_GENERIC;
            end
          end

          JOB_CREATE_CQ: begin
            if (job_fn_bad || (cmd_q.qid == '0) || !a_hit_q || cq_valid_i[sidx_t'(a_slot_q)]) begin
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
            if (job_fn_bad || (cmd_q.qid == '0) || !a_hit_q || !sq_valid_i[sidx_t'(a_slot_q)]) begin
              status_d = cmd_status(SC_INVALID_QID);
            end else begin
              clr_sq  = 1'b1;
              state_d = ST_EVT_A;
            end
          end

          JOB_DELETE_CQ: begin
            if (job_fn_bad || (cmd_q.qid == '0) || !a_hit_q || !cq_valid_i[sidx_t'(a_slot_q)]) begin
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
            if (!cq_valid_i[sidx_t'(del_cq_i)] || (slot_func_i[sidx_t'(del_cq_i)] != del_func_i)) begin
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
    ctx_wdata_o = '0;
    unique case (job_q)
      JOB_CREATE_SQ: begin
        if (state_q == ST_WRITE_A) begin
          ctx_wdata_o.qsize = cmd_q.qsize;
          ctx_wdata_o.link  = b_slot_q;
          ctx_wdata_o.prio  = cmd_q.prio;
          ctx_wdata_o.flag  = 1'b0;
        end else begin
          ctx_wdata_o       = eng_ctx;
          ctx_wdata_o.bound = eng_ctx.bound + 1'b1;
        end
      end
      JOB_CREATE_CQ: begin
        ctx_wdata_o.qsize = cmd_q.qsize;
        ctx_wdata_o.link  = b_slot_q;
        ctx_wdata_o.flag  = cmd_q.ien;
      end
      JOB_ADMIN: begin
        if (state_q == ST_WRITE_A) begin
          ctx_wdata_o.qsize = ctl_q.acqs;
          ctx_wdata_o.link  = b_slot_q;
          ctx_wdata_o.bound = slot_t'(1);
          ctx_wdata_o.flag  = 1'b1;
        end else begin
          ctx_wdata_o.qsize = ctl_q.asqs;
          ctx_wdata_o.link  = a_slot_q;
          ctx_wdata_o.prio  = PRIO_URGENT;
          ctx_wdata_o.flag  = 1'b1;
        end
      end
      default: begin
        ctx_wdata_o       = eng_ctx;
        ctx_wdata_o.bound = eng_ctx.bound - 1'b1;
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
  // Outputs
  // ==========================================================================

  assign db_open_o      = maps_up_q && (state_q == ST_IDLE) && banks_on_i;
  assign own_o          = own;
  assign idle_o         = (state_q == ST_IDLE);

  assign ctx_req_o      = eng_rd_req(state_q, job_q, a_hit_q, b_hit_q);
  assign ctx_we_o       = (state_q == ST_WRITE_A) || (state_q == ST_WRITE_B);
  assign ctx_slot_o     = eng_slot(state_q, job_q, a_slot_q, b_slot_q, del_cq_i);
  assign ctx_is_cq_o    = eng_is_cq(state_q, job_q);

  assign set_sq_o       = set_sq;
  assign set_cq_o       = set_cq;
  assign clr_sq_o       = clr_sq;
  assign clr_cq_o       = clr_cq;
  assign clr_func_o     = clr_func;
  assign flag_slot_o    = flag_slot;
  assign job_func_o     = job_func;

  assign del_start_o    = del_start;
  assign del_slot_o     = a_slot_q;
  assign del_cmd_func_o = cmd_q.func;
  assign del_done_o     = (state_q == ST_DONE) && (job_q == JOB_DEL_FINISH);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  // The engine works only on an empty pipeline
  `HN_ASSERT(a_own_empty, own |-> db_empty_i)
  `HN_ASSERT(a_qevt_empty, qevt_valid_o |-> db_empty_i)

  // A queue is created only once and deleted only while it exists
  `HN_ASSERT(a_set_sq_new, set_sq && (job_q != JOB_ADMIN) |-> !sq_valid_i[flag_slot])
  `HN_ASSERT(a_set_cq_new, set_cq && (job_q != JOB_ADMIN) |-> !cq_valid_i[flag_slot])
  `HN_ASSERT(a_clr_sq_valid, clr_sq |-> sq_valid_i[flag_slot])
  `HN_ASSERT(a_clr_cq_valid, clr_cq |-> cq_valid_i[flag_slot])
  /* verilator lint_on SYNCASYNCNET */

endmodule
