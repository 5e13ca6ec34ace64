// ============================================================================
// hn_tb_tests_more.svh : MSI-X FLR and primary flexible resource tests
// ============================================================================

  task run_more_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_flr_msix":     test_flr_msix();
      "top_pf_flex":      test_pf_flex();
      "top_pf_flex_wide": test_pf_flex_wide();
      default:            found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // MSI-X table helpers
  // ==========================================================================

  // One table entry read dword by dword and as two qwords
  task check_msix_entry(int unsigned func, int unsigned vector, bit [63:0] exp_addr,
                        bit [31:0] exp_data, bit exp_mask, string when);
    int unsigned        base;
    bit          [63:0] value;
    bit          [31:0] dwords   [4];
    bit          [31:0] expected [4];
    bit          [63:0] exp_low;
    bit          [63:0] exp_high;
    base        = msix_entry_addr(vector);
    expected[0] = exp_addr[31:0];
    expected[1] = exp_addr[63:32];
    expected[2] = exp_data;
    expected[3] = 32'(exp_mask) << hn_regs_pkg::MSIX_VCTRL_MASK_BIT;
    exp_low     = {expected[1], expected[0]};
    exp_high    = {expected[3], expected[2]};
    mmio.read(func, 1, base + hn_regs_pkg::MSIX_ADDR_LO, value);
    dwords[0] = value[31:0];
    mmio.read(func, 1, base + hn_regs_pkg::MSIX_ADDR_HI, value);
    dwords[1] = value[31:0];
    mmio.read(func, 1, base + hn_regs_pkg::MSIX_DATA, value);
    dwords[2] = value[31:0];
    mmio.read(func, 1, base + hn_regs_pkg::MSIX_VCTRL, value);
    dwords[3] = value[31:0];
    foreach (dwords[i]) begin
      if (dwords[i] != expected[i]) begin
        model.fail($sformatf(
                   "%s: MSI-X entry %0d of function %0d dword %0d reads %h, expected %h",
                   when,
                   vector,
                   func,
                   i,
                   dwords[i],
                   expected[i]
                   ));
      end
    end

    // Same entry through 64-bit accesses
    mmio.read(func, 1, base + hn_regs_pkg::MSIX_ADDR_LO, value, 8);
    if (value != exp_low) begin
      model.fail($sformatf(
                 "%s: MSI-X entry %0d of function %0d address qword reads %h, expected %h",
                 when,
                 vector,
                 func,
                 value,
                 exp_low
                 ));
    end
    mmio.read(func, 1, base + hn_regs_pkg::MSIX_DATA, value, 8);
    if (value != exp_high) begin
      model.fail($sformatf(
                 "%s: MSI-X entry %0d of function %0d data qword reads %h, expected %h",
                 when,
                 vector,
                 func,
                 value,
                 exp_high
                 ));
    end
  endtask

  function int unsigned msix_entry_addr(int unsigned vector);
    return 32'(hn_regs_pkg::MSIX_TABLE_BASE) + hn_regs_pkg::MSIX_ENTRY_SIZE * vector;
  endfunction

  task read_pba(int unsigned func, output bit [63:0] pba);
    mmio.read(func, 1, 32'(hn_regs_pkg::MSIX_PBA_BASE), pba, 8);
  endtask

  task set_vector_mask(int unsigned func, int unsigned vector, bit mask);
    bit [63:0] value;
    value = 64'(mask) << hn_regs_pkg::MSIX_VCTRL_MASK_BIT;
    mmio.write(func, 1, msix_entry_addr(vector) + hn_regs_pkg::MSIX_VCTRL, value);
    mmio.wait_writes();
  endtask

  // ==========================================================================
  // FLR of the MSI-X table
  // ==========================================================================

  // Programmed and pending vectors of VF 1 return to their reset state at its FLR
  task test_flr_msix();
    localparam int unsigned VfVectors = 4;
    hn_tb_host          pf;
    hn_tb_host          vf;
    bit          [63:0] pba;
    int unsigned        cycles;
    fw.assign_vf(1, 4, VfVectors);
    pf = host_of(0);
    vf = host_of(1);
    pf.enable();
    pf.create_cq(1, 16, 1, 1);
    pf.create_sq(1, 16, 1);
    vf.enable();
    vf.create_cq(1, 16, 1, 1);
    vf.create_sq(1, 16, 1);
    vf.create_cq(2, 16, 2, 1);
    vf.create_sq(2, 16, 2);
    vf.program_vector(3);
    io_one(pf, 1, 8'h02, 2048, 0);
    io_one(vf, 1, 8'h02, 2048, 0);
    io_one(vf, 2, 8'h01, 2048, 64);

    // Every vector of VF 1 holds its programmed entry
    model.step = "MSI-X table of function 1 before FLR";
    for (int unsigned v = 0; v < VfVectors; v++) begin
      check_msix_entry(1, v, hn_tb_model::msix_addr(1, v), hn_tb_model::msix_data(1, v), 0,
                       "before FLR");
    end

    // Pending bits on vectors 1 and 2, vectors 0 and 3 left unmasked
    model.step = "pending vectors of function 1";
    set_vector_mask(1, 1, 1);
    set_vector_mask(1, 2, 1);
    io_one(vf, 1, 8'h01, 1024, 0);
    io_one(vf, 2, 8'h02, 1024, 0);
    repeat (200) @(posedge vif.clk);
    read_pba(1, pba);
    if (pba[VfVectors-1:0] != 4'b0110) begin
      model.fail($sformatf("PBA of function 1 reads %h with events on masked vectors 1 and 2", pba
                 ));
    end
    check_msix_entry(1, 1, hn_tb_model::msix_addr(1, 1), hn_tb_model::msix_data(1, 1), 1, "masked");
    check_msix_entry(1, 2, hn_tb_model::msix_addr(1, 2), hn_tb_model::msix_data(1, 2), 1, "masked");

    // Pending bit on vector 1 of the primary
    model.step = "pending vector of function 0";
    set_vector_mask(0, 1, 1);
    io_one(pf, 1, 8'h01, 1024, 0);
    repeat (200) @(posedge vif.clk);
    read_pba(0, pba);
    if (pba != 64'h2) begin
      model.fail($sformatf("PBA of function 0 reads %h with an event on masked vector 1", pba));
    end

    // FLR of VF 1
    vf.alive = 0;
    model.fence(1);
    flr(1, cycles);
    $display("[%0d] FLR of function 1 took %0d cycles", model.cycle, cycles);
    check_quiet(1, "FLR");
    forget_function(1);

    // Entries masked with address and data 0, no pending bit
    model.step = "MSI-X table of function 1 after FLR";
    for (int unsigned v = 0; v < VfVectors; v++) begin
      check_msix_entry(1, v, 64'h0, 32'h0, 1, "after FLR");
    end
    check_msix_entry(1, VfVectors, 64'h0, 32'h0, 0, "vector beyond the VI count after FLR");
    read_pba(1, pba);
    if (pba != 0) model.fail($sformatf("PBA of function 1 reads %h after its FLR", pba));

    // The primary's table and PBA are untouched
    model.step = "MSI-X table of function 0 after FLR of function 1";
    check_msix_entry(0, 0, hn_tb_model::msix_addr(0, 0), hn_tb_model::msix_data(0, 0), 0,
                     "after FLR of function 1");
    check_msix_entry(0, 1, hn_tb_model::msix_addr(0, 1), hn_tb_model::msix_data(0, 1), 1,
                     "after FLR of function 1");
    read_pba(0, pba);
    if (pba != 64'h2) begin
      model.fail($sformatf("PBA of function 0 reads %h after FLR of function 1", pba));
    end

    // The held message of the primary goes out once on unmask
    set_vector_mask(0, 1, 0);
    repeat (200) @(posedge vif.clk);
    read_pba(0, pba);
    if (pba != 0) model.fail($sformatf("PBA of function 0 reads %h after unmasking vector 1", pba));

    // Both functions run again with interrupts checked by the scoreboard
    vf = host_of(1);
    vf.enable();
    vf.create_cq(1, 16, 1, 1);
    vf.create_sq(1, 16, 1);
    fork
      traffic(pf, 1, 30, 8, 8);
      traffic(vf, 1, 30, 8, 8);
    join
  endtask

  // ==========================================================================
  // Primary flexible resources
  // ==========================================================================

  function int unsigned rsc_count(bit [31:0] data);
    return int'(data[hn_regs_pkg::RSC_DATA_COUNT_LSB+:hn_regs_pkg::RSC_DATA_FIELD_W]);
  endfunction

  // I/O queues 2 to 5 of the primary on restored flexible VQ and VI resources
  task test_pf_flex();
    localparam int unsigned FlexCount = 4;
    localparam int unsigned FirstFlex = 2;
    hn_tb_host              pf;
    bit              [31:0] data;
    int unsigned            pool_vq;
    int unsigned            pool_vi;
    int unsigned            count;
    longint unsigned        key;
    query(hn_pkg::RSC_QUERY_POOL, 0, hn_pkg::RSC_VQ, 0, data);
    pool_vq = rsc_count(data);
    query(hn_pkg::RSC_QUERY_POOL, 0, hn_pkg::RSC_VI, 0, data);
    pool_vi = rsc_count(data);

    // Restore before the first enable
    model.step = "primary restore of VQ and VI resources";
    fw.rsc_expect(hn_pkg::RSC_PRIMARY_RESTORE, 0, hn_pkg::RSC_VQ, FlexCount, hn_pkg::RSC_OK);
    fw.rsc_expect(hn_pkg::RSC_PRIMARY_RESTORE, 0, hn_pkg::RSC_VI, FlexCount, hn_pkg::RSC_OK);
    query(hn_pkg::RSC_QUERY_FUNC, 0, hn_pkg::RSC_VQ, 0, data);
    if (rsc_count(data) != FlexCount || data[hn_regs_pkg::RSC_DATA_PEND_BIT]) begin
      model.fail($sformatf("primary VQ query reads %h after a restore of %0d", data, FlexCount));
    end
    query(hn_pkg::RSC_QUERY_FUNC, 0, hn_pkg::RSC_VI, 0, data);
    if (rsc_count(data) != FlexCount || data[hn_regs_pkg::RSC_DATA_PEND_BIT]) begin
      model.fail($sformatf("primary VI query reads %h after a restore of %0d", data, FlexCount));
    end
    query(hn_pkg::RSC_QUERY_POOL, 0, hn_pkg::RSC_VQ, 0, data);
    count = rsc_count(data);
    if (count != pool_vq - FlexCount) begin
      model.fail($sformatf(
                 "VQ pool holds %0d after a restore of %0d from %0d", count, FlexCount, pool_vq));
    end
    query(hn_pkg::RSC_QUERY_POOL, 0, hn_pkg::RSC_VI, 0, data);
    count = rsc_count(data);
    if (count != pool_vi - FlexCount) begin
      model.fail($sformatf(
                 "VI pool holds %0d after a restore of %0d from %0d", count, FlexCount, pool_vi));
    end

    // Queue pairs on flexible identifiers, each CQ on its own flexible vector
    pf = host_of(0);
    pf.enable();
    model.step = "primary queues on flexible resources";
    pf.create_cq(FirstFlex + FlexCount, 16, FirstFlex, 1, 3'h1, hn_pkg::SC_INVALID_QID);
    pf.create_cq(FirstFlex + FlexCount - 1, 16, FirstFlex + FlexCount, 1, 3'h1,
                 hn_pkg::SC_INVALID_IV);
    for (int unsigned q = FirstFlex; q < FirstFlex + FlexCount; q++) begin
      pf.create_cq(q, 32, q, 1);
      pf.create_sq(q, 32, q);
    end
    pf.create_sq(FirstFlex + FlexCount, 16, FirstFlex, 0, 3'h1, hn_pkg::SC_INVALID_QID);

    // Flexible vectors read back as programmed
    for (int unsigned v = FirstFlex; v < FirstFlex + FlexCount; v++) begin
      check_msix_entry(0, v, hn_tb_model::msix_addr(0, v), hn_tb_model::msix_data(0, v), 0,
                       "flexible vector");
    end

    // Every PRP form on every flexible queue, then random traffic on all of them
    for (int unsigned q = FirstFlex; q < FirstFlex + FlexCount; q++) begin
      io_one(pf, q, 8'h02, 4096 * (q - 1) + 512, 4 * (1 + $urandom % 1000));
      io_one(pf, q, 8'h01, 4096 * (q - 1) + 1024, 4 * (1 + $urandom % 1000));
    end
    fork
      traffic(pf, 2, 60, 16, 16);
      traffic(pf, 3, 60, 16, 8);
      traffic(pf, 4, 60, 16, 24);
      traffic(pf, 5, 60, 16, 4);
    join

    // Every flexible vector raised messages
    drain();
    for (int unsigned v = FirstFlex; v < FirstFlex + FlexCount; v++) begin
      key = hn_tb_model::q_key(0, v);
      if (!model.msg_count.exists(key) || model.msg_count[key] == 0) begin
        model.fail($sformatf("no MSI-X message on flexible vector %0d of the primary", v));
      end
    end
    fw.check_pool(hn_pkg::RSC_VQ, cfg.vq_flex);
    fw.check_pool(hn_pkg::RSC_VI, cfg.vi_flex);
  endtask

  // Primary I/O queues above 64 on a restore of 70 flexible VQ resources
  task test_pf_flex_wide();
    localparam int unsigned FlexVq = 70;
    localparam int unsigned FlexVi = 6;
    localparam int unsigned QidEnd = hn_pkg::PF_PRIV_VQ + FlexVq;
    localparam int unsigned VecEnd = hn_pkg::PF_PRIV_VI + FlexVi;
    int unsigned            qids    [4] = '{3, 66, 68, 71};
    int unsigned            vectors [4] = '{2, 3, 5, 7};
    hn_tb_host              pf;
    bit              [31:0] data;
    int unsigned            pool_vq;
    int unsigned            pool_vi;
    longint unsigned        key;
    query(hn_pkg::RSC_QUERY_POOL, 0, hn_pkg::RSC_VQ, 0, data);
    pool_vq = rsc_count(data);
    query(hn_pkg::RSC_QUERY_POOL, 0, hn_pkg::RSC_VI, 0, data);
    pool_vi = rsc_count(data);

    // Restore before the first enable
    model.step = "primary restore of 70 VQ and 6 VI resources";
    fw.rsc_expect(hn_pkg::RSC_PRIMARY_RESTORE, 0, hn_pkg::RSC_VQ, FlexVq, hn_pkg::RSC_OK);
    fw.rsc_expect(hn_pkg::RSC_PRIMARY_RESTORE, 0, hn_pkg::RSC_VI, FlexVi, hn_pkg::RSC_OK);
    query(hn_pkg::RSC_QUERY_FUNC, 0, hn_pkg::RSC_VQ, 0, data);
    if (rsc_count(data) != FlexVq || data[hn_regs_pkg::RSC_DATA_PEND_BIT]) begin
      model.fail($sformatf("primary VQ query reads %h after a restore of %0d", data, FlexVq));
    end
    query(hn_pkg::RSC_QUERY_FUNC, 0, hn_pkg::RSC_VI, 0, data);
    if (rsc_count(data) != FlexVi || data[hn_regs_pkg::RSC_DATA_PEND_BIT]) begin
      model.fail($sformatf("primary VI query reads %h after a restore of %0d", data, FlexVi));
    end
    query(hn_pkg::RSC_QUERY_POOL, 0, hn_pkg::RSC_VQ, 0, data);
    if (rsc_count(data) != pool_vq - FlexVq) begin
      model.fail($sformatf(
                 "VQ pool holds %0d after a restore of %0d from %0d",
                 rsc_count(data),
                 FlexVq,
                 pool_vq
                 ));
    end
    query(hn_pkg::RSC_QUERY_POOL, 0, hn_pkg::RSC_VI, 0, data);
    if (rsc_count(data) != pool_vi - FlexVi) begin
      model.fail($sformatf(
                 "VI pool holds %0d after a restore of %0d from %0d",
                 rsc_count(data),
                 FlexVi,
                 pool_vi
                 ));
    end

    // Identifiers and vectors past the counts are refused
    pf = host_of(0);
    pf.enable();
    model.step = "primary queues above identifier 64";
    pf.create_cq(QidEnd, 16, 2, 1, 3'h1, hn_pkg::SC_INVALID_QID);
    pf.create_cq(QidEnd + 28, 16, 2, 1, 3'h1, hn_pkg::SC_INVALID_QID);
    pf.create_cq(QidEnd - 1, 16, VecEnd, 1, 3'h1, hn_pkg::SC_INVALID_IV);

    // Queue pairs, each CQ on its own flexible vector
    foreach (qids[i]) begin
      pf.create_cq(qids[i], 32, vectors[i], 1);
      pf.create_sq(qids[i], 32, qids[i]);
    end
    pf.create_sq(QidEnd, 16, qids[3], 0, 3'h1, hn_pkg::SC_INVALID_QID);
    pf.create_sq(QidEnd + 1, 16, qids[0], 0, 3'h1, hn_pkg::SC_INVALID_QID);
    foreach (vectors[i]) begin
      check_msix_entry(0, vectors[i], hn_tb_model::msix_addr(0, vectors[i]),
                       hn_tb_model::msix_data(0, vectors[i]), 0, "flexible vector");
    end

    // One read and one write per queue, then random traffic on all of them
    foreach (qids[i]) begin
      io_one(pf, qids[i], 8'h02, 4096 * (i + 1) + 512, 4 * (1 + $urandom % 1000));
      io_one(pf, qids[i], 8'h01, 4096 * (i + 1) + 1024, 4 * (1 + $urandom % 1000));
    end
    fork
      traffic(pf, qids[0], 40, 16, 16);
      traffic(pf, qids[1], 40, 16, 8);
      traffic(pf, qids[2], 40, 16, 24);
      traffic(pf, qids[3], 40, 16, 4);
    join

    // Every CQ vector raised messages
    drain();
    foreach (vectors[i]) begin
      key = hn_tb_model::q_key(0, vectors[i]);
      if (!model.msg_count.exists(key) || model.msg_count[key] == 0) begin
        model.fail($sformatf("no MSI-X message on flexible vector %0d of the primary", vectors[i]));
      end
    end
    fw.check_pool(hn_pkg::RSC_VQ, cfg.vq_flex);
    fw.check_pool(hn_pkg::RSC_VI, cfg.vi_flex);
  endtask
