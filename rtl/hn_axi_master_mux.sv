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

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int unsigned NUM_RD_SRC = 3;
  localparam int unsigned RD_FETCH = 0;
  localparam int unsigned RD_PRP = 1;
  localparam int unsigned RD_DM = 2;

  localparam int unsigned NUM_WR_SRC = 2;
  localparam int unsigned WR_DM = 0;
  localparam int unsigned WR_CPL = 1;

  localparam int unsigned FIDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned NUM_IDS = 1 << M_ID_W;
  localparam int unsigned OUTST_W = 8;
  localparam int unsigned WFIFO_DEPTH = 4;
  localparam int unsigned WFIFO_PTR_W = $clog2(WFIFO_DEPTH);

  localparam logic [2:0] AXI_SIZE_32B = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [7:0] AXI_MAX_LEN = 8'd15;

  // ==========================================================================
  // Fence lookup
  // ==========================================================================

  function automatic logic fenced(logic [NUM_FUNC-1:0] fence, logic [M_USER_W-1:0] user);
    return ({1'b0, user} < (M_USER_W + 1)'(NUM_FUNC)) && fence[user[FIDX_W-1:0]];
  endfunction

  // ==========================================================================
  // Read address arbitration
  // ==========================================================================

  axi_a_t [NUM_RD_SRC-1:0] rd_src;
  logic   [NUM_RD_SRC-1:0] rd_req;
  logic   [NUM_RD_SRC-1:0] rd_gnt;
  logic   [NUM_RD_SRC-1:0] rd_last_q;
  logic                    ar_take;
  logic                    ar_issue;
  logic                    ar_answer;
  axi_a_t                  ar_sel;
  axi_a_t                  ar_q;
  logic                    ar_valid_q;

  // Local read answer
  logic                    lr_busy_q;
  logic                    lr_load_q;
  logic   [    M_ID_W-1:0] lr_id_q;
  func_t                   lr_func_q;
  logic   [           7:0] lr_left_q;
  logic                    lr_inject;
  logic                    lr_done;

  assign rd_src[RD_FETCH] = fetch_ar_i;
  assign rd_src[RD_PRP]   = prp_ar_i;
  assign rd_src[RD_DM]    = dm_ar_i;
  assign rd_req = {dm_ar_valid_i, prp_ar_valid_i, fetch_ar_valid_i};

  // Round robin, starting after the last source granted
  always_comb begin
    rd_gnt = '0;
    for (int unsigned step = 1; step <= NUM_RD_SRC; step++) begin
      for (int unsigned src = 0; src < NUM_RD_SRC; src++) begin
        if (rd_gnt == '0 && rd_req[src] && rd_last_q[(src+NUM_RD_SRC-step)%NUM_RD_SRC]) begin
          rd_gnt[src] = 1'b1;
        end
      end
    end
  end

  // A source is taken only into an empty stage, so its ready never follows
  // ARREADY. One address every two cycles is far above what the readers
  // need, and no more than one address ever waits here.
  assign ar_take = (|rd_req) && !ar_valid_q && !lr_busy_q;

  always_comb begin
    ar_sel = '0;
    for (int unsigned src = 0; src < NUM_RD_SRC; src++) begin
      if (rd_gnt[src]) begin
        ar_sel = rd_src[src];
      end
    end
  end

  // The fence is checked here, where the address enters the port stage. A
  // read of a fenced function is still taken from its unit, so no unit has
  // to withdraw a valid, and is answered by the mux with SLVERR beats.
  assign ar_issue  = ar_take && !fenced(func_fence_i, ar_sel.user);
  assign ar_answer = ar_take && fenced(func_fence_i, ar_sel.user);

  assign fetch_ar_ready_o = ar_take && rd_gnt[RD_FETCH];
  assign prp_ar_ready_o   = ar_take && rd_gnt[RD_PRP];
  assign dm_ar_ready_o    = ar_take && rd_gnt[RD_DM];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
      rd_last_q  <= NUM_RD_SRC'(1);
    end else begin
      if (ar_take) begin
        rd_last_q <= rd_gnt;
      end
      if (ar_issue) begin
        ar_valid_q <= 1'b1;
        ar_q       <= ar_sel;
      end else if (m_arready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign m_arvalid_o = ar_valid_q;
  assign m_arid_o    = ar_q.id;
  assign m_araddr_o  = ar_q.addr;
  assign m_arlen_o   = ar_q.len;
  assign m_arsize_o  = AXI_SIZE_32B;
  assign m_arburst_o = AXI_BURST_INCR;
  assign m_aruser_o  = ar_q.user;

  // ==========================================================================
  // Read data routing
  // ==========================================================================
  // One register slice. Every reader reserved its landing space before its
  // AR, so the slice drains at once in normal operation. The beats of a
  // local answer are loaded into the same slice between host bursts, and
  // RREADY is low while they are.

  axi_r_t       r_q;
  logic         r_valid_q;
  logic         r_local_q;
  logic         r_open_q;
  logic         r_dest_ready;
  logic         r_free;
  logic         r_take;
  logic   [1:0] r_mid;

  assign r_mid = r_q.id[M_ID_W-1-:2];

  always_comb begin
    unique case (r_mid)
      MID_FETCH: r_dest_ready = fetch_r_ready_i;
      MID_PRP:   r_dest_ready = prp_r_ready_i;
      MID_DATA:  r_dest_ready = dm_r_ready_i;
      default:   r_dest_ready = 1'b1;
    endcase
  end

  assign r_free     = !r_valid_q || r_dest_ready;
  assign lr_inject  = lr_load_q && !r_open_q && r_free;
  assign m_rready_o = r_free && !(lr_load_q && !r_open_q);
  assign r_take     = m_rvalid_i && m_rready_o;
  assign lr_done    = r_valid_q && r_local_q && r_q.last && r_dest_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_local_q <= 1'b0;
      r_open_q  <= 1'b0;
      r_q       <= '0;
    end else begin
      if (r_free) begin
        r_valid_q <= r_take || lr_inject;
        r_local_q <= lr_inject;
      end
      if (r_take) begin
        r_open_q <= !m_rlast_i;
        r_q.id   <= m_rid_i;
        r_q.data <= m_rdata_i;
        r_q.resp <= m_rresp_i;
        r_q.last <= m_rlast_i;
      end else if (lr_inject) begin
        r_q.id   <= lr_id_q;
        r_q.data <= '0;
        r_q.resp <= AXI_RESP_SLVERR;
        r_q.last <= (lr_left_q == '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lr_busy_q <= 1'b0;
      lr_load_q <= 1'b0;
      lr_id_q   <= '0;
      lr_func_q <= '0;
      lr_left_q <= '0;
    end else begin
      if (ar_answer) begin
        lr_busy_q <= 1'b1;
        lr_load_q <= 1'b1;
        lr_id_q   <= ar_sel.id;
        lr_func_q <= ar_sel.user;
        lr_left_q <= ar_sel.len;
      end else begin
        if (lr_inject) begin
          lr_left_q <= lr_left_q - 1'b1;
          if (lr_left_q == '0) begin
            lr_load_q <= 1'b0;
          end
        end
        if (lr_done) begin
          lr_busy_q <= 1'b0;
        end
      end
    end
  end

  assign fetch_r_o       = r_q;
  assign prp_r_o         = r_q;
  assign dm_r_o          = r_q;
  assign fetch_r_valid_o = r_valid_q && (r_mid == MID_FETCH);
  assign prp_r_valid_o   = r_valid_q && (r_mid == MID_PRP);
  assign dm_r_valid_o    = r_valid_q && (r_mid == MID_DATA);

  // ==========================================================================
  // Write address arbitration
  // ==========================================================================

  logic   [ NUM_WR_SRC-1:0] wr_req;
  logic   [ NUM_WR_SRC-1:0] wr_gnt;
  logic                     wr_last_cpl_q;
  logic                     aw_take;
  logic                     aw_issue;
  logic                     aw_answer;
  axi_a_t                   aw_sel;
  axi_a_t                   aw_q;
  logic                     aw_valid_q;

  // Local write answer
  logic                     lw_busy_q;
  logic                     lw_b_q;
  logic   [     M_ID_W-1:0] lw_id_q;
  func_t                    lw_func_q;
  logic                     lw_done;

  // Granted sources, in AW order, and whether each burst is dropped
  logic   [WFIFO_DEPTH-1:0] wfifo_src_q;
  logic   [WFIFO_DEPTH-1:0] wfifo_drop_q;
  logic   [WFIFO_PTR_W-1:0] wfifo_rd_q;
  logic   [WFIFO_PTR_W-1:0] wfifo_wr_q;
  logic   [  WFIFO_PTR_W:0] wfifo_cnt_q;
  logic                     wfifo_push;
  logic                     wfifo_pop;
  logic                     wfifo_full;
  logic                     wfifo_empty;
  logic                     w_src;
  logic                     w_drop;
  logic                     w_valid;
  logic                     w_last;
  logic                     w_take;

  assign wr_req = {cpl_aw_valid_i, dm_aw_valid_i};

  always_comb begin
    wr_gnt = '0;
    if (wr_req[WR_DM] && wr_req[WR_CPL]) begin
      wr_gnt[WR_DM]  = wr_last_cpl_q;
      wr_gnt[WR_CPL] = !wr_last_cpl_q;
    end else begin
      wr_gnt = wr_req;
    end
  end

  assign wfifo_full     = (wfifo_cnt_q == (WFIFO_PTR_W + 1)'(WFIFO_DEPTH));
  assign wfifo_empty    = (wfifo_cnt_q == '0);
  // Taken only into an empty stage, as on the read side
  assign aw_take        = (|wr_req) && !aw_valid_q && !wfifo_full && !lw_busy_q;
  assign aw_sel         = wr_gnt[WR_CPL] ? cpl_aw_i : dm_aw_i;
  // A write of a fenced function is taken, its data is consumed and
  // dropped, and the mux answers it with one SLVERR response.
  assign aw_issue       = aw_take && !fenced(func_fence_i, aw_sel.user);
  assign aw_answer      = aw_take && fenced(func_fence_i, aw_sel.user);
  assign wfifo_push     = aw_take;

  assign dm_aw_ready_o  = aw_take && wr_gnt[WR_DM];
  assign cpl_aw_ready_o = aw_take && wr_gnt[WR_CPL];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q    <= 1'b0;
      aw_q          <= '0;
      wr_last_cpl_q <= 1'b0;
    end else begin
      if (aw_take) begin
        wr_last_cpl_q <= wr_gnt[WR_CPL];
      end
      if (aw_issue) begin
        aw_valid_q <= 1'b1;
        aw_q       <= aw_sel;
      end else if (m_awready_i) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  assign m_awvalid_o = aw_valid_q;
  assign m_awid_o    = aw_q.id;
  assign m_awaddr_o  = aw_q.addr;
  assign m_awlen_o   = aw_q.len;
  assign m_awsize_o  = AXI_SIZE_32B;
  assign m_awburst_o = AXI_BURST_INCR;
  assign m_awuser_o  = aw_q.user;

  // ==========================================================================
  // Write data, whole bursts in AW order
  // ==========================================================================

  assign w_src   = wfifo_src_q[wfifo_rd_q];
  assign w_drop  = wfifo_drop_q[wfifo_rd_q];
  assign w_valid = !wfifo_empty && (w_src ? cpl_w_valid_i : dm_w_valid_i);
  assign w_last  = w_src ? cpl_w_i.last : dm_w_i.last;
  assign w_take  = !wfifo_empty && (w_drop || m_wready_i);

  assign m_wvalid_o = w_valid && !w_drop;
  assign m_wdata_o  = w_src ? cpl_w_i.data : dm_w_i.data;
  assign m_wstrb_o  = w_src ? cpl_w_i.strb : dm_w_i.strb;
  assign m_wlast_o  = w_last;

  assign dm_w_ready_o  = w_take && !w_src;
  assign cpl_w_ready_o = w_take && w_src;

  assign wfifo_pop = w_valid && w_take && w_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wfifo_src_q  <= '0;
      wfifo_drop_q <= '0;
      wfifo_rd_q   <= '0;
      wfifo_wr_q   <= '0;
      wfifo_cnt_q  <= '0;
    end else begin
      if (wfifo_push) begin
        wfifo_src_q[wfifo_wr_q]  <= wr_gnt[WR_CPL];
        wfifo_drop_q[wfifo_wr_q] <= aw_answer;
        wfifo_wr_q               <= wfifo_wr_q + 1'b1;
      end
      if (wfifo_pop) begin
        wfifo_rd_q <= wfifo_rd_q + 1'b1;
      end
      wfifo_cnt_q <= wfifo_cnt_q + (WFIFO_PTR_W + 1)'(wfifo_push) - (WFIFO_PTR_W + 1)'(wfifo_pop);
    end
  end

  // ==========================================================================
  // Write response routing
  // ==========================================================================
  // The local response of a dropped burst is loaded into the slice once its
  // last beat is consumed, and BREADY is low in that cycle.

  axi_b_t       b_q;
  logic         b_valid_q;
  logic         b_local_q;
  logic         b_dest_ready;
  logic         b_free;
  logic         b_take;
  logic         lw_inject;
  logic   [1:0] b_mid;

  assign b_mid = b_q.id[M_ID_W-1-:2];
  assign b_dest_ready = (b_mid == MID_CPL) ? cpl_b_ready_i
                      : (b_mid == MID_DATA) ? dm_b_ready_i : 1'b1;
  assign b_free = !b_valid_q || b_dest_ready;
  assign lw_inject = lw_b_q && b_free;
  assign m_bready_o = b_free && !lw_b_q;
  assign b_take = m_bvalid_i && m_bready_o;
  assign lw_done = b_valid_q && b_local_q && b_dest_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_local_q <= 1'b0;
      b_q       <= '0;
    end else begin
      if (b_free) begin
        b_valid_q <= b_take || lw_inject;
        b_local_q <= lw_inject;
      end
      if (b_take) begin
        b_q.id   <= m_bid_i;
        b_q.resp <= m_bresp_i;
      end else if (lw_inject) begin
        b_q.id   <= lw_id_q;
        b_q.resp <= AXI_RESP_SLVERR;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lw_busy_q <= 1'b0;
      lw_b_q    <= 1'b0;
      lw_id_q   <= '0;
      lw_func_q <= '0;
    end else begin
      if (aw_answer) begin
        lw_busy_q <= 1'b1;
        lw_id_q   <= aw_sel.id;
        lw_func_q <= aw_sel.user;
      end else if (lw_done) begin
        lw_busy_q <= 1'b0;
      end
      if (wfifo_pop && w_drop) begin
        lw_b_q <= 1'b1;
      end else if (lw_inject) begin
        lw_b_q <= 1'b0;
      end
    end
  end

  assign dm_b_o        = b_q;
  assign cpl_b_o       = b_q;
  assign dm_b_valid_o  = b_valid_q && (b_mid == MID_DATA);
  assign cpl_b_valid_o = b_valid_q && (b_mid == MID_CPL);

  // ==========================================================================
  // Outstanding transactions per function
  // ==========================================================================
  // Responses carry no function, so the function of every ID in flight is
  // kept in a table written at the address handshake. The response events are
  // registered before the table lookup to keep the counters off the port path.

  logic  [ NUM_IDS-1:0][ FUNC_W-1:0] rd_id_func_q;
  logic  [ NUM_IDS-1:0][ FUNC_W-1:0] wr_id_func_q;
  logic  [ NUM_IDS-1:0][        1:0] rd_id_cnt_q;
  logic  [ NUM_IDS-1:0][        1:0] wr_id_cnt_q;
  logic  [NUM_FUNC-1:0][OUTST_W-1:0] rd_cnt_q;
  logic  [NUM_FUNC-1:0][OUTST_W-1:0] wr_cnt_q;

  logic                              ar_fire;
  logic                              aw_fire;
  logic                              r_done;
  logic                              b_done;
  logic                              r_done_q;
  logic                              b_done_q;
  logic  [  M_ID_W-1:0]              r_done_id_q;
  logic  [  M_ID_W-1:0]              b_done_id_q;
  func_t                             r_done_func;
  func_t                             b_done_func;

  assign ar_fire = m_arvalid_o && m_arready_i;
  assign aw_fire = m_awvalid_o && m_awready_i;
  assign r_done = r_take && m_rlast_i;
  assign b_done = b_take;

  assign r_done_func = rd_id_func_q[r_done_id_q];
  assign b_done_func = wr_id_func_q[b_done_id_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_done_q    <= 1'b0;
      b_done_q    <= 1'b0;
      r_done_id_q <= '0;
      b_done_id_q <= '0;
    end else begin
      r_done_q    <= r_done;
      b_done_q    <= b_done;
      r_done_id_q <= m_rid_i;
      b_done_id_q <= m_bid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_id_func_q <= '0;
      wr_id_func_q <= '0;
      rd_id_cnt_q  <= '0;
      wr_id_cnt_q  <= '0;
    end else begin
      for (int unsigned id = 0; id < NUM_IDS; id++) begin
        if (ar_fire && m_arid_o == M_ID_W'(id)) begin
          rd_id_func_q[id] <= m_aruser_o;
        end
        if (aw_fire && m_awid_o == M_ID_W'(id)) begin
          wr_id_func_q[id] <= m_awuser_o;
        end
        rd_id_cnt_q[id] <= rd_id_cnt_q[id]
                         + 2'(ar_fire && m_arid_o == M_ID_W'(id))
                         - 2'(r_done_q && r_done_id_q == M_ID_W'(id));
        wr_id_cnt_q[id] <= wr_id_cnt_q[id]
                         + 2'(aw_fire && m_awid_o == M_ID_W'(id))
                         - 2'(b_done_q && b_done_id_q == M_ID_W'(id));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_cnt_q <= '0;
      wr_cnt_q <= '0;
    end else begin
      for (int unsigned func = 0; func < NUM_FUNC; func++) begin
        rd_cnt_q[func] <= rd_cnt_q[func]
                        + OUTST_W'(ar_fire && m_aruser_o == func_t'(func))
                        - OUTST_W'(r_done_q && r_done_func == func_t'(func));
        wr_cnt_q[func] <= wr_cnt_q[func]
                        + OUTST_W'(aw_fire && m_awuser_o == func_t'(func))
                        - OUTST_W'(b_done_q && b_done_func == func_t'(func));
      end
    end
  end

  // Busy also covers an address held in the output stage, a response still
  // on its way to the counters and a local answer not yet delivered.
  always_comb begin
    for (int unsigned func = 0; func < NUM_FUNC; func++) begin
      dma_busy_o[func] = (rd_cnt_q[func] != '0) || (wr_cnt_q[func] != '0)
                       || (ar_valid_q && ar_q.user == func_t'(func))
                       || (aw_valid_q && aw_q.user == func_t'(func))
                       || (r_done_q && r_done_func == func_t'(func))
                       || (b_done_q && b_done_func == func_t'(func))
                       || (lr_busy_q && lr_func_q == func_t'(func))
                       || (lw_busy_q && lw_func_q == func_t'(func));
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
`ifndef SYNTHESIS
  // A unit checks the fence when it first presents an address, and may then
  // hold its valid even if the fence rises. The mux answers such a request
  // itself, so the unit check is made on the first cycle of each valid only.
  logic                fetch_ar_held_q;
  logic                prp_ar_held_q;
  logic                dm_ar_held_q;
  logic                dm_aw_held_q;
  logic                cpl_aw_held_q;

  // A port address that is new in this cycle was taken in the last one, and
  // its function must not have been fenced then.
  logic                m_ar_held_q;
  logic                m_aw_held_q;
  logic [NUM_FUNC-1:0] fence_q;
  logic                m_ar_fenced;
  logic                m_aw_fenced;
  logic                m_ar_was_fenced;
  logic                m_aw_was_fenced;

  assign m_ar_fenced     = fenced(func_fence_i, m_aruser_o);
  assign m_aw_fenced     = fenced(func_fence_i, m_awuser_o);
  assign m_ar_was_fenced = fenced(fence_q, m_aruser_o);
  assign m_aw_was_fenced = fenced(fence_q, m_awuser_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_ar_held_q <= 1'b0;
      prp_ar_held_q   <= 1'b0;
      dm_ar_held_q    <= 1'b0;
      dm_aw_held_q    <= 1'b0;
      cpl_aw_held_q   <= 1'b0;
      m_ar_held_q     <= 1'b0;
      m_aw_held_q     <= 1'b0;
      fence_q         <= '0;
    end else begin
      fetch_ar_held_q <= fetch_ar_valid_i && !fetch_ar_ready_o;
      prp_ar_held_q   <= prp_ar_valid_i && !prp_ar_ready_o;
      dm_ar_held_q    <= dm_ar_valid_i && !dm_ar_ready_o;
      dm_aw_held_q    <= dm_aw_valid_i && !dm_aw_ready_o;
      cpl_aw_held_q   <= cpl_aw_valid_i && !cpl_aw_ready_o;
      m_ar_held_q     <= m_arvalid_o && !m_arready_i;
      m_aw_held_q     <= m_awvalid_o && !m_awready_i;
      fence_q         <= func_fence_i;
    end
  end

  `HN_ASSERT(a_fetch_ar_fence,
             fetch_ar_valid_i && !fetch_ar_held_q |-> !func_fence_i[fetch_ar_i.user[FIDX_W-1:0]])
  `HN_ASSERT(a_prp_ar_fence,
             prp_ar_valid_i && !prp_ar_held_q |-> !func_fence_i[prp_ar_i.user[FIDX_W-1:0]])
  `HN_ASSERT(a_dm_ar_fence,
             dm_ar_valid_i && !dm_ar_held_q |-> !func_fence_i[dm_ar_i.user[FIDX_W-1:0]])
  `HN_ASSERT(a_dm_aw_fence,
             dm_aw_valid_i && !dm_aw_held_q |-> !func_fence_i[dm_aw_i.user[FIDX_W-1:0]])
  `HN_ASSERT(a_cpl_aw_fence,
             cpl_aw_valid_i && !cpl_aw_held_q |-> !func_fence_i[cpl_aw_i.user[FIDX_W-1:0]])

  // No address enters the port stage for a fenced function
  `HN_ASSERT(a_m_ar_fence, m_arvalid_o && !m_ar_held_q |-> !m_ar_was_fenced)
  `HN_ASSERT(a_m_aw_fence, m_awvalid_o && !m_aw_held_q |-> !m_aw_was_fenced)
  // A fenced function at the handshake was already in the stage at the rise
  `HN_ASSERT(a_m_ar_fire_fence, ar_fire && m_ar_fenced |-> m_ar_held_q || !m_ar_was_fenced)
  `HN_ASSERT(a_m_aw_fire_fence, aw_fire && m_aw_fenced |-> m_aw_held_q || !m_aw_was_fenced)
`endif

  // Local answers
  `HN_ASSERT(a_lr_between_bursts, lr_inject |-> !r_open_q && !r_take)
  `HN_ASSERT(a_lr_one, ar_answer |-> !lr_busy_q)
  `HN_ASSERT(a_lw_one, aw_answer |-> !lw_busy_q)
  `HN_ASSERT(a_lw_drop, wfifo_pop && w_drop |-> lw_busy_q && !lw_b_q)
  `HN_ASSERT(a_lr_busy, lr_busy_q |-> dma_busy_o[lr_func_q[FIDX_W-1:0]])
  `HN_ASSERT(a_lw_busy, lw_busy_q |-> dma_busy_o[lw_func_q[FIDX_W-1:0]])
  `HN_ASSERT(a_no_drop_to_port, m_wvalid_o |-> !w_drop)

  // Burst rules
  `HN_ASSERT(a_ar_len, m_arvalid_o |-> m_arlen_o <= AXI_MAX_LEN)
  `HN_ASSERT(a_aw_len, m_awvalid_o |-> m_awlen_o <= AXI_MAX_LEN)
  `HN_ASSERT(a_ar_4k, m_arvalid_o |-> ({1'b0, m_araddr_o[11:5]} + {1'b0, m_arlen_o}) < 9'd128)
  `HN_ASSERT(a_aw_4k, m_awvalid_o |-> ({1'b0, m_awaddr_o[11:5]} + {1'b0, m_awlen_o}) < 9'd128)
  `HN_ASSERT(a_ar_func, m_arvalid_o |-> {1'b0, m_aruser_o} < (M_USER_W + 1)'(NUM_FUNC))
  `HN_ASSERT(a_aw_func, m_awvalid_o |-> {1'b0, m_awuser_o} < (M_USER_W + 1)'(NUM_FUNC))

  // Response IDs
  `HN_ASSERT(a_r_mid, m_rvalid_i |-> m_rid_i[M_ID_W-1-:2] != 2'b11)
  `HN_ASSERT(a_b_mid, m_bvalid_i |-> m_bid_i[M_ID_W-1-:2] inside {MID_DATA, MID_CPL})
  `HN_ASSERT(a_r_known_id,
             m_rvalid_i |-> rd_id_cnt_q[m_rid_i] != '0 || (ar_fire && m_arid_o == m_rid_i))
  `HN_ASSERT(a_b_known_id,
             m_bvalid_i |-> wr_id_cnt_q[m_bid_i] != '0 || (aw_fire && m_awid_o == m_bid_i))

  // One function per ID in flight, and no counter wraps
  `HN_ASSERT(a_ar_id_func,
             ar_fire && rd_id_cnt_q[m_arid_o] != '0 |-> rd_id_func_q[m_arid_o] == m_aruser_o)
  `HN_ASSERT(a_aw_id_func,
             aw_fire && wr_id_cnt_q[m_awid_o] != '0 |-> wr_id_func_q[m_awid_o] == m_awuser_o)
  `HN_ASSERT(a_rd_id_cnt, ar_fire |-> rd_id_cnt_q[m_arid_o] != 2'd3)
  `HN_ASSERT(a_wr_id_cnt, aw_fire |-> wr_id_cnt_q[m_awid_o] != 2'd3)
  `HN_ASSERT(a_rd_cnt, ar_fire |-> rd_cnt_q[m_aruser_o] != '1)
  `HN_ASSERT(a_wr_cnt, aw_fire |-> wr_cnt_q[m_awuser_o] != '1)
  `HN_ASSERT(a_rd_cnt_under, r_done_q |-> rd_cnt_q[r_done_func] != '0)
  `HN_ASSERT(a_wr_cnt_under, b_done_q |-> wr_cnt_q[b_done_func] != '0)

  // Write FIFO
  `HN_ASSERT(a_wfifo_overflow, wfifo_push |-> !wfifo_full)
  `HN_ASSERT(a_wfifo_underflow, wfifo_pop |-> !wfifo_empty)

  // Handshakes
  `HN_ASSERT_HANDSHAKE(a_m_ar_hs, m_arvalid_o, m_arready_i, {m_arid_o, m_araddr_o, m_arlen_o,
                                                             m_aruser_o})
  `HN_ASSERT_HANDSHAKE(a_m_aw_hs, m_awvalid_o, m_awready_i, {m_awid_o, m_awaddr_o, m_awlen_o,
                                                             m_awuser_o})
  `HN_ASSERT_HANDSHAKE(a_fetch_r_hs, fetch_r_valid_o, fetch_r_ready_i, fetch_r_o)
  `HN_ASSERT_HANDSHAKE(a_prp_r_hs, prp_r_valid_o, prp_r_ready_i, prp_r_o)
  `HN_ASSERT_HANDSHAKE(a_dm_r_hs, dm_r_valid_o, dm_r_ready_i, dm_r_o)
  `HN_ASSERT_HANDSHAKE(a_dm_b_hs, dm_b_valid_o, dm_b_ready_i, dm_b_o)
  `HN_ASSERT_HANDSHAKE(a_cpl_b_hs, cpl_b_valid_o, cpl_b_ready_i, cpl_b_o)
  `HN_ASSERT_KNOWN(a_arvalid_known, m_arvalid_o)
  `HN_ASSERT_KNOWN(a_awvalid_known, m_awvalid_o)
  `HN_ASSERT_KNOWN(a_wvalid_known, m_wvalid_o)
  `HN_ASSERT_KNOWN(a_dma_busy_known, dma_busy_o)

  `HN_COVER(c_ar_contend, &rd_req)
  `HN_COVER(c_aw_contend, &wr_req)
  `HN_COVER(c_ar_answer, ar_answer)
  `HN_COVER(c_aw_answer, aw_answer)
  `HN_COVER(c_lr_behind_burst, lr_load_q && r_open_q)
  /* verilator lint_on SYNCASYNCNET */

endmodule
