// ============================================================================
// hn_cmd_tracker_event.sv : tracker event arbiter and event stage
// ============================================================================

`include "hn_assert.svh"

module hn_cmd_tracker_event
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64,
    parameter int unsigned NUM_TAGS = 1024
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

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

    // Room downstream
    input logic xfer_room_i,
    input logic stray_room_i,
    input logic inval_room_i,

    // Per-tag row of the event's tag
    output tag_t     ev_tag_o,
    input  trk_row_t ev_row_i,
    output logic     ev_we_o,
    output trk_row_t ev_row_o,

    // Function state from the sweep
    input logic [NUM_FUNC-1:0] abort_out_i,
    input logic [NUM_FUNC-1:0] reclaim_mask_i,
    input logic [NUM_FUNC-1:0] release_mask_i,

    // Event stage results
    output logic            ev_valid_o,
    output logic            ev_is_xfer_o,
    output logic            ev_is_start_o,
    output logic            ev_is_done_o,
    output logic            ev_is_fw_cpl_o,
    output logic            ev_may_free_o,
    output func_t           ev_func_o,
    output status_t         ev_status_o,
    output logic     [31:0] ev_dw0_o,
    output be_xfer_t        ev_xfer_o,
    output logic            ev_free_o,
    output logic            ev_push_o,
    output logic            ev_inval_o,
    output logic            ev_quar_inc_o,
    output logic            ev_quar_dec_o,
    output logic            ev_join_o,
    output logic            ev_sts_we_o,
    output logic            ev_xfer_push_o,
    output logic            ev_xfer_failed_o,
    output logic            ev_xfer_stray_o,
    output logic            ev_start_stray_o,
    input  logic            ev_stray_retire_i,
    output logic            ev_func_abort_o,
    output logic            ev_func_ack_o,

    // Firmware events
    output fw_evt_t evt_o,
    output logic    evt_valid_o,
    input  logic    evt_ready_i,

    // Single-tag aborts
    output be_abort_t abt_head_o,
    output logic      abt_empty_o,
    input  logic      abt_pop_i
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned FIDX_W = $clog2(NUM_FUNC);
  localparam int unsigned TIDX_W = $clog2(NUM_TAGS);
  localparam int unsigned CHUNK_W = TRK_CHUNK_W;
  localparam int unsigned EVT_DEPTH = 4;
  localparam int unsigned ABT_DEPTH = 4;

  localparam logic [1:0] LS_NONE = 2'd0;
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
    EV_BE_XFER     = 4'd12,
    EV_EVT_ACK     = 4'd13
  } event_e;

  localparam int unsigned NUM_SRC = 14;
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
  localparam int unsigned S_EVT_ACK = 13;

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
  logic                                 init_done_q;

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
    src_event[S_IMM].tag        = imm_tag_i;

    src_event[S_BE_DROP].ev     = EV_BE_DROP;
    src_event[S_BE_DROP].tag    = be_drop_tag_i;

    src_event[S_MB_DROP].ev     = EV_MBOX_DROP;
    src_event[S_MB_DROP].tag    = mb_drop_tag_i;

    src_event[S_SWEEP].ev       = EV_SWEEP;
    src_event[S_SWEEP].tag      = sweep_tag_i;

    src_event[S_TIMEOUT].ev     = EV_TIMEOUT;
    src_event[S_TIMEOUT].tag    = tout_tag_i;
    src_event[S_TIMEOUT].gen    = tout_gen_i;

    src_event[S_BE_XFER].ev     = EV_BE_XFER;
    src_event[S_BE_XFER].tag    = be_xfer_i.tag;
    src_event[S_BE_XFER].xfer   = be_xfer_i;

    src_event[S_EVT_ACK].ev     = EV_EVT_ACK;
    src_event[S_EVT_ACK].tag    = evt_ack_i.tag;
    src_event[S_EVT_ACK].gen    = evt_ack_i.gen;
  end

  always_comb begin
    src_valid             = '0;
    // The input buffers hold a back-end completion behind the requests of its
    // tag. A firmware chunk start goes ahead of a firmware completion, so a
    // completion never joins before a chunk requested earlier.
    src_valid[S_BE_CPL]   = be_cpl_valid_i && evt_room;
    src_valid[S_FW_CPL]   = fw_cpl_valid_i && !chunk_start_valid_i && inval_room_i;
    src_valid[S_CSTART]   = chunk_start_valid_i && stray_room_i;
    src_valid[S_CDONE]    = chunk_done_valid_i;
    src_valid[S_FREE]     = tag_free_valid_i && inval_room_i;
    src_valid[S_ACK]      = be_abort_ack_valid_i && evt_room && inval_room_i;
    src_valid[S_FW_ABORT] = fw_abort_valid_i && abt_room;
    src_valid[S_IMM]      = imm_valid_i;
    src_valid[S_BE_DROP]  = be_drop_valid_i;
    src_valid[S_MB_DROP]  = mb_drop_valid_i;
    src_valid[S_SWEEP]    = sweep_valid_i && evt_room && inval_room_i;
    src_valid[S_TIMEOUT]  = tout_valid_i && evt_room && abt_room;
    src_valid[S_BE_XFER]  = be_xfer_valid_i && xfer_room_i;
    src_valid[S_EVT_ACK]  = evt_ack_valid_i;
    if (!enable_i || !init_done_q) begin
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
  assign imm_take_o           = src_grant[S_IMM];
  assign be_drop_take_o       = src_grant[S_BE_DROP];
  assign mb_drop_take_o       = src_grant[S_MB_DROP];
  assign sweep_take_o         = src_grant[S_SWEEP];
  assign tout_take_o          = src_grant[S_TIMEOUT];
  assign be_xfer_ready_o      = src_grant[S_BE_XFER];
  assign evt_ack_ready_o      = src_grant[S_EVT_ACK];

  // ==========================================================================
  // Event stage
  // ==========================================================================

  trk_row_t               rd;
  logic      [FIDX_W-1:0] rd_fidx;

  logic                   ev_set_done;
  logic                   ev_clr_fwheld;
  logic                   ev_chunk_inc;
  logic                   ev_chunk_dec;
  logic                   ev_lstat_we;
  logic      [       1:0] ev_lstat;
  logic                   ev_set_abort;
  logic                   ev_clr_abort;
  logic                   ev_set_fwait;
  logic                   ev_set_tout;
  logic                   ev_free;
  logic                   ev_set_quar;
  logic                   ev_set_acked;
  logic                   ev_release;
  logic                   ev_abort_push;
  logic                   ev_evt_push;
  evt_code_e              ev_evt_code;
  logic                   ev_stray;

  assign ev_tag_o = ev_q.tag;
  assign rd       = ev_row_i;

  // ==========================================================================
  // Chunk counts
  // ==========================================================================
  // The chunk counts are the largest per-tag field and only the event stage
  // reads them, so they sit in a RAM read in the grant cycle. The row written
  // at the end of the previous cycle is forwarded, because the RAM returns
  // the old word for a read of the address written in the same cycle. A tag
  // is freed with no chunk in flight, so allocation need not clear its count,
  // and after reset the counts are cleared while the free list fills.

  logic [ TIDX_W-1:0] grant_tidx;
  logic [CHUNK_W-1:0] chunk_rdata;
  logic [CHUNK_W-1:0] rd_chunks;
  logic [CHUNK_W-1:0] chunk_next;
  logic               chunk_we;
  logic               fwd_valid_q;
  logic [ TIDX_W-1:0] fwd_tidx_q;
  logic [CHUNK_W-1:0] fwd_chunks_q;
  logic [ TIDX_W-1:0] init_ptr_q;

  assign grant_tidx = src_event[grant_idx].tag[TIDX_W-1:0];
  assign chunk_we = ev_chunk_inc || ev_chunk_dec;
  assign chunk_next = ev_chunk_inc ? rd_chunks + 1'b1 : rd_chunks - 1'b1;
  assign rd_chunks  = (fwd_valid_q && (fwd_tidx_q == ev_q.tag[TIDX_W-1:0])) ? fwd_chunks_q
                    : chunk_rdata;

  hn_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(CHUNK_W)
  ) u_chunk_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (grant_any),
      .raddr_i(grant_tidx),
      .rdata_o(chunk_rdata),
      .we_i   (chunk_we || !init_done_q),
      .waddr_i(init_done_q ? ev_q.tag[TIDX_W-1:0] : init_ptr_q),
      .wdata_i(init_done_q ? chunk_next : '0)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q  <= 1'b0;
      fwd_tidx_q   <= '0;
      fwd_chunks_q <= '0;
      init_done_q  <= 1'b0;
      init_ptr_q   <= '0;
    end else begin
      fwd_valid_q <= chunk_we;
      if (chunk_we) begin
        fwd_tidx_q   <= ev_q.tag[TIDX_W-1:0];
        fwd_chunks_q <= chunk_next;
      end
      if (!init_done_q) begin
        init_ptr_q  <= init_ptr_q + 1'b1;
        init_done_q <= (init_ptr_q == TIDX_W'(NUM_TAGS - 1));
      end
    end
  end
  assign rd_fidx = rd.func[FIDX_W-1:0];

  always_comb begin
    logic held_by_abort;
    ev_set_done      = 1'b0;
    ev_clr_fwheld    = 1'b0;
    ev_chunk_inc     = 1'b0;
    ev_chunk_dec     = 1'b0;
    ev_lstat_we      = 1'b0;
    ev_lstat         = LS_NONE;
    ev_set_abort     = 1'b0;
    ev_clr_abort     = 1'b0;
    ev_set_fwait     = 1'b0;
    ev_set_tout      = 1'b0;
    ev_free          = 1'b0;
    ev_set_quar      = 1'b0;
    ev_set_acked     = 1'b0;
    ev_release       = 1'b0;
    ev_inval_o       = 1'b0;
    ev_join_o        = 1'b0;
    ev_sts_we_o      = 1'b0;
    ev_abort_push    = 1'b0;
    ev_evt_push      = 1'b0;
    ev_evt_code      = EVT_STRAY_CPL;
    ev_stray         = 1'b0;
    ev_func_abort_o  = 1'b0;
    ev_func_ack_o    = 1'b0;
    ev_xfer_push_o   = 1'b0;
    ev_xfer_failed_o = 1'b0;
    ev_xfer_stray_o  = 1'b0;
    ev_start_stray_o = 1'b0;
    held_by_abort    = rd.tag_abort || (abort_out_i[rd_fidx] && rd.bedisp);

    if (ev_valid_q) begin
      unique case (ev_q.ev)
        EV_BE_CPL: begin
          if (rd.busy && rd.bedisp && !rd.done) begin
            ev_set_done = 1'b1;
            ev_sts_we_o = 1'b1;
            ev_join_o   = (rd_chunks == '0);
          end else begin
            ev_stray    = 1'b1;
            ev_evt_push = 1'b1;
            ev_evt_code = EVT_STRAY_CPL;
          end
        end

        EV_FW_CPL: begin
          // The command stops being live for firmware here, so its context
          // is invalidated now rather than at the free
          if (rd.busy && rd.fwheld && !rd.done && (rd.gen == ev_q.gen)) begin
            ev_set_done   = 1'b1;
            ev_clr_fwheld = 1'b1;
            ev_sts_we_o   = 1'b1;
            ev_join_o     = (rd_chunks == '0);
            ev_inval_o    = 1'b1;
          end
        end

        // A firmware chunk is counted only while firmware holds the command.
        // A late one, after a reclaim, is absorbed like a stray request.
        EV_CHUNK_START: begin
          if (rd.busy && rd.fwheld && !rd.done) begin
            ev_chunk_inc = 1'b1;
          end else begin
            ev_start_stray_o = 1'b1;
          end
        end

        EV_BE_XFER: begin
          ev_xfer_push_o = 1'b1;
          if (rd.busy && rd.bedisp && !rd.done) begin
            ev_chunk_inc     = 1'b1;
            ev_xfer_failed_o = (rd.lstat == LS_DATA_ERROR) || (rd.lstat == LS_PRP_ERROR);
          end else begin
            ev_xfer_stray_o  = 1'b1;
            ev_xfer_failed_o = 1'b1;
          end
        end

        EV_CHUNK_DONE: begin
          // A stray chunk finishing is absorbed by the stray table
          if (rd.busy && !ev_stray_retire_i) begin
            ev_chunk_dec = 1'b1;
            ev_join_o    = rd.done && (rd_chunks == CHUNK_W'(1));
            if ((ev_q.cstat != CHUNK_OK) && (rd.lstat == LS_NONE)) begin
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
            ev_func_ack_o = 1'b1;
          end else begin
            ev_clr_abort = 1'b1;
            ev_free      = rd.fwait && !(abort_out_i[rd_fidx] && rd.bedisp);
          end
        end

        EV_FW_ABORT: begin
          if (ev_q.whole) begin
            ev_func_abort_o = 1'b1;
          end else if (rd.busy && (rd.func == ev_q.func) && rd.bedisp && !rd.done && !rd.tag_abort) begin
            ev_abort_push = 1'b1;
            ev_set_abort  = 1'b1;
          end
        end

        EV_IMMEDIATE, EV_BE_DROP, EV_MBOX_DROP: begin
          ev_set_done = 1'b1;
          ev_join_o   = 1'b1;
        end

        EV_SWEEP: begin
          if (rd.busy && reclaim_mask_i[rd_fidx] && rd.fwheld && !rd.done) begin
            ev_set_done   = 1'b1;
            ev_clr_fwheld = 1'b1;
            ev_join_o     = (rd_chunks == '0);
            ev_evt_push   = 1'b1;
            ev_evt_code   = EVT_FUNC_RESET;
            ev_set_quar   = 1'b1;
            ev_inval_o    = 1'b1;
          end else if (rd.busy && release_mask_i[rd_fidx] && rd.fwait && !held_by_abort) begin
            ev_free = 1'b1;
          end
        end

        EV_TIMEOUT: begin
          if (rd.busy && (rd.gen == ev_q.gen) && !rd.done && !rd.aer && !rd.tout) begin
            ev_set_tout = 1'b1;
            ev_evt_push = 1'b1;
            ev_evt_code = EVT_CMD_TIMEOUT;
            if (rd.bedisp && !rd.tag_abort) begin
              ev_abort_push = 1'b1;
              ev_set_abort  = 1'b1;
            end
          end
        end

        // The generation the command had is gen while the tag is busy and
        // gen - 1 once it has been freed
        EV_EVT_ACK: begin
          if (rd.quar && !rd.acked) begin
            if (rd.busy && (rd.gen == ev_q.gen)) begin
              ev_set_acked = 1'b1;
            end else if (!rd.busy && (gen_t'(rd.gen - 1'b1) == ev_q.gen)) begin
              ev_release = 1'b1;
            end
          end
        end

        default: begin
        end
      endcase
    end
  end

  // New row. Only an event that changes the row writes it, because an event
  // on a free tag may meet the allocation of that tag.
  always_comb begin
    ev_row_o = rd;
    if (ev_set_done) begin
      ev_row_o.done = 1'b1;
    end
    if (ev_clr_fwheld) begin
      ev_row_o.fwheld = 1'b0;
    end
    if (ev_lstat_we) begin
      ev_row_o.lstat = ev_lstat;
    end
    if (ev_set_abort) begin
      ev_row_o.tag_abort = 1'b1;
    end
    if (ev_clr_abort) begin
      ev_row_o.tag_abort = 1'b0;
    end
    if (ev_set_fwait) begin
      ev_row_o.fwait = 1'b1;
    end
    if (ev_set_tout) begin
      ev_row_o.tout = 1'b1;
    end
    if (ev_set_quar) begin
      ev_row_o.quar  = 1'b1;
      ev_row_o.acked = 1'b0;
    end
    if (ev_set_acked) begin
      ev_row_o.acked = 1'b1;
    end
    if (ev_release) begin
      ev_row_o.quar = 1'b0;
    end
    if (ev_free) begin
      ev_row_o.busy   = 1'b0;
      ev_row_o.gen    = rd.gen + 1'b1;
      ev_row_o.bedisp = 1'b0;
      ev_row_o.fwheld = 1'b0;
      ev_row_o.done   = 1'b0;
      ev_row_o.tag_abort = 1'b0;
      ev_row_o.fwait  = 1'b0;
      if (rd.acked) begin
        ev_row_o.quar  = 1'b0;
        ev_row_o.acked = 1'b0;
      end
    end
  end

  assign ev_we_o = ev_set_done || ev_clr_fwheld || ev_lstat_we
                 || ev_set_abort || ev_clr_abort || ev_set_fwait || ev_set_tout || ev_free
                 || ev_set_quar || ev_set_acked || ev_release;

  // A quarantined tag goes to the free list only once firmware has
  // acknowledged its reset event
  assign ev_push_o = (ev_free && (!rd.quar || rd.acked)) || ev_release;
  assign ev_quar_inc_o = ev_free && rd.quar && !rd.acked;
  assign ev_quar_dec_o = ev_release;

  assign ev_valid_o = ev_valid_q;
  assign ev_is_xfer_o = ev_valid_q && (ev_q.ev == EV_BE_XFER);
  assign ev_is_start_o = ev_valid_q && (ev_q.ev == EV_CHUNK_START);
  assign ev_is_done_o = ev_valid_q && (ev_q.ev == EV_CHUNK_DONE);
  assign ev_is_fw_cpl_o = ev_valid_q && (ev_q.ev == EV_FW_CPL);
  assign ev_may_free_o = ev_valid_q
                       && (ev_q.ev inside {EV_TAG_FREE, EV_ABORT_ACK, EV_SWEEP, EV_FW_CPL});
  assign ev_func_o = ev_q.func;
  assign ev_status_o = ev_q.status;
  assign ev_dw0_o = ev_q.dw0;
  assign ev_xfer_o = ev_q.xfer;
  assign ev_free_o = ev_free;

  // ==========================================================================
  // Firmware events and single-tag aborts
  // ==========================================================================

  fw_evt_t   ev_evt;
  logic      evt_empty;
  be_abort_t ev_abort;

  // An abort acknowledgement reports the function and tag it echoes, with
  // bit 15 of info set for a whole-function abort
  always_comb begin
    ev_evt = '{code: ev_evt_code, func: ev_stray ? '0 : rd.func, info: 16'(ev_q.tag)};
    if (ev_q.ev == EV_ABORT_ACK) begin
      ev_evt.func = ev_q.func;
      ev_evt.info = {ev_q.whole, 5'b0, ev_q.tag};
    end
    // A reclaim names the generation the command had, so firmware forgets
    // only that command and not a newer one on the same tag
    if (ev_q.ev == EV_SWEEP) begin
      ev_evt.info = {2'b0, rd.gen, ev_q.tag};
    end
  end
  assign ev_abort = '{whole_func: 1'b0, func: rd.func, tag: ev_q.tag};

  // Unused FIFO outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */
  hn_fifo #(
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
  hn_fifo #(
      .DEPTH(ABT_DEPTH),
      .WIDTH($bits(be_abort_t))
  ) u_abort_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ev_abort_push),
      .data_i (ev_abort),
      .pop_i  (abt_pop_i),
      .data_o (abt_head_o),
      .empty_o(abt_empty_o),
      .full_o (),
      .count_o(abt_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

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
    if (ev_xfer_stray_o) begin
      $warning("%m: back-end transfer request for tag %0d that the back end does not hold",
               ev_q.tag);
    end
  end
`endif

  `HN_ASSERT_HANDSHAKE(a_evt_hs, evt_valid_o, evt_ready_i, evt_o)

  `HN_ASSERT(a_free_only_done, ev_free |-> (rd.busy && rd.done))
  `HN_ASSERT(a_free_not_aborted, ev_free |-> (!rd.tag_abort || (ev_q.ev == EV_ABORT_ACK)))
  `HN_ASSERT(a_tag_free_live, (ev_valid_q && ev_q.ev == EV_TAG_FREE) |-> (rd.busy && rd.done))
  `HN_ASSERT(a_chunk_live,
             (ev_valid_q && (ev_q.ev == EV_CHUNK_DONE) && !ev_stray_retire_i) |-> rd.busy)
  `HN_COVER(c_late_start, ev_start_stray_o)
  `HN_ASSERT(a_chunk_no_overflow, ev_chunk_inc |-> (rd_chunks != '1))
  `HN_ASSERT(a_chunk_no_underflow, ev_chunk_dec |-> (rd_chunks != '0))
  `HN_ASSERT(a_free_no_chunks, ev_free |-> (rd_chunks == '0))
  `HN_ASSERT(a_chunk_init_first, (ev_valid_q || grant_any) |-> init_done_q)
  `HN_ASSERT(a_join_once, ev_join_o |-> (rd.busy && (rd.done == (ev_q.ev == EV_CHUNK_DONE))))
  `HN_ASSERT(
      a_drop_no_chunks,
      (ev_valid_q && ev_q.ev inside {EV_IMMEDIATE, EV_BE_DROP, EV_MBOX_DROP}) |-> (rd.busy && rd_chunks == '0))
  `HN_ASSERT(a_write_live, ev_we_o |-> (rd.busy || ev_release))
  `HN_ASSERT(a_push_not_quarantined, ev_push_o |-> !ev_row_o.quar && !ev_row_o.busy)
  `HN_ASSERT(a_quar_only_admin, ev_set_quar |-> rd.admin)
  `HN_ASSERT(a_release_freed, ev_release |-> (!rd.busy && rd.quar && !rd.acked))
  `HN_ASSERT(a_acked_quarantined, (ev_we_o && ev_row_o.acked) |-> ev_row_o.quar)
  `HN_COVER(c_quarantine_enter, ev_quar_inc_o)
  `HN_COVER(c_ack_before_free, ev_set_acked)
  `HN_COVER(c_ack_after_free, ev_release)
  `HN_COVER(c_ack_dropped, ev_valid_q && (ev_q.ev == EV_EVT_ACK) && !ev_we_o)

  // Aborts
  `HN_ASSERT(
      a_ack_outstanding,
      (ev_valid_q && ev_q.ev == EV_ABORT_ACK && ev_q.whole) |-> abort_out_i[ev_q.func[FIDX_W-1:0]])
  `HN_ASSERT(a_ack_tag_outstanding,
             (ev_valid_q && ev_q.ev == EV_ABORT_ACK && !ev_q.whole) |-> rd.tag_abort)

  `HN_COVER(c_stray_cpl, ev_stray)
  `HN_COVER(c_cpl_waits_chunk, ev_valid_q && (ev_q.ev == EV_BE_CPL) && ev_set_done && !ev_join_o)
  `HN_COVER(c_free_waits_abort, ev_set_fwait)
  `HN_COVER(c_reclaim, ev_valid_q && ev_q.ev == EV_SWEEP && ev_evt_push)
  `HN_COVER(c_timeout, ev_set_tout)
  /* verilator lint_on SYNCASYNCNET */

endmodule
