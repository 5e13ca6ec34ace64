// ============================================================================
// hn_reg_decode.sv : host BAR slave and register decode
// ============================================================================

`include "hn_assert.svh"

module hn_reg_decode
  import hn_pkg::*;
  import hn_regs_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64,
    parameter int unsigned DSTRD    = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Host slave
    input  logic [  S_ID_W-1:0] s_awid_i,
    input  logic [S_ADDR_W-1:0] s_awaddr_i,
    input  logic [         7:0] s_awlen_i,
    input  logic [         2:0] s_awsize_i,
    input  logic [         1:0] s_awburst_i,
    input  logic [S_USER_W-1:0] s_awuser_i,
    input  logic                s_awvalid_i,
    output logic                s_awready_o,
    input  logic [  DATA_W-1:0] s_wdata_i,
    input  logic [  STRB_W-1:0] s_wstrb_i,
    input  logic                s_wlast_i,
    input  logic                s_wvalid_i,
    output logic                s_wready_o,
    output logic [  S_ID_W-1:0] s_bid_o,
    output logic [         1:0] s_bresp_o,
    output logic                s_bvalid_o,
    input  logic                s_bready_i,
    input  logic [  S_ID_W-1:0] s_arid_i,
    input  logic [S_ADDR_W-1:0] s_araddr_i,
    input  logic [         7:0] s_arlen_i,
    input  logic [         2:0] s_arsize_i,
    input  logic [         1:0] s_arburst_i,
    input  logic [S_USER_W-1:0] s_aruser_i,
    input  logic                s_arvalid_i,
    output logic                s_arready_o,
    output logic [  S_ID_W-1:0] s_rid_o,
    output logic [  DATA_W-1:0] s_rdata_o,
    output logic [         1:0] s_rresp_o,
    output logic                s_rlast_o,
    output logic                s_rvalid_o,
    input  logic                s_rready_i,

    // Doorbells
    output db_req_t db_o,
    output logic    db_valid_o,
    input  logic    db_ready_i,
    output logic    db_wake_o,

    // Controller configuration
    output cc_evt_t                     cc_evt_o,
    output logic                        cc_evt_valid_o,
    input  logic                        cc_evt_ready_i,
    input  logic    [NUM_FUNC-1:0]      csts_rdy_i,
    input  logic    [NUM_FUNC-1:0]      csts_cfs_i,
    input  logic    [NUM_FUNC-1:0][1:0] csts_shst_i,
    input  func_t                       regs_reset_func_i,
    input  logic                        regs_reset_valid_i,
    output logic                        regs_reset_ready_o,

    // MSI-X BAR
    output msix_bar_req_t msix_req_o,
    output logic          msix_req_valid_o,
    input  logic          msix_req_ready_i,
    input  msix_bar_rsp_t msix_rsp_i,
    input  logic          msix_rsp_valid_i
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned QADDR_W = S_ADDR_W - 3;
  localparam int unsigned FUNC_AW = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned DB_SHIFT = 2 + DSTRD;
  localparam int unsigned DB_SPAN = (1 << (QID_W + 1)) << DB_SHIFT;
  localparam int unsigned DB_END   = (32'(REG_DB_BASE) + DB_SPAN > (1 << S_ADDR_W))
                                   ? (1 << S_ADDR_W) : 32'(REG_DB_BASE) + DB_SPAN;
  localparam int unsigned AW_DEPTH = 2;
  localparam int unsigned BT_DEPTH = 2;
  localparam int unsigned B_DEPTH = 4;

  // Vectors swept at an FLR, the most any function can hold
  localparam int unsigned FLR_VECTORS = 1 << QID_W;

  localparam logic [63:0] CAP_BUILD = cap_value(DSTRD);

  typedef logic [QADDR_W-1:0] qaddr_t;

  // Strides above 32 bytes would push the doorbells of the largest queue
  // counts past the end of the BAR
  if (DSTRD > 3) begin : g_dstrd_range
    $error("hn_reg_decode: DSTRD must be 0 to 3");
  end

  // One function register row, writable bits only
  typedef struct packed {
    logic [23:0] cc;
    logic [11:0] acqs;
    logic [11:0] asqs;
    hpage_t      asq;
    hpage_t      acq;
  } regs_row_t;

  localparam int unsigned ROW_W = $bits(regs_row_t);

  typedef enum logic [1:0] {
    BK_NONE = 2'd0,
    BK_DB   = 2'd1,
    BK_REG  = 2'd2,
    BK_MSIX = 2'd3
  } beat_kind_e;

  typedef struct packed {
    logic [S_ID_W-1:0]   id;
    logic [S_ADDR_W-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [S_USER_W-1:0] user;
  } aw_entry_t;

  // One write beat reduced to the qword it addresses
  typedef struct packed {
    logic [S_ID_W-1:0] id;
    func_t             func;
    beat_kind_e        kind;
    qaddr_t            qaddr;
    logic [63:0]       data;
    logic [7:0]        strb;
    logic [1:0]        db_mask;
    logic [1:0]        db_partial;
    logic              last;
  } beat_t;

  typedef enum logic [2:0] {
    WR_IDLE     = 3'd0,
    WR_RAM_RD   = 3'd1,
    WR_MERGE    = 3'd2,
    WR_RAM_WR   = 3'd3,
    WR_CC_EVT   = 3'd4,
    WR_MSIX     = 3'd5,
    WR_MSIX_RSP = 3'd6
  } wr_state_e;

  typedef enum logic [1:0] {
    MX_IDLE = 2'd0,
    MX_REQ  = 2'd1,
    MX_WAIT = 2'd2
  } mx_state_e;

  typedef enum logic [1:0] {
    FR_IDLE  = 2'd0,
    FR_SWEEP = 2'd1,
    FR_WAIT  = 2'd2,
    FR_ROW   = 2'd3
  } flr_state_e;

  // ==========================================================================
  // Address classification
  // ==========================================================================

  function automatic beat_kind_e qword_kind(input logic bar_sel, input func_t func,
                                            input qaddr_t qaddr);
    logic [S_ADDR_W-1:0] base;
    base = {qaddr, 3'b0};
    if (32'(func) >= NUM_FUNC) begin
      return BK_NONE;
    end
    if (bar_sel) begin
      return (base <= MSIX_LIMIT) ? BK_MSIX : BK_NONE;
    end
    if (32'(base) >= 32'(REG_DB_BASE) && 32'(base) < DB_END) begin
      return BK_DB;
    end
    if (base < 16'h0040) begin
      return BK_REG;
    end
    return BK_NONE;
  endfunction

  // Dwords of a qword that sit on a doorbell
  function automatic logic [1:0] db_dwords(input qaddr_t qaddr);
    logic [         1:0] mask;
    logic [S_ADDR_W-1:0] offset;
    for (int j = 0; j < 2; j++) begin
      offset  = {qaddr, 1'(j), 2'b00} - REG_DB_BASE;
      mask[j] = (offset & S_ADDR_W'((1 << DB_SHIFT) - 1)) == '0;
    end
    return mask;
  endfunction

  function automatic db_req_t db_decode(input func_t func, input qaddr_t qaddr, input logic dword,
                                        input logic [15:0] value, input logic partial);
    logic    [S_ADDR_W-1:0] offset;
    logic    [S_ADDR_W-1:0] index;
    db_req_t                req;
    offset    = {qaddr, dword, 2'b00} - REG_DB_BASE;
    index     = offset >> DB_SHIFT;
    req.func  = func;
    req.qid   = qid_t'(index >> 1);
    req.is_cq = index[0];
    req.partial = partial;
    req.value = value;
    return req;
  endfunction

  // ==========================================================================
  // Initialization sweep
  // ==========================================================================

  logic                init_done_q;
  logic  [FUNC_AW-1:0] init_row_q;
  func_t               rd_func;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (!init_done_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (32'(init_row_q) == NUM_FUNC - 1) begin
        init_done_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Write address FIFO
  // ==========================================================================

  logic                           aw_push;
  logic                           aw_pop;
  logic                           aw_empty;
  logic                           aw_full;
  logic      [$clog2(AW_DEPTH):0] aw_count;
  logic                           aw_head_valid;
  aw_entry_t                      aw_in;
  aw_entry_t                      aw_head;
  logic      [               7:0] aw_beat_q;
  logic      [      S_ADDR_W-1:0] aw_next_q;

  logic                             wr_path_empty;
  logic                             rd_idle;

  // A waiting read stops new writes so that it can pass the write path
  assign s_awready_o = init_done_q && !aw_full && !(s_arvalid_i && rd_idle);
  assign aw_push = s_awvalid_i && s_awready_o;
  assign aw_in = '{
          id: s_awid_i,
          addr: s_awaddr_i,
          len: s_awlen_i,
          size: (s_awsize_i > 3'd5) ? 3'd5 : s_awsize_i,
          user: s_awuser_i
      };

  // An address arriving at an empty FIFO is used by its first beat in the same cycle
  hn_fifo #(
      .DEPTH (AW_DEPTH),
      .WIDTH ($bits(aw_entry_t)),
      .BYPASS(1'b1)
  ) u_aw_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (aw_push),
      .data_i (aw_in),
      .pop_i  (aw_pop),
      .data_o (aw_head),
      .empty_o(aw_empty),
      .full_o (aw_full),
      .count_o(aw_count)
  );

  assign aw_head_valid = !aw_empty;

  assign db_wake_o = aw_push && !s_awuser_i[FUNC_W] && qword_kind(
      1'b0, s_awuser_i[FUNC_W-1:0], s_awaddr_i[S_ADDR_W-1:3]
  ) == BK_DB;

  // ==========================================================================
  // Write beat capture
  // ==========================================================================

  logic                         bt_empty;
  logic                         bt_full;
  logic  [  $clog2(BT_DEPTH):0] bt_count;
  logic                         bt_push;
  logic                         bt_pop;
  beat_t                        bt_in;
  beat_t                        bt_head;
  logic                         bt_head_valid;
  logic  [        S_ADDR_W-1:0] w_addr;
  logic  [        S_ADDR_W-1:0] w_step;
  logic  [                 1:0] w_lane;
  logic  [                 1:0] w_full;
  logic  [                 1:0] w_any;

  assign s_wready_o = init_done_q && aw_head_valid && !bt_full;
  assign bt_push    = s_wvalid_i && s_wready_o;
  assign aw_pop     = bt_push && s_wlast_i;

  // Beat addresses advance as INCR whatever the burst type
  assign w_addr     = (aw_beat_q == '0) ? aw_head.addr : aw_next_q;
  assign w_step     = S_ADDR_W'(1) << aw_head.size;
  assign w_lane     = w_addr[4:3];

  // Partial doorbell strobes are passed on and reported as bad values
  always_comb begin
    bt_in.id      = aw_head.id;
    bt_in.func    = aw_head.user[FUNC_W-1:0];
    bt_in.qaddr   = w_addr[S_ADDR_W-1:3];
    bt_in.kind    = qword_kind(aw_head.user[FUNC_W], bt_in.func, bt_in.qaddr);
    bt_in.data    = s_wdata_i[64*w_lane+:64];
    bt_in.strb    = s_wstrb_i[8*w_lane+:8];
    bt_in.last    = s_wlast_i;
    w_full        = {&bt_in.strb[7:4], &bt_in.strb[3:0]};
    w_any         = {|bt_in.strb[7:4], |bt_in.strb[3:0]};
    bt_in.db_mask = (bt_in.kind == BK_DB) ? (w_any & db_dwords(bt_in.qaddr)) : '0;
    bt_in.db_partial = ~w_full;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_beat_q <= '0;
      aw_next_q <= '0;
    end else if (bt_push) begin
      aw_beat_q <= s_wlast_i ? 8'd0 : aw_beat_q + 8'd1;
      aw_next_q <= (w_addr & ~(w_step - 1'b1)) + w_step;
    end
  end

  hn_fifo #(
      .DEPTH(BT_DEPTH),
      .WIDTH($bits(beat_t))
  ) u_beat_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (bt_push),
      .data_i (bt_in),
      .pop_i  (bt_pop),
      .data_o (bt_head),
      .empty_o(bt_empty),
      .full_o (bt_full),
      .count_o(bt_count)
  );

  assign bt_head_valid = !bt_empty;

  // ==========================================================================
  // Write responses
  // ==========================================================================

  logic                      b_push;
  logic                      b_pop;
  logic                      b_room;
  logic                      b_empty;
  logic                      b_full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(B_DEPTH):0] b_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign b_room     = !b_full;
  assign b_push     = bt_pop && bt_head.last;
  assign b_pop      = s_bvalid_o && s_bready_i;
  assign s_bvalid_o = !b_empty;
  assign s_bresp_o  = AXI_RESP_OKAY;

  hn_fifo #(
      .DEPTH(B_DEPTH),
      .WIDTH(S_ID_W)
  ) u_b_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (b_push),
      .data_i (bt_head.id),
      .pop_i  (b_pop),
      .data_o (s_bid_o),
      .empty_o(b_empty),
      .full_o (b_full),
      .count_o(b_count)
  );

  // ==========================================================================
  // Function register RAM port
  // ==========================================================================

  logic                     ram_req;
  logic                     ram_we;
  logic       [FUNC_AW-1:0] ram_addr;
  regs_row_t                ram_wdata;
  regs_row_t                ram_rdata;

  logic                     wr_ram_want;
  logic                     wr_ram_we;
  regs_row_t                wr_row_q;
  logic                     rd_ram_want;
  logic                     wr_ram_gnt;
  logic                     rd_ram_gnt;
  logic                     fr_ram_want;
  logic                     fr_ram_gnt;
  flr_state_e               fr_state_q;
  wr_state_e                wr_state_q;

  // Sweep first, then the FLR row, then the write and read engines
  always_comb begin
    ram_req    = 1'b0;
    ram_we     = 1'b0;
    ram_addr   = '0;
    ram_wdata  = '0;
    wr_ram_gnt = 1'b0;
    rd_ram_gnt = 1'b0;
    fr_ram_gnt = 1'b0;
    if (!init_done_q) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = init_row_q;
    end else if (fr_ram_want) begin
      ram_req    = 1'b1;
      ram_we     = 1'b1;
      ram_addr   = FUNC_AW'(regs_reset_func_i);
      fr_ram_gnt = 1'b1;
    end else if (wr_ram_want) begin
      ram_req    = 1'b1;
      ram_we     = wr_ram_we;
      ram_addr   = FUNC_AW'(bt_head.func);
      ram_wdata  = wr_row_q;
      wr_ram_gnt = 1'b1;
    end else if (rd_ram_want) begin
      ram_req    = 1'b1;
      ram_addr   = FUNC_AW'(rd_func);
      rd_ram_gnt = 1'b1;
    end
  end

  hn_ram_sp #(
      .DEPTH(NUM_FUNC),
      .WIDTH(ROW_W)
  ) u_regs_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ==========================================================================
  // MSI-X BAR request port
  // ==========================================================================
  // The FLR sweep goes first, then reads and writes take turns.

  mx_state_e           mx_state_q;
  msix_bar_req_t       mx_req_q;
  logic          [1:0] mx_owner_q;
  logic                mx_wr_want;
  logic                mx_rd_want;
  logic                mx_fr_want;
  msix_bar_req_t       mx_wr_req;
  msix_bar_req_t       mx_rd_req;
  msix_bar_req_t       mx_fr_req;
  logic                mx_wr_gnt;
  logic                mx_rd_gnt;
  logic                mx_fr_gnt;
  logic                mx_prefer_rd_q;
  logic                mx_wr_done;
  logic                mx_rd_done;
  logic                mx_fr_done;

  localparam logic [1:0] MX_OWNER_WR = 2'd0;
  localparam logic [1:0] MX_OWNER_RD = 2'd1;
  localparam logic [1:0] MX_OWNER_FR = 2'd2;

  always_comb begin
    mx_wr_gnt = 1'b0;
    mx_rd_gnt = 1'b0;
    mx_fr_gnt = 1'b0;
    if (mx_state_q == MX_IDLE) begin
      if (mx_fr_want) begin
        mx_fr_gnt = 1'b1;
      end else if (mx_rd_want && (mx_prefer_rd_q || !mx_wr_want)) begin
        mx_rd_gnt = 1'b1;
      end else if (mx_wr_want) begin
        mx_wr_gnt = 1'b1;
      end
    end
  end

  assign msix_req_o = mx_req_q;
  assign msix_req_valid_o = mx_state_q == MX_REQ;
  assign mx_wr_done = (mx_state_q == MX_WAIT) && msix_rsp_valid_i && mx_owner_q == MX_OWNER_WR;
  assign mx_rd_done = (mx_state_q == MX_WAIT) && msix_rsp_valid_i && mx_owner_q == MX_OWNER_RD;
  assign mx_fr_done = (mx_state_q == MX_WAIT) && msix_rsp_valid_i && mx_owner_q == MX_OWNER_FR;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mx_state_q     <= MX_IDLE;
      mx_req_q       <= '0;
      mx_owner_q     <= MX_OWNER_WR;
      mx_prefer_rd_q <= 1'b0;
    end else begin
      unique case (mx_state_q)
        MX_IDLE: begin
          if (mx_fr_gnt) begin
            mx_state_q <= MX_REQ;
            mx_req_q   <= mx_fr_req;
            mx_owner_q <= MX_OWNER_FR;
          end else if (mx_rd_gnt || mx_wr_gnt) begin
            mx_state_q     <= MX_REQ;
            mx_req_q       <= mx_rd_gnt ? mx_rd_req : mx_wr_req;
            mx_owner_q     <= mx_rd_gnt ? MX_OWNER_RD : MX_OWNER_WR;
            mx_prefer_rd_q <= !mx_rd_gnt;
          end
        end
        MX_REQ: begin
          if (msix_req_ready_i) begin
            mx_state_q <= MX_WAIT;
          end
        end
        MX_WAIT: begin
          if (msix_rsp_valid_i) begin
            mx_state_q <= MX_IDLE;
          end
        end
        default: mx_state_q <= MX_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // FLR reset of a register row and MSI-X table
  // ==========================================================================
  // Every table entry the function could hold is written back to address 0,
  // data 0 and masked through the MSI-X BAR path, two qwords a vector.
  // Entries the function does not hold are dropped by the MSI-X unit.

  logic [QID_W:0] fr_vector_q;
  logic           fr_upper_q;
  logic [QID_W:0] fr_limit;

  assign fr_limit = (regs_reset_func_i == '0) ? (QID_W + 1)'(FLR_VECTORS) : (QID_W + 1)'(VF_MAX_VI);

  assign mx_fr_want = fr_state_q == FR_SWEEP;
  assign mx_fr_req.func = regs_reset_func_i;
  assign mx_fr_req.write = 1'b1;
  assign mx_fr_req.qaddr = {1'b0, fr_vector_q[QID_W-1:0], fr_upper_q};
  assign mx_fr_req.wdata = fr_upper_q ? 64'h0000_0001_0000_0000 : 64'h0;
  assign mx_fr_req.strb = 8'hFF;

  // A function reset must not land between the read and write back of a row
  assign fr_ram_want = (fr_state_q == FR_ROW) && (wr_state_q != WR_MERGE)
                       && (wr_state_q != WR_RAM_WR);
  assign regs_reset_ready_o = fr_ram_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fr_state_q  <= FR_IDLE;
      fr_vector_q <= '0;
      fr_upper_q  <= 1'b0;
    end else begin
      unique case (fr_state_q)
        FR_IDLE: begin
          if (regs_reset_valid_i && init_done_q) begin
            fr_vector_q <= '0;
            fr_upper_q  <= 1'b0;
            fr_state_q  <= FR_SWEEP;
          end
        end
        FR_SWEEP: begin
          if (mx_fr_gnt) begin
            fr_state_q <= FR_WAIT;
          end
        end
        FR_WAIT: begin
          if (mx_fr_done) begin
            fr_upper_q <= !fr_upper_q;
            if (fr_upper_q) begin
              fr_vector_q <= fr_vector_q + 1'b1;
            end
            fr_state_q <= (fr_upper_q && fr_vector_q + 1'b1 == fr_limit) ? FR_ROW : FR_SWEEP;
          end
        end
        FR_ROW: begin
          if (fr_ram_gnt) begin
            fr_state_q <= FR_IDLE;
          end
        end
        default: fr_state_q <= FR_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Write engine
  // ==========================================================================

  logic      [ 1:0] db_done_q;
  logic      [ 1:0] db_rest;
  logic             db_index;
  logic             db_load;
  db_req_t          db_q;
  logic             db_valid_q;
  regs_row_t        merge_row;
  logic             merge_cc_change;
  cc_evt_t          cc_evt_q;
  logic             cc_evt_valid_q;
  logic             cc_pend_q;
  logic             wr_beat_done;
  logic      [63:0] qword_old;
  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved low bits of ASQ and ACQ are dropped on the way back
  logic      [63:0] qword_new;
  /* verilator lint_on UNUSEDSIGNAL */

  assign db_rest         = bt_head.db_mask & ~db_done_q;
  assign db_index        = !db_rest[0];

  assign mx_wr_want      = wr_state_q == WR_MSIX;
  assign mx_wr_req.func  = bt_head.func;
  assign mx_wr_req.write = 1'b1;
  assign mx_wr_req.qaddr = bt_head.qaddr[11:0];
  assign mx_wr_req.wdata = bt_head.data;
  assign mx_wr_req.strb  = bt_head.strb;

  // Byte merge of the addressed qword into the row
  always_comb begin
    qword_old = '0;
    unique case (bt_head.qaddr[2:0])
      3'd2:    qword_old = {8'b0, ram_rdata.cc, 32'b0};
      3'd4:    qword_old = {4'b0, ram_rdata.acqs, 4'b0, ram_rdata.asqs, 32'b0};
      3'd5:    qword_old = {ram_rdata.asq, 12'b0};
      3'd6:    qword_old = {ram_rdata.acq, 12'b0};
      default: qword_old = '0;
    endcase
    for (int b = 0; b < 8; b++) begin
      qword_new[8*b+:8] = bt_head.strb[b] ? bt_head.data[8*b+:8] : qword_old[8*b+:8];
    end
    merge_row = ram_rdata;
    unique case (bt_head.qaddr[2:0])
      3'd2: merge_row.cc = qword_new[32+:24] & CC_WMASK[23:0];
      3'd4: begin
        merge_row.asqs = qword_new[32+AQA_ASQS_LSB+:AQA_QS_W];
        merge_row.acqs = qword_new[32+AQA_ACQS_LSB+:AQA_QS_W];
      end
      3'd5:    merge_row.asq = qword_new[63:12];
      3'd6:    merge_row.acq = qword_new[63:12];
      default: merge_row = ram_rdata;
    endcase
    merge_cc_change = (merge_row.cc[CC_EN_BIT] != ram_rdata.cc[CC_EN_BIT])
                   || (merge_row.cc[CC_SHN_LSB+:CC_SHN_W] != ram_rdata.cc[CC_SHN_LSB+:CC_SHN_W]);
  end

  assign wr_ram_want = (wr_state_q == WR_RAM_RD) || (wr_state_q == WR_RAM_WR);
  assign wr_ram_we = wr_state_q == WR_RAM_WR;
  assign db_load     = (wr_state_q == WR_IDLE) && bt_head_valid && (bt_head.kind == BK_DB)
                       && b_room && (db_rest != '0) && (!db_valid_q || db_ready_i);

  always_comb begin
    wr_beat_done = 1'b0;
    unique case (wr_state_q)
      WR_IDLE: begin
        if (bt_head_valid && b_room) begin
          if (bt_head.kind == BK_NONE) begin
            wr_beat_done = 1'b1;
          end else if (bt_head.kind == BK_DB) begin
            wr_beat_done = (db_rest == '0) || (db_load && db_rest != 2'b11);
          end else if (bt_head.kind == BK_MSIX) begin
            wr_beat_done = bt_head.strb == '0;
          end
        end
      end
      WR_RAM_WR:   wr_beat_done = wr_ram_gnt && !cc_pend_q;
      WR_CC_EVT:   wr_beat_done = cc_evt_ready_i;
      WR_MSIX_RSP: wr_beat_done = mx_wr_done;
      default:     wr_beat_done = 1'b0;
    endcase
  end

  assign bt_pop = wr_beat_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q     <= WR_IDLE;
      db_done_q      <= '0;
      db_q           <= '0;
      db_valid_q     <= 1'b0;
      wr_row_q       <= '0;
      cc_pend_q      <= 1'b0;
      cc_evt_q       <= '0;
      cc_evt_valid_q <= 1'b0;
    end else begin
      if (db_valid_q && db_ready_i) begin
        db_valid_q <= 1'b0;
      end
      if (db_load) begin
        db_q <= db_decode(
            bt_head.func,
            bt_head.qaddr,
            db_index,
            db_index ? bt_head.data[47:32] : bt_head.data[15:0],
            bt_head.db_partial[db_index]
        );
        db_valid_q <= 1'b1;
        db_done_q[db_index] <= 1'b1;
      end
      if (wr_beat_done) begin
        db_done_q <= '0;
      end
      if (cc_evt_valid_q && cc_evt_ready_i) begin
        cc_evt_valid_q <= 1'b0;
      end

      unique case (wr_state_q)
        WR_IDLE: begin
          if (bt_head_valid && b_room) begin
            if (bt_head.kind == BK_REG) begin
              wr_state_q <= WR_RAM_RD;
            end else if (bt_head.kind == BK_MSIX && bt_head.strb != '0) begin
              wr_state_q <= WR_MSIX;
            end
          end
        end
        WR_RAM_RD: begin
          if (wr_ram_gnt) begin
            wr_state_q <= WR_MERGE;
          end
        end
        WR_MERGE: begin
          wr_row_q   <= merge_row;
          cc_pend_q  <= merge_cc_change;
          wr_state_q <= WR_RAM_WR;
        end
        WR_RAM_WR: begin
          if (wr_ram_gnt) begin
            if (cc_pend_q) begin
              cc_evt_q.func  <= bt_head.func;
              cc_evt_q.cc    <= {8'b0, wr_row_q.cc};
              cc_evt_q.aqa   <= {4'b0, wr_row_q.acqs, 4'b0, wr_row_q.asqs};
              cc_evt_q.asq   <= {wr_row_q.asq, 12'b0};
              cc_evt_q.acq   <= {wr_row_q.acq, 12'b0};
              cc_evt_valid_q <= 1'b1;
              wr_state_q     <= WR_CC_EVT;
            end else begin
              wr_state_q <= WR_IDLE;
            end
          end
        end
        WR_CC_EVT: begin
          if (cc_evt_ready_i) begin
            cc_pend_q  <= 1'b0;
            wr_state_q <= WR_IDLE;
          end
        end
        WR_MSIX: begin
          if (mx_wr_gnt) begin
            wr_state_q <= WR_MSIX_RSP;
          end
        end
        WR_MSIX_RSP: begin
          if (mx_wr_done) begin
            wr_state_q <= WR_IDLE;
          end
        end
        default: wr_state_q <= WR_IDLE;
      endcase
    end
  end

  assign db_o           = db_q;
  assign db_valid_o     = db_valid_q;
  assign cc_evt_o       = cc_evt_q;
  assign cc_evt_valid_o = cc_evt_valid_q;

  assign wr_path_empty  = (aw_count == '0) && bt_empty && (wr_state_q == WR_IDLE);

  // ==========================================================================
  // Read engine
  // ==========================================================================

  logic [ 2:0] rd_qword;
  logic [63:0] rd_reg_data;
  logic [ 3:0] rd_csts;

  assign rd_csts = {
    csts_shst_i[FUNC_AW'(rd_func)], csts_cfs_i[FUNC_AW'(rd_func)], csts_rdy_i[FUNC_AW'(rd_func)]
  };

  // Register qwords, read data the cycle after the RAM grant
  always_comb begin
    unique case (rd_qword)
      3'd0:    rd_reg_data = CAP_BUILD;
      3'd1:    rd_reg_data = {32'b0, VS_VALUE};
      3'd2:    rd_reg_data = {8'b0, ram_rdata.cc, 32'b0};
      3'd3:    rd_reg_data = {28'b0, rd_csts, 32'b0};
      3'd4:    rd_reg_data = {4'b0, ram_rdata.acqs, 4'b0, ram_rdata.asqs, 32'b0};
      3'd5:    rd_reg_data = {ram_rdata.asq, 12'b0};
      3'd6:    rd_reg_data = {ram_rdata.acq, 12'b0};
      default: rd_reg_data = '0;
    endcase
  end

  hn_reg_decode_read #(
      .NUM_FUNC(NUM_FUNC)
  ) u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done_q),
      .wr_path_empty_i(wr_path_empty),
      .idle_o         (rd_idle),
      .s_arid_i       (s_arid_i),
      .s_araddr_i     (s_araddr_i),
      .s_arlen_i      (s_arlen_i),
      .s_arsize_i     (s_arsize_i),
      .s_aruser_i     (s_aruser_i),
      .s_arvalid_i    (s_arvalid_i),
      .s_arready_o    (s_arready_o),
      .s_rid_o        (s_rid_o),
      .s_rdata_o      (s_rdata_o),
      .s_rresp_o      (s_rresp_o),
      .s_rlast_o      (s_rlast_o),
      .s_rvalid_o     (s_rvalid_o),
      .s_rready_i     (s_rready_i),
      .ram_want_o     (rd_ram_want),
      .ram_gnt_i      (rd_ram_gnt),
      .func_o         (rd_func),
      .reg_qword_o    (rd_qword),
      .reg_data_i     (rd_reg_data),
      .mx_want_o      (mx_rd_want),
      .mx_req_o       (mx_rd_req),
      .mx_gnt_i       (mx_rd_gnt),
      .mx_done_i      (mx_rd_done),
      .mx_rsp_i       (msix_rsp_i)
  );

  // ==========================================================================
  // Unused inputs
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  // Bursts of every type advance as INCR, so the burst types go unread
  logic unused_inputs;
  assign unused_inputs = ^{s_awburst_i, s_arburst_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_db_hs, db_valid_o, db_ready_i, db_o)
  `HN_ASSERT_HANDSHAKE(a_cc_evt_hs, cc_evt_valid_o, cc_evt_ready_i, cc_evt_o)
  `HN_ASSERT_HANDSHAKE(a_msix_req_hs, msix_req_valid_o, msix_req_ready_i, msix_req_o)
  `HN_ASSERT_HANDSHAKE(a_b_hs, s_bvalid_o, s_bready_i, s_bid_o)
  `HN_ASSERT(a_aw_overflow, aw_push |-> !aw_full || aw_pop)
  `HN_ASSERT(a_bt_overflow, bt_push |-> (32'(bt_count) < BT_DEPTH || bt_pop))
  `HN_ASSERT(a_bt_underflow, bt_pop |-> bt_head_valid)
  `HN_ASSERT(a_b_overflow, b_push |-> b_room)
  `HN_ASSERT(a_w_has_aw, bt_push |-> aw_head_valid)
  `HN_ASSERT(a_wlast_len, bt_push |-> (s_wlast_i == (aw_beat_q == aw_head.len)))
  `HN_ASSERT(a_msix_rsp_expected, msix_rsp_valid_i |-> (mx_state_q == MX_WAIT))
  `HN_ASSERT(a_ram_one_user, $onehot0({fr_ram_gnt, wr_ram_gnt, rd_ram_gnt}))
  `HN_ASSERT(a_no_access_in_init,
             !init_done_q |-> !(s_awready_o || s_wready_o || s_arready_o || regs_reset_ready_o))
  `HN_ASSERT(a_regs_reset_func, regs_reset_valid_i |-> (32'(regs_reset_func_i) < NUM_FUNC))
  `HN_ASSERT(a_regs_reset_stable, (fr_state_q != FR_IDLE) |-> regs_reset_valid_i)
  `HN_ASSERT(a_rd_func_range, rd_ram_want |-> (32'(rd_func) < NUM_FUNC))
  `HN_ASSERT(a_db_in_range, db_valid_o |-> (32'(db_o.func) < NUM_FUNC))
  `HN_ASSERT_KNOWN(a_db_valid_known, db_valid_o)
  `HN_ASSERT_KNOWN(a_cc_evt_valid_known, cc_evt_valid_o)
  `HN_COVER(c_db_back_to_back, db_valid_o && db_ready_i && $past(db_valid_o && db_ready_i))
  `HN_COVER(c_db_pair, db_load && db_rest == 2'b11)
  `HN_COVER(c_cc_evt, cc_evt_valid_o && cc_evt_ready_i)
  `HN_COVER(c_flr_sweep, fr_state_q == FR_ROW)
  /* verilator lint_on SYNCASYNCNET */

endmodule
