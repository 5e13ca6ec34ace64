// ============================================================================
// hn_resource_mgr_pool.sv : one resource type, free list and map
// ============================================================================

`include "hn_assert.svh"

module hn_resource_mgr_pool
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC  = 64,
    parameter int unsigned PRIV      = 2,
    parameter int unsigned FLEX      = 512,
    parameter int unsigned VF_ROWS   = 64,
    parameter int unsigned NUM_PORTS = 1,
    parameter bit          SLOT_INIT = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Map lookups, response one cycle after acceptance
    input  map_req_t [NUM_PORTS-1:0] req_i,
    input  logic     [NUM_PORTS-1:0] req_valid_i,
    output logic     [NUM_PORTS-1:0] req_ready_o,
    output map_rsp_t [NUM_PORTS-1:0] rsp_o,

    // Firmware query, has priority over the lookup ports
    input  logic     query_i,
    input  map_req_t query_req_i,
    output map_rsp_t query_rsp_o,

    // Count change of one function
    input  logic  move_start_i,
    input  func_t move_func_i,
    input  slot_t move_count_i,
    output logic  move_done_o,

    // Counts
    output slot_t [NUM_FUNC-1:0] count_o,
    output slot_t                free_o,

    // Newly assigned slots
    output slot_t new_slot_o,
    output logic  new_slot_valid_o,
    input  logic  new_slot_ready_i,

    output logic init_done_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned NUM_SLOT = PRIV + FLEX;
  localparam int unsigned ROW_SHIFT = $clog2(VF_ROWS);
  localparam int unsigned MAP_DEPTH = NUM_FUNC * VF_ROWS + NUM_SLOT - VF_ROWS;
  localparam int unsigned MAP_AW = $clog2(MAP_DEPTH);
  localparam int unsigned FL_AW = $clog2(FLEX);
  localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  typedef logic [MAP_AW-1:0] row_t;
  typedef logic [FL_AW-1:0] fl_ptr_t;

  typedef enum logic [1:0] {
    POOL_INIT = 2'd0,
    POOL_IDLE = 2'd1,
    POOL_MOVE = 2'd2
  } pool_state_e;

  // ==========================================================================
  // Map row of (function, identifier)
  // ==========================================================================
  // A secondary owns VF_ROWS rows at func * VF_ROWS. The primary's low
  // identifiers use rows 0 to VF_ROWS-1, which no secondary occupies, and its
  // higher identifiers continue past the last secondary.

  function automatic row_t map_row(input func_t func, input qid_t qid);
    row_t row;
    if (func == '0) begin
      if (32'(qid) < VF_ROWS) begin
        row = row_t'(qid);
      end else begin
        row = row_t'(32'(qid) + NUM_FUNC * VF_ROWS - VF_ROWS);
      end
    end else begin
      row = row_t'((32'(func) << ROW_SHIFT) | (32'(qid) & (VF_ROWS - 1)));
    end
    return row;
  endfunction

  function automatic fl_ptr_t fl_next(input fl_ptr_t ptr);
    return (32'(ptr) == FLEX - 1) ? '0 : fl_ptr_t'(ptr + 1'b1);
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  pool_state_e                 state_q;
  pool_state_e                 state_d;
  fl_ptr_t                     init_idx_q;
  fl_ptr_t                     init_idx_d;
  fl_ptr_t                     head_q;
  fl_ptr_t                     head_d;
  fl_ptr_t                     tail_q;
  fl_ptr_t                     tail_d;
  slot_t                       free_q;
  slot_t                       free_d;
  slot_t       [ NUM_FUNC-1:0] count_q;
  slot_t       [ NUM_FUNC-1:0] count_d;
  func_t                       move_func_q;
  slot_t                       target_q;
  slot_t                       cur_q;
  slot_t                       cur_d;
  logic                        done_q;
  logic                        done_d;

  // Stage 1 of a move holds the slot read from the free list or the map
  logic                        s1_valid_q;
  logic                        s1_valid_d;
  logic                        s1_grow_q;
  logic                        s1_grow_d;
  qid_t                        s1_qid_q;
  qid_t                        s1_qid_d;
  logic                        s1_mapped_q;
  logic                        s1_mapped_d;
  slot_t                       s1_slot;
  logic                        s1_adv;
  logic                        s1_map_write;


  // Free list port
  logic                        fl_re;
  fl_ptr_t                     fl_raddr;
  slot_t                       fl_rdata;
  logic                        fl_we;
  fl_ptr_t                     fl_waddr;
  slot_t                       fl_wdata;

  // Map port
  logic                        map_req;
  logic                        map_we;
  row_t                        map_addr;
  slot_t                       map_wdata;
  slot_t                       map_rdata;

  // Lookups
  logic                        grow_issue;
  logic                        shrink_issue;
  logic                        steal;
  logic                        port_open;
  logic        [NUM_PORTS-1:0] accept;
  logic        [   PORT_W-1:0] sel;
  map_req_t                    lk_req;
  logic                        lk_func_ok;
  logic                        lk_hit;
  logic                        lk_priv;
  logic                        query_hit_q;
  logic                        query_priv_q;
  slot_t                       query_priv_slot_q;
  logic        [NUM_PORTS-1:0] rsp_hit_q;
  logic        [NUM_PORTS-1:0] rsp_priv_q;
  slot_t       [NUM_PORTS-1:0] rsp_priv_slot_q;

  // ==========================================================================
  // Move engine
  // ==========================================================================
  // A grow pops the free list in stage 0. Stage 1 writes the map row in its
  // first cycle, then the owner and the count once the new slot is taken. A
  // shrink reads the top map row in stage 0, lowering the count at once so
  // lookups stop hitting it, and pushes the slot in stage 1.
  //
  // No lookup hits the new row before the count covers it, so the row is
  // written ahead and the map stays free while the new slot waits. The MSI-X
  // unit may need a lookup to end the BAR access that keeps it from taking
  // the slot.

  assign s1_slot      = s1_grow_q ? fl_rdata : map_rdata;
  assign s1_adv       = s1_valid_q && (!s1_grow_q || !SLOT_INIT || new_slot_ready_i);
  assign s1_map_write = s1_valid_q && s1_grow_q && !s1_mapped_q;
  assign grow_issue   = (state_q == POOL_MOVE) && (cur_q < target_q) && (!s1_valid_q || s1_adv);
  assign shrink_issue = (state_q == POOL_MOVE) && (cur_q > target_q);

  always_comb begin
    state_d     = state_q;
    init_idx_d  = init_idx_q;
    head_d      = head_q;
    tail_d      = tail_q;
    free_d      = free_q;
    count_d     = count_q;
    cur_d       = cur_q;
    done_d      = 1'b0;
    s1_valid_d  = s1_valid_q;
    s1_grow_d   = s1_grow_q;
    s1_qid_d    = s1_qid_q;
    s1_mapped_d = s1_mapped_q;
    fl_re       = 1'b0;
    fl_raddr    = head_q;
    fl_we       = 1'b0;
    fl_waddr    = tail_q;
    fl_wdata    = s1_slot;

    unique case (state_q)
      POOL_INIT: begin
        fl_we      = 1'b1;
        fl_waddr   = init_idx_q;
        fl_wdata   = slot_t'(32'(init_idx_q) + PRIV);
        init_idx_d = fl_next(init_idx_q);
        if (32'(init_idx_q) == FLEX - 1) begin
          free_d  = slot_t'(FLEX);
          state_d = POOL_IDLE;
        end
      end

      POOL_IDLE: begin
        if (move_start_i) begin
          cur_d   = count_q[move_func_i];
          state_d = POOL_MOVE;
        end
      end

      POOL_MOVE: begin
        if (s1_map_write) begin
          s1_mapped_d = 1'b1;
        end
        if (s1_adv) begin
          s1_valid_d  = 1'b0;
          s1_mapped_d = 1'b0;
        end

        // Stage 1
        if (s1_adv && s1_grow_q) begin
          count_d[move_func_q] = slot_t'(s1_qid_q + 1'b1);
        end
        if (s1_adv && !s1_grow_q) begin
          fl_we  = 1'b1;
          tail_d = fl_next(tail_q);
          free_d = free_q + 1'b1;
        end

        // Stage 0
        if (grow_issue) begin
          fl_re       = 1'b1;
          head_d      = fl_next(head_q);
          free_d      = free_q - 1'b1;
          s1_valid_d  = 1'b1;
          s1_grow_d   = 1'b1;
          s1_mapped_d = 1'b0;
          s1_qid_d    = qid_t'(cur_q);
          cur_d       = cur_q + 1'b1;
        end
        if (shrink_issue) begin
          count_d[move_func_q] = cur_q - 1'b1;
          s1_valid_d           = 1'b1;
          s1_grow_d            = 1'b0;
          s1_qid_d             = qid_t'(cur_q - 1'b1);
          cur_d                = cur_q - 1'b1;
        end

        if ((cur_q == target_q) && !s1_valid_q) begin
          done_d  = 1'b1;
          state_d = POOL_IDLE;
        end
      end

      default: begin
        state_d = POOL_INIT;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= POOL_INIT;
      init_idx_q  <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      free_q      <= '0;
      cur_q       <= '0;
      done_q      <= 1'b0;
      s1_valid_q  <= 1'b0;
      s1_grow_q   <= 1'b0;
      s1_qid_q    <= '0;
      s1_mapped_q <= 1'b0;
      move_func_q <= '0;
      target_q    <= '0;
      for (int f = 0; f < NUM_FUNC; f++) begin
        count_q[f] <= (f == 0) ? slot_t'(PRIV) : '0;
      end
    end else begin
      state_q     <= state_d;
      init_idx_q  <= init_idx_d;
      head_q      <= head_d;
      tail_q      <= tail_d;
      free_q      <= free_d;
      count_q     <= count_d;
      cur_q       <= cur_d;
      done_q      <= done_d;
      s1_valid_q  <= s1_valid_d;
      s1_grow_q   <= s1_grow_d;
      s1_qid_q    <= s1_qid_d;
      s1_mapped_q <= s1_mapped_d;
      if ((state_q == POOL_IDLE) && move_start_i) begin
        move_func_q <= move_func_i;
        target_q    <= move_count_i;
      end
    end
  end

  assign move_done_o = done_q;
  assign count_o     = count_q;
  assign free_o      = free_q;
  assign init_done_o = (state_q != POOL_INIT);

  // New slot announcement
  if (SLOT_INIT) begin : g_new_slot
    assign new_slot_o       = fl_rdata;
    assign new_slot_valid_o = s1_valid_q && s1_grow_q;
  end else begin : g_no_new_slot
    assign new_slot_o       = '0;
    assign new_slot_valid_o = 1'b0;
  end

  // ==========================================================================
  // Free list
  // ==========================================================================

  hn_ram_1r1w #(
      .DEPTH(FLEX),
      .WIDTH(SLOT_W)
  ) u_free_list (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (fl_re),
      .raddr_i(fl_raddr),
      .rdata_o(fl_rdata),
      .we_i   (fl_we),
      .waddr_i(fl_waddr),
      .wdata_i(fl_wdata)
  );

  // ==========================================================================
  // Lookup arbitration
  // ==========================================================================
  // Move accesses take the map first and close every lookup port for that
  // cycle. A grow closes them only in the first cycle of its stage 1, so
  // that no ready depends on the new-slot handshake and lookups go on while
  // the slot waits.

  assign steal     = s1_map_write || shrink_issue;
  assign port_open = (state_q != POOL_INIT) && !steal && !query_i;

  if (NUM_PORTS == 1) begin : g_one_port
    assign req_ready_o[0] = port_open;
    assign sel            = '0;
  end else begin : g_two_ports
    logic rr_q;

    // Round robin when both ports ask
    assign req_ready_o[0] = port_open && (!req_valid_i[1] || !rr_q);
    assign req_ready_o[1] = port_open && (!req_valid_i[0] || rr_q);
    assign sel            = PORT_W'(accept[1]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rr_q <= 1'b0;
      end else if (accept[0]) begin
        rr_q <= 1'b1;
      end else if (accept[1]) begin
        rr_q <= 1'b0;
      end
    end
  end

  assign accept     = req_valid_i & req_ready_o;

  assign lk_req     = query_i ? query_req_i : req_i[sel];
  assign lk_func_ok = (32'(lk_req.func) < NUM_FUNC);
  assign lk_hit     = lk_func_ok && (lk_req.qid < count_q[lk_req.func]);
  assign lk_priv    = (lk_req.func == '0) && (32'(lk_req.qid) < PRIV);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_hit_q       <= 1'b0;
      query_priv_q      <= 1'b0;
      query_priv_slot_q <= '0;
      rsp_hit_q         <= '0;
      rsp_priv_q        <= '0;
      rsp_priv_slot_q   <= '0;
    end else begin
      query_hit_q <= query_i && lk_hit;
      if (query_i) begin
        query_priv_q      <= lk_priv;
        query_priv_slot_q <= slot_t'(lk_req.qid);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        rsp_hit_q[p] <= accept[p] && lk_hit;
        if (accept[p]) begin
          rsp_priv_q[p]      <= lk_priv;
          rsp_priv_slot_q[p] <= slot_t'(lk_req.qid);
        end
      end
    end
  end

  assign query_rsp_o.hit  = query_hit_q;
  assign query_rsp_o.slot = query_priv_q ? query_priv_slot_q : map_rdata;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rsp
    assign rsp_o[p].hit  = rsp_hit_q[p];
    assign rsp_o[p].slot = rsp_priv_q[p] ? rsp_priv_slot_q[p] : map_rdata;
  end

  // ==========================================================================
  // Map RAM
  // ==========================================================================

  always_comb begin
    map_req   = 1'b0;
    map_we    = 1'b0;
    map_addr  = map_row(lk_req.func, lk_req.qid);
    map_wdata = fl_rdata;
    if (s1_map_write) begin
      map_req  = 1'b1;
      map_we   = 1'b1;
      map_addr = map_row(move_func_q, s1_qid_q);
    end else if (shrink_issue) begin
      map_req  = 1'b1;
      map_addr = map_row(move_func_q, qid_t'(cur_q - 1'b1));
    end else if (query_i || (|accept)) begin
      map_req = lk_hit && !lk_priv;
    end
  end

  hn_ram_sp #(
      .DEPTH(MAP_DEPTH),
      .WIDTH(SLOT_W)
  ) u_map (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (map_req),
      .we_i   (map_we),
      .addr_i (map_addr),
      .wdata_i(map_wdata),
      .rdata_o(map_rdata)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  if (SLOT_INIT) begin : g_new_slot_check
    `HN_ASSERT_HANDSHAKE(a_new_slot_hs, new_slot_valid_o, new_slot_ready_i, new_slot_o)
    `HN_COVER(c_lookup_while_slot_waits, s1_mapped_q && (|accept))
  end

  // Free list
  `HN_ASSERT(a_fl_underflow, grow_issue |-> (free_q != '0))

  // Free-list window, move progress and the idle stage, as proved formally.
  // The window form holds because FLEX is a power of two in both builds.
  `HN_ASSERT(a_fl_window,
             (state_q != POOL_INIT) |-> (tail_q == fl_ptr_t'(head_q + fl_ptr_t'(free_q))))
  `HN_ASSERT(a_move_track,
             ((state_q == POOL_MOVE) && !s1_valid_q) |-> (cur_q == count_q[move_func_q]))
  `HN_ASSERT(a_idle_stage, (state_q != POOL_MOVE) |-> !s1_valid_q)
  `HN_ASSERT(a_mapped_stage, s1_mapped_q |-> (s1_valid_q && s1_grow_q))
  `HN_ASSERT(a_fl_overflow, fl_we && (state_q == POOL_MOVE) |-> (32'(free_q) < FLEX))
  `HN_ASSERT(a_lookup_one, $onehot0(accept))
  `HN_ASSERT(a_query_idle, query_i |-> (state_q == POOL_IDLE))
  `HN_ASSERT(a_move_idle, move_start_i |-> (state_q == POOL_IDLE))
  `HN_ASSERT(
      a_vf_limit,
      (state_q == POOL_IDLE) && move_start_i && (move_func_i != '0) |-> (32'(move_count_i) <= VF_ROWS))
  `HN_ASSERT(
      a_pf_floor,
      (state_q == POOL_IDLE) && move_start_i && (move_func_i == '0) |-> (32'(move_count_i) >= PRIV))
  `HN_ASSERT(a_move_func, move_start_i |-> (32'(move_func_i) < NUM_FUNC))
  `HN_ASSERT_KNOWN(a_ready_known, req_ready_o)

`ifndef SYNTHESIS
  // ==========================================================================
  // Owner table
  // ==========================================================================
  // Ownership lives in the free list and the maps, where every flexible slot
  // sits in exactly one place, and the move engine is their only writer. The
  // owner table shadows that state for the checks below, so no logic reads it
  // and it is left out of synthesis.

  logic        [ FLEX-1:0] owner_valid_q;
  func_t       [ FLEX-1:0] owner_func_q;
  logic                    own_set;
  logic                    own_clr;
  logic        [FL_AW-1:0] own_idx;
  int unsigned             owned_total;
  int unsigned             held_total;

  assign own_set = (state_q == POOL_MOVE) && s1_adv && s1_grow_q;
  assign own_clr = (state_q == POOL_MOVE) && s1_adv && !s1_grow_q;
  assign own_idx = FL_AW'(s1_slot - slot_t'(PRIV));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q <= '0;
      owner_func_q  <= '0;
    end else begin
      if (own_set) begin
        owner_valid_q[own_idx] <= 1'b1;
        owner_func_q[own_idx]  <= move_func_q;
      end
      if (own_clr) begin
        owner_valid_q[own_idx] <= 1'b0;
      end
    end
  end

  // No flexible slot has two owners: a slot is given only while unowned and
  // taken back only from the function that owns it
  `HN_ASSERT(a_own_single, own_set |-> !owner_valid_q[own_idx])
  `HN_ASSERT(a_own_release,
             own_clr |-> (owner_valid_q[own_idx] && (owner_func_q[own_idx] == move_func_q)))
  `HN_ASSERT(a_own_range,
             (own_set || own_clr) |-> ((32'(s1_slot) >= PRIV) && (32'(s1_slot) < NUM_SLOT)))

  // Every flexible slot is free, owned, or in flight in stage 1

  always_comb begin
    owned_total = 0;
    held_total  = 0;
    for (int s = 0; s < FLEX; s++) begin
      owned_total += 32'(owner_valid_q[s]);
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      held_total += 32'(count_q[f]);
    end
  end

  `HN_ASSERT(
      a_conserve,
      (state_q != POOL_INIT) |-> (owned_total + 32'(free_q) + 32'(s1_valid_q && s1_grow_q) == FLEX))
  `HN_ASSERT(
      a_held,
      (state_q != POOL_INIT) |-> (held_total + (s1_valid_q && !s1_grow_q ? 1 : 0) == owned_total + PRIV))

  // ==========================================================================
  // Lookup progress
  // ==========================================================================
  // A move closes the lookup ports for one cycle a slot and moves at most
  // FLEX slots. A longer closed run means a move holds the map while it
  // waits, which can deadlock with the MSI-X unit.

  int unsigned closed_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_run_q <= 0;
    end else if (port_open || (state_q == POOL_INIT)) begin
      closed_run_q <= 0;
    end else begin
      closed_run_q <= closed_run_q + 1;
    end
  end

  `HN_ASSERT(a_port_progress, closed_run_q <= FLEX)
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
