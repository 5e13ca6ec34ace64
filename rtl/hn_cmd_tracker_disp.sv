// ============================================================================
// hn_cmd_tracker_disp.sv : SQE landing, PRP context and dispatch queues
// ============================================================================

`include "hn_assert.svh"

module hn_cmd_tracker_disp
  import hn_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Landed SQEs and their tags
    input  logic      tag_ready_i,    // a free tag is ready
    input  tag_t      tag_i,
    input  gen_t      gen_i,
    input  sqe_land_t sqe_i,
    input  logic      sqe_valid_i,
    output logic      sqe_ready_o,
    output logic      alloc_o,
    output logic      alloc_admin_o,
    output logic      alloc_aer_o,
    output logic      alloc_imm_o,

    // Dispatch places given back to the fetch unit
    output disp_free_t disp_free_o,

    // Immediate completions
    output logic imm_valid_o,
    output tag_t imm_tag_o,
    input  logic imm_take_i,

    // PRP context and dispatch
    output prp_ctx_t                 prp_ctx_o,
    output logic                     prp_ctx_valid_o,
    input  logic                     prp_ctx_ready_i,
    input  logic      [NUM_FUNC-1:0] func_fence_i,
    output be_cmd_t                  be_cmd_o,
    output logic                     be_cmd_valid_o,
    input  logic                     be_cmd_ready_i,
    output mbox_cmd_t                mbox_o,
    output logic                     mbox_valid_o,
    input  logic                     mbox_ready_i,

    // Queue heads dropped for a fence
    output logic be_drop_valid_o,
    output tag_t be_drop_tag_o,
    input  logic be_drop_take_i,
    output logic mb_drop_valid_o,
    output tag_t mb_drop_tag_o,
    input  logic mb_drop_take_i,

    // Dispatch handshakes, their events and the output registers
    output logic  be_fire_o,
    output logic  be_ev_valid_o,
    input  logic  be_ev_take_i,
    output logic  be_out_valid_o,
    output tag_t  be_out_tag_o,
    output func_t be_out_func_o,
    output logic  mb_fire_o,
    output logic  mb_ev_valid_o,
    input  logic  mb_ev_take_i,
    output logic  mb_out_valid_o,
    output tag_t  mb_out_tag_o,
    output func_t mb_out_func_o,

    output logic idle_o
);

  localparam int unsigned FIDX_W = $clog2(NUM_FUNC);
  localparam logic [7:0] OPC_AER = 8'h0C;

  typedef struct packed {
    tag_t  tag;
    gen_t  gen;
    func_t func;
    qid_t  qid;
    sqe_t  sqe;
  } disp_t;

  typedef struct packed {
    logic  valid;
    tag_t  tag;
    gen_t  gen;
    func_t func;
    qid_t  qid;
    logic  admin;
    logic  immediate;
    logic  sgl;
    sqe_t  sqe;
  } land_t;

  // ==========================================================================
  // Landing
  // ==========================================================================

  land_t       land_q;
  logic        land_move;
  logic        land_take;
  logic        land_admin;
  logic        land_aer;
  logic        land_imm;
  logic        land_sgl;
  logic  [1:0] land_psdt;
  logic        land_fire;
  logic        land_fire_q;
  logic  [7:0] land_opc;
  logic        prp_fire;
  disp_t       land_disp;

  logic        be_fifo_full;
  logic        mb_fifo_full;

  assign land_opc = sqe_i.sqe[7:0];
  assign land_admin = (sqe_i.qid == '0);
  assign land_aer = land_admin && (land_opc == OPC_AER);
  assign land_psdt = sqe_i.sqe[15:14];

  // PSDT 01b and 10b name an SGL in an I/O command. PSDT 11b, any PSDT in an
  // admin command and any FUSE complete at once with Invalid Field.
  assign land_imm = (sqe_i.sqe[9:8] != 2'b00) || (land_psdt == 2'b11)
                  || (land_admin && (land_psdt != 2'b00));
  assign land_sgl = (land_psdt != 2'b00);

  // The fetch unit hands over an SQE only with a place reserved in the queue
  // of its destination, so the landing never waits for a full queue.
  assign prp_ctx_valid_o = land_q.valid && !land_q.immediate;
  assign prp_ctx_o = '{
          tag: land_q.tag,
          gen: land_q.gen,
          func: land_q.func,
          sgl: land_q.sgl,
          prp1: land_q.sqe[255:192],
          prp2: land_q.sqe[319:256]
      };
  assign prp_fire = prp_ctx_valid_o && prp_ctx_ready_i;
  assign land_move = prp_fire || imm_take_i;

  // An allocation takes the event pipeline in its cycle, so a landing follows
  // another only after a free cycle, which the dispatch event of each command
  // takes. An immediate completion leaves the landing register a cycle before
  // the next landing, which keeps the event grant off the landing ready.
  assign land_take = tag_ready_i && !land_fire_q && (!land_q.valid || prp_fire);
  assign sqe_ready_o = land_take;
  assign land_fire = sqe_valid_i && land_take;

  assign land_disp = '{
          tag: land_q.tag,
          gen: land_q.gen,
          func: land_q.func,
          qid: land_q.qid,
          sqe: land_q.sqe
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_q      <= '0;
      land_fire_q <= 1'b0;
    end else begin
      land_fire_q <= land_fire;
      if (land_fire) begin
        land_q.valid     <= 1'b1;
        land_q.tag       <= tag_i;
        land_q.gen       <= gen_i;
        land_q.func      <= sqe_i.func;
        land_q.qid       <= sqe_i.qid;
        land_q.admin     <= land_admin;
        land_q.immediate <= land_imm;
        land_q.sgl       <= land_sgl;
        land_q.sqe       <= sqe_i.sqe;
      end else if (land_move) begin
        land_q.valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Dispatch queues
  // ==========================================================================
  // A queue head of a fenced function is dropped through the event pipeline
  // instead of being loaded into the output register. A loaded command is
  // always sent, because a valid is never taken back. The handshake puts the
  // dispatch event in a register, which keeps the port readies off the event
  // arbiter. The output register keeps the command of a waiting event, which
  // names its tag, and is not reloaded until the pipeline takes the event.

  disp_t be_head;
  logic  be_empty;
  logic  be_pop;
  disp_t be_out_q;
  logic  be_out_valid_q;
  logic  be_fire;
  logic  be_load;
  logic  be_head_fenced;
  logic  be_wait_q;

  disp_t mb_head;
  logic  mb_empty;
  logic  mb_pop;
  disp_t mb_out_q;
  logic  mb_out_valid_q;
  logic  mb_fire;
  logic  mb_load;
  logic  mb_head_fenced;
  logic  mb_wait_q;

  // Unused FIFO outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */
  hn_fifo #(
      .DEPTH(IO_DISP_DEPTH),
      .WIDTH($bits(disp_t))
  ) u_be_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (prp_fire && !land_q.admin),
      .data_i (land_disp),
      .pop_i  (be_pop),
      .data_o (be_head),
      .empty_o(be_empty),
      .full_o (be_fifo_full),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Unused FIFO outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */
  hn_fifo #(
      .DEPTH(ADMIN_DISP_DEPTH),
      .WIDTH($bits(disp_t))
  ) u_mbox_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (prp_fire && land_q.admin),
      .data_i (land_disp),
      .pop_i  (mb_pop),
      .data_o (mb_head),
      .empty_o(mb_empty),
      .full_o (mb_fifo_full),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign be_fire = be_out_valid_q && be_cmd_ready_i;
  assign be_head_fenced = !be_empty && func_fence_i[be_head.func[FIDX_W-1:0]];
  assign be_load = !be_empty && !be_head_fenced && (be_wait_q ? be_ev_take_i : !be_out_valid_q);
  assign be_pop = be_load || be_drop_take_i;

  assign mb_fire = mb_out_valid_q && mbox_ready_i;
  assign mb_head_fenced = !mb_empty && func_fence_i[mb_head.func[FIDX_W-1:0]];
  assign mb_load = !mb_empty && !mb_head_fenced && (mb_wait_q ? mb_ev_take_i : !mb_out_valid_q);
  assign mb_pop = mb_load || mb_drop_take_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      be_out_q       <= '0;
      be_out_valid_q <= 1'b0;
      be_wait_q      <= 1'b0;
      mb_out_q       <= '0;
      mb_out_valid_q <= 1'b0;
      mb_wait_q      <= 1'b0;
    end else begin
      be_wait_q <= be_fire || (be_wait_q && !be_ev_take_i);
      mb_wait_q <= mb_fire || (mb_wait_q && !mb_ev_take_i);
      if (be_load) begin
        be_out_q       <= be_head;
        be_out_valid_q <= 1'b1;
      end else if (be_fire) begin
        be_out_valid_q <= 1'b0;
      end
      if (mb_load) begin
        mb_out_q       <= mb_head;
        mb_out_valid_q <= 1'b1;
      end else if (mb_fire) begin
        mb_out_valid_q <= 1'b0;
      end
    end
  end

  assign be_cmd_o = '{
          tag: be_out_q.tag,
          func: be_out_q.func,
          qid: be_out_q.qid,
          sqe: be_out_q.sqe
      };
  assign be_cmd_valid_o = be_out_valid_q;
  assign mbox_o = '{
          tag: mb_out_q.tag,
          gen: mb_out_q.gen,
          func: mb_out_q.func,
          sqe: mb_out_q.sqe
      };
  assign mbox_valid_o = mb_out_valid_q;

  // ==========================================================================
  // Places given back to the fetch unit
  // ==========================================================================
  // A place is given back when its command leaves the queue, as a load, a
  // drop or an immediate completion that never entered it.

  disp_free_t disp_free_q;
  logic       imm_take_admin;
  logic       imm_take_io;

  assign imm_take_admin = imm_take_i && land_q.admin;
  assign imm_take_io    = imm_take_i && !land_q.admin;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_free_q <= '0;
    end else begin
      disp_free_q.admin <= 2'(mb_pop) + 2'(imm_take_admin);
      disp_free_q.io    <= 2'(be_pop) + 2'(imm_take_io);
    end
  end

  assign disp_free_o = disp_free_q;

  // Fields that one of the two channels does not carry, and the SQ slot,
  // which the tracker records
  logic unused_disp;

  assign unused_disp = ^{be_out_q.gen, mb_out_q.qid, sqe_i.index, sqe_i.slot};

  // ==========================================================================
  // Outputs to the tracker
  // ==========================================================================

  assign alloc_o = land_fire;
  assign alloc_admin_o = land_admin;
  assign alloc_aer_o = land_aer;
  assign alloc_imm_o = land_imm;
  assign imm_valid_o = land_q.valid && land_q.immediate;
  assign imm_tag_o = land_q.tag;
  assign be_drop_valid_o = be_head_fenced;
  assign be_drop_tag_o = be_head.tag;
  assign mb_drop_valid_o = mb_head_fenced;
  assign mb_drop_tag_o = mb_head.tag;
  assign be_fire_o = be_fire;
  assign be_ev_valid_o = be_wait_q;
  assign be_out_valid_o = be_out_valid_q;
  assign be_out_tag_o = be_out_q.tag;
  assign be_out_func_o = be_out_q.func;
  assign mb_fire_o = mb_fire;
  assign mb_ev_valid_o = mb_wait_q;
  assign mb_out_valid_o = mb_out_valid_q;
  assign mb_out_tag_o = mb_out_q.tag;
  assign mb_out_func_o = mb_out_q.func;
  assign idle_o = !land_q.valid && be_empty && mb_empty && !be_out_valid_q && !mb_out_valid_q
                && !be_wait_q && !mb_wait_q && (disp_free_q == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_be_cmd_hs, be_cmd_valid_o, be_cmd_ready_i, be_cmd_o)
  `HN_ASSERT_HANDSHAKE(a_mbox_hs, mbox_valid_o, mbox_ready_i, mbox_o)
  `HN_ASSERT_HANDSHAKE(a_prp_ctx_hs, prp_ctx_valid_o, prp_ctx_ready_i, prp_ctx_o)
  `HN_ASSERT_KNOWN(a_sqe_ready_known, sqe_ready_o)
  `HN_ASSERT(a_imm_take_valid, imm_take_i |-> imm_valid_o)
  `HN_ASSERT(a_be_drop_take_valid, be_drop_take_i |-> be_drop_valid_o)
  `HN_ASSERT(a_mb_drop_take_valid, mb_drop_take_i |-> mb_drop_valid_o)
  `HN_ASSERT(a_prp_ctx_first, prp_fire |-> !land_q.immediate)
  `HN_ASSERT(a_be_place, prp_fire && !land_q.admin |-> !be_fifo_full)
  `HN_ASSERT(a_mb_place, prp_fire && land_q.admin |-> !mb_fifo_full)
  `HN_COVER(c_be_full, be_fifo_full)
  `HN_COVER(c_mb_full, mb_fifo_full)
  `HN_ASSERT(a_sgl_io_only, prp_fire |-> !(land_q.sgl && land_q.admin))
  `HN_COVER(c_sgl_ctx, prp_fire && land_q.sgl)
  `HN_ASSERT(a_be_wait_empty, be_wait_q |-> !be_out_valid_q)
  `HN_ASSERT(a_mb_wait_empty, mb_wait_q |-> !mb_out_valid_q)
  `HN_ASSERT(a_be_take_valid, be_ev_take_i |-> be_wait_q)
  `HN_ASSERT(a_mb_take_valid, mb_ev_take_i |-> mb_wait_q)
  `HN_ASSERT(a_be_fire_alone, be_fire |-> !be_wait_q)
  `HN_ASSERT(a_mb_fire_alone, mb_fire |-> !mb_wait_q)
  `HN_COVER(c_be_wait, be_wait_q)
  `HN_COVER(c_mb_wait, mb_wait_q)
  /* verilator lint_on SYNCASYNCNET */

endmodule
