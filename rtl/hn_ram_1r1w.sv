// ============================================================================
// hn_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

`include "hn_assert.svh"

module hn_ram_1r1w #(
  parameter int unsigned DEPTH  = 64,
  parameter int unsigned WIDTH  = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [WIDTH-1:0]  rdata_o,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [WIDTH-1:0]  wdata_i
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // A read of the address written in the same cycle returns the old data
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end

  `HN_ASSERT(a_raddr_range, re_i |-> (raddr_i < ADDR_W'(DEPTH)))
  `HN_ASSERT(a_waddr_range, we_i |-> (waddr_i < ADDR_W'(DEPTH)))

endmodule
