// ============================================================================
// hn_sq_arbiter_out.sv : grant, reservation and charge output registers
// ============================================================================

`include "hn_assert.svh"

module hn_sq_arbiter_out
  import hn_pkg::*;
#(
    parameter  int unsigned NUM_FUNC = 64,
    localparam int unsigned FIDX_W   = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Grant decided in list stage two
    input logic                 load_i,
    input slot_t                slot_i,
    input logic    [FIDX_W-1:0] func_i,
    input qid_t                 qid_i,
    input cq_ref_t              cq_i,
    input qptr_t                head_i,
    input logic    [       3:0] count_i,

    // Context events, which mark the grant held here
    input qevt_op_e qevt_op_i,
    input slot_t    qevt_slot_i,
    input func_t    qevt_func_i,
    input logic     qevt_valid_i,

    output grant_t     grant_o,
    output logic       grant_valid_o,
    input  logic       grant_ready_i,
    output tag_rsv_t   rsv_o,
    output logic       rsv_valid_o,
    input  logic       rsv_ready_i,
    output cq_charge_t charge_o,
    output logic       charge_valid_o,
    input  logic       charge_ready_i,

    // Credit of the grant, a cycle later
    output logic              debit_valid_o,
    output logic [FIDX_W-1:0] debit_func_o,
    output logic [       3:0] debit_count_o
);

  // ==========================================================================
  // Output registers
  // ==========================================================================
  // The credit of a grant is taken a cycle after the grant, off the pop
  // stage's long path. The function stays held meanwhile.

  logic                    grant_valid_q;
  grant_t                  grant_q;
  logic                    rsv_valid_q;
  tag_rsv_t                rsv_q;
  logic                    charge_valid_q;
  cq_charge_t              charge_q;
  logic                    debit_valid_q;
  logic       [FIDX_W-1:0] debit_func_q;
  logic       [       3:0] debit_count_q;

  // A creation of the grant's CQ slot makes its give-back uncharged, and a
  // change of its SQ slot or function makes its read stale. The event may
  // come in the cycle the grant is loaded, before the fetch unit can see it.
  logic                    new_uncharged;
  logic                    new_stale;
  logic                    held_uncharged;
  logic                    held_stale;

  assign new_uncharged  = qevt_valid_i && qevt_uncharges(qevt_op_i, qevt_slot_i, cq_i.slot);
  assign new_stale      = qevt_valid_i
                       && qevt_stales(qevt_op_i, qevt_slot_i, qevt_func_i, slot_i, func_t'(func_i));
  assign held_uncharged = qevt_valid_i && qevt_uncharges(qevt_op_i, qevt_slot_i, grant_q.cq.slot);
  assign held_stale     = qevt_valid_i
                       && qevt_stales(qevt_op_i, qevt_slot_i, qevt_func_i, grant_q.slot, grant_q.func);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_q  <= 1'b0;
      grant_q        <= '0;
      rsv_valid_q    <= 1'b0;
      rsv_q          <= '0;
      debit_valid_q  <= 1'b0;
      debit_func_q   <= '0;
      debit_count_q  <= '0;
      charge_valid_q <= 1'b0;
      charge_q       <= '0;
    end else begin
      debit_valid_q <= load_i;
      debit_func_q  <= func_i;
      debit_count_q <= count_i;
      if (load_i) begin
        grant_valid_q     <= 1'b1;
        grant_q.slot      <= slot_i;
        grant_q.func      <= func_t'(func_i);
        grant_q.qid       <= qid_i;
        grant_q.cq        <= cq_i;
        grant_q.head      <= head_i;
        grant_q.count     <= count_i;
        grant_q.charged   <= !new_uncharged;
        grant_q.stale     <= new_stale;
        rsv_valid_q       <= 1'b1;
        rsv_q.func        <= func_t'(func_i);
        rsv_q.release_rsv <= 1'b0;
        rsv_q.count       <= count_i;
        charge_valid_q    <= 1'b1;
        charge_q.cq       <= cq_i.slot;
        charge_q.func     <= func_t'(func_i);
        charge_q.count    <= count_i;
      end else begin
        if (grant_ready_i) begin
          grant_valid_q <= 1'b0;
        end
        if (held_uncharged) begin
          grant_q.charged <= 1'b0;
        end
        if (held_stale) begin
          grant_q.stale <= 1'b1;
        end
        if (rsv_ready_i) begin
          rsv_valid_q <= 1'b0;
        end
        if (charge_ready_i) begin
          charge_valid_q <= 1'b0;
        end
      end
    end
  end

  assign grant_o        = grant_q;
  assign grant_valid_o  = grant_valid_q;
  assign rsv_o          = rsv_q;
  assign rsv_valid_o    = rsv_valid_q;
  assign charge_o       = charge_q;
  assign charge_valid_o = charge_valid_q;
  assign debit_valid_o  = debit_valid_q;
  assign debit_func_o   = debit_func_q;
  assign debit_count_o  = debit_count_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Only the charged and stale bits of an offered grant may change, charged
  // only falling and stale only rising
  grant_t grant_fixed;

  always_comb begin
    grant_fixed         = grant_q;
    grant_fixed.charged = 1'b0;
    grant_fixed.stale   = 1'b0;
  end

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_grant_hs, grant_valid_o, grant_ready_i, grant_fixed)
  `HN_ASSERT(a_charged_falls,
             grant_valid_o && !grant_ready_i && !grant_o.charged |=> !grant_o.charged)
  `HN_ASSERT(a_stale_rises, grant_valid_o && !grant_ready_i && grant_o.stale |=> grant_o.stale)
  `HN_ASSERT_HANDSHAKE(a_rsv_hs, rsv_valid_o, rsv_ready_i, rsv_o)
  `HN_ASSERT_HANDSHAKE(a_charge_hs, charge_valid_o, charge_ready_i, charge_o)
  /* verilator lint_on SYNCASYNCNET */

  `HN_COVER(c_grant_uncharged, grant_valid_o && held_uncharged)
  `HN_COVER(c_grant_stale, grant_valid_o && held_stale)

endmodule
