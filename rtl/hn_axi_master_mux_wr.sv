// ============================================================================
// hn_axi_master_mux_wr.sv : host master write arbitration and routing
// ============================================================================

`include "hn_assert.svh"

module hn_axi_master_mux_wr
  import hn_pkg::*;
#(
    parameter  int unsigned NUM_FUNC   = 64,
    localparam int unsigned NUM_WR_SRC = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Writers: data, CQEs
    input  axi_a_t [NUM_WR_SRC-1:0] src_aw_i,
    input  logic   [NUM_WR_SRC-1:0] src_aw_valid_i,
    output logic   [NUM_WR_SRC-1:0] src_aw_ready_o,
    input  axi_w_t [NUM_WR_SRC-1:0] src_w_i,
    input  logic   [NUM_WR_SRC-1:0] src_w_valid_i,
    output logic   [NUM_WR_SRC-1:0] src_w_ready_o,
    output axi_b_t                  src_b_o,
    output logic   [NUM_WR_SRC-1:0] src_b_valid_o,
    input  logic   [NUM_WR_SRC-1:0] src_b_ready_i,

    // Host master write channels
    output axi_a_t m_aw_o,
    output logic   m_awvalid_o,
    input  logic   m_awready_i,
    output axi_w_t m_w_o,
    output logic   m_wvalid_o,
    input  logic   m_wready_i,
    input  axi_b_t m_b_i,
    input  logic   m_bvalid_i,
    output logic   m_bready_o,

    input logic [NUM_FUNC-1:0] func_fence_i,

    // Activity for the outstanding counters
    output logic  b_done_o,
    output logic  lw_busy_o,
    output func_t lw_func_o
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int unsigned WR_DM = 0;
  localparam int unsigned WR_CPL = 1;

  localparam int unsigned WFIFO_DEPTH = 4;
  localparam int unsigned WFIFO_CNT_W = $clog2(WFIFO_DEPTH + 1);

  // Source of a granted burst, and whether its data is dropped
  typedef struct packed {
    logic src;
    logic drop;
  } worder_t;

  // ==========================================================================
  // Write address arbitration
  // ==========================================================================

  logic    [ NUM_WR_SRC-1:0] wr_req;
  logic    [ NUM_WR_SRC-1:0] wr_gnt;
  logic                      wr_last_cpl_q;
  logic                      aw_take;
  logic                      aw_issue;
  logic                      aw_answer;
  logic                      aw_sel_fenced;
  axi_a_t                    aw_sel;
  axi_a_t                    aw_q;
  logic                      aw_valid_q;

  // Local write answer
  logic                      lw_busy_q;
  logic                      lw_b_q;
  logic    [     M_ID_W-1:0] lw_id_q;
  func_t                     lw_func_q;
  logic                      lw_done;

  // Granted sources in AW order
  worder_t                   wfifo_in;
  worder_t                   wfifo_head;
  logic                      wfifo_push;
  logic                      wfifo_pop;
  logic                      wfifo_full;
  logic                      wfifo_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [WFIFO_CNT_W-1:0] wfifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      w_src;
  logic                      w_drop;
  logic                      w_valid;
  logic                      w_last;
  logic                      w_take;

  assign wr_req = src_aw_valid_i;

  always_comb begin
    wr_gnt = '0;
    if (wr_req[WR_DM] && wr_req[WR_CPL]) begin
      wr_gnt[WR_DM]  = wr_last_cpl_q;
      wr_gnt[WR_CPL] = !wr_last_cpl_q;
    end else begin
      wr_gnt = wr_req;
    end
  end

  // Taken only into an empty stage, as on the read side
  assign aw_take        = (|wr_req) && !aw_valid_q && !wfifo_full && !lw_busy_q;
  assign aw_sel         = wr_gnt[WR_CPL] ? src_aw_i[WR_CPL] : src_aw_i[WR_DM];

  // A write of a fenced function is taken, its data is consumed and
  // dropped, and the mux answers it with one SLVERR response.
  assign aw_sel_fenced  = func_fenced(NUM_FUNC_MAX'(func_fence_i), aw_sel.user, NUM_FUNC);
  assign aw_issue       = aw_take && !aw_sel_fenced;
  assign aw_answer      = aw_take && aw_sel_fenced;

  assign src_aw_ready_o = aw_take ? wr_gnt : '0;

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
  assign m_aw_o      = aw_q;

  // ==========================================================================
  // Write data, whole bursts in AW order
  // ==========================================================================

  assign wfifo_push  = aw_take;
  assign wfifo_in    = '{src: wr_gnt[WR_CPL], drop: aw_answer};

  hn_fifo #(
      .DEPTH(WFIFO_DEPTH),
      .WIDTH($bits(worder_t))
  ) u_wfifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wfifo_push),
      .data_i (wfifo_in),
      .pop_i  (wfifo_pop),
      .data_o (wfifo_head),
      .empty_o(wfifo_empty),
      .full_o (wfifo_full),
      .count_o(wfifo_count)
  );

  assign w_src                 = wfifo_head.src;
  assign w_drop                = wfifo_head.drop;
  assign w_valid               = !wfifo_empty && src_w_valid_i[w_src];
  assign w_last                = src_w_i[w_src].last;
  assign w_take                = !wfifo_empty && (w_drop || m_wready_i);

  assign m_wvalid_o            = w_valid && !w_drop;
  assign m_w_o                 = src_w_i[w_src];

  assign src_w_ready_o[WR_DM]  = w_take && !w_src;
  assign src_w_ready_o[WR_CPL] = w_take && w_src;

  assign wfifo_pop             = w_valid && w_take && w_last;

  // ==========================================================================
  // Write response routing
  // ==========================================================================
  // The local response of a dropped burst is loaded into the slice once its
  // last beat is consumed, and BREADY is low in that cycle.

  axi_b_t       b_q;
  logic         run_q;
  logic         b_valid_q;
  logic         b_local_q;
  logic         b_dest_ready;
  logic         b_free;
  logic         b_take;
  logic         lw_inject;
  logic   [1:0] b_mid;

  assign b_mid = b_q.id[M_ID_W-1-:2];
  assign b_dest_ready = (b_mid == MID_CPL) ? src_b_ready_i[WR_CPL]
                      : (b_mid == MID_DATA) ? src_b_ready_i[WR_DM] : 1'b1;
  assign b_free = !b_valid_q || b_dest_ready;
  assign lw_inject = lw_b_q && b_free;
  // BREADY stays low in reset and in the first cycle after it
  assign m_bready_o = run_q && b_free && !lw_b_q;
  assign b_take = m_bvalid_i && m_bready_o;
  assign lw_done = b_valid_q && b_local_q && b_dest_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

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
        b_q <= m_b_i;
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

  assign src_b_o               = b_q;
  assign src_b_valid_o[WR_DM]  = b_valid_q && (b_mid == MID_DATA);
  assign src_b_valid_o[WR_CPL] = b_valid_q && (b_mid == MID_CPL);

  assign b_done_o              = b_take;
  assign lw_busy_o             = lw_busy_q;
  assign lw_func_o             = lw_func_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
`ifndef SYNTHESIS
  hn_axi_master_mux_fence #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_SRC (NUM_WR_SRC)
  ) u_aw_fence (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .src_valid_i (wr_req),
      .src_ready_i (src_aw_ready_o),
      .src_func_i  ({src_aw_i[WR_CPL].user, src_aw_i[WR_DM].user}),
      .port_valid_i(m_awvalid_o),
      .port_ready_i(m_awready_i),
      .port_func_i (m_aw_o.user),
      .func_fence_i(func_fence_i)
  );
`endif

  // Local answers
  `HN_ASSERT(a_lw_one, aw_answer |-> !lw_busy_q)
  `HN_ASSERT(a_lw_drop, wfifo_pop && w_drop |-> lw_busy_q && !lw_b_q)
  `HN_ASSERT(a_no_drop_to_port, m_wvalid_o |-> !w_drop)

  // Burst rules
  `HN_ASSERT(a_aw_len, m_awvalid_o |-> m_aw_o.len <= AXI_MAX_LEN)
  `HN_ASSERT(a_aw_4k, m_awvalid_o |-> ({1'b0, m_aw_o.addr[11:5]} + {1'b0, m_aw_o.len}) < 9'd128)
  `HN_ASSERT(a_aw_func, m_awvalid_o |-> {1'b0, m_aw_o.user} < (M_USER_W + 1)'(NUM_FUNC))
  `HN_ASSERT(a_b_mid, m_bvalid_i |-> m_b_i.id[M_ID_W-1-:2] inside {MID_DATA, MID_CPL})

  // Write order FIFO
  `HN_ASSERT(a_wfifo_overflow, wfifo_push |-> !wfifo_full)
  `HN_ASSERT(a_wfifo_underflow, wfifo_pop |-> !wfifo_empty)

  // Handshakes
  `HN_ASSERT_HANDSHAKE(a_m_aw_hs, m_awvalid_o, m_awready_i, m_aw_o)
  `HN_ASSERT_HANDSHAKE(a_dm_b_hs, src_b_valid_o[WR_DM], src_b_ready_i[WR_DM], src_b_o)
  `HN_ASSERT_HANDSHAKE(a_cpl_b_hs, src_b_valid_o[WR_CPL], src_b_ready_i[WR_CPL], src_b_o)
  `HN_ASSERT_KNOWN(a_awvalid_known, m_awvalid_o)
  `HN_ASSERT_KNOWN(a_wvalid_known, m_wvalid_o)

  `HN_COVER(c_aw_contend, &wr_req)
  `HN_COVER(c_aw_answer, aw_answer)
  /* verilator lint_on SYNCASYNCNET */

endmodule
