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

    // Dispatch output registers, which also name the tag of a waiting
    // dispatch event
    input logic  be_out_valid_i,
    input logic  be_wait_i,
    input tag_t  be_out_tag_i,
    input func_t be_out_func_i,
    input logic  mb_out_valid_i,
    input logic  mb_wait_i,
    input tag_t  mb_out_tag_i,
    input func_t mb_out_func_i,

    // Event pipeline
    input  logic                 dec_valid_i,
    input  tag_t                 dec_tag_i,
    input  logic                 wr_valid_i,
    input  tag_t                 wr_tag_i,
    input  func_t                wr_func_i,
    input  logic                 wr_func_abort_i,
    input  logic                 wr_func_ack_i,
    output logic  [NUM_FUNC-1:0] abort_out_o,
    output logic  [NUM_FUNC-1:0] reclaim_mask_o,
    output logic  [NUM_FUNC-1:0] release_mask_o,

    // Probe of one tag a cycle in the sweep copy
    output logic           probe_re_o,
    output tag_t           probe_tag_o,
    input  trk_sweep_row_t probe_row_i,
    output logic           need_valid_o,
    output tag_t           need_tag_o,
    input  logic           need_take_i,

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
    if (be_out_valid_i || be_wait_i) begin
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
  // are taken only when neither the mailbox output register nor a waiting
  // mailbox dispatch event holds a command of a function to reclaim. One tag
  // is read a cycle from the sweep copy and judged the cycle after, and only
  // a tag that needs an action is held for an event. A tag that a waiting
  // dispatch event or an event in the decide or write stage names in either
  // cycle is always held, because its copy may not show that event yet. A
  // read issued in the cycle a tag is held is dropped and issued again.

  logic [NUM_FUNC-1:0] fence_rise;
  logic [NUM_FUNC-1:0] mb_block;
  logic                sweep_load;
  logic                sweep_active;
  logic                sweep_need;
  logic                probe_go;
  logic                probe_valid_q;
  logic [  TIDX_W-1:0] probe_tag_q;
  logic                probe_hit_q;
  logic                probe_hit;
  logic                read_hit;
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
    if (mb_out_valid_i || mb_wait_i) begin
      mb_block[mb_out_func_i[FIDX_W-1:0]] = 1'b1;
    end
  end

  always_comb begin
    abort_req_next = abort_req_q;
    if (abort_load && func_abort_any) begin
      abort_req_next[func_abort_idx] = 1'b0;
    end
    abort_req_next = abort_req_next | fence_rise;
    if (wr_func_abort_i) begin
      abort_req_next[wr_func_i[FIDX_W-1:0]] = 1'b1;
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

  // Tags named by the pipeline and the waiting dispatch events, passed in
  // whole so the function reads nothing but its arguments
  logic [3:0]             name_valid;
  logic [3:0][TIDX_W-1:0] name_tag;

  assign name_valid = {dec_valid_i, wr_valid_i, be_wait_i, mb_wait_i};
  assign name_tag = {
    dec_tag_i[TIDX_W-1:0], wr_tag_i[TIDX_W-1:0], be_out_tag_i[TIDX_W-1:0], mb_out_tag_i[TIDX_W-1:0]
  };

  function automatic logic names(logic [3:0] valid, logic [3:0][TIDX_W-1:0] tags,
                                 logic [TIDX_W-1:0] tag);
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < 4; i++) begin
      hit = hit || (valid[i] && (tags[i] == tag));
    end
    return hit;
  endfunction

  assign probe_re_o = probe_go;
  assign probe_tag_o = tag_t'(sweep_ptr_q);
  assign read_hit = names(name_valid, name_tag, sweep_ptr_q);
  assign probe_hit = names(name_valid, name_tag, probe_tag_q);
  assign sweep_fidx = probe_row_i.func[FIDX_W-1:0];
  assign sweep_need  = probe_valid_q
                     && ((probe_row_i.busy && reclaim_mask_q[sweep_fidx] && probe_row_i.fwheld
                          && !probe_row_i.done)
                         || (probe_row_i.busy && release_mask_q[sweep_fidx] && probe_row_i.fwait)
                         || probe_hit_q || probe_hit);
  assign probe_go = (sweep_left_q != '0) && !need_valid_q;
  assign sweep_active = (sweep_left_q != '0) || need_valid_q || probe_valid_q;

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
      probe_valid_q  <= 1'b0;
      probe_tag_q    <= '0;
      probe_hit_q    <= 1'b0;
    end else begin
      fence_q <= func_fence_i;

      // Whole-function aborts
      abort_req_q <= abort_req_next;
      if (abort_load && func_abort_any) begin
        abort_out_q[func_abort_idx] <= 1'b1;
      end
      if (wr_func_ack_i) begin
        abort_out_q[wr_func_i[FIDX_W-1:0]] <= 1'b0;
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
        if (probe_go && !sweep_need) begin
          sweep_left_q <= sweep_left_q - 1'b1;
        end
      end
      if (wr_func_ack_i) begin
        release_req_q[wr_func_i[FIDX_W-1:0]] <= 1'b1;
      end

      // Read one tag, judge it the cycle after, and hold it for an event if
      // it needs one
      if (sweep_need) begin
        need_valid_q  <= 1'b1;
        need_tag_q    <= tag_t'(probe_tag_q);
        probe_valid_q <= 1'b0;
      end else begin
        if (need_take_i) begin
          need_valid_q <= 1'b0;
        end
        probe_valid_q <= probe_go;
        if (probe_go) begin
          sweep_ptr_q <= (sweep_ptr_q == TIDX_W'(NUM_TAGS - 1)) ? '0 : sweep_ptr_q + 1'b1;
          probe_tag_q <= sweep_ptr_q;
          probe_hit_q <= read_hit;
        end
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
  logic unused_index;

  assign unused_index = ^{be_out_func_i, mb_out_func_i, be_out_tag_i, mb_out_tag_i, dec_tag_i,
                          wr_tag_i, wr_func_i, probe_row_i.func};

  assign idle_o = !abort_valid_q && (abort_req_q == '0) && !sweep_active
                && ((reclaim_req_q | release_req_q) == '0) && (fence_q == func_fence_i);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_abort_hs, be_abort_valid_o, be_abort_ready_i, be_abort_o)
  `HN_ASSERT(a_need_take_valid, need_take_i |-> need_valid_q)
  `HN_ASSERT(a_need_not_twice, sweep_need |-> (!need_valid_q || need_take_i))
  `HN_COVER(c_probe_meets_event, probe_valid_q && (probe_hit_q || probe_hit))
  /* verilator lint_on SYNCASYNCNET */

endmodule
