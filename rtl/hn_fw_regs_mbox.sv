// ============================================================================
// hn_fw_regs_mbox.sv : admin command mailbox
// ============================================================================

`include "hn_assert.svh"

module hn_fw_regs_mbox
  import hn_pkg::*;
#(
    parameter  int unsigned DEPTH = 32,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = PTR_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Commands from the tracker
    input  mbox_cmd_t mbox_i,
    input  logic      mbox_valid_i,
    output logic      mbox_ready_o,

    // Head read, entry valid the cycle after rd_i and held until the next read
    input  logic                  rd_i,
    output mbox_cmd_t             head_o,
    input  logic                  pop_i,
    output logic      [CNT_W-1:0] count_o,
    output logic                  push_o
);

  localparam int unsigned ENTRY_W = $bits(mbox_cmd_t);

  logic      [PTR_W-1:0] head_q;
  logic      [PTR_W-1:0] tail_q;
  logic      [CNT_W-1:0] count_q;
  logic                  take;
  logic                  push;
  mbox_cmd_t             push_data;
  logic                  hold_valid_q;
  mbox_cmd_t             hold_q;
  logic                  ram_req;
  logic      [PTR_W-1:0] ram_addr;

  // A firmware read takes the one-port RAM first. A command that meets it
  // waits in the hold register, so the ready never depends on the APB inputs.
  assign mbox_ready_o = !hold_valid_q && (32'(count_q) < DEPTH);
  assign take         = mbox_valid_i && mbox_ready_o;
  assign push         = (take || hold_valid_q) && !rd_i;
  assign push_data    = hold_valid_q ? hold_q : mbox_i;

  assign ram_req      = rd_i || push;
  assign ram_addr     = rd_i ? head_q : tail_q;

  hn_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (push),
      .addr_i (ram_addr),
      .wdata_i(push_data),
      .rdata_o(head_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
      hold_valid_q <= 1'b0;
      hold_q       <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop_i) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop_i);

      // The hold register loads whenever it is empty, so its wide enable
      // stays off the APB decode path
      if (!hold_valid_q) begin
        hold_q <= mbox_i;
      end
      if (take && rd_i) begin
        hold_valid_q <= 1'b1;
      end else if (push) begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  assign count_o = count_q;
  assign push_o  = push;

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_overflow, push |-> (32'(count_q) < DEPTH))
  `HN_ASSERT(a_underflow, pop_i |-> (count_q != '0))
  `HN_ASSERT(a_pow2, (1 << PTR_W) == DEPTH)
  `HN_ASSERT_KNOWN(a_ready_known, mbox_ready_o)
  `HN_ASSERT(a_hold_one, hold_valid_q |-> !take)
  `HN_ASSERT(a_hold_room, hold_valid_q |-> (32'(count_q) < DEPTH))
  /* verilator lint_on SYNCASYNCNET */

endmodule
