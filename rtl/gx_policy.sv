// Policy and quota engine

module gx_policy
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Every unit reads only its own fields of the register struct.
    input gx_regs_t regs,
    // verilator lint_on UNUSEDSIGNAL
    input logic fatal,
    input logic init_start,
    input logic epoch_advance,
    input logic [GX_COUNT_W-1:0] free_near,

    // Software commands
    input  logic        cmd_valid,
    output logic        cmd_ready,
    input  gx_cmd_t     cmd,
    output logic        cpl_valid,
    output gx_cmd_cpl_t cpl,

    // Migration requests
    output logic      mreq_valid,
    input  logic      mreq_ready,
    output gx_mreq_t  mreq,
    input  logic      mdone_valid,
    input  gx_mdone_t mdone,

    // Hot candidates
    output logic cand_read_valid,
    output logic [GX_HOST_W-1:0] cand_read_host,
    output logic [5:0] cand_read_index,
    input logic cand_data_valid,
    input logic [GX_HOST_W-1:0] cand_data_host,
    input logic [5:0] cand_data_index,
    input gx_hot_entry_t cand_data,
    output logic forget_valid,
    output logic [GX_HOST_W-1:0] forget_host,
    output logic [GX_POOL_PAGE_W-1:0] forget_page,
    input logic forget_done,
    input logic [CFG.hosts-1:0][GX_HIST_BINS-1:0][GX_HIST_W-1:0] hist,

    // Cold candidates
    input  logic           [CFG.hosts-1:0] cold_valid,
    input  gx_cold_entry_t [CFG.hosts-1:0] cold_head,
    output logic           [CFG.hosts-1:0] cold_take,

    // Per-host status
    output logic [GX_COUNT_W-1:0] host_near_occupancy[CFG.hosts],
    output logic [GX_COUNT_W-1:0] host_reservation[CFG.hosts],
    output logic [GX_COUNT_W-1:0] host_cap[CFG.hosts],
    output logic [15:0] host_budget_left[CFG.hosts],
    output logic [4:0] host_threshold[CFG.hosts]
);

  // Sizes
  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned PINS = CFG.pin_entries;
  localparam int unsigned SLOT_INDEX_W = gx_log2(SLOTS);
  localparam int unsigned PIN_INDEX_W = gx_log2(PINS);
  localparam int unsigned HOST_INDEX_W = gx_log2(HOSTS);
  localparam int unsigned PENDING_W = $clog2(SLOTS + 1);
  localparam int unsigned SUM_W = GX_COUNT_W + GX_HOST_W;
  localparam int unsigned COMPARE_W = SUM_W + 1;

  // Cycles from a change of occupancy, moves in flight or reservations until
  // the sums read by the select stage are current: the occupied sum, the
  // shortfall, two adder levels and the total.
  localparam int unsigned SETTLE = 5;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  typedef enum logic [3:0] {
    STATE_IDLE,
    STATE_LOOKUP,
    STATE_RESOLVE,
    STATE_SELECT,
    STATE_DECIDE,
    STATE_ISSUE,
    STATE_WAIT,
    STATE_REPLY
  } state_e;

  // Lowest set bit of a vector, as an index
  function automatic logic [SLOT_INDEX_W-1:0] slot_encode(logic [SLOTS-1:0] vector);
    logic [SLOT_INDEX_W-1:0] index;
    index = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (vector[slot]) begin
        index = SLOT_INDEX_W'(slot);
      end
    end
    return index;
  endfunction

  function automatic logic [PIN_INDEX_W-1:0] pin_encode(logic [PINS-1:0] vector);
    logic [PIN_INDEX_W-1:0] index;
    index = '0;
    for (int pin = PINS - 1; pin >= 0; pin--) begin
      if (vector[pin]) begin
        index = PIN_INDEX_W'(pin);
      end
    end
    return index;
  endfunction

  function automatic gx_cmd_status_e done_status(gx_mdone_status_e status);
    if (status == GX_MDONE_COMMITTED || status == GX_MDONE_IN_PLACE) begin
      return GX_CMD_DONE;
    end
    return GX_CMD_FAILED;
  endfunction

  // Local copy of the pool ranges
  logic [GX_POOL_PAGE_W-1:0] pool_base[HOSTS];
  logic [GX_POOL_PAGE_W:0] pool_pages[HOSTS];

  // Command pipeline
  state_e state;
  gx_cmd_t command;
  logic [GX_POOL_PAGE_W:0] range_offset[HOSTS];
  logic [PINS-1:0] pin_match;
  logic [SLOTS-1:0] flight_match;
  logic owner_valid;
  logic [GX_HOST_W-1:0] owner;
  logic pin_hit;
  logic [PIN_INDEX_W-1:0] pin_index;
  logic pin_full;
  logic [PIN_INDEX_W-1:0] pin_free_index;
  logic flight_hit;
  logic [SLOT_INDEX_W-1:0] flight_index;
  logic flight_full;
  logic [SLOT_INDEX_W-1:0] flight_free_index;
  logic [HOSTS-1:0] in_range;
  logic [GX_HOST_W-1:0] target_host;
  logic [HOST_INDEX_W-1:0] target_index;
  logic target_invalid;
  logic [GX_COUNT_W-1:0] target_occupancy;
  logic [GX_COUNT_W:0] target_occupied;
  logic [GX_COUNT_W-1:0] target_reservation;
  logic [GX_COUNT_W-1:0] target_cap;
  logic [PENDING_W-1:0] target_pending_far;
  logic [GX_COUNT_W-1:0] target_shortfall;
  logic [SUM_W-1:0] shortfall_total;
  logic [SUM_W-1:0] other_reservations;
  logic [SETTLE_W-1:0] settle;
  gx_cmd_status_e reply_status;
  logic reply_fire;

  // Decision
  logic can_request;
  logic cap_room;
  logic pool_room;
  logic demote_below_reserve;
  logic quota_over_frames;
  state_e decide_next;
  gx_cmd_status_e decide_status;
  logic decide_issue;
  logic decide_quota;
  logic decide_unpin;
  gx_tier_e issue_tier;

  // Per-host accounting
  logic [GX_COUNT_W-1:0] occupancy[HOSTS];
  logic [PENDING_W-1:0] pending_near[HOSTS];
  logic [PENDING_W-1:0] pending_far[HOSTS];
  logic [GX_COUNT_W-1:0] reservation[HOSTS];
  logic [GX_COUNT_W-1:0] cap[HOSTS];
  logic [15:0] budget_left[HOSTS];
  logic [GX_COUNT_W:0] occupied[HOSTS];
  logic [GX_COUNT_W-1:0] shortfall[GX_MAX_HOSTS];
  logic [SUM_W-1:0] shortfall_sum;
  logic [SUM_W-1:0] reservation_total;
  logic [GX_COUNT_W-1:0] headroom[HOSTS];
  logic quota_valid;
  logic spend_valid;

  // Requests from the command path and the automatic path
  logic command_issue;
  logic command_quiet;
  logic select_ready;
  logic issue_possible;
  logic issue_allowed;
  logic auto_valid;
  gx_mreq_t auto_request;
  logic auto_budget;
  logic auto_change;
  logic insert_valid;
  logic [GX_POOL_PAGE_W-1:0] insert_page;
  logic [GX_HOST_W-1:0] insert_host;
  gx_tier_e insert_tier;
  logic [SLOT_INDEX_W-1:0] insert_index;
  logic [SLOT_INDEX_W-1:0] open_index;

  // Migrations in flight
  logic [SLOTS-1:0] flight_valid;
  logic [SLOTS-1:0] flight_auto;
  logic [GX_POOL_PAGE_W-1:0] flight_page[SLOTS];
  logic [GX_HOST_W-1:0] flight_host[SLOTS];
  gx_tier_e flight_tier[SLOTS];
  gx_cmd_op_e flight_op[SLOTS];
  logic [7:0] flight_id[SLOTS];
  logic [PIN_INDEX_W-1:0] flight_pin[SLOTS];

  // Pin table
  logic [PINS-1:0] pin_valid;
  logic [GX_POOL_PAGE_W-1:0] pin_page[PINS];

  // Migration ends
  logic done_valid;
  gx_mdone_t done;
  logic [SLOTS-1:0] done_match;
  logic [SLOT_INDEX_W-1:0] done_index;
  logic [GX_HOST_W-1:0] done_host;
  logic [HOST_INDEX_W-1:0] done_host_index;
  gx_tier_e done_tier;
  logic done_auto;
  logic forget_pinned;
  logic done_committed;
  logic done_failed_pin;

  // Take a command
  assign cmd_ready = (state == STATE_IDLE);

  // Copy the pool ranges
  // The register file fans out across the block, so the range compare starts
  // from flops of its own. A range write reaches them long before a command
  // written after it reaches the look-up.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int host = 0; host < HOSTS; host++) begin
        pool_base[host]  <= '0;
        pool_pages[host] <= '0;
      end
    end else begin
      for (int host = 0; host < HOSTS; host++) begin
        pool_base[host]  <= regs.host[host].pool_base;
        pool_pages[host] <= regs.host[host].pool_pages;
      end
    end
  end

  // Look up owner, pins and flights
  always_ff @(posedge clk) begin
    if (state == STATE_LOOKUP) begin
      for (int host = 0; host < HOSTS; host++) begin
        range_offset[host] <= {1'b0, command.page} - {1'b0, pool_base[host]};
      end
      for (int pin = 0; pin < PINS; pin++) begin
        pin_match[pin] <= pin_valid[pin] && pin_page[pin] == command.page;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        flight_match[slot] <= flight_valid[slot] && flight_page[slot] == command.page;
      end
    end
  end

  // Resolve the look-ups
  // The pin and flight tables only lose entries outside this pipeline, so a
  // free index found here is still free when the decision uses it.
  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      in_range[host] = !range_offset[host][GX_POOL_PAGE_W] &&
          ({1'b0, range_offset[host][GX_POOL_PAGE_W-1:0]} < pool_pages[host]);
    end
  end

  always_ff @(posedge clk) begin
    if (state == STATE_RESOLVE) begin
      owner_valid <= |in_range;
      owner <= '0;
      for (int host = HOSTS - 1; host >= 0; host--) begin
        if (in_range[host]) begin
          owner <= GX_HOST_W'(host);
        end
      end
      pin_hit <= |pin_match;
      pin_index <= pin_encode(pin_match);
      pin_full <= &pin_valid;
      pin_free_index <= pin_encode(~pin_valid);
      flight_hit <= |flight_match;
      flight_index <= slot_encode(flight_match);
      flight_full <= &flight_valid;
      flight_free_index <= slot_encode(~flight_valid);
    end
  end

  // Select the target host
  // The quota command names its host; the others act on the page owner.
  always_comb begin
    target_host = (command.op == GX_CMD_QUOTA) ? command.host : owner;
    target_invalid = 32'(target_host) >= HOSTS;
    target_index = target_host[HOST_INDEX_W-1:0];
  end

  // An automatic request still waiting for the migration engine holds the
  // port, so a command decides only once it has gone.
  assign select_ready = settle == '0 && !mreq_valid;

  always_ff @(posedge clk) begin
    if (state == STATE_SELECT && select_ready) begin
      if (target_invalid) begin
        target_occupancy <= '0;
        target_occupied <= '0;
        target_reservation <= '0;
        target_cap <= '0;
        target_pending_far <= '0;
        target_shortfall <= '0;
        other_reservations <= reservation_total;
      end else begin
        target_occupancy <= occupancy[target_index];
        target_occupied <= occupied[target_index];
        target_reservation <= reservation[target_index];
        target_cap <= cap[target_index];
        target_pending_far <= pending_far[target_index];
        target_shortfall <= shortfall[target_host];
        other_reservations <= reservation_total - SUM_W'(reservation[target_index]);
      end
      shortfall_total <= shortfall_sum;
    end
  end

  // Decide
  // Headroom is min(C - (O + N), free_near - other hosts' shortfall), so one
  // frame of headroom needs O + N < C and free_near + own shortfall > total.
  assign can_request = regs.enable && !fatal && !flight_full;
  assign cap_room = COMPARE_W'(target_occupied) < COMPARE_W'(target_cap);
  assign pool_room = COMPARE_W'(free_near) + COMPARE_W'(target_shortfall) >
      COMPARE_W'(shortfall_total);
  assign demote_below_reserve = COMPARE_W'(target_occupancy) <=
      COMPARE_W'(target_reservation) + COMPARE_W'(target_pending_far);
  assign quota_over_frames = COMPARE_W'(other_reservations) + COMPARE_W'(command.reserve) >
      COMPARE_W'(regs.near_frames) || command.cap > regs.near_frames;

  always_comb begin
    decide_next = STATE_REPLY;
    decide_status = GX_CMD_DONE;
    decide_issue = 1'b0;
    decide_quota = 1'b0;
    decide_unpin = 1'b0;
    issue_tier = GX_TIER_FAR;
    case (command.op)
      GX_CMD_PIN: begin
        issue_tier = command.tier;
        if (!owner_valid) begin
          decide_status = GX_CMD_UNKNOWN_PAGE;
        end else if (pin_hit) begin
          decide_status = GX_CMD_PINNED;
        end else if (flight_hit) begin
          decide_next = STATE_WAIT;
        end else if (!can_request) begin
          decide_status = GX_CMD_BUSY;
        end else if (pin_full) begin
          decide_status = GX_CMD_PIN_FULL;
        end else if (command.tier == GX_TIER_NEAR && !(cap_room && pool_room)) begin
          decide_status = GX_CMD_INFEASIBLE;
        end else begin
          decide_next  = STATE_ISSUE;
          decide_issue = 1'b1;
        end
      end
      GX_CMD_UNPIN: begin
        if (flight_hit) begin
          decide_next = STATE_WAIT;
        end else if (!pin_hit) begin
          decide_status = GX_CMD_UNKNOWN_PAGE;
        end else begin
          decide_unpin = 1'b1;
        end
      end
      GX_CMD_DEMOTE: begin
        if (!owner_valid) begin
          decide_status = GX_CMD_UNKNOWN_PAGE;
        end else if (pin_hit) begin
          decide_status = GX_CMD_PINNED;
        end else if (flight_hit || !can_request) begin
          decide_status = GX_CMD_BUSY;
        end else if (demote_below_reserve) begin
          decide_status = GX_CMD_BELOW_RESERVE;
        end else begin
          decide_next  = STATE_ISSUE;
          decide_issue = 1'b1;
        end
      end
      GX_CMD_QUOTA: begin
        if (target_invalid) begin
          decide_status = GX_CMD_INFEASIBLE;
        end else if (command.cap < command.reserve) begin
          decide_status = GX_CMD_BELOW_RESERVE;
        end else if (quota_over_frames) begin
          decide_status = GX_CMD_INFEASIBLE;
        end else begin
          decide_quota = 1'b1;
        end
      end
      default: begin
        decide_status = GX_CMD_FAILED;
      end
    endcase
  end

  // Sequence the command
  assign reply_fire = (state == STATE_REPLY) && !done_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      command <= '0;
      reply_status <= GX_CMD_DONE;
    end else begin
      case (state)
        STATE_IDLE: begin
          if (cmd_valid) begin
            command <= cmd;
            state   <= STATE_LOOKUP;
          end
        end
        STATE_LOOKUP: begin
          state <= STATE_RESOLVE;
        end
        STATE_RESOLVE: begin
          state <= STATE_SELECT;
        end
        STATE_SELECT: begin
          if (select_ready) begin
            state <= STATE_DECIDE;
          end
        end
        STATE_DECIDE: begin
          state <= decide_next;
          reply_status <= decide_status;
        end
        STATE_ISSUE: begin
          if (mreq_ready) begin
            state <= STATE_IDLE;
          end
        end
        STATE_WAIT: begin
          if (!flight_valid[flight_index]) begin
            state <= STATE_LOOKUP;
          end
        end
        STATE_REPLY: begin
          if (reply_fire) begin
            state <= STATE_IDLE;
          end
        end
        default: begin
          state <= STATE_IDLE;
        end
      endcase
    end
  end

  // Drive the migration request
  // Software commands go first: the automatic path issues only while no
  // command is being decided or queued. A command waiting for a migration to
  // end holds back only the commands behind it.
  assign command_issue = state == STATE_DECIDE && decide_issue;
  assign command_quiet = ((state == STATE_IDLE || state == STATE_REPLY) && !cmd_valid) ||
      state == STATE_WAIT;
  assign issue_possible = regs.enable && !fatal && !(&flight_valid);
  assign issue_allowed = issue_possible && command_quiet && !mreq_valid && settle == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mreq_valid <= 1'b0;
      mreq <= '0;
    end else if (command_issue) begin
      mreq_valid <= 1'b1;
      mreq.reason <= (command.op == GX_CMD_PIN) ? GX_MREQ_PIN : GX_MREQ_DEMOTE;
      mreq.host <= owner;
      mreq.page <= command.page;
      mreq.dst_tier <= issue_tier;
    end else if (auto_valid) begin
      mreq_valid <= 1'b1;
      mreq <= auto_request;
    end else if (mreq_ready) begin
      mreq_valid <= 1'b0;
    end
  end

  // Pages entering the flight table
  assign insert_valid = command_issue || auto_valid;
  assign insert_page  = command_issue ? command.page : auto_request.page;
  assign insert_host  = command_issue ? owner : auto_request.host;
  assign insert_tier  = command_issue ? issue_tier : auto_request.dst_tier;
  assign insert_index = command_issue ? flight_free_index : open_index;

  // The open slot trails the flight table by one cycle, which the settle time
  // after every insertion and every migration end covers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_index <= '0;
    end else begin
      open_index <= slot_encode(~flight_valid);
    end
  end

  // Automatic promotion and demotion
  assign auto_change = (state == STATE_DECIDE && (decide_issue || decide_quota)) || done_valid ||
      init_start || auto_valid || epoch_advance;

  gx_policy_auto #(
      .CFG(CFG)
  ) u_auto (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .epoch_advance(epoch_advance),
      .init_start(init_start),
      .occupancy(occupancy),
      .reservation(reservation),
      .cap(cap),
      .headroom(headroom),
      .pending_near(pending_near),
      .pending_far(pending_far),
      .budget_left(budget_left),
      .change(auto_change),
      .pin_valid(pin_valid),
      .pin_page(pin_page),
      .flight_valid(flight_valid),
      .flight_page(flight_page),
      .insert_valid(insert_valid),
      .insert_page(insert_page),
      .forget_valid(forget_valid),
      .forget_page(forget_page),
      .forget_done(forget_done),
      .issue_possible(issue_possible),
      .issue_allowed(issue_allowed),
      .issue_valid(auto_valid),
      .issue(auto_request),
      .issue_budget(auto_budget),
      .cand_read_valid(cand_read_valid),
      .cand_read_host(cand_read_host),
      .cand_read_index(cand_read_index),
      .cand_data_valid(cand_data_valid),
      .cand_data_host(cand_data_host),
      .cand_data_index(cand_data_index),
      .cand_data(cand_data),
      .hist(hist),
      .cold_valid(cold_valid),
      .cold_head(cold_head),
      .cold_take(cold_take),
      .host_threshold(host_threshold)
  );

  // Hold back decisions until the sums settle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle <= '0;
    end else if ((state == STATE_DECIDE && (decide_issue || decide_quota)) || done_valid ||
                 init_start || auto_valid) begin
      settle <= SETTLE_W'(SETTLE);
    end else if (settle != '0) begin
      settle <= settle - SETTLE_W'(1);
    end
  end

  // Register a migration end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done <= '0;
      done_match <= '0;
    end else begin
      done_valid <= mdone_valid;
      if (mdone_valid) begin
        done <= mdone;
        for (int slot = 0; slot < SLOTS; slot++) begin
          done_match[slot] <= flight_valid[slot] && flight_page[slot] == mdone.page;
        end
      end
    end
  end

  assign done_index = slot_encode(done_match);
  assign done_host = flight_host[done_index];
  assign done_host_index = done_host[HOST_INDEX_W-1:0];
  assign done_tier = flight_tier[done_index];
  assign done_auto = flight_auto[done_index];
  assign done_committed = done.status == GX_MDONE_COMMITTED;
  assign done_failed_pin = !done_auto && flight_op[done_index] == GX_CMD_PIN &&
      (done.status == GX_MDONE_ABORTED || done.status == GX_MDONE_REFUSED);

  // Forget a promoted page whatever the outcome, and a page pinned to near
  // A pinned page is not offered while pinned, but after an unpin it would
  // be a candidate again although it is near.
  assign forget_pinned = done.reason == GX_MREQ_PIN && done.dst_tier == GX_TIER_NEAR &&
      (done_committed || done.status == GX_MDONE_IN_PLACE);
  assign forget_valid = done_valid && (done.reason == GX_MREQ_PROMOTE || forget_pinned);
  assign forget_host = done.host;
  assign forget_page = done.page;

  // Flight table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid <= '0;
    end else begin
      if (done_valid) begin
        flight_valid[done_index] <= 1'b0;
      end
      if (insert_valid) begin
        flight_valid[insert_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert_valid) begin
      flight_page[insert_index] <= insert_page;
      flight_host[insert_index] <= insert_host;
      flight_tier[insert_index] <= insert_tier;
      flight_auto[insert_index] <= !command_issue;
    end
    if (command_issue) begin
      flight_op[flight_free_index]  <= command.op;
      flight_id[flight_free_index]  <= command.id;
      flight_pin[flight_free_index] <= pin_free_index;
    end
  end

  // Pin table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_valid <= '0;
    end else if (init_start) begin
      pin_valid <= '0;
    end else begin
      if (done_valid && done_failed_pin) begin
        pin_valid[flight_pin[done_index]] <= 1'b0;
      end
      if (state == STATE_DECIDE && decide_unpin) begin
        pin_valid[pin_index] <= 1'b0;
      end
      if (state == STATE_DECIDE && decide_issue && command.op == GX_CMD_PIN) begin
        pin_valid[pin_free_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == STATE_DECIDE && decide_issue && command.op == GX_CMD_PIN) begin
      pin_page[pin_free_index] <= command.page;
    end
  end

  // Completions
  // A migration end owns the completion port in its cycle. A reply of the
  // sequencer waits, because migration ends have no ready.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid <= 1'b0;
      cpl <= '0;
    end else begin
      cpl_valid <= (done_valid && !done_auto) || reply_fire;
      if (done_valid) begin
        cpl.op <= flight_op[done_index];
        cpl.id <= flight_id[done_index];
        cpl.status <= done_status(done.status);
      end else begin
        cpl.op <= command.op;
        cpl.id <= command.id;
        cpl.status <= reply_status;
      end
    end
  end

  // Per-host accounting
  assign quota_valid = state == STATE_DECIDE && decide_quota;
  assign spend_valid = auto_valid && auto_budget;

  gx_policy_quota #(
      .CFG(CFG)
  ) u_quota (
      .clk(clk),
      .rst_n(rst_n),
      .init_start(init_start),
      .epoch_advance(epoch_advance),
      .free_near(free_near),
      .issue_valid(insert_valid),
      .issue_host(insert_host),
      .issue_tier(insert_tier),
      .done_valid(done_valid),
      .done_host(done_host),
      .done_tier(done_tier),
      .done_committed(done_committed),
      .quota_valid(quota_valid),
      .quota_host(command.host),
      .quota_reserve(command.reserve),
      .quota_cap(command.cap),
      .quota_budget(command.budget),
      .spend_valid(spend_valid),
      .spend_host(auto_request.host),
      .occupancy(occupancy),
      .pending_near(pending_near),
      .pending_far(pending_far),
      .reservation(reservation),
      .cap(cap),
      .budget_left(budget_left),
      .occupied(occupied),
      .shortfall(shortfall),
      .shortfall_sum(shortfall_sum),
      .reservation_total(reservation_total),
      .headroom(headroom)
  );

  // Status
  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      host_near_occupancy[host] = occupancy[host];
      host_reservation[host] = reservation[host];
      host_cap[host] = cap[host];
      host_budget_left[host] = budget_left[host];
    end
  end

`ifndef SYNTHESIS
  // Handshakes
  a_mreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    mreq_valid && !mreq_ready |=> mreq_valid && $stable(
      mreq
  ));

  a_mreq_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      mreq_valid
  ) |-> $past(
      regs.enable && !fatal
  ));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cmd_valid, mreq_ready, mdone_valid, init_start, epoch_advance}
  ));

  // Every migration end matches one request in flight
  a_done_matches :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> $onehot(done_match));

  a_done_echo :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid |-> done.host == done_host && done.page == flight_page[done_index] &&
        done.dst_tier == done_tier && (done_auto ? done.reason != GX_MREQ_PIN :
        (done.reason == GX_MREQ_PIN) == (flight_op[done_index] == GX_CMD_PIN)));

  a_done_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && done.reason == GX_MREQ_PROMOTE |-> done_auto);

  a_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid |-> (done_tier == GX_TIER_NEAR ? pending_near[done_host_index] : pending_far[done_host_index])
        != '0);

  // One completion per cycle
  a_reply_alone :
  assert property (@(posedge clk) disable iff (!rst_n) reply_fire |-> !done_valid);

  // Flight table
  a_issue_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == STATE_DECIDE && decide_issue |-> !flight_valid[flight_free_index]);

  a_insert_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    insert_valid |-> !flight_valid[insert_index]);

  // One request source per cycle, and none over a waiting request
  a_one_issuer :
  assert property (@(posedge clk) disable iff (!rst_n) !(command_issue && auto_valid));

  a_issue_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) insert_valid |-> !mreq_valid);

  a_forget_promotion :
  assert property (@(posedge clk) disable iff (!rst_n)
    forget_valid |-> done_tier == GX_TIER_NEAR && (done_auto || flight_op[done_index] == GX_CMD_PIN));

  a_issue_pin_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == STATE_DECIDE && decide_issue && command.op == GX_CMD_PIN |->
        !pin_valid[pin_free_index]);

  for (genvar first = 0; first < SLOTS; first++) begin : g_flight_unique
    for (genvar second = first + 1; second < SLOTS; second++) begin : g_pair
      a_one_flight_per_page :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(flight_valid[first] && flight_valid[second] &&
          flight_page[first] == flight_page[second]));
    end
  end
`endif

endmodule
