// ============================================================================
// hn_msix.sv : MSI-X tables, pending bits and messages
// ============================================================================

`include "hn_assert.svh"

module hn_msix
  import hn_pkg::*;
  import hn_regs_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64,
    parameter int unsigned NUM_VI   = 514
) (
    input logic clk_i,
    input logic rst_ni,

    // MSI-X BAR accesses
    input  msix_bar_req_t bar_req_i,
    input  logic          bar_req_valid_i,
    output logic          bar_req_ready_o,
    output msix_bar_rsp_t bar_rsp_o,
    output logic          bar_rsp_valid_o,

    // VI map lookup, response one cycle after acceptance
    output map_req_t vi_req_o,
    output logic     vi_req_valid_o,
    input  logic     vi_req_ready_i,
    input  map_rsp_t vi_rsp_i,

    // Entry initialization and function reset
    input  slot_t vi_init_slot_i,
    input  logic  vi_init_valid_i,
    output logic  vi_init_ready_o,
    input  func_t func_reset_i,
    input  logic  func_reset_valid_i,
    output logic  func_reset_ready_o,

    // Vector events
    input  vec_evt_t vec_i,
    input  logic     vec_valid_i,
    output logic     vec_ready_o,

    // Configuration space state
    input logic [NUM_FUNC-1:0] cfg_msix_enable_i,
    input logic [NUM_FUNC-1:0] cfg_msix_fmask_i,
    input logic [NUM_FUNC-1:0] func_fence_i,

    // Messages
    output logic         msg_valid_o,
    input  logic         msg_ready_i,
    output func_t        msg_func_o,
    output logic  [63:0] msg_addr_o,
    output logic  [31:0] msg_data_o,

    output logic idle_o
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned FUNC_AW = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned VI_AW = (NUM_VI > 1) ? $clog2(NUM_VI) : 1;
  localparam int unsigned IDX_W = QID_W + 1;
  localparam int unsigned PF_LIMIT = (NUM_VI < (1 << QID_W)) ? NUM_VI : (1 << QID_W);
  localparam int unsigned PBA_QWORDS = (1 << QID_W) / 64;
  localparam int unsigned MSG_DEPTH = 4;
  localparam int unsigned MSG_CNT_W = $clog2(MSG_DEPTH + 1);

  typedef logic [FUNC_AW-1:0] fidx_t;
  typedef logic [VI_AW-1:0] vidx_t;
  typedef logic [IDX_W-1:0] idx_t;

  typedef struct packed {
    logic [63:0] addr;
    logic [31:0] data;
  } entry_t;

  typedef struct packed {
    func_t       func;
    logic [63:0] addr;
    logic [31:0] data;
  } msg_t;

  typedef enum logic [3:0] {
    CT_INIT       = 4'd0,
    CT_IDLE       = 4'd1,
    CT_VINIT      = 4'd2,
    CT_LOOKUP     = 4'd3,
    CT_RESP       = 4'd4,
    CT_SCAN_SEND  = 4'd5,
    CT_ENTRY_RD   = 4'd6,
    CT_ENTRY_DATA = 4'd7,
    CT_ENTRY_WR   = 4'd8,
    CT_RSP        = 4'd9
  } ct_state_e;

  typedef enum logic [1:0] {
    WK_ENTRY = 2'd0,
    WK_PBA   = 2'd1,
    WK_RESET = 2'd2,
    WK_SCAN  = 2'd3
  } walk_op_e;

  // ==========================================================================
  // State
  // ==========================================================================

  ct_state_e                    ct_state_q;
  vidx_t                        init_slot_q;
  walk_op_e                     walk_op_q;
  func_t                        walk_func_q;
  idx_t                         walk_idx_q;
  idx_t                         walk_base_q;
  idx_t                         walk_end_q;
  vidx_t                        slot_q;
  msix_bar_req_t                bar_q;
  logic          [        63:0] pba_q;
  msix_bar_rsp_t                rsp_data_q;
  entry_t                       entry_q;
  logic                         entry_mask_q;

  logic          [  NUM_VI-1:0] mask_q;
  logic          [  NUM_VI-1:0] mask_d;
  logic          [  NUM_VI-1:0] pending_q;
  logic          [  NUM_VI-1:0] pending_d;
  logic                         any_pending_q;
  logic          [NUM_FUNC-1:0] open_now;
  logic          [NUM_FUNC-1:0] open_q;
  logic          [NUM_FUNC-1:0] scan_req_q;
  logic          [NUM_FUNC-1:0] scan_req_d;

  logic                         v1_valid_q;
  func_t                        v1_func_q;
  logic                         es_valid_q;
  msg_t                         es_msg_q;

  // Pending-bit clear of a function reset
  logic                         clear_busy_q;
  logic                         clear_done_q;
  func_t                        clear_func_q;
  idx_t                         clear_idx_q;
  idx_t                         clear_end_q;

  // Unmask scan
  logic                         scan_busy_q;
  func_t                        scan_func_q;
  idx_t                         scan_idx_q;
  idx_t                         scan_end_q;

  // Turns of the internal steps and the BAR requests
  logic                         turn_owed_q;
  logic                         bar_wait_q;
  logic                         reset_wait_q;
  logic                         slot_last_q;
  logic                         scan_waited_q;

  assign open_now = cfg_msix_enable_i & ~cfg_msix_fmask_i;

  // ==========================================================================
  // Message FIFO
  // ==========================================================================

  logic                 msg_push;
  logic                 msg_pop;
  logic                 msg_empty;
  logic                 msg_full;
  logic [MSG_CNT_W-1:0] msg_count;
  logic                 msg_head_drop;
  msg_t                 msg_in;
  msg_t                 msg_head;
  logic                 msg_room;
  entry_t               ram_rdata;

  logic                 out_valid_q;
  msg_t                 out_q;
  logic                 out_shown_q;
  logic                 out_drop;
  logic                 out_free;
  logic                 out_load;

  // Room for one more message decided this cycle
  assign msg_room = 32'(msg_count) + 32'(v1_valid_q) + 32'(es_valid_q) < MSG_DEPTH;
  assign msg_push = v1_valid_q || es_valid_q;
  assign msg_in = es_valid_q ? es_msg_q : '{
          func: v1_func_q,
          addr: ram_rdata.addr,
          data: ram_rdata.data
      };

  hn_fifo #(
      .DEPTH(MSG_DEPTH),
      .WIDTH($bits(msg_t))
  ) u_msg_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (msg_push),
      .data_i (msg_in),
      .pop_i  (msg_pop),
      .data_o (msg_head),
      .empty_o(msg_empty),
      .full_o (msg_full),
      .count_o(msg_count)
  );

  // ==========================================================================
  // Message port
  // ==========================================================================
  // The port is driven from a register, so the valid does not follow the
  // FIFO read. A message of a fenced function is dropped at the FIFO head,
  // and in the port register unless it is already shown on the port.

  assign msg_head_drop = !msg_empty && func_fence_i[fidx_t'(msg_head.func)];
  assign out_drop      = out_valid_q && !out_shown_q && func_fence_i[fidx_t'(out_q.func)];
  assign out_free      = !out_valid_q || (msg_valid_o && msg_ready_i) || out_drop;
  assign out_load      = !msg_empty && !msg_head_drop && out_free;
  assign msg_pop       = msg_head_drop || out_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
      out_shown_q <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_q <= out_load;
      end
      if (out_load) begin
        out_q <= msg_head;
      end
      out_shown_q <= msg_valid_o && !msg_ready_i;
    end
  end

  assign msg_valid_o = out_valid_q && (out_shown_q || !func_fence_i[fidx_t'(out_q.func)]);
  assign msg_func_o  = out_q.func;
  assign msg_addr_o  = out_q.addr;
  assign msg_data_o  = out_q.data;

  // ==========================================================================
  // Table RAM port
  // ==========================================================================

  logic   ct_port;
  logic   vec_take;
  logic   vec_drop;
  logic   vec_send;
  logic   scan_ok;
  logic   bar_clear;
  logic   scan_read;
  logic   entry_send;
  logic   ram_req;
  logic   ram_we;
  vidx_t  ram_addr;
  entry_t ram_wdata;

  // States that own the port this cycle, whether or not they use it
  assign ct_port = ct_state_q inside {CT_INIT, CT_VINIT, CT_SCAN_SEND, CT_ENTRY_RD, CT_ENTRY_WR};

  assign bar_clear  = clear_busy_q && bar_q.func == clear_func_q;
  assign scan_ok    = pending_q[slot_q] && !mask_q[slot_q]
                      && open_now[fidx_t'(walk_func_q)] && !func_fence_i[fidx_t'(walk_func_q)];
  assign scan_read = (ct_state_q == CT_SCAN_SEND) && scan_ok && msg_room;
  assign entry_send = !entry_mask_q && pending_q[slot_q] && !bar_clear
                      && open_now[fidx_t'(bar_q.func)] && !func_fence_i[fidx_t'(bar_q.func)];

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    unique case (ct_state_q)
      CT_INIT: begin
        ram_req  = 1'b1;
        ram_we   = 1'b1;
        ram_addr = init_slot_q;
      end
      CT_VINIT: begin
        ram_req  = 1'b1;
        ram_we   = 1'b1;
        ram_addr = slot_q;
      end
      CT_SCAN_SEND: begin
        ram_req  = scan_read;
        ram_addr = slot_q;
      end
      CT_ENTRY_RD: begin
        ram_req  = 1'b1;
        ram_addr = slot_q;
      end
      CT_ENTRY_WR: begin
        ram_req   = !entry_send || msg_room;
        ram_we    = 1'b1;
        ram_addr  = slot_q;
        ram_wdata = entry_q;
      end
      default: begin
        ram_req  = vec_send;
        ram_addr = vidx_t'(vec_i.vi_slot);
      end
    endcase
  end

  hn_ram_sp #(
      .DEPTH(NUM_VI),
      .WIDTH($bits(entry_t))
  ) u_table_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ==========================================================================
  // Vector events
  // ==========================================================================

  assign vec_ready_o = !ct_port && msg_room;
  assign vec_take = vec_valid_i && vec_ready_o;
  assign vec_drop = func_fence_i[fidx_t'(vec_i.func)] || (clear_busy_q && vec_i.func == clear_func_q);
  // An event on a pending vector merges into the pending bit
  assign vec_send    = vec_take && !vec_drop && !mask_q[vidx_t'(vec_i.vi_slot)]
                       && !pending_q[vidx_t'(vec_i.vi_slot)] && open_now[fidx_t'(vec_i.func)];

  // ==========================================================================
  // Control engine
  // ==========================================================================

  logic   scan_any;
  func_t  scan_func;
  idx_t   scan_limit;
  logic   rsp_sendable;
  idx_t   walk_next;
  logic   walk_last;
  idx_t   reset_limit;
  entry_t merged;
  logic   merged_mask;
  logic   idle_clear_start;
  logic   idle_clear_step;
  logic   idle_bar;
  logic   idle_scan;
  logic   idle_scan_step;
  logic   idle_walk;
  logic   walk_waits;
  logic   vinit_take;
  logic   clear_pba_read;

  always_comb begin
    scan_any  = scan_req_q != '0;
    scan_func = '0;
    for (int f = NUM_FUNC - 1; f >= 0; f--) begin
      if (scan_req_q[f]) begin
        scan_func = func_t'(f);
      end
    end
  end

  assign walk_next    = walk_idx_q + 1'b1;
  assign walk_last    = walk_next == walk_end_q;
  assign reset_limit  = (func_reset_i == '0) ? idx_t'(PF_LIMIT) : idx_t'(VF_MAX_VI);
  assign scan_limit   = (scan_func == '0) ? idx_t'(PF_LIMIT) : idx_t'(VF_MAX_VI);
  assign rsp_sendable = pending_q[vidx_t'(vi_rsp_i.slot)] && !mask_q[vidx_t'(vi_rsp_i.slot)];

  // Choice in CT_IDLE. The internal steps (new slot, then pending-bit clear,
  // then unmask scan) and the BAR requests take turns, one slot or vector for
  // each request, so a BAR request waits for at most one internal step. After
  // a slot the next internal turn goes to a waiting walk, so an allocation
  // does not hold a clear or scan.
  assign walk_waits = reset_wait_q || clear_busy_q || scan_busy_q || (scan_any && any_pending_q);

  // The slot ready is built from flops only. A BAR request that has just
  // arrived can therefore lose one slot take, which clears the owed turn.
  assign vi_init_ready_o = (ct_state_q == CT_IDLE) && (turn_owed_q || !bar_wait_q)
                           && !(slot_last_q && walk_waits);
  assign vinit_take      = vi_init_valid_i && vi_init_ready_o;

  assign idle_clear_start = !vinit_take && func_reset_valid_i && !clear_busy_q && !clear_done_q
                            && (turn_owed_q || !bar_req_valid_i);
  assign idle_clear_step  = !vinit_take && clear_busy_q && (turn_owed_q || !bar_req_valid_i);
  assign idle_scan_step   = !vinit_take && !idle_clear_start && !clear_busy_q && scan_busy_q
                            && (turn_owed_q || !bar_req_valid_i);
  assign idle_scan        = !vinit_take && !idle_clear_start && !clear_busy_q && !scan_busy_q
                            && (turn_owed_q || !bar_req_valid_i) && scan_any;
  assign idle_walk        = idle_clear_start || idle_clear_step || idle_scan_step
                            || (idle_scan && any_pending_q);
  assign idle_bar         = !vinit_take && !idle_walk && bar_req_valid_i;

  // The PBA of the function under its clear reads 0, the value it has once the clear ends
  assign clear_pba_read = clear_busy_q && bar_req_i.func == clear_func_q;

  // The reset is acknowledged once every pending bit of the function is clear
  assign func_reset_ready_o = clear_done_q;
  assign bar_req_ready_o    = (ct_state_q == CT_IDLE) && idle_bar;

  assign vi_req_valid_o = ct_state_q == CT_LOOKUP;
  assign vi_req_o.func  = walk_func_q;
  assign vi_req_o.qid   = qid_t'(walk_idx_q);

  // Write merge of one qword of an entry. Of the vector control dword only
  // the mask is kept.
  always_comb begin
    logic [63:0] new_addr;
    merged      = ram_rdata;
    merged_mask = mask_q[slot_q];
    for (int b = 0; b < 8; b++) begin
      new_addr[8*b+:8] = bar_q.strb[b] ? bar_q.wdata[8*b+:8] : ram_rdata.addr[8*b+:8];
    end
    if (bar_q.qaddr[3]) begin
      for (int b = 0; b < 4; b++) begin
        if (bar_q.strb[b]) begin
          merged.data[8*b+:8] = bar_q.wdata[8*b+:8];
        end
      end
      if (bar_q.strb[4+MSIX_VCTRL_MASK_BIT/8]) begin
        merged_mask = bar_q.wdata[32+MSIX_VCTRL_MASK_BIT];
      end
    end else begin
      merged.addr = {new_addr[63:32], new_addr[31:0] & MSIX_ADDR_LO_WMASK};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ct_state_q   <= CT_INIT;
      init_slot_q  <= '0;
      walk_op_q    <= WK_ENTRY;
      walk_func_q  <= '0;
      walk_idx_q   <= '0;
      walk_base_q  <= '0;
      walk_end_q   <= '0;
      slot_q       <= '0;
      bar_q        <= '0;
      pba_q        <= '0;
      rsp_data_q   <= '0;
      entry_q      <= '0;
      entry_mask_q <= 1'b1;
      v1_valid_q   <= 1'b0;
      v1_func_q    <= '0;
      es_valid_q   <= 1'b0;
      es_msg_q     <= '0;
    end else begin
      v1_valid_q <= 1'b0;
      es_valid_q <= 1'b0;
      if (vec_send) begin
        v1_valid_q <= 1'b1;
        v1_func_q  <= vec_i.func;
      end

      unique case (ct_state_q)
        CT_INIT: begin
          init_slot_q <= init_slot_q + 1'b1;
          if (32'(init_slot_q) == NUM_VI - 1) begin
            ct_state_q <= CT_IDLE;
          end
        end
        CT_IDLE: begin
          if (vinit_take) begin
            slot_q     <= vidx_t'(vi_init_slot_i);
            ct_state_q <= CT_VINIT;
          end else if (idle_clear_start) begin
            walk_op_q   <= WK_RESET;
            walk_func_q <= func_reset_i;
            walk_idx_q  <= '0;
            walk_base_q <= '0;
            walk_end_q  <= reset_limit;
            ct_state_q  <= CT_LOOKUP;
          end else if (idle_clear_step) begin
            walk_op_q   <= WK_RESET;
            walk_func_q <= clear_func_q;
            walk_idx_q  <= clear_idx_q;
            walk_base_q <= '0;
            walk_end_q  <= clear_end_q;
            ct_state_q  <= CT_LOOKUP;
          end else if (idle_bar) begin
            bar_q       <= bar_req_i;
            walk_func_q <= bar_req_i.func;
            pba_q       <= '0;
            rsp_data_q  <= '0;
            if (!bar_req_i.qaddr[14]) begin
              walk_op_q  <= WK_ENTRY;
              walk_idx_q <= idx_t'(bar_req_i.qaddr[13:4]);
              ct_state_q <= CT_LOOKUP;
            end else if (!bar_req_i.write && 32'(bar_req_i.qaddr[13:3]) < PBA_QWORDS
                         && !clear_pba_read) begin
              walk_op_q   <= WK_PBA;
              walk_idx_q  <= idx_t'({bar_req_i.qaddr[13:3], 6'b0});
              walk_base_q <= idx_t'({bar_req_i.qaddr[13:3], 6'b0});
              walk_end_q  <= idx_t'({bar_req_i.qaddr[13:3], 6'b0}) + idx_t'(64);
              ct_state_q  <= CT_LOOKUP;
            end else begin
              ct_state_q <= CT_RSP;
            end
          end else if (idle_scan_step) begin
            walk_op_q   <= WK_SCAN;
            walk_func_q <= scan_func_q;
            walk_idx_q  <= scan_idx_q;
            walk_base_q <= '0;
            walk_end_q  <= scan_end_q;
            ct_state_q  <= CT_LOOKUP;
          end else if (idle_scan && any_pending_q) begin
            walk_op_q   <= WK_SCAN;
            walk_func_q <= scan_func;
            walk_idx_q  <= '0;
            walk_base_q <= '0;
            walk_end_q  <= scan_limit;
            ct_state_q  <= CT_LOOKUP;
          end
        end
        CT_VINIT: begin
          ct_state_q <= CT_IDLE;
        end
        CT_LOOKUP: begin
          if (vi_req_ready_i) begin
            ct_state_q <= CT_RESP;
          end
        end
        CT_RESP: begin
          walk_idx_q <= walk_next;
          unique case (walk_op_q)
            WK_ENTRY: begin
              slot_q     <= vidx_t'(vi_rsp_i.slot);
              ct_state_q <= vi_rsp_i.hit ? CT_ENTRY_RD : CT_RSP;
            end
            WK_PBA: begin
              if (vi_rsp_i.hit) begin
                pba_q[6'(walk_idx_q-walk_base_q)] <= pending_q[vidx_t'(vi_rsp_i.slot)];
              end
              if (!vi_rsp_i.hit || walk_last) begin
                rsp_data_q <= pba_q;
                if (vi_rsp_i.hit) begin
                  rsp_data_q[6'(walk_idx_q-walk_base_q)] <= pending_q[vidx_t'(vi_rsp_i.slot)];
                end
                ct_state_q <= CT_RSP;
              end else begin
                ct_state_q <= CT_LOOKUP;
              end
            end
            WK_RESET: begin
              ct_state_q <= (!vi_rsp_i.hit || walk_last || bar_req_valid_i) ? CT_IDLE : CT_LOOKUP;
            end
            default: begin
              slot_q <= vidx_t'(vi_rsp_i.slot);
              if (!vi_rsp_i.hit) begin
                ct_state_q <= CT_IDLE;
              end else if (rsp_sendable) begin
                ct_state_q <= CT_SCAN_SEND;
              end else begin
                ct_state_q <= (walk_last || bar_req_valid_i) ? CT_IDLE : CT_LOOKUP;
              end
            end
          endcase
        end
        CT_SCAN_SEND: begin
          // walk_idx_q already points past this vector. Without message room
          // the step gives way to a waiting BAR request and the vector is
          // looked up again on the next turn. It gives way once a vector:
          // direct events can take every room that a pop frees between its
          // turns, so the second try waits here, where no event is taken.
          if (!scan_ok || msg_room) begin
            if (scan_ok) begin
              v1_valid_q <= 1'b1;
              v1_func_q  <= walk_func_q;
            end
            ct_state_q <= (walk_idx_q == walk_end_q || bar_req_valid_i) ? CT_IDLE : CT_LOOKUP;
          end else if (bar_req_valid_i && !scan_waited_q) begin
            ct_state_q <= CT_IDLE;
          end
        end
        CT_ENTRY_RD: begin
          ct_state_q <= CT_ENTRY_DATA;
        end
        CT_ENTRY_DATA: begin
          if (bar_q.write) begin
            entry_q      <= merged;
            entry_mask_q <= merged_mask;
            ct_state_q   <= CT_ENTRY_WR;
          end else begin
            rsp_data_q <= bar_q.qaddr[3] ? {31'b0, mask_q[slot_q], ram_rdata.data} : ram_rdata.addr;
            ct_state_q <= CT_RSP;
          end
        end
        CT_ENTRY_WR: begin
          if (!entry_send || msg_room) begin
            if (entry_send) begin
              es_valid_q <= 1'b1;
              es_msg_q   <= '{func: bar_q.func, addr: entry_q.addr, data: entry_q.data};
            end
            ct_state_q <= CT_RSP;
          end
        end
        CT_RSP: begin
          ct_state_q <= CT_IDLE;
        end
        default: ct_state_q <= CT_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Walk positions
  // ==========================================================================

  // Turns
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_owed_q  <= 1'b0;
      bar_wait_q   <= 1'b0;
      reset_wait_q <= 1'b0;
      slot_last_q  <= 1'b0;
    end else begin
      if (ct_state_q == CT_IDLE && (vinit_take || idle_walk)) begin
        turn_owed_q <= 1'b0;
      end else if (ct_state_q == CT_IDLE && idle_bar) begin
        turn_owed_q <= 1'b1;
      end

      if (ct_state_q == CT_IDLE && vinit_take) begin
        slot_last_q <= 1'b1;
      end else if (ct_state_q == CT_IDLE && idle_walk) begin
        slot_last_q <= 1'b0;
      end

      bar_wait_q   <= bar_req_valid_i && !bar_req_ready_o;
      reset_wait_q <= func_reset_valid_i && !clear_busy_q && !clear_done_q
                      && !(ct_state_q == CT_IDLE && idle_clear_start);
    end
  end

  // Pending-bit clear

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_busy_q <= 1'b0;
      clear_done_q <= 1'b0;
      clear_func_q <= '0;
      clear_idx_q  <= '0;
      clear_end_q  <= '0;
    end else begin
      if (func_reset_valid_i && func_reset_ready_o) begin
        clear_done_q <= 1'b0;
      end

      if (ct_state_q == CT_IDLE && idle_clear_start) begin
        clear_busy_q <= 1'b1;
        clear_func_q <= func_reset_i;
        clear_end_q  <= reset_limit;
      end
      if (ct_state_q == CT_RESP && walk_op_q == WK_RESET) begin
        clear_idx_q <= walk_next;
        if (!vi_rsp_i.hit || walk_last) begin
          clear_busy_q <= 1'b0;
          clear_done_q <= 1'b1;
        end
      end
    end
  end

  // Unmask scan, which ends at the first miss or after its last vector
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_busy_q <= 1'b0;
      scan_func_q <= '0;
      scan_idx_q  <= '0;
      scan_end_q  <= '0;
      scan_waited_q <= 1'b0;
    end else begin
      if (ct_state_q == CT_SCAN_SEND) begin
        scan_waited_q <= scan_ok && !msg_room && bar_req_valid_i;
      end
      if (ct_state_q == CT_RESP && walk_op_q == WK_SCAN) begin
        scan_waited_q <= scan_waited_q && vi_rsp_i.hit && rsp_sendable;
      end
      if (ct_state_q == CT_IDLE && idle_scan && any_pending_q) begin
        scan_waited_q <= 1'b0;
        scan_busy_q <= 1'b1;
        scan_func_q <= scan_func;
        scan_idx_q  <= '0;
        scan_end_q  <= scan_limit;
      end

      if (ct_state_q == CT_RESP && walk_op_q == WK_SCAN) begin
        if (!vi_rsp_i.hit || (walk_last && !rsp_sendable)) begin
          scan_busy_q <= 1'b0;
        end else if (!rsp_sendable) begin
          scan_idx_q <= walk_next;
        end
      end
      if (ct_state_q == CT_SCAN_SEND && (!scan_ok || msg_room)) begin
        scan_idx_q <= walk_idx_q;
        if (walk_idx_q == walk_end_q) begin
          scan_busy_q <= 1'b0;
        end
      end
    end
  end

  assign bar_rsp_o       = rsp_data_q;
  assign bar_rsp_valid_o = ct_state_q == CT_RSP;

  // ==========================================================================
  // Mask and pending bits
  // ==========================================================================

  always_comb begin
    mask_d     = mask_q;
    pending_d  = pending_q;
    scan_req_d = scan_req_q | (open_now & ~open_q);

    if (vec_take && !vec_drop && !vec_send) begin
      pending_d[vidx_t'(vec_i.vi_slot)] = 1'b1;
    end

    unique case (ct_state_q)
      CT_IDLE: begin
        if (idle_scan) begin
          scan_req_d[fidx_t'(scan_func)] = open_now[fidx_t'(scan_func)] && !open_q[fidx_t'(scan_func)];
        end
      end
      CT_VINIT: begin
        mask_d[slot_q]    = 1'b1;
        pending_d[slot_q] = 1'b0;
      end
      CT_RESP: begin
        if (walk_op_q == WK_RESET && vi_rsp_i.hit) begin
          pending_d[vidx_t'(vi_rsp_i.slot)] = 1'b0;
        end
      end
      CT_SCAN_SEND: begin
        if (scan_read) begin
          pending_d[slot_q] = 1'b0;
        end
      end
      CT_ENTRY_WR: begin
        if (!entry_send || msg_room) begin
          mask_d[slot_q] = entry_mask_q;
          if (entry_send) begin
            pending_d[slot_q] = 1'b0;
          end
        end
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q        <= '1;
      pending_q     <= '0;
      any_pending_q <= 1'b0;
      open_q        <= '0;
      scan_req_q    <= '0;
    end else begin
      mask_q        <= mask_d;
      pending_q     <= pending_d;
      any_pending_q <= pending_d != '0;
      open_q        <= open_now;
      scan_req_q    <= scan_req_d;
    end
  end

  // Masked pending vectors keep the unit awake so that an unmask is seen
  assign idle_o = (ct_state_q == CT_IDLE) && !scan_any && !scan_busy_q && !any_pending_q && !v1_valid_q
                  && !es_valid_q && msg_empty && !out_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HN_ASSERT_HANDSHAKE(a_vi_req_hs, vi_req_valid_o, vi_req_ready_i, vi_req_o)
  `HN_ASSERT_HANDSHAKE(a_bar_req_hs, bar_req_valid_i, bar_req_ready_o, bar_req_i)
  `HN_ASSERT_HANDSHAKE(a_func_reset_hs, func_reset_valid_i, func_reset_ready_o, func_reset_i)
  `HN_ASSERT(a_lookup_gap, vi_req_valid_o && vi_req_ready_i |=> !vi_req_valid_o)
  `HN_ASSERT_HANDSHAKE(a_msg_hs, msg_valid_o, msg_ready_i, {msg_func_o, msg_addr_o, msg_data_o})
  `HN_ASSERT(a_msg_overflow, msg_push |-> (!msg_full || msg_pop))
  `HN_ASSERT(a_msg_fenced_shown, msg_valid_o && func_fence_i[fidx_t'(msg_func_o)] |-> out_shown_q)
  `HN_ASSERT(a_msg_one_push, !(v1_valid_q && es_valid_q))
  `HN_ASSERT(a_port_exclusive, vec_send |-> !ct_port)
  `HN_ASSERT(a_vec_slot_range, vec_valid_i |-> (32'(vec_i.vi_slot) < NUM_VI))
  `HN_ASSERT(a_vec_func_range, vec_valid_i |-> (32'(vec_i.func) < NUM_FUNC))
  `HN_ASSERT(a_init_slot_range, vi_init_valid_i |-> (32'(vi_init_slot_i) < NUM_VI))
  `HN_ASSERT(a_rsp_slot_range,
             (ct_state_q == CT_RESP && vi_rsp_i.hit) |-> (32'(vi_rsp_i.slot) < NUM_VI))
  `HN_ASSERT(a_bar_one_rsp, bar_rsp_valid_o |=> !bar_rsp_valid_o)
  `HN_ASSERT(a_no_msg_fenced_scan, scan_read |-> !func_fence_i[fidx_t'(walk_func_q)])
  `HN_ASSERT_KNOWN(a_msg_valid_known, msg_valid_o)
  `HN_ASSERT_KNOWN(a_vi_req_valid_known, vi_req_valid_o)
  `HN_ASSERT(a_clear_done_held, clear_done_q |-> func_reset_valid_i)
  `HN_ASSERT(a_clear_func_held, clear_busy_q |-> (func_reset_valid_i && func_reset_i == clear_func_q))
  `HN_ASSERT(a_clear_no_msg, (v1_valid_q || es_valid_q) && clear_busy_q |-> msg_in.func != clear_func_q)
  `HN_COVER(c_clear_turn, ct_state_q == CT_IDLE && idle_bar && clear_busy_q)
  `HN_COVER(c_clear_resume, ct_state_q == CT_IDLE && idle_clear_step && turn_owed_q)
  `HN_ASSERT(a_scan_func_open, scan_read |-> walk_func_q == scan_func_q)
  `HN_COVER(c_scan_turn, ct_state_q == CT_IDLE && idle_bar && scan_busy_q)
  `HN_COVER(c_scan_resume, ct_state_q == CT_IDLE && idle_scan_step && turn_owed_q)
  `HN_COVER(c_scan_own_func_bar, ct_state_q == CT_IDLE && idle_bar && scan_busy_q
                                 && bar_req_i.func == scan_func_q)
  `HN_COVER(c_scan_yield_no_room, ct_state_q == CT_SCAN_SEND && scan_ok && !msg_room
                                  && bar_req_valid_i)
  `HN_COVER(c_scan_second_wait, ct_state_q == CT_SCAN_SEND && scan_ok && !msg_room
                                && bar_req_valid_i && scan_waited_q)
  `HN_ASSERT(a_scan_waited_same, (ct_state_q == CT_SCAN_SEND && scan_waited_q)
                                 |-> (walk_op_q == WK_SCAN && walk_idx_q == scan_idx_q + 1'b1))
  `HN_COVER(c_clear_pba_read, ct_state_q == CT_IDLE && idle_bar && clear_pba_read && !bar_req_i.write)
  `HN_COVER(c_pending_sent_on_unmask, entry_send && ct_state_q == CT_ENTRY_WR && msg_room)
  `HN_COVER(c_scan_send, scan_read)
  `HN_COVER(c_vec_pending, vec_take && !vec_drop && !vec_send)

  // Turns in CT_IDLE
  `HN_ASSERT(a_idle_progress, ct_state_q == CT_IDLE && (bar_req_valid_i || vi_init_valid_i)
                              |-> bar_req_ready_o || vi_init_ready_o || idle_walk)
  `HN_COVER(c_bar_over_slot, ct_state_q == CT_IDLE && bar_req_ready_o && bar_req_valid_i
                             && vi_init_valid_i)
  `HN_COVER(c_slot_owed_turn, ct_state_q == CT_IDLE && vinit_take && turn_owed_q && bar_req_valid_i)
  `HN_COVER(c_walk_after_slot, ct_state_q == CT_IDLE && idle_walk && vi_init_valid_i && slot_last_q)

`ifndef SYNTHESIS
  // The VI map serves this port ahead of moves and map queries, so a lookup
  // waits for nothing but one round-robin turn behind queue creation.
  int unsigned lookup_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_wait_q <= 0;
    end else if (vi_req_valid_o && !vi_req_ready_i) begin
      lookup_wait_q <= lookup_wait_q + 1;
    end else begin
      lookup_wait_q <= 0;
    end
  end

  `HN_ASSERT(a_lookup_progress, lookup_wait_q <= 1)

  // Internal steps (slot, clear or scan) started while a BAR request waits
  typedef enum logic [1:0] {
    STEP_CLEAR = 2'd0,
    STEP_SCAN  = 2'd1,
    STEP_SLOT  = 2'd2
  } step_class_e;

  logic        [1:0] bar_walk_steps_q;
  step_class_e       bar_step_class_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bar_walk_steps_q <= '0;
      bar_step_class_q <= STEP_CLEAR;
    end else if (!bar_req_valid_i || bar_req_ready_o) begin
      bar_walk_steps_q <= '0;
      bar_step_class_q <= STEP_CLEAR;
    end else if (ct_state_q == CT_IDLE && (vinit_take || idle_walk)) begin
      if (vinit_take) begin
        bar_step_class_q <= STEP_SLOT;
      end else if (idle_clear_start || idle_clear_step) begin
        bar_step_class_q <= STEP_CLEAR;
      end else begin
        bar_step_class_q <= STEP_SCAN;
      end
      if (bar_walk_steps_q != 2'd3) begin
        bar_walk_steps_q <= bar_walk_steps_q + 2'd1;
      end
    end
  end

  `HN_ASSERT(a_bar_walk_steps, bar_walk_steps_q <= 2'd1)
  `HN_COVER(c_bar_waits_clear_step, bar_req_valid_i && bar_req_ready_o && bar_walk_steps_q == 2'd1
                                    && bar_step_class_q == STEP_CLEAR)
  `HN_COVER(c_bar_waits_scan_step, bar_req_valid_i && bar_req_ready_o && bar_walk_steps_q == 2'd1
                                   && bar_step_class_q == STEP_SCAN)
  `HN_COVER(c_bar_waits_slot_take, bar_req_valid_i && bar_req_ready_o && bar_walk_steps_q == 2'd1
                                   && bar_step_class_q == STEP_SLOT)

  // Slots taken while a walk waits, since its last step
  logic [1:0] walk_slot_takes_q;
  logic       walk_waiting;

  assign walk_waiting = (func_reset_valid_i && !clear_busy_q && !clear_done_q) || clear_busy_q
                        || scan_busy_q || (scan_any && any_pending_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_slot_takes_q <= '0;
    end else if (!walk_waiting || (ct_state_q == CT_IDLE && idle_walk)) begin
      walk_slot_takes_q <= '0;
    end else if (ct_state_q == CT_IDLE && vinit_take && walk_slot_takes_q != 2'd3) begin
      walk_slot_takes_q <= walk_slot_takes_q + 2'd1;
    end
  end

  `HN_ASSERT(a_walk_slot_turns, walk_slot_takes_q <= 2'd1)
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
