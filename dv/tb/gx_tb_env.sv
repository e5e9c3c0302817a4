// Test library

package gx_tb_env_pkg;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_regs_pkg::*;

  // The library is a class, so that its tasks are called and not copied into every test
  class gx_tb_env;
    setup_t setup;
    fault_t faults[$];
    cpl_t completions[int unsigned];
    int unsigned next_command_id;

    task cycles(int unsigned count);
      repeat (count) @(tick);
    endtask

    // One APB transfer through the requester
    task apb_transfer(bit is_write, logic [15:0] addr, logic [31:0] data, logic [3:0] strobe,
                      output logic [31:0] read_data, output logic error);
      int unsigned id = apb_issued++;
      apb_requests.push_back('{is_write, addr, data, strobe});
      while (apb_completed <= id) @(tick);
      read_data = apb_result_data[id];
      error = apb_result_error[id];
      apb_result_data.delete(id);
      apb_result_error.delete(id);
    endtask

    task apb_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strobe, output logic error);
      logic [31:0] unused;
      apb_transfer(1'b1, addr, data, strobe, unused, error);
    endtask

    task apb_read(logic [15:0] addr, output logic [31:0] data, output logic error);
      apb_transfer(1'b0, addr, '0, '0, data, error);
    endtask

    // Write that must complete without an error
    task apb_write_ok(logic [15:0] addr, logic [31:0] data);
      logic error;
      apb_write(addr, data, 4'hF, error);
      if (error !== 1'b0) fail($sformatf("APB write %h to %h: pslverr", data, addr));
    endtask

    // Read that must complete without an error
    task apb_read_ok(logic [15:0] addr, output logic [31:0] data);
      logic error;
      apb_read(addr, data, error);
      if (error !== 1'b0) fail($sformatf("APB read at %h: pslverr", addr));
      if ($isunknown(data)) fail($sformatf("APB read at %h: data %h has unknown bits", addr, data));
    endtask

    // Wait until every host has sent its requests and seen their responses
    task wait_idle(longint unsigned limit = 200_000, string what = "traffic");
      longint unsigned start = cycle;
      bit idle;
      do begin
        @(tick);
        idle = 1'b1;
        for (int host = 0; host < TB_HOSTS; host++) idle &= host_ctl[host].idle();
      end while (!idle && cycle - start < limit);
      if (expect_true(idle, $sformatf("%s did not finish in %0d cycles", what, limit))) begin
        note($sformatf("%s finished after %0d cycles", what, cycle - start));
      end
    endtask

    // Wait for the memory models to have nothing in flight
    task settle(int unsigned length = 400);
      repeat (length) @(tick);
    endtask

    task reg_write(reg_addr_t addr, logic [31:0] data);
      apb_write_ok(addr, data);
    endtask

    task reg_read(reg_addr_t addr, output logic [31:0] data);
      apb_read_ok(addr, data);
    endtask

    // Poll a register until the masked value matches
    task reg_poll(reg_addr_t addr, logic [31:0] mask, logic [31:0] value, longint unsigned limit,
                  string what, output bit matched);
      logic [31:0] data;
      longint unsigned start = cycle;
      matched = 1'b0;
      do begin
        reg_read(addr, data);
        if ((data & mask) == value) matched = 1'b1;
        else cycles(16);
      end while (!matched && cycle - start < limit);
      void'(expect_true(
          matched, $sformatf("%s: register %h reads %h after %0d cycles", what, addr, data, limit)
      ));
    endtask

    // Read every entry of the fault log into the fault list
    task drain_faults();
      logic [31:0] head;
      logic [31:0] info_low;
      logic [31:0] info_high;
      for (int count = 0; count < 64; count++) begin
        reg_read(FAULT, head);
        if (!head[VALID_BIT]) break;
        reg_read(FAULT_INFO_LO, info_low);
        reg_read(FAULT_INFO_HI, info_high);
        faults.push_back('{fault_code_e'(head[3:0]), 32'(head[6:4]), 32'(head[15:8]),
                         {info_high[11:0], info_low}});
        note($sformatf("fault %s", fault_text(faults[$])));
      end
    endtask

    // Count the logged faults with this code and host, and take them off the list
    function int unsigned take_faults(fault_code_e code, int host = -1, longint info = -1);
      int unsigned count = 0;
      for (int index = faults.size() - 1; index >= 0; index--) begin
        if (faults[index].code == code && (host < 0 || faults[index].host == host) &&
            (info < 0 || faults[index].info == 44'(info))) begin
          faults.delete(index);
          count++;
        end
      end
      return count;
    endfunction

    // Push one command and wait for its completion
    task command(cmd_op_e op, longint unsigned page, int unsigned host, gx_tier_e tier,
                 longint unsigned reserve_value, longint unsigned cap_value,
                 int unsigned budget_value, output cpl_status_e status,
                 input longint unsigned limit = 400_000);
      int unsigned id = next_command_id;
      next_command_id = (next_command_id + 1) % 256;
      push_command(op, page, host, tier, reserve_value, cap_value, budget_value, id);
      wait_completion(id, limit, status);
    endtask

    // Check the status that a command completed with
    function void expect_status(cpl_status_e status, cpl_status_e expected, string what);
      void'(expect_true(
          status == expected,
          $sformatf(
              "%s completed %s, expected %s", what, status.name(), expected.name())
      ));
    endfunction

    // Run a command on one page of a host and check its status
    task page_command(cmd_op_e op, int unsigned host, longint unsigned page, gx_tier_e tier,
                      cpl_status_e expected);
      cpl_status_e status;
      command(op, pool_page(host, page), 0, tier, 0, 0, 0, status);
      expect_status(status, expected, $sformatf("%s of host %0d page %0d", op.name(), host, page));
    endtask

    task push_command(cmd_op_e op, longint unsigned page, int unsigned host, gx_tier_e tier,
                      longint unsigned reserve_value, longint unsigned cap_value,
                      int unsigned budget_value, int unsigned id);
      reg_write(CMD_PAGE, 32'(page));
      reg_write(CMD_TARGET, (32'(tier) << CMD_TARGET_TIER) | 32'(host));
      reg_write(CMD_RESERVE, 32'(reserve_value));
      reg_write(CMD_CAP, 32'(cap_value));
      reg_write(CMD_BUDGET, 32'(budget_value));
      reg_write(CMD, (32'(id) << CMD_ID_SHIFT) | 32'(op));
      note($sformatf("command %s id %0d page %0d host %0d", op.name(), id, page, host));
    endtask

    function int unsigned take_command_id();
      int unsigned id = next_command_id;
      next_command_id = (next_command_id + 1) % 256;
      return id;
    endfunction

    task wait_completion(int unsigned id, longint unsigned limit, output cpl_status_e status);
      longint unsigned start = cycle;
      logic [31:0] data;
      while (!completions.exists(
          id
      ) && cycle - start < limit) begin
        reg_read(CPL, data);
        if (data[VALID_BIT]) begin
          cpl_t entry = cpl_t'(data);
          completions[32'(entry.id)] = entry;
        end else begin
          cycles(32);
        end
      end
      if (!expect_true(
              completions.exists(
                  id
              ),
              $sformatf(
                  "command %0d: no completion in %0d cycles", id, limit)
          )) begin
        status = CPL_FAILED;
        return;
      end
      status = completions[id].status;
      note($sformatf("command %0d completed %s", id, status.name()));
      completions.delete(id);
    endtask

    // Program the block as the configuration sequence gives, and mirror it in the model
    task configure(setup_t value, bit run_init = 1'b1);
      bit matched;
      cpl_status_e status;
      logic [31:0] data;
      setup = value;
      note("configuring");
      reg_write(TABLE_BASE, 32'(value.table_base));
      reg_write(NEAR_BASE, 32'(value.near_base));
      reg_write(FAR_BASE, 32'(value.far_base));
      reg_write(NEAR_STACK_BASE, 32'(value.near_stack_base));
      reg_write(FAR_STACK_BASE, 32'(value.far_stack_base));
      reg_write(DFQ_BASE, 32'(value.dfq_base));
      reg_write(POOL_PAGES, 32'(value.pool_pages));
      reg_write(NEAR_FRAMES, 32'(value.near_frames));
      reg_write(FAR_FRAMES, 32'(value.far_frames));
      reg_write(CLASS_SHARE, value.class_share);
      reg_write(EPOCH_PERIOD_LOG2, value.epoch_log2);
      reg_write(CREDIT_TIMEOUT, value.credit_timeout);
      reg_write(INT_MASK, value.int_mask);
      model.table_base = value.table_base;
      model.near_base = value.near_base;
      model.far_base = value.far_base;
      model.near_stack_base = value.near_stack_base;
      model.far_stack_base = value.far_stack_base;
      model.dfq_base = value.dfq_base;
      model.pool_pages = value.pool_pages;
      model.near_frames = value.near_frames;
      model.far_frames = value.far_frames;

      // Run table-init
      if (run_init) begin
        reg_write(CTRL, 32'h1 << CTRL_TABLE_INIT);
        reg_poll(STATUS, 32'h1 << STATUS_INIT_DONE, 32'h1 << STATUS_INIT_DONE,
                 value.pool_pages * 4 + 20_000, "table-init", matched);
        reg_read(STATUS, data);
        void'(expect_true(
            !data[STATUS_INIT_REFUSED] && !data[STATUS_INIT_BUSY],
            $sformatf(
                "table-init status %h", data)
        ));
        model.place.delete();
      end

      // Hosts, extents and quotas
      for (int host = 0; host < int'(TB_HOSTS); host++) begin
        reg_write(host_config(host, HOST_POOL_BASE), 32'(value.host_pool_base[host]));
        reg_write(host_config(host, HOST_POOL_PAGES), 32'(value.host_pool_pages[host]));
        reg_write(host_config(host, HOST_WEIGHT), value.weight[host]);
        reg_write(host_config(host, HOST_TRACKER_MIN), value.tracker_min[host]);
        reg_write(host_config(host, HOST_TRACKER_MAX), value.tracker_max[host]);
        reg_write(host_config(host, HOST_LINE_QUOTA), value.line_quota[host]);
        reg_write(host_config(host, HOST_MSHR_QUOTA), value.mshr_quota[host]);
        reg_write(host_config(host, HOST_SLOT_LIMIT), value.slot_limit[host]);
        model.host_pool_base[host]  = value.host_pool_base[host];
        model.host_pool_pages[host] = value.host_pool_pages[host];
        for (int index = 0; index < int'(TB_CFG.extents); index++) begin
          extent_t entry = value.extent[host][index];
          reg_write(extent_reg(host, index, EXT_BASE_PAGE_LO), entry.base_page[31:0]);
          reg_write(extent_reg(host, index, EXT_BASE_PAGE_HI), 32'(entry.base_page[39:32]));
          reg_write(extent_reg(host, index, EXT_PAGE_COUNT), 32'(entry.page_count));
          reg_write(extent_reg(host, index, EXT_POOL_PAGE), 32'(entry.pool_page));
          model.extent[host][index] = entry;
        end
      end
      for (int host = 0; host < int'(TB_HOSTS); host++) begin
        command(OP_QUOTA, 0, host, GX_TIER_NEAR, value.reserve[host], value.cap[host],
                value.budget[host], status, 20_000);
        void'(expect_true(
            status == CPL_DONE, $sformatf("QUOTA of host %0d: %s", host, status.name())
        ));
        model.on_quota(host, value.reserve[host], value.cap[host]);
      end
      reg_write(CTRL, 32'(value.enable) << CTRL_ENABLE);
      note("configured");
    endtask

    // Pool page of the host's k-th page
    function longint unsigned pool_page(int unsigned host, longint unsigned page);
      return setup.host_pool_base[host] + page;
    endfunction

    // Far frame of a line address on a far channel
    function longint unsigned far_frame(int unsigned channel, caddr_t caddr);
      return ((longint'(caddr >> GX_LINE_W)) - setup.far_base) * TB_FAR_CHANS +
          (channel - TB_NEAR_CHANS);
    endfunction

    // Turn on automatic promotion and wait until the next epoch has started
    task start_promotion(int unsigned class_share);
      logic [31:0] epoch;
      bit matched;
      reg_write(CLASS_SHARE, class_share);
      reg_write(SAMPLE_LOG2, 0);
      reg_write(POLICY_CTRL, 32'h1 << POLICY_PROMOTE);
      reg_read(EPOCH, epoch);
      reg_poll(EPOCH, 32'h3, (epoch + 1) & 32'h3, 4 << setup.epoch_log2, "epoch advance",
               matched);
      cycles(64);
    endtask

    // Host that owns the page of a host access seen at a channel, or -1 for another region
    int owner_cache[longint unsigned];

    function int host_of_access(int unsigned channel, caddr_t caddr);
      longint unsigned slot = longint'(caddr) >> GX_LINE_W;
      longint unsigned key = (longint'(channel) << 40) | slot;
      bit is_near = channel < TB_NEAR_CHANS;
      longint unsigned base = is_near ? setup.near_base : setup.far_base;
      int unsigned chans = is_near ? TB_NEAR_CHANS : TB_FAR_CHANS;
      int unsigned index = is_near ? channel : channel - TB_NEAR_CHANS;
      longint unsigned frame;
      longint page = -1;
      int owner = -1;
      if (owner_cache.exists(key)) return owner_cache[key];
      if (slot >= base) begin
        frame = (slot - base) * longint'(chans) + longint'(index);
        foreach (model.place[moved]) begin
          if (model.place[moved].tier == (is_near ? GX_TIER_NEAR : GX_TIER_FAR) &&
              model.place[moved].frame == frame) begin
            page = longint'(moved);
          end
        end
        if (page < 0 && !is_near && !model.place.exists(frame)) page = longint'(frame);
      end
      for (int host = 0; host < int'(TB_HOSTS) && page >= 0; host++) begin
        if (page >= longint'(setup.host_pool_base[host]) &&
            page < longint'(setup.host_pool_base[host] + setup.host_pool_pages[host])) begin
          owner = host;
        end
      end
      owner_cache[key] = owner;
      return owner;
    endfunction

    // Read the first table lines of every host, so that no grant waits on a miss
    task warm_table(int unsigned table_lines);
      for (int host = 0; host < TB_HOSTS; host++) begin
        for (int line = 0; line < table_lines; line++) begin
          host_ctl[host].read(host_line(host, line * GX_ENTRIES_PER_TLINE, 0));
        end
      end
      wait_idle(20_000, "warm-up");
    endtask

    // Write every line of a page, so that its content is found in one frame only
    task write_page(int unsigned host, longint unsigned page);
      for (int unsigned line = 0; line < GX_LINES_PER_PAGE; line++) begin
        host_ctl[host].write(host_line(host, page, line), random_line());
      end
    endtask

    task read_page(int unsigned host, longint unsigned page);
      for (int unsigned line = 0; line < GX_LINES_PER_PAGE; line++) begin
        host_ctl[host].read(host_line(host, page, line));
      end
    endtask

    // Find the one frame of a tier that holds every known line of a page, at quiescence
    function longint find_frame(int unsigned host, longint unsigned page, gx_tier_e tier,
                                bit report = 1'b1);
      longint unsigned frames = (tier == GX_TIER_NEAR) ? setup.near_frames : setup.far_frames;
      longint unsigned home = pool_page(host, page);
      longint found = -1;
      int unsigned match_count = 0;
      for (longint unsigned frame = 0; frame < frames; frame++) begin
        bit all_match = 1'b1;
        location_t first = model.frame_line('{tier, frame}, 0);
        if (!mem[first.channel].lines.exists(
                first.caddr
            ) && !(tier == GX_TIER_FAR && frame == home)) begin
          continue;
        end
        for (int unsigned line = 0; line < GX_LINES_PER_PAGE && all_match; line++) begin
          shadow_t   value = model.shadow_of(host, host_line(host, page, line));
          location_t where = model.frame_line('{tier, frame}, line);
          if (mismatch_bytes(
                  mem[where.channel].read_line(where.caddr), value.data, value.known
              ) != '0) begin
            all_match = 1'b0;
          end
        end
        if (all_match) begin
          found = longint'(frame);
          match_count++;
        end
      end
      if (match_count != 1) begin
        if (!report) return -1;
        fail($sformatf(
             "host %0d page %0d: %0d %s frames hold its data",
             host,
             page,
             match_count,
             tier == GX_TIER_NEAR ? "near" : "far"
             ));
        return -1;
      end
      return found;
    endfunction

    // Learn where a migrated page went, at quiescence, and check it is a legal frame
    function void learn_frame(int unsigned host, longint unsigned page, gx_tier_e tier);
      longint frame = find_frame(host, page, tier);
      if (frame < 0) return;
      foreach (model.place[other]) begin
        if (other != pool_page(
                host, page
            ) && model.place[other].tier == tier &&
                model.place[other].frame == longint'(frame)) begin
          fail($sformatf(
               "host %0d page %0d moved onto the frame of pool page %0d", host, page, other));
        end
      end
      model.move_page(pool_page(host, page), tier, longint'(frame));
      owner_cache.delete();
      note($sformatf(
           "host %0d page %0d is on %s frame %0d",
           host,
           page,
           tier == GX_TIER_NEAR ? "near" : "far",
           frame
           ));
    endfunction

    // Read one line of every sweep table line, which pushes every other line out of the cache
    task sweep_remap_cache();
      int unsigned host = TB_HOSTS - 1;
      longint unsigned lines = setup.sweep_pages / 64'(GX_ENTRIES_PER_TLINE);
      if (!expect_true(
              lines > 0, "sweep of the remap cache asked for without a sweep extent"
          )) begin
        return;
      end
      note($sformatf("sweeping the remap cache with %0d table lines", lines));

      // Lift the quotas of the sweeping host, so that it evicts other lines and not its own
      reg_write(host_config(host, HOST_LINE_QUOTA), 0);
      reg_write(host_config(host, HOST_MSHR_QUOTA), 0);
      reg_write(host_config(host, HOST_TRACKER_MAX), 0);
      for (longint unsigned index = 0; index < lines; index++) begin
        host_ctl[host].read(hline_t'((SWEEP_HPA_PAGE + index * GX_ENTRIES_PER_TLINE) << GX_LINE_W));
      end
      wait_idle(lines * 8 + 50_000, "remap cache sweep");
      reg_write(host_config(host, HOST_LINE_QUOTA), setup.line_quota[host]);
      reg_write(host_config(host, HOST_MSHR_QUOTA), setup.mshr_quota[host]);
      reg_write(host_config(host, HOST_TRACKER_MAX), setup.tracker_max[host]);
    endtask

    // Check the remap table, placement and quotas at quiescence
    task check_quiescent(string when, bit table_check = 1'b1);
      longint unsigned occupancy[GX_MAX_HOSTS];
      logic [31:0] data;
      wait_idle(400_000, when);
      settle();
      model.check_data_placement(when);
      if (!table_check) return;
      sweep_remap_cache();
      settle();
      model.check_table(when, occupancy);
      model.check_quota(when, occupancy);
      for (int host = 0; host < int'(TB_HOSTS); host++) begin
        reg_read(host_status(host, HOST_NEAR_OCCUPANCY), data);
        void'(expect_true(
            data == 32'(occupancy[host]),
            $sformatf(
                "%s: host %0d occupancy register %0d, table holds %0d",
                when,
                host,
                data,
                occupancy[host])
        ));
      end
    endtask
  endclass

  gx_tb_env env;

  // Epoch advances counted from reads of EPOCH, each passed to the model
  class gx_tb_epoch_watch;
    logic [31:0] seen;
    int unsigned advances;

    // Set while another process polls, so that a waiter only watches the count
    bit polled_elsewhere;

    // Take EPOCH as it is, after a reset or a configuration
    task sync();
      env.reg_read(EPOCH, seen);
    endtask

    // Read EPOCH and count the advances since the last read
    task poll();
      logic [31:0] epoch;
      int unsigned steps;
      env.reg_read(EPOCH, epoch);
      steps = (epoch - seen) & 32'h3;
      void'(expect_true(steps <= 1, $sformatf("epoch moved %0d between two reads", steps)));
      repeat (steps) model.on_epoch_advance();
      advances += steps;
      seen = epoch;
    endtask

    task wait_advances(int unsigned count, longint unsigned limit);
      int unsigned target = advances + count;
      longint unsigned start = cycle;
      while (advances < target && cycle - start < limit) begin
        if (!polled_elsewhere) poll();
        env.cycles(8);
      end
      void'(expect_true(advances >= target, $sformatf("no epoch advance in %0d cycles", limit)));
    endtask
  endclass

  // Pins and page moves made by commands run one at a time, with no policy migrations
  class gx_tb_command_book;
    bit pinned[longint unsigned];
    bit moved[longint unsigned];
    int unsigned pin_count;
    int unsigned migrations;

    // Pages of each host, from its first, that count toward its near occupancy
    longint unsigned pages;

    function new(longint unsigned pages);
      this.pages = pages;
    endfunction

    function int unsigned near_pages(int unsigned host);
      int unsigned count = 0;
      for (longint unsigned page = 0; page < pages; page++) begin
        if (model.place_of(env.pool_page(host, page)).tier == GX_TIER_NEAR) count++;
      end
      return count;
    endfunction

    // Status a command must complete with
    function cpl_status_e expected_status(cmd_op_e op, int unsigned host, longint unsigned page,
                                          gx_tier_e tier, setup_t setup);
      longint unsigned pool = env.pool_page(host, page);
      int unsigned occupancy = near_pages(host);
      case (op)
        OP_PIN: begin
          if (pinned.exists(pool)) return CPL_PINNED;
          if (pin_count >= TB_CFG.pin_entries) return CPL_PIN_FULL;
          if (tier == GX_TIER_NEAR && longint'(occupancy) >= longint'(setup.cap[host])) begin
            return CPL_INFEASIBLE;
          end
          return CPL_DONE;
        end
        OP_UNPIN: return pinned.exists(pool) ? CPL_DONE : CPL_UNKNOWN_PAGE;
        OP_DEMOTE: begin
          if (pinned.exists(pool)) return CPL_PINNED;
          if (longint'(occupancy) - 1 < longint'(setup.reserve[host])) return CPL_BELOW_RESERVE;
          return CPL_DONE;
        end
        default:  return CPL_FAILED;
      endcase
    endfunction

    // Apply a command that completed with CPL_DONE to the model
    function void apply(cmd_op_e op, int unsigned host, longint unsigned page, gx_tier_e tier);
      longint unsigned pool = env.pool_page(host, page);
      place_t where = model.place_of(pool);
      case (op)
        OP_PIN: begin
          pinned[pool] = 1'b1;
          pin_count++;
          if (where.tier != tier) begin
            if (tier == GX_TIER_FAR) model.on_forced_demotion(host);
            model.move_page(pool, tier, '1);
            moved[pool] = 1'b1;
            migrations++;
          end
        end
        OP_UNPIN: begin
          pinned.delete(pool);
          pin_count--;
        end
        OP_DEMOTE: begin
          if (where.tier != GX_TIER_FAR) begin
            model.on_forced_demotion(host);
            model.move_page(pool, GX_TIER_FAR, '1);
            moved[pool] = 1'b1;
            migrations++;
          end
        end
        default: ;
      endcase
    endfunction

    // Run one command, check its status and apply it
    task run(cmd_op_e op, int unsigned host, longint unsigned page, gx_tier_e tier, setup_t setup);
      cpl_status_e expected = expected_status(op, host, page, tier, setup);
      cpl_status_e status;
      env.command(op, env.pool_page(host, page), 0, tier, 0, 0, 0, status);
      void'(expect_true(
          status == expected,
          $sformatf(
              "%s %s of host %0d page %0d completed %s, expected %s",
              op.name(),
              tier == GX_TIER_NEAR ? "near" : "far",
              host,
              page,
              status.name(),
              expected.name())
      ));
      if (status == CPL_DONE) apply(op, host, page, tier);
    endtask

    // Make every moved page unique in memory, then find its frame
    task learn_moved_pages();
      foreach (moved[pool]) begin
        for (int host = 0; host < int'(TB_HOSTS); host++) begin
          if (owns(host, pool)) env.write_page(host, pool - env.setup.host_pool_base[host]);
        end
      end
      env.wait_idle(100_000, "writes to moved pages");
      env.settle();
      foreach (moved[pool]) begin
        for (int host = 0; host < int'(TB_HOSTS); host++) begin
          if (owns(host, pool)) begin
            env.learn_frame(host, pool - env.setup.host_pool_base[host], model.place_of(pool).tier);
          end
        end
      end
    endtask

    function bit owns(int unsigned host, longint unsigned pool);
      return pool >= env.setup.host_pool_base[host] &&
          pool < env.setup.host_pool_base[host] + env.setup.host_pool_pages[host];
    endfunction
  endclass

endpackage
