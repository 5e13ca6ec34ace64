// ============================================================================
// hn_cmd_tracker_event.sv : tracker input buffers, event sources and select
// ============================================================================

`include "hn_assert.svh"

module hn_cmd_tracker_event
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
    input  logic  be_fire_i,
    input  tag_t  be_fire_tag_i,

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

  localparam int unsigned NUM_SRC = 13;
  localparam int unsigned SRC_W = 4;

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
  localparam int unsigned S_TIMEOUT = 10;
  localparam int unsigned S_BE_XFER = 11;
  localparam int unsigned S_EVT_ACK = 12;

  trk_event_t       dec_q;
  logic             dec_valid_q;
  trk_event_e       wr_ev_q;
  logic             wr_valid_q;
  logic       [1:0] buf_start_count;
  logic       [1:0] buf_free_count;
  logic       [1:0] buf_abort_count;
  logic             start_room_q;
  logic             free_room_q;
  logic             abort_room_q;

  // ==========================================================================
  // Room behind the write stage
  // ==========================================================================
  // A source that may fill a queue is taken only while the queue has a place
  // for it and for every event of that kind in the decide and write stages,
  // so the pipeline never stalls.

  // A transfer request posts an event only when it turns out stray, and only
  // if the FIFO has a place then, but every one in the pipeline is counted
  function automatic logic may_evt(logic valid, trk_event_e ev);
    return valid && (ev inside {TRK_EV_BE_CPL, TRK_EV_SWEEP, TRK_EV_TIMEOUT, TRK_EV_ABORT_ACK,
                                TRK_EV_BE_XFER});
  endfunction

  function automatic logic may_abort(logic valid, trk_event_e ev);
    return valid && (ev inside {TRK_EV_FW_ABORT, TRK_EV_TIMEOUT});
  endfunction

  function automatic logic may_free(logic valid, trk_event_e ev);
    return valid && (ev inside {TRK_EV_TAG_FREE, TRK_EV_ABORT_ACK, TRK_EV_SWEEP, TRK_EV_FW_CPL});
  endfunction

  logic [3:0] evt_used;
  logic [3:0] abt_used;
  logic [3:0] inval_used;
  logic [3:0] xfer_used;
  logic [3:0] stray_used;
  logic       evt_room;
  logic       abt_room;
  logic       inval_room;
  logic       xfer_room;

  assign evt_used = 4'(evt_count_i) + 4'(may_evt(
      dec_valid_q, dec_q.ev
  )) + 4'(may_evt(
      wr_valid_q, wr_ev_q
  ));
  assign abt_used = 4'(abt_count_i) + 4'(may_abort(
      dec_valid_q, dec_q.ev
  )) + 4'(may_abort(
      wr_valid_q, wr_ev_q
  ));
  assign inval_used = 4'(inval_count_i) + 4'(may_free(
      dec_valid_q, dec_q.ev
  )) + 4'(may_free(
      wr_valid_q, wr_ev_q
  ));
  assign xfer_used = 4'(xfer_count_i) + 4'(dec_valid_q && (dec_q.ev == TRK_EV_BE_XFER))
                   + 4'(wr_valid_q && (wr_ev_q == TRK_EV_BE_XFER));
  assign stray_used = 4'(stray_used_i) + 4'(dec_valid_q && (dec_q.ev == TRK_EV_CHUNK_START))
                    + 4'(wr_valid_q && (wr_ev_q == TRK_EV_CHUNK_START));

  // Buffered chunk starts, tag frees and firmware aborts, and one more of each
  // that its ready lets in, hold places in the stray table, the invalidation
  // FIFO and the abort FIFO, which the other sources leave free. A stray
  // transfer request carries its mark with it and needs no place there.
  assign evt_room = 32'(evt_used) < EVT_DEPTH;
  assign abt_room = 32'(abt_used) + 32'(buf_abort_count) + 32'(abort_room_q) < ABT_DEPTH;
  assign inval_room = 32'(inval_used) + 32'(buf_free_count) + 32'(free_room_q) < INVAL_DEPTH;
  assign xfer_room = (32'(xfer_used) < XFER_DEPTH);

  logic        [NUM_SRC-1:0] src_grant;

  // ==========================================================================
  // Input buffers
  // ==========================================================================
  // Every source from a port enters through a buffer, so the select stage
  // works on registered heads and no ready of the unit depends on a valid.

  be_xfer_t                  buf_xfer;
  logic                      buf_xfer_refuse;
  logic                      buf_xfer_valid;
  be_cpl_t                   buf_cpl;
  logic                      buf_cpl_valid;
  be_abort_t                 buf_ack;
  logic                      buf_ack_valid;
  fw_cpl_t                   buf_fw_cpl;
  logic                      buf_fw_cpl_valid;
  evt_ack_t                  buf_evt_ack;
  logic                      buf_evt_ack_valid;
  tag_t                      buf_start_tag;
  logic                      buf_start_valid;
  chunk_done_t               buf_done;
  logic                      buf_done_valid;
  tag_t                      buf_free_tag;
  logic                      buf_free_valid;
  fw_abort_t                 buf_fw_abort;
  logic                      buf_fw_abort_valid;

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
      .chunk_start_tag_i   (chunk_start_tag_i),
      .chunk_start_valid_i (chunk_start_valid_i),
      .chunk_start_ready_o (chunk_start_ready_o),
      .chunk_done_i        (chunk_done_i),
      .chunk_done_valid_i  (chunk_done_valid_i),
      .chunk_done_ready_o  (chunk_done_ready_o),
      .tag_free_i          (tag_free_i),
      .tag_free_valid_i    (tag_free_valid_i),
      .tag_free_ready_o    (tag_free_ready_o),
      .fw_abort_i          (fw_abort_i),
      .fw_abort_valid_i    (fw_abort_valid_i),
      .fw_abort_ready_o    (fw_abort_ready_o),
      .be_fire_i           (be_fire_i),
      .be_fire_tag_i       (be_fire_tag_i),
      .xfer_o              (buf_xfer),
      .xfer_refuse_o       (buf_xfer_refuse),
      .xfer_valid_o        (buf_xfer_valid),
      .xfer_take_i         (src_grant[S_BE_XFER]),
      .cpl_o               (buf_cpl),
      .cpl_valid_o         (buf_cpl_valid),
      .cpl_take_i          (src_grant[S_BE_CPL]),
      .ack_o               (buf_ack),
      .ack_valid_o         (buf_ack_valid),
      .ack_take_i          (src_grant[S_ACK]),
      .fw_cpl_o            (buf_fw_cpl),
      .fw_cpl_valid_o      (buf_fw_cpl_valid),
      .fw_cpl_take_i       (src_grant[S_FW_CPL]),
      .fw_cpl_finish_i     (fw_cpl_finish_i),
      .evt_ack_o           (buf_evt_ack),
      .evt_ack_valid_o     (buf_evt_ack_valid),
      .evt_ack_take_i      (src_grant[S_EVT_ACK]),
      .start_tag_o         (buf_start_tag),
      .start_valid_o       (buf_start_valid),
      .start_take_i        (src_grant[S_CSTART]),
      .start_count_o       (buf_start_count),
      .start_room_i        (start_room_q),
      .done_o              (buf_done),
      .done_valid_o        (buf_done_valid),
      .done_take_i         (src_grant[S_CDONE]),
      .free_tag_o          (buf_free_tag),
      .free_valid_o        (buf_free_valid),
      .free_take_i         (src_grant[S_FREE]),
      .free_count_o        (buf_free_count),
      .free_room_i         (free_room_q),
      .fw_abort_o          (buf_fw_abort),
      .fw_abort_valid_o    (buf_fw_abort_valid),
      .fw_abort_take_i     (src_grant[S_FW_ABORT]),
      .fw_abort_count_o    (buf_abort_count),
      .fw_abort_room_i     (abort_room_q),
      .empty_o             (inbuf_empty_o)
  );

  // ==========================================================================
  // Sources
  // ==========================================================================

  trk_event_t               src_event    [NUM_SRC];
  logic       [NUM_SRC-1:0] src_valid;
  logic                     be_cpl_wait;
  logic                     be_xfer_wait;
  logic                     fw_cpl_wait;
  logic                     start_wait;

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      src_event[s] = '0;
    end

    src_event[S_BE_CPL].ev      = TRK_EV_BE_CPL;
    src_event[S_BE_CPL].tag     = buf_cpl.tag;
    src_event[S_BE_CPL].status  = buf_cpl.status;
    src_event[S_BE_CPL].dw0     = buf_cpl.dw0;

    src_event[S_FW_CPL].ev      = TRK_EV_FW_CPL;
    src_event[S_FW_CPL].tag     = buf_fw_cpl.tag;
    src_event[S_FW_CPL].gen     = buf_fw_cpl.gen;
    src_event[S_FW_CPL].status  = buf_fw_cpl.status;
    src_event[S_FW_CPL].dw0     = buf_fw_cpl.dw0;

    src_event[S_CSTART].ev      = TRK_EV_CHUNK_START;
    src_event[S_CSTART].tag     = buf_start_tag;

    src_event[S_CDONE].ev       = TRK_EV_CHUNK_DONE;
    src_event[S_CDONE].tag      = buf_done.tag;
    src_event[S_CDONE].cstat    = buf_done.status;

    src_event[S_FREE].ev        = TRK_EV_TAG_FREE;
    src_event[S_FREE].tag       = buf_free_tag;

    src_event[S_ACK].ev         = TRK_EV_ABORT_ACK;
    src_event[S_ACK].tag        = buf_ack.tag;
    src_event[S_ACK].func       = buf_ack.func;
    src_event[S_ACK].whole      = buf_ack.whole_func;

    src_event[S_FW_ABORT].ev    = TRK_EV_FW_ABORT;
    src_event[S_FW_ABORT].tag   = buf_fw_abort.tag;
    src_event[S_FW_ABORT].func  = buf_fw_abort.func;
    src_event[S_FW_ABORT].whole = buf_fw_abort.by_func;

    src_event[S_IMM].ev         = TRK_EV_IMMEDIATE;
    src_event[S_IMM].tag        = imm_tag_i;

    src_event[S_BE_DROP].ev     = TRK_EV_BE_DROP;
    src_event[S_BE_DROP].tag    = be_drop_tag_i;

    src_event[S_MB_DROP].ev     = TRK_EV_MBOX_DROP;
    src_event[S_MB_DROP].tag    = mb_drop_tag_i;

    src_event[S_TIMEOUT].ev     = TRK_EV_TIMEOUT;
    src_event[S_TIMEOUT].tag    = tout_tag_i;
    src_event[S_TIMEOUT].gen    = tout_gen_i;

    src_event[S_BE_XFER].ev     = TRK_EV_BE_XFER;
    src_event[S_BE_XFER].tag    = buf_xfer.tag;
    src_event[S_BE_XFER].xfer   = buf_xfer;
    src_event[S_BE_XFER].refuse = buf_xfer_refuse;

    src_event[S_EVT_ACK].ev     = TRK_EV_EVT_ACK;
    src_event[S_EVT_ACK].tag    = buf_evt_ack.tag;
    src_event[S_EVT_ACK].gen    = buf_evt_ack.gen;
  end

  // A completion or transfer of a tag whose dispatch event still waits is
  // held, so it is decided after bedisp or fwheld is set
  function automatic logic disp_waits(logic be_valid, tag_t be_tag, logic mb_valid, tag_t mb_tag,
                                      tag_t tag);
    return (be_valid && (be_tag == tag)) || (mb_valid && (mb_tag == tag));
  endfunction

  assign be_cpl_wait = disp_waits(
      be_disp_valid_i, be_disp_tag_i, mb_disp_valid_i, mb_disp_tag_i, buf_cpl.tag
  );
  assign be_xfer_wait = disp_waits(
      be_disp_valid_i, be_disp_tag_i, mb_disp_valid_i, mb_disp_tag_i, buf_xfer.tag
  );
  assign fw_cpl_wait = disp_waits(
      be_disp_valid_i, be_disp_tag_i, mb_disp_valid_i, mb_disp_tag_i, buf_fw_cpl.tag
  );
  // A chunk start waits for any waiting mailbox dispatch event, whatever its tag
  assign start_wait = mb_disp_valid_i;

  always_comb begin
    src_valid             = '0;
    // The input buffers hold a back-end completion behind the requests of its
    // tag and a firmware completion behind every chunk start, so a completion
    // never joins before a chunk requested earlier
    src_valid[S_BE_CPL]   = buf_cpl_valid && !be_cpl_wait && evt_room;
    src_valid[S_FW_CPL]   = buf_fw_cpl_valid && !fw_cpl_wait && inval_room;
    src_valid[S_CSTART]   = buf_start_valid && !start_wait;
    src_valid[S_CDONE]    = buf_done_valid;
    src_valid[S_FREE]     = buf_free_valid;
    src_valid[S_ACK]      = buf_ack_valid && evt_room && inval_room;
    src_valid[S_FW_ABORT] = buf_fw_abort_valid;
    src_valid[S_IMM]      = imm_valid_i;
    src_valid[S_BE_DROP]  = be_drop_valid_i;
    src_valid[S_MB_DROP]  = mb_drop_valid_i;
    src_valid[S_TIMEOUT]  = tout_valid_i && evt_room && abt_room;
    src_valid[S_BE_XFER]  = buf_xfer_valid && !be_xfer_wait && xfer_room;
    src_valid[S_EVT_ACK]  = buf_evt_ack_valid;
    if (!enable_i) begin
      src_valid = '0;
    end
  end

  // ==========================================================================
  // Select stage
  // ==========================================================================
  // Allocation is taken in every cycle it is offered, because the landing
  // has already popped its tag. A sweep tag that has waited SWEEP_WAIT cycles
  // comes next, because a function reset waits for the sweep. Every other
  // cycle goes to one of three classes in turn: the back-end dispatch event,
  // the mailbox dispatch event and the round robin of the other sources. The
  // round robin asks for its turn only once a source has waited a cycle, so
  // the turn is chosen from registers and never from a source's room. A
  // cycle that no class asks for goes to the sweep, then to the round robin.

  localparam int unsigned SWEEP_WAIT = 2;
  localparam int unsigned WAIT_W = $clog2(SWEEP_WAIT + 1);

  typedef enum logic [1:0] {
    CLS_BE_DISP = 2'd0,
    CLS_MB_DISP = 2'd1,
    CLS_RR      = 2'd2
  } cls_e;

  logic       [SRC_W-1:0] rr_ptr_q;
  logic       [SRC_W-1:0] rr_idx;
  logic                   rr_any;
  logic                   rr_wait_q;
  cls_e                   cls_ptr_q;
  logic                   cls_be;
  logic                   cls_mb;
  logic                   cls_rr;
  logic                   cls_none;
  logic                   slot;
  logic                   be_take;
  logic                   mb_take;
  logic                   rr_take;
  logic                   sweep_take;
  logic                   sweep_room;
  logic                   sweep_first;
  logic      [WAIT_W-1:0] sweep_wait_q;
  logic                   sweep_turn_q;
  logic                   grant_any;
  trk_event_t             grant_event;

  always_comb begin
    logic [SRC_W-1:0] idx;
    rr_idx = '0;
    rr_any = 1'b0;
    idx    = rr_ptr_q;
    for (int i = 0; i < NUM_SRC; i++) begin
      if (!rr_any && src_valid[idx]) begin
        rr_any = 1'b1;
        rr_idx = idx;
      end
      idx = (idx == SRC_W'(NUM_SRC - 1)) ? '0 : idx + 1'b1;
    end
  end

  // Class turn, from registers only
  always_comb begin
    logic be_req;
    logic mb_req;
    logic rr_req;
    be_req = be_disp_valid_i;
    mb_req = mb_disp_valid_i;
    rr_req = rr_wait_q;
    cls_be = 1'b0;
    cls_mb = 1'b0;
    cls_rr = 1'b0;
    unique case (cls_ptr_q)
      CLS_MB_DISP: begin
        cls_mb = mb_req;
        cls_rr = !mb_req && rr_req;
        cls_be = !mb_req && !rr_req && be_req;
      end
      CLS_RR: begin
        cls_rr = rr_req;
        cls_be = !rr_req && be_req;
        cls_mb = !rr_req && !be_req && mb_req;
      end
      default: begin
        cls_be = be_req;
        cls_mb = !be_req && mb_req;
        cls_rr = !be_req && !mb_req && rr_req;
      end
    endcase
    cls_none = !be_req && !mb_req && !rr_req;
  end

  assign sweep_room = enable_i && sweep_valid_i && evt_room && inval_room && !alloc_i;
  assign sweep_first = sweep_turn_q && sweep_room;
  assign slot = enable_i && !alloc_i && !sweep_first;
  assign be_take = slot && cls_be;
  assign mb_take = slot && cls_mb;
  assign sweep_take = sweep_first || (slot && cls_none && sweep_room);
  assign rr_take = rr_any && slot && (cls_rr || (cls_none && !sweep_room));
  assign grant_any = alloc_i || be_take || mb_take || sweep_take || rr_take;

  // Sweep turn
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_wait_q <= '0;
      sweep_turn_q <= 1'b0;
    end else if (!sweep_valid_i || sweep_take) begin
      sweep_wait_q <= '0;
      sweep_turn_q <= 1'b0;
    end else if (!sweep_turn_q) begin
      sweep_wait_q <= sweep_wait_q + 1'b1;
      sweep_turn_q <= sweep_wait_q == WAIT_W'(SWEEP_WAIT - 1);
    end
  end

  // A class turn given to the round robin while no source is left to take
  // it is spent all the same, so the dispatch events never wait behind more
  // than one turn of each other class
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cls_ptr_q <= CLS_BE_DISP;
      rr_wait_q <= 1'b0;
    end else begin
      if (be_take) begin
        cls_ptr_q <= CLS_MB_DISP;
      end else if (mb_take) begin
        cls_ptr_q <= CLS_RR;
      end else if ((slot && cls_rr) || rr_take) begin
        cls_ptr_q <= CLS_BE_DISP;
      end
      rr_wait_q <= rr_any && !rr_take;
    end
  end

  always_comb begin
    src_grant = '0;
    if (rr_take) begin
      src_grant[rr_idx] = 1'b1;
    end
  end

  always_comb begin
    grant_event = src_event[rr_idx];
    if (alloc_i) begin
      grant_event       = '0;
      grant_event.ev    = TRK_EV_ALLOC;
      grant_event.tag   = alloc_tag_i;
      grant_event.gen   = alloc_gen_i;
      grant_event.func  = alloc_func_i;
      grant_event.admin = alloc_admin_i;
      grant_event.aer   = alloc_aer_i;
      grant_event.imm   = alloc_imm_i;
    end else if (be_take) begin
      grant_event     = '0;
      grant_event.ev  = TRK_EV_BE_DISP;
      grant_event.tag = be_disp_tag_i;
    end else if (mb_take) begin
      grant_event     = '0;
      grant_event.ev  = TRK_EV_MB_DISP;
      grant_event.tag = mb_disp_tag_i;
    end else if (sweep_take) begin
      grant_event     = '0;
      grant_event.ev  = TRK_EV_SWEEP;
      grant_event.tag = sweep_tag_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_ptr_q    <= '0;
      dec_q       <= '0;
      dec_valid_q <= 1'b0;
      wr_ev_q     <= TRK_EV_BE_CPL;
      wr_valid_q  <= 1'b0;
    end else begin
      dec_valid_q <= grant_any;
      if (grant_any) begin
        dec_q <= grant_event;
      end
      if (rr_take) begin
        rr_ptr_q <= (rr_idx == SRC_W'(NUM_SRC - 1)) ? '0 : rr_idx + 1'b1;
      end
      wr_valid_q <= dec_valid_q;
      wr_ev_q    <= dec_q.ev;
    end
  end

  // ==========================================================================
  // Places reserved for buffered sources
  // ==========================================================================
  // The readies of chunk_start, tag_free and fw_abort rise only while the
  // queue that each may fill has a place for every entry buffered after a
  // push, counting the event granted in this cycle. A buffered entry then
  // waits only for its turn, so a chunk done held behind a start always moves
  // on, and a free or an abort is decided within a few cycles of its handshake.

  logic       start_push;
  logic       free_push;
  logic       abort_push;
  logic [1:0] start_count_next;
  logic [1:0] free_count_next;
  logic [1:0] abort_count_next;
  logic [3:0] stray_next;
  logic [3:0] inval_next;
  logic [3:0] abt_next;

  assign start_push = chunk_start_valid_i && chunk_start_ready_o;
  assign free_push = tag_free_valid_i && tag_free_ready_o;
  assign abort_push = fw_abort_valid_i && fw_abort_ready_o;
  assign start_count_next = buf_start_count + 2'(start_push) - 2'(src_grant[S_CSTART]);
  assign free_count_next = buf_free_count + 2'(free_push) - 2'(src_grant[S_FREE]);
  assign abort_count_next = buf_abort_count + 2'(abort_push) - 2'(src_grant[S_FW_ABORT]);
  assign stray_next = stray_used + 4'(start_count_next) + 4'(src_grant[S_CSTART]);
  assign inval_next = inval_used + 4'(free_count_next)
                    + 4'(src_grant[S_FREE] || src_grant[S_ACK] || src_grant[S_FW_CPL]
                         || sweep_take);
  assign abt_next = abt_used + 4'(abort_count_next)
                  + 4'(src_grant[S_FW_ABORT] || src_grant[S_TIMEOUT]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_room_q <= 1'b0;
      free_room_q  <= 1'b0;
      abort_room_q <= 1'b0;
    end else begin
      start_room_q <= 32'(stray_next) < STRAY_DEPTH;
      free_room_q  <= 32'(inval_next) < INVAL_DEPTH;
      abort_room_q <= 32'(abt_next) < ABT_DEPTH;
    end
  end

  assign rd_en_o        = grant_any;
  assign rd_tag_o       = grant_event.tag;
  assign dec_valid_o    = dec_valid_q;
  assign dec_o          = dec_q;

  assign be_disp_take_o = be_take;
  assign mb_disp_take_o = mb_take;
  assign imm_take_o     = src_grant[S_IMM];
  assign be_drop_take_o = src_grant[S_BE_DROP];
  assign mb_drop_take_o = src_grant[S_MB_DROP];
  assign sweep_take_o   = sweep_take;
  assign tout_take_o    = src_grant[S_TIMEOUT];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [8:0] buf_heads_valid;

  assign buf_heads_valid = {
    buf_xfer_valid,
    buf_cpl_valid,
    buf_ack_valid,
    buf_fw_cpl_valid,
    buf_evt_ack_valid,
    buf_start_valid,
    buf_done_valid,
    buf_free_valid,
    buf_fw_abort_valid
  };

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_alloc_enabled, alloc_i |-> enable_i)
  `HN_ASSERT(a_alloc_spaced, alloc_i |=> !alloc_i)
  `HN_ASSERT(a_one_grant, $onehot0({alloc_i, be_take, mb_take, sweep_take, src_grant}))
  `HN_COVER(c_alloc_and_disp, alloc_i && (be_disp_valid_i || mb_disp_valid_i))
  `HN_COVER(c_both_disp, be_disp_valid_i && mb_disp_valid_i && !alloc_i)
  `HN_COVER(c_cpl_behind_disp, buf_cpl_valid && be_cpl_wait)
  `HN_COVER(c_start_behind_disp, buf_start_valid && start_wait)
  `HN_ASSERT(a_idle_buffers_quiet, inbuf_empty_o |-> (buf_heads_valid == '0))
  `HN_ASSERT(a_start_has_room, buf_start_valid |-> (32'(stray_used) < STRAY_DEPTH))
  `HN_ASSERT(a_free_has_room, buf_free_valid |-> (32'(inval_used) < INVAL_DEPTH))
  `HN_ASSERT(a_abort_has_room, buf_fw_abort_valid |-> (32'(abt_used) < ABT_DEPTH))
  `HN_COVER(c_start_no_room, chunk_start_valid_i && !start_room_q)
  `HN_ASSERT(a_rr_take_valid, rr_take |-> rr_any)
  `HN_ASSERT(a_alloc_taken, alloc_i |-> grant_any)
  `HN_COVER(c_sweep_turn, sweep_first && (be_disp_valid_i || mb_disp_valid_i))
  `HN_COVER(c_rr_turn, slot && cls_rr && rr_take && (be_disp_valid_i || mb_disp_valid_i))
  `HN_COVER(c_rr_turn_spent, slot && cls_rr && !rr_any)

`ifndef SYNTHESIS
  // ==========================================================================
  // Wait bounds
  // ==========================================================================
  // Cycles in which a source is offered with room and not taken, counted
  // from the first such cycle in a row. A sweep tag is taken within
  // SWEEP_WAIT + 1 cycles. A dispatch event waits for at most one turn of
  // each other class, and each turn for at most one allocation and one sweep
  // turn. The round robin is taken at most RR_GAP cycles after its last
  // grant while a source waits, and a source waits behind at most every
  // other source of the round robin once.

  localparam int unsigned SWEEP_BOUND = SWEEP_WAIT + 1;
  localparam int unsigned DISP_BOUND = 8;
  localparam int unsigned RR_GAP = 10;
  localparam int unsigned RR_BOUND = RR_GAP - 1 + (NUM_SRC - 1) * RR_GAP;

  int unsigned sweep_wait_count_q;
  int unsigned be_wait_count_q;
  int unsigned mb_wait_count_q;
  int unsigned src_wait_count_q[NUM_SRC];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_wait_count_q <= 0;
      be_wait_count_q    <= 0;
      mb_wait_count_q    <= 0;
      for (int s = 0; s < NUM_SRC; s++) begin
        src_wait_count_q[s] <= 0;
      end
    end else begin
      sweep_wait_count_q <= (sweep_room && !sweep_take) ? sweep_wait_count_q + 1 : 0;
      be_wait_count_q    <= (enable_i && be_disp_valid_i && !be_take) ? be_wait_count_q + 1 : 0;
      mb_wait_count_q    <= (enable_i && mb_disp_valid_i && !mb_take) ? mb_wait_count_q + 1 : 0;
      for (int s = 0; s < NUM_SRC; s++) begin
        src_wait_count_q[s] <= (src_valid[s] && !src_grant[s]) ? src_wait_count_q[s] + 1 : 0;
      end
    end
  end

  `HN_ASSERT(a_sweep_wait_bound, sweep_wait_count_q <= SWEEP_BOUND)
  `HN_ASSERT(a_be_disp_wait_bound, be_wait_count_q <= DISP_BOUND)
  `HN_ASSERT(a_mb_disp_wait_bound, mb_wait_count_q <= DISP_BOUND)
  `HN_ASSERT(a_be_cpl_wait_bound, src_wait_count_q[S_BE_CPL] <= RR_BOUND)
  `HN_ASSERT(a_fw_cpl_wait_bound, src_wait_count_q[S_FW_CPL] <= RR_BOUND)
  `HN_ASSERT(a_chunk_start_wait_bound, src_wait_count_q[S_CSTART] <= RR_BOUND)
  `HN_ASSERT(a_chunk_done_wait_bound, src_wait_count_q[S_CDONE] <= RR_BOUND)
  `HN_ASSERT(a_tag_free_wait_bound, src_wait_count_q[S_FREE] <= RR_BOUND)
  `HN_ASSERT(a_abort_ack_wait_bound, src_wait_count_q[S_ACK] <= RR_BOUND)
  `HN_ASSERT(a_fw_abort_wait_bound, src_wait_count_q[S_FW_ABORT] <= RR_BOUND)
  `HN_ASSERT(a_imm_wait_bound, src_wait_count_q[S_IMM] <= RR_BOUND)
  `HN_ASSERT(a_be_drop_wait_bound, src_wait_count_q[S_BE_DROP] <= RR_BOUND)
  `HN_ASSERT(a_mb_drop_wait_bound, src_wait_count_q[S_MB_DROP] <= RR_BOUND)
  `HN_ASSERT(a_timeout_wait_bound, src_wait_count_q[S_TIMEOUT] <= RR_BOUND)
  `HN_ASSERT(a_be_xfer_wait_bound, src_wait_count_q[S_BE_XFER] <= RR_BOUND)
  `HN_ASSERT(a_evt_ack_wait_bound, src_wait_count_q[S_EVT_ACK] <= RR_BOUND)
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
