// ============================================================================
// hn_sim_fakeregfile.sv : behavioral one-read one-write fakeregfile macro
// ============================================================================

`include "hn_assert.svh"

module hn_sim_fakeregfile #(
  parameter  int unsigned DEPTH  = 64,
  parameter  int unsigned WIDTH  = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              rclk,
  input  logic              wclk,
  input  logic              ren_in,
  input  logic [ADDR_W-1:0] raddr_in,
  output logic [ WIDTH-1:0] rdata_out,
  input  logic              wen_in,
  input  logic [ADDR_W-1:0] waddr_in,
  input  logic [ WIDTH-1:0] wdata_in,
  input  logic [ WIDTH-1:0] wmask_in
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

  // Write through the bit mask. A plain always block, because the power-up fill above writes the
  // array as well.
  always @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read in the cycle of a write to the same row returns the old data
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  `HN_ASSERT_KNOWN(a_en_known, {ren_in, wen_in}, wclk, 1'b1)
  `HN_ASSERT(a_waddr_known, wen_in |-> !$isunknown({waddr_in, wmask_in}), wclk, 1'b1)

endmodule
