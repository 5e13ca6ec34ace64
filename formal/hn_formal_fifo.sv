// ============================================================================
// hn_formal_fifo.sv : proof harness of the flop FIFO
// ============================================================================

module hn_formal_fifo #(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned WIDTH  = 8,
    parameter bit          BYPASS = 1'b0
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_i,
    input logic [WIDTH-1:0] data_i,
    input logic             pop_i,
    input logic [WIDTH-1:0] token_a_i,
    input logic [WIDTH-1:0] token_b_i
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned TALLY_W = 8;

  logic [  WIDTH-1:0] data_o;
  logic               empty_o;
  logic               full_o;
  logic [COUNT_W-1:0] count_o;

  hn_fifo #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .BYPASS(BYPASS)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (data_i),
      .pop_i  (pop_i),
      .data_o (data_o),
      .empty_o(empty_o),
      .full_o (full_o),
      .count_o(count_o)
  );

`ifdef FORMAL
  // ==========================================================================
  // Environment
  // ==========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (!first_q || !rst_ni);
    assume (!pop_i || !empty_o);
    assume (!push_i || !full_o || pop_i);
  end

  // ==========================================================================
  // Shadow tallies and two tokens
  // ==========================================================================
  // Token A and token B are two distinct values, each pushed at most once and
  // A before B. Position counters follow how many entries sit ahead of each
  // token, so a pop at position zero must return that token. Under BYPASS a
  // token pushed and popped in one cycle at an empty FIFO passes straight
  // through and is in and out at once.

  logic [WIDTH-1:0] token_a;
  logic [WIDTH-1:0] token_b;

  // Free first values, held from then on
  always_ff @(posedge clk_i) begin
    token_a <= token_a_i;
    token_b <= token_b_i;
  end

  logic [TALLY_W-1:0] pushed_q;
  logic [TALLY_W-1:0] popped_q;
  logic               a_in_q;
  logic               a_out_q;
  logic               b_in_q;
  logic               b_out_q;
  logic [COUNT_W-1:0] a_ahead_q;
  logic [COUNT_W-1:0] b_ahead_q;
  logic               push_a;
  logic               push_b;
  logic               pop_a;
  logic               pop_b;
  logic               pass_a;
  logic               pass_b;

  assign push_a = push_i && (data_i == token_a);
  assign push_b = push_i && (data_i == token_b);
  assign pop_a  = pop_i && a_in_q && !a_out_q && (a_ahead_q == '0);
  assign pop_b  = pop_i && b_in_q && !b_out_q && (b_ahead_q == '0);
  assign pass_a = BYPASS && push_a && pop_i && (count_o == '0);
  assign pass_b = BYPASS && push_b && pop_i && (count_o == '0);

  always_comb begin
    assume (first_q || ((token_a_i == token_a) && (token_b_i == token_b)));
    assume (token_a != token_b);
    assume (!push_a || !a_in_q);
    assume (!push_b || !b_in_q);
    assume (!push_b || a_in_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q  <= '0;
      popped_q  <= '0;
      a_in_q    <= 1'b0;
      a_out_q   <= 1'b0;
      b_in_q    <= 1'b0;
      b_out_q   <= 1'b0;
      a_ahead_q <= '0;
      b_ahead_q <= '0;
    end else begin
      pushed_q <= pushed_q + TALLY_W'(push_i);
      popped_q <= popped_q + TALLY_W'(pop_i);
      if (push_a) begin
        a_in_q    <= 1'b1;
        a_ahead_q <= count_o - COUNT_W'(pop_i);
      end else if (pop_i && (a_ahead_q != '0)) begin
        a_ahead_q <= a_ahead_q - 1'b1;
      end
      if (push_b) begin
        b_in_q    <= 1'b1;
        b_ahead_q <= count_o - COUNT_W'(pop_i);
      end else if (pop_i && (b_ahead_q != '0)) begin
        b_ahead_q <= b_ahead_q - 1'b1;
      end
      if (pop_a || pass_a) begin
        a_out_q <= 1'b1;
      end
      if (pop_b || pass_b) begin
        b_out_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Nothing lost or duplicated, no overflow
  p_conserve :
  assert property (@(posedge clk_i) !rst_ni || (pushed_q - popped_q == TALLY_W'(count_o)));
  p_bound :
  assert property (@(posedge clk_i) !rst_ni || (count_o <= COUNT_W'(DEPTH)));
  p_flags :
  assert property (@(posedge clk_i) !rst_ni || ((empty_o == ((count_o == '0) &&
                                                              !(BYPASS && push_i))) &&
                                                (full_o == (count_o == COUNT_W'(DEPTH)))));

  // Order and data kept
  p_token_a :
  assert property (@(posedge clk_i) !rst_ni || !pop_a || (data_o == token_a));
  p_token_b :
  assert property (@(posedge clk_i) !rst_ni || !pop_b || (data_o == token_b));
  p_pass_a :
  assert property (@(posedge clk_i) !rst_ni || !pass_a || (data_o == token_a));
  p_pass_b :
  assert property (@(posedge clk_i) !rst_ni || !pass_b || ((data_o == token_b) && a_out_q));
  p_order :
  assert property (@(posedge clk_i) !rst_ni || !pop_i || (data_o != token_b) || a_out_q
                   || !b_in_q || b_out_q);
  p_once :
  assert property (@(posedge clk_i) !rst_ni || !pop_i || (data_o != token_a) || !a_out_q
                   || !a_in_q);

  // Reachability
  c_both_out :
  cover property (@(posedge clk_i) rst_ni && a_out_q && b_out_q && full_o);
  if (BYPASS) begin : g_pass_cover
    c_pass :
    cover property (@(posedge clk_i) rst_ni && pass_b && full_o == 1'b0 && a_out_q);
  end
`endif

endmodule
