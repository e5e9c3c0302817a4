// Deferred-free queue and free stacks through near memory

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_dfq;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam longint unsigned PAGES = 160;
  localparam int unsigned FIRST_BATCH = 80;
  localparam int unsigned SECOND_BATCH = 32;

  setup_t setup;
  int dfq_rules[TB_NEAR_CHANS];
  int stack_rules[TB_NEAR_CHANS];

  function automatic longint unsigned region_hits(ref int rules[TB_NEAR_CHANS]);
    longint unsigned total = 0;
    for (int channel = 0; channel < TB_NEAR_CHANS; channel++) begin
      total += mem[channel].rule_hits(rules[channel]);
    end
    return total;
  endfunction

  // Count accesses to a list region on every near channel
  task automatic watch_region(longint unsigned base, ref int rules[TB_NEAR_CHANS]);
    for (int channel = 0; channel < TB_NEAR_CHANS; channel++) begin
      rules[channel] = mem[channel].add_delay(
          caddr_t'(base << GX_LINE_W), caddr_t'(((base + 64) << GX_LINE_W) - 1), 1'b1, 1'b1, 0);
    end
  endtask

  // Pins of a run of pages, a few in the queue at a time, each unpinned once done so that the
  // pin table never fills. After a fatal error a pin may also be refused or aborted.
  task automatic pin_batch(int unsigned first, int unsigned count, bit fatal_allowed = 1'b0);
    int unsigned ids[$];
    int unsigned pages[$];
    int unsigned unpins[$];
    for (int unsigned page = first; page < first + count || ids.size() > 0; page++) begin
      if (page < first + count) begin
        ids.push_back(env.take_command_id());
        pages.push_back(page);
        env.push_command(OP_PIN, env.pool_page(0, page), 0, GX_TIER_NEAR, 0, 0, 0, ids[$]);
      end
      if (ids.size() >= TB_CFG.cmd_depth / 2 || page >= first + count) begin
        cpl_status_e status;
        env.wait_completion(ids.pop_front(), 400_000, status);
        void'(expect_true(
            status == CPL_DONE || (fatal_allowed && status inside {CPL_BUSY, CPL_FAILED}),
            $sformatf(
                "PIN completed %s", status.name())
        ));
        unpins.push_back(env.take_command_id());
        env.push_command(OP_UNPIN, env.pool_page(0, pages.pop_front()), 0, GX_TIER_NEAR, 0, 0, 0,
                         unpins[$]);
      end
    end
    while (unpins.size() > 0) begin
      cpl_status_e status;
      env.wait_completion(unpins.pop_front(), 400_000, status);
    end
  endtask

  task automatic run();
    logic [31:0] data;
    logic [31:0] free_far;
    logic [31:0] epoch;
    bit matched;
    longint unsigned spill_writes;
    env.cycles(1);
    setup = default_setup(HOSTS, PAGES);
    setup.near_frames = 128;
    setup.class_share = 4096;
    setup.epoch_log2 = 17;
    for (int host = 0; host < HOSTS; host++) setup.cap[host] = (host == 0) ? 128 : 0;
    tb.reset_block();
    env.configure(setup);
    watch_region(setup.dfq_base, dfq_rules);
    watch_region(setup.far_stack_base, stack_rules);

    // Free more far frames in one epoch than the queue keeps on chip
    note($sformatf("%0d pins in one epoch", FIRST_BATCH));
    env.reg_read(EPOCH, epoch);
    pin_batch(0, FIRST_BATCH);
    env.reg_read(DFQ_COUNT, data);
    env.reg_read(FREE_FAR, free_far);
    void'(expect_true(
        data + free_far == FIRST_BATCH + setup.far_frames - setup.pool_pages,
        $sformatf(
            "DFQ_COUNT %0d and FREE_FAR %0d after %0d pins", data, free_far, FIRST_BATCH)
    ));
    spill_writes = region_hits(dfq_rules);
    void'(expect_true(spill_writes > 0, "deferred-free queue never spilled to memory"));
    if (spill_writes > 0) cover_hit("lists.deferred_free_spill");

    // Drain, refill from memory, and find every frame free again
    env.reg_poll(DFQ_COUNT, 32'h3FFF_FFFF, 32'h0, 8 << setup.epoch_log2, "queue drain", matched);
    void'(expect_true(region_hits(dfq_rules) > spill_writes, "spilled lines never read back"));
    env.reg_read(FREE_FAR, data);
    void'(expect_true(
        data == setup.far_frames - setup.pool_pages + FIRST_BATCH,
        $sformatf(
            "FREE_FAR %0d after the drain", data)
    ));
    void'(expect_true(region_hits(stack_rules) > 0, "far free stack never spilled"));
    if (region_hits(stack_rules) > 0) cover_hit("lists.free_stack_spill");

    // Demote the pages again, which pops the freed frames
    for (int page = 0; page < 24; page++) begin
      cpl_status_e status;
      env.command(OP_DEMOTE, env.pool_page(0, page), 0, GX_TIER_FAR, 0, 0, 0, status);
      void'(expect_true(status == CPL_DONE, $sformatf("DEMOTE completed %s", status.name())));
      model.on_forced_demotion(0);
    end
    for (int page = 0; page < FIRST_BATCH; page++) env.write_page(0, page);
    env.wait_idle(200_000, "writes to the moved pages");
    env.settle();
    for (int page = 0; page < FIRST_BATCH; page++) begin
      env.learn_frame(0, page, page < 24 ? GX_TIER_FAR : GX_TIER_NEAR);
    end
    env.check_quiescent("after the refill", 1'b0);

    // A list line that gets an error is fatal, and host traffic goes on
    note("error on a deferred-free line");
    for (int channel = 0; channel < TB_NEAR_CHANS; channel++) begin
      void'(mem[channel].add_error(
          caddr_t'(setup.dfq_base << GX_LINE_W),
          caddr_t'(((setup.dfq_base + 64) << GX_LINE_W) - 1),
          1'b1,
          1'b1
      ));
    end
    pin_batch(FIRST_BATCH, SECOND_BATCH + 24, 1'b1);
    env.reg_read(STATUS, data);
    void'(expect_true(data[STATUS_FATAL], "FATAL not set by a list error"));
    if (data[STATUS_FATAL]) cover_hit("fatal.list");
    env.drain_faults();
    void'(expect_true(env.take_faults(FAULT_LIST) >= 1, "no LIST fault"));
    for (int page = 0; page < 16; page++) env.read_page(0, page);
    env.wait_idle(100_000, "traffic after the list error");
    tb.finish_test();
  endtask

endmodule
