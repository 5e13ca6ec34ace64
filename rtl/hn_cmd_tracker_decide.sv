// ============================================================================
// hn_cmd_tracker_decide.sv : tracker decide and write stages
// ============================================================================

`include "hn_assert.svh"

module hn_cmd_tracker_decide
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC  = 64,
    parameter int unsigned EVT_DEPTH = 4,
    parameter int unsigned ABT_DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Decide stage
    input logic       dec_valid_i,
    input trk_event_t dec_i,
    input trk_word_t  ram_word_i,
    input logic       stray_retire_i,

    // Function state from the sweep
    input logic [NUM_FUNC-1:0] abort_out_i,
    input logic [NUM_FUNC-1:0] reclaim_mask_i,
    input logic [NUM_FUNC-1:0] release_mask_i,

    // Write stage
    output logic             wr_valid_o,
    output tag_t             wr_tag_o,
    output logic             we_o,
    output trk_word_t        wr_word_o,
    output logic             wr_is_fw_cpl_o,
    output func_t            wr_func_o,
    output logic             wr_admin_o,
    output gen_t             wr_next_gen_o,
    output status_t          wr_status_o,
    output logic      [31:0] wr_dw0_o,
    output be_xfer_t         wr_xfer_o,
    output logic             wr_free_o,
    output logic             wr_push_o,
    output logic             wr_inval_o,
    output logic             wr_quar_inc_o,
    output logic             wr_quar_dec_o,
    output logic             wr_join_o,
    output logic             wr_sts_we_o,
    output logic             wr_xfer_push_o,
    output logic             wr_xfer_failed_o,
    output logic             wr_stray_o,
    output logic             wr_aer_hold_o,
    output logic             wr_aer_unhold_o,
    output logic             wr_func_abort_o,
    output logic             wr_func_ack_o,
    output func_t            wr_ev_func_o,

    // Firmware events
    output fw_evt_t       evt_o,
    output logic          evt_valid_o,
    input  logic          evt_ready_i,
    output logic    [2:0] evt_count_o,

    // Single-tag aborts
    output be_abort_t       abt_head_o,
    output logic            abt_empty_o,
    input  logic            abt_pop_i,
    output logic      [2:0] abt_count_o
);

  localparam int unsigned FIDX_W = $clog2(NUM_FUNC);
  localparam int unsigned CHUNK_W = TRK_CHUNK_W;

  typedef struct packed {
    logic        valid;
    trk_event_e  ev;
    tag_t        tag;
    func_t       ev_func;
    logic        whole;
    status_t     status;
    logic [31:0] dw0;
    be_xfer_t    xfer;
    logic        we;
    trk_word_t   word;
    func_t       func;
    logic        admin;
    gen_t        next_gen;
    logic        free;
    logic        push;
    logic        inval;
    logic        quar_inc;
    logic        quar_dec;
    logic        join_now;
    logic        sts_we;
    logic        xfer_push;
    logic        xfer_failed;
    logic        xfer_stray;
    logic        start_stray;
    logic        cpl_stray;
    logic        aer_hold;
    logic        aer_unhold;
    logic        func_abort;
    logic        func_ack;
    logic        evt_push;
    logic        evt_drop;
    fw_evt_t     evt;
    logic        abort_push;
    be_abort_t   tag_abort;
  } wr_t;

  wr_t                     wr_q;
  wr_t                     wr_d;

  // ==========================================================================
  // Forwarding
  // ==========================================================================
  // The RAM word was read while the event in the write stage was still being
  // decided, so a write of the same tag in this cycle is taken instead. The
  // state RAM itself returns the word written in the cycle of the read.

  trk_word_t               word;
  trk_row_t                rd;
  logic      [CHUNK_W-1:0] rd_chunks;
  logic      [ FIDX_W-1:0] rd_fidx;
  logic                    fwd_hit;

  assign fwd_hit   = wr_q.valid && wr_q.we && (wr_q.tag == dec_i.tag);
  assign word      = fwd_hit ? wr_q.word : ram_word_i;
  assign rd        = word.row;
  assign rd_chunks = word.chunks;
  assign rd_fidx   = rd.func[FIDX_W-1:0];

  // ==========================================================================
  // Decisions
  // ==========================================================================

  logic            set_done;
  logic            clr_fwheld;
  logic            chunk_inc;
  logic            chunk_dec;
  logic            lstat_we;
  trk_lstat_e      lstat;
  logic            set_abort;
  logic            clr_abort;
  logic            set_fwait;
  logic            set_tout;
  logic            free;
  logic            set_quar;
  logic            set_acked;
  logic            release_tag;
  logic            alloc;
  logic            set_bedisp;
  logic            set_fwheld;
  logic            inval;
  logic            join_now;
  logic            sts_we;
  logic            abort_push;
  logic            evt_push;
  evt_code_e       evt_code;
  logic            cpl_stray;
  logic            func_abort;
  logic            func_ack;
  logic            xfer_push;
  logic            xfer_failed;
  logic            xfer_stray;
  logic            start_stray;
  logic            stray_done;
  logic            evt_drop;
  logic            evt_place;
  logic            held_by_abort;

  assign held_by_abort = rd.tag_abort || (abort_out_i[rd_fidx] && rd.bedisp);

  // The back-end port never waits for firmware, so a stray request posts its
  // event only if the FIFO has a place after the push of the write stage.
  // The other sources count every request in the pipeline as a poster.
  assign evt_place = (32'(evt_count_o) + 32'(wr_q.evt_push)) < EVT_DEPTH;

  // The data mover returns a stray request's chunk with its own status
  assign stray_done = (dec_i.cstat == CHUNK_STRAY);

  always_comb begin
    set_done    = 1'b0;
    clr_fwheld  = 1'b0;
    chunk_inc   = 1'b0;
    chunk_dec   = 1'b0;
    lstat_we    = 1'b0;
    lstat       = LS_NONE;
    set_abort   = 1'b0;
    clr_abort   = 1'b0;
    set_fwait   = 1'b0;
    set_tout    = 1'b0;
    free        = 1'b0;
    set_quar    = 1'b0;
    set_acked   = 1'b0;
    release_tag = 1'b0;
    alloc       = 1'b0;
    set_bedisp  = 1'b0;
    set_fwheld  = 1'b0;
    inval       = 1'b0;
    join_now    = 1'b0;
    sts_we      = 1'b0;
    abort_push  = 1'b0;
    evt_push    = 1'b0;
    evt_code    = EVT_STRAY_CPL;
    cpl_stray   = 1'b0;
    func_abort  = 1'b0;
    func_ack    = 1'b0;
    xfer_push   = 1'b0;
    xfer_failed = 1'b0;
    xfer_stray  = 1'b0;
    start_stray = 1'b0;
    evt_drop    = 1'b0;

    if (dec_valid_i) begin
      unique case (dec_i.ev)
        TRK_EV_ALLOC: begin
          alloc = 1'b1;
        end

        TRK_EV_BE_DISP: begin
          set_bedisp = 1'b1;
        end

        TRK_EV_MB_DISP: begin
          set_fwheld = 1'b1;
        end

        TRK_EV_BE_CPL: begin
          if (rd.busy && rd.bedisp && !rd.done) begin
            set_done = 1'b1;
            sts_we   = 1'b1;
            join_now = (rd_chunks == '0);
          end else begin
            cpl_stray = 1'b1;
            evt_push  = 1'b1;
            evt_code  = EVT_STRAY_CPL;
          end
        end

        TRK_EV_FW_CPL: begin
          // The command stops being live for firmware here, so its context
          // is invalidated now rather than at the free
          if (rd.busy && rd.fwheld && !rd.done && (rd.gen == dec_i.gen)) begin
            set_done   = 1'b1;
            clr_fwheld = 1'b1;
            sts_we     = 1'b1;
            join_now   = (rd_chunks == '0);
            inval      = 1'b1;
          end
        end

        // A firmware chunk is counted only while firmware holds the command.
        // A late one, after a reclaim, is absorbed like a stray request.
        TRK_EV_CHUNK_START: begin
          if (rd.busy && rd.fwheld && !rd.done) begin
            chunk_inc = 1'b1;
          end else begin
            start_stray = 1'b1;
          end
        end

        // The back end holds the tag from the cycle after its dispatch
        // handshake to its completion. The input buffer marks a request made
        // outside that span that the row alone would take as live.
        TRK_EV_BE_XFER: begin
          xfer_push = 1'b1;
          if (rd.busy && rd.bedisp && !rd.done && !dec_i.refuse) begin
            chunk_inc   = 1'b1;
            xfer_failed = (rd.lstat != LS_NONE);
          end else begin
            xfer_stray  = 1'b1;
            xfer_failed = 1'b1;
            evt_push    = evt_place;
            evt_drop    = !evt_place;
            evt_code    = EVT_STRAY_CPL;
          end
        end

        // A stray chunk finishing is absorbed, by its status or by the stray
        // table
        TRK_EV_CHUNK_DONE: begin
          if (rd.busy && !stray_retire_i && !stray_done) begin
            chunk_dec = 1'b1;
            join_now  = rd.done && (rd_chunks == CHUNK_W'(1));
            if ((dec_i.cstat != CHUNK_OK) && (rd.lstat == LS_NONE)) begin
              lstat_we = 1'b1;
              lstat    = chunk_lstat(dec_i.cstat);
            end
          end
        end

        TRK_EV_TAG_FREE: begin
          if (held_by_abort) begin
            set_fwait = 1'b1;
          end else begin
            free = 1'b1;
          end
        end

        TRK_EV_ABORT_ACK: begin
          evt_push = 1'b1;
          evt_code = EVT_ABORT_DONE;
          if (dec_i.whole) begin
            func_ack = 1'b1;
          end else begin
            clr_abort = 1'b1;
            free      = rd.fwait && !(abort_out_i[rd_fidx] && rd.bedisp);
          end
        end

        TRK_EV_FW_ABORT: begin
          if (dec_i.whole) begin
            func_abort = 1'b1;
          end else if (rd.busy && (rd.func == dec_i.func) && rd.bedisp && !rd.done
                       && !rd.tag_abort) begin
            abort_push = 1'b1;
            set_abort  = 1'b1;
          end
        end

        TRK_EV_IMMEDIATE, TRK_EV_BE_DROP, TRK_EV_MBOX_DROP: begin
          set_done = 1'b1;
          join_now = 1'b1;
        end

        TRK_EV_SWEEP: begin
          if (rd.busy && reclaim_mask_i[rd_fidx] && rd.fwheld && !rd.done) begin
            set_done   = 1'b1;
            clr_fwheld = 1'b1;
            join_now   = (rd_chunks == '0);
            evt_push   = 1'b1;
            evt_code   = EVT_FUNC_RESET;
            set_quar   = 1'b1;
            inval      = 1'b1;
          end else if (rd.busy && release_mask_i[rd_fidx] && rd.fwait && !held_by_abort) begin
            free = 1'b1;
          end
        end

        TRK_EV_TIMEOUT: begin
          if (rd.busy && (rd.gen == dec_i.gen) && !rd.done && !rd.aer && !rd.tout) begin
            set_tout = 1'b1;
            evt_push = 1'b1;
            evt_code = EVT_CMD_TIMEOUT;
            if (rd.bedisp && !rd.tag_abort) begin
              abort_push = 1'b1;
              set_abort  = 1'b1;
            end
          end
        end

        // The generation the command had is gen while the tag is busy and
        // gen - 1 once it has been freed
        TRK_EV_EVT_ACK: begin
          if (rd.quar && !rd.acked) begin
            if (rd.busy && (rd.gen == dec_i.gen)) begin
              set_acked = 1'b1;
            end else if (!rd.busy && (gen_t'(rd.gen - 1'b1) == dec_i.gen)) begin
              release_tag = 1'b1;
            end
          end
        end

        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // New row
  // ==========================================================================
  // Only an event that changes the row writes it

  trk_word_t new_word;
  logic      we;

  always_comb begin
    new_word = word;
    if (set_done) begin
      new_word.row.done = 1'b1;
    end
    if (clr_fwheld) begin
      new_word.row.fwheld = 1'b0;
    end
    if (lstat_we) begin
      new_word.row.lstat = lstat;
    end
    if (set_abort) begin
      new_word.row.tag_abort = 1'b1;
    end
    if (clr_abort) begin
      new_word.row.tag_abort = 1'b0;
    end
    if (set_fwait) begin
      new_word.row.fwait = 1'b1;
    end
    if (set_tout) begin
      new_word.row.tout = 1'b1;
    end
    if (set_quar) begin
      new_word.row.quar  = 1'b1;
      new_word.row.acked = 1'b0;
    end
    if (set_acked) begin
      new_word.row.acked = 1'b1;
    end
    if (release_tag) begin
      new_word.row.quar = 1'b0;
    end
    if (set_bedisp) begin
      new_word.row.bedisp = 1'b1;
    end
    if (set_fwheld) begin
      new_word.row.fwheld = 1'b1;
      new_word.row.mbdisp = 1'b1;
    end
    if (chunk_inc) begin
      new_word.chunks = rd_chunks + 1'b1;
    end
    if (chunk_dec) begin
      new_word.chunks = rd_chunks - 1'b1;
    end
    if (free) begin
      new_word.row.busy      = 1'b0;
      new_word.row.gen       = rd.gen + 1'b1;
      new_word.row.bedisp    = 1'b0;
      new_word.row.fwheld    = 1'b0;
      new_word.row.done      = 1'b0;
      new_word.row.tag_abort = 1'b0;
      new_word.row.fwait     = 1'b0;
      if (rd.acked) begin
        new_word.row.quar  = 1'b0;
        new_word.row.acked = 1'b0;
      end
    end
    // The count is kept, because a tag is freed with no chunk in flight
    if (alloc) begin
      new_word.row = '{
          busy: 1'b1,
          gen: rd.gen,
          func: dec_i.func,
          admin: dec_i.admin,
          aer: dec_i.aer,
          bedisp: 1'b0,
          fwheld: 1'b0,
          done: 1'b0,
          lstat: dec_i.imm ? LS_INVALID_FIELD : LS_NONE,
          tag_abort: 1'b0,
          fwait: 1'b0,
          tout: 1'b0,
          quar: 1'b0,
          acked: 1'b0,
          mbdisp: 1'b0
      };
    end
  end

  assign we = set_done || clr_fwheld || lstat_we || set_abort || clr_abort || set_fwait || set_tout
            || free || set_quar || set_acked || release_tag || alloc || set_bedisp || set_fwheld
            || chunk_inc || chunk_dec;

  // ==========================================================================
  // Write stage register
  // ==========================================================================

  fw_evt_t   evt;
  be_abort_t tag_abort;

  // An abort acknowledgement reports the function and tag it echoes, with
  // bit 15 of info set for a whole-function abort. A reclaim names the
  // generation the command had, so firmware forgets only that command.
  always_comb begin
    evt = '{
        code: evt_code,
        func: (cpl_stray || xfer_stray) ? '0 : rd.func,
        info: 16'(dec_i.tag)
    };
    if (xfer_stray) begin
      evt.info[15] = 1'b1;
    end
    if (dec_i.ev == TRK_EV_ABORT_ACK) begin
      evt.func = dec_i.func;
      evt.info = {dec_i.whole, 5'b0, dec_i.tag};
    end
    if (dec_i.ev == TRK_EV_SWEEP) begin
      evt.info = {2'b0, rd.gen, dec_i.tag};
    end
  end
  assign tag_abort = '{whole_func: 1'b0, func: rd.func, tag: dec_i.tag};

  // A quarantined tag goes to the free list only once firmware has
  // acknowledged its reset event
  always_comb begin
    wr_d             = '0;
    wr_d.valid       = dec_valid_i;
    wr_d.ev          = dec_i.ev;
    wr_d.tag         = dec_i.tag;
    wr_d.ev_func     = dec_i.func;
    wr_d.whole       = dec_i.whole;
    wr_d.status      = dec_i.status;
    wr_d.dw0         = dec_i.dw0;
    wr_d.xfer        = dec_i.xfer;
    wr_d.we          = we;
    wr_d.word        = new_word;
    wr_d.func        = rd.func;
    wr_d.admin       = rd.admin;
    wr_d.next_gen    = rd.gen + 1'b1;
    wr_d.free        = free;
    wr_d.push        = (free && (!rd.quar || rd.acked)) || release_tag;
    wr_d.inval       = inval;
    wr_d.quar_inc    = free && rd.quar && !rd.acked;
    wr_d.quar_dec    = release_tag;
    wr_d.join_now    = join_now;
    wr_d.sts_we      = sts_we;
    wr_d.xfer_push   = xfer_push;
    wr_d.xfer_failed = xfer_failed;
    wr_d.xfer_stray  = xfer_stray;
    wr_d.start_stray = start_stray;
    wr_d.cpl_stray   = cpl_stray;
    wr_d.aer_hold    = set_fwheld && rd.aer;
    wr_d.aer_unhold  = free && rd.aer && rd.mbdisp;
    wr_d.func_abort  = func_abort;
    wr_d.func_ack    = func_ack;
    wr_d.evt_push    = evt_push;
    wr_d.evt_drop    = evt_drop;
    wr_d.evt         = evt;
    wr_d.abort_push  = abort_push;
    wr_d.tag_abort   = tag_abort;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
    end else begin
      wr_q <= wr_d;
    end
  end

  assign wr_valid_o       = wr_q.valid;
  assign wr_tag_o         = wr_q.tag;
  assign we_o             = wr_q.valid && wr_q.we;
  assign wr_word_o        = wr_q.word;
  assign wr_is_fw_cpl_o   = wr_q.valid && (wr_q.ev == TRK_EV_FW_CPL);
  assign wr_func_o        = wr_q.func;
  assign wr_admin_o       = wr_q.admin;
  assign wr_next_gen_o    = wr_q.next_gen;
  assign wr_status_o      = wr_q.status;
  assign wr_dw0_o         = wr_q.dw0;
  assign wr_xfer_o        = wr_q.xfer;
  assign wr_free_o        = wr_q.free;
  assign wr_push_o        = wr_q.push;
  assign wr_inval_o       = wr_q.inval;
  assign wr_quar_inc_o    = wr_q.quar_inc;
  assign wr_quar_dec_o    = wr_q.quar_dec;
  assign wr_join_o        = wr_q.join_now;
  assign wr_sts_we_o      = wr_q.sts_we;
  assign wr_xfer_push_o   = wr_q.xfer_push;
  assign wr_xfer_failed_o = wr_q.xfer_failed;
  assign wr_stray_o       = wr_q.xfer_stray || wr_q.start_stray;
  assign wr_aer_hold_o    = wr_q.aer_hold;
  assign wr_aer_unhold_o  = wr_q.aer_unhold;
  assign wr_func_abort_o  = wr_q.func_abort;
  assign wr_func_ack_o    = wr_q.func_ack;
  assign wr_ev_func_o     = wr_q.ev_func;

  // ==========================================================================
  // Firmware events and single-tag aborts
  // ==========================================================================

  logic evt_empty;

  // Unused FIFO outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */
  hn_fifo #(
      .DEPTH(EVT_DEPTH),
      .WIDTH($bits(fw_evt_t))
  ) u_evt_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wr_q.evt_push),
      .data_i (wr_q.evt),
      .pop_i  (evt_valid_o && evt_ready_i),
      .data_o (evt_o),
      .empty_o(evt_empty),
      .full_o (),
      .count_o(evt_count_o)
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
      .push_i (wr_q.abort_push),
      .data_i (wr_q.tag_abort),
      .pop_i  (abt_pop_i),
      .data_o (abt_head_o),
      .empty_o(abt_empty_o),
      .full_o (),
      .count_o(abt_count_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Fields that no write-stage output carries
  logic unused_wr;

  assign unused_wr = ^{wr_q.whole, wr_q.evt_drop};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */

`ifndef SYNTHESIS
  // A stray completion is a back-end fault that the design absorbs
  always_ff @(posedge clk_i) begin
    if (wr_q.cpl_stray) begin
      $warning("%m: back-end completion for tag %0d that is not outstanding", wr_q.tag);
    end
    if (wr_q.xfer_stray) begin
      $warning("%m: back-end transfer request for tag %0d that the back end does not hold",
               wr_q.tag);
    end
  end
`endif

  `HN_ASSERT_HANDSHAKE(a_evt_hs, evt_valid_o, evt_ready_i, evt_o)
  `HN_ASSERT(a_evt_no_overflow, wr_q.evt_push |-> (32'(evt_count_o) < EVT_DEPTH))
  `HN_ASSERT(a_abort_no_overflow, wr_q.abort_push |-> (32'(abt_count_o) < ABT_DEPTH))

  // Rules of the decide stage, on the row after forwarding
  `HN_ASSERT(a_alloc_free_tag, alloc |-> (!rd.busy && !rd.quar))
  `HN_ASSERT(a_alloc_gen, alloc |-> (rd.gen == dec_i.gen))
  `HN_ASSERT(a_alloc_no_chunks, alloc |-> (rd_chunks == '0))
  `HN_ASSERT(a_dispatch_live, (set_bedisp || set_fwheld) |-> rd.busy)
  `HN_ASSERT(a_free_only_done, free |-> (rd.busy && rd.done))
  `HN_ASSERT(a_free_not_aborted, free |-> (!rd.tag_abort || (dec_i.ev == TRK_EV_ABORT_ACK)))
  `HN_ASSERT(a_tag_free_live, (dec_valid_i && dec_i.ev == TRK_EV_TAG_FREE) |-> (rd.busy && rd.done))
  `HN_ASSERT(
      a_chunk_live,
      (dec_valid_i && (dec_i.ev == TRK_EV_CHUNK_DONE) && !stray_retire_i && !stray_done) |-> rd.busy)
  `HN_ASSERT(a_stray_done_alone,
             (dec_valid_i && (dec_i.ev == TRK_EV_CHUNK_DONE) && stray_done) |-> !stray_retire_i)
  `HN_COVER(c_stray_xfer, xfer_stray)
  `HN_COVER(c_stray_xfer_refused, xfer_stray && rd.busy && rd.bedisp && !rd.done)
  `HN_COVER(c_stray_xfer_queued, xfer_stray && rd.busy && !rd.bedisp && !rd.fwheld)
  `HN_COVER(c_stray_xfer_drop, evt_drop)
  `HN_COVER(c_stray_done, dec_valid_i && (dec_i.ev == TRK_EV_CHUNK_DONE) && stray_done)
  `HN_COVER(c_late_start, start_stray)
  `HN_ASSERT(a_chunk_no_overflow, chunk_inc |-> (rd_chunks != '1))
  `HN_ASSERT(a_chunk_no_underflow, chunk_dec |-> (rd_chunks != '0))
  `HN_ASSERT(a_free_no_chunks, free |-> (rd_chunks == '0))
  `HN_ASSERT(a_join_once, join_now |-> (rd.busy && (rd.done == (dec_i.ev == TRK_EV_CHUNK_DONE))))
  `HN_ASSERT(
      a_drop_no_chunks,
      (dec_valid_i && dec_i.ev inside {TRK_EV_IMMEDIATE, TRK_EV_BE_DROP, TRK_EV_MBOX_DROP}) |-> (rd.busy && rd_chunks == '0))
  `HN_ASSERT(a_write_live, we |-> (rd.busy || release_tag || alloc))
  `HN_ASSERT(
      a_push_rule,
      wr_d.push |-> ((free && rd.busy && rd.done && !rd.quar) || (free && rd.quar && rd.acked) || (release_tag && !rd.busy && rd.quar && !rd.acked)))
  `HN_ASSERT(a_push_not_quarantined, wr_d.push |-> !new_word.row.quar && !new_word.row.busy)
  `HN_ASSERT(a_quar_only_admin, set_quar |-> rd.admin)
  `HN_ASSERT(a_release_freed, release_tag |-> (!rd.busy && rd.quar && !rd.acked))
  `HN_ASSERT(a_acked_quarantined, (we && new_word.row.acked) |-> new_word.row.quar)
  `HN_COVER(c_quarantine_enter, wr_d.quar_inc)
  `HN_COVER(c_ack_before_free, set_acked)
  `HN_COVER(c_ack_after_free, release_tag)
  `HN_COVER(c_ack_dropped, dec_valid_i && (dec_i.ev == TRK_EV_EVT_ACK) && !we)

  // Same-tag forwarding
  `HN_COVER(c_forward, dec_valid_i && fwd_hit)
  `HN_COVER(c_forward_disp_cpl,
            dec_valid_i && fwd_hit && (wr_q.ev == TRK_EV_BE_DISP) && (dec_i.ev == TRK_EV_BE_CPL))
  `HN_COVER(c_forward_chunk_cpl,
            dec_valid_i && fwd_hit && (wr_q.ev == TRK_EV_CHUNK_DONE) && (dec_i.ev == TRK_EV_BE_CPL))
  `HN_COVER(c_forward_cpl_chunk,
            dec_valid_i && fwd_hit && (wr_q.ev == TRK_EV_BE_CPL) && (dec_i.ev == TRK_EV_CHUNK_DONE))
  `HN_COVER(c_forward_alloc, dec_valid_i && fwd_hit && (wr_q.ev == TRK_EV_ALLOC))

  // Aborts
  `HN_ASSERT(
      a_ack_outstanding,
      (dec_valid_i && dec_i.ev == TRK_EV_ABORT_ACK && dec_i.whole) |-> abort_out_i[dec_i.func[FIDX_W-1:0]])
  `HN_ASSERT(a_ack_tag_outstanding,
             (dec_valid_i && dec_i.ev == TRK_EV_ABORT_ACK && !dec_i.whole) |-> rd.tag_abort)

  `HN_COVER(c_stray_cpl, cpl_stray)
  `HN_COVER(c_cpl_waits_chunk, dec_valid_i && (dec_i.ev == TRK_EV_BE_CPL) && set_done && !join_now)
  `HN_COVER(c_free_waits_abort, set_fwait)
  `HN_COVER(c_reclaim, dec_valid_i && dec_i.ev == TRK_EV_SWEEP && evt_push)
  `HN_COVER(c_timeout, set_tout)
  /* verilator lint_on SYNCASYNCNET */

endmodule
