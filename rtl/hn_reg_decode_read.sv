// ============================================================================
// hn_reg_decode_read.sv : host BAR read engine
// ============================================================================

`include "hn_assert.svh"

module hn_reg_decode_read
  import hn_pkg::*;
  import hn_regs_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic init_done_i,
    input  logic wr_path_empty_i,
    output logic idle_o,

    // Host slave read channels
    input  logic [  S_ID_W-1:0] s_arid_i,
    input  logic [S_ADDR_W-1:0] s_araddr_i,
    input  logic [         7:0] s_arlen_i,
    input  logic [         2:0] s_arsize_i,
    input  logic [S_USER_W-1:0] s_aruser_i,
    input  logic                s_arvalid_i,
    output logic                s_arready_o,
    output logic [  S_ID_W-1:0] s_rid_o,
    output logic [  DATA_W-1:0] s_rdata_o,
    output logic [         1:0] s_rresp_o,
    output logic                s_rlast_o,
    output logic                s_rvalid_o,
    input  logic                s_rready_i,

    // Function register qword, data the cycle after the grant
    output logic         ram_want_o,
    input  logic         ram_gnt_i,
    output func_t        func_o,
    output logic  [ 2:0] reg_qword_o,
    input  logic  [63:0] reg_data_i,

    // MSI-X BAR reads
    output logic          mx_want_o,
    output msix_bar_req_t mx_req_o,
    input  logic          mx_gnt_i,
    input  logic          mx_done_i,
    input  msix_bar_rsp_t mx_rsp_i
);

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef enum logic [2:0] {
    RD_IDLE     = 3'd0,
    RD_BEAT     = 3'd1,
    RD_RAM      = 3'd2,
    RD_RAM_DATA = 3'd3,
    RD_MSIX     = 3'd4,
    RD_MSIX_RSP = 3'd5,
    RD_OUT      = 3'd6
  } rd_state_e;

  typedef enum logic [1:0] {
    RK_NONE = 2'd0,
    RK_REG  = 2'd1,
    RK_MSIX = 2'd2
  } read_kind_e;

  function automatic read_kind_e read_kind(input logic bar_sel, input func_t func,
                                           input logic [S_ADDR_W-1:0] addr);
    if (32'(func) >= NUM_FUNC) begin
      return RK_NONE;
    end
    if (bar_sel) begin
      return (addr <= MSIX_LIMIT) ? RK_MSIX : RK_NONE;
    end
    return (addr < 16'h0040) ? RK_REG : RK_NONE;
  endfunction

  // ==========================================================================
  // Read burst state
  // ==========================================================================

  rd_state_e                state_q;
  logic      [  S_ID_W-1:0] id_q;
  logic      [S_ADDR_W-1:0] addr_q;
  logic      [         7:0] len_q;
  logic      [         2:0] size_q;
  logic                     bar_q;
  func_t                    func_q;
  logic      [         7:0] beat_q;
  logic      [S_ADDR_W-1:0] step;
  logic      [        63:0] qword_q;
  logic                     r_valid_q;
  logic      [  S_ID_W-1:0] r_id_q;
  logic      [  DATA_W-1:0] r_data_q;
  logic                     r_last_q;
  logic                     r_load;

  assign idle_o         = state_q == RD_IDLE;
  assign s_arready_o    = init_done_i && idle_o && wr_path_empty_i;
  assign step           = S_ADDR_W'(1) << size_q;
  assign r_load         = (state_q == RD_OUT) && (!r_valid_q || s_rready_i);

  assign ram_want_o     = state_q == RD_RAM;
  assign func_o         = func_q;
  assign reg_qword_o    = addr_q[5:3];

  assign mx_want_o      = state_q == RD_MSIX;
  assign mx_req_o.func  = func_q;
  assign mx_req_o.write = 1'b0;
  assign mx_req_o.qaddr = addr_q[14:3];
  assign mx_req_o.wdata = '0;
  assign mx_req_o.strb  = '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= RD_IDLE;
      id_q      <= '0;
      addr_q    <= '0;
      len_q     <= '0;
      size_q    <= '0;
      bar_q     <= 1'b0;
      func_q    <= '0;
      beat_q    <= '0;
      qword_q   <= '0;
      r_valid_q <= 1'b0;
      r_id_q    <= '0;
      r_data_q  <= '0;
      r_last_q  <= 1'b0;
    end else begin
      if (r_valid_q && s_rready_i) begin
        r_valid_q <= 1'b0;
      end

      unique case (state_q)
        RD_IDLE: begin
          if (s_arvalid_i && s_arready_o) begin
            id_q    <= s_arid_i;
            addr_q  <= s_araddr_i;
            len_q   <= s_arlen_i;
            size_q  <= (s_arsize_i > 3'd5) ? 3'd5 : s_arsize_i;
            bar_q   <= s_aruser_i[FUNC_W];
            func_q  <= s_aruser_i[FUNC_W-1:0];
            beat_q  <= '0;
            state_q <= RD_BEAT;
          end
        end
        RD_BEAT: begin
          qword_q <= '0;
          unique case (read_kind(
              bar_q, func_q, addr_q
          ))
            RK_REG:  state_q <= RD_RAM;
            RK_MSIX: state_q <= RD_MSIX;
            default: state_q <= RD_OUT;
          endcase
        end
        RD_RAM: begin
          if (ram_gnt_i) begin
            state_q <= RD_RAM_DATA;
          end
        end
        RD_RAM_DATA: begin
          qword_q <= reg_data_i;
          state_q <= RD_OUT;
        end
        RD_MSIX: begin
          if (mx_gnt_i) begin
            state_q <= RD_MSIX_RSP;
          end
        end
        RD_MSIX_RSP: begin
          if (mx_done_i) begin
            qword_q <= mx_rsp_i;
            state_q <= RD_OUT;
          end
        end
        RD_OUT: begin
          if (r_load) begin
            r_valid_q                    <= 1'b1;
            r_id_q                       <= id_q;
            r_data_q                     <= '0;
            r_data_q[64*addr_q[4:3]+:64] <= qword_q;
            r_last_q                     <= beat_q == len_q;
            beat_q                       <= beat_q + 8'd1;
            // Beat addresses advance as INCR whatever the burst type
            addr_q                       <= (addr_q & ~(step - 1'b1)) + step;
            state_q                      <= (beat_q == len_q) ? RD_IDLE : RD_BEAT;
          end
        end
        default: state_q <= RD_IDLE;
      endcase
    end
  end

  assign s_rid_o    = r_id_q;
  assign s_rdata_o  = r_data_q;
  assign s_rresp_o  = AXI_RESP_OKAY;
  assign s_rlast_o  = r_last_q;
  assign s_rvalid_o = r_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_r_hs, s_rvalid_o, s_rready_i, {s_rid_o, s_rdata_o, s_rlast_o})
  `HN_ASSERT(a_ram_gnt_wanted, ram_gnt_i |-> ram_want_o)
  `HN_ASSERT(a_mx_gnt_wanted, mx_gnt_i |-> mx_want_o)
  `HN_ASSERT(a_mx_done_waited, mx_done_i |-> (state_q == RD_MSIX_RSP))
  `HN_ASSERT(a_ar_after_writes, (s_arvalid_i && s_arready_o) |-> wr_path_empty_i)
  `HN_ASSERT(a_msix_addr, mx_want_o |-> !addr_q[15])
  `HN_ASSERT_KNOWN(a_rvalid_known, s_rvalid_o)
  `HN_COVER(c_read_burst, s_rvalid_o && s_rready_i && !s_rlast_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
