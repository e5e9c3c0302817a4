// Weighted shares of one saturated channel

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
  localparam int unsigned CHANNEL = NEAR_CHANS;
  localparam longint unsigned PAGES = 64;
  localparam logic [3:0] CLASS_QOS = 4'd1;
  localparam int unsigned HOST_TRACKERS = 224;
  localparam int unsigned RATE_BURST = 16;

  // Eight pages of far channel 0 per host, over four table lines so that every bank is used
  localparam int unsigned STREAM_PAGES = 8;
  localparam int unsigned TABLE_LINES = 4;

  // The far round trip is cut to 8 cycles, so that a host's requests in flight past the
  // channel are few and its trackers and read-return entries stay free for its queue
  localparam int unsigned SHORT_LATENCY = 8;
  localparam int unsigned TRACKERS_IN_FLIGHT = 2 * (SHORT_LATENCY + 24);

  localparam int unsigned WARMUP = 3_000;
  localparam int unsigned WINDOW = 20_000;
  localparam int unsigned FEED_DEPTH = 32;
  localparam real BUSY_MIN = 0.95;

  int unsigned weight[HOSTS];
  int unsigned weight_sum;
  int unsigned ready_percent;
  longint unsigned stream_next[HOSTS];
  gx_op_e phase_op;

  bit feeding;
  bit measuring;
  longint unsigned grants[2][HOSTS];
  longint unsigned class_grants[2];
  longint unsigned foreign[2];
  longint unsigned valid_cycles[2];
  longint unsigned sent_start[HOSTS];

  setup_t setup;

  // Count grants and busy cycles of the channel
  always @(posedge tb.clk) begin
    if (measuring && tb.rst_n === 1'b1) begin
      if (tb.axi_req[CHANNEL].ar_valid === 1'b1) valid_cycles[0]++;
      if (tb.axi_req[CHANNEL].aw_valid === 1'b1) valid_cycles[1]++;
      if (tb.axi_req[CHANNEL].ar_valid === 1'b1 && tb.axi_rsp[CHANNEL].ar_ready === 1'b1) begin
        count_grant(0, tb.axi_req[CHANNEL].ar.qos, tb.axi_req[CHANNEL].ar.addr);
      end
      if (tb.axi_req[CHANNEL].aw_valid === 1'b1 && tb.axi_rsp[CHANNEL].aw_ready === 1'b1) begin
        count_grant(1, tb.axi_req[CHANNEL].aw.qos, tb.axi_req[CHANNEL].aw.addr);
      end
    end
  end

  function automatic void count_grant(int unsigned direction, logic [3:0] qos,
                                      logic [GX_AXI_ADDR_W-1:0] addr);
    int host;
    if (qos == CLASS_QOS) begin
      class_grants[direction]++;
      return;
    end
    host = env.host_of_access(CHANNEL, caddr_t'(addr >> GX_LINE_OFFSET_W));
    if (host < 0) foreign[direction]++;
    else grants[direction][host]++;
  endfunction

  // Next request of a host in the phase's direction. Two writes to one line are 512 writes
  // apart, more than a host can have outstanding, so no head waits on a hazard.
  function automatic void next_request(int unsigned host);
    longint unsigned step = stream_next[host]++;
    longint unsigned offset = step % (STREAM_PAGES * GX_LINES_PER_PAGE);
    longint unsigned slot = offset / GX_LINES_PER_PAGE;
    longint unsigned page = (CHANNEL - NEAR_CHANS) + FAR_CHANS * (slot / TABLE_LINES) +
        GX_ENTRIES_PER_TLINE * (slot % TABLE_LINES);
    int unsigned line = offset % GX_LINES_PER_PAGE;
    if (phase_op == GX_OP_READ) host_ctl[host].read(host_line(host, page, line));
    else host_ctl[host].write(host_line(host, page, line), random_line());
  endfunction

  task automatic feed(int unsigned host);
    while (feeding) begin
      while (host_ctl[host].items.size() < FEED_DEPTH) next_request(host);
      env.cycles(4);
    end
  endtask

  // Allowed error in grants of host h over the window. The rate counter stays within B W of
  // zero, so over any interval it can take or give at most 2 B grants against q(h) / W of the
  // channel, and the deficit round robin adds a partial turn of q(h) grants at each end.
  function automatic real tolerance(int unsigned host);
    return real'(2 * RATE_BURST + 2 * weight[host] + 2);
  endfunction

  task automatic measure();
    for (int direction = 0; direction < 2; direction++) begin
      foreign[direction] = 0;
      class_grants[direction] = 0;
      valid_cycles[direction] = 0;
      for (int host = 0; host < HOSTS; host++) grants[direction][host] = 0;
    end
    for (int host = 0; host < HOSTS; host++) sent_start[host] = host_ctl[host].sent;
    note($sformatf("window of %0d cycles starts", WINDOW));
    measuring = 1'b1;
    env.cycles(WINDOW);
    measuring = 1'b0;
    note("window ends");
  endtask

  function automatic void report();
    int direction = phase_op == GX_OP_READ ? 0 : 1;
    string name = direction == 0 ? "AR" : "AW";
    longint unsigned total = 0;
    real busy = real'(valid_cycles[direction]) / real'(WINDOW);
    for (int host = 0; host < HOSTS; host++) begin
      note($sformatf("host %0d weight %0d: %.3f requests per cycle", host, weight[host],
                     real'(host_ctl[host].sent - sent_start[host]) / real'(WINDOW)));
    end
    for (int host = 0; host < HOSTS; host++) total += grants[direction][host];
    note($sformatf("channel %0d %s: %0d host grants, %.3f per cycle, valid in %.1f%% of cycles",
                   CHANNEL, name, total, real'(total) / real'(WINDOW), 100.0 * busy));

    // Check that the channel is the narrow point
    void'(expect_true(busy >= BUSY_MIN, $sformatf(
                      "channel %0d %s valid in only %.1f%% of cycles, so the hosts are held ahead of it",
                      CHANNEL, name, 100.0 * busy)));
    void'(expect_true(foreign[0] + foreign[1] == 0 && class_grants[0] + class_grants[1] == 0,
                      $sformatf("channel %0d: %0d accesses outside the test's pages, %0d class grants",
                                CHANNEL, foreign[0] + foreign[1], class_grants[0] + class_grants[1])));
    void'(expect_true(grants[1 - direction].sum() == 0, $sformatf(
                      "channel %0d: %0d host grants in the other direction", CHANNEL,
                      grants[1 - direction].sum())));
    if (!expect_true(total > 0, $sformatf("channel %0d %s: no host grant", CHANNEL, name))) return;

    // Compare each host's grants with its weight share
    for (int host = 0; host < HOSTS; host++) begin
      real expected = real'(total) * real'(weight[host]) / real'(weight_sum);
      real error = real'(grants[direction][host]) - expected;
      note($sformatf("  host %0d weight %0d: %0d grants (%.2f%%), expected %.0f +- %.0f",
                     host, weight[host], grants[direction][host],
                     100.0 * real'(grants[direction][host]) / real'(total), expected,
                     tolerance(host)));
      void'(expect_true(error <= tolerance(host) && -error <= tolerance(host), $sformatf(
                        "channel %0d %s host %0d: %0d grants, expected %.0f +- %.0f by weight %0d of %0d",
                        CHANNEL, name, host, grants[direction][host], expected,
                        tolerance(host), weight[host], weight_sum)));
    end
  endfunction

  // Run one direction with every host backlogged
  task automatic phase(gx_op_e op);
    phase_op = op;
    note($sformatf("phase of %s", op == GX_OP_READ ? "reads" : "writes"));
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
    report();
  endtask

  task automatic run();
      env.cycles(1);

    // Set weights 1, 1, 2, 2, 4, 4, 8, 8 on the large build and 1, 3 on the small one
    weight_sum = 0;
    for (int host = 0; host < HOSTS; host++) begin
      weight[host] = (HOSTS == 2) ? 1 + 2 * host : 1 << (host / 2);
      weight_sum += weight[host];
    end

    // Slow the memory so that the heaviest host needs at most 0.2 requests per cycle. At a full
    // channel the hosts of weight 8 fell 4% short on writes, held by their own requests in flight.
    ready_percent = 20 * weight_sum / weight[HOSTS-1];
    if (ready_percent > 100) ready_percent = 100;
    note($sformatf("weights summing to %0d, channel %0d only, memory ready in %0d%% of cycles",
                   weight_sum, CHANNEL, ready_percent));

    // Reserve trackers in proportion to the weights
    setup = default_setup(HOSTS, PAGES);
    for (int host = 0; host < HOSTS; host++) begin
      setup.weight[host] = weight[host];
      setup.tracker_min[host] = (TRACKERS_IN_FLIGHT * weight[host] + weight_sum - 1) / weight_sum;
      setup.tracker_max[host] = 0;
    end
    tb.reset_block();
    env.configure(setup);
    for (int channel = NEAR_CHANS; channel < CHANNELS; channel++) begin
      mem[channel].latency = SHORT_LATENCY;
    end

    env.warm_table(TABLE_LINES);
    mem[CHANNEL].set_timing(1'b0, 4, 0, ready_percent);

    phase(GX_OP_READ);
    phase(GX_OP_WRITE);
    mem[CHANNEL].set_timing(1'b0, 4, 0, 100);
    env.check_quiescent("end of test", 1'b0);
    tb.finish_test();
  endtask

endmodule
