// ============================================================================
// hn_tb_mmio.svh : BAR access master for the host slave port
// ============================================================================

class hn_tb_mmio;

  virtual hn_tb_if       vif;
  hn_tb_model            model;
  semaphore              lock;
  int unsigned           writes_open;
  bit              [7:0] next_id;
  int unsigned           resets;
  bit                    in_flight;
  event                  write_start;
  int unsigned           write_addr;

  function new(virtual hn_tb_if vif, hn_tb_model model);
    this.vif   = vif;
    this.model = model;
    lock       = new(1);
    resets     = 0;
    in_flight  = 0;
  endfunction

  // The caller holds the lock, so no access of this class is cut in half
  function void reset();
    if (in_flight) model.fail("block reset with a host slave access in flight");
    in_flight = 0;
    resets++;
    writes_open = 0;
    vif.s_awvalid <= 1'b0;
    vif.s_wvalid  <= 1'b0;
    vif.s_arvalid <= 1'b0;
    vif.s_bready  <= 1'b1;
    vif.s_rready  <= 1'b1;
    vif.s_awid    <= '0;
    vif.s_awaddr  <= '0;
    vif.s_awlen   <= '0;
    vif.s_awsize  <= '0;
    vif.s_awburst <= 2'b01;
    vif.s_awuser  <= '0;
    vif.s_wdata   <= '0;
    vif.s_wstrb   <= '0;
    vif.s_wlast   <= 1'b0;
    vif.s_arid    <= '0;
    vif.s_araddr  <= '0;
    vif.s_arlen   <= '0;
    vif.s_arsize  <= '0;
    vif.s_arburst <= 2'b01;
    vif.s_aruser  <= '0;
  endfunction

  // Counts B responses of posted writes
  task run();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n && vif.s_bvalid && vif.s_bready) begin
        if (writes_open == 0) model.fail("host slave B response with no write open");
        else writes_open--;
        if (vif.s_bresp != 2'b00) begin
          model.fail($sformatf("host slave write answered with response %0d", vif.s_bresp));
        end
      end
    end
  endtask

  // Posted write of 4 or 8 bytes; returns after AW and W are accepted
  task write(int func, bit bar, int unsigned addr, bit [63:0] data, int unsigned bytes = 4);
    bit aw_done;
    bit w_done;
    int unsigned waited;
    int unsigned lane;
    int unsigned issued;
    issued = resets;
    lock.get();

    // A block reset drops an access that was still waiting for the slave
    if (resets != issued) begin
      lock.put();
      return;
    end
    lane = addr % 32;
    @(posedge vif.clk);
    in_flight  = 1;
    write_addr = addr;
    ->write_start;
    vif.s_awvalid <= 1'b1;
    vif.s_awid    <= next_id;
    vif.s_awaddr  <= hn_pkg::S_ADDR_W'(addr);
    vif.s_awlen   <= 8'd0;
    vif.s_awsize  <= (bytes == 8) ? 3'd3 : 3'd2;
    vif.s_awburst <= 2'b01;
    vif.s_awuser  <= {bar, hn_pkg::FUNC_W'(func)};
    vif.s_wvalid  <= 1'b1;
    vif.s_wdata   <= hn_pkg::DATA_W'(data) << (8 * lane);
    vif.s_wstrb   <= ((bytes == 8) ? 32'hff : 32'hf) << lane;
    vif.s_wlast   <= 1'b1;
    next_id++;
    writes_open++;
    aw_done = 0;
    w_done  = 0;
    waited  = 0;
    while (!(aw_done && w_done)) begin
      @(posedge vif.clk);
      if (++waited > 20000) model.fatal($sformatf("host slave never takes the write to %h", addr));
      if (vif.s_awvalid && vif.s_awready) begin
        aw_done = 1;
        vif.s_awvalid <= 1'b0;
      end
      if (vif.s_wvalid && vif.s_wready) begin
        w_done = 1;
        vif.s_wvalid <= 1'b0;
      end
    end
    in_flight = 0;
    lock.put();
  endtask

  // 32-bit register writes with AW and W streamed, one a cycle when ready allows
  task write_stream(int unsigned funcs[$], int unsigned addrs[$], bit [31:0] values[$]);
    int unsigned aw_next;
    int unsigned w_next;
    int unsigned issued;
    issued = resets;
    lock.get();
    if (resets != issued) begin
      lock.put();
      return;
    end
    aw_next = 0;
    w_next  = 0;
    @(posedge vif.clk);
    in_flight = 1;
    while (aw_next < addrs.size() || w_next < addrs.size()) begin
      if (vif.s_awvalid && vif.s_awready) begin
        aw_next++;
        writes_open++;
      end
      if (vif.s_wvalid && vif.s_wready) w_next++;
      if (aw_next < addrs.size()) begin
        vif.s_awvalid <= 1'b1;
        vif.s_awid    <= next_id;
        vif.s_awaddr  <= hn_pkg::S_ADDR_W'(addrs[aw_next]);
        vif.s_awlen   <= 8'd0;
        vif.s_awsize  <= 3'd2;
        vif.s_awburst <= 2'b01;
        vif.s_awuser  <= {1'b0, hn_pkg::FUNC_W'(funcs[aw_next])};
      end else begin
        vif.s_awvalid <= 1'b0;
      end
      if (w_next < addrs.size()) begin
        vif.s_wvalid <= 1'b1;
        vif.s_wdata  <= hn_pkg::DATA_W'(values[w_next]) << (8 * (addrs[w_next] % 32));
        vif.s_wstrb  <= 32'hf << (addrs[w_next] % 32);
        vif.s_wlast  <= 1'b1;
      end else begin
        vif.s_wvalid <= 1'b0;
      end
      if (aw_next < addrs.size() || w_next < addrs.size()) @(posedge vif.clk);
    end
    in_flight = 0;
    lock.put();
  endtask

  task wait_writes();
    while (writes_open != 0) @(posedge vif.clk);
  endtask

  task read(int func, bit bar, int unsigned addr, output bit [63:0] data,
            input int unsigned bytes = 4);
    bit [255:0] beat;
    int unsigned lane;
    int unsigned waited;
    int unsigned issued;
    issued = resets;
    wait_writes();
    lock.get();
    if (resets != issued) begin
      data = '0;
      lock.put();
      return;
    end
    lane = addr % 32;
    @(posedge vif.clk);
    in_flight = 1;
    vif.s_arvalid <= 1'b1;
    vif.s_arid    <= next_id;
    vif.s_araddr  <= hn_pkg::S_ADDR_W'(addr);
    vif.s_arlen   <= 8'd0;
    vif.s_arsize  <= (bytes == 8) ? 3'd3 : 3'd2;
    vif.s_arburst <= 2'b01;
    vif.s_aruser  <= {bar, hn_pkg::FUNC_W'(func)};
    next_id++;
    waited = 0;
    do begin
      @(posedge vif.clk);
      if (++waited > 20000) model.fatal($sformatf("host slave never takes the read of %h", addr));
    end while (!vif.s_arready);
    vif.s_arvalid <= 1'b0;
    while (!vif.s_rvalid) begin
      @(posedge vif.clk);
      if (++waited > 40000) model.fatal($sformatf("host slave never answers the read of %h", addr));
    end
    if (vif.s_rresp != 2'b00)
      model.fail($sformatf("host slave read of %h answered %0d", addr, vif.s_rresp));
    if (!vif.s_rlast) model.fail("host slave single-beat read without RLAST");
    beat = vif.s_rdata;
    data = beat[8*lane+:64];
    if (bytes == 4) data[63:32] = '0;
    in_flight = 0;
    lock.put();
  endtask

  function bit idle();
    return writes_open == 0;
  endfunction

endclass

// ============================================================================
// MSI-X message sink
// ============================================================================

class hn_tb_msix_sink;

  virtual hn_tb_if vif;
  hn_tb_cfg        cfg;
  hn_tb_model      model;
  longint unsigned messages;

  function new(virtual hn_tb_if vif, hn_tb_cfg cfg, hn_tb_model model);
    this.vif   = vif;
    this.cfg   = cfg;
    this.model = model;
  endfunction

  function void reset();
    vif.msix_ready <= 1'b0;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.msix_ready <= 1'b0;
        continue;
      end
      if (vif.msix_valid && vif.msix_ready) begin
        messages++;
        model.msix_message(vif.msix_func, vif.msix_addr, vif.msix_data);
        model.progress();
      end
      vif.msix_ready <= ($urandom % 100) < cfg.msix_ready_pct;
    end
  endtask

endclass
