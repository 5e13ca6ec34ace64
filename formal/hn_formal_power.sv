// ============================================================================
// hn_formal_power.sv : proof harness of the power manager
// ============================================================================

module hn_formal_power
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 4
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic     [NUM_GATED-1:0] unit_idle_i,
    input logic     [NUM_GATED-1:0] unit_wake_i,
    input logic                     db_wake_i,
    input logic                     qctx_idle_i,
    input logic                     qctx_wake_i,
    input logic     [ NUM_FUNC-1:0] func_rdy_i,
    input logic     [ NUM_FUNC-1:0] func_db_i,
    input pwr_cfg_t                 pwr_cfg_i,
    input ps_cfg_t                  ps_cfg_i,
    input logic                     ps_cfg_valid_i
);

  logic [    NUM_GATED-1:0]      unit_en_o;
  logic [NUM_CTX_BANKS-1:0]      bank_en_o;
  logic                          ps_cfg_ready_o;
  logic [     NUM_FUNC-1:0][4:0] func_ps_o;

  hn_power_mgr #(
      .NUM_FUNC(NUM_FUNC)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .unit_idle_i   (unit_idle_i),
      .unit_wake_i   (unit_wake_i),
      .db_wake_i     (db_wake_i),
      .qctx_idle_i   (qctx_idle_i),
      .qctx_wake_i   (qctx_wake_i),
      .unit_en_o     (unit_en_o),
      .bank_en_o     (bank_en_o),
      .func_rdy_i    (func_rdy_i),
      .func_db_i     (func_db_i),
      .pwr_cfg_i     (pwr_cfg_i),
      .ps_cfg_i      (ps_cfg_i),
      .ps_cfg_valid_i(ps_cfg_valid_i),
      .ps_cfg_ready_o(ps_cfg_ready_o),
      .func_ps_o     (func_ps_o)
  );

`ifdef FORMAL
  // ==========================================================================
  // Environment
  // ==========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (!first_q || !rst_ni);
    assume (!ps_cfg_valid_i || (32'(ps_cfg_i.func) < NUM_FUNC));
  end

  // ==========================================================================
  // Previous cycle
  // ==========================================================================

  logic [NUM_GATED-1:0] wake;
  logic [NUM_GATED-1:0] wake_q;
  logic [NUM_GATED-1:0] busy_q;
  logic [NUM_GATED-1:0] en_q;
  logic                 bank_wake_q;
  logic                 bank_busy_q;
  logic                 bank_en_q;
  logic                 deep;
  logic                 deep_q;
  logic                 deep_qq;
  logic [ NUM_FUNC-1:0] db_q;
  logic [ NUM_FUNC-1:0] cfg_hit_q;
  logic                 ran_q;
  logic                 ran_qq;

  always_comb begin
    wake             = unit_wake_i;
    wake[UNIT_FETCH] = unit_wake_i[UNIT_FETCH] || db_wake_i;
    wake[UNIT_TRK]   = unit_wake_i[UNIT_TRK] || db_wake_i;
    deep             = 1'b1;
    for (int f = 0; f < NUM_FUNC; f++) begin
      deep = deep && ((func_ps_o[f] != '0) || !func_rdy_i[f]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_q      <= '0;
      busy_q      <= '0;
      en_q        <= '0;
      bank_wake_q <= 1'b0;
      bank_busy_q <= 1'b0;
      bank_en_q   <= 1'b0;
      deep_q      <= 1'b0;
      deep_qq     <= 1'b0;
      db_q        <= '0;
      cfg_hit_q   <= '0;
      ran_q       <= 1'b0;
      ran_qq      <= 1'b0;
    end else begin
      wake_q      <= wake;
      busy_q      <= ~unit_idle_i;
      en_q        <= unit_en_o;
      bank_wake_q <= qctx_wake_i || db_wake_i;
      bank_busy_q <= !qctx_idle_i;
      bank_en_q   <= bank_en_o[0];
      deep_q      <= deep;
      deep_qq     <= deep_q;
      db_q        <= func_db_i;
      for (int f = 0; f < NUM_FUNC; f++) begin
        cfg_hit_q[f] <= ps_cfg_valid_i && ps_cfg_ready_o && (32'(ps_cfg_i.func) == f);
      end
      ran_q  <= 1'b1;
      ran_qq <= ran_q;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // An enable is high the cycle after any wake, a doorbell included
  p_wake :
  assert property (@(posedge clk_i) !rst_ni || !ran_q || ((wake_q & ~unit_en_o) == '0));
  p_bank_wake :
  assert property (@(posedge clk_i) !rst_ni || !ran_q || !bank_wake_q || (&bank_en_o));

  // A busy unit is never gated, and a gated unit stays off until woken
  p_busy :
  assert property (@(posedge clk_i) !rst_ni || !ran_q || ((en_q & busy_q & ~unit_en_o) == '0));
  p_bank_busy :
  assert property (@(posedge clk_i) !rst_ni || !ran_q || !bank_en_q || !bank_busy_q || (&bank_en_o));
  p_off :
  assert property (@(posedge clk_i) !rst_ni || !ran_q || ((~en_q & ~wake_q & unit_en_o) == '0));

  // The tracker and the context banks are gated only when every ready function
  // was non-operational
  p_trk_deep :
  assert property (@(posedge clk_i) !rst_ni || !ran_qq || !en_q[UNIT_TRK] || unit_en_o[UNIT_TRK]
                   || deep_qq);
  p_bank_deep :
  assert property (@(posedge clk_i) !rst_ni || !ran_qq || !bank_en_q || (&bank_en_o) || deep_qq);
  p_bank_same :
  assert property (@(posedge clk_i) !rst_ni || (&bank_en_o) || (bank_en_o == '0));

  // A doorbell returns its function to the operational state, unless firmware
  // writes that function's state in the same cycle
  p_doorbell :
  assert property (@(posedge clk_i) !rst_ni || !ran_q || ((db_q & ~cfg_hit_q & ~func_active()) == '0));

  function automatic logic [NUM_FUNC-1:0] func_active();
    for (int f = 0; f < NUM_FUNC; f++) begin
      func_active[f] = (func_ps_o[f] == '0);
    end
  endfunction

  c_gate_and_wake :
  cover property (@(posedge clk_i) rst_ni && ran_qq && !bank_en_q && !en_q[UNIT_TRK] && (&bank_en_o)
                  && unit_en_o[UNIT_TRK] && unit_en_o[UNIT_FETCH]);
`endif

endmodule
