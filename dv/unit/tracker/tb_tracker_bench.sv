// Hot-page tracker unit bench

module tb_tracker_bench
  import gx_pkg::*;
  import tb_tracker_model_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) ();

  localparam int HOSTS = CFG.hosts;
  localparam int FAR = CFG.far_chans;
  localparam int BANKS = CFG.banks;
  localparam int ENTRIES = CFG.candidates;
  localparam int ROWS = CFG.sketch_rows;
  localparam int COLUMNS = CFG.sketch_cols;
  localparam int COLUMN_W = $clog2(COLUMNS);
  localparam int POOL_PAGES = 96;
  localparam int QUIET_CYCLES = 16;
  localparam int EPOCH_MIN = 4096;
  // Timing of the interface: a read sees the touches of 7 cycles before and
  // earlier, a forget acts after those of 6 cycles before, an answer is free
  // for a page forgotten in the 6 cycles before it, and the finished
  // histograms appear 6 cycles after the advance.
  localparam int READ_LAG = 7;
  localparam int FORGET_LAG = 6;
  localparam int HIDE_CYCLES = 6;
  localparam int HIST_DELAY = 6;
  localparam int HISTORY = 12;

  typedef enum int {
    TRAFFIC_EXACT,
    TRAFFIC_MERGE,
    TRAFFIC_HEAVY
  } traffic_e;

  typedef enum int {
    EVENT_SAMPLE,
    EVENT_COUNT,
    EVENT_ADVANCE
  } event_e;

  // Touch or advance, applied to the model in the order of the design
  typedef struct {
    int cycle;
    event_e kind;
    int host;
    int page;
    int chan;
  } event_t;

  typedef struct {
    int due;
    int host;
    int index;
    bit full_read;
    bit exact;
    candidate_t expected;
  } read_t;

  typedef struct {
    int cycle;
    int host;
    int page;
  } recent_t;

  // Design ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  gx_regs_t regs;
  logic epoch_advance;
  logic [BANKS-1:0] touch_valid;
  gx_touch_t [BANKS-1:0] touch;
  logic cand_read_valid;
  logic [GX_HOST_W-1:0] cand_read_host;
  logic [5:0] cand_read_index;
  logic cand_data_valid;
  logic [GX_HOST_W-1:0] cand_data_host;
  logic [5:0] cand_data_index;
  gx_hot_entry_t cand_data;
  logic forget_valid;
  logic [GX_HOST_W-1:0] forget_host;
  logic [GX_POOL_PAGE_W-1:0] forget_page;
  logic [HOSTS-1:0][GX_HIST_BINS-1:0][GX_HIST_W-1:0] hist;
  logic [2:0] sample_drops;

  // Loop bounds held in variables keep the check loops from being unrolled
  int host_count = HOSTS;
  int entry_count = ENTRIES;
  int bin_count = GX_HIST_BINS;

  // Results
  int checks = 0;
  int failures = 0;
  int reported = 0;

  // Model and stimulus state
  tracker_model model;
  int cycle = 0;
  int last_advance = -EPOCH_MIN;
  bit model_exact = 1'b1;
  bit hist_exact = 1'b1;
  bit advancing = 1'b0;
  int pool[][][$];
  int page_host[int];
  // Touches of each counter by channel, row and column, and the pages of the epoch
  int counter_touches[][][];
  int counter_page[][][];
  int counter_touches_ended[][][];
  bit epoch_pages[int];
  bit ended_pages[int];
  logic [HOSTS-1:0][GX_HIST_BINS-1:0][GX_HIST_W-1:0] hist_before;
  event_t events[$];
  recent_t recent[][$];
  recent_t recent_any[$];
  recent_t inserted;
  int drops_seen = 0;
  int drops_expected = 0;
  read_t reads[$];
  // Cycle of the last forget and of the last touch of each host and page
  int last_forget[longint];
  int last_touch[longint];
  gx_hot_entry_t table_read[][];
  bit table_read_done[][];

  // Coverage
  int touches_driven = 0;
  int forgets_hit = 0;
  int forgets_missed = 0;
  int forgets_racing = 0;
  int forgets_of_smallest = 0;
  int forgets_of_inserts = 0;
  int exact_reads = 0;
  int replacements = 0;
  int refused = 0;
  int stale_samples = 0;
  int hidden_reads = 0;
  int collisions = 0;
  int partial_collisions = 0;
  int traffic_reads = 0;

  gx_hot_tracker #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .epoch_advance(epoch_advance),
      .touch_valid(touch_valid),
      .touch(touch),
      .cand_read_valid(cand_read_valid),
      .cand_read_host(cand_read_host),
      .cand_read_index(cand_read_index),
      .cand_data_valid(cand_data_valid),
      .cand_data_host(cand_data_host),
      .cand_data_index(cand_data_index),
      .cand_data(cand_data),
      .forget_valid(forget_valid),
      .forget_host(forget_host),
      .forget_page(forget_page),
      .hist(hist),
      .sample_drops(sample_drops)
  );

  always #1 clk = ~clk;

  // Row accesses of every sketch, seen at the RAM ports
  int row_reads_skipped = 0;
  int row_read_write_clashes = 0;

  for (genvar chan = 0; chan < FAR; chan++) begin : g_row_watch
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      always @(posedge clk) begin
        if (rst_n && dut.g_select[chan].u_sketch.g_row[row].u_row.read_enable &&
            dut.g_select[chan].u_sketch.g_row[row].u_row.write_enable != '0 &&
            dut.g_select[chan].u_sketch.g_row[row].u_row.read_address ==
            dut.g_select[chan].u_sketch.g_row[row].u_row.write_address) begin
          row_read_write_clashes++;
        end
        if (rst_n && dut.g_select[chan].u_sketch.read_valid &&
            !dut.g_select[chan].u_sketch.g_row[row].u_row.read_enable) begin
          row_reads_skipped++;
        end
      end
    end
  end

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      if (reported < 40) $error("cycle %0d: %s", cycle, message);
      reported++;
    end
  endfunction

  // Bank of the page's table line, as the decoder spreads lines
  function automatic int bank_of(int page);
    int line = page >> 4;
    if (BANKS == 1) return 0;
    return (line ^ (line >> 2) ^ (line >> 4)) & (BANKS - 1);
  endfunction

  function automatic int chan_of(int page);
    return ((page * 40503) >> 7) % FAR;
  endfunction

  function automatic int column_of(int page, int row);
    return model.column(page, row);
  endfunction

  // Bound on any estimate: the fewest touches of one of its counters
  function automatic int bound_of(int page);
    int chan = chan_of(page);
    int bound = COUNT_MAX;
    for (int row = 0; row < ROWS; row++) begin
      int column = column_of(page, row);
      int touches = counter_touches[chan][row][column];
      if (cycle - last_advance <= READ_LAG + 2) begin
        touches += counter_touches_ended[chan][row][column];
      end
      if (touches < bound) bound = touches;
    end
    return bound;
  endfunction

  // Bound on the same page in the finished epoch
  function automatic int ended_bound_of(int page);
    int chan = chan_of(page);
    int bound = COUNT_MAX;
    for (int row = 0; row < ROWS; row++) begin
      int touches = counter_touches_ended[chan][row][column_of(page, row)];
      if (touches < bound) bound = touches;
    end
    return bound;
  endfunction

  // Rows in which two pages share a counter
  function automatic int shared_rows(int page, int other);
    int shared = 0;
    for (int row = 0; row < ROWS; row++) begin
      if (column_of(page, row) == column_of(other, row)) shared++;
    end
    return shared;
  endfunction

  // Skewed pick, the first pages much more often
  function automatic int pick_page(int host, int chan);
    int size = pool[host][chan].size();
    int draw = $urandom_range(999);
    int index = (draw * draw / 1000) * size / 1000;
    return pool[host][chan][index];
  endfunction

  // Clock and monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      drops_seen <= drops_seen + int'(sample_drops);
    end
  end

  always @(posedge clk) begin
    if (rst_n && cand_data_valid) begin
      read_t read;
      check(reads.size() != 0, "read data without a read");
      if (reads.size() != 0) begin
        read = reads.pop_front();
        check(read.due == cycle, $sformatf("read data after %0d cycles, not 2", cycle - read.due + 2
              ));
        check(int'(cand_data_host) == read.host && int'(cand_data_index) == read.index, $sformatf(
              "read data names host %0d entry %0d, not host %0d entry %0d",
              cand_data_host,
              cand_data_index,
              read.host,
              read.index
              ));
        check_entry(read.host, cand_data);
        check_not_forgotten(read.host, cand_data);
        // The model took its entry when the read was made, before the
        // forgets of that cycle and the next
        if (read.expected.valid && forgotten_within(
                read.host, read.expected.page, cycle - HIDE_CYCLES, cycle - 1
            )) begin
          read.expected = '{valid: 1'b0, page: 0, count: 0};
          hidden_reads++;
        end
        if (read.exact) begin
          exact_reads++;
          check(
              cand_data.valid == read.expected.valid && (!read.expected.valid ||
                (int'(cand_data.page) == read.expected.page &&
                 int'(cand_data.count) == read.expected.count)),
              $sformatf(
              "read of host %0d entry %0d is %0b %0h %0d, model %0b %0h %0d",
              read.host,
              read.index,
              cand_data.valid,
              cand_data.page,
              cand_data.count,
              read.expected.valid,
              read.expected.page,
              read.expected.count
              ));
        end
        if (read.full_read) begin
          table_read[read.host][read.index] = cand_data;
          table_read_done[read.host][read.index] = 1'b1;
        end
      end
    end
  end

  // Invariants of one entry read at any time
  function automatic void check_entry(int host, gx_hot_entry_t entry);
    int page = int'(entry.page);
    if (!entry.valid) begin
      check(entry.page == '0 && entry.count == '0, "a free entry reads as zero");
      return;
    end
    check(page_host.exists(page) && page_host[page] == host, $sformatf(
          "host %0d holds page %0h that it never touched", host, page));
    if (page_host.exists(page)) begin
      check(entry.count >= 1 && int'(entry.count) <= bound_of(page), $sformatf(
            "page %0h estimate %0d outside 1 to %0d", page, entry.count, bound_of(page)));
    end
  endfunction

  // A page forgotten before the cycle of an answer comes back only with a
  // touch made after its forget
  function automatic void check_not_forgotten(int host, gx_hot_entry_t entry);
    longint key = page_key(host, int'(entry.page));
    if (!entry.valid || !last_forget.exists(key) || last_forget[key] >= cycle) begin
      return;
    end
    check(last_touch.exists(key) && last_touch[key] > last_forget[key], $sformatf(
          "host %0d read page %0h forgotten in cycle %0d and not touched since",
          host,
          entry.page,
          last_forget[key]
          ));
  endfunction

  function automatic bit forgotten_within(int host, int page, int first, int last);
    longint key = page_key(host, page);
    return last_forget.exists(key) && last_forget[key] >= first && last_forget[key] <= last;
  endfunction

  // One cycle: the inputs set before the call are sampled, pulses end
  task automatic tick();
    @(posedge clk);
    @(negedge clk);
    touch_valid = '0;
    epoch_advance = 1'b0;
    cand_read_valid = 1'b0;
    forget_valid = 1'b0;
  endtask

  task automatic drive_touch(int bank, int host, int page, int chan);
    int shared = 0;
    touch_valid[bank] = 1'b1;
    touch[bank] = '{
        host: GX_HOST_W'(host),
        page: GX_POOL_PAGE_W'(page),
        far_chan: GX_CHAN_W'(chan)
    };
    for (int row = 0; row < ROWS; row++) begin
      int column = column_of(page, row);
      counter_touches[chan][row][column] += 1;
      if (counter_page[chan][row][column] < 0) begin
        counter_page[chan][row][column] = page;
      end else if (counter_page[chan][row][column] != page) begin
        shared++;
      end
    end
    if (shared != 0) collisions++;
    if (shared != 0 && shared != ROWS) partial_collisions++;
    epoch_pages[page] = 1'b1;
    last_touch[page_key(host, page)] = cycle;
    touches_driven++;
    recent[host].push_back('{cycle: cycle, host: host, page: page});
    if (recent[host].size() > HISTORY) void'(recent[host].pop_front());
    recent_any.push_back('{cycle: cycle, host: host, page: page});
    if (recent_any.size() > HISTORY * FAR) void'(recent_any.pop_front());
  endtask

  task automatic drive_read(int host, int index, bit full_read, bit exact);
    cand_read_valid = 1'b1;
    cand_read_host  = GX_HOST_W'(host);
    cand_read_index = 6'(index);
    reads.push_back('{due: cycle + 2, host: host, index: index, full_read: full_read,
                    exact: exact, expected: model.candidates[host][index]});
  endtask

  task automatic drive_forget(int host, int page);
    forget_valid = 1'b1;
    forget_host = GX_HOST_W'(host);
    forget_page = GX_POOL_PAGE_W'(page);
    last_forget[page_key(host, page)] = cycle;
    if (model.holds(host, page)) begin
      forgets_hit++;
    end else begin
      forgets_missed++;
    end
    model.forget(host, page);
  endtask

  function automatic longint page_key(int host, int page);
    return (longint'(host) << PAGE_W) | longint'(page);
  endfunction

  // A touch made no later than a forget of its page reaches the table after
  // the forget, and counts in its sketch and histogram only
  function automatic bit forgotten_since(int host, int page, int touch_cycle);
    longint key = page_key(host, page);
    return last_forget.exists(key) && last_forget[key] >= touch_cycle;
  endfunction

  // Apply the touches and advances up to a cycle, with coverage of the rule taken
  task automatic drain(int last);
    while (events.size() != 0 && events[0].cycle <= last) begin
      event_t event_now = events.pop_front();
      case (event_now.kind)
        EVENT_SAMPLE: begin
          int host = event_now.host;
          bit present = model.holds(host, event_now.page);
          bit full = 1'b1;
          if (forgotten_since(host, event_now.page, event_now.cycle)) begin
            void'(model.count_sample(host, event_now.page, event_now.chan));
            stale_samples++;
            continue;
          end
          for (int entry = 0; entry < entry_count; entry++) begin
            if (!model.candidates[host][entry].valid) full = 1'b0;
          end
          void'(model.sample(host, event_now.page, event_now.chan));
          if (!present && model.holds(host, event_now.page)) begin
            inserted = '{cycle: event_now.cycle, host: host, page: event_now.page};
          end
          if (!present && full) begin
            if (model.holds(host, event_now.page)) begin
              replacements++;
            end else begin
              refused++;
            end
          end
        end
        EVENT_COUNT: void'(model.count_sample(event_now.host, event_now.page, event_now.chan));
        default: model.advance();
      endcase
    end
  endtask

  task automatic model_touch(int host, int page, int chan, event_e kind = EVENT_SAMPLE);
    events.push_back('{cycle: cycle, kind: kind, host: host, page: page, chan: chan});
  endtask

  task automatic model_reset();
    events.delete();
    last_forget.delete();
    model.reset();
  endtask

  task automatic quiet(int cycles = QUIET_CYCLES);
    repeat (cycles) tick();
  endtask

  // Read every entry of every host and compare with the model
  task automatic compare_tables(string phase, bit exact);
    int mismatches = 0;
    quiet(READ_LAG + 1);
    drain(cycle);
    foreach (table_read_done[host, index]) table_read_done[host][index] = 1'b0;
    for (int host = 0; host < host_count; host++) begin
      for (int index = 0; index < entry_count; index++) begin
        drive_read(host, index, 1'b1, 1'b0);
        tick();
      end
    end
    quiet(4);
    for (int host = 0; host < host_count; host++) begin
      int pages[int];
      for (int index = 0; index < entry_count; index++) begin
        gx_hot_entry_t entry = table_read[host][index];
        candidate_t expected = model.candidates[host][index];
        check(table_read_done[host][index], $sformatf(
              "%s: host %0d entry %0d was read", phase, host, index));
        if (entry.valid) begin
          check(!pages.exists(int'(entry.page)), $sformatf(
                "%s: host %0d holds page %0h twice", phase, host, entry.page));
          pages[int'(entry.page)] = 1;
        end
        if (exact) begin
          if (entry.valid != expected.valid || (expected.valid &&
              (int'(entry.page) != expected.page || int'(entry.count) != expected.count))) begin
            mismatches++;
            check(1'b0, $sformatf(
                  "%s: host %0d entry %0d is %0b %0h %0d, model %0b %0h %0d",
                  phase,
                  host,
                  index,
                  entry.valid,
                  entry.page,
                  entry.count,
                  expected.valid,
                  expected.page,
                  expected.count
                  ));
          end else begin
            check(1'b1, "");
          end
        end
      end
    end
    $display("%0d: %s: tables read%s, %0d mismatches", cycle, phase, exact ? " and compared" : "",
             mismatches);
  endtask

  task automatic check_drops(string phase);
    quiet();
    check(drops_seen == drops_expected, $sformatf(
          "%s: %0d samples dropped, expected %0d", phase, drops_seen, drops_expected));
    $display("%0d: %s: %0d samples dropped", cycle, phase, drops_seen);
  endtask

  // Raise the advance pulse; touches driven after this count in the new epoch
  task automatic advance_start();
    while (cycle - last_advance < EPOCH_MIN) tick();
    hist_before   = hist;
    epoch_advance = 1'b1;
    last_advance  = cycle;
    foreach (counter_touches[chan, row, column]) begin
      counter_touches_ended[chan][row][column] = counter_touches[chan][row][column];
      counter_touches[chan][row][column] = 0;
      counter_page[chan][row][column] = -1;
    end
    ended_pages = epoch_pages;
    epoch_pages.delete();
    events.push_back('{cycle: cycle - 1, kind: EVENT_ADVANCE, host: 0, page: 0, chan: 0});
    advancing = 1'b1;
  endtask

  // Follow the histograms to their new values
  task automatic follow_hist(string phase);
    int mismatches = 0;
    if (!advancing) return;
    if (cycle - last_advance < HIST_DELAY) begin
      check(hist == hist_before, $sformatf(
            "%s: histograms changed %0d cycles after the advance", phase, cycle - last_advance));
      return;
    end
    advancing = 1'b0;
    drain(last_advance - 1);
    if (hist_exact) begin
      for (int host = 0; host < host_count; host++) begin
        for (int bin = 0; bin < bin_count; bin++) begin
          if (int'(hist[host][bin]) != model.finished[host][bin]) begin
            mismatches++;
            check(1'b0, $sformatf(
                  "%s: host %0d bin %0d is %0d, model %0d",
                  phase,
                  host,
                  bin,
                  hist[host][bin],
                  model.finished[host][bin]
                  ));
          end else begin
            check(1'b1, "");
          end
        end
      end
    end else begin
      check_hist_bounds(phase);
    end
    $display("%0d: %s: epoch advanced, histograms %s, %0d mismatches", cycle, phase,
             hist_exact ? "compared" : "bounded", mismatches);
    hist_exact = model_exact;
  endtask

  task automatic advance_finish(string phase);
    while (advancing) begin
      tick();
      follow_hist(phase);
    end
  endtask

  task automatic advance(string phase);
    advance_start();
    advance_finish(phase);
  endtask

  // The estimate of a page grows with each of its samples, so every page of
  // the epoch counts at most once in a bin, and only if its bound reached it
  function automatic void check_hist_bounds(string phase);
    for (int bin = 0; bin < bin_count; bin++) begin
      int reached = 0;
      int total = 0;
      foreach (ended_pages[page]) begin
        if (ended_bound_of(page) >= (1 << bin)) reached++;
      end
      for (int host = 0; host < host_count; host++) total += int'(hist[host][bin]);
      check(total <= reached, $sformatf(
            "%s: bin %0d counts %0d, at most %0d pages reached it", phase, bin, total, reached));
    end
  endfunction

  // Page to forget, chosen to meet the samples still in the pipeline
  function automatic int pick_forget(int host);
    int choice = $urandom_range(9);
    int index = $urandom_range(ENTRIES - 1);
    int chan = $urandom_range(FAR - 1);
    if (choice < 3 && recent[host].size() != 0) begin
      return recent[host][$urandom_range(recent[host].size()-1)].page;
    end
    if (choice < 5 && model.candidates[host][0].valid) begin
      int smallest = 0;
      for (int entry = 1; entry < entry_count; entry++) begin
        if (model.candidates[host][entry].count < model.candidates[host][smallest].count) begin
          smallest = entry;
        end
      end
      forgets_of_smallest++;
      return model.candidates[host][smallest].page;
    end
    if (choice < 8 && model.candidates[host][index].valid) begin
      return model.candidates[host][index].page;
    end
    return pool[host][chan][$urandom_range(pool[host][chan].size()-1)];
  endfunction

  task automatic issue_forget(int host, int page);
    for (int entry = 0; entry < recent[host].size(); entry++) begin
      if (recent[host][entry].page == page && recent[host][entry].cycle >= cycle - HISTORY) begin
        forgets_racing++;
        break;
      end
    end
    drive_forget(host, page);
  endtask

  // Random traffic of one kind
  // Exact traffic has at most one touch per sketch and per host in a cycle,
  // so that the model sees every sample in the order of the design.
  task automatic run_traffic(string phase, traffic_e kind, int cycles, int touch_percent,
                             int read_percent, int forget_permille, int advance_step = -1);
    bit exact = (kind == TRAFFIC_EXACT) || (kind == TRAFFIC_MERGE && FAR == 1);
    for (int step = 0; step < cycles; step++) begin
      bit [BANKS-1:0] banks_used = '0;
      bit [GX_MAX_HOSTS-1:0] hosts_used = '0;
      int chan_host[];
      int first = $urandom_range(FAR - 1);
      int forget_host_now = -1;
      int forget_page_now = 0;
      chan_host = new[FAR];

      // An advance in mid-traffic; this cycle's touches count in the new epoch
      follow_hist(phase);
      if (step == advance_step) advance_start();

      // Reads see the touches up to 7 cycles back, forgets act after those up to 6
      drain(cycle - READ_LAG);
      if ($urandom_range(99) < read_percent) begin
        drive_read($urandom_range(HOSTS - 1), $urandom_range(ENTRIES - 1), 1'b0, exact);
        traffic_reads++;
      end
      if ($urandom_range(999) < forget_permille) begin
        forget_host_now = $urandom_range(HOSTS - 1);
        forget_page_now = pick_forget(forget_host_now);
        // Meet the sample that the table takes in the same cycle
        foreach (recent_any[entry]) begin
          if (recent_any[entry].cycle == cycle - FORGET_LAG && $urandom_range(2) == 0) begin
            forget_host_now = recent_any[entry].host;
            forget_page_now = recent_any[entry].page;
          end
        end
      end
      drain(cycle - FORGET_LAG);
      if (forget_host_now >= 0) begin
        if (inserted.cycle == cycle - FORGET_LAG && inserted.host == forget_host_now &&
            inserted.page == forget_page_now) begin
          forgets_of_inserts++;
        end
        issue_forget(forget_host_now, forget_page_now);
      end

      // Touches
      for (int offset = 0; offset < FAR; offset++) begin
        int chan = (first + offset) % FAR;
        chan_host[chan] = -1;
        if ($urandom_range(99) < touch_percent) begin
          int host = $urandom_range(HOSTS - 1);
          int count = (kind == TRAFFIC_HEAVY) ? 1 + $urandom_range(BANKS - 1) : 1;
          int placed = 0;
          if (kind == TRAFFIC_EXACT && hosts_used[host]) continue;
          for (int attempt = 0; attempt < 4 * count && placed < count; attempt++) begin
            int page = pick_page(host, chan);
            int bank = bank_of(page);
            if (banks_used[bank]) continue;
            banks_used[bank] = 1'b1;
            drive_touch(bank, host, page, chan);
            if (exact) begin
              model_touch(host, page, chan);
            end else if (kind == TRAFFIC_MERGE) begin
              model_touch(host, page, chan, EVENT_COUNT);
            end
            placed++;
          end
          if (placed != 0) begin
            hosts_used[host] = 1'b1;
            chan_host[chan]  = host;
            drops_expected += placed - 1;
          end
        end
      end

      // A table takes one sample a cycle across the sketches
      for (int host = 0; host < host_count; host++) begin
        int offers = 0;
        foreach (chan_host[chan]) offers += (chan_host[chan] == host) ? 1 : 0;
        if (offers > 1) drops_expected += offers - 1;
      end
      tick();
    end
    check_drops(phase);
  endtask

  // A burst of one page, with a forget of it at every offset from the burst
  task automatic run_forget_sweep(string phase);
    int host = 0;
    int chan = FAR - 1;
    for (int offset = 0; offset < 12; offset++) begin
      int page = pool[host][chan][POOL_PAGES-1-offset];
      int bank = bank_of(page);
      for (int step = 0; step < 16; step++) begin
        drain(cycle - READ_LAG);
        drain(cycle - FORGET_LAG);
        if (step == offset) issue_forget(host, page);
        if (step < 4) begin
          drive_touch(bank, host, page, chan);
          model_touch(host, page, chan);
        end
        tick();
      end
    end
    compare_tables(phase, 1'b1);
  endtask

  // One touch of a page, then its forget 0 to 8 cycles later
  // The touch reaches the table six cycles after it is made, so a forget in
  // the same cycle or up to five cycles later clears the table before the
  // sample arrives, and the sample must not enter the page again.
  task automatic run_late_samples(string phase);
    int host = 1 % HOSTS;
    int chan = 0;
    for (int offset = 0; offset <= 8; offset++) begin
      int page = pool[host][chan][POOL_PAGES-1-offset];
      int bank = bank_of(page);
      bit held = 1'b0;
      for (int step = 0; step < 16; step++) begin
        drain(cycle - READ_LAG);
        drain(cycle - FORGET_LAG);
        if (step == offset) issue_forget(host, page);
        if (step == 0) begin
          drive_touch(bank, host, page, chan);
          model_touch(host, page, chan);
        end
        tick();
      end
      compare_tables($sformatf("%s, forget %0d cycles after the touch", phase, offset), 1'b1);
      for (int index = 0; index < entry_count; index++) begin
        if (table_read[host][index].valid && int'(table_read[host][index].page) == page) begin
          held = 1'b1;
        end
      end
      $display("%0d: %s: forget %0d cycles after the touch, page %s the table", cycle, phase,
               offset, held ? "back in" : "out of");
      check(held == model.holds(host, page), $sformatf(
            "%s: forget %0d cycles after the touch, page %0h %s the table",
            phase,
            offset,
            page,
            model.holds(
                host, page
            ) ? "in" : "out of"
            ));
    end
  endtask

  // Reads of an entry around the forget of its page
  // The table clears the entry at the end of the cycle after the forget, so
  // reads made in the cycle before the forget and in its cycle take the entry
  // while it still holds the page. Their answers come after the forget and
  // must show the entry free, while the read two cycles before the forget
  // still returns the page.
  task automatic run_forget_reads(string phase);
    int host = HOSTS - 1;
    int chan = 0;
    int forget_step = 12;
    for (int offset = -3; offset <= 3; offset++) begin
      int page = pool[host][chan][POOL_PAGES-20-(offset+3)];
      int bank = bank_of(page);
      int index = -1;
      for (int step = 0; step < 20; step++) begin
        drain(cycle - READ_LAG);
        if (step == forget_step - 3) begin
          for (int entry = 0; entry < entry_count; entry++) begin
            if (model.candidates[host][entry].valid && model.candidates[host][entry].page == page)
              index = entry;
          end
          check(index >= 0, $sformatf("%s: page %0h entered the table", phase, page));
        end
        if (step == forget_step + offset && index >= 0) begin
          drive_read(host, index, 1'b0, 1'b1);
        end
        drain(cycle - FORGET_LAG);
        if (step == forget_step) issue_forget(host, page);
        if (step < 4) begin
          drive_touch(bank, host, page, chan);
          model_touch(host, page, chan);
        end
        tick();
      end
      $display("%0d: %s: read %0d cycles after the forget of page %0h in entry %0d", cycle, phase,
               offset, page, index);
    end
    compare_tables(phase, 1'b1);
  endtask

  // Touches of one page around an advance
  task automatic run_epoch_edge();
    int host = HOSTS - 1;
    int chan = FAR - 1;
    int page = pool[host][chan][0];
    int bank = bank_of(page);
    $display("%0d: epoch edge: page %0h before and across the advance", cycle, page);
    for (int step = 0; step < 300; step++) begin
      drive_touch(bank, host, page, chan);
      model_touch(host, page, chan);
      tick();
    end
    while (cycle - last_advance < EPOCH_MIN - 3) tick();
    for (int step = 0; step < 3; step++) begin
      drive_touch(bank, host, page, chan);
      model_touch(host, page, chan);
      tick();
    end
    // The touch in the cycle of the advance counts in the new epoch
    advance_start();
    drive_touch(bank, host, page, chan);
    model_touch(host, page, chan);
    advance_finish("epoch edge");
    for (int step = 0; step < 5; step++) begin
      drive_touch(bank, host, page, chan);
      model_touch(host, page, chan);
      tick();
    end
    quiet();
    compare_tables("epoch edge", 1'b1);
    check(model.candidates[host][0].count == 6, "epoch edge: the sketch restarted from zero");
  endtask

  // Two pages that share their row 0 counter and no other
  // Each keeps its own estimate while the shared counter holds the touches of
  // both. The gaps between the touches meet the shared counter in the write
  // stage, in the stage after it and in the row.
  task automatic run_row_sharing();
    int host = 0;
    int chan = FAR - 1;
    int first = -1;
    int second = -1;
    int first_touches = 0;
    int second_touches = 0;
    int first_count = -1;
    int second_count = -1;

    // Pick the pair
    while (first < 0) begin
      int page = (host << 20) | int'($urandom_range((1 << 20) - 1));
      int other = page ^ (1 << COLUMN_W) ^ 1;
      if (chan_of(
              page
          ) == chan && chan_of(
              other
          ) == chan && !page_host.exists(
              page
          ) && !page_host.exists(
              other
          ) && column_of(
              page, 0
          ) == column_of(
              other, 0
          ) && shared_rows(
              page, other
          ) == 1) begin
        first  = page;
        second = other;
      end
    end
    page_host[first]  = host;
    page_host[second] = host;
    $display("%0d: row sharing: pages %0h and %0h share column %0d of row 0 only", cycle, first,
             second, column_of(first, 0));

    // Touch the first page twice as often
    for (int gap = 0; gap < 4; gap++) begin
      for (int turn = 0; turn < 3; turn++) begin
        int page = (turn == 1) ? second : first;
        drive_touch(bank_of(page), host, page, chan);
        model_touch(host, page, chan);
        if (page == first) first_touches++;
        else second_touches++;
        tick();
        repeat (gap) tick();
      end
    end

    // Compare with the model, then with the counts themselves
    compare_tables("row sharing", 1'b1);
    for (int index = 0; index < entry_count; index++) begin
      if (table_read[host][index].valid && int'(table_read[host][index].page) == first) begin
        first_count = int'(table_read[host][index].count);
      end
      if (table_read[host][index].valid && int'(table_read[host][index].page) == second) begin
        second_count = int'(table_read[host][index].count);
      end
    end
    $display("%0d: row sharing: estimates %0d and %0d after %0d and %0d touches", cycle,
             first_count, second_count, first_touches, second_touches);
    check(first_count == first_touches && second_count == second_touches, $sformatf(
          "row sharing: estimates %0d and %0d, expected %0d and %0d",
          first_count,
          second_count,
          first_touches,
          second_touches
          ));
    // The first page leads throughout, so the second never reaches the shared
    // counter and leaves it alone
    check(model.counter[chan][0][column_of(first, 0)] == first_touches, $sformatf(
          "row sharing: the row 0 counter holds %0d, expected the first page's %0d touches",
          model.counter[chan][0][column_of(
              first, 0
          )],
          first_touches
          ));
  endtask

  // One page past the top of its counters
  task automatic run_saturation();
    int host = 0;
    int chan = 0;
    int page = pool[host][chan][1];
    int bank = bank_of(page);
    int twin = page ^ ((1 << (2 * COLUMN_W)) - 1);
    $display("%0d: saturation: page %0h touched %0d times", cycle, page, COUNT_MAX + 4);
    for (int step = 0; step < COUNT_MAX + 4; step++) begin
      drive_touch(bank, host, page, chan);
      model_touch(host, page, chan);
      tick();
    end
    // A page with the same column in every row shares the saturated counters
    if (shared_rows(twin, page) == ROWS && chan_of(twin) == chan && !page_host.exists(twin)) begin
      page_host[twin] = host;
      drive_touch(bank_of(twin), host, twin, chan);
      model_touch(host, twin, chan);
      tick();
    end
    quiet();
    compare_tables("saturation", 1'b1);
    check(model.candidates[host][0].count == COUNT_MAX, "saturation: model saturated");
    advance("saturation");
  endtask

  // One page touched every cycle, every touch sampled
  // Each sample reads the counters that the sample two ahead of it writes in
  // that cycle, so every read is skipped and served by forwarding.
  task automatic run_one_page_stream();
    int host = 0;
    int chan = 0;
    int page = pool[host][chan][5];
    int bank = bank_of(page);
    int touches = 300;
    int skipped_before = row_reads_skipped;
    $display("%0d: one page every cycle: page %0h touched %0d times", cycle, page, touches);
    regs.sample_log2 = '0;
    for (int step = 0; step < touches; step++) begin
      drive_touch(bank, host, page, chan);
      model_touch(host, page, chan);
      tick();
    end
    quiet();
    compare_tables("one page every cycle", 1'b1);
    check(model.holds(host, page), "one page every cycle: page held by the model");
    $display("%0d: one page every cycle: %0d row reads skipped, %0d reads of a row being written",
             cycle, row_reads_skipped - skipped_before, row_read_write_clashes);
    check(row_reads_skipped - skipped_before >= (touches - 2) * ROWS, $sformatf(
          "one page every cycle: %0d row reads skipped, expected at least %0d",
          row_reads_skipped - skipped_before,
          (touches - 2) * ROWS
          ));
    check(row_read_write_clashes == 0, $sformatf(
          "one page every cycle: %0d row reads at an address written in that cycle",
          row_read_write_clashes
          ));
    advance("one page every cycle");
  endtask

  // Sampling one in 2^k of a stream of one page
  task automatic run_sampling(int log2, int touches, int page_index);
    int host = 0;
    int chan = 0;
    int page = pool[host][chan][page_index];
    int bank = bank_of(page);
    int expected = touches >> log2;
    regs.sample_log2 = 4'(log2);
    for (int step = 0; step < touches; step++) begin
      drive_touch(bank, host, page, chan);
      tick();
    end
    regs.sample_log2 = '0;
    quiet();
    check_drops($sformatf("sampling 1 in %0d", 1 << log2));
    compare_tables($sformatf("sampling 1 in %0d", 1 << log2), 1'b0);
    for (int index = 0; index < entry_count; index++) begin
      if (table_read[host][index].valid && int'(table_read[host][index].page) == page) begin
        int count = int'(table_read[host][index].count);
        $display("%0d: sampling 1 in %0d: %0d samples of %0d touches, expected about %0d", cycle,
                 1 << log2, count, touches, expected);
        check(count > expected * 85 / 100 && count < expected * 115 / 100, $sformatf(
              "sampling 1 in %0d: %0d samples, expected %0d within 15%%", 1 << log2, count, expected
              ));
      end
    end
  endtask

  // Reset under heavy traffic, then a touch in the first cycle after it
  task automatic run_reset();
    int host = 0;
    int chan = 0;
    int page = pool[host][chan][3];
    $display("%0d: reset in mid-traffic", cycle);
    model_exact = 1'b0;
    hist_exact  = 1'b0;
    run_traffic("before reset", TRAFFIC_HEAVY, 200, 90, 30, 5);
    for (int step = 0; step < 40; step++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        int any_host = $urandom_range(HOSTS - 1);
        int any_chan = $urandom_range(FAR - 1);
        touch_valid[bank] = 1'b1;
        touch[bank] = '{
            host: GX_HOST_W'(any_host),
            page: GX_POOL_PAGE_W'(pick_page(any_host, any_chan)),
            far_chan: GX_CHAN_W'(any_chan)
        };
      end
      if (step == 3) rst_n = 1'b0;
      if (step == 4) drive_read(0, 0, 1'b0, 1'b0);
      tick();
    end
    reads.delete();
    rst_n = 1'b1;
    drops_seen = 0;
    drops_expected = 0;
    model_reset();
    foreach (counter_touches[chan_index, row, column]) begin
      counter_touches[chan_index][row][column] = 0;
      counter_page[chan_index][row][column] = -1;
    end
    epoch_pages.delete();
    model_exact = 1'b1;
    hist_exact  = 1'b1;
    drive_touch(bank_of(page), host, page, chan);
    model_touch(host, page, chan);
    tick();
    quiet();
    check(hist == '0, "reset: histograms read zero");
    compare_tables("after reset", 1'b1);
    check(model.candidates[host][0].valid && model.candidates[host][0].count == 1,
          "reset: first touch counted");
    last_advance = cycle;
  endtask

  // Pages of each host and channel
  // Every eighth page of a host shares its row 0 counter with a page of the
  // host before, and every sixteenth shares all its counters with an earlier
  // page of its own.
  task automatic build_pools();
    int mask = COLUMNS - 1;
    for (int host = 0; host < host_count; host++) begin
      for (int chan = 0; chan < FAR; chan++) begin
        while (pool[host][chan].size() < POOL_PAGES) begin
          int index = pool[host][chan].size();
          int page = (host << 20) | int'($urandom_range((1 << 20) - 1));
          int twin = -1;
          if (chan_of(page) != chan || page_host.exists(page)) continue;
          if (COLUMNS == 1024 && index % 8 == 7 && host > 0) begin
            int other = pool[host-1][chan][index];
            int middle = (page >> COLUMN_W) & mask;
            twin = (host << 20) | (middle << COLUMN_W) |
                ((column_of(other, 0) ^ middle ^ host) & mask);
            if (column_of(twin, 0) != column_of(other, 0)) twin = -1;
          end else if (COLUMNS == 1024 && index % 16 == 11) begin
            twin = pool[host][chan][index-11] ^ ((1 << (2 * COLUMN_W)) - 1);
            if (shared_rows(twin, pool[host][chan][index-11]) != ROWS) twin = -1;
          end
          if (twin >= 0 && !page_host.exists(twin) && chan_of(twin) == chan) page = twin;
          page_host[page] = host;
          pool[host][chan].push_back(page);
        end
      end
    end
  endtask

  // Empty after reset, and a touch in the first cycle
  task automatic run_first_touch();
    int page = pool[0][0][0];
    drive_touch(bank_of(page), 0, page, 0);
    model_touch(0, page, 0);
    tick();
    quiet();
    check(hist == '0, "histograms read zero after reset");
    compare_tables("first touch", 1'b1);
  endtask

  initial begin
    model = new(HOSTS, FAR, CFG.sketch_rows, COLUMNS, ENTRIES);
    regs = '0;
    touch_valid = '0;
    touch = '0;
    epoch_advance = 1'b0;
    cand_read_valid = 1'b0;
    cand_read_host = '0;
    cand_read_index = '0;
    forget_valid = 1'b0;
    forget_host = '0;
    forget_page = '0;

    // Pages of each host and channel, some sharing a counter with another
    pool = new[HOSTS];
    counter_touches = new[FAR];
    counter_touches_ended = new[FAR];
    counter_page = new[FAR];
    for (int chan = 0; chan < FAR; chan++) begin
      counter_touches[chan] = new[ROWS];
      counter_touches_ended[chan] = new[ROWS];
      counter_page[chan] = new[ROWS];
      for (int row = 0; row < ROWS; row++) begin
        counter_touches[chan][row] = new[COLUMNS];
        counter_touches_ended[chan][row] = new[COLUMNS];
        counter_page[chan][row] = new[COLUMNS];
        for (int column = 0; column < COLUMNS; column++) counter_page[chan][row][column] = -1;
      end
    end
    recent = new[HOSTS];
    inserted = '{cycle: -1, host: 0, page: 0};
    table_read = new[HOSTS];
    table_read_done = new[HOSTS];
    for (int host = 0; host < host_count; host++) begin
      pool[host] = new[FAR];
      table_read[host] = new[ENTRIES];
      table_read_done[host] = new[ENTRIES];
    end
    build_pools();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    last_advance = cycle;

    run_first_touch();

    // Light load, compared exactly
    run_traffic("exact, light", TRAFFIC_EXACT, 1500, 40, 20, 0);
    compare_tables("exact, light", 1'b1);
    run_traffic("exact, forgets", TRAFFIC_EXACT, 3000, 70, 30, 60);
    compare_tables("exact, forgets", 1'b1);
    run_forget_sweep("forget sweep, full table");
    advance("exact epoch 1");
    compare_tables("fresh epoch", 1'b1);
    run_forget_sweep("forget sweep, empty table");
    run_late_samples("late samples");
    run_forget_reads("reads around a forget");
    run_traffic("exact, dense", TRAFFIC_EXACT, 8000, 95, 50, 30, 4200);
    compare_tables("exact, dense", 1'b1);
    run_traffic("exact, sparse", TRAFFIC_EXACT, 4000, 15, 50, 80, 100);
    compare_tables("exact, sparse", 1'b1);
    advance("exact epoch 2");

    // Samples of one host from two sketches in one cycle
    model_exact = (FAR == 1);
    run_traffic("merge", TRAFFIC_MERGE, 4200, 90, 30, 0);
    compare_tables("merge", model_exact);
    advance("merge");

    // Several touches per sketch
    model_exact = 1'b0;
    hist_exact  = 1'b0;
    run_traffic("heavy", TRAFFIC_HEAVY, 4200, 95, 30, 10);
    compare_tables("heavy", 1'b0);
    advance("heavy");
    model_exact = 1'b1;
    advance("after heavy");

    run_epoch_edge();
    advance("epoch edge");

    run_row_sharing();
    advance("row sharing");

    model_exact = 1'b0;
    hist_exact  = 1'b0;
    run_sampling(1, 4000, 2);
    run_sampling(3, 8000, 4);
    advance("sampling");
    model_exact = 1'b1;
    advance("after sampling");

    run_reset();
    run_traffic("exact, after reset", TRAFFIC_EXACT, 2000, 70, 20, 30);
    compare_tables("exact, after reset", 1'b1);
    advance("after reset");

    run_saturation();

    run_one_page_stream();

    $display("coverage: touches %0d, replacements %0d, refused %0d", touches_driven, replacements,
             refused);
    $display("coverage: touches sharing a counter %0d, of them in some rows only %0d", collisions,
             partial_collisions);
    $display("coverage: forgets of held pages %0d, of absent pages %0d, racing %0d", forgets_hit,
             forgets_missed, forgets_racing);
    $display("coverage: forgets of the smallest entry %0d, of a page inserted that cycle %0d",
             forgets_of_smallest, forgets_of_inserts);
    $display("coverage: reads in traffic %0d, of them compared %0d", traffic_reads, exact_reads);
    $display("coverage: samples that reached the table after a forget of their page %0d",
             stale_samples);
    $display("coverage: answers that hid an entry forgotten after its read %0d", hidden_reads);
    check(replacements > 50 && refused > 50, "full tables replaced and refused samples");
    check(collisions > 10 && partial_collisions > 10, "pages shared counters in some or all rows");
    check(forgets_hit > 5 && forgets_missed > 2, "forgets of held and absent pages");
    check(hidden_reads >= 2, $sformatf(
          "%0d answers hid an entry whose page was forgotten after its read", hidden_reads));
    check(forgets_racing > 20 && forgets_of_smallest > 10 && forgets_of_inserts > 3,
          "forgets met samples in flight");
    check(exact_reads > 1000, "reads in traffic compared");
    check(stale_samples > 10, "samples met a forget of their page in flight");
    check(row_read_write_clashes == 0, $sformatf(
          "%0d row reads at an address written in that cycle", row_read_write_clashes));
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) $error("tb_tracker: FAIL");
    $finish;
  end

  initial begin
    #4_000_000;
    $display("%0d passed, %0d failed", checks - failures, failures + 1);
    $fatal(1, "tb_tracker: FAIL (time limit)");
  end

endmodule
