// Corner cases of migration, epochs and quotas

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_corners;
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

  task automatic traffic(int unsigned count, int first_host = 0);
    for (int host = first_host; host < HOSTS; host++) begin
      host_ctl[host].region_first.delete();
      host_ctl[host].region_lines.delete();
      host_ctl[host].add_region(host_line(host, 32, 0), 16 * GX_LINES_PER_PAGE);
      host_ctl[host].start_random(count, 30, 50);
    end
  endtask

  // Tell whether a pushed command has not completed yet
  function automatic bit status_pending(int unsigned id);
    return !env.completions.exists(id);
  endfunction

  // Response cycle of a tagged request, once it has come
  function automatic longint unsigned response_cycle(int unsigned host, int unsigned tag);
    foreach (host_ctl[host].seen[index]) begin
      if (host_ctl[host].seen[index].rsp.tag == tag) return host_ctl[host].seen[index].cycle;
    end
    return 0;
  endfunction

  // A write arrives while the copy read of its line is outstanding
  task automatic write_during_copy_read();
    int unsigned host = 0;
    longint unsigned page = 3;
    int unsigned line = 17;
    location_t source = home_of(host, page, line);
    host_item_t item;
    cpl_status_e status;
    int unsigned id;
    int rule;
    longint unsigned copy_seen;
    location_t dest;
    note("write while the copy read of its line is outstanding");
    host_ctl[host].keep_responses = 1'b1;
    host_ctl[host].seen.delete();
    rule = mem[source.channel].add_delay(source.caddr, source.caddr, 1'b1, 1'b0, 3_000, 1);
    id   = env.take_command_id();
    env.push_command(OP_PIN, env.pool_page(host, page), 0, GX_TIER_NEAR, 0, 0, 0, id);
    for (int wait_cycles = 0; wait_cycles < 20_000; wait_cycles++) begin
      if (mem[source.channel].rule_hits(rule) > 0) break;
      env.cycles(1);
    end
    copy_seen = cycle;
    if (!expect_true(mem[source.channel].rule_hits(rule) == 1, "copy read of the line not seen"))
      return;
    cover_hit("migration.write_during_copy_read");
    item = '{GX_OP_WRITE, host_line(host, page, line), '1, random_line(), 1'b1, 8'd77, DROP_NONE};
    host_ctl[host].push(item);
    item = '{
        GX_OP_WRITE,
        host_line(host, page, line),
        64'h0F0F,
        random_line(),
        1'b1,
        8'd78,
        DROP_NONE
    };
    host_ctl[host].push(item);
    host_ctl[host].read(host_line(host, page, line));
    host_ctl[host].read(host_line(host, page, line + 1));
    env.wait_completion(id, 400_000, status);
    env.expect_status(status, CPL_DONE, "PIN");
    env.wait_idle(40_000, "requests during the copy");
    void'(expect_true(
        response_cycle(
            host, 77
        ) >= copy_seen + 3_000,
        $sformatf(
            "held write answered at %0d, before its copy at %0d",
            response_cycle(
                host, 77
            ),
            copy_seen + 3_000)
    ));
    env.settle();
    env.learn_frame(host, page, GX_TIER_NEAR);

    // A held write reached both frames
    dest = model.frame_line(model.place_of(env.pool_page(host, page)), line);
    void'(expect_true(
        mem[source.channel].read_line(
            source.caddr
        ) == mem[dest.channel].read_line(
            dest.caddr
        ),
        "held write is not in both frames"
    ));
    mem[source.channel].clear_rules();
    host_ctl[host].keep_responses = 1'b0;
    env.read_page(host, page);
    env.wait_idle(20_000, "reads after the commit");
  endtask

  // The table line of a migrating page leaves the cache in mid-migration. The owner is not the
  // sweeping host, because its held writes stop its own queue on the source channel.
  task automatic evict_while_migrating();
    int unsigned host = 0;
    longint unsigned page = 4;
    location_t source = home_of(host, page, 63);
    cpl_status_e status;
    int unsigned id;
    note("eviction of a table line whose entry is mid-migration");
    env.write_page(host, page);
    env.wait_idle(20_000, "writes before the migration");
    void'(mem[source.channel].add_delay(source.caddr, source.caddr, 1'b1, 1'b0, 60_000, 1));
    id = env.take_command_id();
    env.push_command(OP_PIN, env.pool_page(host, page), 0, GX_TIER_NEAR, 0, 0, 0, id);
    env.cycles(2_000);
    env.write_page(host, page);
    env.sweep_remap_cache();
    if (status_pending(id)) cover_hit("migration.evicted_mid_migration");
    env.read_page(host, page);
    env.wait_completion(id, 400_000, status);
    env.expect_status(status, CPL_DONE, "PIN across an eviction");
    mem[source.channel].clear_rules();
    env.write_page(host, page);
    env.wait_idle(40_000, "accesses after the commit");
    env.learn_frame(host, page, GX_TIER_NEAR);
    env.check_quiescent("after eviction in mid-migration");
  endtask

  // The epoch ring wraps while a far read of three epochs ago is still outstanding. The slow
  // read is on another page than the one promoted, because a copy may wait for earlier reads
  // of its own line.
  task automatic epoch_wrap();
    int unsigned host = 2 % HOSTS;
    longint unsigned page = 5;
    longint unsigned slow_page = 8;
    int unsigned line = 20;
    location_t source = home_of(host, slow_page, line);
    int unsigned period = 1 << setup.epoch_log2;
    logic [31:0] epoch_at_read;
    logic [31:0] epoch;
    logic [31:0] free_far;
    logic [31:0] offset;
    logic [31:0] reached;
    cpl_status_e status;
    host_item_t item;
    bit matched;
    int rule;
    note("epoch wrap with a three-epoch-old far read outstanding");
    env.write_page(host, page);
    env.wait_idle(20_000, "writes before the slow read");
    env.reg_poll(FREE_FAR, 32'h3FFF_FFFF, 32'h0, 200_000, "far tier full", matched);
    host_ctl[host].keep_responses = 1'b1;
    host_ctl[host].seen.delete();
    rule = mem[source.channel].add_delay(source.caddr, source.caddr, 1'b1, 1'b0, 7 * period, 1);
    env.reg_read(EPOCH, epoch_at_read);
    item = '{GX_OP_READ, host_line(host, slow_page, line), '0, '0, 1'b1, 8'd91, DROP_NONE};
    host_ctl[host].push(item);
    env.cycles(200);
    env.command(OP_PIN, env.pool_page(host, page), 0, GX_TIER_NEAR, 0, 0, 0, status);
    env.expect_status(status, CPL_DONE, "PIN with a slow read outstanding");

    // The ring stops three epochs on, host traffic does not, and the old frame is kept
    traffic(2_000, HOSTS > 1 ? 3 % HOSTS : 0);
    // The offset from the read's epoch may only grow, up to three, while the read waits
    reached = 0;
    for (int sample = 0; sample < 5 * 8; sample ++) begin
      env.reg_read(EPOCH, epoch);
      offset = (epoch - epoch_at_read) & 32'h3;
      env.reg_read(FREE_FAR, free_far);
      if (response_cycle(host, 91) != 0) break;
      void'(expect_true(
          offset >= reached,
          $sformatf(
              "epoch moved %0d past the epoch of an outstanding read", offset + 4)
      ));
      if (offset > reached) reached = offset;
      void'(expect_true(free_far == 0, "far frame reused with an old read outstanding"));
      env.cycles(period / 8);
    end
    void'(expect_true(response_cycle(host, 91) == 0, "slow read came back too early"));
    void'(expect_true(
        reached == 3, $sformatf("epoch moved %0d on while the oldest held a read", reached)
    ));
    if (reached == 3) cover_hit("epoch.ring_held_by_old_read");
    env.wait_idle(20 * period, "slow read and traffic");
    env.reg_poll(FREE_FAR, 32'h3FFF_FFFF, 32'h1, 12 * period, "old frame freed after the read",
                 matched);
    env.reg_read(EPOCH, epoch);
    void'(expect_true(((epoch - epoch_at_read) & 32'h3) != 3, "epoch did not move on"));
    mem[source.channel].clear_rules();
    host_ctl[host].keep_responses = 1'b0;
    env.learn_frame(host, page, GX_TIER_NEAR);
  endtask

  // A cap cut below the occupancy is met by demoting that host only, down to its cap. Cap
  // demotions take cold candidates, so the cold scanner runs through the cut.
  task automatic quota_cut();
    int unsigned host = 3 % HOSTS;
    int unsigned other = (host + 1) % HOSTS;
    cpl_status_e status;
    logic [31:0] occupancy;
    logic [31:0] other_before;
    logic [31:0] other_occupancy;
    int unsigned lowest;
    int unsigned moved = 0;
    note("quota cut below the occupancy");
    env.command(OP_QUOTA, 0, host, GX_TIER_NEAR, 1, 4, 0, status);
    env.expect_status(status, CPL_DONE, "QUOTA");
    model.on_quota(host, 1, 4);
    if (other != host) begin
      env.command(OP_PIN, env.pool_page(other, 10), 0, GX_TIER_NEAR, 0, 0, 0, status);
      env.expect_status(status, CPL_DONE, "PIN of the other host");
    end

    // Bring the host to four near pages that are not pinned
    env.reg_read(host_status(host, HOST_NEAR_OCCUPANCY), occupancy);
    while (occupancy + moved < 4) begin
      env.command(OP_PIN, env.pool_page(host, 10 + moved), 0, GX_TIER_NEAR, 0, 0, 0, status);
      env.expect_status(status, CPL_DONE, "PIN");
      env.command(OP_UNPIN, env.pool_page(host, 10 + moved), 0, GX_TIER_NEAR, 0, 0, 0, status);
      env.expect_status(status, CPL_DONE, "UNPIN");
      moved++;
    end
    env.reg_read(host_status(host, HOST_NEAR_OCCUPANCY), occupancy);
    env.reg_read(host_status(other, HOST_NEAR_OCCUPANCY), other_before);
    void'(expect_true(occupancy == 4, $sformatf("occupancy %0d before the cut", occupancy)));
    model.check_occupancy("before the cut", host, occupancy);
    if (other != host) model.check_occupancy("before the cut", other, other_before);
    env.reg_write(SCAN_INTERVAL, 64);
    env.command(OP_QUOTA, 0, host, GX_TIER_NEAR, 1, 2, 0, status);
    env.expect_status(status, CPL_DONE, "QUOTA cut below the occupancy");
    cover_hit("quota.cut_below_occupancy");
    model.on_quota(host, 1, 2);
    traffic(3_000);
    lowest = occupancy;
    for (int sample = 0; sample < 40 && occupancy > 2; sample ++) begin
      env.cycles(1 << setup.epoch_log2);
      env.reg_read(host_status(host, HOST_NEAR_OCCUPANCY), occupancy);
      env.reg_read(host_status(other, HOST_NEAR_OCCUPANCY), other_occupancy);
      model.check_occupancy("during the cut", host, occupancy);
      if (other != host) model.check_occupancy("during the cut", other, other_occupancy);
      if (occupancy < lowest) lowest = occupancy;
      void'(expect_true(occupancy <= lowest, "occupancy rose while over the cap"));
      if (other != host) begin
        void'(expect_true(other_occupancy == other_before, "other host's page demoted"));
      end
    end
    void'(expect_true(occupancy == 2, $sformatf("occupancy %0d after the cut to 2", occupancy)));
    env.cycles(4 << setup.epoch_log2);
    env.reg_read(host_status(host, HOST_NEAR_OCCUPANCY), occupancy);
    model.check_occupancy("after the cut", host, occupancy);
    void'(expect_true(occupancy == 2, $sformatf("occupancy went on to %0d", occupancy)));
    env.reg_write(SCAN_INTERVAL, 0);
    env.wait_idle(200_000, "traffic during the cut");

    // Find where the pages went, after making each unique
    for (int page = 10; page < 10 + moved; page++) env.write_page(host, page);
    env.wait_idle(20_000, "writes after the cut");
    env.settle();
    for (int page = 10; page < 10 + moved; page++) begin
      gx_tier_e tier = (env.find_frame(
          host, page, GX_TIER_NEAR, 1'b0
      ) >= 0) ? GX_TIER_NEAR : GX_TIER_FAR;
      if (tier == GX_TIER_FAR) model.on_forced_demotion(host);
      env.learn_frame(host, page, tier);
    end
    if (other != host) env.learn_frame(other, 10, GX_TIER_NEAR);
  endtask

  // The owner is flushed while its page migrates and it writes the page
  task automatic flush_while_migrating();
    int unsigned host = HOSTS - 1;
    longint unsigned page = 6;
    location_t first = home_of(host, page, 0);
    location_t last = home_of(host, page, 63);
    cpl_status_e status;
    int unsigned id;
    note("flush of the owner while its page migrates");
    void'(mem[first.channel].add_delay(first.caddr, last.caddr, 1'b1, 1'b0, 150));
    id = env.take_command_id();
    env.push_command(OP_PIN, env.pool_page(host, page), 0, GX_TIER_NEAR, 0, 0, 0, id);
    for (int round = 0; round < 3; round++) env.write_page(host, page);
    env.cycles(500);
    if (status_pending(id)) cover_hit("migration.owner_flushed");
    host_ctl[host].flush = 1'b1;
    for (int count = 0; count < 40_000 && tb.flush_done[host] !== 1'b1; count++) env.cycles(1);
    void'(expect_true(tb.flush_done[host] === 1'b1, "flush_done not raised"));
    host_ctl[host].flush = 1'b0;
    env.wait_completion(id, 400_000, status);
    env.expect_status(status, CPL_DONE, "PIN across the flush");
    mem[first.channel].clear_rules();
    env.read_page(host, page);
    env.wait_idle(20_000, "reads after the flush");
    env.learn_frame(host, page, GX_TIER_NEAR);
  endtask

  task automatic run();
    env.cycles(1);
    setup = add_sweep(default_setup(HOSTS, PAGES), HOSTS);
    setup.far_frames = setup.pool_pages;
    setup.near_frames = 32;
    for (int host = 0; host < HOSTS; host++) setup.cap[host] = 4;
    tb.reset_block();
    env.configure(setup);
    epoch_wrap();
    write_during_copy_read();
    evict_while_migrating();
    flush_while_migrating();
    quota_cut();
    env.check_quiescent("end of test");
    tb.finish_test();
  endtask

endmodule
