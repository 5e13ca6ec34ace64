// ============================================================================
// hn_ram_sp.sv : one-port RAM wrapper
// ============================================================================

`include "hn_assert.svh"

module hn_ram_sp #(
  parameter int unsigned DEPTH  = 64,
  parameter int unsigned WIDTH  = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              req_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  output logic [WIDTH-1:0]  rdata_o
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Read data is valid the cycle after a read request and holds until the next
  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

  `HN_ASSERT(a_addr_range, req_i |-> (addr_i < ADDR_W'(DEPTH)))

endmodule
