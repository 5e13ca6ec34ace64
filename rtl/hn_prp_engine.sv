// ============================================================================
// hn_prp_engine.sv : PRP walk, list prefetch and segment split
// ============================================================================

`include "hn_assert.svh"

module hn_prp_engine
  import hn_pkg::*;
#(
  parameter int unsigned NUM_FUNC = 64,
  parameter int unsigned NUM_TAGS = 1024
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  // PRP contexts from the tracker
  input  prp_ctx_t                    ctx_i,
  input  logic                        ctx_valid_i,
  output logic                        ctx_ready_o,

  // Transfer requests
  input  be_xfer_t                    be_xfer_i,
  input  logic                        be_xfer_valid_i,
  output logic                        be_xfer_ready_o,
  input  fw_xfer_t                    fw_xfer_i,
  input  logic                        fw_xfer_valid_i,
  output logic                        fw_xfer_ready_o,
  output logic                        fw_xfer_refused_o,

  input  logic        [NUM_FUNC-1:0]  func_fence_i,

  // PRP list reads
  output axi_a_t                      ar_o,
  output logic                        ar_valid_o,
  input  logic                        ar_ready_i,
  input  axi_r_t                      r_i,
  input  logic                        r_valid_i,
  output logic                        r_ready_o,

  // Chunk accounting and segments
  output tag_t                        chunk_start_tag_o,
  output logic                        chunk_start_valid_o,
  input  logic                        chunk_start_ready_i,
  output seg_t                        seg_o,
  output logic                        seg_valid_o,
  input  logic                        seg_ready_i,

  output logic                        idle_o
);

endmodule
