// ============================================================================
// hn_cmd_tracker_state.sv : tracker per-tag state
// ============================================================================

`include "hn_assert.svh"

module hn_cmd_tracker_state
  import hn_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation
    input logic alloc_i,
    input tag_t alloc_tag_i,
    input func_t alloc_func_i,
    input logic alloc_admin_i,
    input logic alloc_aer_i,
    input logic alloc_imm_i,
    output trk_row_t alloc_row_o,

    // Event stage
    input  tag_t     ev_tag_i,
    output trk_row_t ev_row_o,
    input  logic     ev_we_i,
    input  trk_row_t ev_row_i,

    // Dispatch handshakes
    input logic be_fire_i,
    input tag_t be_fire_tag_i,
    input logic mb_fire_i,
    input tag_t mb_fire_tag_i,

    // Other readers
    input  tag_t     scan_tag_i,
    output trk_row_t scan_row_o,
    input  tag_t     sweep_tag_i,
    output trk_row_t sweep_row_o,
    input  tag_t     chk_tag_i,
    output trk_row_t chk_row_o,
    input  tag_t     join_tag_i,
    output trk_row_t join_row_o,
    output trk_row_t mb_fire_row_o
);

  localparam int unsigned TIDX_W = $clog2(NUM_TAGS);
  localparam logic [1:0] LS_NONE = 2'd0;
  localparam logic [1:0] LS_INVALID_FIELD = 2'd1;

  // Read at up to six tags a cycle (event, sweep, scan, check, build, dispatch)
  trk_row_t row_q[NUM_TAGS];

  logic [TIDX_W-1:0] at;
  logic [TIDX_W-1:0] et;

  assign at = alloc_tag_i[TIDX_W-1:0];
  assign et = ev_tag_i[TIDX_W-1:0];

  // Index bits above the small build's tag count
  logic unused_index;

  assign unused_index = ^{alloc_tag_i, ev_tag_i, be_fire_tag_i, mb_fire_tag_i, scan_tag_i,
                          sweep_tag_i, chk_tag_i, join_tag_i};

  // ==========================================================================
  // Reads
  // ==========================================================================

  assign alloc_row_o = row_q[at];
  assign ev_row_o = row_q[et];
  assign scan_row_o = row_q[scan_tag_i[TIDX_W-1:0]];
  assign sweep_row_o = row_q[sweep_tag_i[TIDX_W-1:0]];
  assign chk_row_o = row_q[chk_tag_i[TIDX_W-1:0]];
  assign join_row_o = row_q[join_tag_i[TIDX_W-1:0]];
  assign mb_fire_row_o = row_q[mb_fire_tag_i[TIDX_W-1:0]];

  // ==========================================================================
  // Writes
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        row_q[t] <= '0;
      end
    end else begin
      // Allocation
      if (alloc_i) begin
        row_q[at].busy   <= 1'b1;
        row_q[at].func   <= alloc_func_i;
        row_q[at].admin  <= alloc_admin_i;
        row_q[at].aer    <= alloc_aer_i;
        row_q[at].bedisp <= 1'b0;
        row_q[at].fwheld <= 1'b0;
        row_q[at].done   <= 1'b0;
        row_q[at].lstat  <= alloc_imm_i ? LS_INVALID_FIELD : LS_NONE;
        row_q[at].tag_abort <= 1'b0;
        row_q[at].fwait  <= 1'b0;
        row_q[at].tout   <= 1'b0;
        row_q[at].quar   <= 1'b0;
        row_q[at].acked  <= 1'b0;
        row_q[at].mbdisp <= 1'b0;
      end

      // Event stage
      if (ev_we_i) begin
        row_q[et] <= ev_row_i;
      end

      // Dispatch, after the event so that its bit is kept
      if (be_fire_i) begin
        row_q[be_fire_tag_i[TIDX_W-1:0]].bedisp <= 1'b1;
      end
      if (mb_fire_i) begin
        row_q[mb_fire_tag_i[TIDX_W-1:0]].fwheld <= 1'b1;
        row_q[mb_fire_tag_i[TIDX_W-1:0]].mbdisp <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_alloc_free_tag, alloc_i |-> !row_q[at].busy)
  `HN_ASSERT(a_alloc_not_quarantined, alloc_i |-> !row_q[at].quar)
  `HN_ASSERT(a_alloc_not_event_tag, (alloc_i && ev_we_i) |-> (at != et) || !row_q[et].busy)
  `HN_ASSERT(a_dispatch_live, be_fire_i |-> row_q[be_fire_tag_i[TIDX_W-1:0]].busy)
  `HN_ASSERT(a_mbox_live, mb_fire_i |-> row_q[mb_fire_tag_i[TIDX_W-1:0]].busy)
  /* verilator lint_on SYNCASYNCNET */

endmodule
