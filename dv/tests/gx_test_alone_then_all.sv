// Grant gaps after one host ran alone

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_alone_then_all;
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
  localparam logic [3:0] CLASS_QOS = 4'd1;
  localparam int unsigned SHARE = 512;

  // Rate counter settings at their reset values
  localparam int unsigned RATE_BURST = 16;

  // Eight pages of one far channel per host, so a write meets the last write to its line
  // 256 writes earlier, more than the host can have outstanding
  localparam int unsigned STREAM_PAGES = 8;

  // The pages are spread over four table lines, one on each bank, so that the banks pass four
  // requests per cycle and the channel, not a bank, is the narrow point
  localparam int unsigned TABLE_LINES = 4;
  localparam int unsigned ALONE = 15_000;
  localparam int unsigned ALL = 15_000;
  localparam int unsigned FEED_DEPTH = 32;

  // The far round trip is cut to 8 cycles, so that 224 host trackers cover two transfers per
  // cycle and a host's requests in flight past the channel leave room for a queue at it
  localparam int unsigned SHORT_LATENCY = 8;
  localparam real BUSY_MIN = 0.95;

  setup_t setup;
  int unsigned channel;
  int unsigned alone_host;
  bit feeding[HOSTS];
  bit measuring;
  longint unsigned now;
  longint unsigned last_grant[HOSTS][2];
  bit granted[HOSTS][2];
  longint unsigned worst_gap[HOSTS][2];
  longint unsigned worst_end[HOSTS][2];
  longint unsigned grant_count[HOSTS][2];
  longint unsigned stream_next[HOSTS];
  longint unsigned valid_cycles[2];
  longint unsigned both_cycles;

  always @(posedge tb.clk) begin
    now++;
    if (tb.rst_n === 1'b1) begin
      if (measuring && tb.axi_req[channel].ar_valid === 1'b1) valid_cycles[0]++;
      if (measuring && tb.axi_req[channel].aw_valid === 1'b1) valid_cycles[1]++;
      if (measuring && tb.axi_req[channel].ar_valid === 1'b1 &&
          tb.axi_req[channel].aw_valid === 1'b1) begin
        both_cycles++;
      end
      if (tb.axi_req[channel].ar_valid === 1'b1 && tb.axi_rsp[channel].ar_ready === 1'b1 &&
          tb.axi_req[channel].ar.qos != CLASS_QOS) begin
        grant(0, tb.axi_req[channel].ar.addr);
      end
      if (tb.axi_req[channel].aw_valid === 1'b1 && tb.axi_rsp[channel].aw_ready === 1'b1 &&
          tb.axi_req[channel].aw.qos != CLASS_QOS) begin
        grant(1, tb.axi_req[channel].aw.addr);
      end
    end
  end

  function automatic void grant(int unsigned direction, logic [GX_AXI_ADDR_W-1:0] addr);
    int host = env.host_of_access(channel, caddr_t'(addr >> GX_LINE_OFFSET_W));
    if (host < 0) return;
    if (measuring && granted[host][direction] && now - last_grant[host][direction] >
        worst_gap[host][direction]) begin
      worst_gap[host][direction] = now - last_grant[host][direction];
      worst_end[host][direction] = now;
    end
    if (measuring) grant_count[host][direction]++;
    last_grant[host][direction] = now;
    granted[host][direction] = 1'b1;
  endfunction

  // Stream of one host over its pages of the channel: reads on even lines, writes on odd ones
  function automatic void next_request(int unsigned host);
    longint unsigned step = stream_next[host]++;
    longint unsigned offset = step % (STREAM_PAGES * GX_LINES_PER_PAGE);
    longint unsigned slot = offset / GX_LINES_PER_PAGE;
    longint unsigned page = (channel - NEAR_CHANS) + FAR_CHANS * (slot / TABLE_LINES) +
        GX_ENTRIES_PER_TLINE * (slot % TABLE_LINES);
    int unsigned line = offset % GX_LINES_PER_PAGE;
    if (line % 2 == 0) host_ctl[host].read(host_line(host, page, line));
    else host_ctl[host].write(host_line(host, page, line), random_line());
  endfunction

  task automatic feed(int unsigned host);
    while (feeding[host]) begin
      while (host_ctl[host].items.size() < FEED_DEPTH) next_request(host);
      env.cycles(4);
    end
  endtask

  // Longest wait of host h for a grant in each direction, from Channel sharing
  function automatic longint unsigned grant_bound(int unsigned host);
    longint unsigned total = 0;
    longint unsigned others = 0;
    longint unsigned climb;
    int unsigned share = (SHARE > 2048) ? 2048 : SHARE;
    for (int index = 0; index < HOSTS; index++) begin
      total += setup.weight[index] == 0 ? 1 : setup.weight[index];
      if (index != host) others += setup.weight[index] == 0 ? 1 : setup.weight[index];
    end
    climb = ((RATE_BURST + 1) * total + setup.weight[host] - 1) / setup.weight[host];
    return (4096 * (climb + others) + 4095 + (4096 - share) - 1) / (4096 - share);
  endfunction

  task automatic round(int unsigned channel_index, int unsigned alone_index);
    channel = channel_index;
    alone_host = alone_index;
    note($sformatf("channel %0d: host %0d alone for %0d cycles", channel, alone_host, ALONE));
    for (int direction = 0; direction < 2; direction++) valid_cycles[direction] = 0;
    both_cycles = 0;
    for (int host = 0; host < HOSTS; host++) begin
      for (int direction = 0; direction < 2; direction++) begin
        granted[host][direction] = 1'b0;
        worst_gap[host][direction] = 0;
        grant_count[host][direction] = 0;
      end
    end

    // Alone at full rate
    feeding[alone_host] = 1'b1;
    fork
      feed(alone_host);
    join_none
    env.cycles(ALONE);

    // Then every host backlogged
    note($sformatf("channel %0d: every host backlogged for %0d cycles", channel, ALL));
    measuring = 1'b1;
    for (int host = 0; host < HOSTS; host++) begin
      if (host == alone_host) continue;
      feeding[host] = 1'b1;
      fork
        automatic int unsigned index = host;
        feed(index);
      join_none
    end
    env.cycles(ALL);
    measuring = 1'b0;
    for (int host = 0; host < HOSTS; host++) begin
      feeding[host] = 1'b0;
      host_ctl[host].items.delete();
    end
    env.wait_idle(100_000, "backlog");

    // Check that every host waited at the channel, as the bound assumes
    note($sformatf("channel %0d: AR and AW valid together in %0d of %0d cycles", channel,
                   both_cycles, ALL));
    for (int direction = 0; direction < 2; direction++) begin
      real busy = real'(valid_cycles[direction]) / real'(ALL);
      note($sformatf("channel %0d %s valid in %.1f%% of cycles with every host backlogged",
                     channel, direction == 0 ? "AR" : "AW", 100.0 * busy));
      void'(expect_true(busy >= BUSY_MIN, $sformatf(
                        "channel %0d %s valid in only %.1f%% of cycles, so hosts waited ahead of it",
                        channel, direction == 0 ? "AR" : "AW", 100.0 * busy)));
    end

    for (int host = 0; host < HOSTS; host++) begin
      longint unsigned bound = grant_bound(host);
      for (int direction = 0; direction < 2; direction++) begin
        note($sformatf(
             "channel %0d host %0d %s: %0d grants, %.3f per cycle, longest gap %0d cycles (to %0d), bound %0d",
             channel,
             host,
             direction == 0 ? "AR" : "AW",
             grant_count[host][direction],
             real'(grant_count[host][direction]) / real'(ALL),
             worst_gap[host][direction],
             worst_end[host][direction],
             bound
             ));
        void'(expect_true(grant_count[host][direction] > 0, $sformatf(
                          "channel %0d host %0d: no %s grant while backlogged", channel, host,
                          direction == 0 ? "AR" : "AW")));
        void'(expect_true(
            worst_gap[host][direction] <= bound,
            $sformatf(
                "channel %0d host %0d %s: %0d cycles between grants, bound T(h) %0d",
                channel,
                host,
                direction == 0 ? "AR" : "AW",
                worst_gap[host][direction],
                bound)
        ));
      end
    end
  endtask

  task automatic run();
    env.cycles(1);
    setup = default_setup(HOSTS, PAGES);
    tb.reset_block();
    env.configure(setup);
    env.reg_write(CLASS_SHARE, SHARE);
    for (int index = NEAR_CHANS; index < CHANNELS; index++) mem[index].latency = SHORT_LATENCY;

    env.warm_table(TABLE_LINES);

    // One round on each far channel, each with another host alone first
    for (int index = 0; index < FAR_CHANS; index++) begin
      round(NEAR_CHANS + index, index == 0 ? 0 : HOSTS - 1);
    end
    env.check_quiescent("end of test", 1'b0);
    tb.finish_test();
  endtask

endmodule
