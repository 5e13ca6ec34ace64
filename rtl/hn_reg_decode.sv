// ============================================================================
// hn_reg_decode.sv : host BAR slave and register decode
// ============================================================================

`include "hn_assert.svh"

module hn_reg_decode
  import hn_pkg::*;
  import hn_regs_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64,
    parameter int unsigned DSTRD    = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Host slave
    input  logic [  S_ID_W-1:0] s_awid_i,
    input  logic [S_ADDR_W-1:0] s_awaddr_i,
    input  logic [         7:0] s_awlen_i,
    input  logic [         2:0] s_awsize_i,
    input  logic [         1:0] s_awburst_i,
    input  logic [S_USER_W-1:0] s_awuser_i,
    input  logic                s_awvalid_i,
    output logic                s_awready_o,
    input  logic [  DATA_W-1:0] s_wdata_i,
    input  logic [  STRB_W-1:0] s_wstrb_i,
    input  logic                s_wlast_i,
    input  logic                s_wvalid_i,
    output logic                s_wready_o,
    output logic [  S_ID_W-1:0] s_bid_o,
    output logic [         1:0] s_bresp_o,
    output logic                s_bvalid_o,
    input  logic                s_bready_i,
    input  logic [  S_ID_W-1:0] s_arid_i,
    input  logic [S_ADDR_W-1:0] s_araddr_i,
    input  logic [         7:0] s_arlen_i,
    input  logic [         2:0] s_arsize_i,
    input  logic [         1:0] s_arburst_i,
    input  logic [S_USER_W-1:0] s_aruser_i,
    input  logic                s_arvalid_i,
    output logic                s_arready_o,
    output logic [  S_ID_W-1:0] s_rid_o,
    output logic [  DATA_W-1:0] s_rdata_o,
    output logic [         1:0] s_rresp_o,
    output logic                s_rlast_o,
    output logic                s_rvalid_o,
    input  logic                s_rready_i,

    // Doorbells
    output db_req_t db_o,
    output logic    db_valid_o,
    input  logic    db_ready_i,
    output logic    db_wake_o,

    // Controller configuration
    output cc_evt_t                     cc_evt_o,
    output logic                        cc_evt_valid_o,
    input  logic                        cc_evt_ready_i,
    input  func_t                       cc_replay_func_i,
    input  logic                        cc_replay_valid_i,
    output logic                        cc_replay_ready_o,
    input  logic    [NUM_FUNC-1:0]      csts_rdy_i,
    input  logic    [NUM_FUNC-1:0]      csts_cfs_i,
    input  logic    [NUM_FUNC-1:0][1:0] csts_shst_i,
    input  func_t                       regs_reset_func_i,
    input  logic                        regs_reset_valid_i,
    output logic                        regs_reset_ready_o,

    // MSI-X BAR
    output msix_bar_req_t msix_req_o,
    output logic          msix_req_valid_o,
    input  logic          msix_req_ready_i,
    input  msix_bar_rsp_t msix_rsp_i,
    input  logic          msix_rsp_valid_i
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned FUNC_AW = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned ROW_W = $bits(regs_row_t);

  localparam logic [63:0] CAP_BUILD = cap_value(DSTRD);

  // Strides above 32 bytes would push the doorbells of the largest queue
  // counts past the end of the BAR
  if (DSTRD > 3) begin : g_dstrd_range
    $error("hn_reg_decode: DSTRD must be 0 to 3");
  end

  // ==========================================================================
  // Initialization sweep
  // ==========================================================================

  logic               init_done_q;
  logic [FUNC_AW-1:0] init_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (!init_done_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (32'(init_row_q) == NUM_FUNC - 1) begin
        init_done_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Signals between the parts
  // ==========================================================================

  // Function register RAM
  logic                        ram_req;
  logic                        ram_we;
  logic          [FUNC_AW-1:0] ram_addr;
  regs_row_t                   ram_wdata;
  regs_row_t                   ram_rdata;

  // Write path
  logic                        wr_path_empty;
  logic                        wr_ram_want;
  logic                        wr_ram_we;
  func_t                       wr_ram_func;
  regs_row_t                   wr_ram_wdata;
  logic                        wr_ram_gnt;
  logic                        wr_rmw_busy;

  // Read engine
  logic                        rd_idle;
  logic                        rd_wait;
  logic                        rd_ram_want;
  logic                        rd_ram_gnt;
  func_t                       rd_func;

  // FLR row reset
  logic                        fr_ram_want;
  logic                        fr_ram_gnt;

  // MSI-X BAR requests
  logic                        mx_wr_want;
  msix_bar_req_t               mx_wr_req;
  logic                        mx_wr_gnt;
  logic                        mx_wr_done;
  logic                        mx_rd_want;
  msix_bar_req_t               mx_rd_req;
  logic                        mx_rd_gnt;
  logic                        mx_rd_done;

  // ==========================================================================
  // Write path
  // ==========================================================================

  // A waiting read stops new writes so that it can pass the write path
  assign rd_wait = s_arvalid_i && rd_idle;

  hn_reg_decode_write #(
      .NUM_FUNC(NUM_FUNC),
      .DSTRD   (DSTRD)
  ) u_write (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_i      (init_done_q),
      .rd_wait_i        (rd_wait),
      .empty_o          (wr_path_empty),
      .s_awid_i         (s_awid_i),
      .s_awaddr_i       (s_awaddr_i),
      .s_awlen_i        (s_awlen_i),
      .s_awsize_i       (s_awsize_i),
      .s_awuser_i       (s_awuser_i),
      .s_awvalid_i      (s_awvalid_i),
      .s_awready_o      (s_awready_o),
      .s_wdata_i        (s_wdata_i),
      .s_wstrb_i        (s_wstrb_i),
      .s_wlast_i        (s_wlast_i),
      .s_wvalid_i       (s_wvalid_i),
      .s_wready_o       (s_wready_o),
      .s_bid_o          (s_bid_o),
      .s_bresp_o        (s_bresp_o),
      .s_bvalid_o       (s_bvalid_o),
      .s_bready_i       (s_bready_i),
      .db_o             (db_o),
      .db_valid_o       (db_valid_o),
      .db_ready_i       (db_ready_i),
      .db_wake_o        (db_wake_o),
      .cc_evt_o         (cc_evt_o),
      .cc_evt_valid_o   (cc_evt_valid_o),
      .cc_evt_ready_i   (cc_evt_ready_i),
      .cc_replay_func_i (cc_replay_func_i),
      .cc_replay_valid_i(cc_replay_valid_i),
      .cc_replay_ready_o(cc_replay_ready_o),
      .ram_want_o       (wr_ram_want),
      .ram_we_o         (wr_ram_we),
      .ram_func_o       (wr_ram_func),
      .ram_wdata_o      (wr_ram_wdata),
      .ram_gnt_i        (wr_ram_gnt),
      .ram_rdata_i      (ram_rdata),
      .rmw_busy_o       (wr_rmw_busy),
      .mx_want_o        (mx_wr_want),
      .mx_req_o         (mx_wr_req),
      .mx_gnt_i         (mx_wr_gnt),
      .mx_done_i        (mx_wr_done)
  );

  // ==========================================================================
  // Function register RAM port
  // ==========================================================================

  // Sweep first, then the FLR row, then the write and read engines
  always_comb begin
    ram_req    = 1'b0;
    ram_we     = 1'b0;
    ram_addr   = '0;
    ram_wdata  = '0;
    wr_ram_gnt = 1'b0;
    rd_ram_gnt = 1'b0;
    fr_ram_gnt = 1'b0;
    if (!init_done_q) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = init_row_q;
    end else if (fr_ram_want) begin
      ram_req    = 1'b1;
      ram_we     = 1'b1;
      ram_addr   = FUNC_AW'(regs_reset_func_i);
      fr_ram_gnt = 1'b1;
    end else if (wr_ram_want) begin
      ram_req    = 1'b1;
      ram_we     = wr_ram_we;
      ram_addr   = FUNC_AW'(wr_ram_func);
      ram_wdata  = wr_ram_wdata;
      wr_ram_gnt = 1'b1;
    end else if (rd_ram_want) begin
      ram_req    = 1'b1;
      ram_addr   = FUNC_AW'(rd_func);
      rd_ram_gnt = 1'b1;
    end
  end

  hn_ram_sp #(
      .DEPTH(NUM_FUNC),
      .WIDTH(ROW_W)
  ) u_regs_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign regs_reset_ready_o = fr_ram_gnt;

  // ==========================================================================
  // MSI-X BAR port and FLR sweep
  // ==========================================================================

  hn_reg_decode_msix u_msix (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_i       (init_done_q),
      .regs_reset_func_i (regs_reset_func_i),
      .regs_reset_valid_i(regs_reset_valid_i),
      .rmw_busy_i        (wr_rmw_busy),
      .row_want_o        (fr_ram_want),
      .row_gnt_i         (fr_ram_gnt),
      .wr_want_i         (mx_wr_want),
      .wr_req_i          (mx_wr_req),
      .wr_gnt_o          (mx_wr_gnt),
      .wr_done_o         (mx_wr_done),
      .rd_want_i         (mx_rd_want),
      .rd_req_i          (mx_rd_req),
      .rd_gnt_o          (mx_rd_gnt),
      .rd_done_o         (mx_rd_done),
      .msix_req_o        (msix_req_o),
      .msix_req_valid_o  (msix_req_valid_o),
      .msix_req_ready_i  (msix_req_ready_i),
      .msix_rsp_valid_i  (msix_rsp_valid_i)
  );

  // ==========================================================================
  // Read engine
  // ==========================================================================

  logic [ 2:0] rd_qword;
  logic [63:0] rd_reg_data;
  logic [ 3:0] rd_csts;

  assign rd_csts = {
    csts_shst_i[FUNC_AW'(rd_func)], csts_cfs_i[FUNC_AW'(rd_func)], csts_rdy_i[FUNC_AW'(rd_func)]
  };

  // Register qwords, read data the cycle after the RAM grant
  always_comb begin
    unique case (rd_qword)
      3'd0:    rd_reg_data = CAP_BUILD;
      3'd1:    rd_reg_data = {32'b0, VS_VALUE};
      3'd2:    rd_reg_data = {8'b0, ram_rdata.cc, 32'b0};
      3'd3:    rd_reg_data = {28'b0, rd_csts, 32'b0};
      3'd4:    rd_reg_data = {4'b0, ram_rdata.acqs, 4'b0, ram_rdata.asqs, 32'b0};
      3'd5:    rd_reg_data = {ram_rdata.asq, 12'b0};
      3'd6:    rd_reg_data = {ram_rdata.acq, 12'b0};
      default: rd_reg_data = '0;
    endcase
  end

  hn_reg_decode_read #(
      .NUM_FUNC(NUM_FUNC)
  ) u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done_q),
      .wr_path_empty_i(wr_path_empty),
      .idle_o         (rd_idle),
      .s_arid_i       (s_arid_i),
      .s_araddr_i     (s_araddr_i),
      .s_arlen_i      (s_arlen_i),
      .s_arsize_i     (s_arsize_i),
      .s_aruser_i     (s_aruser_i),
      .s_arvalid_i    (s_arvalid_i),
      .s_arready_o    (s_arready_o),
      .s_rid_o        (s_rid_o),
      .s_rdata_o      (s_rdata_o),
      .s_rresp_o      (s_rresp_o),
      .s_rlast_o      (s_rlast_o),
      .s_rvalid_o     (s_rvalid_o),
      .s_rready_i     (s_rready_i),
      .ram_want_o     (rd_ram_want),
      .ram_gnt_i      (rd_ram_gnt),
      .func_o         (rd_func),
      .reg_qword_o    (rd_qword),
      .reg_data_i     (rd_reg_data),
      .mx_want_o      (mx_rd_want),
      .mx_req_o       (mx_rd_req),
      .mx_gnt_i       (mx_rd_gnt),
      .mx_done_i      (mx_rd_done),
      .mx_rsp_i       (msix_rsp_i)
  );

  // ==========================================================================
  // Unused inputs
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  // Bursts of every type advance as INCR, so the burst types go unread
  logic unused_inputs;
  assign unused_inputs = ^{s_awburst_i, s_arburst_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_ram_one_user, $onehot0({fr_ram_gnt, wr_ram_gnt, rd_ram_gnt}))
  `HN_ASSERT(a_no_access_in_init,
             !init_done_q |-> !(s_awready_o || s_wready_o || s_arready_o || regs_reset_ready_o))
  `HN_ASSERT(a_regs_reset_func, regs_reset_valid_i |-> (32'(regs_reset_func_i) < NUM_FUNC))
  `HN_ASSERT(a_rd_func_range, rd_ram_want |-> (32'(rd_func) < NUM_FUNC))
  `HN_ASSERT(a_wr_func_range, wr_ram_want |-> (32'(wr_ram_func) < NUM_FUNC))
  /* verilator lint_on SYNCASYNCNET */

endmodule
