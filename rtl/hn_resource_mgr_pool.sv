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
    parameter bit          SLOT_INIT = 1'b0,
    // Ports whose lookups go ahead of moves and queries
    parameter logic [NUM_PORTS-1:0] PRIO_PORTS = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Map lookups, response one cycle after acceptance
    input  map_req_t [NUM_PORTS-1:0] req_i,
    input  logic     [NUM_PORTS-1:0] req_valid_i,
    output logic     [NUM_PORTS-1:0] req_ready_o,
    output map_rsp_t [NUM_PORTS-1:0] rsp_o,

    // Firmware query, held until query_ready_o
    input  logic     query_i,
    output logic     query_ready_o,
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

  // Map steps of a move and their turn
  logic                        grow_write_wait;
  logic                        shrink_wait;
  logic                        step_wait;
  logic                        step_take;
  logic                        move_go;
  logic                        move_owed_q;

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
  logic                        init_done;
  logic                        prio_valid;
  logic                        other_valid;
  logic                        query_take;
  logic        [NUM_PORTS-1:0] rr_open;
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
  // A grow pops the free list in stage 0. Stage 1 writes the map row on its
  // turn, then the owner and the count once the new slot is taken. A shrink
  // reads the top map row in stage 0 on its turn, lowering the count at once
  // so lookups stop hitting it, and pushes the slot in stage 1.
  //
  // No lookup hits the new row before the count covers it, so the row is
  // written ahead and the map stays free while the new slot waits. The MSI-X
  // unit may need a lookup to end the BAR access that keeps it from taking
  // the slot.

  assign grow_write_wait = s1_valid_q && s1_grow_q && !s1_mapped_q;
  assign shrink_wait     = (state_q == POOL_MOVE) && (cur_q > target_q);
  assign step_wait       = grow_write_wait || shrink_wait;
  assign step_take       = step_wait && move_go;

  assign s1_slot         = s1_grow_q ? fl_rdata : map_rdata;
  assign s1_map_write    = grow_write_wait && move_go;
  assign grow_issue      = (state_q == POOL_MOVE) && (cur_q < target_q) && (!s1_valid_q || s1_adv);
  assign shrink_issue    = shrink_wait && move_go;

  // Without slot inits the new identifier is counted in the cycle of its row write
  assign s1_adv = s1_valid_q
               && (!s1_grow_q || (SLOT_INIT ? (s1_mapped_q && new_slot_ready_i) : s1_map_write));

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
  assign init_done_o = init_done;

  // New slot, offered from the cycle after its row is written
  if (SLOT_INIT) begin : g_new_slot
    assign new_slot_o       = fl_rdata;
    assign new_slot_valid_o = s1_mapped_q;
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
  // A move step takes the map only while no priority port asks, and while
  // another port asks only when it owes the step a turn. The step is owed
  // once such a lookup has gone ahead of it, so lookups and steps alternate
  // and neither waits long. A query waits only for the priority ports.
  //
  // No ready depends on its own port's valid, to keep the valid-to-ready
  // path out of the requesting units. A non-priority port is closed instead
  // whenever the step is owed and no priority port asks, and in the cycle a
  // query is taken, so neither refuses a lookup it would have taken.

  assign init_done   = (state_q != POOL_INIT);
  assign prio_valid  = |(req_valid_i & PRIO_PORTS);
  assign other_valid = |(req_valid_i & ~PRIO_PORTS);
  assign move_go     = !prio_valid && (!other_valid || move_owed_q);

  assign query_ready_o = !prio_valid;
  assign query_take    = query_i && query_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_owed_q <= 1'b0;
    end else if (step_take) begin
      move_owed_q <= 1'b0;
    end else if (step_wait && |(accept & ~PRIO_PORTS)) begin
      move_owed_q <= 1'b1;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ready
    if (PRIO_PORTS[p]) begin : g_prio
      assign req_ready_o[p] = init_done && rr_open[p];
    end else begin : g_other
      logic prio_elsewhere;

      assign prio_elsewhere = |(req_valid_i & PRIO_PORTS & ~(NUM_PORTS'(1) << p));
      assign req_ready_o[p] = init_done && rr_open[p] && !query_take
                            && !(step_wait && move_owed_q && !prio_elsewhere);
    end
  end

  if (NUM_PORTS == 1) begin : g_one_port
    assign rr_open = 1'b1;
    assign sel     = '0;
  end else begin : g_two_ports
    logic rr_q;

    // Round robin when both ports ask
    assign rr_open[0] = !req_valid_i[1] || !rr_q;
    assign rr_open[1] = !req_valid_i[0] || rr_q;
    assign sel        = PORT_W'(accept[1]);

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

  assign lk_req     = query_take ? query_req_i : req_i[sel];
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
      query_hit_q <= query_take && lk_hit;
      if (query_take) begin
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
    end else if (query_take || (|accept)) begin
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
  `HN_ASSERT(a_query_alone, query_take |-> !(|accept))
  `HN_ASSERT(a_step_alone, step_take |-> !(|accept) && !query_take)
  `HN_ASSERT(a_owed_step, move_owed_q |-> step_wait)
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
  // Waits
  // ==========================================================================
  // Counted in cycles after the sweep. A priority port loses only the round
  // robin. Another port loses at most one step or query, and in the VI pool
  // one priority lookup as well. A step in the VI pool can wait behind a
  // priority lookup, a queue-creation lookup and a second priority lookup,
  // and no more because a priority port drops its valid for a cycle after
  // every acceptance.

  localparam int unsigned PRIO_WAIT  = NUM_PORTS - 1;
  localparam int unsigned OTHER_WAIT = NUM_PORTS;
  localparam int unsigned STEP_WAIT  = ((|PRIO_PORTS) && (|(~PRIO_PORTS))) ? 3 : 1;

  int unsigned port_wait_q[NUM_PORTS];
  int unsigned step_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_wait_q[p] <= 0;
      end
      step_wait_q <= 0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_wait_q[p] <= (init_done && req_valid_i[p] && !req_ready_o[p]) ? port_wait_q[p] + 1 : 0;
      end
      step_wait_q <= (step_wait && !step_take) ? step_wait_q + 1 : 0;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_wait_check
    if (PRIO_PORTS[p]) begin : g_prio
      `HN_ASSERT(a_prio_wait,
                 init_done && req_valid_i[p] && !req_ready_o[p] |-> (port_wait_q[p] < PRIO_WAIT))
      `HN_ASSERT(a_prio_turn, init_done && req_valid_i[p] && !req_ready_o[p] |-> |accept)
    end else begin : g_other
      `HN_ASSERT(a_port_wait,
                 init_done && req_valid_i[p] && !req_ready_o[p] |-> (port_wait_q[p] < OTHER_WAIT))
    end
  end

  `HN_ASSERT(a_step_wait, step_wait && !step_take |-> (step_wait_q < STEP_WAIT))
  `HN_COVER(c_step_owed, step_take && other_valid)
  `HN_COVER(c_step_behind_lookup, step_wait && (|accept))
  if (|PRIO_PORTS) begin : g_query_wait_cover
    `HN_COVER(c_query_waits, query_i && !query_ready_o)
  end
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
