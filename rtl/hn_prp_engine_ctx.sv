// ============================================================================
// hn_prp_engine_ctx.sv : PRP request select, context RAM and generation check
// ============================================================================

`include "hn_assert.svh"

module hn_prp_engine_ctx
  import hn_pkg::*;
  import hn_prp_engine_pkg::*;
#(
    parameter  int unsigned NUM_FUNC = 64,
    parameter  int unsigned NUM_TAGS = 1024,
    localparam int unsigned FREE_W   = PARK_FREE_W
) (
    input logic clk_i,
    input logic rst_ni,

    // PRP contexts from the tracker
    input  prp_ctx_t ctx_i,
    input  logic     ctx_valid_i,
    output logic     ctx_ready_o,
    output logic     ctx_take_o,

    // Transfer requests
    input  trk_xfer_t                be_xfer_i,
    input  logic                     be_xfer_valid_i,
    output logic                     be_xfer_ready_o,
    input  fw_xfer_t                 fw_xfer_i,
    input  logic                     fw_xfer_valid_i,
    output logic                     fw_xfer_ready_o,
    output logic                     fw_xfer_refused_o,
    input  logic      [NUM_TAGS-1:0] tag_live_i,

    input logic [NUM_FUNC-1:0] func_fence_i,

    // Replay of a parked chunk
    input  logic              replay_valid_i,
    input  logic [PARK_W-1:0] replay_slot_i,
    input  req_t              replay_req_i,
    output logic              replay_take_o,
    input  logic [FREE_W-1:0] park_free_i,

    // Chunk start of a firmware request
    input  logic [      2:0] start_free_i,
    input  logic [SEQ_W-1:0] start_seq_i,
    output logic             start_push_o,
    output tag_t             start_tag_o,

    // Later stages, for the tag check and the park slot count
    input logic s3_valid_i,
    input tag_t s3_tag_i,
    input logic s3_replay_i,
    input logic s2_advance_i,

    // Walk write-back
    input logic     wb_valid_i,
    input tag_t     wb_tag_i,
    input ctx_row_t wb_row_i,

    // Stage 2 register
    output logic     s2_valid_o,
    output req_t     s2_req_o,
    output ctx_row_t s2_row_o,
    output logic     s2_fenced_o,

    // Tags in stages 1 to 3 and the write-back register
    output logic [NUM_HELD-1:0] held_valid_o,
    output tag_t [NUM_HELD-1:0] held_tag_o,

    output logic s1_valid_o
);

  localparam int unsigned FENCE_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned TAG_IDX_W = $clog2(NUM_TAGS);

  typedef enum logic [1:0] {
    SRC_BE     = 2'd0,
    SRC_FW     = 2'd1,
    SRC_REPLAY = 2'd2
  } src_e;

  // ==========================================================================
  // Context RAM
  // ==========================================================================

  logic                     ram_req;
  logic                     ram_we;
  logic     [TAG_IDX_W-1:0] ram_addr;
  ctx_row_t                 ram_wdata;
  ctx_row_t                 ram_rdata;

  hn_ram_sp #(
      .DEPTH(NUM_TAGS),
      .WIDTH(ROW_W)
  ) u_ctx_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================

  logic     s1_valid_q;
  req_t     s1_req_q;
  src_e     s1_src_q;
  gen_t     s1_gen_q;
  logic     s1_live_q;
  logic     s1_advance;

  logic     s2_valid_q;
  req_t     s2_req_q;
  ctx_row_t s2_row_q;
  logic     s2_fenced_q;

  // ==========================================================================
  // Stage 0: request select
  // ==========================================================================
  // Order: walk write-back, context write, replay of a parked chunk, firmware,
  // back end. A chunk or context whose tag is already in stages 1 to 3 or the
  // write-back register waits, so the walk state is never read stale. A new
  // chunk enters only if a park slot is free for it, so stage 3 never stalls
  // on parking.

  // Tags in flight are passed in, so the call is re-evaluated when they move
  function automatic logic tag_busy(input tag_t tag, input logic [NUM_HELD-1:0] held_valid,
                                    input tag_t [NUM_HELD-1:0] held_tag);
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < NUM_HELD; i++) begin
      if (held_valid[i] && (held_tag[i] == tag)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  logic [NUM_HELD-1:0] busy_valid;
  tag_t [NUM_HELD-1:0] busy_tag;

  assign busy_valid  = {wb_valid_i, s3_valid_i, s2_valid_q, s1_valid_q};
  assign busy_tag[0] = s1_req_q.xfer.tag;
  assign busy_tag[1] = s2_req_q.xfer.tag;
  assign busy_tag[2] = s3_tag_i;
  assign busy_tag[3] = wb_tag_i;

  logic       s0_go;
  logic [2:0] new_inflight;
  logic       admit;
  logic       admit_fw;
  logic       ctx_take;
  logic       replay_take;
  logic       fw_take;
  logic       be_take;

  assign s0_go = !s1_valid_q || s1_advance;

  always_comb begin
    new_inflight = '0;
    if (s1_valid_q && !s1_req_q.replay) begin
      new_inflight = new_inflight + 3'd1;
    end
    if (s2_valid_q && !s2_req_q.replay) begin
      new_inflight = new_inflight + 3'd1;
    end
    if (s3_valid_i && !s3_replay_i) begin
      new_inflight = new_inflight + 3'd1;
    end
  end

  // One park slot is kept for firmware's transfer, so a back-end request
  // needs one more. A firmware request also needs a place in the start
  // queue. It never meets another firmware request in stage 1, which holds
  // one at most.
  assign admit = (park_free_i > (FREE_W'(new_inflight) + FREE_W'(1)));
  assign admit_fw = (park_free_i > FREE_W'(new_inflight)) && (start_free_i != '0);

  logic fw_in_s1;
  logic turn_q;
  logic be_can;

  // After a replay taken while a back-end request waited, that request goes
  // before the next replay, so the replays of its own tag cannot starve it.
  // The turn ends when the request is taken or its valid falls, so be_can
  // leaves the valid out, which keeps the ready off the valid.
  assign be_can = s0_go && admit && !tag_busy(be_xfer_i.xfer.tag, busy_valid, busy_tag);

  assign fw_in_s1 = s1_valid_q && (s1_src_q == SRC_FW);
  assign ctx_take = !wb_valid_i && ctx_valid_i && !tag_busy(ctx_i.tag, busy_valid, busy_tag);
  assign replay_take = !wb_valid_i && !ctx_take && s0_go && replay_valid_i && !(turn_q && be_can);
  assign fw_take     = !wb_valid_i && !ctx_take && !replay_take && s0_go && admit_fw
                     && fw_xfer_valid_i && !fw_in_s1 && !tag_busy(
      fw_xfer_i.xfer.tag, busy_valid, busy_tag
  );
  assign be_take     = !wb_valid_i && !ctx_take && !replay_take && !fw_take && s0_go && admit
                     && !tag_busy(
      be_xfer_i.xfer.tag, busy_valid, busy_tag
  );

  assign ctx_ready_o = !wb_valid_i && !tag_busy(ctx_i.tag, busy_valid, busy_tag);

  // The context's SGL bit is not used by this engine
  logic unused_ctx;

  assign unused_ctx = ctx_i.sgl;
  assign be_xfer_ready_o = be_take;

  logic be_fire;

  assign be_fire = be_take && be_xfer_valid_i;

  // Stage 1's request fields take the source that wins without the context
  // write, whose tag compare arrives late from the port. A context write
  // clears the stage's valid, so the fields it loads then are never used.
  logic replay_pick;
  logic fw_pick;
  logic be_pick;

  assign replay_pick = !wb_valid_i && s0_go && replay_valid_i && !(turn_q && be_can);
  assign fw_pick     = !wb_valid_i && !replay_pick && s0_go && admit_fw && fw_xfer_valid_i
                     && !fw_in_s1 && !tag_busy(fw_xfer_i.xfer.tag, busy_valid, busy_tag);
  assign be_pick     = !wb_valid_i && !replay_pick && !fw_pick && s0_go && admit
                     && be_xfer_valid_i && !tag_busy(be_xfer_i.xfer.tag, busy_valid, busy_tag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
    end else if (be_fire || !be_xfer_valid_i) begin
      turn_q <= 1'b0;
    end else if (replay_take && be_xfer_valid_i) begin
      turn_q <= 1'b1;
    end
  end

  // RAM port
  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = wb_row_i;
    if (wb_valid_i) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = wb_tag_i[TAG_IDX_W-1:0];
    end else if (ctx_take) begin
      ram_req             = 1'b1;
      ram_we              = 1'b1;
      ram_addr            = ctx_i.tag[TAG_IDX_W-1:0];
      ram_wdata.gen       = ctx_i.gen;
      ram_wdata.func      = ctx_i.func;
      ram_wdata.sgl       = ctx_i.sgl;
      ram_wdata.prp1      = ctx_i.prp1;
      ram_wdata.prp2      = ctx_i.prp2;
      ram_wdata.widx      = '0;
      ram_wdata.werr      = CHUNK_OK;
      ram_wdata.walk      = '0;
      ram_wdata.walk.init = ctx_i.sgl;
    end else if (replay_take) begin
      ram_req  = !replay_req_i.stray;
      ram_addr = replay_req_i.xfer.tag[TAG_IDX_W-1:0];
    end else if (fw_take) begin
      ram_req  = 1'b1;
      ram_addr = fw_xfer_i.xfer.tag[TAG_IDX_W-1:0];
    end else if (be_fire) begin
      ram_req  = !be_xfer_i.stray;
      ram_addr = be_xfer_i.xfer.tag[TAG_IDX_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_req_q   <= '0;
      s1_src_q   <= SRC_BE;
      s1_gen_q   <= '0;
      s1_live_q  <= 1'b0;
    end else if (s0_go) begin
      s1_valid_q <= replay_take || fw_take || be_fire;
      if (replay_pick) begin
        s1_req_q <= replay_req_i;
        s1_req_q.replay <= 1'b1;
        s1_req_q.park <= replay_slot_i;
        s1_src_q <= SRC_REPLAY;
      end else if (fw_pick) begin
        s1_req_q.xfer    <= fw_xfer_i.xfer;
        s1_req_q.from_fw <= 1'b1;
        s1_req_q.failed  <= 1'b0;
        s1_req_q.stray   <= 1'b0;
        s1_req_q.replay  <= 1'b0;
        s1_req_q.park    <= '0;
        s1_req_q.half    <= 1'b0;
        s1_src_q         <= SRC_FW;
        s1_gen_q         <= fw_xfer_i.gen;
        s1_live_q        <= tag_live_i[fw_xfer_i.xfer.tag[TAG_IDX_W-1:0]];
      end else if (be_pick) begin
        s1_req_q.xfer    <= be_xfer_i.xfer;
        s1_req_q.from_fw <= 1'b0;
        s1_req_q.failed  <= be_xfer_i.failed;
        s1_req_q.stray   <= be_xfer_i.stray;
        s1_req_q.replay  <= 1'b0;
        s1_req_q.park    <= '0;
        s1_req_q.half    <= 1'b0;
        s1_src_q         <= SRC_BE;
      end
    end
  end

  // ==========================================================================
  // Stage 1: context read
  // ==========================================================================
  // Firmware requests are accepted here, once the generation has been read,
  // and only they push a chunk start. A row keeps its generation after its
  // command ends and across block reset, so a firmware request also needs
  // the tracker's live bit of the tag, sampled when it was taken. The tracker has already counted every
  // back-end chunk when it forwarded the request.

  logic fw_refuse;
  logic s1_drop;
  logic s1_push_start;

  assign fw_refuse         = (s1_src_q == SRC_FW) && (!s1_live_q || (ram_rdata.gen != s1_gen_q));
  assign s1_advance        = !s2_valid_q || s2_advance_i;
  assign s1_drop           = fw_refuse;
  assign s1_push_start     = s1_valid_q && s1_advance && (s1_src_q == SRC_FW) && !s1_drop;

  assign fw_xfer_ready_o   = s1_valid_q && (s1_src_q == SRC_FW) && s1_advance;
  assign fw_xfer_refused_o = fw_xfer_ready_o && fw_refuse;

  // The row is registered before any arithmetic, because the RAM output
  // arrives late through the wrapper's read-hold multiplexer.
  //
  // A stray request's tag holds no command, so its row belongs to an
  // earlier command or was never written. The request reads no row and
  // takes a blank one, which sends it down the direct PRP path with
  // function 0, no fence and nothing to write back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q  <= 1'b0;
      s2_req_q    <= '0;
      s2_row_q    <= '0;
      s2_fenced_q <= 1'b0;
    end else if (s1_advance) begin
      s2_valid_q <= s1_valid_q && !s1_drop;
      if (s1_valid_q) begin
        s2_req_q    <= s1_req_q;
        s2_row_q    <= s1_req_q.stray ? '0 : ram_rdata;
        s2_fenced_q <= !s1_req_q.stray && func_fence_i[FENCE_W'(ram_rdata.func)];
        if (s1_push_start) begin
          s2_req_q.seq <= start_seq_i;
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign ctx_take_o    = ctx_take;
  assign replay_take_o = replay_take;
  assign start_push_o  = s1_push_start;
  assign start_tag_o   = s1_req_q.xfer.tag;
  assign s2_valid_o    = s2_valid_q;
  assign s2_req_o      = s2_req_q;
  assign s2_row_o      = s2_row_q;
  assign s2_fenced_o   = s2_fenced_q;
  assign held_valid_o  = busy_valid;
  assign held_tag_o    = busy_tag;
  assign s1_valid_o    = s1_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_refused_with_ready, fw_xfer_refused_o |-> fw_xfer_ready_o)
  `HN_ASSERT(a_fw_ready_held, fw_xfer_ready_o |-> fw_xfer_valid_i)
  `HN_ASSERT(a_tag_range, be_xfer_valid_i |-> (32'(be_xfer_i.xfer.tag) < NUM_TAGS))
  `HN_ASSERT(
      a_turn_kept,
      (turn_q && be_can && be_xfer_valid_i && !wb_valid_i && !ctx_take && !fw_take) |-> be_fire)
  `HN_ASSERT(a_admit_room, (be_fire || fw_take) |-> (park_free_i > FREE_W'(new_inflight)))
  `HN_ASSERT(a_admit_fw_slot, be_fire |-> (park_free_i > (FREE_W'(new_inflight) + FREE_W'(1))))
  `HN_COVER(c_turn, turn_q && be_can && replay_valid_i)
  `HN_COVER(c_refused, fw_xfer_refused_o)
  `HN_COVER(c_refused_not_live, fw_xfer_refused_o && !s1_live_q && (ram_rdata.gen == s1_gen_q))
  `HN_ASSERT(a_pick_is_take, !ctx_take |-> ((replay_pick == replay_take) && (fw_pick == fw_take)
                                             && (be_pick == be_fire)))
  `HN_ASSERT(a_stray_failed, (be_xfer_valid_i && be_xfer_i.stray) |-> be_xfer_i.failed)
  `HN_ASSERT(a_stray_blank_row, (s2_valid_q && s2_req_q.stray) |-> ((s2_row_q == '0) && !s2_fenced_q))
  `HN_COVER(c_stray, be_fire && be_xfer_i.stray)
  `HN_COVER(c_stray_replay, replay_take && replay_req_i.stray)
  /* verilator lint_on SYNCASYNCNET */

endmodule
