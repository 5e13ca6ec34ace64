// ============================================================================
// hn_tb_if.sv : testbench pin bundle for the front end
// ============================================================================

interface hn_tb_if
  import hn_pkg::*;
(
    input logic clk
);

  logic                          rst_n;

  // ==========================================================================
  // Host slave
  // ==========================================================================

  logic       [      S_ID_W-1:0] s_awid;
  logic       [    S_ADDR_W-1:0] s_awaddr;
  logic       [             7:0] s_awlen;
  logic       [             2:0] s_awsize;
  logic       [             1:0] s_awburst;
  logic       [    S_USER_W-1:0] s_awuser;
  logic                          s_awvalid;
  logic                          s_awready;
  logic       [      DATA_W-1:0] s_wdata;
  logic       [      STRB_W-1:0] s_wstrb;
  logic                          s_wlast;
  logic                          s_wvalid;
  logic                          s_wready;
  logic       [      S_ID_W-1:0] s_bid;
  logic       [             1:0] s_bresp;
  logic                          s_bvalid;
  logic                          s_bready;
  logic       [      S_ID_W-1:0] s_arid;
  logic       [    S_ADDR_W-1:0] s_araddr;
  logic       [             7:0] s_arlen;
  logic       [             2:0] s_arsize;
  logic       [             1:0] s_arburst;
  logic       [    S_USER_W-1:0] s_aruser;
  logic                          s_arvalid;
  logic                          s_arready;
  logic       [      S_ID_W-1:0] s_rid;
  logic       [      DATA_W-1:0] s_rdata;
  logic       [             1:0] s_rresp;
  logic                          s_rlast;
  logic                          s_rvalid;
  logic                          s_rready;

  // ==========================================================================
  // Host master
  // ==========================================================================

  logic       [      M_ID_W-1:0] m_awid;
  logic       [     HADDR_W-1:0] m_awaddr;
  logic       [             7:0] m_awlen;
  logic       [             2:0] m_awsize;
  logic       [             1:0] m_awburst;
  logic       [    M_USER_W-1:0] m_awuser;
  logic                          m_awvalid;
  logic                          m_awready;
  logic       [      DATA_W-1:0] m_wdata;
  logic       [      STRB_W-1:0] m_wstrb;
  logic                          m_wlast;
  logic                          m_wvalid;
  logic                          m_wready;
  logic       [      M_ID_W-1:0] m_bid;
  logic       [             1:0] m_bresp;
  logic                          m_bvalid;
  logic                          m_bready;
  logic       [      M_ID_W-1:0] m_arid;
  logic       [     HADDR_W-1:0] m_araddr;
  logic       [             7:0] m_arlen;
  logic       [             2:0] m_arsize;
  logic       [             1:0] m_arburst;
  logic       [    M_USER_W-1:0] m_aruser;
  logic                          m_arvalid;
  logic                          m_arready;
  logic       [      M_ID_W-1:0] m_rid;
  logic       [      DATA_W-1:0] m_rdata;
  logic       [             1:0] m_rresp;
  logic                          m_rlast;
  logic                          m_rvalid;
  logic                          m_rready;

  // ==========================================================================
  // MSI-X, configuration state and FLR
  // ==========================================================================

  logic                          msix_valid;
  logic                          msix_ready;
  func_t                         msix_func;
  logic       [            63:0] msix_addr;
  logic       [            31:0] msix_data;

  logic       [NUM_FUNC_MAX-1:0] cfg_msix_enable;
  logic       [NUM_FUNC_MAX-1:0] cfg_msix_fmask;
  logic       [NUM_FUNC_MAX-1:0] flr;
  logic       [NUM_FUNC_MAX-1:0] flr_done;

  // ==========================================================================
  // Back end
  // ==========================================================================

  be_cmd_t                       be_cmd;
  logic                          be_cmd_valid;
  logic                          be_cmd_ready;
  be_xfer_t                      be_xfer;
  logic                          be_xfer_valid;
  logic                          be_xfer_ready;
  logic       [NUM_FUNC_MAX-1:0] be_xfer_room;
  buf_rd_t                       be_buf_rd;
  logic                          be_buf_rd_valid;
  logic                          be_buf_rd_ready;
  logic       [      DATA_W-1:0] be_buf_rdata;
  logic                          be_buf_rdata_valid;
  buf_wr_t                       be_buf_wr;
  logic                          be_buf_wr_valid;
  logic                          be_buf_wr_ready;
  xfer_done_t                    be_done;
  logic                          be_done_valid;
  logic                          be_done_ready;
  be_cpl_t                       be_cpl;
  logic                          be_cpl_valid;
  logic                          be_cpl_ready;
  be_abort_t                     be_abort;
  logic                          be_abort_valid;
  logic                          be_abort_ready;
  be_abort_t                     be_abort_ack;
  logic                          be_abort_ack_valid;
  logic                          be_abort_ack_ready;

  // ==========================================================================
  // Firmware
  // ==========================================================================

  logic       [  APB_ADDR_W-1:0] paddr;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic       [  APB_DATA_W-1:0] pwdata;
  logic       [APB_DATA_W/8-1:0] pstrb;
  logic       [             2:0] pprot;
  logic                          pready;
  logic       [  APB_DATA_W-1:0] prdata;
  logic                          pslverr;
  logic                          fw_irq;

  // ==========================================================================
  // Clock enables, observed for the power targets
  // ==========================================================================

  localparam int unsigned NumBanks = NUM_CTX_BANKS;

  logic [NUM_GATED-1:0] unit_en;
  logic [ NumBanks-1:0] bank_en;

  // Function reset request to the MSI-X unit, held until its pending bits are clear
  logic                 msix_reset;

endinterface
