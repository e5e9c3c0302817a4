// Share of Zipf reads served from the near tier

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_zipf;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam real ZIPF_EXPONENT = 0.99;
  localparam real NEAR_TARGET = 0.85;
  localparam int unsigned WARM_EPOCHS = 8;

  // What a run measures, and how the block is set up for it
  typedef struct {
    int unsigned hosts;
    longint unsigned pages;
    longint unsigned cap;
    int unsigned budget;
    int unsigned epoch_log2;
    int unsigned sample_log2;
    int unsigned scan_interval;
    int unsigned class_share;
    int unsigned rate_percent;
    int unsigned window_epochs;
  } plan_t;

  plan_t plan;
  setup_t setup;
  real cdf[];
  longint unsigned hot_set;
  int unsigned page_of_rank[GX_MAX_HOSTS][];
  bit feeding;
  bit feeder_done;
  int near_rules[TB_NEAR_CHANS];

  // Per-host counts of the current epoch, gathered from probes into the block
  typedef enum int unsigned {
    OFFER_EMPTY,
    OFFER_THRESHOLD,
    OFFER_MOVING,
    OFFER_SLOTS,
    OFFER_CAP,
    OFFER_FREE,
    OFFER_BUDGET,
    OFFER_KEPT,
    OFFER_PASSED,
    OFFER_OUTCOMES
  } offer_e;

  typedef struct {
    longint unsigned offered;
    longint unsigned outcome[OFFER_OUTCOMES];
    longint unsigned promotions;
    longint unsigned demotions;
    longint unsigned swaps;
    longint unsigned hot_promotions;
    longint unsigned committed_near;
    longint unsigned committed_far;
    longint unsigned samples;
    longint unsigned wait_flights;
    longint unsigned wait_other;
  } tally_t;

  bit counting;
  tally_t tally[GX_MAX_HOSTS];
  longint unsigned rank_of_page[GX_MAX_HOSTS][];
  bit near_page[GX_MAX_HOSTS][];
  longint unsigned near_count[GX_MAX_HOSTS];

  // Size of the run, full with +zipf_full and reduced otherwise
  function automatic plan_t choose_size();
    plan_t value;
    bit full = $test$plusargs("zipf_full");
    value.hosts = full ? HOSTS : 2;
    value.pages = full ? 65_536 : 1_024;
    value.sample_log2 = full ? 1 : 0;
    value.rate_percent = full ? 12 : 25;
    value.scan_interval = 256;
    value.class_share = 2_048;
    value.window_epochs = 1;
    void'($value$plusargs("zipf_hosts=%d", value.hosts));
    void'($value$plusargs("zipf_pages=%d", value.pages));
    void'($value$plusargs("zipf_rate=%d", value.rate_percent));
    if (value.hosts > HOSTS) value.hosts = HOSTS;
    return value;
  endfunction

  // A cap of half the pages holds the hot set. The budget lets one epoch promote the whole hot
  // set, and the epoch is long enough for eight of them to copy it twice at one line per cycle,
  // the copy rate of two far channels at the largest class share.
  function automatic void choose_policy();
    longint unsigned copy_cycles = 2 * plan.hosts * hot_set * GX_LINES_PER_PAGE / WARM_EPOCHS;
    plan.cap = plan.pages / 2;
    plan.budget = (hot_set < 65_535) ? hot_set : 65_535;
    plan.epoch_log2 = 12;
    while ((64'h1 << plan.epoch_log2) < copy_cycles && plan.epoch_log2 < 26) plan.epoch_log2++;
    void'($value$plusargs("zipf_epoch_log2=%d", plan.epoch_log2));
  endfunction

  // Cumulative distribution of Zipf ranks, and a random page for every rank of every host
  task automatic draw_ranks();
    real total = 0.0;
    cdf = new[plan.pages];
    for (longint unsigned rank = 0; rank < plan.pages; rank++) begin
      total += 1.0 / ((rank + 1.0) ** ZIPF_EXPONENT);
      cdf[rank] = total;
    end
    for (longint unsigned rank = 0; rank < plan.pages; rank++) cdf[rank] /= total;
    hot_set = 0;
    while (cdf[hot_set] < NEAR_TARGET) hot_set++;
    hot_set++;
    for (int host = 0; host < plan.hosts; host++) begin
      page_of_rank[host] = new[plan.pages];
      for (longint unsigned rank = 0; rank < plan.pages; rank++) page_of_rank[host][rank] = rank;
      for (longint unsigned rank = plan.pages - 1; rank > 0; rank--) begin
        longint unsigned other = {$urandom(), $urandom()} % (rank + 1);
        int unsigned held = page_of_rank[host][rank];
        page_of_rank[host][rank]  = page_of_rank[host][other];
        page_of_rank[host][other] = held;
      end
      rank_of_page[host] = new[plan.pages];
      near_page[host] = new[plan.pages];
      near_count[host] = 0;
      for (longint unsigned rank = 0; rank < plan.pages; rank++) begin
        rank_of_page[host][page_of_rank[host][rank]] = rank;
      end
    end
  endtask

  // Share of reads of one host that its near pages take, against the hottest pages of equal
  // number
  function automatic real rank_share(longint unsigned rank);
    return (rank == 0) ? cdf[0] : cdf[rank] - cdf[rank-1];
  endfunction

  function automatic real near_share(int host);
    real total = 0.0;
    for (longint unsigned page = 0; page < plan.pages; page++) begin
      if (near_page[host][page]) total += rank_share(rank_of_page[host][page]);
    end
    return total;
  endfunction

  function automatic real hottest_share(longint unsigned count);
    return (count == 0) ? 0.0 : cdf[((count<plan.pages)?count : plan.pages)-1];
  endfunction

  // Share of reads that the hottest pages that fit the cap would take, placed perfectly
  function automatic real best_share();
    longint unsigned fit = (plan.cap < plan.pages) ? plan.cap : plan.pages;
    return (fit == 0) ? 0.0 : cdf[fit-1];
  endfunction

  function automatic longint unsigned draw_rank();
    real value = real'($urandom()) / 4294967296.0;
    longint unsigned low = 0;
    longint unsigned high = plan.pages - 1;
    while (low < high) begin
      longint unsigned middle = (low + high) / 2;
      if (cdf[middle] < value) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  // Keep every host's request queue topped up with Zipf reads at the planned rate
  task automatic feeder();
    feeder_done = 1'b0;
    while (feeding) begin
      for (int host = 0; host < plan.hosts; host++) begin
        if (host_ctl[host].items.size() < 8 && $urandom_range(99) < plan.rate_percent) begin
          longint unsigned page = page_of_rank[host][draw_rank()];
          host_ctl[host].read(host_line(host, page, $urandom_range(GX_LINES_PER_PAGE - 1)));
        end
      end
      env.cycles(1);
    end
    feeder_done = 1'b1;
  endtask

  // Host reads that reached near frames, counted at the near channels
  function automatic longint unsigned near_reads();
    longint unsigned total = 0;
    for (int channel = 0; channel < TB_NEAR_CHANS; channel++) begin
      total += mem[channel].rule_hits(near_rules[channel]);
    end
    return total;
  endfunction

  function automatic longint unsigned host_reads();
    longint unsigned total = 0;
    for (int host = 0; host < plan.hosts; host++) total += host_ctl[host].received;
    return total;
  endfunction

`ifndef GX_TB_LOOPBACK
  // Sort every hot candidate that reaches the host's best register by the first reason that
  // holds it back, in the order of the policy engine's own conditions
  function automatic offer_e offer_outcome(int host);
    if (!tb.u_dut.u_top.u_policy.u_auto.s4_qualifies) return OFFER_THRESHOLD;
    if (tb.u_dut.u_top.u_policy.u_auto.s4_blocked) return OFFER_MOVING;
    if (!tb.u_dut.u_top.u_policy.u_auto.slot_room[host]) return OFFER_SLOTS;
    if (tb.u_dut.u_top.u_policy.u_auto.headroom[host] == 0) begin
      if (tb.u_dut.u_top.u_policy.u_quota.cap_margin[host] <= 0) return OFFER_CAP;
      return OFFER_FREE;
    end
    if (!tb.u_dut.u_top.u_policy.u_auto.budget_one[host]) return OFFER_BUDGET;
    if (tb.u_dut.u_top.u_policy.u_auto.best_load[host] ||
        tb.u_dut.u_top.u_policy.u_auto.best_keep[host])
      return OFFER_KEPT;
    return OFFER_PASSED;
  endfunction

  // Count candidates, moves and commits while the run is measured
  // Sample on the falling edge, when every probed register has settled.
  always @(negedge tb.clk) begin
    int host;
    longint unsigned page;
    if (counting) begin
      if (tb.u_dut.u_top.u_policy.u_auto.s2_valid && tb.u_dut.u_top.u_policy.u_auto.s2_kind == 0 &&
          !tb.u_dut.u_top.u_policy.u_auto.cand_data.valid) begin
        host = tb.u_dut.u_top.u_policy.u_auto.s2_host;
        tally[host].outcome[OFFER_EMPTY]++;
      end
      if (tb.u_dut.u_top.u_policy.u_auto.s4_valid) begin
        host = tb.u_dut.u_top.u_policy.u_auto.s4_host;
        tally[host].offered++;
        tally[host].outcome[offer_outcome(host)]++;
      end
      for (host = 0; host < plan.hosts; host++) begin
        if (tb.u_dut.u_top.u_policy.u_auto.best_valid[host] &&
            !(tb.u_dut.u_top.u_policy.u_auto.promote_go &&
              tb.u_dut.u_top.u_policy.u_auto.pick_host == host)) begin
          if (&tb.u_dut.u_top.u_policy.flight_valid) tally[host].wait_flights++;
          else tally[host].wait_other++;
        end
      end
      if (tb.u_dut.u_top.u_policy.u_auto.issue_valid) begin
        host = tb.u_dut.u_top.u_policy.u_auto.issue.host;
        if (tb.u_dut.u_top.u_policy.u_auto.promote_go) begin
          page = tb.u_dut.u_top.u_policy.u_auto.issue.page - host * plan.pages;
          tally[host].promotions++;
          if (rank_of_page[host][page] < hot_set) tally[host].hot_promotions++;
        end else if (tb.u_dut.u_top.u_policy.u_auto.hold_kind == 2) begin
          tally[host].swaps++;
        end else begin
          tally[host].demotions++;
        end
      end
      for (int bank = 0; bank < TB_CFG.banks; bank++) begin
        if (tb.u_dut.u_top.u_hot_tracker.touch_valid[bank]) begin
          host = tb.u_dut.u_top.u_hot_tracker.touch[bank].host;
          if (host < plan.hosts) tally[host].samples++;
        end
      end
    end
    if (tb.u_dut.u_top.u_policy.done_valid && tb.u_dut.u_top.u_policy.done_committed) begin
      host = tb.u_dut.u_top.u_policy.done_host;
      page = tb.u_dut.u_top.u_policy.done.page - host * plan.pages;
      if (host < plan.hosts && page < plan.pages) begin
        if (tb.u_dut.u_top.u_policy.done_tier == GX_TIER_NEAR) begin
          if (!near_page[host][page]) near_count[host]++;
          near_page[host][page] = 1'b1;
          tally[host].committed_near++;
        end else begin
          if (near_page[host][page]) near_count[host]--;
          near_page[host][page] = 1'b0;
          tally[host].committed_far++;
        end
      end
    end
  end
`endif

  // Report one host's epoch, then start its counts again
  task automatic report_host(int host, int unsigned epoch_number);
    tally_t value = tally[host];
    real share = near_share(host);
    note($sformatf(
         "epoch %0d host %0d: %0d promotions (%0d in the hottest %0d), %0d demotions, %0d swaps, %0d far touches, threshold %0d",
         epoch_number,
         host,
         value.promotions,
         value.hot_promotions,
         hot_set,
         value.demotions,
         value.swaps,
         value.samples,
         host_threshold_of(
             host
         )
         ));
    note($sformatf(
         "epoch %0d host %0d: %0d near pages take %0.1f%% of its reads, the hottest %0d would take %0.1f%%",
         epoch_number,
         host,
         near_count[host],
         100.0 * share,
         near_count[host],
         100.0 * hottest_share(
             near_count[host]
         )
         ));
    note($sformatf(
         {
           "epoch %0d host %0d: %0d candidates offered, held back by: empty %0d, threshold %0d, ",
           "moving %0d, slots %0d, cap %0d, free frames %0d, budget %0d, ",
           "kept as the best %0d, passed for a hotter one %0d"
         },
         epoch_number,
         host,
         value.offered,
         value.outcome[OFFER_EMPTY],
         value.outcome[OFFER_THRESHOLD] - value.outcome[OFFER_EMPTY],
         value.outcome[OFFER_MOVING],
         value.outcome[OFFER_SLOTS],
         value.outcome[OFFER_CAP],
         value.outcome[OFFER_FREE],
         value.outcome[OFFER_BUDGET],
         value.outcome[OFFER_KEPT],
         value.outcome[OFFER_PASSED]
         ));
    note($sformatf(
         "epoch %0d host %0d: best candidate held %0d cycles with the flight table full, %0d otherwise",
         epoch_number,
         host,
         value.wait_flights,
         value.wait_other
         ));
    tally[host] = '{default: 0, outcome: '{default: 0}};
  endtask

  function automatic int unsigned host_threshold_of(int host);
`ifndef GX_TB_LOOPBACK
    return tb.u_dut.u_top.u_policy.u_auto.threshold[host];
`else
    return 0;
`endif
  endfunction

  // Regions of the table and the lists, one after another below the frames
  function automatic setup_t zipf_setup();
    setup_t value = default_setup(HOSTS, plan.pages);
    longint unsigned pool = HOSTS * plan.pages;
    longint unsigned near_frames = HOSTS * plan.cap;
    longint unsigned far_frames = pool + 1_024;
    longint unsigned per_channel_pages;
    value.pool_pages = pool;
    value.near_frames = near_frames;
    value.far_frames = far_frames;
    value.table_base = 'h100;
    per_channel_pages = (pool / 16 / TB_NEAR_CHANS * 64 + 4095) / 4096 + 1;
    value.near_stack_base = value.table_base + per_channel_pages;
    per_channel_pages = (near_frames / 16 / TB_NEAR_CHANS * 64 + 4095) / 4096 + 1;
    value.far_stack_base = value.near_stack_base + per_channel_pages;
    per_channel_pages = (far_frames / 16 / TB_NEAR_CHANS * 64 + 4095) / 4096 + 1;
    value.dfq_base = value.far_stack_base + per_channel_pages;
    per_channel_pages = ((near_frames + far_frames) / 16 / TB_NEAR_CHANS * 64 + 4095) / 4096 + 1;
    value.near_base = value.dfq_base + per_channel_pages;
    value.far_base = 'h1000;
    value.class_share = plan.class_share;
    value.epoch_log2 = plan.epoch_log2;
    for (int host = 0; host < HOSTS; host++) begin
      value.reserve[host] = 0;
      value.cap[host] = plan.cap;
      value.budget[host] = plan.budget;
    end
    return value;
  endfunction

  task automatic run();
    logic [31:0] epoch;
    logic [31:0] epoch_seen;
    logic [31:0] occupancy;
    int unsigned advances = 0;
    longint unsigned start_cycle;
    longint unsigned window_start_reads;
    longint unsigned window_start_near;
    longint unsigned reads;
    longint unsigned near;
    real share;
    env.cycles(1);
    plan = choose_size();
    draw_ranks();
    choose_policy();
    note($sformatf(
         "Zipf %0.2f reads, %0d hosts of %0d pages, cap %0d near frames a host, budget %0d",
         ZIPF_EXPONENT,
         plan.hosts,
         plan.pages,
         plan.cap,
         plan.budget
         ));
    note($sformatf(
         "epoch 2^%0d cycles, sampling 1 in %0d, scan interval %0d, class share %0d, rate %0d%%",
         plan.epoch_log2,
         1 << plan.sample_log2,
         plan.scan_interval,
         plan.class_share,
         plan.rate_percent
         ));
    note($sformatf(
         "the hottest %0d pages of a host take %0.0f%% of its reads, and %0d pages %0.1f%%",
         hot_set,
         100.0 * NEAR_TARGET,
         plan.cap,
         100.0 * best_share()
         ));
    setup = zipf_setup();
    model.keep_read_lines = 1'b0;
    tb.cycle_limit = 64'(WARM_EPOCHS + plan.window_epochs + 4) << plan.epoch_log2;
    if (tb.cycle_limit < 2_000_000) tb.cycle_limit = 2_000_000;
    tb.cycle_limit += 4 * setup.pool_pages;
    tb.reset_block();
    env.configure(setup);
    for (int channel = 0; channel < TB_NEAR_CHANS; channel++) begin
      caddr_t first = caddr_t'(setup.near_base << GX_LINE_W);
      caddr_t last = caddr_t'(((setup.near_base + setup.near_frames) << GX_LINE_W) - 1);
      near_rules[channel] = mem[channel].add_delay(first, last, 1'b1, 1'b0, 0);
    end
    env.reg_write(SAMPLE_LOG2, plan.sample_log2);
    env.reg_write(SCAN_INTERVAL, plan.scan_interval);
    env.reg_write(POLICY_CTRL, 32'h1 << POLICY_PROMOTE);

    // Eight epochs of warm-up, then the measured window
    feeding = 1'b1;
    for (int host = 0; host < GX_MAX_HOSTS; host++)
      tally[host] = '{default: 0, outcome: '{default: 0}};
    counting = 1'b1;
    fork
      feeder();
    join_none
    env.reg_read(EPOCH, epoch_seen);
    start_cycle = cycle;
    while (advances < WARM_EPOCHS + plan.window_epochs) begin
      env.cycles(1 << (plan.epoch_log2 - 4));
      env.reg_read(EPOCH, epoch);
      if (epoch == epoch_seen) continue;
      advances += (epoch - epoch_seen) & 32'h3;
      epoch_seen = epoch;
      reads = host_reads();
      near = near_reads();
      for (int host = 0; host < plan.hosts; host++) begin
        env.reg_read(host_status(host, HOST_NEAR_OCCUPANCY), occupancy);
        model.check_occupancy("Zipf reads", host, occupancy);
        if (host == 0) begin
          note($sformatf(
               "epoch %0d: %0d reads, %0d from near, host 0 holds %0d near pages",
               advances,
               reads,
               near,
               occupancy
               ));
        end
        report_host(host, advances);
      end
      if (advances == WARM_EPOCHS) begin
        window_start_reads = reads;
        window_start_near  = near;
      end
    end
    feeding = 1'b0;
    wait (feeder_done);
    reads = host_reads() - window_start_reads;
    near  = near_reads() - window_start_near;
    share = (reads == 0) ? 0.0 : real'(near) / real'(reads);
    note($sformatf(
         "after %0d epochs: %0d of %0d reads served from near, %0.1f%% (target %0.0f%%), %0d cycles",
         WARM_EPOCHS,
         near,
         reads,
         100.0 * share,
         100.0 * NEAR_TARGET,
         cycle - start_cycle
         ));
    void'(expect_true(reads > 0, "no reads in the measured window"));
    void'(expect_true(
        share >= NEAR_TARGET,
        $sformatf(
            "%0.1f%% of reads served from near after %0d epochs, target %0.0f%%",
            100.0 * share,
            WARM_EPOCHS,
            100.0 * NEAR_TARGET)
    ));
    env.reg_write(POLICY_CTRL, 0);
    env.reg_write(SCAN_INTERVAL, 0);
    env.wait_idle(400_000, "Zipf reads");
    tb.finish_test();
  endtask

endmodule
