// ============================================================================
// hn_queue_ctx_bank.sv : gated context banks and their shared port
// ============================================================================

`include "hn_assert.svh"

module hn_queue_ctx_bank
  import hn_pkg::*;
  import hn_queue_ctx_pkg::*;
#(
    parameter  int unsigned NUM_VQ     = 514,
    localparam int unsigned BANK_W     = $clog2(NUM_CTX_BANKS),
    localparam int unsigned BANK_SLOTS = (NUM_VQ + NUM_CTX_BANKS - 1) / NUM_CTX_BANKS,
    localparam int unsigned BANK_DEPTH = 2 * BANK_SLOTS,
    localparam int unsigned BANK_AW    = $clog2(BANK_DEPTH)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     test_en_i,
    input  logic [NUM_CTX_BANKS-1:0] bank_en_i,
    output logic                     banks_on_o,

    // Doorbell pipeline read
    input  logic                      db_rd_i,
    input  slot_t                     db_slot_i,
    input  logic                      db_is_cq_i,
    output qptr_t [NUM_CTX_BANKS-1:0] db_qsize_o,

    // Command engine access, which takes the port while own_i
    input  logic  own_i,
    input  logic  eng_req_i,
    input  logic  eng_we_i,
    input  slot_t eng_slot_i,
    input  logic  eng_is_cq_i,
    input  ctx_t  eng_wdata_i,
    output ctx_t  eng_rdata_o
);

  typedef logic [BANK_AW-1:0] bank_addr_t;
  typedef logic [BANK_W-1:0] bank_t;

  function automatic bank_addr_t slot_row(input slot_t slot, input logic is_cq);
    return bank_addr_t'({slot >> BANK_W, is_cq});
  endfunction

  logic       [NUM_CTX_BANKS-1:0] bank_clk;
  logic       [NUM_CTX_BANKS-1:0] bank_req;
  logic       [NUM_CTX_BANKS-1:0] bank_we;
  bank_addr_t [NUM_CTX_BANKS-1:0] bank_addr;
  ctx_t       [NUM_CTX_BANKS-1:0] bank_rdata;
  logic                           rd_req;
  logic                           rd_we;
  slot_t                          rd_slot;
  logic                           rd_is_cq;
  bank_t                          eng_bank_q;

  // ==========================================================================
  // Banks
  // ==========================================================================
  // Banks are picked by the slot's low bits. Each bank holds the SQ row and
  // the CQ row of its slots and runs on its own gated clock.

  assign banks_on_o = &(bank_en_i |{NUM_CTX_BANKS{test_en_i}});

  for (genvar b = 0; b < NUM_CTX_BANKS; b++) begin : g_bank
    hn_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (bank_en_i[b]),
        .test_en_i(test_en_i),
        .clk_o    (bank_clk[b])
    );

    hn_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(CTX_W)
    ) u_ram (
        .clk_i  (bank_clk[b]),
        .rst_ni (rst_ni),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(eng_wdata_i),
        .rdata_o(bank_rdata[b])
    );
  end

  // ==========================================================================
  // Port
  // ==========================================================================

  // The engine takes the banks only while the doorbell pipeline is empty
  always_comb begin
    rd_req   = 1'b0;
    rd_we    = 1'b0;
    rd_slot  = db_slot_i;
    rd_is_cq = db_is_cq_i;
    if (own_i) begin
      rd_req   = eng_req_i;
      rd_we    = eng_we_i;
      rd_slot  = eng_slot_i;
      rd_is_cq = eng_is_cq_i;
    end else begin
      rd_req = db_rd_i;
    end
  end

  for (genvar b = 0; b < NUM_CTX_BANKS; b++) begin : g_bank_port
    assign bank_req[b]  = rd_req && (rd_slot[BANK_W-1:0] == bank_t'(b));
    assign bank_we[b]   = rd_we;
    assign bank_addr[b] = slot_row(rd_slot, rd_is_cq);
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  for (genvar b = 0; b < NUM_CTX_BANKS; b++) begin : g_qsize
    assign db_qsize_o[b] = bank_rdata[b].qsize;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_bank_q <= '0;
    end else if (own_i && rd_req && !rd_we) begin
      eng_bank_q <= rd_slot[BANK_W-1:0];
    end
  end

  assign eng_rdata_o = bank_rdata[eng_bank_q];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT(a_bank_on, |bank_req |-> banks_on_o)
  `HN_ASSERT(a_bank_one, $onehot0(bank_req))
  `HN_ASSERT(a_slot_range, own_i && rd_req |-> (32'(rd_slot) < NUM_VQ))
  /* verilator lint_on SYNCASYNCNET */

endmodule
