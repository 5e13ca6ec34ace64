// ============================================================================
// hn_sq_arbiter_rams.sv : slot and link RAMs of the list stages
// ============================================================================

`include "hn_assert.svh"

module hn_sq_arbiter_rams
  import hn_pkg::*;
#(
    parameter  int unsigned NUM_VQ   = 514,
    parameter  int unsigned ROW_W    = 46,
    localparam int unsigned VQ_IDX_W = $clog2(NUM_VQ)
) (
    input logic clk_i,
    input logic rst_ni,

    // Read in stage one
    input logic                re_i,
    input logic [VQ_IDX_W-1:0] raddr_i,

    // Row and link as stage two sees them
    output logic  [ROW_W-1:0] row_o,
    output slot_t             link_o,

    // Writes of stage two
    input logic                 row_we_i,
    input logic  [VQ_IDX_W-1:0] row_waddr_i,
    input logic  [   ROW_W-1:0] row_wdata_i,
    input logic                 link_we_i,
    input logic  [VQ_IDX_W-1:0] link_waddr_i,
    input slot_t                link_wdata_i
);

  // ==========================================================================
  // RAMs and forwarding
  // ==========================================================================
  // Stage two writes back the row and the link that stage one read. A write
  // to the address being read returns the old data, so the new data is
  // registered and used in its place in the next cycle.

  logic  [ROW_W-1:0] row_rdata;
  slot_t             link_rdata;
  logic              row_fwd_q;
  logic  [ROW_W-1:0] row_fwd_data_q;
  logic              link_fwd_q;
  slot_t             link_fwd_data_q;

  hn_ram_1r1w #(
      .DEPTH(NUM_VQ),
      .WIDTH(ROW_W)
  ) u_row_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(row_rdata),
      .we_i   (row_we_i),
      .waddr_i(row_waddr_i),
      .wdata_i(row_wdata_i)
  );

  hn_ram_1r1w #(
      .DEPTH(NUM_VQ),
      .WIDTH(SLOT_W)
  ) u_link_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(link_rdata),
      .we_i   (link_we_i),
      .waddr_i(link_waddr_i),
      .wdata_i(link_wdata_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_fwd_q      <= 1'b0;
      link_fwd_data_q <= '0;
      row_fwd_q       <= 1'b0;
      row_fwd_data_q  <= '0;
    end else begin
      link_fwd_q      <= link_we_i && (link_waddr_i == raddr_i);
      link_fwd_data_q <= link_wdata_i;
      row_fwd_q       <= row_we_i && (row_waddr_i == raddr_i);
      row_fwd_data_q  <= row_wdata_i;
    end
  end

  assign row_o  = row_fwd_q ? row_fwd_data_q : row_rdata;
  assign link_o = link_fwd_q ? link_fwd_data_q : link_rdata;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_KNOWN(a_row_we_known, row_we_i)
  `HN_ASSERT_KNOWN(a_link_we_known, link_we_i)
  `HN_ASSERT(a_row_waddr, row_we_i |-> row_waddr_i < VQ_IDX_W'(NUM_VQ))
  `HN_ASSERT(a_link_waddr, link_we_i |-> link_waddr_i < VQ_IDX_W'(NUM_VQ))
  /* verilator lint_on SYNCASYNCNET */

  `HN_COVER(c_link_fwd, link_fwd_q)
  `HN_COVER(c_row_fwd, row_fwd_q)

endmodule
