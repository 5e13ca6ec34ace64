// ============================================================================
// tb_ram.sv : RAM wrapper and macro model testbench
// ============================================================================

module tb_ram;

  localparam int unsigned CYCLES = 4000;
  localparam int unsigned NUM_SP = 5;
  localparam int unsigned NUM_1R1W = 4;
  localparam int unsigned WATCHDOG_NS = 200000;
  localparam int unsigned FAIL_LIMIT = 0;

  logic                clk;
  logic                rst_n;
  logic [  NUM_SP-1:0] sp_done;
  int                  sp_errors [  NUM_SP];
  int                  sp_checks [  NUM_SP];
  logic [NUM_1R1W-1:0] tp_done;
  int                  tp_errors [NUM_1R1W];
  int                  tp_checks [NUM_1R1W];
  int                  tp_collide[NUM_1R1W];

  `include "hn_unit_util.svh"

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Configurations
  // ==========================================================================
  // Flops, and macro tilings in depth, width and both, with rows that do not
  // fill the last tile.

  ram_sp_check #(
    .DEPTH (16),
    .WIDTH (32),
    .CYCLES(CYCLES)
  ) u_sp_flops (
    .clk_i(clk),
    .rst_ni(rst_n),
    .done_o(sp_done[0]),
    .errors_o(sp_errors[0]),
    .checks_o(sp_checks[0])
  );
  ram_sp_check #(
    .DEPTH (300),
    .WIDTH (40),
    .CYCLES(CYCLES)
  ) u_sp_deep (
    .clk_i(clk),
    .rst_ni(rst_n),
    .done_o(sp_done[1]),
    .errors_o(sp_errors[1]),
    .checks_o(sp_checks[1])
  );
  ram_sp_check #(
    .DEPTH (64),
    .WIDTH (512),
    .CYCLES(CYCLES)
  ) u_sp_wide (
    .clk_i(clk),
    .rst_ni(rst_n),
    .done_o(sp_done[2]),
    .errors_o(sp_errors[2]),
    .checks_o(sp_checks[2])
  );
  ram_sp_check #(
    .DEPTH (4546),
    .WIDTH (10),
    .CYCLES(CYCLES)
  ) u_sp_map (
    .clk_i(clk),
    .rst_ni(rst_n),
    .done_o(sp_done[3]),
    .errors_o(sp_errors[3]),
    .checks_o(sp_checks[3])
  );
  ram_sp_check #(
    .DEPTH (272),
    .WIDTH (256),
    .CYCLES(CYCLES)
  ) u_sp_rob (
    .clk_i(clk),
    .rst_ni(rst_n),
    .done_o(sp_done[4]),
    .errors_o(sp_errors[4]),
    .checks_o(sp_checks[4])
  );

  ram_1r1w_check #(
    .DEPTH (32),
    .WIDTH (20),
    .CYCLES(CYCLES)
  ) u_tp_flops (
    .clk_i(clk),
    .rst_ni(rst_n),
    .done_o(tp_done[0]),
    .errors_o(tp_errors[0]),
    .checks_o(tp_checks[0]),
    .collisions_o(tp_collide[0])
  );
  ram_1r1w_check #(
    .DEPTH (1024),
    .WIDTH (10),
    .CYCLES(CYCLES)
  ) u_tp_free (
    .clk_i(clk),
    .rst_ni(rst_n),
    .done_o(tp_done[1]),
    .errors_o(tp_errors[1]),
    .checks_o(tp_checks[1]),
    .collisions_o(tp_collide[1])
  );
  ram_1r1w_check #(
    .DEPTH (100),
    .WIDTH (100),
    .CYCLES(CYCLES)
  ) u_tp_wide (
    .clk_i(clk),
    .rst_ni(rst_n),
    .done_o(tp_done[2]),
    .errors_o(tp_errors[2]),
    .checks_o(tp_checks[2]),
    .collisions_o(tp_collide[2])
  );
  ram_1r1w_check #(
    .DEPTH (96),
    .WIDTH (64),
    .CYCLES(CYCLES)
  ) u_tp_mid (
    .clk_i(clk),
    .rst_ni(rst_n),
    .done_o(tp_done[3]),
    .errors_o(tp_errors[3]),
    .checks_o(tp_checks[3]),
    .collisions_o(tp_collide[3])
  );

  // ==========================================================================
  // Sequence and verdict
  // ==========================================================================

  initial begin
    int checks;
    int collisions;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    fork
      wait (&sp_done && &tp_done);
      begin
        #(WATCHDOG_NS);
        $fatal(1, "watchdog: wrappers still running after %0d ns", WATCHDOG_NS);
      end
    join_any
    disable fork;

    errors     = 0;
    checks     = 0;
    collisions = 0;
    for (int i = 0; i < NUM_SP; i++) begin
      errors += sp_errors[i];
      checks += sp_checks[i];
      if (sp_checks[i] < int'(CYCLES / 10)) begin
        fail($sformatf("one-port configuration %0d made only %0d checks", i, sp_checks[i]));
      end
    end
    for (int i = 0; i < NUM_1R1W; i++) begin
      errors += tp_errors[i];
      checks += tp_checks[i];
      collisions += tp_collide[i];
      if (tp_checks[i] < int'(CYCLES / 10)) begin
        fail($sformatf("1R1W configuration %0d made only %0d checks", i, tp_checks[i]));
      end
    end
    if (collisions == 0) begin
      fail("no same-row read and write was exercised");
    end

    $display("tb_ram: %0d read checks, %0d collisions, %0d errors", checks, collisions, errors);
    if (errors != 0) begin
      $fatal(1, "tb_ram FAILED");
    end
    $display("tb_ram PASSED");
    $finish;
  end

endmodule
