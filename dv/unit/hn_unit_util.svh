// ============================================================================
// hn_unit_util.svh : clock, failure and chance routines for unit testbenches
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
