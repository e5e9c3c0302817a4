// Reference model of the hot-page tracker

package tb_tracker_model_pkg;

  localparam int BINS = 16;
  localparam int COUNT_MAX = 65535;
  localparam int BIN_MAX = 65535;
  localparam int PAGE_W = 29;

  typedef struct {
    bit valid;
    int page;
    int count;
  } candidate_t;

  class tracker_model;
    int hosts;
    int far_chans;
    int rows;
    int columns;
    int column_w;
    int entries;

    // Counters by channel, row and column
    int counter[][][];
    candidate_t candidates[][];
    int current[][];
    int finished[][];

    function new(int hosts, int far_chans, int rows, int columns, int entries);
      this.hosts = hosts;
      this.far_chans = far_chans;
      this.rows = rows;
      this.columns = columns;
      this.column_w = $clog2(columns);
      this.entries = entries;
      counter = new[far_chans];
      for (int chan = 0; chan < far_chans; chan++) begin
        counter[chan] = new[rows];
        for (int row = 0; row < rows; row++) counter[chan][row] = new[columns];
      end
      candidates = new[hosts];
      current = new[hosts];
      finished = new[hosts];
      for (int host = 0; host < hosts; host++) begin
        candidates[host] = new[entries];
        current[host] = new[BINS];
        finished[host] = new[BINS];
      end
      reset();
    endfunction

    // Start of the epoch: sketches, tables and current histograms at zero
    function void clear_epoch();
      foreach (counter[chan, row, index]) counter[chan][row][index] = 0;
      foreach (candidates[host, entry]) candidates[host][entry] = '{valid: 0, page: 0, count: 0};
      foreach (current[host, bin]) current[host][bin] = 0;
    endfunction

    function void reset();
      clear_epoch();
      foreach (finished[host, bin]) finished[host][bin] = 0;
    endfunction

    function void advance();
      foreach (current[host, bin]) finished[host][bin] = current[host][bin];
      clear_epoch();
    endfunction

    function int rotate_left(int value, int amount);
      int shift = amount % column_w;
      int mask = columns - 1;
      if (shift == 0) return value & mask;
      return ((value << shift) | (value >> (column_w - shift))) & mask;
    endfunction

    // Row r: p[9:0] ^ rotl(p[19:10], r) ^ rotl(p[28:20], 3r), in slices of
    // the column width
    function int column(int page, int row);
      int mask = columns - 1;
      int low = page & mask;
      int middle = (page >> column_w) & mask;
      int high = (page >> (2 * column_w)) & mask;
      return low ^ rotate_left(middle, row) ^ rotate_left(high, 3 * row);
    endfunction

    // Sketch and histogram part of a sample; returns the estimate
    // Conservative update: only the counters at the page's smallest count rise.
    function int count_sample(int host, int page, int chan);
      int smallest = peek(page, chan);
      int estimate = (smallest < COUNT_MAX) ? smallest + 1 : COUNT_MAX;
      for (int row = 0; row < rows; row++) begin
        int col = column(page, row);
        if (counter[chan][row][col] == smallest) counter[chan][row][col] = estimate;
      end
      for (int bin = 0; bin < BINS; bin++) begin
        if (estimate == (1 << bin) && current[host][bin] < BIN_MAX) current[host][bin]++;
      end
      return estimate;
    endfunction

    // Table part of a sample, by the four rules
    function void update_table(int host, int page, int estimate);
      int smallest = -1;
      for (int entry = 0; entry < entries; entry++) begin
        if (candidates[host][entry].valid && candidates[host][entry].page == page) begin
          candidates[host][entry].count = estimate;
          return;
        end
      end
      for (int entry = 0; entry < entries; entry++) begin
        if (!candidates[host][entry].valid) begin
          candidates[host][entry] = '{valid: 1, page: page, count: estimate};
          return;
        end
      end
      for (int entry = 0; entry < entries; entry++) begin
        if (smallest < 0 || candidates[host][entry].count < candidates[host][smallest].count) begin
          smallest = entry;
        end
      end
      if (estimate > candidates[host][smallest].count) begin
        candidates[host][smallest] = '{valid: 1, page: page, count: estimate};
      end
    endfunction

    function int sample (int host, int page, int chan);
      int estimate = count_sample(host, page, chan);
      update_table(host, page, estimate);
      return estimate;
    endfunction

    function void forget(int host, int page);
      for (int entry = 0; entry < entries; entry++) begin
        if (candidates[host][entry].valid && candidates[host][entry].page == page) begin
          candidates[host][entry] = '{valid: 0, page: 0, count: 0};
        end
      end
    endfunction

    // Current estimate of a page, without counting a sample
    function int peek(int page, int chan);
      int estimate = COUNT_MAX + 1;
      for (int row = 0; row < rows; row++) begin
        int col = column(page, row);
        if (counter[chan][row][col] < estimate) estimate = counter[chan][row][col];
      end
      return estimate;
    endfunction

    function bit holds(int host, int page);
      for (int entry = 0; entry < entries; entry++) begin
        if (candidates[host][entry].valid && candidates[host][entry].page == page) return 1;
      end
      return 0;
    endfunction
  endclass

endpackage
