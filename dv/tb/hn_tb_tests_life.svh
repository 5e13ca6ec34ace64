// ============================================================================
// hn_tb_tests_life.svh : tag quarantine, parking cap and wide primary tests
// ============================================================================

  task run_life_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_pf_many_queues": test_pf_many_queues();
      default:              found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Primary with hundreds of queues
  // ==========================================================================

  // Slots of identifiers 0 to count - 1 of one function, each mapped and unique
  task check_map(int unsigned func, int unsigned count, ref bit [31:0] owner[int unsigned]);
    bit [31:0] data;
    for (int unsigned qid = 0; qid <= count; qid++) begin
      query(hn_pkg::RSC_QUERY_MAP, func, hn_pkg::RSC_VQ, qid, data);
      if (qid == count) begin
        if (data[hn_regs_pkg::RSC_DATA_HIT_BIT])
          model.fail($sformatf("identifier %0d of function %0d is mapped, it holds %0d", qid, func,
                               count));
        break;
      end
      if (!data[hn_regs_pkg::RSC_DATA_HIT_BIT]) begin
        model.fail($sformatf("identifier %0d of function %0d is not mapped", qid, func));
        continue;
      end
      if (data[9:0] >= cfg.vq_flex + hn_pkg::PF_PRIV_VQ) begin
        model.fail($sformatf("identifier %0d of function %0d maps to slot %0d, past the last slot",
                             qid, func, data[9:0]));
      end
      if (owner.exists(data[9:0])) begin
        model.fail($sformatf(
                   "identifier %0d of function %0d maps to slot %0d, already identifier %0d of function %0d",
                   qid, func, data[9:0], owner[data[9:0]][15:0], owner[data[9:0]][31:16]));
      end
      owner[data[9:0]] = {16'(func), 16'(qid)};
    end
  endtask

  // A primary flexible allocation of 400 VQ resources, applied by the primary's FLR,
  // with traffic on its highest identifiers next to two secondaries
  task test_pf_many_queues();
    localparam int unsigned FlexVq = 400;
    localparam int unsigned VfVq = 4;
    localparam int unsigned QidEnd = hn_pkg::PF_PRIV_VQ + FlexVq;
    int unsigned            qids    [6] = '{QidEnd - 1, QidEnd - 2, QidEnd - 9, 387, 386, 70};
    hn_tb_host              pf;
    hn_tb_host              vf1;
    hn_tb_host              vf2;
    bit              [31:0] data;
    bit              [31:0] owner[int unsigned];
    int unsigned            cycles;
    int unsigned            running;
    fw.assign_vf(1, VfVq, 2);
    fw.assign_vf(2, VfVq, 2);
    pf = host_of(0);
    pf.enable();

    // Primary Flexible Allocation through Virtualization Management, pending until an FLR
    model.step = "primary flexible allocation of 400 VQ resources";
    virt(pf, 1, 0, 0, FlexVq, 0, 0);
    query(hn_pkg::RSC_QUERY_FUNC, 0, hn_pkg::RSC_VQ, 0, data);
    if (rsc_count(data) != 0 || !data[hn_regs_pkg::RSC_DATA_PEND_BIT] ||
        data[hn_regs_pkg::RSC_DATA_PENDING_LSB+:hn_regs_pkg::RSC_DATA_FIELD_W] != FlexVq) begin
      model.fail($sformatf("primary query reads %h with an allocation of %0d pending", data, FlexVq
                 ));
    end
    pf.create_cq(QidEnd - 1, 16, 1, 1, 3'h1, hn_pkg::SC_INVALID_QID);
    pf.alive = 0;
    model.fence(0);
    flr(0, cycles);
    $display("[%0d] FLR of function 0 applying the allocation took %0d cycles", model.cycle,
             cycles);
    check_quiet(0, "FLR");
    forget_function(0);
    query(hn_pkg::RSC_QUERY_FUNC, 0, hn_pkg::RSC_VQ, 0, data);
    if (rsc_count(data) != FlexVq || data[hn_regs_pkg::RSC_DATA_PEND_BIT]) begin
      model.fail($sformatf("primary query reads %h after the FLR, expected %0d applied", data,
                           FlexVq));
    end

    // Every identifier on a slot of its own
    model.step = "map of 402 primary identifiers";
    check_map(0, QidEnd, owner);
    check_map(1, VfVq, owner);
    check_map(2, VfVq, owner);
    for (int unsigned qid = 0; qid < hn_pkg::PF_PRIV_VQ; qid++) begin
      if (!owner.exists(qid) || owner[qid] != qid)
        model.fail($sformatf("private slot %0d is not identifier %0d of the primary", qid, qid));
    end

    // Queues at the top of the range, refusals just past it
    model.step = "primary queues up to identifier 401";
    pf = host_of(0);
    pf.enable();
    pf.create_cq(QidEnd, 16, 1, 1, 3'h1, hn_pkg::SC_INVALID_QID);
    foreach (qids[i]) begin
      pf.create_cq(qids[i], 32, 1, 1);
      pf.create_sq(qids[i], 32, qids[i]);
    end
    pf.create_sq(QidEnd, 16, qids[0], 0, 3'h1, hn_pkg::SC_INVALID_QID);
    vf1 = host_of(1);
    vf2 = host_of(2);
    vf1.enable();
    vf2.enable();
    for (int unsigned q = 1; q < VfVq; q++) begin
      vf1.create_cq(q, 32, 1, 1);
      vf1.create_sq(q, 32, q);
      vf2.create_cq(q, 32, 1, 1);
      vf2.create_sq(q, 32, q);
    end

    // One command per queue, then everything at once
    foreach (qids[i]) io_one(pf, qids[i], 8'h02, 2048, 4 * (1 + $urandom % 1000));
    running = 0;
    foreach (qids[i]) begin
      automatic int unsigned qid = qids[i];
      running++;
      fork
        begin
          traffic(pf, qid, 40, 12, 8);
          running--;
        end
      join_none
    end
    for (int unsigned q = 1; q < VfVq; q++) begin
      automatic int unsigned sq = q;
      running += 2;
      fork
        begin
          traffic(vf1, sq, 40, 12, 8);
          running--;
        end
        begin
          traffic(vf2, sq, 40, 12, 8);
          running--;
        end
      join_none
    end
    while (running != 0) @(posedge vif.clk);
    $display("[%0d] %s: %0d primary queues up to identifier %0d and %0d queues of VFs 1 and 2 done",
             model.cycle, cfg.test_name, $size(qids), QidEnd - 1, 2 * (VfVq - 1));
    fw.check_pool(hn_pkg::RSC_VQ, cfg.vq_flex);
    fw.check_pool(hn_pkg::RSC_VI, cfg.vi_flex);
  endtask
