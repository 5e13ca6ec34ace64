// ============================================================================
// hn_prp_engine_seg.sv : PRP segment build and walk write-back of stage 3
// ============================================================================

`include "hn_assert.svh"

module hn_prp_engine_seg
  import hn_pkg::*;
  import hn_prp_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Stage 3 chunk
    input logic s3_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields of the segments and the walk are used
    input s3_t  s3_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic s3_sgl_i,
    input logic direct_i,
    input logic half_i,
    input logic link_i,
    input logic go_emit_i,
    input logic out_full_i,

    // Lines of the current and next list line
    input hpage_t             cur_page_a_i,
    input chunk_status_e      cur_err_a_i,
    input hpage_t             cur_page_b_i,
    input chunk_status_e      cur_err_b_i,
    input logic [LSLOT_W-1:0] cur_next_slot_i,
    input chunk_status_e      cur_next_err_i,
    input hpage_t             nxt_page_i,
    input chunk_status_e      nxt_err_i,
    input logic               n_err_only_i,

    // SGL walk step
    input seg_t     sgl_seg_i,
    input logic     sgl_wb_i,
    input ctx_row_t sgl_wb_row_i,

    // Segment queue record and the read segments it carries
    output out_rec_t   rec_o,
    input  logic       push_i,
    output logic [1:0] push_reads_o,

    // Walk write-back
    output logic     wb_valid_o,
    output tag_t     wb_tag_o,
    output ctx_row_t wb_row_o
);

  hpage_t        page0;
  hpage_t        page1;
  chunk_status_e err0;
  chunk_status_e err1;

  // ==========================================================================
  // Segments
  // ==========================================================================

  always_comb begin
    page0 = cur_page_a_i;
    err0  = cur_err_a_i;
    page1 = s3_i.use1_c ? cur_page_b_i : nxt_page_i;
    err1  = s3_i.use1_c ? cur_err_b_i : nxt_err_i;
    if (s3_i.use1_n && n_err_only_i) begin
      err1 = cur_next_err_i;
    end
    if (!s3_i.list) begin
      page0 = s3_i.row.prp2[63:12];
      page1 = s3_i.row.prp2[63:12];
      err0  = (s3_i.e0 == '0) && (s3_i.row.prp2[11:0] == 12'b0) ? CHUNK_OK : CHUNK_PRP_ERR;
      err1  = (s3_i.e1 == '0) && (s3_i.row.prp2[11:0] == 12'b0) ? CHUNK_OK : CHUNK_PRP_ERR;
    end else if (s3_i.list_err != CHUNK_OK) begin
      err0 = s3_i.list_err;
      err1 = s3_i.list_err;
    end else if (s3_i.range_err) begin
      err0 = CHUNK_PRP_ERR;
      err1 = CHUNK_PRP_ERR;
    end
    if (s3_i.in0) begin
      page0 = s3_i.row.prp1[63:12];
      err0  = CHUNK_OK;
    end
    if (s3_i.row.prp1[1:0] != 2'b0) begin
      err0 = CHUNK_PRP_ERR;
      err1 = CHUNK_PRP_ERR;
    end
    if (s3_i.req.failed) begin
      err0 = CHUNK_DATA_ERR;
      err1 = CHUNK_DATA_ERR;
    end
    if (s3_i.fenced) begin
      err0 = CHUNK_FENCED;
      err1 = CHUNK_FENCED;
    end

    rec_o             = '0;
    rec_o.seq         = s3_i.req.seq;
    rec_o.has1        = s3_i.split;
    rec_o.seg0.tag    = s3_i.req.xfer.tag;
    rec_o.seg0.func   = s3_i.row.func;
    rec_o.seg0.dir    = s3_i.req.xfer.dir;
    rec_o.seg0.handle = s3_i.req.xfer.handle;
    rec_o.seg0.from_fw= s3_i.req.from_fw;
    rec_o.seg0.haddr  = {page0, s3_i.off0};
    rec_o.seg0.len    = s3_i.len0;
    rec_o.seg0.buf_off= '0;
    rec_o.seg0.first  = 1'b1;
    rec_o.seg0.last   = !s3_i.split;
    rec_o.seg0.skip   = err0;
    rec_o.seg1        = rec_o.seg0;
    rec_o.seg1.haddr  = {page1, 12'b0};
    rec_o.seg1.len    = s3_i.len1;
    rec_o.seg1.buf_off= s3_i.len0[8:0];
    rec_o.seg1.first  = 1'b0;
    rec_o.seg1.last   = 1'b1;
    rec_o.seg1.skip   = err1;
    if (s3_i.split && (half_i || s3_i.req.half)) begin
      rec_o.has1 = 1'b0;
      if (s3_i.req.half) begin
        rec_o.seg0 = rec_o.seg1;
      end
    end
    if (s3_sgl_i) begin
      rec_o.has1 = 1'b0;
      rec_o.seg0 = sgl_seg_i;
      rec_o.seg1 = sgl_seg_i;
    end

    // Stray request: one segment of the whole chunk, of function 0
    if (s3_i.req.stray) begin
      rec_o.has1         = 1'b0;
      rec_o.seg0         = '0;
      rec_o.seg0.tag     = s3_i.req.xfer.tag;
      rec_o.seg0.dir     = s3_i.req.xfer.dir;
      rec_o.seg0.handle  = s3_i.req.xfer.handle;
      rec_o.seg0.len     = {s3_i.req.xfer.len_dw, 2'b00};
      rec_o.seg0.first   = 1'b1;
      rec_o.seg0.last    = 1'b1;
      rec_o.seg0.skip    = CHUNK_STRAY;
      rec_o.seg1         = rec_o.seg0;
    end
  end

  // Read segments with DMA pushed this cycle
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic seg_reads(input seg_t seg);
    return (seg.dir == DIR_FROM_HOST) && (seg.skip == CHUNK_OK) && !seg.bucket;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign push_reads_o = !push_i ? 2'd0
                      : (2'(seg_reads(rec_o.seg0)) + 2'((rec_o.has1 && seg_reads(rec_o.seg1)) ? 1 : 0));

  // ==========================================================================
  // Walk write-back
  // ==========================================================================
  // Written back when the next chunk starts in the next line, when a chunk
  // passes a link line, or when a list entry failed. A failed entry is kept in werr, so every later chunk
  // of the command skips its DMA too. An SGL chunk that walked always writes
  // its walk state back.
  chunk_status_e entry_err;
  logic          wb_load;

  always_comb begin
    entry_err = CHUNK_OK;
    if ((s3_i.use1_c || s3_i.use1_n) && (err1 != CHUNK_OK)) begin
      entry_err = err1;
    end
    if (s3_i.use0_c && (err0 != CHUNK_OK)) begin
      entry_err = err0;
    end
  end

  assign wb_load = s3_sgl_i ? (s3_valid_i && sgl_wb_i)
                          : ((s3_valid_i && go_emit_i && !out_full_i && !direct_i
                              && (s3_i.adv || (entry_err != CHUNK_OK))) || link_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_o <= 1'b0;
      wb_tag_o   <= '0;
      wb_row_o   <= '0;
    end else begin
      wb_valid_o <= wb_load;
      if (wb_load) begin
        wb_tag_o <= s3_i.req.xfer.tag;
        wb_row_o <= s3_sgl_i ? sgl_wb_row_i : s3_i.row;
        if (!s3_sgl_i && (s3_i.adv || link_i)) begin
          wb_row_o.prp2 <= {cur_next_slot_i, 3'b0};
          wb_row_o.widx <= s3_i.idx_n;
          wb_row_o.werr <= cur_next_err_i;
        end
        if (!s3_sgl_i && (entry_err != CHUNK_OK)) begin
          wb_row_o.werr <= entry_err;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_rec_one_last, push_i |-> (rec_o.has1 ? (!rec_o.seg0.last && rec_o.seg1.last) : 1'b1))
  `HN_ASSERT(a_sgl_one_push, (push_i && s3_sgl_i) |-> !rec_o.has1)
  `HN_ASSERT(a_wb_sgl_row, (wb_load && s3_sgl_i) |-> sgl_wb_row_i.sgl)
  `HN_ASSERT(a_link_no_push, link_i |-> !(push_i || go_emit_i || s3_sgl_i))
  `HN_ASSERT(a_stray_direct, (s3_valid_i && s3_i.req.stray) |-> (direct_i && !s3_sgl_i && !half_i && !link_i))
  `HN_ASSERT(a_stray_no_wb, (s3_valid_i && s3_i.req.stray) |-> !wb_load)
  `HN_ASSERT(a_stray_no_reads, (push_i && s3_i.req.stray) |-> (push_reads_o == '0))
  `HN_COVER(c_stray_push, push_i && s3_i.req.stray)
  `HN_COVER(c_stray_replayed, push_i && s3_i.req.stray && s3_i.req.replay)
  /* verilator lint_on SYNCASYNCNET */

endmodule
