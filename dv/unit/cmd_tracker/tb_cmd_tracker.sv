// ============================================================================
// tb_cmd_tracker.sv : command tracker unit testbench
// ============================================================================

`include "hn_assert.svh"

module tb_cmd_tracker;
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
  localparam int unsigned MAX_CMDS = 65536;
  localparam int unsigned STABLE = 8;
  localparam logic [7:0] OPC_AER = 8'h0C;
  localparam int unsigned FAIL_LIMIT = 25;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk;
  logic rst_n;

  sqe_land_t sqe;
  logic sqe_valid;
  logic sqe_ready;
  disp_free_t disp_free;
  tag_rsv_t arb_rsv;
  logic arb_rsv_valid;
  logic arb_rsv_ready;
  tag_rsv_t fetch_rel;
  logic fetch_rel_valid;
  logic fetch_rel_ready;
  logic [NUM_FUNC-1:0] func_room;
  logic [NUM_FUNC-1:0] func_admin_room;
  logic [NUM_FUNC-1:0] fence;
  logic [NUM_FUNC-1:0] trk_busy;
  logic [NUM_FUNC-1:0] trk_drain_busy;
  be_cmd_t be_cmd;
  logic be_cmd_valid;
  logic be_cmd_ready;
  be_cpl_t be_cpl;
  logic be_cpl_valid;
  logic be_cpl_ready;
  be_abort_t be_abort;
  logic be_abort_valid;
  logic be_abort_ready;
  be_abort_t be_abort_ack;
  logic be_abort_ack_valid;
  logic be_abort_ack_ready;
  mbox_cmd_t mbox;
  logic mbox_valid;
  logic mbox_ready;
  fw_cpl_t fw_cpl;
  logic fw_cpl_valid;
  logic fw_cpl_ready;
  fw_abort_t fw_abort;
  evt_ack_t evt_ack;
  logic evt_ack_valid;
  logic evt_ack_ready;
  logic fw_abort_valid;
  logic fw_abort_ready;
  gen_chk_t gen_chk;
  logic gen_chk_valid;
  logic gen_chk_ready;
  logic gen_chk_ok;
  logic gen_chk_rsp_valid;
  tag_cfg_t tag_cfg;
  logic tag_cfg_valid;
  logic tag_cfg_ready;
  logic [31:0] timeout;
  prp_ctx_t prp_ctx;
  logic prp_ctx_valid;
  logic prp_ctx_ready;
  be_xfer_t be_xfer;
  logic be_xfer_valid;
  logic be_xfer_ready;
  logic be_xfer_offer;
  logic [NUM_FUNC-1:0] be_xfer_room;
  logic room_free;
  func_t room_free_func;
  logic room_free_stray;
  trk_xfer_t xfer;
  logic xfer_valid;
  logic xfer_ready;
  tag_t chunk_start_tag;
  logic chunk_start_valid;
  logic chunk_start_ready;
  chunk_done_t chunk_done;
  logic chunk_done_valid;
  logic chunk_done_ready;
  cpl_req_t cpl;
  logic cpl_valid;
  logic cpl_ready;
  tag_t tag_free;
  logic tag_free_valid;
  logic tag_free_ready;
  slot_t sq_drain_slot;
  logic sq_drain_valid;
  logic sq_drain_ready;
  logic sq_drain_done;
  fw_evt_t evt;
  logic evt_valid;
  logic evt_ready;
  logic idle;

  hn_cmd_tracker #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_VQ  (NUM_VQ),
      .NUM_TAGS(NUM_TAGS)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .sqe_i               (sqe),
      .sqe_valid_i         (sqe_valid),
      .sqe_ready_o         (sqe_ready),
      .arb_rsv_i           (arb_rsv),
      .arb_rsv_valid_i     (arb_rsv_valid),
      .arb_rsv_ready_o     (arb_rsv_ready),
      .fetch_rel_i         (fetch_rel),
      .fetch_rel_valid_i   (fetch_rel_valid),
      .fetch_rel_ready_o   (fetch_rel_ready),
      .func_room_o         (func_room),
      .func_admin_room_o   (func_admin_room),
      .disp_free_o         (disp_free),
      .func_fence_i        (fence),
      .trk_busy_o          (trk_busy),
      .trk_drain_busy_o    (trk_drain_busy),
      .be_cmd_o            (be_cmd),
      .be_cmd_valid_o      (be_cmd_valid),
      .be_cmd_ready_i      (be_cmd_ready),
      .be_cpl_i            (be_cpl),
      .be_cpl_valid_i      (be_cpl_valid),
      .be_cpl_ready_o      (be_cpl_ready),
      .be_abort_o          (be_abort),
      .be_abort_valid_o    (be_abort_valid),
      .be_abort_ready_i    (be_abort_ready),
      .be_abort_ack_i      (be_abort_ack),
      .be_abort_ack_valid_i(be_abort_ack_valid),
      .be_abort_ack_ready_o(be_abort_ack_ready),
      .mbox_o              (mbox),
      .mbox_valid_o        (mbox_valid),
      .mbox_ready_i        (mbox_ready),
      .fw_cpl_i            (fw_cpl),
      .fw_cpl_valid_i      (fw_cpl_valid),
      .fw_cpl_ready_o      (fw_cpl_ready),
      .fw_abort_i          (fw_abort),
      .fw_abort_valid_i    (fw_abort_valid),
      .fw_abort_ready_o    (fw_abort_ready),
      .evt_ack_i           (evt_ack),
      .evt_ack_valid_i     (evt_ack_valid),
      .evt_ack_ready_o     (evt_ack_ready),
      .gen_chk_i           (gen_chk),
      .gen_chk_valid_i     (gen_chk_valid),
      .gen_chk_ready_o     (gen_chk_ready),
      .gen_chk_ok_o        (gen_chk_ok),
      .gen_chk_rsp_valid_o (gen_chk_rsp_valid),
      .tag_cfg_i           (tag_cfg),
      .tag_cfg_valid_i     (tag_cfg_valid),
      .tag_cfg_ready_o     (tag_cfg_ready),
      .timeout_i           (timeout),
      .prp_ctx_o           (prp_ctx),
      .prp_ctx_valid_o     (prp_ctx_valid),
      .prp_ctx_ready_i     (prp_ctx_ready),
      .be_xfer_i           (be_xfer),
      .be_xfer_valid_i     (be_xfer_valid),
      .be_xfer_ready_o     (be_xfer_ready),
      .be_xfer_room_o      (be_xfer_room),
      .room_free_i         (room_free),
      .room_free_func_i    (room_free_func),
      .room_free_stray_i   (room_free_stray),
      .xfer_o              (xfer),
      .xfer_valid_o        (xfer_valid),
      .xfer_ready_i        (xfer_ready),
      .chunk_start_tag_i   (chunk_start_tag),
      .chunk_start_valid_i (chunk_start_valid),
      .chunk_start_ready_o (chunk_start_ready),
      .chunk_done_i        (chunk_done),
      .chunk_done_valid_i  (chunk_done_valid),
      .chunk_done_ready_o  (chunk_done_ready),
      .cpl_o               (cpl),
      .cpl_valid_o         (cpl_valid),
      .cpl_ready_i         (cpl_ready),
      .tag_free_i          (tag_free),
      .tag_free_valid_i    (tag_free_valid),
      .tag_free_ready_o    (tag_free_ready),
      .sq_drain_slot_i     (sq_drain_slot),
      .sq_drain_valid_i    (sq_drain_valid),
      .sq_drain_ready_o    (sq_drain_ready),
      .sq_drain_done_o     (sq_drain_done),
      .evt_o               (evt),
      .evt_valid_o         (evt_valid),
      .evt_ready_i         (evt_ready),
      .idle_o              (idle)
  );

  `include "hn_unit_util.svh"

  // ==========================================================================
  // Interface assertions
  // ==========================================================================

  `HN_ASSERT_HANDSHAKE(be_cmd_hs, be_cmd_valid, be_cmd_ready, be_cmd, clk, rst_n)
  `HN_ASSERT_HANDSHAKE(be_abort_hs, be_abort_valid, be_abort_ready, be_abort, clk, rst_n)
  `HN_ASSERT_HANDSHAKE(mbox_hs, mbox_valid, mbox_ready, mbox, clk, rst_n)
  `HN_ASSERT_HANDSHAKE(prp_ctx_hs, prp_ctx_valid, prp_ctx_ready, prp_ctx, clk, rst_n)
  `HN_ASSERT_HANDSHAKE(cpl_hs, cpl_valid, cpl_ready, cpl, clk, rst_n)
  `HN_ASSERT_HANDSHAKE(xfer_hs, xfer_valid, xfer_ready, xfer, clk, rst_n)
  `HN_ASSERT_HANDSHAKE(evt_hs, evt_valid, evt_ready, evt, clk, rst_n)
  `HN_ASSERT_KNOWN(outputs_known, {
                   sqe_ready, arb_rsv_ready, fetch_rel_ready, func_room, func_admin_room, trk_busy,
                   trk_drain_busy, be_cmd_valid, be_cpl_ready, be_abort_valid, be_abort_ack_ready,
                   mbox_valid, fw_cpl_ready, fw_abort_ready, gen_chk_ready, gen_chk_rsp_valid,
                   tag_cfg_ready, prp_ctx_valid, chunk_start_ready, chunk_done_ready, cpl_valid,
                   be_xfer_ready, xfer_valid, tag_free_ready, sq_drain_ready, sq_drain_done,
                   evt_valid, be_xfer_room}, clk, rst_n)

  // ==========================================================================
  // Command records
  // ==========================================================================

  // Command states
  localparam int C_LANDED = 0;  // SQE sent, no tag seen yet
  localparam int C_QUEUED = 1;  // tag seen on the PRP context
  localparam int C_BE = 2;  // held by the back end
  localparam int C_FW = 3;  // held by firmware
  localparam int C_CPL = 4;  // cpl sent, tag_free due
  localparam int C_FREED = 5;  // tag_free taken
  localparam int C_GONE = 6;  // tag back in the pool

  class cmd_c;
    int id;
    cid_t cid;
    func_t func;
    slot_t slot;
    qid_t qid;
    logic [7:0] opcode;
    bit admin;
    bit invalid;
    sqe_t sqe;
    int state;
    int tag;
    gen_t gen;
    bit cpl_arrived;
    status_t status;
    logic [31:0] dw0;
    bit status_generated;
    int chunks;
    chunk_status_e chunk_err;
    bit fenced;
    int fence_cycle;
    int dispatch_cycle;
    bit timeout_seen;
    bit reclaimed;
    bit hold;
    bit release_hold;
    bit abort_named;
    bit gen_known;
    bit be_cpl_sent;
    bit be_cpl_taken;
    int be_hold_from;  // first cycle in which the back end holds the tag
    int abort_count;
    bit xfer_owed;
    bit delivered;  // reached the mailbox
  endclass

  int max_cycles;
  int watchdog_limit;
  int last_progress;

  cmd_c cmd_by_cid[int];
  cmd_c cmd_by_tag[NUM_TAGS];
  func_t tag_func[NUM_TAGS];  // function of the last command seen on each tag
  int tag_abort_pending[NUM_TAGS];
  bit tag_was_used[NUM_TAGS];
  gen_t tag_last_gen[NUM_TAGS];
  bit tag_reclaimed[NUM_TAGS];
  int reserved[NUM_FUNC];
  int held[NUM_FUNC];
  int limit[NUM_FUNC];
  int func_aborts_pending[NUM_FUNC];
  bit abort_owed[NUM_FUNC];  // fenced, whole-function abort not yet sent
  int whole_aborts_seen[NUM_FUNC];
  int abort_cycle[NUM_FUNC];
  int next_cid;
  bit trace;
  int prp_clear_count;
  int next_id;
  int live_cmds;
  int cpl_count;
  int drop_count;
  int state_change;
  int pending_evt_timeout;
  int evt_abort_done_exp;
  int evt_abort_done_seen;
  int evt_func_reset_exp[NUM_TAGS];

  // Quarantine: a reset event is owed an acknowledgement, and its tag must not
  // be given out again before the acknowledgement is taken
  bit quar_open[NUM_TAGS];
  gen_t quar_gen[NUM_TAGS];
  bit quar_freed[NUM_TAGS];
  bit quar_acked_early[NUM_TAGS];
  bit quar_reuse_watch[NUM_TAGS];
  int quar_out;
  int quar_events;
  int quar_acks;
  int quar_bad_acks;
  int quar_reuses;
  int quar_ack_max;
  evt_ack_t evt_ack_q[$];
  int evt_ack_at[$];
  int evt_stray_exp[NUM_TAGS];
  int start_stray_exp[NUM_TAGS];
  int fw_held_aer[$];

  int pct_valid;
  int pct_ready;
  int pct_sqe;  // SQE offer rate when not below 0, else pct_valid
  bit fw_abort_sent[NUM_TAGS];
  int ack_delay;
  bit room_check_en;
  int be_cmd_seen;
  int mbox_seen;
  bit gen_checks_on;
  bit echo_mode;  // back end and firmware answer in the cycle after the dispatch
  bit disp_with_sqe;  // dispatch readies only beside an SQE offer
  int echo_cpl_pct;  // echo completions with no chunk

  // A tag taken back from firmware stays out of the pool from its free until
  // its acknowledgement is taken
  function automatic int free_tags();
    int used;
    used = quar_out;
    for (int f = 0; f < NUM_FUNC; f++) used += reserved[f] + held[f];
    return NUM_TAGS - used;
  endfunction

  // ==========================================================================
  // Channel drivers
  // ==========================================================================
  // Each input channel is a queue. Items carry a ticket, and the process that
  // queued one waits until its ticket is taken.

  sqe_land_t sqe_q[$];

  // Places in the tracker's dispatch queues, held by the SQE source as the
  // fetch unit holds them: index 0 toward the back end, 1 toward the mailbox
  int disp_credit[2];
  int disp_depth[2] = '{IO_DISP_DEPTH, ADMIN_DISP_DEPTH};
  tag_rsv_t rsv_q[$];
  tag_rsv_t rel_q[$];
  tag_t start_q[$];
  be_xfer_t xfer_q[$];
  int xfer_q_stray[$];  // XFER_HELD, XFER_STRAY or XFER_EITHER
  be_xfer_t xfer_fwd_q[$];
  bit xfer_fwd_failed[$];
  bit xfer_fwd_stray[$];

  // A request is meant for a tag the back end holds, for one it does not
  // hold, or for a tag whose dispatch handshake is near, so either
  localparam int XFER_HELD = 0;
  localparam int XFER_STRAY = 1;
  localparam int XFER_EITHER = 2;

  // Stray transfer requests: sent, events seen and dropped, chunks back
  int stray_xfers;
  int window_held;
  int stray_chunks_live;
  int stray_evt_open[NUM_TAGS];
  int stray_evts;
  int stray_evt_drops;
  int stray_dones;
  bit evt_block;
  chunk_done_t done_q[$];
  be_cpl_t be_cpl_q[$];
  be_abort_t ack_q[$];
  fw_cpl_t fw_cpl_q[$];
  fw_abort_t fw_abort_q[$];
  gen_chk_t gen_chk_q[$];
  tag_cfg_t tag_cfg_q[$];
  tag_t tag_free_q[$];
  int tag_free_at[$];
  slot_t drain_q[$];

  int sqe_taken;
  int rsv_taken;
  int start_taken;
  int xfer_taken;
  int cpl_before_xfer;
  bit ctx_cleared[NUM_TAGS];
  int cpl_after_clear;
  int prp_clear_live;
  int xfer_put;
  int xfer_forwarded;
  int done_taken;
  int be_cpl_taken;
  int fw_cpl_taken;
  int sqe_put;
  int rsv_put;
  int start_put;
  int done_put;
  int be_cpl_put;
  int fw_cpl_put;

  bit be_cmd_block;
  bit mbox_block;
  bit mbox_open_once;  // mailbox ready for exactly the next cycle
  int gen_chk_expect;
  bit gen_chk_wait;
  int gen_chk_count;

  // ==========================================================================
  // Model updates on accepted transfers
  // ==========================================================================

  task automatic on_sqe(sqe_land_t s);
    cmd_c c;
    int   cid;
    cid = int'(s.sqe[31:16]);
    if (!cmd_by_cid.exists(cid)) begin
      fail($sformatf("TB lost CID %0d", cid));
      return;
    end
    c = cmd_by_cid[cid];
    reserved[c.func]--;
    held[c.func]++;
    live_cmds++;
  endtask

  // First sight of a tag for a command
  task automatic bind_tag(cmd_c c, int tag, gen_t gen, bit gen_valid, string where);
    if (c.tag >= 0) begin
      if (c.tag != tag)
        fail($sformatf("CID %0d on tag %0d at %s, earlier on tag %0d", c.cid, tag, where, c.tag));
      return;
    end
    if (cmd_by_tag[tag] != null) begin
      fail($sformatf(
           "tag %0d given to CID %0d while CID %0d holds it", tag, c.cid, cmd_by_tag[tag].cid));
    end
    if (tag_abort_pending[tag] > 0) begin
      fail($sformatf("tag %0d reused while an abort names it", tag));
    end
    if (quar_open[tag] || quar_freed[tag]) begin
      fail($sformatf("tag %0d reused before its reset event was acknowledged", tag));
    end
    if (quar_reuse_watch[tag]) begin
      quar_reuse_watch[tag] = 1'b0;
      quar_reuses++;
    end
    if (gen_valid && tag_was_used[tag] && !tag_reclaimed[tag] && gen != gen_t'(tag_last_gen[tag] + 1))
        begin
      fail($sformatf(
           "tag %0d generation %0d, expected %0d after a free",
           tag,
           gen,
           gen_t'(tag_last_gen[tag] + 1)
           ));
    end
    if (gen_valid && tag_was_used[tag] && gen == tag_last_gen[tag]) begin
      fail($sformatf("tag %0d reused with its old generation %0d", tag, gen));
    end
    c.tag = tag;
    if (gen_valid) begin
      c.gen = gen;
      c.gen_known = 1'b1;
    end
    cmd_by_tag[tag] = c;
    tag_func[tag] = c.func;
    if (c.state == C_LANDED) c.state = C_QUEUED;
    state_change = cycle;
  endtask

  function automatic cmd_c cmd_of_prp(haddr_t prp1);
    int cid;
    cid = int'(prp1[27:12]);
    if (!cmd_by_cid.exists(cid)) return null;
    return cmd_by_cid[cid];
  endfunction

  task automatic on_prp_ctx(prp_ctx_t p);
    cmd_c c;
    c = cmd_of_prp(p.prp1);
    // A context of zeros for a free tag is taken as the tag's invalidation.
    // The channel contract does not list it, so it is counted and reported.
    if (c == null && p.prp1 == '0 && p.prp2 == '0 && p.sgl)
      fail($sformatf("tag %0d context of zeros with the SGL bit set", p.tag));
    if (c == null && cmd_by_tag[p.tag] == null && p.prp1 == '0 && p.prp2 == '0) begin
      prp_clear_count++;
      return;
    end
    // An admin command stops being live for firmware when its completion is
    // taken or the reset takes it back, and its context is cleared then
    if (c == null && cmd_by_tag[p.tag] != null && p.prp1 == '0 && p.prp2 == '0) begin
      cmd_c h;
      h = cmd_by_tag[p.tag];
      if (h.admin && fw_cpl_valid && fw_cpl.tag == p.tag && h.gen_known && fw_cpl.gen == h.gen &&
          !h.reclaimed) begin
        ctx_cleared[p.tag] = 1'b1;
      end
      if (h.admin && (h.cpl_arrived || h.reclaimed || ctx_cleared[p.tag])) begin
        if (h.gen_known && p.gen != gen_t'(h.gen + 1)) begin
          fail($sformatf("tag %0d context cleared with generation %0d, expected %0d", p.tag,
                         p.gen, gen_t'(h.gen + 1)));
        end
        prp_clear_count++;
        prp_clear_live++;
        return;
      end
    end
    if (c == null) begin
      string held;
      held = (cmd_by_tag[p.tag] == null) ? "free" :
          $sformatf("held by CID %0d in state %0d", cmd_by_tag[p.tag].cid, cmd_by_tag[p.tag].state);
      fail($sformatf(
           "PRP context for tag %0d (%s) function %0d with PRP1 %h that no SQE carries",
           p.tag,
           held,
           p.func,
           p.prp1
           ));
      return;
    end
    bind_tag(c, int'(p.tag), p.gen, 1'b1, "prp_ctx");
    if (p.func != c.func)
      fail($sformatf("tag %0d PRP context function %0d, expected %0d", p.tag, p.func, c.func));
    if (p.prp1 != c.sqe[255:192] || p.prp2 != c.sqe[319:256]) begin
      fail($sformatf("tag %0d PRP context PRPs differ from the SQE", p.tag));
    end
    // PSDT 01b and 10b of a dispatched command name an SGL
    if (p.sgl != (c.sqe[15:14] != 2'b00))
      fail($sformatf("tag %0d context SGL bit %b for PSDT %b", p.tag, p.sgl, c.sqe[15:14]));
    if (p.sgl) sgl_ctx_count++;
    if (c.invalid)
      fail($sformatf("tag %0d PRP context for a command with PSDT or FUSE set", p.tag));
  endtask

  task automatic on_dispatch(int tag, func_t func, qid_t qid, sqe_t s, bit to_fw, gen_t gen);
    cmd_c c;
    c = cmd_by_tag[tag];
    if (c == null) begin
      fail($sformatf("tag %0d dispatched before its PRP context", tag));
      return;
    end
    if (c.state != C_QUEUED) fail($sformatf("tag %0d dispatched in state %0d", tag, c.state));
    if (s != c.sqe) fail($sformatf("tag %0d dispatched with another SQE", tag));
    if (func != c.func)
      fail($sformatf("tag %0d dispatched for function %0d, expected %0d", tag, func, c.func));
    if (to_fw != c.admin)
      fail($sformatf(
           "tag %0d (qid %0d) dispatched to the %s", tag, c.qid, to_fw ? "mailbox" : "back end"));
    if (!to_fw && qid != c.qid)
      fail($sformatf("tag %0d be_cmd qid %0d, expected %0d", tag, qid, c.qid));
    if (to_fw && gen != c.gen)
      fail($sformatf("tag %0d mailbox generation %0d, expected %0d", tag, gen, c.gen));
    if (c.invalid) fail($sformatf("tag %0d with PSDT or FUSE set was dispatched", tag));
    if (c.fenced && whole_aborts_seen[c.func] > 0 && !to_fw) begin
      fail($sformatf(
           "tag %0d of function %0d dispatched after its whole-function abort", tag, c.func));
    end
    // A command offered on the mailbox when its function is fenced is still
    // delivered, and the reset then takes it back
    if (c.fenced && to_fw && !c.reclaimed) begin
      evt_func_reset_exp[tag]++;
      c.reclaimed = 1'b1;
      fenced_mbox_delivered++;
    end
    c.state = to_fw ? C_FW : C_BE;
    c.delivered = to_fw;
    c.dispatch_cycle = cycle;
    c.be_hold_from = cycle + 1;
    state_change = cycle;
    if (echo_mode && !c.fenced) begin
      if (to_fw) fw_echo(c);
      else be_echo(c);
    end else if (to_fw) fw_start(c);
    else if (be_manual || int'(c.func) == manual_func) be_manual_q.push_back(c);
    else be_start(c);
  endtask

  task automatic on_cpl(cpl_req_t r);
    cmd_c c;
    c = cmd_by_tag[r.tag];
    if (c == null) begin
      // A command completed at once is first seen here
      if (cmd_by_cid.exists(
              int'(r.cid)
          ) && cmd_by_cid[int'(r.cid)].invalid && cmd_by_cid[int'(r.cid)].tag < 0) begin
        c = cmd_by_cid[int'(r.cid)];
        bind_tag(c, int'(r.tag), '0, 1'b0, "cpl");
      end else begin
        fail($sformatf("cpl for tag %0d that holds no command", r.tag));
        return;
      end
    end
    if (c.state == C_CPL || c.state == C_FREED) begin
      fail($sformatf("second cpl for tag %0d", r.tag));
      return;
    end
    if (r.cid != c.cid || r.func != c.func || r.sq_slot != c.slot || r.sqid != c.qid) begin
      fail($sformatf(
           "tag %0d cpl names CID %0d function %0d slot %0d SQ %0d, expected %0d %0d %0d %0d",
           r.tag,
           r.cid,
           r.func,
           r.sq_slot,
           r.sqid,
           c.cid,
           c.func,
           c.slot,
           c.qid
           ));
    end
    if (c.xfer_owed) begin
      fail($sformatf("tag %0d joined ahead of a transfer request offered with its completion",
                     r.tag));
    end
    if (c.fenced) begin
      if (!r.drop && cycle - c.fence_cycle > 3) begin
        fail($sformatf("tag %0d of fenced function %0d completed without drop", r.tag, c.func));
      end
    end else begin
      if (r.drop) fail($sformatf("tag %0d dropped while its function is not fenced", r.tag));
      if (!c.cpl_arrived) fail($sformatf("tag %0d cpl before its completion arrived", r.tag));
      if (c.chunks != 0) fail($sformatf("tag %0d cpl with %0d chunks in flight", r.tag, c.chunks));
      if (c.status_generated) begin
        if (r.status.sct != c.status.sct || r.status.sc != c.status.sc) begin
          fail($sformatf(
               "tag %0d status %h/%h, expected %h/%h",
               r.tag,
               r.status.sct,
               r.status.sc,
               c.status.sct,
               c.status.sc
               ));
        end
      end else begin
        if (r.status != c.status)
          fail($sformatf("tag %0d status %h, expected %h", r.tag, r.status, c.status));
      end
      if (r.dw0 != c.dw0) fail($sformatf("tag %0d dw0 %h, expected %h", r.tag, r.dw0, c.dw0));
    end
    if (c.fenced && c.chunks != 0)
      fail($sformatf("tag %0d dropped with %0d chunks in flight", r.tag, c.chunks));
    c.state = C_CPL;
    cpl_count++;
    if (r.drop) drop_count++;
    state_change = cycle;
    tag_free_q.push_back(r.tag);
    tag_free_at.push_back(cycle + $urandom_range(30, 1));
  endtask

  task automatic release_tag(int tag);
    cmd_c c;
    c = cmd_by_tag[tag];
    if (c.reclaimed && !quar_acked_early[tag]) begin
      quar_freed[tag] = 1'b1;
      quar_out++;
    end
    quar_acked_early[tag] = 1'b0;
    cmd_by_tag[tag] = null;
    tag_was_used[tag] = 1'b1;
    tag_reclaimed[tag] = c.reclaimed;
    if (c.gen_known) tag_last_gen[tag] = c.gen;
    else tag_reclaimed[tag] = 1'b1;
    held[c.func]--;
    live_cmds--;
    c.state = C_GONE;
    cmd_by_cid.delete(int'(c.cid));
    state_change = cycle;
  endtask

  task automatic on_tag_free(tag_t t);
    cmd_c c;
    c = cmd_by_tag[t];
    if (c == null || c.state != C_CPL) begin
      fail($sformatf("TB freed tag %0d out of turn", t));
      return;
    end
    c.state = C_FREED;
    if (tag_abort_pending[t] == 0) release_tag(int'(t));
  endtask

  task automatic on_chunk_start(tag_t t);
    if (cmd_by_tag[t] == null) begin
      if (start_stray_exp[t] == 0) fail($sformatf("TB started a chunk on free tag %0d", t));
      else start_stray_exp[t]--;
    end else cmd_by_tag[t].chunks++;
  endtask

  task automatic on_chunk_done(chunk_done_t d);
    cmd_c c;
    if (d.status == CHUNK_STRAY) begin
      stray_dones++;
      return;
    end
    c = cmd_by_tag[d.tag];
    if (c == null) return;
    c.chunks--;
    if (d.status != CHUNK_OK && d.status != CHUNK_FENCED && c.chunk_err == CHUNK_OK &&
        !c.cpl_arrived) begin
      c.chunk_err = d.status;
      c.status = '0;
      c.status.sct = SCT_GENERIC;
      c.status.sc = chunk_sc(d.status);
      c.status_generated = 1'b1;
      chunk_sc_seen[c.status.sc]++;
    end
    state_change = cycle;
  endtask

  // Status of each chunk fault, from the NVM Express Base Specification
  function automatic logic [7:0] chunk_sc(chunk_status_e st);
    case (st)
      CHUNK_PRP_ERR:  return 8'h13;
      CHUNK_SGL_TYPE: return 8'h11;
      CHUNK_SGL_SEG:  return 8'h0D;
      CHUNK_SGL_NUM:  return 8'h0E;
      CHUNK_SGL_LEN:  return 8'h0F;
      CHUNK_SGL_GRAN: return 8'h1E;
      default:        return 8'h04;
    endcase
  endfunction

  task automatic on_completion(int tag, status_t st, logic [31:0] dw0, bit from_fw, gen_t gen);
    cmd_c c;
    c = cmd_by_tag[tag];
    if (c == null) return;
    if (from_fw && (!c.gen_known || gen != c.gen)) return;
    if (!from_fw && c.state != C_BE && c.state != C_CPL) return;
    if (c.cpl_arrived) return;
    c.cpl_arrived = 1'b1;
    c.dw0 = dw0;
    if (!c.status_generated) c.status = st;
    state_change = cycle;
  endtask

  // ==========================================================================
  // Input drivers and output monitors
  // ==========================================================================

  int pct_cpl_ready;
  int drain_done_seen;
  int drain_slot_open;
  int gen_rsp_due;
  bit move_chk_on;
  gen_chk_t move_chk;
  int move_chk_left;
  int move_chks;
  int gen_chk_tag;
  int gen_chk_gen;
  int gen_chk_state;

  always @(posedge clk) begin
    if (!rst_n) begin
      sqe_valid <= 1'b0;
      arb_rsv_valid <= 1'b0;
      fetch_rel_valid <= 1'b0;
      chunk_start_valid <= 1'b0;
      be_xfer_offer <= 1'b0;
      xfer_ready <= 1'b0;
      chunk_done_valid <= 1'b0;
      be_cpl_valid <= 1'b0;
      be_abort_ack_valid <= 1'b0;
      fw_cpl_valid <= 1'b0;
      fw_abort_valid <= 1'b0;
      evt_ack_valid <= 1'b0;
      gen_chk_valid <= 1'b0;
      tag_cfg_valid <= 1'b0;
      tag_free_valid <= 1'b0;
      sq_drain_valid <= 1'b0;
      be_cmd_ready <= 1'b0;
      be_abort_ready <= 1'b0;
      mbox_ready <= 1'b0;
      prp_ctx_ready <= 1'b0;
      cpl_ready <= 1'b0;
      evt_ready <= 1'b0;
    end else begin
      // Places given back in the cycle before
      disp_credit[0] += int'(disp_free.io);
      disp_credit[1] += int'(disp_free.admin);
      for (int d = 0; d < 2; d++) begin
        if (disp_credit[d] > disp_depth[d]) begin
          fail($sformatf("%0d places of the %s queue given back, it has %0d", disp_credit[d],
                         (d == 1) ? "mailbox" : "back-end", disp_depth[d]));
          disp_credit[d] = disp_depth[d];
        end
      end

      // Outputs, in the order the rules need: context, dispatch, cpl
      if (prp_ctx_valid && prp_ctx_ready) on_prp_ctx(prp_ctx);
      if (be_cmd_valid && be_cmd_ready) begin
        on_dispatch(int'(be_cmd.tag), be_cmd.func, be_cmd.qid, be_cmd.sqe, 1'b0, '0);
        last_progress = cycle;
      end
      if (mbox_valid && mbox_ready) begin
        on_dispatch(int'(mbox.tag), mbox.func, '0, mbox.sqe, 1'b1, mbox.gen);
        last_progress = cycle;
      end
      if (be_abort_valid && be_abort_ready) on_abort(be_abort);

      // Inputs
      if (sqe_valid && sqe_ready) begin
        on_sqe(sqe_q.pop_front());
        sqe_taken++;
        last_progress = cycle;
        state_change = cycle;
      end
      if (arb_rsv_valid && arb_rsv_ready) begin
        tag_rsv_t r;
        r = rsv_q.pop_front();
        reserved[r.func] += int'(r.count);
        rsv_taken++;
        state_change = cycle;
      end
      if (fetch_rel_valid && fetch_rel_ready) begin
        tag_rsv_t r;
        r = rel_q.pop_front();
        reserved[r.func] -= int'(r.count);
        state_change = cycle;
      end
      if (chunk_start_valid && chunk_start_ready) begin
        void'(start_q.pop_front());
        on_chunk_start(chunk_start_tag);
        start_taken++;
        last_progress = cycle;
      end
      // The back end holds a tag from the cycle after its dispatch
      // handshake until its completion is taken, and a request it offered
      // when the completion was taken still counts
      if (be_xfer_valid && be_xfer_ready) begin
        cmd_c c;
        int meant;
        bit held_now;
        void'(xfer_q.pop_front());
        meant = xfer_q_stray.pop_front();
        c = cmd_by_tag[be_xfer.tag];
        held_now = c != null && c.state == C_BE && cycle >= c.be_hold_from
                && (!c.be_cpl_taken || c.xfer_owed);
        if (!held_now) begin
          if (meant == XFER_HELD)
            fail($sformatf("TB sent a transfer request for tag %0d it does not hold (%s)", be_xfer.tag,
                           (c == null) ? "no command" : $sformatf("state %0d, held from cycle %0d, completion taken %b",
                                                                  c.state, c.be_hold_from, c.be_cpl_taken)));
          stray_xfers++;
          stray_evt_open[be_xfer.tag]++;
          if (c != null && c.chunks > 0) stray_chunks_live++;
        end else begin
          if (meant == XFER_STRAY)
            fail($sformatf("request of tag %0d meant to be stray is held", be_xfer.tag));
          if (meant == XFER_EITHER) window_held++;
          c.chunks++;
          c.xfer_owed = 1'b0;
        end
        xfer_fwd_q.push_back(be_xfer);
        xfer_fwd_failed.push_back(!held_now || c.chunk_err != CHUNK_OK);
        xfer_fwd_stray.push_back(!held_now);
        xfer_taken++;
        last_progress = cycle;
      end
      // A completion may be taken while a request of its tag is still
      // offered, but the request must be counted before the completion joins
      if (be_cpl_valid && be_cpl_ready && be_xfer_valid && !be_xfer_ready &&
          be_xfer.tag == be_cpl.tag && cmd_by_tag[be_cpl.tag] != null) begin
        cmd_by_tag[be_cpl.tag].xfer_owed = 1'b1;
        cpl_before_xfer++;
      end
      if (xfer_valid && xfer_ready) begin
        if (xfer_fwd_q.size() == 0) begin
          fail($sformatf("transfer for tag %0d forwarded with none accepted", xfer.xfer.tag));
        end else begin
          be_xfer_t x;
          bit failed;
          bit stray;
          x = xfer_fwd_q.pop_front();
          failed = xfer_fwd_failed.pop_front();
          stray = xfer_fwd_stray.pop_front();
          if (xfer.stray != stray)
            fail($sformatf("tag %0d transfer forwarded with stray %b, expected %b", x.tag,
                           xfer.stray, stray));
          // The data mover ends a stray chunk without DMA and with its own status
          if (stray) begin
            chunk_done_t d;
            d.tag = x.tag;
            d.status = CHUNK_STRAY;
            done_q.push_back(d);
            done_put++;
          end
          if (xfer.xfer != x)
            fail($sformatf(
                 "forwarded transfer of tag %0d differs from request of tag %0d",
                 xfer.xfer.tag,
                 x.tag
                 ));
          if (xfer.failed != failed)
            fail(
                $sformatf(
                "tag %0d transfer forwarded with failed %b, expected %b", x.tag, xfer.failed, failed
                ));
        end
        xfer_forwarded++;
        last_progress = cycle;
      end
      if (chunk_done_valid && chunk_done_ready) begin
        void'(done_q.pop_front());
        on_chunk_done(chunk_done);
        done_taken++;
        last_progress = cycle;
      end
      if (be_cpl_valid && be_cpl_ready) begin
        void'(be_cpl_q.pop_front());
        on_be_cpl_taken(be_cpl);
        be_cpl_taken++;
        last_progress = cycle;
      end
      // The tracker takes an offered firmware completion before its write ends
      // (the write waits for the context to be cleared), so the completion
      // counts from its offer
      if (fw_cpl_valid) begin
        on_completion(int'(fw_cpl.tag), fw_cpl.status, fw_cpl.dw0, 1'b1, fw_cpl.gen);
      end
      if (fw_cpl_valid && fw_cpl_ready) begin
        cmd_c h;
        h = cmd_by_tag[fw_cpl.tag];
        // The write that posts a live completion ends only after the
        // command's PRP context has been cleared
        if (h != null && h.gen_known && h.gen == fw_cpl.gen && h.state == C_FW && !h.reclaimed &&
            !ctx_cleared[fw_cpl.tag]) begin
          fail($sformatf("firmware completion of tag %0d taken before its context was cleared",
                         fw_cpl.tag));
        end
        if (h != null && ctx_cleared[fw_cpl.tag]) cpl_after_clear++;
        ctx_cleared[fw_cpl.tag] = 1'b0;
        void'(fw_cpl_q.pop_front());
        on_completion(int'(fw_cpl.tag), fw_cpl.status, fw_cpl.dw0, 1'b1, fw_cpl.gen);
        fw_cpl_taken++;
        last_progress = cycle;
      end
      if (fw_abort_valid && fw_abort_ready) void'(fw_abort_q.pop_front());
      if (tag_cfg_valid && tag_cfg_ready) begin
        tag_cfg_t t;
        t = tag_cfg_q.pop_front();
        limit[t.func] = int'(t.limit);
        state_change = cycle;
      end
      if (tag_free_valid && tag_free_ready) begin
        void'(tag_free_q.pop_front());
        void'(tag_free_at.pop_front());
        on_tag_free(tag_free);
        last_progress = cycle;
      end
      if (be_abort_ack_valid && be_abort_ack_ready) begin
        void'(ack_q.pop_front());
        on_ack(be_abort_ack);
        last_progress = cycle;
      end
      if (evt_ack_valid && evt_ack_ready) begin
        void'(evt_ack_q.pop_front());
        void'(evt_ack_at.pop_front());
        on_evt_ack(evt_ack);
        last_progress = cycle;
      end
      if (sq_drain_valid && sq_drain_ready) begin
        void'(drain_q.pop_front());
        drain_slot_open = int'(sq_drain_slot);
      end

      // Generation check, answered one cycle after acceptance
      if (gen_rsp_due == -2) begin
        gen_rsp_due = -1;
      end else if (gen_rsp_due >= 0) begin
        if (!gen_chk_rsp_valid) begin
          fail("gen_chk answer missing one cycle after acceptance");
        end else if (gen_chk_ok != gen_rsp_due[0]) begin
          fail($sformatf(
               "gen_chk of tag %0d generation %0d answered %b, expected %b (command state %0d)",
               gen_chk_tag,
               gen_chk_gen,
               gen_chk_ok,
               gen_rsp_due[0],
               gen_chk_state
               ));
        end
        gen_chk_count++;
        gen_rsp_due = -1;
      end else if (gen_chk_rsp_valid) begin
        fail("gen_chk answer with no check");
      end
      if (gen_chk_valid && gen_chk_ready) begin
        gen_chk_t g;
        cmd_c c;
        g = gen_chk_q.pop_front();
        c = cmd_by_tag[g.tag];
        gen_chk_tag = int'(g.tag);
        gen_chk_gen = int'(g.gen);
        gen_chk_state = (c == null) ? -1 : c.state;
        // A check made in the cycle the completion is written, or the cycle
        // after, names a command that is no longer live
        if (move_chk_left > 0 && g.tag == move_chk.tag && g.gen == move_chk.gen) begin
          gen_rsp_due = 0;
          move_chk_left--;
          move_chks++;
        end else
        // Whether a command that has its completion still counts as live is
        // not specified, so such checks are not scored
        if (c != null && (c.reclaimed || c.fenced || c.state == C_FREED || c.state == C_CPL || c.cpl_arrived ||
                          !c.gen_known)) begin
          gen_rsp_due = -2;
        end else gen_rsp_due = (c != null && c.gen == g.gen) ? 1 : 0;
      end

      // cpl last, so a completion taken in this cycle counts
      if (cpl_valid && cpl_ready) begin
        on_cpl(cpl);
        last_progress = cycle;
      end

      if (sq_drain_done) begin
        check_drain_done();
      end

      if (trace) begin
        if (be_xfer_valid && be_xfer_ready) $display("[%0d] be_xfer tag %0d", cycle, be_xfer.tag);
        if (chunk_start_valid && chunk_start_ready)
          $display("[%0d] chunk_start tag %0d", cycle, chunk_start_tag);
        if (chunk_done_valid && chunk_done_ready)
          $display("[%0d] chunk_done tag %0d %s", cycle, chunk_done.tag, chunk_done.status.name());
        if (be_cpl_valid && be_cpl_ready) $display("[%0d] be_cpl tag %0d", cycle, be_cpl.tag);
        if (fw_cpl_valid && fw_cpl_ready) $display("[%0d] fw_cpl tag %0d", cycle, fw_cpl.tag);
        if (cpl_valid && cpl_ready) $display("[%0d] cpl tag %0d", cycle, cpl.tag);
        if (tag_free_valid && tag_free_ready) $display("[%0d] tag_free %0d", cycle, tag_free);
      end

      // A completion in the decide stage is written in the next cycle, and
      // is checked in that cycle and the one after
      if (move_chk_on && move_chk_left == 0 && u_dut.u_decide.dec_valid_i
          && u_dut.u_decide.set_done && u_dut.u_decide.rd.busy) begin
        move_chk.tag = u_dut.u_decide.dec_i.tag;
        move_chk.gen = u_dut.u_decide.rd.gen;
        move_chk_left = 2;
        gen_chk_q.push_front(move_chk);
        gen_chk_q.push_front(move_chk);
      end

      // Next values
      drive_next();
    end
  end

  // First SQE whose destination has a place. SQEs of one destination keep
  // their order, and one without a place never holds the other destination.
  function automatic int sqe_pick();
    foreach (sqe_q[i]) if (disp_credit[sqe_q[i].qid == '0] > 0) return i;
    return -1;
  endfunction

  task automatic drive_next();
    bit sqe_next;
    int pick;
    sqe_next = sqe_valid;
    if (!sqe_valid || sqe_ready) begin
      pick = sqe_pick();
      sqe_next = sqe_q.size() > 0 && chance((pct_sqe >= 0) ? pct_sqe : pct_valid) && pick >= 0;
      if (sqe_next && pick > 0) begin
        sqe_land_t ahead;
        ahead = sqe_q[pick];
        sqe_q.delete(pick);
        sqe_q.push_front(ahead);
      end
      if (sqe_next) disp_credit[sqe_q[0].qid == '0]--;
      sqe_valid <= sqe_next;
      if (sqe_q.size() > 0) sqe <= sqe_q[0];
    end
    if (!arb_rsv_valid || arb_rsv_ready) begin
      arb_rsv_valid <= rsv_q.size() > 0;
      if (rsv_q.size() > 0) arb_rsv <= rsv_q[0];
    end
    if (!fetch_rel_valid || fetch_rel_ready) begin
      fetch_rel_valid <= rel_q.size() > 0 && chance(pct_valid);
      if (rel_q.size() > 0) fetch_rel <= rel_q[0];
    end
    if (!chunk_start_valid || chunk_start_ready) begin
      chunk_start_valid <= start_q.size() > 0 && chance(pct_valid);
      if (start_q.size() > 0) chunk_start_tag <= start_q[0];
    end
    if (!be_xfer_valid || be_xfer_ready) begin
      be_xfer_offer <= xfer_q.size() > 0 && chance(pct_valid);
      if (xfer_q.size() > 0) begin
        be_xfer <= xfer_q[0];
        be_xfer_meant <= xfer_q_stray[0];
      end
    end
    if (!chunk_done_valid || chunk_done_ready) begin
      chunk_done_valid <= done_q.size() > 0 && chance(pct_valid);
      if (done_q.size() > 0) chunk_done <= done_q[0];
    end
    if (!be_cpl_valid || be_cpl_ready) begin
      be_cpl_valid <= be_cpl_q.size() > 0 && chance(pct_valid) && !xfer_waits(be_cpl_q[0].tag);
      if (be_cpl_q.size() > 0) be_cpl <= be_cpl_q[0];
    end
    if (!be_abort_ack_valid || be_abort_ack_ready) begin
      be_abort_ack_valid <= ack_q.size() > 0;
      if (ack_q.size() > 0) be_abort_ack <= ack_q[0];
    end
    if (!fw_cpl_valid || fw_cpl_ready) begin
      fw_cpl_valid <= fw_cpl_q.size() > 0 && chance(pct_valid);
      if (fw_cpl_q.size() > 0) fw_cpl <= fw_cpl_q[0];
    end
    if (!evt_ack_valid || evt_ack_ready) begin
      evt_ack_valid <= evt_ack_q.size() > 0 && evt_ack_at[0] <= cycle;
      if (evt_ack_q.size() > 0) evt_ack <= evt_ack_q[0];
    end
    if (!fw_abort_valid || fw_abort_ready) begin
      fw_abort_valid <= fw_abort_q.size() > 0;
      if (fw_abort_q.size() > 0) fw_abort <= fw_abort_q[0];
    end
    if (!gen_chk_valid || gen_chk_ready) begin
      gen_chk_valid <= gen_chk_q.size() > 0 && chance(pct_valid);
      if (gen_chk_q.size() > 0) gen_chk <= gen_chk_q[0];
    end
    if (!tag_cfg_valid || tag_cfg_ready) begin
      tag_cfg_valid <= tag_cfg_q.size() > 0;
      if (tag_cfg_q.size() > 0) tag_cfg <= tag_cfg_q[0];
    end
    if (!tag_free_valid || tag_free_ready) begin
      tag_free_valid <= tag_free_q.size() > 0 && chance(
          pct_valid
      ) && (tag_free_q.size() > 0 ? tag_free_at[0] <= cycle : 1'b0);
      if (tag_free_q.size() > 0) tag_free <= tag_free_q[0];
    end
    if (!sq_drain_valid || sq_drain_ready) begin
      sq_drain_valid <= drain_q.size() > 0;
      if (drain_q.size() > 0) sq_drain_slot <= drain_q[0];
    end
    // Dispatches may be lined up with landings, so a dispatch event often
    // meets an allocation. An SQE without a place cannot land and does not
    // hold the dispatch.
    be_cmd_ready <= !be_cmd_block && chance(pct_ready)
                 && (!disp_with_sqe || sqe_next || sqe_pick() < 0);
    mbox_ready <= mbox_open_once || (!mbox_block && chance(pct_ready)
               && (!disp_with_sqe || sqe_next || sqe_pick() < 0));
    mbox_open_once = 1'b0;
    be_abort_ready <= chance(pct_ready);
    prp_ctx_ready <= chance(pct_ready);
    xfer_ready <= chance(pct_ready);
    cpl_ready <= chance(pct_cpl_ready);
    evt_ready <= chance(pct_ready) && !evt_block;
  endtask

  // ==========================================================================
  // Back end and firmware models
  // ==========================================================================

  int be_extra_chunks;
  bit be_manual;  // dispatched I/O commands wait in a queue for the test
  int manual_func;  // the same for one function only
  int be_xfer_meant;  // what the offered request is meant to be
  cmd_c be_manual_q[$];
  int race_offset;
  bit race_mode;
  bit be_hold_all;
  bit fw_hold_all;
  bit fw_early_cpl;  // firmware may complete before the last chunk is done

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Each request is split into a put, which returns its ticket, and a wait, so
  // the race phases need no fork inside a job
  function automatic int put_start(cmd_c c);
    start_q.push_back(tag_t'(c.tag));
    start_put++;
    return start_put;
  endfunction

  task automatic wait_start(int ticket);
    while (start_taken < ticket) @(posedge clk);
  endtask

  task automatic send_start(cmd_c c);
    wait_start(put_start(c));
  endtask

  // A back-end chunk: the request, then its forward to the PRP engine
  function automatic int put_xfer(cmd_c c, int index, int count);
    be_xfer_t x;
    x.tag = tag_t'(c.tag);
    x.dir = xfer_dir_e'(c.opcode == 8'h01);
    x.handle = handle_t'($urandom);
    x.offset = XOFF_W'(512 * index);
    x.len_dw = 8'd128;
    x.total = XTOT_W'(512 * count);
    xfer_q.push_back(x);
    xfer_q_stray.push_back(XFER_HELD);
    xfer_put++;
    return xfer_put;
  endfunction

  // A request for a tag the back end does not hold
  function automatic int put_stray(int tag, int meant = XFER_STRAY);
    be_xfer_t x;
    x.tag = tag_t'(tag);
    x.dir = xfer_dir_e'($urandom_range(1));
    x.handle = handle_t'($urandom);
    x.offset = '0;
    x.len_dw = 8'd128;
    x.total = XTOT_W'(512);
    xfer_q.push_back(x);
    xfer_q_stray.push_back(meant);
    xfer_put++;
    return xfer_put;
  endfunction

  task automatic wait_xfer(int ticket);
    while (xfer_taken < ticket) @(posedge clk);
    while (xfer_forwarded < ticket) @(posedge clk);
  endtask

  task automatic send_xfer(cmd_c c, int index, int count);
    wait_xfer(put_xfer(c, index, count));
  endtask

  task automatic send_done(cmd_c c, chunk_status_e st);
    int ticket;
    chunk_done_t d;
    d.tag = tag_t'(c.tag);
    d.status = st;
    done_q.push_back(d);
    done_put++;
    ticket = done_put;
    while (done_taken < ticket) @(posedge clk);
  endtask

  task automatic send_be_cpl(cmd_c c);
    be_cpl_t r;
    if (c.be_cpl_sent) return;
    c.be_cpl_sent = 1'b1;
    r.tag = tag_t'(c.tag);
    r.status = chance(60) ? STATUS_OK : status_t'($urandom_range(32767));
    r.dw0 = $urandom;
    be_cpl_q.push_back(r);
    be_cpl_put++;
  endtask

  task automatic on_be_cpl_taken(be_cpl_t r);
    cmd_c c;
    c = cmd_by_tag[r.tag];
    if (c == null || c.state != C_BE) begin
      // The stray test sends these on purpose
      if (evt_stray_exp[r.tag] == 0)
        fail($sformatf("TB sent a completion for tag %0d it does not hold", r.tag));
      return;
    end
    c.be_cpl_taken = 1'b1;
    on_completion(int'(r.tag), r.status, r.dw0, 1'b0, '0);
  endtask

  // One I/O command in the back end
  task automatic be_run(cmd_c c);
    int n;
    int err_at;
    bit early;
    chunk_status_e err;
    n = race_mode ? 2 : $urandom_range(3);
    early = (n > 0) && chance(30);
    err = CHUNK_OK;
    err_at = -1;
    // A chunk error after an early completion is left out: whether a success
    // already recorded counts as a status is not specified. Errors are more
    // frequent while SGL contexts are sent, so each SGL status is reached.
    if (!early && !race_mode && n > 0 && chance((sgl_pct != 0) ? 30 : 8)) begin
      if (sgl_pct != 0 && c.sqe[15:14] != 2'b00 && chance(70))
        err = chunk_status_e'(int'(CHUNK_SGL_TYPE) + $urandom_range(4));
      else err = chance(50) ? CHUNK_DATA_ERR : CHUNK_PRP_ERR;
      err_at = $urandom_range(n - 1);
    end
    wait_cycles($urandom_range(20));
    for (int i = 0; i < n; i++) begin
      bit last;
      last = (i == n - 1);
      if (c.abort_named) break;
      if (race_mode && last) begin
        // The request and the completion close together, the request first
        int ticket;
        ticket = put_xfer(c, i, n);
        wait_cycles(race_offset);
        send_be_cpl(c);
        wait_xfer(ticket);
      end else begin
        send_xfer(c, i, n);
        if (early && last) send_be_cpl(c);
      end
      wait_cycles($urandom_range(25));
      if (err_at >= 0 && i > err_at) send_done(c, CHUNK_DATA_ERR);
      else send_done(c, (i == err_at) ? err : CHUNK_OK);
    end
    if (race_mode) return;
    while ((c.hold || be_hold_all) && !c.release_hold) @(posedge clk);
    wait_cycles($urandom_range(20));
    send_be_cpl(c);
  endtask

  task automatic be_start(cmd_c c);
    // Each process gets its own handle, which some simulators need for a fork
    // inside a task
    fork
      automatic cmd_c job = c;
      be_run(job);
    join_none
  endtask

  task automatic send_fw_cpl(cmd_c c);
    fw_cpl_t r;
    if (c.reclaimed || c.be_cpl_sent) return;
    c.be_cpl_sent = 1'b1;
    r.tag = tag_t'(c.tag);
    r.gen = c.gen;
    r.status = chance(60) ? STATUS_OK : status_t'($urandom_range(32767));
    r.dw0 = $urandom;
    fw_cpl_q.push_back(r);
  endtask

  // One admin command in firmware, with the same chunk patterns as the back end
  task automatic fw_run(cmd_c c);
    int n;
    bit early;
    chunk_status_e err;
    n = race_mode ? 0 : $urandom_range(2);
    early = fw_early_cpl && (n > 0) && chance(30);
    err = CHUNK_OK;
    if (!early && chance(6)) err = chance(50) ? CHUNK_DATA_ERR : CHUNK_PRP_ERR;
    wait_cycles($urandom_range(20));
    for (int i = 0; i < n; i++) begin
      if (c.reclaimed) break;
      send_start(c);
      if (early && i == n - 1) send_fw_cpl(c);
      wait_cycles($urandom_range(25));
      send_done(c, (i == n - 1) ? err : CHUNK_OK);
    end
    if (race_mode && !c.reclaimed && c.opcode != OPC_AER) begin
      // The chunk start and the completion close together, the start first
      int ticket;
      ticket = put_start(c);
      wait_cycles(race_offset);
      send_fw_cpl(c);
      wait_start(ticket);
      wait_cycles($urandom_range(12, 4));
      send_done(c, CHUNK_OK);
      return;
    end
    wait_cycles($urandom_range(40, 2));
    while ((c.hold || fw_hold_all) && !c.release_hold) @(posedge clk);
    send_fw_cpl(c);
  endtask

  task automatic fw_start(cmd_c c);
    if (c.opcode == OPC_AER) begin
      c.hold = 1'b1;
      fw_held_aer.push_back(c.tag);
    end
    fork
      automatic cmd_c job = c;
      fw_run(job);
    join_none
  endtask

  // A back end and firmware that answer in the cycle after the dispatch,
  // queued before this cycle's drive so the answer is offered at once

  task automatic be_echo(cmd_c c);
    if (chance(echo_cpl_pct)) begin
      send_be_cpl(c);
    end else begin
      int ticket;
      bit early;
      ticket = put_xfer(c, 0, 1);
      early = chance(50);
      if (early) send_be_cpl(c);
      fork
        automatic cmd_c job = c;
        automatic int job_ticket = ticket;
        automatic bit job_early = early;
        be_echo_rest(job, job_ticket, job_early);
      join_none
    end
  endtask

  // The completion and the chunk's done come close together in either
  // order. A chunk error is sent only when the completion follows the done,
  // as in be_run.
  task automatic be_echo_rest(cmd_c c, int ticket, bit early);
    wait_xfer(ticket);
    if (early || chance(30)) begin
      wait_cycles($urandom_range(2));
      send_done(c, (!early && chance(20)) ? CHUNK_DATA_ERR : CHUNK_OK);
      send_be_cpl(c);
    end else begin
      fork
        automatic cmd_c job = c;
        automatic int gap = $urandom_range(2);
        begin
          wait_cycles(gap);
          send_be_cpl(job);
        end
      join_none
      wait_cycles($urandom_range(2));
      send_done(c, CHUNK_OK);
    end
  endtask

  task automatic fw_echo(cmd_c c);
    int ticket;
    if (c.opcode == OPC_AER) begin
      fw_start(c);
      return;
    end
    ticket = put_start(c);
    fork
      automatic cmd_c job = c;
      automatic int job_ticket = ticket;
      fw_echo_rest(job, job_ticket);
    join_none
  endtask

  task automatic fw_echo_rest(cmd_c c, int ticket);
    if (chance(50)) send_fw_cpl(c);
    wait_start(ticket);
    wait_cycles($urandom_range(1));
    send_done(c, CHUNK_OK);
    send_fw_cpl(c);
  endtask

  // Firmware acknowledges a reset event after a random delay. Now and then it
  // first writes one with the wrong generation, or writes the right one twice,
  // and both extra writes must be dropped.
  int fenced_mbox_delivered;

  task automatic queue_evt_ack(int tag, gen_t gen, int delay);
    evt_ack_t a;
    a.tag = tag_t'(tag);
    a.gen = gen;
    evt_ack_q.push_back(a);
    evt_ack_at.push_back(cycle + delay);
  endtask

  task automatic on_func_reset_evt(int tag, gen_t gen);
    cmd_c c;
    int delay;
    c = cmd_by_tag[tag];
    if (c == null || !c.gen_known || c.gen != gen) begin
      fail($sformatf("EVT_FUNC_RESET for tag %0d names generation %0d", tag, gen));
    end
    if (quar_open[tag]) fail($sformatf("tag %0d quarantined twice", tag));
    quar_open[tag] = 1'b1;
    quar_gen[tag] = gen;
    quar_events++;
    delay = $urandom_range(quar_ack_max);
    if (chance(20)) queue_evt_ack(tag, gen_t'(gen + 1), 0);
    queue_evt_ack(tag, gen, delay);
    if (chance(20)) queue_evt_ack(tag, gen, delay);
    state_change = cycle;
  endtask

  task automatic on_evt_ack(evt_ack_t a);
    int t;
    t = int'(a.tag);
    if (quar_open[t] && quar_gen[t] == a.gen) begin
      quar_open[t] = 1'b0;
      quar_reuse_watch[t] = 1'b1;
      if (quar_freed[t]) begin
        quar_freed[t] = 1'b0;
        quar_out--;
      end else begin
        quar_acked_early[t] = 1'b1;
      end
      quar_acks++;
    end else begin
      quar_bad_acks++;
    end
    state_change = cycle;
  endtask

  // Aborts: complete every named command, then acknowledge
  task automatic on_abort(be_abort_t a);
    cmd_c named[$];
    if (a.whole_func) begin
      whole_aborts_seen[a.func]++;
      abort_cycle[a.func] = cycle;
      if (!fence[a.func])
        fail($sformatf("whole-function abort of function %0d without a fence", a.func));
      if (whole_aborts_seen[a.func] > 1)
        fail($sformatf("second whole-function abort of function %0d", a.func));
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (cmd_by_tag[t] != null && cmd_by_tag[t].func == a.func && cmd_by_tag[t].state == C_BE) begin
          named.push_back(cmd_by_tag[t]);
        end
      end
      func_aborts_pending[a.func]++;
      abort_owed[a.func] = 1'b0;
    end else begin
      cmd_c c;
      c = cmd_by_tag[a.tag];
      if (c != null && c.admin) fail($sformatf("abort sent for admin tag %0d", a.tag));
      if (c == null || c.func != a.func) begin
        fail($sformatf(
             "single-tag abort of tag %0d function %0d that holds no such command", a.tag, a.func));
      end else if (c.state != C_BE) begin
        if (c.state != C_CPL && c.state != C_FREED) begin
          fail($sformatf("single-tag abort of tag %0d in state %0d", a.tag, c.state));
        end
      end else begin
        named.push_back(c);
        if ((timeout == 0 || cycle - c.dispatch_cycle < int'(timeout) - 2) &&
            !fw_abort_sent[a.tag]) begin
          fail($sformatf("single-tag abort of tag %0d with no timeout or firmware abort", a.tag));
        end
      end
    end
    foreach (named[i]) begin
      tag_abort_pending[named[i].tag]++;
      named[i].abort_named = 1'b1;
      named[i].abort_count++;
      named[i].release_hold = 1'b1;
    end
    fork
      automatic be_abort_t job = a;
      automatic cmd_c job_named[$] = named;
      ack_after(job, job_named);
    join_none
    evt_abort_done_exp++;
    state_change = cycle;
  endtask

  task automatic ack_after(be_abort_t a, cmd_c named[$]);
    bit all_done;
    // The completion of every named command must be taken first
    do begin
      @(posedge clk);
      all_done = 1'b1;
      foreach (named[i]) if (!named[i].cpl_arrived && named[i].state == C_BE) all_done = 1'b0;
    end while (!all_done);
    wait_cycles($urandom_range(ack_delay, 1));
    ack_q.push_back(a);
  endtask

  task automatic on_ack(be_abort_t a);
    if (a.whole_func) begin
      func_aborts_pending[a.func]--;
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      cmd_c c;
      c = cmd_by_tag[t];
      if (c != null && c.abort_named && tag_abort_pending[t] > 0 &&
          (a.whole_func ? c.func == a.func : t == int'(a.tag))) begin
        tag_abort_pending[t]--;
        c.abort_named = 1'b0;
        if (tag_abort_pending[t] == 0 && c.state == C_FREED) release_tag(t);
      end
    end
    state_change = cycle;
  endtask

  // ==========================================================================
  // Events
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n && evt_valid && evt_ready) begin
      int t;
      t = int'(evt.info[TAG_W-1:0]);
      case (evt.code)
        EVT_CMD_TIMEOUT: begin
          cmd_c c;
          c = cmd_by_tag[t];
          if (timeout == 0) fail($sformatf("timeout event for tag %0d with the timeout off", t));
          else if (c == null) fail($sformatf("timeout event for free tag %0d", t));
          else begin
            if (c.opcode == OPC_AER && c.admin) fail($sformatf("timeout event for AER tag %0d", t));
            if (c.timeout_seen) fail($sformatf("second timeout event for tag %0d", t));
            if (cycle - c.dispatch_cycle < int'(timeout) - 2) begin
              fail($sformatf(
                   "timeout event for tag %0d after %0d cycles", t, cycle - c.dispatch_cycle));
            end
            c.timeout_seen = 1'b1;
            pending_evt_timeout++;
          end
        end
        EVT_FUNC_RESET: begin
          if (evt_func_reset_exp[t] == 0) begin
            fail($sformatf(
                 "EVT_FUNC_RESET for tag %0d, not a firmware-held command of a fenced function", t
                 ));
          end else begin
            evt_func_reset_exp[t]--;
            on_func_reset_evt(t, gen_t'(evt.info[TAG_W+:GEN_W]));
          end
        end
        // Bit 15 of info tells a stray transfer request from a stray completion
        EVT_STRAY_CPL: begin
          if (evt.info[15]) begin
            if (stray_evt_open[t] == 0) fail($sformatf("EVT_STRAY_CPL for a request of tag %0d", t));
            else stray_evt_open[t]--;
            stray_evts++;
          end else if (evt_stray_exp[t] == 0) fail($sformatf("EVT_STRAY_CPL for tag %0d", t));
          else evt_stray_exp[t]--;
          if (evt.func != '0) fail("EVT_STRAY_CPL function field not 0");
          if (evt.info[14:TAG_W] != '0) fail($sformatf("EVT_STRAY_CPL info %h", evt.info));
        end
        EVT_ABORT_DONE: evt_abort_done_seen++;
        default: fail($sformatf("unexpected event %s", evt.code.name()));
      endcase
      last_progress = cycle;
    end
  end

  // ==========================================================================
  // Room and busy levels
  // ==========================================================================

  int room_checks;

  // The quarantine count is read inside the unit, because the room outputs
  // show it only near their thresholds
  always @(posedge clk) begin
    if (rst_n && cycle - state_change >= STABLE &&
        int'(u_dut.u_count.quar_total_q) != quar_out) begin
      fail($sformatf("%0d tags quarantined in the unit, %0d expected",
                     u_dut.u_count.quar_total_q, quar_out));
    end
  end

  always @(posedge clk) begin
    if (rst_n && cycle - state_change >= STABLE && room_check_en) begin
      int free;
      free = free_tags();
      for (int f = 0; f < NUM_FUNC; f++) begin
        int used;
        bit room_exp;
        bit admin_exp;
        bit busy_exp;
        bit drain_exp;
        used = held[f] + reserved[f];
        room_exp = (used + 8 <= limit[f] - 2) && (free - 8 >= 2 * int'(NUM_FUNC));
        admin_exp = (used + 1 <= limit[f]) && (free >= 1);
        busy_exp = (held[f] > 0) || (reserved[f] > 0) || (func_aborts_pending[f] > 0) ||
            abort_owed[f] || any_abort_pending(f);
        drain_exp = busy_exp && !only_aer_held(f);
        if (func_room[f] != room_exp) begin
          fail($sformatf(
               "func_room[%0d] %b, expected %b (used %0d, limit %0d, free %0d)",
               f,
               func_room[f],
               room_exp,
               used,
               limit[f],
               free
               ));
        end
        if (func_admin_room[f] != admin_exp) begin
          fail($sformatf(
               "func_admin_room[%0d] %b, expected %b (used %0d, limit %0d, free %0d)",
               f,
               func_admin_room[f],
               admin_exp,
               used,
               limit[f],
               free
               ));
        end
        if (trk_busy[f] != busy_exp)
          fail($sformatf(
               "trk_busy[%0d] %b, expected %b (%s)", f, trk_busy[f], busy_exp, describe_func(f)));
        if (trk_drain_busy[f] != drain_exp) begin
          fail($sformatf(
               "trk_drain_busy[%0d] %b, expected %b (%s)",
               f,
               trk_drain_busy[f],
               drain_exp,
               describe_func(
                   f
               )
               ));
        end
      end
      room_checks++;
      state_change = cycle;
    end
  end

  function automatic string describe_func(int f);
    string text;
    text = $sformatf("held %0d reserved %0d aborts %0d:", held[f], reserved[f],
                     func_aborts_pending[f]);
    for (int t = 0; t < NUM_TAGS; t++) begin
      cmd_c c;
      c = cmd_by_tag[t];
      if (c != null && c.func == f) begin
        text = {text, $sformatf(" tag %0d opcode %h state %0d", t, c.opcode, c.state)};
      end
    end
    return text;
  endfunction

  function automatic bit any_abort_pending(int f);
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (tag_abort_pending[t] > 0 && cmd_by_tag[t] != null && cmd_by_tag[t].func == f) return 1;
    end
    return 0;
  endfunction

  function automatic bit only_aer_held(int f);
    int n;
    n = 0;
    if (reserved[f] > 0 || func_aborts_pending[f] > 0) return 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      cmd_c c;
      c = cmd_by_tag[t];
      if (c != null && c.func == f) begin
        // An AER that reached the mailbox is not counted, also while its
        // completion is on its way. One completed at once or dropped before
        // delivery is counted until its tag is freed.
        if (!(c.admin && c.opcode == OPC_AER && c.delivered && (c.state == C_FW || c.state == C_CPL)))
          return 0;
        n++;
      end
    end
    return n > 0;
  endfunction

  // ==========================================================================
  // SQ drain
  // ==========================================================================

  task automatic check_drain_done();
    if (drain_slot_open < 0) begin
      fail("sq_drain done with no request");
      return;
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      cmd_c c;
      c = cmd_by_tag[t];
      if (c != null && int'(c.slot) == drain_slot_open && c.state < C_CPL) begin
        fail($sformatf("sq_drain done for slot %0d while tag %0d is outstanding", drain_slot_open, t
             ));
      end
    end
    foreach (cmd_by_cid[i]) begin
      if (int'(cmd_by_cid[i].slot) == drain_slot_open && cmd_by_cid[i].state == C_LANDED &&
          sqe_landed_cid(
              i
          )) begin
        fail($sformatf("sq_drain done for slot %0d while CID %0d has landed", drain_slot_open, i));
      end
    end
    drain_done_seen++;
    drain_slot_open = -1;
  endtask

  function automatic bit sqe_landed_cid(int cid);
    foreach (sqe_q[i]) if (int'(sqe_q[i].sqe[31:16]) == cid) return 0;
    return 1;
  endfunction

  // ==========================================================================
  // Fetch side: reservations and SQEs
  // ==========================================================================

  bit func_run[NUM_FUNC];
  bit admin_mode;
  int grant_which;
  bit func_admin_only[NUM_FUNC];
  int invalid_pct;
  int sgl_pct;  // I/O commands with PSDT 01b or 10b, in percent
  int psdt_invalid[2];  // PSDT 11b, I/O and admin
  int psdt_admin_sgl;  // admin commands with PSDT 01b or 10b
  int sgl_ctx_count;
  int chunk_sc_seen[256];
  int aer_pct;
  int sent_cmds;

  function automatic sqe_t make_sqe(cmd_c c);
    sqe_t s;
    s = '0;
    for (int i = 0; i < 16; i++) s[32*i+:32] = $urandom;
    s[7:0]   = c.opcode;
    s[9:8]   = '0;
    s[15:14] = '0;
    // Any FUSE, PSDT 11b, and PSDT 01b or 10b in an admin command complete
    // at once. PSDT 01b and 10b in an I/O command name an SGL.
    if (c.invalid) begin
      if (chance(50)) begin
        s[9:8] = 2'($urandom_range(3, 1));
      end else begin
        s[15:14] = 2'($urandom_range(3, 1));
        if (!c.admin) s[15:14] = 2'b11;
        if (s[15:14] == 2'b11) psdt_invalid[c.admin]++;
        else psdt_admin_sgl++;
      end
    end else if (sgl_pct != 0 && !c.admin && chance(sgl_pct)) begin
      s[15:14] = 2'($urandom_range(2, 1));
    end
    s[31:16]   = c.cid;
    // PRP1 names the CID, so a PRP context leads back to its command
    s[255:192] = {36'($urandom), c.cid, 12'h000} | 64'h1000_0000_0000_0000;
    s[319:256] = {32'($urandom), 32'($urandom)} & ~64'hFFF;
    return s;
  endfunction

  task automatic land(func_t f, slot_t slot, qid_t qid, bit admin, logic [7:0] opcode);
    cmd_c c;
    sqe_land_t s;
    c = new();
    c.id = next_id++;
    c.cid = cid_t'(next_cid);
    next_cid = (next_cid + 1) % 65536;
    while (cmd_by_cid.exists(
        int'(c.cid)
    )) begin
      c.cid = cid_t'(next_cid);
      next_cid = (next_cid + 1) % 65536;
    end
    c.func = f;
    c.slot = slot;
    c.qid = qid;
    c.admin = admin;
    c.opcode = opcode;
    c.invalid = chance(invalid_pct);
    c.state = C_LANDED;
    c.tag = -1;
    c.chunk_err = CHUNK_OK;
    c.sqe = make_sqe(c);
    if (c.invalid) begin
      c.cpl_arrived = 1'b1;
      c.status = '0;
      c.status.sct = SCT_GENERIC;
      c.status.sc = SC_INVALID_FIELD;
      c.dw0 = '0;
      c.status_generated = 1'b1;
    end
    if (fence[f]) begin
      c.fenced = 1'b1;
      c.fence_cycle = cycle;
    end
    cmd_by_cid[int'(c.cid)] = c;
    s.slot = slot;
    s.func = f;
    s.qid = qid;
    s.index = qptr_t'($urandom);
    s.sqe = c.sqe;
    sqe_q.push_back(s);
    sent_cmds++;
  endtask

  function automatic slot_t io_slot(int f, int which);
    return slot_t'((which == 0) ? 2 * f + 1 : 2 * NUM_FUNC + f);
  endfunction

  // One function's arbiter grants and fetches
  task automatic func_loop(int f);
    forever begin
      @(posedge clk);
      if (!func_run[f] || fence[f]) continue;
      if (func_admin_room[f] && (chance(10) || func_admin_only[f])) begin
        grant(f, 1, 1'b1);
      end else if (func_room[f] && !func_admin_only[f]) begin
        grant(f, $urandom_range(8, 1), 1'b0);
      end
      // Room follows a grant after a few cycles
      wait_cycles(STABLE + $urandom_range(10));
    end
  endtask

  bit grant_all;

  task automatic grant(int f, int n, bit admin);
    tag_rsv_t r;
    int ticket;
    int landed;
    int which;
    int sent;
    r.func = func_t'(f);
    r.release_rsv = 1'b0;
    r.count = 4'(n);
    rsv_q.push_back(r);
    rsv_put++;
    ticket = rsv_put;
    while (rsv_taken < ticket) @(posedge clk);
    wait_cycles($urandom_range(12, 2));
    landed = (!admin && !grant_all && chance(10)) ? $urandom_range(n - 1) : n;
    which  = (grant_which >= 0) ? grant_which : $urandom_range(1);
    sent   = 0;
    for (int i = 0; i < landed; i++) begin
      if (fence[f]) break;
      if (admin) begin
        land(func_t'(f), slot_t'(2 * f), '0, 1'b1, chance(aer_pct) ? OPC_AER : 8'($urandom_range(255
             )) & 8'hF3);
      end else begin
        land(func_t'(f), io_slot(f, which), qid_t'(which + 1), 1'b0, 8'($urandom_range(2, 1)));
      end
      sent++;
    end
    if (sent < n) begin
      tag_rsv_t rel;
      rel.func = func_t'(f);
      rel.release_rsv = 1'b1;
      rel.count = 4'(n - sent);
      rel_q.push_back(rel);
    end
  endtask

  // ==========================================================================
  // Housekeeping: generation checks, stale completions, watchdog
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n && gen_checks_on && gen_chk_q.size() == 0 && chance(10)) begin
      int t;
      gen_chk_t g;
      bit continue_check;
      continue_check = 1'b1;
      t = $urandom_range(NUM_TAGS - 1);
      g.tag = tag_t'(t);
      if (cmd_by_tag[t] != null && cmd_by_tag[t].gen_known && !cmd_by_tag[t].reclaimed) begin
        g.gen = chance(70) ? cmd_by_tag[t].gen : gen_t'(cmd_by_tag[t].gen + $urandom_range(15, 1));
      end else if (cmd_by_tag[t] == null && tag_was_used[t]) begin
        g.gen = tag_last_gen[t];
      end else begin
        continue_check = 1'b0;
      end
      if (continue_check) gen_chk_q.push_back(g);
    end
  end

  `HN_UNIT_WATCHDOG($sformatf("%0d commands live", live_cmds), report_live())

  function automatic void report_live();
    int n;
    n = 0;
    $display(
        "  queues: sqe %0d rsv %0d rel %0d start %0d done %0d be_cpl %0d fw_cpl %0d ack %0d tag_free %0d",
        sqe_q.size(), rsv_q.size(), rel_q.size(), start_q.size(), done_q.size(), be_cpl_q.size(),
        fw_cpl_q.size(), ack_q.size(), tag_free_q.size());
    $display("  readies: sqe %b rsv %b start %b done %b be_cpl %b fw_cpl %b tag_free %b ack %b",
             sqe_ready, arb_rsv_ready, chunk_start_ready, chunk_done_ready, be_cpl_ready,
             fw_cpl_ready, tag_free_ready, be_abort_ack_ready);
    $display("  taken: sqe %0d start %0d done %0d be_cpl %0d fw_cpl %0d cpl %0d", sqe_taken,
             start_taken, done_taken, be_cpl_taken, fw_cpl_taken, cpl_count);
    $display(
        "  input valids: tag_free %b gen_chk %b chunk_done %b be_cpl %b fw_cpl %b be_xfer %b sqe %b xfer_ready %b",
        tag_free_valid, gen_chk_valid, chunk_done_valid, be_cpl_valid, fw_cpl_valid, be_xfer_valid,
        sqe_valid, xfer_ready);
    $display(
        "  valids: cpl %b be_cmd %b mbox %b prp_ctx %b evt %b abort %b idle %b last progress %0d",
        cpl_valid, be_cmd_valid, mbox_valid, prp_ctx_valid, evt_valid, be_abort_valid, idle,
        last_progress);
    for (int t = 0; t < NUM_TAGS; t++) begin
      cmd_c c;
      c = cmd_by_tag[t];
      if (c != null && n < 10) begin
        $display(
            "  tag %0d CID %0d func %0d admin %b state %0d chunks %0d cpl_arrived %b fenced %b abort %0d",
            t, c.cid, c.func, c.admin, c.state, c.chunks, c.cpl_arrived, c.fenced,
            tag_abort_pending[t]);
        n++;
      end
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (held[f] != 0 || reserved[f] != 0) begin
        $display("  function %0d: held %0d reserved %0d busy %b", f, held[f], reserved[f],
                 trk_busy[f]);
      end
    end
  endfunction

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic wait_quiet(string phase);
    int start;
    start = cycle;
    while (live_cmds > 0 || sqe_q.size() > 0 || rel_q.size() > 0 || tag_free_q.size() > 0 ||
           ack_q.size() > 0 || fw_cpl_q.size() > 0 || be_cpl_q.size() > 0 ||
           any_reserved()) begin
      @(posedge clk);
    end
    wait_cycles(3 * STABLE);
    $display("tb_cmd_tracker: phase %s done at cycle %0d (%0d cycles)", phase, cycle,
             cycle - start);
  endtask

  function automatic bit any_reserved();
    for (int f = 0; f < NUM_FUNC; f++) if (reserved[f] != 0) return 1;
    return 0;
  endfunction

  task automatic run_for(int cmds);
    int target;
    target = sent_cmds + cmds;
    for (int f = 0; f < NUM_FUNC; f++) func_run[f] = 1'b1;
    while (sent_cmds < target) @(posedge clk);
    for (int f = 0; f < NUM_FUNC; f++) func_run[f] = 1'b0;
  endtask

  task automatic run_funcs(int cmds, int funcs);
    int target;
    target = sent_cmds + cmds;
    for (int f = 1; f <= funcs; f++) func_run[f] = 1'b1;
    while (sent_cmds < target) @(posedge clk);
    for (int f = 1; f <= funcs; f++) func_run[f] = 1'b0;
  endtask

  task automatic phase_random(int cmds, string name);
    run_for(cmds);
    wait_quiet(name);
  endtask

  // I/O and admin dispatch do not wait on each other
  task automatic phase_independent();
    int count_before;
    int sent_before;
    int invalid_before;
    // Commands with PSDT or FUSE set complete without dispatch, so none are
    // sent while dispatches are counted
    invalid_before = invalid_pct;
    invalid_pct = 0;
    be_cmd_block = 1'b1;
    func_admin_only[1] = 1'b0;
    for (int n = 0; n < 3; n++) grant(1, 1, 1'b0);
    wait_cycles(40);
    count_before = mbox_seen;
    for (int n = 0; n < 2; n++) grant(2, 1, 1'b1);
    wait_cycles(60);
    if (mbox_seen - count_before != 2)
      fail($sformatf(
           "%0d of 2 admin commands reached the mailbox while be_cmd was stalled",
           mbox_seen - count_before
           ));
    be_cmd_block = 1'b0;
    wait_quiet("admin past a stalled back end");

    mbox_block = 1'b1;
    for (int n = 0; n < 2; n++) grant(3, 1, 1'b1);
    wait_cycles(40);
    count_before = be_cmd_seen;
    // A grant may land fewer SQEs than it reserved, so only those landed count
    sent_before = sent_cmds;
    for (int n = 0; n < 3; n++) grant(4, 1, 1'b0);
    wait_cycles(60);
    if (be_cmd_seen - count_before != sent_cmds - sent_before)
      fail($sformatf(
           "%0d of %0d I/O commands reached the back end while the mailbox was stalled",
           be_cmd_seen - count_before,
           sent_cmds - sent_before
           ));
    mbox_block = 1'b0;
    wait_quiet("I/O past a stalled mailbox");
    invalid_pct = invalid_before;
  endtask

  // A destination that stops taking commands holds more of them than its
  // queue, output register and the landing register have room for, and the
  // other destination still gets every command it is sent
  task automatic phase_independent_full();
    int count_before;
    int sent_before;
    int invalid_before;
    invalid_before = invalid_pct;
    invalid_pct = 0;
    grant_all = 1'b1;

    // Mailbox stopped
    mbox_block = 1'b1;
    for (int n = 0; n < 8; n++) grant(3, 1, 1'b1);
    wait_cycles(40);
    count_before = be_cmd_seen;
    sent_before = sent_cmds;
    for (int n = 0; n < 4; n++) grant(4, 3, 1'b0);
    wait_cycles(150);
    if (be_cmd_seen - count_before != sent_cmds - sent_before)
      fail($sformatf(
           "%0d of %0d I/O commands reached the back end behind 8 admin commands of a stopped mailbox",
           be_cmd_seen - count_before,
           sent_cmds - sent_before
           ));
    if (disp_credit[1] != 0) fail("the mailbox queue kept a place while the mailbox was stopped");
    mbox_block = 1'b0;
    wait_quiet("I/O past a full mailbox path");

    // Back end stopped
    be_cmd_block = 1'b1;
    func_admin_only[1] = 1'b0;
    for (int n = 0; n < 4; n++) grant(1, 3, 1'b0);
    wait_cycles(40);
    count_before = mbox_seen;
    for (int n = 0; n < 4; n++) grant(2, 1, 1'b1);
    wait_cycles(150);
    if (mbox_seen - count_before != 4)
      fail($sformatf(
           "%0d of 4 admin commands reached the mailbox behind 12 I/O commands of a stopped back end",
           mbox_seen - count_before
           ));
    if (disp_credit[0] != 0) fail("the back-end queue kept a place while the back end was stopped");
    be_cmd_block = 1'b0;
    wait_quiet("admin past a full back-end path");

    grant_all = 1'b0;
    invalid_pct = invalid_before;
  endtask

  always @(posedge clk) begin
    if (rst_n && be_cmd_valid && be_cmd_ready) be_cmd_seen++;
    if (rst_n && mbox_valid && mbox_ready) mbox_seen++;
  end

  // Stale firmware completions and generation checks after reuse
  task automatic phase_stale();
    fw_cpl_t stale[$];
    for (int n = 0; n < 20; n++) begin
      grant(5, 1, 1'b1);
      wait_cycles(10);
    end
    wait_quiet("admin for stale completions");
    // Every tag just freed: a completion with its old generation must be dropped
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (tag_was_used[t] && cmd_by_tag[t] == null) begin
        fw_cpl_t r;
        r.tag = tag_t'(t);
        r.gen = tag_last_gen[t];
        r.status = STATUS_OK;
        r.dw0 = 32'hDEAD_0000 | t;
        stale.push_back(r);
      end
    end
    // Reuse some tags first, so a stale pair meets a live command
    func_admin_only[6] = 1'b1;
    func_run[6] = 1'b1;
    fw_hold_all = 1'b1;
    wait_cycles(200);
    func_run[6] = 1'b0;
    foreach (stale[i]) fw_cpl_q.push_back(stale[i]);
    wait_cycles(200);
    fw_hold_all = 1'b0;
    func_admin_only[6] = admin_mode;
    wait_quiet("stale firmware completions");
  endtask

  // Sweep bound
  // A pass ends NUM_TAGS tags after its last request. Each tag it holds
  // delays it by at most SweepHoldDelay cycles, and each cycle a held tag
  // waits for room in the event or invalidation FIFO by at most two more.
  localparam int SweepHoldDelay = 5;
  localparam int SweepSlack = 16;
  int sweep_last_load;
  int sweep_takes;
  int sweep_full_waits;

  always @(posedge clk) begin
    if (!rst_n || u_dut.u_sweep.sweep_load) begin
      sweep_last_load = cycle;
      sweep_takes = 0;
      sweep_full_waits = 0;
    end else begin
      if (u_dut.u_event.sweep_take_o) sweep_takes++;
      if (u_dut.u_event.sweep_valid_i && !(u_dut.u_event.enable_i && u_dut.u_event.evt_room
                                            && u_dut.u_event.inval_room))
        sweep_full_waits++;
      if (u_dut.u_sweep.sweep_active && cycle > sweep_deadline())
        fail($sformatf("sweep still running %0d cycles after its last request, %0d tags held",
                       cycle - sweep_last_load, sweep_takes));
    end
  end

  function automatic int sweep_deadline();
    return sweep_last_load + NUM_TAGS + SweepHoldDelay * sweep_takes + 2 * sweep_full_waits
         + SweepSlack;
  endfunction

  // Fence with commands at every holder
  task automatic phase_fence(int f);
    int busy_low_cycle;
    be_hold_all = 1'b1;
    fw_hold_all = 1'b1;
    aer_pct = 50;
    if (!admin_mode) for (int n = 0; n < 6; n++) grant(f, $urandom_range(8, 1), 1'b0);
    for (int n = 0; n < 4; n++) grant(f, 1, 1'b1);
    wait_cycles(150);
    // Some commands still queued for dispatch when the fence rises
    be_cmd_block = 1'b1;
    mbox_block   = admin_mode;
    for (int n = 0; n < 2; n++) begin
      if (admin_mode) grant(f, 1, 1'b1);
      else grant(f, 2, 1'b0);
    end
    wait_cycles(60);
    for (int t = 0; t < NUM_TAGS; t++) begin
      cmd_c c;
      c = cmd_by_tag[t];
      if (c != null && c.func == f && c.state == C_FW) evt_func_reset_exp[t]++;
      if (c != null && c.func == f && c.state == C_FW) c.reclaimed = 1'b1;
    end
    foreach (cmd_by_cid[i]) begin
      if (cmd_by_cid[i].func == f) begin
        cmd_by_cid[i].fenced = 1'b1;
        cmd_by_cid[i].fence_cycle = cycle;
      end
    end
    fence[f] = 1'b1;
    abort_owed[f] = 1'b1;
    drop_unsent_sqes(f);
    // Other functions keep running and recycling tags
    aer_pct = 0;
    for (int g = 0; g < NUM_FUNC; g++) func_run[g] = (g != f);
    be_hold_all = 1'b0;
    wait_cycles(5);
    be_cmd_block = 1'b0;
    mbox_block   = 1'b0;
    while (live_of(f) > 0 || any_reserved_of(f)) @(posedge clk);
    wait_cycles(2 * STABLE);
    if (whole_aborts_seen[f] != 1)
      fail($sformatf("%0d whole-function aborts for function %0d", whole_aborts_seen[f], f));
    // The release sweep of the acknowledgement visits every tag, so with
    // 1,024 tags it can end after the 400 cycles and is held to its own bound
    busy_low_cycle = -1;
    for (int n = 0; busy_low_cycle < 0 && (n < 400 || cycle <= sweep_deadline()); n++) begin
      if (!trk_busy[f]) busy_low_cycle = cycle;
      @(posedge clk);
    end
    if (busy_low_cycle < 0) begin
      fail($sformatf(
           "trk_busy[%0d] still high 400 cycles after the function emptied and %0d cycles after the last sweep request, %0d tags held (%s, abort at cycle %0d, ack queue %0d, ack ready %b)",
           f,
           cycle - sweep_last_load,
           sweep_takes,
           describe_func(
               f
           ),
           abort_cycle[f],
           ack_q.size(),
           be_abort_ack_ready
           ));
    end
    for (int g = 0; g < NUM_FUNC; g++) func_run[g] = 1'b0;
    fw_hold_all = 1'b0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (evt_func_reset_exp[t] != 0)
        fail($sformatf("no EVT_FUNC_RESET for firmware-held tag %0d", t));
    end
    fence[f] = 1'b0;
    whole_aborts_seen[f] = 0;
    aer_pct = 0;
    wait_quiet("fence");
  endtask

  // The fetch unit drops SQEs of a fenced function and returns their reservations
  task automatic drop_unsent_sqes(int f);
    int dropped;
    int keep;
    dropped = 0;
    keep = sqe_valid ? 1 : 0;
    for (int i = sqe_q.size() - 1; i >= keep; i--) begin
      if (int'(sqe_q[i].func) == f) begin
        cmd_by_cid.delete(int'(sqe_q[i].sqe[31:16]));
        sqe_q.delete(i);
        dropped++;
      end
    end
    while (dropped > 0) begin
      tag_rsv_t rel;
      rel.func = func_t'(f);
      rel.release_rsv = 1'b1;
      rel.count = 4'(dropped > 8 ? 8 : dropped);
      rel_q.push_back(rel);
      dropped -= int'(rel.count);
    end
  endtask

  function automatic int live_of(int f);
    int n;
    n = 0;
    for (int t = 0; t < NUM_TAGS; t++) if (cmd_by_tag[t] != null && cmd_by_tag[t].func == f) n++;
    foreach (cmd_by_cid[i]) if (cmd_by_cid[i].func == f && cmd_by_cid[i].state == C_LANDED) n++;
    return n;
  endfunction

  function automatic bit any_reserved_of(int f);
    return reserved[f] != 0;
  endfunction

  // Timeouts: I/O held by the back end and admin held by firmware, AER never
  task automatic phase_timeout();
    int   t0;
    cmd_c watched[$];
    timeout = 32'd3000;
    be_hold_all = 1'b1;
    fw_hold_all = 1'b1;
    invalid_pct = 0;
    grant(8, 4, 1'b0);
    aer_pct = 0;
    grant(8, 1, 1'b1);
    aer_pct = 100;
    grant(8, 1, 1'b1);
    aer_pct = 0;
    wait_cycles(100);
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (cmd_by_tag[t] != null && cmd_by_tag[t].func == 8 &&
          (cmd_by_tag[t].state == C_BE || cmd_by_tag[t].state == C_FW)) begin
        watched.push_back(cmd_by_tag[t]);
      end
    end
    t0 = cycle;
    while (cycle - t0 < 3000 + 2 * NUM_TAGS + 200) @(posedge clk);
    foreach (watched[i]) begin
      cmd_c c;
      c = watched[i];
      if (c.opcode == OPC_AER && c.admin) begin
        if (c.timeout_seen) fail("AER timed out");
      end else if (!c.timeout_seen) begin
        fail($sformatf("tag %0d held past the timeout without a timeout event", c.tag));
      end else if (!c.admin && c.abort_count == 0) begin
        fail($sformatf("tag %0d timed out in the back end without a single-tag abort", c.tag));
      end else if (c.admin && c.abort_count != 0) begin
        fail($sformatf("admin tag %0d timed out with an abort to the back end", c.tag));
      end
    end
    $display("tb_cmd_tracker: %0d commands held through the timeout", watched.size());
    // A drain-only view: only the AER is left once the rest complete
    fw_hold_all = 1'b0;
    be_hold_all = 1'b0;
    timeout = '0;
    while (live_of(8) > 1) @(posedge clk);
    wait_cycles(3 * STABLE);
    release_aers();
    wait_quiet("timeout");
  endtask

  // Timeouts of commands held by firmware: an event, no abort, never for an AER
  task automatic phase_timeout_admin();
    int t0;
    timeout = 32'd2000;
    fw_hold_all = 1'b1;
    aer_pct = 0;
    grant(8, 1, 1'b1);
    grant(9, 1, 1'b1);
    aer_pct = 100;
    grant(8, 1, 1'b1);
    aer_pct = 0;
    t0 = cycle;
    while (cycle - t0 < 2000 + 2 * NUM_TAGS + 200) @(posedge clk);
    for (int t = 0; t < NUM_TAGS; t++) begin
      cmd_c c;
      c = cmd_by_tag[t];
      if (c != null && c.state == C_FW) begin
        if (c.opcode == OPC_AER) begin
          if (c.timeout_seen) fail("AER timed out");
        end else if (!c.timeout_seen) begin
          fail($sformatf(
               "tag %0d held %0d cycles without a timeout event", t, cycle - c.dispatch_cycle));
        end
      end
    end
    timeout = '0;
    fw_hold_all = 1'b0;
    while (live_of(8) > 1) @(posedge clk);
    wait_cycles(4 * STABLE);
    release_aers();
    wait_quiet("firmware timeout");
  endtask

  task automatic release_aers();
    foreach (fw_held_aer[i]) begin
      cmd_c c;
      c = cmd_by_tag[fw_held_aer[i]];
      if (c != null) c.release_hold = 1'b1;
    end
    fw_held_aer.delete();
  endtask

  // A firmware abort of one tag held by the back end
  task automatic phase_fw_abort();
    be_hold_all = 1'b1;
    grant(9, 3, 1'b0);
    wait_cycles(100);
    for (int t = 0; t < NUM_TAGS; t++) begin
      cmd_c c;
      c = cmd_by_tag[t];
      if (c != null && c.func == 9 && c.state == C_BE) begin
        fw_abort_t a;
        a.by_func = 1'b0;
        a.func = 6'd9;
        a.tag = tag_t'(t);
        fw_abort_sent[t] = 1'b1;
        fw_abort_q.push_back(a);
        break;
      end
    end
    wait_cycles(100);
    be_hold_all = 1'b0;
    wait_quiet("firmware abort");
    for (int t = 0; t < NUM_TAGS; t++) fw_abort_sent[t] = 1'b0;
  endtask

  // SQ drain while commands of the SQ are outstanding
  task automatic phase_drain();
    int seen;
    int invalid_before;
    // Every SQE lands and is dispatched, so the SQ surely holds commands
    invalid_before = invalid_pct;
    invalid_pct = 0;
    grant_all = 1'b1;
    be_hold_all = 1'b1;
    grant_which = 0;
    grant(10, 6, 1'b0);
    grant_which = -1;
    grant_all = 1'b0;
    invalid_pct = invalid_before;
    wait_cycles(80);
    seen = drain_done_seen;
    drain_q.push_back(io_slot(10, 0));
    wait_cycles(100);
    if (drain_done_seen != seen) fail("sq_drain answered while the SQ holds commands");
    be_hold_all = 1'b0;
    wait_quiet("sq_drain");
    if (drain_done_seen != seen + 1) fail("sq_drain never answered");
    drain_q.push_back(io_slot(11, 1));
    wait_cycles(50);
    if (drain_done_seen != seen + 2) fail("sq_drain of an idle SQ never answered");
  endtask

  // Lower tag limit for one function
  task automatic phase_limit();
    tag_cfg_t c;
    c.func  = 6'd12;
    c.limit = 11'd14;
    tag_cfg_q.push_back(c);
    wait_cycles(20);
    phase_random(400, "tag limit");
    c.limit = 11'(NUM_TAGS);
    tag_cfg_q.push_back(c);
    wait_cycles(20);
  endtask

  // Stray back-end completion
  task automatic phase_stray();
    int t;
    t = -1;
    for (int i = NUM_TAGS - 1; i >= 0; i--) begin
      if (cmd_by_tag[i] == null) begin
        t = i;
        break;
      end
    end
    evt_stray_exp[t]++;
    begin
      be_cpl_t r;
      r.tag = tag_t'(t);
      r.status = STATUS_OK;
      r.dw0 = '0;
      // A stray completion may trip the unit's own check, which is expected here
      $assertoff(0, u_dut);
      be_cpl_q.push_back(r);
      while (be_cpl_q.size() > 0 || be_cpl_valid) @(posedge clk);
      wait_cycles(10);
      $asserton(0, u_dut);
    end
    wait_cycles(100);
    if (evt_stray_exp[t] != 0) fail($sformatf("no EVT_STRAY_CPL for tag %0d", t));
  endtask

  // Chunk start and transfer request on a free tag, each retired by its done
  task automatic phase_stray_chunk();
    int t;
    int ticket;
    int base;
    chunk_done_t d;
    t = -1;
    for (int i = NUM_TAGS - 1; i >= 0; i--) begin
      if (cmd_by_tag[i] == null) begin
        t = i;
        break;
      end
    end

    // Firmware chunk start on a tag no command holds, as after a reclaim
    start_stray_exp[t]++;
    start_q.push_back(tag_t'(t));
    start_put++;
    ticket = start_put;
    while (start_taken < ticket) @(posedge clk);
    wait_cycles(20);
    d.tag = tag_t'(t);
    d.status = CHUNK_OK;
    done_q.push_back(d);
    done_put++;
    ticket = done_put;
    while (done_taken < ticket) @(posedge clk);
    wait_cycles(20);

    // Back-end transfer request on the same tag, forwarded failed and stray,
    // and its chunk returned with the stray status
    base = stray_dones;
    wait_xfer(put_stray(t));
    while (stray_dones == base) @(posedge clk);
    wait_cycles(100);
    if (start_stray_exp[t] != 0) fail($sformatf("stray chunk start of tag %0d not taken", t));
  endtask

  // ==========================================================================
  // Stray transfer requests
  // ==========================================================================

  bit stray_on;

  // A tag that no command has used, for phases without allocation
  function automatic int unused_tag(int skip);
    for (int t = NUM_TAGS - 1; t >= 0; t--) begin
      if (cmd_by_tag[t] == null && !tag_was_used[t]) begin
        if (skip == 0) return t;
        skip--;
      end
    end
    return -1;
  endfunction

  // A back-end command whose completion the back end has sent and whose tag
  // is not yet freed, so the tag cannot be given out again before the
  // request is taken
  function automatic int completed_tag();
    int start;
    start = $urandom_range(NUM_TAGS - 1);
    for (int i = 0; i < NUM_TAGS; i++) begin
      cmd_c c;
      c = cmd_by_tag[(start + i) % NUM_TAGS];
      if (c != null && !c.admin && c.be_cpl_taken && (c.state == C_BE || c.state == C_CPL))
        return (start + i) % NUM_TAGS;
    end
    return -1;
  endfunction

  // Stray requests among the requests of other commands, for tags whose
  // completion the back end has sent, some with chunks still in flight
  task automatic stray_injector();
    bit sent;
    sent = 1'b1;
    while (stray_on) begin
      int t;

      // After a cycle with no chance the next try comes sooner
      if (sent) wait_cycles($urandom_range(40, 8));
      else wait_cycles($urandom_range(4, 1));
      t = completed_tag();
      sent = stray_on && t >= 0 && xfer_q.size() == 0;
      if (sent) void'(put_stray(t));
    end
  endtask

  task automatic phase_stray_traffic(int cmds);
    int sent;
    sent = stray_xfers;
    stray_on = 1'b1;
    fork
      stray_injector();
    join_none
    run_for(cmds);
    stray_on = 1'b0;
    wait_quiet("stray requests in traffic");
    $display("tb_cmd_tracker: %0d stray requests in traffic, %0d of them while chunks of the tag were in flight",
             stray_xfers - sent, stray_chunks_live);
    if (stray_xfers - sent < cmds / 40) fail("too few stray requests sent in traffic");
    if (stray_chunks_live == 0) fail("no stray request met chunks of its tag in flight");
  endtask

  // A request for a tag whose command waits for its dispatch handshake,
  // offered from a few cycles before the handshake to a few after. Each
  // one taken no later than the handshake is refused, and the command then
  // runs undisturbed. Admin commands of other functions keep the pipeline
  // busy meanwhile, because I/O commands would fill the stalled dispatch
  // queue ahead of the command.
  task automatic phase_stray_window(int rounds);
    int f;
    int refused;
    int pct_before;
    f = 1;
    refused = stray_xfers;
    window_held = 0;
    invalid_pct = 0;
    manual_func = f;
    for (int g = 2; g < NUM_FUNC; g++) begin
      func_admin_only[g] = 1'b1;
      func_run[g] = 1'b1;
    end
    for (int r = 0; r < rounds; r++) begin
      cmd_c c;
      int lead;
      int held_before;
      int ticket;
      c = null;
      lead = $urandom_range(5) - 2;
      be_cmd_block = 1'b1;
      grant_all = 1'b1;
      grant(f, 1, 1'b0);
      grant_all = 1'b0;
      while (c == null) begin
        @(posedge clk);
        foreach (cmd_by_cid[i])
          if (int'(cmd_by_cid[i].func) == f && cmd_by_cid[i].state == C_QUEUED && !cmd_by_cid[i].admin)
            c = cmd_by_cid[i];
      end
      wait_cycles(4);
      held_before = window_held;
      pct_before = pct_ready;
      pct_ready = 100;
      if (lead >= 0) begin
        ticket = put_stray(c.tag, XFER_EITHER);
        wait_cycles(lead);
        be_cmd_block = 1'b0;
      end else begin
        be_cmd_block = 1'b0;
        wait_cycles(-lead);
        ticket = put_stray(c.tag, XFER_EITHER);
      end
      wait_xfer(ticket);
      pct_ready = pct_before;
      while (be_manual_q.size() == 0) @(posedge clk);
      void'(be_manual_q.pop_front());
      // A request taken after the handshake is a chunk of the command
      if (window_held != held_before) send_done(c, CHUNK_OK);
      for (int i = 0; i < 2; i++) send_xfer(c, i, 2);
      for (int i = 0; i < 2; i++) send_done(c, CHUNK_OK);
      send_be_cpl(c);
      while (cmd_by_tag[c.tag] == c && c.state < C_CPL) @(posedge clk);
    end
    for (int g = 2; g < NUM_FUNC; g++) begin
      func_admin_only[g] = admin_mode;
      func_run[g] = 1'b0;
    end
    manual_func = -1;
    invalid_pct = 3;
    wait_quiet("stray requests near the dispatch handshake");
    $display("tb_cmd_tracker: %0d requests near the dispatch handshake, %0d refused (%0d decided after the dispatch event), %0d taken as chunks",
             rounds, stray_xfers - refused, refused_by_mark, window_held);
    if (stray_xfers - refused == 0 || window_held == 0 || refused_by_mark == 0)
      fail("the requests near the handshake did not reach every case");
  endtask

  // Stray requests against held places. A stray request counts against
  // every function until the PRP engine frees its place, so each bit is
  // known exactly at every step.
  task automatic phase_stray_room();
    cmd_c a;
    cmd_c b;
    int base;
    int fa_n;
    int fb_n;
    bit [NUM_FUNC-1:0] all;
    bit [NUM_FUNC-1:0] fa;
    bit [NUM_FUNC-1:0] fb;
    fa_n = 1;
    fb_n = 2;
    fa = NUM_FUNC'(1) << fa_n;
    fb = NUM_FUNC'(1) << fb_n;
    all = '1;
    pct_valid = 100;
    pct_ready = 100;
    invalid_pct = 0;
    be_manual = 1'b1;
    room_hold = 1'b1;
    room_accept_check = 1'b1;
    room_hist.delete();
    room_presented_hist.delete();
    grant_all = 1'b1;
    grant(fa_n, 1, 1'b0);
    grant(fb_n, 1, 1'b0);
    grant_all = 1'b0;
    while (be_manual_q.size() < 2) @(posedge clk);
    foreach (be_manual_q[j]) begin
      if (int'(be_manual_q[j].func) == fa_n) a = be_manual_q[j];
      else b = be_manual_q[j];
    end
    be_manual_q.delete();
    wait_cycles(10);

    // Five places of A, then three stray requests
    base = xfer_taken;
    for (int i = 0; i < 5; i++) void'(put_xfer(a, i, 16));
    room_settle(base + 5);
    room_expect("five places of A", xfer_taken - base, 5, all);
    base = xfer_taken;
    for (int i = 0; i < 3; i++) void'(put_stray(unused_tag(i)));
    room_settle(base + 3);
    room_expect("five places of A and three stray requests", xfer_taken - base, 3, all & ~fa);
    room_check_fall("third stray request", fa);
    room_unit_expect("three stray requests held", 3, 5);

    // Each stray free gives every function its place back
    room_release_stray = 1;
    while (room_release_stray > 0) @(posedge clk);
    wait_cycles(2);
    room_expect("one stray place freed", 0, 0, all);
    room_check_rise("one stray place freed", fa);
    room_unit_expect("one stray request freed", 2, 5);

    // B fills its places while two stray requests are held, and a stray
    // request then takes the place B's last request would need
    base = xfer_taken;
    for (int i = 0; i < TB_ROOM_FUNC - 2; i++) void'(put_xfer(b, i, 16));
    room_settle(base + TB_ROOM_FUNC - 2);
    room_expect("B at six places with two stray requests", xfer_taken - base, TB_ROOM_FUNC - 2,
                all & ~fb);
    room_check_fall("B at six places with two stray requests", fb);
    room_release_stray = 2;
    while (room_release_stray > 0) @(posedge clk);
    wait_cycles(2);
    room_expect("every stray place freed", 0, 0, all);
    room_unit_expect("every stray request freed", 0, 5 + TB_ROOM_FUNC - 2);

    // Every place freed, the chunks and completions of both commands
    room_hold = 1'b0;
    for (int i = 5; i < 16; i++) void'(put_xfer(a, i, 16));
    for (int i = TB_ROOM_FUNC - 2; i < 16; i++) void'(put_xfer(b, i, 16));
    while (xfer_forwarded < xfer_put) @(posedge clk);
    for (int i = 0; i < 16; i++) send_done(a, CHUNK_OK);
    for (int i = 0; i < 16; i++) send_done(b, CHUNK_OK);
    send_be_cpl(a);
    send_be_cpl(b);
    be_manual = 1'b0;
    room_accept_check = 1'b0;
    room_hist.delete();
    room_presented_hist.delete();
    invalid_pct = 3;
    pct_valid = 70;
    pct_ready = 70;
    wait_quiet("stray requests on held places");
    room_unit_expect("after stray requests on held places", 0, 0);
  endtask

  // Pending and total places inside the unit
  task automatic room_unit_expect(string what, int pending, int total);
    if (int'(u_dut.u_room.pending_q) != pending || int'(u_dut.u_room.total_q) != total)
      fail($sformatf("%s: %0d requests without a function and %0d places held in the unit, expected %0d and %0d",
                     what, u_dut.u_room.pending_q, u_dut.u_room.total_q, pending, total));
  endtask

  // Stray requests while firmware pops no event. The port takes each at once,
  // the event FIFO fills and the later events are dropped.
  task automatic phase_stray_evt_full();
    int drops;
    int evts;
    int sent;
    int base;
    pct_valid = 100;
    room_accept_check = 1'b1;
    evt_block = 1'b1;
    wait_cycles(5);
    drops = stray_evt_drops;
    evts = stray_evts;
    sent = stray_xfers;
    base = stray_dones;
    for (int i = 0; i < 12; i++) void'(put_stray(unused_tag(i)));
    while (stray_dones - base < 12) @(posedge clk);
    wait_cycles(20);
    $display("tb_cmd_tracker: %0d stray requests with the event FIFO blocked, %0d events dropped",
             stray_xfers - sent, stray_evt_drops - drops);
    if (stray_xfers - sent != 12) fail("stray requests not all taken with the event FIFO blocked");
    if (stray_evts != evts) fail("an event was popped while firmware was blocked");
    if (stray_evt_drops - drops != 12 - EVT_FIFO_DEPTH)
      fail($sformatf("%0d stray events dropped, expected %0d", stray_evt_drops - drops,
                     12 - EVT_FIFO_DEPTH));
    evt_block = 1'b0;
    room_accept_check = 1'b0;
    pct_valid = 70;
    wait_quiet("stray requests with the event FIFO full");
    if (stray_evts - evts != EVT_FIFO_DEPTH)
      fail($sformatf("%0d stray events after the FIFO drained, expected %0d", stray_evts - evts,
                     EVT_FIFO_DEPTH));
  endtask

  // Completion and chunk request meeting at the tracker
  // The back end offers a completion only once every transfer request of
  // its tag has been taken, or together with the one still held on offer.
  // The head counts as held on offer only while it is offered and refused,
  // because a head taken in this cycle leaves the next one, not yet offered.
  function automatic bit xfer_waits(tag_t tag);
    foreach (xfer_q[i]) begin
      if (xfer_q[i].tag == tag && !(i == 0 && be_xfer_valid && !be_xfer_ready)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic phase_race();
    pct_valid = 100;
    for (int offset = 0; offset <= 3; offset++) begin
      int errors_before;
      errors_before = errors;
      race_mode = 1'b1;
      race_offset = offset;
      for (int n = 0; n < 6; n++) begin
        if (admin_mode) grant(13, 1, 1'b1);
        else grant(13, 2, 1'b0);
      end
      wait_quiet($sformatf("completion %0d cycles after the last chunk request", offset));
      $display("tb_cmd_tracker: completion %0d cycles after the last chunk request: %0d errors",
               offset, errors - errors_before);
    end
    race_mode = 1'b0;
  endtask

  // ==========================================================================
  // Event pipeline observation
  // ==========================================================================
  // Events on one tag selected in consecutive cycles, by the kinds of the
  // earlier and the later event

  localparam int NUM_EV = 17;

  int pair_count[NUM_EV][NUM_EV];
  int sweep_meets;
  int scan_meets;
  int alloc_with_disp;

  always @(posedge clk) begin
    if (rst_n && u_dut.dec_valid && u_dut.wr_valid && (u_dut.dec_ev.tag == u_dut.wr_tag)) begin
      pair_count[int'(u_dut.u_decide.wr_q.ev)][int'(u_dut.dec_ev.ev)]++;
    end
    // A sweep read of a tag that an event in the pipeline or a waiting
    // dispatch names
    if (rst_n && u_dut.u_sweep.probe_valid_q && (u_dut.u_sweep.probe_hit_q || u_dut.u_sweep.probe_hit))
      sweep_meets++;
    // A scan read of a tag that is being written, or that is in the decide stage
    if (rst_n && u_dut.scan_re && ((u_dut.wr_we && u_dut.wr_tag == u_dut.scan_tag)
                                   || (u_dut.dec_valid && u_dut.dec_ev.tag == u_dut.scan_tag)))
      scan_meets++;
    if (rst_n && u_dut.land_fire && (u_dut.be_ev_valid || u_dut.mb_ev_valid)) alloc_with_disp++;
  end

  function automatic string event_name(int e);
    string names[NUM_EV] = '{
        "be_cpl", "fw_cpl", "chunk_start", "chunk_done", "tag_free", "be_abort_ack", "fw_abort",
        "immediate", "be_drop", "mb_drop", "sweep", "timeout", "be_xfer", "evt_ack", "alloc",
        "be_dispatch", "mb_dispatch"
    };
    return names[e];
  endfunction

  // Pairs that the pipeline test must meet, earlier event first
  task automatic check_pipe();
    int need[$][2];
    need.push_back('{14, 7});  // allocation, immediate completion
    need.push_back('{3, 0});  // chunk_done, be_cpl
    need.push_back('{0, 3});  // be_cpl, chunk_done
    need.push_back('{12, 0});  // be_xfer, be_cpl
    need.push_back('{15, 0});  // back-end dispatch, be_cpl
    need.push_back('{15, 12});  // back-end dispatch, be_xfer
    need.push_back('{16, 2});  // mailbox dispatch, chunk_start
    need.push_back('{2, 1});  // chunk_start, fw_cpl
    need.push_back('{1, 3});  // fw_cpl, chunk_done
    foreach (need[i]) begin
      if (pair_count[need[i][0]][need[i][1]] == 0)
        fail($sformatf("no %s followed in the next cycle by %s of the same tag",
                       event_name(need[i][0]), event_name(need[i][1])));
    end
    if (move_chks == 0) fail("no generation check in the cycle of a completion write");
    if (sweep_meets == 0) fail("no sweep read met an event of its tag");
    if (scan_meets == 0) fail("no timeout scan read met an event of its tag");
    if (alloc_with_disp == 0) fail("no allocation met a dispatch event");
    $display("tb_cmd_tracker: %0d checks on a completion write, %0d sweep and %0d scan reads meeting an event, %0d allocations beside a dispatch event",
             move_chks, sweep_meets, scan_meets, alloc_with_disp);
  endtask

  function automatic void report_pairs();
    for (int a = 0; a < NUM_EV; a++) begin
      for (int b = 0; b < NUM_EV; b++) begin
        if (pair_count[a][b] != 0) begin
          $display("tb_cmd_tracker: %0d pairs %s then %s", pair_count[a][b],
                   event_name(a), event_name(b));
        end
      end
    end
  endfunction

  // Event pipeline: answers in the cycle after the dispatch, generation
  // checks on completion writes, a timeout scan and a sweep beside traffic
  task automatic phase_pipe(int cmds);
    pct_valid = 100;
    pct_ready = 90;
    pct_cpl_ready = 90;
    echo_mode = 1'b1;
    move_chk_on = 1'b1;
    // Long enough that nothing times out, so the scan only reads
    timeout = 32'd1000000;
    phase_random(cmds / 2, "answers in the next cycle");
    // Fewer landings leave the cycle after a waiting dispatch event free
    // A light load on three functions, so an answer meets no queue, and
    // dispatches lined up with landings, so dispatch events wait
    pct_sqe = 30;
    disp_with_sqe = 1'b1;
    run_funcs(cmds / 4, 3);
    wait_quiet("answers in the next cycle, light load");
    // One function, mostly completions without chunks, so a completion
    // meets an empty buffer
    echo_cpl_pct = 80;
    run_funcs(cmds / 4, 1);
    wait_quiet("answers in the next cycle, one function");
    echo_cpl_pct = 40;
    // With the timeout scan running and only Asynchronous Event Requests
    // left, the unit goes idle
    begin
      bit went_idle;
      went_idle = 1'b0;
      for (int n = 0; n < 50 && !went_idle; n++) begin
        went_idle = idle;
        @(posedge clk);
      end
      if (!went_idle) fail("idle_o low with the timeout scan running and no command timed");
    end
    disp_with_sqe = 1'b0;
    pct_sqe = -1;
    echo_mode = 1'b0;
    // Two resets, because a sweep of the large build meets an event of the
    // tag it reads only a few times a pass
    phase_fence(5);
    phase_fence(9);
    timeout = '0;
    move_chk_on = 1'b0;
    pct_valid = 70;
    pct_ready = 70;
    pct_cpl_ready = 70;
    phase_race();
    admin_mode = 1'b1;
    phase_race();
    admin_mode = 1'b0;
  endtask

  // ==========================================================================
  // Events meeting the reclaim sweep
  // ==========================================================================
  // A function is reset while one of its admin commands waits in the mailbox
  // output register and another function's reset keeps the sweep running.
  // The mailbox takes the command at a steered moment, from just after the
  // sweep has read its tag to a few cycles before, so that the dispatch event
  // meets the sweep's read of the tag and the function's request joining the
  // sweep. The back end and the other functions go on meanwhile.

  int mb_join_meets;
  int mb_select_meets;
  int sweep_meet_kind[NUM_EV];
  bit probe_read_prev;
  tag_t probe_tag_prev;

  // Fences a function and gives the model the reset's expectations. A
  // firmware completion already on its way would race the reclaim, so the
  // fence waits for those to be taken.
  task automatic fence_func(int f);
    bit racing;
    do begin
      racing = 1'b0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (cmd_by_tag[t] != null && cmd_by_tag[t].func == f && cmd_by_tag[t].state == C_FW
            && cmd_by_tag[t].cpl_arrived)
          racing = 1'b1;
      end
      if (racing) @(posedge clk);
    end while (racing);
    for (int t = 0; t < NUM_TAGS; t++) begin
      cmd_c c;
      c = cmd_by_tag[t];
      if (c != null && c.func == f && c.state == C_FW && !c.reclaimed) begin
        evt_func_reset_exp[t]++;
        c.reclaimed = 1'b1;
      end
    end
    foreach (cmd_by_cid[i]) begin
      if (cmd_by_cid[i].func == f && !cmd_by_cid[i].fenced) begin
        cmd_by_cid[i].fenced = 1'b1;
        cmd_by_cid[i].fence_cycle = cycle;
      end
    end
    fence[f] = 1'b1;
    abort_owed[f] = 1'b1;
    state_change = cycle;
    drop_unsent_sqes(f);
  endtask

  // Waits for a fenced function to empty and for its reset to end. Firmware
  // holds its commands, so only the reclaim can empty it.
  task automatic unfence_func(int f);
    int waited;
    waited = 0;
    while ((live_of(f) > 0 || any_reserved_of(f)) && waited < 8 * NUM_TAGS + 4000) begin
      @(posedge clk);
      waited++;
    end
    if (live_of(f) > 0) begin
      fail($sformatf("function %0d still holds commands %0d cycles after its fence (%s)", f,
                     waited, describe_func(f)));
      $finish;
    end
    waited = 0;
    while (trk_busy[f] && waited < 400 + 2 * NUM_TAGS) begin
      @(posedge clk);
      waited++;
    end
    if (trk_busy[f]) fail($sformatf("trk_busy[%0d] high after the function emptied", f));
    fence[f] = 1'b0;
    whole_aborts_seen[f] = 0;
  endtask

  task automatic phase_sweep_meet(int rounds);
    int victim;
    int other;
    int lead;
    int tag;
    int waited;
    invalid_pct = 0;
    fw_early_cpl = 1'b0;
    ack_delay = 4;
    for (int round = 0; round < rounds; round++) begin
      victim = 1 + 2 * (round % 3);
      other = victim + 1;
      lead = round % 6 - 2;

      // Firmware and the back end hold commands of the victim, and one more
      // admin command waits in the mailbox output register
      be_hold_all = 1'b1;
      fw_hold_all = 1'b1;
      aer_pct = 30;
      if (!admin_mode) for (int n = 0; n < 3; n++) grant(victim, $urandom_range(8, 1), 1'b0);
      for (int n = 0; n < 3; n++) grant(victim, 1, 1'b1);
      aer_pct = 0;
      wait_cycles(80);
      mbox_block = 1'b1;
      grant(victim, 1, 1'b1);
      waited = 0;
      while (!(mbox_valid && int'(mbox.func) == victim) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (!mbox_valid) begin
        fail($sformatf("round %0d: no admin command of function %0d in the mailbox", round, victim));
        mbox_block = 1'b0;
        continue;
      end
      tag = int'(mbox.tag);

      // The other function's reset starts the sweep, and the victim's
      // request waits for the mailbox. Both whole-function aborts are
      // acknowledged before the handshake, so no later request restarts the
      // sweep after it.
      fence_func(other);
      wait_cycles(4);
      fence_func(victim);
      be_hold_all = 1'b0;
      waited = 0;
      while ((whole_aborts_seen[victim] == 0 || whole_aborts_seen[other] == 0
              || func_aborts_pending[victim] != 0 || func_aborts_pending[other] != 0)
             && waited < NUM_TAGS) begin
        @(posedge clk);
        waited++;
      end

      // The sweep reads one tag a cycle while nothing else moves, so the
      // handshake is placed from just after the sweep passed the command's
      // tag to a few cycles ahead of it. A read in the cycle a tag is held is
      // dropped, so it does not count.
      waited = 0;
      while (waited < 4 * NUM_TAGS && !(u_dut.u_sweep.sweep_left_q >= 8 && u_dut.u_sweep.probe_re_o
             && !u_dut.u_sweep.sweep_need
             && int'(u_dut.u_sweep.probe_tag_o) == (tag + NUM_TAGS - 2 - lead) % NUM_TAGS)) begin
        @(posedge clk);
        waited++;
      end
      mbox_open_once = 1'b1;
      wait_cycles(2);
      mbox_block = 1'b0;
      for (int g = 0; g < NUM_FUNC; g++) func_run[g] = (g != victim && g != other);

      unfence_func(other);
      unfence_func(victim);
      for (int g = 0; g < NUM_FUNC; g++) func_run[g] = 1'b0;
      fw_hold_all = 1'b0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (evt_func_reset_exp[t] != 0) begin
          fail($sformatf("round %0d: no EVT_FUNC_RESET for firmware-held tag %0d", round, t));
          evt_func_reset_exp[t] = 0;
        end
      end
      wait_quiet($sformatf("sweep meeting round %0d, lead %0d", round, lead));
    end
    invalid_pct = 3;
    fw_early_cpl = 1'b1;
    ack_delay = 60;
    $display("tb_cmd_tracker: %0d mailbox dispatch events decided as their function joined the sweep at their tag, %0d selected as the sweep read their tag",
             mb_join_meets, mb_select_meets);
    for (int e = 0; e < NUM_EV; e++) begin
      if (sweep_meet_kind[e] != 0)
        $display("tb_cmd_tracker: %0d %s events on a tag the sweep was reading", sweep_meet_kind[e],
                 event_name(e));
    end
    if (mb_join_meets == 0) fail("no mailbox dispatch event met the sweep as its function joined");
  endtask

  // Back-end room state, driven by the blocks at the end of the module
  localparam int unsigned TB_ROOM_FUNC = 8;
  localparam int unsigned TB_ROOM_TOTAL = 20;
  localparam int unsigned TB_ROOM_RISE_CYCLES = 6;
  localparam int unsigned ROOM_ACCEPT_CYCLES = 6;

  typedef struct {
    int    due;
    func_t func;
    bit    stray;
  } room_free_t;

  room_free_t room_free_q[$];
  bit room_hold;
  int room_release;
  int room_release_func;
  int room_release_stray;
  int room_seq;

  int room_places[NUM_FUNC];
  int room_stray_open;  // stray requests from their transfer to their free
  int room_unknown;  // requests that may be stray, from their transfer to their forward
  int room_unforwarded[$];
  bit room_live;
  bit room_exp_known;
  bit [NUM_FUNC-1:0] room_exp_low;
  bit [NUM_FUNC-1:0] room_exp_high;
  bit [NUM_FUNC-1:0] room_was_low;
  int room_bit_checks;
  int room_func_lows;
  int room_total_lows;
  int room_rises;
  int room_offer_at;
  bit room_accept_check;
  int room_live_since[NUM_FUNC];
  int room_live_waits;
  int room_live_longest;
  int room_last_take;
  int room_last_free;
  bit [NUM_FUNC-1:0] room_hist[int];
  bit room_presented_hist[int];

  function automatic bit room_presented(int n);
    return room_presented_hist.exists(n) && room_presented_hist[n];
  endfunction

  function automatic int room_places_all();
    int n;
    n = room_stray_open + room_unknown;
    for (int f = 0; f < NUM_FUNC; f++) n += room_places[f];
    return n;
  endfunction

  // ==========================================================================
  // PSDT and SGL statuses
  // ==========================================================================

  // SGL contexts and the PSDT cases that complete at once, then the same with
  // admin commands only. Every SGL fault status must reach a CQE.
  task automatic phase_psdt(int cmds);
    logic [7:0] sgl_codes[5] = '{8'h11, 8'h0D, 8'h0E, 8'h0F, 8'h1E};
    sgl_pct = 40;
    invalid_pct = 20;
    phase_random(cmds, "PSDT and SGL statuses");
    for (int f = 0; f < NUM_FUNC; f++) func_admin_only[f] = 1'b1;
    phase_random(cmds / 8, "PSDT of admin commands");
    for (int f = 0; f < NUM_FUNC; f++) func_admin_only[f] = admin_mode;
    sgl_pct = 0;
    invalid_pct = 3;
    $display("tb_cmd_tracker: %0d SGL contexts, PSDT 11b in %0d I/O and %0d admin commands, PSDT 01b or 10b in %0d admin commands",
             sgl_ctx_count, psdt_invalid[0], psdt_invalid[1], psdt_admin_sgl);
    if (sgl_ctx_count == 0) fail("no context with the SGL bit");
    if (psdt_invalid[0] == 0 || psdt_invalid[1] == 0 || psdt_admin_sgl == 0)
      fail("a PSDT case that completes at once was not sent");
    foreach (sgl_codes[i]) begin
      $display("tb_cmd_tracker: status %h expected for %0d commands", sgl_codes[i],
               chunk_sc_seen[sgl_codes[i]]);
      if (chunk_sc_seen[sgl_codes[i]] == 0)
        fail($sformatf("no command completed with status %h", sgl_codes[i]));
    end
  endtask

  // ==========================================================================
  // Room at the back-end port
  // ==========================================================================

  // Requests of one command until the taken count stops moving
  task automatic room_settle(int target);
    int start;
    start = cycle;
    while (xfer_taken < target && cycle - start < 200) @(posedge clk);
    wait_cycles(30);
  endtask

  task automatic room_expect(string what, int taken, int want, bit [NUM_FUNC-1:0] bits);
    if (taken != want) fail($sformatf("%s: %0d requests taken, %0d expected", what, taken, want));
    if (be_xfer_room != bits)
      fail($sformatf("%s: be_xfer_room %b, expected %b", what, be_xfer_room, bits));
  endtask

  // Frees of one function's places, one a cycle
  task automatic room_free_places(int f, int n);
    room_release_func = f;
    room_release = n;
    while (room_release > 0) @(posedge clk);
    wait_cycles(2);
  endtask

  // The transfer that took the last place: the bits that fall are high in
  // its cycle and low in the next one
  task automatic room_check_fall(string what, bit [NUM_FUNC-1:0] fall);
    int t;
    t = room_last_take;
    if (!room_hist.exists(t) || !room_hist.exists(t + 1))
      fail($sformatf("%s: no room bits kept for cycles %0d and %0d", what, t, t + 1));
    else if ((room_hist[t] & fall) != fall || (room_hist[t + 1] & fall) != '0)
      fail($sformatf("%s: be_xfer_room %b in the cycle of the transfer and %b after, expected %b to fall",
                     what, room_hist[t], room_hist[t + 1], fall));
  endtask

  // The last free: the bits that rise are low in its cycle and high in the
  // next one
  task automatic room_check_rise(string what, bit [NUM_FUNC-1:0] rise);
    int s;
    s = room_last_free;
    if (!room_hist.exists(s) || !room_hist.exists(s + 1))
      fail($sformatf("%s: no room bits kept for cycles %0d and %0d", what, s, s + 1));
    else if ((room_hist[s] & rise) != '0 || (room_hist[s + 1] & rise) != rise)
      fail($sformatf("%s: be_xfer_room %b in the cycle of the free and %b after, expected %b to rise",
                     what, room_hist[s], room_hist[s + 1], rise));
  endtask

  // Function A takes six places and function B sends four requests back to
  // back. Then A fills its own places, B too, and C takes the last of all
  // places. A request waits while its bit is low and is taken once a free
  // raises it.
  task automatic phase_room();
    cmd_c c[3];
    int fn[3];
    int base;
    int burst_end;
    int quiet;
    int rise;
    bit [NUM_FUNC-1:0] all;
    bit [NUM_FUNC-1:0] fa;
    bit [NUM_FUNC-1:0] fb;
    bit [NUM_FUNC-1:0] fc;
    fn = '{1, 2, 3};
    fa = NUM_FUNC'(1) << fn[0];
    fb = NUM_FUNC'(1) << fn[1];
    fc = NUM_FUNC'(1) << fn[2];
    all = '1;
    pct_valid = 100;
    pct_ready = 100;
    invalid_pct = 0;
    be_manual = 1'b1;
    room_hold = 1'b1;
    room_accept_check = 1'b1;
    room_hist.delete();
    room_presented_hist.delete();
    // Every grant must land its SQE, because the phase waits for all three
    // commands. A grant of the random phases lands fewer than it reserved
    // one time in ten, and which one does so depends on the simulator's
    // random stream.
    grant_all = 1'b1;
    foreach (fn[i]) grant(fn[i], 1, 1'b0);
    grant_all = 1'b0;
    while (be_manual_q.size() < 3) @(posedge clk);
    foreach (be_manual_q[j]) begin
      foreach (fn[i]) if (int'(be_manual_q[j].func) == fn[i]) c[i] = be_manual_q[j];
    end
    be_manual_q.delete();
    wait_cycles(10);

    // Six places of A, then a burst of B. Every bit is high within the
    // liveness bound of the first cycle after the burst without a request.
    base = xfer_taken;
    for (int i = 0; i < 6; i++) void'(put_xfer(c[0], i, 16));
    room_settle(base + 6);
    room_expect("six places of A", xfer_taken - base, 6, all);
    base = xfer_taken;
    for (int i = 0; i < 4; i++) void'(put_xfer(c[1], i, 16));
    room_settle(base + 4);
    room_expect("six places of A and four of B", xfer_taken - base, 4, all);
    burst_end = room_last_take;
    quiet = burst_end + 1;
    while (room_hist.exists(quiet) && room_presented(quiet)) quiet++;
    rise = quiet;
    while (room_hist.exists(rise) && !room_hist[rise][fn[0]]) rise++;
    $display("tb_cmd_tracker: bit of A high %0d cycles after the first cycle without a request",
             rise - quiet);
    if (!room_hist.exists(rise) || rise - quiet > TB_ROOM_RISE_CYCLES)
      fail($sformatf("bit of A high %0d cycles after the burst of B, bound %0d", rise - quiet,
                     TB_ROOM_RISE_CYCLES));

    // A fills its own places. Requests are offered in order, so only one of
    // A waits ahead of the others.
    base = xfer_taken;
    for (int i = 6; i < TB_ROOM_FUNC + 1; i++) void'(put_xfer(c[0], i, 16));
    room_settle(base + TB_ROOM_FUNC - 6);
    room_expect("function A full", xfer_taken - base, TB_ROOM_FUNC - 6, all & ~fa);
    room_check_fall("function A full", fa);

    // One free of A lets its waiting request in, which takes the place back
    room_free_places(fn[0], 1);
    room_settle(base + TB_ROOM_FUNC - 5);
    room_expect("one place of A freed", xfer_taken - base, TB_ROOM_FUNC - 5, all & ~fa);
    room_check_rise("one place of A freed", fa);
    room_check_fall("place of A taken back", fa);

    // B fills its own places
    base = xfer_taken;
    for (int i = 4; i < TB_ROOM_FUNC; i++) void'(put_xfer(c[1], i, 16));
    room_settle(base + TB_ROOM_FUNC - 4);
    room_expect("functions A and B full", xfer_taken - base, TB_ROOM_FUNC - 4, all & ~fa & ~fb);
    room_check_fall("function B full", fb);

    // C takes the rest of all places, and its next request waits
    base = xfer_taken;
    for (int i = 0; i < TB_ROOM_TOTAL - 2 * TB_ROOM_FUNC + 1; i++) void'(put_xfer(c[2], i, 8));
    room_settle(base + TB_ROOM_TOTAL - 2 * TB_ROOM_FUNC);
    room_expect("all places held", xfer_taken - base, TB_ROOM_TOTAL - 2 * TB_ROOM_FUNC, '0);
    room_check_fall("all places held", all & ~fa & ~fb);

    // A free of B raises every bit but A's, and C's waiting request takes
    // the place back
    room_free_places(fn[1], 1);
    room_settle(base + TB_ROOM_TOTAL - 2 * TB_ROOM_FUNC + 1);
    room_expect("one place of B freed", xfer_taken - base, TB_ROOM_TOTAL - 2 * TB_ROOM_FUNC + 1, '0);
    room_check_rise("one place of B freed", all & ~fa);
    room_check_fall("place of B taken by C", all & ~fa);

    // Every place freed, the rest of the requests, their chunks and completions
    room_hold = 1'b0;
    for (int i = TB_ROOM_FUNC + 1; i < 16; i++) void'(put_xfer(c[0], i, 16));
    for (int i = TB_ROOM_FUNC; i < 16; i++) void'(put_xfer(c[1], i, 16));
    for (int i = TB_ROOM_TOTAL - 2 * TB_ROOM_FUNC + 1; i < 8; i++) void'(put_xfer(c[2], i, 8));
    while (xfer_forwarded < xfer_put) @(posedge clk);
    for (int i = 0; i < 16; i++) send_done(c[0], CHUNK_OK);
    for (int i = 0; i < 16; i++) send_done(c[1], CHUNK_OK);
    for (int i = 0; i < 8; i++) send_done(c[2], CHUNK_OK);
    foreach (c[i]) send_be_cpl(c[i]);
    be_manual = 1'b0;
    room_accept_check = 1'b0;
    room_hist.delete();
    room_presented_hist.delete();
    invalid_pct = 3;
    pct_valid = 70;
    pct_ready = 70;
    wait_quiet("room");
    if (!(&be_xfer_room)) fail($sformatf("be_xfer_room %b after every place was freed", be_xfer_room));
    if (room_func_lows == 0 || room_total_lows == 0 || room_rises == 0)
      fail("a fall or rise of the room bits was not checked");
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  initial begin
    string test;
    int count;

    cycle = 0;
    errors = 0;
    next_cid = 1;
    next_id = 0;
    live_cmds = 0;
    cpl_count = 0;
    drop_count = 0;
    sent_cmds = 0;
    state_change = 0;
    last_progress = 0;
    gen_rsp_due = -1;
    prp_clear_count = 0;
    trace = $test$plusargs("HN_TRACE");
    echo_mode = 1'b0;
    fw_early_cpl = 1'b1;
    disp_with_sqe = 1'b0;
    echo_cpl_pct = 40;
    pct_sqe = -1;
    move_chk_on = 1'b0;
    move_chk_left = 0;
    move_chks = 0;
    drain_slot_open = -1;
    ack_delay = 60;
    quar_out = 0;
    quar_ack_max = 40;
    if ($value$plusargs("HN_QUAR_ACK_MAX=%d", quar_ack_max)) begin
    end
    grant_which = -1;
    manual_func = -1;
    invalid_pct = 3;
    sgl_pct = 0;
    be_manual = 1'b0;
    aer_pct = 0;
    room_check_en = 1'b0;
    gen_checks_on = 1'b0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      cmd_by_tag[t] = null;
      tag_func[t] = '0;
      tag_abort_pending[t] = 0;
      tag_was_used[t] = 1'b0;
      tag_reclaimed[t] = 1'b0;
      evt_func_reset_exp[t] = 0;
      quar_open[t] = 1'b0;
      quar_freed[t] = 1'b0;
      quar_acked_early[t] = 1'b0;
      quar_reuse_watch[t] = 1'b0;
      evt_stray_exp[t] = 0;
      start_stray_exp[t] = 0;
      fw_abort_sent[t] = 1'b0;
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      reserved[f] = 0;
      held[f] = 0;
      limit[f] = NUM_TAGS;
      func_aborts_pending[f] = 0;
      whole_aborts_seen[f] = 0;
      func_run[f] = 1'b0;
      func_admin_only[f] = 1'b0;
    end
    if (!$value$plusargs("HN_MAX_IDLE=%d", watchdog_limit)) watchdog_limit = 20000;
    if (!$value$plusargs("HN_MAX_CYCLES=%d", max_cycles)) max_cycles = 3000000;
    if (!$value$plusargs("HN_CMDS=%d", count)) count = 6000;
    if (!$value$plusargs("HN_TEST=%s", test)) test = "all";
    if (!$value$plusargs("HN_VALID_PCT=%d", pct_valid)) pct_valid = 70;
    if (!$value$plusargs("HN_READY_PCT=%d", pct_ready)) pct_ready = 70;
    pct_cpl_ready = pct_ready;

    fence = '0;
    timeout = '0;
    sqe = '0;
    sqe_valid = 1'b0;
    disp_credit = disp_depth;
    arb_rsv = '0;
    arb_rsv_valid = 1'b0;
    fetch_rel = '0;
    fetch_rel_valid = 1'b0;
    be_cmd_ready = 1'b0;
    be_cpl = '0;
    be_cpl_valid = 1'b0;
    be_abort_ready = 1'b0;
    be_abort_ack = '0;
    be_abort_ack_valid = 1'b0;
    mbox_ready = 1'b0;
    fw_cpl = '0;
    fw_cpl_valid = 1'b0;
    fw_abort = '0;
    fw_abort_valid = 1'b0;
    gen_chk = '0;
    gen_chk_valid = 1'b0;
    tag_cfg = '0;
    tag_cfg_valid = 1'b0;
    prp_ctx_ready = 1'b0;
    be_xfer = '0;
    be_xfer_offer = 1'b0;
    xfer_ready = 1'b0;
    chunk_start_tag = '0;
    chunk_start_valid = 1'b0;
    chunk_done = '0;
    chunk_done_valid = 1'b0;
    cpl_ready = 1'b0;
    tag_free = '0;
    tag_free_valid = 1'b0;
    sq_drain_slot = '0;
    sq_drain_valid = 1'b0;
    evt_ready = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (!(sqe_ready && arb_rsv_ready)) @(posedge clk);
    last_progress = cycle;
    $display("tb_cmd_tracker: ready at cycle %0d", cycle);
    // Room rises once the tag free list is filled
    for (int n = 0; n < 2 * NUM_TAGS + 100 && !(&func_room); n++) @(posedge clk);
    wait_cycles(3 * STABLE);
    room_check_en = 1'b1;
    gen_checks_on = 1'b1;

    for (int f = 0; f < NUM_FUNC; f++) begin
      automatic int ff = f;
      fork
        func_loop(ff);
      join_none
    end

    admin_mode = $test$plusargs("HN_ADMIN_ONLY");
    for (int f = 0; f < NUM_FUNC; f++) func_admin_only[f] = admin_mode;
    if (test == "admin") begin
      phase_random(count, "admin random");
      pct_valid = 95;
      pct_ready = 30;
      pct_cpl_ready = 20;
      phase_random(count / 4, "admin slow consumers");
      pct_valid = 70;
      pct_ready = 70;
      pct_cpl_ready = 70;
      phase_stale();
      phase_limit();
      phase_timeout_admin();
    end
    if (test == "traffic" || test == "all") begin
      phase_random(count, "random");
      pct_valid = 95;
      pct_ready = 30;
      pct_cpl_ready = 20;
      phase_random(count / 4, "slow consumers");
      pct_valid = 70;
      pct_ready = 70;
      pct_cpl_ready = 70;
      phase_independent();
      phase_stale();
      phase_limit();
      phase_drain();
    end
    if (test == "abort" || test == "all") begin
      phase_fw_abort();
      phase_timeout();
    end
    if (test == "fence" || test == "all") begin
      phase_fence(7);
      phase_fence(3);
      phase_random(count / 4, "after fences");
    end
    if (test == "stray") begin
      phase_stray();
      phase_random(200, "after a stray completion");
    end
    if (test == "stray_chunk") begin
      phase_stray_chunk();
      phase_random(200, "after stray chunks");
    end
    if (test == "stray_traffic") begin
      phase_stray_traffic(count);
    end
    if (test == "stray_window") begin
      phase_stray_window(count);
      phase_random(200, "after stray requests near the handshake");
    end
    if (test == "stray_room") begin
      phase_stray_room();
      phase_random(count, "after stray requests on held places");
    end
    if (test == "stray_evt_full") begin
      phase_stray_evt_full();
      phase_random(count, "after stray requests with the event FIFO full");
    end
    if (test == "race") begin
      phase_race();
    end
    if (test == "pipe") begin
      phase_pipe(count);
    end
    if (test == "sweep") begin
      phase_sweep_meet(count);
    end
    if (test == "psdt") begin
      phase_psdt(count);
    end
    if (test == "independent_full") begin
      phase_independent_full();
      phase_random(count, "after the stopped destinations");
    end
    if (test == "room") begin
      phase_room();
      phase_random(count, "after the room phase");
    end

    // End of test
    for (int f = 0; f < NUM_FUNC; f++) func_run[f] = 1'b0;
    release_aers();
    wait_quiet("end");
    gen_checks_on = 1'b0;
    wait_cycles(20);
    if (live_cmds != 0) fail($sformatf("%0d commands live at the end", live_cmds));
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (reserved[f] != 0) fail($sformatf("function %0d keeps %0d reservations", f, reserved[f]));
      if (trk_busy[f]) fail($sformatf("trk_busy[%0d] high at the end", f));
      if (!func_room[f] || !func_admin_room[f])
        fail($sformatf("function %0d has no room at the end", f));
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (tag_abort_pending[t] != 0) fail($sformatf("abort of tag %0d never acknowledged", t));
    end
    if (evt_abort_done_seen != evt_abort_done_exp) begin
      fail($sformatf(
           "%0d EVT_ABORT_DONE events for %0d acknowledged aborts",
           evt_abort_done_seen,
           evt_abort_done_exp
           ));
    end
    if (!idle) fail("idle_o low at the end");
    if (room_places_all() != 0) fail($sformatf("%0d back-end places held at the end", room_places_all()));
    if (!(&be_xfer_room)) fail($sformatf("be_xfer_room %b at the end", be_xfer_room));
    room_unit_expect("end", 0, 0);
    for (int g = 0; g < NUM_FUNC; g++)
      if (u_dut.u_room.count_q[g] != '0)
        fail($sformatf("%0d places of function %0d held in the unit at the end", u_dut.u_room.count_q[g], g));
    for (int t = 0; t < NUM_TAGS; t++)
      if (stray_evt_open[t] != 0) fail($sformatf("no event for a stray request of tag %0d", t));
    if (stray_dones != stray_xfers)
      fail($sformatf("%0d stray chunks back for %0d stray requests", stray_dones, stray_xfers));
    $display("tb_cmd_tracker: %0d stray requests, %0d events, %0d dropped",
             stray_xfers, stray_evts, stray_evt_drops);
    $display("tb_cmd_tracker: room bits checked %0d times, exactly low for a function %0d and for all %0d times, %0d rises after a free",
             room_bit_checks, room_func_lows, room_total_lows, room_rises);
    $display("tb_cmd_tracker: %0d low bits waited under the liveness rule, the longest %0d cycles",
             room_live_waits, room_live_longest);
    report_pairs();
    if (test == "pipe") check_pipe();
    $display("tb_cmd_tracker: %0d PRP contexts of zeros, %0d of them for admin commands no longer live",
             prp_clear_count, prp_clear_live);
    $display("tb_cmd_tracker: %0d completions taken while a request of their tag was offered",
             cpl_before_xfer);
    $display("tb_cmd_tracker: %0d firmware completions taken after their context was cleared",
             cpl_after_clear);
    $display(
        "tb_cmd_tracker: %0d reset events, %0d acknowledged, %0d extra acknowledgements dropped, %0d reclaimed tags reused, %0d fenced mailbox commands delivered",
        quar_events, quar_acks, quar_bad_acks, quar_reuses, fenced_mbox_delivered);
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (quar_open[t] || quar_freed[t]) fail($sformatf("tag %0d still quarantined at the end", t));
    end
    $display(
        "tb_cmd_tracker: %0d commands, %0d cpl (%0d dropped), %0d gen checks, %0d level checks, %0d errors",
        sent_cmds, cpl_count, drop_count, gen_chk_count, room_checks, errors);
    finish_test();
  end


  // ==========================================================================
  // Sweep observation
  // ==========================================================================
  // This block stays last, because a process added ahead of the others
  // would move their random streams.

  always @(posedge clk) begin
    if (rst_n) begin
      // Mailbox dispatch event against the sweep's read of its tag
      if (u_dut.dec_valid && u_dut.dec_ev.ev == TRK_EV_MB_DISP && u_dut.u_sweep.sweep_load
          && u_dut.u_sweep.probe_re_o && u_dut.u_sweep.probe_tag_o == u_dut.dec_ev.tag)
        mb_join_meets++;
      if (u_dut.mb_ev_take && u_dut.u_sweep.probe_re_o && u_dut.u_sweep.probe_tag_o == mbox.tag)
        mb_select_meets++;
      // Events decided on a tag the sweep read in this cycle or the one before
      if (u_dut.dec_valid && ((u_dut.u_sweep.probe_re_o && u_dut.u_sweep.probe_tag_o == u_dut.dec_ev.tag)
                              || (probe_read_prev && probe_tag_prev == u_dut.dec_ev.tag))
          && (u_dut.u_sweep.reclaim_mask_q | u_dut.u_sweep.release_mask_q) != '0)
        sweep_meet_kind[int'(u_dut.dec_ev.ev)]++;
      probe_read_prev = u_dut.u_sweep.probe_re_o;
      probe_tag_prev = u_dut.u_sweep.probe_tag_o;
    end
  end

  // ==========================================================================
  // Back-end room
  // ==========================================================================
  // These blocks stay after the sweep observation for the same reason.

  // A request is first offered only in a cycle in which its function's bit is
  // high, and is then held until it is taken
  logic be_xfer_held_q;

  assign be_xfer_valid = be_xfer_offer && (be_xfer_held_q || be_xfer_room[tag_func[be_xfer.tag]]);

  // The PRP engine frees the place of each forwarded request after a delay,
  // in any order. The delay comes from a count, so the random streams of the
  // other processes stay as they were. While frees are held the test lets
  // them go one at a time for a chosen function.
  always @(posedge clk) begin
    if (!rst_n) begin
      room_free <= 1'b0;
      room_free_func <= '0;
      room_free_stray <= 1'b0;
      room_free_q.delete();
      room_seq = 0;
    end else begin
      if (xfer_valid && xfer_ready) begin
        room_free_t e;
        e.due = cycle + (room_seq * 5) % 9;
        e.func = tag_func[xfer.xfer.tag];
        e.stray = xfer.stray;
        room_free_q.push_back(e);
        room_seq++;
      end
      room_free <= 1'b0;
      room_free_stray <= 1'b0;
      foreach (room_free_q[i]) begin
        if (room_hold ? (room_free_q[i].stray ? room_release_stray > 0
                         : (room_release > 0 && int'(room_free_q[i].func) == room_release_func))
                      : (room_free_q[i].due <= cycle)) begin
          room_free <= 1'b1;
          room_free_func <= room_free_q[i].func;
          room_free_stray <= room_free_q[i].stray;
          if (room_hold && room_free_q[i].stray) room_release_stray--;
          else if (room_hold) room_release--;
          room_free_q.delete(i);
          break;
        end
      end
    end
  end

  // Places held by each function, counted from the transfer on be_xfer to the
  // free. A request not yet forwarded may still be unnamed in the unit, so a
  // bit is checked only where every such request leaves it certain.
  always @(posedge clk) begin
    int total;
    int others;
    int f;
    if (!rst_n) begin
      be_xfer_held_q <= 1'b0;
      room_live = 1'b0;
      room_exp_known = 1'b0;
      room_unforwarded.delete();
      room_offer_at = -1;
      room_stray_open = 0;
      room_unknown = 0;
      for (int g = 0; g < NUM_FUNC; g++) begin
        room_places[g] = 0;
        room_live_since[g] = -1;
      end
    end else begin
      be_xfer_held_q <= be_xfer_valid && !be_xfer_ready;

      // Bits of the cycle that ends here, against the counts after the cycle before
      if (!room_live) begin
        if (be_xfer_room != '0)
          fail($sformatf("be_xfer_room %b before the unit is ready", be_xfer_room));
      end else if (room_exp_known) begin
        for (int g = 0; g < NUM_FUNC; g++) begin
          if (room_exp_low[g] && be_xfer_room[g])
            fail($sformatf("be_xfer_room[%0d] high with %0d places of it and %0d of all held",
                           g, room_places[g], room_places_all()));
          if (room_exp_high[g] && !be_xfer_room[g])
            fail($sformatf("be_xfer_room[%0d] low with %0d places of it and %0d of all held",
                           g, room_places[g], room_places_all()));
          if (room_exp_high[g] && room_was_low[g]) room_rises++;
        end
        room_bit_checks++;
      end

      // Liveness, from each cycle with few enough places held and no request
      // presented to the first high bit
      if (room_live) begin
        total = room_places_all();
        for (int g = 0; g < NUM_FUNC; g++) begin
          if (be_xfer_room[g]) begin
            if (room_live_since[g] >= 0) begin
              room_live_waits++;
              if (cycle - room_live_since[g] > room_live_longest)
                room_live_longest = cycle - room_live_since[g];
            end
            room_live_since[g] = -1;
          end else begin
            if (room_live_since[g] < 0 && !be_xfer_valid
                && room_places[g] + room_stray_open + room_unknown < TB_ROOM_FUNC - 1
                && total < TB_ROOM_TOTAL - 1)
              room_live_since[g] = cycle;
            if (room_live_since[g] >= 0 && cycle - room_live_since[g] >= TB_ROOM_RISE_CYCLES) begin
              fail($sformatf("be_xfer_room[%0d] still low %0d cycles after %0d places of it and %0d of all with no request",
                             g, cycle - room_live_since[g], room_places[g], total));
              room_live_since[g] = -1;
            end
          end
        end
      end
      if (room_hold) begin
        room_hist[cycle] = be_xfer_room;
        room_presented_hist[cycle] = be_xfer_valid;
      end
      if (be_xfer_valid && be_xfer_ready) room_last_take = cycle;
      if (room_free) room_last_free = cycle;
      room_live = room_live || be_xfer_ready;

      // A request is taken within a few cycles of its first offer
      if (be_xfer_valid && !be_xfer_held_q) room_offer_at = cycle;
      if (be_xfer_valid && be_xfer_ready) begin
        if (room_accept_check && cycle - room_offer_at > ROOM_ACCEPT_CYCLES)
          fail($sformatf("request of tag %0d taken %0d cycles after its offer", be_xfer.tag,
                         cycle - room_offer_at));
        room_offer_at = -1;
        if (be_xfer_meant == XFER_STRAY) begin
          room_stray_open++;
          room_unforwarded.push_back(-1);
        end else if (be_xfer_meant == XFER_EITHER) begin
          room_unknown++;
          room_unforwarded.push_back(-2);
        end else begin
          f = int'(tag_func[be_xfer.tag]);
          room_places[f]++;
          room_unforwarded.push_back(f);
        end
      end
      // A request that may be stray is known once it is forwarded
      if (xfer_valid && xfer_ready && room_unforwarded.size() != 0) begin
        if (room_unforwarded.pop_front() == -2) begin
          room_unknown--;
          if (xfer.stray) room_stray_open++;
          else room_places[int'(tag_func[xfer.xfer.tag])]++;
        end
      end
      if (room_free && room_free_stray) begin
        if (room_stray_open == 0) fail("place of a stray request freed with none held");
        else room_stray_open--;
      end else if (room_free) begin
        if (room_places[room_free_func] == 0)
          fail($sformatf("place freed for function %0d, which holds none", room_free_func));
        else room_places[room_free_func]--;
      end

      // Bits expected in the next cycle
      total = room_places_all();
      room_was_low = room_exp_low;
      for (int g = 0; g < NUM_FUNC; g++) begin
        // A stray request counts against every function until its free
        others = room_stray_open + room_unknown;
        foreach (room_unforwarded[i])
          if (room_unforwarded[i] != g && room_unforwarded[i] >= 0) others++;
        room_exp_low[g] = (total >= TB_ROOM_TOTAL)
                        || (room_places[g] + room_stray_open >= TB_ROOM_FUNC);
        room_exp_high[g] = (total < TB_ROOM_TOTAL) && (room_places[g] + others < TB_ROOM_FUNC);
      end
      if (room_live) begin
        if (total >= TB_ROOM_TOTAL) room_total_lows++;
        else if (room_exp_low != '0) room_func_lows++;
      end
      room_exp_known = room_live;
    end
  end

  // ==========================================================================
  // Longest waits in the select stage
  // ==========================================================================

  int wait_longest[string];
  string source_name[13] = '{
      "be_cpl", "fw_cpl", "chunk_start", "chunk_done", "tag_free", "be_abort_ack", "fw_abort",
      "immediate", "be_drop", "mb_drop", "timeout", "be_xfer", "evt_ack"
  };

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_event.sweep_wait_count_q > wait_longest["sweep"])
        wait_longest["sweep"] = u_dut.u_event.sweep_wait_count_q;
      if (u_dut.u_event.be_wait_count_q > wait_longest["be_disp"])
        wait_longest["be_disp"] = u_dut.u_event.be_wait_count_q;
      if (u_dut.u_event.mb_wait_count_q > wait_longest["mb_disp"])
        wait_longest["mb_disp"] = u_dut.u_event.mb_wait_count_q;
      for (int s = 0; s < 13; s++) begin
        if (u_dut.u_event.src_wait_count_q[s] > wait_longest[source_name[s]])
          wait_longest[source_name[s]] = u_dut.u_event.src_wait_count_q[s];
      end
    end
  end

  final begin
    string line;
    line = "";
    foreach (wait_longest[k]) line = {line, $sformatf(" %s %0d,", k, wait_longest[k])};
    $display("tb_cmd_tracker: longest waits in the select stage:%s", line);
  end

  // ==========================================================================
  // Stray events dropped by the unit
  // ==========================================================================

  localparam int EVT_FIFO_DEPTH = 4;

  // Requests refused by the input buffer's mark although the row already
  // shows their tag dispatched
  int refused_by_mark;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_decide.dec_valid_i && u_dut.u_decide.dec_i.ev == TRK_EV_BE_XFER
        && u_dut.u_decide.dec_i.refuse && u_dut.u_decide.rd.busy && u_dut.u_decide.rd.bedisp
        && !u_dut.u_decide.rd.done)
      refused_by_mark++;
    if (rst_n && u_dut.u_decide.wr_q.valid && u_dut.u_decide.wr_q.evt_drop) begin
      stray_evt_drops++;
      if (stray_evt_open[u_dut.u_decide.wr_q.tag] == 0)
        fail($sformatf("stray event dropped for tag %0d", u_dut.u_decide.wr_q.tag));
      else stray_evt_open[u_dut.u_decide.wr_q.tag]--;
    end
  end

endmodule
