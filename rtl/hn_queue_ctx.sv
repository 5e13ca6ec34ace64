// ============================================================================
// hn_queue_ctx.sv : SQ and CQ contexts and doorbell pipeline
// ============================================================================

`include "hn_assert.svh"

module hn_queue_ctx
  import hn_pkg::*;
  import hn_queue_ctx_pkg::*;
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
  // Signals
  // ==========================================================================

  localparam int unsigned SIDX_W = $clog2(NUM_VQ);

  typedef logic [SIDX_W-1:0] sidx_t;

  // Queue state in flops
  logic     [       NUM_VQ-1:0] sq_valid_q;
  logic     [       NUM_VQ-1:0] cq_valid_q;
  func_t    [       NUM_VQ-1:0] slot_func_q;

  // Context banks
  logic                         banks_on;
  ctx_t                         eng_ctx;

  // Doorbell pipeline
  logic                         db_open;
  logic                         db_empty;
  map_req_t                     db_map_req;
  logic                         db_map_valid;
  logic                         db_rd;
  slot_t                        db_slot;
  logic                         db_is_cq;
  qptr_t    [NUM_CTX_BANKS-1:0] bank_qsize;

  // Command engine
  logic                         own;
  logic                         eng_idle;
  map_req_t                     eng_vq_req;
  logic                         eng_vq_valid;
  logic                         eng_rd;
  logic                         eng_we;
  slot_t                        eng_slot;
  logic                         eng_is_cq;
  ctx_t                         eng_wdata;
  logic                         set_sq;
  logic                         set_cq;
  logic                         clr_sq;
  logic                         clr_cq;
  logic                         clr_func;
  sidx_t                        flag_slot;
  func_t                        job_func;

  // Pending SQ deletion
  logic                         del_pend_q;
  slot_t                        del_slot_q;
  slot_t                        del_cq_q;
  func_t                        del_func_q;
  logic                         del_unlinked_q;
  logic                         del_drain_sent_q;
  logic                         del_drained_q;
  logic                         del_start;
  logic                         del_finish;
  logic                         del_done;
  slot_t                        del_slot;
  func_t                        del_cmd_func;

  // ==========================================================================
  // Context banks
  // ==========================================================================

  hn_queue_ctx_bank #(
      .NUM_VQ(NUM_VQ)
  ) u_bank (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .bank_en_i  (bank_en_i),
      .banks_on_o (banks_on),
      .db_rd_i    (db_rd),
      .db_slot_i  (db_slot),
      .db_is_cq_i (db_is_cq),
      .db_qsize_o (bank_qsize),
      .own_i      (own),
      .eng_req_i  (eng_rd),
      .eng_we_i   (eng_we),
      .eng_slot_i (eng_slot),
      .eng_is_cq_i(eng_is_cq),
      .eng_wdata_i(eng_wdata),
      .eng_rdata_o(eng_ctx)
  );

  // ==========================================================================
  // Doorbell pipeline
  // ==========================================================================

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
  // Command engine
  // ==========================================================================

  hn_queue_ctx_eng #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_VQ  (NUM_VQ)
  ) u_eng (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .qctl_i        (qctl_i),
      .qctl_valid_i  (qctl_valid_i),
      .qctl_ready_o  (qctl_ready_o),
      .qctl_done_o   (qctl_done_o),
      .qctl_ok_o     (qctl_ok_o),
      .qcmd_i        (qcmd_i),
      .qcmd_valid_i  (qcmd_valid_i),
      .qcmd_ready_o  (qcmd_ready_o),
      .qcmd_status_o (qcmd_status_o),
      .qcmd_done_o   (qcmd_done_o),
      .func_fence_i  (func_fence_i),
      .func_rdy_i    (func_rdy_i),
      .vq_req_o      (eng_vq_req),
      .vq_req_valid_o(eng_vq_valid),
      .vq_req_ready_i(vq_req_ready_i),
      .vq_rsp_i      (vq_rsp_i),
      .vi_req_o      (vi_req_o),
      .vi_req_valid_o(vi_req_valid_o),
      .vi_req_ready_i(vi_req_ready_i),
      .vi_rsp_i      (vi_rsp_i),
      .db_empty_i    (db_empty),
      .banks_on_i    (banks_on),
      .db_open_o     (db_open),
      .own_o         (own),
      .ctx_req_o     (eng_rd),
      .ctx_we_o      (eng_we),
      .ctx_slot_o    (eng_slot),
      .ctx_is_cq_o   (eng_is_cq),
      .ctx_wdata_o   (eng_wdata),
      .ctx_rdata_i   (eng_ctx),
      .sq_valid_i    (sq_valid_q),
      .cq_valid_i    (cq_valid_q),
      .slot_func_i   (slot_func_q),
      .set_sq_o      (set_sq),
      .set_cq_o      (set_cq),
      .clr_sq_o      (clr_sq),
      .clr_cq_o      (clr_cq),
      .clr_func_o    (clr_func),
      .flag_slot_o   (flag_slot),
      .job_func_o    (job_func),
      .del_pend_i    (del_pend_q),
      .del_finish_i  (del_finish),
      .del_cq_i      (del_cq_q),
      .del_func_i    (del_func_q),
      .del_start_o   (del_start),
      .del_slot_o    (del_slot),
      .del_cmd_func_o(del_cmd_func),
      .del_done_o    (del_done),
      .qevt_o        (qevt_o),
      .qevt_valid_o  (qevt_valid_o),
      .qevt_ready_i  (qevt_ready_i),
      .idle_o        (eng_idle)
  );

  // The VQ map port is the doorbell pipeline's unless the engine owns the unit
  assign vq_req_valid_o = own ? eng_vq_valid : db_map_valid;
  assign vq_req_o       = own ? eng_vq_req : db_map_req;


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
        del_slot_q       <= del_slot;
        del_cq_q         <= eng_ctx.link;
        del_func_q       <= del_cmd_func;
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
        if (del_done) begin
          del_pend_q <= 1'b0;
        end
      end
    end
  end

  assign del_finish = del_pend_q && del_unlinked_q && del_drained_q;

  assign sq_drain_valid_o = del_pend_q && del_unlinked_q && !del_drain_sent_q;
  assign sq_drain_slot_o = del_slot_q;

  assign idle_o = db_empty && !evt_valid_o && eng_idle && !del_pend_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_vq_req_hs, vq_req_valid_o, vq_req_ready_i, vq_req_o)
  `HN_ASSERT_HANDSHAKE(a_vi_req_hs, vi_req_valid_o, vi_req_ready_i, vi_req_o)
  `HN_ASSERT_HANDSHAKE(a_qevt_hs, qevt_valid_o, qevt_ready_i, qevt_o)
  `HN_ASSERT_HANDSHAKE(a_drain_hs, sq_drain_valid_o, sq_drain_ready_i, sq_drain_slot_o)
  `HN_ASSERT(a_one_drain, sq_drain_valid_o |-> del_pend_q)
  `HN_ASSERT_KNOWN(a_qevt_valid_known, qevt_valid_o)
  `HN_COVER(c_del_clear, clr_func && del_pend_q)
  /* verilator lint_on SYNCASYNCNET */

endmodule
