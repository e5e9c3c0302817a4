// Page copy rate with every slot busy

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_copy_rate;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam longint unsigned PAGES = 256;
  localparam int unsigned IN_FLIGHT = 16;
  localparam int unsigned RUN_PAGES = 48;
  localparam int unsigned WARMUP_PAGES = 16;
  localparam int unsigned ENGINE_PAGES = 8;
  localparam int unsigned WINDOW = 4096;
  localparam int unsigned SOURCE_CHANNEL = TB_NEAR_CHANS;
  localparam logic [3:0] CLASS_QOS = 4'd1;

  // The rate is measured to within the completion poll and the command push
  localparam real RATE_MARGIN = 0.90;

  int unsigned next_page;
  longint unsigned copy_reads;

  // Count the class reads of the source channel, which are all copy reads here
  always @(posedge tb.clk) begin
    if (tb.rst_n === 1'b1 && tb.axi_req[SOURCE_CHANNEL].ar_valid === 1'b1 &&
        tb.axi_rsp[SOURCE_CHANNEL].ar_ready === 1'b1 &&
        tb.axi_req[SOURCE_CHANNEL].ar.qos == CLASS_QOS) begin
      copy_reads++;
    end
  end

  // Move pages from far channel 0 to near, keeping every slot busy
  task automatic copy_run(int unsigned share, output real cycles_per_page);
    int unsigned ids[$];
    longint unsigned done_cycle[$];
    longint unsigned done_reads[$];
    cpl_status_e status;
    real allowed;
    note($sformatf("copy run at CLASS_SHARE %0d", share));
    env.reg_write(CLASS_SHARE, share);
    env.cycles(WINDOW);
    for (int unsigned count = 0; count < RUN_PAGES; count++) begin
      int unsigned id;
      if (ids.size() == IN_FLIGHT) begin
        env.wait_completion(ids.pop_front(), 400_000, status);
        void'(expect_true(status == CPL_DONE, $sformatf("PIN completed %s", status.name())));
        done_cycle.push_back(cycle);
        done_reads.push_back(copy_reads);
      end
      id = env.take_command_id();
      env.push_command(OP_PIN, env.pool_page(0, next_page), 0, GX_TIER_NEAR, 0, 0, 0, id);
      ids.push_back(id);
      next_page += 2;
    end
    while (ids.size() > 0) begin
      env.wait_completion(ids.pop_front(), 400_000, status);
      void'(expect_true(status == CPL_DONE, $sformatf("PIN completed %s", status.name())));
      done_cycle.push_back(cycle);
      done_reads.push_back(copy_reads);
    end

    // Every source page sits on one far channel, so that channel's read share bounds the rate
    // The rate is taken from the copy reads between two completions with eight pages left in the
    // engine. Pages are partly copied at any completion and finish out of order, so the spacing
    // of completions misses the rate by up to a few pages of work.
    cycles_per_page = real'(GX_LINES_PER_PAGE) *
        real'(done_cycle[RUN_PAGES - ENGINE_PAGES - 1] - done_cycle[WARMUP_PAGES - 1]) /
        real'(done_reads[RUN_PAGES - ENGINE_PAGES - 1] - done_reads[WARMUP_PAGES - 1]);
    allowed = 64.0 * 4096.0 / real'(share);
    note($sformatf(
         "CLASS_SHARE %0d: %.1f cycles per page, the share allows one page per %.1f",
         share,
         cycles_per_page,
         allowed
         ));
    void'(expect_true(
        cycles_per_page >= allowed * 0.98,
        $sformatf(
            "copies ran faster than CLASS_SHARE %0d allows", share)
    ));
    void'(expect_true(
        cycles_per_page * RATE_MARGIN <= allowed,
        $sformatf(
            "%.1f cycles per page at CLASS_SHARE %0d, the share allows %.1f",
            cycles_per_page,
            share,
            allowed)
    ));
  endtask

  // Unpin and demote every moved page so the next run starts from far
  task automatic put_back(int unsigned first, int unsigned last);
    cpl_status_e status;
    for (int unsigned page = first; page < last; page += 2) begin
      env.command(OP_UNPIN, env.pool_page(0, page), 0, GX_TIER_NEAR, 0, 0, 0, status);
    end
  endtask

  task automatic run();
    setup_t setup;
    real low_share;
    real half_share;
    env.cycles(1);
    setup = default_setup(HOSTS, PAGES);
    setup.near_frames = 256;
    for (int host = 0; host < HOSTS; host++) setup.cap[host] = (host == 0) ? 256 : 0;
    tb.reset_block();
    env.configure(setup);
    next_page = 0;
    copy_run(512, low_share);
    put_back(0, next_page);
    copy_run(2048, half_share);
    env.wait_idle(200_000, "copies");
    note($sformatf("copy rate: %.1f cycles per page at 512, %.1f at 2048", low_share, half_share));
    tb.finish_test();
  endtask

endmodule
