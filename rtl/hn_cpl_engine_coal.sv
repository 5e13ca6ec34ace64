// ============================================================================
// hn_cpl_engine_coal.sv : interrupt coalescing per vector
// ============================================================================

`include "hn_assert.svh"

module hn_cpl_engine_coal
  import hn_pkg::*;
#(
    parameter  int unsigned NUM_FUNC = 64,
    parameter  int unsigned NUM_VI   = 514,
    localparam int unsigned FIDX_W   = $clog2(NUM_FUNC),
    localparam int unsigned VIDX_W   = $clog2(NUM_VI)
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings
    input  coal_cfg_t     coal_cfg_i,
    input  logic          coal_cfg_valid_i,
    output logic          coal_cfg_ready_o,
    input  coal_vec_cfg_t coal_vec_cfg_i,
    input  logic          coal_vec_cfg_valid_i,
    output logic          coal_vec_cfg_ready_o,

    // Vector events after a CQE write
    output logic     ready_o,
    input  logic     event_i,
    input  vec_evt_t event_vec_i,
    input  logic     event_admin_i, // vector of an admin CQ

    // Clear a function
    input logic  clear_i,
    input func_t clear_func_i,

    output vec_evt_t vec_o,
    output logic     vec_valid_o,
    input  logic     vec_ready_i,
    output logic     idle_o
);

  // 100 us at 384 MHz
  localparam int unsigned TICK_CYCLES = 38400;
  localparam int unsigned TICK_W = $clog2(TICK_CYCLES);

  logic     [       7:0] thr_q       [NUM_FUNC];
  logic     [       7:0] time_q      [NUM_FUNC];
  logic                  cd_q        [  NUM_VI];
  logic                  pend_q      [  NUM_VI];
  logic     [       7:0] count_q     [  NUM_VI];
  logic     [       8:0] ticks_q     [  NUM_VI];
  func_t                 vfunc_q     [  NUM_VI];
  logic     [TICK_W-1:0] prescale_q;
  logic                  tick;

  vec_evt_t              vec_q;
  logic                  vec_valid_q;

  // ==========================================================================
  // Event path
  // ==========================================================================

  logic     [VIDX_W-1:0] ev;
  logic     [FIDX_W-1:0] ef;
  logic                  ev_fire;
  logic                  ev_hold;

  assign ev = event_vec_i.vi_slot[VIDX_W-1:0];
  assign ef = event_vec_i.func[FIDX_W-1:0];
  assign ready_o = !vec_valid_q;
  assign ev_fire = event_i && (event_admin_i || cd_q[ev] || (thr_q[ef] == '0)
                               || (time_q[ef] == '0) || (count_q[ev] >= thr_q[ef]));
  assign ev_hold = event_i && !ev_fire;

  // ==========================================================================
  // Time scan
  // ==========================================================================
  // A held vector fires once TIME prescaler ticks have passed, so between
  // TIME - 1 and TIME units after its first event and never later than TIME. One vector is
  // looked at per cycle, which adds at most NUM_VI cycles.

  logic [VIDX_W-1:0] scan_q;
  logic              scan_fire;

  assign scan_fire = !event_i && !vec_valid_q && pend_q[scan_q]
                   && (ticks_q[scan_q] >= {1'b0, time_q[vfunc_q[scan_q][FIDX_W-1:0]]});

  // ==========================================================================
  // State
  // ==========================================================================

  assign tick = (prescale_q == TICK_W'(TICK_CYCLES - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        thr_q[f]  <= '0;
        time_q[f] <= '0;
      end
      for (int v = 0; v < NUM_VI; v++) begin
        cd_q[v]    <= 1'b0;
        pend_q[v]  <= 1'b0;
        count_q[v] <= '0;
        ticks_q[v] <= '0;
        vfunc_q[v] <= '0;
      end
      prescale_q  <= '0;
      scan_q      <= '0;
      vec_q       <= '0;
      vec_valid_q <= 1'b0;
    end else begin
      prescale_q <= tick ? '0 : prescale_q + 1'b1;
      scan_q     <= (scan_q == VIDX_W'(NUM_VI - 1)) ? '0 : scan_q + 1'b1;

      // Settings
      if (coal_cfg_valid_i) begin
        thr_q[coal_cfg_i.func[FIDX_W-1:0]]  <= coal_cfg_i.thr;
        time_q[coal_cfg_i.func[FIDX_W-1:0]] <= coal_cfg_i.time_100us;
      end
      if (coal_vec_cfg_valid_i) begin
        cd_q[coal_vec_cfg_i.vi_slot[VIDX_W-1:0]] <= coal_vec_cfg_i.cd;
      end

      // Aggregation time
      if (tick) begin
        for (int v = 0; v < NUM_VI; v++) begin
          if (pend_q[v] && (ticks_q[v] != '1)) begin
            ticks_q[v] <= ticks_q[v] + 1'b1;
          end
        end
      end

      // Events
      if (ev_hold) begin
        pend_q[ev]  <= 1'b1;
        count_q[ev] <= count_q[ev] + 1'b1;
        vfunc_q[ev] <= event_vec_i.func;
        if (!pend_q[ev]) begin
          ticks_q[ev] <= '0;
        end
      end
      if (ev_fire) begin
        pend_q[ev]  <= 1'b0;
        count_q[ev] <= '0;
      end
      if (scan_fire) begin
        pend_q[scan_q]  <= 1'b0;
        count_q[scan_q] <= '0;
      end

      // Function clear
      if (clear_i) begin
        for (int v = 0; v < NUM_VI; v++) begin
          if (vfunc_q[v] == clear_func_i) begin
            pend_q[v]  <= 1'b0;
            count_q[v] <= '0;
          end
        end
      end

      // Output
      if (ev_fire) begin
        vec_q       <= event_vec_i;
        vec_valid_q <= 1'b1;
      end else if (scan_fire) begin
        vec_q       <= '{func: vfunc_q[scan_q], vi_slot: slot_t'(scan_q)};
        vec_valid_q <= 1'b1;
      end else if (vec_ready_i) begin
        vec_valid_q <= 1'b0;
      end
    end
  end

  assign vec_o                = vec_q;
  assign vec_valid_o          = vec_valid_q;
  assign coal_cfg_ready_o     = 1'b1;
  assign coal_vec_cfg_ready_o = 1'b1;

  always_comb begin
    idle_o = !vec_valid_q;
    for (int v = 0; v < NUM_VI; v++) begin
      if (pend_q[v]) begin
        idle_o = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HN_ASSERT_HANDSHAKE(a_vec_hs, vec_valid_o, vec_ready_i, vec_o)
  `HN_ASSERT(a_event_when_ready, event_i |-> ready_o)
  `HN_ASSERT(a_event_range, event_i |-> ({1'b0, event_vec_i.vi_slot} < (SLOT_W + 1)'(NUM_VI)))
  /* verilator lint_on SYNCASYNCNET */

endmodule
