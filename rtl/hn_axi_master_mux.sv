// ============================================================================
// hn_axi_master_mux.sv : host master read routing and write arbitration
// ============================================================================

`include "hn_assert.svh"

module hn_axi_master_mux
  import hn_pkg::*;
#(
  parameter int unsigned NUM_FUNC = 64
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  // SQE fetch reads
  input  axi_a_t                      fetch_ar_i,
  input  logic                        fetch_ar_valid_i,
  output logic                        fetch_ar_ready_o,
  output axi_r_t                      fetch_r_o,
  output logic                        fetch_r_valid_o,
  input  logic                        fetch_r_ready_i,

  // PRP list reads
  input  axi_a_t                      prp_ar_i,
  input  logic                        prp_ar_valid_i,
  output logic                        prp_ar_ready_o,
  output axi_r_t                      prp_r_o,
  output logic                        prp_r_valid_o,
  input  logic                        prp_r_ready_i,

  // Data reads
  input  axi_a_t                      dm_ar_i,
  input  logic                        dm_ar_valid_i,
  output logic                        dm_ar_ready_o,
  output axi_r_t                      dm_r_o,
  output logic                        dm_r_valid_o,
  input  logic                        dm_r_ready_i,

  // Data writes
  input  axi_a_t                      dm_aw_i,
  input  logic                        dm_aw_valid_i,
  output logic                        dm_aw_ready_o,
  input  axi_w_t                      dm_w_i,
  input  logic                        dm_w_valid_i,
  output logic                        dm_w_ready_o,
  output axi_b_t                      dm_b_o,
  output logic                        dm_b_valid_o,
  input  logic                        dm_b_ready_i,

  // CQE writes
  input  axi_a_t                      cpl_aw_i,
  input  logic                        cpl_aw_valid_i,
  output logic                        cpl_aw_ready_o,
  input  axi_w_t                      cpl_w_i,
  input  logic                        cpl_w_valid_i,
  output logic                        cpl_w_ready_o,
  output axi_b_t                      cpl_b_o,
  output logic                        cpl_b_valid_o,
  input  logic                        cpl_b_ready_i,

  // Host master
  output logic        [M_ID_W-1:0]    m_awid_o,
  output logic        [HADDR_W-1:0]   m_awaddr_o,
  output logic        [7:0]           m_awlen_o,
  output logic        [2:0]           m_awsize_o,
  output logic        [1:0]           m_awburst_o,
  output logic        [M_USER_W-1:0]  m_awuser_o,
  output logic                        m_awvalid_o,
  input  logic                        m_awready_i,
  output logic        [DATA_W-1:0]    m_wdata_o,
  output logic        [STRB_W-1:0]    m_wstrb_o,
  output logic                        m_wlast_o,
  output logic                        m_wvalid_o,
  input  logic                        m_wready_i,
  input  logic        [M_ID_W-1:0]    m_bid_i,
  input  logic        [1:0]           m_bresp_i,
  input  logic                        m_bvalid_i,
  output logic                        m_bready_o,
  output logic        [M_ID_W-1:0]    m_arid_o,
  output logic        [HADDR_W-1:0]   m_araddr_o,
  output logic        [7:0]           m_arlen_o,
  output logic        [2:0]           m_arsize_o,
  output logic        [1:0]           m_arburst_o,
  output logic        [M_USER_W-1:0]  m_aruser_o,
  output logic                        m_arvalid_o,
  input  logic                        m_arready_i,
  input  logic        [M_ID_W-1:0]    m_rid_i,
  input  logic        [DATA_W-1:0]    m_rdata_i,
  input  logic        [1:0]           m_rresp_i,
  input  logic                        m_rlast_i,
  input  logic                        m_rvalid_i,
  output logic                        m_rready_o,

  // DMA fence and per-function activity
  input  logic        [NUM_FUNC-1:0]  func_fence_i,
  output logic        [NUM_FUNC-1:0]  dma_busy_o
);

endmodule
