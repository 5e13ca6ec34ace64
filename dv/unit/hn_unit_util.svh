// ============================================================================
// hn_unit_util.svh : shared clock, checks and watchdog of unit testbenches
// ============================================================================
// Included inside a testbench module after clk and the localparam FAIL_LIMIT
// are declared. A FAIL_LIMIT of 0 lets the run go on after any failure.

  int cycle;
  int errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (FAIL_LIMIT != 0 && errors >= FAIL_LIMIT) begin
      $display("TEST FAILED: stopped after %0d errors", errors);
      $finish;
    end
  endtask

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  task automatic finish_test();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

// Cycle count, cycle limit and progress watchdog. The testbench declares
// rst_n, max_cycles, watchdog_limit and last_progress, and gives the end of
// the watchdog message and a statement run before the stop. A simulator may
// seed processes in source order, so moving this macro or the include above
// can change the stimulus of the processes that follow.
`ifndef HN_UNIT_WATCHDOG
`define HN_UNIT_WATCHDOG(stuck, report) \
  always @(posedge clk) begin \
    cycle <= cycle + 1; \
    if (cycle > max_cycles) begin \
      fail($sformatf("cycle limit %0d reached", max_cycles)); \
      $finish; \
    end \
    if (rst_n && cycle - last_progress > watchdog_limit) begin \
      fail($sformatf("watchdog: no progress for %0d cycles, %s", watchdog_limit, stuck)); \
      report; \
      $finish; \
    end \
  end
`endif
