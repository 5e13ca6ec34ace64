// ============================================================================
// hn_cmd_tracker_tagq.sv : tag queue in a one-read one-write RAM
// ============================================================================

`include "hn_assert.svh"

module hn_cmd_tracker_tagq
  import hn_pkg::*;
#(
    parameter  int unsigned DEPTH   = 1024,
    parameter  bit          FILL    = 1'b0,              // hold every tag once after reset
    parameter  int unsigned WIDTH   = TAG_W,             // tag in the low bits, side data above
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    output logic             ready_o,
    input  logic             push_i,
    input  logic [WIDTH-1:0] tag_i,
    input  logic             pop_i,
    output logic [WIDTH-1:0] tag_o,
    output logic             valid_o
);

  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_W = 2;

  logic               fill_q;
  logic [  PTR_W-1:0] wptr_q;
  logic [  PTR_W-1:0] rptr_q;
  logic [COUNT_W-1:0] ram_count_q;
  logic [COUNT_W-1:0] total_q;
  logic               read_pend_q;
  logic [  WIDTH-1:0] out_q       [OUT_DEPTH];
  logic [  OUT_W-1:0] out_count_q;

  logic               ram_we;
  logic [  PTR_W-1:0] ram_waddr;
  logic [  WIDTH-1:0] ram_wdata;
  logic               ram_re;
  logic [  WIDTH-1:0] ram_rdata;

  // ==========================================================================
  // RAM and fill sweep
  // ==========================================================================

  assign ram_we = push_i | fill_q;
  assign ram_waddr = wptr_q;
  assign ram_wdata = fill_q ? WIDTH'(wptr_q) : tag_i;
  assign ram_re    = (ram_count_q != '0) && ((OUT_W + 1)'(out_count_q) + (OUT_W + 1)'(read_pend_q)
                                             < (OUT_W + 1)'(OUT_DEPTH));

  hn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ram_re),
      .raddr_i(rptr_q),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q      <= FILL;
      wptr_q      <= '0;
      rptr_q      <= '0;
      ram_count_q <= '0;
      total_q     <= '0;
      read_pend_q <= 1'b0;
    end else begin
      if (ram_we) begin
        wptr_q <= wptr_q + 1'b1;
      end
      if (fill_q && (wptr_q == PTR_W'(DEPTH - 1))) begin
        fill_q <= 1'b0;
      end
      if (ram_re) begin
        rptr_q <= rptr_q + 1'b1;
      end
      ram_count_q <= ram_count_q + COUNT_W'(ram_we) - COUNT_W'(ram_re);
      total_q     <= total_q + COUNT_W'(ram_we) - COUNT_W'(pop_i);
      read_pend_q <= ram_re;
    end
  end

  // ==========================================================================
  // Read-ahead buffer
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < OUT_DEPTH; i++) begin
        out_q[i] <= '0;
      end
      out_count_q <= '0;
    end else begin
      if (pop_i) begin
        for (int i = 0; i < OUT_DEPTH - 1; i++) begin
          out_q[i] <= out_q[i+1];
        end
      end
      if (read_pend_q) begin
        out_q[out_count_q-OUT_W'(pop_i)] <= ram_rdata;
      end
      out_count_q <= out_count_q + OUT_W'(read_pend_q) - OUT_W'(pop_i);
    end
  end

  assign tag_o   = out_q[0];
  assign valid_o = (out_count_q != '0);
  assign ready_o = !fill_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HN_ASSERT(a_no_overflow, push_i |-> (!fill_q && (total_q < COUNT_W'(DEPTH))))
  `HN_ASSERT(a_no_underflow, pop_i |-> valid_o)
  `HN_ASSERT(a_push_range, push_i |-> ({1'b0, tag_i[TAG_W-1:0]} < (TAG_W + 1)'(DEPTH)))
  `HN_ASSERT(a_pop_range, valid_o |-> ({1'b0, tag_o[TAG_W-1:0]} < (TAG_W + 1)'(DEPTH)))
  /* verilator lint_on SYNCASYNCNET */

endmodule
