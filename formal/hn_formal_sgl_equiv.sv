// ============================================================================
// hn_formal_sgl_equiv.sv : SGL walk step against one of its mutants
// ============================================================================

// Outputs of the walk step, declared once in each copy's scope
`define SGL_OUTPUTS \
  logic                  seg_valid_o; \
  seg_t                  seg_o; \
  logic                  done_o; \
  logic                  park_o; \
  logic                  kick_o; \
  kick_e                 kind_o; \
  logic [NUM_DLINES-1:0] wait_o; \
  logic                  wb_o; \
  ctx_row_t              wb_row_o; \
  logic                  tag_end_o; \
  hpage_t                lk_hi_o; \
  logic [           8:0] lk_lo_o; \
  logic [   DLINE_W-1:0] rd_line_o; \
  logic [           1:0] rd_pos_o; \
  logic                  use_valid_o; \
  logic                  use_free_o; \
  logic                  alloc_req_o; \
  logic                  alloc_demand_o; \
  logic [    LEFT_W-1:0] alloc_left_o; \
  logic                  keep_valid_o; \
  logic [   DLINE_W-1:0] keep_line_o; \
  logic                  mark_valid_o; \
  logic [   DLINE_W-1:0] mark_line_o; \
  logic                  clr_demand_o;

module hn_formal_sgl_equiv
  import hn_pkg::*;
  import hn_prp_engine_pkg::*;
#(
    // active_i only after a load since reset, as the engine drives it
    parameter bit LOAD_FIRST = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Inputs of the walk step, connected by name to both copies
    input logic                 load_i,
    input req_t                 s2_req_i,
    input ctx_row_t             s2_row_i,
    input logic                 s2_fenced_i,
    input logic                 active_i,
    input req_t                 s3_req_i,
    input ctx_row_t             s3_row_i,
    input logic                 out_full_i,
    input logic                 credit_block_i,
    input logic                 hit_i,
    input logic                 hit_full_i,
    input logic [  DLINE_W-1:0] hit_line_i,
    input logic [          1:0] hit_pos_i,
    input haddr_t               rd_addr_i,
    input logic [         31:0] rd_len_i,
    input logic [          7:0] rd_ident_i,
    input logic                 rd_err_i,
    input logic                 rd_fenced_i,
    input logic                 rd_end_i,
    input hpage_t               rd_next_hi_i,
    input logic [          8:0] rd_next_lo_i,
    input logic                 alloc_fire_i,
    input logic [  DLINE_W-1:0] alloc_line_i,
    input logic                 bound_i
);

  // ==========================================================================
  // Design and mutant
  // ==========================================================================

  if (1) begin : g_design
    `SGL_OUTPUTS
    hn_prp_engine_sgl u_sgl (.*);
  end

  if (1) begin : g_mutant
    `SGL_OUTPUTS
    hn_prp_engine_sgl_mutant u_sgl (.*);
  end

`ifdef FORMAL
  // ==========================================================================
  // Environment
  // ==========================================================================
  // Reset is asserted in the first cycle and free after it. No register has
  // an initial value, so the mutant's unreset one starts from every value.

  logic first_q = 1'b1;
  logic loaded_q;
  logic differed_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else if (load_i) begin
      loaded_q <= 1'b1;
    end
  end

  // A chunk reaches stage 3 only by its load from stage 2, and the engine
  // holds active_i low while stage 3 is empty. With LOAD_FIRST the harness
  // keeps this rule, which the mutant of left_q needs, because a walk step
  // before any load would look up descriptors with the unreset count. The
  // caller_prove run proves the rule on the engine.
  always_comb begin
    assume (!first_q || !rst_ni);
    if (LOAD_FIRST) begin
      assume (!active_i || loaded_q);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // alloc_left_o and the walk.left field of wb_row_o show left_q without a
  // valid of their own. The line allocation reads alloc_left_o only when it
  // fires on alloc_req_o, and the write-back register takes wb_row_o only
  // with wb_o. With LOAD_FIRST these two are compared from the first load
  // since reset on, and both valids are proved low before it.

  ctx_row_t design_row;
  ctx_row_t mutant_row;
  logic     left_compared;

  always_comb begin
    design_row           = g_design.wb_row_o;
    mutant_row           = g_mutant.wb_row_o;
    design_row.walk.left = '0;
    mutant_row.walk.left = '0;
    left_compared        = !LOAD_FIRST || loaded_q;
  end

  always_comb begin
    p_seg_valid : assert (g_design.seg_valid_o == g_mutant.seg_valid_o);
    p_seg : assert (g_design.seg_o == g_mutant.seg_o);
    p_done : assert (g_design.done_o == g_mutant.done_o);
    p_park : assert (g_design.park_o == g_mutant.park_o);
    p_kick : assert (g_design.kick_o == g_mutant.kick_o);
    p_kind : assert (g_design.kind_o == g_mutant.kind_o);
    p_wait : assert (g_design.wait_o == g_mutant.wait_o);
    p_wb : assert (g_design.wb_o == g_mutant.wb_o);
    p_wb_row : assert (design_row == mutant_row);
    p_tag_end : assert (g_design.tag_end_o == g_mutant.tag_end_o);
    p_lk_hi : assert (g_design.lk_hi_o == g_mutant.lk_hi_o);
    p_lk_lo : assert (g_design.lk_lo_o == g_mutant.lk_lo_o);
    p_rd_line : assert (g_design.rd_line_o == g_mutant.rd_line_o);
    p_rd_pos : assert (g_design.rd_pos_o == g_mutant.rd_pos_o);
    p_use_valid : assert (g_design.use_valid_o == g_mutant.use_valid_o);
    p_use_free : assert (g_design.use_free_o == g_mutant.use_free_o);
    p_alloc_req : assert (g_design.alloc_req_o == g_mutant.alloc_req_o);
    p_alloc_demand : assert (g_design.alloc_demand_o == g_mutant.alloc_demand_o);
    p_keep_valid : assert (g_design.keep_valid_o == g_mutant.keep_valid_o);
    p_keep_line : assert (g_design.keep_line_o == g_mutant.keep_line_o);
    p_mark_valid : assert (g_design.mark_valid_o == g_mutant.mark_valid_o);
    p_mark_line : assert (g_design.mark_line_o == g_mutant.mark_line_o);
    p_clr_demand : assert (g_design.clr_demand_o == g_mutant.clr_demand_o);

    if (left_compared) begin
      p_alloc_left : assert (g_design.alloc_left_o == g_mutant.alloc_left_o);
      p_wb_left : assert (g_design.wb_row_o.walk.left == g_mutant.wb_row_o.walk.left);
    end else begin
      p_left_unread : assert (!g_design.alloc_req_o && !g_design.wb_o);
    end
  end

  // ==========================================================================
  // Covers
  // ==========================================================================
  // Each cover reaches a trace in which the mutated register of the copy
  // differs from the design's after reset, is loaded, and is then read by an
  // output.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      differed_q <= 1'b0;
    end else if ((g_design.u_sgl.len_hi_dec_q != g_mutant.u_sgl.len_hi_dec_q)
                 || (g_design.u_sgl.left_q != g_mutant.u_sgl.left_q)) begin
      differed_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
`ifdef COVER_LEN_HI_DEC
      // The write-back length takes len_hi_dec_q on a borrow
      c_len_hi_dec_read :
      cover (differed_q && loaded_q && g_design.wb_o && g_design.u_sgl.emit_fire
             && g_design.u_sgl.len_diff[10]
             && (g_design.wb_row_o.walk.len[31:10] != g_design.u_sgl.len_hi_q));
`endif
`ifdef COVER_LEFT
      // The line request carries the loaded count
      c_left_read :
      cover (differed_q && loaded_q && g_design.alloc_req_o && (g_design.alloc_left_o != '0));

      // Before the load the count is shown without its valid
      c_left_shown :
      cover (!loaded_q && (g_design.alloc_left_o != g_mutant.alloc_left_o));
`endif
    end
  end
`endif

endmodule
