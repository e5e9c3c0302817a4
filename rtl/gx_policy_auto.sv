// Automatic promotion and demotion

module gx_policy_auto
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    input gx_regs_t regs,
    input logic epoch_advance,
    input logic init_start,

    // Accounting of the policy engine
    input logic [GX_COUNT_W-1:0] occupancy[CFG.hosts],
    input logic [GX_COUNT_W-1:0] reservation[CFG.hosts],
    input logic [GX_COUNT_W-1:0] cap[CFG.hosts],
    input logic [GX_COUNT_W-1:0] headroom[CFG.hosts],
    input logic [$clog2(CFG.slots+1)-1:0] pending_near[CFG.hosts],
    input logic [$clog2(CFG.slots+1)-1:0] pending_far[CFG.hosts],
    input logic [15:0] budget_left[CFG.hosts],
    input logic change,

    // Pins and migrations in flight, and pages entering the flight table
    input logic [CFG.pin_entries-1:0] pin_valid,
    input logic [GX_POOL_PAGE_W-1:0] pin_page[CFG.pin_entries],
    input logic [CFG.slots-1:0] flight_valid,
    input logic [GX_POOL_PAGE_W-1:0] flight_page[CFG.slots],
    input logic insert_valid,
    input logic [GX_POOL_PAGE_W-1:0] insert_page,

    // Migration requests, taken by the policy engine in the same cycle
    input  logic     issue_possible,
    input  logic     issue_allowed,
    output logic     issue_valid,
    output gx_mreq_t issue,
    output logic     issue_budget,

    // Hot candidates
    output logic cand_read_valid,
    output logic [GX_HOST_W-1:0] cand_read_host,
    output logic [5:0] cand_read_index,
    input logic cand_data_valid,
    input logic [GX_HOST_W-1:0] cand_data_host,
    input logic [5:0] cand_data_index,
    input gx_hot_entry_t cand_data,
    input logic [CFG.hosts-1:0][GX_HIST_BINS-1:0][GX_HIST_W-1:0] hist,

    // Cold candidates
    input  logic           [CFG.hosts-1:0] cold_valid,
    input  gx_cold_entry_t [CFG.hosts-1:0] cold_head,
    output logic           [CFG.hosts-1:0] cold_take,

    // Status
    output logic [4:0] host_threshold[CFG.hosts]
);

  // Sizes
  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned PINS = CFG.pin_entries;
  localparam int unsigned CANDIDATES = CFG.candidates;
  localparam int unsigned HOST_INDEX_W = gx_log2(HOSTS);
  localparam int unsigned BIN_W = 5;
  localparam int unsigned PERIOD_LOG2_MAX = 26;

  // The elapsed time saturates past 2^(P+16) cycles, where no estimate
  // qualifies at any threshold.
  localparam int unsigned ELAPSED_W = PERIOD_LOG2_MAX + GX_SKETCH_W + 1;
  localparam int unsigned SCALED_W = ELAPSED_W + GX_HIST_BINS - 1;
  localparam int unsigned NEED_W = GX_SKETCH_W + 1;
  localparam logic [HOST_INDEX_W-1:0] LAST_HOST = HOST_INDEX_W'(HOSTS - 1);
  localparam logic [5:0] LAST_CANDIDATE = 6'(CANDIDATES - 1);
  localparam logic [BIN_W-1:0] NO_THRESHOLD = BIN_W'(GX_HIST_BINS);

  typedef enum logic [1:0] {
    KIND_HOT,
    KIND_CAP,
    KIND_SWAP
  } kind_e;

  // Host flags
  logic [HOSTS-1:0] over_cap;
  logic [HOSTS-1:0] above_reserve;
  logic [HOSTS-1:0] at_cap;
  logic [HOSTS-1:0] budget_one;
  logic [HOSTS-1:0] budget_two;
  logic [HOSTS-1:0] slot_room;
  logic [HOSTS-1:0] covering;
  logic settled;

  // Epoch timer and thresholds
  logic [4:0] period_log2;
  logic [SCALED_W-1:0] fraction_mask;
  logic [ELAPSED_W-1:0] elapsed_floor;
  logic [BIN_W-1:0] threshold[HOSTS];
  logic threshold_busy;

  // Walk and takes
  logic [HOST_INDEX_W-1:0] walk_host;
  logic [5:0] walk_index;
  logic walk_go;
  logic take_busy;
  logic [HOSTS-1:0] cap_request;
  logic [HOST_INDEX_W-1:0] cap_host;
  logic cap_any;
  logic cap_go;
  logic swap_go;
  logic [HOSTS-1:0] swap_needed;
  logic take_go;
  logic [HOST_INDEX_W-1:0] take_host;
  logic swap_pending;
  logic [HOST_INDEX_W-1:0] swap_host;
  logic [BIN_W-1:0] read_threshold;

  // Stage 1: read issued, scaled elapsed time
  logic s1_valid;
  kind_e s1_kind;
  logic [HOST_INDEX_W-1:0] s1_host;
  logic [5:0] s1_index;
  logic [GX_POOL_PAGE_W-1:0] s1_page;
  logic [SCALED_W-1:0] s1_scaled;
  logic s1_unreachable;

  // Stage 2: candidate data, compares
  logic s2_valid;
  kind_e s2_kind;
  logic [HOST_INDEX_W-1:0] s2_host;
  logic [5:0] s2_index;
  logic [GX_POOL_PAGE_W-1:0] s2_take_page;
  logic [NEED_W-1:0] s2_need;
  logic s2_round_up;
  logic [GX_POOL_PAGE_W-1:0] s2_page;
  logic [GX_SKETCH_W-1:0] s2_count;
  logic s2_qualifies;
  logic [NEED_W-1:0] need;
  logic round_up;

  // Stage 3: match vectors
  logic s3_valid;
  kind_e s3_kind;
  logic [HOST_INDEX_W-1:0] s3_host;
  logic [GX_POOL_PAGE_W-1:0] s3_page;
  logic [GX_SKETCH_W-1:0] s3_count;
  logic s3_qualifies;
  logic s3_inserted;
  logic [PINS-1:0] s3_pin_match;
  logic [SLOTS-1:0] s3_flight_match;
  logic s3_blocked;

  // Stage 4: hot candidate against the host's best
  logic s4_valid;
  logic [HOST_INDEX_W-1:0] s4_host;
  logic [GX_POOL_PAGE_W-1:0] s4_page;
  logic [GX_SKETCH_W-1:0] s4_count;
  logic s4_qualifies;
  logic s4_blocked;
  logic s4_entering;
  logic s4_usable;

  // Best qualifying candidate of each host, and the pick among hosts
  logic [HOSTS-1:0] best_valid;
  logic [GX_POOL_PAGE_W-1:0] best_page[HOSTS];
  logic [GX_SKETCH_W-1:0] best_count[HOSTS];
  logic [HOSTS-1:0] best_load;
  logic [HOSTS-1:0] best_keep;
  logic [HOSTS-1:0] best_drop;
  logic [GX_SKETCH_W-1:0] s2_best_count;
  logic s2_hot;
  logic s2_best_same;
  logic s2_best_meets;
  logic [HOSTS-1:0] promote_room;
  logic [HOSTS-1:0] headroom_two;
  logic [HOSTS-1:0] swap_room;
  logic [HOSTS-1:0] pick_request;
  logic [HOST_INDEX_W-1:0] grant_host;
  logic grant_valid;
  logic [HOST_INDEX_W-1:0] pick_host;
  logic pick_valid;
  logic hot_ready;
  logic promote_go;
  logic swap_start;

  // Taken cold candidate waiting for its demotion
  logic hold_valid;
  kind_e hold_kind;
  logic [HOST_INDEX_W-1:0] hold_host;
  logic [GX_POOL_PAGE_W-1:0] hold_page;
  logic hold_blocked;
  logic hold_needed;
  logic hold_go;
  logic hold_drop;

  // Flag each host's position against its quota
  gx_policy_flags #(
      .CFG(CFG)
  ) u_flags (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .occupancy(occupancy),
      .reservation(reservation),
      .cap(cap),
      .pending_near(pending_near),
      .pending_far(pending_far),
      .budget_left(budget_left),
      .change(change),
      .over_cap(over_cap),
      .above_reserve(above_reserve),
      .at_cap(at_cap),
      .budget_one(budget_one),
      .budget_two(budget_two),
      .slot_room(slot_room),
      .covering(covering),
      .settled(settled)
  );

  // Derive the thresholds from the finished histograms
  gx_policy_threshold #(
      .CFG(CFG)
  ) u_threshold (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .epoch_advance(epoch_advance),
      .hist(hist),
      .headroom(headroom),
      .period_log2(period_log2),
      .fraction_mask(fraction_mask),
      .elapsed_floor(elapsed_floor),
      .threshold(threshold),
      .threshold_busy(threshold_busy)
  );

  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      host_threshold[host] = threshold[host];
    end
  end

  // Choose a take or a candidate read
  // Cap demotions take a cold candidate before a swap does, and either one
  // takes the cycle of a candidate read so that it shares the compare stage.
  assign take_busy = (s1_valid && s1_kind != KIND_HOT) || (s2_valid && s2_kind != KIND_HOT) ||
      (s3_valid && s3_kind != KIND_HOT) || hold_valid;

  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      cap_request[host] = over_cap[host] && above_reserve[host] && slot_room[host] &&
          cold_valid[host];
    end
  end

  gx_rr_arb #(
      .N(HOSTS)
  ) u_cap_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(cap_request),
      .advance(cap_go),
      // verilator lint_off PINCONNECTEMPTY
      .grant(),
      // verilator lint_on PINCONNECTEMPTY
      .grant_index(cap_host),
      .grant_valid(cap_any)
  );

  // A swap takes its page only while the host still needs it
  // The host must also still keep the page that the swap makes room for. It
  // can lose it to a command, to the rising bound or to an epoch advance while
  // the take or the demotion waits, and the demotion would then spend budget
  // with no promotion after it.
  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      swap_needed[host] = regs.swap_enable && at_cap[host] && budget_two[host] &&
          above_reserve[host] && best_valid[host];
    end
  end

  assign cap_go = cap_any && !take_busy && settled && issue_possible && !init_start;
  assign swap_go = swap_pending && cold_valid[swap_host] && swap_needed[swap_host] && !cap_any &&
      !take_busy && settled && issue_possible && !init_start;
  assign take_go = cap_go || swap_go;
  assign take_host = cap_go ? cap_host : swap_host;
  assign walk_go = regs.promote_enable && !threshold_busy && !take_go;

  always_comb begin
    cold_take = '0;
    if (take_go) begin
      cold_take[take_host] = 1'b1;
    end
  end

  assign cand_read_valid = walk_go;
  assign cand_read_host  = GX_HOST_W'(walk_host);
  assign cand_read_index = walk_index;

  // Visit the hosts in turn, one candidate each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_host  <= '0;
      walk_index <= '0;
    end else if (walk_go) begin
      walk_host <= (walk_host == LAST_HOST) ? '0 : walk_host + HOST_INDEX_W'(1);
      if (walk_host == LAST_HOST) begin
        walk_index <= (walk_index == LAST_CANDIDATE) ? '0 : walk_index + 6'd1;
      end
    end
  end

  // Keep one swap waiting for its take
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_pending <= 1'b0;
      swap_host <= '0;
    end else if (init_start || swap_go || (swap_pending && !cold_valid[swap_host]) ||
                 (swap_pending && settled && !swap_needed[swap_host])) begin
      swap_pending <= 1'b0;
    end else if (swap_start) begin
      swap_pending <= 1'b1;
      swap_host <= pick_host;
    end
  end

  // Stage 1: scale the elapsed time by 2^T
  assign read_threshold = threshold[walk_host];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_kind  <= KIND_HOT;
    end else begin
      s1_valid <= walk_go || take_go;
      s1_kind  <= cap_go ? KIND_CAP : swap_go ? KIND_SWAP : KIND_HOT;
    end
  end

  always_ff @(posedge clk) begin
    s1_host <= take_go ? take_host : walk_host;
    s1_index <= walk_index;
    s1_page <= cold_head[take_host].page;
    s1_scaled <= SCALED_W'(elapsed_floor) << read_threshold[3:0];
    s1_unreachable <= read_threshold[4];
  end

  // Stage 2: divide by the period
  // e * 2^P >= 2^T * t' holds exactly when e >= q, or e > q where the
  // division leaves a remainder, for q = floor(2^T * t' / 2^P). The bound
  // saturates above the largest count.
  always_comb begin
    logic [SCALED_W-1:0] quotient;
    quotient = s1_scaled >> period_log2;
    round_up = (s1_scaled & fraction_mask) != '0;
    if (s1_unreachable || quotient >= SCALED_W'({NEED_W{1'b1}})) begin
      need = '1;
    end else begin
      need = NEED_W'(quotient);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_kind  <= KIND_HOT;
    end else begin
      s2_valid <= s1_valid;
      s2_kind  <= s1_kind;
    end
  end

  always_ff @(posedge clk) begin
    s2_host <= s1_host;
    s2_index <= s1_index;
    s2_take_page <= s1_page;
    s2_need <= need;
    s2_round_up <= round_up;
  end

  // Stage 3: compare the page with the pins and the flights
  assign s2_page = (s2_kind == KIND_HOT) ? cand_data.page : s2_take_page;
  assign s2_count = cand_data.count;

  // Check the held best of the host against the same bound
  // The bound rises through the epoch, so a held page must keep up with it. A
  // read of the held page itself brings its latest estimate.
  assign s2_hot = s2_valid && s2_kind == KIND_HOT;
  assign s2_best_count = best_count[s2_host];
  assign s2_best_same = cand_data.valid && best_page[s2_host] == cand_data.page;
  assign s2_best_meets = s2_best_same ? s2_qualifies : s2_round_up ?
      NEED_W'(s2_best_count) > s2_need : NEED_W'(s2_best_count) >= s2_need;
  assign s2_qualifies = cand_data.valid && (s2_round_up ? NEED_W'(cand_data.count) > s2_need :
      NEED_W'(cand_data.count) >= s2_need);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_kind  <= KIND_HOT;
    end else begin
      s3_valid <= s2_valid && !init_start;
      s3_kind  <= s2_kind;
    end
  end

  always_ff @(posedge clk) begin
    s3_host <= s2_host;
    s3_page <= s2_page;
    s3_count <= s2_count;
    s3_qualifies <= s2_qualifies;
    s3_inserted <= insert_valid && insert_page == s2_page;
    for (int pin = 0; pin < PINS; pin++) begin
      s3_pin_match[pin] <= pin_valid[pin] && pin_page[pin] == s2_page;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      s3_flight_match[slot] <= flight_valid[slot] && flight_page[slot] == s2_page;
    end
  end

  // A page that enters the flight table after its compare is caught here
  // A page whose move has just ended is no longer in the flight table, and
  // the tracker hides it from the candidate reads from then on.
  assign s3_blocked = s3_inserted || s3_pin_match != '0 || s3_flight_match != '0 ||
      (insert_valid && insert_page == s3_page);

  // Stage 4: hot candidate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid && s3_kind == KIND_HOT && !init_start;
    end
  end

  always_ff @(posedge clk) begin
    s4_host <= s3_host;
    s4_page <= s3_page;
    s4_count <= s3_count;
    s4_qualifies <= s3_qualifies;
    s4_blocked <= s3_blocked;
  end

  // A page entering the flight table in this cycle is caught here
  assign s4_entering = insert_valid && insert_page == s4_page;
  assign s4_usable   = s4_valid && s4_qualifies && !s4_blocked && !s4_entering;

  // Keep the hottest qualifying candidate of each host
  // A promotion waits for the request port, which opens about once per copy
  // while the flight table is full. Holding the best candidate seen since the
  // last promotion, instead of taking whichever candidate the walk reaches
  // when the port opens, promotes the hottest pages first. The walk refreshes
  // the held page, and drops it once it no longer qualifies.
  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      logic here;
      logic same;
      here = s4_valid && s4_host == HOST_INDEX_W'(host);
      same = best_valid[host] && best_page[host] == s4_page;
      best_load[host] = here && s4_usable && !same &&
          (!best_valid[host] || s4_count > best_count[host]);
      best_keep[host] = here && s4_usable && same;
      best_drop[host] = (here && same && !s4_usable) ||
          (insert_valid && best_valid[host] && insert_page == best_page[host]) ||
          (s2_hot && s2_host == HOST_INDEX_W'(host) && !s2_best_meets);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid <= '0;
      for (int host = 0; host < HOSTS; host++) begin
        best_page[host]  <= '0;
        best_count[host] <= '0;
      end
    end else if (epoch_advance || init_start) begin
      best_valid <= '0;
    end else begin
      for (int host = 0; host < HOSTS; host++) begin
        if (best_load[host]) begin
          best_valid[host] <= 1'b1;
          best_page[host]  <= s4_page;
          best_count[host] <= s4_count;
        end else if (best_drop[host]) begin
          best_valid[host] <= 1'b0;
        end else if (best_keep[host]) begin
          best_count[host] <= s4_count;
        end
      end
    end
  end

  // Flag the hosts that can take a promotion or start a swap
  // The requests of the pick lag by a cycle. A picked host is checked again
  // on the current flags, so the lag can only delay a move.
  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      logic others_covering;
      others_covering = (covering & ~(HOSTS'(1) << host)) != '0;
      headroom_two[host] = headroom[host] > GX_COUNT_W'(1);
      promote_room[host] = headroom[host] != '0 && budget_one[host] &&
          (headroom_two[host] || !others_covering);
      swap_room[host] = swap_needed[host] && cold_valid[host] && !swap_pending;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_request <= '0;
    end else begin
      for (int host = 0; host < HOSTS; host++) begin
        pick_request[host] <= best_valid[host] && slot_room[host] &&
            (promote_room[host] || swap_room[host]);
      end
    end
  end

  // Take the hosts in turn
  gx_rr_arb #(
      .N(HOSTS)
  ) u_pick_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(pick_request),
      .advance(promote_go || swap_start),
      // verilator lint_off PINCONNECTEMPTY
      .grant(),
      // verilator lint_on PINCONNECTEMPTY
      .grant_index(grant_host),
      .grant_valid(grant_valid)
  );

  // Register the pick to keep the arbiter off the request path
  // A pick that is a cycle old cannot repeat a move, because every move holds
  // decisions for the settle count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_host  <= '0;
    end else begin
      pick_valid <= grant_valid && !(promote_go || swap_start);
      pick_host  <= grant_host;
    end
  end

  // Promote, or demote first with a swap
  assign hot_ready = pick_valid && best_valid[pick_host] && regs.promote_enable &&
      !threshold_busy && slot_room[pick_host] && settled;
  // A take on its way to the hold register keeps the port for its demotion
  // A read of the picked host in flight may drop its page, so the promotion
  // waits for the cycle after it.
  assign promote_go = hot_ready && promote_room[pick_host] && issue_allowed && !epoch_advance &&
      !take_busy && !cap_go && !(s2_hot && s2_host == pick_host);
  assign swap_start = hot_ready && !promote_room[pick_host] && swap_room[pick_host] && !take_busy;

  // Hold a taken cold candidate until it is demoted or dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      hold_kind <= KIND_CAP;
      hold_host <= '0;
      hold_page <= '0;
      hold_blocked <= 1'b0;
    end else if (s3_valid && s3_kind != KIND_HOT && !init_start) begin
      hold_valid <= 1'b1;
      hold_kind <= s3_kind;
      hold_host <= s3_host;
      hold_page <= s3_page;
      hold_blocked <= s3_blocked;
    end else if (init_start || hold_go || hold_drop) begin
      hold_valid <= 1'b0;
    end else if (insert_valid && insert_page == hold_page) begin
      hold_blocked <= 1'b1;
    end
  end

  always_comb begin
    if (hold_kind == KIND_CAP) begin
      hold_needed = over_cap[hold_host] && above_reserve[hold_host];
    end else begin
      hold_needed = swap_needed[hold_host];
    end
  end

  // A pinned page or one already moving leaves the list without a demotion
  assign hold_go = hold_valid && !hold_blocked && hold_needed && slot_room[hold_host] && settled &&
      issue_allowed && !epoch_advance;
  assign hold_drop = hold_valid && (hold_blocked || (settled && !hold_needed));

  // Request
  assign issue_valid = hold_go || promote_go;
  assign issue_budget = promote_go || hold_kind == KIND_SWAP;

  always_comb begin
    issue = '0;
    if (hold_go) begin
      issue.reason = GX_MREQ_DEMOTE;
      issue.host = GX_HOST_W'(hold_host);
      issue.page = hold_page;
      issue.dst_tier = GX_TIER_FAR;
    end else begin
      issue.reason = GX_MREQ_PROMOTE;
      issue.host = GX_HOST_W'(pick_host);
      issue.page = best_page[pick_host];
      issue.dst_tier = GX_TIER_NEAR;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{cand_data_valid, cand_data_host, cand_data_index};

`ifndef SYNTHESIS
  logic [SLOTS-1:0] issue_flight_match;
  logic [ PINS-1:0] issue_pin_match;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      issue_flight_match[slot] = flight_valid[slot] && flight_page[slot] == issue.page;
    end
    for (int pin = 0; pin < PINS; pin++) begin
      issue_pin_match[pin] = pin_valid[pin] && pin_page[pin] == issue.page;
    end
  end

  // Candidate reads return two cycles later, for the host and index read
  a_cand_latency :
  assert property (@(posedge clk) disable iff (!rst_n) cand_data_valid == (s2_valid && s2_kind == KIND_HOT));

  a_cand_echo :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_data_valid |-> cand_data_host == GX_HOST_W'(s2_host) && cand_data_index == s2_index);

  a_cand_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_read_valid |-> 32'(cand_read_index) < CANDIDATES);

  // Cold takes
  a_take_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cold_take));

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (cold_take & ~cold_valid) == '0);

  a_take_alone :
  assert property (@(posedge clk) disable iff (!rst_n) cold_take != '0 |-> !cand_read_valid);

  // Requests
  a_issue_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> issue_allowed && settled);

  a_issue_page_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid |-> issue_flight_match == '0 && issue_pin_match == '0);

  a_demote_above_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid && issue.reason == GX_MREQ_DEMOTE |-> above_reserve[hold_host]);

  a_promote_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid && issue.reason == GX_MREQ_PROMOTE |-> regs.promote_enable && !threshold_busy &&
        threshold[pick_host] != NO_THRESHOLD);

  // A promoted page leaves the host's best register
  a_best_promoted_once :
  assert property (@(posedge clk) disable iff (!rst_n) promote_go |=> !best_valid[$past(
      pick_host
  )] || best_page[$past(
      pick_host
  )] != $past(
      issue.page
  ));

  a_best_has_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    promote_go |-> best_count[pick_host] != '0 && headroom[pick_host] != '0 && budget_one[pick_host]);

  a_budget_spent :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid && issue_budget |-> budget_one[issue.host[HOST_INDEX_W-1:0]]);

  a_swap_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_go && hold_kind == KIND_SWAP |-> regs.swap_enable && budget_two[hold_host]);

  a_threshold_range :
  assert property (@(posedge clk) disable iff (!rst_n) threshold[walk_host] <= NO_THRESHOLD);

  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_valid |-> !(s1_valid && s1_kind != KIND_HOT));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cand_data_valid, cold_valid, issue_allowed, issue_possible, change, insert_valid}
  ));
`endif

endmodule
