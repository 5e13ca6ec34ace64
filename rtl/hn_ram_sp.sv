// ============================================================================
// hn_ram_sp.sv : one-port RAM wrapper
// ============================================================================

`include "hn_assert.svh"

module hn_ram_sp #(
  parameter  int unsigned DEPTH  = 64,
  parameter  int unsigned WIDTH  = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              req_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [ WIDTH-1:0] wdata_i,
  output logic [ WIDTH-1:0] rdata_o
);

  // ==========================================================================
  // Macro choice
  // ==========================================================================
  // Areas are the macro outlines in units of 0.01 um^2. The wrapper takes the
  // kind whose tiling of DEPTH x WIDTH covers the least area.

  localparam int unsigned MACRO_MIN_BITS = 4097;
  localparam int unsigned NUM_KINDS = 5;
  localparam int unsigned KIND_64X256 = 0;
  localparam int unsigned KIND_256X256 = 1;
  localparam int unsigned KIND_256X32 = 2;
  localparam int unsigned KIND_2048X39 = 3;
  localparam int unsigned KIND_128X64 = 4;

  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      KIND_64X256:  return 64;
      KIND_256X256: return 256;
      KIND_256X32:  return 256;
      KIND_2048X39: return 2048;
      default:      return 128;
    endcase
  endfunction

  function automatic int unsigned kind_width(int unsigned kind);
    case (kind)
      KIND_64X256:  return 256;
      KIND_256X256: return 256;
      KIND_256X32:  return 32;
      KIND_2048X39: return 39;
      default:      return 64;
    endcase
  endfunction

  function automatic int unsigned kind_area(int unsigned kind);
    case (kind)
      KIND_64X256:  return 155610;
      KIND_256X256: return 279300;
      KIND_256X32:  return 35112;
      KIND_2048X39: return 338698;
      default:      return 36115;
    endcase
  endfunction

  function automatic int unsigned best_kind(int unsigned depth, int unsigned width);
    int unsigned best;
    int unsigned best_area;
    int unsigned area;
    best      = 0;
    best_area = 0;
    for (int unsigned kind = 0; kind < NUM_KINDS; kind++) begin
      area = ((depth + kind_depth(kind) - 1) / kind_depth(kind)) *
          ((width + kind_width(kind) - 1) / kind_width(kind)) * kind_area(kind);
      if (kind == 0 || area < best_area) begin
        best      = kind;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam bit USE_MACRO = (DEPTH * WIDTH) >= MACRO_MIN_BITS;
  localparam int unsigned KIND = best_kind(DEPTH, WIDTH);

  // ==========================================================================
  // Flop array
  // ==========================================================================

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    // Read data is valid the cycle after a read request and holds until the next
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end

    // ==========================================================================
    // Macro tiles
    // ==========================================================================

  end else begin : g_macro
    localparam int unsigned MACRO_DEPTH = kind_depth(KIND);
    localparam int unsigned MACRO_WIDTH = kind_width(KIND);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;
    localparam int unsigned EXT_W = ADDR_W + MACRO_ADDR_W;

    logic [       EXT_W-1:0]            addr_ext;
    logic [MACRO_ADDR_W-1:0]            macro_addr;
    logic [       ROW_W-1:0]            row_sel;
    logic [       ROW_W-1:0]            row_q;
    logic [        ROWS-1:0]            tile_ce;
    logic [       PAD_W-1:0]            wdata_pad;
    /* verilator lint_off UNUSEDSIGNAL */
    // Padding columns of the last tile are never read. Rows are padded to a
    // power of two so that the row select never reads past the end.
    logic [  (1<<ROW_W)-1:0][PAD_W-1:0] tile_rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                               rd_valid_q;
    logic [       WIDTH-1:0]            macro_rdata;
    logic [       WIDTH-1:0]            hold_q;

    // Address split
    assign addr_ext   = EXT_W'(addr_i);
    assign macro_addr = addr_ext[MACRO_ADDR_W-1:0];
    assign row_sel    = ROW_W'(addr_ext >> MACRO_ADDR_W);
    assign wdata_pad  = PAD_W'(wdata_i);

    for (genvar r = 0; r < ROWS; r++) begin : g_ce
      assign tile_ce[r] = req_i && (row_sel == ROW_W'(r));
    end

    // Tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == KIND_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (tile_ce[r]),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (tile_ce[r]),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (tile_ce[r]),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (tile_ce[r]),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (tile_ce[r]),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    for (genvar r = ROWS; r < (1 << ROW_W); r++) begin : g_pad_row
      assign tile_rdata[r] = '0;
    end

    // Read hold
    // The macro output is only defined the cycle after a read, so the wrapper
    // keeps its own copy to hold read data until the next read.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_valid_q <= 1'b0;
        row_q      <= '0;
      end else begin
        rd_valid_q <= req_i && !we_i;
        if (req_i && !we_i) begin
          row_q <= row_sel;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_valid_q) begin
        hold_q <= macro_rdata;
      end
    end

    assign macro_rdata = tile_rdata[row_q][WIDTH-1:0];
    assign rdata_o     = rd_valid_q ? macro_rdata : hold_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_addr_range, req_i |-> (32'(addr_i) < DEPTH))
  `HN_ASSERT_KNOWN(a_req_known, req_i)
  `HN_ASSERT(a_ctrl_known, req_i |-> !$isunknown({we_i, addr_i}))
  /* verilator lint_on SYNCASYNCNET */

endmodule
