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
  input  logic                        clk_i,
  input  logic                        rst_ni,

  // Landed SQEs and reservations
  input  sqe_land_t                   sqe_i,
  input  logic                        sqe_valid_i,
  output logic                        sqe_ready_o,
  input  tag_rsv_t                    arb_rsv_i,
  input  logic                        arb_rsv_valid_i,
  output logic                        arb_rsv_ready_o,
  input  tag_rsv_t                    fetch_rel_i,
  input  logic                        fetch_rel_valid_i,
  output logic                        fetch_rel_ready_o,
  output logic        [NUM_FUNC-1:0]  func_room_o,
  output logic        [NUM_FUNC-1:0]  func_admin_room_o,

  // Function state
  input  logic        [NUM_FUNC-1:0]  func_fence_i,
  output logic        [NUM_FUNC-1:0]  trk_busy_o,
  output logic        [NUM_FUNC-1:0]  trk_drain_busy_o,

  // Back end
  output be_cmd_t                     be_cmd_o,
  output logic                        be_cmd_valid_o,
  input  logic                        be_cmd_ready_i,
  input  be_cpl_t                     be_cpl_i,
  input  logic                        be_cpl_valid_i,
  output logic                        be_cpl_ready_o,
  output be_abort_t                   be_abort_o,
  output logic                        be_abort_valid_o,
  input  logic                        be_abort_ready_i,
  input  be_abort_t                   be_abort_ack_i,
  input  logic                        be_abort_ack_valid_i,
  output logic                        be_abort_ack_ready_o,

  // Firmware
  output mbox_cmd_t                   mbox_o,
  output logic                        mbox_valid_o,
  input  logic                        mbox_ready_i,
  input  fw_cpl_t                     fw_cpl_i,
  input  logic                        fw_cpl_valid_i,
  output logic                        fw_cpl_ready_o,
  input  fw_abort_t                   fw_abort_i,
  input  logic                        fw_abort_valid_i,
  output logic                        fw_abort_ready_o,
  input  gen_chk_t                    gen_chk_i,
  input  logic                        gen_chk_valid_i,
  output logic                        gen_chk_ready_o,
  output logic                        gen_chk_ok_o,
  output logic                        gen_chk_rsp_valid_o,
  input  tag_cfg_t                    tag_cfg_i,
  input  logic                        tag_cfg_valid_i,
  output logic                        tag_cfg_ready_o,
  input  logic        [31:0]          timeout_i,

  // PRP contexts and chunks
  output prp_ctx_t                    prp_ctx_o,
  output logic                        prp_ctx_valid_o,
  input  logic                        prp_ctx_ready_i,
  input  tag_t                        chunk_start_tag_i,
  input  logic                        chunk_start_valid_i,
  output logic                        chunk_start_ready_o,
  input  chunk_done_t                 chunk_done_i,
  input  logic                        chunk_done_valid_i,
  output logic                        chunk_done_ready_o,

  // Completion engine
  output cpl_req_t                    cpl_o,
  output logic                        cpl_valid_o,
  input  logic                        cpl_ready_i,
  input  tag_t                        tag_free_i,
  input  logic                        tag_free_valid_i,
  output logic                        tag_free_ready_o,

  // SQ deletion drain
  input  slot_t                       sq_drain_slot_i,
  input  logic                        sq_drain_valid_i,
  output logic                        sq_drain_ready_o,
  output logic                        sq_drain_done_o,

  // Firmware events
  output fw_evt_t                     evt_o,
  output logic                        evt_valid_o,
  input  logic                        evt_ready_i,

  output logic                        idle_o
);

endmodule
