// ============================================================================
// hn_reg_decode_write.sv : host BAR write path and doorbells
// ============================================================================

`include "hn_assert.svh"

module hn_reg_decode_write
  import hn_pkg::*;
  import hn_regs_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64,
    parameter int unsigned DSTRD    = 0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic init_done_i,
    input  logic rd_wait_i,
    output logic empty_o,

    // Host slave write channels
    input  logic [  S_ID_W-1:0] s_awid_i,
    input  logic [S_ADDR_W-1:0] s_awaddr_i,
    input  logic [         7:0] s_awlen_i,
    input  logic [         2:0] s_awsize_i,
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

    // Doorbells
    output db_req_t db_o,
    output logic    db_valid_o,
    input  logic    db_ready_i,
    output logic    db_wake_o,

    // Controller configuration
    output cc_evt_t cc_evt_o,
    output logic    cc_evt_valid_o,
    input  logic    cc_evt_ready_i,
    input  func_t   cc_replay_func_i,
    input  logic    cc_replay_valid_i,
    output logic    cc_replay_ready_o,

    // Function register read-modify-write
    output logic      ram_want_o,
    output logic      ram_we_o,
    output func_t     ram_func_o,
    output regs_row_t ram_wdata_o,
    input  logic      ram_gnt_i,
    input  regs_row_t ram_rdata_i,
    output logic      rmw_busy_o,

    // MSI-X BAR writes
    output logic          mx_want_o,
    output msix_bar_req_t mx_req_o,
    input  logic          mx_gnt_i,
    input  logic          mx_done_i
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned QADDR_W = S_ADDR_W - 3;
  localparam int unsigned DB_SHIFT = 2 + DSTRD;
  localparam int unsigned DB_SPAN = (1 << (QID_W + 1)) << DB_SHIFT;
  localparam int unsigned DB_END   = (32'(REG_DB_BASE) + DB_SPAN > (1 << S_ADDR_W))
                                   ? (1 << S_ADDR_W) : 32'(REG_DB_BASE) + DB_SPAN;
  localparam int unsigned AW_DEPTH = 2;
  localparam int unsigned BT_DEPTH = 2;
  localparam int unsigned B_DEPTH = 4;

  typedef logic [QADDR_W-1:0] qaddr_t;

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

  typedef enum logic [3:0] {
    WR_IDLE     = 4'd0,
    WR_RAM_RD   = 4'd1,
    WR_MERGE    = 4'd2,
    WR_RAM_WR   = 4'd3,
    WR_CC_EVT   = 4'd4,
    WR_MSIX     = 4'd5,
    WR_MSIX_RSP = 4'd6,
    WR_RP_RD    = 4'd7,
    WR_RP_LOAD  = 4'd8
  } wr_state_e;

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
    offset      = {qaddr, dword, 2'b00} - REG_DB_BASE;
    index       = offset >> DB_SHIFT;
    req.func    = func;
    req.qid     = qid_t'(index >> 1);
    req.is_cq   = index[0];
    req.partial = partial;
    req.value   = value;
    return req;
  endfunction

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

  // A waiting read stops new writes so that it can pass the write path
  assign s_awready_o = init_done_i && !aw_full && !rd_wait_i;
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

  logic                       bt_empty;
  logic                       bt_full;
  logic  [$clog2(BT_DEPTH):0] bt_count;
  logic                       bt_push;
  logic                       bt_pop;
  beat_t                      bt_in;
  beat_t                      bt_head;
  logic                       bt_head_valid;
  logic  [      S_ADDR_W-1:0] w_addr;
  logic  [      S_ADDR_W-1:0] w_step;
  logic  [               1:0] w_lane;
  logic  [               1:0] w_full;
  logic  [               1:0] w_any;

  assign s_wready_o = init_done_i && aw_head_valid && !bt_full;
  assign bt_push    = s_wvalid_i && s_wready_o;
  assign aw_pop     = bt_push && s_wlast_i;

  // Beat addresses advance as INCR whatever the burst type
  assign w_addr     = (aw_beat_q == '0) ? aw_head.addr : aw_next_q;
  assign w_step     = S_ADDR_W'(1) << aw_head.size;
  assign w_lane     = w_addr[4:3];

  // Partial doorbell strobes are passed on and reported as bad values
  always_comb begin
    bt_in.id         = aw_head.id;
    bt_in.func       = aw_head.user[FUNC_W-1:0];
    bt_in.qaddr      = w_addr[S_ADDR_W-1:3];
    bt_in.kind       = qword_kind(aw_head.user[FUNC_W], bt_in.func, bt_in.qaddr);
    bt_in.data       = s_wdata_i[64*w_lane+:64];
    bt_in.strb       = s_wstrb_i[8*w_lane+:8];
    bt_in.last       = s_wlast_i;
    w_full           = {&bt_in.strb[7:4], &bt_in.strb[3:0]};
    w_any            = {|bt_in.strb[7:4], |bt_in.strb[3:0]};
    bt_in.db_mask    = (bt_in.kind == BK_DB) ? (w_any & db_dwords(bt_in.qaddr)) : '0;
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

  logic                     b_push;
  logic                     b_pop;
  logic                     b_room;
  logic                     b_empty;
  logic                     b_full;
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
  // Write engine
  // ==========================================================================

  wr_state_e        wr_state_q;
  regs_row_t        wr_row_q;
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
  logic             rp_take;
  logic             rp_q;
  func_t            rp_func_q;
  logic             wr_beat_done;
  logic      [63:0] qword_old;
  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved low bits of ASQ and ACQ are dropped on the way back
  logic      [63:0] qword_new;
  /* verilator lint_on UNUSEDSIGNAL */

  assign db_rest        = bt_head.db_mask & ~db_done_q;
  assign db_index       = !db_rest[0];

  assign mx_want_o      = wr_state_q == WR_MSIX;
  assign mx_req_o.func  = bt_head.func;
  assign mx_req_o.write = 1'b1;
  assign mx_req_o.qaddr = bt_head.qaddr[11:0];
  assign mx_req_o.wdata = bt_head.data;
  assign mx_req_o.strb  = bt_head.strb;

  // Byte merge of the addressed qword into the row
  always_comb begin
    qword_old = '0;
    unique case (bt_head.qaddr[2:0])
      3'd2:    qword_old = {8'b0, ram_rdata_i.cc, 32'b0};
      3'd4:    qword_old = {4'b0, ram_rdata_i.acqs, 4'b0, ram_rdata_i.asqs, 32'b0};
      3'd5:    qword_old = {ram_rdata_i.asq, 12'b0};
      3'd6:    qword_old = {ram_rdata_i.acq, 12'b0};
      default: qword_old = '0;
    endcase
    for (int b = 0; b < 8; b++) begin
      qword_new[8*b+:8] = bt_head.strb[b] ? bt_head.data[8*b+:8] : qword_old[8*b+:8];
    end
    merge_row = ram_rdata_i;
    unique case (bt_head.qaddr[2:0])
      3'd2: merge_row.cc = qword_new[32+:24] & CC_WMASK[23:0];
      3'd4: begin
        merge_row.asqs = qword_new[32+AQA_ASQS_LSB+:AQA_QS_W];
        merge_row.acqs = qword_new[32+AQA_ACQS_LSB+:AQA_QS_W];
      end
      3'd5:    merge_row.asq = qword_new[63:12];
      3'd6:    merge_row.acq = qword_new[63:12];
      default: merge_row = ram_rdata_i;
    endcase
    merge_cc_change = (merge_row.cc[CC_EN_BIT] != ram_rdata_i.cc[CC_EN_BIT])
                   || (merge_row.cc[CC_SHN_LSB+:CC_SHN_W] != ram_rdata_i.cc[CC_SHN_LSB+:CC_SHN_W]);
  end

  assign ram_want_o = (wr_state_q == WR_RAM_RD) || (wr_state_q == WR_RAM_WR)
                    || (wr_state_q == WR_RP_RD);
  assign ram_we_o = wr_state_q == WR_RAM_WR;
  assign ram_func_o = rp_q ? rp_func_q : bt_head.func;
  assign ram_wdata_o = wr_row_q;

  // A function reset must not land between the read and write back of a row
  assign rmw_busy_o = (wr_state_q == WR_MERGE) || (wr_state_q == WR_RAM_WR);

  // A CC replay goes ahead of the next beat
  assign cc_replay_ready_o = wr_state_q == WR_IDLE;
  assign rp_take = cc_replay_valid_i && cc_replay_ready_o;

  assign db_load     = (wr_state_q == WR_IDLE) && !cc_replay_valid_i && bt_head_valid
                       && (bt_head.kind == BK_DB)
                       && b_room && (db_rest != '0) && (!db_valid_q || db_ready_i);

  always_comb begin
    wr_beat_done = 1'b0;
    unique case (wr_state_q)
      WR_IDLE: begin
        if (bt_head_valid && b_room && !cc_replay_valid_i) begin
          if (bt_head.kind == BK_NONE) begin
            wr_beat_done = 1'b1;
          end else if (bt_head.kind == BK_DB) begin
            wr_beat_done = (db_rest == '0) || (db_load && db_rest != 2'b11);
          end else if (bt_head.kind == BK_MSIX) begin
            wr_beat_done = bt_head.strb == '0;
          end
        end
      end
      WR_RAM_WR:   wr_beat_done = ram_gnt_i && !cc_pend_q;
      WR_CC_EVT:   wr_beat_done = cc_evt_ready_i && !rp_q;
      WR_MSIX_RSP: wr_beat_done = mx_done_i;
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
      rp_q           <= 1'b0;
      rp_func_q      <= '0;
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
          if (rp_take) begin
            rp_q       <= 1'b1;
            rp_func_q  <= cc_replay_func_i;
            wr_state_q <= WR_RP_RD;
          end else if (bt_head_valid && b_room) begin
            if (bt_head.kind == BK_REG) begin
              wr_state_q <= WR_RAM_RD;
            end else if (bt_head.kind == BK_MSIX && bt_head.strb != '0) begin
              wr_state_q <= WR_MSIX;
            end
          end
        end
        WR_RAM_RD: begin
          if (ram_gnt_i) begin
            wr_state_q <= WR_MERGE;
          end
        end
        WR_MERGE: begin
          wr_row_q   <= merge_row;
          cc_pend_q  <= merge_cc_change;
          wr_state_q <= WR_RAM_WR;
        end
        WR_RAM_WR: begin
          if (ram_gnt_i) begin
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
            rp_q       <= 1'b0;
            wr_state_q <= WR_IDLE;
          end
        end

        // Replay of the whole row as a CC event, with no beat popped
        WR_RP_RD: begin
          if (ram_gnt_i) begin
            wr_state_q <= WR_RP_LOAD;
          end
        end
        WR_RP_LOAD: begin
          cc_evt_q.func  <= rp_func_q;
          cc_evt_q.cc    <= {8'b0, ram_rdata_i.cc};
          cc_evt_q.aqa   <= {4'b0, ram_rdata_i.acqs, 4'b0, ram_rdata_i.asqs};
          cc_evt_q.asq   <= {ram_rdata_i.asq, 12'b0};
          cc_evt_q.acq   <= {ram_rdata_i.acq, 12'b0};
          cc_evt_valid_q <= 1'b1;
          wr_state_q     <= WR_CC_EVT;
        end
        WR_MSIX: begin
          if (mx_gnt_i) begin
            wr_state_q <= WR_MSIX_RSP;
          end
        end
        WR_MSIX_RSP: begin
          if (mx_done_i) begin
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

  assign empty_o        = (aw_count == '0) && bt_empty && (wr_state_q == WR_IDLE);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_db_hs, db_valid_o, db_ready_i, db_o)
  `HN_ASSERT_HANDSHAKE(a_cc_evt_hs, cc_evt_valid_o, cc_evt_ready_i, cc_evt_o)
  `HN_ASSERT(a_rp_no_beat, rp_q |-> !bt_pop)
  `HN_ASSERT(a_rp_func_range, rp_take |-> (32'(cc_replay_func_i) < NUM_FUNC))
  `HN_ASSERT_HANDSHAKE(a_b_hs, s_bvalid_o, s_bready_i, s_bid_o)
  `HN_ASSERT(a_aw_overflow, aw_push |-> !aw_full || aw_pop)
  `HN_ASSERT(a_bt_overflow, bt_push |-> (32'(bt_count) < BT_DEPTH || bt_pop))
  `HN_ASSERT(a_bt_underflow, bt_pop |-> bt_head_valid)
  `HN_ASSERT(a_b_overflow, b_push |-> b_room)
  `HN_ASSERT(a_w_has_aw, bt_push |-> aw_head_valid)
  `HN_ASSERT(a_wlast_len, bt_push |-> (s_wlast_i == (aw_beat_q == aw_head.len)))
  `HN_ASSERT(a_db_in_range, db_valid_o |-> (32'(db_o.func) < NUM_FUNC))
  `HN_ASSERT_KNOWN(a_db_valid_known, db_valid_o)
  `HN_ASSERT_KNOWN(a_cc_evt_valid_known, cc_evt_valid_o)
  `HN_COVER(c_db_back_to_back, db_valid_o && db_ready_i && $past(db_valid_o && db_ready_i))
  `HN_COVER(c_db_pair, db_load && db_rest == 2'b11)
  `HN_COVER(c_cc_evt, cc_evt_valid_o && cc_evt_ready_i)
  /* verilator lint_on SYNCASYNCNET */

endmodule
