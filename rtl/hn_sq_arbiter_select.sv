// ============================================================================
// hn_sq_arbiter_select.sv : function and class selection for SQ pops
// ============================================================================

`include "hn_assert.svh"

module hn_sq_arbiter_select
  import hn_pkg::*;
#(
    parameter  int unsigned NUM_FUNC  = 64,
    parameter  int unsigned NUM_CLASS = 5,
    localparam int unsigned FIDX_W    = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Function state
    input logic [NUM_FUNC-1:0]                func_fetch_en_i,
    input logic [NUM_FUNC-1:0]                func_room_i,
    input logic [NUM_FUNC-1:0]                func_admin_room_i,
    input logic [NUM_FUNC-1:0]                fetch_room_i,
    input logic [NUM_FUNC-1:0][NUM_CLASS-1:0] list_valid_i,
    input logic [NUM_FUNC-1:0]                dead_listed_i,

    // Firmware settings
    input  arb_cfg_t                     arb_cfg_i,
    input  logic                         arb_cfg_valid_i,
    output logic     [NUM_FUNC-1:0][2:0] burst_o,

    // Pop request to the list pipeline
    output logic              pop_valid_o,
    output logic [FIDX_W-1:0] pop_func_o,
    output logic [       2:0] pop_cls_o,
    output logic              pop_drain_o,
    input  logic              pop_take_i,

    // Outcome of a pop and the tracker's taking of its reservation
    input logic              debit_valid_i,
    input logic [FIDX_W-1:0] debit_func_i,
    input logic [       3:0] debit_count_i,
    input logic              no_grant_i,
    input logic [FIDX_W-1:0] no_grant_func_i,
    input logic              rsv_taken_i,
    input logic [FIDX_W-1:0] rsv_func_i,

    output logic idle_o
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam logic [2:0] CLS_ADMIN = 3'd0;
  localparam logic [2:0] CLS_URGENT = 3'd1;
  localparam logic [2:0] CLS_HIGH = 3'd2;

  localparam int unsigned NUM_WRR = 3;
  localparam int unsigned CREDIT_W = 13;
  localparam int unsigned QUANTUM_W = 11;
  localparam int unsigned ROOM_DELAY = 4;

  typedef logic [FIDX_W-1:0] fidx_t;

  // ==========================================================================
  // Ready functions
  // ==========================================================================

  logic  [NUM_FUNC-1:0] hold_q;
  logic  [NUM_FUNC-1:0] has_work;
  logic  [NUM_FUNC-1:0] ready_func;
  logic  [NUM_FUNC-1:0] elig;
  logic  [NUM_FUNC-1:0] credit_pos;
  logic  [NUM_FUNC-1:0] cand;
  logic  [NUM_FUNC-1:0] cand_upper;
  logic  [NUM_FUNC-1:0] drain_cand;
  fidx_t                rr_q;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      has_work[f] = |list_valid_i[f];
      ready_func[f] = func_fetch_en_i[f] && fetch_room_i[f]
                   && ((func_room_i[f] && (|list_valid_i[f][NUM_CLASS-1:1]))
                       || (func_admin_room_i[f] && list_valid_i[f][CLS_ADMIN]));
      elig[f] = ready_func[f] && !hold_q[f];
      drain_cand[f] = dead_listed_i[f] && has_work[f];
      cand[f] = elig[f] && credit_pos[f];
      cand_upper[f] = cand[f] && (fidx_t'(f) > rr_q);
    end
  end

  function automatic fidx_t first_set(logic [NUM_FUNC-1:0] vec);
    fidx_t idx;
    idx = '0;
    for (int f = NUM_FUNC - 1; f >= 0; f--) begin
      if (vec[f]) begin
        idx = fidx_t'(f);
      end
    end
    return idx;
  endfunction

  // ==========================================================================
  // Function pick
  // ==========================================================================
  // Deficit round robin. A function with credit left is taken in round-robin
  // order after the last one taken. When no ready function has credit, every
  // function with work is refilled. A held function with credit blocks the
  // refill, or the others would be refilled while it waits out its hold.

  logic  sel_pick;
  fidx_t sel_func;
  logic  sel_drain;
  logic  refill;
  logic  refill_q;
  logic  pick_valid_q;
  fidx_t pick_func_q;
  logic  pick_drain_q;
  logic  pick_take;
  logic  pop_load;

  always_comb begin
    sel_pick  = 1'b0;
    sel_func  = '0;
    sel_drain = 1'b0;
    if (|cand_upper) begin
      sel_pick = 1'b1;
      sel_func = first_set(cand_upper);
    end else if (|cand) begin
      sel_pick = 1'b1;
      sel_func = first_set(cand);
    end else if (|drain_cand) begin
      sel_pick  = 1'b1;
      sel_func  = first_set(drain_cand);
      sel_drain = 1'b1;
    end
  end

  // The refill is applied a cycle later, and none is asked while one is pending
  assign refill    = (|elig) && !(|(ready_func & credit_pos)) && !refill_q;
  assign pick_take = !pick_valid_q || pop_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_func_q  <= '0;
      pick_drain_q <= 1'b0;
      rr_q         <= '0;
      refill_q     <= 1'b0;
    end else begin
      refill_q <= refill;
      if (pick_take) begin
        pick_valid_q <= sel_pick;
        pick_func_q  <= sel_func;
        pick_drain_q <= sel_drain;
        if (sel_pick && !sel_drain) begin
          rr_q <= sel_func;
        end
      end
    end
  end

  // ==========================================================================
  // Credits and settings
  // ==========================================================================

  logic signed [NUM_FUNC-1:0][CREDIT_W-1:0]      credit_q;
  logic        [NUM_FUNC-1:0][         7:0]      weight_q;
  logic        [NUM_FUNC-1:0][         2:0]      burst_q;
  logic        [NUM_FUNC-1:0][         2:0][7:0] cls_weight_q;
  logic        [NUM_FUNC-1:0]                    work_q;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      credit_pos[f] = $signed(credit_q[f]) > 0;
    end
  end

  // A function that had no listed SQ in the cycle before loses what is left
  // of its credit and holds one quantum, so it can be taken as soon as an SQ
  // of it is listed, without waiting for a refill.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q <= '0;
      for (int unsigned f = 0; f < NUM_FUNC; f++) begin
        credit_q[f]     <= '0;
        weight_q[f]     <= 8'd1;
        burst_q[f]      <= 3'd3;
        cls_weight_q[f] <= '0;
      end
    end else begin
      work_q <= has_work;
      for (int unsigned f = 0; f < NUM_FUNC; f++) begin
        logic        [QUANTUM_W-1:0] quantum;
        logic signed [ CREDIT_W-1:0] credit;
        logic signed [ CREDIT_W-1:0] ceiling;
        quantum = (weight_q[f] == '0) ? QUANTUM_W'(8) : {weight_q[f], 3'b000};
        ceiling = $signed({1'b0, quantum, 1'b0});
        credit  = credit_q[f];
        if (refill_q && work_q[f]) begin
          credit = credit + $signed({2'b00, quantum});
          if (credit > ceiling) begin
            credit = ceiling;
          end
        end
        if (debit_valid_i && debit_func_i == fidx_t'(f)) begin
          credit = credit - $signed({{(CREDIT_W - 4) {1'b0}}, debit_count_i});
        end
        if (!work_q[f]) begin
          credit = $signed({2'b00, quantum});
        end
        credit_q[f] <= credit;
      end

      if (arb_cfg_valid_i) begin
        weight_q[arb_cfg_i.func[FIDX_W-1:0]]     <= arb_cfg_i.weight;
        burst_q[arb_cfg_i.func[FIDX_W-1:0]]      <= arb_cfg_i.burst;
        cls_weight_q[arb_cfg_i.func[FIDX_W-1:0]] <= {arb_cfg_i.lpw, arb_cfg_i.mpw, arb_cfg_i.hpw};
      end
    end
  end

  assign burst_o = burst_q;

  // ==========================================================================
  // Class pick
  // ==========================================================================
  // Admin first, then urgent, then weighted round robin of high, medium and
  // low. Under plain round robin every I/O SQ sits on the medium list, so the
  // same pick serves both modes.

  logic  [ NUM_FUNC-1:0][1:0] wrr_cls_q;
  logic  [ NUM_FUNC-1:0][7:0] wrr_left_q;
  logic  [NUM_CLASS-1:0]      pick_lists;
  logic  [          1:0]      wrr_cur;
  logic  [          1:0]      wrr_next;
  logic                       wrr_found;
  logic                       wrr_stay;
  logic  [          2:0]      drain_ptr_q;
  logic  [          2:0]      drain_cls;
  logic                       drain_found;
  logic                       pop_valid_q;
  fidx_t                      pop_func_q;
  logic  [          2:0]      pop_cls_q;
  logic                       pop_drain_q;
  logic                       next_valid;
  logic  [          2:0]      next_cls;
  logic                       next_wrr;

  assign pick_lists = list_valid_i[pick_func_q];
  assign wrr_cur    = wrr_cls_q[pick_func_q];
  assign wrr_stay   = pick_lists[CLS_HIGH + 3'(wrr_cur)] && (wrr_left_q[pick_func_q] != '0);

  always_comb begin
    wrr_found = 1'b0;
    wrr_next  = wrr_cur;
    for (int unsigned step = 1; step <= NUM_WRR; step++) begin
      logic [2:0] sum;
      logic [1:0] cls;
      sum = 3'(wrr_cur) + 3'(step);
      cls = 2'((sum >= 3'(NUM_WRR)) ? sum - 3'(NUM_WRR) : sum);
      if (!wrr_found && pick_lists[CLS_HIGH+3'(cls)]) begin
        wrr_found = 1'b1;
        wrr_next  = cls;
      end
    end
  end

  always_comb begin
    drain_found = 1'b0;
    drain_cls   = CLS_ADMIN;
    for (int unsigned step = 0; step < NUM_CLASS; step++) begin
      logic [3:0] sum;
      logic [2:0] cls;
      sum = 4'(drain_ptr_q) + 4'(step);
      cls = 3'((sum >= 4'(NUM_CLASS)) ? sum - 4'(NUM_CLASS) : sum);
      if (!drain_found && pick_lists[cls]) begin
        drain_found = 1'b1;
        drain_cls   = cls;
      end
    end
  end

  always_comb begin
    next_valid = 1'b0;
    next_cls   = CLS_ADMIN;
    next_wrr   = 1'b0;
    if (pick_drain_q) begin
      next_valid = drain_found;
      next_cls   = drain_cls;
    end else if (hold_q[pick_func_q] || !fetch_room_i[pick_func_q]) begin
      next_valid = 1'b0;
    end else if (pick_lists[CLS_ADMIN] && func_admin_room_i[pick_func_q]) begin
      next_valid = 1'b1;
    end else if (func_room_i[pick_func_q] && pick_lists[CLS_URGENT]) begin
      next_valid = 1'b1;
      next_cls   = CLS_URGENT;
    end else if (func_room_i[pick_func_q] && wrr_stay) begin
      next_valid = 1'b1;
      next_cls   = CLS_HIGH + 3'(wrr_cur);
      next_wrr   = 1'b1;
    end else if (func_room_i[pick_func_q] && wrr_found) begin
      next_valid = 1'b1;
      next_cls   = CLS_HIGH + 3'(wrr_next);
      next_wrr   = 1'b1;
    end
  end

  assign pop_load = pick_valid_q && (!pop_valid_q || pop_take_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_valid_q <= 1'b0;
      pop_func_q  <= '0;
      pop_cls_q   <= CLS_ADMIN;
      pop_drain_q <= 1'b0;
      drain_ptr_q <= '0;
      wrr_cls_q   <= '0;
      wrr_left_q  <= '0;
    end else begin
      if (pop_load) begin
        pop_valid_q <= next_valid;
        pop_func_q  <= pick_func_q;
        pop_cls_q   <= next_cls;
        pop_drain_q <= pick_drain_q;
      end else if (pop_take_i) begin
        pop_valid_q <= 1'b0;
      end

      if (pop_load && next_valid && pick_drain_q) begin
        drain_ptr_q <= (drain_ptr_q == 3'(NUM_CLASS - 1)) ? '0 : drain_ptr_q + 1'b1;
      end

      // Class weights are zero-based and count grants
      if (pop_load && next_wrr) begin
        if (wrr_stay) begin
          wrr_left_q[pick_func_q] <= wrr_left_q[pick_func_q] - 1'b1;
        end else begin
          wrr_cls_q[pick_func_q]  <= wrr_next;
          wrr_left_q[pick_func_q] <= cls_weight_q[pick_func_q][wrr_next];
        end
      end
    end
  end

  assign pop_valid_o = pop_valid_q;
  assign pop_func_o  = pop_func_q;
  assign pop_cls_o   = pop_cls_q;
  assign pop_drain_o = pop_drain_q;

  // ==========================================================================
  // Holds until the room signal shows the reservation
  // ==========================================================================
  // A function is held from the cycle its pop request is formed until
  // ROOM_DELAY cycles after the tracker takes the reservation. That covers the
  // tracker's two registers on the room signals and the pick register.

  logic  [ROOM_DELAY-1:0] delay_valid_q;
  fidx_t [ROOM_DELAY-1:0] delay_func_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q <= '0;
      delay_func_q  <= '0;
      hold_q        <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[ROOM_DELAY-2:0], rsv_taken_i};
      delay_func_q  <= {delay_func_q[ROOM_DELAY-2:0], rsv_func_i};

      if (delay_valid_q[ROOM_DELAY-1]) begin
        hold_q[delay_func_q[ROOM_DELAY-1]] <= 1'b0;
      end
      if (no_grant_i) begin
        hold_q[no_grant_func_i] <= 1'b0;
      end
      if (pop_load && next_valid && !pick_drain_q) begin
        hold_q[pick_func_q] <= 1'b1;
      end
    end
  end

  assign idle_o = !pick_valid_q && !pop_valid_q && !(|hold_q) && !(|delay_valid_q) && !refill_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_pop_hs, pop_valid_o, pop_take_i, {pop_func_o, pop_cls_o, pop_drain_o})
  `HN_ASSERT(a_hold_once, pop_load && next_valid && !pick_drain_q |-> !hold_q[pick_func_q])
  `HN_ASSERT(a_debit_held, debit_valid_i |-> hold_q[debit_func_i])
  `HN_ASSERT(
      a_admin_room,
      pop_load && next_valid && !pick_drain_q && next_cls == CLS_ADMIN |-> func_admin_room_i[pick_func_q])
  `HN_ASSERT(
      a_io_room,
      pop_load && next_valid && !pick_drain_q && next_cls != CLS_ADMIN |-> func_room_i[pick_func_q])
  `HN_ASSERT(a_credit_floor, debit_valid_i |-> $signed(credit_q[debit_func_i]) >= 0)
  `HN_ASSERT(a_fetch_room, pop_load && next_valid && !pick_drain_q |-> fetch_room_i[pick_func_q])
  `HN_ASSERT_KNOWN(a_pop_valid_known, pop_valid_o)
  /* verilator lint_on SYNCASYNCNET */

  `HN_COVER(c_refill, refill)
  `HN_COVER(c_drain_pick, sel_pick && sel_drain)
  `HN_COVER(c_wrr_switch, pop_load && next_wrr && !wrr_stay)
  `HN_COVER(c_fetch_room_late, pick_valid_q && !pick_drain_q && !fetch_room_i[pick_func_q])

endmodule
