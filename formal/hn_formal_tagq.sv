// ============================================================================
// hn_formal_tagq.sv : proof harness of the tracker tag queue
// ============================================================================

module hn_formal_tagq
  import hn_pkg::*;
#(
    parameter int unsigned DEPTH = 8,
    parameter bit          FILL  = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input tag_t tag_i,
    input logic pop_i,
    input tag_t token_a_i,
    input tag_t token_b_i
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic ready_o;
  tag_t tag_o;
  logic valid_o;

  hn_cmd_tracker_tagq #(
      .DEPTH(DEPTH),
      .FILL (FILL)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ready_o(ready_o),
      .push_i (push_i),
      .tag_i  (tag_i),
      .pop_i  (pop_i),
      .tag_o  (tag_o),
      .valid_o(valid_o)
  );

`ifdef FORMAL
  // ==========================================================================
  // Environment
  // ==========================================================================

  logic               first_q = 1'b1;
  tag_t               token_a;
  tag_t               token_b;
  logic [COUNT_W-1:0] held_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    token_a <= token_a_i;
    token_b <= token_b_i;
  end

  always_comb begin
    assume (!first_q || !rst_ni);
    assume (first_q || ((token_a_i == token_a) && (token_b_i == token_b)));
    assume (!pop_i || valid_o);
    assume (!push_i || ready_o);
    assume (!push_i || (held_q < COUNT_W'(DEPTH)) || pop_i);
    assume (!push_i || (32'(tag_i) < DEPTH));
    assume (32'(token_a) < DEPTH);
    assume (32'(token_b) < DEPTH);
    assume (token_a != token_b);
  end

  // ==========================================================================
  // Shadow occupancy
  // ==========================================================================
  // A filling queue writes one tag a cycle while ready_o is low.

  logic fill_write;

  assign fill_write = FILL && !ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + COUNT_W'(fill_write) + COUNT_W'(push_i) - COUNT_W'(pop_i);
    end
  end

  // Occupancy and range, both modes
  p_no_pop_empty :
  assert property (@(posedge clk_i) !rst_ni || !valid_o || (held_q != '0));
  p_bound :
  assert property (@(posedge clk_i) !rst_ni || (held_q <= COUNT_W'(DEPTH)));
  p_range :
  assert property (@(posedge clk_i) !rst_ni || !valid_o || (32'(tag_o) < DEPTH));

  if (!FILL) begin : g_order
    // ========================================================================
    // Two tokens, order and data
    // ========================================================================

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

    assign push_a = push_i && (tag_i == token_a);
    assign push_b = push_i && (tag_i == token_b);
    assign pop_a  = pop_i && a_in_q && !a_out_q && (a_ahead_q == '0);
    assign pop_b  = pop_i && b_in_q && !b_out_q && (b_ahead_q == '0);

    always_comb begin
      assume (!push_a || !a_in_q);
      assume (!push_b || !b_in_q);
      assume (!push_b || a_in_q);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        a_in_q    <= 1'b0;
        a_out_q   <= 1'b0;
        b_in_q    <= 1'b0;
        b_out_q   <= 1'b0;
        a_ahead_q <= '0;
        b_ahead_q <= '0;
      end else begin
        if (push_a) begin
          a_in_q    <= 1'b1;
          a_ahead_q <= held_q - COUNT_W'(pop_i);
        end else if (pop_i && (a_ahead_q != '0)) begin
          a_ahead_q <= a_ahead_q - 1'b1;
        end
        if (push_b) begin
          b_in_q    <= 1'b1;
          b_ahead_q <= held_q - COUNT_W'(pop_i);
        end else if (pop_i && (b_ahead_q != '0)) begin
          b_ahead_q <= b_ahead_q - 1'b1;
        end
        if (pop_a) begin
          a_out_q <= 1'b1;
        end
        if (pop_b) begin
          b_out_q <= 1'b1;
        end
      end
    end

    p_token_a :
    assert property (@(posedge clk_i) !rst_ni || !pop_a || (tag_o == token_a));
    p_token_b :
    assert property (@(posedge clk_i) !rst_ni || !pop_b || (tag_o == token_b));
    p_order :
    assert property (@(posedge clk_i) !rst_ni || !pop_i || (tag_o != token_b) || a_out_q
                     || !b_in_q || b_out_q);
    p_once :
    assert property (@(posedge clk_i) !rst_ni || !pop_i || (tag_o != token_a) || !a_out_q
                     || !a_in_q);
    p_pop_bound :
    assert property (@(posedge clk_i) !rst_ni || !a_in_q || a_out_q || (a_ahead_q < held_q));

    c_both_out :
    cover property (@(posedge clk_i) rst_ni && a_out_q && b_out_q && (held_q == COUNT_W'(DEPTH)));
  end else begin : g_free_list
    // ========================================================================
    // One tag, never handed out twice
    // ========================================================================
    // Token A is a tag taken by the environment on a pop and given back on a
    // push. The environment gives back only what it holds.

    logic a_out_q;
    logic a_seen_q;

    always_comb begin
      assume (!push_i || (tag_i != token_a) || a_out_q);
      assume (!push_i || (tag_i != token_a) || !pop_i || (tag_o != token_a));
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        a_out_q  <= 1'b0;
        a_seen_q <= 1'b0;
      end else begin
        if (pop_i && (tag_o == token_a)) begin
          a_out_q  <= 1'b1;
          a_seen_q <= 1'b1;
        end else if (push_i && (tag_i == token_a)) begin
          a_out_q <= 1'b0;
        end
      end
    end

    p_exclusive :
    assert property (@(posedge clk_i) !rst_ni || !valid_o || !a_out_q || (tag_o != token_a));
    c_reuse :
    cover property (@(posedge clk_i) rst_ni && a_seen_q && !a_out_q && (held_q == COUNT_W'(DEPTH)));
  end
`endif

endmodule
