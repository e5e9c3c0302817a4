// Random traffic with backpressure and concurrent migrations

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_random;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam longint unsigned PAGES = 32;
  localparam longint unsigned COMMAND_PAGES = 12;
  localparam int unsigned PHASES = 4;
  int unsigned phase_requests = 1_500;

  setup_t setup;
  gx_tb_command_book book;
  bit traffic_running;
  bit stream_done;

  // Commands one after another on random pages while traffic runs
  task automatic command_stream();
    stream_done = 1'b0;
    while (traffic_running) begin
      int unsigned host = $urandom_range(HOSTS - 1);
      longint unsigned page = $urandom_range(COMMAND_PAGES - 1);
      cmd_op_e op = cmd_op_e'($urandom_range(3, 1));
      gx_tier_e tier = gx_tier_e'($urandom_range(3) == 0);
      book.run(op, host, page, tier, setup);
      env.cycles($urandom_range(400));
    end
    stream_done = 1'b1;
  endtask

  // Draw memory timing, credit withholding and request mix for one phase
  task automatic draw_phase(int unsigned phase);
    for (int channel = 0; channel < TB_CHANNELS; channel++) begin
      mem[channel].set_timing($urandom_range(1), $urandom_range(16), $urandom_range(100),
                              $urandom_range(100, 40));
    end
    for (int host = 0; host < HOSTS; host++) begin
      host_ctl[host].withhold_percent = $urandom_range(3) == 0 ? $urandom_range(90) : 0;
      host_ctl[host].rsp_buffer = $urandom_range(32, 1);
      host_ctl[host].partial_percent = $urandom_range(60);
      host_ctl[host].region_first.delete();
      host_ctl[host].region_lines.delete();
      host_ctl[host].add_region(host_line(host, 0, 0), PAGES * GX_LINES_PER_PAGE);
      host_ctl[host].add_region(host_line(host, $urandom_range(COMMAND_PAGES - 1), 0), 4);
      host_ctl[host].start_random(phase_requests, $urandom_range(90, 10), $urandom_range(80, 20));
    end
    note($sformatf("phase %0d drawn", phase));
  endtask

  task automatic run();
    void'($value$plusargs("phase_requests=%d", phase_requests));
    env.cycles(1);
    book = new(PAGES);
    setup = add_sweep(default_setup(HOSTS, PAGES), HOSTS);
    setup.near_frames = 128;
    for (int host = 0; host < HOSTS; host++) begin
      setup.cap[host] = 64 / HOSTS;
      setup.weight[host] = $urandom_range(8, 1);
      setup.tracker_min[host] = $urandom_range(8);
      setup.tracker_max[host] = $urandom_range(3) == 0 ? $urandom_range(64, 16) : 0;
      setup.line_quota[host] = ($urandom_range(1) == 1) ? $urandom_range(64, 4) : 0;
      setup.mshr_quota[host] = ($urandom_range(1) == 1) ? $urandom_range(8, 1) : 0;
      setup.slot_limit[host] = $urandom_range(4);
    end
    tb.reset_block();
    env.configure(setup);
    for (int phase = 0; phase < PHASES; phase++) begin
      draw_phase(phase);
      traffic_running = 1'b1;
      fork
        command_stream();
      join_none
      env.wait_idle(600_000, $sformatf("phase %0d traffic", phase));
      traffic_running = 1'b0;
      wait (stream_done);
      env.cycles(2_000);
    end
    for (int channel = 0; channel < TB_CHANNELS; channel++) mem[channel].set_timing(0, 4, 0, 100);
    for (int host = 0; host < HOSTS; host++) host_ctl[host].withhold_percent = 0;
    book.learn_moved_pages();
    env.check_quiescent("end of test");
    tb.finish_test();
  endtask

endmodule
