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
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0]            macro_addr;
    /* verilator lint_off UNUSEDSIGNAL */
    // The one port reads and writes at the same address
    logic [MACRO_ADDR_W-1:0]            macro_waddr;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [        ROWS-1:0]            tile_ren;
    logic [        ROWS-1:0]            tile_wen;
    logic [        ROWS-1:0]            tile_ce;
    logic [       PAD_W-1:0]            wdata_pad;
    logic [        ROWS-1:0][PAD_W-1:0] tile_rdata;

    hn_ram_tiles #(
        .DEPTH      (DEPTH),
        .WIDTH      (WIDTH),
        .MACRO_DEPTH(MACRO_DEPTH),
        .MACRO_WIDTH(MACRO_WIDTH)
    ) u_tiles (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .re_i         (req_i && !we_i),
        .raddr_i      (addr_i),
        .we_i         (req_i && we_i),
        .waddr_i      (addr_i),
        .wdata_i      (wdata_i),
        .rdata_o      (rdata_o),
        .tile_ren_o   (tile_ren),
        .tile_wen_o   (tile_wen),
        .macro_raddr_o(macro_addr),
        .macro_waddr_o(macro_waddr),
        .wdata_pad_o  (wdata_pad),
        .tile_rdata_i (tile_rdata)
    );

    assign tile_ce = tile_ren | tile_wen;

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

    // Every tile takes the read address and the wrapper's write enable, so a
    // read and a write in one cycle would put the write at the read address
    /* verilator lint_off SYNCASYNCNET */
    `HN_ASSERT(a_one_port, !((|tile_ren) && (|tile_wen)))
    /* verilator lint_on SYNCASYNCNET */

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
