// Bring-up from a random initial state

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_init_state;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam longint unsigned PAGES = 32;

  task automatic run();
    setup_t setup = default_setup(HOSTS, PAGES);
    cpl_status_e status;
    logic [31:0] data;
    env.cycles(1);
    tb.reset_block(2);
    for (int host = 0; host < HOSTS; host++) begin
      void'(expect_true(
          tb.flush_done[host] === 1'b0 && tb.host_rsp_valid[host] === 1'b0,
          $sformatf(
              "host %0d outputs not low after reset", host)
      ));
    end
    env.reg_read(STATUS, data);
    void'(expect_true(data == 0, $sformatf("STATUS %h after reset", data)));
    env.reg_read(QUEUE_STATUS, data);
    void'(expect_true(data == TB_CFG.cmd_depth, $sformatf("QUEUE_STATUS %h after reset", data)));
    env.configure(setup);
    for (int host = 0; host < HOSTS; host++) begin
      host_ctl[host].add_region(host_line(host, 0, 0), PAGES * GX_LINES_PER_PAGE);
      host_ctl[host].start_random(800, 50, 50);
    end
    env.command(OP_PIN, env.pool_page(0, 1), 0, GX_TIER_NEAR, 0, 0, 0, status);
    void'(expect_true(status == CPL_DONE, $sformatf("PIN completed %s", status.name())));
    env.wait_idle(200_000, "traffic");
    env.write_page(0, 1);
    env.wait_idle(20_000, "writes");
    env.learn_frame(0, 1, GX_TIER_NEAR);
    env.check_quiescent("end of test", 1'b0);
    tb.finish_test();
  endtask

endmodule
