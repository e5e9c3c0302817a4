// Hot-page sketch under dense collisions

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_sketch;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam int unsigned HOST = 0;

  // Pages m * 1024 + x of host 0 share counters in every row, while pages below 1,024 never do
  localparam int unsigned MIDDLE_VALUES = 16;
  localparam int unsigned LOW_VALUES = 16;
  localparam longint unsigned HOST_PAGES = MIDDLE_VALUES * 1024;
  localparam longint unsigned OTHER_PAGES = 16;
  localparam int unsigned MAX_COUNT_LOG2 = 4;
  localparam int unsigned ACCESS_GAP = 12;
  localparam int unsigned SAMPLE_EPOCH_LOG2 = 17;
  localparam int unsigned DRAWS = 8;
  localparam longint unsigned ADVANCE_LIMIT = 600_000;

  setup_t setup;
  longint unsigned pages[$];
  longint unsigned accesses[$];
  bit candidate[longint unsigned];
  gx_tb_epoch_watch epochs = new();

  // Outcome of the rule that raises every counter, to show that the stimulus tells the rules apart
  int unsigned other_hist[GX_HIST_BINS];
  bit other_candidate[longint unsigned];

  // Raise every counter of the page, with the usual candidate rule
  function automatic void every_counter_rule(longint unsigned list[$]);
    int unsigned counters[GX_MAX_CHANS][SKETCH_ROWS][SKETCH_COLS];
    hot_entry_t table_entries[HOT_CANDIDATES];
    foreach (other_hist[bin]) other_hist[bin] = 0;
    other_candidate.delete();
    foreach (list[index]) begin
      longint unsigned page = list[index];
      int unsigned channel = page % TB_FAR_CHANS;
      int unsigned estimate = SKETCH_MAX;
      int found = -1;
      int free_entry = -1;
      int lowest = -1;
      for (int row = 0; row < SKETCH_ROWS; row++) begin
        int unsigned column = sketch_column(page, row);
        if (counters[channel][row][column] < SKETCH_MAX) counters[channel][row][column]++;
        if (counters[channel][row][column] < estimate) estimate = counters[channel][row][column];
      end
      for (int bin = 0; bin < GX_HIST_BINS; bin++) if (estimate == (1 << bin)) other_hist[bin]++;
      for (int entry = 0; entry < HOT_CANDIDATES; entry++) begin
        if (table_entries[entry].valid && table_entries[entry].page == page) found = entry;
        if (!table_entries[entry].valid && free_entry < 0) free_entry = entry;
        if (table_entries[entry].valid && (lowest < 0 ||
            table_entries[entry].estimate < table_entries[lowest].estimate)) begin
          lowest = entry;
        end
      end
      if (found >= 0) table_entries[found].estimate = estimate;
      else if (free_entry >= 0) table_entries[free_entry] = '{1'b1, page, estimate};
      else if (estimate > table_entries[lowest].estimate) begin
        table_entries[lowest] = '{1'b1, page, estimate};
      end
    end
    foreach (table_entries[entry]) begin
      if (table_entries[entry].valid) other_candidate[table_entries[entry].page] = 1'b1;
    end
  endfunction

  // Random counts of 1 to 16 a page in random order, drawn again until the two rules differ in
  // both the histogram and the candidate set
  task automatic draw_accesses();
    gx_ref_model trial;
    for (int draw = 0; draw < DRAWS; draw++) begin
      bit hist_differs = 1'b0;
      bit candidates_differ = 1'b0;
      accesses.delete();
      foreach (pages[index]) begin
        int unsigned count = $urandom_range(1 << $urandom_range(MAX_COUNT_LOG2), 1);
        repeat (count) accesses.push_back(pages[index]);
      end
      accesses.shuffle();

      // Run the draw through a spare model
      trial = new(HOSTS, TB_NEAR_CHANS, TB_FAR_CHANS);
      foreach (accesses[index])
      trial.on_sample(HOST, accesses[index], accesses[index] % TB_FAR_CHANS);
      every_counter_rule(accesses);
      for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
        if (trial.hist_current[HOST][bin] != other_hist[bin]) hist_differs = 1'b1;
      end
      foreach (pages[index]) begin
        if (trial.is_candidate(HOST, pages[index]) != other_candidate.exists(pages[index])) begin
          candidates_differ = 1'b1;
        end
      end
      note($sformatf(
           "draw %0d: %0d accesses, histograms %s, candidate sets %s, %0d tied replacements",
           draw,
           accesses.size(),
           hist_differs ? "differ" : "agree",
           candidates_differ ? "differ" : "agree",
           trial.tied_replacements
           ));
      if (hist_differs && candidates_differ) return;
    end
    fail($sformatf("no draw of %0d told the two sketch rules apart", DRAWS));
  endtask

  // Host 0 owns pool pages 0 to 16,383, and every other host a table line after them
  function automatic setup_t sketch_setup();
    setup_t value = default_setup(HOSTS, OTHER_PAGES);
    value.pool_pages  = HOST_PAGES + (HOSTS - 1) * OTHER_PAGES;
    value.far_frames  = value.pool_pages + 64;
    value.near_frames = 96;
    value.class_share = 2048;
    value.epoch_log2  = 12;
    for (int host = 0; host < HOSTS; host++) begin
      longint unsigned base = (host == HOST) ? 0 : HOST_PAGES + (host - 1) * OTHER_PAGES;
      longint unsigned count = (host == HOST) ? HOST_PAGES : OTHER_PAGES;
      value.host_pool_base[host] = base;
      value.host_pool_pages[host] = count;
      value.extent[host][0] = '{host_hpa_page(host), count, base};
      value.cap[host] = (host == HOST) ? 64 : 0;
      value.budget[host] = 0;
    end
    return value;
  endfunction

  // One access to a random line of a page, a write in four
  task automatic drive();
    foreach (accesses[index]) begin
      hline_t line_addr = host_line(HOST, accesses[index], $urandom_range(GX_LINES_PER_PAGE - 1));
      if ($urandom_range(3) == 0) host_ctl[HOST].write(line_addr, random_line());
      else host_ctl[HOST].read(line_addr);
      env.cycles(ACCESS_GAP);
    end
    env.wait_idle(100_000, "colliding far accesses");
  endtask

  task automatic check_histograms();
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
      if (host < HOSTS) begin
        env.reg_read(host_status(host, HOST_NEAR_OCCUPANCY), data);
        occupancy[host] = data;
      end
    end
    for (int host = 0; host < HOSTS; host++) begin
      for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
        env.reg_read(hist_reg(host, bin), data);
        if (!expect_true(
                data == model.hist_finished[host][bin],
                $sformatf(
                    "HIST host %0d bin %0d reads %0d, expected %0d (%0d by the other rule)",
                    host,
                    bin,
                    data,
                    model.hist_finished[host][bin],
                    (host == HOST) ? other_hist[bin] : 0)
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
              "HOST_THRESHOLD of host %0d reads %0d, expected %0d",
              host,
              data,
              model.threshold(
                  host, model.headroom(host, occupancy, to_near, free_near)
              ))
      ));
    end
    epochs.poll();
    void'(expect_true(
        epochs.advances == start_advances, "histogram readout crossed an epoch advance"
    ));
    if (wrong == 0) pass($sformatf("histograms of %0d hosts as expected", HOSTS));
  endtask

  // Find whether a page went near, from its content after a write of every line
  task automatic learn_places();
    foreach (candidate[page]) env.read_page(HOST, page);
    env.wait_idle(200_000, "reads of the candidate pages");
    foreach (candidate[page]) env.write_page(HOST, page);
    env.wait_idle(200_000, "writes before the frame search");
    env.settle();
    foreach (candidate[page]) begin
      gx_tier_e tier = (env.find_frame(
          HOST, page, GX_TIER_NEAR, 1'b0
      ) >= 0) ? GX_TIER_NEAR : GX_TIER_FAR;
      env.learn_frame(HOST, page, tier);
    end
  endtask

  task automatic run();
    logic [31:0] data;
    logic [31:0] drops;
    cpl_status_e status;
    bit matched;
    int unsigned start_advances;
    int unsigned near = 0;
    int unsigned differing = 0;
    env.cycles(1);
    for (longint unsigned middle = 0; middle < MIDDLE_VALUES; middle++) begin
      for (longint unsigned low = 0; low < LOW_VALUES; low++) pages.push_back(middle * 1024 + low);
    end
    note($sformatf("%0d pages of host %0d on %0d far channels", pages.size(), HOST, TB_FAR_CHANS));
    draw_accesses();

    setup = sketch_setup();
    tb.reset_block();
    env.configure(setup);
    epochs.sync();
    env.reg_write(SAMPLE_LOG2, 0);
    env.reg_write(POLICY_CTRL, 32'h1 << POLICY_PROMOTE);

    // Warm the table lines, then count in a long epoch that starts at threshold 0
    for (int index = 0; index < MIDDLE_VALUES; index++)
      host_ctl[HOST].read(host_line(HOST, index * 1024, 0));
    env.wait_idle(20_000, "table warm-up");
    env.reg_write(EPOCH_PERIOD_LOG2, SAMPLE_EPOCH_LOG2);
    epochs.wait_advances(1, ADVANCE_LIMIT);

    // The threshold is set about 30 cycles after the advance
    env.cycles(64);
    env.reg_read(host_threshold(HOST), data);
    void'(expect_true(data == 0, $sformatf("threshold %0d after the warm-up epoch", data)));

    // Sample every access of the draw within one epoch
    env.reg_read(SAMPLE_DROPS, drops);
    model.track_far = 1'b1;
    start_advances  = epochs.advances;
    drive();
    model.track_far = 1'b0;
    epochs.poll();
    void'(expect_true(
        epochs.advances == start_advances, "colliding accesses crossed an epoch advance"
    ));
    env.reg_read(SAMPLE_DROPS, drops);
    void'(expect_true(drops == 0, $sformatf("%0d samples dropped", drops)));
    foreach (pages[index]) begin
      if (model.is_candidate(HOST, pages[index])) candidate[pages[index]] = 1'b1;
      if (model.is_candidate(HOST, pages[index]) != other_candidate.exists(pages[index]))
        differing++;
    end
    note($sformatf(
         "model: %0d candidates, %0d pages placed otherwise by the other rule, %0d tied replacements",
         candidate.num(),
         differing,
         model.tied_replacements
         ));
    void'(expect_true(
        candidate.num() == HOT_CANDIDATES, $sformatf("model holds %0d candidates", candidate.num())
    ));

    // Promote every candidate within the epoch, then read the histograms of the epoch
    env.command(OP_QUOTA, 0, HOST, GX_TIER_NEAR, 0, 64, 64, status);
    void'(expect_true(status == CPL_DONE, $sformatf("QUOTA of host %0d: %s", HOST, status.name())));
    model.on_quota(HOST, 0, 64);
    env.reg_poll(host_status(HOST, HOST_NEAR_OCCUPANCY), 32'h3FFF_FFFF, 64,
                 (1 << SAMPLE_EPOCH_LOG2) / 2, "promotion of every candidate", matched);
    epochs.poll();
    void'(expect_true(
        epochs.advances == start_advances, "candidate promotions crossed an epoch advance"
    ));
    env.reg_write(POLICY_CTRL, 0);
    epochs.wait_advances(1, ADVANCE_LIMIT);
    check_histograms();
    env.reg_write(EPOCH_PERIOD_LOG2, setup.epoch_log2);

    // Exactly the candidates of the model went near
    learn_places();
    foreach (candidate[page]) begin
      if (model.place_of(page).tier == GX_TIER_NEAR) near++;
      else fail($sformatf("candidate page %0d stayed far", page));
    end
    env.reg_read(host_status(HOST, HOST_NEAR_OCCUPANCY), data);
    void'(expect_true(
        data == near && near == HOT_CANDIDATES,
        $sformatf(
            "host %0d holds %0d near frames, %0d of %0d candidates near",
            HOST,
            data,
            near,
            candidate.num())
    ));
    note($sformatf("%0d of %0d candidates promoted, occupancy %0d", near, candidate.num(), data));
    env.check_quiescent("end of test", 1'b0);
    tb.finish_test();
  endtask

endmodule
