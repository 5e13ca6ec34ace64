// ============================================================================
// fakeram7_128x64.sv : simulation model of the fakeram7_128x64 macro
// ============================================================================

`include "hn_assert.svh"

module fakeram7_128x64 (
  input  logic [ 6:0] addr_in,
  input  logic        ce_in,
  input  logic        clk,
  input  logic [63:0] wd_in,
  input  logic        we_in,
  output logic [63:0] rd_out
);

  hn_sim_fakeram #(
    .DEPTH(128),
    .WIDTH(64)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

  `HN_ASSERT(a_ctrl_known, ce_in |-> !$isunknown({we_in, addr_in}), clk, 1'b1)

endmodule
