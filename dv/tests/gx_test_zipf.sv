// Share of Zipf reads served from the near tier
//
// Every host read is counted once, when its R beat completes on a channel. A read with qos 0
// on a near channel is served from near, and one on a far channel from far. The test learns
// the page of every frame from the copies it sees (the data of a qos 1 read of a frame, written
// back by a qos 1 write to another frame), so each read is charged to its host and page. A far
// read falls in exactly one of these classes, taken in this order when its AR is accepted:
//
//   first epoch  the test has not yet seen EPOCH advance, so no histogram exists
//   moving       the policy engine has requested a promotion of the page, and the page is not
//                known to be far again: the request waits for a slot or its copy, or the read
//                was translated before the commit and reached the channel after it
//   demoted      the page is far after a committed demotion
//   not chosen   every other far read: the page was never promoted, or its promotions ended
//                without a commit
//
// Not chosen reads are further split by whether the page lies in the quota's hot set, the
// hottest pages by Zipf rank that fit the host's cap.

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
    int unsigned warm_epochs;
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
    longint unsigned quota_promotions;
    longint unsigned committed_near;
    longint unsigned committed_far;
    longint unsigned samples;
    longint unsigned wait_flights;
    longint unsigned wait_other;
  } tally_t;

  bit counting;
  longint unsigned total_near;
  longint unsigned total_far;
  tally_t tally[GX_MAX_HOSTS];
  longint unsigned rank_of_page[GX_MAX_HOSTS][];
  bit near_page[GX_MAX_HOSTS][];
  longint unsigned near_count[GX_MAX_HOSTS];
  longint unsigned near_quota_count[GX_MAX_HOSTS];
  longint unsigned quota_set;

  // Host reads by tier, and far reads by cause
  typedef enum int unsigned {
    FAR_FIRST_EPOCH,
    FAR_MOVING,
    FAR_DEMOTED,
    FAR_NOT_CHOSEN,
    FAR_CAUSES
  } far_cause_e;

  typedef enum logic [1:0] {
    PAGE_FAR,
    PAGE_MOVING,
    PAGE_NEAR,
    PAGE_DEMOTED
  } page_state_e;

  typedef struct {
    longint unsigned near;
    longint unsigned far;
    longint unsigned cause[FAR_CAUSES];
    longint unsigned not_chosen_in_quota;
  } reads_t;

  // What the AR of a host read left for its R beat
  typedef struct {
    bit valid;
    int unsigned host;
    bit near;
    far_cause_e cause;
    bit in_quota;
  } read_note_t;

  typedef struct {
    caddr_t caddr;
    bit class_traffic;
  } write_address_t;

`ifndef GX_TB_LOOPBACK
  gx_tb_copy_probe u_copy_probe ();
`endif

  bit first_epoch;
  page_state_e page_state[GX_MAX_HOSTS][];
  bit page_demoted[GX_MAX_HOSTS][];
  reads_t epoch_reads[GX_MAX_HOSTS];
  reads_t run_reads[GX_MAX_HOSTS];
  read_note_t read_notes[TB_CHANNELS][1 << GX_AXI_ID_W];
  longint frame_owner[longint unsigned];
  longint copy_owner[logic [63:0]];
  write_address_t write_addresses[TB_CHANNELS][$];
  logic [63:0] write_words[TB_CHANNELS][$];
  longint unsigned unknown_frames;
  longint unsigned unmatched_copies;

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
    value.warm_epochs = WARM_EPOCHS;
    void'($value$plusargs("zipf_hosts=%d", value.hosts));
    void'($value$plusargs("zipf_pages=%d", value.pages));
    void'($value$plusargs("zipf_rate=%d", value.rate_percent));
    void'($value$plusargs("zipf_warm_epochs=%d", value.warm_epochs));
    if (value.hosts > HOSTS) value.hosts = HOSTS;
    return value;
  endfunction

  // A cap of half the pages holds the hot set. The budget lets one epoch promote the whole hot
  // set, and the epoch is long enough for eight of them to copy it twice at one line per cycle,
  // the copy rate of two far channels at the largest class share.
  function automatic void choose_policy();
    longint unsigned copy_cycles = 2 * plan.hosts * hot_set * GX_LINES_PER_PAGE / WARM_EPOCHS;
    plan.cap = plan.pages / 2;
    quota_set = (plan.cap < plan.pages) ? plan.cap : plan.pages;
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
      page_state[host] = new[plan.pages];
      page_demoted[host] = new[plan.pages];
      near_count[host] = 0;
      near_quota_count[host] = 0;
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
          if (rank_of_page[host][page] < quota_set) tally[host].quota_promotions++;
          page_state[host][page] = PAGE_MOVING;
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
    if (tb.u_dut.u_top.u_policy.done_valid) begin
      host = tb.u_dut.u_top.u_policy.done_host;
      page = tb.u_dut.u_top.u_policy.done.page - host * plan.pages;
      if (host < plan.hosts && page < plan.pages) begin
        if (tb.u_dut.u_top.u_policy.done_committed) begin
          if (tb.u_dut.u_top.u_policy.done_tier == GX_TIER_NEAR) begin
            if (!near_page[host][page]) begin
              near_count[host]++;
              if (rank_of_page[host][page] < quota_set) near_quota_count[host]++;
            end
            near_page[host][page] = 1'b1;
            page_state[host][page] = PAGE_NEAR;
            tally[host].committed_near++;
          end else begin
            if (near_page[host][page]) begin
              near_count[host]--;
              if (rank_of_page[host][page] < quota_set) near_quota_count[host]--;
            end
            near_page[host][page] = 1'b0;
            page_state[host][page] = PAGE_DEMOTED;
            page_demoted[host][page] = 1'b1;
            tally[host].committed_far++;
          end
        end else if (tb.u_dut.u_top.u_policy.done.status == GX_MDONE_IN_PLACE) begin
          if (tb.u_dut.u_top.u_policy.done_tier == GX_TIER_NEAR) page_state[host][page] = PAGE_NEAR;
        end else if (page_state[host][page] == PAGE_MOVING) begin
          // Put a page whose promotion failed back where it was
          page_state[host][page] = page_demoted[host][page] ? PAGE_DEMOTED : PAGE_FAR;
        end
      end
    end
  end
`endif

  // Frame of a channel line, keyed by tier, or -1 outside the frames
  function automatic longint frame_key(int channel, caddr_t caddr);
    bit is_near = channel < TB_NEAR_CHANS;
    longint unsigned chans = is_near ? TB_NEAR_CHANS : TB_FAR_CHANS;
    longint unsigned index = is_near ? channel : channel - TB_NEAR_CHANS;
    longint unsigned base = is_near ? setup.near_base : setup.far_base;
    longint unsigned frames = is_near ? setup.near_frames : setup.far_frames;
    longint unsigned row = 64'(caddr) >> GX_LINE_W;
    longint unsigned frame;
    if (row < base) return -1;
    frame = (row - base) * chans + index;
    if (frame >= frames) return -1;
    return longint'({is_near, 40'(frame)});
  endfunction

  // Pool page held by a frame: the last page copied into it, else the page table-init put there
  function automatic longint frame_page(longint key);
    if (key < 0) return -1;
    if (frame_owner.exists(key)) return frame_owner[key];
    if (key < (longint'(1) << 40) && key < longint'(setup.pool_pages)) return key;
    return -1;
  endfunction

  function automatic far_cause_e far_cause(int host, longint unsigned page);
    if (first_epoch) return FAR_FIRST_EPOCH;
    case (page_state[host][page])
      PAGE_MOVING, PAGE_NEAR: return FAR_MOVING;
      PAGE_DEMOTED: return FAR_DEMOTED;
      default: return FAR_NOT_CHOSEN;
    endcase
  endfunction

  // Note a host read at its AR, and the page of a copy read by its first data word
  function automatic void take_read(int channel, gx_axi_ax_t ar);
    caddr_t caddr = caddr_t'(ar.addr >> GX_LINE_OFFSET_W);
    longint owner = frame_page(frame_key(channel, caddr));
    read_note_t entry = '{default: 0, cause: FAR_NOT_CHOSEN};
    line_t data;
    if (ar.qos != 0) begin
      if (owner >= 0) begin
        data = mem[channel].read_line(caddr);
        copy_owner[data[63:0]] = owner;
      end
      return;
    end
    entry.valid = 1'b1;
    entry.near  = channel < TB_NEAR_CHANS;
    entry.host  = GX_MAX_HOSTS;
    if (owner < 0 || longint'(owner / plan.pages) >= longint'(plan.hosts)) begin
      unknown_frames++;
    end else begin
      entry.host = owner / plan.pages;
      if (!entry.near) begin
        entry.cause = far_cause(entry.host, owner % plan.pages);
        entry.in_quota = rank_of_page[entry.host][owner%plan.pages] < quota_set;
      end
    end
    read_notes[channel][ar.id] = entry;
  endfunction

  // Count a host read when its R beat completes
  function automatic void count_read(int channel, logic [GX_AXI_ID_W-1:0] id);
    read_note_t entry = read_notes[channel][id];
    if (!entry.valid) return;
    read_notes[channel][id].valid = 1'b0;
    if (entry.near) begin
      total_near++;
      if (entry.host < GX_MAX_HOSTS) begin
        epoch_reads[entry.host].near++;
        run_reads[entry.host].near++;
      end
      return;
    end
    total_far++;
    if (entry.host >= GX_MAX_HOSTS) return;
    epoch_reads[entry.host].far++;
    epoch_reads[entry.host].cause[entry.cause]++;
    run_reads[entry.host].far++;
    run_reads[entry.host].cause[entry.cause]++;
    if (entry.cause == FAR_NOT_CHOSEN && entry.in_quota) begin
      epoch_reads[entry.host].not_chosen_in_quota++;
      run_reads[entry.host].not_chosen_in_quota++;
    end
  endfunction

  // Give a frame the page of the copy data written into it
  function automatic void land_copy(int channel, write_address_t address, logic [63:0] word);
    longint key;
    if (!address.class_traffic) return;
    key = frame_key(channel, address.caddr);
    if (key < 0) return;
    if (copy_owner.exists(word)) begin
      frame_owner[key] = copy_owner[word];
      copy_owner.delete(word);
    end else begin
      unmatched_copies++;
    end
  endfunction

  // Watch every channel's handshakes, sampled before the edge as the memory models see them
  always @(posedge tb.clk) begin
    gx_axi_req_t request;
    gx_axi_rsp_t response;
    if (counting) begin
      for (int channel = 0; channel < TB_CHANNELS; channel++) begin
        request  = tb.axi_req[channel];
        response = tb.axi_rsp[channel];
        if (request.ar_valid && response.ar_ready) take_read(channel, request.ar);
        if (request.aw_valid && response.aw_ready) begin
          write_addresses[channel].push_back(
              '{caddr_t'(request.aw.addr >> GX_LINE_OFFSET_W), request.aw.qos != 0});
        end
        if (request.w_valid && response.w_ready) write_words[channel].push_back(request.w.data[63:0]);
        while (write_addresses[channel].size() > 0 && write_words[channel].size() > 0) begin
          land_copy(channel, write_addresses[channel].pop_front(), write_words[channel].pop_front());
        end
        if (response.r_valid && request.r_ready) count_read(channel, response.r.id);
      end
    end
  end

  // Report one host's reads of the epoch, then start its counts again
  task automatic report_reads(int host, int unsigned epoch_number);
    reads_t value = epoch_reads[host];
    longint unsigned reads = value.near + value.far;
    note($sformatf(
         {
           "epoch %0d host %0d: %0d reads, %0d near (%0.1f%%), %0d far: first epoch %0d, ",
           "moving %0d, demoted %0d, not chosen %0d (%0d in the quota's hot set)"
         },
         epoch_number,
         host,
         reads,
         value.near,
         (reads == 0) ? 0.0 : 100.0 * real'(value.near) / real'(reads),
         value.far,
         value.cause[FAR_FIRST_EPOCH],
         value.cause[FAR_MOVING],
         value.cause[FAR_DEMOTED],
         value.cause[FAR_NOT_CHOSEN],
         value.not_chosen_in_quota
         ));
    note($sformatf(
         "epoch %0d host %0d: %0d of the %0d pages of the quota's hot set near, %0d promoted in the epoch",
         epoch_number,
         host,
         near_quota_count[host],
         quota_set,
         tally[host].quota_promotions
         ));
    void'(expect_true(
        value.cause[FAR_FIRST_EPOCH] + value.cause[FAR_MOVING] + value.cause[FAR_DEMOTED] +
        value.cause[FAR_NOT_CHOSEN] == value.far,
        $sformatf("epoch %0d host %0d: far read classes do not add up", epoch_number, host)));
    epoch_reads[host] = '{default: 0, cause: '{default: 0}};
  endtask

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
    longint unsigned window_start_responses;
    longint unsigned window_start_near;
    longint unsigned window_start_far;
    longint unsigned window_start_frame_reads;
    longint unsigned responses;
    longint unsigned reads;
    longint unsigned near;
    longint unsigned frame_reads;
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
    for (int host = 0; host < plan.hosts; host++) begin
      note($sformatf(
           "host %0d quota: reserve %0d, cap %0d, budget %0d an epoch, slot limit %0d, weight %0d",
           host,
           setup.reserve[host],
           setup.cap[host],
           setup.budget[host],
           setup.slot_limit[host],
           setup.weight[host]
           ));
    end
    note($sformatf(
         "initial placement: every page far in its own frame, %0d near frames free, %0d far frames",
         setup.near_frames,
         setup.far_frames
         ));
    model.keep_read_lines = 1'b0;
    tb.cycle_limit = 64'(plan.warm_epochs + plan.window_epochs + 4) << plan.epoch_log2;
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

    // Clear the counts and the frame owners
    for (int host = 0; host < GX_MAX_HOSTS; host++) begin
      tally[host] = '{default: 0, outcome: '{default: 0}};
      epoch_reads[host] = '{default: 0, cause: '{default: 0}};
      run_reads[host] = '{default: 0, cause: '{default: 0}};
    end
    for (int channel = 0; channel < TB_CHANNELS; channel++) begin
      for (int id = 0; id < (1 << GX_AXI_ID_W); id++) read_notes[channel][id].valid = 1'b0;
      write_addresses[channel].delete();
      write_words[channel].delete();
    end
    frame_owner.delete();
    copy_owner.delete();
    total_near = 0;
    total_far = 0;
    unknown_frames = 0;
    unmatched_copies = 0;
    first_epoch = 1'b1;

    // Eight epochs of warm-up, then the measured window
    feeding = 1'b1;
    counting = 1'b1;
    fork
      feeder();
    join_none
    env.reg_read(EPOCH, epoch_seen);
    start_cycle = cycle;
    while (advances < plan.warm_epochs + plan.window_epochs) begin
      env.cycles(1 << (plan.epoch_log2 - 8));
      env.reg_read(EPOCH, epoch);
      if (epoch == epoch_seen) continue;
      first_epoch = 1'b0;
      advances += (epoch - epoch_seen) & 32'h3;
      epoch_seen = epoch;
      responses = host_reads();
      frame_reads = near_reads();
      note($sformatf(
           "epoch %0d: %0d reads completed on the channels, %0d near (%0.1f%%), %0d far, %0d responses",
           advances,
           total_near + total_far,
           total_near,
           (total_near + total_far == 0) ? 0.0 :
               100.0 * real'(total_near) / real'(total_near + total_far),
           total_far,
           responses
           ));
      for (int host = 0; host < plan.hosts; host++) begin
        env.reg_read(host_status(host, HOST_NEAR_OCCUPANCY), occupancy);
        model.check_occupancy("Zipf reads", host, occupancy);
        if (host == 0) begin
          note($sformatf(
               "epoch %0d: host 0 holds %0d near pages",
               advances,
               occupancy
               ));
        end
        report_reads(host, advances);
        report_host(host, advances);
      end
      if (advances == plan.warm_epochs) begin
        window_start_responses = responses;
        window_start_near = total_near;
        window_start_far = total_far;
        window_start_frame_reads = frame_reads;
      end
    end
    feeding = 1'b0;
    wait (feeder_done);
    responses = host_reads() - window_start_responses;
    near = total_near - window_start_near;
    reads = near + total_far - window_start_far;
    frame_reads = near_reads() - window_start_frame_reads;
    share = (reads == 0) ? 0.0 : real'(near) / real'(reads);
    note($sformatf(
         "after %0d epochs: %0d of %0d reads served from near, %0.1f%% (target %0.0f%%), %0d cycles",
         plan.warm_epochs,
         near,
         reads,
         100.0 * share,
         100.0 * NEAR_TARGET,
         cycle - start_cycle
         ));
    note($sformatf(
         "in the window: %0d responses to the hosts, %0d reads of near frames of any class",
         responses,
         frame_reads
         ));
    for (int host = 0; host < plan.hosts; host++) begin
      reads_t value = run_reads[host];
      note($sformatf(
           "run host %0d: %0d near, %0d far: first epoch %0d, moving %0d, demoted %0d, not chosen %0d (%0d in the quota's hot set)",
           host,
           value.near,
           value.far,
           value.cause[FAR_FIRST_EPOCH],
           value.cause[FAR_MOVING],
           value.cause[FAR_DEMOTED],
           value.cause[FAR_NOT_CHOSEN],
           value.not_chosen_in_quota
           ));
    end
    void'(expect_true(reads > 0, "no reads in the measured window"));
    void'(expect_true(
        unknown_frames == 0,
        $sformatf("%0d host reads of frames whose page the test did not know", unknown_frames)));
    void'(expect_true(
        unmatched_copies == 0,
        $sformatf("%0d copy writes whose data no copy read had fetched", unmatched_copies)));
    // Check the target only after the warm-up that it names
    if (plan.warm_epochs >= WARM_EPOCHS) begin
      void'(expect_true(
          share >= NEAR_TARGET,
          $sformatf(
              "%0.1f%% of reads served from near after %0d epochs, target %0.0f%%",
              100.0 * share,
              plan.warm_epochs,
              100.0 * NEAR_TARGET)
      ));
    end else begin
      note($sformatf(
           "target not checked: %0d epochs of warm-up, the target needs %0d",
           plan.warm_epochs,
           WARM_EPOCHS
           ));
    end
    env.reg_write(POLICY_CTRL, 0);
    env.reg_write(SCAN_INTERVAL, 0);
    env.wait_idle(400_000, "Zipf reads");
    tb.finish_test();
  endtask

endmodule
