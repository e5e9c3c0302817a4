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

    // Per-host status
    output logic [GX_COUNT_W-1:0] host_near_occupancy[CFG.hosts],
    output logic [GX_COUNT_W-1:0] host_reservation[CFG.hosts],
    output logic [GX_COUNT_W-1:0] host_cap[CFG.hosts],
    output logic [15:0] host_budget_left[CFG.hosts]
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
  localparam int unsigned PAIRS = GX_MAX_HOSTS / 2;
  localparam int unsigned QUADS = GX_MAX_HOSTS / 4;

  // Cycles from a change of occupancy, moves in flight or reservations until
  // the partial sums read by the select stage are current: the occupied sum,
  // the shortfall and two adder levels.
  localparam int unsigned SETTLE = 4;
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
  logic [15:0] budget[HOSTS];
  logic [15:0] budget_left[HOSTS];
  logic [GX_COUNT_W:0] occupied[HOSTS];
  logic [GX_COUNT_W-1:0] shortfall[GX_MAX_HOSTS];
  logic [SUM_W-1:0] shortfall_pair[PAIRS];
  logic [SUM_W-1:0] shortfall_quad[QUADS];
  logic [SUM_W-1:0] reservation_pair[PAIRS];
  logic [SUM_W-1:0] reservation_quad[QUADS];
  logic [SUM_W-1:0] reservation_total;
  logic [GX_COUNT_W-1:0] reservation_padded[GX_MAX_HOSTS];
  logic [HOSTS-1:0] issue_here;
  logic [HOSTS-1:0] done_here;
  logic [HOSTS-1:0] quota_here;

  // Migrations in flight
  logic [SLOTS-1:0] flight_valid;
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

  always_ff @(posedge clk) begin
    if (state == STATE_SELECT && settle == '0) begin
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
      shortfall_total <= shortfall_quad[0] + shortfall_quad[1];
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
      mreq_valid <= 1'b0;
      mreq <= '0;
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
          if (settle == '0) begin
            state <= STATE_DECIDE;
          end
        end
        STATE_DECIDE: begin
          state <= decide_next;
          reply_status <= decide_status;
          if (decide_issue) begin
            mreq_valid <= 1'b1;
            mreq.reason <= (command.op == GX_CMD_PIN) ? GX_MREQ_PIN : GX_MREQ_DEMOTE;
            mreq.host <= owner;
            mreq.page <= command.page;
            mreq.dst_tier <= issue_tier;
          end
        end
        STATE_ISSUE: begin
          if (mreq_ready) begin
            mreq_valid <= 1'b0;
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

  // Hold back decisions until the sums settle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle <= '0;
    end else if ((state == STATE_DECIDE && (decide_issue || decide_quota)) || done_valid ||
                 init_start) begin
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
  assign done_committed = done.status == GX_MDONE_COMMITTED;
  assign done_failed_pin = flight_op[done_index] == GX_CMD_PIN &&
      (done.status == GX_MDONE_ABORTED || done.status == GX_MDONE_REFUSED);

  // Flight table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid <= '0;
    end else begin
      if (done_valid) begin
        flight_valid[done_index] <= 1'b0;
      end
      if (state == STATE_DECIDE && decide_issue) begin
        flight_valid[flight_free_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == STATE_DECIDE && decide_issue) begin
      flight_page[flight_free_index] <= command.page;
      flight_host[flight_free_index] <= owner;
      flight_tier[flight_free_index] <= issue_tier;
      flight_op[flight_free_index]   <= command.op;
      flight_id[flight_free_index]   <= command.id;
      flight_pin[flight_free_index]  <= pin_free_index;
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
      cpl_valid <= done_valid || reply_fire;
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

  // Per-host counters
  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      issue_here[host] = state == STATE_DECIDE && decide_issue && owner == GX_HOST_W'(host);
      done_here[host]  = done_valid && done_host == GX_HOST_W'(host);
      quota_here[host] = state == STATE_DECIDE && decide_quota && command.host == GX_HOST_W'(host);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int host = 0; host < HOSTS; host++) begin
        occupancy[host] <= '0;
        pending_near[host] <= '0;
        pending_far[host] <= '0;
        reservation[host] <= '0;
        cap[host] <= '0;
        budget[host] <= '0;
        budget_left[host] <= '0;
      end
    end else begin
      for (int host = 0; host < HOSTS; host++) begin
        // Count requests in flight per direction
        pending_near[host] <= pending_near[host] +
            PENDING_W'(issue_here[host] && issue_tier == GX_TIER_NEAR) -
            PENDING_W'(done_here[host] && done_tier == GX_TIER_NEAR);
        pending_far[host] <= pending_far[host] +
            PENDING_W'(issue_here[host] && issue_tier == GX_TIER_FAR) -
            PENDING_W'(done_here[host] && done_tier == GX_TIER_FAR);

        // Move occupancy on commits
        // A commit to far at zero occupancy can only follow a pool range change
        // by software, so the count stays at zero instead of wrapping.
        if (init_start) begin
          occupancy[host] <= '0;
        end else if (done_here[host] && done_committed) begin
          if (done_tier == GX_TIER_NEAR) begin
            occupancy[host] <= occupancy[host] + GX_COUNT_W'(1);
          end else if (occupancy[host] != '0) begin
            occupancy[host] <= occupancy[host] - GX_COUNT_W'(1);
          end
        end

        // Apply a quota
        if (quota_here[host]) begin
          reservation[host] <= command.reserve;
          cap[host] <= command.cap;
          budget[host] <= command.budget;
          budget_left[host] <= command.budget;
        end else if (epoch_advance) begin
          budget_left[host] <= budget[host];
        end
      end
    end
  end

  // Shortfall sums
  always_comb begin
    for (int host = 0; host < GX_MAX_HOSTS; host++) begin
      reservation_padded[host] = '0;
    end
    for (int host = 0; host < HOSTS; host++) begin
      reservation_padded[host] = reservation[host];
    end
  end

  // Every stage is registered. Reservations not yet covered by occupancy or
  // by moves to near in flight are held back from the other hosts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int host = 0; host < HOSTS; host++) begin
        occupied[host] <= '0;
      end
      for (int host = 0; host < GX_MAX_HOSTS; host++) begin
        shortfall[host] <= '0;
      end
      for (int pair = 0; pair < PAIRS; pair++) begin
        shortfall_pair[pair]   <= '0;
        reservation_pair[pair] <= '0;
      end
      for (int quad = 0; quad < QUADS; quad++) begin
        shortfall_quad[quad]   <= '0;
        reservation_quad[quad] <= '0;
      end
      reservation_total <= '0;
    end else begin
      for (int host = 0; host < HOSTS; host++) begin
        occupied[host] <= (GX_COUNT_W + 1)'(occupancy[host]) + (GX_COUNT_W + 1)'(pending_near[host]);
        if ((GX_COUNT_W + 1)'(reservation[host]) > occupied[host]) begin
          shortfall[host] <= GX_COUNT_W'((GX_COUNT_W + 1)'(reservation[host]) - occupied[host]);
        end else begin
          shortfall[host] <= '0;
        end
      end
      for (int pair = 0; pair < PAIRS; pair++) begin
        shortfall_pair[pair] <= SUM_W'(shortfall[2*pair]) + SUM_W'(shortfall[2*pair+1]);
        reservation_pair[pair] <= SUM_W'(reservation_padded[2*pair]) +
            SUM_W'(reservation_padded[2*pair+1]);
      end
      for (int quad = 0; quad < QUADS; quad++) begin
        shortfall_quad[quad]   <= shortfall_pair[2*quad] + shortfall_pair[2*quad+1];
        reservation_quad[quad] <= reservation_pair[2*quad] + reservation_pair[2*quad+1];
      end
      reservation_total <= reservation_quad[0] + reservation_quad[1];
    end
  end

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
        done.dst_tier == done_tier &&
        (done.reason == GX_MREQ_PIN) == (flight_op[done_index] == GX_CMD_PIN));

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
