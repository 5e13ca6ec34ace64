// ============================================================================
// hn_prp_engine_walk.sv : SGL walk step with its descriptor lines
// ============================================================================

`include "hn_assert.svh"

module hn_prp_engine_walk
  import hn_pkg::*;
  import hn_prp_engine_pkg::*;
#(
    parameter  int unsigned NUM_FUNC = 64,
    localparam int unsigned READS_W  = DLINE_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Stage 2 and stage 3
    input logic     load_i,
    input req_t     s2_req_i,
    input ctx_row_t s2_row_i,
    input logic     s2_fenced_i,
    input logic     s3_valid_i,
    input logic     active_i,
    input req_t     s3_req_i,
    input ctx_row_t s3_row_i,
    input logic     out_full_i,
    input logic     credit_block_i,
    input logic     alloc_hold_i,
    input logic     exh_gate_i,

    // Step result
    output logic                  seg_valid_o,
    output seg_t                  seg_o,
    output logic                  done_o,
    output logic                  park_o,
    output logic                  kick_o,
    output kick_e                 kind_o,
    output logic [NUM_DLINES-1:0] wait_o,
    output logic                  alloc_o,
    output logic                  wb_o,
    output ctx_row_t              wb_row_o,

    // Reads of the chunk's function under the shared bound
    input  logic [READS_W-1:0] other_reads_i,
    output logic [READS_W-1:0] reads_o,

    // Context writes
    input logic ctx_take_i,
    input tag_t ctx_tag_i,

    input logic [NUM_FUNC-1:0] func_fence_i,

    output logic [NUM_DLINES-1:0] pend_o,
    output logic                  event_o,
    output logic                  end_a_valid_o,
    output func_t                 end_a_func_o,
    output logic                  end_b_valid_o,
    output func_t                 end_b_func_o,

    // Descriptor reads
    output axi_a_t ar_o,
    output logic   ar_valid_o,
    output logic   ar_pend_o,
    input  logic   ar_grant_i,
    input  logic   ar_ready_i,
    input  axi_r_t r_i,
    input  logic   r_valid_i,

    output logic busy_o
);

  // ==========================================================================
  // Walk step to line signals
  // ==========================================================================

  hpage_t               dlk_hi;
  logic [          8:0] dlk_lo;
  logic                 dhit;
  logic                 dhit_full;
  logic [  DLINE_W-1:0] dhit_line;
  logic [          1:0] dhit_pos;
  logic [  DLINE_W-1:0] drd_line;
  logic [          1:0] drd_pos;
  haddr_t               drd_addr;
  logic [         31:0] drd_len;
  logic [          7:0] drd_ident;
  logic                 drd_err;
  logic                 drd_fenced;
  logic                 drd_end;
  hpage_t               drd_next_hi;
  logic [          8:0] drd_next_lo;
  logic                 duse_valid;
  logic                 duse_free;
  logic                 dalloc_req;
  logic                 dalloc_demand;
  logic [   LEFT_W-1:0] dalloc_left;
  logic                 dkeep_valid;
  logic [  DLINE_W-1:0] dkeep_line;
  logic                 dalloc_fire;
  logic [  DLINE_W-1:0] dalloc_line;
  logic                 dbound;
  logic                 dmark_valid;
  logic [  DLINE_W-1:0] dmark_line;
  logic                 dclr_demand;
  logic                 tag_end;

  // ==========================================================================
  // Walk step
  // ==========================================================================

  hn_prp_engine_sgl u_sgl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (load_i),
      .s2_req_i      (s2_req_i),
      .s2_row_i      (s2_row_i),
      .s2_fenced_i   (s2_fenced_i),
      .active_i      (active_i),
      .s3_req_i      (s3_req_i),
      .s3_row_i      (s3_row_i),
      .out_full_i    (out_full_i),
      .credit_block_i(credit_block_i),
      .seg_valid_o   (seg_valid_o),
      .seg_o         (seg_o),
      .done_o        (done_o),
      .park_o        (park_o),
      .kick_o        (kick_o),
      .kind_o        (kind_o),
      .wait_o        (wait_o),
      .wb_o          (wb_o),
      .wb_row_o      (wb_row_o),
      .tag_end_o     (tag_end),
      .lk_hi_o       (dlk_hi),
      .lk_lo_o       (dlk_lo),
      .hit_i         (dhit),
      .hit_full_i    (dhit_full),
      .hit_line_i    (dhit_line),
      .hit_pos_i     (dhit_pos),
      .rd_line_o     (drd_line),
      .rd_pos_o      (drd_pos),
      .rd_addr_i     (drd_addr),
      .rd_len_i      (drd_len),
      .rd_ident_i    (drd_ident),
      .rd_err_i      (drd_err),
      .rd_fenced_i   (drd_fenced),
      .rd_end_i      (drd_end),
      .rd_next_hi_i  (drd_next_hi),
      .rd_next_lo_i  (drd_next_lo),
      .use_valid_o   (duse_valid),
      .use_free_o    (duse_free),
      .alloc_req_o   (dalloc_req),
      .alloc_demand_o(dalloc_demand),
      .alloc_left_o  (dalloc_left),
      .keep_valid_o  (dkeep_valid),
      .keep_line_o   (dkeep_line),
      .alloc_fire_i  (dalloc_fire),
      .alloc_line_i  (dalloc_line),
      .bound_i       (dbound),
      .mark_valid_o  (dmark_valid),
      .mark_line_o   (dmark_line),
      .clr_demand_o  (dclr_demand)
  );

  assign alloc_o = dalloc_fire && dalloc_demand;

  hn_prp_engine_desc #(
      .NUM_FUNC(NUM_FUNC)
  ) u_desc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lk_tag_i          (s3_req_i.xfer.tag),
      .lk_hi_i           (dlk_hi),
      .lk_lo_i           (dlk_lo),
      .hit_o             (dhit),
      .hit_full_o        (dhit_full),
      .hit_line_o        (dhit_line),
      .hit_pos_o         (dhit_pos),
      .rd_line_i         (drd_line),
      .rd_pos_i          (drd_pos),
      .rd_addr_o         (drd_addr),
      .rd_len_o          (drd_len),
      .rd_ident_o        (drd_ident),
      .rd_err_o          (drd_err),
      .rd_fenced_o       (drd_fenced),
      .rd_end_o          (drd_end),
      .rd_next_hi_o      (drd_next_hi),
      .rd_next_lo_o      (drd_next_lo),
      .use_valid_i       (duse_valid),
      .use_free_i        (duse_free),
      .alloc_req_i       (dalloc_req),
      .alloc_demand_i    (dalloc_demand),
      .func_i            (s3_row_i.func),
      .alloc_hi_i        (dlk_hi),
      .alloc_lo_i        (dlk_lo),
      .alloc_left_i      (dalloc_left),
      .alloc_hold_i      (alloc_hold_i),
      .exh_gate_i        (exh_gate_i),
      .keep_valid_i      (dkeep_valid),
      .keep_line_i       (dkeep_line),
      .other_reads_i     (other_reads_i),
      .reads_o           (reads_o),
      .alloc_fire_o      (dalloc_fire),
      .alloc_line_o      (dalloc_line),
      .bound_o           (dbound),
      .mark_valid_i      (dmark_valid),
      .mark_line_i       (dmark_line),
      .clr_demand_valid_i(dclr_demand),
      .clr_demand_tag_i  (s3_req_i.xfer.tag),
      .inval_a_valid_i   (ctx_take_i),
      .inval_a_tag_i     (ctx_tag_i),
      .inval_b_valid_i   (s3_valid_i && s3_row_i.sgl && tag_end),
      .inval_b_tag_i     (s3_req_i.xfer.tag),
      .func_fence_i      (func_fence_i),
      .pend_o            (pend_o),
      .event_o           (event_o),
      .end_a_valid_o     (end_a_valid_o),
      .end_a_func_o      (end_a_func_o),
      .end_b_valid_o     (end_b_valid_o),
      .end_b_func_o      (end_b_func_o),
      .ar_o              (ar_o),
      .ar_valid_o        (ar_valid_o),
      .ar_pend_o         (ar_pend_o),
      .ar_grant_i        (ar_grant_i),
      .ar_ready_i        (ar_ready_i),
      .r_i               (r_i),
      .r_valid_i         (r_valid_i),
      .busy_o            (busy_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_stray_no_walk, load_i |-> !s2_req_i.stray)
  `HN_ASSERT(a_stray_no_step, (s3_valid_i && s3_req_i.stray) |-> !(active_i || seg_valid_o || wb_o))
  /* verilator lint_on SYNCASYNCNET */

endmodule
