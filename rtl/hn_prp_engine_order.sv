// ============================================================================
// hn_prp_engine_order.sv : wait order of chunks at line exhaustion
// ============================================================================

`include "hn_assert.svh"

module hn_prp_engine_order #(
    parameter  int unsigned NUM_PARK  = 24,
    parameter  int unsigned TRIES_MAX = 8,
    localparam int unsigned PARK_W    = $clog2(NUM_PARK),
    localparam int unsigned TRIES_W   = $clog2(TRIES_MAX + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    // Park slots
    input logic [NUM_PARK-1:0] valid_i,
    input logic [NUM_PARK-1:0] kick_i,

    // Chunk in stage 3 and its park decision
    input logic              s3_replay_i,
    input logic [PARK_W-1:0] s3_slot_i,
    input logic [PARK_W-1:0] new_slot_i,
    input logic              park_new_i,
    input logic              repark_i,
    input logic              release_i,
    input logic              exh_i,
    input logic              alloc_i,

    // Order
    output logic                gate_o,
    output logic                none_o,
    output logic                oldest_o,
    output logic                head_o,
    output logic [NUM_PARK-1:0] hold_o,
    output logic                leave_o
);

  // ==========================================================================
  // Order
  // ==========================================================================
  // A slot joins when its chunk first parks at exhaustion and leaves when
  // the chunk is emitted. The slots ahead of it are those in the order when
  // it joined. The first slot of the order whose chunk waits at exhaustion
  // becomes the first waiter, and stays so until its chunk stops waiting
  // there, also when an older chunk of the order comes back to wait. A chunk
  // of the order that waits for its own line read does not hold back those
  // behind it.

  logic [NUM_PARK-1:0] member_q;
  logic [NUM_PARK-1:0] waiting_q;
  logic [NUM_PARK-1:0] ahead_q    [NUM_PARK];

  logic [NUM_PARK-1:0] member;
  logic [NUM_PARK-1:0] waiting;
  logic [NUM_PARK-1:0] first_q;
  logic [NUM_PARK-1:0] next_first;
  logic [NUM_PARK-1:0] head;
  logic [NUM_PARK-1:0] oldest;
  logic                s3_head;

  assign member  = member_q & valid_i;
  assign waiting = member & waiting_q;

  always_comb begin
    for (int p = 0; p < NUM_PARK; p++) begin
      next_first[p] = waiting[p] && ((ahead_q[p] & waiting) == '0);
      oldest[p]     = member[p] && ((ahead_q[p] & member) == '0);
    end
  end

  assign head = ((first_q & waiting) != '0) ? (first_q & waiting) : next_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
    end else begin
      first_q <= head;
    end
  end

  assign s3_head  = head[s3_slot_i];

  // While the first waiter waits the others that wait at exhaustion are not
  // offered, and no other chunk takes a line of this kind
  assign gate_o   = (waiting != '0);
  assign head_o   = s3_replay_i && s3_head;

  // The oldest chunk of the order alone keeps its demand marks. It never
  // waits behind another, so the marks it keeps always end with its emit.
  assign none_o   = (member == '0);
  assign oldest_o = s3_replay_i && oldest[s3_slot_i];
  assign leave_o  = (release_i || (repark_i && !exh_i)) && s3_head;

  always_comb begin
    for (int p = 0; p < NUM_PARK; p++) begin
      hold_o[p] = waiting[p] && !head[p] && kick_i[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q  <= '0;
      waiting_q <= '0;
      for (int p = 0; p < NUM_PARK; p++) begin
        ahead_q[p] <= '0;
      end
    end else begin
      // A slot that joins or leaves is ahead of nobody
      if ((repark_i && exh_i && !member_q[s3_slot_i]) || release_i) begin
        for (int p = 0; p < NUM_PARK; p++) begin
          ahead_q[p][s3_slot_i] <= 1'b0;
        end
      end

      if (repark_i) begin
        waiting_q[s3_slot_i] <= exh_i;
        if (exh_i) begin
          member_q[s3_slot_i] <= 1'b1;
        end
        if (exh_i && !member_q[s3_slot_i]) begin
          ahead_q[s3_slot_i] <= member;
        end
      end

      if (release_i) begin
        member_q[s3_slot_i]  <= 1'b0;
        waiting_q[s3_slot_i] <= 1'b0;
      end

      if (park_new_i) begin
        for (int p = 0; p < NUM_PARK; p++) begin
          ahead_q[p][new_slot_i] <= 1'b0;
        end
        member_q[new_slot_i]  <= exh_i;
        waiting_q[new_slot_i] <= exh_i;
        ahead_q[new_slot_i]   <= member;
      end
    end
  end

  // ==========================================================================
  // Tries of the first chunk
  // ==========================================================================
  // Parks again at exhaustion of the first waiter, counted from when it
  // became first. Cleared when it takes a line, parks for another reason or
  // is emitted.

  logic [TRIES_W-1:0] tries_q;
  logic [ PARK_W-1:0] tries_slot_q;
  logic               tries_own;

  assign tries_own = s3_replay_i && s3_head && (s3_slot_i == tries_slot_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tries_q      <= '0;
      tries_slot_q <= '0;
    end else if (s3_replay_i && s3_head && repark_i && exh_i && !alloc_i) begin
      tries_q      <= tries_own ? (tries_q + 1'b1) : TRIES_W'(1);
      tries_slot_q <= s3_slot_i;
    end else if (s3_replay_i && s3_head && (alloc_i || release_i || repark_i)) begin
      tries_q <= '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic cycle_found;

  always_comb begin
    cycle_found = 1'b0;
    for (int p = 0; p < NUM_PARK; p++) begin
      for (int q = 0; q < NUM_PARK; q++) begin
        if (member[p] && member[q] && ahead_q[p][q] && ahead_q[q][p]) begin
          cycle_found = 1'b1;
        end
      end
    end
  end

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_exh_order, !cycle_found)
  `HN_ASSERT(a_exh_one_head, $onehot0(head) && ((waiting != '0) -> (head != '0)))
  `HN_ASSERT(a_head_tries, tries_q <= TRIES_W'(TRIES_MAX))
  `HN_ASSERT(a_join_free_slot, park_new_i |-> !valid_i[new_slot_i])
  `HN_COVER(c_exh_wait, member != '0)
  `HN_COVER(c_exh_two, !$onehot0(member))
  `HN_COVER(c_head_retry, tries_q != '0)
  /* verilator lint_on SYNCASYNCNET */

endmodule
