// ============================================================================
// hn_prp_engine_out.sv : chunk start and segment output queues
// ============================================================================

`include "hn_assert.svh"

module hn_prp_engine_out
  import hn_pkg::*;
#(
    parameter int unsigned SEQ_W = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // Accepted chunks, in acceptance order
    input  logic             start_push_i,
    input  tag_t             start_tag_i,
    output logic [SEQ_W-1:0] start_seq_o,
    output logic [      2:0] start_free_o,

    output tag_t chunk_start_tag_o,
    output logic chunk_start_valid_o,
    input  logic chunk_start_ready_i,

    // Emitted chunks, in emission order
    input  logic             rec_push_i,
    input  logic [SEQ_W-1:0] rec_seq_i,
    input  seg_t             rec_seg0_i,
    input  logic             rec_has1_i,
    input  seg_t             rec_seg1_i,
    output logic             full_o,

    output seg_t seg_o,
    output logic seg_valid_o,
    input  logic seg_ready_i,

    output logic busy_o
);

  // ==========================================================================
  // Start queue
  // ==========================================================================
  // Each start carries the sequence number its chunk was given, so the
  // segment queue can tell whether the start has left.

  localparam int unsigned START_DEPTH = 4;
  localparam int unsigned START_W = $clog2(START_DEPTH);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_W = $clog2(OUT_DEPTH);

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    seg_t             seg0;
    logic             has1;
    seg_t             seg1;
  } out_rec_t;

  tag_t                   start_q          [START_DEPTH];
  logic [      SEQ_W-1:0] start_seq_q      [START_DEPTH];
  logic [START_DEPTH-1:0] start_vld_q;
  logic [    START_W-1:0] start_rd_q;
  logic [    START_W-1:0] start_wr_q;
  logic [      START_W:0] start_cnt_q;
  logic [      SEQ_W-1:0] start_push_seq_q;
  logic                   start_pop;

  assign start_pop           = chunk_start_valid_o && chunk_start_ready_i;
  assign chunk_start_valid_o = (start_cnt_q != '0);
  assign chunk_start_tag_o   = start_q[start_rd_q];
  assign start_seq_o         = start_push_seq_q;
  assign start_free_o        = 3'(START_DEPTH) - 3'(start_cnt_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_rd_q       <= '0;
      start_wr_q       <= '0;
      start_cnt_q      <= '0;
      start_push_seq_q <= '0;
      start_vld_q      <= '0;
    end else begin
      if (start_pop) begin
        start_rd_q              <= start_rd_q + 1'b1;
        start_vld_q[start_rd_q] <= 1'b0;
      end
      if (start_push_i) begin
        start_wr_q              <= start_wr_q + 1'b1;
        start_push_seq_q        <= start_push_seq_q + 1'b1;
        start_vld_q[start_wr_q] <= 1'b1;
      end
      start_cnt_q <= start_cnt_q + (START_W + 1)'(start_push_i) - (START_W + 1)'(start_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_push_i) begin
      start_q[start_wr_q]     <= start_tag_i;
      start_seq_q[start_wr_q] <= start_push_seq_q;
    end
  end

  // ==========================================================================
  // Segment queue
  // ==========================================================================
  // A firmware chunk's segments leave only after its chunk_start has been
  // taken, so the tracker counts the chunk before the data mover can finish
  // it. Back-end chunks were counted before they reached the engine. A parked
  // chunk can be overtaken by any number of others, so sequence numbers wrap
  // and are only compared for equality with the starts still queued. A match
  // on a wrapped number delays the segment until that start leaves.

  out_rec_t             out_q        [OUT_DEPTH];
  logic     [OUT_W-1:0] out_rd_q;
  logic     [OUT_W-1:0] out_wr_q;
  logic     [  OUT_W:0] out_cnt_q;
  logic                 out_phase_q;
  logic                 seg_shown_q;
  logic                 seg_fire;
  logic                 out_pop;
  out_rec_t             out_head;
  logic                 head_started;

  assign full_o   = (out_cnt_q == (OUT_W + 1)'(OUT_DEPTH));
  assign out_head = out_q[out_rd_q];

  always_comb begin
    head_started = 1'b1;
    for (int i = 0; i < START_DEPTH; i++) begin
      if (out_head.seg0.from_fw && start_vld_q[i] && (start_seq_q[i] == out_head.seq)) begin
        head_started = 1'b0;
      end
    end
  end

  assign seg_valid_o = (out_cnt_q != '0) && (head_started || seg_shown_q);
  assign seg_o       = out_phase_q ? out_head.seg1 : out_head.seg0;
  assign seg_fire    = seg_valid_o && seg_ready_i;
  assign out_pop     = seg_fire && (out_phase_q || !out_head.has1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_rd_q    <= '0;
      out_wr_q    <= '0;
      out_cnt_q   <= '0;
      out_phase_q <= 1'b0;
      seg_shown_q <= 1'b0;
    end else begin
      seg_shown_q <= seg_valid_o && !seg_ready_i;
      if (rec_push_i) begin
        out_wr_q <= out_wr_q + 1'b1;
      end
      if (out_pop) begin
        out_rd_q <= out_rd_q + 1'b1;
      end
      if (seg_fire) begin
        out_phase_q <= !out_pop;
      end
      out_cnt_q <= out_cnt_q + (OUT_W + 1)'(rec_push_i) - (OUT_W + 1)'(out_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_push_i) begin
      out_q[out_wr_q] <= '{
          seq: rec_seq_i,
          seg0: rec_seg0_i,
          has1: rec_has1_i,
          seg1: rec_seg1_i
      };
    end
  end

  assign busy_o = (start_cnt_q != '0) || (out_cnt_q != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_start_no_overflow,
             start_push_i |-> (start_cnt_q < (START_W + 1)'(START_DEPTH)) || start_pop)
  `HN_ASSERT(a_out_no_overflow, rec_push_i |-> !full_o)
  `HN_ASSERT(a_seg_after_start, (seg_valid_o && !seg_shown_q) |-> head_started)
  /* verilator lint_on SYNCASYNCNET */

endmodule
