// ============================================================================
// hn_sim_fakeram.sv : behavioral one-port fakeram macro
// ============================================================================

`include "hn_assert.svh"

module hn_sim_fakeram #(
  parameter  int unsigned DEPTH  = 256,
  parameter  int unsigned WIDTH  = 32,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              ce_in,
  input  logic              we_in,
  input  logic [ADDR_W-1:0] addr_in,
  input  logic [ WIDTH-1:0] wd_in,
  output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Power-up content, left out of synthesis and of the structural check.
  // Filled a word at a time, because a loop per bit unrolls into far more
  // code in Verilator.
`ifndef SYNTHESIS
  localparam int unsigned FILL_WORDS = (WIDTH + 31) / 32;

  // Bits above WIDTH of the last word are drawn and dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FILL_WORDS*32-1:0] fill;
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    if ($test$plusargs("HN_RAM_RANDOM")) begin
      for (int unsigned row = 0; row < DEPTH; row++) begin
        for (int unsigned word = 0; word < FILL_WORDS; word++) fill[word*32+:32] = $urandom;
        mem_q[row] = fill[WIDTH-1:0];
      end
    end
  end
`endif

  // The output is defined only after a read; writes and idle cycles leave it unknown. A plain
  // always block, because the power-up fill above writes the array as well.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
      rd_out         <= 'x;
    end else if (ce_in) begin
      rd_out <= mem_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

  `HN_ASSERT_KNOWN(a_ce_known, ce_in, clk, 1'b1)

endmodule
