// ============================================================================
// hn_cpl_engine_write.sv : CQE writes and write responses
// ============================================================================

`include "hn_assert.svh"

module hn_cpl_engine_write
  import hn_pkg::*;
#(
    parameter  int unsigned NUM_FUNC  = 64,
    parameter  int unsigned JOB_DEPTH = 4,
    localparam int unsigned JCNT_W    = $clog2(JOB_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_FUNC-1:0] func_fence_i,

    // Posted CQEs from the pipeline
    input  logic                job_push_i,
    input  tag_t                job_tag_i,
    input  func_t               job_func_i,
    input  qid_t                job_sqid_i,
    input  hpage_t              job_base_i,
    input  qptr_t               job_tail_i,
    input  logic   [ CQE_W-1:0] job_cqe_i,
    input  slot_t               job_vi_i,
    input  logic                job_ien_i,
    input  logic                job_admin_i,
    output logic                job_pop_o,
    output logic   [JCNT_W-1:0] job_count_o,

    // Host writes
    output axi_a_t aw_o,
    output logic   aw_valid_o,
    input  logic   aw_ready_i,
    output axi_w_t w_o,
    output logic   w_valid_o,
    input  logic   w_ready_i,
    input  axi_b_t b_i,
    input  logic   b_valid_i,
    output logic   b_ready_o,

    // After the write response
    output logic     free_valid_o,
    output tag_t     free_tag_o,
    input  logic     free_pop_i,
    input  logic     coal_ready_i,
    output logic     coal_event_o,
    output vec_evt_t coal_vec_o,
    output logic     coal_admin_o,
    output logic     fatal_valid_o,
    output func_t    fatal_func_o,
    output fw_evt_t  evt_o,
    output logic     evt_valid_o,
    input  logic     evt_ready_i,

    output logic idle_o
);

  localparam int unsigned NUM_OUT = 32;
  localparam int unsigned OUT_W = 5;
  localparam int unsigned HALF_BYTES = 16;
  localparam int unsigned FIDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;

  typedef struct packed {
    tag_t             tag;
    func_t            func;
    qid_t             sqid;
    hpage_t           base;
    qptr_t            tail;
    logic [CQE_W-1:0] cqe;
    slot_t            vi;
    logic             ien;
    logic             admin;
  } job_t;

  typedef struct packed {
    tag_t  tag;
    func_t func;
    qid_t  sqid;
    slot_t vi;
    logic  ien;
    logic  admin;
  } out_t;

  // ==========================================================================
  // Job queue
  // ==========================================================================

  job_t job_in;
  job_t job;
  logic job_empty;
  logic job_take;

  assign job_in = '{
          tag: job_tag_i,
          func: job_func_i,
          sqid: job_sqid_i,
          base: job_base_i,
          tail: job_tail_i,
          cqe: job_cqe_i,
          vi: job_vi_i,
          ien: job_ien_i,
          admin: job_admin_i
      };

  // Unused FIFO outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */
  hn_fifo #(
      .DEPTH(JOB_DEPTH),
      .WIDTH($bits(job_t))
  ) u_job_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (job_push_i),
      .data_i (job_in),
      .pop_i  (job_take),
      .data_o (job),
      .empty_o(job_empty),
      .full_o (),
      .count_o(job_count_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign job_pop_o = job_take;

  // ==========================================================================
  // Address and data issue
  // ==========================================================================
  // A CQE is one beat of 32 bytes, with the strobes of the 16-byte half that
  // holds it. AW and W are issued together and the next CQE waits for both.

  out_t                 out_q        [NUM_OUT];
  logic   [NUM_OUT-1:0] out_valid_q;
  logic                 out_free_any;
  logic   [  OUT_W-1:0] out_free_idx;
  axi_a_t               aw_q;
  logic                 aw_valid_q;
  axi_w_t               w_q;
  logic                 w_valid_q;
  logic                 shown_q;
  logic                 drop_first;
  logic                 drop_go;
  logic                 b_fire;
  logic                 free_full;
  haddr_t               job_addr;

  always_comb begin
    out_free_any = 1'b0;
    out_free_idx = '0;
    for (int i = NUM_OUT - 1; i >= 0; i--) begin
      if (!out_valid_q[i]) begin
        out_free_any = 1'b1;
        out_free_idx = OUT_W'(i);
      end
    end
  end

  assign job_addr = {job.base + hpage_t'(job.tail[QPTR_W-1:8]), job.tail[7:0], 4'h0};
  assign job_take = !job_empty && out_free_any && !aw_valid_q && !w_valid_q;

  // A job can wait for a free outstanding entry past the rise of its
  // function's fence. Its AW and W are then never shown: the entry is given
  // back and the tag freed as for a dropped CQE, once the freed-tag queue has
  // room in a cycle without a write response.
  assign drop_first = aw_valid_q && w_valid_q && !shown_q && func_fence_i[aw_q.user[FIDX_W-1:0]];
  assign drop_go = drop_first && !b_fire && !free_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_q       <= '0;
      aw_valid_q <= 1'b0;
      w_q        <= '0;
      w_valid_q  <= 1'b0;
      shown_q    <= 1'b0;
    end else begin
      if (aw_valid_o || w_valid_o) begin
        shown_q <= 1'b1;
      end
      if (job_take) begin
        shown_q    <= 1'b0;
        aw_q.id    <= {MID_CPL, out_free_idx};
        aw_q.addr  <= job_addr;
        aw_q.len   <= '0;
        aw_q.user  <= job.func;
        aw_valid_q <= 1'b1;
        w_q.last   <= 1'b1;
        w_valid_q  <= 1'b1;
        if (job_addr[4]) begin
          w_q.data <= {job.cqe, {CQE_W{1'b0}}};
          w_q.strb <= {{HALF_BYTES{1'b1}}, {HALF_BYTES{1'b0}}};
        end else begin
          w_q.data <= {{CQE_W{1'b0}}, job.cqe};
          w_q.strb <= {{HALF_BYTES{1'b0}}, {HALF_BYTES{1'b1}}};
        end
      end else if (drop_go) begin
        aw_valid_q <= 1'b0;
        w_valid_q  <= 1'b0;
      end else begin
        if (aw_valid_o && aw_ready_i) begin
          aw_valid_q <= 1'b0;
        end
        if (w_valid_o && w_ready_i) begin
          w_valid_q <= 1'b0;
        end
      end
    end
  end

  assign aw_o       = aw_q;
  assign aw_valid_o = aw_valid_q && !drop_first;
  assign w_o        = w_q;
  assign w_valid_o  = w_valid_q && !drop_first;

  // ==========================================================================
  // Write responses
  // ==========================================================================

  logic    [OUT_W-1:0] b_idx;
  out_t                b_entry;
  logic                b_error;
  logic                b_report;
  logic                free_empty;
  logic                evt_full;
  logic                evt_empty;
  logic                fatal_q;
  func_t               fatal_func_q;
  fw_evt_t             b_evt;

  assign b_idx     = b_i.id[OUT_W-1:0];
  assign b_entry   = out_q[b_idx];
  assign b_error   = (b_i.resp != AXI_RESP_OKAY);
  // The host master answers a write of a fenced function with an error, so
  // the tag is freed and nothing is reported.
  assign b_report  = b_error && !func_fence_i[b_entry.func[FIDX_W-1:0]];
  assign b_ready_o = !free_full && !evt_full && coal_ready_i;
  assign b_fire    = b_valid_i && b_ready_o;
  assign b_evt     = '{code: EVT_CQE_WRITE_ERROR, func: b_entry.func, info: 16'(b_entry.sqid)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NUM_OUT; i++) begin
        out_q[i] <= '0;
      end
      out_valid_q  <= '0;
      fatal_q      <= 1'b0;
      fatal_func_q <= '0;
    end else begin
      if (job_take) begin
        out_q[out_free_idx] <= '{
            tag: job.tag,
            func: job.func,
            sqid: job.sqid,
            vi: job.vi,
            ien: job.ien,
            admin: job.admin
        };
        out_valid_q[out_free_idx] <= 1'b1;
      end
      if (b_fire) begin
        out_valid_q[b_idx] <= 1'b0;
      end
      if (drop_go) begin
        out_valid_q[aw_q.id[OUT_W-1:0]] <= 1'b0;
      end
      fatal_q <= b_fire && b_report;
      if (b_fire && b_report) begin
        fatal_func_q <= b_entry.func;
      end
    end
  end

  // Unused FIFO outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */
  hn_fifo #(
      .DEPTH(4),
      .WIDTH(TAG_W)
  ) u_free_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (b_fire || drop_go),
      .data_i (drop_go ? out_q[aw_q.id[OUT_W-1:0]].tag : b_entry.tag),
      .pop_i  (free_pop_i),
      .data_o (free_tag_o),
      .empty_o(free_empty),
      .full_o (free_full),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Unused FIFO outputs are left open
  /* verilator lint_off PINCONNECTEMPTY */
  hn_fifo #(
      .DEPTH(2),
      .WIDTH($bits(fw_evt_t))
  ) u_evt_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (b_fire && b_report),
      .data_i (b_evt),
      .pop_i  (evt_valid_o && evt_ready_i),
      .data_o (evt_o),
      .empty_o(evt_empty),
      .full_o (evt_full),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign free_valid_o = !free_empty;
  assign evt_valid_o = !evt_empty;
  assign fatal_valid_o = fatal_q;
  assign fatal_func_o = fatal_func_q;
  assign coal_event_o = b_fire && !b_error && b_entry.ien;
  assign coal_vec_o = '{func: b_entry.func, vi_slot: b_entry.vi};
  assign coal_admin_o = b_entry.admin;

  assign idle_o = job_empty && !aw_valid_q && !w_valid_q && (out_valid_q == '0) && free_empty
                && evt_empty && !fatal_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff reads the asynchronous reset, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HN_ASSERT_HANDSHAKE(a_aw_hs, aw_valid_o, aw_ready_i, aw_o)
  `HN_ASSERT_HANDSHAKE(a_w_hs, w_valid_o, w_ready_i, w_o)
  `HN_ASSERT_HANDSHAKE(a_evt_hs, evt_valid_o, evt_ready_i, evt_o)
  `HN_ASSERT(a_b_outstanding,
             b_valid_i |-> (out_valid_q[b_idx] && (b_i.id[M_ID_W-1:OUT_W] == MID_CPL)))
  `HN_ASSERT(a_free_pop, free_pop_i |-> !free_empty)

  `HN_COVER(c_quiet_error, b_fire && b_error && !b_report)
  /* verilator lint_on SYNCASYNCNET */

endmodule
