// ============================================================================
// hn_cpl_engine_gen.sv : SQ epoch and CQ generation RAMs
// ============================================================================

`include "hn_assert.svh"

module hn_cpl_engine_gen
  import hn_pkg::*;
#(
    parameter int unsigned NUM_VQ = 514
) (
    input logic clk_i,
    input logic rst_ni,

    // RAM clear after reset
    output logic  init_done_o,
    output logic  init_we_o,
    output slot_t init_addr_o,

    // SQ epoch read for the operation in P1 and taken in P2
    input  logic       p1_valid_i,
    input  cpl_pipe_t  p1_i,
    input  slot_t      p1_park_sq_i,
    input  logic       p2_delete_sq_i,
    input  logic       p2_create_sq_i,
    input  slot_t      p2_sq_i,
    input  cpl_epoch_t p2_park_epoch_i,
    output cpl_epoch_t p2_epoch_o,
    output logic       p2_keep_o,
    output logic       p2_sq_gone_o,

    // CQ generation of a charged give-back, compared a cycle after it is taken
    input  logic    rel_valid_i,
    input  cq_ref_t rel_cq_i,
    input  logic    create_i,
    input  slot_t   create_cq_i,
    input  cq_gen_t create_gen_i,
    output logic    rel_gen_ok_o
);

  localparam int unsigned SIDX_W = $clog2(NUM_VQ);

  // ==========================================================================
  // RAM clear after reset
  // ==========================================================================
  // Every RAM of one row per slot is cleared before the first context event,
  // so the generations and epochs start from 0.

  logic              init_done_q;
  logic [SIDX_W-1:0] init_ptr_q;
  logic              init_we;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_ptr_q  <= '0;
    end else if (!init_done_q) begin
      init_ptr_q  <= init_ptr_q + 1'b1;
      init_done_q <= (init_ptr_q == SIDX_W'(NUM_VQ - 1));
    end
  end

  assign init_we     = !init_done_q;
  assign init_done_o = init_done_q;
  assign init_we_o   = init_we;
  assign init_addr_o = slot_t'(init_ptr_q);

  // ==========================================================================
  // SQ epochs
  // ==========================================================================
  // The epoch RAM is read at P1, for the SQ of a completion, of an SQ
  // creation or deletion or of the parked CQE that a release or rotation has
  // just read, and written at P2 by the creation or deletion. The write of
  // the cycle before is forwarded at P2, because the read in P1 missed it.
  // Each row also marks an SQ whose deletion has started, so that the
  // completions of its commands that arrive later are dropped.

  typedef struct packed {
    logic       gone;
    cpl_epoch_t epoch;
  } sq_row_t;

  logic                epoch_re;
  logic   [SIDX_W-1:0] epoch_raddr;
  sq_row_t             epoch_rdata;
  logic                epoch_we;
  logic   [SIDX_W-1:0] epoch_waddr;
  sq_row_t             epoch_wdata;
  logic   [SIDX_W-1:0] epoch_slot_q;
  logic                epoch_fwd_valid_q;
  logic   [SIDX_W-1:0] epoch_fwd_slot_q;
  sq_row_t             epoch_fwd_q;
  sq_row_t             p2_row;
  cpl_epoch_t          p2_epoch;

  always_comb begin
    epoch_re    = 1'b0;
    epoch_raddr = p1_i.cpl.sq_slot[SIDX_W-1:0];
    if (p1_valid_i) begin
      unique case (p1_i.op)
        CPL_OP_CPL: epoch_re = 1'b1;
        CPL_OP_QEVT: begin
          epoch_re    = (p1_i.qevt.op inside {QEVT_CREATE_SQ, QEVT_DELETE_SQ});
          epoch_raddr = p1_i.qevt.slot[SIDX_W-1:0];
        end
        CPL_OP_RELEASE, CPL_OP_ROTATE: begin
          epoch_re    = p1_i.snap_valid;
          epoch_raddr = p1_park_sq_i[SIDX_W-1:0];
        end
        default: epoch_re = 1'b0;
      endcase
    end
  end

  always_comb begin
    epoch_wdata = '0;
    if (!init_we) begin
      epoch_wdata.gone  = p2_delete_sq_i;
      epoch_wdata.epoch = p2_delete_sq_i ? p2_epoch + 1'b1 : p2_epoch;
    end
  end

  assign epoch_we    = p2_delete_sq_i || p2_create_sq_i || init_we;
  assign epoch_waddr = init_we ? init_ptr_q : p2_sq_i[SIDX_W-1:0];

  hn_ram_1r1w #(
      .DEPTH(NUM_VQ),
      .WIDTH($bits(sq_row_t))
  ) u_epoch_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (epoch_re),
      .raddr_i(epoch_raddr),
      .rdata_o(epoch_rdata),
      .we_i   (epoch_we),
      .waddr_i(epoch_waddr),
      .wdata_i(epoch_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_slot_q      <= '0;
      epoch_fwd_valid_q <= 1'b0;
      epoch_fwd_slot_q  <= '0;
      epoch_fwd_q       <= '0;
    end else begin
      if (epoch_re) begin
        epoch_slot_q <= epoch_raddr;
      end
      epoch_fwd_valid_q <= p2_delete_sq_i || p2_create_sq_i;
      epoch_fwd_slot_q  <= epoch_waddr;
      epoch_fwd_q       <= epoch_wdata;
    end
  end

  assign p2_row = (epoch_fwd_valid_q && (epoch_fwd_slot_q == epoch_slot_q)) ? epoch_fwd_q
                                                                             : epoch_rdata;
  assign p2_epoch     = p2_row.epoch;
  assign p2_epoch_o   = p2_epoch;
  assign p2_sq_gone_o = p2_row.gone;

  // A parked CQE whose SQ was deleted after it was parked is discarded
  assign p2_keep_o = (p2_park_epoch_i == p2_epoch);

  // ==========================================================================
  // CQ generations
  // ==========================================================================
  // The RAM is read in the cycle a give-back is taken and compared a cycle
  // later, where the charge port takes it. A creation writes it at P2
  // together with the row.

  logic                gen_we;
  logic   [SIDX_W-1:0] gen_waddr;
  cq_gen_t             gen_wdata;
  cq_gen_t             gen_rdata;
  logic                rel_take_q;
  logic   [SIDX_W-1:0] rel_slot_q;
  cq_gen_t             rel_gen_q;
  logic                gen_fwd_valid_q;
  logic   [SIDX_W-1:0] gen_fwd_slot_q;
  cq_gen_t             gen_fwd_q;
  cq_gen_t             rel_gen_now;

  assign gen_we    = create_i || init_we;
  assign gen_waddr = init_we ? init_ptr_q : create_cq_i[SIDX_W-1:0];
  assign gen_wdata = init_we ? '0 : create_gen_i + 1'b1;

  hn_ram_1r1w #(
      .DEPTH(NUM_VQ),
      .WIDTH(CQ_GEN_W)
  ) u_gen_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (rel_valid_i),
      .raddr_i(rel_cq_i.slot[SIDX_W-1:0]),
      .rdata_o(gen_rdata),
      .we_i   (gen_we),
      .waddr_i(gen_waddr),
      .wdata_i(gen_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_take_q      <= 1'b0;
      rel_slot_q      <= '0;
      rel_gen_q       <= '0;
      gen_fwd_valid_q <= 1'b0;
      gen_fwd_slot_q  <= '0;
      gen_fwd_q       <= '0;
    end else begin
      rel_take_q <= rel_valid_i;
      if (rel_valid_i) begin
        rel_slot_q <= rel_cq_i.slot[SIDX_W-1:0];
        rel_gen_q  <= rel_cq_i.gen;
      end
      gen_fwd_valid_q <= create_i;
      gen_fwd_slot_q  <= gen_waddr;
      gen_fwd_q       <= gen_wdata;
    end
  end

  assign rel_gen_now  = (gen_fwd_valid_q && (gen_fwd_slot_q == rel_slot_q)) ? gen_fwd_q : gen_rdata;
  assign rel_gen_ok_o = (rel_gen_now == rel_gen_q);

  // Fields of the P1 operation that the epoch read does not use, and slot
  // bits above the small build's depth
  logic unused_bits;

  assign unused_bits = ^{p1_i, p1_park_sq_i, p2_sq_i, create_cq_i, rel_cq_i.slot};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_give_back_next, rel_valid_i |=> rel_take_q)

`ifndef SYNTHESIS
  // Epochs and generations as flops, to check the forwarding of both RAMs
  cpl_epoch_t shadow_epoch_q[NUM_VQ];
  logic       shadow_gone_q [NUM_VQ];
  cq_gen_t    shadow_gen_q  [NUM_VQ];
  logic       epoch_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_VQ; s++) begin
        shadow_epoch_q[s] <= '0;
        shadow_gone_q[s]  <= 1'b0;
        shadow_gen_q[s]   <= '0;
      end
      epoch_read_q <= 1'b0;
    end else begin
      if (p2_delete_sq_i) begin
        shadow_epoch_q[epoch_waddr] <= shadow_epoch_q[epoch_waddr] + 1'b1;
      end
      if (p2_delete_sq_i || p2_create_sq_i) begin
        shadow_gone_q[epoch_waddr] <= p2_delete_sq_i;
      end
      if (create_i) begin
        shadow_gen_q[gen_waddr] <= shadow_gen_q[gen_waddr] + 1'b1;
      end
      epoch_read_q <= epoch_re;
    end
  end

  `HN_ASSERT(a_epoch_fwd, epoch_read_q |-> ((p2_epoch == shadow_epoch_q[epoch_slot_q])
                                           && (p2_row.gone == shadow_gone_q[epoch_slot_q])))
  `HN_ASSERT(a_gen_fwd, rel_take_q |-> (rel_gen_now == shadow_gen_q[rel_slot_q]))
  `HN_ASSERT(a_epoch_read, (p2_delete_sq_i || p2_create_sq_i) |-> epoch_read_q)
  `HN_COVER(c_epoch_fwd, epoch_read_q && epoch_fwd_valid_q && (epoch_fwd_slot_q == epoch_slot_q))
  `HN_COVER(c_gen_fwd, rel_take_q && gen_fwd_valid_q && (gen_fwd_slot_q == rel_slot_q))
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
