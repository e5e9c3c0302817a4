// Command pipeline of the policy engine

module gx_policy_command
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    localparam int unsigned SLOT_INDEX_W = gx_log2(CFG.slots),
    localparam int unsigned PIN_INDEX_W = gx_log2(CFG.pin_entries)
) (
    input logic clk,
    input logic rst_n,
    input gx_regs_t regs,
    input logic fatal,
    input logic [GX_COUNT_W-1:0] free_near,

    // Software commands
    input  logic    cmd_valid,
    output logic    cmd_ready,
    input  gx_cmd_t cmd,

    // Request port, sums and migration ends of the policy engine
    input logic settled,
    input logic mreq_valid,
    input logic mreq_ready,
    input logic done_valid,

    // Pins and migrations in flight
    input logic [CFG.pin_entries-1:0] pin_valid,
    input logic [GX_POOL_PAGE_W-1:0] pin_page[CFG.pin_entries],
    input logic [CFG.slots-1:0] flight_valid,
    input logic [GX_POOL_PAGE_W-1:0] flight_page[CFG.slots],

    // Per-host accounting
    input logic [GX_COUNT_W-1:0] occupancy[CFG.hosts],
    input logic [GX_COUNT_W:0] occupied[CFG.hosts],
    input logic [GX_COUNT_W-1:0] reservation[CFG.hosts],
    input logic [GX_COUNT_W-1:0] cap[CFG.hosts],
    input logic [$clog2(CFG.slots+1)-1:0] pending_far[CFG.hosts],
    input logic [GX_COUNT_W-1:0] shortfall[GX_MAX_HOSTS],
    input logic [GX_COUNT_W+GX_HOST_W-1:0] shortfall_sum,
    input logic [GX_COUNT_W+GX_HOST_W-1:0] reservation_total,

    // The command being decided, and its owner and tier
    output gx_cmd_t command,
    output logic [GX_HOST_W-1:0] owner,
    output gx_tier_e issue_tier,
    output logic [PIN_INDEX_W-1:0] pin_index,
    output logic [PIN_INDEX_W-1:0] pin_free_index,
    output logic [SLOT_INDEX_W-1:0] flight_free_index,

    // Decisions, each valid for one cycle
    output logic command_issue,
    output logic quota_valid,
    output logic unpin_valid,
    output logic command_quiet,

    // Reply of a command that requests no migration
    output logic reply_fire,
    output gx_cmd_status_e reply_status
);

  // Sizes
  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned PINS = CFG.pin_entries;
  localparam int unsigned HOST_INDEX_W = gx_log2(HOSTS);
  localparam int unsigned PENDING_W = $clog2(SLOTS + 1);
  localparam int unsigned SUM_W = GX_COUNT_W + GX_HOST_W;
  localparam int unsigned COMPARE_W = SUM_W + 1;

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

  // Local copy of the pool ranges
  logic [GX_POOL_PAGE_W-1:0] pool_base[HOSTS];
  logic [GX_POOL_PAGE_W:0] pool_pages[HOSTS];

  // Look-ups
  state_e state;
  logic [GX_POOL_PAGE_W:0] range_offset[HOSTS];
  logic [PINS-1:0] pin_match;
  logic [SLOTS-1:0] flight_match;
  logic owner_valid;
  logic pin_hit;
  logic pin_full;
  logic flight_hit;
  logic [SLOT_INDEX_W-1:0] flight_index;
  logic flight_full;
  logic [HOSTS-1:0] in_range;

  // Target host
  logic [GX_HOST_W-1:0] target_host;
  logic [HOST_INDEX_W-1:0] target_index;
  logic target_invalid;
  logic select_ready;
  logic [GX_COUNT_W-1:0] target_occupancy;
  logic [GX_COUNT_W:0] target_occupied;
  logic [GX_COUNT_W-1:0] target_reservation;
  logic [GX_COUNT_W-1:0] target_cap;
  logic [PENDING_W-1:0] target_pending_far;
  logic [GX_COUNT_W-1:0] target_shortfall;
  logic [SUM_W-1:0] shortfall_total;
  logic [SUM_W-1:0] other_reservations;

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
  assign select_ready = settled && !mreq_valid;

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

  // Decisions
  // A command waiting for a migration to end holds back only the commands
  // behind it, not the automatic path.
  assign command_issue = state == STATE_DECIDE && decide_issue;
  assign quota_valid = state == STATE_DECIDE && decide_quota;
  assign unpin_valid = state == STATE_DECIDE && decide_unpin;
  assign command_quiet = ((state == STATE_IDLE || state == STATE_REPLY) && !cmd_valid) ||
      state == STATE_WAIT;

`ifndef SYNTHESIS
  a_issue_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == STATE_DECIDE && decide_issue |-> !flight_valid[flight_free_index]);

  a_issue_pin_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == STATE_DECIDE && decide_issue && command.op == GX_CMD_PIN |->
        !pin_valid[pin_free_index]);

  a_cmd_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && cmd_ready |=> state == STATE_LOOKUP && command == $past(
      cmd
  ));
`endif

endmodule
