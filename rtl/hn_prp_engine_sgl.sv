// ============================================================================
// hn_prp_engine_sgl.sv : SGL walk state and walk step of stage 3
// ============================================================================

`include "hn_assert.svh"

module hn_prp_engine_sgl
  import hn_pkg::*;
  import hn_prp_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Stage 2 row and request, taken into the walk state on load
    input logic     load_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Sequence, park slot, handle and generation are not part of the walk
    input req_t     s2_req_i,
    input ctx_row_t s2_row_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     s2_fenced_i,

    // Chunk in stage 3
    input  logic          active_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_t          s3_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctx_row_t      s3_row_i,
    input  logic          out_full_i,
    input  logic          credit_block_i,

    // Step result
    output logic                  seg_valid_o,
    output seg_t                  seg_o,
    output logic                  done_o,
    output logic                  park_o,
    output logic                  kick_o,
    output kick_e                 kind_o,
    output logic [NUM_DLINES-1:0] wait_o,
    output logic                  wb_o,
    output ctx_row_t              wb_row_o,
    output logic                  tag_end_o,

    // Descriptor lines
    output hpage_t               lk_hi_o,
    output logic   [        8:0] lk_lo_o,
    input  logic                 hit_i,
    input  logic                 hit_full_i,
    input  logic   [DLINE_W-1:0] hit_line_i,
    input  logic   [        1:0] hit_pos_i,
    output logic   [DLINE_W-1:0] rd_line_o,
    output logic   [        1:0] rd_pos_o,
    input  haddr_t               rd_addr_i,
    input  logic   [       31:0] rd_len_i,
    input  logic   [        7:0] rd_ident_i,
    input  logic                 rd_err_i,
    input  logic                 rd_fenced_i,
    input  logic                 rd_end_i,
    input  hpage_t               rd_next_hi_i,
    input  logic   [        8:0] rd_next_lo_i,
    output logic                 use_valid_o,
    output logic                 use_free_o,
    output logic                 alloc_req_o,
    output logic                 alloc_demand_o,
    output logic   [ LEFT_W-1:0] alloc_left_o,
    output logic                 keep_valid_o,
    output logic   [DLINE_W-1:0] keep_line_o,
    input  logic                 alloc_fire_i,
    input  logic   [DLINE_W-1:0] alloc_line_i,
    input  logic                 bound_i,
    output logic                 mark_valid_o,
    output logic   [DLINE_W-1:0] mark_line_o,
    output logic                 clr_demand_o
);

  localparam logic [3:0] TYPE_DATA = 4'h0;
  localparam logic [3:0] TYPE_BUCKET = 4'h1;
  localparam logic [3:0] TYPE_SEGMENT = 4'h2;
  localparam logic [3:0] TYPE_LAST = 4'h3;

  // ==========================================================================
  // Stage 2: walk state from the row
  // ==========================================================================
  // A row whose SGL1 is not yet taken is decoded here. SGL1 that is a data
  // block or bit bucket becomes the current descriptor, and a segment
  // descriptor becomes the next-descriptor pointer.

  logic              d_from_host;
  logic [       9:0] d_clen;
  logic [       3:0] d_type;
  logic [       3:0] d_sub;
  logic [      31:0] d_sgl1_len;
  logic              d_open;
  logic [XOFF_W-1:0] d_woff;
  haddr_t            d_cur;
  logic [      31:0] d_len;
  logic              d_bucket;
  /* verilator lint_off UNUSEDSIGNAL */
  haddr_t            d_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LEFT_W-1:0] d_left;
  logic              d_last_seg;
  chunk_status_e     d_err;
  chunk_status_e     d_direct;
  logic [       9:0] d_progress;
  logic [XOFF_W:0]   d_end;

  always_comb begin
    d_from_host = (s2_req_i.xfer.dir == DIR_FROM_HOST);
    d_clen      = {s2_req_i.xfer.len_dw, 2'b00};
    d_type      = s2_row_i.prp2[63:60];
    d_sub       = s2_row_i.prp2[59:56];
    d_sgl1_len  = s2_row_i.prp2[31:0];
    d_open      = !s2_row_i.walk.init && s2_row_i.widx[IDX_W-1];
    d_woff      = s2_row_i.walk.init ? '0 : s2_row_i.walk.woff;
    d_err       = CHUNK_OK;

    d_cur       = s2_row_i.prp1;
    d_len       = s2_row_i.walk.len;
    d_bucket    = s2_row_i.walk.bucket;
    d_next      = s2_row_i.prp2;
    d_left      = s2_row_i.walk.left;
    d_last_seg  = s2_row_i.walk.last_seg;

    if (s2_row_i.walk.init) begin
      d_len      = '0;
      d_bucket   = 1'b0;
      d_next     = '0;
      d_left     = '0;
      d_last_seg = 1'b1;
      if ((d_sub != 4'h0) || (d_type > TYPE_LAST)) begin
        d_err = CHUNK_SGL_TYPE;
      end else if (d_type == TYPE_DATA) begin
        if ((s2_row_i.prp1[1:0] != 2'b0) || (d_sgl1_len[1:0] != 2'b0)) begin
          d_err = CHUNK_SGL_GRAN;
        end
        d_len = d_sgl1_len;
      end else if (d_type == TYPE_BUCKET) begin
        if (d_sgl1_len[1:0] != 2'b0) begin
          d_err = CHUNK_SGL_GRAN;
        end
        d_bucket = 1'b1;
        d_len    = d_from_host ? '0 : d_sgl1_len;
      end else begin
        if ((s2_row_i.prp1[2:0] != 3'b0) || (d_sgl1_len == '0) || (d_sgl1_len[3:0] != 4'b0)) begin
          d_err = CHUNK_SGL_SEG;
        end
        d_next     = s2_row_i.prp1;
        d_left     = d_sgl1_len[31:4];
        d_last_seg = (d_type == TYPE_LAST);
      end
    end

    // A stray request never loads the walk, because stage 1 gives it a
    // blank row
    if (s2_fenced_i) begin
      d_direct = CHUNK_FENCED;
    end else if (s2_req_i.failed) begin
      d_direct = CHUNK_DATA_ERR;
    end else begin
      d_direct = s2_row_i.werr;
    end

    d_progress = d_open ? 10'(d_woff - s2_req_i.xfer.offset) : '0;
    d_end      = {1'b0, s2_req_i.xfer.offset} + (XOFF_W + 1)'(d_clen);
  end

  // ==========================================================================
  // Walk state
  // ==========================================================================
  // Addresses and lengths are split into a low part that the step adds to
  // and a high part chosen from two precomputed values. A chunk of at most
  // 512 bytes crosses at most one 4 KiB boundary of its descriptor and one
  // 1 KiB boundary of its length, so one precomputed value each suffices.

  hpage_t              cur_hi_q;
  hpage_t              cur_hi_inc_q;
  logic [        11:0] cur_lo_q;
  logic [        21:0] len_hi_q;
  logic [        21:0] len_hi_dec_q;
  logic [         9:0] len_lo_q;
  logic                bucket_q;
  hpage_t              next_hi_q;
  logic [         8:0] next_lo_q;
  logic [  LEFT_W-1:0] left_q;
  logic                last_seg_q;
  logic [DCOUNT_W-1:0] count_q;
  logic [         9:0] progress_q;
  logic [         9:0] rem_q;
  logic [  XTOT_W-1:0] xbase_q;
  logic [  XOFF_W-1:0] woff_end_q;
  logic                final_q;
  logic                from_host_q;
  chunk_status_e       direct_q;
  chunk_status_e       err_q;
  logic                lptr_valid_q;
  logic [ DLINE_W-1:0] lptr_line_q;
  logic [         1:0] lptr_pos_q;
  logic                ahead_q;
  logic                start_q;
  logic                open0_q;
  logic [  XOFF_W-1:0] woff0_q;
  logic                init0_q;

  // ==========================================================================
  // Step
  // ==========================================================================

  logic          cur_nz;
  logic          is_read;
  logic          walking;
  logic          st_close;
  logic          st_emit;
  logic          st_need;
  logic          st_load;
  logic          st_search;
  chunk_status_e close_status;
  logic [   9:0] len_cap;
  logic [  12:0] page_room;
  logic [   9:0] room_cap;
  logic [   9:0] seg_len;
  logic          seg_last;
  logic [  12:0] lo_sum;
  logic [  10:0] len_diff;

  assign cur_nz  = (len_hi_q != '0) || (len_lo_q != '0);
  assign is_read = from_host_q && !bucket_q;
  assign walking = active_i && (direct_q == CHUNK_OK);

  assign close_status = (direct_q != CHUNK_OK) ? direct_q : err_q;
  assign st_close  = active_i && (close_status != CHUNK_OK);
  assign st_emit   = walking && (err_q == CHUNK_OK) && cur_nz;
  assign st_need   = walking && (err_q == CHUNK_OK) && !cur_nz;
  assign st_load   = st_need && (left_q != '0) && !count_q[DCOUNT_W-1] && lptr_valid_q;
  assign st_search = st_need && (left_q != '0) && !count_q[DCOUNT_W-1] && !lptr_valid_q;

  always_comb begin
    len_cap   = (len_hi_q != '0) ? 10'h3ff : len_lo_q;
    page_room = 13'h1000 - {1'b0, cur_lo_q};
    room_cap  = (bucket_q || (page_room[12:10] != 3'b0)) ? 10'h3ff : page_room[9:0];
    seg_len   = rem_q;
    if (len_cap < seg_len) begin
      seg_len = len_cap;
    end
    if (room_cap < seg_len) begin
      seg_len = room_cap;
    end
    seg_last = (seg_len == rem_q);
    lo_sum   = {1'b0, cur_lo_q} + 13'(seg_len);
    len_diff = {1'b0, len_lo_q} - {1'b0, seg_len};
  end

  logic emit_fire;
  logic close_fire;
  logic credit_park;

  assign credit_park = st_emit && is_read && credit_block_i;
  assign emit_fire   = st_emit && !credit_park && !out_full_i;
  assign close_fire  = st_close && !out_full_i;

  // Segment
  always_comb begin
    seg_o         = '0;
    seg_o.tag     = s3_req_i.xfer.tag;
    seg_o.func    = s3_row_i.func;
    seg_o.dir     = s3_req_i.xfer.dir;
    seg_o.handle  = s3_req_i.xfer.handle;
    seg_o.from_fw = s3_req_i.from_fw;
    seg_o.buf_off = progress_q[8:0];
    seg_o.first   = (progress_q == '0);
    if (st_close) begin
      seg_o.haddr = '0;
      seg_o.len   = rem_q;
      seg_o.last  = 1'b1;
      seg_o.skip  = close_status;
    end else begin
      seg_o.haddr  = bucket_q ? '0 : {cur_hi_q, cur_lo_q};
      seg_o.len    = seg_len;
      seg_o.last   = seg_last;
      seg_o.bucket = bucket_q;
      seg_o.skip   = CHUNK_OK;
    end
  end

  assign seg_valid_o = emit_fire || close_fire;

  // Descriptor at the line pointer
  logic [         3:0] ld_type;
  logic [         3:0] ld_sub;
  logic                ld_link;
  chunk_status_e       ld_err;
  logic [XTOT_W-1:0]   xleft;

  always_comb begin
    ld_type = rd_ident_i[7:4];
    ld_sub  = rd_ident_i[3:0];
    ld_link = (ld_type == TYPE_SEGMENT) || (ld_type == TYPE_LAST);
    if (rd_fenced_i) begin
      ld_err = CHUNK_FENCED;
    end else if (rd_err_i) begin
      ld_err = CHUNK_DATA_ERR;
    end else if ((ld_sub != 4'h0) || (ld_type > TYPE_LAST)) begin
      ld_err = CHUNK_SGL_TYPE;
    end else if ((ld_type == TYPE_DATA) && ((rd_addr_i[1:0] != 2'b0) || (rd_len_i[1:0] != 2'b0))) begin
      ld_err = CHUNK_SGL_GRAN;
    end else if ((ld_type == TYPE_BUCKET) && (rd_len_i[1:0] != 2'b0)) begin
      ld_err = CHUNK_SGL_GRAN;
    end else if (ld_link && ((left_q != LEFT_W'(1)) || last_seg_q || (rd_addr_i[2:0] != 3'b0)
                             || (rd_len_i == '0) || (rd_len_i[3:0] != 4'b0))) begin
      ld_err = CHUNK_SGL_SEG;
    end else begin
      ld_err = CHUNK_OK;
    end
    xleft = xbase_q - XTOT_W'(progress_q);
  end

  logic [31:0] ld_len_eff;
  logic        ld_ahead;

  assign ld_len_eff = ((ld_type == TYPE_BUCKET) && from_host_q) ? '0 : rd_len_i;
  assign ld_ahead   = !ld_link && rd_end_i && (left_q != LEFT_W'(1))
                    && ({10'b0, xleft} > ld_len_eff);

  // Lookup at the next descriptor, on demand or ahead of use
  logic ahead_search;

  assign ahead_search = ahead_q && !lptr_valid_q && !st_search && active_i;

  assign lk_hi_o        = next_hi_q;
  assign lk_lo_o        = next_lo_q;
  assign rd_line_o      = lptr_line_q;
  assign rd_pos_o       = lptr_pos_q;
  assign use_valid_o    = st_load;
  assign use_free_o     = ld_link || (ld_err != CHUNK_OK);
  assign alloc_req_o    = (st_search || ahead_search) && !hit_i;
  assign alloc_demand_o = st_search;
  assign alloc_left_o   = left_q;
  assign keep_valid_o   = lptr_valid_q && active_i;
  assign keep_line_o    = lptr_line_q;

  // Parking
  logic park_line;
  logic park_pend;

  assign park_pend = st_search && hit_i && !hit_full_i;
  assign park_line = park_pend || (st_search && !hit_i && alloc_fire_i);
  assign kick_o    = credit_park || (st_search && !hit_i && !alloc_fire_i);
  assign park_o    = park_line || kick_o;
  assign done_o    = close_fire || (emit_fire && seg_last);

  always_comb begin
    if (credit_park) begin
      kind_o = KICK_CREDIT;
    end else if (bound_i) begin
      kind_o = KICK_BOUND;
    end else begin
      kind_o = KICK_DEXH;
    end
  end

  always_comb begin
    wait_o = '0;
    if (park_pend) begin
      wait_o[hit_line_i] = 1'b1;
    end
    if (st_search && !hit_i && alloc_fire_i) begin
      wait_o[alloc_line_i] = 1'b1;
    end
  end

  assign mark_valid_o = park_pend;
  assign mark_line_o  = hit_line_i;
  assign clr_demand_o = active_i && (done_o || park_o);
  assign tag_end_o    = close_fire || (emit_fire && seg_last && final_q);

  // ==========================================================================
  // Write-back
  // ==========================================================================

  hpage_t              cur_hi_n;
  logic [        11:0] cur_lo_n;
  logic [        21:0] len_hi_n;
  logic [         9:0] len_lo_n;

  always_comb begin
    cur_hi_n = cur_hi_q;
    cur_lo_n = cur_lo_q;
    len_hi_n = len_hi_q;
    len_lo_n = len_lo_q;
    if (emit_fire) begin
      cur_lo_n = lo_sum[11:0];
      len_lo_n = len_diff[9:0];
      if (lo_sum[12]) begin
        cur_hi_n = cur_hi_inc_q;
      end
      if (len_diff[10]) begin
        len_hi_n = len_hi_dec_q;
      end
    end
  end

  // A resumed chunk that closes without walking still ends the open walk
  assign wb_o = (walking && (done_o || park_o)) || (close_fire && (direct_q != CHUNK_OK) && open0_q);

  always_comb begin
    wb_row_o                = s3_row_i;
    wb_row_o.prp1           = {cur_hi_n, cur_lo_n};
    wb_row_o.prp2           = {next_hi_q, next_lo_q, 3'b0};
    wb_row_o.widx           = {park_o && (direct_q == CHUNK_OK), count_q};
    wb_row_o.werr           = close_fire ? close_status : CHUNK_OK;
    wb_row_o.walk.init      = 1'b0;
    wb_row_o.walk.len       = {len_hi_n, len_lo_n};
    wb_row_o.walk.bucket    = bucket_q;
    wb_row_o.walk.left      = left_q;
    wb_row_o.walk.last_seg  = last_seg_q;
    wb_row_o.walk.woff      = done_o ? woff_end_q : (s3_req_i.xfer.offset + XOFF_W'(progress_q));
  end


  // ==========================================================================
  // State update
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_hi_q     <= '0;
      cur_hi_inc_q <= '0;
      cur_lo_q     <= '0;
      len_hi_q     <= '0;
      len_hi_dec_q <= '0;
      len_lo_q     <= '0;
      bucket_q     <= 1'b0;
      next_hi_q    <= '0;
      next_lo_q    <= '0;
      left_q       <= '0;
      last_seg_q   <= 1'b0;
      count_q      <= '0;
      progress_q   <= '0;
      rem_q        <= '0;
      xbase_q      <= '0;
      woff_end_q   <= '0;
      final_q      <= 1'b0;
      from_host_q  <= 1'b0;
      direct_q     <= CHUNK_OK;
      err_q        <= CHUNK_OK;
      lptr_valid_q <= 1'b0;
      lptr_line_q  <= '0;
      lptr_pos_q   <= '0;
      ahead_q      <= 1'b0;
      start_q      <= 1'b0;
      open0_q      <= 1'b0;
      woff0_q      <= '0;
      init0_q      <= 1'b0;
    end else if (load_i) begin
      cur_hi_q     <= d_cur[63:12];
      cur_hi_inc_q <= d_cur[63:12] + 1'b1;
      cur_lo_q     <= d_cur[11:0];
      len_hi_q     <= d_len[31:10];
      len_hi_dec_q <= d_len[31:10] - 1'b1;
      len_lo_q     <= d_len[9:0];
      bucket_q     <= d_bucket;
      next_hi_q    <= d_next[63:12];
      next_lo_q    <= d_next[11:3];
      left_q       <= d_left;
      last_seg_q   <= d_last_seg;
      count_q      <= d_open ? s2_row_i.widx[DCOUNT_W-1:0] : '0;
      progress_q   <= d_progress;
      rem_q        <= d_clen - d_progress;
      xbase_q      <= s2_req_i.xfer.total - XTOT_W'(s2_req_i.xfer.offset);
      woff_end_q   <= d_end[XOFF_W-1:0];
      final_q      <= (XTOT_W'(d_end) == s2_req_i.xfer.total);
      from_host_q  <= d_from_host;
      direct_q     <= d_direct;
      err_q        <= d_err;
      lptr_valid_q <= 1'b0;
      ahead_q      <= 1'b0;
      start_q      <= 1'b1;
      open0_q      <= d_open;
      woff0_q      <= d_woff;
      init0_q      <= s2_row_i.walk.init;
    end else if (active_i) begin
      start_q <= 1'b0;
      ahead_q <= 1'b0;

      // Segment
      if (emit_fire) begin
        cur_hi_q   <= cur_hi_n;
        cur_lo_q   <= cur_lo_n;
        len_hi_q   <= len_hi_n;
        len_lo_q   <= len_lo_n;
        rem_q      <= rem_q - seg_len;
        progress_q <= progress_q + seg_len;
      end

      // End of the SGL, or the descriptor bound of the chunk
      if (st_need && (err_q == CHUNK_OK)) begin
        if (left_q == '0) begin
          err_q <= CHUNK_SGL_LEN;
        end else if (count_q[DCOUNT_W-1]) begin
          err_q <= CHUNK_SGL_NUM;
        end
      end

      // Line found landed: point at its cursor
      if (st_search && hit_i && hit_full_i) begin
        lptr_valid_q <= 1'b1;
        lptr_line_q  <= hit_line_i;
        lptr_pos_q   <= hit_pos_i;
      end

      // Descriptor taken into the walk
      if (st_load) begin
        count_q <= count_q + 1'b1;
        if (ld_err != CHUNK_OK) begin
          err_q        <= ld_err;
          lptr_valid_q <= 1'b0;
        end else if (ld_link) begin
          next_hi_q    <= rd_addr_i[63:12];
          next_lo_q    <= rd_addr_i[11:3];
          left_q       <= rd_len_i[31:4];
          last_seg_q   <= (ld_type == TYPE_LAST);
          lptr_valid_q <= 1'b0;
        end else begin
          cur_hi_q     <= rd_addr_i[63:12];
          cur_hi_inc_q <= rd_addr_i[63:12] + 1'b1;
          cur_lo_q     <= rd_addr_i[11:0];
          len_hi_q     <= ld_len_eff[31:10];
          len_hi_dec_q <= ld_len_eff[31:10] - 1'b1;
          len_lo_q     <= ld_len_eff[9:0];
          bucket_q     <= (ld_type == TYPE_BUCKET);
          next_hi_q    <= rd_next_hi_i;
          next_lo_q    <= rd_next_lo_i;
          left_q       <= left_q - 1'b1;
          lptr_valid_q <= !rd_end_i;
          lptr_pos_q   <= lptr_pos_q + 2'd1;
          ahead_q      <= ld_ahead;
        end
      end

      // A chunk that leaves stage 3 keeps no line pointer
      if (done_o || park_o) begin
        lptr_valid_q <= 1'b0;
        ahead_q      <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  // A chunk starts its walk exactly where the walk of its tag has reached
  `HN_ASSERT(a_walk_order,
             (active_i && start_q && (direct_q == CHUNK_OK) && !open0_q)
             |-> (woff0_q == s3_req_i.xfer.offset) && (!init0_q || (woff0_q == '0)))
  `HN_ASSERT(a_walk_resume,
             (active_i && start_q && (direct_q == CHUNK_OK) && open0_q)
             |-> ((woff0_q >= s3_req_i.xfer.offset) && (rem_q != '0)))
  `HN_ASSERT(a_seg_len_nz, emit_fire |-> (seg_len != '0))
  `HN_ASSERT(a_seg_no_cross, (emit_fire && !bucket_q) |-> (lo_sum <= 13'h1000))
  `HN_ASSERT(a_len_one_borrow, (emit_fire && len_diff[10]) |-> (len_hi_q != '0))
  `HN_ASSERT(a_count_max, count_q <= DCOUNT_W'(SGL_DESC_MAX))
  `HN_ASSERT(a_one_step, $onehot0({st_close, st_emit, st_need}))
  `HN_ASSERT(a_load_line, st_load |-> lptr_valid_q)
  `HN_ASSERT(a_no_bucket_read, (emit_fire && from_host_q) |-> !bucket_q)
  `HN_COVER(c_credit_park, credit_park)
  `HN_COVER(c_ahead, ahead_search && alloc_fire_i)
  `HN_COVER(c_close_after_segments, close_fire && (progress_q != '0))
  `HN_COVER(c_sgl_num, st_need && count_q[DCOUNT_W-1])
  /* verilator lint_on SYNCASYNCNET */

endmodule
