// Automatic tiering

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_tiering;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam int unsigned SAMPLER_PERIOD = 256;
  localparam longint unsigned EXACT_PAGES = 80;
  localparam longint unsigned PROMOTE_PAGES = 32;
  localparam longint unsigned SWAP_PAGES = 16;

  // Epoch of the candidate promotions, whose 64 copies take longer than 2^16 cycles on one far
  // channel
  localparam int unsigned CANDIDATE_EPOCH_LOG2 = (TB_FAR_CHANS > 1) ? 16 : 17;

  typedef enum int {
    ROLE_IDLE,
    ROLE_PROMOTE,
    ROLE_NO_BUDGET,
    ROLE_NO_HEADROOM,
    ROLE_OVER_CAP,
    ROLE_PINNED,
    ROLE_SLOW_BUDGET,
    ROLE_SWAP,
    ROLE_RESERVED,
    ROLE_BYSTANDER,
    ROLE_THIN_BUDGET
  } role_e;

  typedef struct {
    int unsigned host;
    longint unsigned page;
  } access_t;

  setup_t setup;
  role_e role[GX_MAX_HOSTS];
  longint unsigned hot_pages[GX_MAX_HOSTS][$];
  longint unsigned cold_pages[GX_MAX_HOSTS][$];
  longint unsigned pinned_near_frame[GX_MAX_HOSTS];

  // Epochs seen at EPOCH, which the model's tracker follows
  localparam longint unsigned ADVANCE_LIMIT = 400_000;
  gx_tb_epoch_watch epochs = new();

  // Occupancy sampler
  bit sampling;
  bit sampler_done;
  bit traffic_started;
  int unsigned traffic_start;

  // Check the quota rules on every host's occupancy while traffic runs, and the budget of a
  // host whose migrations the budget limits
  task automatic sampler();
    logic [31:0] value;
    logic [31:0] budget_left;
    sampler_done = 1'b0;
    while (sampling) begin
      for (int host = 0; host < HOSTS; host++) begin
        env.reg_read(host_status(host, HOST_NEAR_OCCUPANCY), value);
        model.check_occupancy("sampled", host, value);
        env.reg_read(host_status(host, HOST_BUDGET_LEFT), budget_left);
        void'(expect_true(
            budget_left <= setup.budget[host],
            $sformatf(
                "host %0d budget left %0d over its budget %0d",
                host,
                budget_left,
                setup.budget[host])
        ));
        if (role[host] == ROLE_SLOW_BUDGET && traffic_started) begin
          void'(expect_true(
              value <= setup.budget[host] * (epochs.advances - traffic_start + 1),
              $sformatf(
                  "host %0d holds %0d near pages after %0d epochs of budget %0d",
                  host,
                  value,
                  epochs.advances - traffic_start + 1,
                  setup.budget[host])
          ));
        end
      end
      epochs.poll();
      env.cycles(SAMPLER_PERIOD);
    end
    sampler_done = 1'b1;
  endtask

  task automatic start_sampler();
    traffic_started = 1'b0;
    sampling = 1'b1;
    epochs.polled_elsewhere = 1'b1;
    fork
      sampler();
    join_none
  endtask

  task automatic stop_sampler();
    sampling = 1'b0;
    epochs.polled_elsewhere = 1'b0;
    wait (sampler_done);
  endtask

  task automatic quota(int unsigned host, longint unsigned reserve_value,
                       longint unsigned cap_value, int unsigned budget_value);
    cpl_status_e status;
    env.command(OP_QUOTA, 0, host, GX_TIER_NEAR, reserve_value, cap_value, budget_value, status);
    void'(expect_true(status == CPL_DONE, $sformatf("QUOTA of host %0d: %s", host, status.name())));
    model.on_quota(host, reserve_value, cap_value);
    setup.reserve[host] = reserve_value;
    setup.cap[host] = cap_value;
    setup.budget[host] = budget_value;
  endtask

  // Wait until no host's occupancy has moved for three looks, once the policy is stopped
  task automatic wait_migrations_done(string what);
    logic [31:0] previous[GX_MAX_HOSTS];
    logic [31:0] value;
    int unsigned still = 0;
    longint unsigned start = cycle;
    for (int host = 0; host < HOSTS; host++) previous[host] = '1;
    while (still < 3 && cycle - start < 200_000) begin
      bit moved = 1'b0;
      for (int host = 0; host < HOSTS; host++) begin
        env.reg_read(host_status(host, HOST_NEAR_OCCUPANCY), value);
        if (value != previous[host]) moved = 1'b1;
        previous[host] = value;
      end
      still = moved ? 0 : still + 1;
      env.cycles(4_096);
    end
    void'(expect_true(still >= 3, {what, ": occupancy still moving after 200000 cycles"}));
  endtask

  // Accesses accepted by the far memory models so far
  function automatic longint unsigned far_issued();
    longint unsigned count = 0;
    for (int channel = TB_NEAR_CHANS; channel < TB_CHANNELS; channel++) begin
      count += mem[channel].reads + mem[channel].writes;
    end
    return count;
  endfunction

  // Wait until the access just queued for the host has reached a far channel
  task automatic wait_far_issue(int unsigned host, longint unsigned issued, string what);
    longint unsigned start = cycle;
    while (far_issued() == issued && !host_ctl[host].idle() && cycle - start < 20_000) begin
      env.cycles(1);
    end
    void'(expect_true(
        far_issued() > issued || host_ctl[host].idle(),
        $sformatf(
            "%s: host %0d access not issued in 20000 cycles", what, host)
    ));
  endtask

  // Far accesses one at a time, so that the sketches see them in order. A paced access is sent
  // only once the one before it has been issued at a far channel. Its translation, and so its
  // touch, then lies in a later cycle than every earlier touch, whereas spacing at the hosts
  // alone lets a hazard wait bunch translations of different banks into one cycle, where
  // the tracker drops one of them.
  task automatic drive(access_t accesses[$], int unsigned gap, bit paced, string what);
    foreach (accesses[index]) begin
      int unsigned host = accesses[index].host;
      longint unsigned issued = far_issued();
      hline_t line_addr = host_line(
          host, accesses[index].page, $urandom_range(GX_LINES_PER_PAGE - 1)
      );
      if ($urandom_range(3) == 0) host_ctl[host].write(line_addr, random_line());
      else host_ctl[host].read(line_addr);
      if (paced) wait_far_issue(host, issued, what);
      env.cycles(gap);
    end
    env.wait_idle(100_000, what);
  endtask

  // Random counts per page, up to 32 a page, in random order
  function automatic void draw_counts(ref access_t accesses[$]);
    accesses.delete();
    for (int host = 0; host < HOSTS; host++) begin
      int unsigned pages = $urandom_range(24, 8);
      for (int unsigned page = 0; page < pages; page++) begin
        int unsigned count = $urandom_range(1 << $urandom_range(5));
        repeat (count) accesses.push_back('{host, 64'(page)});
      end
    end
    accesses.shuffle();
  endfunction

  // Read one line of every table line of every host, so later accesses hit in the remap cache
  task automatic warm_table(longint unsigned pages);
    for (int host = 0; host < HOSTS; host++) begin
      for (longint unsigned page = 0; page < pages; page += GX_ENTRIES_PER_TLINE) begin
        host_ctl[host].read(host_line(host, page, 0));
      end
    end
    env.wait_idle(50_000, "table warm-up");
  endtask

  function automatic bit same_epoch(int unsigned start_advances, string what);
    return expect_true(epochs.advances == start_advances,
                       $sformatf("%s crossed an epoch advance", what));
  endfunction

  // Read SAMPLE_DROPS to clear it, ahead of traffic that must drop nothing
  task automatic clear_drops();
    logic [31:0] drops;
    env.reg_read(SAMPLE_DROPS, drops);
  endtask

  task automatic expect_no_drops(string what);
    logic [31:0] drops;
    env.reg_read(SAMPLE_DROPS, drops);
    void'(expect_true(drops == 0, $sformatf("%s: %0d samples dropped", what, drops)));
  endtask

  // Compare every host's histogram and threshold with the model, read within one epoch
  task automatic check_histograms(string what);
    longint unsigned occupancy[GX_MAX_HOSTS];
    longint unsigned to_near[GX_MAX_HOSTS];
    logic [31:0] free_near;
    logic [31:0] data;
    int unsigned start_advances = epochs.advances;
    int unsigned wrong = 0;
    env.cycles(64);
    env.reg_read(FREE_NEAR, free_near);
    for (int host = 0; host < GX_MAX_HOSTS; host++) begin
      occupancy[host] = 0;
      to_near[host]   = 0;
    end
    for (int host = 0; host < HOSTS; host++) begin
      for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
        env.reg_read(hist_reg(host, bin), data);
        if (!expect_true(
                data == model.hist_finished[host][bin],
                $sformatf(
                    "%s: HIST host %0d bin %0d reads %0d, expected %0d",
                    what,
                    host,
                    bin,
                    data,
                    model.hist_finished[host][bin])
            )) begin
          wrong++;
        end
      end
      env.reg_read(host_threshold(host), data);
      void'(expect_true(
          data == model.threshold(
              host, model.headroom(host, occupancy, to_near, free_near)
          ),
          $sformatf(
              "%s: HOST_THRESHOLD of host %0d reads %0d, expected %0d for headroom %0d",
              what,
              host,
              data,
              model.threshold(
                  host, model.headroom(host, occupancy, to_near, free_near)
              ),
              model.headroom(
                  host, occupancy, to_near, free_near
              ))
      ));
    end
    epochs.poll();
    void'(same_epoch(start_advances, {what, ": histogram readout"}));
    if (wrong == 0) pass($sformatf("%s: histograms of %0d hosts as expected", what, HOSTS));
  endtask

  // Epoch of exact far counts: warm-up and counts lie in separate epochs
  task automatic counted_epoch(string what);
    access_t accesses[$];
    int unsigned start_advances;
    draw_counts(accesses);
    clear_drops();
    start_advances = epochs.advances;
    note($sformatf("%s: %0d far accesses in one epoch", what, accesses.size()));
    drive(accesses, 0, 1'b1, what);
    epochs.poll();
    void'(same_epoch(start_advances, what));
    expect_no_drops(what);
  endtask

  // Histograms, thresholds and the candidate table with every far access sampled
  task automatic exact_counts();
    int unsigned caps[GX_MAX_HOSTS] = '{48, 60, 2, 0, 12, 3, 7, 1};
    int unsigned last = HOSTS - 1;
    logic [31:0] data;
    logic error;
    bit matched;
    bit candidates_as_planned;
    access_t accesses[$];
    int unsigned start_advances;
    note("histograms and thresholds with exact counts");
    setup = default_setup(HOSTS, EXACT_PAGES);
    setup.near_frames = 96;
    setup.epoch_log2 = 14;
    setup.class_share = 2048;
    for (int host = 0; host < HOSTS; host++) begin
      setup.cap[host] = caps[host];
      setup.budget[host] = 0;
    end
    setup.reserve[0] = 40;
    tb.reset_block();

    // Thresholds read 16 after reset and ignore writes
    for (int host = 0; host < HOSTS; host++) begin
      env.apb_write(host_threshold(host), 32'h3, 4'hF, error);
      void'(expect_true(error === 1'b0, "write to HOST_THRESHOLD got pslverr"));
      env.reg_read(host_threshold(host), data);
      void'(expect_true(
          data == THRESHOLD_NONE,
          $sformatf(
              "HOST_THRESHOLD of host %0d reads %0d after reset", host, data)
      ));
    end
    env.configure(setup);
    model.preload_pages(0, 0, HOSTS * EXACT_PAGES);
    epochs.sync();
    env.reg_write(SAMPLE_LOG2, 0);
    env.reg_write(POLICY_CTRL, 0);

    // Registers of hosts the build lacks are unmapped
    if (HOSTS < GX_MAX_HOSTS) begin
      env.apb_read(host_threshold(HOSTS), data, error);
      void'(expect_true(error === 1'b1, "HOST_THRESHOLD of a missing host is mapped"));
      env.apb_read(hist_reg(HOSTS, 3), data, error);
      void'(expect_true(error === 1'b1, "HIST of a missing host is mapped"));
    end

    // Counts of two epochs in a row, then an epoch without far accesses
    warm_table(EXACT_PAGES);
    epochs.wait_advances(1, ADVANCE_LIMIT);
    model.track_far = 1'b1;
    counted_epoch("first counts");
    epochs.wait_advances(1, ADVANCE_LIMIT);
    check_histograms("first counts");
    counted_epoch("second counts");
    epochs.wait_advances(1, ADVANCE_LIMIT);
    check_histograms("second counts");
    cover_hit("tracker.histogram_exact");
    epochs.wait_advances(1, ADVANCE_LIMIT);
    check_histograms("epoch without far accesses");

    // One page read 700 times at one sample in four gives an estimate in [128, 255]
    model.track_far = 1'b0;
    env.reg_write(SAMPLE_LOG2, 2);
    epochs.wait_advances(1, ADVANCE_LIMIT);
    accesses.delete();
    repeat (700) accesses.push_back('{0, 64'd1});
    clear_drops();
    start_advances = epochs.advances;
    drive(accesses, 2, 1'b0, "sampled reads");
    epochs.poll();
    void'(same_epoch(start_advances, "sampled reads"));
    expect_no_drops("sampled reads");
    epochs.wait_advances(1, ADVANCE_LIMIT);
    env.cycles(64);
    for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
      env.reg_read(hist_reg(0, bin), data);
      void'(expect_true(
          data == ((bin <= 7) ? 1 : 0),
          $sformatf(
              "700 reads sampled one in four: HIST bin %0d reads %0d", bin, data)
      ));
    end
    env.reg_write(SAMPLE_LOG2, 0);

    // The candidate table keeps the 64 highest estimates; only its pages are promoted
    note("candidate table with exact counts");
    quota(0, 0, caps[0], 0);
    quota(last, 0, 64, 0);
    env.reg_write(POLICY_CTRL, 32'h1 << POLICY_PROMOTE);
    env.reg_write(EPOCH_PERIOD_LOG2, CANDIDATE_EPOCH_LOG2);
    warm_table(EXACT_PAGES);
    epochs.wait_advances(1, ADVANCE_LIMIT);
    model.track_far = 1'b1;
    env.reg_read(host_threshold(last), data);
    void'(expect_true(data == 0, $sformatf("threshold %0d after an epoch of warm-up reads", data)));
    accesses.delete();
    for (int round = 0; round < 3; round++) begin
      for (longint unsigned page = 0; page < 63; page++) accesses.push_back('{last, page});
      if (round == 0) accesses.push_back('{last, 64'd63});
    end
    repeat (2) accesses.push_back('{last, 64'd64});
    repeat (3) accesses.push_back('{last, 64'd65});
    clear_drops();
    start_advances = epochs.advances;
    drive(accesses, 0, 1'b1, "candidate samples");
    epochs.poll();
    void'(same_epoch(start_advances, "candidate samples"));
    expect_no_drops("candidate samples");
    void'(expect_true(model.tied_replacements == 0, "candidate stimulus replaced among ties"));
    candidates_as_planned = !model.is_candidate(last, env.pool_page(last, 63)) &&
        !model.is_candidate(last, env.pool_page(last, 64)) &&
        model.is_candidate(last, env.pool_page(last, 65));
    void'(expect_true(candidates_as_planned, "model candidate table differs from the plan"));
    model.track_far = 1'b0;
    quota(last, 0, 64, 64);
    env.reg_poll(host_status(last, HOST_NEAR_OCCUPANCY), 32'h3FFF_FFFF, 64,
                 (1 << CANDIDATE_EPOCH_LOG2) - 8_192, "promotion of every candidate", matched);
    epochs.poll();
    void'(same_epoch(start_advances, "candidate promotions"));
    env.reg_write(POLICY_CTRL, 0);
    env.reg_write(EPOCH_PERIOD_LOG2, setup.epoch_log2);
    wait_migrations_done("candidate promotions");
    for (longint unsigned page = 0; page < 66; page++) env.read_page(last, page);
    learn_pages(last, 0, 66);
    for (longint unsigned page = 0; page < 66; page++) begin
      bit want_near = model.is_candidate(last, env.pool_page(last, page));
      void'(expect_true(
          (model.place_of(
              env.pool_page(last, page)
          ).tier == GX_TIER_NEAR) == want_near,
          $sformatf(
              "page %0d of host %0d is %s, the candidate table says %s",
              page,
              last,
              model.place_of(
                  env.pool_page(last, page)
              ).tier == GX_TIER_NEAR ? "near" : "far",
              want_near ? "near" : "far")
      ));
    end
    for (int host = 0; host < HOSTS; host++) begin
      env.reg_read(host_status(host, HOST_NEAR_OCCUPANCY), data);
      void'(expect_true(
          data == ((host == last) ? 64 : 0),
          $sformatf(
              "host %0d occupancy %0d after the candidate promotions", host, data)
      ));
    end
    env.check_quiescent("exact counts", 1'b0);
  endtask

  // Make pages unique in memory and find the tier and frame of each
  task automatic learn_pages(int unsigned host, longint unsigned first, longint unsigned count);
    for (longint unsigned page = first; page < first + count; page++) env.write_page(host, page);
    env.wait_idle(100_000, "writes before the frame search");
    env.settle();
    for (longint unsigned page = first; page < first + count; page++) begin
      learn_place(host, page);
    end
  endtask

  task automatic learn_place(int unsigned host, longint unsigned page);
    gx_tier_e tier = (env.find_frame(
        host, page, GX_TIER_NEAR, 1'b0
    ) >= 0) ? GX_TIER_NEAR : GX_TIER_FAR;
    env.learn_frame(host, page, tier);
  endtask

  function automatic bit is_near(int unsigned host, longint unsigned page);
    return model.place_of(env.pool_page(host, page)).tier == GX_TIER_NEAR;
  endfunction

  function automatic int unsigned near_count(int unsigned host, longint unsigned pages[$]);
    int unsigned count = 0;
    foreach (pages[index]) if (is_near(host, pages[index])) count++;
    return count;
  endfunction

  function automatic string roles_text(role_e roles[$]);
    string text = "";
    foreach (roles[host])
    text = {text, $sformatf("%shost %0d %s", host ? ", " : "", host, roles[host].name())};
    return text;
  endfunction

  // Pages, quota and pins of each role
  function automatic void plan_role(int unsigned host, role_e value);
    role[host] = value;
    hot_pages[host].delete();
    cold_pages[host].delete();
    setup.reserve[host] = 0;
    setup.cap[host] = 4;
    setup.budget[host] = 8;
    case (value)
      ROLE_PROMOTE: hot_pages[host] = '{2, 3, 4};
      ROLE_NO_BUDGET: begin
        hot_pages[host] = '{2, 3, 4};
        setup.budget[host] = 0;
      end
      ROLE_NO_HEADROOM: begin
        hot_pages[host] = '{2, 3};
        setup.cap[host] = 1;
      end
      ROLE_OVER_CAP: begin
        hot_pages[host] = '{2, 3, 4, 5, 6};
        setup.cap[host] = 2;
      end
      ROLE_PINNED: hot_pages[host] = '{2, 3};
      ROLE_SLOW_BUDGET: begin
        hot_pages[host] = '{2, 3, 4, 5};
        setup.budget[host] = 1;
      end
      ROLE_SWAP: begin
        cold_pages[host] = '{0, 1};
        hot_pages[host] = '{10, 11};
        setup.reserve[host] = 1;
        setup.cap[host] = 2;
      end
      ROLE_RESERVED: begin
        cold_pages[host] = '{0};
        hot_pages[host] = '{10};
        setup.reserve[host] = 1;
        setup.cap[host] = 1;
      end
      ROLE_BYSTANDER: begin
        cold_pages[host] = '{0, 1};
        setup.cap[host] = 2;
        setup.budget[host] = 0;
      end
      ROLE_THIN_BUDGET: begin
        cold_pages[host] = '{0};
        hot_pages[host] = '{10};
        setup.cap[host] = 1;
        setup.budget[host] = 1;
      end
      default: ;
    endcase
  endfunction

  // Random reads and writes over the hot pages of every host that has some
  task automatic hot_traffic(int unsigned count);
    for (int host = 0; host < HOSTS; host++) begin
      host_ctl[host].region_first.delete();
      host_ctl[host].region_lines.delete();
      for (int index = 0; index < hot_pages[host].size(); index++) begin
        host_ctl[host].add_region(host_line(host, hot_pages[host][index], 0), GX_LINES_PER_PAGE);
      end
      if (hot_pages[host].size() > 0) host_ctl[host].start_random(count, 12, 60);
    end
  endtask

  // Promotion within budget, cap and headroom, with pinned pages left in place
  task automatic promotion_round(role_e roles[$]);
    note({"promotion round: ", roles_text(roles)});
    setup = add_sweep(default_setup(HOSTS, PROMOTE_PAGES), HOSTS);
    setup.near_frames = 64;
    setup.epoch_log2 = 13;
    for (int host = 0; host < HOSTS; host++) begin
      plan_role(host, (host < roles.size()) ? roles[host] : ROLE_IDLE);
    end
    tb.reset_block();
    env.configure(setup);
    model.preload_pages(0, 0, HOSTS * PROMOTE_PAGES);
    epochs.sync();

    // Pin a near page at the cap, and a hot page to far
    for (int host = 0; host < HOSTS; host++) begin
      if (role[host] == ROLE_NO_HEADROOM) begin
        env.page_command(OP_PIN, host, 0, GX_TIER_NEAR, CPL_DONE);
        env.learn_frame(host, 0, GX_TIER_NEAR);
        pinned_near_frame[host] = model.place_of(env.pool_page(host, 0)).frame;
      end
      if (role[host] == ROLE_PINNED) env.page_command(OP_PIN, host, 2, GX_TIER_FAR, CPL_DONE);
    end

    // Hot traffic from an epoch start, with the policy on
    start_sampler();
    env.reg_write(POLICY_CTRL, 32'h1 << POLICY_PROMOTE);
    epochs.wait_advances(1, ADVANCE_LIMIT);
    traffic_start   = epochs.advances;
    traffic_started = 1'b1;
    hot_traffic(2_400);
    env.wait_idle(400_000, "hot traffic");
    epochs.wait_advances(1, ADVANCE_LIMIT);
    env.reg_write(POLICY_CTRL, 0);
    wait_migrations_done("promotion round");
    stop_sampler();

    // Data of the moved pages, then their places
    for (int host = 0; host < HOSTS; host++) begin
      for (int index = 0; index < hot_pages[host].size(); index++)
      env.read_page(host, hot_pages[host][index]);
    end
    env.wait_idle(100_000, "reads of the hot pages");
    for (int host = 0; host < HOSTS; host++) begin
      for (int index = 0; index < hot_pages[host].size(); index++) begin
        env.write_page(host, hot_pages[host][index]);
      end
    end
    env.wait_idle(100_000, "writes before the frame search");
    env.settle();
    for (int host = 0; host < HOSTS; host++) begin
      for (int index = 0; index < hot_pages[host].size(); index++)
      learn_place(host, hot_pages[host][index]);
    end
    for (int host = 0; host < HOSTS; host++) check_promotion_role(host);
    env.check_quiescent("promotion round");
  endtask

  task automatic check_promotion_role(int unsigned host);
    int unsigned near_hot = near_count(host, hot_pages[host]);
    string name = $sformatf("host %0d (%s)", host, role[host].name());
    logic [31:0] occupancy;
    env.reg_read(host_status(host, HOST_NEAR_OCCUPANCY), occupancy);
    note($sformatf(
         "%s: %0d of %0d hot pages near, occupancy %0d",
         name,
         near_hot,
         hot_pages[host].size(),
         occupancy
         ));
    case (role[host])
      ROLE_PROMOTE: begin
        if (expect_true(
                near_hot == hot_pages[host].size(), {name, ": not every hot page was promoted"}
            )) begin
          cover_hit("policy.promotion");
        end
      end
      ROLE_NO_BUDGET: void'(expect_true(near_hot == 0, {name, ": promoted without budget"}));
      ROLE_NO_HEADROOM: begin
        void'(expect_true(near_hot == 0, {name, ": promoted without headroom"}));
        void'(expect_true(
            is_near(
                host, 0
            ) && model.place_of(
                env.pool_page(host, 0)
            ).frame == pinned_near_frame[host],
            {
              name, ": pinned near page moved"
            }
        ));
      end
      ROLE_OVER_CAP:
      void'(expect_true(
          near_hot == setup.cap[host],
          $sformatf(
              "%s: %0d hot pages near with a cap of %0d", name, near_hot, setup.cap[host])
      ));
      ROLE_PINNED: begin
        void'(expect_true(
            !is_near(
                host, 2
            ) && model.place_of(
                env.pool_page(host, 2)
            ).frame == env.pool_page(
                host, 2
            ),
            {
              name, ": page pinned to far moved"
            }
        ));
        void'(expect_true(is_near(host, 3), {name, ": unpinned hot page not promoted"}));
      end
      ROLE_SLOW_BUDGET:
      void'(expect_true(near_hot >= 1, {name, ": nothing promoted with a budget of one"}));
      default: void'(expect_true(occupancy == 0, {name, ": idle host holds near pages"}));
    endcase
  endtask

  // Swaps of a host at its cap, and hosts that must not swap
  task automatic swap_round(role_e roles[$]);
    note({"swap round: ", roles_text(roles)});
    setup = default_setup(HOSTS, SWAP_PAGES);
    setup.near_frames = 64;
    setup.epoch_log2 = 13;
    setup.class_share = 2048;
    for (int host = 0; host < HOSTS; host++) begin
      plan_role(host, (host < roles.size()) ? roles[host] : ROLE_IDLE);
    end
    tb.reset_block();
    env.configure(setup);
    model.preload_pages(0, 0, HOSTS * SWAP_PAGES);
    epochs.sync();

    // Near pages that no request touches, found by their initial content
    for (int host = 0; host < HOSTS; host++) begin
      for (int index = 0; index < cold_pages[host].size(); index++) begin
        env.page_command(OP_PIN, host, cold_pages[host][index], GX_TIER_NEAR, CPL_DONE);
        env.page_command(OP_UNPIN, host, cold_pages[host][index], GX_TIER_NEAR, CPL_DONE);
      end
    end
    env.settle();
    for (int host = 0; host < HOSTS; host++) begin
      for (int index = 0; index < cold_pages[host].size(); index++)
      env.learn_frame(host, cold_pages[host][index], GX_TIER_NEAR);
      model.swaps_allowed[host] = role[host] == ROLE_SWAP;
    end

    // Cold candidates first, then hot traffic from an epoch start
    start_sampler();
    env.reg_write(SCAN_INTERVAL, 32);
    env.cycles(4_000);
    env.reg_write(POLICY_CTRL, 32'h1 << POLICY_PROMOTE | 32'h1 << POLICY_SWAP);
    epochs.wait_advances(1, ADVANCE_LIMIT);
    traffic_started = 1'b1;
    traffic_start   = epochs.advances;
    hot_traffic(1_600);
    env.wait_idle(400_000, "hot traffic");
    epochs.wait_advances(1, ADVANCE_LIMIT);
    env.reg_write(POLICY_CTRL, 0);
    env.reg_write(SCAN_INTERVAL, 0);
    wait_migrations_done("swap round");
    stop_sampler();

    // Data of every page that may have moved, then their places
    for (int host = 0; host < HOSTS; host++) begin
      for (int index = 0; index < cold_pages[host].size(); index++)
      env.read_page(host, cold_pages[host][index]);
    end
    env.wait_idle(100_000, "reads of the cold pages");
    for (int host = 0; host < HOSTS; host++) begin
      for (int index = 0; index < cold_pages[host].size(); index++)
      env.write_page(host, cold_pages[host][index]);
      for (int index = 0; index < hot_pages[host].size(); index++)
      env.write_page(host, hot_pages[host][index]);
    end
    env.wait_idle(100_000, "writes before the frame search");
    env.settle();
    for (int host = 0; host < HOSTS; host++) begin
      for (int index = 0; index < cold_pages[host].size(); index++)
      learn_place(host, cold_pages[host][index]);
      for (int index = 0; index < hot_pages[host].size(); index++)
      learn_place(host, hot_pages[host][index]);
    end
    for (int host = 0; host < HOSTS; host++) check_swap_role(host);
    env.check_quiescent("swap round", 1'b0);
    for (int host = 0; host < HOSTS; host++) model.swaps_allowed[host] = 1'b0;
  endtask

  task automatic check_swap_role(int unsigned host);
    int unsigned near_hot = near_count(host, hot_pages[host]);
    int unsigned near_cold = near_count(host, cold_pages[host]);
    string name = $sformatf("host %0d (%s)", host, role[host].name());
    logic [31:0] occupancy;
    env.reg_read(host_status(host, HOST_NEAR_OCCUPANCY), occupancy);
    note($sformatf(
         "%s: %0d hot and %0d cold pages near, occupancy %0d", name, near_hot, near_cold, occupancy
         ));
    void'(expect_true(
        occupancy == near_hot + near_cold,
        $sformatf(
            "%s: occupancy %0d, %0d of its pages near", name, occupancy, near_hot + near_cold)
    ));
    case (role[host])
      ROLE_SWAP: begin
        void'(expect_true(near_hot >= 1, {name, ": no hot page swapped in at the cap"}));
        void'(expect_true(near_hot + near_cold == setup.cap[host], {name, ": not at its cap"}));
        if (near_hot >= 1) cover_hit("policy.swap");
      end
      ROLE_RESERVED, ROLE_THIN_BUDGET: begin
        void'(expect_true(near_hot == 0 && near_cold == 1, {name, ": swapped"}));
      end
      ROLE_BYSTANDER: void'(expect_true(near_cold == 2, {name, ": page of a bystander demoted"}));
      default: void'(expect_true(occupancy == 0, {name, ": idle host holds near pages"}));
    endcase
  endtask

  task automatic run();
    role_e roles[$];
    env.cycles(1);
    exact_counts();
    if (HOSTS >= 6) begin
      promotion_round('{ROLE_PROMOTE, ROLE_NO_BUDGET, ROLE_NO_HEADROOM, ROLE_OVER_CAP, ROLE_PINNED,
                      ROLE_SLOW_BUDGET});
      swap_round('{ROLE_SWAP, ROLE_RESERVED, ROLE_BYSTANDER, ROLE_THIN_BUDGET});
    end else begin
      promotion_round('{ROLE_PROMOTE, ROLE_NO_BUDGET});
      promotion_round('{ROLE_NO_HEADROOM, ROLE_OVER_CAP});
      promotion_round('{ROLE_PINNED, ROLE_SLOW_BUDGET});
      swap_round('{ROLE_SWAP, ROLE_BYSTANDER});
      swap_round('{ROLE_RESERVED, ROLE_THIN_BUDGET});
    end
    tb.finish_test();
  endtask

endmodule
