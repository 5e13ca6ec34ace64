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
  localparam int unsigned TICKS_W = 9;

  // A held vector is due once TIME units less LEAD cycles have passed since
  // its first held event. The scan reaches it within NUM_VI cycles and its
  // vec_valid_o rises 2 cycles after that, which leaves 5 cycles for the
  // host master's B register and the MSI-X unit.
  localparam int unsigned LEAD = NUM_VI + 6;

  // The due test takes the lead counter to be at most one wrap ahead
  if (LEAD >= TICK_CYCLES) begin : g_lead_check
    $error("hn_cpl_engine_coal needs NUM_VI below %0d", TICK_CYCLES - 6);
  end

  typedef logic [TICK_W-1:0] phase_t;
  typedef logic [VIDX_W-1:0] vidx_t;
  typedef logic [FIDX_W-1:0] fidx_t;

  logic     [        7:0] thr_q       [NUM_FUNC];
  logic     [        7:0] time_q      [NUM_FUNC];
  logic                   cd_q        [  NUM_VI];
  logic                   pend_q      [  NUM_VI];
  logic     [        7:0] count_q     [  NUM_VI];
  logic     [TICKS_W-1:0] ticks_q     [  NUM_VI];
  func_t                  vfunc_q     [  NUM_VI];

  phase_t                 prescale_q;
  phase_t                 lead_q;
  logic                   lead_wrap_q;
  logic                   tick;

  vec_evt_t               vec_q;
  logic                   vec_valid_q;

  function automatic vidx_t next_vi(vidx_t v);
    return (v == vidx_t'(NUM_VI - 1)) ? '0 : v + 1'b1;
  endfunction

  // ==========================================================================
  // Prescaler and lead counter
  // ==========================================================================
  // lead_q is the prescaler plus LEAD, modulo one unit, and lead_wrap_q is
  // set while that sum is a full unit or more.

  assign tick = (prescale_q == phase_t'(TICK_CYCLES - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q  <= '0;
      lead_q      <= phase_t'(LEAD);
      lead_wrap_q <= 1'b0;
    end else begin
      prescale_q <= tick ? '0 : prescale_q + 1'b1;
      if (lead_q == phase_t'(TICK_CYCLES - 1)) begin
        lead_q      <= '0;
        lead_wrap_q <= 1'b1;
      end else begin
        lead_q <= lead_q + 1'b1;
        if (tick) begin
          lead_wrap_q <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Event path
  // ==========================================================================

  vidx_t ev;
  fidx_t ef;
  logic  ev_fire;
  logic  ev_hold;
  logic  ev_first;
  logic  due3_q;

  assign ev = event_vec_i.vi_slot[VIDX_W-1:0];
  assign ef = event_vec_i.func[FIDX_W-1:0];
  assign ready_o = !vec_valid_q && !due3_q;
  assign ev_fire = event_i && (event_admin_i || cd_q[ev] || (thr_q[ef] == '0)
                               || (time_q[ef] == '0) || (count_q[ev] >= thr_q[ef]));
  assign ev_hold = event_i && !ev_fire;
  assign ev_first = ev_hold && !pend_q[ev];

  // ==========================================================================
  // First event phase
  // ==========================================================================

  logic   scan_re;
  vidx_t  scan_q;
  phase_t phase_rdata;

  hn_ram_1r1w #(
      .DEPTH(NUM_VI),
      .WIDTH(TICK_W)
  ) u_phase (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (scan_re),
      .raddr_i(scan_q),
      .rdata_o(phase_rdata),
      .we_i   (ev_first),
      .waddr_i(ev),
      .wdata_i(prescale_q)
  );

  // ==========================================================================
  // Time scan
  // ==========================================================================
  // S0 reads the phase row of scan_q, S1 compares the vector's tick count
  // with TIME, S2 compares the phase with lead_q and S3 fires. The elapsed
  // time is ticks x 38,400 + prescaler - phase, so the vector is due when
  // ticks + lead_wrap_q exceeds TIME, or equals it with lead_q at or above
  // the phase.
  //
  // A due vector in S3 holds the scan while the output register is full,
  // and the stages behind it keep their places. No event is taken during the
  // hold, and a tick moves the tick compare of S2 up by one.
  //
  // Events reach the scan through the registers below, one cycle late, to
  // keep the scan compares off the event path. A first held event kills the
  // entry of its vector in S1 or S2, whose phase was read before the write,
  // and an event fire kills the entry in S3 that S2 found due in the same
  // cycle. A clear kills entries in S2 and S3 at once.

  vidx_t              ev_q;
  logic               ev_first_q;
  logic               ev_fire_q;

  logic               stall;
  logic               scan_fire;
  logic               kill3;

  logic               v1_q;
  vidx_t              a1_q;
  fidx_t              f1_q;
  logic   [TICKS_W:0] ticks1;
  logic   [TICKS_W:0] time1;
  logic               gt1;
  logic               eq1;
  logic               lt1;

  logic               v2_q;
  vidx_t              a2_q;
  phase_t             phase2_q;
  logic               gt2_q;
  logic               eq2_q;
  logic               lt2_q;
  logic               kill2;
  logic               phase_reached;
  logic               due2;

  vidx_t              a3_q;
  func_t              f3_q;

  assign kill3 = (ev_fire_q && (ev_q == a3_q)) || (clear_i && (f3_q == clear_func_i));
  assign stall = due3_q && vec_valid_q && !kill3;
  assign scan_fire = due3_q && !vec_valid_q && !kill3;
  assign scan_re = !stall;

  // Ticks at S2
  assign ticks1 = {1'b0, ticks_q[a1_q]} + (TICKS_W + 1)'(tick && (ticks_q[a1_q] != '1));
  assign time1 = (TICKS_W + 1)'(time_q[f1_q]);
  assign gt1 = ticks1 > time1;
  assign eq1 = ticks1 == time1;
  assign lt1 = (ticks1 + 1'b1) == time1;

  assign kill2 = (ev_first_q && (ev_q == a2_q)) || (clear_i && (vfunc_q[a2_q] == clear_func_i));
  assign phase_reached = lead_q >= phase2_q;
  assign due2 = v2_q && pend_q[a2_q] && !kill2
              && (gt2_q || (eq2_q && (lead_wrap_q || phase_reached))
                  || (lt2_q && lead_wrap_q && phase_reached));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q       <= '0;
      ev_first_q <= 1'b0;
      ev_fire_q  <= 1'b0;
    end else begin
      ev_q       <= ev;
      ev_first_q <= ev_first;
      ev_fire_q  <= ev_fire;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q   <= '0;
      v1_q     <= 1'b0;
      a1_q     <= '0;
      f1_q     <= '0;
      v2_q     <= 1'b0;
      a2_q     <= '0;
      phase2_q <= '0;
      gt2_q    <= 1'b0;
      eq2_q    <= 1'b0;
      lt2_q    <= 1'b0;
      due3_q   <= 1'b0;
      a3_q     <= '0;
      f3_q     <= '0;
    end else if (stall) begin
      if (tick) begin
        gt2_q <= gt2_q || eq2_q;
        eq2_q <= lt2_q;
        lt2_q <= 1'b0;
      end
    end else begin
      scan_q   <= next_vi(scan_q);
      v1_q     <= 1'b1;
      a1_q     <= scan_q;
      f1_q     <= vfunc_q[scan_q][FIDX_W-1:0];
      v2_q     <= v1_q && !(ev_first_q && (ev_q == a1_q));
      a2_q     <= a1_q;
      phase2_q <= phase_rdata;
      gt2_q    <= gt1;
      eq2_q    <= eq1;
      lt2_q    <= lt1;
      due3_q   <= due2;
      a3_q     <= a2_q;
      f3_q     <= vfunc_q[a2_q];
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================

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
      vec_q       <= '0;
      vec_valid_q <= 1'b0;
    end else begin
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
      // A first event in the cycle of a tick counts that tick, because the
      // phase written for it is the prescaler value before the wrap.
      if (ev_hold) begin
        pend_q[ev]  <= 1'b1;
        count_q[ev] <= count_q[ev] + 1'b1;
        vfunc_q[ev] <= event_vec_i.func;
        if (!pend_q[ev]) begin
          ticks_q[ev] <= TICKS_W'(tick);
        end
      end
      if (ev_fire) begin
        pend_q[ev]  <= 1'b0;
        count_q[ev] <= '0;
      end
      if (scan_fire) begin
        pend_q[a3_q]  <= 1'b0;
        count_q[a3_q] <= '0;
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
        vec_q       <= '{func: f3_q, vi_slot: slot_t'(a3_q)};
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
  `HN_ASSERT(a_scan_range, {1'b0, scan_q} < (VIDX_W + 1)'(NUM_VI))
  `HN_ASSERT(a_lead_phase, lead_q == phase_t'((32'(prescale_q) + LEAD) % TICK_CYCLES))
  `HN_ASSERT(a_lead_wrap, lead_wrap_q == ((32'(prescale_q) + LEAD) >= TICK_CYCLES))
  `HN_ASSERT(a_due_held, (due3_q && !kill3) |-> pend_q[a3_q])
  `HN_ASSERT(a_fire_alone, scan_fire |-> !event_i)
  `HN_ASSERT(a_stall_quiet, stall |-> !ev_first_q)

  // Phase of the current hold, kept beside the RAM to check the scan entries
`ifndef SYNTHESIS
  phase_t phase_shadow[NUM_VI];

  always_ff @(posedge clk_i) begin
    if (ev_first) begin
      phase_shadow[ev] <= prescale_q;
    end
  end

  `HN_ASSERT(a_phase_current, (v2_q && pend_q[a2_q] && !kill2) |-> (phase2_q == phase_shadow[a2_q]))
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
