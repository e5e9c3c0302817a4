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
  bit pinned[longint unsigned];
  bit moved[longint unsigned];
  int unsigned pin_count;
  bit traffic_running;
  bit stream_done;

  function automatic int unsigned near_pages(int unsigned host);
    int unsigned count = 0;
    for (longint unsigned page = 0; page < PAGES; page++) begin
      if (model.place_of(env.pool_page(host, page)).tier == GX_TIER_NEAR) count++;
    end
    return count;
  endfunction

  // Status a command must complete with, run one at a time with no policy migrations
  function automatic cpl_status_e expected_status(cmd_op_e op, int unsigned host,
                                                  longint unsigned page, gx_tier_e tier);
    longint unsigned pool = env.pool_page(host, page);
    int unsigned occupancy = near_pages(host);
    case (op)
      OP_PIN: begin
        if (pinned.exists(pool)) return CPL_PINNED;
        if (pin_count >= 64) return CPL_PIN_FULL;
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

  function automatic void apply_command(cmd_op_e op, int unsigned host, longint unsigned page,
                                        gx_tier_e tier);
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
        end
      end
      default: ;
    endcase
  endfunction

  // Commands one after another on random pages while traffic runs
  task automatic command_stream();
    stream_done = 1'b0;
    while (traffic_running) begin
      int unsigned host = $urandom_range(HOSTS - 1);
      longint unsigned page = $urandom_range(COMMAND_PAGES - 1);
      cmd_op_e op = cmd_op_e'($urandom_range(3, 1));
      gx_tier_e tier = gx_tier_e'($urandom_range(3) == 0);
      cpl_status_e expected = expected_status(op, host, page, tier);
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
      if (status == CPL_DONE) apply_command(op, host, page, tier);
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

  // Make every moved page unique in memory, then find its frame
  task automatic learn_moved_pages();
    foreach (moved[pool]) begin
      for (int host = 0; host < HOSTS; host++) begin
        if (pool >= setup.host_pool_base[host] &&
            pool < setup.host_pool_base[host] + setup.host_pool_pages[host]) begin
          env.write_page(host, pool - setup.host_pool_base[host]);
        end
      end
    end
    env.wait_idle(100_000, "writes to moved pages");
    env.settle();
    foreach (moved[pool]) begin
      for (int host = 0; host < HOSTS; host++) begin
        if (pool >= setup.host_pool_base[host] &&
            pool < setup.host_pool_base[host] + setup.host_pool_pages[host]) begin
          env.learn_frame(host, pool - setup.host_pool_base[host], model.place_of(pool).tier);
        end
      end
    end
  endtask

  task automatic run();
    void'($value$plusargs("phase_requests=%d", phase_requests));
    env.cycles(1);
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
    learn_moved_pages();
    env.check_quiescent("end of test");
    tb.finish_test();
  endtask

endmodule
