// ============================================================================
// hn_axi_master_mux_outst.sv : host transactions outstanding per function
// ============================================================================

`include "hn_assert.svh"

module hn_axi_master_mux_outst
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Address handshakes at the port
    input logic [  M_ID_W-1:0] m_arid_i,
    input logic [M_USER_W-1:0] m_aruser_i,
    input logic                m_arvalid_i,
    input logic                m_arready_i,
    input logic [  M_ID_W-1:0] m_awid_i,
    input logic [M_USER_W-1:0] m_awuser_i,
    input logic                m_awvalid_i,
    input logic                m_awready_i,

    // Last responses at the port
    input logic [M_ID_W-1:0] m_rid_i,
    input logic              m_rvalid_i,
    input logic              r_done_i,
    input logic [M_ID_W-1:0] m_bid_i,
    input logic              m_bvalid_i,
    input logic              b_done_i,

    // Local answers in progress
    input logic  lr_busy_i,
    input func_t lr_func_i,
    input logic  lw_busy_i,
    input func_t lw_func_i,

    output logic [NUM_FUNC-1:0] dma_busy_o
);

  localparam int unsigned NUM_IDS = 1 << M_ID_W;
  localparam int unsigned OUTST_W = 8;

  // ==========================================================================
  // ID tables and counters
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
  logic                              r_done_q;
  logic                              b_done_q;
  logic  [  M_ID_W-1:0]              r_done_id_q;
  logic  [  M_ID_W-1:0]              b_done_id_q;
  func_t                             r_done_func;
  func_t                             b_done_func;

  assign ar_fire = m_arvalid_i && m_arready_i;
  assign aw_fire = m_awvalid_i && m_awready_i;

  assign r_done_func = rd_id_func_q[r_done_id_q];
  assign b_done_func = wr_id_func_q[b_done_id_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_done_q    <= 1'b0;
      b_done_q    <= 1'b0;
      r_done_id_q <= '0;
      b_done_id_q <= '0;
    end else begin
      r_done_q    <= r_done_i;
      b_done_q    <= b_done_i;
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
        if (ar_fire && m_arid_i == M_ID_W'(id)) begin
          rd_id_func_q[id] <= m_aruser_i;
        end
        if (aw_fire && m_awid_i == M_ID_W'(id)) begin
          wr_id_func_q[id] <= m_awuser_i;
        end
        rd_id_cnt_q[id] <= rd_id_cnt_q[id]
                         + 2'(ar_fire && m_arid_i == M_ID_W'(id))
                         - 2'(r_done_q && r_done_id_q == M_ID_W'(id));
        wr_id_cnt_q[id] <= wr_id_cnt_q[id]
                         + 2'(aw_fire && m_awid_i == M_ID_W'(id))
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
                        + OUTST_W'(ar_fire && m_aruser_i == func_t'(func))
                        - OUTST_W'(r_done_q && r_done_func == func_t'(func));
        wr_cnt_q[func] <= wr_cnt_q[func]
                        + OUTST_W'(aw_fire && m_awuser_i == func_t'(func))
                        - OUTST_W'(b_done_q && b_done_func == func_t'(func));
      end
    end
  end

  // ==========================================================================
  // Busy
  // ==========================================================================
  // Busy also covers an address held in the output stage, a response still
  // on its way to the counters and a local answer not yet delivered.

  always_comb begin
    for (int unsigned func = 0; func < NUM_FUNC; func++) begin
      dma_busy_o[func] = (rd_cnt_q[func] != '0) || (wr_cnt_q[func] != '0)
                       || (m_arvalid_i && m_aruser_i == func_t'(func))
                       || (m_awvalid_i && m_awuser_i == func_t'(func))
                       || (r_done_q && r_done_func == func_t'(func))
                       || (b_done_q && b_done_func == func_t'(func))
                       || (lr_busy_i && lr_func_i == func_t'(func))
                       || (lw_busy_i && lw_func_i == func_t'(func));
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  // Response IDs
  `HN_ASSERT(a_r_known_id,
             m_rvalid_i |-> rd_id_cnt_q[m_rid_i] != '0 || (ar_fire && m_arid_i == m_rid_i))
  `HN_ASSERT(a_b_known_id,
             m_bvalid_i |-> wr_id_cnt_q[m_bid_i] != '0 || (aw_fire && m_awid_i == m_bid_i))

  // One function per ID in flight, and no counter wraps
  `HN_ASSERT(a_ar_id_func,
             ar_fire && rd_id_cnt_q[m_arid_i] != '0 |-> rd_id_func_q[m_arid_i] == m_aruser_i)
  `HN_ASSERT(a_aw_id_func,
             aw_fire && wr_id_cnt_q[m_awid_i] != '0 |-> wr_id_func_q[m_awid_i] == m_awuser_i)
  `HN_ASSERT(a_rd_id_cnt, ar_fire |-> rd_id_cnt_q[m_arid_i] != 2'd3)
  `HN_ASSERT(a_wr_id_cnt, aw_fire |-> wr_id_cnt_q[m_awid_i] != 2'd3)
  `HN_ASSERT(a_rd_cnt, ar_fire |-> rd_cnt_q[m_aruser_i] != '1)
  `HN_ASSERT(a_wr_cnt, aw_fire |-> wr_cnt_q[m_awuser_i] != '1)
  `HN_ASSERT(a_rd_cnt_under, r_done_q |-> rd_cnt_q[r_done_func] != '0)
  `HN_ASSERT(a_wr_cnt_under, b_done_q |-> wr_cnt_q[b_done_func] != '0)
  `HN_ASSERT_KNOWN(a_dma_busy_known, dma_busy_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
