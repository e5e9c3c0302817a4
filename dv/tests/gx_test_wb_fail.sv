// Failed table write-backs in one remap cache set

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_wb_fail;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  // Table lines that share one bank and one set, whatever low bits the set index takes
  localparam longint unsigned STRIDE = TB_CFG.banks * TB_CFG.sets;
  localparam longint unsigned FIRST_LINE = 5;
  localparam int unsigned DIRTY_LINES = 34;
  localparam int unsigned FIRST_BURST = 16;
  localparam int unsigned SECOND_BURST = 32;
  localparam int unsigned PROBES = 4;
  localparam int unsigned SET_LINES = DIRTY_LINES + FIRST_BURST + SECOND_BURST + PROBES;
  localparam longint unsigned PAGES = (FIRST_LINE + SET_LINES * STRIDE) * GX_ENTRIES_PER_TLINE;
  localparam longint unsigned RESPONSE_LIMIT = 200_000;

  // Table line outside the set, for traffic that must go on
  localparam longint unsigned OTHER_LINE = FIRST_LINE + 1;

  setup_t setup;
  gx_tb_command_book book;
  int write_rules[SET_LINES];
  int table_rules[TB_NEAR_CHANS];

  // Host lines whose reads may meet a locked set, and what they were answered with
  bit either_status[hline_t];
  bit answered_error[hline_t];
  int unsigned answered_okay;

  // Table line of every host line that the test reads in the set
  longint unsigned table_of[hline_t];

  function automatic longint unsigned set_line(int unsigned index);
    return FIRST_LINE + index * STRIDE;
  endfunction

  // Page of a set line, a different entry for each line
  function automatic longint unsigned set_page(int unsigned index);
    return set_line(index) * GX_ENTRIES_PER_TLINE + index % GX_ENTRIES_PER_TLINE;
  endfunction

  function automatic logic [43:0] table_address(longint unsigned line);
    location_t where = model.table_line(line);
    return {where.caddr, 6'd0};
  endfunction

  // Take MEM_ERROR for a read that may meet a locked set, before the host agent checks it
  task automatic watch_responses();
    forever begin
      @(negedge tb.clk);
      if (tb.host_rsp_valid[0] === 1'b1) begin
        int unsigned key = 32'(tb.host_rsp[0].tag);
        if (model.pending.exists(key)) begin
          hline_t line_addr = model.pending[key].line_addr;
          bit either = either_status.exists(line_addr);
          if (tb.host_rsp[0].status == GX_STATUS_MEM_ERROR) begin
            if (either) model.pending[key].status = GX_STATUS_MEM_ERROR;
            answered_error[line_addr] = 1'b1;
          end else if (either) begin
            answered_okay++;
          end
        end
      end
    end
  endtask

  // Wait for every response, within a bound that no served miss comes near
  task automatic wait_responses(string what, int unsigned sent, output bit answered);
    longint unsigned start = cycle;
    while (!host_ctl[0].idle() && cycle - start < RESPONSE_LIMIT) env.cycles(64);
    answered = host_ctl[0].idle();
    if (expect_true(
            answered,
            $sformatf(
                "%s: %0d requests without a response %0d cycles after %0d were sent, expected all answered",
                what,
                host_ctl[0].outstanding + host_ctl[0].items.size(),
                RESPONSE_LIMIT,
                sent)
        )) begin
      note($sformatf("%s: every response in %0d cycles", what, cycle - start));
    end
  endtask

  // Failed write-backs of one line of the set
  function automatic int unsigned write_failures_of(int unsigned index);
    location_t where = model.table_line(set_line(index));
    return mem[where.channel].rule_hits(write_rules[index]);
  endfunction

  // Lines of the set whose write-back failed, each at most once
  function automatic int unsigned failed_lines();
    int unsigned count = 0;
    for (int unsigned index = 0; index < SET_LINES; index++) begin
      longint unsigned line = set_line(index);
      int unsigned hits = write_failures_of(index);
      if (hits > 0) count++;
      void'(expect_true(
          hits <= 1,
          $sformatf(
              "table line %0d written back %0d times, expected it locked after one failure",
              line,
              hits)
      ));
    end
    return count;
  endfunction

  // Read one line of a page of the set, with the status that the test expects
  function automatic void read_set_page(int unsigned index, int unsigned line, bit may_fail,
                                        bit must_fail);
    hline_t line_addr = host_line(0, set_page(index), line);
    table_of[line_addr] = set_line(index);
    if (must_fail) model.set_poison(0, line_addr, 1'b1);
    else if (may_fail) either_status[line_addr] = 1'b1;
    host_ctl[0].read(line_addr);
  endfunction

  // Match the fault log against the failed write-backs and the misses answered MEM_ERROR
  task automatic check_faults(int unsigned write_failures);
    logic [31:0] lost;
    int unsigned logged = 0;
    int unsigned errors_of_line[longint unsigned];
    env.settle();
    env.drain_faults();
    env.reg_read(FAULT_LOST, lost);
    foreach (answered_error[line_addr]) begin
      bit in_set = table_of.exists(line_addr);
      void'(expect_true(
          in_set, $sformatf("host line %h outside the set answered MEM_ERROR", line_addr)
      ));
      if (in_set) errors_of_line[table_of[line_addr]]++;
    end
    for (int unsigned index = 0; index < SET_LINES; index++) begin
      longint unsigned line = set_line(index);
      longint unsigned address = longint'(table_address(line));
      int unsigned hits = write_failures_of(index);
      int unsigned errors = errors_of_line.exists(line) ? errors_of_line[line] : 0;
      int unsigned writes = env.take_faults(FAULT_TABLE_WRITE, -1, address);
      int unsigned reads = env.take_faults(FAULT_TABLE_READ, -1, address);
      void'(expect_true(
          writes <= hits,
          $sformatf(
              "table line %0d: %0d TABLE_WRITE faults for %0d failed write-backs",
              line,
              writes,
              hits)
      ));
      void'(expect_true(
          reads <= errors,
          $sformatf(
              "table line %0d: %0d TABLE_READ faults for %0d misses answered MEM_ERROR",
              line,
              reads,
              errors)
      ));
      logged += writes + reads;
    end
    void'(expect_true(
        env.faults.size() == 0, $sformatf("%0d faults of other codes or lines", env.faults.size())
    ));
    foreach (env.faults[index])
      note($sformatf("unexpected fault %s", fault_text(env.faults[index])));
    env.faults.delete();
    void'(expect_true(
        logged + lost == answered_error.num() + write_failures,
        $sformatf(
            "%0d table faults logged and %0d lost, for %0d MEM_ERROR misses and %0d failed writes",
            logged,
            lost,
            answered_error.num(),
            write_failures)
    ));
  endtask

  task automatic run();
    cpl_status_e status;
    logic [31:0] data;
    longint unsigned table_lines_per_channel;
    int unsigned failed;
    int unsigned write_failures = 0;
    bit set_locked;
    bit answered;
    bit all_answered = 1'b1;
    env.cycles(1);

    // Let the bounded waits of the test report a lost response before the watchdog does
    tb.stall_limit = 4 * RESPONSE_LIMIT;
    tb.cycle_limit = 4_000_000;

    // Bring up one host over many lines of each set
    setup = default_setup(1, PAGES);
    setup.table_base = 'h1_0000;
    setup.far_stack_base = 'h2_0000;
    setup.dfq_base = 'h3_0000;
    setup.class_share = 4096;
    book = new(0);
    tb.reset_block();
    env.configure(setup);
    note($sformatf(
         "%0d pool pages, set lines %0d apart from table line %0d", PAGES, STRIDE, FIRST_LINE));

    // Dirty a line of the set with each pin, and give the pinned page content of its own
    for (int unsigned index = 0; index < DIRTY_LINES; index++) begin
      book.run(OP_PIN, 0, set_page(index), GX_TIER_NEAR, setup);
      book.run(OP_UNPIN, 0, set_page(index), GX_TIER_NEAR, setup);
      env.write_page(0, set_page(index));
      env.wait_idle(20_000, $sformatf("writes to page %0d", set_page(index)));
    end
    for (int unsigned index = 0; index < DIRTY_LINES; index++) begin
      env.learn_frame(0, set_page(index), GX_TIER_NEAR);
    end
    env.settle(2_000);
    env.drain_faults();
    void'(expect_true(env.faults.size() == 0, "faults logged before any AXI error"));
    env.faults.delete();

    // Fail every write to the table region from now on
    for (int unsigned index = 0; index < SET_LINES; index++) begin
      location_t where = model.table_line(set_line(index));
      write_rules[index] = mem[where.channel].add_error(where.caddr, where.caddr, 1'b0, 1'b1);
    end
    table_lines_per_channel = (PAGES / GX_ENTRIES_PER_TLINE + TB_NEAR_CHANS - 1) / TB_NEAR_CHANS;
    for (int channel = 0; channel < TB_NEAR_CHANS; channel++) begin
      table_rules[channel] = mem[channel].add_error(
          caddr_t'(setup.table_base << GX_LINE_W),
          caddr_t'((setup.table_base << GX_LINE_W) + table_lines_per_channel - 1),
          1'b0,
          1'b1
      );
    end
    env.reg_write(INT_STATUS, 32'h1F);
    env.reg_write(INT_MASK, 32'h1 << INT_FATAL);
    fork
      watch_responses();
    join_none

    // Miss in the set in two bursts, which pushes the dirty lines out
    note($sformatf("first burst: %0d reads to other lines of the set", FIRST_BURST));
    for (int unsigned index = DIRTY_LINES; index < DIRTY_LINES + FIRST_BURST; index++) begin
      read_set_page(index, index % GX_LINES_PER_PAGE, 1'b1, 1'b0);
    end
    wait_responses("first burst", FIRST_BURST, answered);
    all_answered &= answered;
    if (all_answered) begin
      note($sformatf("second burst: %0d reads to other lines of the set", SECOND_BURST));
      for (
          int unsigned index = DIRTY_LINES + FIRST_BURST;
          index < DIRTY_LINES + FIRST_BURST + SECOND_BURST;
          index++
      ) begin
        read_set_page(index, index % GX_LINES_PER_PAGE, 1'b1, 1'b0);
      end
      wait_responses("second burst", SECOND_BURST, answered);
      all_answered &= answered;
    end

    // Failed write-backs set the fatal status
    failed = failed_lines();
    for (int channel = 0; channel < TB_NEAR_CHANS; channel++) begin
      write_failures += mem[channel].rule_hits(table_rules[channel]);
    end
    note($sformatf("%0d failed table write-backs, of %0d lines of the set", write_failures, failed
         ));
    void'(expect_true(failed > 0, "no dirty line of the set was written back"));
    if (failed > 0) cover_hit("table.write_back_failed");
    env.reg_read(STATUS, data);
    void'(expect_true(data[STATUS_FATAL], "STATUS.FATAL clear after a failed table write-back"));
    env.reg_read(INT_STATUS, data);
    void'(expect_true(data[INT_FATAL], "INT_STATUS.FATAL clear after a failed table write-back"));
    void'(expect_true(tb.irq === 1'b1, "no interrupt for the fatal error"));

    // Stop here when a request hangs, since every later miss in the bank would wait with it
    if (!all_answered) begin
      note("stopping after requests without a response");
      tb.finish_test();
    end

    // A line whose write-back failed still translates its pages, and once every way holds
    // such a line every other miss in the set fails
    set_locked = failed >= TB_CFG.ways;
    if (set_locked) cover_hit("table.set_locked");
    note($sformatf("set %s locked", set_locked ? "fully" : "not fully"));
    for (int unsigned index = 0; index < DIRTY_LINES; index++) begin
      bit locked_line = write_failures_of(index) > 0;
      if (locked_line) begin
        read_set_page(index, index % GX_LINES_PER_PAGE, failed > TB_CFG.ways, 1'b0);
      end else begin
        read_set_page(index, index % GX_LINES_PER_PAGE, !set_locked, set_locked);
      end
    end
    for (int unsigned index = SET_LINES - PROBES; index < SET_LINES; index++) begin
      read_set_page(index, 0, !set_locked, set_locked);
    end
    wait_responses("reads after the bursts", DIRTY_LINES + PROBES, answered);

    // Host traffic elsewhere goes on
    env.write_page(0, OTHER_LINE * GX_ENTRIES_PER_TLINE + 3);
    env.read_page(0, OTHER_LINE * GX_ENTRIES_PER_TLINE + 3);
    wait_responses("traffic outside the set", 2 * GX_LINES_PER_PAGE, answered);

    // No new migration starts
    env.command(OP_PIN, env.pool_page(0, OTHER_LINE * GX_ENTRIES_PER_TLINE + 4), 0, GX_TIER_NEAR, 0,
                0, 0, status);
    env.expect_status(status, CPL_BUSY, "PIN after the fatal error");

    check_faults(write_failures);
    note($sformatf(
         "%0d reads that could meet the locked set were served, %0d answered MEM_ERROR",
         answered_okay,
         answered_error.num()
         ));
    tb.finish_test();
  endtask

endmodule
