// ============================================================================
// hn_ram_tiles.sv : macro tiling shared by the RAM wrappers
// ============================================================================

`include "hn_assert.svh"

module hn_ram_tiles #(
    parameter  int unsigned DEPTH        = 64,
    parameter  int unsigned WIDTH        = 32,
    parameter  int unsigned MACRO_DEPTH  = 64,
    parameter  int unsigned MACRO_WIDTH  = 64,
    localparam int unsigned ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH),
    localparam int unsigned ROWS         = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH,
    localparam int unsigned COLS         = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH,
    localparam int unsigned ROW_W        = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned PAD_W        = COLS * MACRO_WIDTH
) (
    input logic clk_i,
    input logic rst_ni,

    // Read and write requests of the wrapper
    input  logic                    re_i,
    input  logic [      ADDR_W-1:0] raddr_i,
    input  logic                    we_i,
    input  logic [      ADDR_W-1:0] waddr_i,
    input  logic [       WIDTH-1:0] wdata_i,
    output logic [       WIDTH-1:0] rdata_o,

    // Tile rows and columns
    output logic [        ROWS-1:0] tile_ren_o,
    output logic [        ROWS-1:0] tile_wen_o,
    output logic [MACRO_ADDR_W-1:0] macro_raddr_o,
    output logic [MACRO_ADDR_W-1:0] macro_waddr_o,
    output logic [       PAD_W-1:0] wdata_pad_o,
    input  logic [ROWS-1:0][PAD_W-1:0] tile_rdata_i
);

  localparam int unsigned EXT_W = ADDR_W + MACRO_ADDR_W;

  logic [       EXT_W-1:0]            raddr_ext;
  logic [       EXT_W-1:0]            waddr_ext;
  logic [       ROW_W-1:0]            rrow_sel;
  logic [       ROW_W-1:0]            wrow_sel;
  logic [       ROW_W-1:0]            rrow_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Padding columns of the last tile are never read. Rows are padded to a
  // power of two so that the row select never reads past the end.
  logic [  (1<<ROW_W)-1:0][PAD_W-1:0] rows_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               rd_valid_q;
  logic [       WIDTH-1:0]            macro_rdata;
  logic [       WIDTH-1:0]            hold_q;

  // ==========================================================================
  // Address split
  // ==========================================================================

  assign raddr_ext     = EXT_W'(raddr_i);
  assign waddr_ext     = EXT_W'(waddr_i);
  assign macro_raddr_o = raddr_ext[MACRO_ADDR_W-1:0];
  assign macro_waddr_o = waddr_ext[MACRO_ADDR_W-1:0];
  assign rrow_sel      = ROW_W'(raddr_ext >> MACRO_ADDR_W);
  assign wrow_sel      = ROW_W'(waddr_ext >> MACRO_ADDR_W);
  assign wdata_pad_o   = PAD_W'(wdata_i);

  for (genvar r = 0; r < ROWS; r++) begin : g_en
    assign tile_ren_o[r] = re_i && (rrow_sel == ROW_W'(r));
    assign tile_wen_o[r] = we_i && (wrow_sel == ROW_W'(r));
  end

  // ==========================================================================
  // Read hold
  // ==========================================================================
  // The macro output is only defined the cycle after a read, so the wrapper
  // keeps its own copy to hold read data until the next read.

  for (genvar r = 0; r < (1 << ROW_W); r++) begin : g_rows
    if (r < ROWS) begin : g_tile
      assign rows_rdata[r] = tile_rdata_i[r];
    end else begin : g_pad
      assign rows_rdata[r] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rrow_q     <= '0;
    end else begin
      rd_valid_q <= re_i;
      if (re_i) begin
        rrow_q <= rrow_sel;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      hold_q <= macro_rdata;
    end
  end

  assign macro_rdata = rows_rdata[rrow_q][WIDTH-1:0];
  assign rdata_o     = rd_valid_q ? macro_rdata : hold_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_one_row_read, $onehot0(tile_ren_o))
  `HN_ASSERT(a_one_row_written, $onehot0(tile_wen_o))
  /* verilator lint_on SYNCASYNCNET */

endmodule
