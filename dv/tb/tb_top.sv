// ============================================================================
// tb_top.sv : top-level testbench of the front end
// ============================================================================

module tb_top;
  import hn_pkg::*;
  import hn_tb_pkg::*;

  // ==========================================================================
  // Build under test
  // ==========================================================================

`ifdef HN_TB_SMALL
  localparam int unsigned TbNumVf = 15;
  localparam int unsigned TbVqFlex = 128;
  localparam int unsigned TbViFlex = 128;
  localparam int unsigned TbNumTags = 256;
`else
  localparam int unsigned TbNumVf = 63;
  localparam int unsigned TbVqFlex = 512;
  localparam int unsigned TbViFlex = 512;
  localparam int unsigned TbNumTags = 1024;
`endif
  localparam int unsigned TbNumFunc = TbNumVf + 1;

  // Doorbell stride (CAP.DSTRD), left at the design's default unless the file list sets it
`ifdef HN_TB_DSTRD
  localparam int unsigned TbDstrd = `HN_TB_DSTRD;
`else
  localparam int unsigned TbDstrd = 0;
`endif

  // ==========================================================================
  // Clock and pins
  // ==========================================================================

  logic clk = 1'b0;
  always #1 clk = ~clk;

  hn_tb_if tb_if (.clk(clk));

  logic [TbNumFunc-1:0] flr_done;
  assign tb_if.flr_done = NUM_FUNC_MAX'(flr_done);

  logic [TbNumFunc-1:0] be_xfer_room;
  assign tb_if.be_xfer_room = NUM_FUNC_MAX'(be_xfer_room);

  // Power targets are counted from the enables of the power manager. A
  // netlist keeps no net by that name, so the power tests cannot run on one.
`ifndef HN_NETLIST
  assign tb_if.unit_en  = dut.unit_en;
  assign tb_if.bank_en  = dut.bank_en;
  assign tb_if.msix_reset = dut.msix_reset_valid;
`else
  assign tb_if.msix_reset = 1'b0;
`endif

  // ==========================================================================
  // Device under test
  // ==========================================================================

`ifdef HN_NETLIST
  // The netlist is the large build and has no parameters
  hn_nvme_fe dut (
`else
  hn_nvme_fe #(
      .NUM_VF  (TbNumVf),
      .VQ_FLEX (TbVqFlex),
      .VI_FLEX (TbViFlex),
      .NUM_TAGS(TbNumTags)
`ifdef HN_TB_DSTRD
      ,
      .DSTRD   (TbDstrd)
`endif
  ) dut (
`endif
      .clk_i               (clk),
      .rst_ni              (tb_if.rst_n),
      .test_en_i           (1'b0),
      .s_axi_awid_i        (tb_if.s_awid),
      .s_axi_awaddr_i      (tb_if.s_awaddr),
      .s_axi_awlen_i       (tb_if.s_awlen),
      .s_axi_awsize_i      (tb_if.s_awsize),
      .s_axi_awburst_i     (tb_if.s_awburst),
      .s_axi_awuser_i      (tb_if.s_awuser),
      .s_axi_awvalid_i     (tb_if.s_awvalid),
      .s_axi_awready_o     (tb_if.s_awready),
      .s_axi_wdata_i       (tb_if.s_wdata),
      .s_axi_wstrb_i       (tb_if.s_wstrb),
      .s_axi_wlast_i       (tb_if.s_wlast),
      .s_axi_wvalid_i      (tb_if.s_wvalid),
      .s_axi_wready_o      (tb_if.s_wready),
      .s_axi_bid_o         (tb_if.s_bid),
      .s_axi_bresp_o       (tb_if.s_bresp),
      .s_axi_bvalid_o      (tb_if.s_bvalid),
      .s_axi_bready_i      (tb_if.s_bready),
      .s_axi_arid_i        (tb_if.s_arid),
      .s_axi_araddr_i      (tb_if.s_araddr),
      .s_axi_arlen_i       (tb_if.s_arlen),
      .s_axi_arsize_i      (tb_if.s_arsize),
      .s_axi_arburst_i     (tb_if.s_arburst),
      .s_axi_aruser_i      (tb_if.s_aruser),
      .s_axi_arvalid_i     (tb_if.s_arvalid),
      .s_axi_arready_o     (tb_if.s_arready),
      .s_axi_rid_o         (tb_if.s_rid),
      .s_axi_rdata_o       (tb_if.s_rdata),
      .s_axi_rresp_o       (tb_if.s_rresp),
      .s_axi_rlast_o       (tb_if.s_rlast),
      .s_axi_rvalid_o      (tb_if.s_rvalid),
      .s_axi_rready_i      (tb_if.s_rready),
      .m_axi_awid_o        (tb_if.m_awid),
      .m_axi_awaddr_o      (tb_if.m_awaddr),
      .m_axi_awlen_o       (tb_if.m_awlen),
      .m_axi_awsize_o      (tb_if.m_awsize),
      .m_axi_awburst_o     (tb_if.m_awburst),
      .m_axi_awuser_o      (tb_if.m_awuser),
      .m_axi_awvalid_o     (tb_if.m_awvalid),
      .m_axi_awready_i     (tb_if.m_awready),
      .m_axi_wdata_o       (tb_if.m_wdata),
      .m_axi_wstrb_o       (tb_if.m_wstrb),
      .m_axi_wlast_o       (tb_if.m_wlast),
      .m_axi_wvalid_o      (tb_if.m_wvalid),
      .m_axi_wready_i      (tb_if.m_wready),
      .m_axi_bid_i         (tb_if.m_bid),
      .m_axi_bresp_i       (tb_if.m_bresp),
      .m_axi_bvalid_i      (tb_if.m_bvalid),
      .m_axi_bready_o      (tb_if.m_bready),
      .m_axi_arid_o        (tb_if.m_arid),
      .m_axi_araddr_o      (tb_if.m_araddr),
      .m_axi_arlen_o       (tb_if.m_arlen),
      .m_axi_arsize_o      (tb_if.m_arsize),
      .m_axi_arburst_o     (tb_if.m_arburst),
      .m_axi_aruser_o      (tb_if.m_aruser),
      .m_axi_arvalid_o     (tb_if.m_arvalid),
      .m_axi_arready_i     (tb_if.m_arready),
      .m_axi_rid_i         (tb_if.m_rid),
      .m_axi_rdata_i       (tb_if.m_rdata),
      .m_axi_rresp_i       (tb_if.m_rresp),
      .m_axi_rlast_i       (tb_if.m_rlast),
      .m_axi_rvalid_i      (tb_if.m_rvalid),
      .m_axi_rready_o      (tb_if.m_rready),
      .msix_valid_o        (tb_if.msix_valid),
      .msix_ready_i        (tb_if.msix_ready),
      .msix_func_o         (tb_if.msix_func),
      .msix_addr_o         (tb_if.msix_addr),
      .msix_data_o         (tb_if.msix_data),
      .cfg_msix_enable_i   (tb_if.cfg_msix_enable[TbNumFunc-1:0]),
      .cfg_msix_fmask_i    (tb_if.cfg_msix_fmask[TbNumFunc-1:0]),
      .flr_i               (tb_if.flr[TbNumFunc-1:0]),
      .flr_done_o          (flr_done),
      .be_cmd_o            (tb_if.be_cmd),
      .be_cmd_valid_o      (tb_if.be_cmd_valid),
      .be_cmd_ready_i      (tb_if.be_cmd_ready),
      .be_xfer_i           (tb_if.be_xfer),
      .be_xfer_valid_i     (tb_if.be_xfer_valid),
      .be_xfer_ready_o     (tb_if.be_xfer_ready),
      .be_xfer_room_o      (be_xfer_room),
      .be_buf_rd_o         (tb_if.be_buf_rd),
      .be_buf_rd_valid_o   (tb_if.be_buf_rd_valid),
      .be_buf_rd_ready_i   (tb_if.be_buf_rd_ready),
      .be_buf_rdata_i      (tb_if.be_buf_rdata),
      .be_buf_rdata_valid_i(tb_if.be_buf_rdata_valid),
      .be_buf_wr_o         (tb_if.be_buf_wr),
      .be_buf_wr_valid_o   (tb_if.be_buf_wr_valid),
      .be_buf_wr_ready_i   (tb_if.be_buf_wr_ready),
      .be_done_o           (tb_if.be_done),
      .be_done_valid_o     (tb_if.be_done_valid),
      .be_done_ready_i     (tb_if.be_done_ready),
      .be_cpl_i            (tb_if.be_cpl),
      .be_cpl_valid_i      (tb_if.be_cpl_valid),
      .be_cpl_ready_o      (tb_if.be_cpl_ready),
      .be_abort_o          (tb_if.be_abort),
      .be_abort_valid_o    (tb_if.be_abort_valid),
      .be_abort_ready_i    (tb_if.be_abort_ready),
      .be_abort_ack_i      (tb_if.be_abort_ack),
      .be_abort_ack_valid_i(tb_if.be_abort_ack_valid),
      .be_abort_ack_ready_o(tb_if.be_abort_ack_ready),
      .apb_paddr_i         (tb_if.paddr),
      .apb_psel_i          (tb_if.psel),
      .apb_penable_i       (tb_if.penable),
      .apb_pwrite_i        (tb_if.pwrite),
      .apb_pwdata_i        (tb_if.pwdata),
      .apb_pstrb_i         (tb_if.pstrb),
      .apb_pprot_i         (tb_if.pprot),
      .apb_pready_o        (tb_if.pready),
      .apb_prdata_o        (tb_if.prdata),
      .apb_pslverr_o       (tb_if.pslverr),
      .fw_irq_o            (tb_if.fw_irq)
  );

  // ==========================================================================
  // Port protocol checks
  // ==========================================================================

  // Every valid of the front end holds with a stable payload until ready
  a_m_ar_hold :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    (tb_if.m_arvalid && !tb_if.m_arready) |=> (tb_if.m_arvalid && $stable(
      {tb_if.m_arid, tb_if.m_araddr, tb_if.m_arlen, tb_if.m_aruser}
  )))
  else $error("tb_top: host master AR dropped or changed before ready");

  a_m_aw_hold :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    (tb_if.m_awvalid && !tb_if.m_awready) |=> (tb_if.m_awvalid && $stable(
      {tb_if.m_awid, tb_if.m_awaddr, tb_if.m_awlen, tb_if.m_awuser}
  )))
  else $error("tb_top: host master AW dropped or changed before ready");

  a_m_w_hold :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    (tb_if.m_wvalid && !tb_if.m_wready) |=> (tb_if.m_wvalid && $stable(
      {tb_if.m_wdata, tb_if.m_wstrb, tb_if.m_wlast}
  )))
  else $error("tb_top: host master W dropped or changed before ready");

  a_s_b_hold :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    (tb_if.s_bvalid && !tb_if.s_bready) |=> (tb_if.s_bvalid && $stable(
      {tb_if.s_bid, tb_if.s_bresp}
  )))
  else $error("tb_top: host slave B dropped or changed before ready");

  a_s_r_hold :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    (tb_if.s_rvalid && !tb_if.s_rready) |=> (tb_if.s_rvalid && $stable(
      {tb_if.s_rid, tb_if.s_rdata, tb_if.s_rresp, tb_if.s_rlast}
  )))
  else $error("tb_top: host slave R dropped or changed before ready");

  a_msix_hold :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    (tb_if.msix_valid && !tb_if.msix_ready) |=> (tb_if.msix_valid && $stable(
      {tb_if.msix_func, tb_if.msix_addr, tb_if.msix_data}
  )))
  else $error("tb_top: MSI-X message dropped or changed before ready");

  a_be_cmd_hold :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    (tb_if.be_cmd_valid && !tb_if.be_cmd_ready) |=> (tb_if.be_cmd_valid && $stable(
      tb_if.be_cmd
  )))
  else $error("tb_top: back-end command dropped or changed before ready");

  a_be_rd_hold :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    (tb_if.be_buf_rd_valid && !tb_if.be_buf_rd_ready) |=> (tb_if.be_buf_rd_valid &&
    $stable(
      tb_if.be_buf_rd
  )))
  else $error("tb_top: buffer read dropped or changed before ready");

  a_be_wr_hold :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    (tb_if.be_buf_wr_valid && !tb_if.be_buf_wr_ready) |=> (tb_if.be_buf_wr_valid &&
    $stable(
      tb_if.be_buf_wr
  )))
  else $error("tb_top: buffer write dropped or changed before ready");

  a_be_done_hold :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    (tb_if.be_done_valid && !tb_if.be_done_ready) |=> (tb_if.be_done_valid &&
    $stable(
      tb_if.be_done
  )))
  else $error("tb_top: transfer done dropped or changed before ready");

  a_be_abort_hold :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    (tb_if.be_abort_valid && !tb_if.be_abort_ready) |=> (tb_if.be_abort_valid &&
    $stable(
      tb_if.be_abort
  )))
  else $error("tb_top: abort dropped or changed before ready");

  // No transfer is accepted while the block is in reset
  a_reset_quiet :
  assert property (@(posedge clk)
    !tb_if.rst_n |-> !(tb_if.s_awready || tb_if.s_wready || tb_if.s_arready ||
    tb_if.be_xfer_ready || tb_if.be_cpl_ready || tb_if.be_abort_ack_ready ||
    tb_if.pready))
  else
    $error(
        "tb_top: a ready is high or unknown during block reset (s_aw %b s_w %b s_ar %b xfer %b cpl %b ack %b pready %b)",
        tb_if.s_awready,
        tb_if.s_wready,
        tb_if.s_arready,
        tb_if.be_xfer_ready,
        tb_if.be_cpl_ready,
        tb_if.be_abort_ack_ready,
        tb_if.pready
    );

  // Each port leaves initialization on its own. A figure counts the rising edges
  // of clk with rst_n high after which the port's ready is first high.
  localparam int unsigned HostInit = TbNumFunc;
  localparam int unsigned ApbInit  = PF_PRIV_VQ + TbVqFlex;
  localparam int unsigned TagInit  = TbNumTags;

  int unsigned init_cycle_q;
  logic        started_q;

  always_ff @(posedge clk or negedge tb_if.rst_n) begin
    if (!tb_if.rst_n) begin
      init_cycle_q <= 0;
    end else if (init_cycle_q <= TagInit) begin
      init_cycle_q <= init_cycle_q + 1;
    end
  end

  // No valid output rises before the first access taken or flr_i strobe
  always_ff @(posedge clk or negedge tb_if.rst_n) begin
    if (!tb_if.rst_n) begin
      started_q <= 1'b0;
    end else if ((tb_if.s_awvalid && tb_if.s_awready) || (tb_if.s_arvalid && tb_if.s_arready) ||
                 (tb_if.psel && tb_if.penable && tb_if.pready) ||
                 (|tb_if.flr[TbNumFunc-1:0])) begin
      started_q <= 1'b1;
    end
  end

  a_init_host_early :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    (tb_if.s_awready || tb_if.s_wready || tb_if.s_arready) |-> (init_cycle_q >= HostInit))
  else $error("tb_top: host slave ready %0d cycles after reset, before its %0d",
              $sampled(init_cycle_q), HostInit);

  // A read that waits holds AWREADY low, so that it is taken first
  a_init_host_late :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    (init_cycle_q == HostInit) |-> (tb_if.s_arready && (tb_if.s_awready || tb_if.s_arvalid)))
  else $error("tb_top: host slave not ready %0d cycles after reset", HostInit);

  a_init_apb_early :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    tb_if.pready |-> (init_cycle_q >= ApbInit))
  else $error("tb_top: PREADY %0d cycles after reset, before its %0d", $sampled(init_cycle_q),
              ApbInit);

  // A read waits for no unit but the resource maps
  a_init_apb_late :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    (init_cycle_q == ApbInit && tb_if.psel && tb_if.penable && !tb_if.pwrite) |-> tb_if.pready)
  else $error("tb_top: a held APB read without PREADY %0d cycles after reset", ApbInit);

  a_init_tags_early :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    (tb_if.be_xfer_ready || tb_if.be_cpl_ready || tb_if.be_abort_ack_ready) |->
    (init_cycle_q >= TagInit))
  else $error("tb_top: back-end ready %0d cycles after reset, before its %0d",
              $sampled(init_cycle_q), TagInit);

  a_init_tags_late :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    (init_cycle_q == TagInit) |->
    (tb_if.be_xfer_ready && tb_if.be_cpl_ready && tb_if.be_abort_ack_ready))
  else $error("tb_top: back-end readies %b%b%b %0d cycles after reset",
              $sampled(tb_if.be_xfer_ready), $sampled(tb_if.be_cpl_ready),
              $sampled(tb_if.be_abort_ack_ready), TagInit);

  a_init_quiet :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    !started_q |-> !(tb_if.m_arvalid || tb_if.m_awvalid || tb_if.m_wvalid ||
    tb_if.msix_valid || tb_if.be_cmd_valid || tb_if.be_buf_rd_valid || tb_if.be_buf_wr_valid ||
    tb_if.be_done_valid || tb_if.be_abort_valid || tb_if.s_bvalid || tb_if.s_rvalid))
  else $error("tb_top: a valid output is high before the first access or FLR");

  a_out_known :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n) !$isunknown(
      {
        tb_if.s_awready,
        tb_if.s_wready,
        tb_if.s_arready,
        tb_if.s_bvalid,
        tb_if.s_rvalid,
        tb_if.m_arvalid,
        tb_if.m_awvalid,
        tb_if.m_wvalid,
        tb_if.m_rready,
        tb_if.m_bready,
        tb_if.msix_valid,
        tb_if.be_cmd_valid,
        tb_if.be_xfer_ready,
        tb_if.be_buf_rd_valid,
        tb_if.be_buf_wr_valid,
        tb_if.be_done_valid,
        tb_if.be_cpl_ready,
        tb_if.be_abort_valid,
        tb_if.be_abort_ack_ready,
        tb_if.fw_irq,
        flr_done,
        be_xfer_room
      }
  ))
  else
    $error(
        "tb_top: a control output is unknown (s_aw %b s_w %b s_ar %b s_b %b s_r %b m_ar %b m_aw %b m_w %b m_r %b m_b %b msix %b cmd %b xfer %b rd %b wr %b done %b cpl %b abort %b ack %b irq %b flr_done %b room %b)",
        tb_if.s_awready,
        tb_if.s_wready,
        tb_if.s_arready,
        tb_if.s_bvalid,
        tb_if.s_rvalid,
        tb_if.m_arvalid,
        tb_if.m_awvalid,
        tb_if.m_wvalid,
        tb_if.m_rready,
        tb_if.m_bready,
        tb_if.msix_valid,
        tb_if.be_cmd_valid,
        tb_if.be_xfer_ready,
        tb_if.be_buf_rd_valid,
        tb_if.be_buf_wr_valid,
        tb_if.be_done_valid,
        tb_if.be_cpl_ready,
        tb_if.be_abort_valid,
        tb_if.be_abort_ack_ready,
        tb_if.fw_irq,
        ^flr_done,
        ^be_xfer_room
    );

  // ==========================================================================
  // Test
  // ==========================================================================

  hn_tb_env env;

  // Reset starts high for one delta, so a random initial state still sees its falling edge
  initial begin
    tb_if.rst_n = 1'b1;
    env = new(tb_if, TbNumFunc, TbVqFlex, TbViFlex, TbNumTags);
    env.cfg.dstrd = TbDstrd;
    env.run_test();
    $finish;
  end

  // ==========================================================================
  // Room bits of the transfer port
  // ==========================================================================

  // These blocks follow the test's initial block, so that the processes ahead of it and
  // their random streams stay as they were.

  func_t       room_tag_func   [TbNumTags];
  logic        xfer_offered_q;
  logic        room_init;
  logic        xfer_fresh;
  func_t       xfer_func;
  logic        room_defy;

  // The transfer port initializes until its first ready, which can come long after the
  // first ready of the block, so the bits are judged from there
  logic        xfer_init_done_q;

  always_ff @(posedge clk or negedge tb_if.rst_n) begin
    if (!tb_if.rst_n) xfer_init_done_q <= 1'b0;
    else if (tb_if.be_xfer_ready) xfer_init_done_q <= 1'b1;
  end

  assign room_init  = xfer_init_done_q || tb_if.be_xfer_ready;
  assign xfer_fresh = tb_if.be_xfer_valid && !xfer_offered_q;
  assign xfer_func  = room_tag_func[tb_if.be_xfer.tag];
  // A tag never given to a command has no function, so every bit must be high for it
  assign room_defy  = room_init && xfer_fresh &&
                      ($isunknown(xfer_func) ? !(&be_xfer_room) : !be_xfer_room[xfer_func]);

  always_ff @(posedge clk) begin
    if (tb_if.be_cmd_valid && tb_if.be_cmd_ready) room_tag_func[tb_if.be_cmd.tag] <= tb_if.be_cmd.func;
  end

  always_ff @(posedge clk or negedge tb_if.rst_n) begin
    if (!tb_if.rst_n) xfer_offered_q <= 1'b0;
    else xfer_offered_q <= tb_if.be_xfer_valid && !tb_if.be_xfer_ready;
  end

  // The back end presents a request only while its function's bit is high
  a_be_xfer_room :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    !room_defy)
  else
    $error(
        "tb_top: transfer request of tag %0d presented while the room bit of function %0d is low",
        tb_if.be_xfer.tag,
        xfer_func
    );

  a_be_xfer_hold :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
    (tb_if.be_xfer_valid && !tb_if.be_xfer_ready) |=> (tb_if.be_xfer_valid && $stable(
      tb_if.be_xfer
  )))
  else $error("tb_top: back end dropped or changed a transfer request before ready");

  // Bits are 0 in block reset and while the transfer port initializes
  a_room_reset :
  assert property (@(posedge clk) !(tb_if.rst_n && room_init) |-> (be_xfer_room == '0))
  else $error("tb_top: room bits %h during block reset or initialization", be_xfer_room);

endmodule
