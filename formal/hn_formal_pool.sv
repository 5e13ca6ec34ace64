// ============================================================================
// hn_formal_pool.sv : proof harness of one resource pool
// ============================================================================

module hn_formal_pool
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC  = 4,
    parameter int unsigned PRIV      = 2,
    parameter int unsigned FLEX      = 4,
    parameter int unsigned VF_ROWS   = 4,
    parameter int unsigned NUM_PORTS = 1,
    parameter bit          SLOT_INIT = 1'b0,
    parameter logic [NUM_PORTS-1:0] PRIO_PORTS = '0
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input map_req_t [NUM_PORTS-1:0] req_i,
    input logic     [NUM_PORTS-1:0] req_valid_i,
    input logic                     query_i,
    input map_req_t                 query_req_i,
    input logic                     move_start_i,
    input func_t                    move_func_i,
    input slot_t                    move_count_i,
    input logic                     new_slot_ready_i,
    input map_req_t                 token_a_i,
    input map_req_t                 token_b_i
);

  localparam int unsigned NUM_SLOT = PRIV + FLEX;

  logic     [NUM_PORTS-1:0] req_ready_o;
  map_rsp_t [NUM_PORTS-1:0] rsp_o;
  logic                     query_ready_o;
  map_rsp_t                 query_rsp_o;
  logic                     move_done_o;
  slot_t    [ NUM_FUNC-1:0] count_o;
  slot_t                    free_o;
  slot_t                    new_slot_o;
  logic                     new_slot_valid_o;
  logic                     init_done_o;

  hn_resource_mgr_pool #(
      .NUM_FUNC (NUM_FUNC),
      .PRIV     (PRIV),
      .FLEX     (FLEX),
      .VF_ROWS  (VF_ROWS),
      .NUM_PORTS (NUM_PORTS),
      .SLOT_INIT (SLOT_INIT),
      .PRIO_PORTS(PRIO_PORTS)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (req_i),
      .req_valid_i     (req_valid_i),
      .req_ready_o     (req_ready_o),
      .rsp_o           (rsp_o),
      .query_i         (query_i),
      .query_ready_o   (query_ready_o),
      .query_req_i     (query_req_i),
      .query_rsp_o     (query_rsp_o),
      .move_start_i    (move_start_i),
      .move_func_i     (move_func_i),
      .move_count_i    (move_count_i),
      .move_done_o     (move_done_o),
      .count_o         (count_o),
      .free_o          (free_o),
      .new_slot_o      (new_slot_o),
      .new_slot_valid_o(new_slot_valid_o),
      .new_slot_ready_i(new_slot_ready_i),
      .init_done_o     (init_done_o)
  );

`ifdef FORMAL
  // ==========================================================================
  // Environment
  // ==========================================================================
  // Moves and queries come only while the pool is idle, and every move keeps
  // to the limits that the rule checks of the resource manager enforce. A
  // lookup or a query is held until taken, a priority port drops its valid
  // for a cycle after each acceptance, and a query is followed by at least
  // two cycles without one, as the command sequencer gives.

  logic     first_q = 1'b1;
  map_req_t token_a;
  map_req_t token_b;
  logic     moving_q;
  logic     idle;
  slot_t    move_old;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    token_a <= token_a_i;
    token_b <= token_b_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moving_q <= 1'b0;
    end else if (move_start_i) begin
      moving_q <= 1'b1;
    end else if (move_done_o) begin
      moving_q <= 1'b0;
    end
  end

  assign idle     = init_done_o && !moving_q && !move_done_o;
  assign move_old = count_o[move_func_i[$clog2(NUM_FUNC)-1:0]];

  logic     [NUM_PORTS-1:0] held_q;
  logic     [NUM_PORTS-1:0] prio_taken_q;
  map_req_t [NUM_PORTS-1:0] held_req_q;
  logic                     query_held_q;
  map_req_t                 query_held_req_q;
  logic     [          1:0] query_gap_q;
  logic                     query_take;

  assign query_take = query_i && query_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q           <= '0;
      prio_taken_q     <= '0;
      held_req_q       <= '0;
      query_held_q     <= 1'b0;
      query_held_req_q <= '0;
      query_gap_q      <= '0;
    end else begin
      held_q           <= req_valid_i & ~req_ready_o;
      prio_taken_q     <= req_valid_i & req_ready_o & PRIO_PORTS;
      held_req_q       <= req_i;
      query_held_q     <= query_i && !query_ready_o;
      query_held_req_q <= query_req_i;
      query_gap_q      <= query_take ? 2'd2 : ((query_gap_q != '0) ? query_gap_q - 1'b1 : '0);
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      assume (!held_q[p] || (req_valid_i[p] && (req_i[p] == held_req_q[p])));
      assume (!prio_taken_q[p] || !req_valid_i[p]);
    end
    assume (!query_held_q || (query_i && (query_req_i == query_held_req_q)));
    assume (!query_i || (query_gap_q == '0));
    assume (!(query_i && move_start_i));
  end

  always_comb begin
    assume (!first_q || !rst_ni);
    assume (first_q || ((token_a_i == token_a) && (token_b_i == token_b)));
    assume (token_a != token_b);
    assume (32'(token_a.func) < NUM_FUNC);
    assume (32'(token_b.func) < NUM_FUNC);
    assume (!move_start_i || idle);
    assume (!query_i || idle);
    assume (!move_start_i || (32'(move_func_i) < NUM_FUNC));
    assume (!move_start_i || (move_func_i == '0) || (32'(move_count_i) <= VF_ROWS));
    assume (!move_start_i || (move_func_i != '0) || (32'(move_count_i) >= PRIV));
    assume (!move_start_i || (32'(move_count_i) <= 32'(move_old) + 32'(free_o)));
  end

  // ==========================================================================
  // Lookup shadow
  // ==========================================================================
  // The slot last returned for token A or B is kept while the identifier
  // stays below its function's count, which is as long as it is mapped.

  map_req_t [NUM_PORTS-1:0] asked_q;
  logic                     a_valid_q;
  logic                     b_valid_q;
  slot_t                    a_slot_q;
  slot_t                    b_slot_q;
  logic                     a_mapped;
  logic                     b_mapped;
  logic     [NUM_PORTS-1:0] rsp_a;
  logic     [NUM_PORTS-1:0] rsp_b;
  logic                     a_stable;
  logic                     b_stable;
  logic                     slot_ok;

  assign a_mapped = (token_a.qid < count_o[token_a.func[$clog2(NUM_FUNC)-1:0]]);
  assign b_mapped = (token_b.qid < count_o[token_b.func[$clog2(NUM_FUNC)-1:0]]);

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      asked_q[p] <= req_i[p];
    end
  end

  always_comb begin
    slot_ok  = 1'b1;
    a_stable = 1'b1;
    b_stable = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rsp_a[p] = rsp_o[p].hit && (asked_q[p] == token_a);
      rsp_b[p] = rsp_o[p].hit && (asked_q[p] == token_b);
      if (rsp_o[p].hit) begin
        if ((asked_q[p].func == '0) && (32'(asked_q[p].qid) < PRIV)) begin
          slot_ok = slot_ok && (32'(rsp_o[p].slot) == 32'(asked_q[p].qid));
        end else begin
          slot_ok = slot_ok && (32'(rsp_o[p].slot) >= PRIV) && (32'(rsp_o[p].slot) < NUM_SLOT);
        end
      end
      if (rsp_a[p] && a_valid_q) begin
        a_stable = a_stable && (rsp_o[p].slot == a_slot_q);
      end
      if (rsp_b[p] && b_valid_q) begin
        b_stable = b_stable && (rsp_o[p].slot == b_slot_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      a_slot_q  <= '0;
      b_slot_q  <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rsp_a[p]) begin
          a_valid_q <= 1'b1;
          a_slot_q  <= rsp_o[p].slot;
        end
        if (rsp_b[p]) begin
          b_valid_q <= 1'b1;
          b_slot_q  <= rsp_o[p].slot;
        end
      end
      if (!a_mapped) begin
        a_valid_q <= 1'b0;
      end
      if (!b_mapped) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Two mapped identifiers never share a slot
  p_exclusive :
  assert property (@(posedge clk_i) !rst_ni || !a_valid_q || !b_valid_q || (a_slot_q != b_slot_q));

  // A mapped identifier keeps its slot, and every slot is in range
  p_stable :
  assert property (@(posedge clk_i) !rst_ni || (a_stable && b_stable));
  p_slot_range :
  assert property (@(posedge clk_i) !rst_ni || slot_ok);

  // Every slot is held or free while the pool is idle
  slot_t held_total;

  always_comb begin
    held_total = '0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      held_total = held_total + count_o[f];
    end
  end

  p_conserve :
  assert property (@(posedge clk_i) !rst_ni || !idle || (32'(held_total) + 32'(free_o) == NUM_SLOT));

  // ==========================================================================
  // Lemmas on the pool state
  // ==========================================================================
  // These name internal state so that the properties above become inductive.
  // After the initial sweep every flexible slot appears exactly once across
  // the free list window, the mapped rows and the slot held in stage 1.

  localparam int unsigned MAP_DEPTH = NUM_FUNC * VF_ROWS + NUM_SLOT - VF_ROWS;
  localparam int unsigned FL_AW = $clog2(FLEX);
  localparam int unsigned MAP_AW = $clog2(MAP_DEPTH);

  function automatic int unsigned row_of(input int unsigned func, input int unsigned qid);
    if (func == 0) begin
      return (qid < VF_ROWS) ? qid : qid + NUM_FUNC * VF_ROWS - VF_ROWS;
    end
    return func * VF_ROWS + qid;
  endfunction

  slot_t       [     FLEX-1:0] fl_mem;
  slot_t       [MAP_DEPTH-1:0] map_mem;
  slot_t                       fl_rdata;
  slot_t                       map_rdata;
  logic                        in_init;
  logic                        s1_grow;
  logic                        s1_shrink;
  int unsigned                 place_count[NUM_SLOT];
  logic                        places_ok;
  logic                        init_ok;
  logic                        rsp_ok;
  logic                        shadow_ok;

  for (genvar i = 0; i < FLEX; i++) begin : g_fl_mem
    assign fl_mem[i] = u_dut.u_free_list.g_flops.mem_q[i];
  end
  for (genvar i = 0; i < MAP_DEPTH; i++) begin : g_map_mem
    assign map_mem[i] = u_dut.u_map.g_flops.mem_q[i];
  end

  assign fl_rdata  = u_dut.u_free_list.rdata_o;
  assign map_rdata = u_dut.u_map.rdata_o;
  assign in_init   = !init_done_o;
  assign s1_grow   = u_dut.s1_valid_q && u_dut.s1_grow_q;
  assign s1_shrink = u_dut.s1_valid_q && !u_dut.s1_grow_q;

  always_comb begin
    for (int s = 0; s < NUM_SLOT; s++) begin
      place_count[s] = 0;
    end
    for (int i = 0; i < FLEX; i++) begin
      if (i < 32'(u_dut.free_q)) begin
        place_count[fl_mem[(32'(u_dut.head_q)+i)%FLEX]] += 1;
      end
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      for (int q = 0; q < NUM_SLOT; q++) begin
        if ((q < 32'(count_o[f])) && ((f != 0) || (q >= PRIV)) && ((f == 0) || (q < VF_ROWS))) begin
          place_count[map_mem[row_of(f, q)]] += 1;
        end
      end
    end
    if (s1_grow) begin
      place_count[fl_rdata] += 1;
    end
    if (s1_shrink) begin
      place_count[map_rdata] += 1;
    end
    places_ok = 1'b1;
    for (int s = PRIV; s < NUM_SLOT; s++) begin
      places_ok = places_ok && (place_count[s] == 1);
    end
  end

  // Every slot value in the free list window or a mapped row is flexible
  logic values_ok;

  always_comb begin
    values_ok = 1'b1;
    for (int i = 0; i < FLEX; i++) begin
      if (i < 32'(u_dut.free_q)) begin
        values_ok = values_ok && (32'(fl_mem[(32'(u_dut.head_q) + i) % FLEX]) >= PRIV)
                  && (32'(fl_mem[(32'(u_dut.head_q) + i) % FLEX]) < NUM_SLOT);
      end
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      for (int q = 0; q < NUM_SLOT; q++) begin
        if ((q < 32'(count_o[f])) && ((f != 0) || (q >= PRIV)) && ((f == 0) || (q < VF_ROWS))) begin
          values_ok = values_ok && (32'(map_mem[row_of(f, q)]) >= PRIV) &&
              (32'(map_mem[row_of(f, q)]) < NUM_SLOT);
        end
      end
    end
    if (s1_grow) begin
      values_ok = values_ok && (32'(fl_rdata) >= PRIV) && (32'(fl_rdata) < NUM_SLOT);
    end
    if (s1_shrink) begin
      values_ok = values_ok && (32'(map_rdata) >= PRIV) && (32'(map_rdata) < NUM_SLOT);
    end
  end

  // The sweep has written slots PRIV + i below its index
  always_comb begin
    init_ok = (u_dut.free_q == '0) && !u_dut.s1_valid_q && (u_dut.head_q == '0)
            && (u_dut.tail_q == '0) && (32'(count_o[0]) == PRIV) && !moving_q;
    for (int f = 1; f < NUM_FUNC; f++) begin
      init_ok = init_ok && (count_o[f] == '0);
    end
    for (int i = 0; i < FLEX; i++) begin
      if (i < 32'(u_dut.init_idx_q)) begin
        init_ok = init_ok && (32'(fl_mem[i]) == PRIV + i);
      end
    end
  end

  // A lookup response reads the row of a mapped identifier
  always_comb begin
    rsp_ok = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rsp_o[p].hit) begin
        rsp_ok = rsp_ok && (32'(asked_q[p].func) < NUM_FUNC)
               && (asked_q[p].qid < count_o[asked_q[p].func[$clog2(NUM_FUNC)-1:0]]);
        if ((asked_q[p].func != '0) || (32'(asked_q[p].qid) >= PRIV)) begin
          rsp_ok = rsp_ok && !u_dut.rsp_priv_q[p] &&
              (map_rdata == map_mem[row_of(32'(asked_q[p].func), 32'(asked_q[p].qid))]);
        end else begin
          rsp_ok = rsp_ok && u_dut.rsp_priv_q[p]
                 && (u_dut.rsp_priv_slot_q[p] == slot_t'(asked_q[p].qid));
        end
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      rsp_ok = rsp_ok && !(s1_shrink && rsp_o[p].hit);
    end
  end

  // The shadow slots are the rows of the tokens. A token unmapped by the
  // shrink now in stage 1 is still held for this one cycle.
  logic a_leaving;
  logic b_leaving;

  assign a_leaving = s1_shrink && (token_a.func == u_dut.move_func_q)
                  && (token_a.qid == u_dut.s1_qid_q);
  assign b_leaving = s1_shrink && (token_b.func == u_dut.move_func_q)
                  && (token_b.qid == u_dut.s1_qid_q);

  slot_t       a_expect;
  slot_t       b_expect;
  int unsigned a_row;
  int unsigned b_row;

  assign a_row = row_of(32'(token_a.func), 32'(token_a.qid));
  assign b_row = row_of(32'(token_b.func), 32'(token_b.qid));
  assign a_expect = ((token_a.func == '0) && (32'(token_a.qid) < PRIV)) ? slot_t'(token_a.qid) :
      map_mem[a_row];
  assign b_expect = ((token_b.func == '0) && (32'(token_b.qid) < PRIV)) ? slot_t'(token_b.qid) :
      map_mem[b_row];
  assign shadow_ok = (!a_valid_q || ((a_mapped || a_leaving) && (a_slot_q == a_expect)))
                  && (!b_valid_q || ((b_mapped || b_leaving) && (b_slot_q == b_expect)));

  logic vf_ok;

  always_comb begin
    vf_ok = 1'b1;
    for (int f = 1; f < NUM_FUNC; f++) begin
      vf_ok = vf_ok && (32'(count_o[f]) <= VF_ROWS);
    end
  end

  l_init :
  assert property (@(posedge clk_i) !rst_ni || !in_init || init_ok);
  l_places :
  assert property (@(posedge clk_i) !rst_ni || in_init || (places_ok && values_ok));
  l_window :
  assert property (@(posedge clk_i) !rst_ni || in_init
                   || ((32'(u_dut.free_q) <= FLEX)
                       && (32'(u_dut.tail_q) == (32'(u_dut.head_q) + 32'(u_dut.free_q)) % FLEX)));
  l_counts :
  assert property (@(posedge clk_i) !rst_ni || in_init
                   || ((32'(held_total) + 32'(u_dut.free_q) + 32'(u_dut.s1_valid_q) == NUM_SLOT)
                       && (32'(count_o[0]) >= PRIV)));
  l_vf_rows :
  assert property (@(posedge clk_i) !rst_ni || vf_ok);
  l_move :
  assert property (@(posedge clk_i) !rst_ni || in_init
                   || ((u_dut.state_q == 2'd2) ? (moving_q && !move_done_o)
                                                : ((u_dut.state_q == 2'd1) && (moving_q == move_done_o))));
  l_rsp :
  assert property (@(posedge clk_i) !rst_ni || rsp_ok);
  l_shadow :
  assert property (@(posedge clk_i) !rst_ni || shadow_ok);

  // The move engine keeps its place between the count and the target
  logic  move_ok;
  slot_t move_count;

  assign move_count = count_o[u_dut.move_func_q[$clog2(NUM_FUNC)-1:0]];

  always_comb begin
    move_ok = 1'b1;
    if (u_dut.state_q == 2'd2) begin
      move_ok = (32'(u_dut.move_func_q) < NUM_FUNC)
              && ((u_dut.move_func_q == '0) || (32'(u_dut.target_q) <= VF_ROWS))
              && ((u_dut.move_func_q != '0) || (32'(u_dut.target_q) >= PRIV));
      if (s1_grow) begin
        move_ok = move_ok && (move_count == slot_t'(u_dut.s1_qid_q))
                && (u_dut.cur_q == move_count + 1'b1) && (u_dut.cur_q <= u_dut.target_q);
      end else if (s1_shrink) begin
        move_ok = move_ok && (move_count == slot_t'(u_dut.s1_qid_q))
                && (u_dut.cur_q == move_count) && (u_dut.cur_q >= u_dut.target_q);
      end else begin
        move_ok = move_ok && (u_dut.cur_q == move_count);
      end
      if (u_dut.target_q > u_dut.cur_q) begin
        move_ok = move_ok && (32'(u_dut.target_q) - 32'(u_dut.cur_q) <= 32'(u_dut.free_q));
      end
    end else begin
      move_ok = !u_dut.s1_valid_q;
    end
  end

  l_move_engine :
  assert property (@(posedge clk_i) !rst_ni || in_init || move_ok);

  // A grow that waits for its new slot to be taken has written its map row
  logic  mapped_ok;
  slot_t s1_row_slot;

  assign s1_row_slot = map_mem[row_of(32'(u_dut.move_func_q), 32'(u_dut.s1_qid_q))];
  assign mapped_ok = !u_dut.s1_mapped_q
                   || (s1_grow && (u_dut.state_q == 2'd2) && (s1_row_slot == fl_rdata));

  l_mapped :
  assert property (@(posedge clk_i) !rst_ni || mapped_ok);

  c_shared_history :
  cover property (@(posedge clk_i) rst_ni && a_valid_q && b_valid_q && (token_a.func != token_b.func)
                  && (token_a.func != '0) && (token_b.func != '0) && (free_o == '0));

  // A lookup is answered while a new slot waits to be taken
  if (SLOT_INIT) begin : g_slot_wait
    c_lookup_while_slot_waits :
    cover property (@(posedge clk_i) rst_ni && u_dut.s1_mapped_q && (|(req_valid_i & req_ready_o)));
  end

  // ==========================================================================
  // Waits
  // ==========================================================================
  // Cycles waited after the sweep by each lookup port and by a move step. A
  // priority port loses only the round robin, another port one step or query
  // and one priority lookup, and a step one lookup of each kind.

  localparam int unsigned PRIO_WAIT = NUM_PORTS - 1;
  localparam int unsigned OTHER_WAIT = NUM_PORTS;
  localparam int unsigned STEP_WAIT = ((|PRIO_PORTS) && (|(~PRIO_PORTS))) ? 3 : 1;

  logic [NUM_PORTS-1:0][2:0] port_wait_q;
  logic [          2:0]      step_wait_q;
  logic [NUM_PORTS-1:0]      port_waits;
  logic                      step_waits;

  assign port_waits = init_done_o ? (req_valid_i & ~req_ready_o) : '0;
  assign step_waits = u_dut.step_wait && !u_dut.step_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_wait_q <= '0;
      step_wait_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_wait_q[p] <= !port_waits[p] ? 3'd0
                        : (port_wait_q[p] == 3'd7) ? 3'd7 : port_wait_q[p] + 1'b1;
      end
      step_wait_q <= !step_waits ? 3'd0 : (step_wait_q == 3'd7) ? 3'd7 : step_wait_q + 1'b1;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_wait
    if (PRIO_PORTS[p]) begin : g_prio
      p_prio_wait :
      assert property (@(posedge clk_i) !rst_ni || !port_waits[p] || (32'(port_wait_q[p]) < PRIO_WAIT));
      c_prio_wait :
      cover property (@(posedge clk_i) rst_ni && (32'(port_wait_q[p]) == PRIO_WAIT) && req_ready_o[p]
                      && req_valid_i[p]);
    end else begin : g_other
      p_port_wait :
      assert property (@(posedge clk_i) !rst_ni || !port_waits[p] || (32'(port_wait_q[p]) < OTHER_WAIT));
      c_port_wait :
      cover property (@(posedge clk_i) rst_ni && (32'(port_wait_q[p]) == OTHER_WAIT) && req_ready_o[p]
                      && req_valid_i[p]);
    end
  end

  // A step is owed only while one waits
  l_owed :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.move_owed_q || u_dut.step_wait);

  p_step_wait :
  assert property (@(posedge clk_i) !rst_ni || !step_waits || (32'(step_wait_q) < STEP_WAIT));
  c_step_wait :
  cover property (@(posedge clk_i) rst_ni && (32'(step_wait_q) == STEP_WAIT) && u_dut.step_take);

  if (|PRIO_PORTS) begin : g_query_wait
    c_query_wait :
    cover property (@(posedge clk_i) rst_ni && query_i && !query_ready_o);
  end
`endif

endmodule
