// ============================================================================
// hn_queue_ctx_db.sv : doorbell check pipeline
// ============================================================================

`include "hn_assert.svh"

module hn_queue_ctx_db
  import hn_pkg::*;
#(
    parameter  int unsigned NUM_FUNC = 64,
    parameter  int unsigned NUM_VQ   = 514,
    localparam int unsigned BANK_W   = $clog2(NUM_CTX_BANKS),
    localparam int unsigned SIDX_W   = $clog2(NUM_VQ)
) (
    input logic clk_i,
    input logic rst_ni,

    // Doorbells, taken only while open_i
    input  db_req_t                db_i,
    input  logic                   db_valid_i,
    output logic                   db_ready_o,
    input  logic                   open_i,
    input  logic    [NUM_FUNC-1:0] func_fence_i,
    input  logic    [NUM_FUNC-1:0] func_rdy_i,

    // VQ map lookup
    output map_req_t vq_req_o,
    output logic     vq_req_valid_o,
    input  logic     vq_req_ready_i,
    input  map_rsp_t vq_rsp_i,

    // Queue state and context read
    input  logic  [       NUM_VQ-1:0] sq_valid_i,
    input  logic  [       NUM_VQ-1:0] cq_valid_i,
    input  func_t [       NUM_VQ-1:0] slot_func_i,
    output logic                      ctx_rd_o,
    output slot_t                     ctx_slot_o,
    output logic                      ctx_is_cq_o,
    input  qptr_t [NUM_CTX_BANKS-1:0] bank_qsize_i,

    // Results
    output sq_tail_evt_t sq_tail_o,
    output logic         sq_tail_valid_o,
    input  logic         sq_tail_ready_i,
    output cq_head_evt_t cq_head_o,
    output logic         cq_head_valid_o,
    input  logic         cq_head_ready_i,
    output fw_evt_t      evt_o,
    output logic         evt_valid_o,
    input  logic         evt_ready_i,

    // No doorbell between acceptance and its pointer update
    output logic empty_o
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned FIDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned DB_DEPTH = 8;
  localparam int unsigned DB_PTR_W = $clog2(DB_DEPTH);
  localparam int unsigned DB_CNT_W = DB_PTR_W + 1;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [FIDX_W-1:0] fidx_t;
  typedef logic [SIDX_W-1:0] sidx_t;

  typedef struct packed {
    logic  is_cq;
    slot_t slot;
    qptr_t value;
  } ptr_upd_t;

  typedef enum logic [1:0] {
    RES_SQ_TAIL = 2'd0,
    RES_CQ_HEAD = 2'd1,
    RES_EVENT   = 2'd2
  } db_res_e;

  typedef struct packed {
    db_res_e   kind;
    evt_code_e code;
    func_t     func;
    qid_t      qid;
    logic      is_cq;
    slot_t     slot;
    qptr_t     value;
  } db_res_t;

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic                    db_accept;
  logic                    a_valid_q;
  db_req_t                 a_db_q;
  logic                    a_adv;
  logic                    b_valid_q;
  db_req_t                 b_db_q;
  logic                    c_valid_q;
  db_req_t                 c_db_q;
  logic                    c_hit_q;
  slot_t                   c_slot_q;
  logic                    c_ctx_ok;
  logic                    c_fn_ok;
  logic                    d_valid_q;
  db_req_t                 d_db_q;
  logic                    d_ok_q;
  slot_t                   d_slot_q;
  bank_t                   d_bank_q;
  qptr_t                   d_qsize;
  db_res_t                 d_res;
  logic     [DB_CNT_W-1:0] occ_q;
  logic                    db_pop;
  ptr_upd_t [DB_DEPTH-1:0] fifo_q;
  logic     [DB_PTR_W-1:0] fifo_wr_q;
  logic     [DB_PTR_W-1:0] fifo_rd_q;
  logic     [DB_CNT_W-1:0] fifo_cnt_q;
  ptr_upd_t                fifo_head;
  logic                    fifo_push;
  logic                    d_event;
  logic                    evt_load;
  logic                    evt_valid_q;
  fw_evt_t                 evt_q;

  // ==========================================================================
  // Doorbell pipeline
  // ==========================================================================
  // A: map lookup, B: map response, C: flop checks and context read,
  // D: size check and result. Nothing after A can stall, so a doorbell is
  // taken only with room for its result in the FIFO.

  assign a_adv = a_valid_q && vq_req_ready_i;
  assign db_ready_o = open_i && (32'(occ_q) < DB_DEPTH) && (!a_valid_q || a_adv);
  assign db_accept = db_valid_i && db_ready_o;

  assign c_ctx_ok = (c_db_q.is_cq ? cq_valid_i[sidx_t'(c_slot_q)] : sq_valid_i[sidx_t'(c_slot_q)])
                    && (slot_func_i[sidx_t'(c_slot_q)] == c_db_q.func);
  assign c_fn_ok  = (32'(c_db_q.func) < NUM_FUNC) && func_rdy_i[fidx_t'(c_db_q.func)]
                    && !func_fence_i[fidx_t'(c_db_q.func)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_db_q    <= '0;
      b_valid_q <= 1'b0;
      b_db_q    <= '0;
      c_valid_q <= 1'b0;
      c_db_q    <= '0;
      c_hit_q   <= 1'b0;
      c_slot_q  <= '0;
      d_valid_q <= 1'b0;
      d_db_q    <= '0;
      d_ok_q    <= 1'b0;
      d_slot_q  <= '0;
      d_bank_q  <= '0;
    end else begin
      if (db_accept) begin
        a_valid_q <= 1'b1;
        a_db_q    <= db_i;
      end else if (a_adv) begin
        a_valid_q <= 1'b0;
      end

      b_valid_q <= a_adv;
      if (a_adv) begin
        b_db_q <= a_db_q;
      end

      c_valid_q <= b_valid_q;
      if (b_valid_q) begin
        c_db_q   <= b_db_q;
        c_hit_q  <= vq_rsp_i.hit;
        c_slot_q <= vq_rsp_i.slot;
      end

      d_valid_q <= c_valid_q;
      if (c_valid_q) begin
        d_db_q   <= c_db_q;
        d_ok_q   <= c_hit_q && c_ctx_ok && c_fn_ok;
        d_slot_q <= c_slot_q;
        d_bank_q <= c_slot_q[BANK_W-1:0];
      end
    end
  end

  // Size check and result
  assign d_qsize = bank_qsize_i[d_bank_q];

  always_comb begin
    d_res       = '0;
    d_res.func  = d_db_q.func;
    d_res.qid   = d_db_q.qid;
    d_res.is_cq = d_db_q.is_cq;
    d_res.slot  = d_slot_q;
    d_res.value = qptr_t'(d_db_q.value);
    d_res.code  = EVT_INVALID_DB_REG;
    if (!d_ok_q) begin
      d_res.kind = RES_EVENT;
    end else if (d_db_q.partial || (d_db_q.value > 16'(d_qsize))) begin
      d_res.kind = RES_EVENT;
      d_res.code = EVT_INVALID_DB_VALUE;
    end else begin
      d_res.kind = d_db_q.is_cq ? RES_CQ_HEAD : RES_SQ_TAIL;
    end
  end

  assign fifo_push = d_valid_q && (d_res.kind != RES_EVENT);
  assign d_event   = d_valid_q && (d_res.kind == RES_EVENT);

  // Invalid doorbell events never hold the pipeline. One that finds the
  // event register still full is dropped.
  assign evt_load  = d_event && (!evt_valid_q || evt_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_q       <= '0;
    end else begin
      if (evt_load) begin
        evt_valid_q <= 1'b1;
        evt_q.code  <= d_res.code;
        evt_q.func  <= d_res.func;
        evt_q.info  <= {d_res.is_cq, 5'd0, d_res.qid};
      end else if (evt_ready_i) begin
        evt_valid_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Result FIFO
  // ==========================================================================

  assign fifo_head = fifo_q[fifo_rd_q];

  always_comb begin
    db_pop = 1'b0;
    if (fifo_cnt_q != '0) begin
      db_pop = fifo_head.is_cq ? cq_head_ready_i : sq_tail_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_q     <= '0;
      fifo_wr_q  <= '0;
      fifo_rd_q  <= '0;
      fifo_cnt_q <= '0;
      occ_q      <= '0;
    end else begin
      if (fifo_push) begin
        fifo_q[fifo_wr_q] <= '{is_cq: d_res.is_cq, slot: d_res.slot, value: d_res.value};
        fifo_wr_q         <= fifo_wr_q + 1'b1;
      end
      if (db_pop) begin
        fifo_rd_q <= fifo_rd_q + 1'b1;
      end
      fifo_cnt_q <= fifo_cnt_q + DB_CNT_W'(fifo_push) - DB_CNT_W'(db_pop);
      occ_q      <= occ_q + DB_CNT_W'(db_accept) - DB_CNT_W'(db_pop) - DB_CNT_W'(d_event);
    end
  end

  assign sq_tail_valid_o = (fifo_cnt_q != '0) && !fifo_head.is_cq;
  assign sq_tail_o.slot  = fifo_head.slot;
  assign sq_tail_o.tail  = fifo_head.value;
  assign cq_head_valid_o = (fifo_cnt_q != '0) && fifo_head.is_cq;
  assign cq_head_o.slot  = fifo_head.slot;
  assign cq_head_o.head  = fifo_head.value;
  assign evt_valid_o     = evt_valid_q;
  assign evt_o           = evt_q;

  // Map request and context read
  assign vq_req_o.func   = a_db_q.func;
  assign vq_req_o.qid    = a_db_q.qid;
  assign vq_req_valid_o  = a_valid_q;
  assign ctx_rd_o        = c_valid_q && c_hit_q && c_ctx_ok && c_fn_ok;
  assign ctx_slot_o      = c_slot_q;
  assign ctx_is_cq_o     = c_db_q.is_cq;
  assign empty_o         = (occ_q == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_vq_req_hs, vq_req_valid_o, vq_req_ready_i, vq_req_o)
  `HN_ASSERT_HANDSHAKE(a_sq_tail_hs, sq_tail_valid_o, sq_tail_ready_i, sq_tail_o)
  `HN_ASSERT_HANDSHAKE(a_cq_head_hs, cq_head_valid_o, cq_head_ready_i, cq_head_o)
  `HN_ASSERT_HANDSHAKE(a_evt_hs, evt_valid_o, evt_ready_i, evt_o)

  // Every doorbell taken gives exactly one result, in order
  `HN_ASSERT(
      a_occ,
      32'(occ_q) == 32'(a_valid_q) + 32'(b_valid_q) + 32'(c_valid_q) + 32'(d_valid_q) + 32'(fifo_cnt_q))
  `HN_ASSERT(a_fifo_overflow, fifo_push |-> (32'(fifo_cnt_q) < DB_DEPTH) || db_pop)
  `HN_ASSERT(a_fifo_underflow, db_pop |-> (fifo_cnt_q != '0))
  `HN_ASSERT(a_occ_limit, 32'(occ_q) <= DB_DEPTH)
  `HN_ASSERT(a_c_slot_range, c_valid_q && c_hit_q |-> (32'(c_slot_q) < NUM_VQ))
  `HN_ASSERT_KNOWN(a_db_ready_known, db_ready_o)
  `HN_COVER(c_evt_drop, d_event && !evt_load)
  `HN_COVER(c_db_full_rate, db_accept && $past(db_accept))
  /* verilator lint_on SYNCASYNCNET */

endmodule
