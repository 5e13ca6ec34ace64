// ============================================================================
// hn_cmd_tracker.sv : tags, command records, dispatch and join
// ============================================================================

`include "hn_assert.svh"

module hn_cmd_tracker
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64,
    parameter int unsigned NUM_VQ   = 514,
    parameter int unsigned NUM_TAGS = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    // Landed SQEs and reservations
    input  sqe_land_t                sqe_i,
    input  logic                     sqe_valid_i,
    output logic                     sqe_ready_o,
    input  tag_rsv_t                 arb_rsv_i,
    input  logic                     arb_rsv_valid_i,
    output logic                     arb_rsv_ready_o,
    input  tag_rsv_t                 fetch_rel_i,
    input  logic                     fetch_rel_valid_i,
    output logic                     fetch_rel_ready_o,
    output logic      [NUM_FUNC-1:0] func_room_o,
    output logic      [NUM_FUNC-1:0] func_admin_room_o,

    // Function state
    input  logic [NUM_FUNC-1:0] func_fence_i,
    output logic [NUM_FUNC-1:0] trk_busy_o,
    output logic [NUM_FUNC-1:0] trk_drain_busy_o,

    // Back end
    output be_cmd_t   be_cmd_o,
    output logic      be_cmd_valid_o,
    input  logic      be_cmd_ready_i,
    input  be_cpl_t   be_cpl_i,
    input  logic      be_cpl_valid_i,
    output logic      be_cpl_ready_o,
    output be_abort_t be_abort_o,
    output logic      be_abort_valid_o,
    input  logic      be_abort_ready_i,
    input  be_abort_t be_abort_ack_i,
    input  logic      be_abort_ack_valid_i,
    output logic      be_abort_ack_ready_o,

    // Firmware
    output mbox_cmd_t        mbox_o,
    output logic             mbox_valid_o,
    input  logic             mbox_ready_i,
    input  fw_cpl_t          fw_cpl_i,
    input  logic             fw_cpl_valid_i,
    output logic             fw_cpl_ready_o,
    input  fw_abort_t        fw_abort_i,
    input  logic             fw_abort_valid_i,
    output logic             fw_abort_ready_o,
    input  gen_chk_t         gen_chk_i,
    input  logic             gen_chk_valid_i,
    output logic             gen_chk_ready_o,
    output logic             gen_chk_ok_o,
    output logic             gen_chk_rsp_valid_o,
    input  tag_cfg_t         tag_cfg_i,
    input  logic             tag_cfg_valid_i,
    output logic             tag_cfg_ready_o,
    input  logic      [31:0] timeout_i,

    // PRP contexts and chunks
    output prp_ctx_t    prp_ctx_o,
    output logic        prp_ctx_valid_o,
    input  logic        prp_ctx_ready_i,
    input  be_xfer_t    be_xfer_i,
    input  logic        be_xfer_valid_i,
    output logic        be_xfer_ready_o,
    output trk_xfer_t   xfer_o,
    output logic        xfer_valid_o,
    input  logic        xfer_ready_i,
    input  tag_t        chunk_start_tag_i,
    input  logic        chunk_start_valid_i,
    output logic        chunk_start_ready_o,
    input  chunk_done_t chunk_done_i,
    input  logic        chunk_done_valid_i,
    output logic        chunk_done_ready_o,

    // Completion engine
    output cpl_req_t cpl_o,
    output logic     cpl_valid_o,
    input  logic     cpl_ready_i,
    input  tag_t     tag_free_i,
    input  logic     tag_free_valid_i,
    output logic     tag_free_ready_o,

    // SQ deletion drain
    input  slot_t sq_drain_slot_i,
    input  logic  sq_drain_valid_i,
    output logic  sq_drain_ready_o,
    output logic  sq_drain_done_o,

    // Firmware events
    output fw_evt_t evt_o,
    output logic    evt_valid_o,
    input  logic    evt_ready_i,

    output logic idle_o
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned TIDX_W = $clog2(NUM_TAGS);
  localparam int unsigned FIDX_W = $clog2(NUM_FUNC);
  localparam int unsigned CHUNK_W = 7;
  localparam int unsigned EVT_DEPTH = 4;
  localparam int unsigned ABT_DEPTH = 4;
  localparam int unsigned XFER_DEPTH = 4;
  localparam int unsigned STRAY_DEPTH = 2;

  localparam logic [1:0] LS_NONE = 2'd0;
  localparam logic [1:0] LS_INVALID_FIELD = 2'd1;
  localparam logic [1:0] LS_DATA_ERROR = 2'd2;
  localparam logic [1:0] LS_PRP_ERROR = 2'd3;

  typedef enum logic [3:0] {
    EV_BE_CPL      = 4'd0,
    EV_FW_CPL      = 4'd1,
    EV_CHUNK_START = 4'd2,
    EV_CHUNK_DONE  = 4'd3,
    EV_TAG_FREE    = 4'd4,
    EV_ABORT_ACK   = 4'd5,
    EV_FW_ABORT    = 4'd6,
    EV_IMMEDIATE   = 4'd7,
    EV_BE_DROP     = 4'd8,
    EV_MBOX_DROP   = 4'd9,
    EV_SWEEP       = 4'd10,
    EV_TIMEOUT     = 4'd11,
    EV_BE_XFER     = 4'd12
  } event_e;

  localparam int unsigned NUM_SRC = 13;
  localparam int unsigned SRC_W = 4;

  typedef struct packed {
    event_e        ev;
    tag_t          tag;
    gen_t          gen;
    func_t         func;
    logic          whole;
    status_t       status;
    logic [31:0]   dw0;
    chunk_status_e cstat;
    be_xfer_t      xfer;
  } tag_event_t;


  // ==========================================================================
  // Per-tag state
  // ==========================================================================
  // Everything the join and the abort rules look at every cycle is kept in
  // flops. Only the landing path, the event stage and the dispatch handshakes
  // write it, and the landing path only ever writes a free tag.

  logic                busy_q      [NUM_TAGS];
  gen_t                gen_q       [NUM_TAGS];
  func_t               tfunc_q     [NUM_TAGS];
  logic                admin_q     [NUM_TAGS];
  logic                aer_q       [NUM_TAGS];
  logic                bedisp_q    [NUM_TAGS];
  logic                fwheld_q    [NUM_TAGS];
  logic                done_q      [NUM_TAGS];
  logic  [CHUNK_W-1:0] chunks_q    [NUM_TAGS];
  logic  [        1:0] lstat_q     [NUM_TAGS];
  logic                abort_q     [NUM_TAGS];
  logic                fwait_q     [NUM_TAGS];
  logic                tout_q      [NUM_TAGS];

  // ==========================================================================
  // Free list
  // ==========================================================================

  logic                fl_ready;
  logic                fl_push;
  tag_t                fl_push_tag;
  logic                fl_pop;
  tag_t                fl_tag;
  logic                fl_valid;

  hn_cmd_tracker_tagq #(
      .DEPTH(NUM_TAGS),
      .FILL (1'b1)
  ) u_free_list (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ready_o(fl_ready),
      .push_i (fl_push),
      .tag_i  (fl_push_tag),
      .pop_i  (fl_pop),
      .tag_o  (fl_tag),
      .valid_o(fl_valid)
  );

  // ==========================================================================
  // Landing and dispatch
  // ==========================================================================

  logic land_fire;
  logic land_admin;
  logic land_aer;
  logic land_imm;
  logic imm_valid;
  tag_t imm_tag;
  logic imm_take;
  logic be_drop_valid;
  tag_t be_drop_tag;
  logic be_drop_take;
  logic mb_drop_valid;
  tag_t mb_drop_tag;
  logic mb_drop_take;
  logic be_fire;
  logic be_out_valid;
  tag_t be_out_tag;
  func_t be_out_func;
  logic mb_fire;
  logic mb_out_valid;
  tag_t mb_out_tag;
  func_t mb_out_func;
  logic disp_idle;
  prp_ctx_t disp_ctx;
  logic disp_ctx_valid;
  logic disp_ctx_ready;

  // The dispatch queues see the fence a cycle late, which keeps the fence
  // input off the event arbiter's path. A command loaded in the first fenced
  // cycle is still sent, and the abort and the sweep wait for it as for any
  // command already in an output register.
  logic [NUM_FUNC-1:0] fence_q;

  assign fl_pop = land_fire;

  hn_cmd_tracker_disp #(
      .NUM_FUNC(NUM_FUNC)
  ) u_disp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tag_ready_i    (fl_ready && fl_valid),
      .tag_i          (fl_tag),
      .gen_i          (gen_q[fl_tag[TIDX_W-1:0]]),
      .sqe_i          (sqe_i),
      .sqe_valid_i    (sqe_valid_i),
      .sqe_ready_o    (sqe_ready_o),
      .alloc_o        (land_fire),
      .alloc_admin_o  (land_admin),
      .alloc_aer_o    (land_aer),
      .alloc_imm_o    (land_imm),
      .imm_valid_o    (imm_valid),
      .imm_tag_o      (imm_tag),
      .imm_take_i     (imm_take),
      .prp_ctx_o      (disp_ctx),
      .prp_ctx_valid_o(disp_ctx_valid),
      .prp_ctx_ready_i(disp_ctx_ready),
      .func_fence_i   (fence_q),
      .be_cmd_o       (be_cmd_o),
      .be_cmd_valid_o (be_cmd_valid_o),
      .be_cmd_ready_i (be_cmd_ready_i),
      .mbox_o         (mbox_o),
      .mbox_valid_o   (mbox_valid_o),
      .mbox_ready_i   (mbox_ready_i),
      .be_drop_valid_o(be_drop_valid),
      .be_drop_tag_o  (be_drop_tag),
      .be_drop_take_i (be_drop_take),
      .mb_drop_valid_o(mb_drop_valid),
      .mb_drop_tag_o  (mb_drop_tag),
      .mb_drop_take_i (mb_drop_take),
      .be_fire_o      (be_fire),
      .be_out_valid_o (be_out_valid),
      .be_out_tag_o   (be_out_tag),
      .be_out_func_o  (be_out_func),
      .mb_fire_o      (mb_fire),
      .mb_out_valid_o (mb_out_valid),
      .mb_out_tag_o   (mb_out_tag),
      .mb_out_func_o  (mb_out_func),
      .idle_o         (disp_idle)
  );

  // ==========================================================================
  // Event arbitration
  // ==========================================================================
  // Every per-tag update other than allocation passes through one event
  // stage, one event a cycle. Sources that may post a firmware event or an
  // abort are admitted only while their queue has a free place, so the stage
  // never stalls and tag frees are always taken.

  localparam int unsigned S_BE_CPL = 0;
  localparam int unsigned S_FW_CPL = 1;
  localparam int unsigned S_CSTART = 2;
  localparam int unsigned S_CDONE = 3;
  localparam int unsigned S_FREE = 4;
  localparam int unsigned S_ACK = 5;
  localparam int unsigned S_FW_ABORT = 6;
  localparam int unsigned S_IMM = 7;
  localparam int unsigned S_BE_DROP = 8;
  localparam int unsigned S_MB_DROP = 9;
  localparam int unsigned S_SWEEP = 10;
  localparam int unsigned S_TIMEOUT = 11;
  localparam int unsigned S_BE_XFER = 12;

  tag_event_t                           ev_q;
  logic                                 ev_valid_q;
  tag_event_t                           src_event    [NUM_SRC];
  logic       [            NUM_SRC-1:0] src_valid;
  logic       [            NUM_SRC-1:0] src_grant;
  logic       [              SRC_W-1:0] rr_ptr_q;
  logic       [              SRC_W-1:0] grant_idx;
  logic                                 grant_any;

  logic       [$clog2(EVT_DEPTH+1)-1:0] evt_count;
  logic       [$clog2(ABT_DEPTH+1)-1:0] abt_count;
  logic                                 evt_room;
  logic                                 abt_room;
  logic                                 ev_may_evt;
  logic                                 ev_may_abort;
  logic                                 xfer_room;
  logic                                 stray_room;
  logic                                 inval_room;

  logic                                 sweep_active;
  logic                                 sweep_need;
  logic       [             TIDX_W-1:0] sweep_ptr_q;
  logic                                 need_valid_q;
  tag_t                                 need_tag_q;
  logic                                 tout_valid;
  tag_t                                 tout_tag;
  gen_t                                 tout_gen;

  assign ev_may_evt = ev_valid_q && (ev_q.ev inside {EV_BE_CPL, EV_SWEEP, EV_TIMEOUT, EV_ABORT_ACK});
  assign ev_may_abort = ev_valid_q && (ev_q.ev inside {EV_FW_ABORT, EV_TIMEOUT});
  assign evt_room = ({1'b0, evt_count} + {{($bits(
      evt_count
  )) {1'b0}}, ev_may_evt}) < ($bits(
      evt_count
  ) + 1)'(EVT_DEPTH);
  assign abt_room = ({1'b0, abt_count} + {{($bits(
      abt_count
  )) {1'b0}}, ev_may_abort}) < ($bits(
      abt_count
  ) + 1)'(ABT_DEPTH);

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      src_event[s] = '0;
    end

    src_event[S_BE_CPL].ev      = EV_BE_CPL;
    src_event[S_BE_CPL].tag     = be_cpl_i.tag;
    src_event[S_BE_CPL].status  = be_cpl_i.status;
    src_event[S_BE_CPL].dw0     = be_cpl_i.dw0;

    src_event[S_FW_CPL].ev      = EV_FW_CPL;
    src_event[S_FW_CPL].tag     = fw_cpl_i.tag;
    src_event[S_FW_CPL].gen     = fw_cpl_i.gen;
    src_event[S_FW_CPL].status  = fw_cpl_i.status;
    src_event[S_FW_CPL].dw0     = fw_cpl_i.dw0;

    src_event[S_CSTART].ev      = EV_CHUNK_START;
    src_event[S_CSTART].tag     = chunk_start_tag_i;

    src_event[S_CDONE].ev       = EV_CHUNK_DONE;
    src_event[S_CDONE].tag      = chunk_done_i.tag;
    src_event[S_CDONE].cstat    = chunk_done_i.status;

    src_event[S_FREE].ev        = EV_TAG_FREE;
    src_event[S_FREE].tag       = tag_free_i;

    src_event[S_ACK].ev         = EV_ABORT_ACK;
    src_event[S_ACK].tag        = be_abort_ack_i.tag;
    src_event[S_ACK].func       = be_abort_ack_i.func;
    src_event[S_ACK].whole      = be_abort_ack_i.whole_func;

    src_event[S_FW_ABORT].ev    = EV_FW_ABORT;
    src_event[S_FW_ABORT].tag   = fw_abort_i.tag;
    src_event[S_FW_ABORT].func  = fw_abort_i.func;
    src_event[S_FW_ABORT].whole = fw_abort_i.by_func;

    src_event[S_IMM].ev         = EV_IMMEDIATE;
    src_event[S_IMM].tag        = imm_tag;

    src_event[S_BE_DROP].ev     = EV_BE_DROP;
    src_event[S_BE_DROP].tag    = be_drop_tag;

    src_event[S_MB_DROP].ev     = EV_MBOX_DROP;
    src_event[S_MB_DROP].tag    = mb_drop_tag;

    src_event[S_SWEEP].ev       = EV_SWEEP;
    src_event[S_SWEEP].tag      = need_tag_q;

    src_event[S_TIMEOUT].ev     = EV_TIMEOUT;
    src_event[S_TIMEOUT].tag    = tout_tag;
    src_event[S_TIMEOUT].gen    = tout_gen;

    src_event[S_BE_XFER].ev     = EV_BE_XFER;
    src_event[S_BE_XFER].tag    = be_xfer_i.tag;
    src_event[S_BE_XFER].xfer   = be_xfer_i;
  end

  always_comb begin
    src_valid             = '0;
    // A transfer request goes ahead of a completion of the same tag offered
    // in the same cycle, and a firmware chunk start ahead of a firmware
    // completion, so a completion never joins before a chunk requested
    // earlier. Other tags are not held back, to avoid starving completions
    // under a steady stream of requests.
    src_valid[S_BE_CPL]   = be_cpl_valid_i && evt_room
                            && !(be_xfer_valid_i && (be_xfer_i.tag == be_cpl_i.tag));
    src_valid[S_FW_CPL]   = fw_cpl_valid_i && !chunk_start_valid_i;
    src_valid[S_CSTART]   = chunk_start_valid_i && stray_room;
    src_valid[S_CDONE]    = chunk_done_valid_i;
    src_valid[S_FREE]     = tag_free_valid_i && inval_room;
    src_valid[S_ACK]      = be_abort_ack_valid_i && evt_room && inval_room;
    src_valid[S_FW_ABORT] = fw_abort_valid_i && abt_room;
    src_valid[S_IMM]      = imm_valid;
    src_valid[S_BE_DROP]  = be_drop_valid;
    src_valid[S_MB_DROP]  = mb_drop_valid;
    src_valid[S_SWEEP]    = need_valid_q && evt_room && inval_room;
    src_valid[S_TIMEOUT]  = tout_valid && evt_room && abt_room;
    src_valid[S_BE_XFER]  = be_xfer_valid_i && xfer_room;
    if (!fl_ready) begin
      src_valid = '0;
    end
  end

  // Round robin from the source after the last grant
  always_comb begin
    logic [SRC_W-1:0] idx;
    grant_idx = '0;
    grant_any = 1'b0;
    idx       = rr_ptr_q;
    for (int i = 0; i < NUM_SRC; i++) begin
      if (!grant_any && src_valid[idx]) begin
        grant_any = 1'b1;
        grant_idx = idx;
      end
      idx = (idx == SRC_W'(NUM_SRC - 1)) ? '0 : idx + 1'b1;
    end
    src_grant = '0;
    if (grant_any) begin
      src_grant[grant_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_ptr_q   <= '0;
      ev_q       <= '0;
      ev_valid_q <= 1'b0;
    end else begin
      ev_valid_q <= grant_any;
      if (grant_any) begin
        ev_q     <= src_event[grant_idx];
        rr_ptr_q <= (grant_idx == SRC_W'(NUM_SRC - 1)) ? '0 : grant_idx + 1'b1;
      end
    end
  end

  assign be_cpl_ready_o       = src_grant[S_BE_CPL];
  assign fw_cpl_ready_o       = src_grant[S_FW_CPL];
  assign chunk_start_ready_o  = src_grant[S_CSTART];
  assign chunk_done_ready_o   = src_grant[S_CDONE];
  assign tag_free_ready_o     = src_grant[S_FREE];
  assign be_abort_ack_ready_o = src_grant[S_ACK];
  assign fw_abort_ready_o     = src_grant[S_FW_ABORT];
  assign imm_take             = src_grant[S_IMM];
  assign be_drop_take         = src_grant[S_BE_DROP];
  assign mb_drop_take         = src_grant[S_MB_DROP];
  assign be_xfer_ready_o      = src_grant[S_BE_XFER];

  // ==========================================================================
  // Event stage
  // ==========================================================================

  logic      [  TIDX_W-1:0] et;
  logic                     rd_busy;
  gen_t                     rd_gen;
  func_t                    rd_func;
  logic      [  FIDX_W-1:0] rd_fidx;
  logic                     rd_aer;
  logic                     rd_admin;
  logic                     rd_bedisp;
  logic                     rd_fwheld;
  logic                     rd_done;
  logic      [ CHUNK_W-1:0] rd_chunks;
  logic      [         1:0] rd_lstat;
  logic                     rd_abort;
  logic                     rd_fwait;
  logic                     rd_tout;

  logic                     ev_set_done;
  logic                     ev_clr_fwheld;
  logic                     ev_chunk_inc;
  logic                     ev_chunk_dec;
  logic                     ev_lstat_we;
  logic      [         1:0] ev_lstat;
  logic                     ev_set_abort;
  logic                     ev_clr_abort;
  logic                     ev_set_fwait;
  logic                     ev_set_tout;
  logic                     ev_free;
  logic                     ev_join;
  logic                     ev_sts_we;
  logic                     ev_abort_push;
  logic                     ev_evt_push;
  evt_code_e                ev_evt_code;
  logic                     ev_stray;
  logic                     ev_func_abort;
  logic                     ev_func_ack;
  logic                     ev_xfer_push;
  logic                     ev_xfer_failed;
  logic                     ev_xfer_stray;
  logic                     ev_start_stray;
  logic                     ev_stray_retire;

  logic      [NUM_FUNC-1:0] abort_req_q;
  logic      [NUM_FUNC-1:0] abort_out_q;
  logic      [NUM_FUNC-1:0] reclaim_req_q;
  logic      [NUM_FUNC-1:0] release_req_q;
  logic      [NUM_FUNC-1:0] reclaim_mask_q;
  logic      [NUM_FUNC-1:0] release_mask_q;

  assign et        = ev_q.tag[TIDX_W-1:0];
  assign rd_busy   = busy_q[et];
  assign rd_gen    = gen_q[et];
  assign rd_func   = tfunc_q[et];
  assign rd_fidx   = rd_func[FIDX_W-1:0];
  assign rd_aer    = aer_q[et];
  assign rd_admin  = admin_q[et];
  assign rd_bedisp = bedisp_q[et];
  assign rd_fwheld = fwheld_q[et];
  assign rd_done   = done_q[et];
  assign rd_chunks = chunks_q[et];
  assign rd_lstat  = lstat_q[et];
  assign rd_abort  = abort_q[et];
  assign rd_fwait  = fwait_q[et];
  assign rd_tout   = tout_q[et];

  always_comb begin
    logic held_by_abort;
    ev_set_done    = 1'b0;
    ev_clr_fwheld  = 1'b0;
    ev_chunk_inc   = 1'b0;
    ev_chunk_dec   = 1'b0;
    ev_lstat_we    = 1'b0;
    ev_lstat       = LS_NONE;
    ev_set_abort   = 1'b0;
    ev_clr_abort   = 1'b0;
    ev_set_fwait   = 1'b0;
    ev_set_tout    = 1'b0;
    ev_free        = 1'b0;
    ev_join        = 1'b0;
    ev_sts_we      = 1'b0;
    ev_abort_push  = 1'b0;
    ev_evt_push    = 1'b0;
    ev_evt_code    = EVT_STRAY_CPL;
    ev_stray       = 1'b0;
    ev_func_abort  = 1'b0;
    ev_func_ack    = 1'b0;
    ev_xfer_push   = 1'b0;
    ev_xfer_failed = 1'b0;
    ev_xfer_stray  = 1'b0;
    ev_start_stray = 1'b0;
    held_by_abort  = rd_abort || (abort_out_q[rd_fidx] && rd_bedisp);

    if (ev_valid_q) begin
      unique case (ev_q.ev)
        EV_BE_CPL: begin
          if (rd_busy && rd_bedisp && !rd_done) begin
            ev_set_done = 1'b1;
            ev_sts_we   = 1'b1;
            ev_join     = (rd_chunks == '0);
          end else begin
            ev_stray    = 1'b1;
            ev_evt_push = 1'b1;
            ev_evt_code = EVT_STRAY_CPL;
          end
        end

        EV_FW_CPL: begin
          if (rd_busy && rd_fwheld && !rd_done && (rd_gen == ev_q.gen)) begin
            ev_set_done   = 1'b1;
            ev_clr_fwheld = 1'b1;
            ev_sts_we     = 1'b1;
            ev_join       = (rd_chunks == '0);
          end
        end

        // A firmware chunk is counted only while firmware holds the command.
        // A late one, after a reclaim, is absorbed like a stray request.
        EV_CHUNK_START: begin
          if (rd_busy && rd_fwheld && !rd_done) begin
            ev_chunk_inc = 1'b1;
          end else begin
            ev_start_stray = 1'b1;
          end
        end

        EV_BE_XFER: begin
          ev_xfer_push = 1'b1;
          if (rd_busy && rd_bedisp && !rd_done) begin
            ev_chunk_inc   = 1'b1;
            ev_xfer_failed = (rd_lstat == LS_DATA_ERROR) || (rd_lstat == LS_PRP_ERROR);
          end else begin
            ev_xfer_stray  = 1'b1;
            ev_xfer_failed = 1'b1;
          end
        end

        EV_CHUNK_DONE: begin
          // A stray chunk finishing is absorbed by the stray table
          if (rd_busy && !ev_stray_retire) begin
            ev_chunk_dec = 1'b1;
            ev_join      = rd_done && (rd_chunks == CHUNK_W'(1));
            if ((ev_q.cstat != CHUNK_OK) && (rd_lstat == LS_NONE)) begin
              ev_lstat_we = 1'b1;
              ev_lstat    = (ev_q.cstat == CHUNK_PRP_ERR) ? LS_PRP_ERROR : LS_DATA_ERROR;
            end
          end
        end

        EV_TAG_FREE: begin
          if (held_by_abort) begin
            ev_set_fwait = 1'b1;
          end else begin
            ev_free = 1'b1;
          end
        end

        EV_ABORT_ACK: begin
          ev_evt_push = 1'b1;
          ev_evt_code = EVT_ABORT_DONE;
          if (ev_q.whole) begin
            ev_func_ack = 1'b1;
          end else begin
            ev_clr_abort = 1'b1;
            ev_free      = rd_fwait && !(abort_out_q[rd_fidx] && rd_bedisp);
          end
        end

        EV_FW_ABORT: begin
          if (ev_q.whole) begin
            ev_func_abort = 1'b1;
          end else if (rd_busy && (rd_func == ev_q.func) && rd_bedisp && !rd_done && !rd_abort) begin
            ev_abort_push = 1'b1;
            ev_set_abort  = 1'b1;
          end
        end

        EV_IMMEDIATE, EV_BE_DROP, EV_MBOX_DROP: begin
          ev_set_done = 1'b1;
          ev_join     = 1'b1;
        end

        EV_SWEEP: begin
          if (rd_busy && reclaim_mask_q[rd_fidx] && rd_fwheld && !rd_done) begin
            ev_set_done   = 1'b1;
            ev_clr_fwheld = 1'b1;
            ev_join       = (rd_chunks == '0);
            ev_evt_push   = 1'b1;
            ev_evt_code   = EVT_FUNC_RESET;
          end else if (rd_busy && release_mask_q[rd_fidx] && rd_fwait && !held_by_abort) begin
            ev_free = 1'b1;
          end
        end

        EV_TIMEOUT: begin
          if (rd_busy && (rd_gen == ev_q.gen) && !rd_done && !rd_aer && !rd_tout) begin
            ev_set_tout = 1'b1;
            ev_evt_push = 1'b1;
            ev_evt_code = EVT_CMD_TIMEOUT;
            if (rd_bedisp && !rd_abort) begin
              ev_abort_push = 1'b1;
              ev_set_abort  = 1'b1;
            end
          end
        end

        default: begin
        end
      endcase
    end
  end

  assign fl_push     = ev_free;
  assign fl_push_tag = ev_q.tag;

  // ==========================================================================
  // Transfer requests toward the PRP engine
  // ==========================================================================
  // A request for a tag that the back end does not hold is not counted. It is
  // sent on as failed, so its Transfer done still returns with the error flag,
  // and its tag is kept in the stray table until its chunk_done comes back,
  // which the table then absorbs.

  logic xfer_empty;

  hn_cmd_tracker_xfer #(
      .DEPTH      (XFER_DEPTH),
      .STRAY_DEPTH(STRAY_DEPTH)
  ) u_xfer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .xfer_inflight_i (ev_valid_q && (ev_q.ev == EV_BE_XFER)),
      .start_inflight_i(ev_valid_q && (ev_q.ev == EV_CHUNK_START)),
      .xfer_room_o     (xfer_room),
      .stray_room_o    (stray_room),
      .push_i          (ev_xfer_push),
      .failed_i        (ev_xfer_failed),
      .xfer_i          (ev_q.xfer),
      .stray_i         (ev_xfer_stray || ev_start_stray),
      .stray_tag_i     (ev_q.tag),
      .done_i          (ev_valid_q && (ev_q.ev == EV_CHUNK_DONE)),
      .done_tag_i      (ev_q.tag),
      .retire_o        (ev_stray_retire),
      .xfer_o          (xfer_o),
      .xfer_valid_o    (xfer_valid_o),
      .xfer_ready_i    (xfer_ready_i),
      .empty_o         (xfer_empty)
  );

  // ==========================================================================
  // PRP context invalidation
  // ==========================================================================
  // A freed admin tag gets a context with the next generation and no PRPs, so
  // the PRP engine refuses a late firmware transfer that still names the old
  // generation. The invalidation goes ahead of the next landing's context
  // unless that context is already being presented.

  localparam int unsigned INVAL_DEPTH = 4;

  typedef struct packed {
    tag_t  tag;
    gen_t  gen;
    func_t func;
  } inval_t;

  inval_t                             inval_in;
  inval_t                             inval_head;
  logic                               inval_push;
  logic                               inval_empty;
  logic                               inval_sel;
  logic                               ctx_hold_q;
  logic                               ev_may_free;
  logic   [$clog2(INVAL_DEPTH+1)-1:0] inval_count;

  assign inval_push  = ev_free && rd_admin;
  assign inval_in    = '{tag: ev_q.tag, gen: rd_gen + 1'b1, func: rd_func};
  assign ev_may_free = ev_valid_q && (ev_q.ev inside {EV_TAG_FREE, EV_ABORT_ACK, EV_SWEEP});
  assign inval_room  = (32'(inval_count) + 32'(ev_may_free)) < INVAL_DEPTH;

  // The fullness flag is not needed beside the count
  /* verilator lint_off PINCONNECTEMPTY */
  hn_cmd_tracker_fifo #(
      .DEPTH(INVAL_DEPTH),
      .WIDTH($bits(inval_t))
  ) u_inval_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (inval_push),
      .data_i (inval_in),
      .pop_i  (inval_sel && prp_ctx_ready_i),
      .data_o (inval_head),
      .empty_o(inval_empty),
      .full_o (),
      .count_o(inval_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign inval_sel = !inval_empty && !ctx_hold_q;
  assign disp_ctx_ready = prp_ctx_ready_i && !inval_sel;
  assign prp_ctx_valid_o = inval_sel || disp_ctx_valid;
  assign prp_ctx_o = inval_sel ?
      '{tag: inval_head.tag, gen: inval_head.gen, func: inval_head.func, prp1: '0, prp2: '0}
      : disp_ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_hold_q <= 1'b0;
    end else begin
      ctx_hold_q <= !inval_sel && disp_ctx_valid && !prp_ctx_ready_i;
    end
  end

  // ==========================================================================
  // Per-tag state update
  // ==========================================================================

  logic [TIDX_W-1:0] at;

  assign at = fl_tag[TIDX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        busy_q[t]   <= 1'b0;
        gen_q[t]    <= '0;
        tfunc_q[t]  <= '0;
        admin_q[t]  <= 1'b0;
        aer_q[t]    <= 1'b0;
        bedisp_q[t] <= 1'b0;
        fwheld_q[t] <= 1'b0;
        done_q[t]   <= 1'b0;
        chunks_q[t] <= '0;
        lstat_q[t]  <= LS_NONE;
        abort_q[t]  <= 1'b0;
        fwait_q[t]  <= 1'b0;
        tout_q[t]   <= 1'b0;
      end
    end else begin
      // Allocation
      if (land_fire) begin
        busy_q[at]   <= 1'b1;
        tfunc_q[at]  <= sqe_i.func;
        admin_q[at]  <= land_admin;
        aer_q[at]    <= land_aer;
        bedisp_q[at] <= 1'b0;
        fwheld_q[at] <= 1'b0;
        done_q[at]   <= 1'b0;
        chunks_q[at] <= '0;
        lstat_q[at]  <= land_imm ? LS_INVALID_FIELD : LS_NONE;
        abort_q[at]  <= 1'b0;
        fwait_q[at]  <= 1'b0;
        tout_q[at]   <= 1'b0;
      end

      // Event stage
      if (ev_set_done) begin
        done_q[et] <= 1'b1;
      end
      if (ev_clr_fwheld) begin
        fwheld_q[et] <= 1'b0;
      end
      if (ev_chunk_inc) begin
        chunks_q[et] <= rd_chunks + 1'b1;
      end
      if (ev_chunk_dec) begin
        chunks_q[et] <= rd_chunks - 1'b1;
      end
      if (ev_lstat_we) begin
        lstat_q[et] <= ev_lstat;
      end
      if (ev_set_abort) begin
        abort_q[et] <= 1'b1;
      end
      if (ev_clr_abort) begin
        abort_q[et] <= 1'b0;
      end
      if (ev_set_fwait) begin
        fwait_q[et] <= 1'b1;
      end
      if (ev_set_tout) begin
        tout_q[et] <= 1'b1;
      end
      if (ev_free) begin
        busy_q[et]   <= 1'b0;
        gen_q[et]    <= rd_gen + 1'b1;
        bedisp_q[et] <= 1'b0;
        fwheld_q[et] <= 1'b0;
        done_q[et]   <= 1'b0;
        abort_q[et]  <= 1'b0;
        fwait_q[et]  <= 1'b0;
      end

      // Dispatch
      if (be_fire) begin
        bedisp_q[be_out_tag[TIDX_W-1:0]] <= 1'b1;
      end
      if (mb_fire) begin
        fwheld_q[mb_out_tag[TIDX_W-1:0]] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Records, completion build and timeout scan
  // ==========================================================================

  tag_t               join_head;
  tag_t               scan_tag;
  logic  [TIDX_W-1:0] st;
  logic               scan_live;
  logic               join_busy;
  logic               tout_busy;
  logic               sq_dec;
  slot_t              sq_dec_slot;

  assign st = scan_tag[TIDX_W-1:0];
  assign scan_live = busy_q[st] && (bedisp_q[st] || fwheld_q[st]) && !aer_q[st] && !done_q[st]
                   && !tout_q[st];

  hn_cmd_tracker_join #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAGS(NUM_TAGS)
  ) u_join (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rec_we_i      (land_fire),
      .rec_tag_i     (fl_tag),
      .rec_func_i    (sqe_i.func),
      .rec_slot_i    (sqe_i.slot),
      .rec_qid_i     (sqe_i.qid),
      .rec_cid_i     (sqe_i.sqe[31:16]),
      .sts_we_i      (ev_sts_we),
      .sts_tag_i     (ev_q.tag),
      .sts_status_i  (ev_q.status),
      .sts_dw0_i     (ev_q.dw0),
      .join_i        (ev_join),
      .join_tag_i    (ev_q.tag),
      .join_head_o   (join_head),
      .join_lstat_i  (lstat_q[join_head[TIDX_W-1:0]]),
      .join_busy_o   (join_busy),
      .func_fence_i  (func_fence_i),
      .cpl_o         (cpl_o),
      .cpl_valid_o   (cpl_valid_o),
      .cpl_ready_i   (cpl_ready_i),
      .sq_dec_o      (sq_dec),
      .sq_dec_slot_o (sq_dec_slot),
      .be_stamp_we_i (be_fire),
      .be_stamp_tag_i(be_out_tag),
      .mb_stamp_we_i (mb_fire),
      .mb_stamp_tag_i(mb_out_tag),
      .timeout_i     (timeout_i),
      .scan_tag_o    (scan_tag),
      .scan_live_i   (scan_live),
      .scan_gen_i    (gen_q[st]),
      .scan_admin_i  (admin_q[st]),
      .tout_valid_o  (tout_valid),
      .tout_tag_o    (tout_tag),
      .tout_gen_o    (tout_gen),
      .tout_take_i   (src_grant[S_TIMEOUT]),
      .tout_busy_o   (tout_busy)
  );

  // Index bits above the small build's tag and function counts
  logic unused_index;

  assign unused_index = ^{join_head, scan_tag, be_out_func, mb_out_func};

  // ==========================================================================
  // Firmware events and single-tag aborts
  // ==========================================================================

  fw_evt_t   ev_evt;
  logic      evt_empty;
  be_abort_t ev_abort;
  be_abort_t abt_head;
  logic      abt_empty;
  logic      abt_pop;

  // An abort acknowledgement reports the function and tag it echoes, with
  // bit 15 of info set for a whole-function abort
  always_comb begin
    ev_evt = '{code: ev_evt_code, func: ev_stray ? '0 : rd_func, info: 16'(ev_q.tag)};
    if (ev_q.ev == EV_ABORT_ACK) begin
      ev_evt.func = ev_q.func;
      ev_evt.info = {ev_q.whole, 5'b0, ev_q.tag};
    end
    // A reclaim names the generation the command had, so firmware forgets
    // only that command and not a newer one on the same tag
    if (ev_q.ev == EV_SWEEP) begin
      ev_evt.info = {2'b0, rd_gen, ev_q.tag};
    end
  end
  assign ev_abort = '{whole_func: 1'b0, func: rd_func, tag: ev_q.tag};

  // Unused FIFO outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */
  hn_cmd_tracker_fifo #(
      .DEPTH(EVT_DEPTH),
      .WIDTH($bits(fw_evt_t))
  ) u_evt_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ev_evt_push),
      .data_i (ev_evt),
      .pop_i  (evt_valid_o && evt_ready_i),
      .data_o (evt_o),
      .empty_o(evt_empty),
      .full_o (),
      .count_o(evt_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign evt_valid_o = !evt_empty;

  // Unused FIFO outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */
  hn_cmd_tracker_fifo #(
      .DEPTH(ABT_DEPTH),
      .WIDTH($bits(be_abort_t))
  ) u_abort_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ev_abort_push),
      .data_i (ev_abort),
      .pop_i  (abt_pop),
      .data_o (abt_head),
      .empty_o(abt_empty),
      .full_o (),
      .count_o(abt_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Abort output
  // ==========================================================================
  // A whole-function abort waits while the back-end output register holds a
  // command of that function, so the abort always follows every command of
  // the function that reaches the back end.

  be_abort_t                abort_out_reg_q;
  logic                     abort_valid_q;
  logic      [NUM_FUNC-1:0] func_abort_ready;
  logic                     func_abort_any;
  logic      [  FIDX_W-1:0] func_abort_idx;
  logic                     abort_load;

  always_comb begin
    func_abort_ready = abort_req_q & ~abort_out_q;
    if (be_out_valid) begin
      func_abort_ready[be_out_func[FIDX_W-1:0]] = 1'b0;
    end
    func_abort_any = 1'b0;
    func_abort_idx = '0;
    for (int f = NUM_FUNC - 1; f >= 0; f--) begin
      if (func_abort_ready[f]) begin
        func_abort_any = 1'b1;
        func_abort_idx = FIDX_W'(f);
      end
    end
  end

  assign abort_load = !abort_valid_q && (func_abort_any || !abt_empty);
  assign abt_pop    = abort_load && !func_abort_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_out_reg_q <= '0;
      abort_valid_q   <= 1'b0;
    end else begin
      if (abort_load) begin
        abort_valid_q <= 1'b1;
        if (func_abort_any) begin
          abort_out_reg_q <= '{whole_func: 1'b1, func: func_t'(func_abort_idx), tag: '0};
        end else begin
          abort_out_reg_q <= abt_head;
        end
      end else if (be_abort_ready_i) begin
        abort_valid_q <= 1'b0;
      end
    end
  end

  assign be_abort_o       = abort_out_reg_q;
  assign be_abort_valid_o = abort_valid_q;

  // ==========================================================================
  // Fence, whole-function aborts and sweep
  // ==========================================================================
  // The sweep visits every tag and takes back firmware-held commands of the
  // functions in its reclaim mask, and frees tags that waited for a
  // whole-function abort acknowledgement. New requests join a running sweep,
  // which then goes on for NUM_TAGS more tags from where it stands. Requests
  // are taken only when the mailbox output register holds no command of a
  // function to reclaim. Each tag is probed in one cycle and only a tag that
  // needs an action is registered for an event, which keeps the per-tag reads
  // off the arbiter's path. A tag that the event stage or a mailbox dispatch
  // writes in its probe cycle is always registered.

  logic [NUM_FUNC-1:0] fence_rise;
  logic [NUM_FUNC-1:0] mb_block;
  logic                sweep_load;
  logic                probe_go;
  logic [    TIDX_W:0] sweep_left_q;
  logic [  TIDX_W-1:0] sp;
  logic [  FIDX_W-1:0] sweep_fidx;
  logic [NUM_FUNC-1:0] abort_req_next;

  assign fence_rise = func_fence_i & ~fence_q;

  always_comb begin
    mb_block = '0;
    if (mb_out_valid) begin
      mb_block[mb_out_func[FIDX_W-1:0]] = 1'b1;
    end
  end

  always_comb begin
    abort_req_next = abort_req_q;
    if (abort_load && func_abort_any) begin
      abort_req_next[func_abort_idx] = 1'b0;
    end
    abort_req_next = abort_req_next | fence_rise;
    if (ev_func_abort) begin
      abort_req_next[ev_q.func[FIDX_W-1:0]] = 1'b1;
    end
  end

  // A function that holds no tag and no reservation, with its abort done,
  // has nothing left to reclaim. It leaves the sweep at once, so its reset
  // does not wait for the rest of the sweep, and a sweep still running can
  // never reclaim the function's next commands.
  logic [NUM_FUNC-1:0] func_pending;
  logic [NUM_FUNC-1:0] func_empty;
  logic [NUM_FUNC-1:0] reclaim_drop;

  assign func_pending = abort_req_q | abort_out_q | fence_rise;
  assign reclaim_drop = func_empty & ~func_pending;

  assign sweep_load = fl_ready && ((reclaim_req_q | release_req_q) != '0)
                    && ((reclaim_req_q & mb_block) == '0);

  assign sp = sweep_ptr_q;
  assign sweep_fidx = tfunc_q[sp][FIDX_W-1:0];
  assign sweep_need = (busy_q[sp] && reclaim_mask_q[sweep_fidx] && fwheld_q[sp] && !done_q[sp])
                    || (busy_q[sp] && release_mask_q[sweep_fidx] && fwait_q[sp])
                    || (ev_valid_q && (et == sp))
                    || (mb_fire && (mb_out_tag[TIDX_W-1:0] == sp));
  assign probe_go = (sweep_left_q != '0) && (!need_valid_q || src_grant[S_SWEEP]);
  assign sweep_active = (sweep_left_q != '0) || need_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q        <= '0;
      abort_req_q    <= '0;
      abort_out_q    <= '0;
      reclaim_req_q  <= '0;
      release_req_q  <= '0;
      reclaim_mask_q <= '0;
      release_mask_q <= '0;
      sweep_ptr_q    <= '0;
      sweep_left_q   <= '0;
      need_valid_q   <= 1'b0;
      need_tag_q     <= '0;
    end else begin
      fence_q <= func_fence_i;

      // Whole-function aborts
      abort_req_q <= abort_req_next;
      if (abort_load && func_abort_any) begin
        abort_out_q[func_abort_idx] <= 1'b1;
      end
      if (ev_func_ack) begin
        abort_out_q[ev_q.func[FIDX_W-1:0]] <= 1'b0;
      end

      // Sweep requests
      if (sweep_load) begin
        if (sweep_active) begin
          reclaim_mask_q <= (reclaim_mask_q | reclaim_req_q) & ~reclaim_drop;
          release_mask_q <= release_mask_q | release_req_q;
        end else begin
          reclaim_mask_q <= reclaim_req_q & ~reclaim_drop;
          release_mask_q <= release_req_q;
        end
        reclaim_req_q <= fence_rise;
        release_req_q <= '0;
        sweep_left_q  <= (TIDX_W + 1)'(NUM_TAGS);
      end else begin
        reclaim_mask_q <= reclaim_mask_q & ~reclaim_drop;
        reclaim_req_q  <= (reclaim_req_q | fence_rise) & ~reclaim_drop;
        if (probe_go) begin
          sweep_left_q <= sweep_left_q - 1'b1;
        end
      end
      if (ev_func_ack) begin
        release_req_q[ev_q.func[FIDX_W-1:0]] <= 1'b1;
      end

      // Probe one tag, and hold it for an event if it needs one
      if (probe_go) begin
        sweep_ptr_q  <= (sweep_ptr_q == TIDX_W'(NUM_TAGS - 1)) ? '0 : sweep_ptr_q + 1'b1;
        need_valid_q <= sweep_need;
        need_tag_q   <= tag_t'(sweep_ptr_q);
      end else if (src_grant[S_SWEEP]) begin
        need_valid_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Counts, room and busy
  // ==========================================================================

  logic [NUM_FUNC-1:0] func_reclaim;
  logic                timed_busy;
  logic                drain_busy;

  assign func_reclaim = reclaim_req_q | (sweep_active ? reclaim_mask_q : '0);

  hn_cmd_tracker_count #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_VQ  (NUM_VQ),
      .NUM_TAGS(NUM_TAGS)
  ) u_count (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ready_i          (fl_ready),
      .arb_rsv_i        (arb_rsv_i),
      .arb_rsv_valid_i  (arb_rsv_valid_i),
      .arb_rsv_ready_o  (arb_rsv_ready_o),
      .fetch_rel_i      (fetch_rel_i),
      .fetch_rel_valid_i(fetch_rel_valid_i),
      .fetch_rel_ready_o(fetch_rel_ready_o),
      .tag_cfg_i        (tag_cfg_i),
      .tag_cfg_valid_i  (tag_cfg_valid_i),
      .alloc_i          (land_fire),
      .alloc_func_i     (sqe_i.func),
      .alloc_slot_i     (sqe_i.slot),
      .alloc_aer_i      (land_aer),
      .free_i           (ev_free),
      .free_func_i      (rd_func),
      .free_aer_i       (rd_aer),
      .sq_dec_i         (sq_dec),
      .sq_dec_slot_i    (sq_dec_slot),
      .func_pending_i   (func_pending),
      .func_reclaim_i   (func_reclaim),
      .func_empty_o     (func_empty),
      .func_room_o      (func_room_o),
      .func_admin_room_o(func_admin_room_o),
      .trk_busy_o       (trk_busy_o),
      .trk_drain_busy_o (trk_drain_busy_o),
      .sq_drain_slot_i  (sq_drain_slot_i),
      .sq_drain_valid_i (sq_drain_valid_i),
      .sq_drain_ready_o (sq_drain_ready_o),
      .sq_drain_done_o  (sq_drain_done_o),
      .timed_busy_o     (timed_busy),
      .drain_busy_o     (drain_busy)
  );

  // ==========================================================================
  // Generation check and tag limits
  // ==========================================================================

  logic              gen_ok_q;
  logic              gen_rsp_q;
  logic [TIDX_W-1:0] gt;

  assign gt              = gen_chk_i.tag[TIDX_W-1:0];
  assign gen_chk_ready_o = fl_ready;
  assign tag_cfg_ready_o = fl_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_ok_q  <= 1'b0;
      gen_rsp_q <= 1'b0;
    end else begin
      gen_rsp_q <= gen_chk_valid_i && fl_ready;
      if (gen_chk_valid_i && fl_ready) begin
        gen_ok_q <= busy_q[gt] && (gen_q[gt] == gen_chk_i.gen) && !done_q[gt];
      end
    end
  end

  assign gen_chk_ok_o = gen_ok_q;
  assign gen_chk_rsp_valid_o = gen_rsp_q;

  // ==========================================================================
  // Idle
  // ==========================================================================
  // Idle means no event, landing, dispatch, build, abort, sweep or response
  // is pending. Tags held by the back end or firmware do not keep the unit
  // awake, because their completions wake it, except that the timeout clock
  // must run while a timed command is outstanding.

  assign idle_o = fl_ready && !ev_valid_q && disp_idle && xfer_empty && inval_empty
                && !join_busy && !tout_busy
                && evt_empty && abt_empty && !abort_valid_q && (abort_req_q == '0)
                && !sweep_active && ((reclaim_req_q | release_req_q) == '0)
                && !gen_rsp_q && !drain_busy && (fence_q == func_fence_i)
                && ((timeout_i == '0) || !timed_busy);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */

`ifndef SYNTHESIS
  // A stray completion is a back-end fault that the design absorbs
  always_ff @(posedge clk_i) begin
    if (ev_stray) begin
      $warning("%m: back-end completion for tag %0d that is not outstanding", ev_q.tag);
    end
    if (ev_xfer_stray) begin
      $warning("%m: back-end transfer request for tag %0d that the back end does not hold",
               ev_q.tag);
    end
  end
`endif

  `HN_ASSERT_HANDSHAKE(a_abort_hs, be_abort_valid_o, be_abort_ready_i, be_abort_o)
  `HN_ASSERT_HANDSHAKE(a_evt_hs, evt_valid_o, evt_ready_i, evt_o)
  `HN_ASSERT_KNOWN(a_room_known, func_room_o)

  // Tags
  `HN_ASSERT(a_alloc_free_tag, land_fire |-> !busy_q[at])
  `HN_ASSERT(a_alloc_not_event_tag, (land_fire && ev_valid_q) |-> (at != et) || !rd_busy)
  `HN_ASSERT(a_free_only_done, ev_free |-> (rd_busy && rd_done))
  `HN_ASSERT(a_free_not_aborted, ev_free |-> (!rd_abort || (ev_q.ev == EV_ABORT_ACK)))
  `HN_ASSERT(a_tag_free_live, (ev_valid_q && ev_q.ev == EV_TAG_FREE) |-> (rd_busy && rd_done))
  `HN_ASSERT(a_chunk_live,
             (ev_valid_q && (ev_q.ev == EV_CHUNK_DONE) && !ev_stray_retire) |-> rd_busy)
  `HN_ASSERT_HANDSHAKE(a_ctx_hs, prp_ctx_valid_o, prp_ctx_ready_i, prp_ctx_o)
  `HN_ASSERT(a_inval_no_overflow, inval_push |-> (32'(inval_count) < INVAL_DEPTH))
  `HN_COVER(c_inval, inval_sel && prp_ctx_ready_i)
  `HN_COVER(c_late_start, ev_start_stray)
  `HN_ASSERT(a_chunk_no_overflow, ev_chunk_inc |-> (rd_chunks != '1))
  `HN_ASSERT(a_chunk_no_underflow, ev_chunk_dec |-> (rd_chunks != '0))
  `HN_ASSERT(a_join_once, ev_join |-> (rd_busy && (rd_done == (ev_q.ev == EV_CHUNK_DONE))))
  `HN_ASSERT(
      a_drop_no_chunks,
      (ev_valid_q && ev_q.ev inside {EV_IMMEDIATE, EV_BE_DROP, EV_MBOX_DROP}) |-> (rd_busy && rd_chunks == '0))
  `HN_ASSERT(a_dispatch_live, be_fire |-> busy_q[be_out_tag[TIDX_W-1:0]])
  `HN_ASSERT(a_mbox_live, mb_fire |-> busy_q[mb_out_tag[TIDX_W-1:0]])

  // Aborts
  `HN_ASSERT(
      a_ack_outstanding,
      (ev_valid_q && ev_q.ev == EV_ABORT_ACK && ev_q.whole) |-> abort_out_q[ev_q.func[FIDX_W-1:0]])
  `HN_ASSERT(a_ack_tag_outstanding,
             (ev_valid_q && ev_q.ev == EV_ABORT_ACK && !ev_q.whole) |-> rd_abort)
  `HN_ASSERT(a_gen_rsp_next, (gen_chk_valid_i && gen_chk_ready_o) |=> gen_chk_rsp_valid_o)

  `HN_COVER(c_stray_cpl, ev_stray)
  `HN_COVER(c_cpl_waits_chunk, ev_valid_q && (ev_q.ev == EV_BE_CPL) && ev_set_done && !ev_join)
  `HN_COVER(c_free_waits_abort, ev_set_fwait)
  `HN_COVER(c_reclaim, ev_valid_q && ev_q.ev == EV_SWEEP && ev_evt_push)
  `HN_COVER(c_timeout, ev_set_tout)
  /* verilator lint_on SYNCASYNCNET */

endmodule
