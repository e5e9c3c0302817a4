// Register map and access rules

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_regs;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;

  task automatic expect_read(reg_addr_t addr, logic [31:0] expected, string name);
    logic [31:0] data;
    env.reg_read(addr, data);
    void'(expect_true(
        data === expected, $sformatf("%s at %h reads %h, expected %h", name, addr, data, expected)
    ));
  endtask

  task automatic expect_unmapped(reg_addr_t addr);
    logic [31:0] data;
    logic error;
    env.apb_read(addr, data, error);
    void'(expect_true(
        error === 1'b1 && data === '0,
        $sformatf(
            "read of unmapped %h: pslverr %b data %h", addr, error, data)
    ));
    env.apb_write(addr, 32'hFFFF_FFFF, 4'hF, error);
    void'(expect_true(error === 1'b1, $sformatf("write of unmapped %h: pslverr %b", addr, error)));
  endtask

  task automatic reset_values();
    note("reset values");
    expect_read(BUILD, BUILD_VALUE(), "BUILD");
    expect_read(STATUS, 32'h0, "STATUS");
    expect_read(INT_STATUS, 32'h0, "INT_STATUS");
    expect_read(EPOCH, 32'h0, "EPOCH");
    expect_read(FREE_NEAR, 32'h0, "FREE_NEAR");
    expect_read(FREE_FAR, 32'h0, "FREE_FAR");
    expect_read(DFQ_COUNT, 32'h0, "DFQ_COUNT");
    expect_read(EPOCH_PERIOD_LOG2, 32'h16, "EPOCH_PERIOD_LOG2");
    expect_read(QUEUE_STATUS, 32'(TB_CFG.cmd_depth), "QUEUE_STATUS");
    expect_read(CPL, 32'h0, "CPL");
    expect_read(FAULT, 32'h0, "FAULT");
    expect_read(FAULT_INFO_LO, 32'h0, "FAULT_INFO_LO");
    expect_read(FAULT_INFO_HI, 32'h0, "FAULT_INFO_HI");
    expect_read(FAULT_LOST, 32'h0, "FAULT_LOST");
    void'(expect_true(tb.irq === 1'b0, "irq set after reset"));
    for (int index = 0; index < CONFIG_REGS; index++) begin
      expect_read(config_reg(index).addr, config_reg(index).reset_value, config_reg(index).name);
    end
    for (int host = 0; host < HOSTS; host++) begin
      for (int index = 0; index < HOST_REGS; index++) begin
        expect_read(host_config(host, host_reg(index).addr), host_reg(index).reset_value, $sformatf(
                    "%s[%0d]", host_reg(index).name, host));
      end
      for (int extent = 0; extent < int'(TB_CFG.extents); extent++) begin
        for (int index = 0; index < EXTENT_REGS; index++) begin
          expect_read(extent_reg(host, extent, extent_reg_info(index).addr), 32'h0, $sformatf(
                      "%s[%0d][%0d]", extent_reg_info(index).name, host, extent));
        end
      end
      expect_read(host_status(host, HOST_NEAR_OCCUPANCY), 32'h0, "HOST_NEAR_OCCUPANCY");
      expect_read(host_status(host, HOST_RESERVATION), 32'h0, "HOST_RESERVATION");
      expect_read(host_status(host, HOST_CAP), 32'h0, "HOST_CAP");
      expect_read(host_status(host, HOST_BUDGET_LEFT), 32'h0, "HOST_BUDGET_LEFT");
    end
  endtask

  function automatic logic [31:0] BUILD_VALUE();
    return (TB_HOSTS == 8) ? BUILD_LARGE : BUILD_SMALL;
  endfunction

  // Write random values and read back what the field widths keep
  task automatic read_write(reg_info_t info, reg_addr_t addr, string name);
    logic [31:0] value;
    for (int trial = 0; trial < 4; trial++) begin
      value = $urandom();
      if (addr == CTRL) value[CTRL_TABLE_INIT] = 1'b0;
      env.reg_write(addr, value);
      expect_read(addr, value & info.write_mask, name);
    end
    env.reg_write(addr, info.reset_value);
  endtask

  task automatic access_rules();
    logic [31:0] data;
    logic error;
    note("read and write masks, byte strobes, read-only and unmapped");
    for (int index = 0; index < CONFIG_REGS; index++) begin
      read_write(config_reg(index), config_reg(index).addr, config_reg(index).name);
    end
    for (int host = 0; host < HOSTS; host++) begin
      for (int index = 0; index < HOST_REGS; index++) begin
        read_write(host_reg(index), host_config(host, host_reg(index).addr), host_reg(index).name);
      end
      for (int extent = 0; extent < int'(TB_CFG.extents); extent++) begin
        for (int index = 0; index < EXTENT_REGS; index++) begin
          read_write(extent_reg_info(index), extent_reg(host, extent, extent_reg_info(index).addr),
                     extent_reg_info(index).name);
        end
      end
    end

    // Byte lanes with a clear strobe keep their value
    env.reg_write(TABLE_BASE, 32'h1122_3344);
    env.apb_write(TABLE_BASE, 32'hAABB_CCDD, 4'b0101, error);
    expect_read(TABLE_BASE, 32'h11BB_33DD, "TABLE_BASE after a partial write");
    env.reg_write(TABLE_BASE, 32'h0);

    // Read-only registers ignore writes without an error
    env.apb_write(BUILD, 32'hFFFF_FFFF, 4'hF, error);
    void'(expect_true(error === 1'b0, "write to BUILD got pslverr"));
    expect_read(BUILD, BUILD_VALUE(), "BUILD after a write");
    env.apb_write(host_status(0, HOST_CAP), 32'h55, 4'hF, error);
    expect_read(host_status(0, HOST_CAP), 32'h0, "HOST_CAP after a write");

    // The epoch period is held to 12 to 26
    env.reg_write(EPOCH_PERIOD_LOG2, 5);
    expect_read(EPOCH_PERIOD_LOG2, 12, "EPOCH_PERIOD_LOG2 after writing 5");
    env.reg_write(EPOCH_PERIOD_LOG2, 31);
    expect_read(EPOCH_PERIOD_LOG2, 26, "EPOCH_PERIOD_LOG2 after writing 31");
    env.reg_write(EPOCH_PERIOD_LOG2, 17);
    expect_read(EPOCH_PERIOD_LOG2, 17, "EPOCH_PERIOD_LOG2 after writing 17");

    // Holes and the registers of hosts the build does not have
    expect_unmapped(16'h0024);
    expect_unmapped(16'h00B4);
    if (TB_CFG.hosts < 8) begin
      expect_unmapped(16'(16'h0300 + 16'h10 * TB_CFG.hosts));
      expect_unmapped(16'(16'h0400 + 16'h40 * TB_CFG.hosts));
    end
    expect_unmapped(16'h0100);
    expect_unmapped(host_config(0, 16'h20));
    expect_unmapped(extent_reg(0, TB_CFG.extents, EXT_PAGE_COUNT));
    expect_unmapped(16'hFFFC);
    for (int host = HOSTS; host < GX_MAX_HOSTS; host++) begin
      expect_unmapped(host_config(host, HOST_POOL_BASE));
      expect_unmapped(host_status(host, HOST_NEAR_OCCUPANCY));
    end

    // A bad opcode gets an error and pushes nothing
    env.apb_write(CMD, 32'h0000_0500, 4'hF, error);
    void'(expect_true(error === 1'b1, "CMD with opcode 0 got no pslverr"));
    env.apb_write(CMD, 32'h0000_0607, 4'hF, error);
    void'(expect_true(error === 1'b1, "CMD with opcode 7 got no pslverr"));
    env.cycles(50);
    expect_read(CPL, 32'h0, "CPL after refused opcodes");
    expect_read(QUEUE_STATUS, 32'(TB_CFG.cmd_depth), "QUEUE_STATUS after refused opcodes");
  endtask

  // Table-init of a pool larger than the far tier is refused and writes nothing
  task automatic refused_init();
    setup_t setup = default_setup(HOSTS, 16);
    bit matched;
    longint unsigned writes_before = 0;
    longint unsigned writes_after = 0;
    note("table-init with a pool larger than the far tier");
    for (int channel = 0; channel < TB_CHANNELS; channel++) writes_before += mem[channel].writes;
    env.reg_write(POOL_PAGES, 1000);
    env.reg_write(FAR_FRAMES, 999);
    env.reg_write(CTRL, 32'h1 << CTRL_TABLE_INIT);
    expect_read(STATUS, 32'h1 << STATUS_INIT_REFUSED, "STATUS after a refused table-init");
    env.cycles(2_000);
    for (int channel = 0; channel < TB_CHANNELS; channel++) writes_after += mem[channel].writes;
    void'(expect_true(
        writes_after == writes_before,
        $sformatf(
            "refused table-init wrote %0d lines", writes_after - writes_before)
    ));
    env.drain_faults();
    void'(expect_true(
        env.take_faults(FAULT_TABLE_INIT, -1, 1000) == 1, "no TABLE_INIT fault with the pool size"
    ));

    // A pool over 2^29 pages is refused as well
    env.reg_write(POOL_PAGES, 32'h2000_0001);
    env.reg_write(FAR_FRAMES, 32'h3FFF_FFFF);
    env.reg_write(CTRL, 32'h1 << CTRL_TABLE_INIT);
    expect_read(STATUS, 32'h1 << STATUS_INIT_REFUSED, "STATUS after a table-init over 2^29");
    env.drain_faults();
    void'(expect_true(env.take_faults(FAULT_TABLE_INIT) == 1, "no fault for a pool over 2^29"));

    // Table-init done raises its interrupt cause, seen on irq once unmasked
    env.reg_write(INT_STATUS, 32'h1F);
    expect_read(INT_STATUS, 32'h0, "INT_STATUS after clearing with the fault log empty");
    env.configure(setup);
    expect_read(INT_STATUS, 32'h1 << INT_INIT_DONE | 32'h1 << INT_CPL, "INT_STATUS after init");
    void'(expect_true(tb.irq === 1'b0, "irq with every cause masked"));
    env.reg_write(INT_MASK, 32'h1 << INT_INIT_DONE);
    env.cycles(2);
    void'(expect_true(tb.irq === 1'b1, "irq low with INIT_DONE unmasked"));
    env.reg_write(INT_STATUS, 32'h1 << INT_INIT_DONE);
    env.cycles(2);
    void'(expect_true(tb.irq === 1'b0, "irq high after INIT_DONE was cleared"));
    expect_read(INT_STATUS, 32'h1 << INT_CPL, "INT_STATUS after clearing INIT_DONE");
    env.reg_write(INT_STATUS, 32'h1 << INT_CPL);
    expect_read(INT_STATUS, 32'h0, "INT_STATUS with the completion queue empty");
    expect_read(FREE_NEAR, 32'(setup.near_frames), "FREE_NEAR after table-init");
    expect_read(FREE_FAR, 32'(setup.far_frames - setup.pool_pages), "FREE_FAR after table-init");
    env.reg_poll(STATUS, 32'hF, 32'h1 << STATUS_INIT_DONE, 100, "STATUS after table-init", matched);

    // Table-init writes entry p as far frame p
    for (longint unsigned page = 0; page < setup.pool_pages; page++) begin
      location_t where = model.table_line(page / GX_ENTRIES_PER_TLINE);
      logic [31:0] entry = mem[where.channel].read_word(
          where.caddr, int'(page % GX_ENTRIES_PER_TLINE)
      );
      if (!expect_true(
              entry == (32'h1 << 29 | 32'(page)),
              $sformatf(
                  "table entry %0d is %h after table-init", page, entry)
          )) begin
        break;
      end
    end
  endtask

  task automatic run();
    tb.reset_block();
    reset_values();
    access_rules();
    tb.reset_block();
    reset_values();
    refused_init();
    tb.finish_test();
  endtask

endmodule
