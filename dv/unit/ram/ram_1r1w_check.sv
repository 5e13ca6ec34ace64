// ============================================================================
// ram_1r1w_check.sv : one-read one-write wrapper against a reference
// ============================================================================

`include "hn_assert.svh"

module ram_1r1w_check #(
  parameter int unsigned DEPTH  = 64,
  parameter int unsigned WIDTH  = 32,
  parameter int unsigned CYCLES = 4000
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic done_o,
  output int   errors_o,
  output int   checks_o,
  output int   collisions_o
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

  hn_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_dut (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (re),
    .raddr_i(raddr),
    .rdata_o(rdata),
    .we_i   (we),
    .waddr_i(waddr),
    .wdata_i(wdata)
  );

  // Reference
  logic [WIDTH-1:0] ref_mem        [DEPTH];
  bit               ref_known      [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_valid;
  int               cycle;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    if ($urandom_range(3) == 0) begin
      return ADDR_W'($urandom_range(DEPTH - 1));
    end
    return ADDR_W'($urandom_range(7) * (DEPTH / 8) + $urandom_range(1));
  endfunction

  initial begin
    for (int i = 0; i < DEPTH; i++) begin
      ref_known[i] = 1'b0;
    end
    expected_valid = 1'b0;
    cycle          = 0;
    errors_o       = 0;
    checks_o       = 0;
    collisions_o   = 0;
    done_o         = 1'b0;
    re             = 1'b0;
    we             = 1'b0;
    raddr          = '0;
    waddr          = '0;
    wdata          = '0;
  end

  // Read data holds until the next read, as in the one-port wrapper
  always @(posedge clk_i) begin
    if (rst_ni && !done_o) begin
      if (expected_valid) begin
        checks_o++;
        if (rdata !== expected) begin
          errors_o++;
          $error("%m: cycle %0d read data %h, expected %h", cycle, rdata, expected);
        end
      end

      if (re) begin
        expected       = ref_mem[raddr];
        expected_valid = ref_known[raddr];
        if (we && waddr == raddr && ref_known[raddr]) begin
          collisions_o++;
        end
      end
      if (we) begin
        ref_mem[waddr]   = wdata;
        ref_known[waddr] = 1'b1;
      end

      cycle++;
      if (cycle >= CYCLES) begin
        done_o <= 1'b1;
        re     <= 1'b0;
        we     <= 1'b0;
      end else begin
        re    <= $urandom_range(2) != 0;
        we    <= $urandom_range(1) == 0;
        raddr <= random_addr();
        waddr <= random_addr();
        wdata <= random_word();
      end
    end
  end

endmodule
