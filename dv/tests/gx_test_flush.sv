// Port flush, dropped requests and credit stall

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_flush;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam longint unsigned PAGES = 32;
  localparam int unsigned CREDIT_TIMEOUT_CYCLES = 2_000;
  int unsigned flush_traffic = 2_000;

  setup_t setup;

  task automatic traffic(int unsigned host, int unsigned count);
    host_ctl[host].region_first.delete();
    host_ctl[host].region_lines.delete();
    host_ctl[host].add_region(host_line(host, 0, 0), PAGES * GX_LINES_PER_PAGE);
    host_ctl[host].start_random(count, 60, 40);
  endtask

  task automatic wait_flush_done(int unsigned host, int unsigned limit);
    int unsigned waited = 0;
    while (tb.flush_done[host] !== 1'b1 && waited < limit) begin
      env.cycles(1);
      waited++;
    end
    void'(expect_true(
        tb.flush_done[host] === 1'b1,
        $sformatf(
            "host %0d: flush_done not raised in %0d cycles", host, limit)
    ));
  endtask

  // Flush one port while every port runs traffic, then use it again at once
  task automatic flush_one(int unsigned host);
    host_item_t item;
    logic [31:0] data;
    longint unsigned pulses;
    note($sformatf("flush of host %0d alone", host));
    for (int other = 0; other < HOSTS; other++) traffic(other, flush_traffic);
    env.cycles(400 + 50 * host);
    host_ctl[host].random_left = 0;
    host_ctl[host].flush = 1'b1;
    item = '{GX_OP_WRITE, host_line(host, 2, 3), '1, random_line(), 1'b0, '0, DROP_FLUSHING};
    host_ctl[host].push(item);
    wait_flush_done(host, 20_000);

    // Everything accepted before the flush has reached memory
    model.check_data_placement($sformatf("host %0d at flush_done", host), host);
    env.cycles(100);
    void'(expect_true(tb.flush_done[host] === 1'b1, "flush_done fell while flush_req held"));
    env.faults.delete();
    env.drain_faults();
    void'(expect_true(
        env.take_faults(
            FAULT_FLUSHING, host, longint'(host_line(host, 2, 3))
        ) == 1,
        $sformatf(
            "host %0d: no FLUSHING fault", host)
    ));

    // Release, and access in the first cycle a credit allows
    host_ctl[host].read(host_line(host, 2, 3));
    host_ctl[host].write(host_line(host, 2, 4), random_line());
    pulses = host_ctl[host].credit_pulses;
    host_ctl[host].flush = 1'b0;
    env.cycles(60);
    void'(expect_true(
        host_ctl[host].credit_pulses - pulses >= 16,
        $sformatf(
            "host %0d got %0d credits after flush", host, host_ctl[host].credit_pulses - pulses)
    ));
    env.wait_idle(400_000, "traffic around the flush");
    for (int other = 0; other < HOSTS; other++) begin
      void'(expect_true(host_ctl[other].received > 0, "a host got no responses"));
    end
    env.reg_read(FAULT_LOST, data);
    env.faults.delete();
  endtask

  // A reused tag and a request without a credit are dropped and logged
  task automatic drops();
    host_item_t item;
    logic [31:0] data;
    note("busy tag and missing credit");
    env.settle();
    item = '{GX_OP_READ, host_line(0, 4, 0), '0, '0, 1'b1, 8'd33, DROP_NONE};
    host_ctl[0].push(item);
    item = '{GX_OP_WRITE, host_line(0, 4, 0), '1, random_line(), 1'b1, 8'd33, DROP_NONE};
    host_ctl[0].push(item);
    env.wait_idle(20_000, "busy tag");
    env.faults.delete();
    env.drain_faults();
    void'(expect_true(
        env.take_faults(FAULT_TAG_BUSY, 0, longint'(host_line(0, 4, 0))) == 1, "no TAG_BUSY fault"
    ));
    host_ctl[0].read(host_line(0, 4, 0));
    env.wait_idle(20_000, "read after busy tag");

    // Stall memory so that host 1 runs out of credits, then send without one
    for (int channel = 0; channel < TB_CHANNELS; channel++) mem[channel].set_timing(0, 0, 0, 0);
    for (int index = 0; index < 64; index++) host_ctl[1].read(host_line(1, 8, index));
    item = '{GX_OP_WRITE, host_line(1, 9, 0), '1, random_line(), 1'b0, '0, DROP_NO_CREDIT};
    host_ctl[1].push(item);
    env.cycles(3_000);
    void'(expect_true(host_ctl[1].drops.size() == 0, "host 1 never ran out of credits"));
    for (int channel = 0; channel < TB_CHANNELS; channel++) mem[channel].set_timing(0, 4, 0, 100);
    env.wait_idle(40_000, "after the credit stall");
    env.faults.delete();
    env.drain_faults();
    void'(expect_true(
        env.take_faults(FAULT_NO_CREDIT, 1, longint'(host_line(1, 9, 0))) == 1, "no NO_CREDIT fault"
    ));
    host_ctl[1].read(host_line(1, 9, 0));
    env.wait_idle(20_000, "read after no-credit drop");
    env.reg_read(QUEUE_STATUS, data);
    void'(expect_true(data[23:16] == 0, "fault log not empty"));
  endtask

  // A host that withholds credits gets a fault and interrupt, and its flush lets epochs go on
  task automatic credit_stall();
    logic [31:0] data;
    logic [31:0] epoch_start;
    logic [31:0] epoch_now;
    bit matched;
    int unsigned host = (HOSTS > 2) ? HOSTS - 1 : 0;
    note($sformatf("credit stall of host %0d", host));
    env.reg_write(INT_STATUS, 32'h1F);
    env.reg_write(INT_MASK, 32'h1 << INT_CREDIT_STALL);
    host_ctl[host].withhold_all = 1'b1;
    env.cycles(10);
    for (int index = 0; index < 48; index++) host_ctl[host].read(host_line(host, 3, index));
    for (int index = 0; index < 48; index++) begin
      host_ctl[host].write(host_line(host, 4, index), random_line());
    end
    for (int other = 0; other < HOSTS; other++) if (other != host) traffic(other, 1_500);
    env.cycles(CREDIT_TIMEOUT_CYCLES + 6_000);
    void'(expect_true(tb.irq === 1'b1, "no interrupt for the credit stall"));
    env.reg_read(INT_STATUS, data);
    void'(expect_true(data[INT_CREDIT_STALL], "CREDIT_STALL cause not set"));
    env.faults.delete();
    env.drain_faults();
    if (expect_true(env.take_faults(FAULT_CREDIT_STALL, host) >= 1, "no CREDIT_STALL fault")) begin
      cover_hit("host.credit_stall_fault");
    end

    // Other hosts keep going and the epoch keeps advancing
    env.reg_read(EPOCH, epoch_start);
    env.cycles(3 * (1 << setup.epoch_log2));
    env.reg_read(EPOCH, epoch_now);
    void'(expect_true(epoch_now != epoch_start, "epoch stopped behind the stalled host"));
    for (int other = 0; other < HOSTS; other++) begin
      if (other != host) void'(expect_true(host_ctl[other].received > 0, "another host stalled"));
    end

    // Flush the stalled port, after which its writes are in memory
    host_ctl[host].flush = 1'b1;
    wait_flush_done(host, 40_000);
    model.check_data_placement("stalled host at flush_done", host);
    host_ctl[host].withhold_all = 1'b0;
    host_ctl[host].flush = 1'b0;
    env.reg_write(INT_STATUS, 32'h1 << INT_CREDIT_STALL);
    env.reg_write(INT_MASK, 0);
    host_ctl[host].read(host_line(host, 4, 7));
    env.wait_idle(200_000, "traffic after the credit stall");
    env.reg_poll(EPOCH, 32'h3, (epoch_now + 2) & 32'h3, 8 << setup.epoch_log2,
                 "epoch after the flush", matched);
  endtask

  // Flush the owner while its page migrates
  task automatic flush_while_migrating();
    cpl_status_e status;
    int unsigned id;
    note("flush of host 0 while its page migrates");
    void'(mem[TB_NEAR_CHANS].add_delay('0, '1, 1'b1, 1'b0, 200));
    id = env.take_command_id();
    env.push_command(OP_PIN, env.pool_page(0, 6), 0, GX_TIER_NEAR, 0, 0, 0, id);
    env.write_page(0, 6);
    env.read_page(0, 6);
    env.cycles(300);
    host_ctl[0].flush = 1'b1;
    wait_flush_done(0, 40_000);
    host_ctl[0].flush = 1'b0;
    env.wait_completion(id, 400_000, status);
    void'(expect_true(
        status == CPL_DONE, $sformatf("PIN during flush completed %s", status.name())
    ));
    mem[TB_NEAR_CHANS].clear_rules();
    env.read_page(0, 6);
    env.wait_idle(40_000, "reads after the flush");
    env.learn_frame(0, 6, GX_TIER_NEAR);
    env.check_quiescent("after flush during migration", 1'b0);
  endtask

  task automatic run();
    void'($value$plusargs("flush_traffic=%d", flush_traffic));
    env.cycles(1);
    setup = default_setup(HOSTS, PAGES);
    setup.credit_timeout = CREDIT_TIMEOUT_CYCLES;
    setup.tracker_max[1] = 1;
    tb.reset_block();
    env.configure(setup);
    for (int host = 0; host < HOSTS; host++) flush_one(host);
    drops();
    credit_stall();
    flush_while_migrating();
    env.check_quiescent("end of test", 1'b0);
    tb.finish_test();
  endtask

endmodule
