// ============================================================================
// hn_axi_master_mux_rd.sv : host master read arbitration and routing
// ============================================================================

`include "hn_assert.svh"

module hn_axi_master_mux_rd
  import hn_pkg::*;
#(
    parameter  int unsigned NUM_FUNC   = 64,
    localparam int unsigned NUM_RD_SRC = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Readers: SQE fetch, PRP lists, data
    input  axi_a_t [NUM_RD_SRC-1:0] src_ar_i,
    input  logic   [NUM_RD_SRC-1:0] src_ar_valid_i,
    output logic   [NUM_RD_SRC-1:0] src_ar_ready_o,
    output axi_r_t                  src_r_o,
    output logic   [NUM_RD_SRC-1:0] src_r_valid_o,
    input  logic   [NUM_RD_SRC-1:0] src_r_ready_i,

    // Host master read channels
    output axi_a_t m_ar_o,
    output logic   m_arvalid_o,
    input  logic   m_arready_i,
    input  axi_r_t m_r_i,
    input  logic   m_rvalid_i,
    output logic   m_rready_o,

    input logic [NUM_FUNC-1:0] func_fence_i,

    // Activity for the outstanding counters
    output logic  r_done_o,
    output logic  lr_busy_o,
    output func_t lr_func_o
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int unsigned RD_FETCH = 0;
  localparam int unsigned RD_PRP = 1;
  localparam int unsigned RD_DM = 2;

  // ==========================================================================
  // Read address arbitration
  // ==========================================================================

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

  assign rd_req = src_ar_valid_i;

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
        ar_sel = src_ar_i[src];
      end
    end
  end

  // The fence is checked here, where the address enters the port stage. A
  // read of a fenced function is still taken from its unit, so no unit has
  // to withdraw a valid, and is answered by the mux with SLVERR beats.
  assign ar_sel_fenced  = func_fenced(NUM_FUNC_MAX'(func_fence_i), ar_sel.user, NUM_FUNC);
  assign ar_issue       = ar_take && !ar_sel_fenced;
  assign ar_answer      = ar_take && ar_sel_fenced;

  assign src_ar_ready_o = ar_take ? rd_gnt : '0;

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
  assign m_ar_o      = ar_q;

  // ==========================================================================
  // Read data routing
  // ==========================================================================
  // One register slice. Every reader reserved its landing space before its
  // AR, so the slice drains at once in normal operation. The beats of a
  // local answer are loaded into the same slice between host bursts, and
  // RREADY is low while they are.

  axi_r_t       r_q;
  logic         run_q;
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
      MID_FETCH: r_dest_ready = src_r_ready_i[RD_FETCH];
      MID_PRP:   r_dest_ready = src_r_ready_i[RD_PRP];
      MID_DATA:  r_dest_ready = src_r_ready_i[RD_DM];
      default:   r_dest_ready = 1'b1;
    endcase
  end

  assign r_free     = !r_valid_q || r_dest_ready;
  assign lr_inject  = lr_load_q && !r_open_q && r_free;
  // RREADY stays low in reset and in the first cycle after it
  assign m_rready_o = run_q && r_free && !(lr_load_q && !r_open_q);
  assign r_take     = m_rvalid_i && m_rready_o;
  assign lr_done    = r_valid_q && r_local_q && r_q.last && r_dest_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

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
        r_open_q <= !m_r_i.last;
        r_q      <= m_r_i;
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

  assign src_r_o                 = r_q;
  assign src_r_valid_o[RD_FETCH] = r_valid_q && (r_mid == MID_FETCH);
  assign src_r_valid_o[RD_PRP]   = r_valid_q && (r_mid == MID_PRP);
  assign src_r_valid_o[RD_DM]    = r_valid_q && (r_mid == MID_DATA);

  assign r_done_o                = r_take && m_r_i.last;
  assign lr_busy_o               = lr_busy_q;
  assign lr_func_o               = lr_func_q;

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
      .src_ready_i (src_ar_ready_o),
      .src_func_i  ({src_ar_i[RD_DM].user, src_ar_i[RD_PRP].user, src_ar_i[RD_FETCH].user}),
      .port_valid_i(m_arvalid_o),
      .port_ready_i(m_arready_i),
      .port_func_i (m_ar_o.user),
      .func_fence_i(func_fence_i)
  );
`endif

  // Local answers
  `HN_ASSERT(a_lr_between_bursts, lr_inject |-> !r_open_q && !r_take)
  `HN_ASSERT(a_lr_one, ar_answer |-> !lr_busy_q)

  // Burst rules
  `HN_ASSERT(a_ar_len, m_arvalid_o |-> m_ar_o.len <= AXI_MAX_LEN)
  `HN_ASSERT(a_ar_4k, m_arvalid_o |-> ({1'b0, m_ar_o.addr[11:5]} + {1'b0, m_ar_o.len}) < 9'd128)
  `HN_ASSERT(a_ar_func, m_arvalid_o |-> {1'b0, m_ar_o.user} < (M_USER_W + 1)'(NUM_FUNC))
  `HN_ASSERT(a_r_mid, m_rvalid_i |-> m_r_i.id[M_ID_W-1-:2] != 2'b11)

  // Handshakes
  `HN_ASSERT_HANDSHAKE(a_m_ar_hs, m_arvalid_o, m_arready_i, m_ar_o)
  `HN_ASSERT_HANDSHAKE(a_fetch_r_hs, src_r_valid_o[RD_FETCH], src_r_ready_i[RD_FETCH], src_r_o)
  `HN_ASSERT_HANDSHAKE(a_prp_r_hs, src_r_valid_o[RD_PRP], src_r_ready_i[RD_PRP], src_r_o)
  `HN_ASSERT_HANDSHAKE(a_dm_r_hs, src_r_valid_o[RD_DM], src_r_ready_i[RD_DM], src_r_o)
  `HN_ASSERT_KNOWN(a_arvalid_known, m_arvalid_o)

  `HN_COVER(c_ar_contend, &rd_req)
  `HN_COVER(c_ar_answer, ar_answer)
  `HN_COVER(c_lr_behind_burst, lr_load_q && r_open_q)
  /* verilator lint_on SYNCASYNCNET */

endmodule
