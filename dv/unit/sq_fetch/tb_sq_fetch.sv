// ============================================================================
// tb_sq_fetch.sv : SQ fetch unit testbench
// ============================================================================

`include "hn_assert.svh"
`include "hn_unit_duts.svh"

module tb_sq_fetch;
  import hn_pkg::*;

  localparam int unsigned NUM_FUNC = 64;
  localparam int unsigned NUM_VQ = 514;
  localparam int unsigned NUM_SQ = 8;
  localparam int unsigned SQE_BYTES = 64;
  localparam int unsigned QUEUE_PAGE_SPAN = 256;  // 1 MiB between queue bases

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk;
  logic rst_n;

  grant_t grant;
  logic grant_valid;
  logic grant_ready;
  qevt_t qevt;
  logic qevt_valid;
  logic qevt_ready;
  logic [NUM_FUNC-1:0] fence;
  axi_a_t ar;
  logic ar_valid;
  logic ar_ready;
  axi_r_t r;
  logic r_valid;
  logic r_ready;
  sqe_land_t sqe;
  logic sqe_valid;
  logic sqe_ready;
  tag_rsv_t rsv_rel;
  cq_ref_t rsv_rel_cq;
  logic rsv_rel_charged;
  logic rsv_rel_valid;
  logic rsv_rel_ready;
  slot_t chead_slot;
  qptr_t chead;
  logic fatal_valid;
  func_t fatal_func;
  fw_evt_t evt;
  logic evt_valid;
  logic evt_ready;
  logic idle;
  logic [FETCH_LIMIT_W-1:0] func_limit;
  logic [NUM_FUNC-1:0] fetch_room;
  fetch_slot_t [FETCH_SLOTS-1:0] slot_sq;
  dest_room_t dest_room;
  disp_free_t disp_free;

  `HN_UNIT_SQ_FETCH(u_dut, qevt_ready, idle)

  localparam int unsigned FAIL_LIMIT = 20;

  `include "hn_unit_util.svh"

  // ==========================================================================
  // Interface assertions
  // ==========================================================================

  `HN_ASSERT_HANDSHAKE(a_ar_hold, ar_valid, ar_ready, ar, clk, rst_n)
  `HN_ASSERT_HANDSHAKE(a_sqe_hold, sqe_valid, sqe_ready, sqe, clk, rst_n)
  `HN_ASSERT_HANDSHAKE(a_rsv_rel_hold, rsv_rel_valid, rsv_rel_ready, rsv_rel, clk, rst_n)
  `HN_ASSERT_HANDSHAKE(a_evt_hold, evt_valid, evt_ready, evt, clk, rst_n)
  `HN_ASSERT_KNOWN(a_outputs_known, {grant_ready, qevt_ready, ar_valid, r_ready, sqe_valid,
                                     rsv_rel_valid, fatal_valid, evt_valid, idle}, clk, rst_n)

  // Landing space is reserved before the AR, so every beat is taken as it arrives
  `HN_ASSERT(a_r_always_taken, r_valid |-> r_ready, clk, rst_n)

  // ==========================================================================
  // Queues and host memory
  // ==========================================================================

  typedef struct {
    slot_t slot;
    func_t func;
    qid_t qid;
    int unsigned entries;
    longint unsigned base;
  } sq_cfg_t;

  typedef struct {
    int sq;
    int unsigned number;  // place in the SQ's grant sequence, from 1
    int unsigned head;
    int unsigned count;
  } grant_rec_t;

  typedef struct {
    int sq;
    int unsigned index;
    int unsigned pass;
    bit lost;  // its read was answered with an error, so it must never be handed off
  } entry_rec_t;

  sq_cfg_t sqs[NUM_SQ];
  int unsigned fetch_head[NUM_SQ];
  int unsigned entry_pass[NUM_SQ][int unsigned];
  int unsigned undelivered[NUM_SQ];

  // Grants in acceptance order, waiting for their AR
  grant_rec_t ar_due[$];

  // Entries of each SQ in grant order, waiting for their hand-off
  entry_rec_t expected[NUM_SQ][$];

  // Consumed head positions of each SQ: the end of every grant in order, and how many of them
  // have landed along with every earlier one
  int unsigned head_after[NUM_SQ][$];
  int unsigned grants_landed[NUM_SQ];
  int unsigned head_seen[NUM_SQ];
  bit read_done[NUM_SQ][int unsigned];

  // SQs whose remaining entries may be dropped and given back, because their function is fenced
  // or a read of theirs met an error. They take no grants and no consumed head checks.
  bit dropping[NUM_SQ];
  bit may_release[NUM_FUNC];
  bit may_report[NUM_FUNC];
  int unsigned released[NUM_FUNC];
  int unsigned reports[NUM_FUNC];
  int unsigned fatals[NUM_FUNC];
  int error_read_sq;

  int last_progress;
  int grants_total;
  int ars_total;
  int sqes_total;
  int idle_ready_cycles;

  function automatic logic [31:0] sqe_dword(int sq, int unsigned index, int unsigned pass,
                                            int unsigned dword);
    logic [31:0] mix;
    mix = 32'(sq) * 32'h9e37_79b9 ^ 32'(index) * 32'h85eb_ca6b ^ 32'(pass) * 32'hc2b2_ae35 ^
        32'(dword) * 32'h27d4_eb2f;
    return {mix[15:0], 4'(sq), 12'(index)} ^ {16'(pass), 16'(dword)};
  endfunction

  function automatic sqe_t sqe_content(int sq, int unsigned index, int unsigned pass);
    sqe_t value;
    for (int unsigned d = 0; d < 16; d++) value[32*d+:32] = sqe_dword(sq, index, pass, d);
    return value;
  endfunction

  function automatic int sq_of_slot(slot_t slot);
    foreach (sqs[s]) if (sqs[s].slot == slot) return s;
    return -1;
  endfunction

  function automatic int sq_of_addr(longint unsigned addr);
    foreach (sqs[s]) begin
      if (addr >= sqs[s].base && addr < sqs[s].base + SQE_BYTES * sqs[s].entries) return s;
    end
    return -1;
  endfunction

  // ==========================================================================
  // Queue creation
  // ==========================================================================

  task automatic send_qevt(qevt_t event_value);
    @(negedge clk);
    qevt = event_value;
    qevt_valid = 1'b1;
    do @(posedge clk); while (!qevt_ready);
    @(negedge clk);
    qevt_valid = 1'b0;
    qevt = '0;
  endtask

  // Creation sets the consumed head to 0. A read presented in the cycle of
  // the creation still returns the old head, so the head checks pause
  // across it.
  task automatic create_sq(int s);
    qevt_t event_value;
    bit paused;
    paused = chead_pause;
    chead_pause = 1'b1;
    event_value = '0;
    event_value.op = QEVT_CREATE_SQ;
    event_value.slot = sqs[s].slot;
    event_value.func = sqs[s].func;
    event_value.qid = sqs[s].qid;
    event_value.base_page = hpage_t'(sqs[s].base >> 12);
    event_value.qsize = qptr_t'(sqs[s].entries - 1);
    event_value.cq_slot = slot_t'(s);
    event_value.is_admin = (sqs[s].qid == 0);
    event_value.prio = PRIO_MEDIUM;
    send_qevt(event_value);
    fetch_head[s]  = 0;
    undelivered[s] = 0;
    expected[s].delete();
    head_after[s].delete();
    head_after[s].push_back(0);
    grants_landed[s] = 0;
    head_seen[s] = 0;
    read_done[s].delete();
    dropping[s] = 1'b0;
    if (first_open(s) >= 0) fail($sformatf("SQ %0d created with a read still open", s));
    repeat (2) @(negedge clk);
    chead_pause = paused;
  endtask

  task automatic create_sqs();
    int unsigned entries[NUM_SQ] = '{32, 4096, 8, 100, 64, 16, 1000, 2};
    int unsigned slots[NUM_SQ] = '{0, 1, 2, 37, 130, 255, 400, 513};
    int unsigned funcs[NUM_SQ] = '{0, 0, 5, 5, 17, 33, 62, 63};
    int unsigned qids[NUM_SQ] = '{0, 1, 0, 3, 9, 1, 63, 2};
    for (int s = 0; s < NUM_SQ; s++) begin
      sqs[s].slot = slot_t'(slots[s]);
      sqs[s].func = func_t'(funcs[s]);
      sqs[s].qid = qid_t'(qids[s]);
      sqs[s].entries = entries[s];
      sqs[s].base = (longint'(64'h4_0000) + QUEUE_PAGE_SPAN * s) << 12;
      create_sq(s);
    end
  endtask

  // ==========================================================================
  // Grant source
  // ==========================================================================

  int grant_pct;
  int grants_wanted;
  int grants_made;

  // Count of the next grant of an SQ: within its wrap, its 4 KiB block and the entries not yet
  // handed off, so an entry is refilled only after its last fetch has been delivered
  function automatic int unsigned grant_room(int s);
    int unsigned room;
    room = MAX_BURST_SQE;
    if (sqs[s].entries - fetch_head[s] < room) room = sqs[s].entries - fetch_head[s];
    if (64 - fetch_head[s] % 64 < room) room = 64 - fetch_head[s] % 64;
    if (sqs[s].entries - 1 - undelivered[s] < room) room = sqs[s].entries - 1 - undelivered[s];
    if (sqs[s].entries == 1) room = 0;
    return room;
  endfunction

  task automatic grant_loop();
    int s;
    int unsigned room;
    int unsigned count;
    while (grants_made < grants_wanted) begin
      @(negedge clk);
      if (!chance(grant_pct)) continue;
      s = $urandom_range(NUM_SQ - 1);
      if (dropping[s]) continue;
      if (!((sqs[s].qid == 0) ? dest_room.admin : dest_room.io)) continue;
      room = grant_room(s);
      if (room == 0) continue;
      count = $urandom_range(room, 1);
      if (chance(30)) count = room;
      grant_one(s, count);
      grants_made++;
    end
  endtask

  // Each SQ names a CQ slot and generation of its own, which its
  // given-back reservations must carry
  function automatic cq_ref_t cq_ref_of(int s);
    cq_ref_t r;
    r.slot = slot_t'(200 + s);
    r.gen  = cq_gen_t'(s);
    return r;
  endfunction

  task automatic grant_one(int s, int unsigned count, bit charged = 1'b1, bit stale = 1'b0);
    begin
      grant.slot  = sqs[s].slot;
      grant.func  = sqs[s].func;
      grant.qid   = sqs[s].qid;
      grant.cq    = cq_ref_of(s);
      grant.head  = qptr_t'(fetch_head[s]);
      grant.count = 4'(count);
      grant.charged = charged;
      grant.stale = stale;
      grant_valid = 1'b1;
      do @(posedge clk); while (!grant_ready);
      begin
        grant_rec_t rec;
        rec.sq = s;
        rec.number = head_after[s].size();
        rec.head = fetch_head[s];
        rec.count = count;
        ar_due.push_back(rec);
      end
      for (int unsigned n = 0; n < count; n++) begin
        entry_rec_t entry;
        entry.sq = s;
        entry.index = fetch_head[s] + n;
        entry.pass = entry_pass[s].exists(entry.index) ? entry_pass[s][entry.index] + 1 : 0;
        entry_pass[s][entry.index] = entry.pass;
        expected[s].push_back(entry);
      end
      lim_grants[s].push_back('{head: fetch_head[s], count: count, done: 1'b0});
      undelivered[s] += count;
      fetch_head[s] = (fetch_head[s] + count) % sqs[s].entries;
      head_after[s].push_back(fetch_head[s]);
      grants_total++;
      last_progress = cycle;
      @(negedge clk);
      grant_valid = 1'b0;
    end
  endtask

  // ==========================================================================
  // Host read slave
  // ==========================================================================

  typedef struct {
    int sq;
    int grant_number;
    longint unsigned addr;
    int unsigned beats;
    int unsigned beat;
    int ready_at;
    int error_beat;
  } read_t;

  read_t reads_by_id[int][$];
  int ar_ready_pct;
  int lat_min;
  int lat_max;
  int r_valid_pct;
  int ready_alone;

  // With r_whole set, the beats of one read are sent together, never
  // interleaved with another read's
  bit r_whole;
  int r_whole_id = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid  <= 1'b0;
      ar_ready <= 1'b0;
    end else begin
      if (ar_valid && ar_ready) begin
        read_t rd;
        int fetch_slot;
        int match;
        ars_total++;
        last_progress = cycle;
        match = -1;
        foreach (ar_due[i]) begin
          if (match < 0 && ar.addr == sqs[ar_due[i].sq].base + SQE_BYTES * ar_due[i].head) begin
            match = i;
          end
        end
        if (match < 0) begin
          fail($sformatf("AR at %h matches no grant waiting for its read", ar.addr));
        end else begin
          grant_rec_t due;
          due = ar_due[match];
          ar_due.delete(match);
          rd.sq = due.sq;
          if (ar.id[M_ID_W-1-:2] != MID_FETCH || ar.id[M_ID_W-3] != 1'b0) begin
            fail($sformatf("AR ID %h outside the fetch range", ar.id));
          end
          if (int'(ar.len) != 2 * due.count - 1) begin
            fail($sformatf("AR length %0d for a grant of %0d SQEs", ar.len, due.count));
          end
          if (ar.user != sqs[due.sq].func) begin
            fail($sformatf("AR user %0d, the grant is of function %0d", ar.user, sqs[due.sq].func));
          end
          if (((ar.addr & 64'hfff) + 32 * (ar.len + 1)) > 4096) begin
            fail($sformatf("AR at %h of %0d beats crosses 4 KiB", ar.addr, ar.len + 1));
          end
          fetch_slot = int'(ar.id);
          if (reads_by_id.exists(fetch_slot) && reads_by_id[fetch_slot].size() != 0) begin
            fail($sformatf("AR ID %h issued again while its earlier read is open", ar.id));
          end
          rd.grant_number = due.number;
          rd.addr = ar.addr;
          rd.beats = ar.len + 1;
          rd.beat = 0;
          rd.ready_at = cycle + $urandom_range(lat_max, lat_min);
          rd.error_beat = -1;
          if (due.sq == error_read_sq) begin
            if (!fence[sqs[due.sq].func]) loud_due[due.sq]++;
            rd.error_beat = $urandom_range(rd.beats - 1);
            error_read_sq = -1;
            for (int i = 0; i < expected[due.sq].size(); i++) expected[due.sq][i].lost = 1'b1;
          end
          reads_by_id[fetch_slot].push_back(rd);
        end
      end
      if (ar_ready && !ar_valid) ready_alone++;
      ar_ready <= chance(ar_ready_pct);

      if (r_valid && r_ready) begin
        int id;
        read_t rd;
        id = int'(r.id);
        reads_by_id[id][0].beat++;
        rd = reads_by_id[id][0];
        if (rd.beat == rd.beats) begin
          void'(reads_by_id[id].pop_front());
          read_done[rd.sq][rd.grant_number] = 1'b1;
          while (read_done[rd.sq].exists(
              grants_landed[rd.sq] + 1
          )) begin
            read_done[rd.sq].delete(grants_landed[rd.sq] + 1);
            grants_landed[rd.sq]++;
          end
        end
        last_progress = cycle;
      end
      if (!r_valid || r_ready) begin
        int ids[$];
        ids.delete();
        foreach (reads_by_id[i]) begin
          if (reads_by_id[i].size() != 0 && reads_by_id[i][0].ready_at <= cycle) ids.push_back(i);
        end
        if (ids.size() != 0 && chance(r_valid_pct)) begin
          int id;
          read_t rd;
          axi_r_t beat;
          longint unsigned addr;
          int s;
          int unsigned index;
          if (r_whole && r_whole_id >= 0) id = r_whole_id;
          else id = ids[$urandom_range(ids.size()-1)];
          rd = reads_by_id[id][0];
          r_whole_id = (rd.beat + 1 == rd.beats) ? -1 : id;
          addr = (rd.addr & ~longint'(31)) + 32 * rd.beat;
          s = sq_of_addr(addr);
          index = (addr - sqs[s].base) / SQE_BYTES;
          beat.id = M_ID_W'(id);
          beat.data = sqe_content(s, index, entry_pass[s][index]) >> (256 * ((addr / 32) % 2));
          // Beats of a fenced function may carry the host master's own error answer
          beat.resp = AXI_RESP_OKAY;
          if (rd.beat == rd.error_beat || (fence[sqs[s].func] && chance(25))) begin
            beat.resp = chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
          end
          beat.last = (rd.beat + 1 == rd.beats);
          r <= beat;
          r_valid <= 1'b1;
        end else begin
          r <= 'x;
          r_valid <= 1'b0;
        end
      end
    end
  end

  // No AR is first presented for a function whose fence has been up for two cycles
  logic [NUM_FUNC-1:0] fence_q;
  logic [NUM_FUNC-1:0] fence_q2;
  bit ar_fresh;
  bit ar_fenced;

  always @(posedge clk) begin
    if (!rst_n) begin
      fence_q  <= '0;
      fence_q2 <= '0;
      ar_fresh <= 1'b1;
    end else begin
      if (ar_valid && ar_fresh) ar_fenced = fence_q[ar.user] && fence_q2[ar.user];
      if (ar_valid && ar_ready && ar_fenced) begin
        fail($sformatf("AR at %h presented for function %0d after its fence rose", ar.addr, ar.user
             ));
      end
      fence_q  <= fence;
      fence_q2 <= fence_q;
      ar_fresh <= !ar_valid || ar_ready;
    end
  end

  // ==========================================================================
  // Hand-off and the outputs that must stay quiet
  // ==========================================================================

  int sqe_ready_pct;

  // Give-backs as taken, for the checks of the charged bit
  typedef struct {
    cq_ref_t cq;
    bit charged;
  } rel_seen_t;

  rel_seen_t rel_seen[$];
  bit rel_ready_direct;

  always @(posedge clk) begin
    if (!rst_n) begin
      sqe_ready <= 1'b0;
      rsv_rel_ready <= 1'b0;
      evt_ready <= 1'b0;
    end else begin
      if (sqe_valid && sqe_ready) begin
        int s;
        sqes_total++;
        last_progress = cycle;
        s = sq_of_slot(sqe.slot);
        if (s < 0) begin
          fail($sformatf("SQE for slot %0d, which has no queue", sqe.slot));
        end else if (expected[s].size() == 0) begin
          fail($sformatf("SQE for slot %0d index %0d with no entry granted", sqe.slot, sqe.index));
        end else begin
          entry_rec_t entry;
          entry = expected[s].pop_front();
          undelivered[s]--;
          if (entry.lost) begin
            fail($sformatf(
                 "SQE of slot %0d index %0d handed off from a read answered with an error",
                 sqe.slot,
                 sqe.index
                 ));
          end
          if (sqe.func != sqs[s].func || sqe.qid != sqs[s].qid) begin
            fail($sformatf(
                 "SQE of slot %0d names function %0d qid %0d, expected %0d and %0d",
                 sqe.slot,
                 sqe.func,
                 sqe.qid,
                 sqs[s].func,
                 sqs[s].qid
                 ));
          end
          if (int'(sqe.index) != entry.index) begin
            fail($sformatf(
                 "SQE of slot %0d for index %0d, expected index %0d in grant order",
                 sqe.slot,
                 sqe.index,
                 entry.index
                 ));
          end else if (sqe.sqe != sqe_content(s, entry.index, entry.pass)) begin
            fail($sformatf(
                 "SQE of slot %0d index %0d does not hold the host's entry", sqe.slot, sqe.index));
          end
        end
      end
      if (rsv_rel_valid && rsv_rel_ready) begin
        if (!rsv_rel.release_rsv) fail("reservation message that does not give back");
        if (!may_release[rsv_rel.func]) begin
          fail($sformatf(
               "reservation of %0d given back for function %0d with no fence or error",
               rsv_rel.count,
               rsv_rel.func
               ));
        end
        begin
          bit cq_known;
          cq_known = 1'b0;
          foreach (sqs[q])
          if (sqs[q].func == rsv_rel.func && cq_ref_of(q) == rsv_rel_cq) cq_known = 1'b1;
          if (!cq_known) begin
            fail($sformatf(
                 "reservation given back for function %0d names CQ %0d of no SQ of it",
                 rsv_rel.func,
                 rsv_rel_cq.slot
                 ));
          end
        end
        released[rsv_rel.func] += rsv_rel.count;
        rel_seen.push_back('{cq: rsv_rel_cq, charged: rsv_rel_charged});
        last_progress = cycle;
      end
      if (fatal_valid) begin
        if (!may_report[fatal_func]) begin
          fail($sformatf("fatal report for function %0d, which had no fetch error", fatal_func));
        end
        fatals[fatal_func]++;
      end
      if (evt_valid && evt_ready) begin
        if (evt.code != EVT_SQE_FETCH_ERROR || !may_report[evt.func]) begin
          fail($sformatf(
               "event %s for function %0d, which had no fetch error", evt.code.name(), evt.func));
        end else if (evt.info != 16'(sqs[first_sq_of(evt.func)].qid)) begin
          fail($sformatf(
               "fetch error event of function %0d with info %h, the SQ is qid %0d",
               evt.func,
               evt.info,
               sqs[first_sq_of(
                   evt.func
               )].qid
               ));
        end
        reports[evt.func]++;
      end
      sqe_ready <= chance(sqe_ready_pct);
      if (!rel_ready_direct) rsv_rel_ready <= chance(50);
      evt_ready <= chance(50);
    end
  end

  function automatic int first_sq_of(func_t func);
    foreach (sqs[s]) if (sqs[s].func == func) return s;
    return 0;
  endfunction

  // idle_o stays low while a grant accepted at least two cycles ago is not handed off
  always @(posedge clk) begin
    if (rst_n) begin
      bit busy;
      busy = 1'b0;
      foreach (expected[s]) begin
        if (expected[s].size() != 0 && !dropping[s]) busy = 1'b1;
      end
      if (busy && idle) idle_ready_cycles++;
      else idle_ready_cycles = 0;
      if (idle_ready_cycles > 2) fail("idle_o high while granted SQEs are not handed off");
    end
  end


  // ==========================================================================
  // Slot limit model
  // ==========================================================================
  // A slot counts against its function and SQ from the cycle its grant is
  // accepted until the cycle it is freed. It is freed when the last SQE of
  // its read, or its give-back and its error event when it has one, are
  // loaded into the output registers, which shows as a new value on those
  // outputs in the next cycle. fetch_room is registered from the count of
  // the cycle before plus a grant offered then, against the limit of that
  // cycle. slot_sq shows every slot not free.

  typedef struct {
    int unsigned head;
    int unsigned count;
    bit done;
  } lim_grant_t;

  lim_grant_t lim_grants[NUM_SQ][$];
  int loud_due[NUM_SQ];
  int rel_waiting[NUM_SQ];
  int evt_waiting[NUM_SQ];
  int lim_held_sq[NUM_SQ];
  int lim_held_func[NUM_FUNC];
  int lim_acc_prev;
  bit exp_room[NUM_FUNC];
  bit lim_armed;
  bit sqe_valid_prev;
  bit sqe_ready_prev;
  bit rel_valid_prev;
  bit rel_ready_prev;
  bit evt_valid_prev;
  bit evt_ready_prev;
  int room_low_cycles;
  int frees_hand;
  int frees_rel;
  int frees_evt_last;
  int room_checks;
  dest_room_t exp_dest_room = '1;
  int admin_room_low_cycles;
  int io_room_low_cycles;
  int admin_slots_most;
  int io_slots_most;

  // Loop bounds in variables keep the simulator from unrolling the checks
  int loop_slots = FETCH_SLOTS;
  int loop_funcs = NUM_FUNC;

  function automatic int first_open(int sq);
    foreach (lim_grants[sq][i]) if (!lim_grants[sq][i].done) return i;
    return -1;
  endfunction

  function automatic int sq_of_cq(cq_ref_t cq);
    foreach (sqs[q]) if (cq_ref_of(q) == cq) return q;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      lim_armed = 1'b0;
      lim_acc_prev = -1;
      foreach (lim_held_sq[q]) lim_held_sq[q] = 0;
      foreach (lim_held_func[f]) lim_held_func[f] = 0;
      foreach (exp_room[f]) exp_room[f] = 1'b1;
      exp_dest_room = '1;
      sqe_valid_prev = 1'b0;
      rel_valid_prev = 1'b0;
      evt_valid_prev = 1'b0;
    end else begin
      int freed[$];
      int q;

      // Slots freed in the cycle before, seen on the outputs now
      freed.delete();
      if (sqe_valid && (!sqe_valid_prev || sqe_ready_prev)) begin
        int i;
        q = sq_of_slot(sqe.slot);
        i = (q < 0) ? -1 : first_open(q);
        if (i < 0) begin
          fail($sformatf("limit model: SQE of slot %0d with no read open", sqe.slot));
        end else begin
          // A read dropped part way has given back its rest, so the SQE
          // belongs to the first open read that holds its index
          while (i < lim_grants[q].size() && (lim_grants[q][i].done
                 || int'(sqe.index) < lim_grants[q][i].head
                 || int'(sqe.index) >= lim_grants[q][i].head + lim_grants[q][i].count)) i++;
          if (i >= lim_grants[q].size()) begin
            fail($sformatf("limit model: SQE of slot %0d index %0d in no open read", sqe.slot,
                           sqe.index));
          end else if (int'(sqe.index) == lim_grants[q][i].head + lim_grants[q][i].count - 1) begin
            lim_grants[q][i].done = 1'b1;
            freed.push_back(q);
            frees_hand++;
          end
        end
      end
      if (rsv_rel_valid && (!rel_valid_prev || rel_ready_prev)) begin
        int i;
        q = sq_of_cq(rsv_rel_cq);
        i = (q < 0) ? -1 : first_open(q);
        if (i < 0) begin
          fail("limit model: give-back with no read open");
        end else begin
          lim_grants[q][i].done = 1'b1;
          if (loud_due[q] > 0 && evt_waiting[q] > 0) begin
            loud_due[q]--;
            evt_waiting[q]--;
            freed.push_back(q);
            frees_rel++;
          end else if (loud_due[q] > 0) begin
            rel_waiting[q]++;
          end else begin
            freed.push_back(q);
            frees_rel++;
          end
        end
      end
      if (evt_valid && (!evt_valid_prev || evt_ready_prev)) begin
        q = first_sq_of(evt.func);
        if (rel_waiting[q] > 0) begin
          rel_waiting[q]--;
          loud_due[q]--;
          freed.push_back(q);
          frees_evt_last++;
        end else begin
          evt_waiting[q]++;
        end
      end

      // Counts at the start of this cycle
      if (lim_acc_prev >= 0) begin
        lim_held_sq[lim_acc_prev]++;
        lim_held_func[sqs[lim_acc_prev].func]++;
      end
      foreach (freed[k]) begin
        lim_held_sq[freed[k]]--;
        lim_held_func[sqs[freed[k]].func]--;
      end
      foreach (lim_grants[k]) begin
        while (lim_grants[k].size() != 0 && lim_grants[k][0].done) void'(lim_grants[k].pop_front());
      end

      // The slots shown, and the room registered in the cycle before
      if (lim_armed) begin
        int shown[NUM_SQ];
        int total;
        int shown_total;
        total = 0;
        shown_total = 0;
        foreach (shown[k]) shown[k] = 0;
        for (int i = 0; i < loop_slots; i++) begin
          if (slot_sq[i].valid) begin
            q = sq_of_slot(slot_sq[i].sq);
            shown_total++;
            if (q < 0) fail($sformatf("slot_sq %0d names slot %0d of no SQ", i, slot_sq[i].sq));
            else shown[q]++;
          end
        end
        foreach (shown[k]) begin
          total += lim_held_sq[k];
          if (shown[k] != lim_held_sq[k]) begin
            fail($sformatf("slot_sq shows %0d slots of SQ slot %0d, the model holds %0d", shown[k],
                           sqs[k].slot, lim_held_sq[k]));
          end
        end
        if (shown_total != total) fail("slot_sq shows slots of no SQ");
        for (int f = 0; f < loop_funcs; f++) begin
          if (fetch_room[f] !== exp_room[f]) begin
            fail($sformatf("fetch_room of function %0d is %0b, the model gives %0b", f,
                           fetch_room[f], exp_room[f]));
          end
        end
        room_checks++;
        if (!(&fetch_room)) room_low_cycles++;
        if (dest_room !== exp_dest_room) begin
          fail($sformatf("dest_room is %b, the model gives %b", dest_room, exp_dest_room));
        end
        if (!dest_room.admin) admin_room_low_cycles++;
        if (!dest_room.io) io_room_low_cycles++;
      end

      // Room for the next cycle from this cycle's count, offer and limit
      for (int f = 0; f < loop_funcs; f++) begin
        int held;
        held = lim_held_func[f] + ((grant_valid && int'(grant.func) == f) ? 1 : 0);
        exp_room[f] = !(func_limit != 0 && held >= int'(func_limit));
      end
      // Room of each destination, with DEST_ROOM_AHEAD slots kept for
      // grants decided and not yet offered
      begin
        int held_dest[2];
        held_dest = '{0, 0};
        foreach (lim_held_sq[k]) held_dest[sqs[k].qid == 0] += lim_held_sq[k];
        if (held_dest[1] > ADMIN_FETCH_SLOTS) begin
          fail($sformatf("admin reads hold %0d fetch slots", held_dest[1]));
        end
        if (held_dest[0] > IO_FETCH_SLOTS) fail($sformatf("I/O reads hold %0d fetch slots", held_dest[0]));
        if (held_dest[1] > admin_slots_most) admin_slots_most = held_dest[1];
        if (held_dest[0] > io_slots_most) io_slots_most = held_dest[0];
        if (grant_valid) held_dest[grant.qid == 0]++;
        exp_dest_room.admin = held_dest[1] + DEST_ROOM_AHEAD < ADMIN_FETCH_SLOTS;
        exp_dest_room.io = held_dest[0] + DEST_ROOM_AHEAD < IO_FETCH_SLOTS;
      end
      lim_acc_prev = (grant_valid && grant_ready) ? sq_of_slot(grant.slot) : -1;
      lim_armed = 1'b1;

      sqe_valid_prev = sqe_valid;
      sqe_ready_prev = sqe_ready;
      rel_valid_prev = rsv_rel_valid;
      rel_ready_prev = rsv_rel_ready;
      evt_valid_prev = evt_valid;
      evt_ready_prev = evt_ready;
    end
  end

  // Firmware changes the function limit now and then, to a value of 0 to 31
  bit limit_walk;

  localparam int LimitValues[9] = '{0, 1, 2, 3, 4, 8, 16, 17, 31};

  initial begin
    wait (rst_n);
    forever begin
      repeat ($urandom_range(300, 20)) @(negedge clk);
      if (limit_walk) func_limit = 5'(LimitValues[$urandom_range(8)]);
    end
  end

  // ==========================================================================
  // Consumed head
  // ==========================================================================
  // The read is sampled only after its address has been held for two cycles, so a read with
  // one register stage in it is checked the same way as a combinational one.

  int chead_sq;
  int chead_hold;
  bit chead_pause;
  slot_t chead_fixed_slot;
  int chead_checks;
  int chead_moved;

  function automatic int head_position(int s, int unsigned value, int unsigned from);
    for (int unsigned i = from; i <= grants_landed[s] && i < head_after[s].size(); i++) begin
      if (head_after[s][i] == value) return i;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || chead_pause) begin
      chead_sq   <= 0;
      chead_hold <= 0;
      chead_slot <= chead_fixed_slot;
    end else begin
      if (chead_hold >= 2 && !dropping[chead_sq]) begin
        int position;
        position = head_position(chead_sq, int'(chead), head_seen[chead_sq]);
        if (position < 0) begin
          fail($sformatf(
               "consumed head of slot %0d reads %0d after %0d; %0d of %0d grants landed, up to %0d",
               sqs[chead_sq].slot,
               chead,
               head_after[chead_sq][head_seen[chead_sq]],
               grants_landed[chead_sq],
               head_after[chead_sq].size() - 1,
               head_after[chead_sq][grants_landed[chead_sq]]
               ));
        end else begin
          head_seen[chead_sq] = position;
          chead_checks++;
          if (chead != 0) chead_moved++;
        end
      end
      if (chead_hold >= 3) begin
        int next;
        next = $urandom_range(NUM_SQ - 1);
        chead_sq   <= next;
        chead_slot <= sqs[next].slot;
        chead_hold <= 0;
      end else begin
        chead_hold <= chead_hold + 1;
      end
    end
  end

  // After a drain every SQ's consumed head has reached its fetch head
  task automatic check_heads_final(string phase);
    chead_pause = 1'b1;
    for (int s = 0; s < NUM_SQ; s++) begin
      if (dropping[s]) continue;
      @(negedge clk);
      chead_fixed_slot = sqs[s].slot;
      repeat (3) @(posedge clk);
      if (int'(chead) != fetch_head[s]) begin
        fail($sformatf(
             "%s: consumed head of slot %0d is %0d after the drain, expected %0d",
             phase,
             sqs[s].slot,
             chead,
             fetch_head[s]
             ));
      end
    end
    chead_fixed_slot = sqs[0].slot;
    repeat (2) @(negedge clk);
    chead_pause = 1'b0;
  endtask

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  int max_cycles;
  int watchdog_limit;

  `HN_UNIT_WATCHDOG($sformatf("%0d grants waiting for AR, %0d SQEs open", ar_due.size(),
                               open_entries()), )

  function automatic int open_entries();
    int total;
    total = 0;
    foreach (expected[s]) total += expected[s].size();
    return total;
  endfunction

  // ==========================================================================
  // Phases
  // ==========================================================================

  int grants_unissued;

  function automatic bit drained();
    foreach (expected[s]) if (expected[s].size() != 0 && !dropping[s]) return 1'b0;
    foreach (ar_due[i]) if (!dropping[ar_due[i].sq]) return 1'b0;
    foreach (reads_by_id[i]) if (reads_by_id[i].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Every SQ that drops nothing handed off, every read landed, and then the unit idle
  task automatic drain(string name);
    int waited;
    while (!drained()) @(posedge clk);
    waited = 0;
    while (!idle && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    if (!idle) fail($sformatf("%s: idle_o low with every read landed and handed off", name));
  endtask

  // Entries still open on a dropping SQ were dropped, and each function must have given back
  // exactly that many reservations
  task automatic settle(string name);
    int unsigned dropped[NUM_FUNC];
    foreach (sqs[s]) begin
      if (dropping[s]) begin
        dropped[sqs[s].func] += expected[s].size();
        expected[s].delete();
        undelivered[s] = 0;
      end
    end
    for (int i = ar_due.size() - 1; i >= 0; i--) begin
      if (dropping[ar_due[i].sq]) begin
        ar_due.delete(i);
        grants_unissued++;
      end
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (released[f] != dropped[f]) begin
        fail($sformatf(
             "%s: function %0d gave back %0d reservations for %0d SQEs not handed off",
             name,
             f,
             released[f],
             dropped[f]
             ));
      end
      if (dropped[f] != 0) begin
        $display("tb_sq_fetch: %s: function %0d dropped %0d SQEs and gave their reservations back",
                 name, f, dropped[f]);
      end
      released[f] = 0;
    end
  endtask

  task automatic set_knobs(int grants, int ar_pct, int sqe_pct, int pct_grant);
    ar_ready_pct = ar_pct;
    sqe_ready_pct = sqe_pct;
    grant_pct = pct_grant;
    grants_wanted = grants;
    grants_made = 0;
  endtask

  task automatic run_phase(string name, int grants, int ar_pct, int sqe_pct, int pct_grant);
    int start;
    start = cycle;
    set_knobs(grants, ar_pct, sqe_pct, pct_grant);
    grant_loop();
    drain(name);
    settle(name);
    check_heads_final(name);
    $display("tb_sq_fetch: phase %s done at cycle %0d (%0d cycles, %0d grants)", name, cycle,
             cycle - start, grants);
  endtask

  function automatic bit read_open_of(func_t func);
    foreach (reads_by_id[i]) begin
      for (int k = 0; k < reads_by_id[i].size(); k++) begin
        if (sqs[reads_by_id[i][k].sq].func == func) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Function 5 and its two SQs are fenced while a read of theirs is in flight. Its reads issue no
  // more ARs, their SQEs are dropped and given back, and error beats that land for it are the
  // host master's own answers, with no event. The reset then clears the function and its SQs
  // are created again.
  task automatic phase_fence();
    func_t fenced;
    qevt_t event_value;
    int start;
    start  = cycle;
    fenced = func_t'(5);
    set_knobs(400, 50, 70, 80);
    fork
      grant_loop();
      begin
        repeat (100) @(negedge clk);
        while (!read_open_of(fenced)) @(negedge clk);
        fence[fenced] = 1'b1;
        may_release[fenced] = 1'b1;
        foreach (sqs[s]) if (sqs[s].func == fenced) dropping[s] = 1'b1;
      end
    join
    drain("fence");
    settle("fence");
    check_heads_final("fence");
    event_value = '0;
    event_value.op = QEVT_CLEAR_FUNC;
    event_value.func = fenced;
    send_qevt(event_value);
    fence[fenced] = 1'b0;
    may_release[fenced] = 1'b0;
    foreach (sqs[s]) if (sqs[s].func == fenced) create_sq(s);
    $display("tb_sq_fetch: phase fence done at cycle %0d (%0d cycles)", cycle, cycle - start);
  endtask

  // SQ 5 (function 33) is created again and its first read of eight SQEs is answered with an
  // error on one beat. Its SQEs are dropped and given back, with one fetch error event naming the
  // qid and one fatal pulse.
  task automatic phase_fetch_error();
    int sq;
    func_t func;
    int start;
    start = cycle;
    sq    = 5;
    func  = sqs[sq].func;
    set_knobs(300, 60, 80, 70);
    may_release[func] = 1'b1;
    may_report[func]  = 1'b1;
    create_sq(sq);
    error_read_sq = sq;
    dropping[sq]  = 1'b1;
    grant_one(sq, grant_room(sq));
    grant_loop();
    drain("fetch error");
    settle("fetch error");
    check_heads_final("fetch error");
    if (error_read_sq >= 0)
      fail("fetch error: the read to be answered with an error was not issued");
    if (reports[func] != 1) begin
      fail($sformatf(
           "fetch error: %0d fetch error events for function %0d, expected one", reports[func], func
           ));
    end
    if (fatals[func] != 1) begin
      fail($sformatf(
           "fetch error: fatal high for %0d cycles for function %0d, expected one",
           fatals[func],
           func
           ));
    end
    $display("tb_sq_fetch: phase fetch error done at cycle %0d (%0d cycles)", cycle, cycle - start);
  endtask

  // ==========================================================================
  // Charged bit of the give-backs
  // ==========================================================================
  // SQ 2 (function 5) names CQ slot 202. Its function is fenced, so each
  // grant is dropped before its read and given back. A QEVT_CREATE_CQ of slot
  // 202 uncharges every read held for the slot and a give-back offered and
  // not taken, but not a give-back taken in the cycle of the creation.

  task automatic create_cq_event(int slot);
    qevt_t event_value;
    event_value = '0;
    event_value.op = QEVT_CREATE_CQ;
    event_value.slot = slot_t'(slot);
    event_value.func = func_t'(5);
    event_value.qsize = 12'd15;
    send_qevt(event_value);
  endtask

  // The give-back of one grant of SQ 2, offered and held, then taken in the
  // cycle that is offset cycles after the creation of CQ slot cq_slot. The
  // creation is shown in the cycle after the negedge it is sent at.
  task automatic charged_case(int offset, int cq_slot, bit want_charged, string what);
    rel_seen.delete();
    rel_ready_direct = 1'b1;
    @(negedge clk);
    rsv_rel_ready = 1'b0;
    @(negedge clk);
    grant_one(2, (grant_room(2) < 2) ? grant_room(2) : 2);
    while (!rsv_rel_valid) @(negedge clk);
    repeat (3) @(negedge clk);
    fork
      begin
        repeat (4) @(negedge clk);
        create_cq_event(cq_slot);
      end
      begin
        repeat (5 + offset) @(negedge clk);
        rsv_rel_ready = 1'b1;
        @(negedge clk);
        rsv_rel_ready = 1'b0;
      end
    join
    repeat (4) @(negedge clk);
    rel_ready_direct = 1'b0;
    settle(what);
    if (rel_seen.size() != 1) begin
      fail($sformatf("%s: %0d give-backs taken, expected one", what, rel_seen.size()));
    end else if (rel_seen[0].charged != want_charged) begin
      fail($sformatf("%s: give-back charged %0d, expected %0d", what, rel_seen[0].charged,
                     want_charged));
    end
  endtask

  // A grant read while its CQ slot is created gives back uncharged
  task automatic held_case(bit same_cycle, string what);
    int unsigned count;
    rel_seen.delete();
    count = (grant_room(2) < 3) ? grant_room(2) : 3;
    ar_ready_pct = 0;
    fence[5] = 1'b0;
    @(negedge clk);
    if (same_cycle) begin
      fork
        begin
          @(negedge clk);
          grant_one(2, count);
        end
        create_cq_event(202);
      join
    end else begin
      grant_one(2, count);
      repeat (3) @(negedge clk);
      create_cq_event(202);
    end
    repeat (3) @(negedge clk);
    fence[5] = 1'b1;
    ar_ready_pct = 50;
    while (rel_seen.size() == 0) @(negedge clk);
    if (rel_seen[0].charged) begin
      fail($sformatf("%s: give-back of a read held at the creation of its CQ slot is charged",
                     what));
    end
  endtask

  // A grant accepted in the cycle of the deletion of its SQ is stale, so its
  // read is never issued and its reservations are given back
  task automatic stale_grant_case();
    int ars_before;
    qevt_t event_value;
    rel_seen.delete();
    fence[5] = 1'b0;
    ars_before = ars_total;
    event_value = '0;
    event_value.op = QEVT_DELETE_SQ;
    event_value.slot = sqs[3].slot;
    event_value.func = sqs[3].func;
    @(negedge clk);
    fork
      begin
        @(negedge clk);
        grant_one(3, (grant_room(3) < 4) ? grant_room(3) : 4);
      end
      send_qevt(event_value);
    join
    repeat (40) @(negedge clk);
    if (ars_total != ars_before) fail("read issued for a grant accepted as its SQ was deleted");
    if (rel_seen.size() != 1 || !rel_seen[0].charged) begin
      fail("grant accepted as its SQ was deleted not given back once, charged");
    end
    // The arbiter marks a grant it held at such an event stale, or at a
    // creation of its CQ slot uncharged
    rel_seen.delete();
    ars_before = ars_total;
    grant_one(3, (grant_room(3) < 2) ? grant_room(3) : 2, 1'b1, 1'b1);
    repeat (40) @(negedge clk);
    if (ars_total != ars_before) fail("read issued for a grant that arrived stale");
    if (rel_seen.size() != 1) fail("grant that arrived stale not given back once");
    fence[5] = 1'b1;
    rel_seen.delete();
    grant_one(3, (grant_room(3) < 2) ? grant_room(3) : 2, 1'b0, 1'b0);
    while (rel_seen.size() == 0) @(negedge clk);
    if (rel_seen[0].charged) fail("grant that arrived uncharged given back charged");
    drain("stale grant");
    settle("stale grant");
  endtask

  task automatic phase_charged();
    int start;
    start = cycle;
    fence[5] = 1'b1;
    may_release[5] = 1'b1;
    dropping[2] = 1'b1;
    dropping[3] = 1'b1;
    charged_case(-2, 202, 1'b1, "give-back taken two cycles before the creation");
    charged_case(-1, 202, 1'b1, "give-back taken one cycle before the creation");
    charged_case(0, 202, 1'b1, "give-back taken in the cycle of the creation");
    charged_case(1, 202, 1'b0, "give-back taken one cycle after the creation");
    charged_case(2, 202, 1'b0, "give-back taken two cycles after the creation");
    charged_case(1, 203, 1'b1, "creation of another CQ slot");
    held_case(1'b0, "read held");
    drain("read held");
    settle("read held");
    held_case(1'b1, "grant taken in the cycle of the creation");
    drain("grant at creation");
    settle("grant at creation");
    stale_grant_case();
    drain("charged");
    settle("charged");
    fence[5] = 1'b0;
    may_release[5] = 1'b0;
    begin
      qevt_t event_value;
      event_value = '0;
      event_value.op = QEVT_CLEAR_FUNC;
      event_value.func = func_t'(5);
      send_qevt(event_value);
    end
    foreach (sqs[q]) if (sqs[q].func == 5) create_sq(q);
    $display("tb_sq_fetch: phase charged done at cycle %0d (%0d cycles)", cycle, cycle - start);
  endtask

  // ==========================================================================
  // Two slots of one function freed in one cycle
  // ==========================================================================
  // Function 5 is held at a limit of two slots: a stale grant of SQ 2 waits
  // for the give-back register, which an earlier give-back holds, and a read
  // of two SQEs of SQ 3 waits with its second SQE for the hand-off register.
  // The hand-off register is taken, and the give-back register offset cycles
  // later, so that with the right offset the last SQE and the give-back are
  // loaded in one cycle. Both slots must then show free together, and the
  // room of the function must come back in the cycle after.

  function automatic int shown_of_func(int f);
    int n;
    n = 0;
    for (int i = 0; i < loop_slots; i++) begin
      if (slot_sq[i].valid && sq_of_slot(slot_sq[i].sq) >= 0
          && int'(sqs[sq_of_slot(slot_sq[i].sq)].func) == f) n++;
    end
    return n;
  endfunction

  task automatic two_free_case(int offset, output bit met);
    int unsigned last_index;
    bit sqe_new;
    bit rel_new;
    met = 1'b0;
    if (grant_room(3) < 2) begin
      grant_one(3, grant_room(3));
      drain("two frees, SQ 3 aligned");
    end
    rel_seen.delete();
    rel_ready_direct = 1'b1;
    sqe_ready_pct = 0;
    ar_ready_pct = 100;
    @(negedge clk);
    rsv_rel_ready = 1'b0;

    // Give-back register filled, then a second stale grant held behind it
    grant_one(2, 1, 1'b1, 1'b1);
    while (!rsv_rel_valid) @(negedge clk);
    grant_one(2, 1, 1'b1, 1'b1);
    repeat (4) @(negedge clk);
    if (shown_of_func(5) != 1) begin
      fail($sformatf("two frees: %0d slots of function 5 shown with one give-back waiting",
                     shown_of_func(5)));
    end

    // First SQE handed off and held, the second waits for the register
    last_index = (fetch_head[3] + 1) % sqs[3].entries;
    grant_one(3, 2);
    while (!(sqe_valid && sqe.slot == sqs[3].slot)) @(negedge clk);
    repeat (6) @(negedge clk);
    if (shown_of_func(5) != 2 || fetch_room[5]) begin
      fail($sformatf("two frees: function 5 shows %0d slots and room %0b at a limit of 2",
                     shown_of_func(5), fetch_room[5]));
    end

    // Hand-off register taken for one cycle, the give-back register offset cycles later
    sqe_ready_pct = 100;
    @(negedge clk);
    sqe_ready_pct = 0;
    repeat (offset) @(negedge clk);
    rsv_rel_ready = 1'b1;
    @(negedge clk);
    rsv_rel_ready = 1'b0;

    // New values on both outputs in one cycle: the last SQE of SQ 3 and the give-back of SQ 2
    for (int c = 0; c < 8 && !met; c++) begin
      sqe_new = sqe_valid && (!sqe_valid_prev || sqe_ready_prev) && sqe.slot == sqs[3].slot
                && int'(sqe.index) == last_index;
      rel_new = rsv_rel_valid && (!rel_valid_prev || rel_ready_prev) && rsv_rel.func == 5;
      if (sqe_new && rel_new) begin
        met = 1'b1;
        if (shown_of_func(5) != 0) begin
          fail($sformatf("two frees: %0d slots of function 5 still shown after both were freed",
                         shown_of_func(5)));
        end
        if (fetch_room[5]) fail("two frees: room of function 5 back before the count fell");
        if (rsv_rel.count != 4'd1 || rsv_rel_cq != cq_ref_of(2)) begin
          fail($sformatf("two frees: give-back of %0d for CQ %0d, expected 1 for CQ %0d",
                         rsv_rel.count, rsv_rel_cq.slot, cq_ref_of(2).slot));
        end
        @(negedge clk);
        if (!fetch_room[5]) fail("two frees: room of function 5 not back the cycle after");
      end else begin
        @(negedge clk);
      end
    end

    // Both registers emptied, and the stale grants given back in full
    rel_ready_direct = 1'b0;
    sqe_ready_pct = 70;
    ar_ready_pct = 50;
    drain("two frees");
    if (rel_seen.size() != 2) begin
      fail($sformatf("two frees: %0d give-backs taken, expected both stale grants",
                     rel_seen.size()));
    end
    settle("two frees");
  endtask

  task automatic phase_two_free();
    int start;
    bit met;
    int offset;
    start = cycle;
    func_limit = 5'(2);
    may_release[5] = 1'b1;
    dropping[2] = 1'b1;
    met = 1'b0;
    for (offset = 1; offset <= 4 && !met; offset++) two_free_case(offset, met);
    if (!met) begin
      fail("two frees: the last SQE and the give-back never loaded in one cycle");
    end else begin
      $display("tb_sq_fetch: two slots of function 5 freed in one cycle, give-back taken %0d %s",
               offset - 1, "cycles after the SQE");
    end
    may_release[5] = 1'b0;
    func_limit = 5'(8);
    create_sq(2);
    $display("tb_sq_fetch: phase two frees done at cycle %0d (%0d cycles)", cycle, cycle - start);
  endtask

  // ==========================================================================
  // Hand-off bound
  // ==========================================================================
  // Every slot lands reads back to back while the tracker is always ready and
  // the host sends the beats of each read together, so the landing banks are
  // written in turn. A read may go two cycles after its last beat is taken,
  // or once the last SQE of the read before it of its SQ is presented. It
  // then waits for at most 15 other reads of up to 3 x 8 + 1 cycles each, and
  // its first SQE is presented at most four cycles after it is taken.

  localparam int HandWaitMax = (FETCH_SLOTS - 1) * (3 * MAX_BURST_SQE + 1) + 6;

  typedef struct {
    int slot;
    int unsigned count;
    int unsigned sent;
    int landed_at;
  } hand_read_t;

  hand_read_t hand_reads[NUM_SQ][$];
  int hand_sq_of[FETCH_SLOTS];
  int hand_prev_done[NUM_SQ];
  int hand_worst[FETCH_SLOTS];
  int hand_measured[FETCH_SLOTS];
  int hand_cycles;
  int hand_full_cycles;
  bit hand_watching;

  task automatic hand_watch();
    bit valid_prev;
    bit ready_prev;
    valid_prev = 1'b0;
    ready_prev = 1'b0;
    foreach (hand_prev_done[q]) hand_prev_done[q] = -1;
    while (hand_watching) begin
      int q;
      int slot;
      int held;
      @(posedge clk);
      if (ar_valid && ar_ready) begin
        q = sq_of_addr(ar.addr);
        slot = int'(ar.id) % FETCH_SLOTS;
        hand_reads[q].push_back('{slot: slot, count: (ar.len + 1) / 2, sent: 0, landed_at: -1});
        hand_sq_of[slot] = q;
      end
      if (r_valid && r_ready && r.last) begin
        bit found;
        slot = int'(r.id) % FETCH_SLOTS;
        q = hand_sq_of[slot];
        found = 1'b0;
        foreach (hand_reads[q][i]) begin
          if (!found && hand_reads[q][i].slot == slot && hand_reads[q][i].landed_at < 0) begin
            hand_reads[q][i].landed_at = cycle;
            found = 1'b1;
          end
        end
        if (!found) fail($sformatf("hand-off bound: last beat for slot %0d with no read", slot));
      end
      if (sqe_valid && (!valid_prev || ready_prev)) begin
        q = sq_of_slot(sqe.slot);
        if (q < 0 || hand_reads[q].size() == 0) begin
          fail($sformatf("hand-off bound: SQE of slot %0d with no read open", sqe.slot));
        end else begin
          if (hand_reads[q][0].sent == 0) begin
            int start;
            int waited;
            slot = hand_reads[q][0].slot;
            start = hand_reads[q][0].landed_at;
            if (hand_prev_done[q] > start) start = hand_prev_done[q];
            waited = cycle - start;
            if (hand_reads[q][0].landed_at < 0) begin
              fail($sformatf("hand-off bound: SQE of fetch slot %0d before its read landed", slot));
            end else if (waited > HandWaitMax) begin
              fail($sformatf("hand-off bound: read of fetch slot %0d waited %0d cycles, over %0d",
                             slot, waited, HandWaitMax));
            end
            hand_measured[slot]++;
            if (waited > hand_worst[slot]) hand_worst[slot] = waited;
          end
          hand_reads[q][0].sent++;
          if (hand_reads[q][0].sent == hand_reads[q][0].count) begin
            void'(hand_reads[q].pop_front());
            hand_prev_done[q] = cycle;
          end
        end
      end
      held = 0;
      for (int i = 0; i < loop_slots; i++) if (slot_sq[i].valid) held++;
      hand_cycles++;
      if (held == FETCH_SLOTS) hand_full_cycles++;
      valid_prev = sqe_valid;
      ready_prev = sqe_ready;
    end
  endtask

  // ==========================================================================
  // Destinations
  // ==========================================================================
  // A destination that stops taking commands holds only its own reads, and
  // those stop at its share of the fetch slots. The grant source follows
  // dest_room as the arbiter does, and may decide up to DEST_ROOM_AHEAD
  // grants beyond the room it saw.

  function automatic bit dest_open(int admin);
    foreach (expected[q]) if ((sqs[q].qid == 0) == admin && expected[q].size() != 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int dest_held(int admin);
    int held;
    held = 0;
    foreach (lim_held_sq[q]) if ((sqs[q].qid == 0) == admin) held += lim_held_sq[q];
    return held;
  endfunction

  // An SQ with entries to grant whose destination the room allows, of the
  // destination given unless it is -1
  function automatic int dest_pick(dest_room_t seen, int admin);
    int first;
    first = $urandom_range(NUM_SQ - 1);
    for (int k = 0; k < NUM_SQ; k++) begin
      int q;
      q = (first + k) % NUM_SQ;
      if (grant_room(q) != 0 && ((sqs[q].qid == 0) ? seen.admin : seen.io)
          && (admin < 0 || admin == int'(sqs[q].qid == 0))) begin
        return q;
      end
    end
    return -1;
  endfunction

  // A destination one grant short of its room's threshold gets DEST_ROOM_AHEAD
  // more grants on the room it saw, which takes it to its whole share
  task automatic dest_grant_one(int s);
    int unsigned room;
    int unsigned count;
    room  = grant_room(s);
    count = $urandom_range(room, 1);
    if (chance(30)) count = room;
    grant_one(s, count);
    grants_made++;
  endtask

  // Grants go on until the stopped destination has held its whole share, or
  // for at most four times the grants asked for
  task automatic dest_grant_loop(int stopped);
    dest_room_t seen;
    int s;
    int admin;
    int ahead;
    int most;
    most = 0;
    while (grants_made < grants_wanted
           || (most < (stopped ? ADMIN_FETCH_SLOTS : IO_FETCH_SLOTS)
               && grants_made < 4 * grants_wanted)) begin
      most = stopped ? admin_slots_most : io_slots_most;
      @(negedge clk);
      if (!chance(grant_pct)) continue;
      seen = dest_room;
      s = dest_pick(seen, -1);
      if (s < 0) continue;
      admin = int'(sqs[s].qid == 0);
      ahead = 0;
      if (dest_held(admin) + 1 + DEST_ROOM_AHEAD >= (admin ? ADMIN_FETCH_SLOTS : IO_FETCH_SLOTS)) begin
        ahead = (admin ? ADMIN_FETCH_SLOTS : IO_FETCH_SLOTS) - dest_held(admin) - 1;
        if (ahead > DEST_ROOM_AHEAD) ahead = DEST_ROOM_AHEAD;
        if (ahead < 0) ahead = 0;
      end
      dest_grant_one(s);
      for (int k = 0; k < ahead; k++) begin
        s = dest_pick(seen, admin);
        if (s < 0) break;
        dest_grant_one(s);
      end
    end
  endtask

  function automatic int slots_of_func(int f);
    int held;
    held = 0;
    for (int i = 0; i < FETCH_SLOTS; i++) begin
      if (slot_sq[i].valid && sq_of_slot(slot_sq[i].sq) >= 0
          && int'(sqs[sq_of_slot(slot_sq[i].sq)].func) == f) begin
        held++;
      end
    end
    return held;
  endfunction

  // The function with the most slots at the stopped destination is reset.
  // Its reads need no place to be dropped, so every slot of it is freed
  // while the destination stays stopped.
  task automatic fence_stuck(int admin, string name, output int f);
    int most;
    int waited;
    most = 0;
    f = -1;
    foreach (sqs[q]) begin
      int held;
      held = 0;
      for (int i = 0; i < FETCH_SLOTS; i++) begin
        if (slot_sq[i].valid && slot_sq[i].sq == sqs[q].slot) held++;
      end
      if ((sqs[q].qid == 0) == admin && held > most) begin
        most = held;
        f = int'(sqs[q].func);
      end
    end
    if (f < 0) begin
      fail($sformatf("%s: no read held at the stopped destination", name));
      return;
    end
    @(negedge clk);
    fence[f] = 1'b1;
    may_release[f] = 1'b1;
    foreach (sqs[q]) if (int'(sqs[q].func) == f) dropping[q] = 1'b1;
    waited = 0;
    while (slots_of_func(f) != 0 && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    if (slots_of_func(f) != 0) begin
      fail($sformatf("%s: function %0d keeps %0d fetch slots %0d cycles after its fence", name, f,
                     slots_of_func(f), waited));
    end
    $display("tb_sq_fetch: %s: function %0d fenced with %0d slots held, all freed in %0d cycles",
             name, f, most, waited);
  endtask

  task automatic unfence(int f);
    qevt_t event_value;
    event_value = '0;
    event_value.op = QEVT_CLEAR_FUNC;
    event_value.func = func_t'(f);
    send_qevt(event_value);
    fence[f] = 1'b0;
    may_release[f] = 1'b0;
    foreach (sqs[q]) if (int'(sqs[q].func) == f) create_sq(q);
  endtask

  task automatic dest_stop(int admin, string name);
    int start;
    int waited;
    int most;
    int fenced;
    start = cycle;
    admin_slots_most = 0;
    io_slots_most = 0;
    disp_take_pct[admin] = 0;
    set_knobs(400, 70, 90, 60);
    dest_grant_loop(admin);
    waited = 0;
    while (dest_open(!admin) && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    if (dest_open(!admin)) begin
      fail($sformatf("%s: SQEs of the other destination not handed off after %0d cycles", name,
                     waited));
    end
    if (!dest_open(admin)) fail($sformatf("%s: no SQE of the stopped destination was held", name));
    most = admin ? admin_slots_most : io_slots_most;
    if (most != (admin ? ADMIN_FETCH_SLOTS : IO_FETCH_SLOTS)) begin
      fail($sformatf("%s: the stopped destination held only %0d fetch slots", name, most));
    end
    $display("tb_sq_fetch: %s: the stopped destination held up to %0d fetch slots, the other drained %0d cycles after the last grant",
             name, most, waited);
    fence_stuck(admin, name, fenced);
    disp_take_pct[admin] = 100;
    drain(name);
    settle(name);
    check_heads_final(name);
    if (fenced >= 0) unfence(fenced);
    $display("tb_sq_fetch: phase %s done at cycle %0d (%0d cycles)", name, cycle, cycle - start);
  endtask

  task automatic phase_dest();
    func_limit = '0;
    dest_stop(1, "mailbox stopped");
    dest_stop(0, "back end stopped");
    func_limit = 5'(8);
    if (admin_room_low_cycles == 0 || io_room_low_cycles == 0) fail("a destination room never fell");
  endtask

  task automatic phase_hand_bound();
    int start;
    start = cycle;
    lat_min = 2;
    lat_max = 20;
    r_valid_pct = 100;
    r_whole = 1'b1;
    set_knobs(1500, 100, 100, 100);
    hand_watching = 1'b1;
    fork
      hand_watch();
    join_none
    grant_loop();
    drain("hand-off bound");
    hand_watching = 1'b0;
    @(posedge clk);
    settle("hand-off bound");
    check_heads_final("hand-off bound");
    r_whole = 1'b0;
    for (int i = 0; i < FETCH_SLOTS; i++) begin
      $display("tb_sq_fetch: hand-off bound: fetch slot %0d, %0d reads, longest wait %0d cycles", i,
               hand_measured[i], hand_worst[i]);
    end
    $display("tb_sq_fetch: hand-off bound: every slot held in %0d of %0d cycles, bound %0d cycles",
             hand_full_cycles, hand_cycles, HandWaitMax);
    if (hand_measured[FETCH_SLOTS-1] < 20) begin
      fail($sformatf("hand-off bound: only %0d reads of fetch slot %0d handed off",
                     hand_measured[FETCH_SLOTS-1], FETCH_SLOTS - 1));
    end
    if (2 * hand_full_cycles < hand_cycles) begin
      fail("hand-off bound: the slots were not all held for half of the cycles");
    end
    $display("tb_sq_fetch: phase hand-off bound done at cycle %0d (%0d cycles)", cycle,
             cycle - start);
  endtask

  initial begin
    string test;
    cycle = 0;
    errors = 0;
    last_progress = 0;
    if (!$value$plusargs("HN_MAX_CYCLES=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("HN_MAX_IDLE=%d", watchdog_limit)) watchdog_limit = 5000;
    if (!$value$plusargs("HN_TEST=%s", test)) test = "traffic";
    lat_min = 1;
    lat_max = 80;
    r_valid_pct = 70;
    ar_ready_pct = 50;
    sqe_ready_pct = 70;
    fence = '0;
    grant = '0;
    grant_valid = 1'b0;
    qevt = '0;
    qevt_valid = 1'b0;
    r = '0;
    foreach (undelivered[s]) undelivered[s] = 0;
    error_read_sq = -1;
    rel_ready_direct = 1'b0;
    func_limit = 5'(8);
    limit_walk = 1'b0;
    chead_pause = 1'b1;
    chead_fixed_slot = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    create_sqs();
    last_progress = cycle;
    chead_pause   = 1'b0;

    // The limits test runs the traffic phases and the charged-bit cases
    // while the function limit moves, and keeps every phase call in one
    // place
    if (!(test inside {"traffic", "charged", "limits", "two_free", "hand_bound", "dest"})) begin
      fail($sformatf("unknown test %s", test));
    end
    limit_walk = (test == "limits");
    if (test inside {"charged", "two_free"}) run_phase("before", 300, 50, 70, 60);
    if (test == "two_free") phase_two_free();
    if (test == "hand_bound") phase_hand_bound();
    if (test == "dest") phase_dest();
    if (test inside {"traffic", "limits"}) begin
      // AR ready at random, high in cycles without a request as often as with one
      run_phase("random ready", 1500, 50, 70, 60);
      // AR ready held high, so it is high in every cycle without a request
      run_phase("ready always", 600, 100, 90, 80);
      // AR ready rare, so requests wait with valid held
      run_phase("ready rare", 300, 8, 100, 90);
      // Hand-off back-pressure
      run_phase("slow hand-off", 300, 60, 15, 90);
      phase_fence();
      run_phase("after fence", 300, 50, 70, 80);
    end
    if (test inside {"charged", "limits"}) phase_charged();
    if (test inside {"charged", "two_free"}) run_phase("after", 300, 50, 70, 60);
    if (test inside {"traffic", "limits"}) begin
      // A low limit, held, while the fetch error's event may wait for its register
      if (limit_walk) begin
        limit_walk = 1'b0;
        func_limit = 5'(2);
      end
      phase_fetch_error();
    end
    if (test == "limits") begin
      if (room_low_cycles == 0) fail("fetch_room never fell");
      if (frees_hand == 0 || frees_rel == 0) fail("a release path was never taken");
    end

    repeat (20) @(posedge clk);
    $display("tb_sq_fetch: %0d grants, %0d reads, %0d SQEs handed off, %0d errors", grants_total,
             ars_total, sqes_total, errors);
    $display(
        "tb_sq_fetch: AR ready alone in %0d cycles, consumed head checked %0d times (%0d not 0)",
        ready_alone, chead_checks, chead_moved);
    if (ars_total + grants_unissued != grants_total) begin
      fail($sformatf(
           "%0d reads and %0d grants dropped unissued for %0d grants",
           ars_total,
           grants_unissued,
           grants_total
           ));
    end
    $display("tb_sq_fetch: limit model checked %0d cycles, room low in %0d, %0d slots freed by hand-off, %0d by give-back, %0d by an event after its give-back",
             room_checks, room_low_cycles, frees_hand, frees_rel, frees_evt_last);
    if (ready_alone == 0) fail("AR ready was never high without a request");
    if (chead_moved == 0) fail("the consumed head was never seen to move");
    finish_test();
  end

  // ==========================================================================
  // Dispatch queues of the tracker
  // ==========================================================================

  `include "hn_unit_disp.svh"

endmodule
