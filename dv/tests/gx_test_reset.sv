// Reset, the first cycle after it, and reset in mid-traffic

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_reset;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam longint unsigned PAGES = 32;

  setup_t setup;

  function automatic longint unsigned memory_accesses();
    longint unsigned total = 0;
    for (int channel = 0; channel < TB_CHANNELS; channel++) begin
      total += mem[channel].reads + mem[channel].writes;
    end
    return total;
  endfunction

  // Present a request on every port and an APB read while reset ends
  task automatic reset_with_probes(int unsigned length);
    logic [31:0] data;
    logic error;
    int unsigned waited;
    for (int host = 0; host < HOSTS; host++) begin
      host_ctl[host].reset_probe = 1'b1;
      host_ctl[host].probe = '{GX_OP_WRITE, 8'd200, host_line(host, 0, 0), '1, random_line()};
    end
    tb.u_apb.hold_through_reset(BUILD);
    tb.reset_block(length);
    tb.u_apb.finish_held(data, error, waited);
    void'(expect_true(
        waited == 1 && data == ((HOSTS == 8) ? BUILD_LARGE : BUILD_SMALL) && error == 1'b0,
        $sformatf(
            "APB read across the end of reset: %0d wait states, data %h, error %b",
            waited,
            data,
            error)
    ));
  endtask

  task automatic expect_credits(string when);
    env.cycles(40);
    for (int host = 0; host < HOSTS; host++) begin
      void'(expect_true(
          host_ctl[host].credits == 16,
          $sformatf(
              "%s: host %0d holds %0d request credits", when, host, host_ctl[host].credits)
      ));
    end
  endtask

  task automatic expect_no_faults(string when);
    env.faults.delete();
    env.drain_faults();
    void'(expect_true(
        env.faults.size() == 0, $sformatf("%s: %0d faults logged", when, env.faults.size())
    ));
    env.faults.delete();
  endtask

  // Before configuration every request is a firewall error and touches no memory
  task automatic unconfigured_access(string when);
    longint unsigned accesses = memory_accesses();
    for (int host = 0; host < HOSTS; host++) host_ctl[host].read(host_line(host, 1, 2));
    env.wait_idle(2_000, when);
    env.settle(200);
    void'(expect_true(
        memory_accesses() == accesses, $sformatf("%s: unconfigured block accessed memory", when)
    ));
    env.faults.delete();
    env.drain_faults();
    for (int host = 0; host < HOSTS; host++) begin
      void'(expect_true(
          env.take_faults(
              FAULT_FIREWALL, host, longint'(host_line(host, 1, 2))
          ) == 1,
          $sformatf(
              "%s: no FIREWALL fault for host %0d", when, host)
      ));
    end
    void'(expect_true(
        env.faults.size() == 0, $sformatf("%s: %0d other faults", when, env.faults.size())
    ));
  endtask

  task automatic bring_up();
    env.configure(setup);
    for (int host = 0; host < HOSTS; host++) begin
      model.preload_pages(host, setup.host_pool_base[host], PAGES);
      host_ctl[host].region_first.delete();
      host_ctl[host].region_lines.delete();
      host_ctl[host].add_region(host_line(host, 0, 0), PAGES * GX_LINES_PER_PAGE);
    end
  endtask

  task automatic traffic(int unsigned count);
    for (int host = 0; host < HOSTS; host++) host_ctl[host].start_random(count, 50, 50);
  endtask

  task automatic stop_traffic();
    for (int host = 0; host < HOSTS; host++) begin
      host_ctl[host].random_left = 0;
      host_ctl[host].items.delete();
    end
  endtask

  // Reset with requests in flight on every channel, and a migration running
  task automatic reset_in_traffic(int unsigned round);
    cpl_status_e status;
    int unsigned id;
    note($sformatf("reset in mid-traffic, round %0d", round));
    traffic(4_000);
    id = env.take_command_id();
    env.push_command(OP_PIN, env.pool_page(0, 3), 0, GX_TIER_NEAR, 0, 0, 0, id);
    env.cycles(600 + 300 * round);
    stop_traffic();
    reset_with_probes(3 + round);
    expect_credits("after a reset in traffic");
    expect_no_faults("after a reset in traffic");
    unconfigured_access("first accesses after a reset in traffic");
    bring_up();
    traffic(600);
    env.wait_idle(200_000, "traffic after the reset");
    env.check_quiescent($sformatf("after reset round %0d", round), 1'b0);
  endtask

  task automatic run();
    setup = default_setup(HOSTS, 64);
    setup.far_frames = setup.pool_pages + 64;

    // The very first reset, with probes and an APB read across its end
    env.cycles(1);
    for (int host = 0; host < HOSTS; host++) host_ctl[host].read(host_line(host, 1, 2));
    reset_with_probes(8);
    env.wait_idle(2_000, "access in the first cycles after reset");
    for (int host = 0; host < HOSTS; host++) begin
      void'(expect_true(host_ctl[host].first_credit_cycle > 0,
                        $sformatf("host %0d got no credit", host)));
    end
    expect_credits("after reset");
    env.faults.delete();
    env.drain_faults();
    for (int host = 0; host < HOSTS; host++) begin
      void'(expect_true(
          env.take_faults(
              FAULT_FIREWALL, host
          ) == 1,
          $sformatf(
              "host %0d: probe logged or first access not logged", host)
      ));
    end
    void'(expect_true(env.faults.size() == 0, "probes during reset were logged"));
    unconfigured_access("before configuration");

    // Normal operation, then resets in mid-traffic
    bring_up();
    traffic(800);
    env.wait_idle(200_000, "traffic after configuration");
    env.check_quiescent("after configuration", 1'b0);
    for (int round = 0; round < 3; round++) reset_in_traffic(round);
    tb.finish_test();
  endtask

endmodule
