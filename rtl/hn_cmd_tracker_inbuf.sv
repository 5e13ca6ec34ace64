// ============================================================================
// hn_cmd_tracker_inbuf.sv : tracker input buffers with registered readies
// ============================================================================

`include "hn_assert.svh"

module hn_cmd_tracker_inbuf
  import hn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Ports
    input  be_xfer_t  be_xfer_i,
    input  logic      be_xfer_valid_i,
    output logic      be_xfer_ready_o,
    input  be_cpl_t   be_cpl_i,
    input  logic      be_cpl_valid_i,
    output logic      be_cpl_ready_o,
    input  be_abort_t be_abort_ack_i,
    input  logic      be_abort_ack_valid_i,
    output logic      be_abort_ack_ready_o,
    input  fw_cpl_t   fw_cpl_i,
    input  logic      fw_cpl_valid_i,
    output logic      fw_cpl_ready_o,
    input  evt_ack_t  evt_ack_i,
    input  logic      evt_ack_valid_i,
    output logic      evt_ack_ready_o,

    // Heads toward the event arbiter
    output be_xfer_t  xfer_o,
    output logic      xfer_valid_o,
    input  logic      xfer_take_i,
    output be_cpl_t   cpl_o,
    output logic      cpl_valid_o,
    input  logic      cpl_take_i,
    output be_abort_t ack_o,
    output logic      ack_valid_o,
    input  logic      ack_take_i,
    output fw_cpl_t   fw_cpl_o,
    output logic      fw_cpl_valid_o,
    input  logic      fw_cpl_take_i,
    input  logic      fw_cpl_finish_i,
    output evt_ack_t  evt_ack_o,
    output logic      evt_ack_valid_o,
    input  logic      evt_ack_take_i,

    output logic empty_o
);

  localparam int unsigned DEPTH = 2;

  // ==========================================================================
  // Transfer requests
  // ==========================================================================
  // Two entries kept apart rather than in the common FIFO, because a buffered
  // completion compares its tag with both.

  be_xfer_t       xfer_q      [DEPTH];
  logic     [1:0] xfer_vld_q;
  logic           xfer_rptr_q;
  logic           xfer_wptr_q;
  logic           xfer_push;
  logic           xfer_full;

  assign xfer_full       = xfer_vld_q[0] && xfer_vld_q[1];
  assign be_xfer_ready_o = enable_i && !xfer_full;
  assign xfer_push       = be_xfer_valid_i && be_xfer_ready_o;
  assign xfer_o          = xfer_q[xfer_rptr_q];
  assign xfer_valid_o    = xfer_vld_q[xfer_rptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xfer_q[0]   <= '0;
      xfer_q[1]   <= '0;
      xfer_vld_q  <= '0;
      xfer_rptr_q <= 1'b0;
      xfer_wptr_q <= 1'b0;
    end else begin
      if (xfer_take_i) begin
        xfer_vld_q[xfer_rptr_q] <= 1'b0;
        xfer_rptr_q             <= !xfer_rptr_q;
      end
      if (xfer_push) begin
        xfer_q[xfer_wptr_q]     <= be_xfer_i;
        xfer_vld_q[xfer_wptr_q] <= 1'b1;
        xfer_wptr_q             <= !xfer_wptr_q;
      end
    end
  end

  // ==========================================================================
  // Completions
  // ==========================================================================
  // The head completion waits while a request of its tag is buffered or
  // offered, so every request the back end made before or with it is counted
  // first. The port compare ends at the arbiter's registers and reaches no
  // ready.

  logic cpl_empty;
  logic cpl_full;
  logic cpl_hold;

  // The counts are not needed beside the flags
  /* verilator lint_off PINCONNECTEMPTY */
  hn_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(be_cpl_t))
  ) u_cpl_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (be_cpl_valid_i && be_cpl_ready_o),
      .data_i (be_cpl_i),
      .pop_i  (cpl_take_i),
      .data_o (cpl_o),
      .empty_o(cpl_empty),
      .full_o (cpl_full),
      .count_o()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign cpl_hold = (xfer_vld_q[0] && (xfer_q[0].tag == cpl_o.tag))
                  || (xfer_vld_q[1] && (xfer_q[1].tag == cpl_o.tag))
                  || (be_xfer_valid_i && (be_xfer_i.tag == cpl_o.tag));
  assign be_cpl_ready_o = enable_i && !cpl_full;
  assign cpl_valid_o = !cpl_empty && !cpl_hold;

  // ==========================================================================
  // Abort acknowledgements, firmware completions and event acknowledgements
  // ==========================================================================

  logic ack_empty;
  logic ack_full;
  logic fw_busy_q;
  logic fw_pend_q;
  logic fw_ready_q;
  fw_cpl_t fw_q;
  logic evt_ack_empty;
  logic evt_ack_full;

  // The counts are not needed beside the flags
  /* verilator lint_off PINCONNECTEMPTY */
  hn_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(be_abort_t))
  ) u_ack_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (be_abort_ack_valid_i && be_abort_ack_ready_o),
      .data_i (be_abort_ack_i),
      .pop_i  (ack_take_i),
      .data_o (ack_o),
      .empty_o(ack_empty),
      .full_o (ack_full),
      .count_o()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign be_abort_ack_ready_o = enable_i && !ack_full;
  assign ack_valid_o = !ack_empty;

  // A firmware completion is copied into a register while its posting write
  // holds it, and its ready rises only once the tracker has taken it and the
  // PRP engine has taken the context that ends the command's transfers. A
  // transfer started after the write ends is then always refused.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_busy_q  <= 1'b0;
      fw_pend_q  <= 1'b0;
      fw_ready_q <= 1'b0;
      fw_q       <= '0;
    end else begin
      if (enable_i && fw_cpl_valid_i && !fw_busy_q) begin
        fw_busy_q <= 1'b1;
        fw_pend_q <= 1'b1;
        fw_q      <= fw_cpl_i;
      end
      if (fw_cpl_take_i) begin
        fw_pend_q <= 1'b0;
      end
      if (fw_cpl_finish_i) begin
        fw_ready_q <= 1'b1;
      end
      if (fw_ready_q && fw_cpl_valid_i) begin
        fw_ready_q <= 1'b0;
        fw_busy_q  <= 1'b0;
      end
    end
  end

  assign fw_cpl_ready_o = fw_ready_q;
  assign fw_cpl_o       = fw_q;
  assign fw_cpl_valid_o = fw_pend_q;

  // The counts are not needed beside the flags
  /* verilator lint_off PINCONNECTEMPTY */
  hn_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(evt_ack_t))
  ) u_evt_ack_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (evt_ack_valid_i && evt_ack_ready_o),
      .data_i (evt_ack_i),
      .pop_i  (evt_ack_take_i),
      .data_o (evt_ack_o),
      .empty_o(evt_ack_empty),
      .full_o (evt_ack_full),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign evt_ack_ready_o = enable_i && !evt_ack_full;
  assign evt_ack_valid_o = !evt_ack_empty;

  assign empty_o = (xfer_vld_q == '0) && cpl_empty && ack_empty && !fw_busy_q && evt_ack_empty;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_xfer_in_hs, be_xfer_valid_i, be_xfer_ready_o, be_xfer_i)
  `HN_ASSERT_HANDSHAKE(a_cpl_in_hs, be_cpl_valid_i, be_cpl_ready_o, be_cpl_i)
  `HN_ASSERT_HANDSHAKE(a_ack_in_hs, be_abort_ack_valid_i, be_abort_ack_ready_o, be_abort_ack_i)
  `HN_ASSERT_HANDSHAKE(a_fw_cpl_in_hs, fw_cpl_valid_i, fw_cpl_ready_o, fw_cpl_i)
  `HN_ASSERT(a_xfer_take_valid, xfer_take_i |-> xfer_valid_o)
  `HN_ASSERT(a_cpl_take_valid, cpl_take_i |-> cpl_valid_o)
  `HN_ASSERT(a_ack_take_valid, ack_take_i |-> ack_valid_o)
  `HN_ASSERT(a_fw_cpl_take_valid, fw_cpl_take_i |-> fw_cpl_valid_o)
  `HN_ASSERT(a_fw_cpl_finish_taken, fw_cpl_finish_i |-> (fw_busy_q && !fw_pend_q && !fw_ready_q))
  `HN_ASSERT(a_fw_cpl_held, fw_busy_q |-> fw_cpl_valid_i)
  `HN_ASSERT(a_evt_ack_take_valid, evt_ack_take_i |-> evt_ack_valid_o)
  `HN_ASSERT(a_xfer_in_order, (xfer_vld_q == 2'b11) |-> (xfer_rptr_q == xfer_wptr_q))
  `HN_COVER(c_cpl_held, !cpl_empty && cpl_hold)
  `HN_COVER(c_cpl_held_port, !cpl_empty && be_xfer_valid_i && (be_xfer_i.tag == cpl_o.tag))
  /* verilator lint_on SYNCASYNCNET */

endmodule
