// ============================================================================
// hn_resource_mgr.sv : VQ and VI pools, maps and rule checks
// ============================================================================

`include "hn_assert.svh"

module hn_resource_mgr
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64,
    parameter int unsigned VQ_FLEX  = 512,
    parameter int unsigned VI_FLEX  = 512
) (
    input logic clk_i,
    input logic rst_ni,

    // Firmware commands
    input  rsc_cmd_t rsc_cmd_i,
    input  logic     rsc_cmd_valid_i,
    output logic     rsc_cmd_ready_o,
    output rsc_rsp_t rsc_rsp_o,
    output logic     rsc_rsp_valid_o,

    // Online and offline
    output online_req_t                online_req_o,
    output logic                       online_valid_o,
    input  logic                       online_ready_i,
    input  logic                       online_done_i,
    input  logic        [NUM_FUNC-1:0] func_online_i,
    input  logic                       pf_alloc_apply_i,

    // VQ map lookup, response one cycle after acceptance
    input  map_req_t vq_req_i,
    input  logic     vq_req_valid_i,
    output logic     vq_req_ready_o,
    output map_rsp_t vq_rsp_o,

    // VI map lookup for queue creation
    input  map_req_t vi_req_i,
    input  logic     vi_req_valid_i,
    output logic     vi_req_ready_o,
    output map_rsp_t vi_rsp_o,

    // VI map lookup for MSI-X BAR accesses
    input  map_req_t msix_vi_req_i,
    input  logic     msix_vi_req_valid_i,
    output logic     msix_vi_req_ready_o,
    output map_rsp_t msix_vi_rsp_o,

    // New VI slot, entry to be masked and cleared
    output slot_t vi_init_slot_o,
    output logic  vi_init_valid_o,
    input  logic  vi_init_ready_i
);

  // ==========================================================================
  // Types
  // ==========================================================================

  localparam int unsigned NUM_TYPES = 2;
  localparam int unsigned FIDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned DATA_FIELD_LSB = 0;
  localparam int unsigned DATA_PENDING_LSB = 16;
  localparam int unsigned DATA_PEND_BIT = 31;
  localparam int unsigned ONLINE_MIN_VQ = 2;
  localparam int unsigned ONLINE_MIN_VI = 1;

  typedef enum logic [3:0] {
    CMD_INIT        = 4'd0,
    CMD_IDLE        = 4'd1,
    CMD_CHECK       = 4'd2,
    CMD_MOVE        = 4'd3,
    CMD_ONLINE_REQ  = 4'd4,
    CMD_ONLINE_WAIT = 4'd5,
    CMD_APPLY       = 4'd6,
    CMD_QUERY       = 4'd7,
    CMD_QUERY_RSP   = 4'd8,
    CMD_LIMIT       = 4'd9
  } cmd_state_e;

  // Map query, op code 7 of the firmware register map
  localparam rsc_op_e RSC_OP_QUERY_MAP = rsc_op_e'(3'd7);
  localparam int unsigned DATA_HIT_BIT = 31;

  // ==========================================================================
  // Signals
  // ==========================================================================

  cmd_state_e                               state_q;
  cmd_state_e                               state_d;
  rsc_cmd_t                                 cmd_q;
  rsc_rsp_t                                 rsp_q;
  rsc_rsp_t                                 rsp_d;
  logic                                     rsp_valid_q;
  logic                                     rsp_valid_d;
  logic                                     online_set_q;
  logic                                     online_set_d;

  // Pending primary allocation and first enable
  logic       [NUM_TYPES-1:0]               pend_valid_q;
  logic       [NUM_TYPES-1:0]               pend_valid_d;
  slot_t      [NUM_TYPES-1:0]               pend_count_q;
  slot_t      [NUM_TYPES-1:0]               pend_count_d;
  slot_t      [NUM_TYPES-1:0]               reserve_q;
  slot_t      [NUM_TYPES-1:0]               reserve_d;
  logic                                     apply_req_q;
  logic                                     apply_req_d;
  logic                                     pf_enabled_q;
  rsc_type_e                                apply_type_q;
  rsc_type_e                                apply_type_d;

  // Pool control
  logic       [NUM_TYPES-1:0]               move_start;
  func_t                                    move_func;
  slot_t                                    move_count;
  logic       [NUM_TYPES-1:0]               move_done;
  slot_t      [NUM_TYPES-1:0][NUM_FUNC-1:0] count;
  slot_t      [NUM_TYPES-1:0]               free_count;
  logic       [NUM_TYPES-1:0]               init_done;
  logic       [NUM_TYPES-1:0]               query;
  logic       [NUM_TYPES-1:0]               query_ready;
  map_req_t                                 query_req;
  map_rsp_t   [NUM_TYPES-1:0]               query_rsp;

  // Check stage
  logic                                     func_in_range;
  logic                                     func_secondary;
  logic       [   FIDX_W-1:0]               func_sel;
  slot_t                                    cnt_sel;
  slot_t                                    cnt_vq;
  slot_t                                    cnt_vi;
  slot_t                                    pf_flex_sel;
  slot_t                                    free_sel;
  slot_t                                    reserve_sel;
  logic       [     SLOT_W:0]               sec_limit;
  logic       [     SLOT_W:0]               pf_limit;
  logic       [     SLOT_W:0]               sec_limit_q;
  logic       [     SLOT_W:0]               pf_limit_q;
  logic       [     SLOT_W:0]               vf_max_sel;

  // Lookup ports of the VI pool
  map_req_t   [          1:0]               vi_port_req;
  logic       [          1:0]               vi_port_valid;
  logic       [          1:0]               vi_port_ready;
  map_rsp_t   [          1:0]               vi_port_rsp;

  // The VQ pool announces no new slots
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                                    vq_new_slot;
  logic                                     vq_new_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Pools
  // ==========================================================================

  assign move_func  = (state_q == CMD_APPLY) ? '0 : cmd_q.func;

  assign query_req.func   = cmd_q.func;
  assign query_req.qid    = qid_t'(cmd_q.count);
  assign query[RSC_VQ]    = (state_q == CMD_QUERY) && (cmd_q.rtype == RSC_VQ);
  assign query[RSC_VI]    = (state_q == CMD_QUERY) && (cmd_q.rtype == RSC_VI);

  hn_resource_mgr_pool #(
      .NUM_FUNC  (NUM_FUNC),
      .PRIV      (PF_PRIV_VQ),
      .FLEX      (VQ_FLEX),
      .VF_ROWS   (VF_MAX_VQ),
      .NUM_PORTS (1),
      .SLOT_INIT (1'b0),
      .PRIO_PORTS(1'b0)
  ) u_vq_pool (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (vq_req_i),
      .req_valid_i     (vq_req_valid_i),
      .req_ready_o     (vq_req_ready_o),
      .rsp_o           (vq_rsp_o),
      .query_i         (query[RSC_VQ]),
      .query_ready_o   (query_ready[RSC_VQ]),
      .query_req_i     (query_req),
      .query_rsp_o     (query_rsp[RSC_VQ]),
      .move_start_i    (move_start[RSC_VQ]),
      .move_func_i     (move_func),
      .move_count_i    (move_count),
      .move_done_o     (move_done[RSC_VQ]),
      .count_o         (count[RSC_VQ]),
      .free_o          (free_count[RSC_VQ]),
      .new_slot_o      (vq_new_slot),
      .new_slot_valid_o(vq_new_valid),
      .new_slot_ready_i(1'b1),
      .init_done_o     (init_done[RSC_VQ])
  );

  assign vi_port_req[0]      = vi_req_i;
  assign vi_port_req[1]      = msix_vi_req_i;
  assign vi_port_valid[0]    = vi_req_valid_i;
  assign vi_port_valid[1]    = msix_vi_req_valid_i;
  assign vi_req_ready_o      = vi_port_ready[0];
  assign msix_vi_req_ready_o = vi_port_ready[1];
  assign vi_rsp_o            = vi_port_rsp[0];
  assign msix_vi_rsp_o       = vi_port_rsp[1];

  hn_resource_mgr_pool #(
      .NUM_FUNC  (NUM_FUNC),
      .PRIV      (PF_PRIV_VI),
      .FLEX      (VI_FLEX),
      .VF_ROWS   (VF_MAX_VI),
      .NUM_PORTS (2),
      .SLOT_INIT (1'b1),
      .PRIO_PORTS(2'b10)
  ) u_vi_pool (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (vi_port_req),
      .req_valid_i     (vi_port_valid),
      .req_ready_o     (vi_port_ready),
      .rsp_o           (vi_port_rsp),
      .query_i         (query[RSC_VI]),
      .query_ready_o   (query_ready[RSC_VI]),
      .query_req_i     (query_req),
      .query_rsp_o     (query_rsp[RSC_VI]),
      .move_start_i    (move_start[RSC_VI]),
      .move_func_i     (move_func),
      .move_count_i    (move_count),
      .move_done_o     (move_done[RSC_VI]),
      .count_o         (count[RSC_VI]),
      .free_o          (free_count[RSC_VI]),
      .new_slot_o      (vi_init_slot_o),
      .new_slot_valid_o(vi_init_valid_o),
      .new_slot_ready_i(vi_init_ready_i),
      .init_done_o     (init_done[RSC_VI])
  );


  // ==========================================================================
  // Primary reservation
  // ==========================================================================
  // Growth of a pending primary allocation is held back from the secondaries.
  // It is registered so the check stage sees one subtraction fewer.

  always_comb begin
    for (int t = 0; t < NUM_TYPES; t++) begin
      slot_t pf_flex;
      pf_flex = count[t][0] - slot_t'((t == int'(RSC_VQ)) ? PF_PRIV_VQ : PF_PRIV_VI);
      reserve_d[t] = (pend_valid_q[t] && (pend_count_q[t] > pf_flex))
                   ? slot_t'(pend_count_q[t] - pf_flex) : '0;
    end
  end

  // First enable of the primary. Only an admin queue creation, or an I/O CQ
  // creation that needs an enabled primary, looks up a primary vector on the
  // queue-context port, so its first such lookup marks the first enable.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_enabled_q <= 1'b0;
    end else if (vi_req_valid_i && vi_req_ready_o && (vi_req_i.func == '0)) begin
      pf_enabled_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Check stage operands
  // ==========================================================================

  assign func_in_range = (32'(cmd_q.func) < NUM_FUNC);
  assign func_secondary = func_in_range && (cmd_q.func != '0);
  assign func_sel = func_in_range ? FIDX_W'(cmd_q.func) : '0;
  assign cnt_sel = count[cmd_q.rtype][func_sel];
  assign cnt_vq = count[RSC_VQ][func_sel];
  assign cnt_vi = count[RSC_VI][func_sel];
  assign free_sel = free_count[cmd_q.rtype];
  assign reserve_sel = reserve_q[cmd_q.rtype];
  assign pf_flex_sel    = count[cmd_q.rtype][0]
                        - slot_t'((cmd_q.rtype == RSC_VQ) ? PF_PRIV_VQ : PF_PRIV_VI);
  assign vf_max_sel = (SLOT_W + 1)'((cmd_q.rtype == RSC_VQ) ? VF_MAX_VQ : VF_MAX_VI);

  // A secondary may take what is free and not reserved, plus what it holds.
  // A new primary allocation replaces the old reservation.
  assign sec_limit = {1'b0, free_sel} - {1'b0, reserve_sel} + {1'b0, cnt_sel};
  assign pf_limit = {1'b0, free_sel} + {1'b0, pf_flex_sel};

  // ==========================================================================
  // Command sequencer
  // ==========================================================================

  always_comb begin
    state_d      = state_q;
    rsp_d        = rsp_q;
    rsp_valid_d  = 1'b0;
    online_set_d = online_set_q;
    pend_valid_d = pend_valid_q;
    pend_count_d = pend_count_q;
    apply_req_d  = apply_req_q || pf_alloc_apply_i;
    apply_type_d = apply_type_q;
    move_start   = '0;
    move_count   = cmd_q.count;

    unique case (state_q)
      CMD_INIT: begin
        if (&init_done) begin
          state_d = CMD_IDLE;
        end
      end

      // A pending primary allocation is applied ahead of new commands
      CMD_IDLE: begin
        if (apply_req_q) begin
          if (pend_valid_q[RSC_VQ]) begin
            apply_type_d         = RSC_VQ;
            move_start[RSC_VQ]   = 1'b1;
            move_count           = slot_t'(pend_count_q[RSC_VQ] + slot_t'(PF_PRIV_VQ));
            pend_valid_d[RSC_VQ] = 1'b0;
            state_d              = CMD_APPLY;
          end else if (pend_valid_q[RSC_VI]) begin
            apply_type_d         = RSC_VI;
            move_start[RSC_VI]   = 1'b1;
            move_count           = slot_t'(pend_count_q[RSC_VI] + slot_t'(PF_PRIV_VI));
            pend_valid_d[RSC_VI] = 1'b0;
            state_d              = CMD_APPLY;
          end else begin
            apply_req_d = pf_alloc_apply_i;
          end
        end else if (rsc_cmd_valid_i) begin
          state_d = CMD_LIMIT;
        end
      end

      CMD_APPLY: begin
        if (move_done[apply_type_q]) begin
          state_d = CMD_IDLE;
        end
      end

      // Limits are registered first, so the checks see no adder chain
      CMD_LIMIT: begin
        state_d = CMD_CHECK;
      end

      CMD_CHECK: begin
        rsp_d.reason = RSC_OK;
        rsp_d.data   = '0;
        state_d      = CMD_IDLE;
        rsp_valid_d  = 1'b1;

        unique case (cmd_q.op)
          RSC_SET_COUNT: begin
            if (!func_secondary) begin
              rsp_d.reason = RSC_ERR_INVALID_CTRL;
            end else if (func_online_i[func_sel]) begin
              rsp_d.reason = RSC_ERR_NOT_OFFLINE;
            end else if (({1'b0, cmd_q.count} > vf_max_sel)
                         || ({1'b0, cmd_q.count} > sec_limit_q)) begin
              rsp_d.reason = RSC_ERR_TOO_MANY;
            end else begin
              move_start[cmd_q.rtype] = 1'b1;
              rsp_valid_d             = 1'b0;
              state_d                 = CMD_MOVE;
            end
          end

          RSC_ONLINE: begin
            if (!func_secondary) begin
              rsp_d.reason = RSC_ERR_INVALID_CTRL;
            end else if ((32'(cnt_vq) < ONLINE_MIN_VQ) || (32'(cnt_vi) < ONLINE_MIN_VI)) begin
              rsp_d.reason = RSC_ERR_TOO_FEW;
            end else if (!func_online_i[func_sel]) begin
              online_set_d = 1'b1;
              rsp_valid_d  = 1'b0;
              state_d      = CMD_ONLINE_REQ;
            end
          end

          RSC_OFFLINE: begin
            if (!func_secondary) begin
              rsp_d.reason = RSC_ERR_INVALID_CTRL;
            end else if (func_online_i[func_sel]) begin
              online_set_d = 1'b0;
              rsp_valid_d  = 1'b0;
              state_d      = CMD_ONLINE_REQ;
            end
          end

          RSC_QUERY_FUNC: begin
            if (!func_in_range) begin
              rsp_d.reason = RSC_ERR_INVALID_CTRL;
            end else if (cmd_q.func == '0) begin
              rsp_d.data[DATA_FIELD_LSB+:SLOT_W]   = pf_flex_sel;
              rsp_d.data[DATA_PENDING_LSB+:SLOT_W] = pend_count_q[cmd_q.rtype];
              rsp_d.data[DATA_PEND_BIT]            = pend_valid_q[cmd_q.rtype];
            end else begin
              rsp_d.data[DATA_FIELD_LSB+:SLOT_W] = cnt_sel;
            end
          end

          RSC_QUERY_POOL: begin
            rsp_d.data[DATA_FIELD_LSB+:SLOT_W] = free_sel - reserve_sel;
          end

          RSC_PRIMARY_SET: begin
            if (cmd_q.func != '0) begin
              rsp_d.reason = RSC_ERR_INVALID_CTRL;
            end else if ({1'b0, cmd_q.count} > pf_limit_q) begin
              rsp_d.reason = RSC_ERR_TOO_MANY;
            end else begin
              pend_valid_d[cmd_q.rtype] = 1'b1;
              pend_count_d[cmd_q.rtype] = cmd_q.count;
            end
          end

          RSC_PRIMARY_RESTORE: begin
            if (cmd_q.func != '0) begin
              rsp_d.reason = RSC_ERR_INVALID_CTRL;
            end else if ({1'b0, cmd_q.count} > pf_limit_q) begin
              rsp_d.reason = RSC_ERR_TOO_MANY;
            end else if (pf_enabled_q) begin
              rsp_d.reason = RSC_ERR_SEQUENCE;
            end else begin
              move_start[cmd_q.rtype] = 1'b1;
              move_count                = slot_t'(cmd_q.count + slot_t'(
                                            (cmd_q.rtype == RSC_VQ) ? PF_PRIV_VQ : PF_PRIV_VI));
              pend_valid_d[cmd_q.rtype] = 1'b0;
              rsp_valid_d = 1'b0;
              state_d = CMD_MOVE;
            end
          end

          RSC_OP_QUERY_MAP: begin
            if (!func_in_range) begin
              rsp_d.reason = RSC_ERR_INVALID_CTRL;
            end else begin
              rsp_valid_d = 1'b0;
              state_d     = CMD_QUERY;
            end
          end
        endcase
      end

      // The VI map is taken only while no MSI-X lookup asks
      CMD_QUERY: begin
        if (query_ready[cmd_q.rtype]) begin
          state_d = CMD_QUERY_RSP;
        end
      end

      CMD_QUERY_RSP: begin
        rsp_d.reason = RSC_OK;
        rsp_d.data = '0;
        rsp_d.data[DATA_HIT_BIT] = query_rsp[cmd_q.rtype].hit;
        rsp_d.data[DATA_FIELD_LSB+:SLOT_W] = query_rsp[cmd_q.rtype].hit
                                           ? query_rsp[cmd_q.rtype].slot : '0;
        rsp_valid_d = 1'b1;
        state_d = CMD_IDLE;
      end

      CMD_MOVE: begin
        if (move_done[cmd_q.rtype]) begin
          rsp_d.reason = RSC_OK;
          rsp_d.data   = '0;
          rsp_valid_d  = 1'b1;
          state_d      = CMD_IDLE;
        end
      end

      CMD_ONLINE_REQ: begin
        if (online_ready_i) begin
          state_d = CMD_ONLINE_WAIT;
        end
      end

      CMD_ONLINE_WAIT: begin
        if (online_done_i) begin
          rsp_d.reason = RSC_OK;
          rsp_d.data   = '0;
          rsp_valid_d  = 1'b1;
          state_d      = CMD_IDLE;
        end
      end

      default: begin
        state_d = CMD_INIT;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= CMD_INIT;
      cmd_q        <= '0;
      rsp_q        <= '0;
      rsp_valid_q  <= 1'b0;
      online_set_q <= 1'b0;
      pend_valid_q <= '0;
      pend_count_q <= '0;
      reserve_q    <= '0;
      sec_limit_q  <= '0;
      pf_limit_q   <= '0;
      apply_req_q  <= 1'b0;
      apply_type_q <= RSC_VQ;
    end else begin
      state_q      <= state_d;
      rsp_q        <= rsp_d;
      rsp_valid_q  <= rsp_valid_d;
      online_set_q <= online_set_d;
      pend_valid_q <= pend_valid_d;
      pend_count_q <= pend_count_d;
      reserve_q    <= reserve_d;
      sec_limit_q  <= sec_limit;
      pf_limit_q   <= pf_limit;
      apply_req_q  <= apply_req_d;
      apply_type_q <= apply_type_d;
      if (rsc_cmd_valid_i && rsc_cmd_ready_o) begin
        cmd_q <= rsc_cmd_i;
      end
    end
  end

  assign rsc_cmd_ready_o     = (state_q == CMD_IDLE) && !apply_req_q;
  assign rsc_rsp_o           = rsp_q;
  assign rsc_rsp_valid_o     = rsp_valid_q;
  assign online_valid_o      = (state_q == CMD_ONLINE_REQ);
  assign online_req_o.func   = cmd_q.func;
  assign online_req_o.online = online_set_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_online_hs, online_valid_o, online_ready_i, online_req_o)
  `HN_ASSERT_HANDSHAKE(a_vi_init_hs, vi_init_valid_o, vi_init_ready_i, vi_init_slot_o)
  `HN_ASSERT(a_no_cmd_in_init, !(&init_done) |-> !rsc_cmd_ready_o)
  `HN_ASSERT(a_no_lookup_in_init,
             !(&init_done) |-> !(vq_req_ready_o || vi_req_ready_o || msix_vi_req_ready_o))
  `HN_ASSERT(a_one_move, $onehot0(move_start))
  `HN_ASSERT(a_move_state, |move_done |-> ((state_q == CMD_MOVE) || (state_q == CMD_APPLY)))
  `HN_ASSERT(
      a_offline_move,
      move_start[RSC_VQ] || move_start[RSC_VI] |-> ((move_func == '0) || !func_online_i[FIDX_W'(move_func)]))
  `HN_ASSERT(a_reserve_fits, reserve_q[RSC_VQ] <= free_count[RSC_VQ])
  `HN_ASSERT(a_reserve_fits_vi, reserve_q[RSC_VI] <= free_count[RSC_VI])
  `HN_ASSERT_KNOWN(a_rsp_valid_known, rsc_rsp_valid_o)
  `HN_ASSERT_KNOWN(a_online_valid_known, online_valid_o)
  `HN_ASSERT_KNOWN(a_vi_init_valid_known, vi_init_valid_o)
  `HN_ASSERT(a_query_op, (state_q == CMD_QUERY) |-> (cmd_q.op == RSC_OP_QUERY_MAP))
  `HN_COVER(c_apply, (state_q == CMD_APPLY) && |move_done)
  `HN_COVER(c_query_waits, (state_q == CMD_QUERY) && !query_ready[cmd_q.rtype])

`ifndef SYNTHESIS
  // A map query waits for at most one MSI-X lookup and its round-robin turn
  int unsigned query_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_wait_q <= 0;
    end else if ((state_q == CMD_QUERY) && !query_ready[cmd_q.rtype]) begin
      query_wait_q <= query_wait_q + 1;
    end else begin
      query_wait_q <= 0;
    end
  end

  `HN_ASSERT(a_query_wait, (state_q == CMD_QUERY) && !query_ready[cmd_q.rtype] |-> (query_wait_q < 2))
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
