// ============================================================================
// hn_ctrl_state.sv : per-function enable, reset and quiesce
// ============================================================================

`include "hn_assert.svh"

module hn_ctrl_state
  import hn_pkg::*;
  import hn_regs_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Register decode
    input  cc_evt_t                     cc_evt_i,
    input  logic                        cc_evt_valid_i,
    output logic                        cc_evt_ready_o,
    output func_t                       cc_replay_func_o,
    output logic                        cc_replay_valid_o,
    input  logic                        cc_replay_ready_i,
    output logic    [NUM_FUNC-1:0]      csts_rdy_o,
    output logic    [NUM_FUNC-1:0]      csts_cfs_o,
    output logic    [NUM_FUNC-1:0][1:0] csts_shst_o,
    output func_t                       regs_reset_func_o,
    output logic                        regs_reset_valid_o,
    input  logic                        regs_reset_ready_i,

    // Function level reset
    input  logic [NUM_FUNC-1:0] flr_i,
    output logic [NUM_FUNC-1:0] flr_done_o,

    // Function state
    output logic [NUM_FUNC-1:0] func_fence_o,
    output logic [NUM_FUNC-1:0] func_fetch_en_o,
    output logic [NUM_FUNC-1:0] func_wrr_o,
    output logic [NUM_FUNC-1:0] func_online_o,

    // Fatal errors
    input logic  fatal_fetch_valid_i,
    input func_t fatal_fetch_func_i,
    input logic  fatal_cpl_valid_i,
    input func_t fatal_cpl_func_i,

    // Quiesce
    input logic [NUM_FUNC-1:0] trk_busy_i,
    input logic [NUM_FUNC-1:0] trk_drain_busy_i,
    input logic [NUM_FUNC-1:0] dma_busy_i,

    // Queue context control
    output qctl_req_t qctl_o,
    output logic      qctl_valid_o,
    input  logic      qctl_ready_i,
    input  logic      qctl_done_i,
    input  logic      qctl_ok_i,

    // MSI-X state of a reset function
    output func_t msix_reset_func_o,
    output logic  msix_reset_valid_o,
    input  logic  msix_reset_ready_i,

    // Online and offline from the resource manager
    input  online_req_t online_req_i,
    input  logic        online_valid_i,
    output logic        online_ready_o,
    output logic        online_done_o,

    // Primary allocation apply at its controller-level reset
    output logic pf_alloc_apply_o,

    // Firmware
    input  logic    shn_ack_valid_i,
    input  func_t   shn_ack_func_i,
    output fw_evt_t evt_o,
    output logic    evt_valid_o,
    input  logic    evt_ready_i
);

  // ==========================================================================
  // Types
  // ==========================================================================

  // Busy levels of the holders are sampled only after this many fenced cycles,
  // so that work already in flight toward a holder has raised its level.
  localparam int unsigned SETTLE_W = 3;

  typedef enum logic [2:0] {
    FS_IDLE     = 3'd0,
    FS_ENABLING = 3'd1,
    FS_ACTIVE   = 3'd2,
    FS_QUIESCE  = 3'd3,
    FS_CLEAR    = 3'd4
  } func_state_e;

  typedef enum logic [3:0] {
    SQ_IDLE      = 4'd0,
    SQ_PICK      = 4'd1,
    SQ_QCTL      = 4'd2,
    SQ_QCTL_WAIT = 4'd3,
    SQ_MSIX      = 4'd4,
    SQ_REGS      = 4'd5,
    SQ_FINISH    = 4'd6,
    SQ_EVT       = 4'd7
  } seq_state_e;

  localparam int unsigned FUNC_AW = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;

  typedef logic [NUM_FUNC-1:0] fvec_t;
  typedef logic [FUNC_AW-1:0] fidx_t;

  // ==========================================================================
  // State
  // ==========================================================================

  func_state_e                fstate_q        [NUM_FUNC];
  func_state_e                fstate_d        [NUM_FUNC];
  logic        [SETTLE_W-1:0] settle_q        [NUM_FUNC];
  logic        [SETTLE_W-1:0] settle_d        [NUM_FUNC];
  logic        [         1:0] shst_q          [NUM_FUNC];
  logic        [         1:0] shst_d          [NUM_FUNC];
  logic        [         1:0] shn_kind_q      [NUM_FUNC];
  logic        [         1:0] shn_kind_d      [NUM_FUNC];

  fvec_t                      en_q;
  fvec_t                      en_d;
  fvec_t                      rdy_q;
  fvec_t                      rdy_d;
  fvec_t                      cfs_q;
  fvec_t                      cfs_d;
  fvec_t                      shn_q;
  fvec_t                      shn_d;
  fvec_t                      shn_sent_q;
  fvec_t                      shn_sent_d;
  fvec_t                      online_q;
  fvec_t                      online_d;
  fvec_t                      wrr_q;
  fvec_t                      wrr_d;
  fvec_t                      fence_q;
  fvec_t                      fence_d;
  fvec_t                      rst_flr_q;
  fvec_t                      rst_flr_d;
  fvec_t                      rst_off_q;
  fvec_t                      rst_off_d;
  fvec_t                      flr_pend_q;
  fvec_t                      flr_pend_d;
  fvec_t                      job_start_q;
  fvec_t                      job_start_d;
  fvec_t                      job_clear_q;
  fvec_t                      job_clear_d;
  fvec_t                      job_shn_q;
  fvec_t                      job_shn_d;
  fvec_t                      flr_done_q;
  fvec_t                      flr_done_d;
  fvec_t                      defer_q;
  fvec_t                      defer_d;
  fvec_t                      busy;

  // Sequencer
  seq_state_e                 seq_state_q;
  func_t                      seq_func_q;
  logic                       seq_create_q;
  logic                       seq_active;
  func_t                      rr_last_q;
  logic                       prefer_create_q;

  // Pending admin queue creation, one at a time
  logic                       crt_valid_q;
  qctl_req_t                  crt_q;

  qctl_req_t                  qctl_q;
  fw_evt_t                    evt_q;
  logic                       pf_apply_q;
  logic                       online_busy_q;
  logic                       online_done_q;

  // ==========================================================================
  // Request acceptance
  // ==========================================================================

  logic                       cc_take;
  logic                       cc_defer;
  logic                       cc_apply;
  logic                       cc_en_rise;
  logic                       cc_en_bad;
  logic                       online_take;

  assign seq_active = seq_state_q != SQ_IDLE;

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      busy[f] = fence_q[f] || flr_pend_q[f] || (seq_active && 32'(seq_func_q) == f);
    end
  end

  // An enable waits for the single creation register
  assign cc_en_rise = cc_evt_i.cc[CC_EN_BIT] && !en_q[fidx_t'(cc_evt_i.func)];

  // An enable with settings the block does not support fails at once
  assign cc_en_bad = cc_evt_i.cc[CC_CSS_LSB+:CC_CSS_W] != '0
                  || cc_evt_i.cc[CC_MPS_LSB+:CC_MPS_W] != '0
                  || (cc_evt_i.cc[CC_AMS_LSB+:CC_AMS_W] != CC_AMS_RR
                      && cc_evt_i.cc[CC_AMS_LSB+:CC_AMS_W] != CC_AMS_WRR)
                  || cc_evt_i.aqa[AQA_ASQS_LSB+:AQA_QS_W] == '0
                  || cc_evt_i.aqa[AQA_ACQS_LSB+:AQA_QS_W] == '0;

  // A CC write is always taken, so the host slave never waits on a reset.
  // One that meets a busy function or a full creation register is only
  // marked, and the row is replayed from the register RAM later.
  assign cc_evt_ready_o = 1'b1;
  assign cc_take = cc_evt_valid_i;
  assign cc_defer = busy[fidx_t'(cc_evt_i.func)] || (cc_en_rise && crt_valid_q);
  assign cc_apply = cc_take && !cc_defer;

  assign online_ready_o = !online_busy_q && !busy[fidx_t'(online_req_i.func)];
  assign online_take = online_valid_i && online_ready_o;

  // ==========================================================================
  // Sequencer selection
  // ==========================================================================

  fvec_t seq_req;
  fvec_t seq_req_high;
  func_t rr_pick;
  logic  rr_any;
  func_t rr_low;
  func_t rr_high;
  logic  rr_high_any;

  assign seq_req = job_start_q | job_clear_q | job_shn_q;

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      seq_req_high[f] = seq_req[f] && (f > 32'(rr_last_q));
    end
    rr_low      = '0;
    rr_high     = '0;
    rr_high_any = seq_req_high != '0;
    rr_any      = seq_req != '0;
    for (int f = NUM_FUNC - 1; f >= 0; f--) begin
      if (seq_req[f]) begin
        rr_low = func_t'(f);
      end
      if (seq_req_high[f]) begin
        rr_high = func_t'(f);
      end
    end
    rr_pick = rr_high_any ? rr_high : rr_low;
  end

  // ==========================================================================
  // Sequencer actions on one function
  // ==========================================================================

  logic seq_pick_start;
  logic seq_pick_shn;
  logic seq_create_done;
  logic seq_finish;
  logic f_start;
  logic f_clear;
  logic f_shn;

  assign f_start         = job_start_q[fidx_t'(seq_func_q)];
  assign f_clear         = job_clear_q[fidx_t'(seq_func_q)];
  assign f_shn           = job_shn_q[fidx_t'(seq_func_q)];

  assign seq_pick_start  = (seq_state_q == SQ_PICK) && f_start;
  assign seq_pick_shn    = (seq_state_q == SQ_PICK) && !f_start && !f_clear && f_shn;
  assign seq_create_done = (seq_state_q == SQ_QCTL_WAIT) && seq_create_q && qctl_done_i;
  assign seq_finish      = seq_state_q == SQ_FINISH;

  // ==========================================================================
  // Per-function state
  // ==========================================================================

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      logic start_reset;
      logic cc_here;
      logic seq_here;

      fstate_d[f]    = fstate_q[f];
      settle_d[f]    = settle_q[f];
      shst_d[f]      = shst_q[f];
      shn_kind_d[f]  = shn_kind_q[f];
      en_d[f]        = en_q[f];
      rdy_d[f]       = rdy_q[f];
      cfs_d[f]       = cfs_q[f];
      shn_d[f]       = shn_q[f];
      shn_sent_d[f]  = shn_sent_q[f];
      online_d[f]    = online_q[f];
      wrr_d[f]       = wrr_q[f];
      fence_d[f]     = fence_q[f];
      rst_flr_d[f]   = rst_flr_q[f];
      rst_off_d[f]   = rst_off_q[f];
      flr_pend_d[f]  = flr_pend_q[f] || flr_i[f];
      job_start_d[f] = job_start_q[f];
      job_clear_d[f] = job_clear_q[f];
      job_shn_d[f]   = job_shn_q[f];
      flr_done_d[f]  = 1'b0;
      defer_d[f]     = defer_q[f];
      start_reset    = 1'b0;
      cc_here        = cc_apply && 32'(cc_evt_i.func) == f;
      seq_here       = 32'(seq_func_q) == f;

      // Settling count while fenced or shutting down
      if ((fence_q[f] || shn_q[f]) && settle_q[f] != '1) begin
        settle_d[f] = settle_q[f] + 1'b1;
      end

      // Deferred CC write
      if (cc_take && 32'(cc_evt_i.func) == f) begin
        defer_d[f] = cc_defer;
      end

      // Host CC write
      if (cc_here) begin
        if (cc_en_rise) begin
          en_d[f]       = 1'b1;
          wrr_d[f]      = cc_evt_i.cc[CC_AMS_LSB+:CC_AMS_W] == CC_AMS_WRR;
          cfs_d[f]      = 1'b0;
          shn_d[f]      = 1'b0;
          shn_sent_d[f] = 1'b0;
          shst_d[f]     = SHST_NORMAL;
          if (online_q[f] || f == 0) begin
            fstate_d[f] = cc_en_bad ? FS_ACTIVE : FS_ENABLING;
            cfs_d[f]    = cc_en_bad;
          end
        end else if (!cc_evt_i.cc[CC_EN_BIT] && en_q[f]) begin
          // Every clear of EN resets, also after an offline or a waiting creation
          en_d[f]        = 1'b0;
          start_reset    = 1'b1;
          job_start_d[f] = 1'b1;
        end
        if (cc_evt_i.cc[CC_SHN_LSB+:CC_SHN_W] != CC_SHN_NONE && !shn_q[f] && !start_reset) begin
          shn_d[f]      = 1'b1;
          shn_kind_d[f] = cc_evt_i.cc[CC_SHN_LSB+:CC_SHN_W];
          shst_d[f]     = SHST_OCCUR;
          settle_d[f]   = '0;
        end
      end

      // Online and offline
      if (online_take && 32'(online_req_i.func) == f) begin
        if (online_req_i.online) begin
          online_d[f] = 1'b1;
        end else if (fstate_q[f] == FS_ACTIVE || fstate_q[f] == FS_ENABLING) begin
          start_reset  = 1'b1;
          rst_off_d[f] = 1'b1;
        end else begin
          online_d[f] = 1'b0;
        end
      end

      // FLR start, or join of a reset not yet in the sequencer
      if (flr_pend_q[f] && !(seq_active && seq_here)) begin
        if (fstate_q[f] == FS_QUIESCE || fstate_q[f] == FS_CLEAR) begin
          rst_flr_d[f]   = 1'b1;
          job_start_d[f] = 1'b1;
          flr_pend_d[f]  = flr_i[f];
        end else begin
          start_reset    = 1'b1;
          rst_flr_d[f]   = 1'b1;
          job_start_d[f] = 1'b1;
          flr_pend_d[f]  = flr_i[f];
        end
      end

      if (start_reset) begin
        fence_d[f]  = 1'b1;
        settle_d[f] = '0;
        fstate_d[f] = FS_QUIESCE;
      end

      // Fatal errors
      if ((fatal_fetch_valid_i && 32'(fatal_fetch_func_i) == f)
          || (fatal_cpl_valid_i && 32'(fatal_cpl_func_i) == f)) begin
        if (fstate_q[f] != FS_IDLE) begin
          cfs_d[f] = 1'b1;
        end
      end

      // Quiesce done
      if (fstate_q[f] == FS_QUIESCE && settle_q[f] == '1 && !trk_busy_i[f] && !dma_busy_i[f]
          && !start_reset) begin
        fstate_d[f]    = FS_CLEAR;
        job_clear_d[f] = 1'b1;
      end

      // Shutdown drained
      if (shn_q[f] && !shn_sent_q[f] && !job_shn_q[f] && settle_q[f] == '1
          && !trk_drain_busy_i[f] && !dma_busy_i[f] && !fence_q[f]) begin
        job_shn_d[f] = 1'b1;
      end
      if (shn_ack_valid_i && 32'(shn_ack_func_i) == f && shn_sent_q[f] && !fence_q[f]) begin
        shst_d[f] = SHST_COMPLETE;
      end

      // Sequencer results
      if (seq_here) begin
        if (seq_pick_start) begin
          job_start_d[f] = 1'b0;
        end
        if (seq_pick_shn) begin
          job_shn_d[f]  = 1'b0;
          shn_sent_d[f] = 1'b1;
        end
        // The register reset of an FLR drops a CC write deferred before it
        if (seq_state_q == SQ_REGS && regs_reset_ready_i) begin
          defer_d[f] = 1'b0;
        end
        if (seq_create_done) begin
          fstate_d[f] = FS_ACTIVE;
          rdy_d[f]    = qctl_ok_i;
          cfs_d[f]    = !qctl_ok_i;
        end
        if (seq_finish) begin
          fstate_d[f]    = FS_IDLE;
          fence_d[f]     = 1'b0;
          rdy_d[f]       = 1'b0;
          cfs_d[f]       = 1'b0;
          shn_d[f]       = 1'b0;
          shn_sent_d[f]  = 1'b0;
          shst_d[f]      = SHST_NORMAL;
          job_clear_d[f] = 1'b0;
          rst_flr_d[f]   = 1'b0;
          rst_off_d[f]   = 1'b0;
          flr_done_d[f]  = rst_flr_q[f];
          if (rst_flr_q[f]) begin
            en_d[f] = 1'b0;
          end
          if (rst_off_q[f]) begin
            online_d[f] = 1'b0;
          end
        end
      end

      // The primary is always online
      if (f == 0) begin
        online_d[f] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        fstate_q[f] <= FS_IDLE;
        settle_q[f] <= '0;
        shst_q[f] <= SHST_NORMAL;
        shn_kind_q[f] <= CC_SHN_NONE;
      end
      en_q        <= '0;
      rdy_q       <= '0;
      cfs_q       <= '0;
      shn_q       <= '0;
      shn_sent_q  <= '0;
      online_q    <= fvec_t'(1);
      wrr_q       <= '0;
      fence_q     <= '0;
      rst_flr_q   <= '0;
      rst_off_q   <= '0;
      flr_pend_q  <= '0;
      job_start_q <= '0;
      job_clear_q <= '0;
      job_shn_q   <= '0;
      flr_done_q  <= '0;
      defer_q     <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        fstate_q[f] <= fstate_d[f];
        settle_q[f] <= settle_d[f];
        shst_q[f] <= shst_d[f];
        shn_kind_q[f] <= shn_kind_d[f];
      end
      en_q        <= en_d;
      rdy_q       <= rdy_d;
      cfs_q       <= cfs_d;
      shn_q       <= shn_d;
      shn_sent_q  <= shn_sent_d;
      online_q    <= online_d;
      wrr_q       <= wrr_d;
      fence_q     <= fence_d;
      rst_flr_q   <= rst_flr_d;
      rst_off_q   <= rst_off_d;
      flr_pend_q  <= flr_pend_d;
      job_start_q <= job_start_d;
      job_clear_q <= job_clear_d;
      job_shn_q   <= job_shn_d;
      flr_done_q  <= flr_done_d;
      defer_q     <= defer_d;
    end
  end

  // ==========================================================================
  // Admin queue creation register
  // ==========================================================================

  logic crt_cancel;
  logic crt_load;

  assign crt_load   = cc_apply && cc_en_rise && !cc_en_bad
                      && (online_q[fidx_t'(cc_evt_i.func)] || cc_evt_i.func == '0);
  assign crt_cancel = crt_valid_q && fstate_d[fidx_t'(crt_q.func)] != FS_ENABLING
                      && !(seq_active && seq_create_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crt_valid_q <= 1'b0;
      crt_q       <= '0;
    end else begin
      if (crt_load) begin
        crt_valid_q    <= 1'b1;
        crt_q.op       <= QCTL_CREATE_ADMIN;
        crt_q.func     <= cc_evt_i.func;
        crt_q.asq_page <= cc_evt_i.asq[63:12];
        crt_q.acq_page <= cc_evt_i.acq[63:12];
        crt_q.asqs     <= cc_evt_i.aqa[AQA_ASQS_LSB+:AQA_QS_W];
        crt_q.acqs     <= cc_evt_i.aqa[AQA_ACQS_LSB+:AQA_QS_W];
      end else if (crt_cancel || seq_create_done) begin
        crt_valid_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Replay of deferred CC writes
  // ==========================================================================
  // A function whose write was deferred is replayed once it is no longer busy
  // and the creation register is free. The register decode reads the row and
  // sends it as a new CC event, which is the next event after the handshake
  // because its write path is serial.

  fvec_t replay_cand;
  func_t replay_pick;
  logic  replay_valid_q;
  logic  replay_wait_q;
  func_t replay_func_q;

  assign replay_cand = defer_q & ~busy;

  always_comb begin
    replay_pick = '0;
    for (int f = NUM_FUNC - 1; f >= 0; f--) begin
      if (replay_cand[f]) begin
        replay_pick = func_t'(f);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_valid_q <= 1'b0;
      replay_wait_q  <= 1'b0;
      replay_func_q  <= '0;
    end else begin
      if (replay_valid_q && cc_replay_ready_i) begin
        replay_valid_q <= 1'b0;
        replay_wait_q  <= 1'b1;
      end else if (!replay_valid_q && !replay_wait_q && !crt_valid_q && replay_cand != '0) begin
        replay_valid_q <= 1'b1;
        replay_func_q  <= replay_pick;
      end
      if (replay_wait_q && cc_take) begin
        replay_wait_q <= 1'b0;
      end
    end
  end

  assign cc_replay_valid_o = replay_valid_q;
  assign cc_replay_func_o  = replay_func_q;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_state_q     <= SQ_IDLE;
      seq_func_q      <= '0;
      seq_create_q    <= 1'b0;
      rr_last_q       <= '0;
      prefer_create_q <= 1'b0;
      qctl_q          <= '0;
      evt_q           <= '0;
      pf_apply_q      <= 1'b0;
    end else begin
      pf_apply_q <= 1'b0;
      unique case (seq_state_q)
        SQ_IDLE: begin
          if (crt_valid_q && !crt_cancel && (prefer_create_q || !rr_any)) begin
            seq_func_q      <= crt_q.func;
            seq_create_q    <= 1'b1;
            qctl_q          <= crt_q;
            prefer_create_q <= 1'b0;
            seq_state_q     <= SQ_QCTL;
          end else if (rr_any) begin
            seq_func_q      <= rr_pick;
            rr_last_q       <= rr_pick;
            seq_create_q    <= 1'b0;
            prefer_create_q <= 1'b1;
            seq_state_q     <= SQ_PICK;
          end
        end
        SQ_PICK: begin
          evt_q.func <= seq_func_q;
          evt_q.info <= '0;
          if (f_start) begin
            evt_q.code  <= rst_flr_q[fidx_t'(seq_func_q)] ? EVT_FLR : EVT_CC_DISABLE;
            seq_state_q <= SQ_EVT;
          end else if (f_clear) begin
            qctl_q      <= '0;
            qctl_q.op   <= QCTL_CLEAR_FUNC;
            qctl_q.func <= seq_func_q;
            pf_apply_q  <= rst_flr_q[fidx_t'(seq_func_q)] && seq_func_q == '0;
            seq_state_q <= SQ_QCTL;
          end else if (f_shn) begin
            evt_q.code  <= EVT_SHUTDOWN;
            evt_q.info  <= {14'b0, shn_kind_q[fidx_t'(seq_func_q)]};
            seq_state_q <= SQ_EVT;
          end else begin
            seq_state_q <= SQ_IDLE;
          end
        end
        SQ_QCTL: begin
          if (qctl_ready_i) begin
            seq_state_q <= SQ_QCTL_WAIT;
          end
        end
        SQ_QCTL_WAIT: begin
          if (qctl_done_i) begin
            if (seq_create_q) begin
              evt_q.code   <= EVT_CC_ENABLE;
              evt_q.func   <= seq_func_q;
              evt_q.info   <= '0;
              seq_state_q  <= qctl_ok_i ? SQ_EVT : SQ_IDLE;
              seq_create_q <= qctl_ok_i;
            end else begin
              seq_state_q <= SQ_MSIX;
            end
          end
        end
        SQ_MSIX: begin
          if (msix_reset_ready_i) begin
            seq_state_q <= rst_flr_q[fidx_t'(seq_func_q)] ? SQ_REGS : SQ_FINISH;
          end
        end
        SQ_REGS: begin
          if (regs_reset_ready_i) begin
            seq_state_q <= SQ_FINISH;
          end
        end
        SQ_FINISH: begin
          evt_q.code <= EVT_RESET_DONE;
          evt_q.func <= seq_func_q;
          evt_q.info <= '0;
          if (rst_flr_q[fidx_t'(seq_func_q)]) begin
            evt_q.info[INFO_KIND_LSB+:INFO_KIND_W] <= RESET_KIND_FLR;
          end else if (rst_off_q[fidx_t'(seq_func_q)]) begin
            evt_q.info[INFO_KIND_LSB+:INFO_KIND_W] <= RESET_KIND_OFFLINE;
          end else begin
            evt_q.info[INFO_KIND_LSB+:INFO_KIND_W] <= RESET_KIND_CC;
          end
          seq_state_q <= SQ_EVT;
        end
        SQ_EVT: begin
          if (evt_ready_i) begin
            seq_create_q <= 1'b0;
            seq_state_q  <= SQ_IDLE;
          end
        end
        default: seq_state_q <= SQ_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Online completion
  // ==========================================================================

  logic offline_finish;

  assign offline_finish = seq_finish && rst_off_q[fidx_t'(seq_func_q)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      online_busy_q <= 1'b0;
      online_done_q <= 1'b0;
    end else begin
      online_done_q <= 1'b0;
      if (online_take) begin
        if (online_req_i.online || !(fstate_q[fidx_t'(online_req_i.func)] == FS_ACTIVE
                                     || fstate_q[fidx_t'(online_req_i.func)] == FS_ENABLING)) begin
          online_done_q <= 1'b1;
        end else begin
          online_busy_q <= 1'b1;
        end
      end
      if (offline_finish) begin
        online_busy_q <= 1'b0;
        online_done_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      csts_shst_o[f] = shst_q[f];
    end
  end

  assign csts_rdy_o         = rdy_q;
  assign csts_cfs_o         = cfs_q;
  assign flr_done_o         = flr_done_q;
  assign func_fence_o       = fence_q;
  assign func_fetch_en_o    = rdy_q & ~cfs_q & ~shn_q & ~fence_q;
  assign func_wrr_o         = wrr_q;
  assign func_online_o      = online_q;
  assign qctl_o             = qctl_q;
  assign qctl_valid_o       = seq_state_q == SQ_QCTL;
  assign msix_reset_func_o  = seq_func_q;
  assign msix_reset_valid_o = seq_state_q == SQ_MSIX;
  assign regs_reset_func_o  = seq_func_q;
  assign regs_reset_valid_o = seq_state_q == SQ_REGS;
  assign evt_o              = evt_q;
  assign evt_valid_o        = seq_state_q == SQ_EVT;
  assign pf_alloc_apply_o   = pf_apply_q;
  assign online_done_o      = online_done_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_qctl_hs, qctl_valid_o, qctl_ready_i, qctl_o)
  `HN_ASSERT_HANDSHAKE(a_msix_reset_hs, msix_reset_valid_o, msix_reset_ready_i, msix_reset_func_o)
  `HN_ASSERT_HANDSHAKE(a_regs_reset_hs, regs_reset_valid_o, regs_reset_ready_i, regs_reset_func_o)
  `HN_ASSERT_HANDSHAKE(a_evt_hs, evt_valid_o, evt_ready_i, evt_o)
  `HN_ASSERT_HANDSHAKE(a_replay_hs, cc_replay_valid_o, cc_replay_ready_i, cc_replay_func_o)
  `HN_ASSERT(a_replay_answered,
             (cc_replay_valid_o && cc_replay_ready_i) |-> ##[1:16] cc_evt_valid_i)
  `HN_ASSERT(a_replay_func_range, cc_replay_valid_o |-> (32'(cc_replay_func_o) < NUM_FUNC))
  `HN_ASSERT(a_qctl_done_expected, qctl_done_i |-> (seq_state_q == SQ_QCTL_WAIT))
  `HN_ASSERT(a_fetch_needs_rdy, (func_fetch_en_o & ~rdy_q) == '0)
  `HN_ASSERT(a_fence_not_fetch, (func_fetch_en_o & fence_q) == '0)
  `HN_ASSERT(a_primary_online, func_online_o[0])
  `HN_ASSERT(a_clear_fenced,
             (seq_state_q == SQ_QCTL && !seq_create_q) |-> fence_q[fidx_t'(seq_func_q)])
  `HN_ASSERT(
      a_clear_quiet,
      (seq_state_q == SQ_QCTL && !seq_create_q) |-> !trk_busy_i[fidx_t'(seq_func_q)] && !dma_busy_i[fidx_t'(seq_func_q)])
  `HN_ASSERT(a_pf_apply_fenced, pf_alloc_apply_o |-> fence_q[0])
  `HN_ASSERT(a_create_not_fenced,
             (seq_state_q == SQ_QCTL && seq_create_q) |-> !fence_q[fidx_t'(seq_func_q)])
  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_func_assert
    `HN_ASSERT(a_rdy_state, rdy_q[f] |-> (fstate_q[f] inside {FS_ACTIVE, FS_QUIESCE, FS_CLEAR}))
    `HN_ASSERT(a_fence_state, fence_q[f] == (fstate_q[f] inside {FS_QUIESCE, FS_CLEAR}))
    `HN_ASSERT(a_clear_job_state, job_clear_q[f] |-> (fstate_q[f] == FS_CLEAR))
  end
  `HN_ASSERT(a_cc_func_range, cc_evt_valid_i |-> (32'(cc_evt_i.func) < NUM_FUNC))
  `HN_ASSERT(a_online_func_range, online_valid_i |-> (32'(online_req_i.func) < NUM_FUNC))
  `HN_ASSERT_KNOWN(a_evt_valid_known, evt_valid_o)
  `HN_ASSERT_KNOWN(a_fence_known, func_fence_o)
  `HN_COVER(c_flr_done, flr_done_o != '0)
  `HN_COVER(c_two_fenced, !$onehot0(fence_q))
  `HN_COVER(c_cc_deferred, cc_take && cc_defer)
  `HN_COVER(c_cc_replayed, replay_wait_q && cc_apply)
  /* verilator lint_on SYNCASYNCNET */

endmodule
