// ============================================================================
// hn_sq_fetch.sv : SQE fetch slots and consumed heads
// ============================================================================

`include "hn_assert.svh"

module hn_sq_fetch
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64,
    parameter int unsigned NUM_VQ   = 514
) (
    input logic clk_i,
    input logic rst_ni,

    // Grants
    input  grant_t grant_i,
    input  logic   grant_valid_i,
    output logic   grant_ready_o,

    // Context changes
    input  qevt_t                qevt_i,
    input  logic                 qevt_valid_i,
    output logic                 qevt_ready_o,
    input  logic  [NUM_FUNC-1:0] func_fence_i,

    // Host reads
    output axi_a_t ar_o,
    output logic   ar_valid_o,
    input  logic   ar_ready_i,
    input  axi_r_t r_i,
    input  logic   r_valid_i,
    output logic   r_ready_o,

    // Landed SQEs and reservations given back
    output sqe_land_t sqe_o,
    output logic      sqe_valid_o,
    input  logic      sqe_ready_i,
    output tag_rsv_t  rsv_rel_o,
    output cq_ref_t   rsv_rel_cq_o,
    output logic      rsv_rel_charged_o,
    output logic      rsv_rel_valid_o,
    input  logic      rsv_rel_ready_i,

    // Dispatch queue places given back by the tracker
    input disp_free_t disp_free_i,

    // Consumed head read, combinational from the address
    input  slot_t chead_rd_slot_i,
    output qptr_t chead_rd_o,

    // Fetch errors
    output logic    fatal_valid_o,
    output func_t   fatal_func_o,
    output fw_evt_t evt_o,
    output logic    evt_valid_o,
    input  logic    evt_ready_i,

    // Slot limits shown to the arbiter
    input  logic        [FETCH_LIMIT_W-1:0] cfg_fetch_func_limit_i,
    output logic        [     NUM_FUNC-1:0] fetch_room_o,
    output fetch_slot_t [  FETCH_SLOTS-1:0] slot_sq_o,
    output dest_room_t                      dest_room_o,

    output logic idle_o
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================

  localparam int unsigned FIDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned VQ_IDX_W = $clog2(NUM_VQ);
  localparam int unsigned IDX_W = $clog2(FETCH_SLOTS);
  localparam int unsigned SQE_IDX_W = $clog2(MAX_BURST_SQE);
  localparam int unsigned BANK_DEPTH = FETCH_SLOTS * MAX_BURST_SQE;
  localparam int unsigned BANK_ADDR_W = IDX_W + SQE_IDX_W;
  localparam int unsigned BEATS_W = SQE_IDX_W + 2;
  localparam int unsigned BASE_W = $bits(hpage_t) + QPTR_W;
  localparam int unsigned HALF_W = SQE_W / 2;

  typedef logic [IDX_W-1:0] idx_t;

  typedef enum logic [2:0] {
    FS_FREE,
    FS_ADDR,
    FS_READ,
    FS_LANDED,
    FS_HAND,
    FS_REL
  } slot_state_e;

  typedef struct packed {
    slot_t      sq;
    func_t      func;
    qid_t       qid;
    cq_ref_t    cq;
    qptr_t      head;
    qptr_t      next_head;
    logic [3:0] count;
  } slot_info_t;

  // ==========================================================================
  // Slot records
  // ==========================================================================

  slot_state_e [FETCH_SLOTS-1:0]              state_q;
  slot_state_e [FETCH_SLOTS-1:0]              state_d;
  slot_info_t  [FETCH_SLOTS-1:0]              info_q;
  logic        [FETCH_SLOTS-1:0][BEATS_W-1:0] beats_q;
  logic        [FETCH_SLOTS-1:0]              err_q;
  logic        [FETCH_SLOTS-1:0]              err_loud_q;
  logic        [FETCH_SLOTS-1:0]              stale_q;
  logic        [FETCH_SLOTS-1:0]              charged_q;
  logic        [FETCH_SLOTS-1:0]              youngest_q;
  logic        [FETCH_SLOTS-1:0]              has_pred_q;
  idx_t        [FETCH_SLOTS-1:0]              pred_q;
  logic        [FETCH_SLOTS-1:0][        3:0] rel_count_q;
  logic        [FETCH_SLOTS-1:0]              need_evt_q;
  logic        [FETCH_SLOTS-1:0]              admin_q;

  logic                                       ready_q;
  logic        [FETCH_SLOTS-1:0]              slot_free;
  logic        [FETCH_SLOTS-1:0]              free_now;
  logic                                       any_free;
  idx_t                                       alloc_idx;
  logic                                       grant_take;
  logic        [FETCH_SLOTS-1:0]              pred_match;
  idx_t                                       pred_idx;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FIDX_W-1:0] fidx(func_t func);
    return func[FIDX_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic fenced(logic [NUM_FUNC-1:0] fence, func_t func);
    return fence[fidx(func)];
  endfunction

  function automatic logic [FETCH_SLOTS-1:0] slots_in(slot_state_e [FETCH_SLOTS-1:0] states,
                                                      slot_state_e state);
    for (int unsigned i = 0; i < FETCH_SLOTS; i++) slots_in[i] = (states[i] == state);
  endfunction

  function automatic idx_t lowest(logic [FETCH_SLOTS-1:0] slots);
    lowest = '0;
    for (int i = FETCH_SLOTS - 1; i >= 0; i--) begin
      if (slots[i]) begin
        lowest = idx_t'(i);
      end
    end
  endfunction

  assign slot_free = slots_in(state_q, FS_FREE);
  assign alloc_idx = lowest(slot_free);
  assign any_free  = |slot_free;

  // ==========================================================================
  // Queue base and size
  // ==========================================================================
  // A queue creation writes the one-port RAM and holds grants off for that
  // cycle, so the context event never waits.

  logic                  base_we;
  logic                  base_req;
  logic   [VQ_IDX_W-1:0] base_addr;
  logic   [  BASE_W-1:0] base_wdata;
  logic   [  BASE_W-1:0] base_rdata;
  hpage_t                base_page;
  qptr_t                 base_qsize;

  assign base_we    = qevt_valid_i && (qevt_i.op == QEVT_CREATE_SQ);
  assign base_req   = base_we || grant_take;
  assign base_addr  = base_we ? VQ_IDX_W'(qevt_i.slot) : VQ_IDX_W'(grant_i.slot);
  assign base_wdata = {qevt_i.qsize, qevt_i.base_page};
  assign {base_qsize, base_page} = base_rdata;

  hn_ram_sp #(
      .DEPTH(NUM_VQ),
      .WIDTH(BASE_W)
  ) u_base_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (base_req),
      .we_i   (base_we),
      .addr_i (base_addr),
      .wdata_i(base_wdata),
      .rdata_o(base_rdata)
  );

  assign qevt_ready_o = ready_q;

  // Fields of other context events
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_qevt;
  assign unused_qevt = ^{qevt_i.qid, qevt_i.cq_slot, qevt_i.is_admin, qevt_i.prio,
                         qevt_i.vi_slot, qevt_i.ien};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Grant intake and read address
  // ==========================================================================

  logic   s1_valid_q;
  idx_t   s1_idx_q;
  logic   cand_valid_q;
  logic   cand_shown_q;
  idx_t   cand_idx_q;
  haddr_t cand_addr_q;
  logic   cand_drop;
  logic   ar_fire;
  qptr_t  s1_sum;
  qptr_t  s1_next_head;
  hpage_t s1_page;

  assign grant_ready_o = ready_q && any_free && !s1_valid_q && !cand_valid_q && !base_we;
  assign grant_take    = grant_valid_i && grant_ready_o;

  // The new read waits behind the youngest read still held for its SQ
  always_comb begin
    for (int unsigned i = 0; i < FETCH_SLOTS; i++) begin
      pred_match[i] = !slot_free[i] && !free_now[i] && youngest_q[i] && (info_q[i].sq == grant_i.slot);
    end
  end

  always_comb begin
    pred_idx = '0;
    for (int unsigned i = 0; i < FETCH_SLOTS; i++) begin
      if (pred_match[i]) begin
        pred_idx = idx_t'(i);
      end
    end
  end

  // Entry address and consumed head after the read
  assign s1_sum = info_q[s1_idx_q].head + QPTR_W'(info_q[s1_idx_q].count);
  assign s1_next_head = (s1_sum == base_qsize + 1'b1) ? '0 : s1_sum;
  assign s1_page = base_page + hpage_t'(info_q[s1_idx_q].head[QPTR_W-1:6]);

  assign cand_drop = cand_valid_q && !cand_shown_q && (fenced(
      func_fence_i, info_q[cand_idx_q].func
  ) || stale_q[cand_idx_q]);
  assign ar_valid_o = cand_valid_q && !cand_drop;
  assign ar_fire = ar_valid_o && ar_ready_i;

  always_comb begin
    ar_o      = '0;
    ar_o.id   = {MID_FETCH, 1'b0, cand_idx_q};
    ar_o.addr = cand_addr_q;
    ar_o.len  = {3'b0, info_q[cand_idx_q].count, 1'b0} - 8'd1;
    ar_o.user = info_q[cand_idx_q].func;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      s1_valid_q   <= 1'b0;
      s1_idx_q     <= '0;
      cand_valid_q <= 1'b0;
      cand_shown_q <= 1'b0;
      cand_idx_q   <= '0;
      cand_addr_q  <= '0;
    end else begin
      ready_q    <= 1'b1;
      s1_valid_q <= grant_take;
      if (grant_take) begin
        s1_idx_q <= alloc_idx;
      end

      if (s1_valid_q) begin
        cand_valid_q <= 1'b1;
        cand_idx_q   <= s1_idx_q;
        cand_addr_q  <= {s1_page, info_q[s1_idx_q].head[5:0], 6'b0};
      end else if (ar_fire || cand_drop) begin
        cand_valid_q <= 1'b0;
      end
      cand_shown_q <= ar_valid_o && !ar_ready_i;
    end
  end

  // ==========================================================================
  // Read data landing
  // ==========================================================================
  // Every slot owns its landing rows, so beats are always accepted. A beat is
  // registered, then written to the bank of its parity.

  logic               rq_valid_q;
  idx_t               rq_idx_q;
  logic [ DATA_W-1:0] rq_data_q;
  logic               rq_err_q;
  logic               rq_last_q;
  logic [BEATS_W-1:0] rq_beat;
  logic               rq_bank;

  assign r_ready_o = ready_q;
  assign rq_beat   = beats_q[rq_idx_q];
  assign rq_bank   = rq_beat[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_valid_q <= 1'b0;
      rq_idx_q   <= '0;
      rq_data_q  <= '0;
      rq_err_q   <= 1'b0;
      rq_last_q  <= 1'b0;
    end else begin
      rq_valid_q <= r_valid_i && r_ready_o;
      if (r_valid_i && r_ready_o) begin
        rq_idx_q  <= r_i.id[IDX_W-1:0];
        rq_data_q <= r_i.data;
        rq_err_q  <= (r_i.resp != AXI_RESP_OKAY);
        rq_last_q <= r_i.last;
      end
    end
  end

  // ==========================================================================
  // Landing banks
  // ==========================================================================
  // Bank 0 holds the low half of every SQE and bank 1 the high half. A beat
  // write wins its bank, and the hand-off reads the other half meanwhile.

  logic [            1:0]                  bank_wr;
  logic [            1:0]                  bank_rd;
  logic [            1:0][BANK_ADDR_W-1:0] bank_addr;
  logic [            1:0][     HALF_W-1:0] bank_rdata;
  logic [BANK_ADDR_W-1:0]                  wr_row;
  logic [BANK_ADDR_W-1:0]                  rd_row;

  logic [FETCH_SLOTS-1:0][  SQE_IDX_W-1:0] pos_q;
  logic                                    hand_active_q;
  idx_t                                    hand_idx_q;
  logic [  SQE_IDX_W-1:0]                  hand_pos_q;
  logic [            1:0]                  got_q;
  logic [            1:0]                  rd_pend_q;

  assign wr_row = {rq_idx_q, rq_beat[SQE_IDX_W:1]};
  assign rd_row = {hand_idx_q, hand_pos_q};

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign bank_wr[b]   = rq_valid_q && (rq_bank == 1'(b));
    assign bank_addr[b] = bank_wr[b] ? wr_row : rd_row;

    hn_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(HALF_W)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_wr[b] || bank_rd[b]),
        .we_i   (bank_wr[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(rq_data_q),
        .rdata_o(bank_rdata[b])
    );
  end

  // ==========================================================================
  // Dispatch queue places
  // ==========================================================================
  // Each SQE takes a place in the tracker's queue of its destination when it
  // is captured, and the tracker gives the place back when the command
  // leaves the queue.

  logic [DISP_CREDIT_W-1:0] credit_admin_q;
  logic [DISP_CREDIT_W-1:0] credit_io_q;
  logic                     credit_admin;
  logic                     credit_io;
  logic                     hand_admin_q;
  logic                     hand_credit;
  logic                     credit_take_admin;
  logic                     credit_take_io;

  assign credit_admin = (credit_admin_q != '0);
  assign credit_io    = (credit_io_q != '0);
  assign hand_credit  = hand_admin_q ? credit_admin : credit_io;

  // A read that will be dropped needs no place, so a function reset never
  // waits for a stopped destination. The flag is registered to keep the
  // fence input off the hand-off pick, and the hand-off checks the fence
  // again before each SQE.
  logic [FETCH_SLOTS-1:0] drop_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_due_q <= '0;
    end else begin
      for (int unsigned i = 0; i < FETCH_SLOTS; i++) begin
        drop_due_q[i] <= err_q[i] || stale_q[i] || fenced(func_fence_i, info_q[i].func);
      end
    end
  end

  // ==========================================================================
  // SQE hand-off
  // ==========================================================================
  // A landed read is handed off once every earlier read of its SQ has been
  // retired, so SQEs and consumed heads move in grant order per SQ. Reads
  // that may go are taken in round robin of slot number, starting after the
  // last one taken. A read whose destination has no place left waits, and
  // one that runs out of places part way is parked with its position, so a
  // destination that stops taking commands holds only its own reads.

  logic       [FETCH_SLOTS-1:0] hand_elig;
  logic       [FETCH_SLOTS-1:0] hand_after;
  logic       [FETCH_SLOTS-1:0] hand_pool;
  logic                         hand_pick;
  idx_t                         hand_pick_idx;
  logic                         sqe_valid_q;
  sqe_land_t                    sqe_q;
  logic                         out_free;
  logic                         sqe_start;
  logic                         hand_drop;
  logic                         hand_park;
  logic                         sqe_done;
  logic                         hand_last;
  logic                         retire;
  slot_info_t                   hand_info;

  always_comb begin
    for (int unsigned i = 0; i < FETCH_SLOTS; i++) begin
      hand_elig[i] = (state_q[i] == FS_LANDED) && !has_pred_q[i]
                  && ((admin_q[i] ? credit_admin : credit_io) || drop_due_q[i]);
    end
  end

  // Slots after the last one taken, else the lowest. hand_idx_q still names
  // the last slot taken once its hand-off has ended.
  assign hand_after    = hand_elig & ~((FETCH_SLOTS'(2) << hand_idx_q) - 1'b1);
  assign hand_pool     = (hand_after != '0) ? hand_after : hand_elig;
  assign hand_pick_idx = lowest(hand_pool);

  assign hand_pick = !hand_active_q && (|hand_elig);
  assign hand_info = info_q[hand_idx_q];

  // The CQ of a grant is only given back with a release
  logic unused_hand_cq;

  assign unused_hand_cq = ^hand_info.cq;
  assign out_free = !sqe_valid_q || sqe_ready_i;

  // Fence, stale slot and error are checked before each SQE
  assign sqe_start = hand_active_q && (got_q == 2'b00) && (rd_pend_q == 2'b00);
  assign hand_drop = sqe_start && (err_q[hand_idx_q] || stale_q[hand_idx_q] || fenced(
      func_fence_i, hand_info.func
  ));
  assign hand_park = sqe_start && !hand_drop && !hand_credit;

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      bank_rd[b] = hand_active_q && !hand_drop && !hand_park && !got_q[b] && !rd_pend_q[b]
                && !bank_wr[b] && out_free;
    end
  end

  // Both halves captured by the end of this cycle
  assign sqe_done  = hand_active_q && ((got_q | rd_pend_q) == 2'b11) && (rd_pend_q != 2'b00);
  assign hand_last = ({1'b0, hand_pos_q} + 1'b1) == hand_info.count;
  assign retire    = sqe_done && hand_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hand_active_q <= 1'b0;
      hand_idx_q    <= '0;
      hand_pos_q    <= '0;
      hand_admin_q  <= 1'b0;
      got_q         <= '0;
      rd_pend_q     <= '0;
      sqe_valid_q   <= 1'b0;
      sqe_q         <= '0;
    end else begin
      rd_pend_q <= bank_rd;

      if (sqe_valid_q && sqe_ready_i) begin
        sqe_valid_q <= 1'b0;
      end

      if (rd_pend_q[0]) begin
        sqe_q.sqe[HALF_W-1:0] <= bank_rdata[0];
      end
      if (rd_pend_q[1]) begin
        sqe_q.sqe[SQE_W-1:HALF_W] <= bank_rdata[1];
      end

      if (hand_pick) begin
        hand_active_q <= 1'b1;
        hand_idx_q    <= hand_pick_idx;
        hand_pos_q    <= pos_q[hand_pick_idx];
        hand_admin_q  <= admin_q[hand_pick_idx];
        got_q         <= '0;
      end else if (hand_drop || hand_park) begin
        hand_active_q <= 1'b0;
      end else if (sqe_done) begin
        sqe_valid_q <= 1'b1;
        sqe_q.slot  <= hand_info.sq;
        sqe_q.func  <= hand_info.func;
        sqe_q.qid   <= hand_info.qid;
        sqe_q.index <= hand_info.head + QPTR_W'(hand_pos_q);
        got_q       <= '0;
        hand_pos_q  <= hand_pos_q + 1'b1;
        if (hand_last) begin
          hand_active_q <= 1'b0;
        end
      end else begin
        got_q <= got_q | rd_pend_q;
      end
    end
  end

  assign sqe_o       = sqe_q;
  assign sqe_valid_o = sqe_valid_q;

  assign credit_take_admin = sqe_done && hand_admin_q;
  assign credit_take_io    = sqe_done && !hand_admin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_admin_q <= DISP_CREDIT_W'(ADMIN_DISP_DEPTH);
      credit_io_q    <= DISP_CREDIT_W'(IO_DISP_DEPTH);
    end else begin
      credit_admin_q <= credit_admin_q - DISP_CREDIT_W'(credit_take_admin)
                      + DISP_CREDIT_W'(disp_free_i.admin);
      credit_io_q <= credit_io_q - DISP_CREDIT_W'(credit_take_io) + DISP_CREDIT_W'(disp_free_i.io);
    end
  end

  // ==========================================================================
  // Reservation release and error report
  // ==========================================================================

  logic     [FETCH_SLOTS-1:0] rel_elig;
  idx_t                       rel_idx;
  logic                       rel_any;
  logic                       rel_load;
  logic                       evt_load;
  logic                       rel_free;
  logic                       rel_valid_q;
  tag_rsv_t                   rel_q;
  cq_ref_t                    rel_cq_q;
  logic                       rel_charged_q;
  logic                       evt_valid_q;
  fw_evt_t                    evt_q;
  logic                       fatal_q;
  func_t                      fatal_func_q;

  assign rel_elig = slots_in(state_q, FS_REL);
  assign rel_idx  = lowest(rel_elig);
  assign rel_any  = |rel_elig;
  assign rel_load = rel_any && (rel_count_q[rel_idx] != '0) && (!rel_valid_q || rsv_rel_ready_i);
  assign evt_load = rel_any && need_evt_q[rel_idx] && (!evt_valid_q || evt_ready_i);

  // A released slot is free once its release and its report are loaded
  assign rel_free = rel_any && (rel_count_q[rel_idx] == '0 || rel_load)
                 && (!need_evt_q[rel_idx] || evt_load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_q  <= 1'b0;
      rel_q        <= '0;
      rel_cq_q     <= '0;
      rel_charged_q <= 1'b0;
      evt_valid_q  <= 1'b0;
      evt_q        <= '0;
      fatal_q      <= 1'b0;
      fatal_func_q <= '0;
    end else begin
      if (rel_load) begin
        rel_valid_q       <= 1'b1;
        rel_q.func        <= info_q[rel_idx].func;
        rel_q.release_rsv <= 1'b1;
        rel_q.count       <= rel_count_q[rel_idx];
        rel_cq_q          <= info_q[rel_idx].cq;
        rel_charged_q     <= charged_q[rel_idx]
                          && !(qevt_valid_i
                               && qevt_uncharges(qevt_i.op, qevt_i.slot, info_q[rel_idx].cq.slot));
      end else begin
        if (rsv_rel_ready_i) begin
          rel_valid_q <= 1'b0;
        end
        // A give-back not yet taken loses its charge to a creation of its CQ
        if (qevt_valid_i && qevt_uncharges(qevt_i.op, qevt_i.slot, rel_cq_q.slot)) begin
          rel_charged_q <= 1'b0;
        end
      end

      fatal_q <= evt_load;
      if (evt_load) begin
        evt_valid_q  <= 1'b1;
        evt_q.code   <= EVT_SQE_FETCH_ERROR;
        evt_q.func   <= info_q[rel_idx].func;
        evt_q.info   <= 16'(info_q[rel_idx].qid);
        fatal_func_q <= info_q[rel_idx].func;
      end else if (evt_ready_i) begin
        evt_valid_q <= 1'b0;
      end
    end
  end

  assign rsv_rel_o       = rel_q;
  assign rsv_rel_cq_o    = rel_cq_q;
  assign rsv_rel_charged_o = rel_charged_q;
  assign rsv_rel_valid_o = rel_valid_q;
  assign evt_o           = evt_q;
  assign evt_valid_o     = evt_valid_q;
  assign fatal_valid_o   = fatal_q;
  assign fatal_func_o    = fatal_func_q;

  // ==========================================================================
  // Slot state
  // ==========================================================================

  logic grant_stale;
  logic grant_charged;

  // A grant taken in the cycle of a context event sees that event too
  assign grant_stale   = grant_i.stale
                       || (qevt_valid_i
                           && qevt_stales(qevt_i.op, qevt_i.slot, qevt_i.func, grant_i.slot, grant_i.func));
  assign grant_charged = grant_i.charged
                       && !(qevt_valid_i && qevt_uncharges(qevt_i.op, qevt_i.slot, grant_i.cq.slot));

  always_comb begin
    state_d  = state_q;
    free_now = '0;

    if (grant_take) begin
      state_d[alloc_idx] = FS_ADDR;
    end
    if (cand_drop) begin
      state_d[cand_idx_q] = FS_REL;
    end
    if (ar_fire) begin
      state_d[cand_idx_q] = FS_READ;
    end
    if (rq_valid_q && rq_last_q) begin
      state_d[rq_idx_q] = FS_LANDED;
    end
    if (hand_pick) begin
      state_d[hand_pick_idx] = FS_HAND;
    end
    if (hand_drop) begin
      state_d[hand_idx_q] = FS_REL;
    end
    if (hand_park) begin
      state_d[hand_idx_q] = FS_LANDED;
    end
    if (retire) begin
      state_d[hand_idx_q]  = FS_FREE;
      free_now[hand_idx_q] = 1'b1;
    end

    if (rel_free) begin
      state_d[rel_idx]  = FS_FREE;
      free_now[rel_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < FETCH_SLOTS; i++) begin
        state_q[i] <= FS_FREE;
      end
      info_q      <= '0;
      beats_q     <= '0;
      err_q       <= '0;
      err_loud_q  <= '0;
      stale_q     <= '0;
      charged_q   <= '0;
      youngest_q  <= '0;
      has_pred_q  <= '0;
      pred_q      <= '0;
      rel_count_q <= '0;
      need_evt_q  <= '0;
      admin_q     <= '0;
      pos_q       <= '0;
    end else begin
      state_q <= state_d;

      for (int unsigned i = 0; i < FETCH_SLOTS; i++) begin
        if (free_now[i]) begin
          youngest_q[i] <= 1'b0;
        end
        if (has_pred_q[i] && free_now[pred_q[i]]) begin
          has_pred_q[i] <= 1'b0;
        end
        if (qevt_valid_i && !slot_free[i]
            && qevt_stales(qevt_i.op, qevt_i.slot, qevt_i.func, info_q[i].sq, info_q[i].func)) begin
          stale_q[i] <= 1'b1;
        end
        if (qevt_valid_i && !slot_free[i]
            && qevt_uncharges(qevt_i.op, qevt_i.slot, info_q[i].cq.slot)) begin
          charged_q[i] <= 1'b0;
        end
      end

      if (grant_take) begin
        for (int unsigned i = 0; i < FETCH_SLOTS; i++) begin
          if (pred_match[i]) begin
            youngest_q[i] <= 1'b0;
          end
        end
        info_q[alloc_idx].sq    <= grant_i.slot;
        info_q[alloc_idx].func  <= grant_i.func;
        info_q[alloc_idx].qid   <= grant_i.qid;
        info_q[alloc_idx].cq    <= grant_i.cq;
        info_q[alloc_idx].head  <= grant_i.head;
        info_q[alloc_idx].count <= grant_i.count;
        charged_q[alloc_idx]    <= grant_charged;
        beats_q[alloc_idx]      <= '0;
        err_q[alloc_idx]        <= 1'b0;
        err_loud_q[alloc_idx]   <= 1'b0;
        stale_q[alloc_idx]      <= grant_stale;
        youngest_q[alloc_idx]   <= 1'b1;
        has_pred_q[alloc_idx]   <= |pred_match;
        pred_q[alloc_idx]       <= pred_idx;
        need_evt_q[alloc_idx]   <= 1'b0;
        rel_count_q[alloc_idx]  <= '0;
        admin_q[alloc_idx]      <= (grant_i.qid == '0);
        pos_q[alloc_idx]        <= '0;
      end

      if (hand_park) begin
        pos_q[hand_idx_q] <= hand_pos_q;
      end

      if (s1_valid_q) begin
        info_q[s1_idx_q].next_head <= s1_next_head;
      end

      if (cand_drop) begin
        rel_count_q[cand_idx_q] <= info_q[cand_idx_q].count;
      end

      if (rq_valid_q) begin
        beats_q[rq_idx_q] <= rq_beat + 1'b1;
        if (rq_err_q) begin
          err_q[rq_idx_q] <= 1'b1;
        end
        // The host master answers a read of a fenced function with an
        // error, so such an error is not reported.
        if (rq_err_q && !fenced(func_fence_i, info_q[rq_idx_q].func)) begin
          err_loud_q[rq_idx_q] <= 1'b1;
        end
      end

      if (hand_drop) begin
        rel_count_q[hand_idx_q] <= hand_info.count - 4'(hand_pos_q);
        need_evt_q[hand_idx_q]  <= err_loud_q[hand_idx_q] && !stale_q[hand_idx_q];
      end

      if (rel_load) begin
        rel_count_q[rel_idx] <= '0;
      end
      if (evt_load) begin
        need_evt_q[rel_idx] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Consumed heads
  // ==========================================================================

  qptr_t [NUM_VQ-1:0] chead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chead_q <= '0;
    end else begin
      if (retire && !stale_q[hand_idx_q]) begin
        chead_q[VQ_IDX_W'(hand_info.sq)] <= hand_info.next_head;
      end
      if (qevt_valid_i && qevt_i.op == QEVT_CREATE_SQ) begin
        chead_q[VQ_IDX_W'(qevt_i.slot)] <= '0;
      end
    end
  end

  // Registered read for the completion engine, which presents the slot one
  // cycle ahead
  qptr_t chead_rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chead_rd_q <= '0;
    end else begin
      chead_rd_q <= (chead_rd_slot_i < slot_t'(NUM_VQ)) ? chead_q[VQ_IDX_W'(chead_rd_slot_i)] : '0;
    end
  end

  assign chead_rd_o = chead_rd_q;

  // ==========================================================================
  // Slot limits
  // ==========================================================================
  // Slots held per function, from the grant accepted to the slot freed. The
  // hand-off and the release can each free a slot in one cycle. A grant
  // still offered counts in the room, so one waiting in the arbiter's grant
  // register is never missed.

  logic [NUM_FUNC-1:0][4:0] func_slots_q;
  logic [NUM_FUNC-1:0]      fetch_room_q;
  func_t                    rel_func;

  assign rel_func = info_q[rel_idx].func;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      func_slots_q <= '0;
      fetch_room_q <= '1;
    end else begin
      for (int unsigned f = 0; f < NUM_FUNC; f++) begin
        logic take;
        logic offered;
        logic hand_free;
        logic rel_done;
        take      = grant_take && (fidx(grant_i.func) == FIDX_W'(f));
        offered   = grant_valid_i && (fidx(grant_i.func) == FIDX_W'(f));
        hand_free = retire && (fidx(hand_info.func) == FIDX_W'(f));
        rel_done  = rel_free && (fidx(rel_func) == FIDX_W'(f));
        func_slots_q[f] <= func_slots_q[f] + 5'(take) - 5'(hand_free) - 5'(rel_done);
        fetch_room_q[f] <= !limit_reached(6'(func_slots_q[f]) + 6'(offered),
                                          6'(cfg_fetch_func_limit_i));
      end
    end
  end

  assign fetch_room_o = fetch_room_q;

  // Slots held per destination. The room leaves DEST_ROOM_AHEAD slots for
  // grants the arbiter has decided and not yet offered, because the room is
  // shared by every function and the function hold of the arbiter does not
  // cover it.
  logic       [4:0] admin_slots_q;
  logic       [4:0] io_slots_q;
  dest_room_t       dest_room_q;
  logic             grant_admin;

  assign grant_admin = (grant_i.qid == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admin_slots_q <= '0;
      io_slots_q    <= '0;
      dest_room_q   <= '1;
    end else begin
      logic [4:0] admin_in;
      logic [4:0] io_in;
      logic [4:0] admin_out;
      logic [4:0] io_out;
      admin_in  = 5'(grant_take && grant_admin);
      io_in     = 5'(grant_take && !grant_admin);
      admin_out = 5'(retire && hand_admin_q) + 5'(rel_free && admin_q[rel_idx]);
      io_out    = 5'(retire && !hand_admin_q) + 5'(rel_free && !admin_q[rel_idx]);
      admin_slots_q <= admin_slots_q + admin_in - admin_out;
      io_slots_q <= io_slots_q + io_in - io_out;
      dest_room_q.admin <= (6'(admin_slots_q) + 6'(grant_valid_i && grant_admin)
                            + 6'(DEST_ROOM_AHEAD)) < 6'(ADMIN_FETCH_SLOTS);
      dest_room_q.io    <= (6'(io_slots_q) + 6'(grant_valid_i && !grant_admin)
                            + 6'(DEST_ROOM_AHEAD)) < 6'(IO_FETCH_SLOTS);
    end
  end

  assign dest_room_o = dest_room_q;

  always_comb begin
    for (int unsigned i = 0; i < FETCH_SLOTS; i++) begin
      slot_sq_o[i].valid = !slot_free[i];
      slot_sq_o[i].sq    = info_q[i].sq;
    end
  end

  // ==========================================================================
  // Idle
  // ==========================================================================
  // Idle means every fetch slot is free and no output or internal stage holds
  // anything. A place still held in the tracker's queues keeps the unit
  // clocked, or the pulse that gives it back would be lost.

  assign idle_o = (&slot_free) && !s1_valid_q && !cand_valid_q && !rq_valid_q
               && !sqe_valid_q && !rel_valid_q && !evt_valid_q && !fatal_q
               && (credit_admin_q == DISP_CREDIT_W'(ADMIN_DISP_DEPTH))
               && (credit_io_q == DISP_CREDIT_W'(IO_DISP_DEPTH));

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_ar_hs, ar_valid_o, ar_ready_i, ar_o)
  `HN_ASSERT_HANDSHAKE(a_sqe_hs, sqe_valid_o, sqe_ready_i, sqe_o)
  `HN_ASSERT_HANDSHAKE(a_rel_hs, rsv_rel_valid_o, rsv_rel_ready_i, rsv_rel_o)
  `HN_ASSERT_HANDSHAKE(a_evt_hs, evt_valid_o, evt_ready_i, evt_o)
  `HN_ASSERT_KNOWN(a_ar_valid_known, ar_valid_o)
  `HN_ASSERT_KNOWN(a_sqe_valid_known, sqe_valid_o)
  `HN_ASSERT_KNOWN(a_grant_ready_known, grant_ready_o)

  // Grants and beats
  `HN_ASSERT(a_grant_count, grant_valid_i |-> grant_i.count inside {[4'd1 : 4'(MAX_BURST_SQE)]})
  `HN_ASSERT(a_grant_no_wrap_4k,
             grant_valid_i |-> ({1'b0, grant_i.head[5:0]} + 7'(grant_i.count)) <= 7'd64)
  `HN_ASSERT(
      a_r_slot_reading,
      r_valid_i && r_ready_o |-> r_i.id[M_ID_W-1-:2] == MID_FETCH && state_q[r_i.id[IDX_W-1:0]] == FS_READ)
  `HN_ASSERT(a_r_last,
             rq_valid_q |-> rq_last_q == (rq_beat == {info_q[rq_idx_q].count, 1'b0} - 1'b1))
  `HN_ASSERT(a_r_beats, rq_valid_q |-> rq_beat < {info_q[rq_idx_q].count, 1'b0})

  // One read owns each slot
  `HN_ASSERT(a_alloc_free, grant_take |-> slot_free[alloc_idx])
  `HN_ASSERT(a_one_youngest, $onehot0(pred_match))
  `HN_ASSERT(a_hand_state, hand_active_q |-> state_q[hand_idx_q] == FS_HAND)
  `HN_ASSERT(a_hand_order, hand_pick |-> !has_pred_q[hand_pick_idx])
  `HN_ASSERT(a_rel_count, rel_any |-> rel_count_q[rel_idx] <= 4'(MAX_BURST_SQE))
  `HN_ASSERT(a_err_loud, (err_loud_q & ~err_q) == '0)

  // The charged bit of a give-back only falls while it is offered, and a
  // creation of its CQ slot clears it
  `HN_ASSERT(a_rel_charged_falls,
             (rsv_rel_valid_o && !rsv_rel_ready_i) |=> !(rsv_rel_charged_o && !$past(rsv_rel_charged_o)))
  `HN_ASSERT(a_rel_uncharged,
             (rsv_rel_valid_o && !rsv_rel_ready_i && qevt_valid_i
              && qevt_uncharges(qevt_i.op, qevt_i.slot, rsv_rel_cq_o.slot))
             |=> !rsv_rel_charged_o)
  `HN_COVER(c_rel_uncharged, rsv_rel_valid_o && !rsv_rel_charged_o)
  `HN_COVER(c_grant_stale, grant_take && grant_stale)

  // Slot counts of each function follow the slot records
`ifndef SYNTHESIS
  logic counts_match;

  always_comb begin
    logic [NUM_FUNC-1:0][4:0] held;
    held = '0;
    for (int unsigned i = 0; i < FETCH_SLOTS; i++) begin
      if (!slot_free[i]) held[fidx(info_q[i].func)] = held[fidx(info_q[i].func)] + 5'd1;
    end
    counts_match = (held == func_slots_q);
  end

  `HN_ASSERT(a_func_slots, counts_match)

  // Slot counts of each destination follow the slot records
  logic dest_match;

  always_comb begin
    logic [4:0] admin_held;
    logic [4:0] io_held;
    admin_held = '0;
    io_held    = '0;
    for (int unsigned i = 0; i < FETCH_SLOTS; i++) begin
      if (!slot_free[i] && admin_q[i]) admin_held = admin_held + 5'd1;
      if (!slot_free[i] && !admin_q[i]) io_held = io_held + 5'd1;
    end
    dest_match = (admin_held == admin_slots_q) && (io_held == io_slots_q);
  end

  `HN_ASSERT(a_dest_slots, dest_match)
`endif

  // Neither destination holds every slot, and no SQE leaves without a place
  `HN_ASSERT(a_admin_slots_max, admin_slots_q <= 5'(ADMIN_FETCH_SLOTS))
  `HN_ASSERT(a_io_slots_max, io_slots_q <= 5'(IO_FETCH_SLOTS))
  `HN_ASSERT(a_credit_admin_max, credit_admin_q <= DISP_CREDIT_W'(ADMIN_DISP_DEPTH))
  `HN_ASSERT(a_credit_io_max, credit_io_q <= DISP_CREDIT_W'(IO_DISP_DEPTH))
  `HN_ASSERT(a_credit_taken, sqe_done |-> hand_credit)
  `HN_ASSERT(a_park_first, hand_park |-> (got_q == 2'b00) && (rd_pend_q == 2'b00))
  `HN_ASSERT(
      a_pick_credit,
      hand_pick |-> (admin_q[hand_pick_idx] ? credit_admin : credit_io) || drop_due_q[hand_pick_idx])
  `HN_COVER(c_drop_no_place, hand_drop && !hand_credit)
  `HN_COVER(c_hand_park, hand_park)
  `HN_COVER(c_park_resume, hand_pick && (pos_q[hand_pick_idx] != '0))
  `HN_COVER(c_admin_room_full, !dest_room_o.admin)
  `HN_COVER(c_io_room_full, !dest_room_o.io)
  `HN_ASSERT(a_rel_free_one, !(retire && rel_free && hand_idx_q == rel_idx))
  `HN_ASSERT(a_slot_sq_known, !$isunknown(slot_sq_o) && !$isunknown(fetch_room_o))
  `HN_COVER(c_room_full, !(&fetch_room_o))
  `HN_COVER(c_two_free, retire && rel_free && (fidx(hand_info.func) == fidx(rel_func)))
  `HN_COVER(c_room_offered, grant_valid_i && !grant_ready_o && !fetch_room_o[fidx(grant_i.func)])

`ifndef SYNTHESIS
  // A read that may be handed off is taken within HAND_BOUND cycles, not
  // counting the cycles in which the hand-off is held by a full SQE register
  // or by a beat on a bank whose half it still needs.
  localparam int unsigned HAND_BOUND = (FETCH_SLOTS - 1) * (2 * MAX_BURST_SQE + 1);

  logic [           1:0] hand_need;
  logic                  hand_held;
  int unsigned           hand_wait_q[FETCH_SLOTS];
  logic                  hand_late;
  idx_t                  hand_late_slot;

  assign hand_need = ~(got_q | rd_pend_q);
  assign hand_held = hand_active_q && !hand_drop && ((hand_need & ~bank_rd) != 2'b00);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < FETCH_SLOTS; i++) begin
        hand_wait_q[i] <= 0;
      end
    end else begin
      for (int i = 0; i < FETCH_SLOTS; i++) begin
        if (!hand_elig[i] || (hand_pick && (hand_pick_idx == idx_t'(i)))) begin
          hand_wait_q[i] <= 0;
        end else if (!hand_held) begin
          hand_wait_q[i] <= hand_wait_q[i] + 1;
        end
      end
    end
  end

  always_comb begin
    hand_late      = 1'b0;
    hand_late_slot = '0;
    for (int i = 0; i < FETCH_SLOTS; i++) begin
      if (hand_wait_q[i] > HAND_BOUND) begin
        hand_late      = 1'b1;
        hand_late_slot = idx_t'(i);
      end
    end
  end

  a_hand_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !hand_late)
  else $error("%m: landed read of fetch slot %0d not handed off within %0d cycles", hand_late_slot,
              HAND_BOUND);
`endif

  `HN_COVER(c_bank_conflict, hand_active_q && bank_wr[0] && !got_q[0])
  `HN_COVER(c_cand_drop, cand_drop)
  `HN_COVER(c_hand_drop, hand_drop)
  `HN_COVER(c_quiet_error, hand_drop && err_q[hand_idx_q] && !err_loud_q[hand_idx_q])
  `HN_COVER(c_ordered_wait, |(has_pred_q & ~slot_free))
  /* verilator lint_on SYNCASYNCNET */

endmodule
