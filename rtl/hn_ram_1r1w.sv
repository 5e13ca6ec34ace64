// ============================================================================
// hn_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

`include "hn_assert.svh"

module hn_ram_1r1w #(
  parameter  int unsigned DEPTH  = 64,
  parameter  int unsigned WIDTH  = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [ WIDTH-1:0] rdata_o,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [ WIDTH-1:0] wdata_i
);

  // ==========================================================================
  // Macro choice
  // ==========================================================================
  // Areas are the macro outlines in units of 0.01 um^2. The wrapper takes the
  // kind whose tiling of DEPTH x WIDTH covers the least area.
  //
  // fakeregfile_128x64 is left out because its M4 power stripes end too close
  // to its edge pins for the router to reach them without spacing faults.

  localparam int unsigned MACRO_MIN_BITS = 4097;
  localparam int unsigned NUM_KINDS = 2;
  localparam int unsigned KIND_32X46 = 0;
  localparam int unsigned KIND_64X64 = 1;

  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      KIND_32X46: return 32;
      default:    return 64;
    endcase
  endfunction

  function automatic int unsigned kind_width(int unsigned kind);
    case (kind)
      KIND_32X46: return 46;
      default:    return 64;
    endcase
  endfunction

  function automatic int unsigned kind_area(int unsigned kind);
    case (kind)
      KIND_32X46: return 10214;
      default:    return 23408;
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

    // A read of the address written in the same cycle returns the old data
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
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
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0]           macro_raddr;
    logic [MACRO_ADDR_W-1:0]           macro_waddr;
    logic [        ROWS-1:0]           tile_ren;
    logic [        ROWS-1:0]           tile_wen;
    logic [       PAD_W-1:0]           wdata_pad;
    logic [        ROWS-1:0][PAD_W-1:0] tile_rdata;

    hn_ram_tiles #(
        .DEPTH      (DEPTH),
        .WIDTH      (WIDTH),
        .MACRO_DEPTH(MACRO_DEPTH),
        .MACRO_WIDTH(MACRO_WIDTH)
    ) u_tiles (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .re_i         (re_i),
        .raddr_i      (raddr_i),
        .we_i         (we_i),
        .waddr_i      (waddr_i),
        .wdata_i      (wdata_i),
        .rdata_o      (rdata_o),
        .tile_ren_o   (tile_ren),
        .tile_wen_o   (tile_wen),
        .macro_raddr_o(macro_raddr),
        .macro_waddr_o(macro_waddr),
        .wdata_pad_o  (wdata_pad),
        .tile_rdata_i (tile_rdata)
    );

    // Tiles
    // Every write is a whole word, so the bit mask is tied high.
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == KIND_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (tile_ren[r]),
            .raddr_in (macro_raddr),
            .rdata_out(tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (tile_wen[r]),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else if (KIND == KIND_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (tile_ren[r]),
            .raddr_in (macro_raddr),
            .rdata_out(tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (tile_wen[r]),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_raddr_range, re_i |-> (32'(raddr_i) < DEPTH))
  `HN_ASSERT(a_waddr_range, we_i |-> (32'(waddr_i) < DEPTH))
  `HN_ASSERT_KNOWN(a_en_known, {re_i, we_i})
  `HN_ASSERT(a_raddr_known, re_i |-> !$isunknown(raddr_i))
  `HN_ASSERT(a_waddr_known, we_i |-> !$isunknown(waddr_i))
  /* verilator lint_on SYNCASYNCNET */

endmodule
