// ============================================================================
// hn_data_mover_align.sv : dword realignment of a beat stream
// ============================================================================

`include "hn_assert.svh"

module hn_data_mover_align
  import hn_pkg::*;
#(
    parameter int unsigned USER_W = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Job: len bytes from in_lane of input beat 0 to out_lane of output beat 0
    input  logic              job_valid_i,
    output logic              job_ready_o,
    input  logic [       4:0] job_in_lane_i,
    input  logic [       4:0] job_out_lane_i,
    input  logic [       4:0] job_n_in_i,
    input  logic [       4:0] job_n_out_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the bytes in the last beat matter once the beat counts are given
    input  logic [       9:0] job_len_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [USER_W-1:0] job_user_i,

    // Input beats
    input  logic [DATA_W-1:0] in_data_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,

    // Output beats
    output logic [DATA_W-1:0] out_data_o,
    output logic [STRB_W-1:0] out_strb_o,
    output logic [       4:0] out_idx_o,
    output logic              out_last_o,
    output logic [USER_W-1:0] out_user_o,
    output logic              out_valid_o,
    input  logic              out_ready_i,

    output logic busy_o
);

  // ==========================================================================
  // Job state
  // ==========================================================================
  // Output beat j takes 32 bytes at byte rot of {current input, previous
  // input}. When the data starts later in the input beat than in the output
  // beat, the first input beat is loaded ahead as the previous one.

  logic                       active_q;
  logic                       pre_q;
  logic        [         3:0] rot_q;  // dwords, 1 to 8
  logic        [         4:0] n_in_q;
  logic        [         4:0] n_out_q;
  logic        [         4:0] popped_q;
  logic        [         4:0] idx_q;
  logic        [         4:0] out_lane_q;
  logic        [         5:0] end_lane_q;
  logic        [  USER_W-1:0] user_q;
  logic        [  DATA_W-1:0] prev_q;

  logic                       out_valid_q;
  logic        [  DATA_W-1:0] out_data_q;
  logic        [  STRB_W-1:0] out_strb_q;
  logic        [         4:0] out_idx_q;
  logic                       out_last_q;
  logic        [  USER_W-1:0] out_user_q;

  logic                       need_pop;
  logic                       out_free;
  logic                       step;
  logic                       pre_step;
  logic                       last_step;
  logic                       job_take;
  logic        [  DATA_W-1:0] cur;
  logic        [2*DATA_W-1:0] window;
  logic        [  DATA_W-1:0] shifted;
  logic        [  STRB_W-1:0] strb;
  logic signed [         5:0] rel;

  assign need_pop    = (popped_q < n_in_q);
  assign out_free    = !out_valid_q || out_ready_i;
  assign pre_step    = active_q && pre_q && in_valid_i;
  assign step        = active_q && !pre_q && out_free && (!need_pop || in_valid_i);
  assign last_step   = step && (idx_q == (n_out_q - 5'd1));
  assign job_ready_o = !active_q || last_step;
  assign job_take    = job_valid_i && job_ready_o;
  assign in_ready_o  = pre_step || (step && need_pop);

  assign cur         = need_pop ? in_data_i : prev_q;
  assign window      = {cur, prev_q};

  always_comb begin
    shifted = window[DATA_W-1:0];
    for (int d = 1; d <= 8; d++) begin
      if (rot_q == 4'(d)) begin
        shifted = window[d*32+:DATA_W];
      end
    end
  end

  // Strobes of output beat idx
  always_comb begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      strb[lane] = 1'b1;
      if ((idx_q == 5'd0) && (5'(lane) < out_lane_q)) begin
        strb[lane] = 1'b0;
      end
      if ((idx_q == (n_out_q - 5'd1)) && (end_lane_q != 6'd0) && (6'(lane) >= end_lane_q)) begin
        strb[lane] = 1'b0;
      end
    end
  end

  assign rel = $signed({1'b0, job_in_lane_i}) - $signed({1'b0, job_out_lane_i});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      pre_q      <= 1'b0;
      rot_q      <= 4'd8;
      n_in_q     <= '0;
      n_out_q    <= '0;
      popped_q   <= '0;
      idx_q      <= '0;
      out_lane_q <= '0;
      end_lane_q <= '0;
      user_q     <= '0;
    end else begin
      if (pre_step) begin
        pre_q    <= 1'b0;
        popped_q <= popped_q + 5'd1;
      end
      if (step) begin
        idx_q <= idx_q + 5'd1;
        if (need_pop) begin
          popped_q <= popped_q + 5'd1;
        end
        if (last_step) begin
          active_q <= 1'b0;
        end
      end
      if (job_take) begin
        active_q   <= 1'b1;
        n_in_q     <= job_n_in_i;
        n_out_q    <= job_n_out_i;
        popped_q   <= '0;
        idx_q      <= '0;
        out_lane_q <= job_out_lane_i;
        end_lane_q <= 6'((6'(job_out_lane_i) + 6'(job_len_i[4:0])) & 6'h1f);
        user_q     <= job_user_i;
        if (rel > 0) begin
          pre_q <= 1'b1;
          rot_q <= 4'(rel[5:2]);
        end else begin
          pre_q <= 1'b0;
          rot_q <= 4'(4'd8 + 4'(rel[5:2]));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pre_step || (step && need_pop)) begin
      prev_q <= in_data_i;
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_strb_q  <= '0;
      out_idx_q   <= '0;
      out_last_q  <= 1'b0;
      out_user_q  <= '0;
    end else if (out_free) begin
      out_valid_q <= step;
      if (step) begin
        out_strb_q <= strb;
        out_idx_q  <= idx_q;
        out_last_q <= (idx_q == (n_out_q - 5'd1));
        out_user_q <= user_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free && step) begin
      out_data_q <= shifted;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;
  assign out_strb_o  = out_strb_q;
  assign out_idx_o   = out_idx_q;
  assign out_last_o  = out_last_q;
  assign out_user_o  = out_user_q;
  assign busy_o      = active_q || out_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_out_hs, out_valid_o, out_ready_i, {out_data_o, out_strb_o, out_idx_o,
                                                            out_last_o, out_user_o})
  `HN_ASSERT(
      a_job_dword,
      job_take |-> ((job_in_lane_i[1:0] == 2'b0) && (job_out_lane_i[1:0] == 2'b0) && (job_len_i[1:0] == 2'b0)))
  `HN_ASSERT(
      a_job_counts,
      job_take |-> ((job_n_in_i != '0) && (job_n_out_i != '0) && (job_n_in_i <= 5'd17) && (job_n_out_i <= 5'd17)))
  `HN_ASSERT(a_all_input_used, last_step |-> ((popped_q + 5'(need_pop)) == n_in_q))
  `HN_ASSERT_KNOWN(a_out_valid_known, out_valid_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
