// ============================================================================
// hn_nvme_fe.sv : SR-IOV NVMe controller front end top level
// ============================================================================

`include "hn_assert.svh"

module hn_nvme_fe
  import hn_pkg::*;
#(
  parameter int unsigned NUM_VF   = 63,
  parameter int unsigned VQ_FLEX  = 512,
  parameter int unsigned VI_FLEX  = 512,
  parameter int unsigned NUM_TAGS = 1024,
  parameter int unsigned DSTRD    = 0,
  localparam int unsigned NUM_FUNC = NUM_VF + 1
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           test_en_i,

  // Host slave
  input  logic        [S_ID_W-1:0]       s_axi_awid_i,
  input  logic        [S_ADDR_W-1:0]     s_axi_awaddr_i,
  input  logic        [7:0]              s_axi_awlen_i,
  input  logic        [2:0]              s_axi_awsize_i,
  input  logic        [1:0]              s_axi_awburst_i,
  input  logic        [S_USER_W-1:0]     s_axi_awuser_i,
  input  logic                           s_axi_awvalid_i,
  output logic                           s_axi_awready_o,
  input  logic        [DATA_W-1:0]       s_axi_wdata_i,
  input  logic        [STRB_W-1:0]       s_axi_wstrb_i,
  input  logic                           s_axi_wlast_i,
  input  logic                           s_axi_wvalid_i,
  output logic                           s_axi_wready_o,
  output logic        [S_ID_W-1:0]       s_axi_bid_o,
  output logic        [1:0]              s_axi_bresp_o,
  output logic                           s_axi_bvalid_o,
  input  logic                           s_axi_bready_i,
  input  logic        [S_ID_W-1:0]       s_axi_arid_i,
  input  logic        [S_ADDR_W-1:0]     s_axi_araddr_i,
  input  logic        [7:0]              s_axi_arlen_i,
  input  logic        [2:0]              s_axi_arsize_i,
  input  logic        [1:0]              s_axi_arburst_i,
  input  logic        [S_USER_W-1:0]     s_axi_aruser_i,
  input  logic                           s_axi_arvalid_i,
  output logic                           s_axi_arready_o,
  output logic        [S_ID_W-1:0]       s_axi_rid_o,
  output logic        [DATA_W-1:0]       s_axi_rdata_o,
  output logic        [1:0]              s_axi_rresp_o,
  output logic                           s_axi_rlast_o,
  output logic                           s_axi_rvalid_o,
  input  logic                           s_axi_rready_i,

  // Host master
  output logic        [M_ID_W-1:0]       m_axi_awid_o,
  output logic        [HADDR_W-1:0]      m_axi_awaddr_o,
  output logic        [7:0]              m_axi_awlen_o,
  output logic        [2:0]              m_axi_awsize_o,
  output logic        [1:0]              m_axi_awburst_o,
  output logic        [M_USER_W-1:0]     m_axi_awuser_o,
  output logic                           m_axi_awvalid_o,
  input  logic                           m_axi_awready_i,
  output logic        [DATA_W-1:0]       m_axi_wdata_o,
  output logic        [STRB_W-1:0]       m_axi_wstrb_o,
  output logic                           m_axi_wlast_o,
  output logic                           m_axi_wvalid_o,
  input  logic                           m_axi_wready_i,
  input  logic        [M_ID_W-1:0]       m_axi_bid_i,
  input  logic        [1:0]              m_axi_bresp_i,
  input  logic                           m_axi_bvalid_i,
  output logic                           m_axi_bready_o,
  output logic        [M_ID_W-1:0]       m_axi_arid_o,
  output logic        [HADDR_W-1:0]      m_axi_araddr_o,
  output logic        [7:0]              m_axi_arlen_o,
  output logic        [2:0]              m_axi_arsize_o,
  output logic        [1:0]              m_axi_arburst_o,
  output logic        [M_USER_W-1:0]     m_axi_aruser_o,
  output logic                           m_axi_arvalid_o,
  input  logic                           m_axi_arready_i,
  input  logic        [M_ID_W-1:0]       m_axi_rid_i,
  input  logic        [DATA_W-1:0]       m_axi_rdata_i,
  input  logic        [1:0]              m_axi_rresp_i,
  input  logic                           m_axi_rlast_i,
  input  logic                           m_axi_rvalid_i,
  output logic                           m_axi_rready_o,

  // MSI-X messages
  output logic                           msix_valid_o,
  input  logic                           msix_ready_i,
  output func_t                          msix_func_o,
  output logic        [63:0]             msix_addr_o,
  output logic        [31:0]             msix_data_o,

  // Configuration space state and FLR
  input  logic        [NUM_FUNC-1:0]     cfg_msix_enable_i,
  input  logic        [NUM_FUNC-1:0]     cfg_msix_fmask_i,
  input  logic        [NUM_FUNC-1:0]     flr_i,
  output logic        [NUM_FUNC-1:0]     flr_done_o,

  // Back end
  output be_cmd_t                        be_cmd_o,
  output logic                           be_cmd_valid_o,
  input  logic                           be_cmd_ready_i,
  input  be_xfer_t                       be_xfer_i,
  input  logic                           be_xfer_valid_i,
  output logic                           be_xfer_ready_o,
  output logic        [NUM_FUNC-1:0]     be_xfer_room_o,
  output buf_rd_t                        be_buf_rd_o,
  output logic                           be_buf_rd_valid_o,
  input  logic                           be_buf_rd_ready_i,
  input  logic        [DATA_W-1:0]       be_buf_rdata_i,
  input  logic                           be_buf_rdata_valid_i,
  output buf_wr_t                        be_buf_wr_o,
  output logic                           be_buf_wr_valid_o,
  input  logic                           be_buf_wr_ready_i,
  output xfer_done_t                     be_done_o,
  output logic                           be_done_valid_o,
  input  logic                           be_done_ready_i,
  input  be_cpl_t                        be_cpl_i,
  input  logic                           be_cpl_valid_i,
  output logic                           be_cpl_ready_o,
  output be_abort_t                      be_abort_o,
  output logic                           be_abort_valid_o,
  input  logic                           be_abort_ready_i,
  input  be_abort_t                      be_abort_ack_i,
  input  logic                           be_abort_ack_valid_i,
  output logic                           be_abort_ack_ready_o,

  // Firmware
  input  logic        [APB_ADDR_W-1:0]   apb_paddr_i,
  input  logic                           apb_psel_i,
  input  logic                           apb_penable_i,
  input  logic                           apb_pwrite_i,
  input  logic        [APB_DATA_W-1:0]   apb_pwdata_i,
  input  logic        [APB_DATA_W/8-1:0] apb_pstrb_i,
  input  logic        [2:0]              apb_pprot_i,
  output logic                           apb_pready_o,
  output logic        [APB_DATA_W-1:0]   apb_prdata_o,
  output logic                           apb_pslverr_o,
  output logic                           fw_irq_o
);

  // ==========================================================================
  // Build sizes
  // ==========================================================================

  localparam int unsigned NUM_VQ = PF_PRIV_VQ + VQ_FLEX;
  localparam int unsigned NUM_VI = PF_PRIV_VI + VI_FLEX;

  localparam int unsigned EVT_QCTX  = 0;
  localparam int unsigned EVT_CTRL  = 1;
  localparam int unsigned EVT_FETCH = 2;
  localparam int unsigned EVT_TRK   = 3;
  localparam int unsigned EVT_CPL   = 4;
  localparam int unsigned NUM_EVT_SRC = 5;

  // ==========================================================================
  // Nets between units
  // ==========================================================================

  // Function state
  logic          [NUM_FUNC-1:0]       func_fence;
  logic          [NUM_FUNC-1:0]       func_fetch_en;
  logic          [NUM_FUNC-1:0]       func_wrr;
  logic          [NUM_FUNC-1:0]       func_online;
  logic          [NUM_FUNC-1:0]       csts_rdy;
  logic          [NUM_FUNC-1:0]       csts_cfs;
  logic          [NUM_FUNC-1:0][1:0]  csts_shst;
  logic          [NUM_FUNC-1:0]       trk_busy;
  logic          [NUM_FUNC-1:0]       trk_drain_busy;
  logic          [NUM_FUNC-1:0]       dma_busy;
  logic          [NUM_FUNC-1:0]       func_room;
  logic          [NUM_FUNC-1:0]       func_admin_room;
  logic          [NUM_FUNC-1:0][4:0]  func_ps;

  // Register decode
  db_req_t                            db;
  logic                               db_valid;
  logic                               db_ready;
  logic                               db_wake;
  cc_evt_t                            cc_evt;
  logic                               cc_evt_valid;
  logic                               cc_evt_ready;
  func_t                              cc_replay_func;
  logic                               cc_replay_valid;
  logic                               cc_replay_ready;
  func_t                              regs_reset_func;
  logic                               regs_reset_valid;
  logic                               regs_reset_ready;
  msix_bar_req_t                      msix_bar_req;
  logic                               msix_bar_req_valid;
  logic                               msix_bar_req_ready;
  msix_bar_rsp_t                      msix_bar_rsp;
  logic                               msix_bar_rsp_valid;

  // Controller state
  qctl_req_t                          qctl;
  logic                               qctl_valid;
  logic                               qctl_ready;
  logic                               qctl_done;
  logic                               qctl_ok;
  func_t                              msix_reset_func;
  logic                               msix_reset_valid;
  logic                               msix_reset_ready;
  online_req_t                        online_req;
  logic                               online_valid;
  logic                               online_ready;
  logic                               online_done;
  logic                               pf_alloc_apply;
  logic                               shn_ack_valid;
  func_t                              shn_ack_func;
  logic                               fatal_fetch_valid;
  func_t                              fatal_fetch_func;
  logic                               fatal_cpl_valid;
  func_t                              fatal_cpl_func;

  // Resource manager
  rsc_cmd_t                           rsc_cmd;
  logic                               rsc_cmd_valid;
  logic                               rsc_cmd_ready;
  rsc_rsp_t                           rsc_rsp;
  logic                               rsc_rsp_valid;
  map_req_t                           vq_req;
  logic                               vq_req_valid;
  logic                               vq_req_ready;
  map_rsp_t                           vq_rsp;
  map_req_t                           qctx_vi_req;
  logic                               qctx_vi_req_valid;
  logic                               qctx_vi_req_ready;
  map_rsp_t                           qctx_vi_rsp;
  map_req_t                           msix_vi_req;
  logic                               msix_vi_req_valid;
  logic                               msix_vi_req_ready;
  map_rsp_t                           msix_vi_rsp;
  slot_t                              vi_init_slot;
  logic                               vi_init_valid;
  logic                               vi_init_ready;

  // Queue contexts
  sq_tail_evt_t                       sq_tail;
  logic                               sq_tail_valid;
  logic                               sq_tail_ready;
  cq_head_evt_t                       cq_head;
  logic                               cq_head_valid;
  logic                               cq_head_ready;
  qevt_t                              qevt;
  logic                               qevt_valid;
  logic                               qevt_ready;
  qcmd_t                              qcmd;
  logic                               qcmd_valid;
  logic                               qcmd_ready;
  status_t                            qcmd_status;
  logic                               qcmd_done;
  slot_t                              unlinked_slot;
  logic                               unlinked_valid;
  slot_t                              sq_drain_slot;
  logic                               sq_drain_valid;
  logic                               sq_drain_ready;
  logic                               sq_drain_done;
  logic                               qctx_idle;

  // Arbiter and fetch
  grant_t                             grant;
  logic                               grant_valid;
  logic                               grant_ready;
  tag_rsv_t                           arb_rsv;
  logic                               arb_rsv_valid;
  logic                               arb_rsv_ready;
  tag_rsv_t                           fetch_rel;
  cq_ref_t                            fetch_rel_cq;
  logic                               fetch_rel_charged;
  logic                               fetch_rel_valid;
  logic                               fetch_rel_ready;
  cq_charge_t                         cq_charge;
  logic                               cq_charge_valid;
  logic                               cq_charge_ready;
  sqe_land_t                          sqe_land;
  logic                               sqe_land_valid;
  logic                               sqe_land_ready;
  slot_t                              chead_rd_slot;
  qptr_t                              chead_rd;
  arb_cfg_t                           arb_cfg;
  logic                               arb_cfg_valid;
  logic                               arb_cfg_ready;

  // Tracker
  mbox_cmd_t                          mbox;
  logic                               mbox_valid;
  logic                               mbox_ready;
  fw_cpl_t                            fw_cpl;
  logic                               fw_cpl_valid;
  logic                               fw_cpl_ready;
  fw_abort_t                          fw_abort;
  logic                               fw_abort_valid;
  logic                               fw_abort_ready;
  evt_ack_t                           evt_ack;
  logic                               evt_ack_valid;
  logic                               evt_ack_ready;
  gen_chk_t                           gen_chk;
  logic                               gen_chk_valid;
  logic                               gen_chk_ready;
  logic                               gen_chk_ok;
  logic                               gen_chk_rsp_valid;
  tag_cfg_t                           tag_cfg;
  logic                               tag_cfg_valid;
  logic                               tag_cfg_ready;
  logic          [31:0]               timeout;
  logic          [FETCH_LIMIT_W-1:0]  cfg_fetch_func_limit;
  logic          [FETCH_LIMIT_W-1:0]  cfg_fetch_sq_limit;
  logic          [ READ_LIMIT_W-1:0]  cfg_read_func_limit;
  logic          [NUM_FUNC-1:0]       fetch_room;
  fetch_slot_t   [FETCH_SLOTS-1:0]    fetch_slot_sq;
  prp_ctx_t                           prp_ctx;
  logic                               prp_ctx_valid;
  logic                               prp_ctx_ready;
  logic          [NUM_TAGS-1:0]       tag_live;
  tag_t                               chunk_start_tag;
  logic                               chunk_start_valid;
  logic                               chunk_start_ready;
  chunk_done_t                        chunk_done;
  logic                               chunk_done_valid;
  logic                               chunk_done_ready;
  cpl_req_t                           cpl_req;
  logic                               cpl_req_valid;
  logic                               cpl_req_ready;
  tag_t                               tag_free;
  logic                               tag_free_valid;
  logic                               tag_free_ready;

  // PRP engine and data mover
  trk_xfer_t                          trk_xfer;
  logic                               trk_xfer_valid;
  logic                               trk_xfer_ready;
  fw_xfer_t                           fw_xfer;
  logic                               fw_xfer_valid;
  logic                               fw_xfer_ready;
  logic                               fw_xfer_refused;
  seg_t                               seg;
  logic                               seg_valid;
  logic                               seg_ready;
  logic                               prp_room_free;
  logic                               prp_room_free_stray;
  func_t                              prp_room_free_func;
  xfer_done_t                         fw_done;
  logic                               fw_done_valid;
  logic                               fw_done_ready;

  // Completion and MSI-X
  vec_evt_t                           vec;
  logic                               vec_valid;
  logic                               vec_ready;
  coal_cfg_t                          coal_cfg;
  logic                               coal_cfg_valid;
  logic                               coal_cfg_ready;
  park_cap_cfg_t                      park_cap_cfg;
  logic                               park_cap_cfg_valid;
  logic                               park_cap_cfg_ready;
  cq_ref_t       [NUM_VQ-1:0]         sq_cq;
  cq_room_t      [NUM_VQ-1:0]         cq_room;
  slot_t                              cq_wake;
  logic                               cq_wake_valid;
  logic                               cq_wake_ready;
  coal_vec_cfg_t                      coal_vec_cfg;
  logic                               coal_vec_cfg_valid;
  logic                               coal_vec_cfg_ready;

  // Power
  pwr_cfg_t                           pwr_cfg;
  ps_cfg_t                            ps_cfg;
  logic                               ps_cfg_valid;
  logic                               ps_cfg_ready;
  logic          [NUM_GATED-1:0]      unit_idle;
  logic          [NUM_GATED-1:0]      unit_wake;
  logic          [NUM_GATED-1:0]      unit_en;
  logic          [NUM_GATED-1:0]      unit_clk;
  logic          [NUM_CTX_BANKS-1:0]  bank_en;
  logic          [NUM_FUNC-1:0]       func_db;

  // Firmware events
  fw_evt_t       [NUM_EVT_SRC-1:0]    evt;
  logic          [NUM_EVT_SRC-1:0]    evt_valid;
  logic          [NUM_EVT_SRC-1:0]    evt_ready;

  // Host master channels per unit
  axi_a_t                             fetch_ar;
  logic                               fetch_ar_valid;
  logic                               fetch_ar_ready;
  axi_r_t                             fetch_r;
  logic                               fetch_r_valid;
  logic                               fetch_r_ready;
  axi_a_t                             prp_ar;
  logic                               prp_ar_valid;
  logic                               prp_ar_ready;
  axi_r_t                             prp_r;
  logic                               prp_r_valid;
  logic                               prp_r_ready;
  axi_a_t                             dm_ar;
  logic                               dm_ar_valid;
  logic                               dm_ar_ready;
  axi_r_t                             dm_r;
  logic                               dm_r_valid;
  logic                               dm_r_ready;
  axi_a_t                             dm_aw;
  logic                               dm_aw_valid;
  logic                               dm_aw_ready;
  axi_w_t                             dm_w;
  logic                               dm_w_valid;
  logic                               dm_w_ready;
  axi_b_t                             dm_b;
  logic                               dm_b_valid;
  logic                               dm_b_ready;
  logic                               dm_rd_credit;
  func_t                              dm_rd_credit_func;
  axi_a_t                             cpl_aw;
  logic                               cpl_aw_valid;
  logic                               cpl_aw_ready;
  axi_w_t                             cpl_w;
  logic                               cpl_w_valid;
  logic                               cpl_w_ready;
  axi_b_t                             cpl_b;
  logic                               cpl_b_valid;
  logic                               cpl_b_ready;

  // ==========================================================================
  // Clock gates
  // ==========================================================================

  for (genvar u = 0; u < NUM_GATED; u++) begin : g_unit_gate
    hn_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (unit_en[u]),
      .test_en_i(test_en_i),
      .clk_o    (unit_clk[u])
    );
  end

  // ==========================================================================
  // Handshakes across a clock enable
  // ==========================================================================
  // A gated unit sees no transfer while its clock is stopped: every ready it
  // drives and every valid it drives is qualified by its enable below, so a
  // held flop can never be taken twice. Names ending in _u are the unit side.

  logic arb_idle;
  logic out_of_reset_q;
  logic en_fetch;
  logic en_trk;
  logic en_prp;
  logic en_dm;
  logic en_cpl;
  logic en_msix;

  // Back-end inputs go straight into gated units, whose readies can be high
  // while the block is held in reset, so they are held low until the first
  // clock edge after reset. Each unit keeps them low while it initializes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign en_fetch = unit_en[UNIT_FETCH] | test_en_i;
  assign en_trk   = unit_en[UNIT_TRK] | test_en_i;
  assign en_prp   = unit_en[UNIT_PRP] | test_en_i;
  assign en_dm    = unit_en[UNIT_DM] | test_en_i;
  assign en_cpl   = unit_en[UNIT_CPL] | test_en_i;
  assign en_msix  = unit_en[UNIT_MSIX] | test_en_i;

  // Arbiter and fetch side
  logic sq_tail_ready_u;
  logic qevt_ready_arb_u;
  logic qevt_ready_fetch_u;
  logic qevt_ready_cpl_u;
  logic arb_cfg_ready_u;
  logic grant_valid_u;
  logic arb_rsv_valid_u;
  logic cq_charge_valid_u;
  logic unlinked_valid_u;
  logic fetch_ar_valid_u;
  logic fetch_r_ready_u;
  logic sqe_land_valid_u;
  logic fetch_rel_valid_u;
  logic fatal_fetch_valid_u;
  logic evt_fetch_valid_u;
  logic evt_fetch_ready_u;

  assign sq_tail_ready     = sq_tail_ready_u & en_fetch;
  assign arb_cfg_ready     = arb_cfg_ready_u & en_fetch;
  assign grant_valid       = grant_valid_u;
  assign arb_rsv_valid     = arb_rsv_valid_u & en_fetch;
  assign cq_charge_valid   = cq_charge_valid_u & en_fetch;
  assign unlinked_valid    = unlinked_valid_u & en_fetch;
  assign fetch_ar_valid    = fetch_ar_valid_u & en_fetch;
  assign fetch_r_ready     = fetch_r_ready_u & en_fetch;
  assign sqe_land_valid    = sqe_land_valid_u & en_fetch;
  assign fetch_rel_valid   = fetch_rel_valid_u & en_fetch;
  assign fatal_fetch_valid = fatal_fetch_valid_u & en_fetch;
  assign evt_valid[EVT_FETCH] = evt_fetch_valid_u & en_fetch;
  assign evt_fetch_ready_u = evt_ready[EVT_FETCH];

  // Dispatch places and destination room of the fetch unit
  dest_room_t dest_room;
  disp_free_t disp_free_u;
  disp_free_t disp_free;

  assign disp_free = en_trk ? disp_free_u : '0;

  // Context broadcast is taken only when every consumer takes it
  assign qevt_ready = qevt_ready_arb_u & qevt_ready_fetch_u & en_fetch
                    & qevt_ready_cpl_u & en_cpl;

  // Tracker side
  logic sqe_land_ready_u;
  logic arb_rsv_ready_u;
  logic fetch_rel_ready_u;
  logic be_cmd_valid_u;
  logic be_cpl_ready_u;
  logic be_abort_valid_u;
  logic be_abort_ack_ready_u;
  logic mbox_valid_u;
  logic fw_cpl_ready_u;
  logic fw_abort_ready_u;
  logic evt_ack_ready_u;
  logic gen_chk_ready_u;
  logic gen_chk_rsp_valid_u;
  logic tag_cfg_ready_u;
  logic prp_ctx_valid_u;
  logic chunk_start_ready_u;
  logic chunk_done_ready_u;
  logic cpl_req_valid_u;
  logic tag_free_ready_u;
  logic sq_drain_ready_u;
  logic sq_drain_done_u;
  logic evt_trk_valid_u;
  logic be_xfer_ready_u;
  logic [NUM_FUNC-1:0] be_xfer_room_u;
  logic trk_xfer_valid_u;

  assign sqe_land_ready    = sqe_land_ready_u & en_trk;
  assign arb_rsv_ready     = arb_rsv_ready_u & en_trk;
  // The tracker and the completion engine take a given-back reservation together
  assign fetch_rel_ready   = fetch_rel_ready_u & en_trk & en_cpl;
  assign be_cmd_valid_o    = be_cmd_valid_u & en_trk;
  assign be_cpl_ready_o    = be_cpl_ready_u & en_trk & out_of_reset_q;
  assign be_abort_valid_o  = be_abort_valid_u & en_trk;
  assign be_abort_ack_ready_o = be_abort_ack_ready_u & en_trk & out_of_reset_q;
  assign mbox_valid        = mbox_valid_u & en_trk;
  assign fw_cpl_ready      = fw_cpl_ready_u & en_trk;
  assign fw_abort_ready    = fw_abort_ready_u & en_trk;
  assign evt_ack_ready     = evt_ack_ready_u & en_trk;
  assign gen_chk_ready     = gen_chk_ready_u & en_trk;
  assign gen_chk_rsp_valid = gen_chk_rsp_valid_u & en_trk;
  // The completion engine takes a tag limit with the tracker, for the cap in force
  assign tag_cfg_ready     = tag_cfg_ready_u & en_trk & en_cpl;
  assign prp_ctx_valid     = prp_ctx_valid_u & en_trk;
  assign chunk_start_ready = chunk_start_ready_u & en_trk;
  assign chunk_done_ready  = chunk_done_ready_u & en_trk;
  // The completion engine sees a completion only while the fetch clock runs
  assign cpl_req_valid     = cpl_req_valid_u & en_trk & en_fetch;
  assign tag_free_ready    = tag_free_ready_u & en_trk;
  assign sq_drain_ready    = sq_drain_ready_u & en_trk;
  assign sq_drain_done     = sq_drain_done_u & en_trk;
  assign evt_valid[EVT_TRK] = evt_trk_valid_u & en_trk;
  assign be_xfer_ready_o   = be_xfer_ready_u & en_trk & out_of_reset_q;

  // The room bits are a register that holds while the tracker's clock is
  // stopped, and no count moves then. They are not masked by the enable,
  // because the back end's request is what wakes the tracker.
  assign be_xfer_room_o    = be_xfer_room_u & {NUM_FUNC{out_of_reset_q}};
  assign trk_xfer_valid    = trk_xfer_valid_u & en_trk;

  // PRP engine side
  logic prp_ctx_ready_u;
  logic trk_xfer_ready_u;
  logic fw_xfer_ready_u;
  logic fw_xfer_refused_u;
  logic prp_ar_valid_u;
  logic prp_r_ready_u;
  logic chunk_start_valid_u;
  logic seg_valid_u;
  logic  room_free;
  func_t room_free_func;
  logic  room_free_stray;
  logic  dm_credit;

  assign prp_ctx_ready     = prp_ctx_ready_u & en_prp;
  assign trk_xfer_ready    = trk_xfer_ready_u & en_prp;
  assign fw_xfer_ready     = fw_xfer_ready_u & en_prp;
  assign fw_xfer_refused   = fw_xfer_refused_u & en_prp;
  assign prp_ar_valid      = prp_ar_valid_u & en_prp;
  assign prp_r_ready       = prp_r_ready_u & en_prp;
  assign chunk_start_valid = chunk_start_valid_u & en_prp;
  assign seg_valid         = seg_valid_u & en_prp;

  // Data mover side
  logic seg_ready_u;
  logic dm_ar_valid_u;
  logic dm_r_ready_u;
  logic dm_aw_valid_u;
  logic dm_w_valid_u;
  logic dm_b_ready_u;
  logic be_buf_rd_valid_u;
  logic be_buf_wr_valid_u;
  logic be_done_valid_u;
  logic fw_done_valid_u;
  logic chunk_done_valid_u;

  assign seg_ready         = seg_ready_u & en_dm;
  assign dm_ar_valid       = dm_ar_valid_u & en_dm;
  assign dm_r_ready        = dm_r_ready_u & en_dm;
  assign dm_aw_valid       = dm_aw_valid_u & en_dm;
  assign dm_w_valid        = dm_w_valid_u & en_dm;
  assign dm_b_ready        = dm_b_ready_u & en_dm;
  assign be_buf_rd_valid_o = be_buf_rd_valid_u & en_dm;
  assign be_buf_wr_valid_o = be_buf_wr_valid_u & en_dm;
  assign be_done_valid_o   = be_done_valid_u & en_dm;
  assign fw_done_valid     = fw_done_valid_u & en_dm;
  assign chunk_done_valid  = chunk_done_valid_u & en_dm;

  // Completion engine side
  logic cpl_req_ready_u;
  logic cq_head_ready_u;
  logic cpl_aw_valid_u;
  logic cpl_w_valid_u;
  logic cpl_b_ready_u;
  logic tag_free_valid_u;
  logic vec_valid_u;
  logic coal_cfg_ready_u;
  logic park_cap_cfg_ready_u;
  logic cq_charge_ready_u;
  logic coal_vec_cfg_ready_u;
  logic cq_wake_valid_u;
  logic cq_wake_ready_u;
  logic fatal_cpl_valid_u;
  logic evt_cpl_valid_u;

  // A completion is taken only while the fetch clock runs, because the fetch
  // unit's read register returns its consumed head in the next cycle
  assign cpl_req_ready      = cpl_req_ready_u & en_cpl & en_fetch;
  assign cq_head_ready      = cq_head_ready_u & en_cpl;
  assign cpl_aw_valid       = cpl_aw_valid_u & en_cpl;
  assign cpl_w_valid        = cpl_w_valid_u & en_cpl;
  assign cpl_b_ready        = cpl_b_ready_u & en_cpl;
  assign tag_free_valid     = tag_free_valid_u & en_cpl;
  assign vec_valid          = vec_valid_u & en_cpl;
  assign coal_cfg_ready     = coal_cfg_ready_u & en_cpl;
  assign park_cap_cfg_ready = park_cap_cfg_ready_u & en_cpl;
  assign cq_charge_ready    = cq_charge_ready_u & en_cpl;
  assign coal_vec_cfg_ready = coal_vec_cfg_ready_u & en_cpl;
  assign cq_wake_valid      = cq_wake_valid_u & en_cpl;
  assign cq_wake_ready      = cq_wake_ready_u & en_fetch;
  assign fatal_cpl_valid    = fatal_cpl_valid_u & en_cpl;
  assign evt_valid[EVT_CPL] = evt_cpl_valid_u & en_cpl;

  // MSI-X side
  logic msix_bar_req_ready_u;
  logic msix_bar_rsp_valid_u;
  logic msix_vi_req_valid_u;
  logic vi_init_ready_u;
  logic msix_reset_ready_u;
  logic vec_ready_u;
  logic msix_valid_u;

  assign msix_bar_req_ready = msix_bar_req_ready_u & en_msix;
  assign msix_bar_rsp_valid = msix_bar_rsp_valid_u & en_msix;
  assign msix_vi_req_valid  = msix_vi_req_valid_u & en_msix;
  assign vi_init_ready      = vi_init_ready_u & en_msix;
  assign msix_reset_ready   = msix_reset_ready_u & en_msix;
  assign vec_ready          = vec_ready_u & en_msix;
  assign msix_valid_o       = msix_valid_u & en_msix;

  // ==========================================================================
  // Wake sources
  // ==========================================================================
  // A gated unit is woken by any valid presented to it, and kept awake while
  // any function is fenced so that it can let go of that function's work.

  logic                any_fence;
  logic [NUM_FUNC-1:0] msix_enable_q;
  logic [NUM_FUNC-1:0] msix_fmask_q;
  logic                msix_cfg_change;

  assign any_fence = |func_fence;

  // A change of MSI-X Enable or Function Mask can release pending messages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msix_enable_q <= '0;
      msix_fmask_q  <= '0;
    end else begin
      msix_enable_q <= cfg_msix_enable_i;
      msix_fmask_q  <= cfg_msix_fmask_i;
    end
  end

  assign msix_cfg_change = |((msix_enable_q ^ cfg_msix_enable_i) | (msix_fmask_q ^ cfg_msix_fmask_i));

  assign unit_wake[UNIT_FETCH] = db_wake | sq_tail_valid | qevt_valid | arb_cfg_valid
                               | grant_valid_u | fetch_r_valid | cpl_req_valid_u
                               | cq_wake_valid_u | any_fence;
  assign unit_wake[UNIT_TRK]   = sqe_land_valid_u | arb_rsv_valid_u | fetch_rel_valid_u
                               | be_cpl_valid_i | be_xfer_valid_i | be_abort_ack_valid_i | fw_cpl_valid
                               | fw_abort_valid | gen_chk_valid | tag_cfg_valid | evt_ack_valid
                               | chunk_start_valid_u | chunk_done_valid_u
                               | tag_free_valid_u | sq_drain_valid | prp_room_free | any_fence;
  assign unit_wake[UNIT_PRP]   = prp_ctx_valid_u | trk_xfer_valid_u | fw_xfer_valid
                               | prp_r_valid | any_fence;
  assign unit_wake[UNIT_DM]    = seg_valid_u | dm_r_valid | dm_b_valid | be_buf_rdata_valid_i
                               | any_fence;
  assign unit_wake[UNIT_CPL]   = cpl_req_valid_u | cq_head_valid | qevt_valid
                               | coal_cfg_valid | coal_vec_cfg_valid | park_cap_cfg_valid
                               | cq_charge_valid_u | fetch_rel_valid_u | tag_cfg_valid
                               | cpl_b_valid | cq_wake_valid_u | any_fence;
  assign unit_wake[UNIT_MSIX]  = msix_bar_req_valid | vi_init_valid | msix_reset_valid
                               | vec_valid_u | msix_cfg_change | any_fence;

  // ==========================================================================
  // Always-on front
  // ==========================================================================

  hn_reg_decode #(
    .NUM_FUNC(NUM_FUNC),
    .DSTRD   (DSTRD)
  ) u_reg_decode (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .s_awid_i          (s_axi_awid_i),
    .s_awaddr_i        (s_axi_awaddr_i),
    .s_awlen_i         (s_axi_awlen_i),
    .s_awsize_i        (s_axi_awsize_i),
    .s_awburst_i       (s_axi_awburst_i),
    .s_awuser_i        (s_axi_awuser_i),
    .s_awvalid_i       (s_axi_awvalid_i),
    .s_awready_o       (s_axi_awready_o),
    .s_wdata_i         (s_axi_wdata_i),
    .s_wstrb_i         (s_axi_wstrb_i),
    .s_wlast_i         (s_axi_wlast_i),
    .s_wvalid_i        (s_axi_wvalid_i),
    .s_wready_o        (s_axi_wready_o),
    .s_bid_o           (s_axi_bid_o),
    .s_bresp_o         (s_axi_bresp_o),
    .s_bvalid_o        (s_axi_bvalid_o),
    .s_bready_i        (s_axi_bready_i),
    .s_arid_i          (s_axi_arid_i),
    .s_araddr_i        (s_axi_araddr_i),
    .s_arlen_i         (s_axi_arlen_i),
    .s_arsize_i        (s_axi_arsize_i),
    .s_arburst_i       (s_axi_arburst_i),
    .s_aruser_i        (s_axi_aruser_i),
    .s_arvalid_i       (s_axi_arvalid_i),
    .s_arready_o       (s_axi_arready_o),
    .s_rid_o           (s_axi_rid_o),
    .s_rdata_o         (s_axi_rdata_o),
    .s_rresp_o         (s_axi_rresp_o),
    .s_rlast_o         (s_axi_rlast_o),
    .s_rvalid_o        (s_axi_rvalid_o),
    .s_rready_i        (s_axi_rready_i),
    .db_o              (db),
    .db_valid_o        (db_valid),
    .db_ready_i        (db_ready),
    .db_wake_o         (db_wake),
    .cc_evt_o          (cc_evt),
    .cc_evt_valid_o    (cc_evt_valid),
    .cc_evt_ready_i    (cc_evt_ready),
    .cc_replay_func_i  (cc_replay_func),
    .cc_replay_valid_i (cc_replay_valid),
    .cc_replay_ready_o (cc_replay_ready),
    .csts_rdy_i        (csts_rdy),
    .csts_cfs_i        (csts_cfs),
    .csts_shst_i       (csts_shst),
    .regs_reset_func_i (regs_reset_func),
    .regs_reset_valid_i(regs_reset_valid),
    .regs_reset_ready_o(regs_reset_ready),
    .msix_req_o        (msix_bar_req),
    .msix_req_valid_o  (msix_bar_req_valid),
    .msix_req_ready_i  (msix_bar_req_ready),
    .msix_rsp_i        (msix_bar_rsp),
    .msix_rsp_valid_i  (msix_bar_rsp_valid)
  );

  hn_ctrl_state #(
    .NUM_FUNC(NUM_FUNC)
  ) u_ctrl_state (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cc_evt_i           (cc_evt),
    .cc_evt_valid_i     (cc_evt_valid),
    .cc_evt_ready_o     (cc_evt_ready),
    .cc_replay_func_o   (cc_replay_func),
    .cc_replay_valid_o  (cc_replay_valid),
    .cc_replay_ready_i  (cc_replay_ready),
    .csts_rdy_o         (csts_rdy),
    .csts_cfs_o         (csts_cfs),
    .csts_shst_o        (csts_shst),
    .regs_reset_func_o  (regs_reset_func),
    .regs_reset_valid_o (regs_reset_valid),
    .regs_reset_ready_i (regs_reset_ready),
    .flr_i              (flr_i),
    .flr_done_o         (flr_done_o),
    .func_fence_o       (func_fence),
    .func_fetch_en_o    (func_fetch_en),
    .func_wrr_o         (func_wrr),
    .func_online_o      (func_online),
    .fatal_fetch_valid_i(fatal_fetch_valid),
    .fatal_fetch_func_i (fatal_fetch_func),
    .fatal_cpl_valid_i  (fatal_cpl_valid),
    .fatal_cpl_func_i   (fatal_cpl_func),
    .trk_busy_i         (trk_busy),
    .trk_drain_busy_i   (trk_drain_busy),
    .dma_busy_i         (dma_busy),
    .qctl_o             (qctl),
    .qctl_valid_o       (qctl_valid),
    .qctl_ready_i       (qctl_ready),
    .qctl_done_i        (qctl_done),
    .qctl_ok_i          (qctl_ok),
    .msix_reset_func_o  (msix_reset_func),
    .msix_reset_valid_o (msix_reset_valid),
    .msix_reset_ready_i (msix_reset_ready),
    .online_req_i       (online_req),
    .online_valid_i     (online_valid),
    .online_ready_o     (online_ready),
    .online_done_o      (online_done),
    .pf_alloc_apply_o   (pf_alloc_apply),
    .shn_ack_valid_i    (shn_ack_valid),
    .shn_ack_func_i     (shn_ack_func),
    .evt_o              (evt[EVT_CTRL]),
    .evt_valid_o        (evt_valid[EVT_CTRL]),
    .evt_ready_i        (evt_ready[EVT_CTRL])
  );

  hn_resource_mgr #(
    .NUM_FUNC(NUM_FUNC),
    .VQ_FLEX (VQ_FLEX),
    .VI_FLEX (VI_FLEX)
  ) u_resource_mgr (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .rsc_cmd_i          (rsc_cmd),
    .rsc_cmd_valid_i    (rsc_cmd_valid),
    .rsc_cmd_ready_o    (rsc_cmd_ready),
    .rsc_rsp_o          (rsc_rsp),
    .rsc_rsp_valid_o    (rsc_rsp_valid),
    .online_req_o       (online_req),
    .online_valid_o     (online_valid),
    .online_ready_i     (online_ready),
    .online_done_i      (online_done),
    .func_online_i      (func_online),
    .pf_alloc_apply_i   (pf_alloc_apply),
    .vq_req_i           (vq_req),
    .vq_req_valid_i     (vq_req_valid),
    .vq_req_ready_o     (vq_req_ready),
    .vq_rsp_o           (vq_rsp),
    .vi_req_i           (qctx_vi_req),
    .vi_req_valid_i     (qctx_vi_req_valid),
    .vi_req_ready_o     (qctx_vi_req_ready),
    .vi_rsp_o           (qctx_vi_rsp),
    .msix_vi_req_i      (msix_vi_req),
    .msix_vi_req_valid_i(msix_vi_req_valid),
    .msix_vi_req_ready_o(msix_vi_req_ready),
    .msix_vi_rsp_o      (msix_vi_rsp),
    .vi_init_slot_o     (vi_init_slot),
    .vi_init_valid_o    (vi_init_valid),
    .vi_init_ready_i    (vi_init_ready)
  );

  hn_queue_ctx #(
    .NUM_FUNC(NUM_FUNC),
    .NUM_VQ  (NUM_VQ)
  ) u_queue_ctx (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .test_en_i           (test_en_i),
    .bank_en_i           (bank_en),
    .db_i                (db),
    .db_valid_i          (db_valid),
    .db_ready_o          (db_ready),
    .func_fence_i        (func_fence),
    .func_rdy_i          (csts_rdy),
    .vq_req_o            (vq_req),
    .vq_req_valid_o      (vq_req_valid),
    .vq_req_ready_i      (vq_req_ready),
    .vq_rsp_i            (vq_rsp),
    .vi_req_o            (qctx_vi_req),
    .vi_req_valid_o      (qctx_vi_req_valid),
    .vi_req_ready_i      (qctx_vi_req_ready),
    .vi_rsp_i            (qctx_vi_rsp),
    .sq_tail_o           (sq_tail),
    .sq_tail_valid_o     (sq_tail_valid),
    .sq_tail_ready_i     (sq_tail_ready),
    .cq_head_o           (cq_head),
    .cq_head_valid_o     (cq_head_valid),
    .cq_head_ready_i     (cq_head_ready),
    .qevt_o              (qevt),
    .qevt_valid_o        (qevt_valid),
    .qevt_ready_i        (qevt_ready),
    .qctl_i              (qctl),
    .qctl_valid_i        (qctl_valid),
    .qctl_ready_o        (qctl_ready),
    .qctl_done_o         (qctl_done),
    .qctl_ok_o           (qctl_ok),
    .qcmd_i              (qcmd),
    .qcmd_valid_i        (qcmd_valid),
    .qcmd_ready_o        (qcmd_ready),
    .qcmd_status_o       (qcmd_status),
    .qcmd_done_o         (qcmd_done),
    .arb_unlinked_slot_i (unlinked_slot),
    .arb_unlinked_valid_i(unlinked_valid),
    .sq_drain_slot_o     (sq_drain_slot),
    .sq_drain_valid_o    (sq_drain_valid),
    .sq_drain_ready_i    (sq_drain_ready),
    .sq_drain_done_i     (sq_drain_done),
    .evt_o               (evt[EVT_QCTX]),
    .evt_valid_o         (evt_valid[EVT_QCTX]),
    .evt_ready_i         (evt_ready[EVT_QCTX]),
    .idle_o              (qctx_idle)
  );

  hn_fw_regs #(
    .NUM_FUNC   (NUM_FUNC),
    .NUM_VQ     (NUM_VQ),
    .NUM_VI     (NUM_VI),
    .NUM_TAGS   (NUM_TAGS),
    .NUM_EVT_SRC(NUM_EVT_SRC)
  ) u_fw_regs (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .paddr_i             (apb_paddr_i),
    .psel_i              (apb_psel_i),
    .penable_i           (apb_penable_i),
    .pwrite_i            (apb_pwrite_i),
    .pwdata_i            (apb_pwdata_i),
    .pstrb_i             (apb_pstrb_i),
    .pprot_i             (apb_pprot_i),
    .pready_o            (apb_pready_o),
    .prdata_o            (apb_prdata_o),
    .pslverr_o           (apb_pslverr_o),
    .fw_irq_o            (fw_irq_o),
    .mbox_i              (mbox),
    .mbox_valid_i        (mbox_valid),
    .mbox_ready_o        (mbox_ready),
    .fw_cpl_o            (fw_cpl),
    .fw_cpl_valid_o      (fw_cpl_valid),
    .fw_cpl_ready_i      (fw_cpl_ready),
    .fw_abort_o          (fw_abort),
    .fw_abort_valid_o    (fw_abort_valid),
    .fw_abort_ready_i    (fw_abort_ready),
    .evt_ack_o           (evt_ack),
    .evt_ack_valid_o     (evt_ack_valid),
    .evt_ack_ready_i     (evt_ack_ready),
    .gen_chk_o           (gen_chk),
    .gen_chk_valid_o     (gen_chk_valid),
    .gen_chk_ready_i     (gen_chk_ready),
    .gen_chk_ok_i        (gen_chk_ok),
    .gen_chk_rsp_valid_i (gen_chk_rsp_valid),
    .fw_xfer_o           (fw_xfer),
    .fw_xfer_valid_o     (fw_xfer_valid),
    .fw_xfer_ready_i     (fw_xfer_ready),
    .fw_xfer_refused_i   (fw_xfer_refused),
    .fw_done_i           (fw_done),
    .fw_done_valid_i     (fw_done_valid),
    .fw_done_ready_o     (fw_done_ready),
    .rsc_cmd_o           (rsc_cmd),
    .rsc_cmd_valid_o     (rsc_cmd_valid),
    .rsc_cmd_ready_i     (rsc_cmd_ready),
    .rsc_rsp_i           (rsc_rsp),
    .rsc_rsp_valid_i     (rsc_rsp_valid),
    .qcmd_o              (qcmd),
    .qcmd_valid_o        (qcmd_valid),
    .qcmd_ready_i        (qcmd_ready),
    .qcmd_status_i       (qcmd_status),
    .qcmd_done_i         (qcmd_done),
    .arb_cfg_o           (arb_cfg),
    .arb_cfg_valid_o     (arb_cfg_valid),
    .arb_cfg_ready_i     (arb_cfg_ready),
    .tag_cfg_o           (tag_cfg),
    .tag_cfg_valid_o     (tag_cfg_valid),
    .tag_cfg_ready_i     (tag_cfg_ready),
    .timeout_o           (timeout),
    .cfg_fetch_func_limit_o(cfg_fetch_func_limit),
    .cfg_fetch_sq_limit_o(cfg_fetch_sq_limit),
    .cfg_read_func_limit_o(cfg_read_func_limit),
    .coal_cfg_o          (coal_cfg),
    .coal_cfg_valid_o    (coal_cfg_valid),
    .coal_cfg_ready_i    (coal_cfg_ready),
    .park_cap_cfg_o      (park_cap_cfg),
    .park_cap_cfg_valid_o(park_cap_cfg_valid),
    .park_cap_cfg_ready_i(park_cap_cfg_ready),
    .coal_vec_cfg_o      (coal_vec_cfg),
    .coal_vec_cfg_valid_o(coal_vec_cfg_valid),
    .coal_vec_cfg_ready_i(coal_vec_cfg_ready),
    .pwr_cfg_o           (pwr_cfg),
    .ps_cfg_o            (ps_cfg),
    .ps_cfg_valid_o      (ps_cfg_valid),
    .ps_cfg_ready_i      (ps_cfg_ready),
    .shn_ack_valid_o     (shn_ack_valid),
    .shn_ack_func_o      (shn_ack_func),
    .evt_i               (evt),
    .evt_valid_i         (evt_valid),
    .evt_ready_o         (evt_ready),
    .func_online_i       (func_online),
    .func_rdy_i          (csts_rdy),
    .func_ps_i           (func_ps)
  );

  // Doorbells seen per function, for the idle timers
  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      func_db[f] = db_valid && db_ready && (32'(db.func) == f);
    end
  end

  hn_power_mgr #(
    .NUM_FUNC(NUM_FUNC)
  ) u_power_mgr (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .unit_idle_i   (unit_idle),
    .unit_wake_i   (unit_wake),
    .db_wake_i     (db_wake),
    .qctx_idle_i   (qctx_idle),
    .qctx_wake_i   (db_valid | qctl_valid | qcmd_valid),
    .unit_en_o     (unit_en),
    .bank_en_o     (bank_en),
    .func_rdy_i    (csts_rdy),
    .func_db_i     (func_db),
    .pwr_cfg_i     (pwr_cfg),
    .ps_cfg_i      (ps_cfg),
    .ps_cfg_valid_i(ps_cfg_valid),
    .ps_cfg_ready_o(ps_cfg_ready),
    .func_ps_o     (func_ps)
  );

  hn_axi_master_mux #(
    .NUM_FUNC(NUM_FUNC)
  ) u_axi_master_mux (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .fetch_ar_i      (fetch_ar),
    .fetch_ar_valid_i(fetch_ar_valid),
    .fetch_ar_ready_o(fetch_ar_ready),
    .fetch_r_o       (fetch_r),
    .fetch_r_valid_o (fetch_r_valid),
    .fetch_r_ready_i (fetch_r_ready),
    .prp_ar_i        (prp_ar),
    .prp_ar_valid_i  (prp_ar_valid),
    .prp_ar_ready_o  (prp_ar_ready),
    .prp_r_o         (prp_r),
    .prp_r_valid_o   (prp_r_valid),
    .prp_r_ready_i   (prp_r_ready),
    .dm_ar_i         (dm_ar),
    .dm_ar_valid_i   (dm_ar_valid),
    .dm_ar_ready_o   (dm_ar_ready),
    .dm_r_o          (dm_r),
    .dm_r_valid_o    (dm_r_valid),
    .dm_r_ready_i    (dm_r_ready),
    .dm_aw_i         (dm_aw),
    .dm_aw_valid_i   (dm_aw_valid),
    .dm_aw_ready_o   (dm_aw_ready),
    .dm_w_i          (dm_w),
    .dm_w_valid_i    (dm_w_valid),
    .dm_w_ready_o    (dm_w_ready),
    .dm_b_o          (dm_b),
    .dm_b_valid_o    (dm_b_valid),
    .dm_b_ready_i    (dm_b_ready),
    .cpl_aw_i        (cpl_aw),
    .cpl_aw_valid_i  (cpl_aw_valid),
    .cpl_aw_ready_o  (cpl_aw_ready),
    .cpl_w_i         (cpl_w),
    .cpl_w_valid_i   (cpl_w_valid),
    .cpl_w_ready_o   (cpl_w_ready),
    .cpl_b_o         (cpl_b),
    .cpl_b_valid_o   (cpl_b_valid),
    .cpl_b_ready_i   (cpl_b_ready),
    .m_awid_o        (m_axi_awid_o),
    .m_awaddr_o      (m_axi_awaddr_o),
    .m_awlen_o       (m_axi_awlen_o),
    .m_awsize_o      (m_axi_awsize_o),
    .m_awburst_o     (m_axi_awburst_o),
    .m_awuser_o      (m_axi_awuser_o),
    .m_awvalid_o     (m_axi_awvalid_o),
    .m_awready_i     (m_axi_awready_i),
    .m_wdata_o       (m_axi_wdata_o),
    .m_wstrb_o       (m_axi_wstrb_o),
    .m_wlast_o       (m_axi_wlast_o),
    .m_wvalid_o      (m_axi_wvalid_o),
    .m_wready_i      (m_axi_wready_i),
    .m_bid_i         (m_axi_bid_i),
    .m_bresp_i       (m_axi_bresp_i),
    .m_bvalid_i      (m_axi_bvalid_i),
    .m_bready_o      (m_axi_bready_o),
    .m_arid_o        (m_axi_arid_o),
    .m_araddr_o      (m_axi_araddr_o),
    .m_arlen_o       (m_axi_arlen_o),
    .m_arsize_o      (m_axi_arsize_o),
    .m_arburst_o     (m_axi_arburst_o),
    .m_aruser_o      (m_axi_aruser_o),
    .m_arvalid_o     (m_axi_arvalid_o),
    .m_arready_i     (m_axi_arready_i),
    .m_rid_i         (m_axi_rid_i),
    .m_rdata_i       (m_axi_rdata_i),
    .m_rresp_i       (m_axi_rresp_i),
    .m_rlast_i       (m_axi_rlast_i),
    .m_rvalid_i      (m_axi_rvalid_i),
    .m_rready_o      (m_axi_rready_o),
    .func_fence_i    (func_fence),
    .dma_busy_o      (dma_busy)
  );

  // ==========================================================================
  // Gated command path
  // ==========================================================================

  hn_sq_arbiter #(
    .NUM_FUNC(NUM_FUNC),
    .NUM_VQ  (NUM_VQ)
  ) u_sq_arbiter (
    .clk_i          (unit_clk[UNIT_FETCH]),
    .rst_ni         (rst_ni),
    .tail_i         (sq_tail),
    .tail_valid_i   (sq_tail_valid),
    .tail_ready_o   (sq_tail_ready_u),
    .qevt_i         (qevt),
    .qevt_valid_i   (qevt_valid & qevt_ready),
    .qevt_ready_o   (qevt_ready_arb_u),
    .func_fetch_en_i(func_fetch_en),
    .func_wrr_i     (func_wrr),
    .func_room_i    (func_room),
    .func_admin_room_i(func_admin_room),
    .fetch_room_i   (fetch_room),
    .slot_sq_i      (fetch_slot_sq),
    .dest_room_i    (dest_room),
    .cfg_fetch_sq_limit_i(cfg_fetch_sq_limit),
    .arb_cfg_i      (arb_cfg),
    .arb_cfg_valid_i(arb_cfg_valid),
    .arb_cfg_ready_o(arb_cfg_ready_u),
    .grant_o        (grant),
    .grant_valid_o  (grant_valid_u),
    .grant_ready_i  (grant_ready),
    .rsv_o          (arb_rsv),
    .rsv_valid_o    (arb_rsv_valid_u),
    .rsv_ready_i    (arb_rsv_ready),
    .charge_o       (cq_charge),
    .charge_valid_o (cq_charge_valid_u),
    .charge_ready_i (cq_charge_ready),
    .unlinked_slot_o(unlinked_slot),
    .unlinked_valid_o(unlinked_valid_u),
    .sq_cq_i         (sq_cq),
    .cq_room_i       (cq_room),
    .cq_wake_i       (cq_wake),
    .cq_wake_valid_i (cq_wake_valid),
    .cq_wake_ready_o (cq_wake_ready_u),
    .idle_o         (arb_idle)
  );

  logic fetch_idle;

  hn_sq_fetch #(
    .NUM_FUNC(NUM_FUNC),
    .NUM_VQ  (NUM_VQ)
  ) u_sq_fetch (
    .clk_i          (unit_clk[UNIT_FETCH]),
    .rst_ni         (rst_ni),
    .grant_i        (grant),
    .grant_valid_i  (grant_valid),
    .grant_ready_o  (grant_ready),
    .qevt_i         (qevt),
    .qevt_valid_i   (qevt_valid & qevt_ready),
    .qevt_ready_o   (qevt_ready_fetch_u),
    .func_fence_i   (func_fence),
    .ar_o           (fetch_ar),
    .ar_valid_o     (fetch_ar_valid_u),
    .ar_ready_i     (fetch_ar_ready),
    .r_i            (fetch_r),
    .r_valid_i      (fetch_r_valid),
    .r_ready_o      (fetch_r_ready_u),
    .sqe_o          (sqe_land),
    .sqe_valid_o    (sqe_land_valid_u),
    .sqe_ready_i    (sqe_land_ready),
    .rsv_rel_o      (fetch_rel),
    .rsv_rel_cq_o   (fetch_rel_cq),
    .rsv_rel_charged_o(fetch_rel_charged),
    .rsv_rel_valid_o(fetch_rel_valid_u),
    .rsv_rel_ready_i(fetch_rel_ready),
    .chead_rd_slot_i(chead_rd_slot),
    .chead_rd_o     (chead_rd),
    .fatal_valid_o  (fatal_fetch_valid_u),
    .fatal_func_o   (fatal_fetch_func),
    .evt_o          (evt[EVT_FETCH]),
    .evt_valid_o    (evt_fetch_valid_u),
    .evt_ready_i    (evt_fetch_ready_u),
    .cfg_fetch_func_limit_i(cfg_fetch_func_limit),
    .fetch_room_o   (fetch_room),
    .slot_sq_o      (fetch_slot_sq),
    .dest_room_o    (dest_room),
    .disp_free_i    (disp_free),
    .idle_o         (fetch_idle)
  );

  hn_cmd_tracker #(
    .NUM_FUNC(NUM_FUNC),
    .NUM_VQ  (NUM_VQ),
    .NUM_TAGS(NUM_TAGS)
  ) u_cmd_tracker (
    .clk_i               (unit_clk[UNIT_TRK]),
    .rst_ni              (rst_ni),
    .sqe_i               (sqe_land),
    .sqe_valid_i         (sqe_land_valid),
    .sqe_ready_o         (sqe_land_ready_u),
    .arb_rsv_i           (arb_rsv),
    .arb_rsv_valid_i     (arb_rsv_valid),
    .arb_rsv_ready_o     (arb_rsv_ready_u),
    .fetch_rel_i         (fetch_rel),
    .fetch_rel_valid_i   (fetch_rel_valid & en_cpl),
    .fetch_rel_ready_o   (fetch_rel_ready_u),
    .func_room_o         (func_room),
    .func_admin_room_o   (func_admin_room),
    .disp_free_o         (disp_free_u),
    .func_fence_i        (func_fence),
    .trk_busy_o          (trk_busy),
    .trk_drain_busy_o    (trk_drain_busy),
    .be_cmd_o            (be_cmd_o),
    .be_cmd_valid_o      (be_cmd_valid_u),
    .be_cmd_ready_i      (be_cmd_ready_i),
    .be_cpl_i            (be_cpl_i),
    .be_cpl_valid_i      (be_cpl_valid_i),
    .be_cpl_ready_o      (be_cpl_ready_u),
    .be_abort_o          (be_abort_o),
    .be_abort_valid_o    (be_abort_valid_u),
    .be_abort_ready_i    (be_abort_ready_i),
    .be_abort_ack_i      (be_abort_ack_i),
    .be_abort_ack_valid_i(be_abort_ack_valid_i),
    .be_abort_ack_ready_o(be_abort_ack_ready_u),
    .mbox_o              (mbox),
    .mbox_valid_o        (mbox_valid_u),
    .mbox_ready_i        (mbox_ready),
    .fw_cpl_i            (fw_cpl),
    .fw_cpl_valid_i      (fw_cpl_valid),
    .fw_cpl_ready_o      (fw_cpl_ready_u),
    .fw_abort_i          (fw_abort),
    .fw_abort_valid_i    (fw_abort_valid),
    .fw_abort_ready_o    (fw_abort_ready_u),
    .evt_ack_i           (evt_ack),
    .evt_ack_valid_i     (evt_ack_valid),
    .evt_ack_ready_o     (evt_ack_ready_u),
    .gen_chk_i           (gen_chk),
    .gen_chk_valid_i     (gen_chk_valid),
    .gen_chk_ready_o     (gen_chk_ready_u),
    .gen_chk_ok_o        (gen_chk_ok),
    .gen_chk_rsp_valid_o (gen_chk_rsp_valid_u),
    .tag_cfg_i           (tag_cfg),
    .tag_cfg_valid_i     (tag_cfg_valid),
    .tag_cfg_ready_o     (tag_cfg_ready_u),
    .timeout_i           (timeout),
    .prp_ctx_o           (prp_ctx),
    .prp_ctx_valid_o     (prp_ctx_valid_u),
    .prp_ctx_ready_i     (prp_ctx_ready),
    .tag_live_o          (tag_live),
    .be_xfer_i           (be_xfer_i),
    .be_xfer_valid_i     (be_xfer_valid_i),
    .be_xfer_ready_o     (be_xfer_ready_u),
    .be_xfer_room_o      (be_xfer_room_u),
    .room_free_i         (prp_room_free),
    .room_free_func_i    (prp_room_free_func),
    .room_free_stray_i   (prp_room_free_stray),
    .xfer_o              (trk_xfer),
    .xfer_valid_o        (trk_xfer_valid_u),
    .xfer_ready_i        (trk_xfer_ready),
    .chunk_start_tag_i   (chunk_start_tag),
    .chunk_start_valid_i (chunk_start_valid),
    .chunk_start_ready_o (chunk_start_ready_u),
    .chunk_done_i        (chunk_done),
    .chunk_done_valid_i  (chunk_done_valid),
    .chunk_done_ready_o  (chunk_done_ready_u),
    .cpl_o               (cpl_req),
    .cpl_valid_o         (cpl_req_valid_u),
    .cpl_ready_i         (cpl_req_ready),
    .tag_free_i          (tag_free),
    .tag_free_valid_i    (tag_free_valid),
    .tag_free_ready_o    (tag_free_ready_u),
    .sq_drain_slot_i     (sq_drain_slot),
    .sq_drain_valid_i    (sq_drain_valid),
    .sq_drain_ready_o    (sq_drain_ready_u),
    .sq_drain_done_o     (sq_drain_done_u),
    .evt_o               (evt[EVT_TRK]),
    .evt_valid_o         (evt_trk_valid_u),
    .evt_ready_i         (evt_ready[EVT_TRK]),
    .idle_o              (unit_idle[UNIT_TRK])
  );

  hn_prp_engine #(
    .NUM_FUNC(NUM_FUNC),
    .NUM_TAGS(NUM_TAGS)
  ) u_prp_engine (
    .clk_i                (unit_clk[UNIT_PRP]),
    .rst_ni               (rst_ni),
    .ctx_i                (prp_ctx),
    .ctx_valid_i          (prp_ctx_valid),
    .ctx_ready_o          (prp_ctx_ready_u),
    .be_xfer_i            (trk_xfer),
    .be_xfer_valid_i      (trk_xfer_valid),
    .be_xfer_ready_o      (trk_xfer_ready_u),
    .fw_xfer_i            (fw_xfer),
    .fw_xfer_valid_i      (fw_xfer_valid),
    .fw_xfer_ready_o      (fw_xfer_ready_u),
    .fw_xfer_refused_o    (fw_xfer_refused_u),
    .tag_live_i           (tag_live),
    .func_fence_i         (func_fence),
    .ar_o                 (prp_ar),
    .ar_valid_o           (prp_ar_valid_u),
    .ar_ready_i           (prp_ar_ready),
    .r_i                  (prp_r),
    .r_valid_i            (prp_r_valid),
    .r_ready_o            (prp_r_ready_u),
    .chunk_start_tag_o    (chunk_start_tag),
    .chunk_start_valid_o  (chunk_start_valid_u),
    .chunk_start_ready_i  (chunk_start_ready),
    .seg_o                (seg),
    .seg_valid_o          (seg_valid_u),
    .seg_ready_i          (seg_ready),
    .room_free_o          (room_free),
    .room_free_func_o     (room_free_func),
    .room_free_stray_o    (room_free_stray),
    .rd_credit_i          (dm_credit),
    .rd_credit_func_i     (dm_rd_credit_func),
    .cfg_read_func_limit_i(cfg_read_func_limit),
    .idle_o               (unit_idle[UNIT_PRP])
  );

  hn_data_mover #(
    .NUM_FUNC(NUM_FUNC)
  ) u_data_mover (
    .clk_i             (unit_clk[UNIT_DM]),
    .rst_ni            (rst_ni),
    .seg_i             (seg),
    .seg_valid_i       (seg_valid),
    .seg_ready_o       (seg_ready_u),
    .func_fence_i      (func_fence),
    .cfg_read_func_limit_i(cfg_read_func_limit),
    .ar_o              (dm_ar),
    .ar_valid_o        (dm_ar_valid_u),
    .ar_ready_i        (dm_ar_ready),
    .r_i               (dm_r),
    .r_valid_i         (dm_r_valid),
    .r_ready_o         (dm_r_ready_u),
    .aw_o              (dm_aw),
    .aw_valid_o        (dm_aw_valid_u),
    .aw_ready_i        (dm_aw_ready),
    .w_o               (dm_w),
    .w_valid_o         (dm_w_valid_u),
    .w_ready_i         (dm_w_ready),
    .b_i               (dm_b),
    .b_valid_i         (dm_b_valid),
    .b_ready_o         (dm_b_ready_u),
    .buf_rd_o          (be_buf_rd_o),
    .buf_rd_valid_o    (be_buf_rd_valid_u),
    .buf_rd_ready_i    (be_buf_rd_ready_i),
    .buf_rdata_i       (be_buf_rdata_i),
    .buf_rdata_valid_i (be_buf_rdata_valid_i),
    .buf_wr_o          (be_buf_wr_o),
    .buf_wr_valid_o    (be_buf_wr_valid_u),
    .buf_wr_ready_i    (be_buf_wr_ready_i),
    .be_done_o         (be_done_o),
    .be_done_valid_o   (be_done_valid_u),
    .be_done_ready_i   (be_done_ready_i),
    .fw_done_o         (fw_done),
    .fw_done_valid_o   (fw_done_valid_u),
    .fw_done_ready_i   (fw_done_ready),
    .chunk_done_o      (chunk_done),
    .chunk_done_valid_o(chunk_done_valid_u),
    .chunk_done_ready_i(chunk_done_ready),
    .rd_credit_o       (dm_rd_credit),
    .rd_credit_func_o  (dm_rd_credit_func),
    .idle_o            (unit_idle[UNIT_DM])
  );

  hn_cpl_engine #(
    .NUM_FUNC(NUM_FUNC),
    .NUM_VQ  (NUM_VQ),
    .NUM_VI  (NUM_VI),
    .NUM_TAGS(NUM_TAGS)
  ) u_cpl_engine (
    .clk_i               (unit_clk[UNIT_CPL]),
    .rst_ni              (rst_ni),
    .cpl_i               (cpl_req),
    .cpl_valid_i         (cpl_req_valid),
    .cpl_ready_o         (cpl_req_ready_u),
    .qevt_i              (qevt),
    .qevt_valid_i        (qevt_valid & qevt_ready),
    .qevt_ready_o        (qevt_ready_cpl_u),
    .cq_head_i           (cq_head),
    .cq_head_valid_i     (cq_head_valid),
    .cq_head_ready_o     (cq_head_ready_u),
    .func_fence_i        (func_fence),
    .chead_rd_slot_o     (chead_rd_slot),
    .chead_rd_i          (chead_rd),
    .aw_o                (cpl_aw),
    .aw_valid_o          (cpl_aw_valid_u),
    .aw_ready_i          (cpl_aw_ready),
    .w_o                 (cpl_w),
    .w_valid_o           (cpl_w_valid_u),
    .w_ready_i           (cpl_w_ready),
    .b_i                 (cpl_b),
    .b_valid_i           (cpl_b_valid),
    .b_ready_o           (cpl_b_ready_u),
    .tag_free_o          (tag_free),
    .tag_free_valid_o    (tag_free_valid_u),
    .tag_free_ready_i    (tag_free_ready),
    .vec_o               (vec),
    .vec_valid_o         (vec_valid_u),
    .vec_ready_i         (vec_ready),
    .coal_cfg_i          (coal_cfg),
    .coal_cfg_valid_i    (coal_cfg_valid),
    .coal_cfg_ready_o    (coal_cfg_ready_u),
    .charge_i            (cq_charge),
    .charge_valid_i      (cq_charge_valid),
    .charge_ready_o      (cq_charge_ready_u),
    .rsv_rel_i           (fetch_rel),
    .rsv_rel_cq_i        (fetch_rel_cq),
    .rsv_rel_charged_i   (fetch_rel_charged),
    .rsv_rel_valid_i     (fetch_rel_valid & fetch_rel_ready),
    .tag_cfg_i           (tag_cfg),
    .tag_cfg_valid_i     (tag_cfg_valid & tag_cfg_ready),
    .park_cap_cfg_i      (park_cap_cfg),
    .park_cap_cfg_valid_i(park_cap_cfg_valid),
    .park_cap_cfg_ready_o(park_cap_cfg_ready_u),
    .sq_cq_o             (sq_cq),
    .cq_room_o           (cq_room),
    .cq_wake_o           (cq_wake),
    .cq_wake_valid_o     (cq_wake_valid_u),
    .cq_wake_ready_i     (cq_wake_ready),
    .coal_vec_cfg_i      (coal_vec_cfg),
    .coal_vec_cfg_valid_i(coal_vec_cfg_valid),
    .coal_vec_cfg_ready_o(coal_vec_cfg_ready_u),
    .fatal_valid_o       (fatal_cpl_valid_u),
    .fatal_func_o        (fatal_cpl_func),
    .evt_o               (evt[EVT_CPL]),
    .evt_valid_o         (evt_cpl_valid_u),
    .evt_ready_i         (evt_ready[EVT_CPL]),
    .idle_o              (unit_idle[UNIT_CPL])
  );

  hn_msix #(
    .NUM_FUNC(NUM_FUNC),
    .NUM_VI  (NUM_VI)
  ) u_msix (
    .clk_i             (unit_clk[UNIT_MSIX]),
    .rst_ni            (rst_ni),
    .bar_req_i         (msix_bar_req),
    .bar_req_valid_i   (msix_bar_req_valid),
    .bar_req_ready_o   (msix_bar_req_ready_u),
    .bar_rsp_o         (msix_bar_rsp),
    .bar_rsp_valid_o   (msix_bar_rsp_valid_u),
    .vi_req_o          (msix_vi_req),
    .vi_req_valid_o    (msix_vi_req_valid_u),
    .vi_req_ready_i    (msix_vi_req_ready),
    .vi_rsp_i          (msix_vi_rsp),
    .vi_init_slot_i    (vi_init_slot),
    .vi_init_valid_i   (vi_init_valid),
    .vi_init_ready_o   (vi_init_ready_u),
    .func_reset_i      (msix_reset_func),
    .func_reset_valid_i(msix_reset_valid),
    .func_reset_ready_o(msix_reset_ready_u),
    .vec_i             (vec),
    .vec_valid_i       (vec_valid),
    .vec_ready_o       (vec_ready_u),
    .cfg_msix_enable_i (cfg_msix_enable_i),
    .cfg_msix_fmask_i  (cfg_msix_fmask_i),
    .func_fence_i      (func_fence),
    .msg_valid_o       (msix_valid_u),
    .msg_ready_i       (msix_ready_i),
    .msg_func_o        (msix_func_o),
    .msg_addr_o        (msix_addr_o),
    .msg_data_o        (msix_data_o),
    .idle_o            (unit_idle[UNIT_MSIX])
  );

  // Room and read slot strobes
  assign prp_room_free       = room_free & en_prp;
  assign prp_room_free_func  = room_free_func;
  assign prp_room_free_stray = room_free_stray;
  assign dm_credit           = dm_rd_credit & en_dm;

  // The arbiter and the fetch unit share one clock enable
  assign unit_idle[UNIT_FETCH] = arb_idle & fetch_idle;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HN_ASSERT(a_build_funcs, NUM_FUNC <= NUM_FUNC_MAX)
  `HN_ASSERT(a_build_slots, NUM_VQ < (1 << SLOT_W) && NUM_VI < (1 << SLOT_W))
  `HN_ASSERT(a_build_tags, NUM_TAGS <= (1 << TAG_W))

  // A place is held only while the tracker is awake, so no free is lost.
  // disable iff reads the asynchronous reset, which Verilator takes for a
  // synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_room_free_awake, prp_room_free |-> en_trk)
  /* verilator lint_on SYNCASYNCNET */

endmodule
