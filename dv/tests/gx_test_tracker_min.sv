// Tracker reservations that take the whole pool

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_tracker_min;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam longint unsigned PAGES = 64;

  // Host trackers of a channel, the most that the reservations may sum to
  localparam int unsigned HOST_TRACKERS = TB_CFG.trackers - TB_CFG.table_trackers -
      TB_CFG.copy_trackers;

  // Largest value of the 9-bit HOST_TRACKER_MIN field
  localparam int unsigned TRACKER_MIN_LARGEST = 511;

  // One read every five cycles for 2,000 cycles, over the first 16 pages of the host
  localparam int unsigned PERIOD = 5;
  localparam int unsigned FEED_CYCLES = 2_000;
  localparam longint unsigned READ_PAGES = 16;

  // A sender with reads left must get a response at least once in this many cycles, and
  // every read must be answered within the time one tracker at a time would take
  localparam int unsigned PROGRESS_LIMIT = 10_000;
  localparam int unsigned ROUND_TRIP_BOUND = 200;
  localparam longint unsigned ANSWER_LIMIT = (FEED_CYCLES / PERIOD) * ROUND_TRIP_BOUND;

  // Page that a pin moves to near while the pool is reserved, outside the pages read
  localparam longint unsigned PIN_PAGE = 40;

  setup_t setup;
  longint unsigned feed_step[HOSTS];

  task automatic set_minimum(int unsigned minimum[HOSTS]);
    string text = "";
    for (int host = 0; host < HOSTS; host++) begin
      env.reg_write(host_config(host, HOST_TRACKER_MIN), minimum[host]);
      text = {text, $sformatf(" %0d", minimum[host])};
    end
    note($sformatf("HOST_TRACKER_MIN of hosts 0 to %0d:%s", HOSTS - 1, text));
  endtask

  // Queue one read of the host's pages every PERIOD cycles
  task automatic feed(int unsigned host);
    for (int unsigned step = 0; step < FEED_CYCLES / PERIOD; step++) begin
      longint unsigned offset = feed_step[host]++ % (READ_PAGES * GX_LINES_PER_PAGE);
      host_ctl[host].read(host_line(host, offset / GX_LINES_PER_PAGE, offset % GX_LINES_PER_PAGE));
      env.cycles(PERIOD);
    end
  endtask

  // Send from the given hosts and check that every read is answered in time. Returns whether
  // every sender was answered.
  task automatic phase(string name, bit senders[HOSTS], output bit answered);
    longint unsigned sent_start[HOSTS];
    longint unsigned received_start[HOSTS];
    longint unsigned feed_end;
    longint unsigned received_seen[HOSTS];
    longint unsigned last_response[HOSTS];
    bit waiting;
    note($sformatf("%s: feed of %0d cycles starts", name, FEED_CYCLES));
    for (int host = 0; host < HOSTS; host++) begin
      sent_start[host] = host_ctl[host].sent;
      received_start[host] = host_ctl[host].received;
      if (senders[host]) begin
        fork
          automatic int unsigned index = host;
          feed(index);
        join_none
      end
    end
    env.cycles(FEED_CYCLES + PERIOD);
    feed_end = cycle;

    // Wait until every sender is done, or has gone without a response for PROGRESS_LIMIT
    for (int host = 0; host < HOSTS; host++) begin
      received_seen[host] = host_ctl[host].received;
      last_response[host] = 0;
    end
    do begin
      env.cycles(16);
      waiting = 1'b0;
      for (int host = 0; host < HOSTS; host++) begin
        if (host_ctl[host].received != received_seen[host]) begin
          received_seen[host] = host_ctl[host].received;
          last_response[host] = cycle;
        end
        if (senders[host] && !host_ctl[host].idle() &&
            cycle - (last_response[host] > feed_end ? last_response[host] : feed_end) <
            PROGRESS_LIMIT) begin
          waiting = 1'b1;
        end
      end
    end while (waiting && cycle - feed_end < ANSWER_LIMIT);

    // Report and check each sender
    answered = 1'b1;
    for (int host = 0; host < HOSTS; host++) begin
      longint unsigned sent = host_ctl[host].sent - sent_start[host];
      longint unsigned received = host_ctl[host].received - received_start[host];
      int unsigned unsent = host_ctl[host].items.size();
      if (!senders[host]) continue;
      note($sformatf(
           "%s: host %0d sent %0d reads, %0d answered, %0d outstanding, %0d not sent for want of credits",
           name,
           host,
           sent,
           received,
           host_ctl[host].outstanding,
           unsent
           ));
      if (last_response[host] > 0) begin
        note($sformatf(
             "%s: host %0d had its last response %0d cycles after the feed ended",
             name,
             host,
             last_response[host] - feed_end
             ));
      end
      if (!expect_true(
              host_ctl[host].idle(),
              $sformatf(
                  "%s: host %0d has %0d reads outstanding and %0d unsent %0d cycles after the feed ended, with no response in the last %0d; every accepted request gets exactly one response, and the reservations may sum to the %0d host trackers",
                  name,
                  host,
                  host_ctl[host].outstanding,
                  unsent,
                  cycle - feed_end,
                  cycle - (last_response[host] > feed_end ? last_response[host] : feed_end),
                  HOST_TRACKERS)
          )) begin
        answered = 1'b0;
      end
      void'(expect_true(
          received == FEED_CYCLES / PERIOD,
          $sformatf(
              "%s: host %0d got %0d responses for %0d reads",
              name,
              host,
              received,
              FEED_CYCLES / PERIOD)
      ));
    end
  endtask

  // Lift every reservation, so that reads left by a failed phase can end before the next
  task automatic recover(string name);
    int unsigned none[HOSTS];
    for (int host = 0; host < HOSTS; host++) none[host] = 0;
    note($sformatf("%s: reservations lifted to end the reads left over", name));
    set_minimum(none);
    env.wait_idle(40_000, {name, " after the reservations were lifted"});
  endtask

  // No fault of any kind is expected from these phases
  task automatic check_no_faults(string name);
    logic [31:0] data;
    env.faults.delete();
    env.drain_faults();
    void'(expect_true(
        env.faults.size() == 0, $sformatf("%s: %0d faults logged", name, env.faults.size())
    ));
    env.reg_read(FAULT_LOST, data);
    void'(expect_true(data[15:0] == 0, $sformatf("%s: FAULT_LOST reads %0d", name, data[15:0])));
  endtask

  task automatic run();
    int unsigned minimum[HOSTS];
    bit senders[HOSTS];
    bit answered;
    logic [31:0] data;
    cpl_status_e status;
    env.cycles(1);
    setup = default_setup(HOSTS, PAGES);
    for (int host = 0; host < HOSTS; host++) begin
      setup.tracker_min[host] = 0;
      setup.tracker_max[host] = 0;
    end
    tb.reset_block();
    env.configure(setup);
    note($sformatf("%0d host trackers per channel", HOST_TRACKERS));

    // The whole pool reserved for host 0, and only the other hosts send
    for (int host = 0; host < HOSTS; host++) begin
      minimum[host] = (host == 0) ? HOST_TRACKERS : 0;
      senders[host] = host == 1;
    end
    set_minimum(minimum);
    env.reg_read(host_config(0, HOST_TRACKER_MIN), data);
    note($sformatf("HOST_TRACKER_MIN of host 0 reads %0d", data));
    fork
      begin
        env.command(OP_PIN, env.pool_page(1, PIN_PAGE), 0, GX_TIER_NEAR, 0, 0, 0, status,
                    PROGRESS_LIMIT + FEED_CYCLES);
      end
    join_none
    phase("host 0 reserves the pool, host 1 reads", senders, answered);
    if (!answered) recover("host 0 reserves the pool, host 1 reads");
    wait fork;
    env.expect_status(status, CPL_DONE, "PIN of a host 1 page while host 0 reserves the pool");
    if (status == CPL_DONE) begin
      env.write_page(1, PIN_PAGE);
      env.read_page(1, PIN_PAGE);
      env.wait_idle(20_000, "writes and reads of the pinned page");
      env.learn_frame(1, PIN_PAGE, GX_TIER_NEAR);
    end
    check_no_faults("host 1 alone");

    // Hosts 0 and 1 both send while host 0 holds the whole pool
    set_minimum(minimum);
    for (int host = 0; host < HOSTS; host++) senders[host] = host < 2;
    phase("host 0 reserves the pool, hosts 0 and 1 read", senders, answered);
    if (!answered) recover("host 0 reserves the pool, hosts 0 and 1 read");
    check_no_faults("hosts 0 and 1");

    // The pool reserved for the last host, and host 0 sends alone
    for (int host = 0; host < HOSTS; host++) begin
      minimum[host] = (host == HOSTS - 1) ? HOST_TRACKERS : 0;
      senders[host] = host == 0;
    end
    set_minimum(minimum);
    phase("the last host reserves the pool, host 0 reads", senders, answered);
    if (!answered) recover("the last host reserves the pool, host 0 reads");

    // A reservation above the pool, the largest the register holds, and host 1 sends
    for (int host = 0; host < HOSTS; host++) begin
      minimum[host] = (host == 0) ? TRACKER_MIN_LARGEST : 0;
      senders[host] = host == 1;
    end
    set_minimum(minimum);
    phase("host 0 reserves more than the pool, host 1 reads", senders, answered);
    if (!answered) recover("host 0 reserves more than the pool, host 1 reads");

    // The pool split evenly over every host, and every host sends
    for (int host = 0; host < HOSTS; host++) begin
      minimum[host] = HOST_TRACKERS / HOSTS;
      senders[host] = 1'b1;
    end
    set_minimum(minimum);
    phase("the pool split over every host, every host reads", senders, answered);
    if (!answered) recover("the pool split over every host, every host reads");
    check_no_faults("end of test");

    env.check_quiescent("end of test", 1'b0);
    tb.finish_test();
  endtask

endmodule
