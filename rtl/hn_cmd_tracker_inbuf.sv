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
    input  be_xfer_t    be_xfer_i,
    input  logic        be_xfer_valid_i,
    output logic        be_xfer_ready_o,
    input  be_cpl_t     be_cpl_i,
    input  logic        be_cpl_valid_i,
    output logic        be_cpl_ready_o,
    input  be_abort_t   be_abort_ack_i,
    input  logic        be_abort_ack_valid_i,
    output logic        be_abort_ack_ready_o,
    input  fw_cpl_t     fw_cpl_i,
    input  logic        fw_cpl_valid_i,
    output logic        fw_cpl_ready_o,
    input  evt_ack_t    evt_ack_i,
    input  logic        evt_ack_valid_i,
    output logic        evt_ack_ready_o,
    input  tag_t        chunk_start_tag_i,
    input  logic        chunk_start_valid_i,
    output logic        chunk_start_ready_o,
    input  chunk_done_t chunk_done_i,
    input  logic        chunk_done_valid_i,
    output logic        chunk_done_ready_o,
    input  tag_t        tag_free_i,
    input  logic        tag_free_valid_i,
    output logic        tag_free_ready_o,
    input  fw_abort_t   fw_abort_i,
    input  logic        fw_abort_valid_i,
    output logic        fw_abort_ready_o,

    // Back-end dispatch handshake
    input logic be_fire_i,
    input tag_t be_fire_tag_i,

    // Heads toward the event arbiter
    output be_xfer_t          xfer_o,
    output logic              xfer_refuse_o,
    output logic              xfer_valid_o,
    input  logic              xfer_take_i,
    output be_cpl_t           cpl_o,
    output logic              cpl_valid_o,
    input  logic              cpl_take_i,
    output be_abort_t         ack_o,
    output logic              ack_valid_o,
    input  logic              ack_take_i,
    output fw_cpl_t           fw_cpl_o,
    output logic              fw_cpl_valid_o,
    input  logic              fw_cpl_take_i,
    input  logic              fw_cpl_finish_i,
    output evt_ack_t          evt_ack_o,
    output logic              evt_ack_valid_o,
    input  logic              evt_ack_take_i,
    output tag_t              start_tag_o,
    output logic              start_valid_o,
    input  logic              start_take_i,
    output logic        [1:0] start_count_o,
    input  logic              start_room_i,
    output chunk_done_t       done_o,
    output logic              done_valid_o,
    input  logic              done_take_i,
    output tag_t              free_tag_o,
    output logic              free_valid_o,
    input  logic              free_take_i,
    output logic        [1:0] free_count_o,
    input  logic              free_room_i,
    output fw_abort_t         fw_abort_o,
    output logic              fw_abort_valid_o,
    input  logic              fw_abort_take_i,
    output logic        [1:0] fw_abort_count_o,
    input  logic              fw_abort_room_i,

    output logic empty_o
);

  localparam int unsigned DEPTH = 2;

  // ==========================================================================
  // Transfer requests
  // ==========================================================================
  // Two entries kept apart rather than in the common FIFO, because a buffered
  // completion compares its tag with both.
  //
  // A request is marked refused when the back end did not hold its tag at
  // its transfer: when it was taken no later than the dispatch handshake of
  // its tag, or after the completion of its tag was taken without that
  // request on offer. The pipeline would otherwise decide such a request
  // after the dispatch event or before the completion event, and count it.

  be_xfer_t             xfer_q         [DEPTH];
  logic     [DEPTH-1:0] xfer_vld_q;
  logic     [DEPTH-1:0] xfer_refuse_q;
  logic                 xfer_rptr_q;
  logic                 xfer_wptr_q;
  logic                 xfer_push;
  logic                 xfer_full;
  logic                 xfer_hold;
  logic                 xfer_early;
  logic                 xfer_late;
  logic     [DEPTH-1:0] cpl_offer_used;

  assign xfer_full       = xfer_vld_q[0] && xfer_vld_q[1];
  assign be_xfer_ready_o = enable_i && !xfer_full;
  assign xfer_push       = be_xfer_valid_i && be_xfer_ready_o;
  assign xfer_o          = xfer_q[xfer_rptr_q];
  assign xfer_refuse_o   = xfer_refuse_q[xfer_rptr_q];
  assign xfer_valid_o    = xfer_vld_q[xfer_rptr_q] && !xfer_hold;
  assign xfer_early      = be_fire_i && (be_fire_tag_i == be_xfer_i.tag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xfer_q[0]     <= '0;
      xfer_q[1]     <= '0;
      xfer_vld_q    <= '0;
      xfer_refuse_q <= '0;
      xfer_rptr_q   <= 1'b0;
      xfer_wptr_q   <= 1'b0;
    end else begin
      for (int x = 0; x < DEPTH; x++) begin
        if (be_fire_i && xfer_vld_q[x] && (xfer_q[x].tag == be_fire_tag_i)) begin
          xfer_refuse_q[x] <= 1'b1;
        end
      end
      if (xfer_take_i) begin
        xfer_vld_q[xfer_rptr_q] <= 1'b0;
        xfer_rptr_q             <= !xfer_rptr_q;
      end
      if (xfer_push) begin
        xfer_q[xfer_wptr_q]        <= be_xfer_i;
        xfer_vld_q[xfer_wptr_q]    <= 1'b1;
        xfer_refuse_q[xfer_wptr_q] <= xfer_early || xfer_late;
        xfer_wptr_q                <= !xfer_wptr_q;
      end
    end
  end

  // ==========================================================================
  // Completions
  // ==========================================================================
  // The head completion waits while a request of its tag is buffered or was
  // refused in the cycle before, so every request the back end made before
  // or with it is counted first. A request still offered was offered in the
  // cycle before or is first offered with a completion that is not yet the
  // head, so the registered copy of the port is enough, and no port reaches
  // the select stage.

  // Two entries kept apart, because a request compares its tag with both.
  // Each keeps whether a request of its tag was refused on be_xfer in the
  // cycle it was taken. That request may still be taken after it, once.

  be_cpl_t             cpl_q       [DEPTH];
  logic    [DEPTH-1:0] cpl_vld_q;
  logic    [DEPTH-1:0] cpl_offer_q;
  logic                cpl_rptr_q;
  logic                cpl_wptr_q;
  logic                cpl_push;
  logic                cpl_empty;
  logic                cpl_full;
  logic                cpl_hold;
  logic                cpl_offered;
  logic    [DEPTH-1:0] cpl_same;

  assign cpl_empty   = (cpl_vld_q == '0);
  assign cpl_full    = (cpl_vld_q == '1);
  assign cpl_push    = be_cpl_valid_i && be_cpl_ready_o;
  assign cpl_o       = cpl_q[cpl_rptr_q];
  assign cpl_offered = be_xfer_valid_i && !be_xfer_ready_o && (be_xfer_i.tag == be_cpl_i.tag);

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      cpl_same[e] = cpl_vld_q[e] && (cpl_q[e].tag == be_xfer_i.tag);
    end
    cpl_offer_used = cpl_same & cpl_offer_q & {DEPTH{xfer_push}};
  end

  // Taken after a completion of its tag that it was not on offer for
  assign xfer_late = ((cpl_same & ~cpl_offer_q) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_q[0]    <= '0;
      cpl_q[1]    <= '0;
      cpl_vld_q   <= '0;
      cpl_offer_q <= '0;
      cpl_rptr_q  <= 1'b0;
      cpl_wptr_q  <= 1'b0;
    end else begin
      cpl_offer_q <= cpl_offer_q & ~cpl_offer_used;
      if (cpl_take_i) begin
        cpl_vld_q[cpl_rptr_q] <= 1'b0;
        cpl_rptr_q            <= !cpl_rptr_q;
      end
      if (cpl_push) begin
        cpl_q[cpl_wptr_q]       <= be_cpl_i;
        cpl_vld_q[cpl_wptr_q]   <= 1'b1;
        cpl_offer_q[cpl_wptr_q] <= cpl_offered;
        cpl_wptr_q              <= !cpl_wptr_q;
      end
    end
  end

  logic xfer_wait_q;
  tag_t xfer_wait_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xfer_wait_q     <= 1'b0;
      xfer_wait_tag_q <= '0;
    end else begin
      xfer_wait_q     <= be_xfer_valid_i && !be_xfer_ready_o;
      xfer_wait_tag_q <= be_xfer_i.tag;
    end
  end

  assign cpl_hold = (xfer_vld_q[0] && (xfer_q[0].tag == cpl_o.tag))
                  || (xfer_vld_q[1] && (xfer_q[1].tag == cpl_o.tag))
                  || (xfer_wait_q && (xfer_wait_tag_q == cpl_o.tag));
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
  logic start_empty;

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

  // The copy waits while a chunk start is buffered or was refused in the
  // cycle before. A start offered no later than the completion is then
  // counted first, because the copy is taken one cycle after the offer.
  logic start_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_wait_q <= 1'b0;
    end else begin
      start_wait_q <= chunk_start_valid_i && !chunk_start_ready_o;
    end
  end

  assign fw_cpl_ready_o = fw_ready_q;
  assign fw_cpl_o       = fw_q;
  assign fw_cpl_valid_o = fw_pend_q && start_empty && !start_wait_q;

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

  // ==========================================================================
  // Chunk starts and dones
  // ==========================================================================
  // A buffered chunk start always has a place in the stray table, reserved
  // through start_room_i before its ready rose, so it waits only for a mailbox
  // dispatch event. Every chunk done waits while a start is buffered, because
  // the start of that chunk may still be there.

  logic       start_full;
  logic [1:0] start_count;

  hn_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(tag_t))
  ) u_start_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (chunk_start_valid_i && chunk_start_ready_o),
      .data_i (chunk_start_tag_i),
      .pop_i  (start_take_i),
      .data_o (start_tag_o),
      .empty_o(start_empty),
      .full_o (start_full),
      .count_o(start_count)
  );

  assign chunk_start_ready_o = enable_i && !start_full && start_room_i;
  assign start_valid_o       = !start_empty;
  assign start_count_o       = start_count;

  // Two entries kept apart, because the transfer request head compares its
  // tag with both
  chunk_done_t       done_q      [DEPTH];
  logic        [1:0] done_vld_q;
  logic              done_rptr_q;
  logic              done_wptr_q;
  logic              done_push;
  logic              done_full;

  assign done_full          = done_vld_q[0] && done_vld_q[1];
  assign chunk_done_ready_o = enable_i && !done_full;
  assign done_push          = chunk_done_valid_i && chunk_done_ready_o;
  assign done_o             = done_q[done_rptr_q];
  assign done_valid_o       = done_vld_q[done_rptr_q] && start_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q[0]   <= '0;
      done_q[1]   <= '0;
      done_vld_q  <= '0;
      done_rptr_q <= 1'b0;
      done_wptr_q <= 1'b0;
    end else begin
      if (done_take_i) begin
        done_vld_q[done_rptr_q] <= 1'b0;
        done_rptr_q             <= !done_rptr_q;
      end
      if (done_push) begin
        done_q[done_wptr_q]     <= chunk_done_i;
        done_vld_q[done_wptr_q] <= 1'b1;
        done_wptr_q             <= !done_wptr_q;
      end
    end
  end

  // A transfer request waits for a buffered chunk done of its tag, so a data
  // error that ended before the request was taken fails it. The tag matches
  // are kept in flops, set as either entry is written, which keeps the
  // compare ahead of the select stage.
  logic [DEPTH-1:0][DEPTH-1:0] same_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      same_tag_q <= '0;
    end else begin
      for (int x = 0; x < DEPTH; x++) begin
        for (int d = 0; d < DEPTH; d++) begin
          if (xfer_push && (xfer_wptr_q == 1'(x)) && done_push && (done_wptr_q == 1'(d))) begin
            same_tag_q[x][d] <= (be_xfer_i.tag == chunk_done_i.tag);
          end else if (xfer_push && (xfer_wptr_q == 1'(x))) begin
            same_tag_q[x][d] <= (be_xfer_i.tag == done_q[d].tag);
          end else if (done_push && (done_wptr_q == 1'(d))) begin
            same_tag_q[x][d] <= (xfer_q[x].tag == chunk_done_i.tag);
          end
        end
      end
    end
  end

  assign xfer_hold = (done_vld_q & same_tag_q[xfer_rptr_q]) != '0;

  // ==========================================================================
  // Tag frees and firmware aborts
  // ==========================================================================
  // As for chunk starts, the queue behind the pipeline that each may fill
  // has a place reserved for every buffered entry before its ready rises.

  logic       free_empty;
  logic       free_full;
  logic [1:0] free_count;
  logic       abort_empty;
  logic       abort_full;
  logic [1:0] abort_count;

  hn_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(tag_t))
  ) u_free_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (tag_free_valid_i && tag_free_ready_o),
      .data_i (tag_free_i),
      .pop_i  (free_take_i),
      .data_o (free_tag_o),
      .empty_o(free_empty),
      .full_o (free_full),
      .count_o(free_count)
  );

  hn_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(fw_abort_t))
  ) u_abort_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fw_abort_valid_i && fw_abort_ready_o),
      .data_i (fw_abort_i),
      .pop_i  (fw_abort_take_i),
      .data_o (fw_abort_o),
      .empty_o(abort_empty),
      .full_o (abort_full),
      .count_o(abort_count)
  );

  assign tag_free_ready_o = enable_i && !free_full && free_room_i;
  assign fw_abort_ready_o = enable_i && !abort_full && fw_abort_room_i;
  assign free_valid_o = !free_empty;
  assign fw_abort_valid_o = !abort_empty;
  assign free_count_o = free_count;
  assign fw_abort_count_o = abort_count;

  assign empty_o = (xfer_vld_q == '0) && cpl_empty && ack_empty && !fw_busy_q && evt_ack_empty
                 && start_empty && (done_vld_q == '0) && free_empty && abort_empty;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic xfer_hold_direct;

  assign xfer_hold_direct = (done_vld_q[0] && (done_q[0].tag == xfer_o.tag))
                          || (done_vld_q[1] && (done_q[1].tag == xfer_o.tag));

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
  `HN_ASSERT(a_start_take_valid, start_take_i |-> start_valid_o)
  `HN_ASSERT(a_done_take_valid, done_take_i |-> done_valid_o)
  `HN_ASSERT(a_free_take_valid, free_take_i |-> free_valid_o)
  `HN_ASSERT(a_fw_abort_take_valid, fw_abort_take_i |-> fw_abort_valid_o)
  `HN_ASSERT(a_xfer_in_order, (xfer_vld_q == 2'b11) |-> (xfer_rptr_q == xfer_wptr_q))
  `HN_ASSERT(a_cpl_in_order, (cpl_vld_q == 2'b11) |-> (cpl_rptr_q == cpl_wptr_q))
  `HN_ASSERT(a_cpl_take_head, cpl_take_i |-> cpl_vld_q[cpl_rptr_q])
  `HN_ASSERT(a_cpl_offer_live, (cpl_offer_q & ~cpl_vld_q) == '0)
  `HN_ASSERT(a_done_in_order, (done_vld_q == 2'b11) |-> (done_rptr_q == done_wptr_q))
  `HN_ASSERT(a_same_tag_kept, xfer_hold == xfer_hold_direct)
  `HN_COVER(c_cpl_held, !cpl_empty && cpl_hold)
  `HN_COVER(c_cpl_held_port, !cpl_empty && xfer_wait_q && (xfer_wait_tag_q == cpl_o.tag))
  `HN_COVER(c_fw_cpl_held, fw_pend_q && !(start_empty && !start_wait_q))
  `HN_COVER(c_done_held, done_vld_q[done_rptr_q] && !start_empty)
  `HN_COVER(c_xfer_held, xfer_vld_q[xfer_rptr_q] && xfer_hold)
  `HN_COVER(c_xfer_early_port, xfer_push && xfer_early)
  `HN_COVER(
      c_xfer_early_buffered,
      be_fire_i && ((xfer_vld_q & ~xfer_refuse_q) != '0) && (xfer_q[0].tag == be_fire_tag_i || xfer_q[1].tag == be_fire_tag_i))
  `HN_COVER(c_xfer_late, xfer_push && xfer_late)
  `HN_COVER(c_xfer_offered_at_cpl, xfer_push && (cpl_offer_used != '0))
  /* verilator lint_on SYNCASYNCNET */

endmodule
