// ============================================================================
// hn_fw_regs_cfg.sv : firmware settings registers and apply channels
// ============================================================================

`include "hn_assert.svh"

module hn_fw_regs_cfg
  import hn_pkg::*;
  import hn_fw_regs_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64,
    parameter int unsigned NUM_TAGS = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    // Register access
    input  logic                  setup_i,
    input  reg_e                  rreg_i,
    output logic [APB_DATA_W-1:0] rdata_o,
    input  reg_e                  wreg_i,
    input  logic [APB_DATA_W-1:0] wdata_i,
    input  logic                  wr_i,
    input  logic                  post_i,
    input  logic                  done_i,
    output logic                  apply_wait_o,
    output logic                  apply_valid_o,

    // Settings
    output arb_cfg_t                          arb_cfg_o,
    output logic                              arb_cfg_valid_o,
    input  logic                              arb_cfg_ready_i,
    output tag_cfg_t                          tag_cfg_o,
    output logic                              tag_cfg_valid_o,
    input  logic                              tag_cfg_ready_i,
    output logic          [             31:0] timeout_o,
    output logic          [FETCH_LIMIT_W-1:0] fetch_func_limit_o,
    output logic          [FETCH_LIMIT_W-1:0] fetch_sq_limit_o,
    output logic          [ READ_LIMIT_W-1:0] read_func_limit_o,
    output coal_cfg_t                         coal_cfg_o,
    output logic                              coal_cfg_valid_o,
    input  logic                              coal_cfg_ready_i,
    output park_cap_cfg_t                     park_cap_cfg_o,
    output logic                              park_cap_cfg_valid_o,
    input  logic                              park_cap_cfg_ready_i,
    output pwr_cfg_t                          pwr_cfg_o,
    output ps_cfg_t                           ps_cfg_o,
    output logic                              ps_cfg_valid_o,
    input  logic                              ps_cfg_ready_i,

    // Status for read-back
    input logic [NUM_FUNC-1:0]      func_online_i,
    input logic [NUM_FUNC-1:0]      func_rdy_i,
    input logic [NUM_FUNC-1:0][4:0] func_ps_i
);

  localparam int unsigned FIDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned NUM_APPLY = 5;

  // ==========================================================================
  // Signals
  // ==========================================================================

  func_t                         func_sel_q;
  logic      [              7:0] arb_weight_q;
  logic      [              2:0] arb_burst_q;
  logic      [              7:0] arb_lpw_q;
  logic      [              7:0] arb_mpw_q;
  logic      [              7:0] arb_hpw_q;
  logic      [             10:0] tag_limit_q;
  park_cnt_t                     park_cap_q;
  logic      [              7:0] coal_thr_q;
  logic      [              7:0] coal_time_q;
  logic      [              4:0] ps_q;
  logic      [             31:0] timeout_q;
  logic      [             15:0] pwr_idle_q;
  logic                          apst_en_q;
  logic      [             31:0] apst_idle_q;
  logic      [FETCH_LIMIT_W-1:0] fetch_func_limit_q;
  logic      [FETCH_LIMIT_W-1:0] fetch_sq_limit_q;
  logic      [ READ_LIMIT_W-1:0] read_func_limit_q;
  logic      [    NUM_APPLY-1:0] apply_sent_q;
  logic      [    NUM_APPLY-1:0] apply_want;
  logic      [    NUM_APPLY-1:0] apply_want_q;
  logic      [    NUM_APPLY-1:0] apply_ready;
  logic      [    NUM_APPLY-1:0] apply_valid;
  logic      [             63:0] online_all;
  logic      [             63:0] rdy_all;
  logic      [       FIDX_W-1:0] sel_idx;

  // ==========================================================================
  // Read data
  // ==========================================================================

  assign online_all = 64'(func_online_i);
  assign rdy_all    = 64'(func_rdy_i);
  assign sel_idx    = FIDX_W'(func_sel_q);

  always_comb begin
    rdata_o = '0;
    unique case (rreg_i)
      R_FUNC_SEL:  rdata_o = 32'(func_sel_q);
      R_ARB_CFG: begin
        rdata_o[hn_regs_pkg::ARB_WEIGHT_LSB+:8]                       = arb_weight_q;
        rdata_o[hn_regs_pkg::ARB_BURST_LSB+:hn_regs_pkg::ARB_BURST_W] = arb_burst_q;
      end
      R_ARB_PRIO: begin
        rdata_o[hn_regs_pkg::ARB_LPW_LSB+:8] = arb_lpw_q;
        rdata_o[hn_regs_pkg::ARB_MPW_LSB+:8] = arb_mpw_q;
        rdata_o[hn_regs_pkg::ARB_HPW_LSB+:8] = arb_hpw_q;
      end
      R_TAG_LIMIT: rdata_o = 32'(tag_limit_q);
      R_PARK_CAP:  rdata_o = 32'(park_cap_q);
      R_COAL_CFG: begin
        rdata_o[hn_regs_pkg::COAL_THR_LSB+:8]  = coal_thr_q;
        rdata_o[hn_regs_pkg::COAL_TIME_LSB+:8] = coal_time_q;
      end
      R_PS_SET:    rdata_o = 32'(ps_q);
      R_FUNC_STATE: begin
        if (32'(func_sel_q) < NUM_FUNC) begin
          rdata_o[hn_regs_pkg::STATE_ONLINE_BIT]                = func_online_i[sel_idx];
          rdata_o[hn_regs_pkg::STATE_RDY_BIT]                   = func_rdy_i[sel_idx];
          rdata_o[hn_regs_pkg::STATE_PS_LSB+:hn_regs_pkg::PS_W] = func_ps_i[sel_idx];
        end
      end
      R_TIMEOUT:   rdata_o = timeout_q;
      R_PWR_IDLE: begin
        rdata_o[hn_regs_pkg::PWR_IDLE_LSB+:hn_regs_pkg::PWR_IDLE_W] = pwr_idle_q;
        rdata_o[hn_regs_pkg::PWR_APST_EN_BIT]                       = apst_en_q;
      end
      R_PWR_APST:  rdata_o = apst_idle_q;
      R_ONLINE_LO: rdata_o = online_all[31:0];
      R_ONLINE_HI: rdata_o = online_all[63:32];
      R_RDY_LO:    rdata_o = rdy_all[31:0];
      R_RDY_HI:    rdata_o = rdy_all[63:32];
      R_SLOT_LIMIT: begin
        rdata_o[hn_regs_pkg::SLOT_FETCH_FUNC_LSB+:FETCH_LIMIT_W] = fetch_func_limit_q;
        rdata_o[hn_regs_pkg::SLOT_FETCH_SQ_LSB+:FETCH_LIMIT_W]   = fetch_sq_limit_q;
        rdata_o[hn_regs_pkg::SLOT_READ_FUNC_LSB+:READ_LIMIT_W]   = read_func_limit_q;
      end
      default:     rdata_o = '0;
    endcase
  end

  // ==========================================================================
  // Settings registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      func_sel_q         <= '0;
      arb_weight_q       <= hn_regs_pkg::ARB_WEIGHT_RESET;
      arb_burst_q        <= hn_regs_pkg::ARB_BURST_RESET;
      arb_lpw_q          <= hn_regs_pkg::ARB_PRIO_RESET;
      arb_mpw_q          <= hn_regs_pkg::ARB_PRIO_RESET;
      arb_hpw_q          <= hn_regs_pkg::ARB_PRIO_RESET;
      tag_limit_q        <= 11'(NUM_TAGS);
      park_cap_q         <= park_cnt_t'(NUM_TAGS / 4);
      coal_thr_q         <= hn_regs_pkg::COAL_THR_RESET;
      coal_time_q        <= hn_regs_pkg::COAL_TIME_RESET;
      ps_q               <= '0;
      timeout_q          <= hn_regs_pkg::TIMEOUT_RESET;
      pwr_idle_q         <= hn_regs_pkg::PWR_IDLE_RESET;
      apst_en_q          <= 1'b0;
      apst_idle_q        <= hn_regs_pkg::PWR_APST_RESET;
      fetch_func_limit_q <= hn_regs_pkg::SLOT_FETCH_FUNC_RESET;
      fetch_sq_limit_q   <= hn_regs_pkg::SLOT_FETCH_SQ_RESET;
      read_func_limit_q  <= hn_regs_pkg::SLOT_READ_FUNC_RESET;
    end else if (wr_i) begin
      unique case (wreg_i)
        R_FUNC_SEL:  func_sel_q <= wdata_i[FUNC_W-1:0];
        R_ARB_CFG: begin
          arb_weight_q <= wdata_i[hn_regs_pkg::ARB_WEIGHT_LSB+:8];
          arb_burst_q  <= wdata_i[hn_regs_pkg::ARB_BURST_LSB+:hn_regs_pkg::ARB_BURST_W];
        end
        R_ARB_PRIO: begin
          arb_lpw_q <= wdata_i[hn_regs_pkg::ARB_LPW_LSB+:8];
          arb_mpw_q <= wdata_i[hn_regs_pkg::ARB_MPW_LSB+:8];
          arb_hpw_q <= wdata_i[hn_regs_pkg::ARB_HPW_LSB+:8];
        end
        R_TAG_LIMIT: tag_limit_q <= wdata_i[hn_regs_pkg::TAG_LIMIT_W-1:0];
        R_PARK_CAP:  park_cap_q <= wdata_i[hn_regs_pkg::PARK_CAP_W-1:0];
        R_COAL_CFG: begin
          coal_thr_q  <= wdata_i[hn_regs_pkg::COAL_THR_LSB+:8];
          coal_time_q <= wdata_i[hn_regs_pkg::COAL_TIME_LSB+:8];
        end
        R_PS_SET:    ps_q <= wdata_i[hn_regs_pkg::PS_W-1:0];
        R_TIMEOUT:   timeout_q <= wdata_i;
        R_PWR_IDLE: begin
          pwr_idle_q <= wdata_i[hn_regs_pkg::PWR_IDLE_LSB+:hn_regs_pkg::PWR_IDLE_W];
          apst_en_q  <= wdata_i[hn_regs_pkg::PWR_APST_EN_BIT];
        end
        R_PWR_APST:  apst_idle_q <= wdata_i;
        R_SLOT_LIMIT: begin
          fetch_func_limit_q <= wdata_i[hn_regs_pkg::SLOT_FETCH_FUNC_LSB+:FETCH_LIMIT_W];
          fetch_sq_limit_q   <= wdata_i[hn_regs_pkg::SLOT_FETCH_SQ_LSB+:FETCH_LIMIT_W];
          read_func_limit_q  <= wdata_i[hn_regs_pkg::SLOT_READ_FUNC_LSB+:READ_LIMIT_W];
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Apply channels
  // ==========================================================================
  // Each group has its own handshake within one posting write. The groups
  // are taken from PWDATA in the setup phase, so PREADY does not follow
  // PWDATA.

  assign apply_want[hn_regs_pkg::APPLY_ARB_BIT] = wdata_i[hn_regs_pkg::APPLY_ARB_BIT];
  assign apply_want[hn_regs_pkg::APPLY_TAG_BIT] = wdata_i[hn_regs_pkg::APPLY_TAG_BIT];
  assign apply_want[hn_regs_pkg::APPLY_COAL_BIT] = wdata_i[hn_regs_pkg::APPLY_COAL_BIT];
  assign apply_want[hn_regs_pkg::APPLY_PS_BIT] = wdata_i[hn_regs_pkg::APPLY_PS_BIT];
  assign apply_want[hn_regs_pkg::APPLY_PARK_BIT] = wdata_i[hn_regs_pkg::APPLY_PARK_BIT];

  assign apply_ready[hn_regs_pkg::APPLY_ARB_BIT] = arb_cfg_ready_i;
  assign apply_ready[hn_regs_pkg::APPLY_TAG_BIT] = tag_cfg_ready_i;
  assign apply_ready[hn_regs_pkg::APPLY_COAL_BIT] = coal_cfg_ready_i;
  assign apply_ready[hn_regs_pkg::APPLY_PS_BIT] = ps_cfg_ready_i;
  assign apply_ready[hn_regs_pkg::APPLY_PARK_BIT] = park_cap_cfg_ready_i;

  assign apply_valid = {NUM_APPLY{post_i && (wreg_i == R_CFG_APPLY)}} & apply_want_q & ~apply_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_want_q <= '0;
    end else if (setup_i) begin
      apply_want_q <= apply_want;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_sent_q <= '0;
    end else if (done_i) begin
      apply_sent_q <= '0;
    end else begin
      apply_sent_q <= apply_sent_q | (apply_valid & apply_ready);
    end
  end

  assign apply_wait_o          = |(apply_want_q & ~apply_sent_q);
  assign apply_valid_o         = |apply_valid;

  assign arb_cfg_valid_o       = apply_valid[hn_regs_pkg::APPLY_ARB_BIT];
  assign arb_cfg_o.func        = func_sel_q;
  assign arb_cfg_o.weight      = arb_weight_q;
  assign arb_cfg_o.burst       = arb_burst_q;
  assign arb_cfg_o.lpw         = arb_lpw_q;
  assign arb_cfg_o.mpw         = arb_mpw_q;
  assign arb_cfg_o.hpw         = arb_hpw_q;

  assign tag_cfg_valid_o       = apply_valid[hn_regs_pkg::APPLY_TAG_BIT];
  assign tag_cfg_o.func        = func_sel_q;
  assign tag_cfg_o.limit       = tag_limit_q;

  assign coal_cfg_valid_o      = apply_valid[hn_regs_pkg::APPLY_COAL_BIT];
  assign coal_cfg_o.func       = func_sel_q;
  assign coal_cfg_o.thr        = coal_thr_q;
  assign coal_cfg_o.time_100us = coal_time_q;

  assign ps_cfg_valid_o        = apply_valid[hn_regs_pkg::APPLY_PS_BIT];
  assign ps_cfg_o.func         = func_sel_q;
  assign ps_cfg_o.ps           = ps_q;

  assign park_cap_cfg_valid_o  = apply_valid[hn_regs_pkg::APPLY_PARK_BIT];
  assign park_cap_cfg_o.func   = func_sel_q;
  assign park_cap_cfg_o.cap    = park_cap_q;

  assign timeout_o             = timeout_q;
  assign fetch_func_limit_o    = fetch_func_limit_q;
  assign fetch_sq_limit_o      = fetch_sq_limit_q;
  assign read_func_limit_o     = read_func_limit_q;
  assign pwr_cfg_o.idle_cycles = pwr_idle_q;
  assign pwr_cfg_o.apst_idle   = apst_idle_q;
  assign pwr_cfg_o.apst_en     = apst_en_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_arb_cfg_hs, arb_cfg_valid_o, arb_cfg_ready_i, arb_cfg_o)
  `HN_ASSERT_HANDSHAKE(a_tag_cfg_hs, tag_cfg_valid_o, tag_cfg_ready_i, tag_cfg_o)
  `HN_ASSERT_HANDSHAKE(a_coal_cfg_hs, coal_cfg_valid_o, coal_cfg_ready_i, coal_cfg_o)
  `HN_ASSERT_HANDSHAKE(a_park_cap_hs, park_cap_cfg_valid_o, park_cap_cfg_ready_i, park_cap_cfg_o)
  `HN_ASSERT_HANDSHAKE(a_ps_cfg_hs, ps_cfg_valid_o, ps_cfg_ready_i, ps_cfg_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
