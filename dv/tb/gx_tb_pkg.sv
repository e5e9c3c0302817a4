// Testbench agents and their controls

package gx_tb_pkg;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;

  localparam int unsigned MEM_OUTSTANDING = 256;

  // Build under test
`ifdef GX_TB_SMALL
  localparam gx_cfg_t TB_CFG = GX_CFG_SMALL;
`elsif GX_TB_LAYOUT
  localparam gx_cfg_t TB_CFG = GX_CFG_LAYOUT;
`elsif GX_TB_ODD
  localparam gx_cfg_t TB_CFG = gx_tb_cfg_pkg::GX_TB_CFG_ODD;
`else
  localparam gx_cfg_t TB_CFG = GX_CFG_LARGE;
`endif
`ifdef GX_TB_LOOPBACK
  localparam bit TB_LOOPBACK = 1'b1;
`else
  localparam bit TB_LOOPBACK = 1'b0;
`endif
  localparam int unsigned TB_HOSTS = TB_CFG.hosts;
  localparam int unsigned TB_NEAR_CHANS = TB_CFG.near_chans;
  localparam int unsigned TB_FAR_CHANS = TB_CFG.far_chans;
  localparam int unsigned TB_CHANNELS = TB_NEAR_CHANS + TB_FAR_CHANS;
  localparam int unsigned TB_CACHE_LINES = TB_CFG.banks * TB_CFG.sets * TB_CFG.ways;

  // Address rule of one channel: an error response, extra delay, a hold, or a mix
  typedef struct {
    caddr_t first;
    caddr_t last;
    bit on_read;
    bit on_write;
    logic [1:0] resp;
    int unsigned extra_delay;
    int unsigned hits;
    int unsigned limit;
    int unsigned hold;
  } rule_t;

  class gx_tb_mem_store;
    int unsigned channel;
    string name;

    // Timing
    int unsigned latency;
    int unsigned jitter;
    int unsigned write_delay_max;
    int unsigned ready_percent;

    // Extra refusal of AW alone, so that write data often arrives ahead of its address
    int unsigned aw_ready_percent;

    // Reads may be served ahead of earlier writes, and writes with different IDs may
    // land and answer in either order
    bit reorder;

    // Checks on the manager
    bit check_unique_ids;
    bit check_ready_high;

    // Sparse content and address rules
    line_t lines[caddr_t];
    rule_t rules[$];

    // Reads counted by address, for the addresses a test enters here
    int unsigned watched[caddr_t];

    // Holds not yet released, by number
    bit holding[int unsigned];
    int unsigned holds_made;

    // Statistics
    longint unsigned reads;
    longint unsigned writes;
    longint unsigned error_responses;
    longint unsigned reads_passed_write;
    longint unsigned writes_swapped;
    int unsigned peak_reads;
    int unsigned peak_writes;

    function new(int unsigned channel, string name, int unsigned latency);
      this.channel = channel;
      this.name = name;
      this.latency = latency;
      jitter = 4;
      write_delay_max = 0;
      ready_percent = 100;
      aw_ready_percent = 100;
      reorder = 1'b0;
      check_unique_ids = 1'b1;
      check_ready_high = 1'b1;
    endfunction

    function line_t read_line(caddr_t caddr);
      if (lines.exists(caddr)) return lines[caddr];
      return fill_pattern(channel, caddr);
    endfunction

    function void write_line(caddr_t caddr, line_t data, mask_t strobe = '1);
      lines[caddr] = merge_bytes(read_line(caddr), data, strobe);
    endfunction

    function logic [31:0] read_word(caddr_t caddr, int unsigned index);
      line_t value = read_line(caddr);
      return value[index*32+:32];
    endfunction

    function int add_error(caddr_t first, caddr_t last, bit on_read, bit on_write,
                           logic [1:0] resp = GX_AXI_RESP_SLVERR);
      rules.push_back('{first, last, on_read, on_write, resp, 0, 0, 0, 0});
      return rules.size() - 1;
    endfunction

    // Delay matching accesses, only the first few when a limit is given
    function int add_delay(caddr_t first, caddr_t last, bit on_read, bit on_write,
                           int unsigned extra_delay, int unsigned limit = 0);
      rules.push_back('{first, last, on_read, on_write, GX_AXI_RESP_OKAY, extra_delay, 0, limit, 0
                      });
      return rules.size() - 1;
    endfunction

    // Hold the responses of matching accesses until release_hold, so that a test can let
    // many of them go at once. Held accesses keep their latency and take their turn after it.
    function int add_hold(caddr_t first, caddr_t last, bit on_read, bit on_write,
                          int unsigned limit = 0);
      holds_made++;
      holding[holds_made] = 1'b1;
      rules.push_back('{first, last, on_read, on_write, GX_AXI_RESP_OKAY, 0, 0, limit, holds_made});
      return rules.size() - 1;
    endfunction

    // Let the accesses of a hold go, and stop it from holding new ones
    function void release_hold(int index);
      if (index < 0 || index >= rules.size() || rules[index].hold == 0) return;
      holding.delete(rules[index].hold);
    endfunction

    function bit held(int unsigned hold);
      return hold != 0 && holding.exists(hold);
    endfunction

    // Clearing the rules also releases every hold
    function void clear_rules();
      rules.delete();
      holding.delete();
    endfunction

    // Accesses that have met a rule so far
    function int unsigned rule_hits(int index);
      return (index >= 0 && index < rules.size()) ? rules[index].hits : 0;
    endfunction

    function void apply_rules(caddr_t caddr, bit is_write, output logic [1:0] resp,
                              output int unsigned extra_delay, output int unsigned hold);
      resp = GX_AXI_RESP_OKAY;
      extra_delay = 0;
      hold = 0;
      foreach (rules[index]) begin
        bit in_force = rules[index].hold == 0 || held(rules[index].hold);
        if (caddr >= rules[index].first && caddr <= rules[index].last &&
            (is_write ? rules[index].on_write : rules[index].on_read) &&
            (rules[index].limit == 0 || rules[index].hits < rules[index].limit) && in_force) begin
          rules[index].hits++;
          if (rules[index].resp != GX_AXI_RESP_OKAY) resp = rules[index].resp;
          extra_delay += rules[index].extra_delay;
          if (rules[index].hold != 0) hold = rules[index].hold;
        end
      end
    endfunction

    function void set_timing(bit reorder, int unsigned jitter, int unsigned write_delay_max,
                             int unsigned ready_percent);
      this.reorder = reorder;
      this.jitter = jitter;
      this.write_delay_max = write_delay_max;
      this.ready_percent = ready_percent;
    endfunction
  endclass

  // Why the block must drop a directed request
  typedef enum int {
    DROP_NONE,
    DROP_NO_CREDIT,
    DROP_FLUSHING
  } drop_kind_e;

  // Directed host request
  typedef struct {
    gx_op_e op;
    hline_t line_addr;
    mask_t strb;
    line_t data;
    bit tag_given;
    logic [GX_TAG_W-1:0] tag;
    drop_kind_e drop;
  } host_item_t;

  // What a host port sees, kept for tests
  typedef struct {
    gx_host_rsp_t rsp;
    longint unsigned cycle;
  } host_seen_t;

  class gx_tb_host_ctl;
    int unsigned host;

    // Directed requests, sent in order, and requests the block must drop, sent when they can
    host_item_t items[$];
    host_item_t drops[$];

    // Random traffic
    int unsigned random_left;
    int unsigned rate_percent;
    int unsigned read_percent;
    int unsigned partial_percent;
    int unsigned outstanding_limit;
    hline_t region_first[$];
    longint unsigned region_lines[$];

    // Response credits
    int unsigned rsp_buffer;
    int unsigned withhold_percent;
    bit withhold_all;

    // Flush request level
    bit flush;

    // Request held on the port through reset and its first cycle
    bit reset_probe;
    gx_host_req_t probe;

    // Tags taken newest freed first, so that a tag goes out again right after its response
    bit reuse_freed_tags;
    int unsigned freed_tags[$];

    // Request sent in the cycle of the response of its tag, which that response frees
    bit reuse_armed;
    gx_host_req_t reuse_request;
    longint unsigned reused;

    // State, read by tests
    int unsigned credits;
    int unsigned rsp_credits_held;
    bit tag_busy[GX_TAGS];
    int unsigned outstanding;
    longint unsigned sent;
    longint unsigned received;
    longint unsigned dropped_sent;
    longint unsigned credit_pulses;
    longint unsigned last_response_cycle;
    longint unsigned first_credit_cycle;
    bit keep_responses;
    host_seen_t seen[$];

    function new(int unsigned host);
      this.host = host;
      random_left = 0;
      rate_percent = 50;
      read_percent = 50;
      partial_percent = 30;
      outstanding_limit = GX_TAGS;
      rsp_buffer = 16;
      withhold_percent = 0;
      withhold_all = 1'b0;
      flush = 1'b0;
      reset_probe = 1'b0;
      probe = '0;
      reuse_freed_tags = 1'b0;
      reuse_armed = 1'b0;
      reuse_request = '0;
      keep_responses = 1'b0;
      clear_state();
    endfunction

    function void clear_state();
      credits = 0;
      rsp_credits_held = 0;
      outstanding = 0;
      first_credit_cycle = 0;
      freed_tags.delete();
      for (int tag = 0; tag < GX_TAGS; tag++) tag_busy[tag] = 1'b0;
    endfunction

    // Send this request in the cycle in which the block answers its tag
    function void reuse_on_response(gx_host_req_t request);
      reuse_request = request;
      reuse_armed   = 1'b1;
    endfunction

    function void read(hline_t line_addr);
      items.push_back('{GX_OP_READ, line_addr, '0, '0, 1'b0, '0, DROP_NONE});
    endfunction

    function void write(hline_t line_addr, line_t data, mask_t strb = '1);
      items.push_back('{GX_OP_WRITE, line_addr, strb, data, 1'b0, '0, DROP_NONE});
    endfunction

    function void push(host_item_t item);
      if (item.drop == DROP_NONE) items.push_back(item);
      else drops.push_back(item);
    endfunction

    function void add_region(hline_t first, longint unsigned lines);
      region_first.push_back(first);
      region_lines.push_back(lines);
    endfunction

    function void start_random(int unsigned count, int unsigned rate_percent = 50,
                               int unsigned read_percent = 50);
      random_left = count;
      this.rate_percent = rate_percent;
      this.read_percent = read_percent;
    endfunction

    function bit idle();
      return items.size() == 0 && drops.size() == 0 && random_left == 0 && outstanding == 0;
    endfunction
  endclass

  // Backdoor of the reference model over the channel stores
  // Configuration a test brings the block up with
  typedef struct {
    longint unsigned table_base;
    longint unsigned near_base;
    longint unsigned far_base;
    longint unsigned near_stack_base;
    longint unsigned far_stack_base;
    longint unsigned dfq_base;
    longint unsigned pool_pages;
    longint unsigned near_frames;
    longint unsigned far_frames;
    int unsigned class_share;
    int unsigned epoch_log2;
    int unsigned credit_timeout;
    int unsigned int_mask;
    longint unsigned host_pool_base[GX_MAX_HOSTS];
    longint unsigned host_pool_pages[GX_MAX_HOSTS];
    extent_t extent[GX_MAX_HOSTS][GX_MAX_EXTENTS];
    int unsigned weight[GX_MAX_HOSTS];
    int unsigned tracker_min[GX_MAX_HOSTS];
    int unsigned tracker_max[GX_MAX_HOSTS];
    int unsigned line_quota[GX_MAX_HOSTS];
    int unsigned mshr_quota[GX_MAX_HOSTS];
    int unsigned slot_limit[GX_MAX_HOSTS];
    longint unsigned reserve[GX_MAX_HOSTS];
    longint unsigned cap[GX_MAX_HOSTS];
    int unsigned budget[GX_MAX_HOSTS];
    bit enable;
    longint unsigned sweep_pages;
  } setup_t;

  // HPA page of the first page of host h in the usual setup
  localparam longint unsigned HOST_HPA_PAGE = 64'h10_0000;
  localparam longint unsigned HOST_HPA_STRIDE = 64'h1_0000;
  localparam longint unsigned SWEEP_HPA_PAGE = 64'h80_0000;
  localparam int unsigned SWEEP_EXTENT = 1;

  function automatic longint unsigned host_hpa_page(int unsigned host);
    return HOST_HPA_PAGE + host * HOST_HPA_STRIDE;
  endfunction

  // Line address of line L of the host's k-th page in its first extent
  function automatic hline_t host_line(int unsigned host, longint unsigned page, int unsigned line);
    return hline_t'(((host_hpa_page(host) + page) << GX_LINE_W) + 64'(line));
  endfunction

  // Every host gets its own pool range and one extent over all of it
  function automatic setup_t default_setup(int unsigned hosts, longint unsigned pages_per_host);
    setup_t setup;
    setup.table_base = 'h100;
    setup.near_stack_base = 'h200;
    setup.far_stack_base = 'h300;
    setup.dfq_base = 'h400;
    setup.near_base = 'h1000;
    setup.far_base = 'h1000;
    setup.pool_pages = hosts * pages_per_host;
    setup.near_frames = 64;
    setup.far_frames = setup.pool_pages + 64;
    setup.class_share = 512;
    setup.epoch_log2 = 12;
    setup.credit_timeout = 0;
    setup.int_mask = 0;
    setup.enable = 1'b1;
    setup.sweep_pages = 0;
    for (int host = 0; host < GX_MAX_HOSTS; host++) begin
      bit present = host < hosts;
      setup.host_pool_base[host]  = present ? host * pages_per_host : 0;
      setup.host_pool_pages[host] = present ? pages_per_host : 0;
      for (int index = 0; index < GX_MAX_EXTENTS; index++) setup.extent[host][index] = '{0, 0, 0};
      if (present)
        setup.extent[host][0] = '{host_hpa_page(host), pages_per_host, host * pages_per_host};
      setup.weight[host] = 1;
      setup.tracker_min[host] = 0;
      setup.tracker_max[host] = 0;
      setup.line_quota[host] = 0;
      setup.mshr_quota[host] = 0;
      setup.slot_limit[host] = 0;
      setup.reserve[host] = 0;
      setup.cap[host] = present ? setup.near_frames / 64'(hosts) : 0;
      setup.budget[host] = 0;
    end
    return setup;
  endfunction

  // Give the last host a second extent of twice the remap cache in table lines, so its reads
  // can push every other line out of the cache
  function automatic setup_t add_sweep(setup_t setup, int unsigned hosts);
    int unsigned host = hosts - 1;
    setup.sweep_pages = 2 * TB_CACHE_LINES * GX_ENTRIES_PER_TLINE;
    setup.extent[host][SWEEP_EXTENT] = '{SWEEP_HPA_PAGE, setup.sweep_pages, setup.pool_pages};
    setup.host_pool_pages[host] = setup.pool_pages + setup.sweep_pages - setup.host_pool_base[host];
    setup.pool_pages += setup.sweep_pages;
    setup.far_frames += setup.sweep_pages;
    setup.class_share = 4096;
    return setup;
  endfunction

  // Let every host hold all migration slots and the near tier, except the host whose hot pages
  // the policy engine promotes, which gets room for those pages only
  function automatic setup_t slots_setup(int unsigned hosts, longint unsigned pages_per_host,
                                         int unsigned slots, int unsigned auto_host,
                                         int unsigned promotions, int unsigned epoch_log2);
    setup_t setup = default_setup(hosts, pages_per_host);
    setup.near_frames = 128;
    setup.far_frames = setup.pool_pages + setup.near_frames;
    setup.epoch_log2 = epoch_log2;
    for (int host = 0; host < hosts; host++) begin
      setup.slot_limit[host] = slots;
      setup.cap[host] = (host == auto_host) ? promotions : setup.near_frames;
    end
    setup.budget[auto_host] = promotions;
    setup.class_share = 4096;
    return setup;
  endfunction

  // Clock tick for class code, raised by the testbench at every rising edge
  event tick;

  // Cycles whose host and memory handshakes are printed, set by +trace_first and +trace_last
  longint unsigned trace_first = 1;
  longint unsigned trace_last = 0;

  function automatic bit tracing();
    return cycle >= trace_first && cycle <= trace_last;
  endfunction

  // APB transfers queued for the requester
  typedef struct {
    bit is_write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0] strobe;
  } apb_request_t;

  apb_request_t apb_requests[$];
  logic [31:0] apb_result_data[int unsigned];
  logic apb_result_error[int unsigned];
  int unsigned apb_issued;
  int unsigned apb_completed;

  // Shared handles
  localparam int unsigned STORES = 8;
  gx_tb_mem_store mem[STORES];

  class gx_tb_backdoor extends gx_ref_backdoor;
    virtual function line_t read_line(int unsigned channel, caddr_t caddr);
      return mem[channel].read_line(caddr);
    endfunction

    virtual function void write_line(int unsigned channel, caddr_t caddr, line_t data);
      mem[channel].write_line(caddr, data);
    endfunction

    // Where else a line's known bytes are, for failure reports
    virtual function string find_line(line_t data, mask_t known);
      string places = "";
      for (int channel = 0; channel < STORES; channel++) begin
        if (mem[channel] == null) continue;
        foreach (mem[channel].lines[caddr]) begin
          if (mismatch_bytes(mem[channel].lines[caddr], data, known) == '0) begin
            places = {places, $sformatf(" channel %0d line %h", channel, caddr)};
          end
        end
      end
      return (places == "") ? "nowhere" : places;
    endfunction
  endclass

  gx_tb_host_ctl host_ctl[GX_MAX_HOSTS];
  gx_tb_backdoor backdoor;
  gx_ref_model model;

  function automatic line_t random_line();
    line_t value;
    for (int word = 0; word < GX_DATA_W / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  function automatic mask_t random_partial_strobe();
    mask_t value;
    value = {$urandom(), $urandom()};
    if (value == '1) value[0] = 1'b0;
    if (value == '0) value[1] = 1'b1;
    return value;
  endfunction

endpackage
