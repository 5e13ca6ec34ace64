// ============================================================================
// hn_resource_mgr.sv : VQ and VI pools, maps and rule checks
// ============================================================================

`include "hn_assert.svh"

module hn_resource_mgr
  import hn_pkg::*;
#(
  parameter int unsigned NUM_FUNC = 64,
  parameter int unsigned VQ_FLEX  = 512,
  parameter int unsigned VI_FLEX  = 512
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  // Firmware commands
  input  rsc_cmd_t                    rsc_cmd_i,
  input  logic                        rsc_cmd_valid_i,
  output logic                        rsc_cmd_ready_o,
  output rsc_rsp_t                    rsc_rsp_o,
  output logic                        rsc_rsp_valid_o,

  // Online and offline
  output online_req_t                 online_req_o,
  output logic                        online_valid_o,
  input  logic                        online_ready_i,
  input  logic                        online_done_i,
  input  logic        [NUM_FUNC-1:0]  func_online_i,
  input  logic                        pf_alloc_apply_i,

  // VQ map lookup, response one cycle after acceptance
  input  map_req_t                    vq_req_i,
  input  logic                        vq_req_valid_i,
  output logic                        vq_req_ready_o,
  output map_rsp_t                    vq_rsp_o,

  // VI map lookup for queue creation
  input  map_req_t                    vi_req_i,
  input  logic                        vi_req_valid_i,
  output logic                        vi_req_ready_o,
  output map_rsp_t                    vi_rsp_o,

  // VI map lookup for MSI-X BAR accesses
  input  map_req_t                    msix_vi_req_i,
  input  logic                        msix_vi_req_valid_i,
  output logic                        msix_vi_req_ready_o,
  output map_rsp_t                    msix_vi_rsp_o,

  // New VI slot, entry to be masked and cleared
  output slot_t                       vi_init_slot_o,
  output logic                        vi_init_valid_o,
  input  logic                        vi_init_ready_i,

  output logic                        ready_o
);

endmodule
