// Main path end to end

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_main;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam longint unsigned PAGES = 64;
  localparam longint unsigned OUTSIDE_HPA_PAGE = 64'h20_0000;

  setup_t setup;
  int unsigned pinned_pages;
  int near_rules[TB_NEAR_CHANS];
  longint unsigned near_hits[TB_NEAR_CHANS];

  // Accesses to frames: every far access, and near accesses inside the near frames
  function automatic longint unsigned frame_accesses();
    longint unsigned total = 0;
    for (int channel = TB_NEAR_CHANS; channel < TB_CHANNELS; channel++) begin
      total += mem[channel].reads + mem[channel].writes;
    end
    for (int channel = 0; channel < TB_NEAR_CHANS; channel++) begin
      total += mem[channel].rule_hits(near_rules[channel]);
    end
    return total;
  endfunction

  // Count host accesses that reach the near frames of each near channel
  task automatic watch_near_frames();
    for (int channel = 0; channel < TB_NEAR_CHANS; channel++) begin
      caddr_t first = caddr_t'(setup.near_base << GX_LINE_W);
      caddr_t last = caddr_t'(((setup.near_base + setup.near_frames) << GX_LINE_W) - 1);
      near_rules[channel] = mem[channel].add_delay(first, last, 1'b1, 1'b1, 0);
    end
  endtask

  function automatic void count_near_frames();
    for (int channel = 0; channel < TB_NEAR_CHANS; channel++) begin
      near_hits[channel] = mem[channel].rule_hits(near_rules[channel]);
    end
  endfunction

  task automatic expect_reg(reg_addr_t addr, logic [31:0] expected, string name);
    logic [31:0] data;
    env.reg_read(addr, data);
    void'(expect_true(
        data == expected, $sformatf("%s reads %0d, expected %0d", name, data, expected)
    ));
  endtask

  task automatic traffic(int unsigned count);
    for (int host = 0; host < HOSTS; host++) begin
      host_ctl[host].region_first.delete();
      host_ctl[host].region_lines.delete();
      host_ctl[host].add_region(host_line(host, 0, 0), PAGES * GX_LINES_PER_PAGE);
      host_ctl[host].add_region(host_line(host, 5, 0), GX_LINES_PER_PAGE);
      host_ctl[host].start_random(count, 40, 50);
    end
  endtask

  // Misses, then hits on the same table lines, on both far channels
  task automatic misses_and_hits();
    note("reads and writes through misses and hits");
    for (int host = 0; host < HOSTS; host++) begin
      line_t data = random_line();
      host_ctl[host].read(host_line(host, 0, 0));
      host_ctl[host].read(host_line(host, 0, 1));
      host_ctl[host].write(host_line(host, 1, 2), data);
      host_ctl[host].read(host_line(host, 1, 2));
      host_ctl[host].write(host_line(host, 1, 2), ~data, 64'hFF00_0000_0000_00FF);
      host_ctl[host].read(host_line(host, 1, 2));
      host_ctl[host].write(host_line(host, 16, 9), data);
      host_ctl[host].read(host_line(host, 17, 9));
      host_ctl[host].read(host_line(host, 16, 9));
    end
    env.wait_idle(20_000, "misses and hits");
    for (int channel = TB_NEAR_CHANS; channel < TB_CHANNELS; channel++) begin
      void'(expect_true(
          mem[channel].reads > 0 && mem[channel].writes > 0,
          $sformatf(
              "%s saw no host reads or writes", mem[channel].name)
      ));
    end
  endtask

  // Accesses outside the extents, or past the pool range, touch no memory
  task automatic firewall();
    longint unsigned accesses;
    logic [31:0] lost;
    int unsigned logged = 0;
    note("firewall errors");
    env.settle();
    env.reg_read(FAULT_LOST, lost);
    accesses = frame_accesses();
    for (int host = 0; host < HOSTS; host++) begin
      host_ctl[host].read(host_line(host, PAGES + 3, 0));
      host_ctl[host].write(host_line(host, PAGES + 4, 1), random_line());
    end
    host_ctl[0].read(hline_t'(((OUTSIDE_HPA_PAGE + 3) << GX_LINE_W) + 7));
    host_ctl[0].write(hline_t'((OUTSIDE_HPA_PAGE + 2) << GX_LINE_W), random_line());
    env.wait_idle(20_000, "firewall errors");
    env.settle(200);
    void'(expect_true(frame_accesses() == accesses, "a firewall error accessed memory"));
    // Faults that find their unit's buffer full are lost and counted
    env.faults.delete();
    env.drain_faults();
    env.reg_read(FAULT_LOST, lost);
    for (int host = 0; host < HOSTS; host++) begin
      logged += env.take_faults(FAULT_FIREWALL, host, longint'(host_line(host, PAGES + 3, 0)));
      logged += env.take_faults(FAULT_FIREWALL, host, longint'(host_line(host, PAGES + 4, 1)));
    end
    logged += env.take_faults(FAULT_FIREWALL, 0);
    void'(expect_true(env.faults.size() == 0, "faults with other codes or addresses logged"));
    void'(expect_true(
        logged + lost == 2 * HOSTS + 2,
        $sformatf(
            "%0d firewall faults logged and %0d lost, %0d expected", logged, lost, 2 * HOSTS + 2)
    ));

    // The pages of extent 2 inside the pool range work, and the overlapping extent 3 loses
    host_ctl[0].write(hline_t'(OUTSIDE_HPA_PAGE << GX_LINE_W), random_line());
    host_ctl[0].read(hline_t'(OUTSIDE_HPA_PAGE << GX_LINE_W));
    host_ctl[0].read(hline_t'(((OUTSIDE_HPA_PAGE + 1) << GX_LINE_W) + 5));
    host_ctl[0].read(host_line(0, 9, 4));
    env.wait_idle(20_000, "extent edges");
  endtask

  // Pin pages of host 0 to near until both near channels hold one
  task automatic promotions();
    longint unsigned parity_seen = 0;
    note("promotion with concurrent traffic");
    traffic(3_000);
    for (int page = 5; page < 9; page++) begin
      env.page_command(OP_PIN, 0, page, GX_TIER_NEAR, CPL_DONE);
      pinned_pages++;
      env.wait_idle(200_000, "traffic around the pin");
      env.learn_frame(0, page, GX_TIER_NEAR);
      parity_seen |= 1 << (model.place_of(env.pool_page(0, page)).frame % TB_NEAR_CHANS);
      if (parity_seen == (1 << TB_NEAR_CHANS) - 1) break;
      traffic(1_000);
    end
    void'(expect_true(
        parity_seen == (1 << TB_NEAR_CHANS) - 1, "pinned pages did not reach every near channel"
    ));
    count_near_frames();
    traffic(1_500);
    env.write_page(0, 5);
    env.read_page(0, 5);
    env.wait_idle(200_000, "traffic on near pages");
    begin
      longint unsigned before_hits[TB_NEAR_CHANS] = near_hits;
      count_near_frames();
      for (int channel = 0; channel < TB_NEAR_CHANS; channel++) begin
        void'(expect_true(
            near_hits[channel] > before_hits[channel],
            $sformatf(
                "no host access reached the near frames of channel %0d", channel)
        ));
      end
    end
    env.check_quiescent("after promotions", 1'b0);
  endtask

  // Demote a page once its freed far frame has come back, and see it land there
  task automatic demotion_and_reclamation();
    logic [31:0] free_far;
    bit matched;
    bit reclaimed;
    longint frame;
    longint unsigned first_freed;
    note("demotion into a reclaimed frame");
    free_far = 0;
    for (int count = 0; count < 2_000 && free_far == 0; count++) begin
      env.reg_read(FREE_FAR, free_far);
      if (free_far == 0) env.cycles(100);
    end
    void'(expect_true(free_far > 0, "no freed far frame came back"));
    env.page_command(OP_DEMOTE, 0, 5, GX_TIER_FAR, CPL_PINNED);
    env.page_command(OP_UNPIN, 0, 5, GX_TIER_FAR, CPL_DONE);
    model.on_forced_demotion(0);
    traffic(2_000);
    env.page_command(OP_DEMOTE, 0, 5, GX_TIER_FAR, CPL_DONE);
    env.wait_idle(200_000, "traffic around the demotion");
    env.learn_frame(0, 5, GX_TIER_FAR);
    frame = longint'(model.place_of(env.pool_page(0, 5)).frame);
    first_freed = env.pool_page(0, 5);
    reclaimed = frame >= longint'(first_freed) && frame < longint'(first_freed + pinned_pages);
    void'(expect_true(
        reclaimed, $sformatf("demoted page on far frame %0d, not a reclaimed one", frame)
    ));
    env.read_page(0, 5);
    env.wait_idle(20_000, "reads of the demoted page");

    // Every freed frame comes back once the deferred-free queue drains
    env.reg_poll(DFQ_COUNT, 32'h3FFF_FFFF, 32'h0, 200_000, "deferred-free queue drain", matched);
    env.reg_read(FREE_FAR, free_far);
    void'(expect_true(
        free_far == pinned_pages - 1,
        $sformatf(
            "FREE_FAR %0d with %0d far frames freed and one reused", free_far, pinned_pages)
    ));
    expect_reg(FREE_NEAR, 32'(setup.near_frames) - (pinned_pages - 1), "FREE_NEAR");
  endtask

  task automatic run();
    env.cycles(1);
    setup = add_sweep(default_setup(HOSTS, PAGES), HOSTS);
    setup.near_frames = 16;
    setup.far_frames = setup.pool_pages;
    for (int host = 0; host < HOSTS; host++) setup.cap[host] = (host == 0) ? 4 : 1;
    setup.extent[0][2] = '{OUTSIDE_HPA_PAGE, 4, setup.host_pool_base[0] + PAGES - 2};
    setup.extent[0][3] = '{host_hpa_page(0) + 8, 4, setup.host_pool_base[0] + 40};
    tb.reset_block();
    env.configure(setup);
    watch_near_frames();
    misses_and_hits();
    firewall();
    promotions();
    expect_reg(host_status(0, HOST_NEAR_OCCUPANCY), pinned_pages, "occupancy of host 0");
    demotion_and_reclamation();
    traffic(1_000);
    env.check_quiescent("end of test");
    tb.finish_test();
  endtask

endmodule
