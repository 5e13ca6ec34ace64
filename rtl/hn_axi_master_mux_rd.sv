// ============================================================================
// hn_axi_master_mux_rd.sv : host master read arbitration and routing
// ============================================================================

`include "hn_assert.svh"

module hn_axi_master_mux_rd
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

    // Host master read channels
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

    input logic [NUM_FUNC-1:0] func_fence_i,

    // Activity for the outstanding counters
    output logic  r_done_o,
    output logic  lr_busy_o,
    output func_t lr_func_o
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int unsigned NUM_RD_SRC = 3;
  localparam int unsigned RD_FETCH = 0;
  localparam int unsigned RD_PRP = 1;
  localparam int unsigned RD_DM = 2;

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
  logic                    ar_sel_fenced;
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
  assign ar_sel_fenced = func_fenced(NUM_FUNC_MAX'(func_fence_i), ar_sel.user, NUM_FUNC);
  assign ar_issue      = ar_take && !ar_sel_fenced;
  assign ar_answer     = ar_take && ar_sel_fenced;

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

  assign r_done_o  = r_take && m_rlast_i;
  assign lr_busy_o = lr_busy_q;
  assign lr_func_o = lr_func_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
`ifndef SYNTHESIS
  hn_axi_master_mux_fence #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_SRC (NUM_RD_SRC)
  ) u_ar_fence (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .src_valid_i (rd_req),
      .src_ready_i ({dm_ar_ready_o, prp_ar_ready_o, fetch_ar_ready_o}),
      .src_func_i  ({dm_ar_i.user, prp_ar_i.user, fetch_ar_i.user}),
      .port_valid_i(m_arvalid_o),
      .port_ready_i(m_arready_i),
      .port_func_i (m_aruser_o),
      .func_fence_i(func_fence_i)
  );
`endif

  // Local answers
  `HN_ASSERT(a_lr_between_bursts, lr_inject |-> !r_open_q && !r_take)
  `HN_ASSERT(a_lr_one, ar_answer |-> !lr_busy_q)

  // Burst rules
  `HN_ASSERT(a_ar_len, m_arvalid_o |-> m_arlen_o <= AXI_MAX_LEN)
  `HN_ASSERT(a_ar_4k, m_arvalid_o |-> ({1'b0, m_araddr_o[11:5]} + {1'b0, m_arlen_o}) < 9'd128)
  `HN_ASSERT(a_ar_func, m_arvalid_o |-> {1'b0, m_aruser_o} < (M_USER_W + 1)'(NUM_FUNC))
  `HN_ASSERT(a_r_mid, m_rvalid_i |-> m_rid_i[M_ID_W-1-:2] != 2'b11)

  // Handshakes
  `HN_ASSERT_HANDSHAKE(a_m_ar_hs, m_arvalid_o, m_arready_i, {m_arid_o, m_araddr_o, m_arlen_o,
                                                             m_aruser_o})
  `HN_ASSERT_HANDSHAKE(a_fetch_r_hs, fetch_r_valid_o, fetch_r_ready_i, fetch_r_o)
  `HN_ASSERT_HANDSHAKE(a_prp_r_hs, prp_r_valid_o, prp_r_ready_i, prp_r_o)
  `HN_ASSERT_HANDSHAKE(a_dm_r_hs, dm_r_valid_o, dm_r_ready_i, dm_r_o)
  `HN_ASSERT_KNOWN(a_arvalid_known, m_arvalid_o)

  `HN_COVER(c_ar_contend, &rd_req)
  `HN_COVER(c_ar_answer, ar_answer)
  `HN_COVER(c_lr_behind_burst, lr_load_q && r_open_q)
  /* verilator lint_on SYNCASYNCNET */

endmodule
