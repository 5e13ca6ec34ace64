// ============================================================================
// hn_tb_tests_chain.svh : PRP chain entry offsets
// ============================================================================

  task run_chain_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_prp_chain_offset": test_prp_chain_offset();
      default:                found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Limits
  // ==========================================================================

  localparam int unsigned ChainWait         = 40000;  // cycles for one command
  localparam int unsigned ChainRandomCases  = 8;

  // ==========================================================================
  // Chaining entry with a page offset
  // ==========================================================================

  // Offsets of the chaining entry in the page it points to, 0 being the good control,
  // and PRP2 offsets that leave one, two or four entries on the first list page
  int unsigned chain_offsets[$] = '{'h0, 'h8, 'h100, 'h4, 'hffc, 'h800, 'hff8};
  int unsigned chain_starts [$] = '{'hff8, 'hff0, 'hfe0};

  // PRP1 on a whole page, the first list page from PRP2 to its last entry, which chains to
  // the second list page at the given offset. The entries of the second page start at its
  // offset 0 whatever the chaining entry says.
  task chain_case(hn_tb_host h, bit [7:0] opcode, int unsigned start, int unsigned pages,
                  int unsigned chain_off);
    hn_tb_cmd        cmd;
    hn_tb_region     built;
    hn_tb_region     first;
    hn_tb_region     second;
    longint unsigned prp2;
    longint unsigned walk_pages[$];
    longint unsigned walk_lists[$];
    int unsigned     slots;
    int unsigned     fault_at;
    int unsigned     expect_at;
    bit      [  7:0] sc;
    bit      [  7:0] expect_sc;
    cmd    = h.io_cmd(1, opcode, pages * 4096, PRP_LIST, 0);
    built  = mem.region_of({cmd.sqe_dw[9], cmd.sqe_dw[8]});
    first  = mem.alloc(h.func, 4096, REGION_PRP_LIST, -1, cmd.serial);
    second = mem.alloc(h.func, 4096, REGION_PRP_LIST, -1, cmd.serial);
    slots  = (4096 - start) / 8;
    for (int unsigned s = 0; s + 1 < slots; s++) begin
      mem.wr64(first.base + start + 8 * s, cmd.pages[1+s].base);
    end
    mem.wr64(first.base + 12'hff8, second.base + chain_off);
    for (int unsigned p = slots; p < pages; p++) begin
      mem.wr64(second.base + 8 * (p - slots), cmd.pages[p].base);
    end
    prp2          = first.base + start;
    cmd.sqe_dw[8] = prp2[31:0];
    cmd.sqe_dw[9] = prp2[63:32];
    cmd.prp_walk  = 1;

    // The reference walk fails exactly the data behind the chaining entry
    expect_sc = (chain_off == 0) ? 8'h00 : hn_pkg::SC_PRP_OFFSET_INVALID;
    expect_at = (chain_off == 0) ? pages * 4096 : slots * 4096;
    sc = model.prp_walk(cmd, fault_at, walk_pages, walk_lists);
    if (sc != expect_sc || fault_at != expect_at) begin
      model.fail($sformatf("reference walk of PRP2 %h, chaining entry %h: SC %h at data offset %0d, expected SC %h at %0d",
                           prp2, second.base + chain_off, sc, fault_at, expect_sc, expect_at));
    end

    model.step = $sformatf(
        "function %0d opcode %h of %0d pages, PRP2 at list offset %h, chaining entry %h (offset %h)",
        h.func, opcode, pages, start, second.base + chain_off, chain_off);
    if (cfg.trace) $display("[%0d] %s", model.cycle, model.step);
    h.submit(cmd);
    h.wait_done(cmd, ChainWait);
    h.release_cmd(cmd);
    if (built != null) mem.release_region(built);
    mem.release_region(first);
    mem.release_region(second);
  endtask

  // Every start and offset in both directions, in an order and with page counts drawn
  // from the seed, then random dword offsets
  task test_prp_chain_offset();
    hn_tb_host   h;
    int unsigned only;
    int unsigned cases[$];
    int unsigned start;
    int unsigned slots;
    int unsigned pages;
    int unsigned offset;
    bit          limited;
    h = host_of(0);
    h.enable();
    h.create_cq(1, 32, 1, 1);
    h.create_sq(1, 32, 1);
    io_one(h, 1, 8'h02, 3 * 4096, 0);
    limited = $value$plusargs("HN_CHAIN_OFFSET=%h", only);

    foreach (chain_offsets[o]) begin
      if (limited && chain_offsets[o] != 0 && chain_offsets[o] != only) continue;
      foreach (chain_starts[s]) for (int d = 0; d < 2; d++) cases.push_back(o * 64 + s * 2 + d);
    end
    cases.shuffle();
    foreach (cases[c]) begin
      start = chain_starts[(cases[c] / 2) % 32];
      slots = (4096 - start) / 8;
      pages = slots + 2 + $urandom % (6 - slots);
      chain_case(h, (cases[c] % 2) ? 8'h01 : 8'h02, start, pages, chain_offsets[cases[c] / 64]);
    end

    if (!limited) begin
      for (int n = 0; n < ChainRandomCases; n++) begin
        start  = chain_starts[$urandom % chain_starts.size()];
        slots  = (4096 - start) / 8;
        pages  = slots + 2 + $urandom % (6 - slots);
        offset = 4 * (1 + $urandom % 1023);
        chain_case(h, ($urandom % 2) ? 8'h01 : 8'h02, start, pages, offset);
      end
    end
    $display("[%0d] %s: %0d commands with a chaining entry, %0d with a random offset",
             model.cycle, cfg.test_name, cases.size(), limited ? 0 : ChainRandomCases);
    traffic(h, 1, 20, 8, 8);
  endtask
