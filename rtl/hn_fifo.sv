// ============================================================================
// hn_fifo.sv : small flop FIFO with optional bypass
// ============================================================================

`include "hn_assert.svh"

module hn_fifo #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 8,
    parameter  bit          BYPASS  = 1'b0,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  logic [  WIDTH-1:0] data_i,
    input  logic               pop_i,
    output logic [  WIDTH-1:0] data_o,
    output logic               empty_o,
    output logic               full_o,
    output logic [COUNT_W-1:0] count_o
);

  logic [  WIDTH-1:0] mem_q   [DEPTH];
  logic [  PTR_W-1:0] wptr_q;
  logic [  PTR_W-1:0] rptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               stored_empty;
  logic               pass;
  logic               store;
  logic               take;

  // ==========================================================================
  // Bypass
  // ==========================================================================
  // With BYPASS set, an entry pushed into an empty FIFO is the head in the
  // same cycle, and a pop in that cycle takes it without storing it.

  assign stored_empty = (count_q == '0);
  assign pass         = BYPASS && stored_empty && push_i && pop_i;
  assign store        = push_i && !pass;
  assign take         = pop_i && !pass;

  // ==========================================================================
  // Pointers
  // ==========================================================================

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(DEPTH - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q  <= '0;
      rptr_q  <= '0;
      count_q <= '0;
    end else begin
      if (store) begin
        wptr_q <= next_ptr(wptr_q);
      end
      if (take) begin
        rptr_q <= next_ptr(rptr_q);
      end
      count_q <= count_q + COUNT_W'(store) - COUNT_W'(take);
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < DEPTH; i++) begin
        mem_q[i] <= '0;
      end
    end else if (store) begin
      mem_q[wptr_q] <= data_i;
    end
  end

  if (BYPASS) begin : g_bypass
    assign data_o  = stored_empty ? data_i : mem_q[rptr_q];
    assign empty_o = stored_empty && !push_i;
  end else begin : g_plain
    assign data_o  = mem_q[rptr_q];
    assign empty_o = stored_empty;
  end

  assign full_o  = (count_q == COUNT_W'(DEPTH));
  assign count_o = count_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HN_ASSERT(a_no_overflow, push_i |-> (!full_o || pop_i))
  `HN_ASSERT(a_no_underflow, pop_i |-> !empty_o)
  `HN_ASSERT(a_count_range, count_q <= COUNT_W'(DEPTH))
  `HN_COVER(c_full, full_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
