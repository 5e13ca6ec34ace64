// ============================================================================
// hn_data_mover.sv : host data reads and writes with reorder buffer
// ============================================================================

`include "hn_assert.svh"

module hn_data_mover
  import hn_pkg::*;
#(
  parameter int unsigned NUM_FUNC = 64
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  // Segments
  input  seg_t                        seg_i,
  input  logic                        seg_valid_i,
  output logic                        seg_ready_o,
  input  logic        [NUM_FUNC-1:0]  func_fence_i,

  // Host reads
  output axi_a_t                      ar_o,
  output logic                        ar_valid_o,
  input  logic                        ar_ready_i,
  input  axi_r_t                      r_i,
  input  logic                        r_valid_i,
  output logic                        r_ready_o,

  // Host writes
  output axi_a_t                      aw_o,
  output logic                        aw_valid_o,
  input  logic                        aw_ready_i,
  output axi_w_t                      w_o,
  output logic                        w_valid_o,
  input  logic                        w_ready_i,
  input  axi_b_t                      b_i,
  input  logic                        b_valid_i,
  output logic                        b_ready_o,

  // Back-end buffer
  output buf_rd_t                     buf_rd_o,
  output logic                        buf_rd_valid_o,
  input  logic                        buf_rd_ready_i,
  input  logic        [DATA_W-1:0]    buf_rdata_i,
  input  logic                        buf_rdata_valid_i,
  output buf_wr_t                     buf_wr_o,
  output logic                        buf_wr_valid_o,
  input  logic                        buf_wr_ready_i,

  // Transfer done
  output xfer_done_t                  be_done_o,
  output logic                        be_done_valid_o,
  input  logic                        be_done_ready_i,
  output xfer_done_t                  fw_done_o,
  output logic                        fw_done_valid_o,
  input  logic                        fw_done_ready_i,
  output chunk_done_t                 chunk_done_o,
  output logic                        chunk_done_valid_o,
  input  logic                        chunk_done_ready_i,

  output logic                        idle_o
);

endmodule
