// ============================================================================
// hn_cmd_tracker_prp.sv : tracker transfer requests and context invalidation
// ============================================================================

`include "hn_assert.svh"

module hn_cmd_tracker_prp
  import hn_pkg::*;
#(
    parameter int unsigned NUM_TAGS    = 1024,
    parameter int unsigned XFER_DEPTH  = 4,
    parameter int unsigned STRAY_DEPTH = 2,
    parameter int unsigned INVAL_DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Fill, for admission at the select stage
    output logic [2:0] xfer_count_o,
    output logic [2:0] stray_used_o,
    output logic [2:0] inval_count_o,

    // Write stage
    input tag_t     wr_tag_i,
    input logic     xfer_push_i,
    input logic     xfer_failed_i,
    input be_xfer_t xfer_i,
    input logic     stray_i,
    input logic     free_i,
    input logic     admin_i,
    input logic     inval_i,
    input logic     fw_cpl_i,
    input gen_t     next_gen_i,
    input func_t    func_i,

    // Decide stage
    input  logic done_i,
    input  tag_t done_tag_i,
    output logic retire_o,

    // Landing context
    input  prp_ctx_t disp_ctx_i,
    input  logic     disp_ctx_valid_i,
    output logic     disp_ctx_ready_o,

    // Toward the PRP engine
    output prp_ctx_t  prp_ctx_o,
    output logic      prp_ctx_valid_o,
    input  logic      prp_ctx_ready_i,
    output trk_xfer_t xfer_o,
    output logic      xfer_valid_o,
    input  logic      xfer_ready_i,

    output logic                fw_cpl_finish_o,
    output logic [NUM_TAGS-1:0] tag_live_o,
    output logic                empty_o
);

  // ==========================================================================
  // Transfer requests
  // ==========================================================================
  // A request for a tag that the back end does not hold is not counted. It is
  // sent on as failed, so its Transfer done still returns with the error flag,
  // and its tag is kept in the stray table until its chunk_done comes back,
  // which the table then absorbs.

  logic xfer_empty;

  hn_cmd_tracker_xfer #(
      .DEPTH      (XFER_DEPTH),
      .STRAY_DEPTH(STRAY_DEPTH)
  ) u_xfer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .count_o     (xfer_count_o),
      .stray_used_o(stray_used_o),
      .push_i      (xfer_push_i),
      .failed_i    (xfer_failed_i),
      .xfer_i      (xfer_i),
      .stray_i     (stray_i),
      .stray_tag_i (wr_tag_i),
      .done_i      (done_i),
      .done_tag_i  (done_tag_i),
      .retire_o    (retire_o),
      .xfer_o      (xfer_o),
      .xfer_valid_o(xfer_valid_o),
      .xfer_ready_i(xfer_ready_i),
      .empty_o     (xfer_empty)
  );

  // ==========================================================================
  // Context invalidation
  // ==========================================================================
  // A freed admin tag gets a context with the next generation and no PRPs, so
  // the PRP engine refuses a late firmware transfer that still names the old
  // generation. A firmware completion and a reclaim send the same context at
  // once, because the command stops being live for firmware there. The
  // invalidation goes ahead of the next landing's context unless that context
  // is already being presented.

  typedef struct packed {
    tag_t  tag;
    gen_t  gen;
    func_t func;
  } inval_t;

  inval_t                             inval_in;
  inval_t                             inval_head;
  logic                               inval_push;
  logic                               inval_empty;
  logic                               inval_sel;
  logic                               ctx_hold_q;
  logic   [$clog2(INVAL_DEPTH+1)-1:0] inval_fill;
  logic                               inval_pop;

  assign inval_push    = (free_i && admin_i) || inval_i;
  assign inval_in      = '{tag: wr_tag_i, gen: next_gen_i, func: func_i};
  assign inval_count_o = 3'(inval_fill);

  // The fullness flag is not needed beside the count
  /* verilator lint_off PINCONNECTEMPTY */
  hn_fifo #(
      .DEPTH(INVAL_DEPTH),
      .WIDTH($bits(inval_t))
  ) u_inval_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (inval_push),
      .data_i (inval_in),
      .pop_i  (inval_pop),
      .data_o (inval_head),
      .empty_o(inval_empty),
      .full_o (),
      .count_o(inval_fill)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign inval_sel = !inval_empty && !ctx_hold_q;
  assign disp_ctx_ready_o = prp_ctx_ready_i && !inval_sel;
  assign prp_ctx_valid_o = inval_sel || disp_ctx_valid_i;
  assign prp_ctx_o = inval_sel ?
      '{
          tag: inval_head.tag,
          gen: inval_head.gen,
          func: inval_head.func,
          sgl: 1'b0,
          prp1: '0,
          prp2: '0
      }
      : disp_ctx_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_hold_q <= 1'b0;
    end else begin
      ctx_hold_q <= !inval_sel && disp_ctx_valid_i && !prp_ctx_ready_i;
    end
  end

  assign empty_o = xfer_empty && inval_empty;

  // ==========================================================================
  // Live tags
  // ==========================================================================
  // A tag is live from the cycle its landing context is taken by the PRP
  // engine until its free or the invalidation of a firmware completion or
  // reclaim. Context rows and generations survive block reset, so the PRP
  // engine checks this bit beside the generation of a firmware transfer.

  localparam int unsigned TAG_IDX_W = $clog2(NUM_TAGS);

  logic [NUM_TAGS-1:0] live_q;
  logic                live_set;
  logic                live_clear;

  assign live_set   = disp_ctx_valid_i && disp_ctx_ready_o;
  assign live_clear = free_i || inval_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      if (live_set) begin
        live_q[disp_ctx_i.tag[TAG_IDX_W-1:0]] <= 1'b1;
      end
      if (live_clear) begin
        live_q[wr_tag_i[TAG_IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  assign tag_live_o = live_q;

  // ==========================================================================
  // Firmware completion finish
  // ==========================================================================
  // A firmware completion ends once the PRP engine has taken its context,
  // counted in pops of the invalidation FIFO from the push of that context

  logic                             fw_wait_q;
  logic [$clog2(INVAL_DEPTH+1)-1:0] fw_wait_left_q;

  assign inval_pop = inval_sel && prp_ctx_ready_i;
  assign fw_cpl_finish_o = (fw_cpl_i && !inval_i)
                         || (fw_wait_q && inval_pop && (fw_wait_left_q == $bits(
      fw_wait_left_q
  )'(1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_wait_q      <= 1'b0;
      fw_wait_left_q <= '0;
    end else begin
      if (fw_cpl_i && inval_i) begin
        fw_wait_q      <= 1'b1;
        fw_wait_left_q <= inval_fill + 1'b1 - $bits(inval_fill)'(inval_pop);
      end else if (fw_wait_q && inval_pop) begin
        fw_wait_left_q <= fw_wait_left_q - 1'b1;
        if (fw_wait_left_q == $bits(fw_wait_left_q)'(1)) begin
          fw_wait_q <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_ctx_hs, prp_ctx_valid_o, prp_ctx_ready_i, prp_ctx_o)
  `HN_ASSERT(a_inval_no_overflow, inval_push |-> (32'(inval_fill) < INVAL_DEPTH))
  `HN_ASSERT(a_fw_wait_one, (fw_cpl_i && inval_i) |-> !fw_wait_q)
  `HN_ASSERT(a_live_set_free, live_set |-> !live_q[disp_ctx_i.tag[TAG_IDX_W-1:0]])
  `HN_ASSERT(a_live_one_edge, (live_set && live_clear) |-> (disp_ctx_i.tag != wr_tag_i))
  `HN_COVER(c_inval, inval_sel && prp_ctx_ready_i)
  /* verilator lint_on SYNCASYNCNET */

endmodule
