// Groix-MTC reference model

package gx_ref_pkg;
  import gx_pkg::*;
  import gx_check_pkg::*;

  typedef logic [GX_DATA_W-1:0] line_t;
  typedef logic [GX_STRB_W-1:0] mask_t;
  typedef logic [GX_CADDR_W-1:0] caddr_t;
  typedef logic [GX_HLINE_W-1:0] hline_t;

  localparam int unsigned TLINE_ENTRIES = GX_ENTRIES_PER_TLINE;

  // Hot-page tracker sizes of both builds
  localparam int unsigned SKETCH_ROWS = 4;
  localparam int unsigned SKETCH_COLS = 1024;
  localparam int unsigned SKETCH_COL_W = 10;
  localparam int unsigned SKETCH_MAX = (1 << GX_SKETCH_W) - 1;
  localparam int unsigned HIST_MAX = (1 << GX_HIST_W) - 1;
  localparam int unsigned HOT_CANDIDATES = 64;

  // Class share limiter
  localparam int unsigned CLASS_WINDOW = 4096;
  localparam int unsigned CLASS_SHARE_RESET = 512;
  localparam int unsigned CLASS_SHARE_MAX = 2048;

  // Memory location of one line
  typedef struct {
    int unsigned channel;
    caddr_t caddr;
  } location_t;

  typedef struct {
    gx_tier_e tier;
    longint unsigned frame;
  } place_t;

  typedef struct {
    longint unsigned base_page;
    longint unsigned page_count;
    longint unsigned pool_page;
  } extent_t;

  typedef struct {
    gx_op_e op;
    hline_t line_addr;
    gx_status_e status;
    line_t data;
    mask_t known;
    longint unsigned cycle;
  } pending_t;

  typedef struct {
    line_t data;
    mask_t known;
    int unsigned host;
    hline_t line_addr;
  } shadow_t;

  typedef struct {
    bit valid;
    longint unsigned page;
    int unsigned estimate;
  } hot_entry_t;

  function automatic logic [SKETCH_COL_W-1:0] rotate_column(logic [SKETCH_COL_W-1:0] value,
                                                            int unsigned amount);
    int unsigned shift = amount % SKETCH_COL_W;
    return (value << shift) | (value >> (SKETCH_COL_W - shift));
  endfunction

  // Sketch column of a pool page in one row
  function automatic int unsigned sketch_column(longint unsigned page, int unsigned row);
    logic [SKETCH_COL_W-1:0] low = page[9:0];
    logic [SKETCH_COL_W-1:0] middle = page[19:10];
    logic [SKETCH_COL_W-1:0] high = SKETCH_COL_W'(page[28:20]);
    logic [SKETCH_COL_W-1:0] column;
    column = low ^ rotate_column(middle, row) ^ rotate_column(high, 3 * row);
    return 32'(column);
  endfunction

  // Pseudo-random content of a line nobody has written
  function automatic line_t fill_pattern(int unsigned channel, caddr_t caddr,
                                         int unsigned generation = 0);
    line_t value;
    logic [63:0] state;
    state = {caddr, 26'(channel)} ^ (64'(generation) << 48) ^ 64'h9e37_79b9_7f4a_7c15;
    for (int word = 0; word < GX_DATA_W / 64; word++) begin
      state = state + 64'h9e37_79b9_7f4a_7c15;
      state = (state ^ (state >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      state = (state ^ (state >> 27)) * 64'h94d0_49bb_1331_11eb;
      value[word*64+:64] = state ^ (state >> 31);
    end
    return value;
  endfunction

  function automatic line_t merge_bytes(line_t old_value, line_t new_value, mask_t strobe);
    line_t result = old_value;
    for (int byte_index = 0; byte_index < GX_STRB_W; byte_index++) begin
      if (strobe[byte_index]) result[byte_index*8+:8] = new_value[byte_index*8+:8];
    end
    return result;
  endfunction

  function automatic mask_t mismatch_bytes(line_t got, line_t want, mask_t known);
    mask_t result = '0;
    for (int byte_index = 0; byte_index < GX_STRB_W; byte_index++) begin
      if (known[byte_index] && (got[byte_index*8+:8] !== want[byte_index*8+:8])) begin
        result[byte_index] = 1'b1;
      end
    end
    return result;
  endfunction

  // Memory access for invariant checks, given by the testbench
  virtual class gx_ref_backdoor;
    pure virtual function line_t read_line(int unsigned channel, caddr_t caddr);
    pure virtual function void write_line(int unsigned channel, caddr_t caddr, line_t data);
    pure virtual function string find_line(line_t data, mask_t known);
  endclass

  class gx_ref_model;

    // Build
    int unsigned hosts;
    int unsigned near_chans;
    int unsigned far_chans;

    // Loopback mode maps host line L of host h to channel h mod channels, address L
    bit identity_map;

    // Register mirror
    longint unsigned table_base;
    longint unsigned near_base;
    longint unsigned far_base;
    longint unsigned near_stack_base;
    longint unsigned far_stack_base;
    longint unsigned dfq_base;
    longint unsigned pool_pages;
    longint unsigned near_frames;
    longint unsigned far_frames;
    longint unsigned host_pool_base[GX_MAX_HOSTS];
    longint unsigned host_pool_pages[GX_MAX_HOSTS];
    extent_t extent[GX_MAX_HOSTS][GX_MAX_EXTENTS];
    longint unsigned reserve[GX_MAX_HOSTS];
    longint unsigned cap[GX_MAX_HOSTS];

    // Remap state as the model expects it
    place_t place[longint unsigned];
    int unsigned generation;
    bit preloaded[longint unsigned];

    // Host lines and requests. Long read-only runs keep only written lines, which leaves lines
    // that were only read out of the placement check.
    bit keep_read_lines;
    shadow_t shadow[longint unsigned];
    logic [1:0] poisoned[longint unsigned];
    pending_t pending[int unsigned];

    // Quota history
    longint unsigned last_occupancy[GX_MAX_HOSTS];
    bit cut_pending[GX_MAX_HOSTS];
    int unsigned forced_demotions[GX_MAX_HOSTS];

    // Hosts whose swaps may take them below an earlier occupancy, but not below the reservation
    bit swaps_allowed[GX_MAX_HOSTS];

    // Occupancy seen by the sampler, and demotions that commands may still commit
    longint unsigned sampled_occupancy[GX_MAX_HOSTS];
    bit sampled[GX_MAX_HOSTS];
    int unsigned commanded_demotions[GX_MAX_HOSTS];
    longint unsigned occupancy_samples;

    // Hot-page tracker, fed by every far access while the test knows every page's place
    bit track_far;
    int unsigned sketch[GX_MAX_CHANS][SKETCH_ROWS][SKETCH_COLS];
    int unsigned hist_current[GX_MAX_HOSTS][GX_HIST_BINS];
    int unsigned hist_finished[GX_MAX_HOSTS][GX_HIST_BINS];
    hot_entry_t hot[GX_MAX_HOSTS][HOT_CANDIDATES];
    longint unsigned far_samples;
    longint unsigned tied_replacements;

    // Statistics
    longint unsigned requests;
    longint unsigned responses;
    longint unsigned data_checks;

    gx_ref_backdoor backdoor;

    function new(int unsigned hosts, int unsigned near_chans, int unsigned far_chans);
      this.hosts = hosts;
      this.near_chans = near_chans;
      this.far_chans = far_chans;
      identity_map = 1'b0;
      keep_read_lines = 1'b1;
      generation = 0;
      clear_config();
    endfunction

    function void clear_config();
      table_base = 0;
      near_base = 0;
      far_base = 0;
      near_stack_base = 0;
      far_stack_base = 0;
      dfq_base = 0;
      pool_pages = 0;
      near_frames = 0;
      far_frames = 0;
      for (int host = 0; host < GX_MAX_HOSTS; host++) begin
        host_pool_base[host] = 0;
        host_pool_pages[host] = 0;
        reserve[host] = 0;
        cap[host] = 0;
        last_occupancy[host] = 0;
        cut_pending[host] = 1'b0;
        forced_demotions[host] = 0;
        sampled_occupancy[host] = 0;
        sampled[host] = 1'b0;
        commanded_demotions[host] = 0;
        swaps_allowed[host] = 1'b0;
        for (int index = 0; index < GX_MAX_EXTENTS; index++) begin
          extent[host][index] = '{0, 0, 0};
        end
      end
      place.delete();
      track_far = 1'b0;
      clear_tracker(1'b1);
    endfunction

    function int unsigned channels();
      return near_chans + far_chans;
    endfunction

    // Lines are kept by pool page and line, so that two extents onto one page share them
    function longint unsigned shadow_key(int unsigned host, hline_t line_addr);
      longint unsigned page;
      if (!identity_map && translate(host, line_addr, page)) begin
        return (64'h1 << 63) | (page << GX_LINE_W) | 64'(line_addr[GX_LINE_W-1:0]);
      end
      return (longint'(host) << GX_HLINE_W) | longint'(line_addr);
    endfunction

    // Firewall and extent walk
    function bit translate(int unsigned host, hline_t line_addr, output longint unsigned page);
      longint unsigned hpa_page = 64'(line_addr) >> (GX_PAGE_OFFSET_W - GX_LINE_OFFSET_W);
      page = 0;
      for (int index = 0; index < GX_MAX_EXTENTS; index++) begin
        extent_t entry = extent[host][index];
        if (entry.page_count != 0 && hpa_page >= entry.base_page &&
            hpa_page < entry.base_page + entry.page_count) begin
          page = entry.pool_page + (hpa_page - entry.base_page);
          return page >= host_pool_base[host] &&
              page < host_pool_base[host] + host_pool_pages[host];
        end
      end
      return 1'b0;
    endfunction

    function place_t place_of(longint unsigned page);
      if (place.exists(page)) return place[page];
      return '{GX_TIER_FAR, page};
    endfunction

    function void move_page(longint unsigned page, gx_tier_e tier, longint unsigned frame);
      place[page] = '{tier, frame};
    endfunction

    function location_t frame_line(place_t where, int unsigned line);
      location_t result;
      int unsigned count = (where.tier == GX_TIER_NEAR) ? near_chans : far_chans;
      longint unsigned base = (where.tier == GX_TIER_NEAR) ? near_base : far_base;
      int unsigned shift = (count > 1) ? $clog2(count) : 0;
      result.channel = ((where.tier == GX_TIER_NEAR) ? 0 : near_chans) +
          int'(where.frame % 64'(count));
      result.caddr = caddr_t'(((base + (where.frame >> shift)) << GX_LINE_W) + 64'(line));
      return result;
    endfunction

    function location_t table_line(longint unsigned index);
      location_t   result;
      int unsigned shift = (near_chans > 1) ? $clog2(near_chans) : 0;
      result.channel = int'(index % 64'(near_chans));
      result.caddr   = caddr_t'((table_base << GX_LINE_W) + (index >> shift));
      return result;
    endfunction

    // Where host line L of host h lives now; valid is clear for a firewall error
    function bit locate(int unsigned host, hline_t line_addr, output location_t where);
      longint unsigned page;
      if (identity_map) begin
        where.channel = host % channels();
        where.caddr   = caddr_t'(line_addr);
        return 1'b1;
      end
      if (!translate(host, line_addr, page)) begin
        where = '{0, '0};
        return 1'b0;
      end
      where = frame_line(place_of(page), int'(line_addr[GX_LINE_W-1:0]));
      return 1'b1;
    endfunction

    // Location given by table-init, where a line starts
    function bit home_location(int unsigned host, hline_t line_addr, output location_t where,
                               output longint unsigned page);
      page = 0;
      if (identity_map) begin
        where.channel = host % channels();
        where.caddr   = caddr_t'(line_addr);
        return 1'b1;
      end
      if (!translate(host, line_addr, page)) return 1'b0;
      where = frame_line('{GX_TIER_FAR, page}, int'(line_addr[GX_LINE_W-1:0]));
      return 1'b1;
    endfunction

    // Content a line holds before any write of its host
    function shadow_t initial_line(int unsigned host, hline_t line_addr);
      shadow_t result;
      location_t where;
      longint unsigned page;
      result = '{'0, '0, host, line_addr};
      if (!home_location(host, line_addr, where, page)) return result;
      if (generation == 0 || preloaded.exists(page)) begin
        result.data  = fill_pattern(where.channel, where.caddr, generation);
        result.known = '1;
      end
      return result;
    endfunction

    // Write known content to the home frames of pages, after a reset
    function void preload_pages(int unsigned host, longint unsigned first_page,
                                longint unsigned page_count);
      for (longint unsigned page = first_page; page < first_page + page_count; page++) begin
        location_t where;
        for (int unsigned line = 0; line < GX_LINES_PER_PAGE; line++) begin
          where = frame_line('{GX_TIER_FAR, page}, line);
          backdoor.write_line(where.channel, where.caddr, fill_pattern(
                              where.channel, where.caddr, generation));
        end
        preloaded[page] = 1'b1;
      end
    endfunction

    function shadow_t shadow_of(int unsigned host, hline_t line_addr);
      longint unsigned key = shadow_key(host, line_addr);
      if (!shadow.exists(key)) shadow[key] = initial_line(host, line_addr);
      return shadow[key];
    endfunction

    // Requests to a poisoned line expect MEM_ERROR, for reads, writes or both
    function void set_poison(int unsigned host, hline_t line_addr, bit value, bit reads = 1'b1,
                             bit writes = 1'b1);
      longint unsigned key = shadow_key(host, line_addr);
      if (value) poisoned[key] = {writes, reads};
      else if (poisoned.exists(key)) poisoned.delete(key);
    endfunction

    function bit is_poisoned(longint unsigned key, gx_op_e op);
      if (!poisoned.exists(key)) return 1'b0;
      return (op == GX_OP_WRITE) ? poisoned[key][1] : poisoned[key][0];
    endfunction

    function bit is_pending(int unsigned host, int unsigned tag);
      return pending.exists(host * GX_TAGS + tag);
    endfunction

    function int unsigned pending_count(int unsigned host);
      int unsigned count = 0;
      foreach (pending[key]) if (key / GX_TAGS == host) count++;
      return count;
    endfunction

    function bit write_pending(int unsigned host, hline_t line_addr);
      foreach (pending[key]) begin
        if (key / GX_TAGS == host && pending[key].op == GX_OP_WRITE &&
            pending[key].line_addr == line_addr) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function int unsigned pending_total();
      return pending.num();
    endfunction

    // A request accepted by the port takes effect now, in arrival order
    function void on_request(int unsigned host, gx_host_req_t request, longint unsigned cycle);
      pending_t entry;
      shadow_t line;
      location_t where;
      longint unsigned key = shadow_key(host, request.line_addr);
      requests++;
      if (is_pending(host, 32'(request.tag))) begin
        fail($sformatf("host %0d: tag %0d sent while outstanding", host, request.tag));
        return;
      end
      entry.op = request.op;
      entry.line_addr = request.line_addr;
      entry.cycle = cycle;
      entry.data = '0;
      entry.known = '0;
      if (!locate(host, request.line_addr, where)) begin
        entry.status = GX_STATUS_ADDR_ERROR;
      end else if (is_poisoned(key, request.op)) begin
        entry.status = GX_STATUS_MEM_ERROR;
        if (track_far) sample_far(host, request.line_addr);
        if (request.op == GX_OP_WRITE) begin
          line = shadow_of(host, request.line_addr);
          line.known &= ~request.strb;
          shadow[key] = line;
        end
      end else begin
        entry.status = GX_STATUS_OKAY;
        if (track_far) sample_far(host, request.line_addr);
        if (request.op == GX_OP_READ && !keep_read_lines && !shadow.exists(key)) begin
          line = initial_line(host, request.line_addr);
        end else begin
          line = shadow_of(host, request.line_addr);
        end
        if (request.op == GX_OP_WRITE) begin
          line.data = merge_bytes(line.data, request.data, request.strb);
          line.known |= request.strb;
          shadow[key] = line;
        end else begin
          entry.data  = line.data;
          entry.known = line.known;
        end
      end
      pending[host*GX_TAGS+32'(request.tag)] = entry;
    endfunction

    // Exactly one response per accepted request, with its tag, status and data
    function void on_response(int unsigned host, gx_host_rsp_t response, longint unsigned cycle);
      pending_t entry;
      mask_t wrong;
      int unsigned key = host * GX_TAGS + 32'(response.tag);
      responses++;
      if (!pending.exists(key)) begin
        fail($sformatf("host %0d: response with tag %0d that is not outstanding", host, response.tag
             ));
        return;
      end
      entry = pending[key];
      pending.delete(key);
      void'(expect_true(
          response.op == entry.op,
          $sformatf(
              "host %0d tag %0d: response op %0d, request op %0d",
              host,
              response.tag,
              response.op,
              entry.op)
      ));
      if (!expect_true(
              response.status == entry.status,
              $sformatf(
                  "host %0d tag %0d line %h: status %0d, expected %0d",
                  host,
                  response.tag,
                  entry.line_addr,
                  response.status,
                  entry.status)
          )) begin
        return;
      end
      if (entry.op == GX_OP_READ && entry.status == GX_STATUS_OKAY) begin
        data_checks++;
        wrong = mismatch_bytes(response.data, entry.data, entry.known);
        void'(expect_true(
            wrong == '0,
            $sformatf(
                "host %0d tag %0d line %h: read data differs in bytes %h (got %h want %h)",
                host,
                response.tag,
                entry.line_addr,
                wrong,
                response.data[63:0],
                entry.data[63:0])
        ));
      end else begin
        void'(expect_true(
            response.data == '0,
            $sformatf(
                "host %0d tag %0d: data not zero in a write or error response", host, response.tag)
        ));
      end
    endfunction

    // A flush drops the responses of every outstanding request of the host
    function void on_flush(int unsigned host);
      int unsigned keys[$];
      foreach (pending[key]) if (key / GX_TAGS == host) keys.push_back(key);
      foreach (keys[index]) pending.delete(keys[index]);
    endfunction

    // A reset ends every request in flight, and a write in flight may or may not land
    function void on_reset(bit memory_changed);
      foreach (pending[key]) begin
        pending_t entry = pending[key];
        int unsigned host = key / GX_TAGS;
        longint unsigned line_key = shadow_key(host, entry.line_addr);
        if (entry.op == GX_OP_WRITE && shadow.exists(line_key)) begin
          shadow[line_key].known = '0;
        end
      end
      pending.delete();
      if (!identity_map) begin
        // Content known from the start stays known until the block has written memory
        if (memory_changed) generation++;
        shadow.delete();
        preloaded.delete();
        poisoned.delete();
        clear_config();
      end
    endfunction

    // Data of every host line in the frame its page occupies
    function void check_data_placement(string when, int only_host = -1);
      int unsigned checked = 0;
      int unsigned wrong_lines = 0;
      foreach (shadow[key]) begin
        int unsigned host = shadow[key].host;
        hline_t line_addr = shadow[key].line_addr;
        location_t where;
        line_t stored;
        mask_t wrong;
        if (only_host >= 0 && host != only_host) continue;
        if (shadow[key].known == '0 || poisoned.exists(key)) continue;
        if (!locate(host, line_addr, where)) continue;
        stored = backdoor.read_line(where.channel, where.caddr);
        wrong  = mismatch_bytes(stored, shadow[key].data, shadow[key].known);
        checked++;
        if (wrong != '0) begin
          wrong_lines++;
          fail($sformatf(
               "%s: host %0d line %h not in channel %0d at line %h (bytes %h differ, found %s)",
               when,
               host,
               line_addr,
               where.channel,
               where.caddr,
               wrong,
               backdoor.find_line(
                   shadow[key].data, shadow[key].known
               )
               ));
        end
      end
      void'(expect_true(checked > 0, {when, ": no host line to check in memory"}));
      if (wrong_lines == 0) pass($sformatf("%s: %0d host lines where expected", when, checked));
    endfunction

    // Remap table invariants, read through the memory backdoor at quiescence
    function void check_table(string when, output longint unsigned occupancy[GX_MAX_HOSTS]);
      bit used[longint unsigned];
      int unsigned errors = 0;
      for (int host = 0; host < GX_MAX_HOSTS; host++) occupancy[host] = 0;
      for (longint unsigned index = 0; index < (pool_pages + 15) / 16; index++) begin
        location_t where = table_line(index);
        line_t value = backdoor.read_line(where.channel, where.caddr);
        for (int unsigned slot = 0; slot < TLINE_ENTRIES; slot++) begin
          longint unsigned page = index * TLINE_ENTRIES + 64'(slot);
          gx_entry_t entry = gx_entry_t'(value[slot*32+:32]);
          longint unsigned frame_key;
          place_t expected;
          if (page >= pool_pages) break;
          frame_key = (longint'(entry.tier) << 40) | longint'(entry.frame);
          if (entry.migrating) begin
            errors++;
            fail($sformatf("%s: page %0d migrating at quiescence", when, page));
          end
          if (used.exists(frame_key)) begin
            errors++;
            fail($sformatf(
                 "%s: page %0d shares %s frame %0d",
                 when,
                 page,
                 entry.tier == GX_TIER_NEAR ? "near" : "far",
                 entry.frame
                 ));
          end
          used[frame_key] = 1'b1;
          if (64'(entry.frame) >= (entry.tier == GX_TIER_NEAR ? near_frames : far_frames)) begin
            errors++;
            fail($sformatf("%s: page %0d on frame %0d past the tier", when, page, entry.frame));
          end
          expected = place_of(page);
          if (entry.tier != expected.tier || 64'(entry.frame) != expected.frame) begin
            errors++;
            fail($sformatf(
                 "%s: page %0d on %0d/%0d, expected %0d/%0d",
                 when,
                 page,
                 entry.tier,
                 entry.frame,
                 expected.tier,
                 expected.frame
                 ));
          end
          for (int host = 0; host < int'(hosts); host++) begin
            if (page >= host_pool_base[host] &&
                page < host_pool_base[host] + host_pool_pages[host] &&
                entry.tier == GX_TIER_NEAR) begin
              occupancy[host]++;
            end
          end
        end
      end
      if (errors == 0) pass($sformatf("%s: remap table holds its invariants", when));
    endfunction

    // Quota rules on the near occupancy seen at one quiescent point
    function void check_quota(string when, longint unsigned occupancy[GX_MAX_HOSTS]);
      for (int host = 0; host < int'(hosts); host++) begin
        longint unsigned previous = last_occupancy[host];
        longint unsigned now = occupancy[host];
        if (now > cap[host]) begin
          void'(expect_true(
              cut_pending[host] && now <= previous,
              $sformatf(
                  "%s: host %0d holds %0d near frames over its cap %0d", when, host, now, cap[host])
          ));
        end else begin
          cut_pending[host] = 1'b0;
        end
        if (now < previous) begin
          longint unsigned floor_value = (previous < reserve[host]) ? previous : reserve[host];
          longint unsigned lost = previous - now;
          bit asked = 64'(forced_demotions[host]) >= lost;
          void'(expect_true(
              asked || now >= floor_value,
              $sformatf(
                  "%s: host %0d demoted to %0d below its reservation %0d",
                  when,
                  host,
                  now,
                  reserve[host])
          ));
          void'(expect_true(
              asked || swaps_allowed[host] || previous > cap[host],
              $sformatf(
                  "%s: host %0d lost %0d near frames within its cap", when, host, lost)
          ));
          void'(expect_true(
              asked || swaps_allowed[host] || now >= cap[host] || previous <= cap[host],
              $sformatf(
                  "%s: host %0d demoted to %0d, below its cut cap %0d", when, host, now, cap[host])
          ));
        end
        forced_demotions[host] = 0;
        last_occupancy[host]   = now;
      end
    endfunction

    function void on_quota(int unsigned host, longint unsigned reserve_value,
                           longint unsigned cap_value);
      if (cap_value < last_occupancy[host] || (sampled[host] && cap_value < sampled_occupancy[host]))
        cut_pending[host] = 1'b1;
      reserve[host] = reserve_value;
      cap[host] = cap_value;
    endfunction

    function void on_forced_demotion(int unsigned host);
      forced_demotions[host]++;
    endfunction

    // A DEMOTE or PIN to far that the occupancy sampler may see commit later
    function void on_commanded_demotion(int unsigned host);
      commanded_demotions[host]++;
    endfunction

    // Quota rules on occupancy read while traffic and migrations run. Over its cap a host only
    // falls, and never below the cap. Below it a host falls only through its own commands, or
    // through swaps that keep it at or above its reservation.
    function void check_occupancy(string when, int unsigned host, longint unsigned now);
      longint unsigned previous = sampled[host] ? sampled_occupancy[host] : last_occupancy[host];
      bit over = now > cap[host];
      occupancy_samples++;
      if (over) begin
        void'(expect_true(
            cut_pending[host] && now <= previous,
            $sformatf(
                "%s: host %0d holds %0d near frames, cap %0d, %0d before",
                when,
                host,
                now,
                cap[host],
                previous)
        ));
      end
      if (now < previous) begin
        longint unsigned lost = previous - now;
        longint unsigned asked = 64'(commanded_demotions[host]);
        commanded_demotions[host] = (asked > lost) ? 32'(asked - lost) : 0;
        if (asked < lost) begin
          if (previous > cap[host]) begin
            void'(expect_true(
                now >= cap[host] || (swaps_allowed[host] && now >= reserve[host]),
                $sformatf(
                    "%s: host %0d demoted from %0d to %0d, below its cap %0d",
                    when,
                    host,
                    previous,
                    now,
                    cap[host])
            ));
          end else begin
            void'(expect_true(
                swaps_allowed[host] && now >= reserve[host],
                $sformatf(
                    "%s: host %0d lost near frames within its cap (%0d to %0d, reservation %0d)",
                    when,
                    host,
                    previous,
                    now,
                    reserve[host])
            ));
          end
        end
      end
      if (!over) cut_pending[host] = 1'b0;
      sampled_occupancy[host] = now;
      sampled[host] = 1'b1;
    endfunction

    // Headroom as the policy engine and the commands define it, from the occupancy, the
    // migrations to near in flight and the free near frames
    function longint unsigned headroom(int unsigned host, longint unsigned occupancy[GX_MAX_HOSTS],
                                       longint unsigned to_near[GX_MAX_HOSTS],
                                       longint unsigned free_near);
      longint used = longint'(occupancy[host] + to_near[host]);
      longint by_cap = longint'(cap[host]) - used;
      longint kept = 0;
      longint by_frames;
      for (int other = 0; other < int'(hosts); other++) begin
        longint held = longint'(occupancy[other] + to_near[other]);
        if (other == host) continue;
        if (longint'(reserve[other]) > held) kept += longint'(reserve[other]) - held;
      end
      by_frames = longint'(free_near) - kept;
      if (by_cap < 0) by_cap = 0;
      if (by_frames < 0) by_frames = 0;
      return longint'(by_cap < by_frames ? by_cap : by_frames);
    endfunction

    // Threshold of the next epoch: the smallest bin of the finished epoch within the headroom
    function int unsigned threshold(int unsigned host, longint unsigned room);
      for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
        if (64'(hist_finished[host][bin]) <= room) return bin;
      end
      return GX_HIST_BINS;
    endfunction

    function void clear_tracker(bit with_finished);
      for (int channel = 0; channel < GX_MAX_CHANS; channel++) begin
        for (int row = 0; row < SKETCH_ROWS; row++) begin
          for (int column = 0; column < SKETCH_COLS; column++) sketch[channel][row][column] = 0;
        end
      end
      for (int host = 0; host < GX_MAX_HOSTS; host++) begin
        for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
          hist_current[host][bin] = 0;
          if (with_finished) hist_finished[host][bin] = 0;
        end
        for (int index = 0; index < HOT_CANDIDATES; index++) hot[host][index] = '{0, 0, 0};
      end
    endfunction

    // At an epoch advance the histograms move to the finished epoch and the rest starts over
    function void on_epoch_advance();
      hist_finished = hist_current;
      clear_tracker(1'b0);
    endfunction

    // A sampled far access of a host line, with every access sampled
    function void sample_far(int unsigned host, hline_t line_addr);
      longint unsigned page;
      place_t where;
      if (!translate(host, line_addr, page)) return;
      where = place_of(page);
      if (where.tier != GX_TIER_FAR) return;
      on_sample(host, page, int'(where.frame % 64'(far_chans)));
    endfunction

    function void on_sample(int unsigned host, longint unsigned page, int unsigned channel);
      int unsigned estimate = SKETCH_MAX;
      int found = -1;
      int free_entry = -1;
      int lowest = -1;
      int unsigned tied = 0;
      far_samples++;

      // Raise only the page's smallest counters (conservative update)
      for (int row = 0; row < SKETCH_ROWS; row++) begin
        int unsigned column = sketch_column(page, row);
        if (sketch[channel][row][column] < estimate) estimate = sketch[channel][row][column];
      end
      for (int row = 0; row < SKETCH_ROWS; row++) begin
        int unsigned column = sketch_column(page, row);
        if (sketch[channel][row][column] == estimate && estimate < SKETCH_MAX) begin
          sketch[channel][row][column]++;
        end
      end
      if (estimate < SKETCH_MAX) estimate++;

      // Count the sample in the bin whose power of two it reached
      for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
        if (estimate == (1 << bin) && hist_current[host][bin] < HIST_MAX) hist_current[host][bin]++;
      end

      // Update the candidate table
      for (int index = 0; index < HOT_CANDIDATES; index++) begin
        if (hot[host][index].valid && hot[host][index].page == page) found = index;
        if (!hot[host][index].valid && free_entry < 0) free_entry = index;
        if (hot[host][index].valid &&
            (lowest < 0 || hot[host][index].estimate < hot[host][lowest].estimate)) begin
          lowest = index;
        end
      end
      if (found >= 0) begin
        hot[host][found].estimate = estimate;
      end else if (free_entry >= 0) begin
        hot[host][free_entry] = '{1'b1, page, estimate};
      end else if (estimate > hot[host][lowest].estimate) begin
        // The victim among equal estimates depends on entry numbering, which tests avoid
        for (int index = 0; index < HOT_CANDIDATES; index++) begin
          if (hot[host][index].estimate == hot[host][lowest].estimate) tied++;
        end
        if (tied > 1) tied_replacements++;
        hot[host][lowest] = '{1'b1, page, estimate};
      end
    endfunction

    // Tell whether a page is in its host's candidate table
    function bit is_candidate(int unsigned host, longint unsigned page);
      for (int index = 0; index < HOT_CANDIDATES; index++) begin
        if (hot[host][index].valid && hot[host][index].page == page) return 1'b1;
      end
      return 1'b0;
    endfunction


    // Class share in effect, as the CLASS_SHARE writes and resets set it
    longint unsigned share_cycle[$];
    int unsigned share_value[$];

    function void on_class_share(longint unsigned cycle, int unsigned value);
      share_cycle.push_back(cycle);
      share_value.push_back(value);
    endfunction

    function void on_share_reset(longint unsigned cycle);
      share_cycle.delete();
      share_value.delete();
      on_class_share(cycle, CLASS_SHARE_RESET);
    endfunction

    // Most class transfers of one direction that the window of WINDOW edges ending at edge
    // last may hold. A window that contains a change is bounded by the larger share.
    function int unsigned class_window_limit(longint unsigned last);
      longint unsigned window = longint'(CLASS_WINDOW);
      longint unsigned first = (last >= window - 1) ? last - (window - 1) : 0;
      int unsigned limit = CLASS_SHARE_RESET;

      // Drop changes that a later change made old before this window began
      while (share_cycle.size() > 1 && share_cycle[1] < first) begin
        void'(share_cycle.pop_front());
        void'(share_value.pop_front());
      end
      if (share_cycle.size() > 0) limit = 0;
      foreach (share_cycle[index]) begin
        if (share_cycle[index] <= last && share_value[index] > limit) limit = share_value[index];
      end
      return (limit > CLASS_SHARE_MAX) ? CLASS_SHARE_MAX : limit;
    endfunction
  endclass

endpackage
