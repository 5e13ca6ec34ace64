// ============================================================================
// tb_msix.sv : MSI-X unit testbench
// ============================================================================

`include "hn_assert.svh"

module tb_msix;
  import hn_pkg::*;
  import hn_regs_pkg::*;

  localparam int unsigned NUM_FUNC = 4;
  localparam int unsigned NUM_VI = 16;
  localparam int unsigned PBA_QWORDS = (1 << QID_W) / 64;
  localparam int unsigned FAIL_LIMIT = 1;

  // Interface section 4: "Each request can therefore also wait for one step
  // of a clear, a scan or an initialization, 4 cycles at most"
  localparam int unsigned STEP_CYCLES = 4;
  localparam int unsigned STEPS_PER_WAIT = 1;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                clk;
  logic                rst_n;

  msix_bar_req_t       bar_req;
  logic                bar_req_valid;
  logic                bar_req_ready;
  msix_bar_rsp_t       bar_rsp;
  logic                bar_rsp_valid;
  map_req_t            vi_req;
  logic                vi_req_valid;
  logic                vi_req_ready;
  map_rsp_t            vi_rsp;
  slot_t               vi_init_slot;
  logic                vi_init_valid;
  logic                vi_init_ready;
  func_t               func_reset;
  logic                func_reset_valid;
  logic                func_reset_ready;
  vec_evt_t            vec;
  logic                vec_valid;
  logic                vec_ready;
  logic [NUM_FUNC-1:0] enable;
  logic [NUM_FUNC-1:0] fmask;
  logic [NUM_FUNC-1:0] fence;
  logic                msg_valid;
  logic                msg_ready;
  func_t               msg_func;
  logic [        63:0] msg_addr;
  logic [        31:0] msg_data;
  logic                idle;

  hn_msix #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_VI  (NUM_VI)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .bar_req_i         (bar_req),
      .bar_req_valid_i   (bar_req_valid),
      .bar_req_ready_o   (bar_req_ready),
      .bar_rsp_o         (bar_rsp),
      .bar_rsp_valid_o   (bar_rsp_valid),
      .vi_req_o          (vi_req),
      .vi_req_valid_o    (vi_req_valid),
      .vi_req_ready_i    (vi_req_ready),
      .vi_rsp_i          (vi_rsp),
      .vi_init_slot_i    (vi_init_slot),
      .vi_init_valid_i   (vi_init_valid),
      .vi_init_ready_o   (vi_init_ready),
      .func_reset_i      (func_reset),
      .func_reset_valid_i(func_reset_valid),
      .func_reset_ready_o(func_reset_ready),
      .vec_i             (vec),
      .vec_valid_i       (vec_valid),
      .vec_ready_o       (vec_ready),
      .cfg_msix_enable_i (enable),
      .cfg_msix_fmask_i  (fmask),
      .func_fence_i      (fence),
      .msg_valid_o       (msg_valid),
      .msg_ready_i       (msg_ready),
      .msg_func_o        (msg_func),
      .msg_addr_o        (msg_addr),
      .msg_data_o        (msg_data),
      .idle_o            (idle)
  );

  int max_cycles;
  int watchdog_limit;
  int last_progress;

  `include "hn_unit_util.svh"

  // ==========================================================================
  // Model state
  // ==========================================================================

  typedef struct {
    func_t       func;
    logic [63:0] addr;
    logic [31:0] data;
    bit          droppable;
  } msg_exp_t;

  typedef struct {
    int func;
    bit enable;
    bit fmask;
    bit fence;
  } cfg_req_t;

  typedef struct {
    int slot;
    int func;
  } grow_t;

  // Table, masks and pending bits by slot
  logic     [63:0] m_addr     [NUM_VI];
  logic     [31:0] m_data     [NUM_VI];
  bit              m_mask     [NUM_VI];
  bit              m_pend     [NUM_VI];
  bit              m_cand     [NUM_VI];
  int              m_owner    [NUM_VI];

  // VI map
  int              count      [NUM_FUNC];
  int              vmap       [NUM_FUNC] [64];
  int              free_slots [$];

  // Messages that must leave, in FIFO order, and pending vectors that a scan
  // must send exactly once, in any order against them
  msg_exp_t        exp_q      [$];
  int              cand_count [NUM_FUNC];

  bit              in_reset   [NUM_FUNC];
  int              writes_open[NUM_FUNC];
  bit              touched    [NUM_FUNC];
  logic [NUM_FUNC-1:0] open_d;
  logic [NUM_FUNC-1:0] fence_d;

  // Stimulus queues and modes
  msix_bar_req_t   bar_todo   [$];
  vec_evt_t        vec_todo   [$];
  grow_t           grow_q     [$];
  cfg_req_t        cfg_q      [$];
  int              reset_q    [$];
  int              init_func;
  int              bar_gap_max;
  int              bar_gap;
  int              bar_pipe_pct;
  bit              bar_after_rsp;
  bit              bar_wait_rsp;
  int              init_gap_max;
  int              init_gap;
  int              lookup_wait_pct;
  int              msg_ready_pct;
  bit              random_bar;
  bit              random_vec;
  int              vec_pct;
  bit              random_cfg;
  bit              random_reset;
  bit              slot_churn;

  // BAR request in service
  bit              svc_busy;
  msix_bar_req_t   svc_req;
  bit              svc_hit    [$];
  int              svc_slot   [$];
  int              svc_qid    [$];
  bit              svc_bit    [$];
  bit              svc_unsure [$];
  bit              lk_due;
  bit              lk_bar;
  bit              lk_hit;
  int              lk_slot;
  int              lk_qid;
  bit              lk_gap_due;
  bit              lk_wait_d;

  // Waits of a BAR request
  int              lat_wait;
  int              lat_steps;
  int              lat_slot_steps;
  int              lat_excuse;
  int              lat_msg_wait;
  int              lat_msg_open;
  int              lat_worst;
  int              lat_measured;

  // Counts
  int              bar_done;
  int              msgs_direct;
  int              msgs_scan;
  int              msgs_dropped;
  int              vec_taken;
  int              vec_merged;
  int              slot_takes;
  int              resets_done;
  int              walk_lookups;
  int              bar_waited_slot;
  int              bar_waited_walk;
  int              pba_unsure_bits;

  `HN_UNIT_WATCHDOG($sformatf("%0d requests queued, %0d messages expected", bar_todo.size(),
                              exp_q.size()), )

  logic [NUM_FUNC-1:0] open_cur;

  assign open_cur = enable & ~fmask;

  function automatic bit vec_in_flight(int f);
    return vec_valid && int'(vec.func) == f;
  endfunction

  function automatic bit cfg_pending(int f);
    foreach (cfg_q[i]) if (cfg_q[i].func == f) return 1'b1;
    foreach (reset_q[i]) if (reset_q[i] == f) return 1'b1;
    return 1'b0;
  endfunction

  // A function whose pending bits the unit may change unseen takes no event
  // or table write, so the model stays exact
  function automatic bit can_event(int f);
    return count[f] > 0 && !in_reset[f] && cand_count[f] == 0 && !touched[f] && !cfg_pending(f);
  endfunction

  function automatic bit can_write(int f);
    return !in_reset[f] && cand_count[f] == 0 && !fence[f] && !touched[f] && !cfg_pending(f);
  endfunction

  function automatic bit can_change(int f);
    return !in_reset[f] && cand_count[f] == 0 && writes_open[f] == 0 && !vec_in_flight(f);
  endfunction

  function automatic int func_limit(int f);
    return (f == 0) ? NUM_VI : int'(VF_MAX_VI);
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================

  task automatic push_msg(int f, int s);
    msg_exp_t m;
    m.func = func_t'(f);
    m.addr = m_addr[s];
    m.data = m_data[s];
    m.droppable = 1'b0;
    exp_q.push_back(m);
  endtask

  task automatic match_message();
    int i;
    bit found;
    found = 1'b0;
    last_progress = cycle;
    for (i = 0; i < exp_q.size(); i++) begin
      if (exp_q[i].func == msg_func && exp_q[i].addr == msg_addr && exp_q[i].data == msg_data) begin
        found = 1'b1;
        break;
      end
      if (!exp_q[i].droppable) break;
    end
    if (found) begin
      repeat (i) begin
        exp_q.pop_front();
        msgs_dropped++;
      end
      exp_q.pop_front();
      msgs_direct++;
      return;
    end
    for (int s = 0; s < NUM_VI; s++) begin
      if (m_cand[s] && m_owner[s] == int'(msg_func) && m_addr[s] == msg_addr
          && m_data[s] == msg_data) begin
        m_cand[s] = 1'b0;
        m_pend[s] = 1'b0;
        cand_count[m_owner[s]]--;
        msgs_scan++;
        return;
      end
    end
    if (exp_q.size() != 0) begin
      fail($sformatf("message func %0d addr %h data %h, expected func %0d addr %h data %h",
                     msg_func, msg_addr, msg_data, exp_q[0].func, exp_q[0].addr, exp_q[0].data));
    end else begin
      fail($sformatf("unexpected message func %0d addr %h data %h", msg_func, msg_addr,
                     msg_data));
    end
  endtask

  task automatic take_lookup();
    int f;
    int q;
    f = int'(vi_req.func);
    q = int'(vi_req.qid);
    lk_qid = q;
    lk_hit = f < NUM_FUNC && q < 64 && q < count[f];
    lk_slot = lk_hit ? vmap[f][q] : 0;
    lk_due = 1'b1;
    lk_bar = svc_busy;
    lk_gap_due = 1'b1;
    vi_rsp <= '{hit: lk_hit, slot: slot_t'(lk_slot)};
    if (f >= NUM_FUNC) fail($sformatf("lookup of function %0d", f));
    if (svc_busy) begin
      if (vi_req.func != svc_req.func) begin
        fail($sformatf("lookup of function %0d during a BAR access of function %0d", f,
                       svc_req.func));
      end
      if (!svc_req.qaddr[14] && q != int'(svc_req.qaddr[13:4])) begin
        fail($sformatf("table access of vector %0d looked up vector %0d", svc_req.qaddr[13:4], q));
      end
      if (svc_req.qaddr[14] && q != int'(svc_req.qaddr[13:3]) * 64 + svc_qid.size()) begin
        fail($sformatf("PBA walk looked up vector %0d out of order", q));
      end
    end else begin
      walk_lookups++;
    end
  endtask

  // Pending bit as the unit reads it in the cycle of a lookup response
  task automatic capture_lookup();
    bit unsure;
    unsure = 1'b0;
    if (lk_hit && m_pend[lk_slot]) begin
      unsure = m_cand[lk_slot] || in_reset[m_owner[lk_slot]];
    end
    svc_hit.push_back(lk_hit);
    svc_slot.push_back(lk_slot);
    svc_qid.push_back(lk_qid);
    svc_bit.push_back(lk_hit && m_pend[lk_slot]);
    svc_unsure.push_back(unsure);
  endtask

  task automatic check_response();
    logic [63:0] expect_data;
    logic [63:0] unsure_bits;
    int s;
    int f;
    expect_data = '0;
    unsure_bits = '0;
    f = int'(svc_req.func);
    last_progress = cycle;
    if (!svc_busy) begin
      fail("BAR response without a request");
      return;
    end
    if (!svc_req.qaddr[14]) begin
      if (svc_hit.size() != 1) begin
        fail($sformatf("table access made %0d lookups", svc_hit.size()));
      end else if (svc_hit[0]) begin
        s = svc_slot[0];
        if (svc_req.write) begin
          apply_write(s);
        end else begin
          expect_data = svc_req.qaddr[3] ? {31'b0, m_mask[s], m_data[s]} : m_addr[s];
        end
      end
    end else if (!svc_req.write && int'(svc_req.qaddr[13:3]) < PBA_QWORDS) begin
      if (svc_hit.size() == 0) begin
        // The PBA of a function under its clear reads 0 without a walk
        if (!in_reset[f]) fail("PBA read answered without a walk outside a function reset");
      end
      foreach (svc_hit[i]) begin
        if (i >= 64) begin
          fail("PBA walk longer than a qword");
          break;
        end
        if (!svc_hit[i]) begin
          if (i != svc_hit.size() - 1) fail("PBA walk went on after a miss");
          break;
        end
        expect_data[i] = svc_bit[i];
        unsure_bits[i] = svc_unsure[i];
      end
      if (svc_hit.size() != 0 && svc_hit[svc_hit.size()-1] && svc_hit.size() != 64) begin
        fail($sformatf("PBA walk stopped after %0d hits", svc_hit.size()));
      end
      for (int i = 0; i < 64; i++) if (unsure_bits[i]) pba_unsure_bits++;
    end else if (svc_hit.size() != 0) begin
      fail("PBA write or undefined offset made lookups");
    end
    if (!svc_req.write && (bar_rsp & ~unsure_bits) != (expect_data & ~unsure_bits)) begin
      fail($sformatf("BAR read func %0d qaddr %h: data %h, expected %h (unsure %h)", f,
                     {svc_req.qaddr, 3'b0}, bar_rsp, expect_data, unsure_bits));
    end
    if (svc_req.write) writes_open[f]--;
    if (bar_wait_rsp) begin
      bar_wait_rsp = 1'b0;
      bar_gap = $urandom_range(bar_gap_max);
    end
    svc_busy = 1'b0;
    bar_done++;
  endtask

  // The write lands in the cycle before its response, with the inputs of that cycle
  task automatic apply_write(int s);
    logic [63:0] old_qword;
    logic [63:0] new_qword;
    int f;
    f = int'(svc_req.func);
    old_qword = svc_req.qaddr[3] ? {31'b0, m_mask[s], m_data[s]} : m_addr[s];
    for (int b = 0; b < 8; b++) begin
      new_qword[8*b+:8] = svc_req.strb[b] ? svc_req.wdata[8*b+:8] : old_qword[8*b+:8];
    end
    if (svc_req.qaddr[3]) begin
      m_data[s] = new_qword[31:0];
      m_mask[s] = new_qword[32+MSIX_VCTRL_MASK_BIT];
    end else begin
      m_addr[s] = {new_qword[63:32], new_qword[31:0] & MSIX_ADDR_LO_WMASK};
    end
    if (!m_mask[s] && m_pend[s] && open_d[f] && !fence_d[f]) begin
      push_msg(f, s);
      m_pend[s] = 1'b0;
    end
  endtask

  task automatic take_event();
    int f;
    int s;
    f = int'(vec.func);
    s = int'(vec.vi_slot);
    vec_taken++;
    if (m_owner[s] != f) fail($sformatf("event on slot %0d of function %0d", s, f));
    if (in_reset[f] || m_cand[s]) fail("event taken while the model cannot follow it");
    if (fence[f]) return;
    if (!m_mask[s] && !m_pend[s] && open_cur[f]) begin
      push_msg(f, s);
    end else begin
      if (m_pend[s]) vec_merged++;
      m_pend[s] = 1'b1;
    end
  endtask

  task automatic take_slot();
    int s;
    s = int'(vi_init_slot);
    vmap[init_func][count[init_func]] = s;
    count[init_func]++;
    m_owner[s] = init_func;
    m_addr[s] = '0;
    m_data[s] = '0;
    m_mask[s] = 1'b1;
    m_pend[s] = 1'b0;
    if (m_cand[s]) fail("slot given again while a scan must send it");
    slot_takes++;
  endtask

  task automatic take_reset();
    int f;
    f = int'(func_reset);
    for (int v = 0; v < count[f]; v++) m_pend[vmap[f][v]] = 1'b0;
    in_reset[f] = 1'b0;
    resets_done++;
    last_progress = cycle;
  endtask

  // A rise of MSI-X Enable or fall of Function Mask starts a scan, which
  // must send every pending vector of the function that is unmasked
  task automatic open_rises();
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (open_cur[f] && !open_d[f] && !fence[f]) begin
        for (int v = 0; v < count[f]; v++) begin
          if (m_pend[vmap[f][v]] && !m_mask[vmap[f][v]]) begin
            m_cand[vmap[f][v]] = 1'b1;
            cand_count[f]++;
          end
        end
      end
    end
  endtask

  // ==========================================================================
  // Waits of BAR requests
  // ==========================================================================
  // Counted from the first cycle that a request is valid and no request
  // ahead is in service, up to its acceptance. Lookup waits and the wait for
  // one message to leave on a second scan try are counted apart, as the
  // specification does.

  task automatic track_wait(bit in_service);
    bit slot_take;
    bit lookup_start;
    if (!bar_req_valid || in_service) return;
    if (bar_req_ready) begin
      lat_excuse += lat_msg_wait;
      lat_measured++;
      if (lat_wait - lat_excuse > lat_worst) lat_worst = lat_wait - lat_excuse;
      if (lat_steps > STEPS_PER_WAIT) begin
        fail($sformatf("BAR request waited for %0d internal steps (%0d slot takes), bound %0d",
                       lat_steps, lat_slot_steps, STEPS_PER_WAIT));
      end
      if (lat_wait > STEP_CYCLES + lat_excuse) begin
        fail($sformatf("BAR request waited %0d cycles, bound %0d + %0d", lat_wait, STEP_CYCLES,
                       lat_excuse));
      end
      if (lat_steps == 1 && lat_slot_steps == 1) bar_waited_slot++;
      if (lat_steps == 1 && lat_slot_steps == 0) bar_waited_walk++;
      lat_wait = 0;
      lat_steps = 0;
      lat_slot_steps = 0;
      lat_excuse = 0;
      lat_msg_open = 0;
      lat_msg_wait = 0;
      return;
    end
    lat_wait++;
    slot_take = vi_init_valid && vi_init_ready;
    lookup_start = vi_req_valid && !lk_wait_d;
    if (slot_take) lat_slot_steps++;
    if (slot_take || lookup_start) lat_steps++;
    if (vi_req_valid && !vi_req_ready) lat_excuse++;
    // Only the last stall of the message port that ended in a message can
    // hold a second scan try. An earlier one falls within the step, and one
    // still open holds nothing, because the try ends only with a message.
    if (msg_valid && !msg_ready) begin
      lat_msg_open++;
    end else if (lat_msg_open != 0 && msg_valid && msg_ready) begin
      lat_msg_wait = lat_msg_open + 1;
      lat_msg_open = 0;
    end
  endtask

  // ==========================================================================
  // Monitor
  // ==========================================================================

  task automatic monitor();
    bit in_service;
    in_service = svc_busy;

    if (lk_gap_due) begin
      lk_gap_due = 1'b0;
      if (vi_req_valid) fail("lookup valid in the cycle after an acceptance");
    end
    if (lk_due) begin
      lk_due = 1'b0;
      if (lk_bar) capture_lookup();
    end

    if (msg_valid && msg_ready) match_message();
    foreach (exp_q[i]) if (fence[int'(exp_q[i].func)]) exp_q[i].droppable = 1'b1;

    if (vi_req_valid && vi_req_ready) begin
      take_lookup();
    end else begin
      vi_rsp <= '{hit: 1'($urandom), slot: slot_t'($urandom)};
    end

    if (bar_rsp_valid) check_response();
    track_wait(in_service);
    if (bar_req_valid && bar_req_ready) begin
      if (svc_busy) fail("BAR request accepted before the response of the one ahead");
      svc_busy = 1'b1;
      svc_req = bar_req;
      bar_wait_rsp = bar_after_rsp;
      svc_hit.delete();
      svc_slot.delete();
      svc_qid.delete();
      svc_bit.delete();
      svc_unsure.delete();
    end

    if (vec_valid && vec_ready) take_event();
    if (vi_init_valid && vi_init_ready) take_slot();
    if (func_reset_valid && func_reset_ready) take_reset();
    open_rises();

    lk_wait_d = vi_req_valid && !vi_req_ready;
    open_d = open_cur;
    fence_d = fence;
  endtask

  // ==========================================================================
  // Drivers
  // ==========================================================================

  function automatic msix_bar_req_t random_request();
    msix_bar_req_t r;
    int f;
    int v;
    int kind;
    f = $urandom_range(NUM_FUNC - 1);
    v = $urandom_range(count[f] + 1);
    if (chance(3)) v = $urandom_range(1023);
    kind = $urandom_range(99);
    r = '0;
    r.func = func_t'(f);
    r.wdata = {$urandom, $urandom};
    if (kind < 35 || (kind < 70 && !can_write(f))) begin
      r.qaddr = {1'b0, 10'(v), 1'($urandom)};
    end else if (kind < 70) begin
      r.write = 1'b1;
      r.qaddr = {1'b0, 10'(v), 1'($urandom)};
      case ($urandom_range(3))
        0: r.strb = 8'hFF;
        1: r.strb = 8'h0F;
        2: r.strb = 8'hF0;
        default: r.strb = 8'($urandom);
      endcase
      if (r.qaddr[3]) r.wdata[32] = chance(30);
    end else if (kind < 92) begin
      r.qaddr = {1'b1, 11'(chance(90) ? 0 : $urandom_range(PBA_QWORDS + 3))};
    end else begin
      r.qaddr = {1'b1, 11'($urandom_range(2047))};
      r.write = chance(50);
      r.strb = 8'hFF;
    end
    return r;
  endfunction

  task automatic drive_bar();
    msix_bar_req_t r;
    bit have;
    if (bar_req_valid && !bar_req_ready) return;
    have = 1'b0;
    if (bar_wait_rsp) begin
    end else if (bar_gap > 0) begin
      bar_gap--;
    end else if (bar_todo.size() != 0) begin
      r = bar_todo[0];
      if (!r.write || can_write(int'(r.func))) begin
        void'(bar_todo.pop_front());
        have = 1'b1;
      end
    end else if (random_bar) begin
      r = random_request();
      have = 1'b1;
    end
    if (have) begin
      if (r.write) writes_open[int'(r.func)]++;
      bar_req <= r;
      bar_after_rsp = !chance(bar_pipe_pct);
    end
    bar_req_valid <= have;
  endtask

  task automatic drive_vec();
    vec_evt_t e;
    bit have;
    int f;
    if (vec_valid && !vec_ready) return;
    have = 1'b0;
    if (vec_todo.size() != 0) begin
      if (can_event(int'(vec_todo[0].func))) begin
        e = vec_todo.pop_front();
        have = 1'b1;
      end
    end else if (random_vec && chance(vec_pct)) begin
      f = $urandom_range(NUM_FUNC - 1);
      if (can_event(f)) begin
        e.func = func_t'(f);
        e.vi_slot = slot_t'(vmap[f][$urandom_range(count[f] - 1)]);
        have = 1'b1;
      end
    end
    if (have) vec <= e;
    vec_valid <= have;
  endtask

  // Slots are taken back from the end of a function's vectors and given
  // again, so that slot takes go on for as long as a test wants them
  task automatic churn_slots();
    int f;
    int g;
    int s;
    if (grow_q.size() != 0) return;
    if (free_slots.size() == 0) begin
      f = $urandom_range(NUM_FUNC - 1);
      if (count[f] < 2 || !can_event(f) || vec_in_flight(f) || writes_open[f] != 0) return;
      s = vmap[f][count[f]-1];
      if (m_pend[s]) return;
      count[f]--;
      m_owner[s] = -1;
      free_slots.push_back(s);
    end
    g = $urandom_range(NUM_FUNC - 1);
    if (count[g] >= func_limit(g) || in_reset[g] || cand_count[g] != 0) return;
    grow_q.push_back('{slot: free_slots.pop_front(), func: g});
  endtask

  task automatic drive_init();
    if (vi_init_valid && !vi_init_ready) return;
    if (slot_churn) churn_slots();
    if (init_gap > 0) begin
      init_gap--;
      vi_init_valid <= 1'b0;
    end else if (grow_q.size() != 0) begin
      vi_init_slot <= slot_t'(grow_q[0].slot);
      init_func = grow_q[0].func;
      void'(grow_q.pop_front());
      vi_init_valid <= 1'b1;
      init_gap = $urandom_range(init_gap_max);
    end else begin
      vi_init_valid <= 1'b0;
    end
  endtask

  task automatic drive_cfg();
    cfg_req_t c;
    int f;
    if (random_cfg && cfg_q.size() == 0 && chance(2)) begin
      f = $urandom_range(NUM_FUNC - 1);
      c.func = f;
      c.enable = enable[f];
      c.fmask = fmask[f];
      c.fence = 1'b0;
      if (fence[f]) begin
        c.fence = 1'b0;
      end else if (chance(15)) begin
        c.fence = 1'b1;
      end else begin
        c.enable = chance(85);
        c.fmask = chance(30);
      end
      cfg_q.push_back(c);
    end
    if (cfg_q.size() == 0) return;
    c = cfg_q[0];
    if (!can_change(c.func)) return;
    void'(cfg_q.pop_front());
    touched[c.func] = 1'b1;
    enable[c.func] <= c.enable;
    fmask[c.func] <= c.fmask;
    fence[c.func] <= c.fence;
  endtask

  task automatic drive_reset();
    int f;
    if (func_reset_valid && !func_reset_ready) return;
    if (random_reset && reset_q.size() == 0 && chance(1)) begin
      reset_q.push_back($urandom_range(NUM_FUNC - 1));
    end
    if (reset_q.size() != 0 && !touched[reset_q[0]] && can_change(reset_q[0])) begin
      f = reset_q.pop_front();
      in_reset[f] = 1'b1;
      touched[f] = 1'b1;
      func_reset <= func_t'(f);
      func_reset_valid <= 1'b1;
    end else begin
      func_reset_valid <= 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      monitor();
      foreach (touched[f]) touched[f] = 1'b0;
      drive_cfg();
      drive_reset();
      drive_init();
      drive_vec();
      drive_bar();
      vi_req_ready <= (vi_req_valid && !vi_req_ready) || !chance(lookup_wait_pct);
      msg_ready <= chance(msg_ready_pct);
    end
  end

  // ==========================================================================
  // Design cover points
  // ==========================================================================
  // The cover points of the unit's turns, counted here by reading the terms
  // they are written over, so that a row can require its own.

  int cov_bar_waits_clear_step;
  int cov_bar_waits_scan_step;
  int cov_scan_yield_no_room;
  int cov_scan_second_wait;
  int cov_clear_pba_read;
  int cov_scan_own_func_bar;
  int cov_clear_turn;
  int cov_clear_resume;
  int cov_scan_turn;
  int cov_scan_resume;
  int cov_bar_waits_slot_take;
  int cov_bar_over_slot;
  int cov_slot_owed_turn;
  int cov_walk_after_slot;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.bar_req_valid_i && u_dut.bar_req_ready_o && u_dut.bar_walk_steps_q == 2'd1
          && u_dut.bar_step_class_q.name() == "STEP_CLEAR") begin
        cov_bar_waits_clear_step++;
      end
      if (u_dut.bar_req_valid_i && u_dut.bar_req_ready_o && u_dut.bar_walk_steps_q == 2'd1
          && u_dut.bar_step_class_q.name() == "STEP_SCAN") begin
        cov_bar_waits_scan_step++;
      end
      if (u_dut.ct_state_q.name() == "CT_SCAN_SEND" && u_dut.scan_ok && !u_dut.msg_room
          && u_dut.bar_req_valid_i) begin
        cov_scan_yield_no_room++;
        if (u_dut.scan_waited_q) cov_scan_second_wait++;
      end
      if (u_dut.ct_state_q.name() == "CT_IDLE" && u_dut.idle_bar) begin
        if (u_dut.clear_pba_read && !u_dut.bar_req_i.write) cov_clear_pba_read++;
        if (u_dut.clear_busy_q) cov_clear_turn++;
        if (u_dut.scan_busy_q) cov_scan_turn++;
        if (u_dut.scan_busy_q && u_dut.bar_req_i.func == u_dut.scan_func_q) begin
          cov_scan_own_func_bar++;
        end
      end
      if (u_dut.ct_state_q.name() == "CT_IDLE" && u_dut.idle_clear_step && u_dut.turn_owed_q) begin
        cov_clear_resume++;
      end
      if (u_dut.ct_state_q.name() == "CT_IDLE" && u_dut.idle_scan_step && u_dut.turn_owed_q) begin
        cov_scan_resume++;
      end
      if (u_dut.bar_req_valid_i && u_dut.bar_req_ready_o && u_dut.bar_walk_steps_q == 2'd1
          && u_dut.bar_step_class_q.name() == "STEP_SLOT") begin
        cov_bar_waits_slot_take++;
      end
      if (u_dut.ct_state_q.name() == "CT_IDLE") begin
        if (u_dut.bar_req_ready_o && u_dut.bar_req_valid_i && u_dut.vi_init_valid_i) begin
          cov_bar_over_slot++;
        end
        if (u_dut.vinit_take && u_dut.turn_owed_q && u_dut.bar_req_valid_i) cov_slot_owed_turn++;
        if (u_dut.idle_walk && u_dut.vi_init_valid_i && u_dut.slot_last_q) cov_walk_after_slot++;
      end
    end
  end

  task automatic need(string name, int hits);
    $display("tb_msix: cover %s hit %0d times", name, hits);
    if (hits == 0) fail($sformatf("cover point %s not hit", name));
  endtask

  // ==========================================================================
  // Scenario steps
  // ==========================================================================

  task automatic settle(int limit, string what);
    int start;
    start = cycle;
    while (bar_todo.size() != 0 || bar_req_valid || svc_busy || vec_todo.size() != 0 || vec_valid
           || grow_q.size() != 0 || vi_init_valid || cfg_q.size() != 0 || reset_q.size() != 0
           || func_reset_valid) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%s did not settle in %0d cycles", what, limit));
        return;
      end
    end
  endtask

  task automatic wait_scans(int limit);
    int start;
    start = cycle;
    while (cand_count.sum() != 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%0d pending vectors not sent by the scan in %0d cycles",
                       cand_count.sum(), limit));
        return;
      end
    end
  endtask

  task automatic bar_write(int f, int v, bit high, logic [63:0] data, logic [7:0] strb);
    msix_bar_req_t r;
    r = '0;
    r.func = func_t'(f);
    r.write = 1'b1;
    r.qaddr = {1'b0, 10'(v), high};
    r.wdata = data;
    r.strb = strb;
    bar_todo.push_back(r);
  endtask

  task automatic bar_read(int f, int v, bit high);
    msix_bar_req_t r;
    r = '0;
    r.func = func_t'(f);
    r.qaddr = {1'b0, 10'(v), high};
    bar_todo.push_back(r);
  endtask

  task automatic pba_read(int f, int qword);
    msix_bar_req_t r;
    r = '0;
    r.func = func_t'(f);
    r.qaddr = {1'b1, 11'(qword)};
    bar_todo.push_back(r);
  endtask

  task automatic set_cfg(int f, bit en, bit fm, bit fe);
    cfg_q.push_back('{func: f, enable: en, fmask: fm, fence: fe});
  endtask

  task automatic events_on(int f, int times);
    for (int t = 0; t < times; t++) begin
      for (int v = 0; v < count[f]; v++) begin
        vec_todo.push_back('{func: func_t'(f), vi_slot: slot_t'(vmap[f][v])});
      end
    end
  endtask

  // Back-to-back reads of other functions, with PBA reads of one function
  task automatic read_stream(int n, int own, int own_every);
    int f;
    for (int i = 0; i < n; i++) begin
      if (own >= 0 && i % own_every == 0) begin
        if (chance(50)) pba_read(own, 0);
        else bar_read(own, $urandom_range(count[own] - 1), 1'($urandom));
      end else begin
        f = 1 + $urandom_range(NUM_FUNC - 2);
        bar_read(f, $urandom_range(count[f]), 1'($urandom));
      end
    end
  endtask

  task automatic setup();
    int sizes[NUM_FUNC] = '{6, 4, 3, 2};
    for (int s = 0; s < NUM_VI; s++) free_slots.push_back(s);
    free_slots.shuffle();
    foreach (sizes[f]) begin
      for (int v = 0; v < sizes[f]; v++) grow_q.push_back('{slot: free_slots.pop_front(), func: f});
    end
    settle(500, "slot allocation");
    for (int f = 0; f < NUM_FUNC; f++) begin
      for (int v = 0; v < count[f]; v++) begin
        bar_write(f, v, 1'b0, {$urandom, $urandom}, 8'hFF);
        bar_write(f, v, 1'b1, {32'h0, $urandom}, 8'hFF);
      end
      set_cfg(f, 1'b1, 1'b0, 1'b0);
    end
    settle(2000, "table set-up");
  endtask

  // A function reset while back-to-back BAR reads go on, with PBA reads of
  // the function under reset among them
  task automatic phase_clear_turn();
    for (int round = 0; round < 4; round++) begin
      set_cfg(0, 1'b1, 1'b1, 1'b0);
      settle(500, "function mask");
      events_on(0, 2);
      settle(500, "pending events");
      read_stream(40, 0, 3);
      repeat ($urandom_range(4)) @(posedge clk);
      reset_q.push_back(0);
      settle(3000, "clear with BAR turns");
      set_cfg(0, 1'b1, 1'b0, 1'b0);
      settle(500, "unmask");
    end
  endtask

  // An unmask scan while BAR reads go on, some of the scanned function. A
  // scan starts only in a cycle without a BAR request, so some reads are
  // presented only after the response of the one ahead and a gap.
  task automatic phase_scan_turn(bit no_room);
    int f;
    bar_pipe_pct = 70;
    bar_gap_max = 2;
    for (int round = 0; round < 4; round++) begin
      f = (round % 2 == 0) ? 0 : 1;
      set_cfg(f, 1'b1, 1'b1, 1'b0);
      settle(500, "function mask");
      events_on(f, 1);
      settle(500, "pending events");
      if (no_room) begin
        // The sink stops, and direct events of function 2 fill the message FIFO
        msg_ready_pct = 0;
        events_on(2, 4);
        repeat (30) @(posedge clk);
      end
      read_stream(40, f, 4);
      repeat ($urandom_range(4)) @(posedge clk);
      set_cfg(f, 1'b1, 1'b0, 1'b0);
      if (no_room) begin
        repeat (60) @(posedge clk);
        msg_ready_pct = 40;
      end
      settle(3000, "scan with BAR turns");
      wait_scans(3000);
      msg_ready_pct = 80;
    end
    bar_pipe_pct = 100;
    bar_gap_max = 0;
  endtask

  // New slots offered back to back while back-to-back BAR reads go on
  task automatic phase_slot_turn();
    init_gap_max = 0;
    slot_churn = 1'b1;
    read_stream(300, -1, 1);
    settle(20000, "slot takes with BAR turns");
    for (int round = 0; round < 4; round++) begin
      set_cfg(0, 1'b1, 1'b1, 1'b0);
      settle(500, "function mask");
      events_on(0, 2);
      settle(500, "pending events");
      read_stream(40, 0, 3);
      reset_q.push_back(0);
      settle(3000, "clear with slot and BAR turns");
      set_cfg(0, 1'b1, 1'b0, 1'b0);
      settle(500, "unmask");
    end
    slot_churn = 1'b0;
  endtask

  task automatic phase_random(int cycles, bit churn);
    random_bar = 1'b1;
    random_vec = 1'b1;
    random_cfg = 1'b1;
    random_reset = 1'b1;
    slot_churn = churn;
    for (int c = 0; c < cycles; c++) begin
      @(posedge clk);
      if (c % 500 == 0) msg_ready_pct = $urandom_range(10, 100);
    end
    random_bar = 1'b0;
    random_vec = 1'b0;
    random_cfg = 1'b0;
    random_reset = 1'b0;
    slot_churn = 1'b0;
    settle(5000, "random traffic");
  endtask

  // Every message leaves, then every entry and PBA qword is read back
  task automatic drain_and_sweep();
    int start;
    msg_ready_pct = 100;
    for (int f = 0; f < NUM_FUNC; f++) set_cfg(f, 1'b1, 1'b0, 1'b0);
    settle(2000, "final set-up");
    wait_scans(3000);
    for (int f = 0; f < NUM_FUNC; f++) events_on(f, 1);
    settle(2000, "final events");
    start = cycle;
    while (exp_q.size() != 0 && cycle - start < 200) @(posedge clk);
    foreach (exp_q[i]) begin
      if (!exp_q[i].droppable) begin
        fail($sformatf("message func %0d addr %h data %h never sent", exp_q[i].func,
                       exp_q[i].addr, exp_q[i].data));
        break;
      end
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      for (int v = 0; v <= count[f]; v++) begin
        bar_read(f, v, 1'b0);
        bar_read(f, v, 1'b1);
      end
      pba_read(f, 0);
      pba_read(f, 1);
    end
    settle(5000, "read-back");
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    string test;
    bit churn;
    cycle = 0;
    errors = 0;
    last_progress = 0;
    if (!$value$plusargs("HN_MAX_CYCLES=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("HN_MAX_IDLE=%d", watchdog_limit)) watchdog_limit = 5000;
    if (!$value$plusargs("HN_TEST=%s", test)) test = "random";
    if (!$value$plusargs("HN_LOOKUP_WAIT_PCT=%d", lookup_wait_pct)) lookup_wait_pct = 30;
    if (!$value$plusargs("HN_MSG_READY_PCT=%d", msg_ready_pct)) msg_ready_pct = 80;
    if (!$value$plusargs("HN_VEC_PCT=%d", vec_pct)) vec_pct = 30;
    if (!$value$plusargs("HN_BAR_GAP=%d", bar_gap_max)) bar_gap_max = 0;
    if (!$value$plusargs("HN_BAR_PIPE_PCT=%d", bar_pipe_pct)) bar_pipe_pct = 100;
    if (!$value$plusargs("HN_INIT_GAP=%d", init_gap_max)) init_gap_max = 3;
    churn = $test$plusargs("HN_SLOT_CHURN");

    for (int s = 0; s < NUM_VI; s++) begin
      m_addr[s] = '0;
      m_data[s] = '0;
      m_mask[s] = 1'b1;
      m_pend[s] = 1'b0;
      m_cand[s] = 1'b0;
      m_owner[s] = -1;
    end
    foreach (count[f]) begin
      count[f] = 0;
      cand_count[f] = 0;
      in_reset[f] = 1'b0;
      writes_open[f] = 0;
      touched[f] = 1'b0;
    end
    open_d = '0;
    fence_d = '0;
    bar_req = '0;
    bar_req_valid = 1'b0;
    bar_gap = 0;
    bar_wait_rsp = 1'b0;
    bar_after_rsp = 1'b0;
    vi_req_ready = 1'b0;
    vi_rsp = '0;
    vi_init_slot = '0;
    vi_init_valid = 1'b0;
    func_reset = '0;
    func_reset_valid = 1'b0;
    vec = '0;
    vec_valid = 1'b0;
    enable = '0;
    fmask = '0;
    fence = '0;
    msg_ready = 1'b0;

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (NUM_VI + 4) @(posedge clk);
    last_progress = cycle;

    if (!(test inside {"clear_turn", "scan_turn", "scan_room", "slot_turn", "random"})) begin
      fail($sformatf("unknown test %s", test));
    end
    setup();
    if (test == "clear_turn") phase_clear_turn();
    if (test == "scan_turn") phase_scan_turn(1'b0);
    if (test == "scan_room") phase_scan_turn(1'b1);
    if (test == "slot_turn") phase_slot_turn();
    if (test == "random") phase_random(40000, churn);
    drain_and_sweep();

    $display("tb_msix: %0d BAR accesses, %0d events (%0d merged), %0d slot takes, %0d resets",
             bar_done, vec_taken, vec_merged, slot_takes, resets_done);
    $display("tb_msix: %0d messages sent directly, %0d by scans, %0d dropped by a fence",
             msgs_direct, msgs_scan, msgs_dropped);
    $display("tb_msix: %0d walk lookups, %0d PBA bits read during a clear or scan",
             walk_lookups, pba_unsure_bits);
    $display("tb_msix: %0d waits measured, longest %0d cycles past the excused ones, bound %0d",
             lat_measured, lat_worst, STEP_CYCLES);
    $display("tb_msix: BAR requests behind one step: %0d walk steps, %0d slot takes",
             bar_waited_walk, bar_waited_slot);
    if (test == "clear_turn") begin
      need("c_bar_waits_clear_step", cov_bar_waits_clear_step);
      need("c_clear_pba_read", cov_clear_pba_read);
      need("c_clear_turn", cov_clear_turn);
      need("c_clear_resume", cov_clear_resume);
    end
    if (test == "scan_turn") begin
      need("c_bar_waits_scan_step", cov_bar_waits_scan_step);
      need("c_scan_own_func_bar", cov_scan_own_func_bar);
      need("c_scan_turn", cov_scan_turn);
      need("c_scan_resume", cov_scan_resume);
    end
    if (test == "scan_room") begin
      need("c_scan_yield_no_room", cov_scan_yield_no_room);
      need("c_scan_second_wait", cov_scan_second_wait);
    end
    if (test == "slot_turn") begin
      need("BAR request behind a slot take", bar_waited_slot);
      need("c_bar_waits_slot_take", cov_bar_waits_slot_take);
      need("c_bar_over_slot", cov_bar_over_slot);
      need("c_slot_owed_turn", cov_slot_owed_turn);
      need("c_walk_after_slot", cov_walk_after_slot);
    end
    if (test == "random") begin
      need("c_clear_turn", cov_clear_turn);
      need("c_scan_turn", cov_scan_turn);
      need("BAR request behind a walk step", bar_waited_walk);
      if (churn) need("BAR request behind a slot take", bar_waited_slot);
    end
    if (msgs_direct + msgs_scan == 0) fail("no message sent");
    finish_test();
  end

endmodule
