// Cases from the design review

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_review;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam longint unsigned PAGES = 128;
  localparam int unsigned SHARE = 128;

  setup_t setup;

  function automatic location_t home_of(int unsigned host, longint unsigned page,
                                        int unsigned line);
    return model.frame_line('{GX_TIER_FAR, env.pool_page(host, page)}, line);
  endfunction

  function automatic int unsigned bank_of(int unsigned host, longint unsigned page);
    longint unsigned index = env.pool_page(host, page) / GX_ENTRIES_PER_TLINE;
    return int'(index[1:0] ^ index[3:2] ^ index[5:4]);
  endfunction

  function automatic longint unsigned response_cycle(int unsigned host, int unsigned tag);
    foreach (host_ctl[host].seen[index]) begin
      if (host_ctl[host].seen[index].rsp.tag == tag) return host_ctl[host].seen[index].cycle;
    end
    return 0;
  endfunction

  task automatic pin(int unsigned host, longint unsigned page, gx_tier_e tier,
                     cpl_status_e expected = CPL_DONE);
    cpl_status_e status;
    env.command(OP_PIN, env.pool_page(host, page), 0, tier, 0, 0, 0, status);
    env.expect_status(status, expected, $sformatf("PIN of host %0d page %0d", host, page));
  endtask

  task automatic unpin(int unsigned host, longint unsigned page);
    cpl_status_e status;
    env.command(OP_UNPIN, env.pool_page(host, page), 0, GX_TIER_NEAR, 0, 0, 0, status);
    env.expect_status(status, CPL_DONE, "UNPIN");
  endtask

  // A table read after the eviction of a dirty line is served from the write-back buffer
  task automatic writeback_buffer();
    int unsigned host = 0;
    longint unsigned page = 20;
    location_t table_loc = model.table_line(env.pool_page(host, page) / GX_ENTRIES_PER_TLINE);
    location_t first = home_of(host, page, 0);
    location_t last = home_of(host, page, 63);
    int source_rule;
    note("table read after a delayed write-back of its line");
    pin(host, page, GX_TIER_NEAR);
    env.write_page(host, page);
    env.wait_idle(20_000, "writes to the pinned page");
    env.learn_frame(host, page, GX_TIER_NEAR);
    mem[table_loc.channel].set_timing(1'b1, 8, 40, 100);
    void'(mem[table_loc.channel].add_delay(
        table_loc.caddr, table_loc.caddr, 1'b0, 1'b1, 80_000, 1
    ));
    source_rule = mem[first.channel].add_delay(first.caddr, last.caddr, 1'b1, 1'b1, 0);
    env.sweep_remap_cache();
    env.read_page(host, page);
    env.wait_idle(20_000, "reads with the write-back in flight");
    void'(expect_true(
        mem[first.channel].rule_hits(source_rule) == 0, "reads went to the old frame"
    ));
    cover_hit("review.read_behind_delayed_writeback");
    mem[first.channel].clear_rules();
    env.cycles(80_000);
    mem[table_loc.channel].clear_rules();
    mem[table_loc.channel].set_timing(1'b0, 4, 0, 100);
  endtask

  // A held write completes within its bound while an aggressor fills the table class
  task automatic held_write_under_aggressor();
    int unsigned victim = 0;
    int unsigned aggressor = HOSTS - 1;
    longint unsigned page = 21;
    int unsigned line = 30;
    location_t source = home_of(victim, page, line);
    host_item_t item;
    cpl_status_e status;
    int unsigned id;
    int rule;
    longint unsigned sent;
    longint unsigned latency;
    longint unsigned bound = 300 + 2 * (4096 / SHARE) + 2 * (120 + 16) + 2 * (40 + 16) + 400;
    note("held write while an aggressor thrashes the remap cache");
    env.reg_write(CLASS_SHARE, SHARE);
    host_ctl[aggressor].region_first.delete();
    host_ctl[aggressor].region_lines.delete();
    host_ctl[aggressor].add_region(hline_t'(SWEEP_HPA_PAGE << GX_LINE_W),
                                   setup.sweep_pages * GX_LINES_PER_PAGE);
    host_ctl[aggressor].start_random(20_000, 100, 100);
    env.cycles(2_000);
    host_ctl[victim].keep_responses = 1'b1;
    host_ctl[victim].seen.delete();
    rule = mem[source.channel].add_delay(source.caddr, source.caddr, 1'b1, 1'b0, 300, 1);
    id   = env.take_command_id();
    env.push_command(OP_PIN, env.pool_page(victim, page), 0, GX_TIER_NEAR, 0, 0, 0, id);
    for (int count = 0; count < 100_000 && mem[source.channel].rule_hits(rule) == 0; count++) begin
      env.cycles(1);
    end
    void'(expect_true(mem[source.channel].rule_hits(rule) == 1, "copy read never issued"));
    item = '{GX_OP_WRITE, host_line(victim, page, line), '1, random_line(), 1'b1, 8'd60, DROP_NONE};
    host_ctl[victim].push(item);
    sent = cycle;
    for (int count = 0; count < 100_000 && response_cycle(victim, 60) == 0; count++) env.cycles(1);
    latency = response_cycle(victim, 60) - sent;
    void'(expect_true(
        response_cycle(
            victim, 60
        ) != 0 && latency <= bound,
        $sformatf(
            "held write took %0d cycles under the aggressor, bound %0d", latency, bound)
    ));
    note($sformatf("held write answered in %0d cycles, bound %0d", latency, bound));
    cover_hit("review.held_write_under_aggressor");
    env.wait_completion(id, 400_000, status);
    env.expect_status(status, CPL_DONE, "PIN under the aggressor");
    host_ctl[aggressor].random_left = 0;
    host_ctl[victim].keep_responses = 1'b0;
    mem[source.channel].clear_rules();
    env.reg_write(CLASS_SHARE, setup.class_share);
    env.wait_idle(200_000, "aggressor traffic");
    env.learn_frame(victim, page, GX_TIER_NEAR);
  endtask

  // An owner without response credits does not stop another host on the same bank
  task automatic owner_without_credits();
    int unsigned owner = 0;
    int unsigned other = 1 % HOSTS;
    longint unsigned page = 22;
    longint unsigned other_page = 0;
    location_t first = home_of(owner, page, 0);
    location_t last = home_of(owner, page, 63);
    int unsigned id;
    cpl_status_e status;
    longint unsigned start;
    longint unsigned received;
    note("owner withholds credits while its page migrates");
    for (longint unsigned candidate = 0; candidate < PAGES; candidate += GX_ENTRIES_PER_TLINE) begin
      if (bank_of(
              other, candidate
          ) == bank_of(
              owner, page
          ) && (other != owner || candidate / 16 != page / 16)) begin
        other_page = candidate;
        break;
      end
    end
    void'(mem[first.channel].add_delay(first.caddr, last.caddr, 1'b1, 1'b0, 60));
    host_ctl[owner].withhold_all = 1'b1;
    env.cycles(40);
    id = env.take_command_id();
    env.push_command(OP_PIN, env.pool_page(owner, page), 0, GX_TIER_NEAR, 0, 0, 0, id);
    env.cycles(1_500);
    for (int round = 0; round < 4; round++) env.write_page(owner, page);
    env.cycles(500);
    start = cycle;
    received = host_ctl[other].received;
    for (int index = 0; index < 400; index++) begin
      host_ctl[other].read(host_line(other, other_page + (index % 16), index % 64));
    end
    while (host_ctl[other].received - received < 400 && cycle - start < 20_000) env.cycles(1);
    void'(expect_true(
        host_ctl[other].received - received == 400,
        $sformatf(
            "host %0d on the same bank got %0d of 400 responses in %0d cycles",
            other,
            host_ctl[other].received - received,
            cycle - start)
    ));
    host_ctl[owner].withhold_all = 1'b0;
    env.wait_completion(id, 400_000, status);
    env.expect_status(status, CPL_DONE, "PIN of the owner without credits");
    mem[first.channel].clear_rules();
    env.wait_idle(200_000, "owner after giving credits");
    env.learn_frame(owner, page, GX_TIER_NEAR);
  endtask

  // Writes stream to a page across its commit
  task automatic writes_across_commit();
    int unsigned host = 2 % HOSTS;
    longint unsigned page = 23;
    int unsigned id;
    cpl_status_e status;
    note("back-to-back writes across a commit");
    id = env.take_command_id();
    env.push_command(OP_PIN, env.pool_page(host, page), 0, GX_TIER_NEAR, 0, 0, 0, id);
    for (int round = 0; round < 8; round++) begin
      env.write_page(host, page);
      env.read_page(host, page);
    end
    env.wait_completion(id, 400_000, status);
    env.expect_status(status, CPL_DONE, "PIN under a write stream");
    env.wait_idle(200_000, "write stream");
    env.learn_frame(host, page, GX_TIER_NEAR);
  endtask

  // A host at its MSHR quota parks a write, another operation fills the line, and the host
  // reads its own write back
  task automatic parked_write();
    int unsigned host = 0;
    longint unsigned slow_page = 32;
    longint unsigned page = 48;
    location_t table_loc = model.table_line(env.pool_page(host, slow_page) / GX_ENTRIES_PER_TLINE);
    int unsigned id;
    cpl_status_e status;
    note("parked write, foreign fill, then a read of the same line");
    while (bank_of(host, page) != bank_of(host, slow_page) && page < PAGES) page += 16;
    if (!expect_true(page < PAGES, "no second table line on the same bank")) return;
    void'(mem[table_loc.channel].add_delay(table_loc.caddr, table_loc.caddr, 1'b1, 1'b0, 3_000, 1));
    host_ctl[host].read(host_line(host, slow_page, 0));
    env.cycles(100);
    host_ctl[host].write(host_line(host, page, 3), random_line());
    env.cycles(100);
    id = env.take_command_id();
    env.push_command(OP_PIN, env.pool_page(host, page), 0, GX_TIER_NEAR, 0, 0, 0, id);
    env.cycles(400);
    host_ctl[host].read(host_line(host, page, 3));
    env.wait_completion(id, 400_000, status);
    env.expect_status(status, CPL_DONE, "PIN of the parked line's page");
    env.wait_idle(40_000, "parked requests");
    mem[table_loc.channel].clear_rules();
    env.write_page(host, page);
    env.wait_idle(20_000, "writes after the pin");
    env.learn_frame(host, page, GX_TIER_NEAR);
  endtask

  // Commands on a page whose migration is requested or running
  task automatic commands_during_migration();
    int unsigned host = 3 % HOSTS;
    location_t first;
    location_t last;
    int unsigned ids[3];
    cpl_status_e status;
    note("pin, unpin and demote while a migration runs");
    first = home_of(host, 24, 0);
    last  = home_of(host, 26, 63);
    void'(mem[first.channel].add_delay(first.caddr, last.caddr, 1'b1, 1'b0, 100));
    for (int index = 0; index < 3; index++) ids[index] = env.take_command_id();
    env.push_command(OP_PIN, env.pool_page(host, 24), 0, GX_TIER_NEAR, 0, 0, 0, ids[0]);
    env.push_command(OP_UNPIN, env.pool_page(host, 24), 0, GX_TIER_NEAR, 0, 0, 0, ids[1]);
    env.push_command(OP_DEMOTE, env.pool_page(host, 24), 0, GX_TIER_FAR, 0, 0, 0, ids[2]);
    env.wait_completion(ids[0], 400_000, status);
    env.expect_status(status, CPL_DONE, "PIN");
    env.wait_completion(ids[1], 400_000, status);
    env.expect_status(status, CPL_DONE, "UNPIN waiting for the migration");
    env.wait_completion(ids[2], 400_000, status);
    env.expect_status(status, CPL_DONE, "DEMOTE behind the waiting UNPIN");
    model.on_forced_demotion(host);

    // A second pin waits for the first migration, then finds the page pinned
    for (int index = 0; index < 3; index++) ids[index] = env.take_command_id();
    env.push_command(OP_PIN, env.pool_page(host, 25), 0, GX_TIER_NEAR, 0, 0, 0, ids[0]);
    env.push_command(OP_PIN, env.pool_page(host, 25), 0, GX_TIER_FAR, 0, 0, 0, ids[1]);
    env.push_command(OP_DEMOTE, env.pool_page(host, 25), 0, GX_TIER_FAR, 0, 0, 0, ids[2]);
    env.wait_completion(ids[0], 400_000, status);
    env.expect_status(status, CPL_DONE, "first PIN");
    env.wait_completion(ids[1], 400_000, status);
    env.expect_status(status, CPL_PINNED, "second PIN during the migration");
    env.wait_completion(ids[2], 400_000, status);
    env.expect_status(status, CPL_PINNED, "DEMOTE of the pinned page");
    unpin(host, 25);

    // A demotion while one of the same page runs is refused
    pin(host, 26, GX_TIER_NEAR);
    unpin(host, 26);
    for (int index = 0; index < 2; index++) ids[index] = env.take_command_id();
    env.push_command(OP_DEMOTE, env.pool_page(host, 26), 0, GX_TIER_FAR, 0, 0, 0, ids[0]);
    env.push_command(OP_DEMOTE, env.pool_page(host, 26), 0, GX_TIER_FAR, 0, 0, 0, ids[1]);
    env.wait_completion(ids[1], 400_000, status);
    env.expect_status(status, CPL_BUSY, "DEMOTE during a demotion");
    env.wait_completion(ids[0], 400_000, status);
    env.expect_status(status, CPL_DONE, "DEMOTE");
    model.on_forced_demotion(host);
    mem[first.channel].clear_rules();
    for (int page = 24; page < 27; page++) env.write_page(host, page);
    env.wait_idle(40_000, "writes after the commands");
    env.learn_frame(host, 24, GX_TIER_FAR);
    env.learn_frame(host, 25, GX_TIER_NEAR);
    env.learn_frame(host, 26, GX_TIER_FAR);
  endtask

  // Two writes of one line back to back, with memory free to reorder them
  task automatic write_pairs();
    int unsigned host = 4 % HOSTS;
    note("two writes of one line with reordering memory");
    for (int channel = 0; channel < TB_CHANNELS; channel++) mem[channel].set_timing(1, 16, 200, 90);
    for (int line = 0; line < 64; line++) begin
      host_ctl[host].write(host_line(host, 1, line), random_line());
      host_ctl[host].write(host_line(host, 1, line), random_line(), random_partial_strobe());
      host_ctl[host].write(host_line(host, 1, line), random_line());
      host_ctl[host].read(host_line(host, 1, line));
    end
    env.wait_idle(100_000, "write pairs");
    for (int channel = 0; channel < TB_CHANNELS; channel++) mem[channel].set_timing(0, 4, 0, 100);
    env.settle();
    model.check_data_placement("after write pairs", host);
  endtask

  // Two write-backs of one table line: the one from mid-migration must not land last
  task automatic writebacks_in_order();
    int unsigned host = 5 % HOSTS;
    longint unsigned page = 27;
    location_t table_loc = model.table_line(env.pool_page(host, page) / GX_ENTRIES_PER_TLINE);
    location_t source = home_of(host, page, 63);
    int unsigned id;
    cpl_status_e status;
    note("two write-backs of one table line");
    env.write_page(host, page);
    env.wait_idle(20_000, "writes before the migration");
    mem[table_loc.channel].set_timing(1'b1, 8, 40, 100);
    void'(mem[source.channel].add_delay(source.caddr, source.caddr, 1'b1, 1'b0, 40_000, 1));
    void'(mem[table_loc.channel].add_delay(
        table_loc.caddr, table_loc.caddr, 1'b0, 1'b1, 90_000, 1
    ));
    id = env.take_command_id();
    env.push_command(OP_PIN, env.pool_page(host, page), 0, GX_TIER_NEAR, 0, 0, 0, id);
    env.cycles(1_000);
    env.sweep_remap_cache();
    env.wait_completion(id, 400_000, status);
    env.expect_status(status, CPL_DONE, "PIN across two write-backs");
    env.write_page(host, page);
    env.wait_idle(20_000, "writes after the commit");
    env.sweep_remap_cache();
    env.cycles(90_000);
    mem[source.channel].clear_rules();
    mem[table_loc.channel].clear_rules();
    mem[table_loc.channel].set_timing(1'b0, 4, 0, 100);
    env.learn_frame(host, page, GX_TIER_NEAR);
    env.check_quiescent("after two write-backs");
  endtask

  // An aborted copy does not write into its freed frame after reuse
  task automatic abort_with_copies_in_flight();
    int unsigned host = 6 % HOSTS;
    location_t bad = home_of(host, 28, 5);
    caddr_t near_first = caddr_t'(setup.near_base << GX_LINE_W);
    caddr_t near_last = caddr_t'(((setup.near_base + setup.near_frames) << GX_LINE_W) - 1);
    cpl_status_e status;
    note("abort with copies in flight, then reuse of the destination");
    env.write_page(host, 28);
    env.write_page(host, 29);
    env.wait_idle(20_000, "writes before the abort");
    void'(mem[bad.channel].add_error(bad.caddr, bad.caddr, 1'b1, 1'b0));
    for (int channel = 0; channel < TB_NEAR_CHANS; channel++) begin
      void'(mem[channel].add_delay(near_first, near_last, 1'b0, 1'b1, 6 << setup.epoch_log2, 4));
    end
    pin(host, 28, GX_TIER_NEAR, CPL_FAILED);
    mem[bad.channel].clear_rules();
    pin(host, 29, GX_TIER_NEAR);
    env.cycles(8 << setup.epoch_log2);
    for (int channel = 0; channel < TB_NEAR_CHANS; channel++) mem[channel].clear_rules();
    env.read_page(host, 29);
    env.wait_idle(20_000, "reads after the reuse");
    env.learn_frame(host, 29, GX_TIER_NEAR);
    model.check_data_placement("after the aborted copy", host);
    env.drain_faults();
    void'(expect_true(
        env.take_faults(FAULT_COPY, -1, longint'(env.pool_page(host, 28))) == 1, "no COPY fault"
    ));
    env.faults.delete();
  endtask

  // A host that returns credits slowly holds up neither the epoch nor other migrations
  task automatic slow_credits();
    int unsigned slow = 7 % HOSTS;
    int unsigned other = 0;
    logic [31:0] epoch_start;
    logic [31:0] epoch;
    int unsigned advances = 0;
    note("host returning response credits slowly");
    host_ctl[slow].withhold_percent = 98;
    host_ctl[slow].region_first.delete();
    host_ctl[slow].region_lines.delete();
    host_ctl[slow].add_region(host_line(slow, 64, 0), 32 * GX_LINES_PER_PAGE);
    host_ctl[slow].start_random(3_000, 100, 70);
    env.cycles(2_000);
    env.reg_read(EPOCH, epoch_start);
    for (int sample = 0; sample < 24; sample ++) begin
      env.cycles((1 << setup.epoch_log2) / 4);
      env.reg_read(EPOCH, epoch);
      if (epoch != epoch_start) advances++;
      epoch_start = epoch;
    end
    void'(expect_true(advances >= 4, $sformatf("%0d epoch advances in 6 periods", advances)));
    pin(other, 30, GX_TIER_NEAR);
    host_ctl[slow].withhold_percent = 0;
    env.wait_idle(400_000, "slow host");
    env.write_page(other, 30);
    env.wait_idle(20_000, "writes after the pin");
    env.learn_frame(other, 30, GX_TIER_NEAR);
  endtask

  task automatic run();
    env.cycles(1);
    setup = add_sweep(default_setup(HOSTS, PAGES), HOSTS);
    setup.near_frames = 64;
    for (int host = 0; host < HOSTS; host++) setup.cap[host] = 8;
    setup.mshr_quota[0] = 1;
    tb.reset_block();
    env.configure(setup);
    writeback_buffer();
    held_write_under_aggressor();
    owner_without_credits();
    writes_across_commit();
    parked_write();
    commands_during_migration();
    write_pairs();
    writebacks_in_order();
    abort_with_copies_in_flight();
    slow_credits();
    env.check_quiescent("end of test");
    tb.finish_test();
  endtask

endmodule
