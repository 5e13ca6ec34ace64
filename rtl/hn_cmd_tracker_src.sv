// ============================================================================
// hn_cmd_tracker_src.sv : tracker input buffers and event select stage
// ============================================================================

`include "hn_assert.svh"

module hn_cmd_tracker_src
  import hn_pkg::*;
#(
    parameter int unsigned EVT_DEPTH   = 4,
    parameter int unsigned ABT_DEPTH   = 4,
    parameter int unsigned INVAL_DEPTH = 4,
    parameter int unsigned XFER_DEPTH  = 4,
    parameter int unsigned STRAY_DEPTH = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Allocation and dispatch events, taken ahead of the others
    input  logic  alloc_i,
    input  tag_t  alloc_tag_i,
    input  gen_t  alloc_gen_i,
    input  func_t alloc_func_i,
    input  logic  alloc_admin_i,
    input  logic  alloc_aer_i,
    input  logic  alloc_imm_i,
    input  logic  be_disp_valid_i,
    input  tag_t  be_disp_tag_i,
    output logic  be_disp_take_o,
    input  logic  mb_disp_valid_i,
    input  tag_t  mb_disp_tag_i,
    output logic  mb_disp_take_o,

    // Sources
    input  be_cpl_t     be_cpl_i,
    input  logic        be_cpl_valid_i,
    output logic        be_cpl_ready_o,
    input  fw_cpl_t     fw_cpl_i,
    input  logic        fw_cpl_valid_i,
    output logic        fw_cpl_ready_o,
    input  tag_t        chunk_start_tag_i,
    input  logic        chunk_start_valid_i,
    output logic        chunk_start_ready_o,
    input  chunk_done_t chunk_done_i,
    input  logic        chunk_done_valid_i,
    output logic        chunk_done_ready_o,
    input  tag_t        tag_free_i,
    input  logic        tag_free_valid_i,
    output logic        tag_free_ready_o,
    input  be_abort_t   be_abort_ack_i,
    input  logic        be_abort_ack_valid_i,
    output logic        be_abort_ack_ready_o,
    input  fw_abort_t   fw_abort_i,
    input  logic        fw_abort_valid_i,
    output logic        fw_abort_ready_o,
    input  be_xfer_t    be_xfer_i,
    input  logic        be_xfer_valid_i,
    output logic        be_xfer_ready_o,
    input  evt_ack_t    evt_ack_i,
    input  logic        evt_ack_valid_i,
    output logic        evt_ack_ready_o,
    input  logic        imm_valid_i,
    input  tag_t        imm_tag_i,
    output logic        imm_take_o,
    input  logic        be_drop_valid_i,
    input  tag_t        be_drop_tag_i,
    output logic        be_drop_take_o,
    input  logic        mb_drop_valid_i,
    input  tag_t        mb_drop_tag_i,
    output logic        mb_drop_take_o,
    input  logic        sweep_valid_i,
    input  tag_t        sweep_tag_i,
    output logic        sweep_take_o,
    input  logic        tout_valid_i,
    input  tag_t        tout_tag_i,
    input  gen_t        tout_gen_i,
    output logic        tout_take_o,

    // Fill of the queues behind the write stage
    input logic [2:0] evt_count_i,
    input logic [2:0] abt_count_i,
    input logic [2:0] inval_count_i,
    input logic [2:0] xfer_count_i,
    input logic [2:0] stray_used_i,

    // Select stage read and decide stage register
    output logic       rd_en_o,
    output tag_t       rd_tag_o,
    output logic       dec_valid_o,
    output trk_event_t dec_o,

    // Input buffers
    input  logic fw_cpl_finish_i,
    output logic inbuf_empty_o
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
  evt_ack_t  buf_evt_ack;
  logic      buf_evt_ack_valid;
  logic      buf_evt_ack_take;

  hn_cmd_tracker_inbuf u_inbuf (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .enable_i            (enable_i),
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
      .fw_cpl_finish_i     (fw_cpl_finish_i),
      .evt_ack_o           (buf_evt_ack),
      .evt_ack_valid_o     (buf_evt_ack_valid),
      .evt_ack_take_i      (buf_evt_ack_take),
      .empty_o             (inbuf_empty_o)
  );

  // ==========================================================================
  // Event select stage
  // ==========================================================================

  hn_cmd_tracker_event #(
      .EVT_DEPTH  (EVT_DEPTH),
      .ABT_DEPTH  (ABT_DEPTH),
      .INVAL_DEPTH(INVAL_DEPTH),
      .XFER_DEPTH (XFER_DEPTH),
      .STRAY_DEPTH(STRAY_DEPTH)
  ) u_event (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .enable_i            (enable_i),
      .alloc_i             (alloc_i),
      .alloc_tag_i         (alloc_tag_i),
      .alloc_gen_i         (alloc_gen_i),
      .alloc_func_i        (alloc_func_i),
      .alloc_admin_i       (alloc_admin_i),
      .alloc_aer_i         (alloc_aer_i),
      .alloc_imm_i         (alloc_imm_i),
      .be_disp_valid_i     (be_disp_valid_i),
      .be_disp_tag_i       (be_disp_tag_i),
      .be_disp_take_o      (be_disp_take_o),
      .mb_disp_valid_i     (mb_disp_valid_i),
      .mb_disp_tag_i       (mb_disp_tag_i),
      .mb_disp_take_o      (mb_disp_take_o),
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
      .imm_valid_i         (imm_valid_i),
      .imm_tag_i           (imm_tag_i),
      .imm_take_o          (imm_take_o),
      .be_drop_valid_i     (be_drop_valid_i),
      .be_drop_tag_i       (be_drop_tag_i),
      .be_drop_take_o      (be_drop_take_o),
      .mb_drop_valid_i     (mb_drop_valid_i),
      .mb_drop_tag_i       (mb_drop_tag_i),
      .mb_drop_take_o      (mb_drop_take_o),
      .sweep_valid_i       (sweep_valid_i),
      .sweep_tag_i         (sweep_tag_i),
      .sweep_take_o        (sweep_take_o),
      .tout_valid_i        (tout_valid_i),
      .tout_tag_i          (tout_tag_i),
      .tout_gen_i          (tout_gen_i),
      .tout_take_o         (tout_take_o),
      .evt_count_i         (evt_count_i),
      .abt_count_i         (abt_count_i),
      .inval_count_i       (inval_count_i),
      .xfer_count_i        (xfer_count_i),
      .stray_used_i        (stray_used_i),
      .rd_en_o             (rd_en_o),
      .rd_tag_o            (rd_tag_o),
      .dec_valid_o         (dec_valid_o),
      .dec_o               (dec_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(
      a_idle_buffers_quiet,
      inbuf_empty_o |-> !(buf_xfer_valid || buf_cpl_valid || buf_ack_valid || buf_evt_ack_valid))
  /* verilator lint_on SYNCASYNCNET */

endmodule
