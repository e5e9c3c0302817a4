// Hit-path and response-path latency at an idle block

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_latency;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam int unsigned SAMPLES = 8;

  setup_t setup;

  // One request at a time, each on a table line the block has just used
  task automatic sample (int unsigned host, longint unsigned page);
    for (int unsigned line = 1; line <= SAMPLES; line++) begin
      host_ctl[host].read(host_line(host, page, line));
      env.wait_idle(2_000, "hit read");
      env.cycles(20);
      host_ctl[host].write(host_line(host, page, line), random_line());
      env.wait_idle(2_000, "hit write");
      env.cycles(20);
    end
  endtask

  task automatic run();
    cpl_status_e status;
    env.cycles(1);
    setup = default_setup(HOSTS, 32);
    tb.reset_block();
    env.configure(setup);

    // Warm the table lines, and move one page of host 0 to near
    for (int host = 0; host < HOSTS; host++) begin
      host_ctl[host].read(host_line(host, 0, 0));
      host_ctl[host].read(host_line(host, 1, 0));
    end
    env.wait_idle(20_000, "warm-up");
    env.command(OP_PIN, env.pool_page(0, 2), 0, GX_TIER_NEAR, 0, 0, 0, status);
    void'(expect_true(status == CPL_DONE, $sformatf("PIN completed %s", status.name())));
    env.write_page(0, 2);
    env.wait_idle(20_000, "writes to the near page");
    env.learn_frame(0, 2, GX_TIER_NEAR);
    env.settle();

    note("measuring hits at an idle block");
    tb.u_monitor.check_hit_path = 1'b1;
    tb.u_monitor.check_response_path = 1'b1;
    for (int host = 0; host < HOSTS; host++) begin
      sample (host, 0);
      sample (host, 1);
    end
    sample (0, 2);
    tb.u_monitor.check_hit_path = 1'b0;
    tb.u_monitor.check_response_path = 1'b0;
    note($sformatf(
         "hit path: %0d samples, worst %0d cycles; response path: %0d samples, worst %0d",
         tb.u_monitor.hit_samples,
         tb.u_monitor.hit_worst,
         tb.u_monitor.response_samples,
         tb.u_monitor.response_worst
         ));
    void'(expect_true(
        tb.u_monitor.hit_samples == (2 * HOSTS + 1) * 2 * SAMPLES,
        $sformatf(
            "%0d hit-path samples matched", tb.u_monitor.hit_samples)
    ));
    void'(expect_true(
        tb.u_monitor.response_samples == (2 * HOSTS + 1) * SAMPLES,
        $sformatf(
            "%0d response-path samples matched", tb.u_monitor.response_samples)
    ));
    tb.finish_test();
  endtask

endmodule
