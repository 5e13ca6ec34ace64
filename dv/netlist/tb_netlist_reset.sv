// ============================================================================
// tb_netlist_reset.sv : control outputs known after a reset from X
// ============================================================================

module tb_netlist_reset;
  import hn_pkg::*;

  localparam int unsigned NumFunc     = 64;
  localparam int unsigned NumVq       = 514;
  localparam int unsigned NumTags     = 1024;
  localparam int unsigned ResetCycles = 8;

  // Rising edges of clk_i with rst_ni high after which each port's ready is
  // first high, on the large build, and the run past the last of them
  localparam int unsigned HostInit    = NumFunc;
  localparam int unsigned ApbInit     = NumVq;
  localparam int unsigned TagInit     = NumTags;
  localparam int unsigned CheckCycles = 1536;

  // The one access of the run is a read of FW_ID held from the release of
  // reset, which starts nothing in the block
  localparam logic [31:0] FwIdAddr    = 32'h0000_0000;
  localparam logic [31:0] FwIdValue   = 32'h484E_4645;

  // ==========================================================================
  // Clock, reset and inputs at idle
  // ==========================================================================

  logic clk_i = 1'b0;
  always #1 clk_i = ~clk_i;

  logic                    rst_ni = 1'b1;
  logic                    test_en_i = 1'b0;

  logic [      S_ID_W-1:0] s_axi_awid_i = '0;
  logic [    S_ADDR_W-1:0] s_axi_awaddr_i = '0;
  logic [             7:0] s_axi_awlen_i = '0;
  logic [             2:0] s_axi_awsize_i = 3'd2;
  logic [             1:0] s_axi_awburst_i = 2'd1;
  logic [    S_USER_W-1:0] s_axi_awuser_i = '0;
  logic                    s_axi_awvalid_i = 1'b0;
  logic [      DATA_W-1:0] s_axi_wdata_i = '0;
  logic [      STRB_W-1:0] s_axi_wstrb_i = '0;
  logic                    s_axi_wlast_i = 1'b0;
  logic                    s_axi_wvalid_i = 1'b0;
  logic                    s_axi_bready_i = 1'b1;
  logic [      S_ID_W-1:0] s_axi_arid_i = '0;
  logic [    S_ADDR_W-1:0] s_axi_araddr_i = '0;
  logic [             7:0] s_axi_arlen_i = '0;
  logic [             2:0] s_axi_arsize_i = 3'd2;
  logic [             1:0] s_axi_arburst_i = 2'd1;
  logic [    S_USER_W-1:0] s_axi_aruser_i = '0;
  logic                    s_axi_arvalid_i = 1'b0;
  logic                    s_axi_rready_i = 1'b1;

  logic                    m_axi_awready_i = 1'b1;
  logic                    m_axi_wready_i = 1'b1;
  logic [      M_ID_W-1:0] m_axi_bid_i = '0;
  logic [             1:0] m_axi_bresp_i = '0;
  logic                    m_axi_bvalid_i = 1'b0;
  logic                    m_axi_arready_i = 1'b1;
  logic [      M_ID_W-1:0] m_axi_rid_i = '0;
  logic [      DATA_W-1:0] m_axi_rdata_i = '0;
  logic [             1:0] m_axi_rresp_i = '0;
  logic                    m_axi_rlast_i = 1'b0;
  logic                    m_axi_rvalid_i = 1'b0;

  logic                    msix_ready_i = 1'b1;
  logic [     NumFunc-1:0] cfg_msix_enable_i = '0;
  logic [     NumFunc-1:0] cfg_msix_fmask_i = '0;
  logic [     NumFunc-1:0] flr_i = '0;

  logic                    be_cmd_ready_i = 1'b1;
  be_xfer_t                be_xfer_i = '0;
  logic                    be_xfer_valid_i = 1'b0;
  logic                    be_buf_rd_ready_i = 1'b1;
  logic [      DATA_W-1:0] be_buf_rdata_i = '0;
  logic                    be_buf_rdata_valid_i = 1'b0;
  logic                    be_buf_wr_ready_i = 1'b1;
  logic                    be_done_ready_i = 1'b1;
  be_cpl_t                 be_cpl_i = '0;
  logic                    be_cpl_valid_i = 1'b0;
  logic                    be_abort_ready_i = 1'b1;
  be_abort_t               be_abort_ack_i = '0;
  logic                    be_abort_ack_valid_i = 1'b0;

  logic [  APB_ADDR_W-1:0] apb_paddr_i = '0;
  logic                    apb_psel_i = 1'b0;
  logic                    apb_penable_i = 1'b0;
  logic                    apb_pwrite_i = 1'b0;
  logic [  APB_DATA_W-1:0] apb_pwdata_i = '0;
  logic [APB_DATA_W/8-1:0] apb_pstrb_i = '0;
  logic [             2:0] apb_pprot_i = '0;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  logic                    s_axi_awready_o;
  logic                    s_axi_wready_o;
  logic [      S_ID_W-1:0] s_axi_bid_o;
  logic [             1:0] s_axi_bresp_o;
  logic                    s_axi_bvalid_o;
  logic                    s_axi_arready_o;
  logic [      S_ID_W-1:0] s_axi_rid_o;
  logic [      DATA_W-1:0] s_axi_rdata_o;
  logic [             1:0] s_axi_rresp_o;
  logic                    s_axi_rlast_o;
  logic                    s_axi_rvalid_o;

  logic [      M_ID_W-1:0] m_axi_awid_o;
  logic [     HADDR_W-1:0] m_axi_awaddr_o;
  logic [             7:0] m_axi_awlen_o;
  logic [             2:0] m_axi_awsize_o;
  logic [             1:0] m_axi_awburst_o;
  logic [    M_USER_W-1:0] m_axi_awuser_o;
  logic                    m_axi_awvalid_o;
  logic [      DATA_W-1:0] m_axi_wdata_o;
  logic [      STRB_W-1:0] m_axi_wstrb_o;
  logic                    m_axi_wlast_o;
  logic                    m_axi_wvalid_o;
  logic                    m_axi_bready_o;
  logic [      M_ID_W-1:0] m_axi_arid_o;
  logic [     HADDR_W-1:0] m_axi_araddr_o;
  logic [             7:0] m_axi_arlen_o;
  logic [             2:0] m_axi_arsize_o;
  logic [             1:0] m_axi_arburst_o;
  logic [    M_USER_W-1:0] m_axi_aruser_o;
  logic                    m_axi_arvalid_o;
  logic                    m_axi_rready_o;

  logic                    msix_valid_o;
  func_t                   msix_func_o;
  logic [            63:0] msix_addr_o;
  logic [            31:0] msix_data_o;
  logic [     NumFunc-1:0] flr_done_o;

  be_cmd_t                 be_cmd_o;
  logic                    be_cmd_valid_o;
  logic                    be_xfer_ready_o;
  logic [     NumFunc-1:0] be_xfer_room_o;
  buf_rd_t                 be_buf_rd_o;
  logic                    be_buf_rd_valid_o;
  buf_wr_t                 be_buf_wr_o;
  logic                    be_buf_wr_valid_o;
  xfer_done_t              be_done_o;
  logic                    be_done_valid_o;
  logic                    be_cpl_ready_o;
  be_abort_t               be_abort_o;
  logic                    be_abort_valid_o;
  logic                    be_abort_ack_ready_o;

  logic                    apb_pready_o;
  logic [  APB_DATA_W-1:0] apb_prdata_o;
  logic                    apb_pslverr_o;
  logic                    fw_irq_o;

  // ==========================================================================
  // Design, RTL or netlist of the large build
  // ==========================================================================

  hn_nvme_fe dut (.*);

  // Clock enables, which are not ports of the top, as each clock gate's latch
  // holds them. The flat netlist keeps these nets under their RTL paths.
  logic [NUM_GATED-1:0]     unit_en;
  logic [NUM_CTX_BANKS-1:0] bank_en;

`ifdef HN_NETLIST
  assign unit_en = {
    dut.\g_unit_gate[5].u_gate.en_latched ,
    dut.\g_unit_gate[4].u_gate.en_latched ,
    dut.\g_unit_gate[3].u_gate.en_latched ,
    dut.\g_unit_gate[2].u_gate.en_latched ,
    dut.\g_unit_gate[1].u_gate.en_latched ,
    dut.\g_unit_gate[0].u_gate.en_latched
  };
  assign bank_en = {
    dut.\u_queue_ctx.u_bank.g_bank[3].u_gate.en_latched ,
    dut.\u_queue_ctx.u_bank.g_bank[2].u_gate.en_latched ,
    dut.\u_queue_ctx.u_bank.g_bank[1].u_gate.en_latched ,
    dut.\u_queue_ctx.u_bank.g_bank[0].u_gate.en_latched
  };
`else
  for (genvar u = 0; u < NUM_GATED; u++) begin : g_unit_en
    assign unit_en[u] = dut.g_unit_gate[u].u_gate.en_latched;
  end
  for (genvar b = 0; b < NUM_CTX_BANKS; b++) begin : g_bank_en
    assign bank_en[b] = dut.u_queue_ctx.u_bank.g_bank[b].u_gate.en_latched;
  end
`endif

  // ==========================================================================
  // Checks
  // ==========================================================================

  int unsigned cycle;
  int unsigned errors;
  bit          in_reset;
  bit          apb_ready_seen;
  bit          apb_done;

`define HN_CHECK_KNOWN(sig) \
  if ($isunknown(sig)) begin \
    errors++; \
    $error("[%0d] %s is unknown (%b)", cycle, `"sig`", sig); \
  end

`define HN_CHECK_LOW(sig, phase) \
  if ((sig) !== 1'b0) begin \
    errors++; \
    $error("[%0d] %s is %b %s, where it must be low", cycle, `"sig`", sig, phase); \
  end

  // Valid outputs, low in reset and for the whole run, since the run takes
  // no access that starts work and strobes no flr_i
  function automatic void check_valids(string phase);
    `HN_CHECK_LOW(s_axi_bvalid_o, phase)
    `HN_CHECK_LOW(s_axi_rvalid_o, phase)
    `HN_CHECK_LOW(m_axi_awvalid_o, phase)
    `HN_CHECK_LOW(m_axi_wvalid_o, phase)
    `HN_CHECK_LOW(m_axi_arvalid_o, phase)
    `HN_CHECK_LOW(msix_valid_o, phase)
    `HN_CHECK_LOW(be_cmd_valid_o, phase)
    `HN_CHECK_LOW(be_buf_rd_valid_o, phase)
    `HN_CHECK_LOW(be_buf_wr_valid_o, phase)
    `HN_CHECK_LOW(be_done_valid_o, phase)
    `HN_CHECK_LOW(be_abort_valid_o, phase)
  endfunction

  function automatic void check_readies_in_reset();
    `HN_CHECK_LOW(s_axi_awready_o, "in reset")
    `HN_CHECK_LOW(s_axi_wready_o, "in reset")
    `HN_CHECK_LOW(s_axi_arready_o, "in reset")
    `HN_CHECK_LOW(be_xfer_ready_o, "in reset")
    `HN_CHECK_LOW(be_xfer_room_o, "in reset")
    `HN_CHECK_LOW(be_cpl_ready_o, "in reset")
    `HN_CHECK_LOW(be_abort_ack_ready_o, "in reset")
    `HN_CHECK_LOW(apb_pready_o, "in reset")
  endfunction

  function automatic void check_control();
    `HN_CHECK_KNOWN(s_axi_awready_o)
    `HN_CHECK_KNOWN(s_axi_wready_o)
    `HN_CHECK_KNOWN(s_axi_bvalid_o)
    `HN_CHECK_KNOWN(s_axi_arready_o)
    `HN_CHECK_KNOWN(s_axi_rvalid_o)
    `HN_CHECK_KNOWN(m_axi_awvalid_o)
    `HN_CHECK_KNOWN(m_axi_wvalid_o)
    `HN_CHECK_KNOWN(m_axi_bready_o)
    `HN_CHECK_KNOWN(m_axi_arvalid_o)
    `HN_CHECK_KNOWN(m_axi_rready_o)
    `HN_CHECK_KNOWN(msix_valid_o)
    `HN_CHECK_KNOWN(flr_done_o)
    `HN_CHECK_KNOWN(be_cmd_valid_o)
    `HN_CHECK_KNOWN(be_xfer_ready_o)
    `HN_CHECK_KNOWN(be_xfer_room_o)
    `HN_CHECK_KNOWN(be_buf_rd_valid_o)
    `HN_CHECK_KNOWN(be_buf_wr_valid_o)
    `HN_CHECK_KNOWN(be_done_valid_o)
    `HN_CHECK_KNOWN(be_cpl_ready_o)
    `HN_CHECK_KNOWN(be_abort_valid_o)
    `HN_CHECK_KNOWN(be_abort_ack_ready_o)
    `HN_CHECK_KNOWN(apb_pready_o)
    `HN_CHECK_KNOWN(apb_pslverr_o)
    `HN_CHECK_KNOWN(fw_irq_o)
    `HN_CHECK_KNOWN(unit_en)
    `HN_CHECK_KNOWN(bank_en)
  endfunction

  // A ready is low before its port's figure and high at it. PREADY is judged
  // only while the read of FW_ID waits, and the write channel's ready only
  // before its figure, because it waits for an address.
  int unsigned first_rise [string];

  function automatic void check_ready(string name, logic ready, int unsigned init,
                                      bit must_rise);
    if (ready === 1'b1 && !first_rise.exists(name)) begin
      first_rise[name] = cycle;
      $display("[%0d] %s rises, %0d cycles after reset", cycle, name, cycle);
    end
    if (cycle < init && ready !== 1'b0) begin
      errors++;
      $error("[%0d] %s is %b before its initialization ends at cycle %0d", cycle, name, ready,
             init);
    end
    if (cycle == init && must_rise && ready !== 1'b1) begin
      errors++;
      $error("[%0d] %s is %b where its initialization ends", cycle, name, ready);
    end
  endfunction

  function automatic void check_readies();
    check_ready("s_axi_awready_o", s_axi_awready_o, HostInit, 1'b1);
    check_ready("s_axi_arready_o", s_axi_arready_o, HostInit, 1'b1);
    check_ready("s_axi_wready_o", s_axi_wready_o, HostInit, 1'b0);
    check_ready("be_xfer_ready_o", be_xfer_ready_o, TagInit, 1'b1);
    check_ready("be_cpl_ready_o", be_cpl_ready_o, TagInit, 1'b1);
    check_ready("be_abort_ack_ready_o", be_abort_ack_ready_o, TagInit, 1'b1);
    check_ready("apb_pready_o", apb_pready_o, ApbInit, !apb_done);
    if (cycle < TagInit) begin
      `HN_CHECK_LOW(be_xfer_room_o, "while the transfer port initializes")
    end
    if (apb_pready_o === 1'b1 && apb_psel_i && apb_penable_i && apb_prdata_o !== FwIdValue) begin
      errors++;
      $error("[%0d] FW_ID read gave %h, expected %h", cycle, apb_prdata_o, FwIdValue);
    end
  endfunction

`undef HN_CHECK_KNOWN
`undef HN_CHECK_LOW

  // Outputs are sampled at the falling edge, half a cycle after the inputs
  always @(negedge clk_i) begin
    if (in_reset && cycle > 0) begin
      check_readies_in_reset();
      check_valids("in reset");
    end else if (!in_reset) begin
      check_control();
      check_readies();
      check_valids("after reset");
      if (apb_psel_i && apb_penable_i && apb_pready_o === 1'b1) apb_ready_seen = 1'b1;
    end
  end

  // ==========================================================================
  // Reset from X and release
  // ==========================================================================

  initial begin
    in_reset     = 1'b1;
    rst_ni       = 1'b0;
    repeat (ResetCycles) begin
      @(posedge clk_i);
      cycle++;
    end
    rst_ni        <= 1'b1;
    apb_paddr_i   <= FwIdAddr[APB_ADDR_W-1:0];
    apb_pwrite_i  <= 1'b0;
    apb_psel_i    <= 1'b1;
    in_reset      = 1'b0;
    cycle         = 0;
    @(posedge clk_i);
    cycle++;
    apb_penable_i <= 1'b1;
    while (cycle < CheckCycles) begin
      @(posedge clk_i);
      cycle++;
      if (apb_ready_seen && !apb_done) begin
        apb_psel_i    <= 1'b0;
        apb_penable_i <= 1'b0;
        apb_done      = 1'b1;
      end
    end

    if (!apb_done) begin
      errors++;
      $error("the read of FW_ID never ended");
    end
    if (errors != 0) begin
      $fatal(1, "reset check failed with %0d errors", errors);
    end
    $display("reset check passed: readies at %0d (host slave), %0d (APB) and %0d (back end) cycles, control outputs known for %0d cycles after reset",
             HostInit, ApbInit, TagInit, CheckCycles);
    $finish;
  end

endmodule
