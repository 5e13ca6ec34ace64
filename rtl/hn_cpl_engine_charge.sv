// ============================================================================
// hn_cpl_engine_charge.sv : CQ charges, rooms and caps in force
// ============================================================================

`include "hn_assert.svh"

module hn_cpl_engine_charge
  import hn_pkg::*;
#(
    parameter  int unsigned NUM_FUNC = 64,
    parameter  int unsigned NUM_VQ   = 514,
    parameter  int unsigned NUM_TAGS = 1024,
    localparam int unsigned NUM_PORT = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Grants from the arbiter
    input cq_charge_t charge_i,
    input logic       charge_valid_i,

    // Reservations given back by the fetch unit, for the CQ's own generation
    input slot_t       rel_cq_i,
    input func_t       rel_func_i,
    input logic  [3:0] rel_count_i,
    input logic        rel_valid_i,

    // Operation in P2
    input slot_t p2_cq_i,
    input func_t p2_func_i,
    input logic  p2_dec_i,
    input logic  p2_recap_i,
    input logic  p2_create_i,
    input logic  p2_admin_i,

    // Settings
    input park_cap_cfg_t park_cap_cfg_i,
    input logic          park_cap_cfg_valid_i,
    input tag_cfg_t      tag_cfg_i,
    input logic          tag_cfg_valid_i,

    output logic      [NUM_FUNC-1:0] recap_req_o,
    output cq_room_t  [  NUM_VQ-1:0] cq_room_o,
    output logic      [NUM_PORT-1:0] room_open_o,
    output slot_t     [NUM_PORT-1:0] room_open_cq_o,
    output park_cnt_t                p2_charge_o,
    output logic                     busy_o
);

  localparam int unsigned FIDX_W = $clog2(NUM_FUNC);
  localparam int unsigned SIDX_W = $clog2(NUM_VQ);

  // I/O grants stop this many tags below the tag limit
  localparam int unsigned GRANT_GAP = 10;

  localparam park_cnt_t CAP_RESET = park_cnt_t'(NUM_TAGS / 4);
  localparam park_cnt_t HALF_RESET = park_cnt_t'((NUM_TAGS - GRANT_GAP) / 2);
  localparam cq_room_t ROOM_FULL = cq_room_t'(MAX_BURST_SQE);
  localparam park_cnt_t ADMIN_CAP = park_cnt_t'(ADMIN_CQ_CAP);

  // The small build leaves the top slot and function bits unused
  logic unused_bits;

  assign unused_bits = ^{rel_cq_i, rel_func_i, p2_cq_i, p2_func_i, charge_i.cq, charge_i.func,
                         park_cap_cfg_i.func, tag_cfg_i.func};

  // ==========================================================================
  // Caps in force
  // ==========================================================================

  // Flops, because every charge port reads the cap of its own function
  park_cnt_t cap_q [NUM_FUNC];
  park_cnt_t half_q[NUM_FUNC];
  park_cnt_t eff_q [NUM_FUNC];

  function automatic park_cnt_t half_room(park_cnt_t limit);
    if (limit < park_cnt_t'(GRANT_GAP + 2)) begin
      return park_cnt_t'(1);
    end
    return (limit - park_cnt_t'(GRANT_GAP)) >> 1;
  endfunction

  // The reset cap follows the tag limit, any other cap is taken as it is
  function automatic park_cnt_t in_force(park_cnt_t cap, park_cnt_t half);
    if (cap != CAP_RESET) begin
      return cap;
    end
    return (cap < half) ? cap : half;
  endfunction

  logic      [FIDX_W-1:0] cap_func;
  logic      [FIDX_W-1:0] lim_func;
  park_cnt_t              cap_new;
  park_cnt_t              half_new;
  park_cnt_t              cap_for_lim;
  park_cnt_t              half_for_cap;

  assign cap_func = park_cap_cfg_i.func[FIDX_W-1:0];
  assign lim_func = tag_cfg_i.func[FIDX_W-1:0];
  assign cap_new = park_cap_cfg_i.cap;
  assign half_new = half_room(park_cnt_t'(tag_cfg_i.limit));
  assign half_for_cap = (tag_cfg_valid_i && (lim_func == cap_func)) ? half_new : half_q[cap_func];
  assign cap_for_lim = (park_cap_cfg_valid_i && (lim_func == cap_func)) ? cap_new : cap_q[lim_func];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        cap_q[f]  <= CAP_RESET;
        half_q[f] <= HALF_RESET;
        eff_q[f]  <= in_force(CAP_RESET, HALF_RESET);
      end
    end else begin
      if (park_cap_cfg_valid_i) begin
        cap_q[cap_func] <= cap_new;
        eff_q[cap_func] <= in_force(cap_new, half_for_cap);
      end
      if (tag_cfg_valid_i) begin
        half_q[lim_func] <= half_new;
        eff_q[lim_func]  <= in_force(cap_for_lim, half_new);
      end
    end
  end

  always_comb begin
    recap_req_o = '0;
    if (park_cap_cfg_valid_i) begin
      recap_req_o[cap_func] = 1'b1;
    end
    if (tag_cfg_valid_i) begin
      recap_req_o[lim_func] = 1'b1;
    end
  end

  // ==========================================================================
  // Charges and rooms
  // ==========================================================================
  // Three ports change the charge of up to three CQs in a cycle. Each port
  // sums the changes of every port on its own CQ, so ports that meet on one
  // CQ write the same value.

  localparam int unsigned PORT_INC = 0;
  localparam int unsigned PORT_REL = 1;
  localparam int unsigned PORT_P2 = 2;

  // Flops, because three ports change up to three CQs in one cycle, and the
  // arbiter reads the room of any CQ in any cycle
  park_cnt_t                            charge_q     [NUM_VQ];
  cq_room_t  [  NUM_VQ-1:0]             room_q;
  logic      [  NUM_VQ-1:0]             admin_q;

  logic      [NUM_PORT-1:0]             port_we;
  logic      [NUM_PORT-1:0][SIDX_W-1:0] port_cq;
  logic      [NUM_PORT-1:0][FIDX_W-1:0] port_func;
  park_cnt_t [NUM_PORT-1:0]             port_charge;
  cq_room_t  [NUM_PORT-1:0]             port_room;
  logic      [NUM_PORT-1:0]             port_release;
  logic      [NUM_PORT-1:0]             port_floor;
  logic      [NUM_PORT-1:0]             port_admin;
  park_cnt_t [NUM_PORT-1:0]             port_cap;
  logic                                 inc_valid;

  function automatic cq_room_t room_of(park_cnt_t charge, park_cnt_t cap);
    park_cnt_t left;
    if (cap == '0) begin
      return ROOM_FULL;
    end
    if (charge >= cap) begin
      return '0;
    end
    left = cap - charge;
    return (left > park_cnt_t'(MAX_BURST_SQE)) ? ROOM_FULL : cq_room_t'(left);
  endfunction

  // Only a grant must reach the arbiter's next pop, so the decrements are
  // registered once to keep the P2 decision off the charge adders
  logic              rel_valid_q;
  logic [SIDX_W-1:0] rel_cq_q;
  logic [FIDX_W-1:0] rel_func_q;
  logic [       3:0] rel_count_q;
  logic              p2_dec_q;
  logic              p2_recap_q;
  logic              p2_create_q;
  logic              p2_admin_q;
  logic [SIDX_W-1:0] p2_cq_q;
  logic [FIDX_W-1:0] p2_func_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_q <= 1'b0;
      rel_cq_q    <= '0;
      rel_func_q  <= '0;
      rel_count_q <= '0;
      p2_dec_q    <= 1'b0;
      p2_recap_q  <= 1'b0;
      p2_create_q <= 1'b0;
      p2_admin_q  <= 1'b0;
      p2_cq_q     <= '0;
      p2_func_q   <= '0;
    end else begin
      rel_valid_q <= rel_valid_i && (rel_count_i != '0);
      rel_cq_q    <= rel_cq_i[SIDX_W-1:0];
      rel_func_q  <= rel_func_i[FIDX_W-1:0];
      rel_count_q <= rel_count_i;
      p2_dec_q    <= p2_dec_i;
      p2_recap_q  <= p2_recap_i;
      p2_create_q <= p2_create_i;
      p2_admin_q  <= p2_admin_i;
      p2_cq_q     <= p2_cq_i[SIDX_W-1:0];
      p2_func_q   <= p2_func_i[FIDX_W-1:0];
    end
  end

  assign inc_valid = charge_valid_i && (charge_i.count != '0);

  assign port_we[PORT_INC] = inc_valid;
  assign port_we[PORT_REL] = rel_valid_q;
  assign port_we[PORT_P2] = p2_dec_q || p2_recap_q || p2_create_q;

  assign port_cq[PORT_INC] = charge_i.cq[SIDX_W-1:0];
  assign port_cq[PORT_REL] = rel_cq_q;
  assign port_cq[PORT_P2] = p2_cq_q;

  assign port_func[PORT_INC] = charge_i.func[FIDX_W-1:0];
  assign port_func[PORT_REL] = rel_func_q;
  assign port_func[PORT_P2] = p2_func_q;

  always_comb begin
    for (int p = 0; p < NUM_PORT; p++) begin
      logic [PARK_CNT_W:0] add;
      logic [PARK_CNT_W:0] sub;
      add = {1'b0, charge_q[port_cq[p]]};
      sub = '0;
      if (inc_valid && (port_cq[PORT_INC] == port_cq[p])) begin
        add = add + (PARK_CNT_W + 1)'(charge_i.count);
      end
      if (rel_valid_q && (port_cq[PORT_REL] == port_cq[p])) begin
        sub = sub + (PARK_CNT_W + 1)'(rel_count_q);
      end
      if (p2_dec_q && (port_cq[PORT_P2] == port_cq[p])) begin
        sub = sub + 1'b1;
      end
      port_floor[p]  = (sub > add);
      port_charge[p] = port_floor[p] ? '0 : park_cnt_t'(add - sub);
      port_admin[p]  = admin_q[port_cq[p]];
      if (p2_create_q && (port_cq[PORT_P2] == port_cq[p])) begin
        port_charge[p] = '0;
        port_admin[p]  = p2_admin_q;
      end
      // A parking cap of 0 turns the admin cap off as well
      port_cap[p] = eff_q[port_func[p]];
      if (port_admin[p] && (port_cap[p] != '0)) begin
        port_cap[p] = ADMIN_CAP;
      end
      port_room[p]    = room_of(port_charge[p], port_cap[p]);
      port_release[p] = port_we[p] && (room_q[port_cq[p]] == '0) && (port_room[p] != '0);
    end
  end

  // The P2 port writes last, so a creation wins over a stale release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_VQ; c++) begin
        charge_q[c] <= '0;
      end
      room_q  <= '0;
      admin_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORT; p++) begin
        if (port_we[p]) begin
          charge_q[port_cq[p]] <= port_charge[p];
          room_q[port_cq[p]]   <= port_room[p];
        end
      end
      if (p2_create_q) begin
        admin_q[p2_cq_q] <= p2_admin_q;
      end
    end
  end

  assign cq_room_o   = room_q;
  assign p2_charge_o = charge_q[p2_cq_i[SIDX_W-1:0]];
  assign busy_o      = rel_valid_q || p2_dec_q || p2_recap_q || p2_create_q;

  // Each port reports a room of its CQ that opens. The events leave
  // registers, a cycle after the room, to keep the charge adders off the wake
  // bits. A creation resets the CQ and is no wake.
  logic  [NUM_PORT-1:0] room_open_q;
  slot_t [NUM_PORT-1:0] room_open_cq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_open_q    <= '0;
      room_open_cq_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORT; p++) begin
        room_open_q[p]    <= port_release[p] && !(p2_create_q && (port_cq[p] == p2_cq_q));
        room_open_cq_q[p] <= slot_t'(port_cq[p]);
      end
    end
  end

  assign room_open_o    = room_open_q;
  assign room_open_cq_o = room_open_cq_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_room_range, port_we[PORT_INC] |-> port_room[PORT_INC] <= ROOM_FULL)
  `HN_ASSERT(a_charge_floor, !(|(port_we & port_floor)))
  `HN_COVER(c_charge_meet, inc_valid && port_we[PORT_P2] && (port_cq[PORT_INC] == port_cq[PORT_P2]))
  `HN_COVER(c_charge_capped, inc_valid && (port_room[PORT_INC] == '0))
  `HN_COVER(c_charge_release, port_release[PORT_P2] && p2_dec_q)
  `HN_COVER(c_charge_admin_capped, inc_valid && port_admin[PORT_INC] && (port_room[PORT_INC] == '0))
  /* verilator lint_on SYNCASYNCNET */

endmodule
