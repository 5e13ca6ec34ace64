// ============================================================================
// hn_tb_tests_regs.svh : reset values at the offsets of hn_regs.h
// ============================================================================

  int unsigned regs_checked;

  task run_regs_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "top_regs": test_regs();
      default:    found = 1'b0;
    endcase
  endtask

  // ==========================================================================
  // Header access
  // ==========================================================================

  function longint unsigned header(string name);
    int     found;
    longint value;
    value = hn_regs_value(name, found);
    if (found == 0) model.fail($sformatf("hn_regs.h gives no value for %s", name));
    return value;
  endfunction

  // The offset of the specification is checked first, then the reset value through the RTL
  task check_fw_reg(string name, longint unsigned spec_offset, bit [31:0] expected,
                    bit [31:0] mask = '1);
    bit [31:0] value;
    bit        error;
    longint unsigned offset;
    offset = header(name);
    if (offset != spec_offset)
      model.fail($sformatf("%s is %h in hn_regs.h, %h in the specification", name, offset,
                           spec_offset));
    fw.apb(0, hn_regs_pkg::fw_addr_t'(offset), 32'h0, value, error);
    regs_checked++;
    if (error) model.fail($sformatf("%s at %h: read answered PSLVERR", name, offset));
    else if ((value & mask) !== (expected & mask))
      model.fail($sformatf("%s at %h reads %h under mask %h, reset value %h", name, offset,
                           value & mask, mask, expected & mask));
  endtask

  task check_host_reg(int unsigned func, bit bar, string name, longint unsigned spec_offset,
                      longint unsigned offset_add, bit [63:0] expected, int unsigned bytes = 4);
    bit [63:0] value;
    longint unsigned offset;
    offset = header(name) + offset_add;
    if (offset != spec_offset)
      model.fail($sformatf("%s + %0d is %h in hn_regs.h, %h in the specification", name,
                           offset_add, offset, spec_offset));
    mmio.read(func, bar, offset, value, bytes);
    regs_checked++;
    if (value !== expected)
      model.fail($sformatf("function %0d %s BAR: %s + %0d at %h reads %h, reset value %h", func,
                           bar ? "MSI-X" : "register", name, offset_add, offset, value, expected));
  endtask

  // ==========================================================================
  // Reset values
  // ==========================================================================

  task test_regs();
    int unsigned slots;
    bit   [63:0] cap;
    bit   [31:0] above;
    int unsigned last;
    int unsigned stride;

    // Values of the two builds
    slots = (cfg.num_func == 64) ? 514 : 130;
    last  = cfg.num_func - 1;

    // Firmware init writes FW_IRQ_ENABLE, so start again from block reset
    model.step = "block reset before the register reads";
    block_reset();
    regs_checked = 0;

    // Header constants against the values of the specification
    if (header("HN_CAP_VALUE") != 64'h0000_0020_1403_0FFF)
      model.fail($sformatf("HN_CAP_VALUE is %h", header("HN_CAP_VALUE")));
    if (header("HN_VS_VALUE") != 32'h0001_0300)
      model.fail($sformatf("HN_VS_VALUE is %h", header("HN_VS_VALUE")));
    if (header("HN_FW_ID_VALUE") != 32'h484E_4645)
      model.fail($sformatf("HN_FW_ID_VALUE is %h", header("HN_FW_ID_VALUE")));
    if (header("HN_FW_VERSION_VALUE") != 32'h0001_0000)
      model.fail($sformatf("HN_FW_VERSION_VALUE is %h", header("HN_FW_VERSION_VALUE")));

    // Firmware registers
    model.step = "firmware register reset values";
    check_fw_reg("HN_FW_ID", 12'h000, 32'h484E_4645);
    check_fw_reg("HN_FW_VERSION", 12'h004, 32'h0001_0000);
    check_fw_reg("HN_FW_NUM_FUNC", 12'h008, cfg.num_func);
    check_fw_reg("HN_FW_NUM_VQ", 12'h00C, slots);
    check_fw_reg("HN_FW_NUM_VI", 12'h010, slots);
    check_fw_reg("HN_FW_NUM_TAGS", 12'h014, (cfg.num_func == 64) ? 1024 : 256);
    check_fw_reg("HN_FW_DEPTHS", 12'h018, 32'h0002_4020);
    check_fw_reg("HN_FW_IRQ_STATUS", 12'h040, 32'h0);
    check_fw_reg("HN_FW_IRQ_ENABLE", 12'h044, 32'h0);
    check_fw_reg("HN_FW_MBOX_STATUS", 12'h080, 32'h0);
    check_fw_reg("HN_FW_MBOX_HEAD", 12'h084, 32'h0);
    check_fw_reg("HN_FW_MBOX_POP", 12'h088, 32'h0);
    for (int d = 0; d < 16; d++) check_fw_reg($sformatf("HN_FW_MBOX_SQE(%0d)", d), 12'h0C0 + 4 * d, 32'h0);
    check_fw_reg("HN_FW_CPL_TAG", 12'h100, 32'h0);
    check_fw_reg("HN_FW_CPL_DW0", 12'h104, 32'h0);
    check_fw_reg("HN_FW_CPL_STATUS", 12'h108, 32'h0);
    check_fw_reg("HN_FW_XFER_TAG", 12'h140, 32'h0);
    check_fw_reg("HN_FW_XFER_HANDLE", 12'h144, 32'h0);
    check_fw_reg("HN_FW_XFER_OFFSET", 12'h148, 32'h0);
    check_fw_reg("HN_FW_XFER_LEN", 12'h14C, 32'h0);
    check_fw_reg("HN_FW_XFER_TOTAL", 12'h150, 32'h0);
    check_fw_reg("HN_FW_XFER_GO", 12'h154, 32'h0);
    check_fw_reg("HN_FW_XFER_STATUS", 12'h158, 32'h0);
    check_fw_reg("HN_FW_ABORT", 12'h180, 32'h0);
    check_fw_reg("HN_FW_RSC_CMD", 12'h1C0, 32'h0);
    check_fw_reg("HN_FW_RSC_GO", 12'h1C4, 32'h0);
    check_fw_reg("HN_FW_RSC_STATUS", 12'h1C8, 32'h0);
    check_fw_reg("HN_FW_QCMD_TAG", 12'h200, 32'h0);
    check_fw_reg("HN_FW_QCMD_OP", 12'h204, 32'h0);
    check_fw_reg("HN_FW_QCMD_BASE_LO", 12'h208, 32'h0);
    check_fw_reg("HN_FW_QCMD_BASE_HI", 12'h20C, 32'h0);
    check_fw_reg("HN_FW_QCMD_SIZE", 12'h210, 32'h0);
    check_fw_reg("HN_FW_QCMD_ATTR", 12'h214, 32'h0);
    check_fw_reg("HN_FW_QCMD_GO", 12'h218, 32'h0);
    check_fw_reg("HN_FW_QCMD_STATUS", 12'h21C, 32'h0);
    check_fw_reg("HN_FW_FUNC_SEL", 12'h240, 32'h0);
    check_fw_reg("HN_FW_ARB_CFG", 12'h244, (32'd3 << 8) | 32'd1);
    check_fw_reg("HN_FW_ARB_PRIO", 12'h248, 32'h0);
    check_fw_reg("HN_FW_TAG_LIMIT", 12'h24C, (cfg.num_func == 64) ? 1024 : 256);
    check_fw_reg("HN_FW_COAL_CFG", 12'h250, 32'h0);
    check_fw_reg("HN_FW_PS_SET", 12'h254, 32'h0);
    check_fw_reg("HN_FW_CFG_APPLY", 12'h258, 32'h0);
    check_fw_reg("HN_FW_COAL_VEC", 12'h260, 32'h0);
    check_fw_reg("HN_FW_PARK_CAP", 12'h264, (cfg.num_func == 64) ? 256 : 64);
    check_fw_reg("HN_FW_TIMEOUT", 12'h280, 32'h0);
    check_fw_reg("HN_FW_PWR_IDLE", 12'h284, 32'd64);
    check_fw_reg("HN_FW_PWR_APST", 12'h288, 32'h0);
    check_fw_reg("HN_FW_SHN_ACK", 12'h28C, 32'h0);
    check_fw_reg("HN_FW_SLOT_LIMIT", 12'h2A0, 32'h0018_0408);
    if (header("HN_SLOT_LIMIT_RESET") != 64'h0018_0408)
      model.fail("HN_SLOT_LIMIT_RESET of hn_regs.h differs from the specification");
    check_fw_reg("HN_FW_EVT_STATUS", 12'h2C0, 32'h0);
    check_fw_reg("HN_FW_EVT_HEAD", 12'h2C4, 32'h0, 32'h0000_0080);
    check_fw_reg("HN_FW_EVT_POP", 12'h2C8, 32'h0);
    check_fw_reg("HN_FW_EVT_ACK", 12'h2CC, 32'h0);

    // The online bit of the primary has no reset value, so it is masked
    check_fw_reg("HN_FW_FUNC_STATE", 12'h25C, 32'h0, 32'hFFFF_FFFE);
    check_fw_reg("HN_FW_ONLINE_LO", 12'h290, 32'h0, 32'hFFFF_FFFE);
    check_fw_reg("HN_FW_ONLINE_HI", 12'h294, 32'h0);
    check_fw_reg("HN_FW_RDY_LO", 12'h298, 32'h0);
    check_fw_reg("HN_FW_RDY_HI", 12'h29C, 32'h0);

    // Register BAR of the primary and of the last secondary
    model.step = "register BAR reset values";
    stride = 4 << cfg.dstrd;
    cap = 64'h0000_0020_1403_0FFF | (64'(cfg.dstrd) << 32);
    for (int k = 0; k < 2; k++) begin
      int unsigned func;
      func = k ? last : 0;
      check_host_reg(func, 0, "HN_REG_CAP", 16'h0000, 0, cap, 8);
      check_host_reg(func, 0, "HN_REG_VS", 16'h0008, 0, 64'h0001_0300);
      check_host_reg(func, 0, "HN_REG_INTMS", 16'h000C, 0, 64'h0);
      check_host_reg(func, 0, "HN_REG_INTMC", 16'h0010, 0, 64'h0);
      check_host_reg(func, 0, "HN_REG_CC", 16'h0014, 0, 64'h0);
      check_host_reg(func, 0, "HN_REG_CSTS", 16'h001C, 0, 64'h0);
      check_host_reg(func, 0, "HN_REG_AQA", 16'h0024, 0, 64'h0);
      check_host_reg(func, 0, "HN_REG_ASQ", 16'h0028, 0, 64'h0, 8);
      check_host_reg(func, 0, "HN_REG_ACQ", 16'h0030, 0, 64'h0, 8);
      check_host_reg(func, 0, "HN_SQ_TAIL_DB(0)", 16'h1000, 0, 64'h0);
      check_host_reg(func, 0, "HN_CQ_HEAD_DB(0)", 16'h1000 + stride, 0, 64'h0);
      check_host_reg(func, 0, "HN_SQ_TAIL_DB(1)", 16'h1000 + 2 * stride, 0, 64'h0);
      check_host_reg(func, 0, "HN_CQ_HEAD_DB(1)", 16'h1000 + 3 * stride, 0, 64'h0);
    end

    // MSI-X BAR: the primary's two private vectors, masked with address and data 0
    model.step = "MSI-X BAR reset values";
    for (int v = 0; v < 2; v++) begin
      string entry;
      entry = $sformatf("HN_MSIX_ENTRY(%0d)", v);
      check_host_reg(0, 1, entry, 16 * v, header("HN_MSIX_ADDR_LO"), 64'h0);
      check_host_reg(0, 1, entry, 16 * v + 4, header("HN_MSIX_ADDR_HI"), 64'h0);
      check_host_reg(0, 1, entry, 16 * v + 8, header("HN_MSIX_DATA"), 64'h0);
      check_host_reg(0, 1, entry, 16 * v + 12, header("HN_MSIX_VCTRL"), 64'h1);
    end
    if (header("HN_MSIX_VCTRL_MASK") != 64'h1)
      model.fail($sformatf("HN_MSIX_VCTRL_MASK is %h", header("HN_MSIX_VCTRL_MASK")));
    check_host_reg(0, 1, "HN_MSIX_PBA_QW(0)", 16'h4000, 0, 64'h0, 8);

    // Vectors that are not valid read 0: the primary's third, every one of a secondary
    check_host_reg(0, 1, "HN_MSIX_ENTRY(2)", 16'h002C, header("HN_MSIX_VCTRL"), 64'h0);
    check_host_reg(last, 1, "HN_MSIX_ENTRY(0)", 16'h000C, header("HN_MSIX_VCTRL"), 64'h0);

    $display("[%0d] top_regs: %0d registers read at the offsets of hn_regs.h", model.cycle,
             regs_checked);
  endtask
