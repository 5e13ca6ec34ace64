// ============================================================================
// hn_reg_decode_msix.sv : MSI-X BAR request port and FLR sweep
// ============================================================================

`include "hn_assert.svh"

module hn_reg_decode_msix
  import hn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Function reset of the register row and MSI-X table
    input  func_t regs_reset_func_i,
    input  logic  regs_reset_valid_i,
    input  logic  rmw_busy_i,
    output logic  row_want_o,
    input  logic  row_gnt_i,

    // Write and read engine requests
    input  logic          wr_want_i,
    input  msix_bar_req_t wr_req_i,
    output logic          wr_gnt_o,
    output logic          wr_done_o,
    input  logic          rd_want_i,
    input  msix_bar_req_t rd_req_i,
    output logic          rd_gnt_o,
    output logic          rd_done_o,

    // MSI-X unit
    output msix_bar_req_t msix_req_o,
    output logic          msix_req_valid_o,
    input  logic          msix_req_ready_i,
    input  logic          msix_rsp_valid_i
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  // Vectors swept at an FLR, the most any function can hold
  localparam int unsigned FLR_VECTORS = 1 << QID_W;

  typedef enum logic [1:0] {
    MX_IDLE = 2'd0,
    MX_REQ  = 2'd1,
    MX_WAIT = 2'd2,
    MX_DROP = 2'd3
  } mx_state_e;

  typedef enum logic [1:0] {
    FR_IDLE  = 2'd0,
    FR_SWEEP = 2'd1,
    FR_WAIT  = 2'd2,
    FR_ROW   = 2'd3
  } flr_state_e;

  localparam logic [1:0] MX_OWNER_WR = 2'd0;
  localparam logic [1:0] MX_OWNER_RD = 2'd1;
  localparam logic [1:0] MX_OWNER_FR = 2'd2;

  // ==========================================================================
  // Request port
  // ==========================================================================
  // The FLR sweep and the host take turns, and reads and writes take turns
  // among the host requests. A host request therefore waits for at most two
  // sweep requests and one host request of the other engine.

  mx_state_e           mx_state_q;
  msix_bar_req_t       mx_req_q;
  logic          [1:0] mx_owner_q;
  logic                mx_prefer_rd_q;
  logic                mx_host_turn_q;
  logic                mx_host_want;
  logic                mx_wr_drop;
  logic                mx_fr_busy;
  logic                mx_fr_want;
  msix_bar_req_t       mx_fr_req;
  logic                mx_fr_gnt;
  logic                mx_fr_done;

  assign mx_host_want = rd_want_i || wr_want_i;

  always_comb begin
    wr_gnt_o  = 1'b0;
    rd_gnt_o  = 1'b0;
    mx_fr_gnt = 1'b0;
    if (mx_state_q == MX_IDLE) begin
      if (mx_fr_want && !(mx_host_turn_q && mx_host_want)) begin
        mx_fr_gnt = 1'b1;
      end else if (rd_want_i && (mx_prefer_rd_q || !wr_want_i)) begin
        rd_gnt_o = 1'b1;
      end else if (wr_want_i) begin
        wr_gnt_o = 1'b1;
      end
    end
  end

  // A host write to the table under reset is answered here and dropped, because
  // the sweep may already have passed its entry.
  assign mx_wr_drop = mx_fr_busy && (wr_req_i.func == regs_reset_func_i);

  assign msix_req_o = mx_req_q;
  assign msix_req_valid_o = mx_state_q == MX_REQ;
  assign wr_done_o = ((mx_state_q == MX_WAIT) && msix_rsp_valid_i && mx_owner_q == MX_OWNER_WR)
                  || (mx_state_q == MX_DROP);
  assign rd_done_o = (mx_state_q == MX_WAIT) && msix_rsp_valid_i && mx_owner_q == MX_OWNER_RD;
  assign mx_fr_done = (mx_state_q == MX_WAIT) && msix_rsp_valid_i && mx_owner_q == MX_OWNER_FR;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mx_state_q     <= MX_IDLE;
      mx_req_q       <= '0;
      mx_owner_q     <= MX_OWNER_WR;
      mx_prefer_rd_q <= 1'b0;
      mx_host_turn_q <= 1'b0;
    end else begin
      unique case (mx_state_q)
        MX_IDLE: begin
          if (mx_fr_gnt) begin
            mx_state_q     <= MX_REQ;
            mx_req_q       <= mx_fr_req;
            mx_owner_q     <= MX_OWNER_FR;
            mx_host_turn_q <= 1'b1;
          end else if (wr_gnt_o && mx_wr_drop) begin
            mx_state_q     <= MX_DROP;
            mx_owner_q     <= MX_OWNER_WR;
            mx_prefer_rd_q <= 1'b1;
            mx_host_turn_q <= 1'b0;
          end else if (rd_gnt_o || wr_gnt_o) begin
            mx_state_q     <= MX_REQ;
            mx_req_q       <= rd_gnt_o ? rd_req_i : wr_req_i;
            mx_owner_q     <= rd_gnt_o ? MX_OWNER_RD : MX_OWNER_WR;
            mx_prefer_rd_q <= !rd_gnt_o;
            mx_host_turn_q <= 1'b0;
          end
        end
        MX_REQ: begin
          if (msix_req_ready_i) begin
            mx_state_q <= MX_WAIT;
          end
        end
        MX_WAIT: begin
          if (msix_rsp_valid_i) begin
            mx_state_q <= MX_IDLE;
          end
        end
        MX_DROP: begin
          mx_state_q <= MX_IDLE;
        end
        default: mx_state_q <= MX_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // FLR reset of a register row and MSI-X table
  // ==========================================================================
  // Every table entry the function could hold is written back to address 0,
  // data 0 and masked through the MSI-X BAR path, two qwords a vector.
  // Entries the function does not hold are dropped by the MSI-X unit.

  flr_state_e           fr_state_q;
  logic       [QID_W:0] fr_vector_q;
  logic                 fr_upper_q;
  logic       [QID_W:0] fr_limit;

  assign fr_limit = (regs_reset_func_i == '0) ? (QID_W + 1)'(FLR_VECTORS) : (QID_W + 1)'(VF_MAX_VI);

  assign mx_fr_busy = fr_state_q != FR_IDLE;
  assign mx_fr_want = fr_state_q == FR_SWEEP;
  assign mx_fr_req.func = regs_reset_func_i;
  assign mx_fr_req.write = 1'b1;
  assign mx_fr_req.qaddr = {1'b0, fr_vector_q[QID_W-1:0], fr_upper_q};
  assign mx_fr_req.wdata = fr_upper_q ? 64'h0000_0001_0000_0000 : 64'h0;
  assign mx_fr_req.strb = 8'hFF;

  // A function reset must not land between the read and write back of a row
  assign row_want_o = (fr_state_q == FR_ROW) && !rmw_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fr_state_q  <= FR_IDLE;
      fr_vector_q <= '0;
      fr_upper_q  <= 1'b0;
    end else begin
      unique case (fr_state_q)
        FR_IDLE: begin
          if (regs_reset_valid_i && init_done_i) begin
            fr_vector_q <= '0;
            fr_upper_q  <= 1'b0;
            fr_state_q  <= FR_SWEEP;
          end
        end
        FR_SWEEP: begin
          if (mx_fr_gnt) begin
            fr_state_q <= FR_WAIT;
          end
        end
        FR_WAIT: begin
          if (mx_fr_done) begin
            fr_upper_q <= !fr_upper_q;
            if (fr_upper_q) begin
              fr_vector_q <= fr_vector_q + 1'b1;
            end
            fr_state_q <= (fr_upper_q && fr_vector_q + 1'b1 == fr_limit) ? FR_ROW : FR_SWEEP;
          end
        end
        FR_ROW: begin
          if (row_gnt_i) begin
            fr_state_q <= FR_IDLE;
          end
        end
        default: fr_state_q <= FR_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Sweep grants seen by a waiting host request, and host grants by the sweep
  logic [1:0] wr_sweeps_q;
  logic [1:0] rd_sweeps_q;
  logic [1:0] fr_hosts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_sweeps_q <= '0;
      rd_sweeps_q <= '0;
      fr_hosts_q  <= '0;
    end else begin
      if (!wr_want_i || wr_gnt_o) begin
        wr_sweeps_q <= '0;
      end else if (mx_fr_gnt && wr_sweeps_q != 2'd3) begin
        wr_sweeps_q <= wr_sweeps_q + 2'd1;
      end
      if (!rd_want_i || rd_gnt_o) begin
        rd_sweeps_q <= '0;
      end else if (mx_fr_gnt && rd_sweeps_q != 2'd3) begin
        rd_sweeps_q <= rd_sweeps_q + 2'd1;
      end
      if (!mx_fr_want || mx_fr_gnt) begin
        fr_hosts_q <= '0;
      end else if ((rd_gnt_o || wr_gnt_o) && fr_hosts_q != 2'd3) begin
        fr_hosts_q <= fr_hosts_q + 2'd1;
      end
    end
  end
`endif

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_msix_req_hs, msix_req_valid_o, msix_req_ready_i, msix_req_o)
  `HN_ASSERT(a_msix_rsp_expected, msix_rsp_valid_i |-> (mx_state_q == MX_WAIT))
  `HN_ASSERT(a_regs_reset_stable, (fr_state_q != FR_IDLE) |-> regs_reset_valid_i)
  `HN_ASSERT(a_wr_sweeps_bound, wr_sweeps_q <= 2'd2)
  `HN_ASSERT(a_rd_sweeps_bound, rd_sweeps_q <= 2'd2)
  `HN_ASSERT(a_fr_hosts_bound, fr_hosts_q <= 2'd1)
  `HN_COVER(c_flr_sweep, fr_state_q == FR_ROW)
  `HN_COVER(c_host_turn, mx_fr_want && (rd_gnt_o || wr_gnt_o))
  `HN_COVER(c_wr_two_sweeps, wr_want_i && mx_fr_gnt && wr_sweeps_q == 2'd1)
  `HN_COVER(c_flr_write_drop, mx_state_q == MX_DROP)
  /* verilator lint_on SYNCASYNCNET */

endmodule
