// Every migration slot busy, and the copy rate at two shares

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_slots16;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam int unsigned CHANNELS = TB_CHANNELS;
  localparam int unsigned NEAR_CHANS = TB_NEAR_CHANS;
  localparam longint unsigned PAGES = 128;
  localparam logic [3:0] CLASS_QOS = 4'd1;
  localparam int unsigned SLOTS = 16;

  // A taken command keeps its room in the eight-entry completion queue until it completes, so
  // at most eight pins run at once. The policy engine fills the other eight slots with
  // promotions of one host's hot pages.
  localparam int unsigned COMMAND_DEPTH = 8;
  localparam int unsigned AUTO_HOST = 0;
  localparam longint unsigned FIRST_AUTO_PAGE = 16;
  localparam longint unsigned FIRST_PIN_PAGE = 48;
  localparam int unsigned ABORTED = 5;

  // Reads of one line of each migrating page are held so long that every slot is still
  // copying when the last one starts. Holding one line only keeps the copy buffer free for the
  // other pages.
  localparam int unsigned HELD_LINE = 63;
  localparam int unsigned HOLD = 6_000;
  localparam int unsigned BUSY_SHARE = 2048;
  localparam int unsigned EPOCH_LOG2 = 12;
  localparam int unsigned TOUCH_ROUND = 2048;

  // Copy rate runs: pages pinned with eight commands kept in flight, at each share
  localparam int unsigned RATE_RUNS = 2;
  localparam int unsigned RATE_SHARE[RATE_RUNS] = '{512, 2048};
  localparam int unsigned RATE_PAGES = 24;
  localparam longint unsigned FIRST_RATE_PAGE = 64;
  localparam int unsigned HOST_TRACKERS = 224;
  localparam int unsigned COPY_TRACKERS = 16;
  localparam int unsigned FAR_TRIP = 120 + 4 + 2;

  setup_t setup;
  longint unsigned now;

  // Pages under watch, by far frame, and their copy reads outstanding by channel and ID
  int watched[longint unsigned];
  int unsigned copy_outstanding[SLOTS];
  int copy_id_page[CHANNELS][256];
  bit copy_started[SLOTS];
  int unsigned busy_now;
  int unsigned busy_peak;
  longint unsigned busy_cycle;

  // Copy reads of the rate runs on each far channel
  bit rate_watch;
  longint unsigned rate_page_first;
  longint unsigned rate_page_last;
  longint unsigned rate_reads[CHANNELS];
  longint unsigned rate_first[CHANNELS];
  longint unsigned rate_last[CHANNELS];
  bit rate_full;
  longint unsigned full_reads[CHANNELS];
  longint unsigned full_cycles;
  longint unsigned rate_writes[CHANNELS];

  always @(posedge tb.clk) begin
    now++;
    if (rate_full) full_cycles++;
    if (tb.rst_n === 1'b1) begin
      for (int channel = NEAR_CHANS; channel < CHANNELS; channel++) begin
        // Copy reads start on the source frame, a far frame of the page
        if (tb.axi_req[channel].ar_valid === 1'b1 && tb.axi_rsp[channel].ar_ready === 1'b1 &&
            tb.axi_req[channel].ar.qos == CLASS_QOS) begin
          automatic longint unsigned frame = env.far_frame(
              channel, caddr_t'(tb.axi_req[channel].ar.addr >> GX_LINE_OFFSET_W));
          if (watched.exists(frame)) begin
            copy_id_page[channel][tb.axi_req[channel].ar.id] = watched[frame];
            copy_started[watched[frame]] = 1'b1;
            if (copy_outstanding[watched[frame]]++ == 0) busy_now++;
            if (busy_now > busy_peak) begin
              busy_peak  = busy_now;
              busy_cycle = now;
            end
          end
          if (rate_watch && frame >= rate_page_first && frame <= rate_page_last) begin
            if (rate_reads[channel] == 0) rate_first[channel] = now;
            rate_reads[channel]++;
            rate_last[channel] = now;
            if (rate_full) full_reads[channel]++;
          end
        end
        if (tb.axi_rsp[channel].r_valid === 1'b1 && tb.axi_req[channel].r_ready === 1'b1 &&
            copy_id_page[channel][tb.axi_rsp[channel].r.id] >= 0) begin
          automatic int slot = copy_id_page[channel][tb.axi_rsp[channel].r.id];
          copy_id_page[channel][tb.axi_rsp[channel].r.id] = -1;
          if (--copy_outstanding[slot] == 0) busy_now--;
        end
      end
      for (int channel = 0; channel < NEAR_CHANS; channel++) begin
        if (rate_watch && tb.axi_req[channel].aw_valid === 1'b1 &&
            tb.axi_rsp[channel].aw_ready === 1'b1 && tb.axi_req[channel].aw.qos == CLASS_QOS)
        begin
          rate_writes[channel]++;
        end
      end
    end
  end

  function automatic void start_traffic(int unsigned host, longint unsigned first_page,
                                        int unsigned pages, int unsigned rate_percent);
    host_ctl[host].region_first.delete();
    host_ctl[host].region_lines.delete();
    host_ctl[host].add_region(host_line(host, first_page, 0), pages * GX_LINES_PER_PAGE);
    host_ctl[host].start_random(1_000_000, rate_percent, 60);
  endfunction

  task automatic stop_traffic();
    for (int host = 0; host < HOSTS; host++) host_ctl[host].random_left = 0;
    env.wait_idle(100_000, "traffic");
  endtask

  // Sixteen pages copying at once: eight promoted by the policy engine, eight pinned
  task automatic all_slots_busy();
    int unsigned pin_owner[COMMAND_DEPTH];
    longint unsigned pin_page[COMMAND_DEPTH];
    int unsigned ids[COMMAND_DEPTH];
    int rules[CHANNELS];
    int error_rule;
    location_t abort_line;
    logic [31:0] data;
    cpl_status_e status;
    longint unsigned start;
    bit matched;
    note("sixteen migrations at once");
    for (int channel = 0; channel < CHANNELS; channel++) rules[channel] = -1;
    for (int slot = 0; slot < SLOTS; slot++) copy_outstanding[slot] = 0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int id = 0; id < 256; id++) copy_id_page[channel][id] = -1;
    end

    // Watch the far frames of the sixteen pages and hold every read of them
    for (int index = 0; index < COMMAND_DEPTH; index++) begin
      pin_owner[index] = (HOSTS > 2) ? 1 + index % (HOSTS - 1) : 1;
      pin_page[index] = FIRST_PIN_PAGE + index;
      watched[env.pool_page(AUTO_HOST, FIRST_AUTO_PAGE + index)] = index;
      watched[env.pool_page(pin_owner[index], pin_page[index])] = COMMAND_DEPTH + index;
    end
    foreach (watched[frame]) begin
      location_t held = model.frame_line('{GX_TIER_FAR, frame}, HELD_LINE);
      void'(mem[held.channel].add_delay(held.caddr, held.caddr, 1'b1, 1'b0, HOLD));
    end

    // One pinned page fails on the copy read of its held line, so it stays busy until then
    abort_line = model.frame_line('{GX_TIER_FAR, env.pool_page(pin_owner[ABORTED],
                                                              pin_page[ABORTED])}, HELD_LINE);
    error_rule = mem[abort_line.channel].add_error(abort_line.caddr, abort_line.caddr, 1'b1,
                                                   1'b0);
    model.set_poison(pin_owner[ABORTED], host_line(pin_owner[ABORTED], pin_page[ABORTED],
                                                   HELD_LINE), 1'b1, 1'b1, 1'b0);

    // Every host runs traffic over its migrating pages and some others
    for (int host = 0; host < HOSTS; host++) begin
      if (host == AUTO_HOST) continue;
      host_ctl[host].region_first.delete();
      host_ctl[host].region_lines.delete();
      host_ctl[host].add_region(host_line(host, FIRST_PIN_PAGE, 0),
                                COMMAND_DEPTH * GX_LINES_PER_PAGE);
      host_ctl[host].add_region(host_line(host, 0, 0), 4 * GX_LINES_PER_PAGE);
      host_ctl[host].start_random(1_000_000, 10, 60);
    end

    // Promotions start once an epoch has advanced with automatic promotion on
    env.start_promotion(BUSY_SHARE);

    // Touch every hot page that has not started copying, again each round
    // The tracker takes one sample per far channel and cycle, so a touch that meets a touch of
    // another host on another bank may go uncounted.
    start = cycle;
    for (int index = 0; index < COMMAND_DEPTH; index++) copy_started[index] = 1'b0;
    while (busy_now < COMMAND_DEPTH && cycle - start < (2 << EPOCH_LOG2)) begin
      int unsigned touched = 0;
      for (int index = 0; index < COMMAND_DEPTH; index++) begin
        if (copy_started[index]) continue;
        host_ctl[AUTO_HOST].read(host_line(AUTO_HOST, FIRST_AUTO_PAGE + index, index));
        host_ctl[AUTO_HOST].write(host_line(AUTO_HOST, FIRST_AUTO_PAGE + index, index + 1),
                                  random_line());
        touched++;
      end
      if (cycle != start) note($sformatf("%0d hot pages touched again", touched));
      for (int wait_cycles = 0; wait_cycles < TOUCH_ROUND && busy_now < COMMAND_DEPTH &&
           cycle - start < (2 << EPOCH_LOG2); wait_cycles++) begin
        env.cycles(1);
      end
    end
    note($sformatf("%0d promoted pages copying after %0d cycles", busy_now, cycle - start));
    void'(expect_true(busy_now == COMMAND_DEPTH, $sformatf(
                      "%0d of %0d hot pages started copying", busy_now, COMMAND_DEPTH)));
    env.reg_write(POLICY_CTRL, 0);
    host_ctl[AUTO_HOST].region_first.delete();
    host_ctl[AUTO_HOST].region_lines.delete();
    host_ctl[AUTO_HOST].add_region(host_line(AUTO_HOST, FIRST_AUTO_PAGE, 0),
                                   COMMAND_DEPTH * GX_LINES_PER_PAGE);
    host_ctl[AUTO_HOST].start_random(1_000_000, 10, 60);

    // Eight pins on top of the promotions
    for (int index = 0; index < COMMAND_DEPTH; index++) begin
      ids[index] = env.take_command_id();
      env.push_command(OP_PIN, env.pool_page(pin_owner[index], pin_page[index]), 0,
                       GX_TIER_NEAR, 0, 0, 0, ids[index]);
    end
    start = cycle;
    while (busy_now < SLOTS && cycle - start < HOLD) env.cycles(1);
    note($sformatf("%0d pages with copy reads outstanding at once, at cycle %0d", busy_peak,
                   busy_cycle));
    if (expect_true(busy_peak == SLOTS, $sformatf(
            "at most %0d pages had copy reads outstanding at once", busy_peak))) begin
      cover_hit("migration.all_slots_busy");
    end

    // Seven pins complete, and the one with the copy error fails
    for (int index = 0; index < COMMAND_DEPTH; index++) begin
      env.wait_completion(ids[index], 200_000, status);
      void'(expect_true(
          status == (index == ABORTED ? CPL_FAILED : CPL_DONE),
          $sformatf(
              "PIN of host %0d page %0d completed %s", pin_owner[index], pin_page[index],
              status.name())
      ));
      if (index == ABORTED && status == CPL_FAILED) cover_hit("migration.copy_abort");
    end
    void'(expect_true(mem[abort_line.channel].rule_hits(error_rule) > 0,
                      "the failing line was never read"));

    // The promotions end with the hot pages near
    env.reg_poll(host_status(AUTO_HOST, HOST_NEAR_OCCUPANCY), 32'hFFFF_FFFF, COMMAND_DEPTH,
                 100_000, "promotions of the hot pages", matched);
    stop_traffic();
    for (int channel = 0; channel < CHANNELS; channel++) mem[channel].clear_rules();
    model.set_poison(pin_owner[ABORTED], host_line(pin_owner[ABORTED], pin_page[ABORTED],
                                                   HELD_LINE), 1'b0);
    env.faults.delete();
    env.drain_faults();
    void'(expect_true(env.take_faults(
        FAULT_COPY, -1, longint'(env.pool_page(pin_owner[ABORTED], pin_page[ABORTED]))) == 1,
                      "no COPY fault for the aborted pin"));
    note($sformatf("%0d HOST_MEM faults from host reads of the failing line",
                   env.take_faults(FAULT_HOST_MEM, pin_owner[ABORTED])));
    void'(expect_true(env.faults.size() == 0, $sformatf("%0d other faults", env.faults.size())));
    for (int index = 0; index < COMMAND_DEPTH; index++) begin
      env.learn_frame(AUTO_HOST, FIRST_AUTO_PAGE + index, GX_TIER_NEAR);
      if (index != ABORTED) env.learn_frame(pin_owner[index], pin_page[index], GX_TIER_NEAR);
    end
    watched.delete();
    env.check_quiescent("after the sixteen migrations", 1'b0);
  endtask

  // Pin pages of one host with eight commands kept in flight, and measure the copy reads
  task automatic copy_rate(int unsigned run_index);
    int unsigned host = HOSTS - 1;
    int unsigned share = RATE_SHARE[run_index];
    longint unsigned first_page = FIRST_RATE_PAGE + run_index * RATE_PAGES;
    int unsigned pushed = 0;
    int unsigned done = 0;
    int unsigned in_flight = 0;
    longint unsigned start;
    int unsigned pool = HOST_TRACKERS;
    real lines_per_cycle;
    real allowed;
    logic [31:0] data;
    note($sformatf("copy rate at class share %0d: %0d pages of host %0d", share, RATE_PAGES,
                   host));
    env.reg_write(CLASS_SHARE, share);

    // Take the copy rate of a far channel as the smaller of the effective share and the copy
    // trackers it can hold over the far round trip
    for (int index = 0; index < HOSTS; index++) pool -= setup.tracker_min[index];
    lines_per_cycle = real'(share > 2048 ? 2048 : share) / 4096.0;
    if (real'(COPY_TRACKERS + pool) / real'(FAR_TRIP) < lines_per_cycle) begin
      lines_per_cycle = real'(COPY_TRACKERS + pool) / real'(FAR_TRIP);
    end
    allowed = real'(GX_LINES_PER_PAGE) / lines_per_cycle;
    full_cycles = 0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      rate_reads[channel] = 0;
      rate_writes[channel] = 0;
      full_reads[channel] = 0;
    end
    rate_page_first = env.pool_page(host, first_page);
    rate_page_last = env.pool_page(host, first_page + RATE_PAGES - 1);
    rate_watch = 1'b1;
    start = cycle;
    while (done < RATE_PAGES && cycle - start < 400_000) begin
      rate_full = in_flight == COMMAND_DEPTH;
      if (pushed < RATE_PAGES && in_flight < COMMAND_DEPTH) begin
        env.push_command(OP_PIN, env.pool_page(host, first_page + pushed), 0, GX_TIER_NEAR, 0,
                         0, 0, env.take_command_id());
        pushed++;
        in_flight++;
        continue;
      end
      env.reg_read(CPL, data);
      if (data[VALID_BIT]) begin
        cpl_t entry = cpl_t'(data);
        void'(expect_true(entry.status == CPL_DONE, $sformatf(
                          "PIN %0d of the rate run completed %s", entry.id,
                          entry.status.name())));
        done++;
        in_flight--;
      end
    end
    rate_watch = 1'b0;
    rate_full = 1'b0;
    void'(expect_true(done == RATE_PAGES, $sformatf("%0d of %0d pins completed", done,
                                                    RATE_PAGES)));

    // Check the reads of each far channel while every command was in flight
    for (int channel = NEAR_CHANS; channel < CHANNELS; channel++) begin
      real span = real'(rate_last[channel] - rate_first[channel] + 1);
      real per_page;
      if (!expect_true(rate_reads[channel] >= GX_LINES_PER_PAGE, $sformatf(
              "far channel %0d: %0d copy reads", channel, rate_reads[channel]))) begin
        continue;
      end
      per_page = span * real'(GX_LINES_PER_PAGE) / real'(rate_reads[channel]);
      note($sformatf(
           "share %0d, far channel %0d: %0d copy reads in %0.0f cycles, %.0f cycles per page, specified %.0f",
           share,
           channel,
           rate_reads[channel],
           span,
           per_page,
           allowed
           ));
      note($sformatf(
           "share %0d, far channel %0d: %0d copy reads in %0d cycles with %0d commands in flight, %.0f cycles per page",
           share, channel, full_reads[channel], full_cycles, COMMAND_DEPTH,
           full_reads[channel] == 0 ? 0.0 :
               real'(full_cycles) * real'(GX_LINES_PER_PAGE) / real'(full_reads[channel])));
      void'(expect_true(real'(full_reads[channel] + 1) >= real'(full_cycles) * lines_per_cycle,
                        $sformatf(
                        "share %0d far channel %0d: %0d copy reads in %0d cycles, %.0f specified",
                        share, channel, full_reads[channel], full_cycles,
                        real'(full_cycles) * lines_per_cycle)));
    end
    for (int channel = 0; channel < NEAR_CHANS; channel++) begin
      note($sformatf("share %0d, near channel %0d: %0d class writes", share, channel,
                     rate_writes[channel]));
    end
    note($sformatf("share %0d: %0d pages in %0d cycles", share, done, cycle - start));
  endtask

  task automatic run();
    env.cycles(1);
    setup = slots_setup(HOSTS, PAGES, SLOTS, AUTO_HOST, COMMAND_DEPTH, EPOCH_LOG2);
    tb.reset_block();
    env.configure(setup);

    all_slots_busy();
    for (int index = 0; index < RATE_RUNS; index++) copy_rate(index);
    for (int index = 0; index < RATE_RUNS; index++) begin
      for (int page = 0; page < RATE_PAGES; page++) begin
        env.learn_frame(HOSTS - 1, FIRST_RATE_PAGE + index * RATE_PAGES + page, GX_TIER_NEAR);
      end
    end
    env.check_quiescent("end of test", 1'b0);
    tb.finish_test();
  endtask

endmodule
