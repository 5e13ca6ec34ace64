// ============================================================================
// hn_formal_cpl.sv : proof harness of the completion engine wait lists
// ============================================================================

module hn_formal_cpl
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC  = 2,
    parameter int unsigned NUM_VQ    = 4,
    parameter int unsigned NUM_VI    = 2,
    parameter int unsigned NUM_TAGS  = 4,
    parameter int unsigned MAX_QSIZE = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input cpl_req_t            cpl_i,
    input logic                cpl_valid_i,
    input qevt_t               qevt_i,
    input logic                qevt_valid_i,
    input cq_head_evt_t        cq_head_i,
    input logic                cq_head_valid_i,
    input logic [NUM_FUNC-1:0] func_fence_i,
    input qptr_t               chead_rd_i,

    input logic   aw_ready_i,
    input logic   w_ready_i,
    input axi_b_t b_i,
    input logic   b_valid_i,
    input logic   tag_free_ready_i,
    input logic   vec_ready_i,
    input logic   evt_ready_i,
    input logic   cq_wake_ready_i,

    input cq_charge_t    charge_i,
    input logic          charge_valid_i,
    input tag_rsv_t      rsv_rel_i,
    input cq_ref_t       rsv_rel_cq_i,
    input logic          rsv_rel_charged_i,
    input logic          rsv_rel_valid_i,
    input tag_cfg_t      tag_cfg_i,
    input logic          tag_cfg_valid_i,
    input park_cap_cfg_t park_cap_cfg_i,
    input logic          park_cap_cfg_valid_i,

    input tag_t token_i
);

  localparam int unsigned FIDX_W = $clog2(NUM_FUNC);
  localparam int unsigned SIDX_W = $clog2(NUM_VQ);

  logic                       cpl_ready_o;
  logic                       qevt_ready_o;
  logic                       cq_head_ready_o;
  slot_t                      chead_rd_slot_o;
  axi_a_t                     aw_o;
  logic                       aw_valid_o;
  axi_w_t                     w_o;
  logic                       w_valid_o;
  logic                       b_ready_o;
  tag_t                       tag_free_o;
  logic                       tag_free_valid_o;
  vec_evt_t                   vec_o;
  logic                       vec_valid_o;
  logic                       coal_cfg_ready_o;
  logic                       coal_vec_cfg_ready_o;
  logic                       charge_ready_o;
  logic                       park_cap_cfg_ready_o;
  cq_ref_t       [NUM_VQ-1:0] sq_cq_o;
  cq_room_t      [NUM_VQ-1:0] cq_room_o;
  slot_t                      cq_wake_o;
  logic                       cq_wake_valid_o;
  logic                       fatal_valid_o;
  func_t                      fatal_func_o;
  fw_evt_t                    evt_o;
  logic                       evt_valid_o;
  logic                       idle_o;

  hn_cpl_engine #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_VQ  (NUM_VQ),
      .NUM_VI  (NUM_VI),
      .NUM_TAGS(NUM_TAGS)
  ) u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cpl_i               (cpl_i),
      .cpl_valid_i         (cpl_valid_i),
      .cpl_ready_o         (cpl_ready_o),
      .qevt_i              (qevt_i),
      .qevt_valid_i        (qevt_valid_i),
      .qevt_ready_o        (qevt_ready_o),
      .cq_head_i           (cq_head_i),
      .cq_head_valid_i     (cq_head_valid_i),
      .cq_head_ready_o     (cq_head_ready_o),
      .func_fence_i        (func_fence_i),
      .chead_rd_slot_o     (chead_rd_slot_o),
      .chead_rd_i          (chead_rd_i),
      .aw_o                (aw_o),
      .aw_valid_o          (aw_valid_o),
      .aw_ready_i          (aw_ready_i),
      .w_o                 (w_o),
      .w_valid_o           (w_valid_o),
      .w_ready_i           (w_ready_i),
      .b_i                 (b_i),
      .b_valid_i           (b_valid_i),
      .b_ready_o           (b_ready_o),
      .tag_free_o          (tag_free_o),
      .tag_free_valid_o    (tag_free_valid_o),
      .tag_free_ready_i    (tag_free_ready_i),
      .vec_o               (vec_o),
      .vec_valid_o         (vec_valid_o),
      .vec_ready_i         (vec_ready_i),
      .coal_cfg_i          ('0),
      .coal_cfg_valid_i    (1'b0),
      .coal_cfg_ready_o    (coal_cfg_ready_o),
      .coal_vec_cfg_i      ('0),
      .coal_vec_cfg_valid_i(1'b0),
      .coal_vec_cfg_ready_o(coal_vec_cfg_ready_o),
      .charge_i            (charge_i),
      .charge_valid_i      (charge_valid_i),
      .charge_ready_o      (charge_ready_o),
      .rsv_rel_i           (rsv_rel_i),
      .rsv_rel_cq_i        (rsv_rel_cq_i),
      .rsv_rel_charged_i   (rsv_rel_charged_i),
      .rsv_rel_valid_i     (rsv_rel_valid_i),
      .tag_cfg_i           (tag_cfg_i),
      .tag_cfg_valid_i     (tag_cfg_valid_i),
      .park_cap_cfg_i      (park_cap_cfg_i),
      .park_cap_cfg_valid_i(park_cap_cfg_valid_i),
      .park_cap_cfg_ready_o(park_cap_cfg_ready_o),
      .sq_cq_o             (sq_cq_o),
      .cq_room_o           (cq_room_o),
      .cq_wake_o           (cq_wake_o),
      .cq_wake_valid_o     (cq_wake_valid_o),
      .cq_wake_ready_i     (cq_wake_ready_i),
      .fatal_valid_o       (fatal_valid_o),
      .fatal_func_o        (fatal_func_o),
      .evt_o               (evt_o),
      .evt_valid_o         (evt_valid_o),
      .evt_ready_i         (evt_ready_i),
      .idle_o              (idle_o)
  );

`ifdef FORMAL
  // ==========================================================================
  // Queue state of the host and the queue context
  // ==========================================================================
  // An SQ slot is free, live, or gone from its deletion until it is created
  // again. Only a gone SQ has late completions, because the host waits for
  // the deletion to finish, and the deletion for every command of the SQ,
  // before it creates the slot again.

  localparam logic [1:0] SQ_FREE = 2'd0;
  localparam logic [1:0] SQ_LIVE = 2'd1;
  localparam logic [1:0] SQ_GONE = 2'd2;

  logic        first_q = 1'b1;
  tag_t        token;
  logic  [1:0] sq_state_q [NUM_VQ];
  slot_t       sq_cq_q    [NUM_VQ];
  func_t       sq_func_q  [NUM_VQ];
  logic        cq_live_q  [NUM_VQ];
  func_t       cq_func_q  [NUM_VQ];

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    token   <= token_i;
  end

  logic [  SIDX_W-1:0] ev_slot;
  logic [  SIDX_W-1:0] ev_cq;
  logic [  SIDX_W-1:0] cpl_sq;
  logic                cq_has_live_sq;
  logic                func_lists_empty [NUM_FUNC];
  logic                fence_fall_ok;
  logic [NUM_FUNC-1:0] fence_q;
  logic [NUM_TAGS-1:0] parked_q;

  always_ff @(posedge clk_i) begin
    fence_q <= func_fence_i;
  end

  assign ev_slot = qevt_i.slot[SIDX_W-1:0];
  assign ev_cq   = qevt_i.cq_slot[SIDX_W-1:0];
  assign cpl_sq  = cpl_i.sq_slot[SIDX_W-1:0];

  always_comb begin
    cq_has_live_sq = 1'b0;
    for (int s = 0; s < NUM_VQ; s++) begin
      if ((sq_state_q[s] == SQ_LIVE) && (sq_cq_q[s] == qevt_i.slot)) begin
        cq_has_live_sq = 1'b1;
      end
    end
  end

  // A function is cleared, and its fence falls, only once its tags are back
  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      func_lists_empty[f] = 1'b1;
      for (int c = 0; c < NUM_VQ; c++) begin
        if ((32'(u_dut.u_cq.cq_func_q[c]) == f) && u_dut.u_cq.wl_valid_q[c]) begin
          func_lists_empty[f] = 1'b0;
        end
      end
    end
    fence_fall_ok = 1'b1;
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (fence_q[f] && !func_fence_i[f] && !func_lists_empty[f]) begin
        fence_fall_ok = 1'b0;
      end
    end
  end

  always_comb begin
    assume (!first_q || !rst_ni);
    assume (first_q || (token_i == token));
    assume (32'(token) < NUM_TAGS);
    assume (first_q || fence_fall_ok);

    // Context events
    assume (!qevt_valid_i || (qevt_ready_o && u_dut.init_done));
    if (qevt_valid_i) begin
      assume (32'(qevt_i.slot) < NUM_VQ);
      assume (32'(qevt_i.func) < NUM_FUNC);
      unique case (qevt_i.op)
        // A CQ keeps parked CQEs past its deletion only while its function
        // is fenced, and the fence falls once they are freed
        QEVT_CREATE_CQ: begin
          assume (!cq_live_q[ev_slot] && !func_fence_i[qevt_i.func[FIDX_W-1:0]]);
          assume (!u_dut.u_cq.wl_valid_q[ev_slot]);
          assume ((qevt_i.qsize != '0) && (32'(qevt_i.qsize) <= MAX_QSIZE));
        end
        QEVT_DELETE_CQ: assume (cq_live_q[ev_slot] && !cq_has_live_sq);
        QEVT_CREATE_SQ: begin
          assume (sq_state_q[ev_slot] != SQ_LIVE);
          assume (32'(qevt_i.cq_slot) < NUM_VQ);
          assume (cq_live_q[ev_cq] && (cq_func_q[ev_cq] == qevt_i.func));
          assume (!func_fence_i[qevt_i.func[FIDX_W-1:0]]);
        end
        QEVT_DELETE_SQ: assume (sq_state_q[ev_slot] == SQ_LIVE);
        QEVT_CLEAR_FUNC: assume (func_lists_empty[qevt_i.func[FIDX_W-1:0]]
                                 && !func_in_pipe(qevt_i.func));
        default: assume (1'b0);
      endcase
    end

    // Completions of a live SQ, or late ones of a deleted SQ
    if (cpl_valid_i) begin
      assume (32'(cpl_i.sq_slot) < NUM_VQ);
      assume (sq_state_q[cpl_sq] != SQ_FREE);
      assume (cpl_i.func == sq_func_q[cpl_sq]);
      assume (32'(cpl_i.tag) < NUM_TAGS);
      assume (!tag_busy(cpl_i.tag));
    end

    // Head doorbells inside the largest CQ
    if (cq_head_valid_i) begin
      assume (32'(cq_head_i.slot) < NUM_VQ);
      assume (32'(cq_head_i.head) <= MAX_QSIZE);
    end

    // Write responses name an outstanding entry
    if (b_valid_i) begin
      assume (u_dut.u_write.out_valid_q[b_i.id[4:0]] && (b_i.id[M_ID_W-1:5] == MID_CPL));
    end

    // Charges are read only for the rooms, which no property here names
    assume (!charge_valid_i && !rsv_rel_valid_i);

    if (tag_cfg_valid_i || park_cap_cfg_valid_i) begin
      assume (u_dut.init_done);
    end
  end

  // The tracker completes a tag once, so no tag is parked or in the
  // pipeline as a completion when it comes again
  function automatic logic tag_busy(input tag_t tag);
    logic busy;
    busy = parked_q[tag[$clog2(NUM_TAGS)-1:0]];
    if (u_dut.p1_valid_q && (u_dut.p1_q.op == CPL_OP_CPL) && (u_dut.p1_q.cpl.tag == tag)) begin
      busy = 1'b1;
    end
    if (u_dut.p2_valid_q && (u_dut.p2_q.op == CPL_OP_CPL) && (u_dut.p2_q.cpl.tag == tag)) begin
      busy = 1'b1;
    end
    return busy;
  endfunction

  // A completion of the function still in the pipeline holds its tag
  function automatic logic func_in_pipe(input func_t func);
    return (u_dut.p1_valid_q && (u_dut.p1_q.op == CPL_OP_CPL) && (u_dut.p1_q.cpl.func == func))
        || (u_dut.p2_valid_q && (u_dut.p2_q.op == CPL_OP_CPL) && (u_dut.p2_q.cpl.func == func));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_VQ; s++) begin
        sq_state_q[s] <= SQ_FREE;
        sq_cq_q[s]    <= '0;
        sq_func_q[s]  <= '0;
        cq_live_q[s]  <= 1'b0;
        cq_func_q[s]  <= '0;
      end
    end else if (qevt_valid_i) begin
      unique case (qevt_i.op)
        QEVT_CREATE_CQ: begin
          cq_live_q[ev_slot] <= 1'b1;
          cq_func_q[ev_slot] <= qevt_i.func;
        end
        QEVT_DELETE_CQ: cq_live_q[ev_slot] <= 1'b0;
        QEVT_CREATE_SQ: begin
          sq_state_q[ev_slot] <= SQ_LIVE;
          sq_cq_q[ev_slot]    <= qevt_i.cq_slot;
          sq_func_q[ev_slot]  <= qevt_i.func;
        end
        QEVT_DELETE_SQ: sq_state_q[ev_slot] <= SQ_GONE;
        QEVT_CLEAR_FUNC: begin
          for (int s = 0; s < NUM_VQ; s++) begin
            if (sq_func_q[s] == qevt_i.func) begin
              sq_state_q[s] <= SQ_FREE;
            end
            if (cq_func_q[s] == qevt_i.func) begin
              cq_live_q[s] <= 1'b0;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Token CQE
  // ==========================================================================
  // The CQE of the token tag is followed from its park to the pop that
  // takes it off its wait list. It is stale once its SQ slot is deleted.

  logic  token_parked_q;
  logic  token_stale_q;
  slot_t token_sq_q;
  slot_t token_cq_q;
  logic  delete_sq_q;
  slot_t delete_slot_q;
  logic  park_token;
  logic  pop_token;

  assign park_token = u_dut.u_cq.do_park && (u_dut.p2_q.cpl.tag == token);
  assign pop_token  = u_dut.u_cq.do_pop && !u_dut.u_cq.do_append
                   && (u_dut.u_cq.s_wl_head == token);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q <= '0;
    end else begin
      if (u_dut.u_cq.do_park) begin
        parked_q[u_dut.p2_q.cpl.tag[$clog2(NUM_TAGS)-1:0]] <= 1'b1;
      end
      if (u_dut.u_cq.do_pop && !u_dut.u_cq.do_append) begin
        parked_q[u_dut.u_cq.s_wl_head[$clog2(NUM_TAGS)-1:0]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_parked_q <= 1'b0;
      token_stale_q  <= 1'b0;
      token_sq_q     <= '0;
      token_cq_q     <= '0;
      delete_slot_q  <= '0;
    end else begin
      if (park_token) begin
        token_parked_q <= 1'b1;
        token_stale_q  <= 1'b0;
        token_sq_q     <= u_dut.p2_q.cpl.sq_slot;
        token_cq_q     <= u_dut.p2_q.cq;
      end
      if (pop_token) begin
        token_parked_q <= 1'b0;
      end
      if (u_dut.u_cq.do_delete_sq) begin
        delete_slot_q <= u_dut.p2_q.qevt.slot;
        if (u_dut.p2_q.qevt.slot == token_sq_q) begin
          token_stale_q <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [SIDX_W-1:0] tcq;
  logic              token_postable;
  logic              token_rotating;

  assign tcq            = token_cq_q[SIDX_W-1:0];
  assign token_postable = u_dut.u_cq.cq_valid_q[tcq]
                        && !func_fence_i[u_dut.u_cq.cq_func_q[tcq][FIDX_W-1:0]];
  assign token_rotating = u_dut.rot_busy && (delete_slot_q == token_sq_q);

  // Once the deletion of its SQ slot has ended, no CQE of the slot parked
  // before it stays on the wait list of a valid, unfenced CQ
  p_no_stale_parked :
  assert property (@(posedge clk_i) !rst_ni || !token_parked_q || !token_stale_q
                   || token_rotating || !token_postable);

  // No CQE parked before a deletion of its SQ slot is ever written
  p_no_stale_post :
  assert property (@(posedge clk_i) !rst_ni
                   || !(u_dut.u_cq.do_post && u_dut.u_cq.post_parked
                        && (u_dut.u_cq.s_wl_head == token) && token_stale_q));

  // A rotation frees the token, and a release writes a parked CQE
  c_rotate_free :
  cover property (@(posedge clk_i) rst_ni && pop_token && token_stale_q
                  && (u_dut.p2_q.op == CPL_OP_ROTATE));
  c_release :
  cover property (@(posedge clk_i) rst_ni && u_dut.u_cq.do_post && u_dut.u_cq.post_parked);
`endif

endmodule
