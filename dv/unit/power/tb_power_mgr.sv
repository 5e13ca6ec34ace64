// ============================================================================
// tb_power_mgr.sv : power manager testbench
// ============================================================================

`include "hn_assert.svh"

module tb_power_mgr;
  import hn_pkg::*;

`ifdef HN_NETLIST
  localparam int unsigned NUM_FUNC = 64;
`else
  localparam int unsigned NUM_FUNC = 16;
`endif
  localparam int unsigned NUM_READY = NUM_FUNC - 2;
  localparam int unsigned APST_IDLE = 120;
  localparam int unsigned SCAN_SLACK = NUM_FUNC + 4;
  localparam int unsigned CYCLES = 30000;
  localparam logic [4:0] PS_ACTIVE = 5'd0;
  localparam logic [4:0] PS_APST = 5'd1;
  localparam int unsigned FAIL_LIMIT = 0;

  logic                              clk;
  logic                              rst_n;
  logic     [    NUM_GATED-1:0]      unit_idle;
  logic     [    NUM_GATED-1:0]      unit_wake;
  logic                              db_wake;
  logic                              qctx_idle;
  logic                              qctx_wake;
  logic     [    NUM_GATED-1:0]      unit_en;
  logic     [NUM_CTX_BANKS-1:0]      bank_en;
  logic     [     NUM_FUNC-1:0]      func_rdy;
  logic     [     NUM_FUNC-1:0]      func_db;
  pwr_cfg_t                          pwr_cfg;
  ps_cfg_t                           ps_cfg;
  logic                              ps_cfg_valid;
  logic                              ps_cfg_ready;
  logic     [     NUM_FUNC-1:0][4:0] func_ps;

  // A netlist has its parameters built in, those of the large build
`ifdef HN_NETLIST
  hn_power_mgr u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .unit_idle_i   (unit_idle),
    .unit_wake_i   (unit_wake),
    .db_wake_i     (db_wake),
    .qctx_idle_i   (qctx_idle),
    .qctx_wake_i   (qctx_wake),
    .unit_en_o     (unit_en),
    .bank_en_o     (bank_en),
    .func_rdy_i    (func_rdy),
    .func_db_i     (func_db),
    .pwr_cfg_i     (pwr_cfg),
    .ps_cfg_i      (ps_cfg),
    .ps_cfg_valid_i(ps_cfg_valid),
    .ps_cfg_ready_o(ps_cfg_ready),
    .func_ps_o     (func_ps)
  );
`else
  hn_power_mgr #(
    .NUM_FUNC(NUM_FUNC)
  ) u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .unit_idle_i   (unit_idle),
    .unit_wake_i   (unit_wake),
    .db_wake_i     (db_wake),
    .qctx_idle_i   (qctx_idle),
    .qctx_wake_i   (qctx_wake),
    .unit_en_o     (unit_en),
    .bank_en_o     (bank_en),
    .func_rdy_i    (func_rdy),
    .func_db_i     (func_db),
    .pwr_cfg_i     (pwr_cfg),
    .ps_cfg_i      (ps_cfg),
    .ps_cfg_valid_i(ps_cfg_valid),
    .ps_cfg_ready_o(ps_cfg_ready),
    .func_ps_o     (func_ps)
  );
`endif

  `include "hn_unit_util.svh"

  // ==========================================================================
  // Reference
  // ==========================================================================

  bit         exp_en          [NUM_GATED + 1];
  int         idle_run        [NUM_GATED + 1];
  logic [4:0] exp_ps          [     NUM_FUNC];
  int         touched_at      [     NUM_FUNC];
  bit         deep;
  int         gated_count;
  int         auto_count;
  int         deep_wake_count;
  int         deep_count;

  function automatic int limit();
    return (pwr_cfg.idle_cycles == 0) ? 16 : int'(pwr_cfg.idle_cycles);
  endfunction

  function automatic bit nonop(logic [4:0] ps);
    return ps != PS_ACTIVE;
  endfunction

  // Index NUM_GATED stands for the context banks
  function automatic bit gate_wake(int u);
    if (u == NUM_GATED) begin
      return qctx_wake || db_wake;
    end
    return unit_wake[u] || (db_wake && (u == int'(UNIT_FETCH) || u == int'(UNIT_TRK)));
  endfunction

  function automatic bit gate_idle(int u);
    return (u == NUM_GATED) ? qctx_idle : unit_idle[u];
  endfunction

  function automatic bit gate_allowed(int u);
    return (u == NUM_GATED || u == int'(UNIT_TRK)) ? deep : 1'b1;
  endfunction

  // Compare what the last edge produced, then take this edge's inputs
  always @(posedge clk) begin
    if (rst_n) begin
      bit deep_next;

      for (int u = 0; u <= NUM_GATED; u++) begin
        bit seen;
        seen = (u == NUM_GATED) ? bank_en[0] : unit_en[u];
        if (seen !== exp_en[u]) begin
          fail($sformatf("gate %0d enable %b, expected %b", u, seen, exp_en[u]));
        end
      end
      if (bank_en !== {NUM_CTX_BANKS{bank_en[0]}}) begin
        fail("bank enables differ");
      end

      for (int f = 0; f < NUM_FUNC; f++) begin
        if (func_ps[f] !== exp_ps[f]) begin
          int elapsed;
          elapsed = cycle - touched_at[f];
          if (f < int'(NUM_READY) && pwr_cfg.apst_en && elapsed >= int'(APST_IDLE)
              && elapsed <= int'(APST_IDLE + SCAN_SLACK)
              && exp_ps[f] == PS_ACTIVE && func_ps[f] == PS_APST) begin
            auto_count++;
            exp_ps[f]     = func_ps[f];
            touched_at[f] = cycle - 1;
          end else begin
            fail($sformatf(
                 "function %0d state %0d, expected %0d after %0d idle cycles",
                 f,
                 func_ps[f],
                 exp_ps[f],
                 elapsed
                 ));
          end
        end else if (f < int'(NUM_READY) && pwr_cfg.apst_en && exp_ps[f] == PS_ACTIVE
                     && cycle - touched_at[f] > int'(APST_IDLE + SCAN_SLACK)) begin
          fail($sformatf("function %0d missed its autonomous transition", f));
          touched_at[f] = cycle;
        end
      end

      // Gate enables
      deep_next = 1'b1;
      for (int f = 0; f < NUM_FUNC; f++) begin
        deep_next &= nonop(func_ps[f]) || !func_rdy[f];
      end
      if (deep && db_wake) begin
        deep_wake_count++;
      end
      for (int u = 0; u <= NUM_GATED; u++) begin
        bit stop;
        stop = exp_en[u] && gate_allowed(u) && gate_idle(u) && idle_run[u] >= limit();
        if (gate_wake(u) || !gate_idle(u) || !exp_en[u]) begin
          idle_run[u] = 0;
        end else if (idle_run[u] < limit()) begin
          idle_run[u]++;
        end
        if (exp_en[u] && stop && !gate_wake(u)) begin
          gated_count++;
        end
        exp_en[u] = gate_wake(u) || (exp_en[u] && !stop);
      end
      if (deep_next && !deep) begin
        deep_count++;
      end
      deep = deep_next;

      // Function states
      for (int f = 0; f < NUM_FUNC; f++) begin
        if (func_db[f]) begin
          touched_at[f] = cycle;
          exp_ps[f]     = PS_ACTIVE;
        end
      end
      if (ps_cfg_valid && ps_cfg_ready) begin
        exp_ps[ps_cfg.func]     = ps_cfg.ps;
        touched_at[ps_cfg.func] = cycle;
      end
      cycle++;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Phases of busy traffic alternate with quiet stretches long enough for
  // the units to gate and the functions to reach the deepest state.

  int unsigned busy_pct;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cycle % 1500 == 0) begin
        busy_pct <= ($urandom_range(2) == 0) ? 0 : $urandom_range(40);
        pwr_cfg.idle_cycles <= 16'($urandom_range(3) * 7);
      end
      for (int u = 0; u < NUM_GATED; u++) begin
        unit_wake[u] <= chance(busy_pct);
        unit_idle[u] <= !chance(2 * busy_pct);
      end
      qctx_wake <= chance(busy_pct);
      qctx_idle <= !chance(2 * busy_pct);
      db_wake   <= $urandom_range(199) < busy_pct;
      func_db   <= '0;
      if ($urandom_range(199) < busy_pct) begin
        func_db[$urandom_range(NUM_FUNC-1)] <= 1'b1;
      end
      ps_cfg_valid <= $urandom_range(299) == 0;
      ps_cfg.func  <= FUNC_W'($urandom_range(NUM_FUNC - 1));
      ps_cfg.ps    <= ($urandom_range(1) == 0) ? PS_ACTIVE : 5'($urandom_range(31));
    end
  end

  initial begin
    for (int u = 0; u <= NUM_GATED; u++) begin
      exp_en[u]   = 1'b1;
      idle_run[u] = 0;
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      exp_ps[f]     = '0;
      touched_at[f] = 0;
    end
    cycle               = 0;
    errors              = 0;
    deep                = 1'b0;
    gated_count         = 0;
    auto_count          = 0;
    deep_wake_count     = 0;
    deep_count          = 0;
    busy_pct            = 0;
    unit_idle           = '1;
    unit_wake           = '0;
    db_wake             = 1'b0;
    qctx_idle           = 1'b1;
    qctx_wake           = 1'b0;
    func_db             = '0;
    func_rdy            = {2'b00, {NUM_READY{1'b1}}};
    pwr_cfg.idle_cycles = '0;
    pwr_cfg.apst_idle   = APST_IDLE;
    pwr_cfg.apst_en     = 1'b1;
    ps_cfg              = '0;
    ps_cfg_valid        = 1'b0;
    rst_n               = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    fork
      wait (cycle >= int'(CYCLES));
      begin
        #(4 * CYCLES + 100);
        $fatal(1, "watchdog: %0d cycles not reached", CYCLES);
      end
    join_any
    disable fork;

    $display(
        "tb_power_mgr: %0d gatings, %0d autonomous steps, %0d entries to all non-operational, %0d doorbell wakes from it, %0d errors",
        gated_count, auto_count, deep_count, deep_wake_count, errors);
    if (gated_count == 0 || auto_count == 0 || deep_count == 0 || deep_wake_count == 0) begin
      fail("a behaviour was never exercised");
    end
    if (errors != 0) begin
      $fatal(1, "tb_power_mgr FAILED");
    end
    $display("tb_power_mgr PASSED");
    $finish;
  end

endmodule
