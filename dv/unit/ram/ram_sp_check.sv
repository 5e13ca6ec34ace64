// ============================================================================
// ram_sp_check.sv : one-port wrapper against a reference array
// ============================================================================

`include "hn_assert.svh"

module ram_sp_check #(
  parameter int unsigned DEPTH  = 64,
  parameter int unsigned WIDTH  = 32,
  parameter int unsigned CYCLES = 4000
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic done_o,
  output int   errors_o,
  output int   checks_o
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              req;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  hn_ram_sp #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_dut (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (req),
    .we_i   (we),
    .addr_i (addr),
    .wdata_i(wdata),
    .rdata_o(rdata)
  );

  // Reference
  logic [WIDTH-1:0] ref_mem        [DEPTH];
  bit               ref_known      [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_known;
  int               cycle;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Addresses favour a few rows so that reads often find written data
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
    expected_known = 1'b0;
    cycle          = 0;
    errors_o       = 0;
    checks_o       = 0;
    done_o         = 1'b0;
    req            = 1'b0;
    we             = 1'b0;
    addr           = '0;
    wdata          = '0;
  end

  // Check, update the reference, then drive the next request
  always @(posedge clk_i) begin
    if (rst_ni && !done_o) begin
      if (expected_known) begin
        checks_o++;
        if (rdata !== expected) begin
          errors_o++;
          $error("%m: cycle %0d read data %h, expected %h", cycle, rdata, expected);
        end
      end

      if (req && !we) begin
        expected       = ref_mem[addr];
        expected_known = ref_known[addr];
      end else if (req && we) begin
        ref_mem[addr]   = wdata;
        ref_known[addr] = 1'b1;
      end

      cycle++;
      if (cycle >= CYCLES) begin
        done_o <= 1'b1;
        req    <= 1'b0;
      end else begin
        req   <= $urandom_range(3) != 0;
        we    <= $urandom_range(1) == 0;
        addr  <= random_addr();
        wdata <= random_word();
      end
    end
  end

endmodule
