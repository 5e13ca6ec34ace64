// ============================================================================
// hn_reg_decode.sv : host BAR slave and register decode
// ============================================================================

`include "hn_assert.svh"

module hn_reg_decode
  import hn_pkg::*;
#(
  parameter int unsigned NUM_FUNC = 64
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,

  // Host slave
  input  logic        [S_ID_W-1:0]         s_awid_i,
  input  logic        [S_ADDR_W-1:0]       s_awaddr_i,
  input  logic        [7:0]                s_awlen_i,
  input  logic        [2:0]                s_awsize_i,
  input  logic        [1:0]                s_awburst_i,
  input  logic        [S_USER_W-1:0]       s_awuser_i,
  input  logic                             s_awvalid_i,
  output logic                             s_awready_o,
  input  logic        [DATA_W-1:0]         s_wdata_i,
  input  logic        [STRB_W-1:0]         s_wstrb_i,
  input  logic                             s_wlast_i,
  input  logic                             s_wvalid_i,
  output logic                             s_wready_o,
  output logic        [S_ID_W-1:0]         s_bid_o,
  output logic        [1:0]                s_bresp_o,
  output logic                             s_bvalid_o,
  input  logic                             s_bready_i,
  input  logic        [S_ID_W-1:0]         s_arid_i,
  input  logic        [S_ADDR_W-1:0]       s_araddr_i,
  input  logic        [7:0]                s_arlen_i,
  input  logic        [2:0]                s_arsize_i,
  input  logic        [1:0]                s_arburst_i,
  input  logic        [S_USER_W-1:0]       s_aruser_i,
  input  logic                             s_arvalid_i,
  output logic                             s_arready_o,
  output logic        [S_ID_W-1:0]         s_rid_o,
  output logic        [DATA_W-1:0]         s_rdata_o,
  output logic        [1:0]                s_rresp_o,
  output logic                             s_rlast_o,
  output logic                             s_rvalid_o,
  input  logic                             s_rready_i,

  // Doorbells
  output db_req_t                          db_o,
  output logic                             db_valid_o,
  input  logic                             db_ready_i,
  output logic                             db_wake_o,

  // Controller configuration
  output cc_evt_t                          cc_evt_o,
  output logic                             cc_evt_valid_o,
  input  logic                             cc_evt_ready_i,
  input  logic        [NUM_FUNC-1:0]       csts_rdy_i,
  input  logic        [NUM_FUNC-1:0]       csts_cfs_i,
  input  logic        [NUM_FUNC-1:0][1:0]  csts_shst_i,
  input  func_t                            regs_reset_func_i,
  input  logic                             regs_reset_valid_i,
  output logic                             regs_reset_ready_o,

  // MSI-X BAR
  output msix_bar_req_t                    msix_req_o,
  output logic                             msix_req_valid_o,
  input  logic                             msix_req_ready_i,
  input  msix_bar_rsp_t                    msix_rsp_i,
  input  logic                             msix_rsp_valid_i
);

endmodule
