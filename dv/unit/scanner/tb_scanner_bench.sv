// Cold scanner unit bench

module tb_scanner_bench
  import gx_pkg::*;
  import tb_scanner_model_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) ();

  localparam int HOSTS = CFG.hosts;
  localparam int BANKS = CFG.banks;
  localparam int ENTRIES = CFG.cold_candidates;
  localparam int SLOTS = GX_ENTRIES_PER_TLINE;
  localparam int TABLE_LINES = 80;
  localparam int TABLE_PAGES = TABLE_LINES * SLOTS;
  localparam int DONE_DELAY_MAX = 20;
  localparam int HEAD_WAIT_LIMIT = 48;
  localparam int STALL_MARGIN = 300;
  localparam int NEVER = 32'h7fff_ffff;
  localparam int FAILURE_LIMIT = 50;
  localparam int CYCLE_LIMIT = 4_000_000;

  // Design ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  gx_regs_t regs;
  logic init_done;
  logic [BANKS-1:0] scan_valid;
  logic [BANKS-1:0] scan_ready;
  gx_scan_t scan;
  logic [BANKS-1:0] scan_done_valid;
  gx_scan_result_t [BANKS-1:0] scan_done;
  logic [HOSTS-1:0] cold_valid;
  gx_cold_entry_t [HOSTS-1:0] cold_head;
  logic [HOSTS-1:0] cold_take;

  // Results
  int checks = 0;
  int failures = 0;
  int cycle = 0;
  cold_list_model model;

  // Settings applied at the start of the next cycle
  bit want_reset = 1'b1;
  int want_interval = 0;
  bit want_init_done = 1'b0;
  bit layout_pending = 1'b0;
  int next_pool_pages;
  int next_base[HOSTS];
  int next_pages[HOSTS];

  // Layout in force
  int pool_pages = 0;
  int host_base[HOSTS];
  int host_pages[HOSTS];

  // Reference table
  bit page_near[TABLE_PAGES];
  bit page_accessed[TABLE_PAGES];
  bit page_migrating[TABLE_PAGES];
  int page_heat[TABLE_PAGES];
  int move_page[$];
  int move_due[$];

  // Bank model
  bit visit_open = 1'b0;
  int visit_bank;
  gx_scan_t visit;
  int visit_due;

  // Offer, order and pacing tracking
  bit offer_pending = 1'b0;
  logic [BANKS-1:0] offer_valid;
  gx_scan_t offer_scan;
  int position = 0;
  int last_start = -1;
  int pace_min = NEVER;
  int interval_history[2];
  bit init_history[2];
  int quiet_run = 0;
  int low_run[HOSTS];
  bit [HOSTS-1:0] took_last = '0;

  // Stimulus knobs
  int ready_percent = 60;
  int take_permille = 0;
  int error_percent = 0;
  int touch_percent = 30;
  int move_permille = 0;
  bit [HOSTS-1:0] drain_mask = '0;
  int fill_after_layout = -1;

  // Coverage
  int visits = 0;
  int head_compares = 0;
  int sweeps = 0;
  int skipped = 0;
  int errors_sent = 0;
  int takes = 0;
  int held_offers = 0;
  int held_through_stop = 0;
  int exact_paces = 0;
  int restarts = 0;

  gx_cold_scanner #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .init_done(init_done),
      .scan_valid(scan_valid),
      .scan_ready(scan_ready),
      .scan(scan),
      .scan_done_valid(scan_done_valid),
      .scan_done(scan_done),
      .cold_valid(cold_valid),
      .cold_head(cold_head),
      .cold_take(cold_take)
  );

  always #1 clk = ~clk;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      $error("cycle %0d: %s", cycle, message);
      if (failures == FAILURE_LIMIT) begin
        $display("stopping after %0d failures", failures);
        $display("%0d passed, %0d failed", checks - failures, failures);
        $finish;
      end
    end
  endfunction

  // A check made every cycle counts only when it fails
  function automatic void expect_always(bit condition, string message);
    if (!condition) check(1'b0, message);
  endfunction

  function automatic bit chance_percent(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic bit chance_permille(int permille);
    return ($urandom % 1000) < permille;
  endfunction

  // Layout rules

  function automatic int line_limit();
    return (pool_pages + SLOTS - 1) / SLOTS;
  endfunction

  function automatic int owner_of(int tline);
    if (tline >= line_limit()) return -1;
    for (int h = 0; h < HOSTS; h++) begin
      if (tline * SLOTS >= host_base[h] && tline * SLOTS < host_base[h] + host_pages[h]) return h;
    end
    return -1;
  endfunction

  // First line at or after from that some host owns, wrapping once to line 0
  function automatic int next_owned(int from);
    for (int i = from; i < line_limit(); i++) begin
      if (owner_of(i) >= 0) return i;
    end
    for (int i = 0; i < line_limit(); i++) begin
      if (owner_of(i) >= 0) return i;
    end
    return -1;
  endfunction

  function automatic int bank_of(int tline);
    if (BANKS == 1) return 0;
    return (tline & 3) ^ ((tline >> 2) & 3) ^ ((tline >> 4) & 3);
  endfunction

  function automatic int host_of_page(int pool_page);
    for (int h = 0; h < HOSTS; h++) begin
      if (pool_page >= host_base[h] && pool_page < host_base[h] + host_pages[h]) return h;
    end
    return -1;
  endfunction

  // Fill the table as the hosts would have placed their pages
  function automatic void fill_table(int near_percent);
    for (int p = 0; p < TABLE_PAGES; p++) begin
      page_near[p] = (p < pool_pages) && host_of_page(p) >= 0 && chance_percent(near_percent);
      page_accessed[p] = 1'b0;
      page_migrating[p] = 1'b0;
      page_heat[p] = chance_percent(50) ? 0 : (chance_percent(60) ? 1 : 2);
    end
    move_page.delete();
    move_due.delete();
  endfunction

  // Cold mask of one line, then clear its access bits
  function automatic bit [SLOTS-1:0] read_line(int tline, bit error);
    bit [SLOTS-1:0] cold = '0;
    int p;
    if (error) return '0;
    for (int s = 0; s < SLOTS; s++) begin
      p = tline * SLOTS + s;
      if (p < pool_pages && p < TABLE_PAGES) begin
        cold[s] = page_near[p] && !page_migrating[p] && !page_accessed[p];
        page_accessed[p] = 1'b0;
      end
    end
    return cold;
  endfunction

  function automatic void start_move(int p);
    if (p < 0 || p >= TABLE_PAGES || page_migrating[p]) return;
    page_migrating[p] = 1'b1;
    move_page.push_back(p);
    move_due.push_back(cycle + 50 + $urandom % 400);
  endfunction

  // Host traffic sets access bits, and migrations flip tiers
  function automatic void drive_traffic();
    int p;
    if (pool_pages > 0 && chance_percent(touch_percent)) begin
      p = $urandom % pool_pages;
      if (p < TABLE_PAGES && (page_heat[p] == 2 || (page_heat[p] == 1 && chance_percent(12)))) begin
        page_accessed[p] = 1'b1;
      end
    end
    if (pool_pages > 0 && chance_permille(move_permille)) begin
      start_move($urandom % pool_pages);
    end
    for (int i = move_page.size() - 1; i >= 0; i--) begin
      if (move_due[i] <= cycle) begin
        page_near[move_page[i]] = !page_near[move_page[i]];
        page_migrating[move_page[i]] = 1'b0;
        move_page.delete(i);
        move_due.delete(i);
      end
    end
  endfunction

  function automatic void reset_bench();
    model.clear();
    visit_open = 1'b0;
    offer_pending = 1'b0;
    position = 0;
    last_start = -1;
    pace_min = NEVER;
    quiet_run = 0;
    took_last = '0;
    for (int h = 0; h < HOSTS; h++) begin
      low_run[h] = 0;
    end
  endfunction

  function automatic void drive_idle();
    scan_ready = '0;
    scan_done_valid = '0;
    scan_done = '0;
    cold_take = '0;
  endfunction

  // Check the offer seen in this cycle
  function automatic void observe_offer();
    int expected;
    expect_always($onehot0(scan_valid), $sformatf("scan_valid %b has more than one bit", scan_valid
                  ));
    if (scan_valid != '0) begin
      expect_always(scan_valid[bank_of(int'(scan.tline))], $sformatf(
                    "line %0d offered to bank mask %b", scan.tline, scan_valid));
    end
    if (offer_pending) begin
      expect_always(scan_valid == offer_valid && scan == offer_scan,
                    "offer changed before it was accepted");
      held_offers++;
      if (want_interval == 0) held_through_stop++;
      return;
    end
    if (scan_valid == '0) return;

    // A new visit
    visits++;
    quiet_run = 0;
    check(!visit_open, "visit offered while the previous one is in flight");
    check(interval_history[0] != 0 || interval_history[1] != 0,
          "visit offered after SCAN_INTERVAL 0");
    check(init_history[0] || init_history[1], "visit offered without table-init");
    expected = next_owned(position);
    check(expected >= 0 && int'(scan.tline) == expected, $sformatf(
          "visit of line %0d where line %0d is next from %0d", scan.tline, expected, position));
    check(int'(scan.host) == owner_of(int'(scan.tline)), $sformatf(
          "visit of line %0d for host %0d, owner %0d",
          scan.tline,
          scan.host,
          owner_of(
              int'(scan.tline)
          )
          ));
    if (expected >= 0) begin
      if (expected < position) begin
        sweeps++;
        if (position < line_limit()) skipped += line_limit() - position;
        skipped += expected;
      end else begin
        skipped += expected - position;
      end
    end
    position = int'(scan.tline) + 1;
  endfunction

  // Compare each head shown with the model
  function automatic void observe_heads();
    int best;
    for (int h = 0; h < HOSTS; h++) begin
      best = model.head(h);
      if (took_last[h]) begin
        expect_always(!cold_valid[h], $sformatf("host %0d head still valid after a take", h));
      end
      if (cold_valid[h]) begin
        low_run[h] = 0;
        head_compares++;
        if (best < 0) begin
          check(1'b0, $sformatf("host %0d shows page %0d with an empty list", h, cold_head[h].page
                ));
        end else begin
          expect_always(
              int'(cold_head[h].page) == model.page[h][best] &&
                    int'(cold_head[h].cold_sweeps) == model.sweeps[h][best],
              $sformatf(
              "host %0d head page %0d count %0d, model page %0d count %0d",
              h,
              cold_head[h].page,
              cold_head[h].cold_sweeps,
              model.page[h][best],
              model.sweeps[h][best]
              ));
        end
      end else if (best >= 0) begin
        low_run[h]++;
        if (low_run[h] == HEAD_WAIT_LIMIT) begin
          check(1'b0, $sformatf(
                "host %0d head missing for %0d cycles with %0d entries",
                h,
                HEAD_WAIT_LIMIT,
                model.size(
                    h
                )
                ));
        end
      end else begin
        low_run[h] = 0;
      end
    end
  endfunction

  // Apply the settings of this cycle
  function automatic void apply_settings();
    if (want_init_done && !init_done) begin
      position = 0;
      restarts++;
    end
    init_done = want_init_done;
    regs.scan_interval = 16'(want_interval);
    if (layout_pending) begin
      layout_pending = 1'b0;
      pool_pages = next_pool_pages;
      regs.pool_pages = (GX_POOL_PAGE_W + 1)'(next_pool_pages);
      for (int h = 0; h < HOSTS; h++) begin
        host_base[h] = next_base[h];
        host_pages[h] = next_pages[h];
        regs.host[h].pool_base = GX_POOL_PAGE_W'(next_base[h]);
        regs.host[h].pool_pages = (GX_POOL_PAGE_W + 1)'(next_pages[h]);
      end
      position = 0;
      restarts++;
    end
  endfunction

  // Bank model: accept, answer after a delay
  function automatic void drive_banks();
    bit [SLOTS-1:0] cold;
    bit error;
    for (int b = 0; b < BANKS; b++) begin
      scan_ready[b] = chance_percent(ready_percent);
      scan_done[b]  = $bits(gx_scan_result_t)'({$urandom, $urandom});
    end
    scan_done_valid = '0;

    // Answer the open visit
    if (visit_open && visit_due == cycle) begin
      error = chance_percent(error_percent);
      cold = read_line(int'(visit.tline), error);
      scan_done_valid[visit_bank] = 1'b1;
      scan_done[visit_bank].host = visit.host;
      scan_done[visit_bank].tline = visit.tline;
      scan_done[visit_bank].error = error;
      scan_done[visit_bank].cold = cold;
      visit_open = 1'b0;
      if (error) errors_sent++;
    end

    // Take the offered visit
    offer_pending = 1'b0;
    if (scan_valid != '0) begin
      if ((scan_valid & scan_ready) != '0) begin
        if (last_start >= 0) begin
          if (pace_min != NEVER) begin
            check(cycle - last_start >= pace_min, $sformatf(
                  "visit started %0d cycles after the previous one, interval %0d",
                  cycle - last_start,
                  pace_min
                  ));
            if (cycle - last_start == pace_min) exact_paces++;
          end
        end
        last_start = cycle;
        pace_min = (want_interval != 0) ? want_interval : NEVER;
        visit_open = 1'b1;
        visit = scan;
        visit_bank = bank_of(int'(scan.tline));
        visit_due = cycle + 1 + $urandom % DONE_DELAY_MAX;
      end else begin
        offer_pending = 1'b1;
        offer_valid = scan_valid;
        offer_scan = scan;
      end
    end
  endfunction

  // Fake policy engine, then the model in port order: takes first, then the update
  function automatic void drive_takes_and_model();
    int best;
    cold_take = '0;
    took_last = '0;
    for (int h = 0; h < HOSTS; h++) begin
      if (cold_valid[h] && (drain_mask[h] || chance_permille(take_permille))) begin
        cold_take[h] = 1'b1;
        took_last[h] = 1'b1;
        best = model.head(h);
        if (best >= 0 && chance_percent(
                50
            ) && model.page[h][best] < TABLE_PAGES && page_near[model.page[h][best]]) begin
          start_move(model.page[h][best]);
        end
        model.take(h);
        takes++;
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      if (scan_done_valid[b]) begin
        model.visit(int'(scan_done[b].host), int'(scan_done[b].tline), scan_done[b].error,
                    scan_done[b].cold);
      end
    end
  endfunction

  // Progress while the scanner runs
  function automatic void watch_progress();
    bit running;
    running = interval_history[0] != 0 && interval_history[1] != 0 && init_history[0] &&
        init_history[1] && next_owned(0) >= 0;
    if (running && scan_valid == '0 && !visit_open) begin
      quiet_run++;
      if (quiet_run > want_interval + STALL_MARGIN) begin
        check(1'b0, $sformatf("no visit for %0d cycles", quiet_run));
        quiet_run = 0;
      end
    end else begin
      quiet_run = 0;
    end
  endfunction

  // One cycle of checks and stimulus
  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      check(1'b0, "cycle limit reached");
      $display("%0d passed, %0d failed", checks - failures, failures);
      $finish;
    end

    // In reset
    if (!rst_n) begin
      check(scan_valid == '0 && cold_valid == '0, "outputs quiet in reset");
    end
    rst_n = !want_reset;
    if (!rst_n) begin
      reset_bench();
      apply_settings();
      drive_idle();
      interval_history = '{want_interval, want_interval};
      init_history = '{want_init_done, want_init_done};
      return;
    end

    observe_offer();
    observe_heads();
    apply_settings();
    drive_banks();
    drive_takes_and_model();
    drive_traffic();
    watch_progress();

    // Keep the settings history of the last two cycles
    interval_history[1] = interval_history[0];
    interval_history[0] = want_interval;
    init_history[1] = init_history[0];
    init_history[0] = want_init_done;
    if (want_interval != 0 && want_interval < pace_min) pace_min = want_interval;
  endtask

  task automatic run_cycles(int count);
    repeat (count) step();
  endtask

  // Layouts

  function automatic void set_layout(int pool, int base[HOSTS], int pages[HOSTS]);
    next_pool_pages = pool;
    for (int h = 0; h < HOSTS; h++) begin
      next_base[h]  = base[h];
      next_pages[h] = pages[h];
    end
    layout_pending = 1'b1;
  endfunction

  // Hosts in a random order, with gaps, empty hosts and partial last lines
  function automatic void random_layout(int gap_max, int near_percent);
    int order[HOSTS];
    int base[HOSTS];
    int pages[HOSTS];
    int lines;
    int line_max;
    int next_line;
    int pool;
    int offset;
    for (int h = 0; h < HOSTS; h++) order[h] = h;
    order.shuffle();
    line_max = (TABLE_LINES - 4) / HOSTS - gap_max;
    if (line_max > 12) line_max = 12;
    next_line = $urandom % 3;
    for (int i = 0; i < HOSTS; i++) begin
      lines = chance_percent(10) ? 0 : 1 + $urandom % line_max;
      next_line += $urandom % (gap_max + 1);
      base[order[i]]  = next_line * SLOTS;
      pages[order[i]] = lines * SLOTS;
      if (lines > 0 && chance_percent(40)) pages[order[i]] -= 1 + $urandom % (SLOTS - 1);

      // A base off a line boundary owns no line until the next boundary
      if (lines > 0 && chance_percent(10)) begin
        offset = 1 + $urandom % (SLOTS - 1);
        base[order[i]] += offset;
        pages[order[i]] -= (offset < pages[order[i]]) ? offset : pages[order[i]];
      end
      next_line += lines;
    end

    // Cut the pool inside a range, or leave spare lines at its end
    pool = next_line * SLOTS;
    if (chance_percent(40)) pool -= 1 + $urandom % (3 * SLOTS);
    else pool += $urandom % (3 * SLOTS);
    if (pool > TABLE_PAGES) pool = TABLE_PAGES;
    if (pool < 0) pool = 0;
    set_layout(pool, base, pages);
    fill_after_layout = near_percent;
  endfunction

  // Stop, wait for the visit in flight and its update, then change the layout
  task automatic change_layout_stopped();
    quiesce();
    run_cycles(1);
    check(!layout_pending, "layout applied");
    if (fill_after_layout >= 0) begin
      fill_table(fill_after_layout);
      fill_after_layout = -1;
    end
  endtask

  // Stop and wait for every visit and list update to finish
  task automatic quiesce();
    int waited = 0;
    want_interval = 0;
    run_cycles(3);
    while ((visit_open || scan_valid != '0) && waited < 2000) begin
      step();
      waited++;
    end
    check(!visit_open && scan_valid == '0, "scanner stops");
    run_cycles(40);
  endtask

  // Take every entry of every host and compare each with the model
  task automatic drain_and_compare(string label);
    int saved_take = take_permille;
    int waited;
    int total = 0;
    take_permille = 0;
    for (int h = 0; h < HOSTS; h++) begin
      total += model.size(h);
      drain_mask = '0;
      drain_mask[h] = 1'b1;
      waited = 0;
      while (model.size(
          h
      ) != 0 && waited < 4 * ENTRIES + 8) begin
        step();
        waited++;
      end
      drain_mask = '0;
      check(model.size(h) == 0, $sformatf(
            "%s: host %0d kept %0d entries that the design never showed", label, h, model.size(h)));
      run_cycles(3);
      check(!cold_valid[h], $sformatf("%s: host %0d head valid after its list drained", label, h));
    end
    $display("[%0d] %s: drained %0d entries, %0d visits, %0d sweeps so far", cycle, label, total,
             visits, sweeps);
    take_permille = saved_take;
  endtask

  task automatic do_reset(string label);
    $display("[%0d] %s: reset", cycle, label);
    want_reset = 1'b1;
    run_cycles(4);
    want_reset = 1'b0;
  endtask

  // Phases

  task automatic run_first_sweeps();
    int base[HOSTS];
    int pages[HOSTS];
    int next_line = 1;
    $display("[%0d] first sweeps: fixed layout with gaps, no takes", cycle);
    for (int h = HOSTS - 1; h >= 0; h--) begin
      base[h]  = next_line * SLOTS;
      pages[h] = (2 + h % 3) * SLOTS - ((h % 2 != 0) ? 5 : 0);
      next_line += 2 + h % 3 + 1 + h % 2;
    end
    set_layout(next_line * SLOTS + 7, base, pages);
    want_interval  = 1;
    want_init_done = 1'b0;
    do_reset("start");
    fill_table(70);

    // Stay stopped until table-init completes
    run_cycles(30);
    check(visits == 0, "no visit before table-init");

    // Run until counts saturate
    want_init_done = 1'b1;
    run_cycles(12);
    check(visits == 1, "first visit right after table-init");
    want_interval = 2;
    while (sweeps < 18) step();
    quiesce();
    drain_and_compare("first sweeps");
  endtask

  task automatic run_random(string label, int length, int drain_every);
    int stop_at = cycle + length;
    int next_change = cycle;
    int next_drain = cycle + drain_every;
    $display("[%0d] %s: random pace, takes, errors and migrations for %0d cycles", cycle, label,
             length);
    take_permille  = 6;
    error_percent  = 5;
    move_permille  = 4;
    want_init_done = 1'b1;
    fill_table(70);
    while (cycle < stop_at) begin
      if (cycle >= next_change) begin
        ready_percent = 20 + $urandom % 81;
        case ($urandom % 10)
          0: want_interval = 0;
          1, 2: want_interval = 20 + $urandom % 200;
          default: want_interval = 1 + $urandom % 8;
        endcase
        if (chance_percent(5)) want_init_done = 1'b0;
        else want_init_done = 1'b1;
        next_change = cycle + 20 + $urandom % 2000;
      end
      if (cycle >= next_drain) begin
        quiesce();
        drain_and_compare(label);
        fill_table(70);
        next_drain  = cycle + drain_every;
        next_change = cycle;
      end
      step();
    end
    quiesce();
    drain_and_compare(label);
    take_permille  = 0;
    error_percent  = 0;
    move_permille  = 0;
    ready_percent  = 60;
    want_init_done = 1'b1;
  endtask

  task automatic run_layouts(int count);
    for (int i = 0; i < count; i++) begin
      int start_sweeps;
      random_layout(1 + i % 3, 40 + $urandom % 60);
      change_layout_stopped();
      $display("[%0d] layout %0d: pool of %0d pages", cycle, i, pool_pages);
      for (int h = 0; h < HOSTS; h++) begin
        $display("  host %0d: pages %0d to %0d", h, host_base[h], host_base[h] + host_pages[h]);
      end
      start_sweeps  = sweeps;
      want_interval = 1 + $urandom % 4;
      take_permille = 4;
      while (sweeps < start_sweeps + 6 && next_owned(0) >= 0) step();
      take_permille = 0;
      quiesce();
      drain_and_compare($sformatf("layout %0d", i));
    end
  endtask

  task automatic run_reset_midway();
    int visits_before;
    $display("[%0d] reset during a visit", cycle);
    want_interval = 1;
    take_permille = 6;
    run_cycles(600);
    while (!visit_open) step();
    do_reset("midway");
    fill_table(70);

    // Scan again from line 0 at once
    visits_before = visits;
    for (int i = 0; i < 12 && visits == visits_before; i++) step();
    check(visits > visits_before, "first visit right after reset");
    run_cycles(3000);
    take_permille = 0;
    quiesce();
    drain_and_compare("after reset");
  endtask

  task automatic run_long_interval();
    int start_visits;
    $display("[%0d] long interval", cycle);
    want_interval = 300 + $urandom % 200;
    start_visits  = visits;
    run_cycles(6 * want_interval);
    check(visits - start_visits >= 4 && visits - start_visits <= 7, $sformatf(
          "%0d visits in %0d cycles at interval %0d",
          visits - start_visits,
          6 * want_interval,
          want_interval
          ));
    quiesce();
  endtask

  task automatic run_stop_with_offer();
    $display("[%0d] stop while a visit waits for its bank", cycle);
    want_interval = 1;
    ready_percent = 0;
    for (int i = 0; i < 1000 && scan_valid == '0; i++) step();
    check(scan_valid != '0, "visit offered");
    want_interval = 0;
    run_cycles(50);
    check(scan_valid != '0, "offer kept through the stop");
    ready_percent = 60;
    quiesce();
  endtask

  task automatic run_empty();
    int base[HOSTS];
    int pages[HOSTS];
    int start_visits = visits;
    $display("[%0d] no line in any pool range", cycle);
    for (int h = 0; h < HOSTS; h++) begin
      base[h]  = (40 + 4 * h) * SLOTS;
      pages[h] = (h % 2 != 0) ? 0 : SLOTS;
    end
    set_layout(30 * SLOTS, base, pages);
    change_layout_stopped();
    want_interval = 1;
    run_cycles(2000);
    check(visits == start_visits, "no visit without an owned line");
    set_layout(0, base, pages);
    change_layout_stopped();
    want_interval = 1;
    run_cycles(500);
    check(visits == start_visits, "no visit with an empty pool");
    quiesce();
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    model = new(HOSTS, ENTRIES);
    regs = '0;
    init_done = 1'b0;
    drive_idle();
    for (int h = 0; h < HOSTS; h++) begin
      host_base[h] = 0;
      host_pages[h] = 0;
      low_run[h] = 0;
    end
    interval_history = '{0, 0};
    init_history = '{1'b0, 1'b0};
    $display("tb_scanner: %0d hosts, %0d banks, %0d candidates per host", HOSTS, BANKS, ENTRIES);

    run_first_sweeps();
    run_random("random", 60000, 15000);
    run_layouts(6);
    run_random("random after layouts", 30000, 10000);
    run_stop_with_offer();
    run_reset_midway();
    run_long_interval();
    run_empty();

    $display("coverage: visits %0d, sweeps %0d, skipped lines %0d, restarts %0d", visits, sweeps,
             skipped, restarts);
    $display("coverage: %0d heads compared with the model", head_compares);
    $display(
        "coverage: takes %0d, errors %0d, held offers %0d (%0d while stopped), exact paces %0d",
        takes, errors_sent, held_offers, held_through_stop, exact_paces);
    $display("coverage: entered %0d, passed over %0d, raised %0d, saturated %0d, dropped %0d",
             model.entered, model.passed_over, model.raised, model.saturated, model.dropped);
    check(sweeps > 50 && skipped > 100 && restarts > 5, "sweep scenarios reached");
    check(takes > 200 && errors_sent > 10 && held_through_stop > 0 && exact_paces > 5,
          "port scenarios reached");
    check(model.passed_over > 0 && model.saturated > 0 && model.dropped > 0,
          "list scenarios reached");

    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) $error("tb_scanner: FAIL");
    $finish;
  end

endmodule
