// ============================================================================
// hn_power_mgr.sv : power states, idle timers and clock enables
// ============================================================================

`include "hn_assert.svh"

module hn_power_mgr
  import hn_pkg::*;
#(
  parameter int unsigned NUM_FUNC = 64
) (
  input logic clk_i,
  input logic rst_ni,

  // Unit activity
  input logic [NUM_GATED-1:0] unit_idle_i,
  input logic [NUM_GATED-1:0] unit_wake_i,
  input logic                 db_wake_i,
  input logic                 qctx_idle_i,
  input logic                 qctx_wake_i,

  // Clock enables
  output logic [    NUM_GATED-1:0] unit_en_o,
  output logic [NUM_CTX_BANKS-1:0] bank_en_o,

  // Function state and settings
  input  logic     [NUM_FUNC-1:0]      func_rdy_i,
  input  logic     [NUM_FUNC-1:0]      func_db_i,
  input  pwr_cfg_t                     pwr_cfg_i,
  input  ps_cfg_t                      ps_cfg_i,
  input  logic                         ps_cfg_valid_i,
  output logic                         ps_cfg_ready_o,
  output logic     [NUM_FUNC-1:0][4:0] func_ps_o
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  // State 0 is the operational state and every other state is
  // non-operational. An autonomous transition goes from state 0 to state 1.

  localparam int unsigned IDLE_W = 16;
  localparam int unsigned STAMP_W = 32;
  localparam int unsigned PS_W = 5;
  localparam int unsigned SCAN_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam logic [IDLE_W-1:0] IDLE_DEFAULT = IDLE_W'(16);
  localparam logic [PS_W-1:0] PS_ACTIVE = PS_W'(0);
  localparam logic [PS_W-1:0] PS_APST = PS_W'(1);

  typedef logic [PS_W-1:0] ps_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [SCAN_W-1:0] scan_t;

  logic [IDLE_W-1:0] idle_limit;

  assign idle_limit = (pwr_cfg_i.idle_cycles == '0) ? IDLE_DEFAULT : pwr_cfg_i.idle_cycles;

  // ==========================================================================
  // Function power states
  // ==========================================================================

  ps_t    [NUM_FUNC-1:0] ps_q;
  ps_t    [NUM_FUNC-1:0] ps_d;
  stamp_t [NUM_FUNC-1:0] stamp_q;
  stamp_t [NUM_FUNC-1:0] stamp_d;
  stamp_t                now_q;
  logic   [NUM_FUNC-1:0] nonop;
  logic                  deep_q;
  logic                  cfg_ready_q;

  // APST scan pipeline
  scan_t                 scan_q;
  logic                  pick_valid_q;
  scan_t                 pick_func_q;
  stamp_t                pick_stamp_q;
  logic                  expired_valid_q;
  scan_t                 expired_func_q;
  logic                  scan_touched;
  logic                  pick_touched;
  logic                  expired_touched;
  logic                  apply;

  // The scan pipeline holds up to three functions, which must differ
  if (NUM_FUNC < 4) begin : g_num_func_check
    $error("hn_power_mgr needs NUM_FUNC of 4 or more");
  end

  function automatic logic is_nonop(ps_t ps);
    return ps != PS_ACTIVE;
  endfunction

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_nonop
    assign nonop[f] = is_nonop(ps_q[f]);
  end

  // A doorbell or a state write since the function was picked cancels its transition
  assign scan_touched    = func_db_i[scan_q]
                        || (ps_cfg_valid_i && ps_cfg_ready_o && ps_cfg_i.func == FUNC_W'(scan_q));
  assign pick_touched    = func_db_i[pick_func_q]
                        || (ps_cfg_valid_i && ps_cfg_ready_o && ps_cfg_i.func == FUNC_W'(pick_func_q));
  assign expired_touched = func_db_i[expired_func_q]
                        || (ps_cfg_valid_i && ps_cfg_ready_o && ps_cfg_i.func == FUNC_W'(expired_func_q));
  assign apply           = expired_valid_q && !expired_touched && pwr_cfg_i.apst_en
                        && func_rdy_i[expired_func_q];

  // Pick one function a cycle, compare its idle time, then apply
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q           <= '0;
      scan_q          <= '0;
      pick_valid_q    <= 1'b0;
      pick_func_q     <= '0;
      pick_stamp_q    <= '0;
      expired_valid_q <= 1'b0;
      expired_func_q  <= '0;
    end else begin
      if (pwr_cfg_i.apst_en) begin
        now_q <= now_q + STAMP_W'(1);
      end

      scan_q <= (scan_q == scan_t'(NUM_FUNC - 1)) ? '0 : scan_q + scan_t'(1);
      pick_valid_q <= pwr_cfg_i.apst_en && func_rdy_i[scan_q] && (ps_q[scan_q] == PS_ACTIVE)
                   && !scan_touched;
      pick_func_q <= scan_q;
      pick_stamp_q <= stamp_q[scan_q];

      expired_valid_q <= pick_valid_q && !pick_touched
                      && ((now_q - pick_stamp_q) >= pwr_cfg_i.apst_idle);
      expired_func_q <= pick_func_q;
    end
  end

  always_comb begin
    ps_d    = ps_q;
    stamp_d = stamp_q;

    // Autonomous transition
    if (apply) begin
      ps_d[expired_func_q] = PS_APST;
    end

    // Doorbell returns the function to the operational state
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (func_db_i[f]) begin
        stamp_d[f] = now_q;
        ps_d[f]    = PS_ACTIVE;
      end
    end

    // Firmware write wins over a doorbell in the same cycle
    if (ps_cfg_valid_i && ps_cfg_ready_o) begin
      ps_d[ps_cfg_i.func]    = ps_cfg_i.ps;
      stamp_d[ps_cfg_i.func] = now_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ps_q        <= '0;
      stamp_q     <= '0;
      deep_q      <= 1'b0;
      cfg_ready_q <= 1'b0;
    end else begin
      ps_q        <= ps_d;
      stamp_q     <= stamp_d;
      deep_q      <= &(nonop | ~func_rdy_i);
      cfg_ready_q <= 1'b1;
    end
  end

  assign ps_cfg_ready_o = cfg_ready_q;
  assign func_ps_o      = ps_q;

  // ==========================================================================
  // Unit clock enables
  // ==========================================================================
  // The tracker and the context banks stay on until every enabled function
  // is non-operational. A doorbell wakes them with the fetch side, because
  // work from the deepest state must still reach the fetch in time.

  logic [NUM_GATED-1:0]             wake;
  logic [NUM_GATED-1:0]             may_gate;
  logic [NUM_GATED-1:0]             en_q;
  logic [NUM_GATED-1:0][IDLE_W-1:0] idle_cnt_q;
  logic [NUM_GATED-1:0]             idle_done;

  always_comb begin
    wake               = unit_wake_i;
    wake[UNIT_FETCH]   = unit_wake_i[UNIT_FETCH] | db_wake_i;
    wake[UNIT_TRK]     = unit_wake_i[UNIT_TRK] | db_wake_i;
    may_gate           = '1;
    may_gate[UNIT_TRK] = deep_q;
  end

  for (genvar u = 0; u < NUM_GATED; u++) begin : g_unit
    assign idle_done[u] = (idle_cnt_q[u] >= idle_limit);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        en_q[u]       <= 1'b1;
        idle_cnt_q[u] <= '0;
      end else begin
        en_q[u] <= wake[u] || (en_q[u] && !(may_gate[u] && idle_done[u] && unit_idle_i[u]));
        if (wake[u] || !unit_idle_i[u] || !en_q[u]) begin
          idle_cnt_q[u] <= '0;
        end else if (!idle_done[u]) begin
          idle_cnt_q[u] <= idle_cnt_q[u] + IDLE_W'(1);
        end
      end
    end
  end

  assign unit_en_o = en_q;

  // ==========================================================================
  // Context bank enables
  // ==========================================================================
  // The queue context reports idle for all banks at once, so every bank
  // shares one enable.

  logic              bank_wake;
  logic              bank_en_q;
  logic [IDLE_W-1:0] bank_cnt_q;
  logic              bank_done;

  assign bank_wake = qctx_wake_i || db_wake_i;
  assign bank_done = (bank_cnt_q >= idle_limit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_en_q  <= 1'b1;
      bank_cnt_q <= '0;
    end else begin
      bank_en_q <= bank_wake || (bank_en_q && !(deep_q && bank_done && qctx_idle_i));
      if (bank_wake || !qctx_idle_i || !bank_en_q) begin
        bank_cnt_q <= '0;
      end else if (!bank_done) begin
        bank_cnt_q <= bank_cnt_q + IDLE_W'(1);
      end
    end
  end

  assign bank_en_o = {NUM_CTX_BANKS{bank_en_q}};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  for (genvar u = 0; u < NUM_GATED; u++) begin : g_unit_checks
    `HN_ASSERT(a_wake_enables, wake[u] |=> en_q[u])
    `HN_ASSERT(a_stop_when_idle, (en_q[u] && !wake[u] && !unit_idle_i[u]) |=> en_q[u])
    `HN_ASSERT(a_off_until_wake, (!en_q[u] && !wake[u]) |=> !en_q[u])
    `HN_COVER(c_unit_gated, en_q[u] ##1 !en_q[u])
  end
  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_func_checks
    `HN_ASSERT(
        a_doorbell_wakes,
        func_db_i[f] && !(ps_cfg_valid_i && ps_cfg_i.func == FUNC_W'(f)) |=> ps_q[f] == PS_ACTIVE)
    `HN_ASSERT(a_stay_active,
               (ps_q[f] == PS_ACTIVE) && !(apply && expired_func_q == scan_t'(f))
                              && !(ps_cfg_valid_i && ps_cfg_i.func == FUNC_W'(f))
                              |=> ps_q[f] == PS_ACTIVE)
  end
  `HN_ASSERT(a_apst_from_active, apply |-> ps_q[expired_func_q] == PS_ACTIVE)
  `HN_ASSERT(a_trk_gated_deep, (en_q[UNIT_TRK] && !deep_q) |=> en_q[UNIT_TRK])
  `HN_ASSERT(a_bank_gated_deep, (bank_en_q && !deep_q) |=> bank_en_q)
  `HN_ASSERT(a_bank_wake, bank_wake |=> bank_en_q)
  `HN_ASSERT(a_bank_stop_when_idle, (bank_en_q && !qctx_idle_i) |=> bank_en_q)
  `HN_ASSERT(a_cfg_func_range, ps_cfg_valid_i |-> 32'(ps_cfg_i.func) < NUM_FUNC)
  `HN_ASSERT_KNOWN(a_cfg_valid_known, ps_cfg_valid_i)
  `HN_ASSERT_KNOWN(a_en_known, {unit_en_o, bank_en_o})
  `HN_ASSERT_KNOWN(a_func_db_known, func_db_i)
  `HN_COVER(c_deep, !deep_q ##1 deep_q)
  `HN_COVER(c_wake_from_deep, deep_q && db_wake_i)
  /* verilator lint_on SYNCASYNCNET */

endmodule
