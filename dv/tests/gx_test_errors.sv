// Memory errors on host, table, copy and write-back accesses

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_errors;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam longint unsigned PAGES = 64;

  setup_t setup;

  function automatic location_t home_of(int unsigned host, longint unsigned page,
                                        int unsigned line);
    return model.frame_line('{GX_TIER_FAR, env.pool_page(host, page)}, line);
  endfunction

  function automatic logic [43:0] axi_address(location_t where);
    return {where.caddr, 6'd0};
  endfunction

  task automatic traffic(int unsigned count);
    for (int host = 0; host < HOSTS; host++) begin
      host_ctl[host].region_first.delete();
      host_ctl[host].region_lines.delete();
      host_ctl[host].add_region(host_line(host, 0, 0), 16 * GX_LINES_PER_PAGE);
      host_ctl[host].start_random(count, 40, 50);
    end
  endtask

  // SLVERR and DECERR on one host line
  task automatic host_errors();
    hline_t line_addr = host_line(0, 2, 5);
    location_t where = home_of(0, 2, 5);
    hline_t other_addr = host_line(0, 3, 6);
    location_t other = home_of(0, 3, 6);
    note("errors on host accesses");
    void'(mem[where.channel].add_error(where.caddr, where.caddr, 1'b1, 1'b1));
    void'(mem[other.channel].add_error(other.caddr, other.caddr, 1'b1, 1'b0, 2'b11));
    model.set_poison(0, line_addr, 1'b1);
    model.set_poison(0, other_addr, 1'b1, 1'b1, 1'b0);
    host_ctl[0].read(line_addr);
    host_ctl[0].write(line_addr, random_line());
    host_ctl[0].read(other_addr);
    host_ctl[0].read(line_addr + 1);
    env.wait_idle(20_000, "host errors");
    mem[where.channel].clear_rules();
    mem[other.channel].clear_rules();
    model.set_poison(0, line_addr, 1'b0);
    model.set_poison(0, other_addr, 1'b0);
    env.faults.delete();
    env.drain_faults();
    void'(expect_true(
        env.take_faults(
            FAULT_HOST_MEM, 0, longint'(axi_address(where))
        ) == 2,
        "HOST_MEM faults of the SLVERR line"
    ));
    void'(expect_true(
        env.take_faults(
            FAULT_HOST_MEM, 0, longint'(axi_address(other))
        ) == 1,
        "HOST_MEM fault of the DECERR line"
    ));
    void'(expect_true(env.faults.size() == 0, "other faults"));
    host_ctl[0].write(line_addr, random_line());
    host_ctl[0].read(line_addr);
    host_ctl[0].read(other_addr);
    env.wait_idle(20_000, "after host errors");
  endtask

  // An error on a table read fails every request waiting on that line, which stays uncached
  task automatic table_read_error();
    int unsigned host = 1;
    longint unsigned first_page = 32;
    longint unsigned table_index = env.pool_page(host, first_page) / GX_ENTRIES_PER_TLINE;
    location_t where = model.table_line(table_index);
    int rule;
    note("error on a table read");
    rule = mem[where.channel].add_error(where.caddr, where.caddr, 1'b1, 1'b0);
    for (int page = 0; page < 4; page++) begin
      model.set_poison(host, host_line(host, first_page + page, page), 1'b1);
      host_ctl[host].read(host_line(host, first_page + page, page));
    end
    model.set_poison(host, host_line(host, first_page + 5, 1), 1'b1);
    host_ctl[host].write(host_line(host, first_page + 5, 1), random_line());
    env.wait_idle(20_000, "requests on the failing table line");
    void'(expect_true(mem[where.channel].rule_hits(rule) >= 1, "table line was never read"));
    cover_hit("table.read_error");
    env.faults.delete();
    env.drain_faults();
    void'(expect_true(
        env.take_faults(
            FAULT_TABLE_READ, -1, longint'(axi_address(where))
        ) >= 1,
        "no TABLE_READ fault"
    ));
    void'(expect_true(env.faults.size() == 0, "other faults"));

    // A second attempt reads the line again, and succeeds once the error is gone
    host_ctl[host].read(host_line(host, first_page, 0));
    env.wait_idle(20_000, "second attempt");
    void'(expect_true(mem[where.channel].rule_hits(rule) >= 2, "failed line was cached"));
    mem[where.channel].clear_rules();
    for (int page = 0; page < 6; page++) begin
      model.set_poison(host, host_line(host, first_page + page, page), 1'b0);
    end
    model.set_poison(host, host_line(host, first_page + 5, 1), 1'b0);
    env.read_page(host, first_page);
    host_ctl[host].read(host_line(host, first_page + 5, 1));
    env.wait_idle(20_000, "after the table error");
    env.faults.delete();
    env.drain_faults();
  endtask

  // A copy read error aborts the migration and leaves the page where it was
  task automatic copy_error();
    int unsigned host = 2 % HOSTS;
    longint unsigned page = 7;
    location_t where = home_of(host, page, 10);
    cpl_status_e status;
    logic [31:0] free_near;
    bit matched;
    note("error on a copy read");
    env.write_page(host, page);
    env.wait_idle(20_000, "writes before the failing copy");
    void'(mem[where.channel].add_error(where.caddr, where.caddr, 1'b1, 1'b0));
    model.set_poison(host, host_line(host, page, 10), 1'b1, 1'b1, 1'b0);
    env.command(OP_PIN, env.pool_page(host, page), 0, GX_TIER_NEAR, 0, 0, 0, status);
    void'(expect_true(
        status == CPL_FAILED, $sformatf("PIN with a copy error completed %s", status.name())
    ));
    if (status == CPL_FAILED) cover_hit("migration.copy_abort");
    env.read_page(host, page);
    env.wait_idle(20_000, "reads after the abort");
    env.faults.delete();
    env.drain_faults();
    void'(expect_true(
        env.take_faults(
            FAULT_COPY, -1, longint'(env.pool_page(host, page))
        ) == 1,
        "no COPY fault with the pool page"
    ));
    void'(expect_true(env.take_faults(FAULT_HOST_MEM, host) >= 1, "host read of the bad line"));
    mem[where.channel].clear_rules();
    model.set_poison(host, host_line(host, page, 10), 1'b0);

    // The destination comes back once its epoch drains, and a second pin works
    env.reg_poll(FREE_NEAR, 32'h3FFF_FFFF, 32'(setup.near_frames), 200_000,
                 "destination frame of the aborted copy freed", matched);
    env.reg_read(FREE_NEAR, free_near);
    env.command(OP_UNPIN, env.pool_page(host, page), 0, GX_TIER_NEAR, 0, 0, 0, status);
    void'(expect_true(status == CPL_UNKNOWN_PAGE, "a failed pin left the page pinned"));
    env.command(OP_PIN, env.pool_page(host, page), 0, GX_TIER_NEAR, 0, 0, 0, status);
    void'(expect_true(status == CPL_DONE, $sformatf("second PIN completed %s", status.name())));
    env.write_page(host, page);
    env.wait_idle(20_000, "writes after the pin");
    env.learn_frame(host, page, GX_TIER_NEAR);
  endtask

  // A write-back error keeps the line in the cache, sets fatal and stops new migrations
  task automatic writeback_error();
    int unsigned host = 3 % HOSTS;
    longint unsigned page = 9;
    longint unsigned table_index = env.pool_page(host, page) / GX_ENTRIES_PER_TLINE;
    location_t where = model.table_line(table_index);
    cpl_status_e status;
    logic [31:0] data;
    int rule;
    note("error on a table write-back");
    env.command(OP_PIN, env.pool_page(host, page), 0, GX_TIER_NEAR, 0, 0, 0, status);
    void'(expect_true(status == CPL_DONE, $sformatf("PIN completed %s", status.name())));
    env.write_page(host, page);
    env.wait_idle(20_000, "writes to the pinned page");
    env.learn_frame(host, page, GX_TIER_NEAR);
    env.reg_write(INT_STATUS, 32'h1F);
    env.reg_write(INT_MASK, 32'h1 << INT_FATAL);
    rule = mem[where.channel].add_error(where.caddr, where.caddr, 1'b0, 1'b1);
    env.sweep_remap_cache();
    void'(expect_true(mem[where.channel].rule_hits(rule) >= 1, "dirty line never written back"));
    env.reg_read(STATUS, data);
    void'(expect_true(data[STATUS_FATAL], "FATAL not set"));
    if (data[STATUS_FATAL]) cover_hit("fatal.table_write");
    void'(expect_true(tb.irq === 1'b1, "no interrupt for the fatal error"));
    env.faults.delete();
    env.drain_faults();
    void'(expect_true(
        env.take_faults(
            FAULT_TABLE_WRITE, -1, longint'(axi_address(where))
        ) == 1,
        "no TABLE_WRITE fault"
    ));

    // The locked line still translates the page to its new frame
    env.read_page(host, page);
    env.write_page(host, page);
    traffic(500);
    env.wait_idle(100_000, "traffic after the fatal error");
    model.check_data_placement("after the fatal error");
    env.command(OP_PIN, env.pool_page(host, page + 1), 0, GX_TIER_NEAR, 0, 0, 0, status);
    void'(expect_true(
        status == CPL_BUSY, $sformatf("PIN after a fatal error completed %s", status.name())
    ));
    env.sweep_remap_cache();
    void'(expect_true(mem[where.channel].rule_hits(rule) == 1, "locked line written back again"));
    env.reg_write(INT_STATUS, 32'h1 << INT_FATAL);
    env.cycles(4);
    void'(expect_true(tb.irq === 1'b0, "fatal interrupt set more than once"));
  endtask

  task automatic run();
    env.cycles(1);
    setup = add_sweep(default_setup(HOSTS, PAGES), HOSTS);
    tb.reset_block();
    env.configure(setup);
    traffic(300);
    env.wait_idle(100_000, "warm-up");
    host_errors();
    table_read_error();
    copy_error();
    writeback_error();
    tb.finish_test();
  endtask

endmodule
