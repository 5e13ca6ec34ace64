// ============================================================================
// hn_cmd_tracker_state.sv : tracker per-tag state RAM and its copies
// ============================================================================

`include "hn_assert.svh"

module hn_cmd_tracker_state
  import hn_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 1024
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // Event pipeline, select stage read and write stage write
    input  logic      rd_en_i,
    input  tag_t      rd_tag_i,
    output trk_word_t rd_word_o,
    input  logic      we_i,
    input  tag_t      wr_tag_i,
    input  trk_word_t wr_word_i,

    // Copies, one row a cycle each
    input  logic           sweep_re_i,
    input  tag_t           sweep_tag_i,
    output trk_sweep_row_t sweep_row_o,
    input  logic           scan_re_i,
    input  tag_t           scan_tag_i,
    output trk_scan_row_t  scan_row_o,
    input  logic           chk_re_i,
    input  tag_t           chk_tag_i,
    output trk_gen_row_t   chk_row_o
);

  localparam int unsigned TIDX_W = $clog2(NUM_TAGS);

  // ==========================================================================
  // Write port and reset clear
  // ==========================================================================
  // Every RAM is cleared while the free list fills after reset. The pipeline
  // takes no event until then, so the clear owns the write port.

  logic                        init_done_q;
  logic           [TIDX_W-1:0] init_ptr_q;
  logic                        ram_we;
  logic           [TIDX_W-1:0] ram_waddr;
  trk_word_t                   ram_wdata;
  trk_sweep_row_t              sweep_wdata;
  trk_scan_row_t               scan_wdata;
  trk_gen_row_t                chk_wdata;

  assign ram_we = we_i || !init_done_q;
  assign ram_waddr = init_done_q ? wr_tag_i[TIDX_W-1:0] : init_ptr_q;
  assign ram_wdata = init_done_q ? wr_word_i : '0;

  assign sweep_wdata = '{
          busy: ram_wdata.row.busy,
          func: ram_wdata.row.func,
          fwheld: ram_wdata.row.fwheld,
          done: ram_wdata.row.done,
          fwait: ram_wdata.row.fwait
      };
  assign scan_wdata = '{
          busy: ram_wdata.row.busy,
          gen: ram_wdata.row.gen,
          admin: ram_wdata.row.admin,
          aer: ram_wdata.row.aer,
          bedisp: ram_wdata.row.bedisp,
          fwheld: ram_wdata.row.fwheld,
          done: ram_wdata.row.done,
          tout: ram_wdata.row.tout
      };
  assign chk_wdata = '{
          busy: ram_wdata.row.busy,
          gen: ram_wdata.row.gen,
          done: ram_wdata.row.done
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_ptr_q  <= '0;
    end else if (!init_done_q) begin
      init_ptr_q  <= init_ptr_q + 1'b1;
      init_done_q <= (init_ptr_q == TIDX_W'(NUM_TAGS - 1));
    end
  end

  assign init_done_o = init_done_q;

  // Index bits above the small build's tag count
  logic unused_index;

  assign unused_index = ^{rd_tag_i, wr_tag_i, sweep_tag_i, scan_tag_i, chk_tag_i};

  // ==========================================================================
  // Write-through bypass
  // ==========================================================================
  // A RAM read of the address written in the same cycle returns the old word.
  // Each read port therefore keeps the word written in its read cycle when
  // the addresses match, and returns it instead of the RAM data.

  logic           main_hit_q;
  trk_word_t      main_byp_q;
  logic           sweep_hit_q;
  trk_sweep_row_t sweep_byp_q;
  logic           scan_hit_q;
  trk_scan_row_t  scan_byp_q;
  logic           chk_hit_q;
  trk_gen_row_t   chk_byp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_hit_q  <= 1'b0;
      main_byp_q  <= '0;
      sweep_hit_q <= 1'b0;
      sweep_byp_q <= '0;
      scan_hit_q  <= 1'b0;
      scan_byp_q  <= '0;
      chk_hit_q   <= 1'b0;
      chk_byp_q   <= '0;
    end else begin
      if (rd_en_i) begin
        main_hit_q <= ram_we && (ram_waddr == rd_tag_i[TIDX_W-1:0]);
        main_byp_q <= ram_wdata;
      end
      if (sweep_re_i) begin
        sweep_hit_q <= ram_we && (ram_waddr == sweep_tag_i[TIDX_W-1:0]);
        sweep_byp_q <= sweep_wdata;
      end
      if (scan_re_i) begin
        scan_hit_q <= ram_we && (ram_waddr == scan_tag_i[TIDX_W-1:0]);
        scan_byp_q <= scan_wdata;
      end
      if (chk_re_i) begin
        chk_hit_q <= ram_we && (ram_waddr == chk_tag_i[TIDX_W-1:0]);
        chk_byp_q <= chk_wdata;
      end
    end
  end

  // ==========================================================================
  // RAMs
  // ==========================================================================

  trk_word_t      main_rdata;
  trk_sweep_row_t sweep_rdata;
  trk_scan_row_t  scan_rdata;
  trk_gen_row_t   chk_rdata;

  hn_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH($bits(trk_word_t))
  ) u_main_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (rd_en_i),
      .raddr_i(rd_tag_i[TIDX_W-1:0]),
      .rdata_o(main_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  hn_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH($bits(trk_sweep_row_t))
  ) u_sweep_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (sweep_re_i),
      .raddr_i(sweep_tag_i[TIDX_W-1:0]),
      .rdata_o(sweep_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(sweep_wdata)
  );

  hn_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH($bits(trk_scan_row_t))
  ) u_scan_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (scan_re_i),
      .raddr_i(scan_tag_i[TIDX_W-1:0]),
      .rdata_o(scan_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(scan_wdata)
  );

  hn_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH($bits(trk_gen_row_t))
  ) u_chk_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (chk_re_i),
      .raddr_i(chk_tag_i[TIDX_W-1:0]),
      .rdata_o(chk_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(chk_wdata)
  );

  assign rd_word_o   = main_hit_q ? main_byp_q : main_rdata;
  assign sweep_row_o = sweep_hit_q ? sweep_byp_q : sweep_rdata;
  assign scan_row_o  = scan_hit_q ? scan_byp_q : scan_rdata;
  assign chk_row_o   = chk_hit_q ? chk_byp_q : chk_rdata;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_write_after_clear, we_i |-> init_done_q)
  `HN_ASSERT(a_read_after_clear, (rd_en_i || sweep_re_i || scan_re_i || chk_re_i) |-> init_done_q)
  `HN_COVER(c_chk_bypass, chk_re_i && we_i && (wr_tag_i == chk_tag_i))
  `HN_COVER(c_sweep_bypass, sweep_re_i && we_i && (wr_tag_i == sweep_tag_i))
  `HN_COVER(c_scan_bypass, scan_re_i && we_i && (wr_tag_i == scan_tag_i))
  /* verilator lint_on SYNCASYNCNET */

endmodule
