// ============================================================================
// hn_prp_engine_park.sv : park slots for chunks waiting on list lines
// ============================================================================

`include "hn_assert.svh"

module hn_prp_engine_park
  import hn_pkg::*;
#(
    parameter  int unsigned NUM_LINES = 8,
    parameter  int unsigned NUM_PARK  = 4,
    parameter  int unsigned NUM_HELD  = 3,
    parameter  int unsigned REQ_W     = 8,
    localparam int unsigned PARK_W    = $clog2(NUM_PARK),
    localparam int unsigned COUNT_W   = $clog2(NUM_PARK + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Replay toward stage 0
    input  logic [NUM_LINES-1:0] line_pend_i,
    input  logic [ NUM_HELD-1:0] held_valid_i,
    input  tag_t [ NUM_HELD-1:0] held_tag_i,
    output logic                 replay_valid_o,
    output logic [   PARK_W-1:0] replay_slot_o,
    output logic [    REQ_W-1:0] replay_req_o,
    input  logic                 replay_take_i,
    output logic [  COUNT_W-1:0] free_count_o,

    // Stage 3 lookup and updates
    input  tag_t                 s3_tag_i,
    input  logic                 s3_replay_i,
    input  logic [   PARK_W-1:0] s3_slot_i,
    output logic                 older_parked_o,
    input  logic                 park_new_i,
    input  logic [    REQ_W-1:0] park_req_i,
    input  logic [NUM_LINES-1:0] park_wait_i,
    input  logic                 repark_i,
    input  logic                 release_i,

    // Context writes, checked against parked tags
    input logic ctx_take_i,
    input tag_t ctx_tag_i,

    output logic empty_o
);

  // ==========================================================================
  // Slots
  // ==========================================================================

  logic [ NUM_PARK-1:0] valid_q;
  logic [ NUM_PARK-1:0] busy_q;
  logic [    REQ_W-1:0] req_q    [NUM_PARK];
  tag_t                 tag_q    [NUM_PARK];
  logic [NUM_LINES-1:0] wait_q   [NUM_PARK];
  logic [ NUM_PARK-1:0] older_q  [NUM_PARK];

  logic [ NUM_PARK-1:0] elig;
  logic [   PARK_W-1:0] new_slot;

  // ==========================================================================
  // Replay choice
  // ==========================================================================
  // A parked chunk replays when it is the oldest parked chunk of its tag, its
  // tag is not in the pipeline and none of the lines it waits for is pending.

  always_comb begin
    for (int p = 0; p < NUM_PARK; p++) begin
      elig[p] = valid_q[p] && !busy_q[p] && ((wait_q[p] & line_pend_i) == '0);
      for (int h = 0; h < NUM_HELD; h++) begin
        if (held_valid_i[h] && (held_tag_i[h] == tag_q[p])) begin
          elig[p] = 1'b0;
        end
      end
      for (int q = 0; q < NUM_PARK; q++) begin
        if (older_q[p][q] && valid_q[q] && (tag_q[q] == tag_q[p])) begin
          elig[p] = 1'b0;
        end
      end
    end

    replay_slot_o = '0;
    for (int p = NUM_PARK - 1; p >= 0; p--) begin
      if (elig[p]) begin
        replay_slot_o = PARK_W'(p);
      end
    end
  end

  assign replay_valid_o = (elig != '0);
  assign replay_req_o   = req_q[replay_slot_o];

  always_comb begin
    free_count_o = '0;
    for (int p = 0; p < NUM_PARK; p++) begin
      free_count_o = free_count_o + COUNT_W'(!valid_q[p]);
    end
  end

  // ==========================================================================
  // Stage 3 lookup
  // ==========================================================================
  // A new chunk waits behind any parked chunk of its tag, and a replayed one
  // behind the parked chunks that are older than it.

  always_comb begin
    older_parked_o = 1'b0;
    for (int p = 0; p < NUM_PARK; p++) begin
      if (valid_q[p] && (tag_q[p] == s3_tag_i) && (!s3_replay_i || older_q[s3_slot_i][p])) begin
        older_parked_o = 1'b1;
      end
    end
  end

  always_comb begin
    new_slot = '0;
    for (int p = NUM_PARK - 1; p >= 0; p--) begin
      if (!valid_q[p]) begin
        new_slot = PARK_W'(p);
      end
    end
  end

  // ==========================================================================
  // Slot updates
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      busy_q  <= '0;
      for (int p = 0; p < NUM_PARK; p++) begin
        req_q[p]   <= '0;
        tag_q[p]   <= '0;
        wait_q[p]  <= '0;
        older_q[p] <= '0;
      end
    end else begin
      if (replay_take_i) begin
        busy_q[replay_slot_o] <= 1'b1;
      end

      if (repark_i) begin
        busy_q[s3_slot_i] <= 1'b0;
        wait_q[s3_slot_i] <= park_wait_i;
      end

      if (release_i) begin
        valid_q[s3_slot_i] <= 1'b0;
        busy_q[s3_slot_i]  <= 1'b0;
      end

      if (park_new_i) begin
        for (int p = 0; p < NUM_PARK; p++) begin
          older_q[p][new_slot] <= 1'b0;
        end
        valid_q[new_slot] <= 1'b1;
        busy_q[new_slot]  <= 1'b0;
        req_q[new_slot]   <= park_req_i;
        tag_q[new_slot]   <= s3_tag_i;
        wait_q[new_slot]  <= park_wait_i;
        older_q[new_slot] <= valid_q;
      end
    end
  end

  assign empty_o = (valid_q == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic ctx_tag_parked;

  always_comb begin
    ctx_tag_parked = 1'b0;
    for (int p = 0; p < NUM_PARK; p++) begin
      if (valid_q[p] && (tag_q[p] == ctx_tag_i)) begin
        ctx_tag_parked = 1'b1;
      end
    end
  end

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_park_room, park_new_i |-> !valid_q[new_slot])
  `HN_ASSERT(a_slot_range, (repark_i || release_i) |-> (32'(s3_slot_i) < NUM_PARK))
  `HN_ASSERT(a_repark_busy, (repark_i || release_i) |-> (valid_q[s3_slot_i] && busy_q[s3_slot_i]))
  `HN_ASSERT(a_no_ctx_for_parked, ctx_take_i |-> !ctx_tag_parked)
  `HN_COVER(c_park_full, valid_q == '1)
  /* verilator lint_on SYNCASYNCNET */

endmodule
