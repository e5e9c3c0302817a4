// Victim isolation under an aggressor

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_isolation;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam int unsigned CHANNELS = TB_CHANNELS;
  localparam int unsigned NEAR_CHANS = TB_NEAR_CHANS;
  localparam int unsigned AGGRESSOR = 0;
  localparam int unsigned BANKS = 4;
  localparam int unsigned BASELINE = 0;
  localparam int unsigned LOADED = 1;

  // A victim owns 1,024 pool pages, so its table lines start on a multiple of 64 and its
  // table lines 0 to 3 sit on banks 0 to 3. The aggressor's range is 8 times the remap cache.
  localparam longint unsigned VICTIM_PAGES = 1024;
  localparam longint unsigned AGGRESSOR_PAGES = 64'h10_0000;
  localparam int unsigned VICTIM_RATE = 50;
  localparam int unsigned AGGRESSOR_RATE = 100;
  localparam int unsigned WARMUP = 10_000;
  localparam int unsigned CI_WINDOW = 20_000;
  localparam int unsigned ENDLESS = 1_000_000_000;

  // Targets and the class rule
  localparam real BANDWIDTH_TARGET = 0.90;
  localparam real LATENCY_TARGET = 1.15;
  localparam int unsigned SHARE = 512;
  localparam int unsigned LOW_SHARE = 256;
  localparam int unsigned SHARE_WINDOW = 4096;
  localparam int unsigned CLASS_ID_FIRST = 224;
  localparam logic [3:0] CLASS_QOS = 4'd1;

  // Copies that meet the table reads at the lower share
  localparam int unsigned COMMANDS_IN_FLIGHT = 8;
  localparam longint unsigned SPARE_PAGE = 8;
  localparam int unsigned COPY_PAGES = 8;

  // Table-init and the pins run at the largest share, to keep the set-up short
  localparam int unsigned SETUP_SHARE = 4096;

  bit active;
  bit measuring;
  bit class_armed;
  longint unsigned now;

  // Pages each victim reads, and the channel of each
  longint unsigned read_pages[HOSTS][$];
  int unsigned pins[HOSTS];
  int unsigned read_channels[HOSTS][$];
  int unsigned owner[longint unsigned];

  // Counts of the current window
  longint unsigned sent_at[HOSTS][GX_TAGS];
  int unsigned sent_channel[HOSTS][GX_TAGS];
  longint unsigned victim_latency_sum[CHANNELS];
  longint unsigned victim_reads_done[CHANNELS];
  longint unsigned issue_pending[longint unsigned][$];
  longint unsigned issue_wait_sum[CHANNELS];
  longint unsigned issue_count[CHANNELS];
  longint unsigned reads_done[HOSTS];
  longint unsigned latency_sum[HOSTS];
  longint unsigned host_reads[CHANNELS][HOSTS];
  longint unsigned class_reads[CHANNELS];

  // Class transfers of the last 4,096 cycles, by channel and direction (0 read, 1 write)
  longint unsigned class_times[CHANNELS][2][$];
  int unsigned share_limit;
  int unsigned share_stage;
  int unsigned class_peak[2][CHANNELS][2];
  int unsigned class_excess[2][CHANNELS][2];
  int unsigned stage_share[2];

  // Results of the two windows
  real bandwidth[2][HOSTS];
  real latency[2][HOSTS];
  longint unsigned channel_reads[2][CHANNELS][HOSTS];
  longint unsigned window_class_reads[2][CHANNELS];
  real channel_latency[2][CHANNELS];
  real issue_wait[2][CHANNELS];

  // Read stages: request to bank grant, bank grant to translated queue, translated queue to
  // AR, AR to R, R to response, and the whole read
  localparam int unsigned EVENTS = 5;
  localparam int unsigned STAGES = EVENTS + 1;
  localparam int unsigned BINS = 1024;
  localparam int unsigned ARBITERS = BANKS + 2 * CHANNELS;
  localparam string STAGE_NAME[STAGES] = '{
      "request to bank grant",
      "bank grant to translated queue",
      "translated queue to AR",
      "AR to R",
      "R to response",
      "request to response"
  };

  longint unsigned cycle;
  int unsigned phase_now;
  longint unsigned event_at[HOSTS][GX_TAGS][EVENTS];
  bit event_seen[HOSTS][GX_TAGS][EVENTS];
  int unsigned tracker_host[CHANNELS][CLASS_ID_FIRST];
  int unsigned tracker_tag[CHANNELS][CLASS_ID_FIRST];
  bit tracker_host_read[CHANNELS][CLASS_ID_FIRST];
  int unsigned stage_bins[2][HOSTS][STAGES][BINS];
  longint unsigned stage_sum[2][HOSTS][STAGES];
  longint unsigned stage_count[2][HOSTS][STAGES];
  longint unsigned arbiter_grants[2][ARBITERS][HOSTS];
  longint unsigned upper_cycles[2][ARBITERS][HOSTS];
  longint unsigned waiting_cycles[2][ARBITERS][HOSTS];

  function automatic longint unsigned page_key(int unsigned channel, caddr_t caddr);
    return (longint'(channel) << 40) | longint'(caddr >> GX_LINE_W);
  endfunction

  // Count one AR or AW handshake
  function automatic void count_issue(int unsigned channel, int unsigned direction, gx_axi_ax_t ax);
    caddr_t caddr = caddr_t'(ax.addr >> GX_LINE_OFFSET_W);
    longint unsigned key = page_key(channel, caddr);
    if (ax.qos == CLASS_QOS) begin
      if (measuring && direction == 0) class_reads[channel]++;
      if (!class_armed) return;
      class_times[channel][direction].push_back(now);
      while (class_times[channel][direction][0] + SHARE_WINDOW <= now) begin
        void'(class_times[channel][direction].pop_front());
      end
      if (class_times[channel][direction].size() > class_peak[share_stage][channel][direction]) begin
        class_peak[share_stage][channel][direction] = class_times[channel][direction].size();
      end
      if (class_times[channel][direction].size() > share_limit) begin
        if (class_excess[share_stage][channel][direction] == 0) begin
          note($sformatf(
               "channel %0d: %0d class %s in the 4096 cycles to %0d, share %0d",
               channel,
               class_times[channel][direction].size(),
               direction == 0 ? "reads" : "writes",
               now,
               share_limit
               ));
        end
        class_excess[share_stage][channel][direction]++;
      end
      return;
    end
    if (direction == 0 && owner.exists(key)) begin
      longint unsigned line_key = (longint'(channel) << 40) | longint'(caddr);
      if (issue_pending.exists(line_key)) begin
        longint unsigned sent = issue_pending[line_key].pop_front();
        if (issue_pending[line_key].size() == 0) issue_pending.delete(line_key);
        if (measuring) begin
          issue_wait_sum[channel] += now - sent;
          issue_count[channel]++;
        end
      end
    end
    if (measuring && direction == 0) begin
      if (owner.exists(key)) host_reads[channel][owner[key]]++;
      else host_reads[channel][AGGRESSOR]++;
    end
  endfunction

  // Count cycles on the falling edge, so that every probe reads one value at the rising edge
  always @(negedge tb.clk) begin
    if (active && tb.rst_n === 1'b1) cycle++;
  end

  function automatic void stamp_request(int unsigned host, int unsigned tag);
    event_at[host][tag][0]   = cycle;
    event_seen[host][tag][0] = 1'b1;
    for (int index = 1; index < EVENTS; index++) event_seen[host][tag][index] = 1'b0;
  endfunction

  // Keep the first time of each later event of a read
  function automatic void stamp(int unsigned host, int unsigned tag, int unsigned index);
    if (host >= HOSTS || event_seen[host][tag][index]) return;
    event_at[host][tag][index]   = cycle;
    event_seen[host][tag][index] = 1'b1;
  endfunction

  function automatic void add_sample(int unsigned host, int unsigned stage, longint unsigned value);
    stage_sum[phase_now][host][stage] += value;
    stage_count[phase_now][host][stage]++;
    stage_bins[phase_now][host][stage][(value>=BINS)?BINS-1 : value]++;
  endfunction

  // Split the latency of one read into its stages
  function automatic void count_stages(int unsigned host, int unsigned tag);
    bit whole = 1'b1;
    for (int index = 0; index < EVENTS; index++) whole &= event_seen[host][tag][index];
    if (whole) begin
      for (int index = 1; index < EVENTS; index++) begin
        if (event_at[host][tag][index] < event_at[host][tag][index-1]) whole = 1'b0;
      end
    end
    if (whole) begin
      for (int index = 1; index < EVENTS; index++) begin
        add_sample(host, index - 1, event_at[host][tag][index] - event_at[host][tag][index-1]);
      end
      add_sample(host, EVENTS - 1, cycle - event_at[host][tag][EVENTS-1]);
    end
    if (event_seen[host][tag][0]) add_sample(host, STAGES - 1, cycle - event_at[host][tag][0]);
    for (int index = 0; index < EVENTS; index++) event_seen[host][tag][index] = 1'b0;
  endfunction

  function automatic int unsigned percentile(int unsigned phase, int unsigned host,
                                             int unsigned stage, real fraction);
    longint unsigned seen = 0;
    longint unsigned wanted = longint'(fraction * real'(stage_count[phase][host][stage]));
    for (int bin = 0; bin < BINS; bin++) begin
      seen += stage_bins[phase][host][stage][bin];
      if (seen > wanted) return bin;
    end
    return BINS - 1;
  endfunction

  // Count the cycles a host waits at an arbiter, and those it waits within its rate
  function automatic void count_tier(int unsigned arbiter, int unsigned host, logic waiting,
                                     logic upper);
    if (waiting !== 1'b1) return;
    waiting_cycles[phase_now][arbiter][host]++;
    if (upper === 1'b1) upper_cycles[phase_now][arbiter][host]++;
  endfunction

  // Probe the bank arbiters and the channels
`ifndef GX_TB_SMALL
`ifndef GX_TB_LOOPBACK
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_probe
    always @(posedge tb.clk) begin
      if (active && tb.rst_n === 1'b1
          && tb.u_dut.u_top.g_bank[bank].u_bank.u_queue.grant_valid === 1'b1) begin
        automatic gx_remap_pkg::gx_rop_t op = tb.u_dut.u_top.g_bank[bank].u_bank.u_queue.grant_op;
        if (op.source == gx_remap_pkg::GX_RSRC_NEW && op.kind == gx_remap_pkg::GX_ROP_READ) begin
          stamp(op.host, op.tag, 1);
        end
        if (measuring && op.host < HOSTS) arbiter_grants[phase_now][bank][op.host]++;
      end
      if (measuring && tb.rst_n === 1'b1) begin
        for (int host = 0; host < HOSTS; host++) begin
          count_tier(bank, host, tb.u_dut.u_top.g_bank[bank].u_bank.u_queue.host_request[host],
                     tb.u_dut.u_top.g_bank[bank].u_bank.u_queue.in_rate[host]);
        end
      end
    end
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_chan_probe
    always @(posedge tb.clk) begin
      if (active && tb.rst_n === 1'b1) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          if (tb.u_dut.u_top.g_chan[channel].u_chan.xq_valid[bank] === 1'b1) begin
            automatic gx_xreq_t entry = tb.u_dut.u_top.g_chan[channel].u_chan.xq[bank];
            if (entry.kind == GX_XQ_READ) stamp(entry.host, entry.tag, 2);
          end
        end
        if (tb.u_dut.u_top.g_chan[channel].u_chan.read_issue === 1'b1) begin
          automatic int unsigned tracker = tb.u_dut.u_top.g_chan[channel].u_chan.read_tracker;
          tracker_host[channel][tracker] = tb.u_dut.u_top.g_chan[channel].u_chan.read_host;
          tracker_tag[channel][tracker]  = tb.u_dut.u_top.g_chan[channel].u_chan.read_entry.tag;
          if (measuring) begin
            arbiter_grants[phase_now][BANKS+2*channel][tracker_host[channel][tracker]]++;
          end
        end
        if (measuring && tb.u_dut.u_top.g_chan[channel].u_chan.write_issue === 1'b1) begin
          arbiter_grants[phase_now][BANKS+2*channel+1][
              tb.u_dut.u_top.g_chan[channel].u_chan.write_host]++;
        end
        if (measuring) begin
          for (int host = 0; host < HOSTS; host++) begin
            count_tier(BANKS + 2 * channel, host,
                       tb.u_dut.u_top.g_chan[channel].u_chan.u_read_select.host_eligible[host],
                       tb.u_dut.u_top.g_chan[channel].u_chan.u_read_select.in_rate[host]);
            count_tier(BANKS + 2 * channel + 1, host,
                       tb.u_dut.u_top.g_chan[channel].u_chan.u_write_select.host_eligible[host],
                       tb.u_dut.u_top.g_chan[channel].u_chan.u_write_select.in_rate[host]);
          end
        end
        // Tell host reads from copies on pool trackers by their QoS
        if (tb.axi_req[channel].ar_valid === 1'b1 && tb.axi_rsp[channel].ar_ready === 1'b1
            && tb.axi_req[channel].ar.qos != CLASS_QOS) begin
          automatic int unsigned tracker = tb.axi_req[channel].ar.id;
          tracker_host_read[channel][tracker] = 1'b1;
          stamp(tracker_host[channel][tracker], tracker_tag[channel][tracker], 3);
        end
        if (tb.axi_rsp[channel].r_valid === 1'b1 && tb.axi_req[channel].r_ready === 1'b1
            && tb.axi_rsp[channel].r.id < CLASS_ID_FIRST
            && tracker_host_read[channel][tb.axi_rsp[channel].r.id]) begin
          automatic int unsigned tracker = tb.axi_rsp[channel].r.id;
          tracker_host_read[channel][tracker] = 1'b0;
          stamp(tracker_host[channel][tracker], tracker_tag[channel][tracker], 4);
        end
      end
    end
  end
`endif
`endif

  // Sample the ports as the block does, at every rising edge
  always @(posedge tb.clk) begin
    if (active && tb.rst_n === 1'b1) begin
      now++;
      for (int host = 0; host < HOSTS; host++) begin
        if (tb.host_req_valid[host] === 1'b1) begin
          automatic location_t where;
          sent_at[host][tb.host_req[host].tag] = now;
          stamp_request(host, tb.host_req[host].tag);
          void'(model.locate(host, tb.host_req[host].line_addr, where));
          sent_channel[host][tb.host_req[host].tag] = where.channel;
          if (host != AGGRESSOR) begin
            issue_pending[(longint'(where.channel)<<40)|longint'(where.caddr)].push_back(now);
          end
        end
        if (tb.host_rsp_valid[host] === 1'b1 && measuring && tb.host_rsp[host].op == GX_OP_READ)
        begin
          automatic int unsigned tag = tb.host_rsp[host].tag;
          reads_done[host]++;
          latency_sum[host] += now - sent_at[host][tag];
          count_stages(host, tag);
          if (host != AGGRESSOR) begin
            victim_reads_done[sent_channel[host][tag]]++;
            victim_latency_sum[sent_channel[host][tag]] += now - sent_at[host][tag];
          end
        end
      end
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (tb.axi_req[channel].ar_valid === 1'b1 && tb.axi_rsp[channel].ar_ready === 1'b1) begin
          count_issue(channel, 0, tb.axi_req[channel].ar);
        end
        if (tb.axi_req[channel].aw_valid === 1'b1 && tb.axi_rsp[channel].aw_ready === 1'b1) begin
          count_issue(channel, 1, tb.axi_req[channel].aw);
        end
      end
    end
  end

  function automatic setup_t isolation_setup();
    setup_t setup = default_setup(HOSTS, VICTIM_PAGES);
    longint unsigned base = HOSTS * VICTIM_PAGES;

    // Give the aggressor its large range above the victims
    setup.host_pool_base[AGGRESSOR] = base;
    setup.host_pool_pages[AGGRESSOR] = AGGRESSOR_PAGES;
    setup.extent[AGGRESSOR][0] = '{host_hpa_page(AGGRESSOR), AGGRESSOR_PAGES, base};
    setup.pool_pages = base + AGGRESSOR_PAGES;
    setup.far_frames = setup.pool_pages + 64;

    // Move the table and list regions apart, as the larger pool needs
    setup.table_base = 'h1000;
    setup.near_stack_base = 'h2000;
    setup.far_stack_base = 'h3000;
    setup.dfq_base = 'h4000;
    setup.near_base = 'h8000;
    setup.class_share = SETUP_SHARE;
    return setup;
  endfunction

  // Pin one page of a victim to near and return its channel
  task automatic pin_near(int unsigned host, longint unsigned page, output int channel);
    cpl_status_e status;
    channel = -1;
    env.command(OP_PIN, env.pool_page(host, page), 0, GX_TIER_NEAR, 0, 0, 0, status);
    if (!expect_true(
            status == CPL_DONE,
            $sformatf(
                "PIN of host %0d page %0d completed %s", host, page, status.name())
        )) begin
      return;
    end
    pins[host]++;
    env.learn_frame(host, page, GX_TIER_NEAR);
    channel = int'(model.frame_line(model.place_of(env.pool_page(host, page)), 0).channel);
  endtask

  // Give each victim eight pages, two per bank and two per channel
  task automatic place_victims();
    for (int unsigned host = 0; host < HOSTS; host++) begin
      int unsigned count[CHANNELS];
      int channel;
      if (host == AGGRESSOR) continue;
      for (int index = 0; index < CHANNELS; index++) count[index] = 0;

      // Pin one page of each bank to near
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        longint unsigned page = bank * GX_ENTRIES_PER_TLINE + 2;
        pin_near(host, page, channel);
        if (channel < 0) return;
        read_pages[host].push_back(page);
        read_channels[host].push_back(channel);
        count[channel]++;
      end

      // Pin more pages until the near pages are even between the near channels
      for (int attempt = 0; attempt < 4 && count[0] != count[1]; attempt++) begin
        int unsigned heavy = (count[0] > count[1]) ? 0 : 1;
        int slot = -1;
        longint unsigned page;
        for (int index = 0; index < read_channels[host].size(); index++) begin
          if (read_channels[host][index] == heavy) slot = index;
        end
        page = (read_pages[host][slot] / GX_ENTRIES_PER_TLINE) * GX_ENTRIES_PER_TLINE + 3 + attempt;
        pin_near(host, page, channel);
        if (channel < 0) return;
        if (channel != heavy) begin
          read_pages[host][slot] = page;
          read_channels[host][slot] = channel;
          count[heavy]--;
          count[channel]++;
        end
      end
      if (!expect_true(
              count[0] == count[1],
              $sformatf(
                  "host %0d: near pages split %0d and %0d between the channels",
                  host,
                  count[0],
                  count[1])
          )) begin
        return;
      end

      // Take one far page of each bank, alternating between the far channels
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        longint unsigned page = bank * GX_ENTRIES_PER_TLINE + (bank % 2);
        read_pages[host].push_back(page);
        read_channels[host].push_back(model.frame_line(model.place_of(env.pool_page(host, page)), 0
                                      ).channel);
      end

      for (int index = 0; index < read_pages[host].size(); index++) begin
        location_t where = model.frame_line(
            model.place_of(env.pool_page(host, read_pages[host][index])), 0
        );
        owner[page_key(where.channel, where.caddr)] = host;
        host_ctl[host].add_region(host_line(host, read_pages[host][index], 0), GX_LINES_PER_PAGE);
      end
      note($sformatf(
           "host %0d reads pages %p on channels %p", host, read_pages[host], read_channels[host]));
    end
  endtask

  // Change the share and check the new one once a whole window has passed. The limiter's
  // history across the change is not specified.
  task automatic program_share(int unsigned stage, int unsigned share);
    class_armed = 1'b0;
    env.reg_write(CLASS_SHARE, share);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int direction = 0; direction < 2; direction++) class_times[channel][direction].delete();
    end
    env.cycles(SHARE_WINDOW);
    share_limit = share;
    share_stage = stage;
    stage_share[stage] = share;
    class_armed = 1'b1;
    note($sformatf("class share %0d checked from here", share));
  endtask

  // Pin spare pages of the victims, eight commands at a time and half from each far channel,
  // so that copies and the aggressor's table reads compete for the class share
  task automatic copy_burst(setup_t setup);
    int unsigned ids[$];
    cpl_status_e status;
    note("copies start");
    for (int unsigned count = 0; count < COPY_PAGES; count++) begin
      int unsigned host = (AGGRESSOR + 1 + count % (HOSTS - 1)) % HOSTS;
      longint unsigned page = (count % BANKS) * GX_ENTRIES_PER_TLINE + SPARE_PAGE + (count % 2);
      int unsigned id;
      if (!expect_true(
              pins[host] < setup.cap[host], $sformatf("host %0d has no near room", host)
          )) begin
        continue;
      end
      if (ids.size() == COMMANDS_IN_FLIGHT) begin
        env.wait_completion(ids.pop_front(), 400_000, status);
        void'(expect_true(status == CPL_DONE, $sformatf("PIN completed %s", status.name())));
      end
      id = env.take_command_id();
      env.push_command(OP_PIN, env.pool_page(host, page), 0, GX_TIER_NEAR, 0, 0, 0, id);
      ids.push_back(id);
      pins[host]++;
    end
    while (ids.size() > 0) begin
      env.wait_completion(ids.pop_front(), 400_000, status);
      void'(expect_true(status == CPL_DONE, $sformatf("PIN completed %s", status.name())));
    end
    note("copies done");
  endtask

  function automatic void clear_counts();
    for (int host = 0; host < HOSTS; host++) begin
      reads_done[host]  = 0;
      latency_sum[host] = 0;
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      class_reads[channel] = 0;
      victim_latency_sum[channel] = 0;
      victim_reads_done[channel] = 0;
      issue_wait_sum[channel] = 0;
      issue_count[channel] = 0;
      for (int host = 0; host < HOSTS; host++) host_reads[channel][host] = 0;
    end
  endfunction

  // Count one window and keep its figures
  task automatic measure(int unsigned phase, int unsigned window);
    clear_counts();
    phase_now = phase;
    note($sformatf("window of %0d cycles starts", window));
    measuring = 1'b1;
    env.cycles(window);
    measuring = 1'b0;
    for (int host = 0; host < HOSTS; host++) begin
      bandwidth[phase][host] = real'(reads_done[host]) / real'(window);
      latency[phase][host] = (reads_done[host] == 0) ? 0.0 :
          real'(latency_sum[host]) / real'(reads_done[host]);
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      window_class_reads[phase][channel] = class_reads[channel];
      channel_latency[phase][channel] = (victim_reads_done[channel] == 0) ? 0.0 :
          real'(victim_latency_sum[channel]) / real'(victim_reads_done[channel]);
      issue_wait[phase][channel] = (issue_count[channel] == 0) ? 0.0 :
          real'(issue_wait_sum[channel]) / real'(issue_count[channel]);
      for (int host = 0; host < HOSTS; host++) begin
        channel_reads[phase][channel][host] = host_reads[channel][host];
      end
    end
    note("window ends");
  endtask

  // Demand of a victim on one channel, in reads per cycle
  function automatic real channel_demand(int unsigned host, int unsigned channel);
    int unsigned pages = 0;
    for (int index = 0; index < read_channels[host].size(); index++) begin
      if (read_channels[host][index] == channel) pages++;
    end
    return real'(VICTIM_RATE) / 100.0 * real'(pages) / real'(read_pages[host].size());
  endfunction

  // Print every figure with its target, and check it
  task automatic report(int unsigned window);
    real demand = real'(VICTIM_RATE) / 100.0;
    note($sformatf(
         "aggressor: %0.3f reads per cycle delivered, demand %0.3f",
         bandwidth[LOADED][AGGRESSOR],
         real'(AGGRESSOR_RATE) / 100.0
         ));
    for (int unsigned host = 0; host < HOSTS; host++) begin
      real share_base;
      real share_loaded;
      real growth;
      if (host == AGGRESSOR) continue;
      share_base = bandwidth[BASELINE][host] / demand;
      share_loaded = bandwidth[LOADED][host] / demand;
      growth = (latency[BASELINE][host] > 0.0) ? latency[LOADED][host] / latency[BASELINE][host] :
          0.0;
      note($sformatf(
           "victim %0d: bandwidth %0.3f of demand %0.3f (%0.1f%%, target at least %0.0f%%), %0.1f%% without the aggressor",
           host,
           bandwidth[LOADED][host],
           demand,
           100.0 * share_loaded,
           100.0 * BANDWIDTH_TARGET,
           100.0 * share_base
           ));
      note($sformatf(
           "victim %0d: mean read latency %0.1f cycles, %0.1f without the aggressor (change %0.1f%%, target at most %0.0f%%)",
           host,
           latency[LOADED][host],
           latency[BASELINE][host],
           100.0 * (growth - 1.0),
           100.0 * (LATENCY_TARGET - 1.0)
           ));
      void'(expect_true(
          share_base >= BANDWIDTH_TARGET,
          $sformatf(
              "victim %0d without the aggressor: %0.1f%% of its demand", host, 100.0 * share_base)
      ));
      void'(expect_true(
          share_loaded >= BANDWIDTH_TARGET,
          $sformatf(
              "victim %0d with the aggressor: %0.1f%% of its demand, target %0.0f%%",
              host,
              100.0 * share_loaded,
              100.0 * BANDWIDTH_TARGET)
      ));
      void'(expect_true(
          growth > 0.0 && growth <= LATENCY_TARGET,
          $sformatf(
              "victim %0d: mean read latency %0.1f cycles against %0.1f without the aggressor, target at most %0.0f%% more",
              host,
              latency[LOADED][host],
              latency[BASELINE][host],
              100.0 * (LATENCY_TARGET - 1.0))
      ));
    end

    // Near channels: the aggressor's table reads must leave each victim its demand
    for (int unsigned channel = 0; channel < NEAR_CHANS; channel++) begin
      real worst = 1.0;
      for (int unsigned host = 0; host < HOSTS; host++) begin
        real wanted;
        real got;
        if (host == AGGRESSOR) continue;
        wanted = channel_demand(host, channel);
        got = real'(channel_reads[LOADED][channel][host]) / real'(window);
        if (got < worst * wanted) worst = got / wanted;
        void'(expect_true(
            got >= BANDWIDTH_TARGET * wanted,
            $sformatf(
                "near channel %0d: victim %0d issued %0.4f reads per cycle with the aggressor, demand %0.4f",
                channel,
                host,
                got,
                wanted)
        ));
      end
      note($sformatf(
           "near channel %0d: every victim issued at least %0.1f%% of its demand there with the aggressor (target %0.0f%%)",
           channel,
           100.0 * worst,
           100.0 * BANDWIDTH_TARGET
           ));
      void'(expect_true(
          window_class_reads[LOADED][channel] > 0,
          $sformatf(
              "near channel %0d: the aggressor caused no table reads", channel)
      ));
    end

    // Where the victims' latency goes
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      real victim_rate[2];
      for (int phase = 0; phase < 2; phase++) begin
        victim_rate[phase] = 0.0;
        for (int unsigned host = 0; host < HOSTS; host++) begin
          if (host != AGGRESSOR) victim_rate[phase] += real'(channel_reads[phase][channel][host]);
        end
        victim_rate[phase] /= real'(window);
      end
      note($sformatf(
           "channel %0d: victims %0.3f, aggressor %0.3f, table %0.3f reads per cycle (share %0.3f), victim mean read latency %0.1f cycles of which %0.1f to AR (%0.3f, %0.1f and %0.1f without the aggressor)",
           channel,
           victim_rate[LOADED],
           real'(channel_reads[LOADED][channel][AGGRESSOR]) / real'(window),
           real'(window_class_reads[LOADED][channel]) / real'(window),
           real'(SHARE) / real'(SHARE_WINDOW),
           channel_latency[LOADED][channel],
           issue_wait[LOADED][channel],
           victim_rate[BASELINE],
           channel_latency[BASELINE][channel],
           issue_wait[BASELINE][channel]
           ));
    end

    report_stages();

    // Class transfers in any 4,096-cycle window, at each share
    for (int unsigned channel = 0; channel < NEAR_CHANS; channel++) begin
      void'(expect_true(class_peak[1][channel][1] > 0,
                        $sformatf("near channel %0d: no copy writes seen", channel)));
    end
    for (int stage = 0; stage < 2; stage++) begin
      for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
        for (int direction = 0; direction < 2; direction++) begin
          note($sformatf(
               "channel %0d: at most %0d class %s in any 4096-cycle window, share %0d%s",
               channel,
               class_peak[stage][channel][direction],
               direction == 0 ? "reads" : "writes",
               stage_share[stage],
               class_excess[stage][channel][direction] > 0 ? $sformatf(
                   ", over it %0d times", class_excess[stage][channel][direction]
               ) : ""
               ));
          void'(expect_true(
              class_excess[stage][channel][direction] == 0,
              $sformatf(
                  "channel %0d: class %s over the share of %0d",
                  channel,
                  direction == 0 ? "reads" : "writes",
                  stage_share[stage])
          ));
        end
      end
    end
  endtask

  // Print the stage latencies and the grants of every arbiter
  function automatic void report_stages();
    for (int phase = 0; phase < 2; phase++) begin
      string label = (phase == BASELINE) ? "without the aggressor" : "with the aggressor";
      for (int unsigned host = 0; host < HOSTS; host++) begin
        string line = $sformatf(
            "%s host %0d%s:", label, host, host == AGGRESSOR ? " (aggressor)" : ""
        );
        for (int stage = 0; stage < STAGES; stage++) begin
          real mean = (stage_count[phase][host][stage] == 0) ? 0.0 :
              real'(stage_sum[phase][host][stage]) / real'(stage_count[phase][host][stage]);
          line = {
            line,
            $sformatf(
                " %s mean %0.1f p99 %0d;",
                STAGE_NAME[stage],
                mean,
                percentile(
                    phase, host, stage, 0.99
                )
            )
          };
        end
        note(line);
      end
      for (int arbiter = 0; arbiter < ARBITERS; arbiter++) begin
        string line;
        if (arbiter < BANKS) line = $sformatf("%s bank %0d grants by host:", label, arbiter);
        else begin
          line = $sformatf(
              "%s channel %0d %s grants by host:",
              label,
              (arbiter - BANKS) / 2,
              ((arbiter - BANKS) % 2 == 0) ? "read" : "write"
          );
        end
        for (int unsigned host = 0; host < HOSTS; host++) begin
          line = {line, $sformatf(" %0d", arbiter_grants[phase][arbiter][host])};
        end
        line = {line, ", waiting cycles within rate by host:"};
        for (int unsigned host = 0; host < HOSTS; host++) begin
          line = {
            line,
            (waiting_cycles[phase][arbiter][host] == 0) ? " -" : $sformatf(
                " %0.0f%%",
                100.0 * real'(upper_cycles[phase][arbiter][host])
                  / real'(waiting_cycles[phase][arbiter][host])
            )
          };
        end
        note(line);
      end
    end
  endfunction

  task automatic run();
    setup_t setup;
    int unsigned window = CI_WINDOW;
    int unsigned rate_value;
    active = 1'b1;
    void'($value$plusargs("window=%d", window));
    env.cycles(1);
    if (!expect_true(
            HOSTS == 8 && NEAR_CHANS == 2, "the isolation test needs the large build"
        )) begin
      tb.finish_test();
      return;
    end
    setup = isolation_setup();
    tb.reset_block();
    env.configure(setup);
    if ($value$plusargs("rate_burst=%d", rate_value)) env.reg_write(RATE_BURST, rate_value);
    if ($value$plusargs("rate_window=%d", rate_value)) env.reg_write(RATE_WINDOW, rate_value);

    // Place the victims' pages, then return to the default share
    place_victims();
    for (int host = 0; host < HOSTS; host++) begin
      if (host != AGGRESSOR && read_pages[host].size() != 2 * CHANNELS) begin
        tb.finish_test();
        return;
      end
    end
    env.wait_idle(20_000, "set-up");
    program_share(0, SHARE);

    // Measure the victims alone
    note("victims start");
    for (int host = 0; host < HOSTS; host++) begin
      if (host != AGGRESSOR) host_ctl[host].start_random(ENDLESS, VICTIM_RATE, 100);
    end
    env.cycles(WARMUP);
    measure(BASELINE, window);

    // Measure them again with the aggressor
    note("aggressor starts");
    host_ctl[AGGRESSOR].add_region(host_line(AGGRESSOR, 0, 0), AGGRESSOR_PAGES * GX_LINES_PER_PAGE);
    host_ctl[AGGRESSOR].start_random(ENDLESS, AGGRESSOR_RATE, 100);
    env.cycles(WARMUP);
    measure(LOADED, window);

    // Add copies at a share that the aggressor's table reads alone would exceed
    program_share(1, LOW_SHARE);
    copy_burst(setup);
    env.cycles(SHARE_WINDOW);

    // Stop and drain
    for (int host = 0; host < HOSTS; host++) host_ctl[host].random_left = 0;
    env.wait_idle(100_000, "drain");
    class_armed = 1'b0;
    report(window);
    env.check_quiescent("end of test", 1'b0);
    tb.finish_test();
  endtask

endmodule
