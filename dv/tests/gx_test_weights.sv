// Channel shares of backlogged hosts with unequal weights

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_weights;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam int unsigned CHANNELS = TB_CHANNELS;
  localparam int unsigned NEAR_CHANS = TB_NEAR_CHANS;
  localparam int unsigned FAR_CHANS = TB_FAR_CHANS;
  localparam longint unsigned PAGES = 64;
  localparam int unsigned CLASS_ID_FIRST = 224;
  localparam int unsigned SETUP_SHARE = 4096;
  localparam int unsigned COMMANDS_IN_FLIGHT = 8;

  // Far pages of each far channel, and near pages wanted on each near channel
  localparam int unsigned FAR_PAGES_PER_CHANNEL = 4;
  localparam int unsigned NEAR_PAGES_PER_CHANNEL = 2;
  localparam longint unsigned FIRST_FAR_PAGE = 8;

  // Far pages lie in consecutive table lines, so that each host uses every bank
  localparam longint unsigned FIRST_PIN_PAGE = 32;
  localparam int unsigned MAX_PINS = 8;

  // Window and the tolerance on each host's share, relative to its weight share. Over a window
  // the weighted round robin can be off only by a partial round and the rate counter's burst
  // at each end, at most 8 + 16 + 1 grants, which is 3% of the 800 or so grants of a weight-1
  // host on the large build.
  localparam int unsigned WARMUP = 5_000;
  localparam int unsigned WINDOW = 60_000;
  localparam real TOLERANCE = 0.05;
  localparam int unsigned FEED_DEPTH = 32;

  int unsigned weight[HOSTS];
  int unsigned weight_sum;
  int unsigned ready_percent;

  // Pages of each host on each channel, in the order the stream visits them
  longint unsigned stream_pages[HOSTS][CHANNELS][$];
  longint unsigned stream_next[HOSTS];

  bit feeding;
  bit measuring;
  longint unsigned grants[CHANNELS][2][HOSTS];
  longint unsigned foreign[CHANNELS][2];
  longint unsigned sent_start[HOSTS];

  setup_t setup;

  // Count host grants at the AR and AW handshakes
  always @(posedge tb.clk) begin
    if (measuring && tb.rst_n === 1'b1) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (tb.axi_req[channel].ar_valid === 1'b1 && tb.axi_rsp[channel].ar_ready === 1'b1 &&
            tb.axi_req[channel].ar.id < CLASS_ID_FIRST) begin
          count_grant(channel, 0, tb.axi_req[channel].ar.addr);
        end
        if (tb.axi_req[channel].aw_valid === 1'b1 && tb.axi_rsp[channel].aw_ready === 1'b1 &&
            tb.axi_req[channel].aw.id < CLASS_ID_FIRST) begin
          count_grant(channel, 1, tb.axi_req[channel].aw.addr);
        end
      end
    end
  end

  function automatic void count_grant(int unsigned channel, int unsigned direction,
                                      logic [GX_AXI_ADDR_W-1:0] addr);
    int host = env.host_of_access(channel, caddr_t'(addr >> GX_LINE_OFFSET_W));
    if (host < 0) foreign[channel][direction]++;
    else grants[channel][direction][host]++;
  endfunction

  // Next request of a host's stream: channels in turn, reads on even lines and writes on odd
  // ones, so that only writes to one line follow each other, a whole region apart
  function automatic void next_request(int unsigned host);
    longint unsigned step = stream_next[host]++;
    int unsigned channel = step % CHANNELS;
    longint unsigned index = step / CHANNELS;
    longint unsigned lines = stream_pages[host][channel].size() * GX_LINES_PER_PAGE;
    longint unsigned offset = index % lines;
    longint unsigned page = stream_pages[host][channel][offset/GX_LINES_PER_PAGE];
    int unsigned line = offset % GX_LINES_PER_PAGE;
    if (line % 2 == 0) host_ctl[host].read(host_line(host, page, line));
    else host_ctl[host].write(host_line(host, page, line), random_line());
  endfunction

  task automatic feed(int unsigned host);
    while (feeding) begin
      while (host_ctl[host].items.size() < FEED_DEPTH) next_request(host);
      env.cycles(4);
    end
  endtask

  // Pin pages of every host until each near channel holds enough of them
  task automatic place_near_pages();
    int unsigned on_channel[HOSTS][NEAR_CHANS];
    longint unsigned next_page[HOSTS];
    int unsigned pins[HOSTS];
    bit more = 1'b1;
    for (int host = 0; host < HOSTS; host++) begin
      next_page[host] = FIRST_PIN_PAGE;
      pins[host] = 0;
      for (int channel = 0; channel < NEAR_CHANS; channel++) on_channel[host][channel] = 0;
    end
    while (more) begin
      int unsigned ids[$];
      int unsigned hosts[$];
      longint unsigned pages[$];
      more = 1'b0;

      // Push pins in pairs for every host that still lacks a page on a near channel, since
      // pins in a row may draw frames in a row, which alternate between the near channels
      for (int host = 0; host < HOSTS; host++) begin
        bit short = 1'b0;
        for (int channel = 0; channel < NEAR_CHANS; channel++) begin
          short |= on_channel[host][channel] < NEAR_PAGES_PER_CHANNEL;
        end
        for (int pair = 0; pair < NEAR_CHANS; pair++) begin
          if (!short || pins[host] >= MAX_PINS || ids.size() >= COMMANDS_IN_FLIGHT) continue;
          ids.push_back(env.take_command_id());
          hosts.push_back(host);
          pages.push_back(next_page[host]);
          env.push_command(OP_PIN, env.pool_page(host, next_page[host]), 0, GX_TIER_NEAR, 0,
                           0, 0, ids[$]);
          next_page[host]++;
          pins[host]++;
          more = 1'b1;
        end
      end

      // Wait for the batch and learn where each page went
      foreach (ids[index]) begin
        cpl_status_e status;
        location_t where;
        env.wait_completion(ids[index], 200_000, status);
        if (!expect_true(status == CPL_DONE, $sformatf(
                "PIN of host %0d page %0d completed %s", hosts[index], pages[index],
                status.name()))) begin
          continue;
        end
        env.learn_frame(hosts[index], pages[index], GX_TIER_NEAR);
        where = model.frame_line(model.place_of(env.pool_page(hosts[index], pages[index])), 0);
        if (where.channel < NEAR_CHANS &&
            on_channel[hosts[index]][where.channel] < NEAR_PAGES_PER_CHANNEL) begin
          on_channel[hosts[index]][where.channel]++;
          stream_pages[hosts[index]][where.channel].push_back(pages[index]);
        end
      end
    end
    for (int host = 0; host < HOSTS; host++) begin
      for (int channel = 0; channel < NEAR_CHANS; channel++) begin
        void'(expect_true(on_channel[host][channel] > 0, $sformatf(
                          "host %0d has no page on near channel %0d after %0d pins", host,
                          channel, pins[host])));
      end
    end
  endtask

  function automatic void give_far_pages();
    for (int host = 0; host < HOSTS; host++) begin
      for (int index = 0; index < FAR_CHANS * FAR_PAGES_PER_CHANNEL; index++) begin
        longint unsigned page = FIRST_FAR_PAGE + (index % FAR_CHANS) +
            GX_ENTRIES_PER_TLINE * (index / FAR_CHANS);
        int unsigned channel = int'(
            model.frame_line('{GX_TIER_FAR, env.pool_page(host, page)}, 0).channel);
        stream_pages[host][channel].push_back(page);
      end
    end
  endfunction

  task automatic measure();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int direction = 0; direction < 2; direction++) begin
        foreign[channel][direction] = 0;
        for (int host = 0; host < HOSTS; host++) grants[channel][direction][host] = 0;
      end
    end
    for (int host = 0; host < HOSTS; host++) sent_start[host] = host_ctl[host].sent;
    note($sformatf("window of %0d cycles starts", WINDOW));
    measuring = 1'b1;
    env.cycles(WINDOW);
    measuring = 1'b0;
    note("window ends");
  endtask

  // Each host's share of the host grants of every channel and direction against its weight
  function automatic void report();
    for (int host = 0; host < HOSTS; host++) begin
      note($sformatf(
           "host %0d weight %0d: %.3f requests per cycle",
           host,
           weight[host],
           real'(host_ctl[host].sent - sent_start[host]) / real'(WINDOW)
           ));
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int direction = 0; direction < 2; direction++) begin
        longint unsigned total = 0;
        string line;
        for (int host = 0; host < HOSTS; host++) total += grants[channel][direction][host];
        line = $sformatf("channel %0d %s: %0d grants, share against weight share:", channel,
                         direction == 0 ? "AR" : "AW", total);
        void'(expect_true(foreign[channel][direction] == 0, $sformatf(
                          "channel %0d: %0d host accesses outside every page of the test",
                          channel, foreign[channel][direction])));
        if (!expect_true(total > 0, $sformatf("channel %0d: no host grant in the window",
                                              channel))) begin
          continue;
        end
        for (int host = 0; host < HOSTS; host++) begin
          real share = real'(grants[channel][direction][host]) / real'(total);
          real target = real'(weight[host]) / real'(weight_sum);
          line = {line, $sformatf(" %.4f/%.4f", share, target)};
          void'(expect_true(
              share >= target * (1.0 - TOLERANCE) && share <= target * (1.0 + TOLERANCE),
              $sformatf(
                  "channel %0d %s host %0d: share %.4f, weight share %.4f, tolerance %.0f%%",
                  channel,
                  direction == 0 ? "AR" : "AW",
                  host,
                  share,
                  target,
                  100.0 * TOLERANCE)
          ));
        end
        note(line);
      end
    end
  endfunction

  task automatic run();
    int unsigned heaviest = 0;
    env.cycles(1);

    // Weights 1, 1, 2, 2, 4, 4, 8, 8 on the large build and 1, 3 on the small one
    weight_sum = 0;
    for (int host = 0; host < HOSTS; host++) begin
      weight[host] = (HOSTS == 2) ? 1 + 2 * host : 1 << (host / 2);
      weight_sum += weight[host];
      if (weight[host] > heaviest) heaviest = weight[host];
    end

    // Slow every channel's ready so that the channels, and not the banks or the host ports,
    // are the narrow point: the heaviest host then needs about 0.85 requests per cycle
    ready_percent = (85 * weight_sum) / (heaviest * 2 * CHANNELS);
    note($sformatf("weights summing to %0d, memory ready in %0d%% of cycles", weight_sum,
                   ready_percent));

    setup = default_setup(HOSTS, PAGES);
    setup.near_frames = 2 * HOSTS * MAX_PINS;
    setup.far_frames = setup.pool_pages + setup.near_frames;
    for (int host = 0; host < HOSTS; host++) begin
      setup.weight[host] = weight[host];
      setup.cap[host] = MAX_PINS;
    end
    setup.class_share = SETUP_SHARE;
    tb.reset_block();
    env.configure(setup);

    give_far_pages();
    place_near_pages();
    env.reg_write(CLASS_SHARE, 512);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      mem[channel].set_timing(1'b0, 4, 0, ready_percent);
    end

    // Keep every host backlogged
    feeding = 1'b1;
    for (int host = 0; host < HOSTS; host++) begin
      fork
        automatic int unsigned index = host;
        feed(index);
      join_none
    end
    env.cycles(WARMUP);
    measure();
    feeding = 1'b0;
    for (int host = 0; host < HOSTS; host++) host_ctl[host].items.delete();
    env.wait_idle(100_000, "backlog");
    for (int channel = 0; channel < CHANNELS; channel++) mem[channel].set_timing(1'b0, 4, 0, 100);
    report();
    env.check_quiescent("end of test", 1'b0);
    tb.finish_test();
  endtask

endmodule
