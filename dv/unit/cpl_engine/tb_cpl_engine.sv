// ============================================================================
// tb_cpl_engine.sv : completion engine unit testbench
// ============================================================================

`include "hn_assert.svh"

module tb_cpl_engine;
  import hn_pkg::*;

`ifdef HN_UNIT_LARGE
  localparam int unsigned NUM_FUNC = 64;
  localparam int unsigned NUM_VQ = 514;
  localparam int unsigned NUM_TAGS = 1024;
`else
  localparam int unsigned NUM_FUNC = 16;
  localparam int unsigned NUM_VQ = 130;
  localparam int unsigned NUM_TAGS = 256;
`endif
  localparam int unsigned NUM_VI = NUM_VQ;
  localparam int unsigned TIME_UNIT = 38400;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk;
  logic rst_n;

  cpl_req_t cpl;
  logic cpl_valid;
  logic cpl_ready;
  qevt_t qevt;
  logic qevt_want;
  logic qevt_valid;
  logic qevt_ready;
  cq_head_evt_t cq_head;
  logic cq_head_valid;
  logic cq_head_ready;
  logic [NUM_FUNC-1:0] fence;
  slot_t chead_slot;
  qptr_t chead;
  axi_a_t aw;
  logic aw_valid;
  logic aw_ready;
  axi_w_t w;
  logic w_valid;
  logic w_ready;
  axi_b_t b;
  logic b_valid;
  logic b_ready;
  tag_t tag_free;
  logic tag_free_valid;
  logic tag_free_ready;
  vec_evt_t vec;
  logic vec_valid;
  logic vec_ready;
  coal_cfg_t coal_cfg;
  logic coal_cfg_valid;
  logic coal_cfg_ready;
  coal_vec_cfg_t coal_vec_cfg;
  logic coal_vec_cfg_valid;
  logic coal_vec_cfg_ready;
  logic fatal_valid;
  func_t fatal_func;
  fw_evt_t evt;
  logic evt_valid;
  logic evt_ready;
  logic idle;
  park_cap_cfg_t park_cap_cfg;
  logic park_cap_cfg_valid;
  logic park_cap_cfg_ready;
  cq_charge_t charge;
  logic charge_valid;
  logic charge_ready;
  tag_rsv_t rsv_rel;
  cq_ref_t rsv_rel_cq;
  logic rsv_rel_charged;
  logic rsv_rel_valid;
  tag_cfg_t tag_cfg;
  logic tag_cfg_valid;
  cq_ref_t [NUM_VQ-1:0] sq_cq;
  cq_room_t [NUM_VQ-1:0] cq_room;
  logic [NUM_VQ-1:0] cq_capped;
  slot_t cq_wake;
  logic cq_wake_valid;
  logic cq_wake_ready;
  logic [NUM_VQ-1:0] cq_capped_last;
  logic [NUM_VQ-1:0] wake_due;
  int wake_due_since[NUM_VQ];
  int wake_count;

  // The top qualifies the broadcast with the combined ready
  assign qevt_valid = qevt_want && qevt_ready;

  hn_cpl_engine #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_VQ  (NUM_VQ),
      .NUM_VI  (NUM_VI),
      .NUM_TAGS(NUM_TAGS)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cpl_i               (cpl),
      .cpl_valid_i         (cpl_valid),
      .cpl_ready_o         (cpl_ready),
      .qevt_i              (qevt),
      .qevt_valid_i        (qevt_valid),
      .qevt_ready_o        (qevt_ready),
      .cq_head_i           (cq_head),
      .cq_head_valid_i     (cq_head_valid),
      .cq_head_ready_o     (cq_head_ready),
      .func_fence_i        (fence),
      .chead_rd_slot_o     (chead_slot),
      .chead_rd_i          (chead),
      .aw_o                (aw),
      .aw_valid_o          (aw_valid),
      .aw_ready_i          (aw_ready),
      .w_o                 (w),
      .w_valid_o           (w_valid),
      .w_ready_i           (w_ready),
      .b_i                 (b),
      .b_valid_i           (b_valid),
      .b_ready_o           (b_ready),
      .tag_free_o          (tag_free),
      .tag_free_valid_o    (tag_free_valid),
      .tag_free_ready_i    (tag_free_ready),
      .vec_o               (vec),
      .vec_valid_o         (vec_valid),
      .vec_ready_i         (vec_ready),
      .coal_cfg_i          (coal_cfg),
      .coal_cfg_valid_i    (coal_cfg_valid),
      .coal_cfg_ready_o    (coal_cfg_ready),
      .coal_vec_cfg_i      (coal_vec_cfg),
      .coal_vec_cfg_valid_i(coal_vec_cfg_valid),
      .coal_vec_cfg_ready_o(coal_vec_cfg_ready),
      .charge_i            (charge),
      .charge_valid_i      (charge_valid),
      .charge_ready_o      (charge_ready),
      .rsv_rel_i           (rsv_rel),
      .rsv_rel_cq_i        (rsv_rel_cq),
      .rsv_rel_charged_i   (rsv_rel_charged),
      .rsv_rel_valid_i     (rsv_rel_valid),
      .tag_cfg_i           (tag_cfg),
      .tag_cfg_valid_i     (tag_cfg_valid),
      .park_cap_cfg_i      (park_cap_cfg),
      .park_cap_cfg_valid_i(park_cap_cfg_valid),
      .park_cap_cfg_ready_o(park_cap_cfg_ready),
      .sq_cq_o             (sq_cq),
      .cq_room_o           (cq_room),
      .cq_wake_o           (cq_wake),
      .cq_wake_valid_o     (cq_wake_valid),
      .cq_wake_ready_i     (cq_wake_ready),
      .fatal_valid_o       (fatal_valid),
      .fatal_func_o        (fatal_func),
      .evt_o               (evt),
      .evt_valid_o         (evt_valid),
      .evt_ready_i         (evt_ready),
      .idle_o              (idle)
  );

  localparam int unsigned FAIL_LIMIT = 20;

  `include "hn_unit_util.svh"

  always_comb begin
    for (int q = 0; q < NUM_VQ; q++) cq_capped[q] = (cq_room[q] == '0);
  end

  // ==========================================================================
  // Interface assertions
  // ==========================================================================

  `HN_ASSERT_HANDSHAKE(aw_hs, aw_valid, aw_ready, aw, clk, rst_n)
  `HN_ASSERT_HANDSHAKE(w_hs, w_valid, w_ready, w, clk, rst_n)
  `HN_ASSERT_HANDSHAKE(tag_free_hs, tag_free_valid, tag_free_ready, tag_free, clk, rst_n)
  `HN_ASSERT_HANDSHAKE(vec_hs, vec_valid, vec_ready, vec, clk, rst_n)
  `HN_ASSERT_HANDSHAKE(evt_hs, evt_valid, evt_ready, evt, clk, rst_n)
  `HN_ASSERT_KNOWN(valids_known, {cpl_ready, qevt_ready, cq_head_ready, aw_valid, w_valid, b_ready,
                                  tag_free_valid, vec_valid, coal_cfg_ready, coal_vec_cfg_ready,
                                  fatal_valid, evt_valid}, clk, rst_n)

  // ==========================================================================
  // Model state
  // ==========================================================================

  typedef struct {
    tag_t tag;
    slot_t sq_slot;
    qid_t sqid;
    cid_t cid;
    status_t status;
    logic [31:0] dw0;
    qptr_t sqhd;
    bit may_drop;
    bit must_drop;
    bit dropped;
  } cqe_exp_t;

  typedef struct {
    bit valid;
    func_t func;
    qid_t qid;
    slot_t cq_slot;
  } sq_ctx_t;

  typedef struct {
    bit valid;
    func_t func;
    qid_t qid;
    longint base;
    int entries;
    int head;
    int tail;
    bit phase;
    slot_t vi_slot;
    bit ien;
    int written;
    int reaped;
  } cq_ctx_t;

  // Tag states
  localparam int T_FREE = 0;
  localparam int T_WAIT = 1;  // accepted, CQE not yet written
  localparam int T_WRITTEN = 2;  // AW and W seen, B pending
  localparam int T_ACKED = 3;  // B seen, tag_free due
  localparam int T_DROP = 4;  // dropped, tag_free due

  int max_cycles;
  int watchdog_limit;
  int last_progress;

  sq_ctx_t sqs[NUM_VQ];
  cq_ctx_t cqs[NUM_VQ];
  qptr_t chead_of[NUM_VQ];
  cqe_exp_t cq_exp[NUM_VQ][$];
  int tag_state[NUM_TAGS];
  slot_t tag_cq[NUM_TAGS];
  bit tag_error[NUM_TAGS];
  int vec_events[NUM_VI];
  int vec_pending[NUM_VI];
  int vec_count[NUM_VI];
  int vec_last_cycle[NUM_VI];
  int vec_first_pending[NUM_VI];
  int outstanding;
  int cqe_count;
  int drop_count;
  int fatal_count;
  int evt_cqe_err_count;
  bit strict_vec;

  // Charges: commands granted into each CQ and those that have left it, the
  // generation of each CQ slot, and the settings that make the cap in force
  int chg_in[NUM_VQ];
  int chg_out[NUM_VQ];
  int cq_gen_model[NUM_VQ];
  int cap_model[NUM_FUNC];
  int half_model[NUM_FUNC];

  // Entries known to be parked: the CQ was full for every entry up to this
  // count when the test stopped reaping
  int cq_parked_sure[NUM_VQ];
  bit tag_queued[NUM_TAGS];
  int fatal_func_seen;
  fw_evt_t last_evt;
  bit reap_en[NUM_VQ];
  int reap_pct;
  bit error_cq[NUM_VQ];

  // The fetch unit answers the slot one cycle later from a register
  always_ff @(posedge clk) chead <= chead_of[chead_slot];

  int pct_cpl_valid;
  int pct_aw_ready;
  int pct_w_ready;
  int pct_tag_free_ready;
  int pct_vec_ready;
  int b_lat_max;

  // ==========================================================================
  // Drivers
  // ==========================================================================

  cpl_req_t cpl_queue[$];
  int cpl_need[$];
  int charges_queued;
  int charges_taken;

  typedef struct {
    cq_ref_t cq;
    func_t func;
    logic [3:0] count;
    bit charged;
  } rel_req_t;

  cq_charge_t charge_queue[$];
  rel_req_t rel_queue[$];

  // Inputs are held until these cycles, so a test can place a context
  // event, a charge and a give-back at known distances
  int qevt_hold_until;
  int charge_hold_until;
  int rel_hold_until;
  int head_hold_until;
  bit head_now;
  tag_cfg_t tag_cfg_queue[$];
  qevt_t qevt_queue[$];
  cq_head_evt_t head_queue[$];
  coal_cfg_t coal_queue[$];
  coal_vec_cfg_t coal_vec_queue[$];

  function automatic int cq_of_sq(slot_t s);
    return int'(sqs[s].cq_slot);
  endfunction

  // Model side of an accepted completion
  task automatic take_cpl(cpl_req_t c);
    int q;
    if (tag_state[c.tag] != T_FREE) fail($sformatf("TB sent tag %0d twice", c.tag));
    outstanding++;
    q = cq_of_sq(c.sq_slot);
    tag_cq[c.tag] = slot_t'(q);
    // A completion taken after the deletion of its SQ started is dropped
    if (c.drop || fence[c.func] || !sqs[c.sq_slot].valid) begin
      tag_state[c.tag] = T_DROP;
      drop_count++;
      return;
    end
    begin
      cqe_exp_t e;
      e.tag = c.tag;
      e.sq_slot = c.sq_slot;
      e.sqid = c.sqid;
      e.cid = c.cid;
      e.status = c.status;
      e.dw0 = c.dw0;
      e.sqhd = chead_of[c.sq_slot];
      e.may_drop = 1'b0;
      e.must_drop = 1'b0;
      e.dropped = 1'b0;
      cq_exp[q].push_back(e);
    end
    tag_state[c.tag] = T_WAIT;
    tag_cq[c.tag] = slot_t'(q);
  endtask

  task automatic take_qevt(qevt_t e);
    case (e.op)
      QEVT_CREATE_SQ: begin
        sqs[e.slot].valid = 1'b1;
        sqs[e.slot].func = e.func;
        sqs[e.slot].qid = e.qid;
        sqs[e.slot].cq_slot = e.cq_slot;
      end
      QEVT_CREATE_CQ: begin
        cqs[e.slot].valid = 1'b1;
        cqs[e.slot].func = e.func;
        cqs[e.slot].qid = e.qid;
        cqs[e.slot].base = longint'(e.base_page) * 4096;
        cqs[e.slot].entries = int'(e.qsize) + 1;
        cqs[e.slot].head = 0;
        cqs[e.slot].tail = 0;
        cqs[e.slot].phase = 1'b1;
        cqs[e.slot].vi_slot = e.vi_slot;
        cqs[e.slot].ien = e.ien;
        cqs[e.slot].written = 0;
        cqs[e.slot].reaped = 0;
        cq_exp[e.slot].delete();
        chg_in[e.slot] = 0;
        chg_out[e.slot] = 0;
        cq_gen_model[e.slot] = (cq_gen_model[e.slot] + 1) % (1 << CQ_GEN_W);
      end
      QEVT_DELETE_SQ: begin
        // Parked CQEs of the SQ are dropped and their tags freed
        for (int q = 0; q < NUM_VQ; q++) begin
          for (int i = 0; i < cq_exp[q].size(); i++) begin
            if (cq_exp[q][i].sq_slot == e.slot) begin
              cq_exp[q][i].may_drop = 1'b1;
              if (cq_parked_sure[q] > i) cq_exp[q][i].must_drop = 1'b1;
            end
          end
        end
        sqs[e.slot].valid = 1'b0;
      end
      QEVT_DELETE_CQ: cqs[e.slot].valid = 1'b0;
      default: ;
    endcase
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_valid <= 1'b0;
      charge_valid <= 1'b0;
      rsv_rel_valid <= 1'b0;
      tag_cfg_valid <= 1'b0;
      qevt_want <= 1'b0;
      cq_head_valid <= 1'b0;
      coal_cfg_valid <= 1'b0;
      coal_vec_cfg_valid <= 1'b0;
    end else begin
      if (cpl_valid && cpl_ready) begin
        void'(cpl_need.pop_front());
        take_cpl(cpl_queue.pop_front());
        last_progress = cycle;
      end
      if (!cpl_valid || cpl_ready) begin
        if (cpl_queue.size() > 0 && charges_taken >= cpl_need[0] && chance(pct_cpl_valid)) begin
          cpl <= cpl_queue[0];
          cpl_valid <= 1'b1;
        end else begin
          cpl_valid <= 1'b0;
        end
      end

      if (qevt_want && qevt_ready) begin
        take_qevt(qevt_queue.pop_front());
        last_progress = cycle;
      end
      if (!qevt_want || qevt_ready) begin
        if (qevt_queue.size() > 0 && cycle >= qevt_hold_until) begin
          qevt <= qevt_queue[0];
          qevt_want <= 1'b1;
        end else begin
          qevt_want <= 1'b0;
        end
      end

      if (cq_head_valid && cq_head_ready) begin
        cq_head_evt_t h;
        h = head_queue.pop_front();
        cqs[h.slot].head = int'(h.head);
        last_progress = cycle;
      end
      if (!cq_head_valid || cq_head_ready) begin
        if (head_queue.size() > 0 && cycle >= head_hold_until && (head_now || chance(80))) begin
          cq_head <= head_queue[0];
          cq_head_valid <= 1'b1;
        end else begin
          cq_head_valid <= 1'b0;
        end
      end

      if (charge_valid && charge_ready) begin
        cq_charge_t c;
        c = charge_queue.pop_front();
        chg_in[c.cq] += int'(c.count);
        charges_taken++;
      end
      if (!charge_valid || charge_ready) begin
        charge_valid <= charge_queue.size() > 0 && cycle >= charge_hold_until;
        if (charge_queue.size() > 0) charge <= charge_queue[0];
      end

      // The top shows a release or a tag limit for the cycle of its handshake
      if (rsv_rel_valid) begin
        if (rsv_rel_charged && int'(rsv_rel_cq.gen) == cq_gen_model[rsv_rel_cq.slot]) begin
          chg_out[rsv_rel_cq.slot] += int'(rsv_rel.count);
        end
        void'(rel_queue.pop_front());
      end
      rsv_rel_valid <= 1'b0;
      if (!rsv_rel_valid && rel_queue.size() > 0 && cycle >= rel_hold_until) begin
        rsv_rel.func <= rel_queue[0].func;
        rsv_rel.release_rsv <= 1'b1;
        rsv_rel.count <= rel_queue[0].count;
        rsv_rel_cq <= rel_queue[0].cq;
        rsv_rel_charged <= rel_queue[0].charged;
        rsv_rel_valid <= 1'b1;
      end
      if (tag_cfg_valid) begin
        tag_cfg_t t;
        t = tag_cfg_queue.pop_front();
        half_model[t.func] = (t.limit < 12) ? 1 : (int'(t.limit) - 10) / 2;
      end
      tag_cfg_valid <= 1'b0;
      if (!tag_cfg_valid && tag_cfg_queue.size() > 0) begin
        tag_cfg <= tag_cfg_queue[0];
        tag_cfg_valid <= 1'b1;
      end

      if (coal_cfg_valid && coal_cfg_ready) void'(coal_queue.pop_front());
      if (!coal_cfg_valid || coal_cfg_ready) begin
        coal_cfg_valid <= coal_queue.size() > 0;
        if (coal_queue.size() > 0) coal_cfg <= coal_queue[0];
      end
      if (coal_vec_cfg_valid && coal_vec_cfg_ready) void'(coal_vec_queue.pop_front());
      if (!coal_vec_cfg_valid || coal_vec_cfg_ready) begin
        coal_vec_cfg_valid <= coal_vec_queue.size() > 0;
        if (coal_vec_queue.size() > 0) coal_vec_cfg <= coal_vec_queue[0];
      end
    end
  end

  // ==========================================================================
  // CQE writes
  // ==========================================================================

  typedef struct {
    axi_b_t b;
    int ready_at;
    tag_t tag;
  } b_rsp_t;

  axi_a_t aw_queue[$];
  axi_w_t w_queue [$];
  b_rsp_t b_queue [$];

  function automatic int cq_of_addr(longint addr);
    for (int q = 0; q < NUM_VQ; q++) begin
      if (cqs[q].valid && addr >= cqs[q].base && addr < cqs[q].base + 16 * cqs[q].entries) return q;
    end
    return -1;
  endfunction

  task automatic check_cqe(axi_a_t a, axi_w_t beat, output tag_t tag);
    int q;
    int lane;
    logic [CQE_W-1:0] cqe;
    logic [STRB_W-1:0] strb_exp;
    int match;
    cqe_exp_t e;
    tag = '0;
    q   = cq_of_addr(longint'(a.addr));
    if (q < 0) begin
      fail($sformatf("CQE write at %h outside every CQ", a.addr));
      return;
    end
    if (a.id[M_ID_W-1-:2] != MID_CPL) fail($sformatf("CQE write ID %h", a.id));
    if (a.len != 8'd0) fail($sformatf("CQE write of %0d beats", a.len + 1));
    if (a.user != cqs[q].func)
      fail($sformatf("CQE AxUSER %0d for function %0d", a.user, cqs[q].func));
    if (longint'(a.addr) != cqs[q].base + 16 * cqs[q].tail) begin
      fail($sformatf(
           "CQ %0d CQE at %h, expected tail %0d at %h",
           q,
           a.addr,
           cqs[q].tail,
           cqs[q].base + 16 * cqs[q].tail
           ));
    end
    if ((cqs[q].tail + 1) % cqs[q].entries == cqs[q].head) begin
      fail($sformatf("CQ %0d written while full (tail %0d, head %0d)", q, cqs[q].tail, cqs[q].head
           ));
    end
    lane = a.addr[4] ? 16 : 0;
    strb_exp = STRB_W'(32'hFFFF) << lane;
    if (beat.strb != strb_exp) fail($sformatf("CQE strobes %h, expected %h", beat.strb, strb_exp));
    if (!beat.last) fail("CQE beat without WLAST");
    cqe   = beat.data[8*lane+:CQE_W];

    // Entries ahead of the match may only be ones that a delete or fence drops
    match = -1;
    for (int i = 0; i < cq_exp[q].size(); i++) begin
      if (cq_exp[q][i].cid == cqe[111:96]) begin
        match = i;
        break;
      end
      if (!cq_exp[q][i].may_drop) break;
    end
    if (match < 0) begin
      fail($sformatf(
           "CQ %0d CQE with CID %h out of order or unexpected (next CID %h)",
           q,
           cqe[111:96],
           cq_exp[q].size() > 0 ? cq_exp[q][0].cid : 16'hFFFF
           ));
      return;
    end
    e = cq_exp[q][match];
    cq_exp[q].delete(match);
    if (e.must_drop) fail($sformatf("CQ %0d CQE for tag %0d that had to be dropped", q, e.tag));
    tag = e.tag;
    if (cqe[31:0] !== e.dw0) fail($sformatf("CQE DW0 %h, expected %h", cqe[31:0], e.dw0));
    if (cqe[63:32] !== 32'h0) fail($sformatf("CQE DW1 %h, expected 0", cqe[63:32]));
    if (cqe[79:64] !== 16'(e.sqhd))
      fail($sformatf("CQE SQ head %0d, expected %0d", cqe[79:64], e.sqhd));
    if (cqe[95:80] !== 16'(e.sqid))
      fail($sformatf("CQE SQ id %0d, expected %0d", cqe[95:80], e.sqid));
    if (cqe[112] !== cqs[q].phase)
      fail($sformatf("CQ %0d tail %0d phase %b, expected %b", q, cqs[q].tail, cqe[112], cqs[q].phase
           ));
    if (cqe[127:113] !== 15'(e.status))
      fail($sformatf("CQE status %h, expected %h", cqe[127:113], 15'(e.status)));
    if (tag_state[e.tag] != T_WAIT)
      fail($sformatf("CQE for tag %0d in state %0d", e.tag, tag_state[e.tag]));
    tag_state[e.tag] = T_WRITTEN;
    cqs[q].tail = (cqs[q].tail + 1) % cqs[q].entries;
    if (cqs[q].tail == 0) cqs[q].phase = !cqs[q].phase;
    cqs[q].written++;
    cqe_count++;
  endtask

  // A CQE write is never first shown for a fenced function, as the host
  // master requires of its units
  logic aw_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
    end else begin
      if (aw_valid && !aw_held && fence[aw.user]) begin
        fail($sformatf("AW of fenced function %0d first shown", aw.user));
      end
      aw_held <= aw_valid && !aw_ready;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
      b_valid  <= 1'b0;
    end else begin
      if (aw_valid && aw_ready) aw_queue.push_back(aw);
      if (w_valid && w_ready) w_queue.push_back(w);

      // AXI lets W lead its AW, so beats pair up here
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        axi_a_t a;
        axi_w_t beat;
        b_rsp_t br;
        tag_t t;
        int q;
        a = aw_queue.pop_front();
        beat = w_queue.pop_front();
        check_cqe(a, beat, t);
        q = cq_of_addr(longint'(a.addr));
        br.b.id = a.id;
        br.b.resp = (q >= 0 && error_cq[q]) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        br.ready_at = cycle + $urandom_range(b_lat_max, 1);
        br.tag = t;
        b_queue.push_back(br);
        last_progress = cycle;
      end
      aw_ready <= chance(pct_aw_ready);
      w_ready  <= chance(pct_w_ready);

      // B responses return in order, which one ID requires anyway
      if (b_valid && b_ready) begin
        b_rsp_t br;
        int q;
        br = b_queue.pop_front();
        q  = int'(tag_cq[br.tag]);
        if (tag_state[br.tag] == T_WRITTEN) tag_state[br.tag] = T_ACKED;
        if (br.b.resp != AXI_RESP_OKAY) begin
          tag_error[br.tag] = 1'b1;
        end else if (cqs[q].ien) begin
          vec_events[cqs[q].vi_slot]++;
          if (vec_pending[cqs[q].vi_slot] == 0) vec_first_pending[cqs[q].vi_slot] = cycle;
          vec_pending[cqs[q].vi_slot]++;
        end
        last_progress = cycle;
      end
      if (!b_valid || b_ready) begin
        if (b_queue.size() > 0 && b_queue[0].ready_at <= cycle) begin
          b <= b_queue[0].b;
          b_valid <= 1'b1;
        end else begin
          b_valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Tag frees, vectors and events
  // ==========================================================================

  int fatal_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_free_ready <= 1'b0;
      vec_ready <= 1'b0;
      evt_ready <= 1'b0;
    end else begin
      if (tag_free_valid && tag_free_ready) begin
        int st;
        st = tag_state[tag_free];
        if (st == T_WAIT) begin
          // Only a CQE that a delete or a fence drops is freed unwritten
          int q;
          int found;
          q = int'(tag_cq[tag_free]);
          found = -1;
          for (int i = 0; i < cq_exp[q].size(); i++) if (cq_exp[q][i].tag == tag_free) found = i;
          if (found < 0 || !cq_exp[q][found].may_drop) begin
            fail($sformatf("tag %0d freed before its CQE was written", tag_free));
          end else begin
            cq_exp[q].delete(found);
            drop_count++;
          end
        end else if (st == T_WRITTEN) begin
          fail($sformatf("tag %0d freed before its CQE's B response", tag_free));
        end else if (st == T_FREE) begin
          fail($sformatf("tag %0d freed twice or never sent", tag_free));
        end
        if (st != T_FREE) chg_out[tag_cq[tag_free]]++;
        tag_state[tag_free] = T_FREE;
        tag_error[tag_free] = 1'b0;
        outstanding--;
        last_progress = cycle;
      end
      tag_free_ready <= chance(pct_tag_free_ready);

      if (vec_valid && vec_ready) begin
        int v;
        v = int'(vec.vi_slot);
        if (vec_pending[v] == 0) begin
          fail($sformatf("vector event for VI slot %0d with no CQE behind it", v));
        end else begin
          bit owner_ok;
          owner_ok = 1'b0;
          for (int q = 0; q < NUM_VQ; q++) begin
            if (cqs[q].valid && cqs[q].vi_slot == vec.vi_slot && cqs[q].func == vec.func) begin
              owner_ok = 1'b1;
            end
          end
          if (!owner_ok)
            fail($sformatf("vector event names function %0d for VI slot %0d", vec.func, v));
          if (strict_vec) vec_pending[v]--;
          else vec_pending[v] = 0;
        end
        vec_count[v]++;
        vec_last_cycle[v] = cycle;
        last_progress = cycle;
      end
      vec_ready <= chance(pct_vec_ready);

      if (fatal_valid) begin
        fatal_count++;
        fatal_pending++;
      end
      if (evt_valid && evt_ready) begin
        if (evt.code != EVT_CQE_WRITE_ERROR) begin
          fail($sformatf("unexpected event %s", evt.code.name()));
        end else begin
          evt_cqe_err_count++;
        end
        last_progress = cycle;
      end
      evt_ready <= chance(70);
    end
  end

  // ==========================================================================
  // Host reaping
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < NUM_VQ; q++) begin
        if (cqs[q].valid && reap_en[q] && cqs[q].written > cqs[q].reaped && chance(reap_pct)) begin
          int n;
          cq_head_evt_t h;
          n = $urandom_range(cqs[q].written - cqs[q].reaped, 1);
          cqs[q].reaped += n;
          h.slot = slot_t'(q);
          h.head = qptr_t'(cqs[q].reaped % cqs[q].entries);
          head_queue.push_back(h);
        end
      end
    end
  end

  // ==========================================================================
  // Cycle count and watchdog
  // ==========================================================================

  `HN_UNIT_WATCHDOG($sformatf("%0d tags outstanding", outstanding), report_due())

  function automatic void report_due();
    for (int q = 0; q < NUM_VQ; q++) begin
      if (cq_exp[q].size() > 0) begin
        $display("  CQ %0d: %0d CQEs due, tail %0d head %0d written %0d reaped %0d", q,
                 cq_exp[q].size(), cqs[q].tail, cqs[q].head, cqs[q].written, cqs[q].reaped);
      end
    end
  endfunction

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  int next_tag;
  int next_cid;

  function automatic qevt_t context_event(qevt_op_e op, int slot, int func);
    context_event      = '0;
    context_event.op   = op;
    context_event.slot = slot_t'(slot);
    context_event.func = func_t'(func);
  endfunction

  task automatic create_cq(int slot, int func, int qid, int entries, int vi, bit ien);
    qevt_t e;
    e = context_event(QEVT_CREATE_CQ, slot, func);
    e.qid = qid_t'(qid);
    e.base_page = hpage_t'(16 * (slot + 1));
    e.qsize = qptr_t'(entries - 1);
    e.vi_slot = slot_t'(vi);
    e.ien = ien;
    qevt_queue.push_back(e);
  endtask

  task automatic create_sq(int slot, int func, int qid, int cq_slot);
    qevt_t e;
    e = context_event(QEVT_CREATE_SQ, slot, func);
    e.qid = qid_t'(qid);
    e.base_page = hpage_t'(4096 + slot);
    e.qsize = 12'd63;
    e.cq_slot = slot_t'(cq_slot);
    e.is_admin = (qid == 0);
    qevt_queue.push_back(e);
  endtask

  task automatic delete_sq(int slot, int func);
    qevt_queue.push_back(context_event(QEVT_DELETE_SQ, slot, func));
  endtask

  // Grant of count SQEs of an SQ into its CQ
  task automatic send_charge(int cq_slot, int func, int count);
    cq_charge_t c;
    c.cq = slot_t'(cq_slot);
    c.func = func_t'(func);
    c.count = 4'(count);
    charge_queue.push_back(c);
    charges_queued++;
  endtask

  // Waits for a free tag, so the driver never reuses a live one. The grant
  // of the command goes first unless the test granted it already.
  task automatic send_cpl(int sq_slot, bit drop = 1'b0, bit granted = 1'b0);
    cpl_req_t c;
    int t;
    int tries;
    tries = 0;
    t = next_tag;
    while (tag_state[t] != T_FREE || tag_queued[t]) begin
      t = (t + 1) % NUM_TAGS;
      tries++;
      if (tries >= NUM_TAGS) begin
        @(posedge clk);
        tries = 0;
      end
    end
    next_tag = (t + 1) % NUM_TAGS;
    tag_queued[t] = 1'b1;
    c.tag = tag_t'(t);
    c.func = sqs[sq_slot].func;
    c.sq_slot = slot_t'(sq_slot);
    c.sqid = sqs[sq_slot].qid;
    c.cid = cid_t'(next_cid);
    next_cid = (next_cid + 1) % 65536;
    c.status = status_t'($urandom_range(32767));
    if (chance(50)) c.status = STATUS_OK;
    c.dw0  = $urandom;
    c.drop = drop;
    if (!granted) send_charge(cq_of_sq(slot_t'(sq_slot)), int'(sqs[sq_slot].func), 1);
    cpl_queue.push_back(c);
    cpl_need.push_back(charges_queued);
  endtask

  always @(posedge clk) begin
    if (cpl_valid && cpl_ready) tag_queued[cpl.tag] = 1'b0;
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_quiet(string phase);
    int start;
    start = cycle;
    while (outstanding > 0 || cpl_queue.size() > 0 || qevt_queue.size() > 0 ||
           head_queue.size() > 0 || cpl_valid || qevt_want || charge_queue.size() > 0 ||
           rel_queue.size() > 0 || tag_cfg_queue.size() > 0) begin
      @(posedge clk);
    end
    wait_cycles(30);
    $display("tb_cpl_engine: phase %s done at cycle %0d (%0d cycles)", phase, cycle, cycle - start);
  endtask

  task automatic set_pressure(int pct);
    pct_cpl_valid = pct;
    pct_aw_ready = pct;
    pct_w_ready = pct;
    pct_tag_free_ready = pct;
    pct_vec_ready = pct;
    b_lat_max = 40;
    reap_pct = 20;
  endtask

  task automatic check_vectors(string phase);
    for (int v = 0; v < NUM_VI; v++) begin
      if (vec_pending[v] != 0) begin
        fail($sformatf(
             "%s: VI slot %0d has %0d events without a vector event", phase, v, vec_pending[v]));
      end
    end
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  // Queues of every function: CQ slot 2f+40, SQ slots around it, vectors 2f
  task automatic phase_setup();
    for (int f = 0; f < NUM_FUNC; f++) begin
      create_cq(40 + 2 * f, f, 0, 8, 2 * f, 1'b1);
      create_sq(40 + 2 * f, f, 0, 40 + 2 * f);
      create_cq(41 + 2 * f, f, 1, 32 + f, 2 * f + 1, (f % 3) != 2);
      create_sq(41 + 2 * f, f, 1, 41 + 2 * f);
      reap_en[40+2*f] = 1'b1;
      reap_en[41+2*f] = 1'b1;
    end
    for (int s = 0; s < NUM_VQ; s++) chead_of[s] = qptr_t'($urandom);
    wait_quiet("setup");
  endtask

  task automatic phase_random(int count);
    for (int n = 0; n < count; n++) begin
      int f;
      f = $urandom_range(NUM_FUNC - 1);
      send_cpl(40 + 2 * f + $urandom_range(1), chance(5));
      if (cpl_queue.size() > 8) wait_cycles(cpl_queue.size() - 8);
    end
    wait_quiet("random");
    check_vectors("random");
  endtask

  // Sixteen SQs on one four-entry CQ, reaped at random times
  task automatic phase_shared(int count);
    create_cq(20, 3, 5, 4, 100, 1'b1);
    for (int s = 0; s < 16; s++) create_sq(2 + s, 3, 6 + s, 20);
    reap_en[20] = 1'b1;
    wait_quiet("shared setup");
    for (int pass = 0; pass < 4; pass++) begin
      reap_pct = (pass == 0) ? 5 : (pass == 1) ? 30 : (pass == 2) ? 90 : 50;
      for (int n = 0; n < count; n++) begin
        send_cpl(2 + $urandom_range(15));
        if (pass == 2) wait_cycles($urandom_range(3));
      end
      wait_quiet("shared CQ");
    end
    reap_pct = 20;
    check_vectors("shared CQ");
  endtask

  // A full CQ parks its CQEs while other CQs keep going
  task automatic phase_full_cq();
    int base_cqe;
    create_cq(22, 4, 9, 4, 101, 1'b1);
    create_sq(23, 4, 9, 22);
    create_sq(24, 4, 10, 22);
    reap_en[22] = 1'b0;
    wait_quiet("full CQ setup");
    for (int n = 0; n < 10; n++) send_cpl(23 + n % 2);
    wait_cycles(200);
    if (cqs[22].written != 3) fail($sformatf("full CQ took %0d CQEs, expected 3", cqs[22].written));
    base_cqe = cqe_count;
    for (int n = 0; n < 60; n++) send_cpl(41 + 2 * $urandom_range(NUM_FUNC - 1));
    while (cpl_queue.size() > 0 || cpl_valid) @(posedge clk);
    wait_cycles(300);
    if (cqe_count - base_cqe != 60) begin
      fail($sformatf("other CQs wrote %0d of 60 CQEs behind a full CQ", cqe_count - base_cqe));
    end
    if (cqs[22].written != 3) fail("full CQ written past its head");

    // Release one entry at a time
    for (int n = 0; n < 7; n++) begin
      cq_head_evt_t h;
      cqs[22].reaped++;
      h.slot = slot_t'(22);
      h.head = qptr_t'(cqs[22].reaped % 4);
      head_queue.push_back(h);
      wait_cycles(60);
      if (cqs[22].written != 4 + n) begin
        fail($sformatf(
             "after %0d head updates the CQ holds %0d CQEs, expected %0d",
             n + 1,
             cqs[22].written,
             4 + n
             ));
      end
    end
    reap_en[22] = 1'b1;
    wait_quiet("full CQ");
  endtask

  // Head update against the parking cycle, swept over a window of delays
  task automatic phase_head_sweep();
    create_cq(26, 5, 11, 2, 26, 1'b0);
    create_sq(27, 5, 11, 26);
    reap_en[26] = 1'b0;
    wait_quiet("sweep setup");
    pct_cpl_valid = 100;
    pct_aw_ready  = 100;
    pct_w_ready   = 100;
    for (int delay = 0; delay < 24; delay++) begin
      int reaped_before;
      send_cpl(27);
      while (cqs[26].written == cqs[26].reaped) @(posedge clk);
      // The CQ is now full with one entry; the next CQE meets the head update
      send_cpl(27);
      wait_cycles(delay);
      reaped_before = cqs[26].reaped;
      begin
        cq_head_evt_t h;
        cqs[26].reaped = cqs[26].written;
        h.slot = slot_t'(26);
        h.head = qptr_t'(cqs[26].reaped % 2);
        head_queue.push_back(h);
      end
      wait_cycles(80);
      if (cqs[26].written != reaped_before + 2) begin
        fail($sformatf("head update %0d cycles after a CQE left it parked", delay));
      end
      begin
        cq_head_evt_t h;
        cqs[26].reaped = cqs[26].written;
        h.slot = slot_t'(26);
        h.head = qptr_t'(cqs[26].reaped % 2);
        head_queue.push_back(h);
      end
      wait_quiet("sweep step");
    end
    reap_en[26] = 1'b1;
    set_pressure(70);
  endtask

  // Deleting an SQ drops its parked CQEs and frees their tags
  task automatic phase_delete_sq();
    int freed;
    create_cq(28, 6, 12, 4, 102, 1'b1);
    create_sq(29, 6, 12, 28);
    create_sq(30, 6, 13, 28);
    reap_en[28] = 1'b0;
    wait_quiet("delete setup");
    for (int n = 0; n < 3; n++) send_cpl(30);
    while (cqs[28].written < 3) @(posedge clk);
    for (int n = 0; n < 6; n++) send_cpl(29 + n % 2);
    while (cpl_queue.size() > 0 || cpl_valid) @(posedge clk);
    wait_cycles(100);
    cq_parked_sure[28] = cq_exp[28].size();
    freed = outstanding;
    delete_sq(29, 6);
    wait_cycles(200);
    if (outstanding != freed - 3) begin
      fail($sformatf("delete of an SQ freed %0d parked tags, expected 3", freed - outstanding));
    end
    cq_parked_sure[28] = 0;
    reap_en[28] = 1'b1;
    wait_quiet("delete SQ");
  endtask

  // ==========================================================================
  // Charges and parking cap
  // ==========================================================================
  // The room of every CQ follows its charge and the cap in force of its
  // function. A new parking cap or tag limit reaches every CQ of the
  // function within one walk of the CQs.

  // Only the reset cap follows the tag limit
  function automatic int cap_in_force(int f);
    if (cap_model[f] != NUM_TAGS / 4) return cap_model[f];
    return (cap_model[f] < half_model[f]) ? cap_model[f] : half_model[f];
  endfunction

  function automatic int charge_of(int q);
    return chg_in[q] - chg_out[q];
  endfunction

  // The admin CQ has a fixed cap in force of its own, off with the parking cap
  function automatic int room_model(int q);
    int c;
    int cap;
    c = charge_of(q);
    cap = cap_in_force(int'(cqs[q].func));
    if (cqs[q].qid == '0 && cap != 0) cap = ADMIN_CQ_CAP;
    if (cap == 0) return MAX_BURST_SQE;
    if (c >= cap) return 0;
    return (cap - c > MAX_BURST_SQE) ? MAX_BURST_SQE : cap - c;
  endfunction

  task automatic set_park_cap(int func, int cap);
    park_cap_cfg.func <= func_t'(func);
    park_cap_cfg.cap <= park_cnt_t'(cap);
    park_cap_cfg_valid <= 1'b1;
    do @(posedge clk); while (!park_cap_cfg_ready);
    park_cap_cfg_valid <= 1'b0;
    cap_model[func] = cap;
    wait_cycles(NUM_VQ + 20);
  endtask

  task automatic set_tag_limit(int func, int limit);
    tag_cfg_t t;
    t.func  = func_t'(func);
    t.limit = 11'(limit);
    tag_cfg_queue.push_back(t);
    while (tag_cfg_queue.size() > 0) @(posedge clk);
    wait_cycles(NUM_VQ + 20);
  endtask

  task automatic send_release(int cq_slot, int gen, int func, int count, bit charged = 1'b1);
    rel_req_t r;
    r.cq.slot = slot_t'(cq_slot);
    r.cq.gen = cq_gen_t'(gen);
    r.func = func_t'(func);
    r.count = 4'(count);
    r.charged = charged;
    rel_queue.push_back(r);
  endtask

  // Grants of up to eight SQEs until count have been charged
  task automatic grant_into(int q, int count);
    while (count > 0) begin
      send_charge(q, int'(cqs[q].func), (count > MAX_BURST_SQE) ? MAX_BURST_SQE : count);
      count -= MAX_BURST_SQE;
    end
  endtask

  task automatic delete_cq(int slot, int func);
    qevt_queue.push_back(context_event(QEVT_DELETE_CQ, slot, func));
  endtask

  // A room of 0 that opens on a valid CQ, other than by its creation, is
  // due a wake, which is loaded into the offer and taken within the bound of
  // section 6.3 of the specification. Every wake loaded names a CQ that was
  // due one.
  localparam int unsigned WakeTakeBound = 6 * NUM_VQ + 64;

  logic created_last;
  slot_t created_cq_last;
  int offered_since;

  always @(posedge clk) begin
    if (!rst_n) begin
      cq_capped_last <= '0;
      created_last <= 1'b0;
      wake_due <= '0;
      wake_count <= 0;
      cq_wake_ready <= 1'b0;
    end else begin
      cq_capped_last <= cq_capped;
      created_last <= u_dut.u_charge.p2_create_q;
      created_cq_last <= slot_t'(u_dut.u_charge.p2_cq_q);
      cq_wake_ready <= $urandom_range(99) < 70;
      if (u_dut.u_wake.load) begin
        if (!wake_due[u_dut.u_wake.load_slot])
          fail($sformatf("wake of CQ %0d, whose room did not open", u_dut.u_wake.load_slot));
        wake_due[u_dut.u_wake.load_slot] <= 1'b0;
      end
      for (int q = 0; q < NUM_VQ; q++) begin
        if (cq_capped_last[q] && !cq_capped[q] && u_dut.cq_valid[q]
            && !(created_last && int'(created_cq_last) == q)) begin
          if (!wake_due[q] || (u_dut.u_wake.load && int'(u_dut.u_wake.load_slot) == q))
            wake_due_since[q] <= cycle;
          wake_due[q] <= 1'b1;
        end
        if (wake_due[q] && !u_dut.cq_valid[q]) wake_due[q] <= 1'b0;
        if (wake_due[q] && cycle - wake_due_since[q] == WakeTakeBound)
          fail($sformatf("CQ %0d not woken %0d cycles after its room opened", q, WakeTakeBound));
      end
      if (cq_wake_valid && !cq_wake_ready) offered_since <= offered_since + 1;
      else offered_since <= 0;
      if (offered_since == WakeTakeBound) fail("wake offered and never taken");
      if (cq_wake_valid && cq_wake_ready) wake_count <= wake_count + 1;
    end
  end

  task automatic reap_cq(int q);
    cq_head_evt_t h;
    cqs[q].reaped = cqs[q].written;
    h.slot = slot_t'(q);
    h.head = qptr_t'(cqs[q].reaped % cqs[q].entries);
    head_queue.push_back(h);
  endtask

  // Waits until every input is taken and every CQE written so far is freed,
  // then compares the room of every valid CQ with the model
  // The model takes a CQE off the charge at its tag free, the engine when it
  // posts it, so the two agree only after 60 cycles with no CQE between them.
  task automatic check_rooms(string what);
    bit busy;
    int quiet;
    quiet = 0;
    while (quiet < 60) begin
      @(posedge clk);
      busy = cpl_queue.size() > 0 || cpl_valid || head_queue.size() > 0 ||
             charge_queue.size() > 0 || rel_queue.size() > 0 || qevt_queue.size() > 0 || qevt_want;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (tag_state[t] == T_WRITTEN || tag_state[t] == T_ACKED || tag_state[t] == T_DROP)
          busy = 1'b1;
      end
      quiet = busy ? 0 : quiet + 1;
    end
    for (int q = 0; q < NUM_VQ; q++) begin
      if (cqs[q].valid && int'(u_dut.u_charge.charge_q[q]) != charge_of(q)) begin
        fail($sformatf("%s: CQ %0d charge %0d, expected %0d", what, q,
                       u_dut.u_charge.charge_q[q], charge_of(q)));
      end
      if (cqs[q].valid && int'(cq_room[q]) != room_model(q)) begin
        fail($sformatf("%s: CQ %0d room %0d with charge %0d and cap %0d, expected %0d", what, q,
                       cq_room[q], charge_of(q), cap_in_force(int'(cqs[q].func)),
                       room_model(q)));
      end
    end
  endtask

  task automatic check_room(int q, int want, string what);
    check_rooms(what);
    if (int'(cq_room[q]) != want) begin
      fail($sformatf("%s: CQ %0d room %0d, expected %0d", what, q, cq_room[q], want));
    end
  endtask

  task automatic phase_park_cap();
    int cap_reset;
    int cap;
    int releases;
    int gen;
    int written;
    cap_reset = NUM_TAGS / 4;
    create_cq(36, 9, 16, 4, 104, 1'b1);
    create_sq(37, 9, 16, 36);
    create_sq(38, 9, 17, 36);
    reap_en[36] = 1'b0;
    wait_quiet("cap setup");
    if (sq_cq[37].slot != slot_t'(36) || sq_cq[38].slot != slot_t'(36))
      fail("SQ map not driven to the arbiter");
    if (sq_cq[37].gen != cq_gen_t'(cq_gen_model[36]))
      fail("SQ map names another generation of its CQ");
    check_room(36, MAX_BURST_SQE, "new CQ");

    // Grants in flight count against the reset cap before any CQE exists
    grant_into(36, cap_reset - 3);
    check_room(36, 3, "three below the reset cap");
    send_charge(36, 9, 3);
    check_room(36, 0, "at the reset cap");

    // Three CQEs fill the CQ and leave the charge, the rest park and stay in it
    for (int n = 0; n < cap_reset; n++) send_cpl(37 + n % 2, 1'b0, 1'b1);
    check_room(36, 3, "three CQEs written, the rest parked");
    if (cqs[36].written != 3) fail($sformatf("CQ of 4 entries took %0d CQEs", cqs[36].written));

    // A new cap is applied to the charge as it stands
    cap = 5;
    set_park_cap(9, cap);
    check_room(36, 0, "cap lowered below the charge");
    set_park_cap(9, 0);
    check_room(36, MAX_BURST_SQE, "cap 0 opens a capped CQ");
    set_park_cap(9, cap);
    check_room(36, 0, "cap set again");
    releases = wake_count;
    set_park_cap(9, NUM_TAGS);
    check_room(36, MAX_BURST_SQE, "cap raised above the charge");
    if (wake_count != releases + 1) fail("no wake for a raised cap");

    // At the reset cap the tag limit lowers the cap in force to half its grant
    // room, and any other cap ignores the tag limit
    set_park_cap(9, cap_reset);
    check_room(36, 3, "reset cap applied again");
    set_tag_limit(9, 2 * cap + 10);
    check_room(36, 0, "tag limit below the charge");
    set_tag_limit(9, 11);
    check_room(36, 0, "tag limit of 11");
    set_tag_limit(9, NUM_TAGS);
    check_room(36, 3, "tag limit restored");
    set_tag_limit(9, 2 * cap + 10);
    set_park_cap(9, NUM_TAGS);
    check_room(36, MAX_BURST_SQE, "cap above the tag limit");
    set_tag_limit(9, NUM_TAGS);
    set_park_cap(9, cap);
    check_room(36, 0, "cap lowered again");
    while (cq_exp[36].size() > 0) begin
      reap_cq(36);
      check_rooms("releases down to the cap");
    end
    check_room(36, cap, "every CQE written");

    // Room stays 8 while the cap is off, whatever the charge
    set_park_cap(9, 0);
    grant_into(36, 2 * cap_reset);
    check_room(36, MAX_BURST_SQE, "cap 0");
    set_park_cap(9, cap_reset);
    check_room(36, 0, "cap back on over a large charge");

    // Reservations given back leave the charge of the CQ they were granted into
    gen = cq_gen_model[36];
    for (int n = 0; n < 2 * cap_reset / MAX_BURST_SQE; n++) send_release(36, gen, 9, MAX_BURST_SQE);
    check_room(36, MAX_BURST_SQE, "reservations given back");

    // An SQ deletion that discards parked CQEs leaves the charge
    reap_cq(36);
    check_rooms("CQ 36 reaped");
    set_park_cap(9, 2);
    written = cqs[36].written;
    for (int n = 0; n < 3; n++) send_cpl(37);
    while (cqs[36].written < written + 3) @(posedge clk);
    send_cpl(38);
    send_cpl(38);
    check_room(36, 0, "two CQEs parked at cap 2");
    cq_parked_sure[36] = cq_exp[36].size();
    delete_sq(38, 9);
    check_room(36, 2, "parked CQEs of a deleted SQ discarded");
    cq_parked_sure[36] = 0;
    set_park_cap(9, cap_reset);
    reap_en[36] = 1'b1;
    wait_quiet("park cap");
    check_room(36, MAX_BURST_SQE, "park cap drained");

    // A release for a CQ that was deleted and created again is dropped
    create_cq(35, 9, 18, 8, 106, 1'b1);
    create_sq(39, 9, 18, 35);
    wait_quiet("generation setup");
    gen = cq_gen_model[35];
    send_charge(35, 9, MAX_BURST_SQE);
    check_room(35, MAX_BURST_SQE, "charge of 8 under the reset cap");
    delete_sq(39, 9);
    delete_cq(35, 9);
    create_cq(35, 9, 18, 8, 106, 1'b1);
    create_sq(39, 9, 18, 35);
    wait_quiet("CQ created again");
    if (cq_gen_model[35] == gen) fail("model generation did not move");
    send_charge(35, 9, 4);
    send_release(35, gen, 9, MAX_BURST_SQE);
    check_room(35, MAX_BURST_SQE, "release of an earlier CQ in the slot");
    if (charge_of(35) != 4) fail($sformatf("model charge %0d, expected 4", charge_of(35)));
    send_release(35, cq_gen_model[35], 9, 4);
    check_rooms("release of the CQ now in the slot");
    if (u_dut.u_charge.charge_q[35] != '0) fail("charge of CQ 35 not back to 0");
    wait_quiet("charge generation");
    phase_admin_cap();
  endtask

  // Admin CQ 58 of function 9, 8 entries, at the fixed admin cap whatever the
  // parking cap of the function
  task automatic phase_admin_cap();
    int written;
    int releases;
    int open;
    reap_en[58] = 1'b0;
    set_park_cap(9, 2);
    check_room(58, MAX_BURST_SQE, "admin CQ beside an I/O cap of 2");
    for (int n = 0; n < ADMIN_CQ_CAP - 1; n++) send_charge(58, 9, 1);
    check_room(58, 1, "admin CQ one below its cap");
    send_charge(58, 9, 1);
    check_room(58, 0, "admin CQ at its cap");
    set_park_cap(9, 0);
    check_room(58, MAX_BURST_SQE, "admin cap off with the parking cap");
    set_park_cap(9, NUM_TAGS);
    check_room(58, 0, "admin CQ at its cap under a raised parking cap");

    // Completions fill the CQ and the rest park and stay charged
    written = cqs[58].written;
    for (int n = 0; n < ADMIN_CQ_CAP; n++) send_cpl(58, 1'b0, 1'b1);
    while (cpl_queue.size() > 0 || cpl_valid) @(posedge clk);
    wait_cycles(100);
    check_rooms("admin CQ full, the rest parked");
    if (charge_of(58) < ADMIN_CQ_CAP - MAX_BURST_SQE)
      fail($sformatf("admin CQ charge %0d with a full CQ", charge_of(58)));
    cq_parked_sure[58] = cq_exp[58].size();
    open = ADMIN_CQ_CAP - charge_of(58);
    for (int n = 0; n < open; n++) send_charge(58, 9, 1);
    check_room(58, 0, "admin CQ at its cap with CQEs parked");

    // A reap writes parked CQEs and opens the room with a wake
    releases = wake_count;
    cq_parked_sure[58] = 0;
    reap_cq(58);
    wait_cycles(400);
    check_rooms("admin CQ reaped once");
    if (int'(cq_room[58]) == 0) fail("admin CQ room still 0 after a reap");
    if (wake_count == releases) fail("no wake for the admin CQ");
    if (cqs[58].written == written) fail("no parked admin CQE written after the reap");

    // Completions for the grants left, then the CQ drains to no charge
    for (int n = 0; n < open; n++) send_cpl(58, 1'b0, 1'b1);
    set_park_cap(9, NUM_TAGS / 4);
    reap_en[58] = 1'b1;
    wait_quiet("admin cap");
    check_room(58, MAX_BURST_SQE, "admin CQ drained");
    if (charge_of(58) != 0) fail($sformatf("admin CQ charge %0d after draining", charge_of(58)));
  endtask

  // CQE jobs that wait for a free outstanding write while their function's
  // fence rises are dropped, never shown on AW
  task automatic phase_fence_queued();
    int f;
    int lat;
    f = 10;
    create_cq(31, f, 19, 64, 107, 1'b1);
    create_sq(31, f, 19, 31);
    reap_en[31] = 1'b1;
    wait_quiet("queued fence setup");
    lat = b_lat_max;
    b_lat_max = 2000;
    pct_aw_ready = 100;
    pct_w_ready = 100;
    for (int n = 0; n < 40; n++) send_cpl(31);
    while (cpl_queue.size() > 0 || cpl_valid) @(posedge clk);
    wait_cycles(50);
    for (int i = 0; i < cq_exp[31].size(); i++) cq_exp[31][i].may_drop = 1'b1;
    fence[f] = 1'b1;
    b_lat_max = lat;
    wait_quiet("queued fence");
    if (cq_exp[31].size() != 0) fail("CQEs left after a fence with writes queued");
    fence[f] = 1'b0;
    cqs[31].head = cqs[31].tail;
    vec_pending[107] = 0;
    set_pressure(70);
  endtask

  // A fence drops new and parked CQEs of the function
  task automatic phase_fence();
    int f;
    f = 7;
    create_cq(32, f, 14, 4, 103, 1'b1);
    create_sq(33, f, 14, 32);
    reap_en[32] = 1'b0;
    wait_quiet("fence setup");
    for (int n = 0; n < 8; n++) send_cpl(33);
    while (cpl_queue.size() > 0 || cpl_valid) @(posedge clk);
    wait_cycles(100);
    for (int i = 0; i < cq_exp[32].size(); i++) cq_exp[32][i].may_drop = 1'b1;
    cq_parked_sure[32] = cq_exp[32].size();
    for (int i = 0; i < cq_exp[32].size(); i++) cq_exp[32][i].must_drop = 1'b1;
    fence[f] = 1'b1;
    for (int n = 0; n < 4; n++) send_cpl(33);
    for (int n = 0; n < 4; n++) send_cpl(33, 1'b1);
    wait_quiet("fence");
    if (cq_exp[32].size() != 0) fail("parked CQEs left after a fence");
    fence[f] = 1'b0;
    // The host gives back what it saw, so the CQ is empty again
    cqs[32].head = cqs[32].tail;
    reap_en[32] = 1'b1;
    vec_pending[103] = 0;
  endtask

  // An error response on a CQE write
  task automatic phase_write_error();
    int fatal_before;
    int evt_before;
    create_cq(34, 8, 15, 8, 34, 1'b0);
    create_sq(35, 8, 15, 34);
    reap_en[34] = 1'b1;
    wait_quiet("error setup");
    fatal_before = fatal_count;
    evt_before = evt_cqe_err_count;
    error_cq[34] = 1'b1;
    fatal_func_seen = -1;
    send_cpl(35);
    wait_quiet("write error");
    error_cq[34] = 1'b0;
    if (fatal_count - fatal_before < 1) fail("no fatal report for a CQE write error");
    if (fatal_func_seen != 8)
      fail($sformatf("fatal reported for function %0d, expected 8", fatal_func_seen));
    if (evt_cqe_err_count - evt_before != 1) begin
      fail($sformatf("%0d EVT_CQE_WRITE_ERROR events, expected 1", evt_cqe_err_count - evt_before));
    end
    if (last_evt.func != 6'd8 || last_evt.info != 16'd15) begin
      fail($sformatf(
           "EVT_CQE_WRITE_ERROR function %0d info %0d, expected 8 and 15",
           last_evt.func,
           last_evt.info
           ));
    end
  endtask

  always @(posedge clk) begin
    if (fatal_valid) fatal_func_seen = int'(fatal_func);
    if (evt_valid && evt_ready) last_evt = evt;
  end

  // ==========================================================================
  // Coalescing
  // ==========================================================================
  // A time fire raises vec_valid between COAL_EARLY and COAL_LATE cycles
  // before TIME units have passed since the B response of the first held
  // event. Every message sent in the meantime can make it one cycle later.

  localparam int COAL_EARLY = NUM_VI + 4;
  localparam int COAL_LATE = 5;
  localparam int COAL_NEVER = 200;  // THR that a phase never reaches

  // VI slots that no other phase gives a CQ with interrupts enabled
  localparam int COAL_FREE_LO = (2 * NUM_FUNC > 104) ? 2 * NUM_FUNC : 36;
  localparam int COAL_FREE_HI = (2 * NUM_FUNC > 104) ? NUM_VI - 2 : 98;

  task automatic coal_set(int func, int thr, int time_units);
    coal_cfg_t cc;
    cc.func = func_t'(func);
    cc.thr = 8'(thr);
    cc.time_100us = 8'(time_units);
    coal_queue.push_back(cc);
    wait_cycles(20);
  endtask

  // I/O vector and SQ of a function, as phase_setup makes them
  function automatic int coal_vec_of(int func);
    return 2 * func + 1;
  endfunction

  function automatic int coal_sq_of(int func);
    return 41 + 2 * func;
  endfunction

  // One CQE on the function's I/O CQ, until its B response raises the event
  task automatic coal_send(int func);
    int v;
    int events0;
    v = coal_vec_of(func);
    events0 = vec_events[v];
    send_cpl(coal_sq_of(func));
    while (vec_events[v] == events0) @(posedge clk);
  endtask

  task automatic coal_wait_fire(int v, int count0, int limit);
    int start;
    start = cycle;
    while (vec_count[v] == count0 && cycle - start < limit) @(posedge clk);
  endtask

  // One time fire of vector v since count0, within the window of its units
  task automatic coal_check_time(int v, int time_units, int count0, string what);
    int waited;
    int due;
    due = time_units * TIME_UNIT;
    if (vec_count[v] != count0 + 1) begin
      fail($sformatf(
           "%s: vector %0d sent %0d vector events, expected 1", what, v, vec_count[v] - count0));
      return;
    end
    waited = vec_last_cycle[v] - vec_first_pending[v];
    if (waited < due - COAL_EARLY || waited > due - COAL_LATE) begin
      fail($sformatf(
           "%s: vector %0d fired %0d cycles after its first held event, window %0d to %0d",
           what,
           v,
           waited,
           due - COAL_EARLY,
           due - COAL_LATE
           ));
    end else begin
      $display("tb_cpl_engine: %s, vector %0d fired %0d cycles after its first held event", what,
               v, waited);
    end
  endtask

  // Threshold, then two events left to the aggregation time of 2 units
  task automatic coal_threshold_and_time();
    int v;
    int count0;
    coal_set(9, 3, 2);
    v = coal_vec_of(9);
    count0 = vec_count[v];
    for (int n = 0; n < 3; n++) send_cpl(coal_sq_of(9));
    wait_quiet("coalescing, three events");
    if (vec_count[v] != count0) fail("vector fired before its threshold");
    send_cpl(coal_sq_of(9));
    wait_quiet("coalescing, fourth event");
    if (vec_count[v] != count0 + 1) begin
      fail($sformatf("%0d vector events at the threshold, expected 1", vec_count[v] - count0));
    end

    count0 = vec_count[v];
    coal_send(9);
    wait_cycles($urandom_range(20000, 10));
    coal_send(9);
    coal_wait_fire(v, count0, 3 * TIME_UNIT);
    coal_check_time(v, 2, count0, "aggregation time of 2 units");
  endtask

  // Admin vector and a vector with coalescing disabled fire at once
  task automatic coal_immediate();
    int v;
    int count0;
    coal_vec_cfg_t vc;
    v = 2 * 9;
    count0 = vec_count[v];
    send_cpl(40 + 2 * 9);
    wait_quiet("coalescing, admin vector");
    if (vec_count[v] != count0 + 1) fail("admin vector held by coalescing");

    vc.vi_slot = slot_t'(coal_vec_of(9));
    vc.cd = 1'b1;
    coal_vec_queue.push_back(vc);
    wait_cycles(20);
    v = coal_vec_of(9);
    count0 = vec_count[v];
    send_cpl(coal_sq_of(9));
    wait_quiet("coalescing, disabled vector");
    if (vec_count[v] != count0 + 1) fail("vector with coalescing disabled held its event");
    vc.cd = 1'b0;
    coal_vec_queue.push_back(vc);
    wait_cycles(20);
  endtask

  // TIME 0 with THR above 0 fires on every event
  task automatic coal_time_zero();
    int v;
    int count0;
    coal_set(9, 5, 0);
    v = coal_vec_of(9);
    for (int n = 0; n < 3; n++) begin
      count0 = vec_count[v];
      send_cpl(coal_sq_of(9));
      wait_quiet("coalescing, TIME 0");
      if (vec_count[v] != count0 + 1) fail("vector held an event with TIME 0 and THR 5");
    end
  endtask

  // After a threshold fire the time starts again at the next held event
  task automatic coal_after_threshold();
    int v;
    int count0;
    coal_set(1, 1, 1);
    v = coal_vec_of(1);
    count0 = vec_count[v];
    coal_send(1);
    wait_cycles($urandom_range(20000, 5000));
    coal_send(1);
    wait_cycles(20);
    if (vec_count[v] != count0 + 1) fail("vector did not fire at its threshold");

    wait_cycles($urandom_range(15000, 5000));
    count0 = vec_count[v];
    coal_send(1);
    coal_wait_fire(v, count0, 2 * TIME_UNIT);
    coal_check_time(v, 1, count0, "time after a threshold fire");
  endtask

  // A function clear drops the held events, and the time starts again
  // at the first event after the queues are made again
  task automatic coal_after_clear();
    int f;
    int v;
    int count0;
    f = 13;
    v = coal_vec_of(f);
    coal_set(f, COAL_NEVER, 1);
    count0 = vec_count[v];
    coal_send(f);
    wait_quiet("coalescing, event before a clear");

    qevt_queue.push_back(context_event(QEVT_CLEAR_FUNC, 0, f));
    while (qevt_queue.size() > 0 || qevt_want) @(posedge clk);
    cqs[40+2*f].valid = 1'b0;
    cqs[41+2*f].valid = 1'b0;
    vec_pending[v] = 0;
    wait_cycles(TIME_UNIT + 100);
    if (vec_count[v] != count0) fail("vector fired for events that a function clear dropped");

    create_cq(40 + 2 * f, f, 0, 8, 2 * f, 1'b1);
    create_sq(40 + 2 * f, f, 0, 40 + 2 * f);
    create_cq(41 + 2 * f, f, 1, 32 + f, v, 1'b1);
    create_sq(41 + 2 * f, f, 1, 41 + 2 * f);
    wait_quiet("coalescing, queues made again");
    coal_send(f);
    coal_wait_fire(v, count0, 2 * TIME_UNIT);
    coal_check_time(v, 1, count0, "time after a function clear");
  endtask

  // TIME 1 on eight vectors whose first events are spread over one unit,
  // far enough apart that no fire waits for another
  task automatic coal_phases(int offset);
    int funcs [8] = '{0, 1, 3, 4, 6, 7, 10, 12};
    int count0[8];
    int start;
    foreach (funcs[i]) begin
      coal_set(funcs[i], COAL_NEVER, 1);
      count0[i] = vec_count[coal_vec_of(funcs[i])];
    end
    start = cycle;
    foreach (funcs[i]) begin
      fork
        automatic int k = i;
        begin
          wait_cycles(offset + k * (TIME_UNIT / 8) + $urandom_range(300));
          coal_send(funcs[k]);
          wait_cycles($urandom_range(30000, 10));
          coal_send(funcs[k]);
        end
      join_none
    end
    wait fork;
    foreach (funcs[i]) coal_wait_fire(coal_vec_of(funcs[i]), count0[i], 2 * TIME_UNIT);
    foreach (funcs[i]) begin
      int v;
      v = coal_vec_of(funcs[i]);
      coal_check_time(v, 1, count0[i], $sformatf(
                      "TIME 1, first event %0d cycles into the round", vec_first_pending[v] - start
                      ));
    end
  endtask

  // Random traffic against a reference model of the held vectors. A vector
  // that reaches THR + 1 events fires the cycle after that event's B
  // response. A time fire comes in its window, later by one cycle for every
  // message sent while it was due.
  localparam int COAL_THR = 2;

  typedef struct {
    int cycle;
    int vector;
  } coal_msg_t;

  int coal_tracked[4] = '{0, 1, 3, 4};
  bit coal_model_on;
  bit coal_is_tracked[NUM_VI];
  int coal_vectors[$];
  int coal_vec_thr[NUM_VI];
  coal_msg_t coal_msgs[$];
  int coal_msg_cycles[$];
  int coal_seen_events[NUM_VI];
  int coal_held[NUM_VI];
  int coal_first[NUM_VI];
  int coal_last_event[NUM_VI];
  int coal_thr_due[NUM_VI];
  int coal_time_fires;
  int coal_thr_fires;

  always @(posedge clk) begin
    if (coal_model_on && vec_valid && vec_ready) begin
      coal_msgs.push_back('{cycle: cycle, vector: int'(vec.vi_slot)});
      coal_msg_cycles.push_back(cycle);
    end
  end

  function automatic int coal_msgs_between(int from, int to);
    int n;
    n = 0;
    foreach (coal_msg_cycles[i]) if (coal_msg_cycles[i] >= from && coal_msg_cycles[i] < to) n++;
    return n;
  endfunction

  task automatic coal_model_message(int v, int t);
    int waited;
    int late;
    if (coal_thr_due[v] >= 0) begin
      if (t != coal_thr_due[v]) begin
        fail($sformatf(
             "vector %0d: threshold message at %0d, expected at %0d", v, t, coal_thr_due[v]));
      end
      coal_thr_due[v] = -1;
      coal_thr_fires++;
    end else if (coal_held[v] > 0) begin
      waited = t - coal_first[v];
      late = TIME_UNIT - COAL_LATE +
          coal_msgs_between(coal_first[v] + TIME_UNIT - COAL_EARLY - 2, t);
      if (waited < TIME_UNIT - COAL_EARLY || waited > late) begin
        fail($sformatf(
             "vector %0d: time fire %0d cycles after its first held event, window %0d to %0d",
             v,
             waited,
             TIME_UNIT - COAL_EARLY,
             late
             ));
      end
      coal_held[v] = 0;
      coal_time_fires++;
    end else begin
      fail($sformatf("vector %0d: message at %0d with no event held", v, t));
    end
  endtask

  // The counters read here were written at the rising edge of cycle t, so
  // messages of that cycle are taken before its events, which they cannot cover
  always @(negedge clk) begin
    if (coal_model_on) begin
      int t;
      t = cycle - 1;
      while (coal_msgs.size() > 0) begin
        coal_msg_t m;
        m = coal_msgs.pop_front();
        if (coal_is_tracked[m.vector]) coal_model_message(m.vector, m.cycle);
      end
      foreach (coal_vectors[i]) begin
        int v;
        v = coal_vectors[i];
        while (coal_seen_events[v] < vec_events[v]) begin
          coal_seen_events[v]++;
          coal_last_event[v] = t;
          coal_held[v]++;
          if (coal_held[v] == 1) coal_first[v] = t;
          if (coal_held[v] == coal_vec_thr[v] + 1) begin
            coal_thr_due[v] = t + 1;
            coal_held[v] = 0;
          end
        end
      end
    end
  end

  function automatic bit coal_model_busy();
    foreach (coal_vectors[i]) begin
      if (coal_held[coal_vectors[i]] > 0 || coal_thr_due[coal_vectors[i]] >= 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic coal_model_track(int v, int thr);
    coal_is_tracked[v] = 1'b1;
    coal_vec_thr[v] = thr;
    coal_vectors.push_back(v);
  endtask

  task automatic coal_model_start();
    foreach (coal_tracked[i]) coal_set(coal_tracked[i], COAL_THR, 1);
    wait_quiet("coalescing, model start");
    for (int v = 0; v < NUM_VI; v++) begin
      coal_is_tracked[v] = 1'b0;
      coal_seen_events[v] = vec_events[v];
      coal_held[v] = 0;
      coal_thr_due[v] = -1;
    end
    coal_vectors.delete();
    foreach (coal_tracked[i]) coal_model_track(coal_vec_of(coal_tracked[i]), COAL_THR);
    coal_time_fires = 0;
    coal_thr_fires  = 0;
    coal_model_on   = 1'b1;
  endtask

  task automatic coal_model_stop(string what);
    int stop;
    wait_quiet(what);
    stop = cycle + 2 * TIME_UNIT;
    while (coal_model_busy() && cycle < stop) @(posedge clk);
    wait_cycles(2);
    if (coal_model_busy()) fail($sformatf("%s: held events never fired", what));
    coal_model_on = 1'b0;
  endtask

  // Tracked vectors with THR 2 and TIME 1, and bursts on admin vectors
  task automatic coal_traffic(int length);
    int stop;
    coal_model_start();
    stop = cycle + length;
    while (cycle < stop) begin
      if (chance(5)) begin
        repeat ($urandom_range(30, 5)) send_cpl(40 + 2 * $urandom_range(NUM_FUNC - 1));
      end else begin
        send_cpl(coal_sq_of(coal_tracked[$urandom_range(3)]));
      end
      wait_cycles($urandom_range(6000));
    end
    coal_model_stop("coalescing, traffic");
    if (coal_time_fires == 0 || coal_thr_fires == 0) begin
      fail($sformatf(
           "traffic: %0d time fires and %0d threshold fires, expected some of each",
           coal_time_fires,
           coal_thr_fires
           ));
    end
    $display("tb_cpl_engine: traffic, %0d time fires and %0d threshold fires as predicted",
             coal_time_fires, coal_thr_fires);
  endtask

  // One CQE on an SQ whose B response is held for cycle t. The response
  // queue is read at the falling edge, after the rising edge that filled it.
  task automatic coal_b_at(int sq, int t);
    int cq;
    int found;
    cq = cq_of_sq(slot_t'(sq));
    send_cpl(sq);
    found = -1;
    while (found < 0) begin
      @(negedge clk);
      foreach (b_queue[i]) if (int'(tag_cq[b_queue[i].tag]) == cq) found = i;
    end
    b_queue[found].ready_at = t - 1;
  endtask

  // The event that reaches THR + 1 meets the scan visit that finds the vector
  // due, or a cycle next to it. Only the stimulus reads the scan inside the
  // unit, to time that B response. The model checks the outcome as before.
  task automatic coal_collision(int offset);
    int f;
    int v;
    int due_from;
    int visit;
    int target;
    int events0;
    f = coal_tracked[0];
    v = coal_vec_of(f);
    coal_send(f);
    coal_send(f);
    due_from = coal_first[v] + TIME_UNIT - (NUM_VI + 6);
    while (!(u_dut.u_coal.v2_q && int'(u_dut.u_coal.a2_q) == v)) @(posedge clk);
    visit  = cycle;
    target = visit + ((due_from - visit + NUM_VI - 1) / NUM_VI) * NUM_VI;
    while (cycle < target - 400) @(posedge clk);

    events0 = vec_events[v];
    coal_b_at(coal_sq_of(f), target + offset);
    while (vec_events[v] == events0) @(posedge clk);
    @(posedge clk);
    $display("tb_cpl_engine: collision, event %0d cycles from the due visit, %0d held after it",
             coal_last_event[v] - target, coal_held[v]);
    while (coal_held[v] != 0) coal_send(f);
    while (coal_thr_due[v] >= 0) @(posedge clk);
    wait_quiet("coalescing, collision");
  endtask

  // The scan stalls in the cycle of a prescaler wrap. Vector v is due in S3
  // while the output register holds a message of an admin vector, and v + 1
  // is due in S2 across the wrap. Only the stimulus reads the prescaler and
  // the scan inside the unit, to place the B responses.
  task automatic coal_stall_at_wrap();
    int f;
    int wrap;
    int slot0;
    int target;
    int first;
    int v;
    bit seen;
    f = 14;
    coal_set(f, COAL_NEVER, 1);
    wait_quiet("coalescing, stall setup");
    while (!u_dut.u_coal.tick) @(posedge clk);
    wrap = cycle;
    while (!(u_dut.u_coal.v2_q && u_dut.u_coal.a2_q == '0)) @(posedge clk);
    slot0 = cycle;
    v = -1;
    for (int k = 2; v < 0; k++) begin
      target = wrap + k * TIME_UNIT;
      v = (target - 1 - slot0) % NUM_VI;
      if (v < COAL_FREE_LO || v > COAL_FREE_HI) v = -1;
    end

    create_cq(36, f, 2, 16, v, 1'b1);
    create_sq(36, f, 2, 36);
    create_cq(37, f, 3, 16, v + 1, 1'b1);
    create_sq(37, f, 3, 37);
    reap_en[36] = 1'b1;
    reap_en[37] = 1'b1;
    wait_quiet("coalescing, stall queues");
    coal_model_track(v, COAL_NEVER);
    coal_model_track(v + 1, COAL_NEVER);

    // Half a scan past the first visit that finds each vector due
    first = target - 1 - (TIME_UNIT - (NUM_VI + 6)) - NUM_VI / 2;
    while (cycle < first - 400) @(posedge clk);
    coal_b_at(36, first);
    coal_b_at(37, first + 1);
    while (cycle < target - 400) @(posedge clk);
    coal_b_at(40, target - 1);
    seen = 1'b0;
    while (cycle <= target) begin
      @(posedge clk);
      if (cycle == target && u_dut.u_coal.stall && u_dut.u_coal.tick) seen = 1'b1;
    end
    if (!seen) fail("the scan did not stall in the cycle of a prescaler wrap");
    while (coal_held[v] != 0 || coal_held[v+1] != 0) @(posedge clk);
    $display(
        "tb_cpl_engine: stall at a prescaler wrap, vectors %0d and %0d fired %0d and %0d cycles after their first held events",
        v, v + 1, vec_last_cycle[v] - coal_first[v], vec_last_cycle[v+1] - coal_first[v+1]);
  endtask

  task automatic phase_coalescing();
    pct_vec_ready = 100;
    strict_vec = 1'b0;
    coal_threshold_and_time();
    coal_immediate();
    coal_time_zero();
    coal_after_threshold();
    coal_after_clear();
    coal_phases($urandom_range(TIME_UNIT / 16));
    coal_phases(TIME_UNIT / 16 + $urandom_range(TIME_UNIT / 16));
    coal_traffic(6 * TIME_UNIT);
    coal_model_start();
    for (int offset = -1; offset <= 1; offset++) coal_collision(offset);
    coal_stall_at_wrap();
    coal_model_stop("coalescing, collisions");

    // Back to the reset settings
    for (int f = 0; f < NUM_FUNC; f++) coal_set(f, 0, 0);
    strict_vec = 1'b1;
    set_pressure(70);
  endtask

  // ==========================================================================
  // RAM forwarding and repeated CQ creation
  // ==========================================================================
  // Slots at the top of the slot range, clear of the other phases

  localparam int unsigned FwdCq = NUM_VQ - 8;
  localparam int unsigned FwdSqA = NUM_VQ - 7;
  localparam int unsigned FwdSqB = NUM_VQ - 6;
  localparam int unsigned FwdAdminCq = NUM_VQ - 5;
  localparam int unsigned FwdAdminSq = NUM_VQ - 4;
  localparam int unsigned FwdFunc = NUM_FUNC - 1;

  // Cycles in which a RAM read of the completion engine took its data from a
  // forwarding register or from the write of the same cycle
  int hits_epoch_fwd;
  int hits_gen_fwd;
  int hits_row_live;
  int hits_row_reg;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_gen.epoch_read_q && u_dut.u_gen.epoch_fwd_valid_q
          && (u_dut.u_gen.epoch_fwd_slot_q == u_dut.u_gen.epoch_slot_q))
        hits_epoch_fwd++;
      if (u_dut.u_gen.rel_take_q && u_dut.u_gen.gen_fwd_valid_q && (u_dut.u_gen.gen_fwd_slot_q == u_dut.u_gen.rel_slot_q))
        hits_gen_fwd++;
      if (u_dut.p1_valid_q && u_dut.u_cq.row_we && (u_dut.p2_q.cq == u_dut.p1_q.cq))
        hits_row_live++;
      else if (u_dut.p1_valid_q && u_dut.u_cq.fwd_valid_q && (u_dut.u_cq.fwd_cq_q == u_dut.p1_q.cq))
        hits_row_reg++;
    end
  end

  // No CQE of a deleted SQ is posted after its deletion has passed P2
  bit sq_gone[NUM_VQ];

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.do_post && u_dut.u_cq.post_parked
          && sq_gone[u_dut.p2_park_q.sq_slot])
        fail($sformatf("parked CQE of deleted SQ %0d posted", u_dut.p2_park_q.sq_slot));
      if (u_dut.do_delete_sq) sq_gone[u_dut.p2_q.qevt.slot] = 1'b1;
      if (qevt_valid && qevt.op == QEVT_CREATE_SQ) sq_gone[qevt.slot] = 1'b0;
    end
  end

  task automatic check_sq_gen(int sq, string what);
    if (sq_cq[sq].slot != slot_t'(cq_of_sq(slot_t'(sq))) ||
        int'(sq_cq[sq].gen) != cq_gen_model[cq_of_sq(slot_t'(sq))]) begin
      fail($sformatf("%s: SQ %0d maps to CQ %0d generation %0d, expected %0d generation %0d", what,
                     sq, sq_cq[sq].slot, sq_cq[sq].gen, cq_of_sq(slot_t'(sq)),
                     cq_gen_model[cq_of_sq(slot_t'(sq))]));
    end
  endtask

  // Back-to-back operations on one CQ through every RAM the engine reads a
  // cycle ahead: the row (generation and admin mark), the SQ epochs and the
  // CQ generations of the give-backs
  task automatic phase_b2b();
    int x;
    x = FwdCq;
    hits_epoch_fwd = 0;
    hits_gen_fwd = 0;
    hits_row_live = 0;
    hits_row_reg = 0;

    // Creation of a CQ, then of its SQs and completions in the next cycles
    for (int n = 0; n < 6; n++) begin
      if (n != 0) begin
        delete_sq(FwdSqA, FwdFunc);
        delete_sq(FwdSqB, FwdFunc);
        delete_sq(FwdAdminSq, FwdFunc);
        delete_cq(x, FwdFunc);
        delete_cq(FwdAdminCq, FwdFunc);
        wait_quiet("b2b delete");
      end
      create_cq(x, FwdFunc, 20, 4, x, 1'b1);
      create_sq(FwdSqA, FwdFunc, 20, x);
      create_sq(FwdSqB, FwdFunc, 21, x);
      create_cq(FwdAdminCq, FwdFunc, 0, 8, FwdAdminCq, 1'b1);
      create_sq(FwdAdminSq, FwdFunc, 0, FwdAdminCq);
      reap_en[x] = 1'b1;
      reap_en[FwdAdminCq] = 1'b1;
      wait_quiet("b2b create");
      check_sq_gen(FwdSqA, "create then SQ");
      check_sq_gen(FwdSqB, "create then SQ");
      check_sq_gen(FwdAdminSq, "admin create then SQ");
      pct_cpl_valid = 100;
      for (int c = 0; c < 12; c++) send_cpl((c % 4 < 2) ? FwdAdminSq : FwdSqA);
      wait_quiet("b2b completions");
      set_pressure(70);
    end

    // A release chain and the deletion of one of its SQs, swept over the
    // distance between the head update and the deletion
    pct_cpl_valid = 100;
    head_now = 1'b1;
    for (int d = 0; d < 16; d++) begin
      int written;
      reap_en[x] = 1'b0;
      if (d != 0) create_sq(FwdSqA, FwdFunc, 20, x);
      wait_quiet("b2b sweep setup");
      written = cqs[x].written;
      for (int c = 0; c < 3 - (cqs[x].written - cqs[x].reaped); c++) send_cpl(FwdSqB);
      while (cpl_queue.size() > 0 || cpl_valid) @(posedge clk);
      wait_cycles(40);
      for (int c = 0; c < 6; c++) send_cpl((c % 3 == 0) ? FwdSqB : FwdSqA);
      while (cpl_queue.size() > 0 || cpl_valid) @(posedge clk);
      wait_cycles(40);
      begin
        cq_head_evt_t h;
        int base;
        base = cycle + 4;
        cqs[x].reaped = cqs[x].written;
        h.slot = slot_t'(x);
        h.head = qptr_t'(cqs[x].reaped % cqs[x].entries);
        head_hold_until = base;
        qevt_hold_until = base + d / 2;
        head_queue.push_back(h);
        delete_sq(FwdSqA, FwdFunc);
      end
      wait_cycles(100);
      head_hold_until = 0;
      qevt_hold_until = 0;
      reap_en[x] = 1'b1;
      wait_quiet("b2b sweep");
    end
    head_now = 1'b0;
    set_pressure(70);
    create_sq(FwdSqA, FwdFunc, 20, x);
    wait_quiet("b2b end");
    $display("tb_cpl_engine: forwarding hits: epoch %0d, generation %0d, row %0d and %0d",
             hits_epoch_fwd, hits_gen_fwd, hits_row_live, hits_row_reg);
    if (hits_epoch_fwd == 0) fail("no epoch read took the forwarded write");
    if (hits_row_live == 0 || hits_row_reg == 0) fail("a row forwarding path was not taken");
    check_rooms("b2b");
  endtask

  // A give-back placed k cycles from the creation of its CQ slot, for k
  // from -3 to 4. It names the CQ deleted before, whose charge it may leave
  // only before the creation sets the charge to 0. A grant into the new CQ
  // follows 5 cycles after the creation.
  task automatic give_back_at(int k, bit charged);
    int x;
    int gen_old;
    int base;
    x = FwdCq;
    gen_old = cq_gen_model[x];
    grant_into(x, 16);
    check_rooms("give-back setup");
    delete_sq(FwdSqA, FwdFunc);
    delete_sq(FwdSqB, FwdFunc);
    delete_cq(x, FwdFunc);
    wait_quiet("give-back delete");
    base = cycle + 6;
    qevt_hold_until = base;
    rel_hold_until = base + k;
    charge_hold_until = base + 5;
    create_cq(x, FwdFunc, 20, 4, x, 1'b1);
    send_release(x, gen_old, FwdFunc, MAX_BURST_SQE, charged);
    send_charge(x, FwdFunc, 6);
    wait_cycles(20);
    qevt_hold_until = 0;
    rel_hold_until = 0;
    charge_hold_until = 0;
    create_sq(FwdSqA, FwdFunc, 20, x);
    create_sq(FwdSqB, FwdFunc, 21, x);
    check_rooms($sformatf("give-back %0d cycles from the creation", k));
    if (charge_of(x) != 6) fail($sformatf("model charge %0d, expected 6", charge_of(x)));
    check_sq_gen(FwdSqA, "give-back");
    // The new CQ's own reservations given back, then its completions
    send_release(x, cq_gen_model[x], FwdFunc, 6);
    check_rooms("give-back of the new CQ");
    if (u_dut.u_charge.charge_q[x] != '0) fail("charge of the new CQ not back to 0");
  endtask

  task automatic phase_give_back();
    hits_gen_fwd = 0;
    create_cq(FwdCq, FwdFunc, 20, 4, FwdCq, 1'b1);
    create_sq(FwdSqA, FwdFunc, 20, FwdCq);
    create_sq(FwdSqB, FwdFunc, 21, FwdCq);
    reap_en[FwdCq] = 1'b1;
    wait_quiet("give-back setup");
    // The fetch unit uncharges a give-back that it still offers at the
    // creation, so only one taken in or before that cycle is charged
    for (int k = -3; k <= 4; k++) give_back_at(k, k <= 0);
    give_back_at(-1, 1'b0);
    give_back_at(2, 1'b1);

    // An uncharged give-back of the CQ now in the slot leaves its charge
    grant_into(FwdCq, 16);
    send_release(FwdCq, cq_gen_model[FwdCq], FwdFunc, MAX_BURST_SQE, 1'b0);
    check_rooms("uncharged give-back");
    if (int'(u_dut.u_charge.charge_q[FwdCq]) != 16)
      fail($sformatf("charge %0d after an uncharged give-back, expected 16",
                     u_dut.u_charge.charge_q[FwdCq]));
    send_release(FwdCq, cq_gen_model[FwdCq], FwdFunc, MAX_BURST_SQE, 1'b1);
    send_release(FwdCq, cq_gen_model[FwdCq], FwdFunc, MAX_BURST_SQE, 1'b1);
    check_rooms("charged give-backs");
    if (u_dut.u_charge.charge_q[FwdCq] != '0) fail("charge not back to 0 after its give-backs");
    $display("tb_cpl_engine: give-backs that took the forwarded generation: %0d", hits_gen_fwd);
    if (hits_gen_fwd == 0) fail("no give-back took the forwarded generation");
  endtask

  // One CQ slot created and deleted over and over, past the wrap of its
  // generation, with completions, parking, head updates, grants and
  // give-backs of the current and of earlier generations in between
  task automatic phase_cq_cycle();
    int x;
    int gens[$];
    x = FwdCq;
    for (int n = 0; n < 10; n++) begin
      create_cq(x, FwdFunc, 20 + n % 3, 4 + 4 * (n % 2), x, n % 2);
      create_sq(FwdSqA, FwdFunc, 20, x);
      create_sq(FwdSqB, FwdFunc, 21, x);
      reap_en[x] = (n % 3 != 0);
      wait_quiet("cycle create");
      check_sq_gen(FwdSqA, "created again");
      check_sq_gen(FwdSqB, "created again");
      gens.push_back(cq_gen_model[x]);
      grant_into(x, 12);
      for (int c = 0; c < 10; c++) send_cpl((c % 2 == 0) ? FwdSqA : FwdSqB);
      while (cpl_queue.size() > 0 || cpl_valid) @(posedge clk);
      // Give-backs of this and of earlier generations in the slot. Those of
      // earlier CQs were uncharged by the creations since, and the generation
      // of one four creations back is the slot's own again.
      foreach (gens[g]) send_release(x, gens[g], FwdFunc, 2, g == gens.size() - 1);
      check_rooms($sformatf("cycle %0d traffic", n));
      reap_en[x] = 1'b1;
      wait_quiet("cycle reap");
      check_rooms($sformatf("cycle %0d reaped", n));
      delete_sq(FwdSqA, FwdFunc);
      delete_sq(FwdSqB, FwdFunc);
      delete_cq(x, FwdFunc);
      wait_quiet("cycle delete");
    end
    create_cq(x, FwdFunc, 20, 4, x, 1'b1);
    create_sq(FwdSqA, FwdFunc, 20, x);
    create_sq(FwdSqB, FwdFunc, 21, x);
    wait_quiet("cycle end");
    check_rooms("cycle end");
  endtask

  // Completions of an SQ that arrive after its deletion has started are
  // dropped, and those taken before it are written or discarded with the
  // parked CQEs. The SQ is created again after each deletion.
  task automatic phase_delete_late();
    int drops_before;
    create_cq(FwdCq, FwdFunc, 20, 8, FwdCq, 1'b1);
    create_sq(FwdSqA, FwdFunc, 20, FwdCq);
    create_sq(FwdSqB, FwdFunc, 21, FwdCq);
    reap_en[FwdCq] = 1'b1;
    wait_quiet("late delete setup");
    drops_before = drop_count;
    for (int d = 0; d < 8; d++) begin
      pct_cpl_valid = 100;
      for (int n = 0; n < 12; n++) send_cpl((n % 3 == 0) ? FwdSqB : FwdSqA);
      wait_cycles(d);
      delete_sq(FwdSqA, FwdFunc);
      wait_quiet("late delete");
      create_sq(FwdSqA, FwdFunc, 20, FwdCq);
      for (int n = 0; n < 4; n++) send_cpl(FwdSqA);
      wait_quiet("late delete, SQ created again");
    end
    set_pressure(70);
    $display("tb_cpl_engine: %0d completions dropped after the deletion of their SQ",
             drop_count - drops_before);
    if (drop_count == drops_before) fail("no completion arrived after the deletion of its SQ");
    check_rooms("late delete");
  endtask

  // One SQ slot deleted and created again 20 times, more than its epoch
  // counts, each time with CQEs of the SQ parked among CQEs of a second SQ
  // on a full CQ that is not reaped. Every deletion must free exactly the
  // parked CQEs of its SQ, and the others are written in order at the end.
  localparam int unsigned EpochRounds = 20;

  task automatic phase_delete_cycle();
    int freed;
    create_cq(FwdCq, FwdFunc, 20, 4, FwdCq, 1'b1);
    create_sq(FwdSqA, FwdFunc, 20, FwdCq);
    create_sq(FwdSqB, FwdFunc, 21, FwdCq);
    reap_en[FwdCq] = 1'b0;
    wait_quiet("delete cycle setup");
    for (int n = 0; n < 3; n++) send_cpl(FwdSqB);
    while (cqs[FwdCq].written < 3) @(posedge clk);
    for (int r = 0; r < EpochRounds; r++) begin
      send_cpl(FwdSqA);
      if (r % 4 == 0) send_cpl(FwdSqB);
      send_cpl(FwdSqA);
      while (cpl_queue.size() > 0 || cpl_valid) @(posedge clk);
      wait_cycles(50);
      cq_parked_sure[FwdCq] = cq_exp[FwdCq].size();
      freed = outstanding;
      delete_sq(FwdSqA, FwdFunc);
      wait_cycles(100);
      if (outstanding != freed - 2) begin
        fail($sformatf("deletion %0d of SQ %0d freed %0d parked tags, expected 2", r, FwdSqA,
                       freed - outstanding));
      end
      cq_parked_sure[FwdCq] = 0;
      create_sq(FwdSqA, FwdFunc, 20, FwdCq);
      while (qevt_queue.size() > 0 || qevt_want) @(posedge clk);
    end
    reap_en[FwdCq] = 1'b1;
    wait_quiet("delete cycle");
    check_rooms("delete cycle");
  endtask

  // A new parking cap under a completion offered in every cycle. The walk
  // that applies it must end within 9 x NUM_VQ cycles of its start, and the
  // rooms must then follow the new cap.
  task automatic phase_walk();
    int start;
    int stop;
    int busy;
    int walks;
    for (int c = 0; c < 8; c++) begin
      create_cq(NUM_VQ - 40 + c, FwdFunc, 30 + c, 16, NUM_VQ - 40 + c, 1'b1);
      reap_en[NUM_VQ-40+c] = 1'b1;
    end
    wait_quiet("walk setup");
    set_pressure(100);
    reap_pct = 30;
    walks = 0;
    fork
      for (int n = 0; n < 3000; n++) begin
        int f;
        f = $urandom_range(NUM_FUNC - 1);
        send_cpl(40 + 2 * f + $urandom_range(1), chance(5));
      end
      for (int w = 0; w < 4; w++) begin
        while (cpl_queue.size() < 40) @(posedge clk);
        park_cap_cfg.func <= func_t'(FwdFunc);
        park_cap_cfg.cap <= park_cnt_t'((w % 2 == 0) ? 3 : NUM_TAGS / 4);
        park_cap_cfg_valid <= 1'b1;
        @(posedge clk);
        park_cap_cfg_valid <= 1'b0;
        cap_model[FwdFunc] = (w % 2 == 0) ? 3 : NUM_TAGS / 4;
        while (!u_dut.u_walk.walk_active_q) @(posedge clk);
        start = cycle;
        busy  = 0;
        while (u_dut.u_walk.walk_active_q && cycle - start <= 10 * NUM_VQ) begin
          @(posedge clk);
          if (cpl_valid) busy++;
        end
        stop = cycle;
        walks++;
        $display("tb_cpl_engine: cap walk of %0d cycles, completion offered in %0d of them",
                 stop - start, busy);
        if (stop - start > 9 * NUM_VQ)
          fail($sformatf("cap walk took %0d cycles, bound %0d", stop - start, 9 * NUM_VQ));
        if (busy * 10 < (stop - start) * 9)
          fail("completions were not offered in nine cycles of ten during the walk");
      end
    join
    set_pressure(70);
    wait_quiet("walk");
    check_rooms("after the cap walks");
    if (walks != 4) fail("not every cap walk was seen");
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  initial begin
    string test;
    int count;

    cycle = 0;
    errors = 0;
    outstanding = 0;
    next_tag = 0;
    next_cid = 0;
    cqe_count = 0;
    drop_count = 0;
    fatal_count = 0;
    evt_cqe_err_count = 0;
    strict_vec = 1'b1;
    last_progress = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      tag_state[t]  = T_FREE;
      tag_queued[t] = 1'b0;
      tag_error[t]  = 1'b0;
    end
    for (int q = 0; q < NUM_VQ; q++) begin
      sqs[q] = '{default: 0};
      cqs[q] = '{default: 0};
      chead_of[q] = '0;
      reap_en[q] = 1'b0;
      error_cq[q] = 1'b0;
      cq_parked_sure[q] = 0;
    end
    for (int v = 0; v < NUM_VI; v++) begin
      vec_events[v]  = 0;
      vec_pending[v] = 0;
      vec_count[v]   = 0;
    end
    if (!$value$plusargs("HN_MAX_IDLE=%d", watchdog_limit)) watchdog_limit = 5 * TIME_UNIT;
    if (!$value$plusargs("HN_MAX_CYCLES=%d", max_cycles)) max_cycles = 3000000;
    if (!$value$plusargs("HN_CPLS=%d", count)) count = 4000;
    if (!$value$plusargs("HN_TEST=%s", test)) test = "all";
    set_pressure(70);

    fence = '0;
    cpl = '0;
    cpl_valid = 1'b0;
    qevt = '0;
    qevt_want = 1'b0;
    cq_head = '0;
    cq_head_valid = 1'b0;
    aw_ready = 1'b0;
    w_ready = 1'b0;
    b = '0;
    b_valid = 1'b0;
    tag_free_ready = 1'b0;
    vec_ready = 1'b0;
    coal_cfg = '0;
    coal_cfg_valid = 1'b0;
    coal_vec_cfg = '0;
    coal_vec_cfg_valid = 1'b0;
    park_cap_cfg = '0;
    park_cap_cfg_valid = 1'b0;
    charge = '0;
    charge_valid = 1'b0;
    rsv_rel = '0;
    rsv_rel_cq = '0;
    rsv_rel_charged = 1'b0;
    rsv_rel_valid = 1'b0;
    tag_cfg = '0;
    tag_cfg_valid = 1'b0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      cap_model[f]  = NUM_TAGS / 4;
      half_model[f] = (NUM_TAGS - 10) / 2;
    end
    evt_ready = 1'b0;
    qevt_hold_until = 0;
    charge_hold_until = 0;
    rel_hold_until = 0;
    head_hold_until = 0;
    head_now = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (!(cpl_ready && qevt_ready)) @(posedge clk);
    last_progress = cycle;
    $display("tb_cpl_engine: ready at cycle %0d", cycle);

    phase_setup();
    if (test == "traffic" || test == "all") begin
      phase_random(count);
      set_pressure(40);
      phase_random(count / 4);
      set_pressure(70);
      phase_shared(count / 8);
      phase_full_cq();
      phase_head_sweep();
      phase_fence();
      phase_write_error();
      set_pressure(95);
      phase_random(count / 4);
    end
    if (test == "fence_write" || test == "all") begin
      phase_fence_queued();
      phase_random(count / 8);
    end
    if (test == "delete" || test == "all") begin
      phase_delete_sq();
      phase_random(count / 8);
    end
    if (test == "cap" || test == "all") begin
      phase_park_cap();
      phase_random(count / 8);
    end
    if (test == "b2b" || test == "all") begin
      phase_b2b();
      phase_random(count / 8);
    end
    if (test == "give_back" || test == "all") begin
      phase_give_back();
      phase_random(count / 8);
    end
    if (test == "cq_cycle" || test == "all") begin
      phase_cq_cycle();
      phase_random(count / 8);
    end
    if (test == "delete_late" || test == "all") begin
      phase_delete_late();
      phase_random(count / 8);
    end
    if (test == "delete_cycle" || test == "all") begin
      phase_delete_cycle();
      phase_random(count / 8);
    end
    if (test == "walk" || test == "all") begin
      phase_walk();
      phase_random(count / 8);
    end
    if (test == "coalescing" || test == "all") begin
      phase_coalescing();
      phase_random(count / 8);
    end

    // End of test
    wait_quiet("end");
    check_vectors("end");
    check_rooms("end");
    for (int q = 0; q < NUM_VQ; q++) begin
      if (cq_exp[q].size() != 0)
        fail($sformatf("CQ %0d has %0d CQEs never written", q, cq_exp[q].size()));
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (tag_state[t] != T_FREE)
        fail($sformatf("tag %0d never freed (state %0d)", t, tag_state[t]));
    end
    if (b_queue.size() != 0 || aw_queue.size() != 0 || w_queue.size() != 0)
      fail("CQE writes left open");
    if (!idle) fail("idle_o low at the end");
    $display("tb_cpl_engine: %0d CQEs written, %0d dropped, %0d errors", cqe_count, drop_count,
             errors);
    finish_test();
  end

endmodule
