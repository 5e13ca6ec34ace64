// ============================================================================
// hn_cmd_tracker_gen.sv : tracker free list and generation check
// ============================================================================

`include "hn_assert.svh"

module hn_cmd_tracker_gen
  import hn_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 1024
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic init_done_i,
    output logic enable_o,

    // Free list
    input  logic pop_i,
    output tag_t tag_o,
    output gen_t gen_o,
    output logic valid_o,
    input  logic push_i,
    input  logic wr_we_i,
    input  tag_t wr_tag_i,
    input  gen_t wr_gen_i,

    // Generation check
    input  gen_chk_t     gen_chk_i,
    input  logic         gen_chk_valid_i,
    output logic         gen_chk_ready_o,
    output logic         gen_chk_ok_o,
    output logic         gen_chk_rsp_valid_o,
    output logic         chk_re_o,
    input  trk_gen_row_t chk_row_i,

    output logic busy_o
);

  localparam int unsigned FL_W = TAG_W + GEN_W;

  // ==========================================================================
  // Free list
  // ==========================================================================
  // Each entry carries the generation with the tag, so the landing reads no
  // per-tag state

  logic            fl_ready;
  logic [FL_W-1:0] fl_push_entry;
  logic [FL_W-1:0] fl_entry;

  // A freed tag returns with the generation its free gave it, and a released
  // quarantined tag with the one it already has
  assign fl_push_entry = {wr_gen_i, wr_tag_i};

  hn_cmd_tracker_tagq #(
      .DEPTH(NUM_TAGS),
      .FILL (1'b1),
      .WIDTH(FL_W)
  ) u_free_list (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ready_o(fl_ready),
      .push_i (push_i),
      .tag_i  (fl_push_entry),
      .pop_i  (pop_i),
      .tag_o  (fl_entry),
      .valid_o(valid_o)
  );

  assign tag_o = fl_entry[TAG_W-1:0];
  assign gen_o = fl_entry[FL_W-1:TAG_W];

  // Both the RAM clear and the free list fill take NUM_TAGS cycles
  assign enable_o = fl_ready && init_done_i;

  // ==========================================================================
  // Generation check
  // ==========================================================================
  // The answer is formed from the generation copy in the cycle after the
  // check. The copy returns a row written in the cycle of the check, so a
  // generation moved in cycle n fails a check made in cycle n or later.

  logic gen_rsp_q;
  gen_t gen_q;

  assign gen_chk_ready_o = enable_o;
  assign chk_re_o        = gen_chk_valid_i && enable_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_rsp_q <= 1'b0;
      gen_q     <= '0;
    end else begin
      gen_rsp_q <= chk_re_o;
      if (chk_re_o) begin
        gen_q <= gen_chk_i.gen;
      end
    end
  end

  assign gen_chk_ok_o = gen_rsp_q && chk_row_i.busy && (chk_row_i.gen == gen_q) && !chk_row_i.done;
  assign gen_chk_rsp_valid_o = gen_rsp_q;
  assign busy_o = gen_rsp_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_gen_rsp_next, (gen_chk_valid_i && gen_chk_ready_o) |=> gen_chk_rsp_valid_o)
  `HN_ASSERT(a_fill_with_clear, fl_ready == init_done_i)
  `HN_COVER(c_gen_chk_on_write,
            chk_re_o && wr_we_i && (wr_tag_i == gen_chk_i.tag) && (wr_gen_i != gen_chk_i.gen))
  /* verilator lint_on SYNCASYNCNET */

endmodule
