// ============================================================================
// hn_fw_regs_evt.sv : firmware event arbiter and FIFO
// ============================================================================

`include "hn_assert.svh"

module hn_fw_regs_evt
  import hn_pkg::*;
#(
    parameter  int unsigned NUM_SRC = 5,
    parameter  int unsigned DEPTH   = 64,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned CNT_W   = PTR_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Event sources
    input  fw_evt_t [NUM_SRC-1:0] evt_i,
    input  logic    [NUM_SRC-1:0] evt_valid_i,
    output logic    [NUM_SRC-1:0] evt_ready_o,

    // Head read, entry valid the cycle after rd_i and held until the next read
    input  logic                rd_i,
    output fw_evt_t             head_o,
    input  logic                pop_i,
    output logic    [CNT_W-1:0] count_o,
    output logic                push_o
);

  localparam int unsigned SRC_W = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1;

  logic    [  PTR_W-1:0] head_q;
  logic    [  PTR_W-1:0] tail_q;
  logic    [  CNT_W-1:0] count_q;
  logic    [  SRC_W-1:0] last_q;
  logic    [  SRC_W-1:0] grant;
  logic                  grant_valid;
  logic                  room;
  logic                  push;
  logic    [NUM_SRC-1:0] held_q;
  fw_evt_t [NUM_SRC-1:0] held_evt_q;
  logic    [NUM_SRC-1:0] leave;
  logic    [NUM_SRC-1:0] take;

  // ==========================================================================
  // Source registers
  // ==========================================================================
  // Each source hands its event to a register of its own, whose ready follows
  // only registered state, so no source valid reaches a source ready. A
  // source can post one event a cycle while its register drains into the
  // FIFO.

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
    assign leave[s]       = push && (grant == SRC_W'(s));
    assign evt_ready_o[s] = !held_q[s] || leave[s];
    assign take[s]        = evt_valid_i[s] && evt_ready_o[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[s]     <= 1'b0;
        held_evt_q[s] <= '0;
      end else begin
        if (take[s]) begin
          held_q[s]     <= 1'b1;
          held_evt_q[s] <= evt_i[s];
        end else if (leave[s]) begin
          held_q[s] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Round robin
  // ==========================================================================
  // The source after the last winner has the first claim. A full FIFO keeps
  // every register full, so no event is ever lost.

  always_comb begin
    grant       = '0;
    grant_valid = 1'b0;
    for (int k = NUM_SRC; k >= 1; k--) begin
      int unsigned src;
      src = 32'(last_q) + 32'(k);
      if (src >= NUM_SRC) begin
        src = src - NUM_SRC;
      end
      if (held_q[src]) begin
        grant       = SRC_W'(src);
        grant_valid = 1'b1;
      end
    end
  end

  assign room = (32'(count_q) < DEPTH);
  assign push = grant_valid && room;


  // ==========================================================================
  // FIFO
  // ==========================================================================

  hn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(fw_evt_t))
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (rd_i),
      .raddr_i(head_q),
      .rdata_o(head_o),
      .we_i   (push),
      .waddr_i(tail_q),
      .wdata_i(held_evt_q[grant])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      last_q  <= SRC_W'(NUM_SRC - 1);
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
        last_q <= grant;
      end
      if (pop_i) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop_i);
    end
  end

  assign count_o = count_q;
  assign push_o  = push;

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_overflow, push |-> room)
  `HN_ASSERT(a_underflow, pop_i |-> (count_q != '0))
  `HN_ASSERT(a_one_leave, $onehot0(leave))
  `HN_ASSERT(a_pow2, (1 << PTR_W) == DEPTH)
  `HN_COVER(c_full_hold, |evt_valid_i && !room && (&held_q))
  `HN_COVER(c_take_and_leave, |(take & leave))

`ifndef SYNTHESIS
  // A held event is pushed within NUM_SRC pushes
  int unsigned passed_over[NUM_SRC];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        passed_over[s] <= 0;
      end
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (!held_q[s] || leave[s]) begin
          passed_over[s] <= 0;
        end else if (push) begin
          passed_over[s] <= passed_over[s] + 1;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_fair
    `HN_ASSERT(a_fair, passed_over[s] < NUM_SRC)
  end
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
