// Command checks, completions and the command queue

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_commands;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam longint unsigned PAGES = 80;

  setup_t setup;

  task automatic expect_command(cmd_op_e op, longint unsigned page, int unsigned host,
                                gx_tier_e tier, longint unsigned reserve_value,
                                longint unsigned cap_value, int unsigned budget_value,
                                cpl_status_e expected, string what);
    cpl_status_e status;
    env.command(op, page, host, tier, reserve_value, cap_value, budget_value, status);
    void'(expect_true(
        status == expected,
        $sformatf(
            "%s: %s completed %s, expected %s", what, op.name(), status.name(), expected.name())
    ));
  endtask

  task automatic expect_reg(reg_addr_t addr, logic [31:0] expected, string name);
    logic [31:0] data;
    env.reg_read(addr, data);
    void'(expect_true(
        data == expected, $sformatf("%s reads %0d, expected %0d", name, data, expected)
    ));
  endtask

  task automatic quota_checks();
    note("QUOTA checks");
    if (HOSTS < GX_MAX_HOSTS) begin
      expect_command(OP_QUOTA, 0, HOSTS, GX_TIER_NEAR, 0, 1, 0, CPL_INFEASIBLE, "missing host");
    end
    expect_command(OP_QUOTA, 0, 0, GX_TIER_NEAR, 3, 2, 0, CPL_BELOW_RESERVE, "cap below reserve");
    expect_command(OP_QUOTA, 0, 0, GX_TIER_NEAR, setup.near_frames + 1, setup.near_frames + 1, 0,
                   CPL_INFEASIBLE, "reservation over the tier");
    expect_command(OP_QUOTA, 0, 0, GX_TIER_NEAR, 0, setup.near_frames + 1, 0, CPL_INFEASIBLE,
                   "cap over the tier");
    expect_command(OP_QUOTA, 0, 1 % HOSTS, GX_TIER_NEAR, setup.near_frames - 1, setup.near_frames,
                   0, CPL_DONE, "large reservation");
    expect_command(OP_QUOTA, 0, 0, GX_TIER_NEAR, 2, 4, 0, HOSTS > 1 ? CPL_INFEASIBLE : CPL_DONE,
                   "reservations over the tier together");
    expect_command(OP_QUOTA, 0, 1 % HOSTS, GX_TIER_NEAR, 0, 2, 0, CPL_DONE, "release");
    expect_command(OP_QUOTA, 0, 0, GX_TIER_NEAR, 0, 2, 7, CPL_DONE, "host 0");
    model.on_quota(0, 0, 2);
    model.on_quota(1 % HOSTS, 0, 2);
    expect_reg(host_status(0, HOST_RESERVATION), 0, "HOST_RESERVATION");
    expect_reg(host_status(0, HOST_CAP), 2, "HOST_CAP");
    expect_reg(host_status(0, HOST_BUDGET_LEFT), 7, "HOST_BUDGET_LEFT");
  endtask

  task automatic page_checks();
    logic [31:0] control;
    longint unsigned unowned = setup.pool_pages - 1;
    note("PIN, UNPIN and DEMOTE checks");
    expect_command(OP_PIN, unowned, 0, GX_TIER_NEAR, 0, 0, 0, CPL_UNKNOWN_PAGE, "unowned page");
    expect_command(OP_DEMOTE, unowned, 0, GX_TIER_FAR, 0, 0, 0, CPL_UNKNOWN_PAGE, "unowned page");
    expect_command(OP_UNPIN, env.pool_page(0, 1), 0, GX_TIER_NEAR, 0, 0, 0, CPL_UNKNOWN_PAGE,
                   "page not pinned");
    expect_command(OP_DEMOTE, env.pool_page(0, 1), 0, GX_TIER_FAR, 0, 0, 0, CPL_BELOW_RESERVE,
                   "far page of a host with no near page");

    // Migrations cannot be requested while disabled
    env.reg_read(CTRL, control);
    env.reg_write(CTRL, 32'h0);
    expect_command(OP_PIN, env.pool_page(0, 1), 0, GX_TIER_NEAR, 0, 0, 0, CPL_BUSY, "disabled");
    env.reg_write(CTRL, control);

    // A pin to the page's own tier is done in place and still pins it
    expect_command(OP_PIN, env.pool_page(0, 1), 0, GX_TIER_FAR, 0, 0, 0, CPL_DONE, "pin in place");
    expect_command(OP_PIN, env.pool_page(0, 1), 0, GX_TIER_NEAR, 0, 0, 0, CPL_PINNED, "pinned");
    expect_command(OP_DEMOTE, env.pool_page(0, 1), 0, GX_TIER_FAR, 0, 0, 0, CPL_PINNED, "pinned");
    expect_command(OP_UNPIN, env.pool_page(0, 1), 0, GX_TIER_FAR, 0, 0, 0, CPL_DONE, "unpin");

    // The cap bounds pins to near, even of a page already near
    expect_command(OP_PIN, env.pool_page(0, 2), 0, GX_TIER_NEAR, 0, 0, 0, CPL_DONE, "first");
    expect_command(OP_PIN, env.pool_page(0, 3), 0, GX_TIER_NEAR, 0, 0, 0, CPL_DONE, "second");
    expect_command(OP_PIN, env.pool_page(0, 4), 0, GX_TIER_NEAR, 0, 0, 0, CPL_INFEASIBLE, "cap");
    expect_command(OP_UNPIN, env.pool_page(0, 2), 0, GX_TIER_NEAR, 0, 0, 0, CPL_DONE, "unpin");
    expect_command(OP_PIN, env.pool_page(0, 2), 0, GX_TIER_NEAR, 0, 0, 0, CPL_INFEASIBLE,
                   "near page at the cap");
    expect_command(OP_DEMOTE, env.pool_page(0, 2), 0, GX_TIER_FAR, 0, 0, 0, CPL_DONE, "demote");
    model.on_forced_demotion(0);
    expect_command(OP_UNPIN, env.pool_page(0, 3), 0, GX_TIER_NEAR, 0, 0, 0, CPL_DONE, "unpin");
    env.write_page(0, 2);
    env.write_page(0, 3);
    env.wait_idle(20_000, "writes to the moved pages");
    env.learn_frame(0, 2, GX_TIER_FAR);
    env.learn_frame(0, 3, GX_TIER_NEAR);
  endtask

  // 64 pins fill the pin table
  task automatic pin_table();
    note("pin table");
    for (int page = 8; page < 72; page++) begin
      expect_command(OP_PIN, env.pool_page(0, page), 0, GX_TIER_FAR, 0, 0, 0, CPL_DONE, "pin");
    end
    expect_command(OP_PIN, env.pool_page(0, 72), 0, GX_TIER_FAR, 0, 0, 0, CPL_PIN_FULL, "full");
    cover_hit("command.pin_table_full");
    for (int page = 8; page < 72; page++) begin
      expect_command(OP_UNPIN, env.pool_page(0, page), 0, GX_TIER_FAR, 0, 0, 0, CPL_DONE, "unpin");
    end
    expect_command(OP_PIN, env.pool_page(0, 72), 0, GX_TIER_FAR, 0, 0, 0, CPL_DONE, "after unpins");
    expect_command(OP_UNPIN, env.pool_page(0, 72), 0, GX_TIER_FAR, 0, 0, 0, CPL_DONE, "unpin");
  endtask

  // Completions come back out of order, and a full queue behind a waiting UNPIN drops commands
  // and flags it
  task automatic queue_behaviour();
    location_t first = model.frame_line('{GX_TIER_FAR, env.pool_page(0, 5)}, 0);
    location_t last = model.frame_line('{GX_TIER_FAR, env.pool_page(0, 5)}, 63);
    int unsigned pin_id;
    int unsigned waiting_id;
    int unsigned ids[$];
    bit seen[int unsigned];
    logic [31:0] data;
    int unsigned order = 0;
    int unsigned pin_order = 0;
    int unsigned quota_order = 0;
    note("completion order and queue overflow");
    void'(mem[first.channel].add_delay(first.caddr, last.caddr, 1'b1, 1'b0, 400));
    pin_id = env.take_command_id();
    env.push_command(OP_PIN, env.pool_page(0, 5), 0, GX_TIER_NEAR, 0, 0, 0, pin_id);
    ids.push_back(env.take_command_id());
    env.push_command(OP_QUOTA, 0, 0, GX_TIER_NEAR, 0, 2, 7, ids[0]);
    waiting_id = env.take_command_id();
    env.push_command(OP_UNPIN, env.pool_page(0, 5), 0, GX_TIER_NEAR, 0, 0, 0, waiting_id);
    for (int index = 0; index < TB_CFG.cmd_depth + 2; index++) begin
      ids.push_back(env.take_command_id());
      env.push_command(OP_QUOTA, 0, 0, GX_TIER_NEAR, 0, 2, 7, ids[$]);
    end
    env.reg_read(QUEUE_STATUS, data);
    void'(expect_true(data[QUEUE_CMD_OVERFLOW], "CMD_OVERFLOW not set"));
    if (data[QUEUE_CMD_OVERFLOW]) cover_hit("command.queue_overflow");
    void'(expect_true(data[7:0] == 0, $sformatf("CMD_SPACE %0d with the queue full", data[7:0])));
    env.reg_write(QUEUE_STATUS, 32'h1 << QUEUE_CMD_OVERFLOW);
    env.reg_read(QUEUE_STATUS, data);
    void'(expect_true(!data[QUEUE_CMD_OVERFLOW], "CMD_OVERFLOW not cleared"));

    // Read completions in the order they come, until the queue stays empty
    for (int count = 0, empty = 0; count < 4_000 && empty < 20; count++) begin
      env.reg_read(CPL, data);
      if (data[VALID_BIT]) begin
        cpl_t entry = cpl_t'(data);
        empty = 0;
        order++;
        void'(expect_true(
            !seen.exists(32'(entry.id)), $sformatf("completion %0d seen twice", entry.id)
        ));
        seen[32'(entry.id)] = 1'b1;
        if (32'(entry.id) == pin_id) pin_order = order;
        if (32'(entry.id) == ids[0]) quota_order = order;
        if (32'(entry.id) == waiting_id) begin
          void'(expect_true(entry.status == CPL_DONE,
                            $sformatf("waiting UNPIN completed %s", entry.status.name())));
        end
      end else begin
        if (seen.exists(pin_id) && seen.exists(waiting_id)) empty++;
        env.cycles(64);
      end
    end
    if (quota_order != 0 && pin_order > quota_order) cover_hit("command.completion_out_of_order");
    void'(expect_true(
        quota_order != 0 && pin_order > quota_order,
        "QUOTA behind a running PIN did not complete first"
    ));
    void'(expect_true(seen.exists(waiting_id), "waiting UNPIN never completed"));
    void'(expect_true(
        seen.num() < ids.size() + 2 && seen.num() >= TB_CFG.cmd_depth,
        $sformatf(
            "%0d of %0d commands completed with the queue overflowing", seen.num(), ids.size() + 2)
    ));
    mem[first.channel].clear_rules();
    env.write_page(0, 5);
    env.wait_idle(20_000, "writes");
    env.learn_frame(0, 5, GX_TIER_NEAR);
  endtask

  task automatic run();
    env.cycles(1);
    setup = default_setup(HOSTS, PAGES);
    setup.pool_pages += 16;
    setup.far_frames += 16;
    setup.near_frames = 8;
    for (int host = 0; host < HOSTS; host++) setup.cap[host] = 1;
    tb.reset_block();
    env.configure(setup);
    quota_checks();
    page_checks();
    pin_table();
    expect_command(OP_DEMOTE, env.pool_page(0, 3), 0, GX_TIER_FAR, 0, 0, 0, CPL_DONE, "demote");
    model.on_forced_demotion(0);
    queue_behaviour();
    env.write_page(0, 3);
    env.wait_idle(20_000, "writes");
    env.learn_frame(0, 3, GX_TIER_FAR);
    env.check_quiescent("end of test", 1'b0);
    tb.finish_test();
  endtask

endmodule
