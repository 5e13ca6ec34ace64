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
    input  evt_ack_t         evt_ack_i,
    input  logic             evt_ack_valid_i,
    output logic             evt_ack_ready_o,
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

  localparam int unsigned XFER_DEPTH = 4;
  localparam int unsigned STRAY_DEPTH = 2;
  localparam int unsigned EVT_DEPTH = 4;
  localparam int unsigned ABT_DEPTH = 4;
  localparam int unsigned INVAL_DEPTH = 4;
  localparam int unsigned FL_W = TAG_W + GEN_W;

  // ==========================================================================
  // Free list
  // ==========================================================================
  // Each entry carries the generation with the tag, so the landing reads no
  // per-tag state

  logic            fl_ready;
  logic            fl_push;
  logic [FL_W-1:0] fl_push_entry;
  logic            fl_pop;
  logic [FL_W-1:0] fl_entry;
  tag_t            fl_tag;
  gen_t            fl_gen;
  logic            fl_valid;

  hn_cmd_tracker_tagq #(
      .DEPTH(NUM_TAGS),
      .FILL (1'b1),
      .WIDTH(FL_W)
  ) u_free_list (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ready_o(fl_ready),
      .push_i (fl_push),
      .tag_i  (fl_push_entry),
      .pop_i  (fl_pop),
      .tag_o  (fl_entry),
      .valid_o(fl_valid)
  );

  assign fl_tag = fl_entry[TAG_W-1:0];
  assign fl_gen = fl_entry[FL_W-1:TAG_W];

  // ==========================================================================
  // Per-tag state
  // ==========================================================================

  logic           init_done;
  logic           enable;
  logic           rd_en;
  tag_t           rd_tag;
  trk_word_t      rd_word;
  logic           wr_we;
  tag_t           wr_tag;
  trk_word_t      wr_word;
  logic           probe_re;
  tag_t           probe_tag;
  trk_sweep_row_t probe_row;
  logic           scan_re;
  tag_t           scan_tag;
  trk_scan_row_t  scan_row;
  logic           chk_re;
  trk_gen_row_t   chk_row;

  // Both the RAM clear and the free list fill take NUM_TAGS cycles
  assign enable = fl_ready && init_done;
  assign chk_re = gen_chk_valid_i && enable;

  hn_cmd_tracker_state #(
      .NUM_TAGS(NUM_TAGS)
  ) u_state (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_o(init_done),
      .rd_en_i    (rd_en),
      .rd_tag_i   (rd_tag),
      .rd_word_o  (rd_word),
      .we_i       (wr_we),
      .wr_tag_i   (wr_tag),
      .wr_word_i  (wr_word),
      .sweep_re_i (probe_re),
      .sweep_tag_i(probe_tag),
      .sweep_row_o(probe_row),
      .scan_re_i  (scan_re),
      .scan_tag_i (scan_tag),
      .scan_row_o (scan_row),
      .chk_re_i   (chk_re),
      .chk_tag_i  (gen_chk_i.tag),
      .chk_row_o  (chk_row)
  );

  // ==========================================================================
  // Landing and dispatch
  // ==========================================================================

  logic land_fire;
  logic land_admin;
  logic land_aer;
  logic land_imm;
  logic be_fire;
  logic be_ev_valid;
  logic be_ev_take;
  tag_t be_out_tag;
  logic mb_fire;
  logic mb_ev_valid;
  logic mb_ev_take;
  tag_t mb_out_tag;
  logic imm_valid;
  tag_t imm_tag;
  logic imm_take;
  logic be_drop_valid;
  tag_t be_drop_tag;
  logic be_drop_take;
  logic mb_drop_valid;
  tag_t mb_drop_tag;
  logic mb_drop_take;
  logic be_out_valid;
  func_t be_out_func;
  logic mb_out_valid;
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
      .tag_ready_i    (enable && fl_valid),
      .tag_i          (fl_tag),
      .gen_i          (fl_gen),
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
      .be_ev_valid_o  (be_ev_valid),
      .be_ev_take_i   (be_ev_take),
      .be_out_valid_o (be_out_valid),
      .be_out_tag_o   (be_out_tag),
      .be_out_func_o  (be_out_func),
      .mb_fire_o      (mb_fire),
      .mb_ev_valid_o  (mb_ev_valid),
      .mb_ev_take_i   (mb_ev_take),
      .mb_out_valid_o (mb_out_valid),
      .mb_out_tag_o   (mb_out_tag),
      .mb_out_func_o  (mb_out_func),
      .idle_o         (disp_idle)
  );

  // ==========================================================================
  // Input buffers
  // ==========================================================================

  be_xfer_t  buf_xfer;
  logic      buf_xfer_valid;
  logic      buf_xfer_take;
  be_cpl_t   buf_cpl;
  logic      buf_cpl_valid;
  logic      buf_cpl_take;
  be_abort_t buf_ack;
  logic      buf_ack_valid;
  logic      buf_ack_take;
  fw_cpl_t   buf_fw_cpl;
  logic      buf_fw_cpl_valid;
  logic      buf_fw_cpl_take;
  logic      fw_cpl_finish;
  evt_ack_t  buf_evt_ack;
  logic      buf_evt_ack_valid;
  logic      buf_evt_ack_take;
  logic      inbuf_empty;

  hn_cmd_tracker_inbuf u_inbuf (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .enable_i            (enable),
      .be_xfer_i           (be_xfer_i),
      .be_xfer_valid_i     (be_xfer_valid_i),
      .be_xfer_ready_o     (be_xfer_ready_o),
      .be_cpl_i            (be_cpl_i),
      .be_cpl_valid_i      (be_cpl_valid_i),
      .be_cpl_ready_o      (be_cpl_ready_o),
      .be_abort_ack_i      (be_abort_ack_i),
      .be_abort_ack_valid_i(be_abort_ack_valid_i),
      .be_abort_ack_ready_o(be_abort_ack_ready_o),
      .fw_cpl_i            (fw_cpl_i),
      .fw_cpl_valid_i      (fw_cpl_valid_i),
      .fw_cpl_ready_o      (fw_cpl_ready_o),
      .evt_ack_i           (evt_ack_i),
      .evt_ack_valid_i     (evt_ack_valid_i),
      .evt_ack_ready_o     (evt_ack_ready_o),
      .xfer_o              (buf_xfer),
      .xfer_valid_o        (buf_xfer_valid),
      .xfer_take_i         (buf_xfer_take),
      .cpl_o               (buf_cpl),
      .cpl_valid_o         (buf_cpl_valid),
      .cpl_take_i          (buf_cpl_take),
      .ack_o               (buf_ack),
      .ack_valid_o         (buf_ack_valid),
      .ack_take_i          (buf_ack_take),
      .fw_cpl_o            (buf_fw_cpl),
      .fw_cpl_valid_o      (buf_fw_cpl_valid),
      .fw_cpl_take_i       (buf_fw_cpl_take),
      .fw_cpl_finish_i     (fw_cpl_finish),
      .evt_ack_o           (buf_evt_ack),
      .evt_ack_valid_o     (buf_evt_ack_valid),
      .evt_ack_take_i      (buf_evt_ack_take),
      .empty_o             (inbuf_empty)
  );

  // ==========================================================================
  // Event pipeline
  // ==========================================================================

  logic                      need_valid;
  tag_t                      need_tag;
  logic                      need_take;
  logic                      tout_valid;
  tag_t                      tout_tag;
  gen_t                      tout_gen;
  logic                      tout_take;
  logic       [NUM_FUNC-1:0] abort_out;
  logic       [NUM_FUNC-1:0] reclaim_mask;
  logic       [NUM_FUNC-1:0] release_mask;
  logic       [         2:0] evt_count;
  logic       [         2:0] abt_count;
  logic       [         2:0] inval_count;
  logic       [         2:0] xfer_count;
  logic       [         2:0] stray_used;
  logic                      dec_valid;
  trk_event_t                dec_ev;
  logic                      stray_retire;
  logic                      wr_valid;
  logic                      wr_is_fw_cpl;
  func_t                     wr_func;
  logic                      wr_admin;
  gen_t                      wr_next_gen;
  status_t                   wr_status;
  logic       [        31:0] wr_dw0;
  be_xfer_t                  wr_xfer;
  logic                      wr_free;
  logic                      wr_push;
  logic                      wr_inval;
  logic                      wr_quar_inc;
  logic                      wr_quar_dec;
  logic                      wr_join;
  logic                      wr_sts_we;
  logic                      wr_xfer_push;
  logic                      wr_xfer_failed;
  logic                      wr_stray;
  logic                      wr_aer_hold;
  logic                      wr_aer_unhold;
  logic                      wr_func_abort;
  logic                      wr_func_ack;
  func_t                     wr_ev_func;
  be_abort_t                 abt_head;
  logic                      abt_empty;
  logic                      abt_pop;

  hn_cmd_tracker_event #(
      .EVT_DEPTH  (EVT_DEPTH),
      .ABT_DEPTH  (ABT_DEPTH),
      .INVAL_DEPTH(INVAL_DEPTH),
      .XFER_DEPTH (XFER_DEPTH),
      .STRAY_DEPTH(STRAY_DEPTH)
  ) u_event (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .enable_i            (enable),
      .alloc_i             (land_fire),
      .alloc_tag_i         (fl_tag),
      .alloc_gen_i         (fl_gen),
      .alloc_func_i        (sqe_i.func),
      .alloc_admin_i       (land_admin),
      .alloc_aer_i         (land_aer),
      .alloc_imm_i         (land_imm),
      .be_disp_valid_i     (be_ev_valid),
      .be_disp_tag_i       (be_out_tag),
      .be_disp_take_o      (be_ev_take),
      .mb_disp_valid_i     (mb_ev_valid),
      .mb_disp_tag_i       (mb_out_tag),
      .mb_disp_take_o      (mb_ev_take),
      .be_cpl_i            (buf_cpl),
      .be_cpl_valid_i      (buf_cpl_valid),
      .be_cpl_ready_o      (buf_cpl_take),
      .fw_cpl_i            (buf_fw_cpl),
      .fw_cpl_valid_i      (buf_fw_cpl_valid),
      .fw_cpl_ready_o      (buf_fw_cpl_take),
      .chunk_start_tag_i   (chunk_start_tag_i),
      .chunk_start_valid_i (chunk_start_valid_i),
      .chunk_start_ready_o (chunk_start_ready_o),
      .chunk_done_i        (chunk_done_i),
      .chunk_done_valid_i  (chunk_done_valid_i),
      .chunk_done_ready_o  (chunk_done_ready_o),
      .tag_free_i          (tag_free_i),
      .tag_free_valid_i    (tag_free_valid_i),
      .tag_free_ready_o    (tag_free_ready_o),
      .be_abort_ack_i      (buf_ack),
      .be_abort_ack_valid_i(buf_ack_valid),
      .be_abort_ack_ready_o(buf_ack_take),
      .fw_abort_i          (fw_abort_i),
      .fw_abort_valid_i    (fw_abort_valid_i),
      .fw_abort_ready_o    (fw_abort_ready_o),
      .be_xfer_i           (buf_xfer),
      .be_xfer_valid_i     (buf_xfer_valid),
      .be_xfer_ready_o     (buf_xfer_take),
      .evt_ack_i           (buf_evt_ack),
      .evt_ack_valid_i     (buf_evt_ack_valid),
      .evt_ack_ready_o     (buf_evt_ack_take),
      .imm_valid_i         (imm_valid),
      .imm_tag_i           (imm_tag),
      .imm_take_o          (imm_take),
      .be_drop_valid_i     (be_drop_valid),
      .be_drop_tag_i       (be_drop_tag),
      .be_drop_take_o      (be_drop_take),
      .mb_drop_valid_i     (mb_drop_valid),
      .mb_drop_tag_i       (mb_drop_tag),
      .mb_drop_take_o      (mb_drop_take),
      .sweep_valid_i       (need_valid),
      .sweep_tag_i         (need_tag),
      .sweep_take_o        (need_take),
      .tout_valid_i        (tout_valid),
      .tout_tag_i          (tout_tag),
      .tout_gen_i          (tout_gen),
      .tout_take_o         (tout_take),
      .evt_count_i         (evt_count),
      .abt_count_i         (abt_count),
      .inval_count_i       (inval_count),
      .xfer_count_i        (xfer_count),
      .stray_used_i        (stray_used),
      .rd_en_o             (rd_en),
      .rd_tag_o            (rd_tag),
      .dec_valid_o         (dec_valid),
      .dec_o               (dec_ev)
  );

  hn_cmd_tracker_decide #(
      .NUM_FUNC (NUM_FUNC),
      .EVT_DEPTH(EVT_DEPTH),
      .ABT_DEPTH(ABT_DEPTH)
  ) u_decide (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dec_valid_i     (dec_valid),
      .dec_i           (dec_ev),
      .ram_word_i      (rd_word),
      .stray_retire_i  (stray_retire),
      .abort_out_i     (abort_out),
      .reclaim_mask_i  (reclaim_mask),
      .release_mask_i  (release_mask),
      .wr_valid_o      (wr_valid),
      .wr_tag_o        (wr_tag),
      .we_o            (wr_we),
      .wr_word_o       (wr_word),
      .wr_is_fw_cpl_o  (wr_is_fw_cpl),
      .wr_func_o       (wr_func),
      .wr_admin_o      (wr_admin),
      .wr_next_gen_o   (wr_next_gen),
      .wr_status_o     (wr_status),
      .wr_dw0_o        (wr_dw0),
      .wr_xfer_o       (wr_xfer),
      .wr_free_o       (wr_free),
      .wr_push_o       (wr_push),
      .wr_inval_o      (wr_inval),
      .wr_quar_inc_o   (wr_quar_inc),
      .wr_quar_dec_o   (wr_quar_dec),
      .wr_join_o       (wr_join),
      .wr_sts_we_o     (wr_sts_we),
      .wr_xfer_push_o  (wr_xfer_push),
      .wr_xfer_failed_o(wr_xfer_failed),
      .wr_stray_o      (wr_stray),
      .wr_aer_hold_o   (wr_aer_hold),
      .wr_aer_unhold_o (wr_aer_unhold),
      .wr_func_abort_o (wr_func_abort),
      .wr_func_ack_o   (wr_func_ack),
      .wr_ev_func_o    (wr_ev_func),
      .evt_o           (evt_o),
      .evt_valid_o     (evt_valid_o),
      .evt_ready_i     (evt_ready_i),
      .evt_count_o     (evt_count),
      .abt_head_o      (abt_head),
      .abt_empty_o     (abt_empty),
      .abt_pop_i       (abt_pop),
      .abt_count_o     (abt_count)
  );

  // A freed tag returns with the generation its free gave it, and a released
  // quarantined tag with the one it already has
  assign fl_push       = wr_push;
  assign fl_push_entry = {wr_word.row.gen, wr_tag};

  // ==========================================================================
  // Fence, aborts and sweep
  // ==========================================================================

  logic [NUM_FUNC-1:0] func_empty;
  logic [NUM_FUNC-1:0] func_pending;
  logic [NUM_FUNC-1:0] func_reclaim;
  logic                sweep_idle;

  hn_cmd_tracker_sweep #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAGS(NUM_TAGS)
  ) u_sweep (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable),
      .func_fence_i    (func_fence_i),
      .fence_o         (fence_q),
      .func_empty_i    (func_empty),
      .func_pending_o  (func_pending),
      .func_reclaim_o  (func_reclaim),
      .be_out_valid_i  (be_out_valid),
      .be_wait_i       (be_ev_valid),
      .be_out_tag_i    (be_out_tag),
      .be_out_func_i   (be_out_func),
      .mb_out_valid_i  (mb_out_valid),
      .mb_wait_i       (mb_ev_valid),
      .mb_out_tag_i    (mb_out_tag),
      .mb_out_func_i   (mb_out_func),
      .dec_valid_i     (dec_valid),
      .dec_tag_i       (dec_ev.tag),
      .wr_valid_i      (wr_valid),
      .wr_tag_i        (wr_tag),
      .wr_func_i       (wr_ev_func),
      .wr_func_abort_i (wr_func_abort),
      .wr_func_ack_i   (wr_func_ack),
      .abort_out_o     (abort_out),
      .reclaim_mask_o  (reclaim_mask),
      .release_mask_o  (release_mask),
      .probe_re_o      (probe_re),
      .probe_tag_o     (probe_tag),
      .probe_row_i     (probe_row),
      .need_valid_o    (need_valid),
      .need_tag_o      (need_tag),
      .need_take_i     (need_take),
      .abt_head_i      (abt_head),
      .abt_empty_i     (abt_empty),
      .abt_pop_o       (abt_pop),
      .be_abort_o      (be_abort_o),
      .be_abort_valid_o(be_abort_valid_o),
      .be_abort_ready_i(be_abort_ready_i),
      .idle_o          (sweep_idle)
  );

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
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .count_o     (xfer_count),
      .stray_used_o(stray_used),
      .push_i      (wr_xfer_push),
      .failed_i    (wr_xfer_failed),
      .xfer_i      (wr_xfer),
      .stray_i     (wr_stray),
      .stray_tag_i (wr_tag),
      .done_i      (dec_valid && (dec_ev.ev == TRK_EV_CHUNK_DONE)),
      .done_tag_i  (dec_ev.tag),
      .retire_o    (stray_retire),
      .xfer_o      (xfer_o),
      .xfer_valid_o(xfer_valid_o),
      .xfer_ready_i(xfer_ready_i),
      .empty_o     (xfer_empty)
  );

  // ==========================================================================
  // PRP context invalidation
  // ==========================================================================
  // A freed admin tag gets a context with the next generation and no PRPs, so
  // the PRP engine refuses a late firmware transfer that still names the old
  // generation. A firmware completion and a reclaim send the same context at
  // once, because the command stops being live for firmware there. The
  // invalidation goes ahead of the next landing's context unless that context
  // is already being presented.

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
  logic   [$clog2(INVAL_DEPTH+1)-1:0] inval_fill;
  logic                               inval_pop;

  assign inval_push  = (wr_free && wr_admin) || wr_inval;
  assign inval_in    = '{tag: wr_tag, gen: wr_next_gen, func: wr_func};
  assign inval_count = 3'(inval_fill);

  // The fullness flag is not needed beside the count
  /* verilator lint_off PINCONNECTEMPTY */
  hn_fifo #(
      .DEPTH(INVAL_DEPTH),
      .WIDTH($bits(inval_t))
  ) u_inval_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (inval_push),
      .data_i (inval_in),
      .pop_i  (inval_pop),
      .data_o (inval_head),
      .empty_o(inval_empty),
      .full_o (),
      .count_o(inval_fill)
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

  // A firmware completion ends once the PRP engine has taken its context,
  // counted in pops of the invalidation FIFO from the push of that context
  logic                             fw_wait_q;
  logic [$clog2(INVAL_DEPTH+1)-1:0] fw_wait_left_q;

  assign inval_pop = inval_sel && prp_ctx_ready_i;
  assign fw_cpl_finish = (wr_is_fw_cpl && !wr_inval)
                       || (fw_wait_q && inval_pop && (fw_wait_left_q == $bits(
      fw_wait_left_q
  )'(1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_wait_q      <= 1'b0;
      fw_wait_left_q <= '0;
    end else begin
      if (wr_is_fw_cpl && wr_inval) begin
        fw_wait_q      <= 1'b1;
        fw_wait_left_q <= inval_fill + 1'b1 - $bits(inval_fill)'(inval_pop);
      end else if (fw_wait_q && inval_pop) begin
        fw_wait_left_q <= fw_wait_left_q - 1'b1;
        if (fw_wait_left_q == $bits(fw_wait_left_q)'(1)) begin
          fw_wait_q <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Records, completion build and timeout scan
  // ==========================================================================

  logic  join_busy;
  logic  tout_busy;
  logic  sq_dec;
  slot_t sq_dec_slot;

  hn_cmd_tracker_join #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAGS(NUM_TAGS)
  ) u_join (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable),
      .rec_we_i      (land_fire),
      .rec_tag_i     (fl_tag),
      .rec_func_i    (sqe_i.func),
      .rec_slot_i    (sqe_i.slot),
      .rec_qid_i     (sqe_i.qid),
      .rec_cid_i     (sqe_i.sqe[31:16]),
      .sts_we_i      (wr_sts_we),
      .sts_tag_i     (wr_tag),
      .sts_status_i  (wr_status),
      .sts_dw0_i     (wr_dw0),
      .join_i        (wr_join),
      .join_tag_i    (wr_tag),
      .join_lstat_i  (wr_word.row.lstat),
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
      .scan_re_o     (scan_re),
      .scan_tag_o    (scan_tag),
      .scan_row_i    (scan_row),
      .tout_valid_o  (tout_valid),
      .tout_tag_o    (tout_tag),
      .tout_gen_o    (tout_gen),
      .tout_take_i   (tout_take),
      .tout_busy_o   (tout_busy)
  );

  // ==========================================================================
  // Counts, room and busy
  // ==========================================================================

  logic timed_busy;
  logic drain_busy;

  hn_cmd_tracker_count #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_VQ  (NUM_VQ),
      .NUM_TAGS(NUM_TAGS)
  ) u_count (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ready_i          (enable),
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
      .free_i           (wr_free),
      .free_func_i      (wr_func),
      .aer_hold_i       (wr_aer_hold),
      .aer_hold_func_i  (wr_func),
      .aer_unhold_i     (wr_aer_unhold),
      .aer_unhold_func_i(wr_func),
      .sq_dec_i         (sq_dec),
      .sq_dec_slot_i    (sq_dec_slot),
      .quar_inc_i       (wr_quar_inc),
      .quar_dec_i       (wr_quar_dec),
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

  // The answer is formed from the generation copy in the cycle after the
  // check. The copy returns a row written in the cycle of the check, so a
  // generation moved in cycle n fails a check made in cycle n or later.
  logic gen_rsp_q;
  gen_t gen_q;

  assign gen_chk_ready_o = enable;
  assign tag_cfg_ready_o = enable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_rsp_q <= 1'b0;
      gen_q     <= '0;
    end else begin
      gen_rsp_q <= chk_re;
      if (chk_re) begin
        gen_q <= gen_chk_i.gen;
      end
    end
  end

  assign gen_chk_ok_o = gen_rsp_q && chk_row.busy && (chk_row.gen == gen_q) && !chk_row.done;
  assign gen_chk_rsp_valid_o = gen_rsp_q;

  // ==========================================================================
  // Idle
  // ==========================================================================
  // Idle means no event, landing, dispatch, build, abort, sweep or response
  // is pending. Tags held by the back end or firmware do not keep the unit
  // awake, because their completions wake it, except that the timeout clock
  // must run while a timed command is outstanding.

  assign idle_o = enable && inbuf_empty && !dec_valid && !wr_valid && disp_idle && xfer_empty
                && inval_empty
                && !join_busy && !tout_busy && !evt_valid_o && abt_empty && sweep_idle
                && !gen_rsp_q && !drain_busy && ((timeout_i == '0) || !timed_busy);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_KNOWN(a_room_known, func_room_o)
  `HN_ASSERT_HANDSHAKE(a_ctx_hs, prp_ctx_valid_o, prp_ctx_ready_i, prp_ctx_o)
  `HN_ASSERT(a_inval_no_overflow, inval_push |-> (32'(inval_fill) < INVAL_DEPTH))
  `HN_ASSERT(a_fw_wait_one, (wr_is_fw_cpl && wr_inval) |-> !fw_wait_q)
  `HN_COVER(c_inval, inval_sel && prp_ctx_ready_i)
  `HN_ASSERT(a_gen_rsp_next, (gen_chk_valid_i && gen_chk_ready_o) |=> gen_chk_rsp_valid_o)
  `HN_ASSERT(a_fill_with_clear, fl_ready == init_done)
  `HN_COVER(c_gen_chk_on_write,
            chk_re && wr_we && (wr_tag == gen_chk_i.tag) && (wr_word.row.gen != gen_chk_i.gen))
  /* verilator lint_on SYNCASYNCNET */

endmodule
