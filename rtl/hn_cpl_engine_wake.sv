// ============================================================================
// hn_cpl_engine_wake.sv : wake bits of CQs leaving their cap
// ============================================================================

`include "hn_assert.svh"

module hn_cpl_engine_wake
  import hn_pkg::*;
#(
    parameter int unsigned NUM_VQ   = 514,
    parameter int unsigned NUM_PORT = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Rooms that went from 0 to above 0, one event per charge port
    input logic  [NUM_PORT-1:0] open_i,
    input slot_t [NUM_PORT-1:0] open_cq_i,

    // Valid CQs. A deletion or a function clear drops the wake bit of a CQ.
    input logic [NUM_VQ-1:0] cq_valid_i,

    output slot_t cq_wake_o,
    output logic  cq_wake_valid_o,
    input  logic  cq_wake_ready_i,

    output logic busy_o
);

  localparam int unsigned GROUP = 32;
  localparam int unsigned GROUP_W = $clog2(GROUP);
  localparam int unsigned NUM_GROUP = (NUM_VQ + GROUP - 1) / GROUP;
  localparam int unsigned GRP_W = (NUM_GROUP > 1) ? $clog2(NUM_GROUP) : 1;
  localparam int unsigned VQ_IDX_W = $clog2(NUM_VQ);

  typedef logic [GROUP-1:0] word_t;

  // ==========================================================================
  // Wake bits
  // ==========================================================================
  // Flops, because three charge ports, the offer load and the context events
  // can each change the bit of a different CQ in one cycle. A set wins over
  // the load of the same slot, and the bit of an invalid CQ is dropped.

  logic  [NUM_VQ-1:0] wake_q;
  logic  [NUM_VQ-1:0] set;
  logic               offer_valid_q;
  slot_t              offer_slot_q;
  logic               take;
  logic               load;
  slot_t              load_slot;

  assign take = offer_valid_q && cq_wake_ready_i;

  always_comb begin
    for (int unsigned s = 0; s < NUM_VQ; s++) begin
      set[s] = 1'b0;
      for (int unsigned p = 0; p < NUM_PORT; p++) begin
        if (open_i[p] && (open_cq_i[p] == slot_t'(s))) begin
          set[s] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_VQ; s++) begin
        if (load && (load_slot == slot_t'(s))) begin
          wake_q[s] <= 1'b0;
        end
        if (set[s]) begin
          wake_q[s] <= 1'b1;
        end
        if (!cq_valid_i[s]) begin
          wake_q[s] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Round robin offer
  // ==========================================================================
  // Stage one picks the group of 32 slots that holds the next wake after the
  // last slot offered, and stage two picks the slot inside that group.

  word_t [NUM_GROUP-1:0] pend;
  logic  [NUM_GROUP-1:0] grp_any;
  logic  [NUM_GROUP-1:0] grp_after;
  logic  [    GRP_W-1:0] last_grp;
  logic  [  GROUP_W-1:0] last_pos;
  word_t                 after_last;
  slot_t                 last_q;

  logic                  pick_valid;
  logic  [    GRP_W-1:0] pick_grp;
  logic                  pick_after;
  logic                  grp_valid_q;
  logic  [    GRP_W-1:0] grp_q;
  logic                  grp_after_q;

  assign last_grp = GRP_W'(last_q >> GROUP_W);
  assign last_pos = last_q[GROUP_W-1:0];

  always_comb begin
    for (int unsigned i = 0; i < GROUP; i++) begin
      after_last[i] = (GROUP_W'(i) > last_pos);
    end
  end

  always_comb begin
    pend = '0;
    for (int unsigned s = 0; s < NUM_VQ; s++) begin
      pend[s/GROUP][s%GROUP] = wake_q[s];
    end
  end

  // Groups with a wake after the last slot offered, then any group from 0
  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUP; g++) begin
      grp_any[g] = |pend[g];
      if (GRP_W'(g) > last_grp) begin
        grp_after[g] = grp_any[g];
      end else if (GRP_W'(g) == last_grp) begin
        grp_after[g] = |(pend[g] & after_last);
      end else begin
        grp_after[g] = 1'b0;
      end
    end
  end

  always_comb begin
    pick_valid = |grp_any;
    pick_after = |grp_after;
    pick_grp   = '0;
    for (int g = NUM_GROUP - 1; g >= 0; g--) begin
      if (pick_after ? grp_after[g] : grp_any[g]) begin
        pick_grp = GRP_W'(g);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_valid_q <= 1'b0;
      grp_q       <= '0;
      grp_after_q <= 1'b0;
    end else begin
      grp_valid_q <= pick_valid;
      grp_q       <= pick_grp;
      grp_after_q <= pick_after;
    end
  end

  // Stage two reads the bits as they are now, so a bit dropped since stage
  // one is never offered. The last slot moves only when the offer is loaded,
  // and the offer is then full for at least a cycle, so stage one has seen
  // the new last slot by the time the next offer loads.
  word_t               slot_bits;
  logic  [GROUP_W-1:0] slot_pos;

  always_comb begin
    slot_bits = pend[grp_q];
    if (grp_after_q && (grp_q == last_grp)) begin
      slot_bits = slot_bits & after_last;
    end
    slot_pos = '0;
    for (int i = GROUP - 1; i >= 0; i--) begin
      if (slot_bits[i]) begin
        slot_pos = GROUP_W'(i);
      end
    end
  end

  assign load      = grp_valid_q && !offer_valid_q && (|slot_bits);
  assign load_slot = slot_t'({grp_q, slot_pos});

  // The offer register holds its slot until it is taken, whatever happens to
  // the CQ meanwhile, and a wake taken for a CQ no longer valid finds no SQ
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
      offer_slot_q  <= '0;
      last_q        <= '0;
    end else begin
      if (take) begin
        offer_valid_q <= 1'b0;
      end
      if (load) begin
        offer_valid_q <= 1'b1;
        offer_slot_q  <= load_slot;
        last_q        <= load_slot;
      end
    end
  end

  assign cq_wake_o       = offer_slot_q;
  assign cq_wake_valid_o = offer_valid_q;
  assign busy_o          = (|open_i) || (|wake_q) || offer_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_wake_hs, cq_wake_valid_o, cq_wake_ready_i, cq_wake_o)
  `HN_ASSERT(a_offer_set, load |-> wake_q[VQ_IDX_W'(load_slot)])
  `HN_ASSERT(a_offer_slot, cq_wake_valid_o |-> cq_wake_o < slot_t'(NUM_VQ))
  `HN_COVER(c_wake_invalid_set, |(set & ~cq_valid_i))
  `HN_COVER(c_wake_set_load, load && set[VQ_IDX_W'(load_slot)])
  `HN_COVER(c_wake_wrap, load && !grp_after_q)
  /* verilator lint_on SYNCASYNCNET */

endmodule
