// Victim miss behind an aggressor's table reads

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_table_backlog;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam int unsigned CHANNELS = TB_CHANNELS;
  localparam int unsigned NEAR_CHANS = TB_NEAR_CHANS;
  localparam longint unsigned PAGES = 1024;
  localparam logic [3:0] CLASS_QOS = 4'd1;
  localparam int unsigned SHARE = 512;
  localparam int unsigned VICTIM = 0;
  localparam int unsigned VICTIM_MISSES = 48;
  localparam int unsigned VICTIM_SPACING = 200;
  localparam int unsigned WARMUP = 4_000;
  localparam int unsigned FEED_DEPTH = 32;
  localparam int unsigned AGGRESSOR_MSHR_QUOTA = 4;

  // Figures of the latency bound: the idle hit path and response path of Latency, and the
  // memory model's round trips with their jitter and one cycle each way
  localparam int unsigned HIT_PATH = 12;
  localparam int unsigned RESPONSE_PATH = 4;
  localparam int unsigned NEAR_TRIP = 40 + 4 + 2;
  localparam int unsigned FAR_TRIP = 120 + 4 + 2;

  setup_t setup;
  int unsigned aggressor;
  bit feeding;
  bit measuring;
  longint unsigned aggressor_next;
  longint unsigned class_reads[CHANNELS];
  longint unsigned window_start;

  // Table line the victim's current request misses on, and whether its read was seen
  int unsigned watch_channel;
  caddr_t watch_caddr;
  bit watch_armed;
  bit table_read_seen;
  longint unsigned table_read_cycle;
  int unsigned class_ahead;

  always @(posedge tb.clk) begin
    if (tb.rst_n === 1'b1) begin
      for (int channel = 0; channel < NEAR_CHANS; channel++) begin
        if (tb.axi_req[channel].ar_valid === 1'b1 && tb.axi_rsp[channel].ar_ready === 1'b1 &&
            tb.axi_req[channel].ar.qos == CLASS_QOS) begin
          if (measuring) class_reads[channel]++;
          if (watch_armed && channel == watch_channel && !table_read_seen) begin
            if (caddr_t'(tb.axi_req[channel].ar.addr >> GX_LINE_OFFSET_W) == watch_caddr) begin
              table_read_seen = 1'b1;
              table_read_cycle = cycle;
            end else begin
              class_ahead++;
            end
          end
        end
      end
    end
  end

  // The aggressor reads one line of each table line of its range in turn, so every read misses
  task automatic feed();
    while (feeding) begin
      while (host_ctl[aggressor].items.size() < FEED_DEPTH) begin
        longint unsigned index = aggressor_next++ % (setup.sweep_pages / GX_ENTRIES_PER_TLINE);
        host_ctl[aggressor].read(hline_t'((SWEEP_HPA_PAGE + index * GX_ENTRIES_PER_TLINE)
                                          << GX_LINE_W) + hline_t'(index % GX_LINES_PER_PAGE));
      end
      env.cycles(4);
    end
  endtask

  // Longest time from a victim miss to its response. Its table read waits, behind the class
  // transfer in flight and one turn of every other host, for class slots paced every
  // ceil(4096 / share) cycles, because the victim's table queue is within its rate. Each bank
  // pass and the host read at the far channel may wait one turn of the other hosts.
  function automatic longint unsigned miss_bound();
    longint unsigned others = 0;
    longint unsigned slot = (4096 + SHARE - 1) / SHARE;
    for (int host = 0; host < HOSTS; host++) begin
      if (host != VICTIM) others += setup.weight[host] == 0 ? 1 : setup.weight[host];
    end
    return 2 * (HIT_PATH + others) + (2 + others) * slot + NEAR_TRIP + (others + 1) + FAR_TRIP +
        RESPONSE_PATH;
  endfunction

  task automatic victim_misses(longint unsigned bound);
    longint unsigned worst = 0;
    longint unsigned total = 0;
    longint unsigned worst_table_wait = 0;
    int unsigned worst_ahead = 0;
    int unsigned missed = 0;
    host_ctl[VICTIM].keep_responses = 1'b1;
    for (int index = 0; index < VICTIM_MISSES; index++) begin
      longint unsigned page = 16 + index * GX_ENTRIES_PER_TLINE + index % GX_ENTRIES_PER_TLINE;
      hline_t line_addr = host_line(VICTIM, page, index % GX_LINES_PER_PAGE);
      location_t table_loc = model.table_line(env.pool_page(VICTIM, page) / GX_ENTRIES_PER_TLINE);
      longint unsigned start;
      longint unsigned latency;
      watch_channel = table_loc.channel;
      watch_caddr = table_loc.caddr;
      table_read_seen = 1'b0;
      host_ctl[VICTIM].seen.delete();
      if (index % 2 == 0) host_ctl[VICTIM].read(line_addr);
      else host_ctl[VICTIM].write(line_addr, random_line());
      while (host_ctl[VICTIM].items.size() > 0) env.cycles(1);
      start = cycle;
      class_ahead = 0;
      watch_armed = 1'b1;
      while (host_ctl[VICTIM].seen.size() == 0 && cycle - start < 20_000) env.cycles(1);
      watch_armed = 1'b0;
      if (!expect_true(host_ctl[VICTIM].seen.size() == 1, $sformatf(
              "victim miss %0d: no response in 20000 cycles", index))) begin
        continue;
      end
      latency = host_ctl[VICTIM].seen[0].cycle - start;
      void'(expect_true(table_read_seen, $sformatf(
                        "victim request %0d to page %0d found its table line cached", index,
                        page)));
      total += latency;

      // Note how long the table read took to issue, and how many class reads went first
      if (table_read_seen && table_read_cycle - start > worst_table_wait) begin
        worst_table_wait = table_read_cycle - start;
      end
      if (class_ahead > worst_ahead) worst_ahead = class_ahead;
      if (latency > worst) worst = latency;
      if (latency > bound) begin
        missed++;
        fail($sformatf("victim miss %0d (%s page %0d): %0d cycles, bound %0d", index,
                       index % 2 == 0 ? "read" : "write", page, latency, bound));
      end else begin
        passed++;
      end
      env.cycles(VICTIM_SPACING);
    end
    host_ctl[VICTIM].keep_responses = 1'b0;
    note($sformatf(
         "victim misses: %0d, mean %.1f cycles, longest %0d, bound %0d, %0d over it",
         VICTIM_MISSES,
         real'(total) / real'(VICTIM_MISSES),
         worst,
         bound,
         missed
         ));
    note($sformatf(
         "victim table reads: issued at most %0d cycles after the request, behind at most %0d other class reads of their channel",
         worst_table_wait, worst_ahead));
  endtask

  task automatic run();
    longint unsigned bound;
    longint unsigned window;
    env.cycles(1);
    aggressor = HOSTS - 1;
    setup = add_sweep(default_setup(HOSTS, PAGES), HOSTS);
    setup.mshr_quota[aggressor] = AGGRESSOR_MSHR_QUOTA;
    tb.reset_block();
    env.configure(setup);
    env.reg_write(CLASS_SHARE, SHARE);
    bound = miss_bound();
    note($sformatf("class share %0d, victim miss bound %0d cycles", SHARE, bound));

    // The aggressor misses at full rate from here on
    feeding = 1'b1;
    fork
      feed();
    join_none
    env.cycles(WARMUP);
    for (int channel = 0; channel < CHANNELS; channel++) class_reads[channel] = 0;
    window_start = cycle;
    measuring = 1'b1;
    victim_misses(bound);
    measuring = 1'b0;
    window = cycle - window_start;

    // The aggressor's table reads must have filled the class on every near channel
    for (int channel = 0; channel < NEAR_CHANS; channel++) begin
      real rate = real'(class_reads[channel]) / real'(window);
      note($sformatf("near channel %0d: %.4f class reads per cycle, share allows %.4f", channel,
                     rate, real'(SHARE) / 4096.0));
      void'(expect_true(rate >= 0.9 * real'(SHARE) / 4096.0, $sformatf(
                        "near channel %0d: class reads at %.4f per cycle do not fill the share",
                        channel, rate)));
    end
    feeding = 1'b0;
    host_ctl[aggressor].items.delete();
    env.wait_idle(200_000, "aggressor");
    env.check_quiescent("end of test", 1'b0);
    tb.finish_test();
  endtask

endmodule
