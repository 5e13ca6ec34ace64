// ============================================================================
// hn_cmd_tracker_xfer.sv : transfer request FIFO and stray table
// ============================================================================

`include "hn_assert.svh"

module hn_cmd_tracker_xfer
  import hn_pkg::*;
#(
    parameter int unsigned DEPTH       = 4,
    parameter int unsigned STRAY_DEPTH = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Fill, for admission at the select stage
    output logic [2:0] count_o,
    output logic [2:0] stray_used_o,

    // Write stage
    input logic     push_i,
    input logic     failed_i,
    input be_xfer_t xfer_i,
    input logic     stray_i,
    input tag_t     stray_tag_i,

    // Decide stage
    input  logic done_i,
    input  tag_t done_tag_i,
    output logic retire_o,

    // Toward the PRP engine
    output trk_xfer_t xfer_o,
    output logic      xfer_valid_o,
    input  logic      xfer_ready_i,

    output logic empty_o
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // ==========================================================================
  // Request FIFO
  // ==========================================================================

  trk_xfer_t                   fifo_in;
  logic      [    COUNT_W-1:0] count;
  logic                        fifo_empty;
  logic      [STRAY_DEPTH-1:0] stray_valid_q;
  tag_t                        stray_tag_q   [STRAY_DEPTH];
  logic      [STRAY_DEPTH-1:0] stray_hit;
  logic      [STRAY_DEPTH-1:0] stray_free;
  logic      [STRAY_DEPTH-1:0] stray_set;
  logic      [STRAY_DEPTH-1:0] stray_clr;

  assign fifo_in = '{stray: stray_i, failed: failed_i, xfer: xfer_i};

  // The fullness flag is not needed beside the count
  /* verilator lint_off PINCONNECTEMPTY */
  hn_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(trk_xfer_t))
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (fifo_in),
      .pop_i  (xfer_valid_o && xfer_ready_i),
      .data_o (xfer_o),
      .empty_o(fifo_empty),
      .full_o (),
      .count_o(count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign xfer_valid_o = !fifo_empty;
  assign empty_o      = fifo_empty;

  assign count_o      = 3'(count);
  assign stray_used_o = 3'($countones(stray_valid_q));

  // ==========================================================================
  // Stray table
  // ==========================================================================
  // A firmware chunk start that was not counted keeps its tag here until its
  // chunk_done returns, and that chunk_done is retired here instead of being
  // counted. A stray transfer request is marked in the request itself, and
  // its chunk comes back with its own status.

  always_comb begin
    stray_hit  = '0;
    stray_free = '0;
    stray_clr  = '0;
    for (int i = 0; i < STRAY_DEPTH; i++) begin
      stray_hit[i] = stray_valid_q[i] && done_i && (stray_tag_q[i] == done_tag_i);
    end
    for (int i = STRAY_DEPTH - 1; i >= 0; i--) begin
      if (!stray_valid_q[i]) begin
        stray_free    = '0;
        stray_free[i] = 1'b1;
      end
      if (stray_hit[i]) begin
        stray_clr    = '0;
        stray_clr[i] = 1'b1;
      end
    end
    stray_set = (stray_i && !push_i) ? stray_free : '0;
  end

  assign retire_o = (stray_hit != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_valid_q <= '0;
      for (int i = 0; i < STRAY_DEPTH; i++) begin
        stray_tag_q[i] <= '0;
      end
    end else begin
      stray_valid_q <= (stray_valid_q | stray_set) & ~stray_clr;
      for (int i = 0; i < STRAY_DEPTH; i++) begin
        if (stray_set[i]) begin
          stray_tag_q[i] <= stray_tag_i;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_xfer_hs, xfer_valid_o, xfer_ready_i, xfer_o)
  `HN_ASSERT(a_no_overflow, push_i |-> (32'(count) < DEPTH))
  `HN_ASSERT(a_stray_room, (stray_i && !push_i) |-> (stray_free != '0))
  `HN_ASSERT(a_stray_failed, (push_i && stray_i) |-> failed_i)
  `HN_COVER(c_stray, stray_i && !push_i)
  `HN_COVER(c_stray_sent, xfer_valid_o && xfer_ready_i && xfer_o.stray)
  `HN_COVER(c_stray_retire, retire_o)
  `HN_COVER(c_failed_sent, xfer_valid_o && xfer_ready_i && xfer_o.failed)
  /* verilator lint_on SYNCASYNCNET */

endmodule
