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

    // Dispatch places given back to the fetch unit
    output disp_free_t disp_free_o,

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
    output prp_ctx_t                   prp_ctx_o,
    output logic                       prp_ctx_valid_o,
    input  logic                       prp_ctx_ready_i,
    output logic        [NUM_TAGS-1:0] tag_live_o,
    input  be_xfer_t                   be_xfer_i,
    input  logic                       be_xfer_valid_i,
    output logic                       be_xfer_ready_o,
    output logic        [NUM_FUNC-1:0] be_xfer_room_o,
    input  logic                       room_free_i,
    input  func_t                      room_free_func_i,
    input  logic                       room_free_stray_i,
    output trk_xfer_t                  xfer_o,
    output logic                       xfer_valid_o,
    input  logic                       xfer_ready_i,
    input  tag_t                       chunk_start_tag_i,
    input  logic                       chunk_start_valid_i,
    output logic                       chunk_start_ready_o,
    input  chunk_done_t                chunk_done_i,
    input  logic                       chunk_done_valid_i,
    output logic                       chunk_done_ready_o,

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
  localparam int unsigned STRAY_DEPTH = 3;
  localparam int unsigned EVT_DEPTH = 4;
  localparam int unsigned ABT_DEPTH = 4;
  localparam int unsigned INVAL_DEPTH = 4;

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
  tag_t           fl_tag;
  gen_t           fl_gen;
  logic           fl_valid;
  logic           gen_busy;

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
      .disp_free_o    (disp_free_o),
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
  // Event pipeline
  // ==========================================================================

  logic                      fw_cpl_finish;
  logic                      inbuf_empty;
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
      .be_fire_i           (be_fire),
      .be_fire_tag_i       (be_out_tag),
      .be_cpl_i            (be_cpl_i),
      .be_cpl_valid_i      (be_cpl_valid_i),
      .be_cpl_ready_o      (be_cpl_ready_o),
      .fw_cpl_i            (fw_cpl_i),
      .fw_cpl_valid_i      (fw_cpl_valid_i),
      .fw_cpl_ready_o      (fw_cpl_ready_o),
      .chunk_start_tag_i   (chunk_start_tag_i),
      .chunk_start_valid_i (chunk_start_valid_i),
      .chunk_start_ready_o (chunk_start_ready_o),
      .chunk_done_i        (chunk_done_i),
      .chunk_done_valid_i  (chunk_done_valid_i),
      .chunk_done_ready_o  (chunk_done_ready_o),
      .tag_free_i          (tag_free_i),
      .tag_free_valid_i    (tag_free_valid_i),
      .tag_free_ready_o    (tag_free_ready_o),
      .be_abort_ack_i      (be_abort_ack_i),
      .be_abort_ack_valid_i(be_abort_ack_valid_i),
      .be_abort_ack_ready_o(be_abort_ack_ready_o),
      .fw_abort_i          (fw_abort_i),
      .fw_abort_valid_i    (fw_abort_valid_i),
      .fw_abort_ready_o    (fw_abort_ready_o),
      .be_xfer_i           (be_xfer_i),
      .be_xfer_valid_i     (be_xfer_valid_i),
      .be_xfer_ready_o     (be_xfer_ready_o),
      .evt_ack_i           (evt_ack_i),
      .evt_ack_valid_i     (evt_ack_valid_i),
      .evt_ack_ready_o     (evt_ack_ready_o),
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
      .dec_o               (dec_ev),
      .fw_cpl_finish_i     (fw_cpl_finish),
      .inbuf_empty_o       (inbuf_empty)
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

  // ==========================================================================
  // Free list and generation check
  // ==========================================================================

  hn_cmd_tracker_gen #(
      .NUM_TAGS(NUM_TAGS)
  ) u_gen (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done),
      .enable_o           (enable),
      .pop_i              (land_fire),
      .tag_o              (fl_tag),
      .gen_o              (fl_gen),
      .valid_o            (fl_valid),
      .push_i             (wr_push),
      .wr_we_i            (wr_we),
      .wr_tag_i           (wr_tag),
      .wr_gen_i           (wr_word.row.gen),
      .gen_chk_i          (gen_chk_i),
      .gen_chk_valid_i    (gen_chk_valid_i),
      .gen_chk_ready_o    (gen_chk_ready_o),
      .gen_chk_ok_o       (gen_chk_ok_o),
      .gen_chk_rsp_valid_o(gen_chk_rsp_valid_o),
      .chk_re_o           (chk_re),
      .chk_row_i          (chk_row),
      .busy_o             (gen_busy)
  );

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
  // Transfer requests and contexts toward the PRP engine
  // ==========================================================================

  logic prp_empty;

  hn_cmd_tracker_prp #(
      .NUM_TAGS   (NUM_TAGS),
      .XFER_DEPTH (XFER_DEPTH),
      .STRAY_DEPTH(STRAY_DEPTH),
      .INVAL_DEPTH(INVAL_DEPTH)
  ) u_prp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .xfer_count_o    (xfer_count),
      .stray_used_o    (stray_used),
      .inval_count_o   (inval_count),
      .wr_tag_i        (wr_tag),
      .xfer_push_i     (wr_xfer_push),
      .xfer_failed_i   (wr_xfer_failed),
      .xfer_i          (wr_xfer),
      .stray_i         (wr_stray),
      .free_i          (wr_free),
      .admin_i         (wr_admin),
      .inval_i         (wr_inval),
      .fw_cpl_i        (wr_is_fw_cpl),
      .next_gen_i      (wr_next_gen),
      .func_i          (wr_func),
      .done_i          (dec_valid && (dec_ev.ev == TRK_EV_CHUNK_DONE) && (dec_ev.cstat != CHUNK_STRAY)),
      .done_tag_i      (dec_ev.tag),
      .retire_o        (stray_retire),
      .disp_ctx_i      (disp_ctx),
      .disp_ctx_valid_i(disp_ctx_valid),
      .disp_ctx_ready_o(disp_ctx_ready),
      .prp_ctx_o       (prp_ctx_o),
      .prp_ctx_valid_o (prp_ctx_valid_o),
      .prp_ctx_ready_i (prp_ctx_ready_i),
      .xfer_o          (xfer_o),
      .xfer_valid_o    (xfer_valid_o),
      .xfer_ready_i    (xfer_ready_i),
      .fw_cpl_finish_o (fw_cpl_finish),
      .tag_live_o      (tag_live_o),
      .empty_o         (prp_empty)
  );

  // ==========================================================================
  // Room per function at the back-end port
  // ==========================================================================

  logic room_idle;

  hn_cmd_tracker_room #(
      .NUM_FUNC(NUM_FUNC)
  ) u_room (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (enable),
      .port_valid_i(be_xfer_valid_i),
      .port_ready_i(be_xfer_ready_o),
      .attr_i      (wr_xfer_push && !wr_stray),
      .attr_func_i (wr_func),
      .stray_i     (wr_xfer_push && wr_stray),
      .free_i      (room_free_i),
      .free_func_i (room_free_func_i),
      .free_stray_i(room_free_stray_i),
      .room_o      (be_xfer_room_o),
      .idle_o      (room_idle)
  );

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
  // Tag limits
  // ==========================================================================

  assign tag_cfg_ready_o = enable;

  // ==========================================================================
  // Idle
  // ==========================================================================
  // Idle means no event, landing, dispatch, build, abort, sweep or response
  // is pending. Tags held by the back end or firmware do not keep the unit
  // awake, because their completions wake it, except that the timeout clock
  // must run while a timed command is outstanding. A held place of the
  // back-end port keeps it awake, because its free is a strobe.

  assign idle_o = enable && inbuf_empty && !dec_valid && !wr_valid && disp_idle && prp_empty
                && !join_busy && !tout_busy && !evt_valid_o && abt_empty && sweep_idle
                && !gen_busy && !drain_busy && room_idle && ((timeout_i == '0) || !timed_busy);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_KNOWN(a_room_known, func_room_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
