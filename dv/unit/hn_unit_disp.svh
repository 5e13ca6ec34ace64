// ============================================================================
// hn_unit_disp.svh : tracker dispatch queue model of the fetch unit benches
// ============================================================================
// Included inside a testbench module that declares clk, rst_n, sqe, sqe_valid,
// sqe_ready and disp_free, after hn_unit_util.svh. Each SQE taken holds a
// place in the queue of its destination until the model lets it go, which is
// given back in the next cycle as the tracker's register does. Index 0 is the
// back end and 1 the mailbox.

  int disp_used[2];
  int disp_take_pct[2] = '{100, 100};
  int disp_depth[2] = '{IO_DISP_DEPTH, ADMIN_DISP_DEPTH};

  always @(posedge clk) begin
    if (!rst_n) begin
      disp_free <= '0;
      disp_used = '{0, 0};
    end else begin
      disp_free_t given;
      given = '0;
      if (sqe_valid && sqe_ready) begin
        int d;
        d = (sqe.qid == 0);
        if (disp_used[d] == disp_depth[d]) begin
          fail($sformatf("SQE of slot %0d handed over with no place in its dispatch queue",
                         sqe.slot));
        end else begin
          disp_used[d]++;
        end
      end
      if (disp_used[1] > 0 && chance(disp_take_pct[1])) begin
        disp_used[1]--;
        given.admin = 2'd1;
      end
      if (disp_used[0] > 0 && chance(disp_take_pct[0])) begin
        disp_used[0]--;
        given.io = 2'd1;
      end
      disp_free <= given;
    end
  end
