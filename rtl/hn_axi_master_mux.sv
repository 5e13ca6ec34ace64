// ============================================================================
// hn_axi_master_mux.sv : host master read routing and write arbitration
// ============================================================================

`include "hn_assert.svh"

module hn_axi_master_mux
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // SQE fetch reads
    input  axi_a_t fetch_ar_i,
    input  logic   fetch_ar_valid_i,
    output logic   fetch_ar_ready_o,
    output axi_r_t fetch_r_o,
    output logic   fetch_r_valid_o,
    input  logic   fetch_r_ready_i,

    // PRP list reads
    input  axi_a_t prp_ar_i,
    input  logic   prp_ar_valid_i,
    output logic   prp_ar_ready_o,
    output axi_r_t prp_r_o,
    output logic   prp_r_valid_o,
    input  logic   prp_r_ready_i,

    // Data reads
    input  axi_a_t dm_ar_i,
    input  logic   dm_ar_valid_i,
    output logic   dm_ar_ready_o,
    output axi_r_t dm_r_o,
    output logic   dm_r_valid_o,
    input  logic   dm_r_ready_i,

    // Data writes
    input  axi_a_t dm_aw_i,
    input  logic   dm_aw_valid_i,
    output logic   dm_aw_ready_o,
    input  axi_w_t dm_w_i,
    input  logic   dm_w_valid_i,
    output logic   dm_w_ready_o,
    output axi_b_t dm_b_o,
    output logic   dm_b_valid_o,
    input  logic   dm_b_ready_i,

    // CQE writes
    input  axi_a_t cpl_aw_i,
    input  logic   cpl_aw_valid_i,
    output logic   cpl_aw_ready_o,
    input  axi_w_t cpl_w_i,
    input  logic   cpl_w_valid_i,
    output logic   cpl_w_ready_o,
    output axi_b_t cpl_b_o,
    output logic   cpl_b_valid_o,
    input  logic   cpl_b_ready_i,

    // Host master
    output logic [  M_ID_W-1:0] m_awid_o,
    output logic [ HADDR_W-1:0] m_awaddr_o,
    output logic [         7:0] m_awlen_o,
    output logic [         2:0] m_awsize_o,
    output logic [         1:0] m_awburst_o,
    output logic [M_USER_W-1:0] m_awuser_o,
    output logic                m_awvalid_o,
    input  logic                m_awready_i,
    output logic [  DATA_W-1:0] m_wdata_o,
    output logic [  STRB_W-1:0] m_wstrb_o,
    output logic                m_wlast_o,
    output logic                m_wvalid_o,
    input  logic                m_wready_i,
    input  logic [  M_ID_W-1:0] m_bid_i,
    input  logic [         1:0] m_bresp_i,
    input  logic                m_bvalid_i,
    output logic                m_bready_o,
    output logic [  M_ID_W-1:0] m_arid_o,
    output logic [ HADDR_W-1:0] m_araddr_o,
    output logic [         7:0] m_arlen_o,
    output logic [         2:0] m_arsize_o,
    output logic [         1:0] m_arburst_o,
    output logic [M_USER_W-1:0] m_aruser_o,
    output logic                m_arvalid_o,
    input  logic                m_arready_i,
    input  logic [  M_ID_W-1:0] m_rid_i,
    input  logic [  DATA_W-1:0] m_rdata_i,
    input  logic [         1:0] m_rresp_i,
    input  logic                m_rlast_i,
    input  logic                m_rvalid_i,
    output logic                m_rready_o,

    // DMA fence and per-function activity
    input  logic [NUM_FUNC-1:0] func_fence_i,
    output logic [NUM_FUNC-1:0] dma_busy_o
);

  localparam int unsigned FIDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;

  logic   r_done;
  logic   b_done;
  logic   lr_busy;
  func_t  lr_func;
  logic   lw_busy;
  func_t  lw_func;

  axi_a_t m_ar;
  axi_r_t m_r;
  axi_r_t r_beat;
  axi_a_t m_aw;
  axi_w_t m_w;
  axi_b_t m_b;
  axi_b_t b_resp;

  // ==========================================================================
  // Reads
  // ==========================================================================
  // Readers are packed in the order fetch, PRP, data

  assign m_r = '{id: m_rid_i, data: m_rdata_i, resp: m_rresp_i, last: m_rlast_i};

  hn_axi_master_mux_rd #(
      .NUM_FUNC(NUM_FUNC)
  ) u_rd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .src_ar_i      ({dm_ar_i, prp_ar_i, fetch_ar_i}),
      .src_ar_valid_i({dm_ar_valid_i, prp_ar_valid_i, fetch_ar_valid_i}),
      .src_ar_ready_o({dm_ar_ready_o, prp_ar_ready_o, fetch_ar_ready_o}),
      .src_r_o       (r_beat),
      .src_r_valid_o ({dm_r_valid_o, prp_r_valid_o, fetch_r_valid_o}),
      .src_r_ready_i ({dm_r_ready_i, prp_r_ready_i, fetch_r_ready_i}),
      .m_ar_o        (m_ar),
      .m_arvalid_o   (m_arvalid_o),
      .m_arready_i   (m_arready_i),
      .m_r_i         (m_r),
      .m_rvalid_i    (m_rvalid_i),
      .m_rready_o    (m_rready_o),
      .func_fence_i  (func_fence_i),
      .r_done_o      (r_done),
      .lr_busy_o     (lr_busy),
      .lr_func_o     (lr_func)
  );

  assign fetch_r_o   = r_beat;
  assign prp_r_o     = r_beat;
  assign dm_r_o      = r_beat;

  assign m_arid_o    = m_ar.id;
  assign m_araddr_o  = m_ar.addr;
  assign m_arlen_o   = m_ar.len;
  assign m_arsize_o  = AXI_SIZE_32B;
  assign m_arburst_o = AXI_BURST_INCR;
  assign m_aruser_o  = m_ar.user;

  // ==========================================================================
  // Writes
  // ==========================================================================
  // Writers are packed in the order data, CQE

  assign m_b         = '{id: m_bid_i, resp: m_bresp_i};

  hn_axi_master_mux_wr #(
      .NUM_FUNC(NUM_FUNC)
  ) u_wr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .src_aw_i      ({cpl_aw_i, dm_aw_i}),
      .src_aw_valid_i({cpl_aw_valid_i, dm_aw_valid_i}),
      .src_aw_ready_o({cpl_aw_ready_o, dm_aw_ready_o}),
      .src_w_i       ({cpl_w_i, dm_w_i}),
      .src_w_valid_i ({cpl_w_valid_i, dm_w_valid_i}),
      .src_w_ready_o ({cpl_w_ready_o, dm_w_ready_o}),
      .src_b_o       (b_resp),
      .src_b_valid_o ({cpl_b_valid_o, dm_b_valid_o}),
      .src_b_ready_i ({cpl_b_ready_i, dm_b_ready_i}),
      .m_aw_o        (m_aw),
      .m_awvalid_o   (m_awvalid_o),
      .m_awready_i   (m_awready_i),
      .m_w_o         (m_w),
      .m_wvalid_o    (m_wvalid_o),
      .m_wready_i    (m_wready_i),
      .m_b_i         (m_b),
      .m_bvalid_i    (m_bvalid_i),
      .m_bready_o    (m_bready_o),
      .func_fence_i  (func_fence_i),
      .b_done_o      (b_done),
      .lw_busy_o     (lw_busy),
      .lw_func_o     (lw_func)
  );

  assign dm_b_o      = b_resp;
  assign cpl_b_o     = b_resp;

  assign m_awid_o    = m_aw.id;
  assign m_awaddr_o  = m_aw.addr;
  assign m_awlen_o   = m_aw.len;
  assign m_awsize_o  = AXI_SIZE_32B;
  assign m_awburst_o = AXI_BURST_INCR;
  assign m_awuser_o  = m_aw.user;
  assign m_wdata_o   = m_w.data;
  assign m_wstrb_o   = m_w.strb;
  assign m_wlast_o   = m_w.last;

  // ==========================================================================
  // Outstanding transactions per function
  // ==========================================================================

  hn_axi_master_mux_outst #(
      .NUM_FUNC(NUM_FUNC)
  ) u_outst (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .m_arid_i   (m_arid_o),
      .m_aruser_i (m_aruser_o),
      .m_arvalid_i(m_arvalid_o),
      .m_arready_i(m_arready_i),
      .m_awid_i   (m_awid_o),
      .m_awuser_i (m_awuser_o),
      .m_awvalid_i(m_awvalid_o),
      .m_awready_i(m_awready_i),
      .m_rid_i    (m_rid_i),
      .m_rvalid_i (m_rvalid_i),
      .r_done_i   (r_done),
      .m_bid_i    (m_bid_i),
      .m_bvalid_i (m_bvalid_i),
      .b_done_i   (b_done),
      .lr_busy_i  (lr_busy),
      .lr_func_i  (lr_func),
      .lw_busy_i  (lw_busy),
      .lw_func_i  (lw_func),
      .dma_busy_o (dma_busy_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_lr_busy, lr_busy |-> dma_busy_o[lr_func[FIDX_W-1:0]])
  `HN_ASSERT(a_lw_busy, lw_busy |-> dma_busy_o[lw_func[FIDX_W-1:0]])
  /* verilator lint_on SYNCASYNCNET */

  // The host's ports are reset with the block, so no response may be taken
  // in reset or in the first cycle after it. These two are checked in reset.
  `HN_ASSERT(a_resp_ready_in_reset, !rst_ni |-> !m_rready_o && !m_bready_o, clk_i, 1'b1)
  `HN_ASSERT(a_resp_ready_after_reset, $rose(rst_ni) |-> !m_rready_o && !m_bready_o, clk_i, 1'b1)

endmodule
