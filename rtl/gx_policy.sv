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

  // Cycles from a change of occupancy, moves in flight or reservations until
  // the sums read by the select stage are current: the occupied sum, the
  // shortfall, two adder levels and the total.
  localparam int unsigned SETTLE = 5;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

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

  function automatic gx_cmd_status_e done_status(gx_mdone_status_e status);
    if (status == GX_MDONE_COMMITTED || status == GX_MDONE_IN_PLACE) begin
      return GX_CMD_DONE;
    end
    return GX_CMD_FAILED;
  endfunction

  // Command pipeline
  gx_cmd_t command;
  logic [GX_HOST_W-1:0] owner;
  gx_tier_e issue_tier;
  logic [PIN_INDEX_W-1:0] pin_index;
  logic [PIN_INDEX_W-1:0] pin_free_index;
  logic [SLOT_INDEX_W-1:0] flight_free_index;
  logic quota_valid;
  logic unpin_valid;
  logic reply_fire;
  gx_cmd_status_e reply_status;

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
  logic spend_valid;

  // Requests from the command path and the automatic path
  logic command_issue;
  logic command_quiet;
  logic [SETTLE_W-1:0] settle;
  logic settled;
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

  // Decide software commands
  gx_policy_command #(
      .CFG(CFG)
  ) u_command (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .fatal(fatal),
      .free_near(free_near),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd(cmd),
      .settled(settled),
      .mreq_valid(mreq_valid),
      .mreq_ready(mreq_ready),
      .done_valid(done_valid),
      .pin_valid(pin_valid),
      .pin_page(pin_page),
      .flight_valid(flight_valid),
      .flight_page(flight_page),
      .occupancy(occupancy),
      .occupied(occupied),
      .reservation(reservation),
      .cap(cap),
      .pending_far(pending_far),
      .shortfall(shortfall),
      .shortfall_sum(shortfall_sum),
      .reservation_total(reservation_total),
      .command(command),
      .owner(owner),
      .issue_tier(issue_tier),
      .pin_index(pin_index),
      .pin_free_index(pin_free_index),
      .flight_free_index(flight_free_index),
      .command_issue(command_issue),
      .quota_valid(quota_valid),
      .unpin_valid(unpin_valid),
      .command_quiet(command_quiet),
      .reply_fire(reply_fire),
      .reply_status(reply_status)
  );

  // Drive the migration request
  // Software commands go first: the automatic path issues only while no
  // command is being decided or queued. A command waiting for a migration to
  // end holds back only the commands behind it.
  assign issue_possible = regs.enable && !fatal && !(&flight_valid);
  assign issue_allowed  = issue_possible && command_quiet && !mreq_valid && settled;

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
  assign auto_change = command_issue || quota_valid || done_valid ||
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
    end else if (command_issue || quota_valid || done_valid || init_start || auto_valid) begin
      settle <= SETTLE_W'(SETTLE);
    end else if (settle != '0) begin
      settle <= settle - SETTLE_W'(1);
    end
  end

  assign settled = settle == '0;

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
      if (unpin_valid) begin
        pin_valid[pin_index] <= 1'b0;
      end
      if (command_issue && command.op == GX_CMD_PIN) begin
        pin_valid[pin_free_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (command_issue && command.op == GX_CMD_PIN) begin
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

  // The tier of a command is decided in the command pipeline
  logic unused_command;
  assign unused_command = ^command.tier;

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
