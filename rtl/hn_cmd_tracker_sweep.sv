// ============================================================================
// hn_cmd_tracker_sweep.sv : tracker fence, aborts and reclaim sweep
// ============================================================================

`include "hn_assert.svh"

module hn_cmd_tracker_sweep
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64,
    parameter int unsigned NUM_TAGS = 1024
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Function state
    input  logic [NUM_FUNC-1:0] func_fence_i,
    output logic [NUM_FUNC-1:0] fence_o,
    input  logic [NUM_FUNC-1:0] func_empty_i,
    output logic [NUM_FUNC-1:0] func_pending_o,
    output logic [NUM_FUNC-1:0] func_reclaim_o,

    // Dispatch output registers
    input logic  be_out_valid_i,
    input func_t be_out_func_i,
    input logic  mb_out_valid_i,
    input func_t mb_out_func_i,
    input logic  mb_fire_i,
    input tag_t  mb_fire_tag_i,

    // Event stage
    input  logic                 ev_valid_i,
    input  tag_t                 ev_tag_i,
    input  func_t                ev_func_i,
    input  logic                 ev_func_abort_i,
    input  logic                 ev_func_ack_i,
    output logic  [NUM_FUNC-1:0] abort_out_o,
    output logic  [NUM_FUNC-1:0] reclaim_mask_o,
    output logic  [NUM_FUNC-1:0] release_mask_o,

    // Probe of one tag a cycle
    output tag_t     probe_tag_o,
    input  trk_row_t probe_row_i,
    output logic     need_valid_o,
    output tag_t     need_tag_o,
    input  logic     need_take_i,

    // Abort output
    input  be_abort_t abt_head_i,
    input  logic      abt_empty_i,
    output logic      abt_pop_o,
    output be_abort_t be_abort_o,
    output logic      be_abort_valid_o,
    input  logic      be_abort_ready_i,

    output logic idle_o
);

  localparam int unsigned TIDX_W = $clog2(NUM_TAGS);
  localparam int unsigned FIDX_W = $clog2(NUM_FUNC);

  logic      [NUM_FUNC-1:0] fence_q;
  logic      [NUM_FUNC-1:0] abort_req_q;
  logic      [NUM_FUNC-1:0] abort_out_q;
  logic      [NUM_FUNC-1:0] reclaim_req_q;
  logic      [NUM_FUNC-1:0] release_req_q;
  logic      [NUM_FUNC-1:0] reclaim_mask_q;
  logic      [NUM_FUNC-1:0] release_mask_q;

  // ==========================================================================
  // Abort output
  // ==========================================================================
  // A whole-function abort waits while the back-end output register holds a
  // command of that function, so the abort always follows every command of
  // the function that reaches the back end.

  be_abort_t                abort_out_reg_q;
  logic                     abort_valid_q;
  logic      [NUM_FUNC-1:0] func_abort_ready;
  logic                     func_abort_any;
  logic      [  FIDX_W-1:0] func_abort_idx;
  logic                     abort_load;

  always_comb begin
    func_abort_ready = abort_req_q & ~abort_out_q;
    if (be_out_valid_i) begin
      func_abort_ready[be_out_func_i[FIDX_W-1:0]] = 1'b0;
    end
    func_abort_any = 1'b0;
    func_abort_idx = '0;
    for (int f = NUM_FUNC - 1; f >= 0; f--) begin
      if (func_abort_ready[f]) begin
        func_abort_any = 1'b1;
        func_abort_idx = FIDX_W'(f);
      end
    end
  end

  assign abort_load = !abort_valid_q && (func_abort_any || !abt_empty_i);
  assign abt_pop_o  = abort_load && !func_abort_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_out_reg_q <= '0;
      abort_valid_q   <= 1'b0;
    end else begin
      if (abort_load) begin
        abort_valid_q <= 1'b1;
        if (func_abort_any) begin
          abort_out_reg_q <= '{whole_func: 1'b1, func: func_t'(func_abort_idx), tag: '0};
        end else begin
          abort_out_reg_q <= abt_head_i;
        end
      end else if (be_abort_ready_i) begin
        abort_valid_q <= 1'b0;
      end
    end
  end

  assign be_abort_o       = abort_out_reg_q;
  assign be_abort_valid_o = abort_valid_q;

  // ==========================================================================
  // Fence, whole-function aborts and sweep
  // ==========================================================================
  // The sweep visits every tag and takes back firmware-held commands of the
  // functions in its reclaim mask, and frees tags that waited for a
  // whole-function abort acknowledgement. New requests join a running sweep,
  // which then goes on for NUM_TAGS more tags from where it stands. Requests
  // are taken only when the mailbox output register holds no command of a
  // function to reclaim. Each tag is probed in one cycle and only a tag that
  // needs an action is registered for an event, which keeps the per-tag reads
  // off the arbiter's path. A tag that the event stage or a mailbox dispatch
  // writes in its probe cycle is always registered.

  logic [NUM_FUNC-1:0] fence_rise;
  logic [NUM_FUNC-1:0] mb_block;
  logic                sweep_load;
  logic                sweep_active;
  logic                sweep_need;
  logic                probe_go;
  logic [  TIDX_W-1:0] sweep_ptr_q;
  logic [    TIDX_W:0] sweep_left_q;
  logic                need_valid_q;
  tag_t                need_tag_q;
  logic [  FIDX_W-1:0] sweep_fidx;
  logic [NUM_FUNC-1:0] abort_req_next;
  logic [NUM_FUNC-1:0] reclaim_drop;

  assign fence_rise = func_fence_i & ~fence_q;

  always_comb begin
    mb_block = '0;
    if (mb_out_valid_i) begin
      mb_block[mb_out_func_i[FIDX_W-1:0]] = 1'b1;
    end
  end

  always_comb begin
    abort_req_next = abort_req_q;
    if (abort_load && func_abort_any) begin
      abort_req_next[func_abort_idx] = 1'b0;
    end
    abort_req_next = abort_req_next | fence_rise;
    if (ev_func_abort_i) begin
      abort_req_next[ev_func_i[FIDX_W-1:0]] = 1'b1;
    end
  end

  // A function that holds no tag and no reservation, with its abort done,
  // has nothing left to reclaim. It leaves the sweep at once, so its reset
  // does not wait for the rest of the sweep, and a sweep still running can
  // never reclaim the function's next commands.
  assign func_pending_o = abort_req_q | abort_out_q | fence_rise;
  assign reclaim_drop = func_empty_i & ~func_pending_o;

  assign sweep_load = enable_i && ((reclaim_req_q | release_req_q) != '0)
                    && ((reclaim_req_q & mb_block) == '0);

  assign probe_tag_o = tag_t'(sweep_ptr_q);
  assign sweep_fidx = probe_row_i.func[FIDX_W-1:0];
  assign sweep_need = (probe_row_i.busy && reclaim_mask_q[sweep_fidx] && probe_row_i.fwheld
                       && !probe_row_i.done)
                    || (probe_row_i.busy && release_mask_q[sweep_fidx] && probe_row_i.fwait)
                    || (ev_valid_i && (ev_tag_i[TIDX_W-1:0] == sweep_ptr_q))
                    || (mb_fire_i && (mb_fire_tag_i[TIDX_W-1:0] == sweep_ptr_q));
  assign probe_go = (sweep_left_q != '0) && (!need_valid_q || need_take_i);
  assign sweep_active = (sweep_left_q != '0) || need_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q        <= '0;
      abort_req_q    <= '0;
      abort_out_q    <= '0;
      reclaim_req_q  <= '0;
      release_req_q  <= '0;
      reclaim_mask_q <= '0;
      release_mask_q <= '0;
      sweep_ptr_q    <= '0;
      sweep_left_q   <= '0;
      need_valid_q   <= 1'b0;
      need_tag_q     <= '0;
    end else begin
      fence_q <= func_fence_i;

      // Whole-function aborts
      abort_req_q <= abort_req_next;
      if (abort_load && func_abort_any) begin
        abort_out_q[func_abort_idx] <= 1'b1;
      end
      if (ev_func_ack_i) begin
        abort_out_q[ev_func_i[FIDX_W-1:0]] <= 1'b0;
      end

      // Sweep requests
      if (sweep_load) begin
        if (sweep_active) begin
          reclaim_mask_q <= (reclaim_mask_q | reclaim_req_q) & ~reclaim_drop;
          release_mask_q <= release_mask_q | release_req_q;
        end else begin
          reclaim_mask_q <= reclaim_req_q & ~reclaim_drop;
          release_mask_q <= release_req_q;
        end
        reclaim_req_q <= fence_rise;
        release_req_q <= '0;
        sweep_left_q  <= (TIDX_W + 1)'(NUM_TAGS);
      end else begin
        reclaim_mask_q <= reclaim_mask_q & ~reclaim_drop;
        reclaim_req_q  <= (reclaim_req_q | fence_rise) & ~reclaim_drop;
        if (probe_go) begin
          sweep_left_q <= sweep_left_q - 1'b1;
        end
      end
      if (ev_func_ack_i) begin
        release_req_q[ev_func_i[FIDX_W-1:0]] <= 1'b1;
      end

      // Probe one tag, and hold it for an event if it needs one
      if (probe_go) begin
        sweep_ptr_q  <= (sweep_ptr_q == TIDX_W'(NUM_TAGS - 1)) ? '0 : sweep_ptr_q + 1'b1;
        need_valid_q <= sweep_need;
        need_tag_q   <= tag_t'(sweep_ptr_q);
      end else if (need_take_i) begin
        need_valid_q <= 1'b0;
      end
    end
  end

  assign fence_o        = fence_q;
  assign abort_out_o    = abort_out_q;
  assign reclaim_mask_o = reclaim_mask_q;
  assign release_mask_o = release_mask_q;
  assign need_valid_o   = need_valid_q;
  assign need_tag_o     = need_tag_q;
  assign func_reclaim_o = reclaim_req_q | (sweep_active ? reclaim_mask_q : '0);

  // Fields the probe does not look at, and index bits above the small build's
  // tag and function counts
  logic unused_probe;
  logic unused_index;

  assign unused_index = ^{be_out_func_i, mb_out_func_i, mb_fire_tag_i, ev_tag_i, ev_func_i};

  assign unused_probe = ^{probe_row_i.gen, probe_row_i.admin, probe_row_i.aer,
                          probe_row_i.bedisp, probe_row_i.lstat,
                          probe_row_i.tag_abort, probe_row_i.tout, probe_row_i.quar,
                          probe_row_i.acked, probe_row_i.mbdisp};

  assign idle_o = !abort_valid_q && (abort_req_q == '0) && !sweep_active
                && ((reclaim_req_q | release_req_q) == '0) && (fence_q == func_fence_i);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_abort_hs, be_abort_valid_o, be_abort_ready_i, be_abort_o)
  `HN_ASSERT(a_need_take_valid, need_take_i |-> need_valid_q)
  /* verilator lint_on SYNCASYNCNET */

endmodule
