// ============================================================================
// hn_formal_mux.sv : proof harness of the host master mux
// ============================================================================

module hn_formal_mux
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 4
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input axi_a_t                fetch_ar_i,
    input logic                  fetch_ar_valid_i,
    input logic                  fetch_r_ready_i,
    input axi_a_t                prp_ar_i,
    input logic                  prp_ar_valid_i,
    input logic                  prp_r_ready_i,
    input axi_a_t                dm_ar_i,
    input logic                  dm_ar_valid_i,
    input logic                  dm_r_ready_i,
    input axi_a_t                dm_aw_i,
    input logic                  dm_aw_valid_i,
    input axi_w_t                dm_w_i,
    input logic                  dm_w_valid_i,
    input logic                  dm_b_ready_i,
    input axi_a_t                cpl_aw_i,
    input logic                  cpl_aw_valid_i,
    input axi_w_t                cpl_w_i,
    input logic                  cpl_w_valid_i,
    input logic                  cpl_b_ready_i,
    input logic                  m_awready_i,
    input logic                  m_wready_i,
    input logic   [  M_ID_W-1:0] m_bid_i,
    input logic   [         1:0] m_bresp_i,
    input logic                  m_bvalid_i,
    input logic                  m_arready_i,
    input logic   [  M_ID_W-1:0] m_rid_i,
    input logic   [  DATA_W-1:0] m_rdata_i,
    input logic   [         1:0] m_rresp_i,
    input logic                  m_rlast_i,
    input logic                  m_rvalid_i,
    input logic   [NUM_FUNC-1:0] func_fence_i,
    input func_t                 watch_func_i
);

  localparam int unsigned FIDX_W = $clog2(NUM_FUNC);

  logic                  fetch_ar_ready_o;
  axi_r_t                fetch_r_o;
  logic                  fetch_r_valid_o;
  logic                  prp_ar_ready_o;
  axi_r_t                prp_r_o;
  logic                  prp_r_valid_o;
  logic                  dm_ar_ready_o;
  axi_r_t                dm_r_o;
  logic                  dm_r_valid_o;
  logic                  dm_aw_ready_o;
  logic                  dm_w_ready_o;
  axi_b_t                dm_b_o;
  logic                  dm_b_valid_o;
  logic                  cpl_aw_ready_o;
  logic                  cpl_w_ready_o;
  axi_b_t                cpl_b_o;
  logic                  cpl_b_valid_o;
  logic   [  M_ID_W-1:0] m_awid_o;
  logic   [ HADDR_W-1:0] m_awaddr_o;
  logic   [         7:0] m_awlen_o;
  logic   [         2:0] m_awsize_o;
  logic   [         1:0] m_awburst_o;
  logic   [M_USER_W-1:0] m_awuser_o;
  logic                  m_awvalid_o;
  logic   [  DATA_W-1:0] m_wdata_o;
  logic   [  STRB_W-1:0] m_wstrb_o;
  logic                  m_wlast_o;
  logic                  m_wvalid_o;
  logic                  m_bready_o;
  logic   [  M_ID_W-1:0] m_arid_o;
  logic   [ HADDR_W-1:0] m_araddr_o;
  logic   [         7:0] m_arlen_o;
  logic   [         2:0] m_arsize_o;
  logic   [         1:0] m_arburst_o;
  logic   [M_USER_W-1:0] m_aruser_o;
  logic                  m_arvalid_o;
  logic                  m_rready_o;
  logic   [NUM_FUNC-1:0] dma_busy_o;

  hn_axi_master_mux #(
      .NUM_FUNC(NUM_FUNC)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fetch_ar_i      (fetch_ar_i),
      .fetch_ar_valid_i(fetch_ar_valid_i),
      .fetch_ar_ready_o(fetch_ar_ready_o),
      .fetch_r_o       (fetch_r_o),
      .fetch_r_valid_o (fetch_r_valid_o),
      .fetch_r_ready_i (fetch_r_ready_i),
      .prp_ar_i        (prp_ar_i),
      .prp_ar_valid_i  (prp_ar_valid_i),
      .prp_ar_ready_o  (prp_ar_ready_o),
      .prp_r_o         (prp_r_o),
      .prp_r_valid_o   (prp_r_valid_o),
      .prp_r_ready_i   (prp_r_ready_i),
      .dm_ar_i         (dm_ar_i),
      .dm_ar_valid_i   (dm_ar_valid_i),
      .dm_ar_ready_o   (dm_ar_ready_o),
      .dm_r_o          (dm_r_o),
      .dm_r_valid_o    (dm_r_valid_o),
      .dm_r_ready_i    (dm_r_ready_i),
      .dm_aw_i         (dm_aw_i),
      .dm_aw_valid_i   (dm_aw_valid_i),
      .dm_aw_ready_o   (dm_aw_ready_o),
      .dm_w_i          (dm_w_i),
      .dm_w_valid_i    (dm_w_valid_i),
      .dm_w_ready_o    (dm_w_ready_o),
      .dm_b_o          (dm_b_o),
      .dm_b_valid_o    (dm_b_valid_o),
      .dm_b_ready_i    (dm_b_ready_i),
      .cpl_aw_i        (cpl_aw_i),
      .cpl_aw_valid_i  (cpl_aw_valid_i),
      .cpl_aw_ready_o  (cpl_aw_ready_o),
      .cpl_w_i         (cpl_w_i),
      .cpl_w_valid_i   (cpl_w_valid_i),
      .cpl_w_ready_o   (cpl_w_ready_o),
      .cpl_b_o         (cpl_b_o),
      .cpl_b_valid_o   (cpl_b_valid_o),
      .cpl_b_ready_i   (cpl_b_ready_i),
      .m_awid_o        (m_awid_o),
      .m_awaddr_o      (m_awaddr_o),
      .m_awlen_o       (m_awlen_o),
      .m_awsize_o      (m_awsize_o),
      .m_awburst_o     (m_awburst_o),
      .m_awuser_o      (m_awuser_o),
      .m_awvalid_o     (m_awvalid_o),
      .m_awready_i     (m_awready_i),
      .m_wdata_o       (m_wdata_o),
      .m_wstrb_o       (m_wstrb_o),
      .m_wlast_o       (m_wlast_o),
      .m_wvalid_o      (m_wvalid_o),
      .m_wready_i      (m_wready_i),
      .m_bid_i         (m_bid_i),
      .m_bresp_i       (m_bresp_i),
      .m_bvalid_i      (m_bvalid_i),
      .m_bready_o      (m_bready_o),
      .m_arid_o        (m_arid_o),
      .m_araddr_o      (m_araddr_o),
      .m_arlen_o       (m_arlen_o),
      .m_arsize_o      (m_arsize_o),
      .m_arburst_o     (m_arburst_o),
      .m_aruser_o      (m_aruser_o),
      .m_arvalid_o     (m_arvalid_o),
      .m_arready_i     (m_arready_i),
      .m_rid_i         (m_rid_i),
      .m_rdata_i       (m_rdata_i),
      .m_rresp_i       (m_rresp_i),
      .m_rlast_i       (m_rlast_i),
      .m_rvalid_i      (m_rvalid_i),
      .m_rready_o      (m_rready_o),
      .func_fence_i    (func_fence_i),
      .dma_busy_o      (dma_busy_o)
  );

`ifdef FORMAL
  // ==========================================================================
  // Environment
  // ==========================================================================
  // An address valid holds until ready. Write data, the fence and the host's
  // ready signals are left free, and a response carries an ID whose top bits
  // name a reader or writer.

  logic  first_q = 1'b1;
  func_t watch;
  logic  fetch_ar_held_q;
  logic  prp_ar_held_q;
  logic  dm_ar_held_q;
  logic  dm_aw_held_q;
  logic  cpl_aw_held_q;
  func_t fetch_ar_last_q;
  func_t prp_ar_last_q;
  func_t dm_ar_last_q;
  func_t dm_aw_last_q;
  func_t cpl_aw_last_q;
  logic  ar_fire;
  logic  aw_fire;
  logic  w_fire;

  assign ar_fire = m_arvalid_o && m_arready_i;
  assign aw_fire = m_awvalid_o && m_awready_i;
  assign w_fire  = m_wvalid_o && m_wready_i;

  always_ff @(posedge clk_i) begin
    first_q         <= 1'b0;
    watch           <= watch_func_i;
    fetch_ar_last_q <= fetch_ar_i.user;
    prp_ar_last_q   <= prp_ar_i.user;
    dm_ar_last_q    <= dm_ar_i.user;
    dm_aw_last_q    <= dm_aw_i.user;
    cpl_aw_last_q   <= cpl_aw_i.user;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_ar_held_q <= 1'b0;
      prp_ar_held_q   <= 1'b0;
      dm_ar_held_q    <= 1'b0;
      dm_aw_held_q    <= 1'b0;
      cpl_aw_held_q   <= 1'b0;
    end else begin
      fetch_ar_held_q <= fetch_ar_valid_i && !fetch_ar_ready_o;
      prp_ar_held_q   <= prp_ar_valid_i && !prp_ar_ready_o;
      dm_ar_held_q    <= dm_ar_valid_i && !dm_ar_ready_o;
      dm_aw_held_q    <= dm_aw_valid_i && !dm_aw_ready_o;
      cpl_aw_held_q   <= cpl_aw_valid_i && !cpl_aw_ready_o;
    end
  end

  always_comb begin
    assume (!first_q || !rst_ni);
    assume (first_q || (watch_func_i == watch));
    assume (32'(watch) < NUM_FUNC);

    // Held requests keep their function. The properties read no other
    // address field, so the rest of the payload is left free.
    assume (!fetch_ar_held_q || (fetch_ar_valid_i && (fetch_ar_i.user == fetch_ar_last_q)));
    assume (!prp_ar_held_q || (prp_ar_valid_i && (prp_ar_i.user == prp_ar_last_q)));
    assume (!dm_ar_held_q || (dm_ar_valid_i && (dm_ar_i.user == dm_ar_last_q)));
    assume (!dm_aw_held_q || (dm_aw_valid_i && (dm_aw_i.user == dm_aw_last_q)));
    assume (!cpl_aw_held_q || (cpl_aw_valid_i && (cpl_aw_i.user == cpl_aw_last_q)));

    // Functions in range, and each source uses its own ID partition
    assume (32'(fetch_ar_i.user) < NUM_FUNC);
    assume (32'(prp_ar_i.user) < NUM_FUNC);
    assume (32'(dm_ar_i.user) < NUM_FUNC);
    assume (32'(dm_aw_i.user) < NUM_FUNC);
    assume (32'(cpl_aw_i.user) < NUM_FUNC);
    assume (fetch_ar_i.id[M_ID_W-1-:2] == MID_FETCH);
    assume (prp_ar_i.id[M_ID_W-1-:2] == MID_PRP);
    assume (dm_ar_i.id[M_ID_W-1-:2] == MID_DATA);
    assume (dm_aw_i.id[M_ID_W-1-:2] == MID_DATA);
    assume (cpl_aw_i.id[M_ID_W-1-:2] == MID_CPL);

    // Units may present an address of a fenced function at any time, and the
    // fence may rise and fall freely.

    // Host responses name a reader or writer
    assume (!m_rvalid_i || (m_rid_i[M_ID_W-1-:2] != 2'b11));
    assume (!m_bvalid_i || (m_bid_i[M_ID_W-1-:2] == MID_DATA) || (m_bid_i[M_ID_W-1-:2] == MID_CPL));
  end

`ifdef CHECK_WRITE
  // ==========================================================================
  // Write data follows AW order in whole bursts
  // ==========================================================================
  // The shadow keeps the source of every AW the mux has taken, in order, and
  // whether its function was fenced then. The data of a fenced burst is
  // taken from its unit and never reaches the host.

  localparam int unsigned SHADOW_DEPTH = 8;
  localparam int unsigned SHADOW_W = $clog2(SHADOW_DEPTH);

  logic [SHADOW_DEPTH-1:0] order_q;
  logic [SHADOW_DEPTH-1:0] order_drop_q;
  logic                    order_drop;
  logic                    aw_taken_fenced;
  logic                    w_unit_last;
  logic [    SHADOW_W-1:0] order_rd_q;
  logic [    SHADOW_W-1:0] order_wr_q;
  logic [      SHADOW_W:0] order_cnt_q;
  logic                    order_src;
  logic                    w_from_dm;
  logic                    w_from_cpl;
  logic                    w_match;

  assign order_src = order_q[order_rd_q];
  assign order_drop = order_drop_q[order_rd_q];
  assign aw_taken_fenced = cpl_aw_ready_o ? func_fence_i[cpl_aw_i.user[FIDX_W-1:0]]
                                          : func_fence_i[dm_aw_i.user[FIDX_W-1:0]];
  assign w_unit_last = (w_from_dm && dm_w_i.last) || (w_from_cpl && cpl_w_i.last);
  assign w_from_dm = dm_w_valid_i && dm_w_ready_o;
  assign w_from_cpl = cpl_w_valid_i && cpl_w_ready_o;
  assign w_match    = order_src ? ((m_wdata_o == cpl_w_i.data) && (m_wstrb_o == cpl_w_i.strb)
                                   && (m_wlast_o == cpl_w_i.last) && (m_wvalid_o == cpl_w_valid_i))
                                : ((m_wdata_o == dm_w_i.data) && (m_wstrb_o == dm_w_i.strb)
                                   && (m_wlast_o == dm_w_i.last) && (m_wvalid_o == dm_w_valid_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q      <= '0;
      order_drop_q <= '0;
      order_rd_q   <= '0;
      order_wr_q   <= '0;
      order_cnt_q  <= '0;
    end else begin
      if (dm_aw_ready_o || cpl_aw_ready_o) begin
        order_q[order_wr_q]      <= cpl_aw_ready_o;
        order_drop_q[order_wr_q] <= aw_taken_fenced;
        order_wr_q               <= order_wr_q + 1'b1;
      end
      if (w_unit_last) begin
        order_rd_q <= order_rd_q + 1'b1;
      end
      order_cnt_q <= order_cnt_q + (SHADOW_W + 1)'(dm_aw_ready_o || cpl_aw_ready_o)
                   - (SHADOW_W + 1)'(w_unit_last);
    end
  end

  // A beat passes only from the source of the oldest open burst
  p_w_source :
  assert property (@(posedge clk_i) !rst_ni || ((!w_from_dm || ((order_cnt_q != '0) && !order_src))
                                                && (!w_from_cpl || ((order_cnt_q != '0) && order_src))));
  p_w_payload :
  assert property (@(posedge clk_i) !rst_ni || (order_cnt_q == '0) || order_drop || w_match);
  p_w_dropped :
  assert property (@(posedge clk_i) !rst_ni || (order_cnt_q == '0) || !order_drop || !m_wvalid_o);
  p_w_pass :
  assert property (@(posedge clk_i) !rst_ni || (order_cnt_q == '0) || order_drop
                   || ((w_from_dm || w_from_cpl) == w_fire));
  p_w_idle :
  assert property (@(posedge clk_i) !rst_ni || (order_cnt_q != '0) || !m_wvalid_o);
  p_w_one :
  assert property (@(posedge clk_i) !rst_ni || !(dm_w_ready_o && cpl_w_ready_o));
  p_w_bound :
  assert property (@(posedge clk_i) !rst_ni || (order_cnt_q <= (SHADOW_W + 1)'(5)));

  c_w_drop :
  cover property (@(posedge clk_i) rst_ni && w_unit_last && order_drop && (order_rd_q == SHADOW_W'(2)));
  c_w_interleave :
  cover property (@(posedge clk_i) rst_ni && w_fire && m_wlast_o && order_src
                  && (order_cnt_q == (SHADOW_W + 1)'(3)));
`endif

`ifdef CHECK_FENCE
  // ==========================================================================
  // Addresses issued for one watched function
  // ==========================================================================
  // Allowance marks a watched address that sat at the port when the fence
  // rose. While the fence stays up, no other address of the watched function
  // may be shown at the port. Owed marks a watched request taken from a unit
  // under the fence, until an SLVERR beat with RLAST, or an SLVERR response,
  // of its ID reaches a unit.

  logic                fence_q;
  logic                fence;
  logic                ar_watch;
  logic                aw_watch;
  logic                ar_allow_q;
  logic                aw_allow_q;
  logic                rd_owed_q;
  logic                wr_owed_q;
  logic   [M_ID_W-1:0] rd_owed_id_q;
  logic   [M_ID_W-1:0] wr_owed_id_q;
  logic                rd_take;
  logic                wr_take;
  logic   [M_ID_W-1:0] rd_take_id;
  logic   [M_ID_W-1:0] wr_take_id;
  logic                rd_answered;
  logic                wr_answered;
  axi_r_t              r_given;
  axi_b_t              b_given;
  logic                r_give;
  logic                b_give;

  assign fence = func_fence_i[watch[FIDX_W-1:0]];
  assign ar_watch = m_arvalid_o && (m_aruser_o == watch);
  assign aw_watch = m_awvalid_o && (m_awuser_o == watch);

  assign rd_take = fence && ((fetch_ar_valid_i && fetch_ar_ready_o && (fetch_ar_i.user == watch))
                          || (prp_ar_valid_i && prp_ar_ready_o && (prp_ar_i.user == watch))
                          || (dm_ar_valid_i && dm_ar_ready_o && (dm_ar_i.user == watch)));
  assign rd_take_id = fetch_ar_ready_o ? fetch_ar_i.id : prp_ar_ready_o ? prp_ar_i.id : dm_ar_i.id;
  assign wr_take = fence && ((dm_aw_valid_i && dm_aw_ready_o && (dm_aw_i.user == watch))
                          || (cpl_aw_valid_i && cpl_aw_ready_o && (cpl_aw_i.user == watch)));
  assign wr_take_id = cpl_aw_ready_o ? cpl_aw_i.id : dm_aw_i.id;

  assign r_give  = (fetch_r_valid_o && fetch_r_ready_i) || (prp_r_valid_o && prp_r_ready_i)
                 || (dm_r_valid_o && dm_r_ready_i);
  assign r_given = fetch_r_valid_o ? fetch_r_o : prp_r_valid_o ? prp_r_o : dm_r_o;
  assign b_give = (dm_b_valid_o && dm_b_ready_i) || (cpl_b_valid_o && cpl_b_ready_i);
  assign b_given = dm_b_valid_o ? dm_b_o : cpl_b_o;
  assign rd_answered = r_give && (r_given.id == rd_owed_id_q) && r_given.last
                     && (r_given.resp == AXI_RESP_SLVERR);
  assign wr_answered = b_give && (b_given.id == wr_owed_id_q) && (b_given.resp == AXI_RESP_SLVERR);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q      <= 1'b0;
      ar_allow_q   <= 1'b0;
      aw_allow_q   <= 1'b0;
      rd_owed_q    <= 1'b0;
      wr_owed_q    <= 1'b0;
      rd_owed_id_q <= '0;
      wr_owed_id_q <= '0;
    end else begin
      fence_q <= fence;
      if (fence && !fence_q) begin
        ar_allow_q <= ar_watch && !m_arready_i;
        aw_allow_q <= aw_watch && !m_awready_i;
      end else begin
        ar_allow_q <= ar_allow_q && !ar_fire;
        aw_allow_q <= aw_allow_q && !aw_fire;
      end
      if (rd_take) begin
        rd_owed_q    <= 1'b1;
        rd_owed_id_q <= rd_take_id;
      end else if (rd_answered) begin
        rd_owed_q <= 1'b0;
      end
      if (wr_take) begin
        wr_owed_q    <= 1'b1;
        wr_owed_id_q <= wr_take_id;
      end else if (wr_answered) begin
        wr_owed_q <= 1'b0;
      end
    end
  end

  // After the fence rises, only the address already at the port is issued
  p_ar_fence :
  assert property (@(posedge clk_i) !rst_ni || !fence_q || !fence || !ar_watch || ar_allow_q);
  p_aw_fence :
  assert property (@(posedge clk_i) !rst_ni || !fence_q || !fence || !aw_watch || aw_allow_q);

  // A request taken under the fence keeps the function busy until answered
  p_rd_busy :
  assert property (@(posedge clk_i) !rst_ni || !rd_owed_q || dma_busy_o[watch[FIDX_W-1:0]]);
  p_wr_busy :
  assert property (@(posedge clk_i) !rst_ni || !wr_owed_q || dma_busy_o[watch[FIDX_W-1:0]]);

  // Lemmas: the allowance is the watched address in the port stage, and an
  // owed request is the one the mux is answering
  l_ar_allow :
  assert property (@(posedge clk_i) !rst_ni || !fence_q || !fence
                   || (ar_allow_q == (u_dut.u_rd.ar_valid_q && (u_dut.u_rd.ar_q.user == watch))));
  l_aw_allow :
  assert property (@(posedge clk_i) !rst_ni || !fence_q || !fence
                   || (aw_allow_q == (u_dut.u_wr.aw_valid_q && (u_dut.u_wr.aw_q.user == watch))));
  l_rd_owed :
  assert property (@(posedge clk_i) !rst_ni || !rd_owed_q
                   || (u_dut.u_rd.lr_busy_q && (u_dut.u_rd.lr_func_q == watch) && (u_dut.u_rd.lr_id_q == rd_owed_id_q)));
  l_wr_owed :
  assert property (@(posedge clk_i) !rst_ni || !wr_owed_q
                   || (u_dut.u_wr.lw_busy_q && (u_dut.u_wr.lw_func_q == watch) && (u_dut.u_wr.lw_id_q == wr_owed_id_q)));
  l_read_turn :
  assert property (@(posedge clk_i) !rst_ni || ((u_dut.u_rd.rd_last_q != 3'b0)
                                                && ((u_dut.u_rd.rd_last_q & (u_dut.u_rd.rd_last_q - 1'b1)) == 3'b0)));
  l_r_local :
  assert property (@(posedge clk_i) !rst_ni || !(u_dut.u_rd.r_valid_q && u_dut.u_rd.r_local_q)
                   || (u_dut.u_rd.lr_busy_q && (u_dut.u_rd.r_q.id == u_dut.u_rd.lr_id_q)
                       && (u_dut.u_rd.r_q.resp == AXI_RESP_SLVERR) && (u_dut.u_rd.r_q.last == !u_dut.u_rd.lr_load_q)));
  l_r_load :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.u_rd.lr_load_q || u_dut.u_rd.lr_busy_q);
  l_r_loaded :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.u_rd.lr_busy_q || u_dut.u_rd.lr_load_q
                   || (u_dut.u_rd.r_valid_q && u_dut.u_rd.r_local_q));
  l_b_local :
  assert property (@(posedge clk_i) !rst_ni || !(u_dut.u_wr.b_valid_q && u_dut.u_wr.b_local_q)
                   || (u_dut.u_wr.lw_busy_q && !u_dut.u_wr.lw_b_q && (u_dut.u_wr.b_q.id == u_dut.u_wr.lw_id_q)
                       && (u_dut.u_wr.b_q.resp == AXI_RESP_SLVERR)));
  l_b_pend :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.u_wr.lw_b_q || u_dut.u_wr.lw_busy_q);

  c_fence_drain :
  cover property (@(posedge clk_i) rst_ni && fence && fence_q && ar_fire && ar_allow_q && aw_fire && aw_allow_q);
  c_rd_answer :
  cover property (@(posedge clk_i) rst_ni && rd_owed_q && rd_answered && fence);
  c_wr_answer :
  cover property (@(posedge clk_i) rst_ni && wr_owed_q && wr_answered && fence);
`endif

`ifdef CHECK_ROUTE
  // ==========================================================================
  // Responses reach the unit named by their ID
  // ==========================================================================
  // The shadow holds the last beat the mux took from the host. Tallies count
  // beats taken and delivered. No function is fenced here, so every response
  // comes from the host. Local answers are checked with the fence.

  always_comb begin
    assume (func_fence_i == '0);
  end

  axi_r_t       r_shadow_q;
  axi_b_t       b_shadow_q;
  logic   [3:0] r_in_q;
  logic   [3:0] r_out_q;
  logic   [3:0] b_in_q;
  logic   [3:0] b_out_q;
  logic         r_take;
  logic         b_take;
  logic         r_give;
  logic         b_give;
  logic         r_route;
  logic         b_route;
  logic         run_q;

  assign r_take = m_rvalid_i && m_rready_o;
  assign b_take = m_bvalid_i && m_bready_o;
  assign r_give  = (fetch_r_valid_o && fetch_r_ready_i) || (prp_r_valid_o && prp_r_ready_i)
                 || (dm_r_valid_o && dm_r_ready_i);
  assign b_give = (dm_b_valid_o && dm_b_ready_i) || (cpl_b_valid_o && cpl_b_ready_i);

  assign r_route = (fetch_r_valid_o == (r_shadow_q.id[M_ID_W-1-:2] == MID_FETCH))
                && (prp_r_valid_o == (r_shadow_q.id[M_ID_W-1-:2] == MID_PRP))
                && (dm_r_valid_o == (r_shadow_q.id[M_ID_W-1-:2] == MID_DATA))
                && (fetch_r_o == r_shadow_q) && (prp_r_o == r_shadow_q) && (dm_r_o == r_shadow_q);
  assign b_route = (dm_b_valid_o == (b_shadow_q.id[M_ID_W-1-:2] == MID_DATA))
                && (cpl_b_valid_o == (b_shadow_q.id[M_ID_W-1-:2] == MID_CPL))
                && (dm_b_o == b_shadow_q) && (cpl_b_o == b_shadow_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_shadow_q <= '0;
      b_shadow_q <= '0;
      r_in_q     <= '0;
      r_out_q    <= '0;
      b_in_q     <= '0;
      b_out_q    <= '0;
      run_q      <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (r_take) begin
        r_shadow_q.id   <= m_rid_i;
        r_shadow_q.data <= m_rdata_i;
        r_shadow_q.resp <= m_rresp_i;
        r_shadow_q.last <= m_rlast_i;
      end
      if (b_take) begin
        b_shadow_q.id   <= m_bid_i;
        b_shadow_q.resp <= m_bresp_i;
      end
      r_in_q  <= r_in_q + 4'(r_take);
      r_out_q <= r_out_q + 4'(r_give);
      b_in_q  <= b_in_q + 4'(b_take);
      b_out_q <= b_out_q + 4'(b_give);
    end
  end

  // Each beat is delivered once, to its own unit, unchanged
  p_r_count :
  assert property (@(posedge clk_i) !rst_ni || (r_in_q - r_out_q
                                                == 4'(fetch_r_valid_o || prp_r_valid_o || dm_r_valid_o)));
  p_b_count :
  assert property (@(posedge clk_i) !rst_ni || (b_in_q - b_out_q == 4'(dm_b_valid_o || cpl_b_valid_o)));
  p_r_route :
  assert property (@(posedge clk_i) !rst_ni || (r_in_q == r_out_q) || r_route);
  p_b_route :
  assert property (@(posedge clk_i) !rst_ni || (b_in_q == b_out_q) || b_route);

  // R and B are never held back while the unit takes them, once out of reset
  p_r_flow :
  assert property (@(posedge clk_i) !rst_ni || !run_q || m_rready_o
                   || !(fetch_r_ready_i && prp_r_ready_i && dm_r_ready_i));
  p_b_flow :
  assert property (@(posedge clk_i) !rst_ni || !run_q || m_bready_o
                   || !(dm_b_ready_i && cpl_b_ready_i));

  // No response is taken in reset or in the first cycle after it
  p_ready_reset :
  assert property (@(posedge clk_i) (rst_ni && run_q) || (!m_rready_o && !m_bready_o));

  c_r_back_to_back :
  cover property (@(posedge clk_i) rst_ni && r_take && r_give && (r_in_q == 4'd3));
`endif
`endif

endmodule
