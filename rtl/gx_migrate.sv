// Migration engine

module gx_migrate
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Only the tier bases and the slot limits are read.
    input gx_regs_t regs,
    // verilator lint_on UNUSEDSIGNAL
    input logic     fatal,

    // Requests from the policy engine
    input  logic      mreq_valid,
    output logic      mreq_ready,
    input  gx_mreq_t  mreq,
    output logic      mdone_valid,
    output gx_mdone_t mdone,

    // Operations through the banks and their events
    output logic    [CFG.banks-1:0]                mop_valid,
    output gx_mop_t [CFG.banks-1:0]                mop,
    input  logic    [CFG.banks-1:0][CFG.hosts-1:0] mop_ready,
    input  logic    [CFG.banks-1:0]                mev_valid,
    input  gx_mev_t [CFG.banks-1:0]                mev,

    output gx_slot_view_t [CFG.slots-1:0] slot_view,

    // Copy writes and class responses of every channel
    output logic     [CFG.near_chans+CFG.far_chans-1:0]                creq_valid,
    input  logic     [CFG.near_chans+CFG.far_chans-1:0]                creq_ready,
    output gx_creq_t [CFG.near_chans+CFG.far_chans-1:0]                creq,
    input  logic     [CFG.near_chans+CFG.far_chans-1:0]                cres_valid,
    input  gx_cres_t [CFG.near_chans+CFG.far_chans-1:0]                cres,
    input  logic     [CFG.near_chans+CFG.far_chans-1:0]                held_done_valid,
    input  logic     [CFG.near_chans+CFG.far_chans-1:0][GX_SLOT_W-1:0] held_done_slot,

    // Frames
    input  logic      [1:0]                 frame_pop_valid,
    output logic      [1:0]                 frame_pop_ready,
    input  logic      [1:0][GX_FRAME_W-1:0] frame_pop,
    output logic                            frame_return_valid,
    output gx_frame_t                       frame_return,
    output logic                            dfree_valid,
    output gx_frame_t                       dfree,

    output logic      fault_valid,
    output gx_fault_t fault
);

  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned NEAR_CHANS = CFG.near_chans;
  localparam int unsigned FAR_CHANS = CFG.far_chans;
  localparam int unsigned CHANS = NEAR_CHANS + FAR_CHANS;
  localparam int unsigned CHAN_W = gx_log2(CHANS);
  localparam int unsigned BANK_W = gx_log2(BANKS);
  localparam int unsigned HOST_INDEX_W = gx_log2(HOSTS);
  localparam int unsigned SLOT_INDEX_W = gx_log2(SLOTS);
  localparam int unsigned TIERS = 2;
  localparam int unsigned OWNED_W = $clog2(SLOTS + 1);
  localparam int unsigned RETRY_W = 6;

  if (BANKS != 1 && BANKS != 4) begin : g_bank_check
    $error("gx_migrate: the bank hash needs 1 or 4 banks");
  end
  if (SLOTS > GX_MAX_SLOTS) begin : g_slot_check
    $error("gx_migrate: more slots than the slot field can name");
  end

  // Slot records
  logic [SLOTS-1:0] slot_free;
  logic [SLOTS-1:0] slot_busy;
  logic [SLOTS-1:0] slot_waiting;
  logic [SLOTS-1:0] slot_copying;
  logic [SLOTS-1:0][GX_HOST_W-1:0] host;
  logic [SLOTS-1:0][GX_POOL_PAGE_W-1:0] page;
  gx_mreq_reason_e [SLOTS-1:0] reason;
  gx_tier_e [SLOTS-1:0] dst_tier;
  logic [SLOTS-1:0][BANK_W-1:0] bank;
  logic [SLOTS-1:0][CHAN_W-1:0] src_chan;
  logic [SLOTS-1:0][CHAN_W-1:0] dst_chan;
  logic [SLOTS-1:0][GX_CPAGE_W-1:0] dst_cpage;
  logic [SLOTS-1:0] aborted;
  logic [SLOTS-1:0] op_want;
  gx_mop_t [SLOTS-1:0] op;
  logic [SLOTS-1:0] op_take;
  logic [SLOTS-1:0] report;
  gx_mdone_status_e [SLOTS-1:0] report_status;
  logic [SLOTS-1:0] release_frame;
  logic [SLOTS-1:0] release_deferred;
  gx_frame_t [SLOTS-1:0] release_value;
  logic [SLOTS-1:0] credit_request;
  logic [SLOTS-1:0] credit_grant;
  logic [SLOTS-1:0] reclaim_request;
  logic [SLOTS-1:0] reclaim_grant;
  logic [SLOTS-1:0][SLOTS-1:0] older;

  // Request stage
  logic ready_enable;
  logic request_valid;
  gx_mreq_t request;
  logic [SLOTS-1:0] page_match;
  logic [SLOTS-1:0] host_owned;
  logic [OWNED_W-1:0] owned_count;
  logic [4:0] slot_limit;
  logic [OWNED_W-1:0] running_count;
  logic host_full;
  logic host_running_full;
  logic refuse;
  logic request_fire;
  logic allocate;
  logic [SLOTS-1:0] allocate_pick;
  logic report_any;

  // Frame grants per tier
  logic [TIERS-1:0][SLOTS-1:0] frame_request;
  logic [TIERS-1:0][SLOTS-1:0] frame_arb_grant;
  logic [TIERS-1:0] frame_arb_valid;
  logic [TIERS-1:0][CHAN_W-1:0] frame_chan;
  logic [TIERS-1:0][GX_CPAGE_W-1:0] frame_cpage;
  logic [SLOTS-1:0] frame_grant;

  // Operation grants per bank
  logic [BANKS-1:0][SLOTS-1:0] bank_request;
  logic [BANKS-1:0][SLOTS-1:0] bank_grant;
  logic [BANKS-1:0][SLOT_INDEX_W-1:0] bank_grant_index;
  logic [BANKS-1:0][CHANS-1:0] chan_grant;
  logic [SLOTS-1:0] op_token;

  // Copy results per channel
  logic [CHANS-1:0] read_event;
  logic [CHANS-1:0] write_event;
  logic [CHANS-1:0][GX_SLOT_W-1:0] cres_slot;
  logic [CHANS-1:0][GX_LINE_W-1:0] cres_line;
  gx_cstatus_e [CHANS-1:0] cres_status;
  logic [CHANS-1:0] store_valid;
  logic [CHANS-1:0] release_valid;
  logic [CHANS-1:0][GX_DATA_W-1:0] store_data;
  logic [CHANS-1:0] discard_valid;
  logic [CHANS-1:0][GX_SLOT_W-1:0] discard_slot;

  // Completion outputs
  logic [SLOTS-1:0] report_pick;
  logic [SLOTS-1:0] release_pick;
  logic report_arb_valid;
  logic [SLOT_INDEX_W-1:0] report_index;
  logic release_arb_valid;
  logic [SLOT_INDEX_W-1:0] release_index;
  logic [RETRY_W-1:0] retry_timer;
  logic retry_tick;

  // Slice of a slot number that indexes the slot arrays
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SLOT_INDEX_W-1:0] slot_index(logic [GX_SLOT_W-1:0] slot);
    return slot[SLOT_INDEX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Slice of a host number that indexes per-host ports
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [HOST_INDEX_W-1:0] host_index(logic [GX_HOST_W-1:0] number);
    return number[HOST_INDEX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Channel that holds a frame
  function automatic logic [CHAN_W-1:0] chan_of(gx_tier_e tier, logic frame_low);
    logic [CHAN_W-1:0] chan;
    chan = '0;
    if (tier == GX_TIER_NEAR) begin
      chan[0] = (NEAR_CHANS == 2) && frame_low;
    end else begin
      chan[0] = (FAR_CHANS == 2) && frame_low;
      chan = chan + CHAN_W'(NEAR_CHANS);
    end
    return chan;
  endfunction

  // Channel page address of a frame
  function automatic logic [GX_CPAGE_W-1:0] cpage_of(gx_tier_e tier, logic [GX_FRAME_W-1:0] frame,
                                                     logic [GX_CPAGE_W-1:0] near_base,
                                                     logic [GX_CPAGE_W-1:0] far_base);
    logic channels_two;
    channels_two = (tier == GX_TIER_NEAR) ? (NEAR_CHANS == 2) : (FAR_CHANS == 2);
    return ((tier == GX_TIER_NEAR) ? near_base : far_base)
        + GX_CPAGE_W'(channels_two ? {1'b0, frame[GX_FRAME_W-1:1]} : frame);
  endfunction

  // Refuse requests until the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_enable <= 1'b0;
    end else begin
      ready_enable <= 1'b1;
    end
  end

  // Register the request
  assign mreq_ready = ready_enable && !request_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
      request <= '0;
    end else if (mreq_valid && mreq_ready) begin
      request_valid <= 1'b1;
      request <= mreq;
    end else if (request_fire) begin
      request_valid <= 1'b0;
    end
  end

  // Check the page, the free slots and the owner's limit
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      page_match[slot] = slot_busy[slot] && page[slot] == request.page;
      host_owned[slot] = !slot_free[slot] && host[slot] == request.host;
    end
    owned_count = '0;
    running_count = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      owned_count += OWNED_W'(host_owned[slot]);
      running_count += OWNED_W'(host_owned[slot] && slot_busy[slot]);
    end
    slot_limit = regs.host[request.host].slot_limit;
    host_full = slot_limit != '0 && 32'(owned_count) >= 32'(slot_limit);
    host_running_full = slot_limit != '0 && 32'(running_count) >= 32'(slot_limit);
    refuse = fatal || page_match != '0 || slot_busy == '1 || host_running_full;
  end

  // Refusals wait for the done port, slot reports go first
  // A request that finds no free slot, or whose host reaches its limit, only
  // because some slots still drain waits for one to drain instead of being
  // refused. Those migrations have reported, so software and the policy engine
  // count them as ended, and a refusal would fail a command that their own
  // count allows. The drain ends once the slot's held writes complete, so the
  // wait in the one request register is bounded.
  assign report_any = report != '0;
  assign request_fire = request_valid && (refuse ? !report_any : slot_free != '0 && !host_full);
  assign allocate = request_fire && !refuse;
  assign allocate_pick = slot_free & (~slot_free + SLOTS'(1));

  // Order the slots by allocation
  // A set bit older[a][b] marks slot a as allocated before slot b. A new slot
  // becomes the youngest, so the bits between any two slots in use agree.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older <= '0;
    end else if (allocate) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (allocate_pick[slot]) begin
          for (int other = 0; other < SLOTS; other++) begin
            older[slot][other] <= 1'b0;
            older[other][slot] <= other != slot;
          end
        end
      end
    end
  end

  // Grant free frames, one slot per tier each cycle
  for (genvar tier = 0; tier < TIERS; tier++) begin : g_frame
    always_comb begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        frame_request[tier][slot] = slot_waiting[slot] && !fatal
            && dst_tier[slot] == gx_tier_e'(tier);
      end
    end

    gx_rr_arb #(
        .N(SLOTS)
    ) u_frame_arb (
        .clk(clk),
        .rst_n(rst_n),
        .request(frame_request[tier]),
        .advance(frame_pop_ready[tier]),
        .grant(frame_arb_grant[tier]),
        // verilator lint_off PINCONNECTEMPTY
        .grant_index(),
        // verilator lint_on PINCONNECTEMPTY
        .grant_valid(frame_arb_valid[tier])
    );

    assign frame_pop_ready[tier] = frame_pop_valid[tier] && frame_arb_valid[tier];
    assign frame_chan[tier] = chan_of(gx_tier_e'(tier), frame_pop[tier][0]);
    assign frame_cpage[tier] = cpage_of(
        gx_tier_e'(tier), frame_pop[tier], regs.near_base, regs.far_base
    );
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      frame_grant[slot] = 1'b0;
      for (int tier = 0; tier < TIERS; tier++) begin
        frame_grant[slot] |= frame_pop_ready[tier] && frame_arb_grant[tier][slot];
      end
    end
  end

  // Offer each bank one operation of a host that can take it
  // The bank's ready is per host and does not depend on the offer, so the
  // engine picks among slots whose host is ready and every offer is taken.
  // Installs, commits and aborts go first, since there are few of them, and
  // then tokens of the oldest slot of a source channel, the channels taking
  // turns. Round robin over the slots kept every page of a channel copying at
  // the same pace, so all of them ran out of lines together and the channel
  // idled until the next pages started. The turns keep one channel's tokens,
  // which wait for its share in the sub-queues, from taking every sub-queue
  // credit of a host that copies on two channels.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      op_token[slot] = op[slot].kind == GX_MOP_TOKEN;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [SLOTS-1:0] control_request;
    logic [SLOTS-1:0] token_request;
    logic [SLOTS-1:0] pick_from;
    logic [CHANS-1:0] chan_request;
    logic [CHAN_W-1:0] chan_pick;
    logic chan_valid;

    always_comb begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        bank_request[b][slot] = op_want[slot] && bank[slot] == BANK_W'(b)
            && mop_ready[b][host_index(host[slot])];
      end
    end

    // Take turns between the source channels of the tokens
    always_comb begin
      for (int chan = 0; chan < CHANS; chan++) begin
        chan_request[chan] = 1'b0;
        for (int slot = 0; slot < SLOTS; slot++) begin
          chan_request[chan] |= bank_request[b][slot] && op_token[slot]
              && src_chan[slot] == CHAN_W'(chan);
        end
      end
    end

    gx_rr_arb #(
        .N(CHANS)
    ) u_chan_arb (
        .clk(clk),
        .rst_n(rst_n),
        .request(chan_request),
        .advance(chan_valid && control_request == '0),
        .grant(chan_grant[b]),
        .grant_index(chan_pick),
        .grant_valid(chan_valid)
    );

    // Pick the oldest slot of the first group that asks
    always_comb begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        control_request[slot] = bank_request[b][slot] && !op_token[slot];
        token_request[slot] = bank_request[b][slot] && op_token[slot] && src_chan[slot] == chan_pick;
      end
    end

    assign pick_from = (control_request != '0) ? control_request : token_request;

    always_comb begin
      bank_grant[b] = '0;
      bank_grant_index[b] = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        bank_grant[b][slot] = pick_from[slot];
        for (int other = 0; other < SLOTS; other++) begin
          if (pick_from[other] && older[other][slot]) begin
            bank_grant[b][slot] = 1'b0;
          end
        end
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (bank_grant[b][slot]) begin
          bank_grant_index[b] = SLOT_INDEX_W'(slot);
        end
      end
    end

    assign mop_valid[b] = bank_request[b] != '0;
    assign mop[b] = op[bank_grant_index[b]];
  end

  always_comb begin
    op_take = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (mop_valid[b]) begin
        op_take |= bank_grant[b];
      end
    end
  end

  // Sort copy results by channel
  always_comb begin
    for (int chan = 0; chan < CHANS; chan++) begin
      read_event[chan] = cres_valid[chan] && cres[chan].unit == GX_SRC_MIGRATE
          && cres[chan].kind == GX_CLS_COPY_READ;
      write_event[chan] = cres_valid[chan] && cres[chan].unit == GX_SRC_MIGRATE
          && cres[chan].kind == GX_CLS_COPY_WRITE;
      cres_slot[chan] = cres[chan].source[GX_LINE_W+:GX_SLOT_W];
      cres_line[chan] = cres[chan].source[GX_LINE_W-1:0];
      cres_status[chan] = cres[chan].status;
      store_valid[chan] = read_event[chan] && cres_status[chan] == GX_CRES_OKAY
          && slot_copying[slot_index(cres_slot[chan])];
      release_valid[chan] = read_event[chan] && !store_valid[chan];
      store_data[chan] = cres[chan].data;
    end
  end

  // Pace retries of operations whose table line could not be read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_timer <= '0;
    end else begin
      retry_timer <= retry_timer + RETRY_W'(1);
    end
  end
  assign retry_tick = retry_timer == '0;

  // Slots
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    gx_migrate_slot #(
        .CFG (CFG),
        .SLOT(slot)
    ) u_slot (
        .clk(clk),
        .rst_n(rst_n),
        .fatal(fatal),
        .retry_tick(retry_tick),
        .allocate(allocate && allocate_pick[slot]),
        .request(request),
        .frame_grant(frame_grant[slot]),
        .frame(frame_pop[dst_tier[slot]]),
        .frame_chan(frame_chan[dst_tier[slot]]),
        .frame_cpage(frame_cpage[dst_tier[slot]]),
        .op_want(op_want[slot]),
        .op(op[slot]),
        .op_take(op_take[slot]),
        .mev_valid(mev_valid),
        .mev(mev),
        .read_event(read_event),
        .write_event(write_event),
        .cres_slot(cres_slot),
        .cres_line(cres_line),
        .cres_status(cres_status),
        .held_done_valid(held_done_valid),
        .held_done_slot(held_done_slot),
        .discard_valid(discard_valid),
        .discard_slot(discard_slot),
        .credit_request(credit_request[slot]),
        .credit_grant(credit_grant[slot]),
        .reclaim_request(reclaim_request[slot]),
        .reclaim_grant(reclaim_grant[slot]),
        .report(report[slot]),
        .report_status(report_status[slot]),
        .report_taken(report_pick[slot]),
        .release_frame(release_frame[slot]),
        .release_deferred(release_deferred[slot]),
        .release_value(release_value[slot]),
        .release_taken(release_pick[slot]),
        .slot_free(slot_free[slot]),
        .slot_busy(slot_busy[slot]),
        .slot_waiting(slot_waiting[slot]),
        .slot_copying(slot_copying[slot]),
        .slot_host(host[slot]),
        .slot_page(page[slot]),
        .slot_reason(reason[slot]),
        .slot_dst_tier(dst_tier[slot]),
        .slot_bank(bank[slot]),
        .slot_src_chan(src_chan[slot]),
        .slot_dst_chan(dst_chan[slot]),
        .slot_dst_cpage(dst_cpage[slot]),
        .slot_aborted(aborted[slot]),
        .view(slot_view[slot])
    );
  end

  // Copy buffer and copy writes
  gx_copy_buffer #(
      .CFG(CFG)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .slot_older(older),
      .credit_request(credit_request),
      .credit_grant(credit_grant),
      .reclaim_request(reclaim_request),
      .reclaim_grant(reclaim_grant),
      .slot_source(src_chan),
      .slot_aborted(aborted),
      .slot_target(dst_chan),
      .slot_target_page(dst_cpage),
      .release_valid(release_valid),
      .store_valid(store_valid),
      .store_slot(cres_slot),
      .store_line(cres_line),
      .store_data(store_data),
      .discard_valid(discard_valid),
      .discard_slot(discard_slot),
      .creq_valid(creq_valid),
      .creq_ready(creq_ready),
      .creq(creq)
  );

  // Report finished slots and refusals
  gx_rr_arb #(
      .N(SLOTS)
  ) u_report_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(report),
      .advance(report_arb_valid),
      .grant(report_pick),
      .grant_index(report_index),
      .grant_valid(report_arb_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mdone_valid <= 1'b0;
      mdone <= '0;
      fault_valid <= 1'b0;
      fault <= '0;
    end else begin
      mdone_valid <= report_arb_valid || (request_fire && refuse);
      fault_valid <= report_arb_valid && report_status[report_index] == GX_MDONE_ABORTED;
      if (report_arb_valid) begin
        mdone.status <= report_status[report_index];
        mdone.reason <= reason[report_index];
        mdone.host <= host[report_index];
        mdone.page <= page[report_index];
        mdone.dst_tier <= dst_tier[report_index];
        fault.code <= GX_FAULT_COPY;
        fault.host <= host[report_index];
        fault.tag <= '0;
        fault.info <= GX_AXI_ADDR_W'(page[report_index]);
      end else if (request_fire && refuse) begin
        mdone.status <= GX_MDONE_REFUSED;
        mdone.reason <= request.reason;
        mdone.host <= request.host;
        mdone.page <= request.page;
        mdone.dst_tier <= request.dst_tier;
      end
    end
  end

  // Release frames of finished slots
  gx_rr_arb #(
      .N(SLOTS)
  ) u_release_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(release_frame),
      .advance(release_arb_valid),
      .grant(release_pick),
      .grant_index(release_index),
      .grant_valid(release_arb_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_return_valid <= 1'b0;
      frame_return <= '0;
      dfree_valid <= 1'b0;
      dfree <= '0;
    end else begin
      frame_return_valid <= release_arb_valid && !release_deferred[release_index];
      dfree_valid <= release_arb_valid && release_deferred[release_index];
      if (release_arb_valid) begin
        frame_return <= release_value[release_index];
        dfree <= release_value[release_index];
      end
    end
  end

`ifndef SYNTHESIS
  logic [CHANS-1:0] read_off_channel;
  logic [BANKS-1:0] mev_off_bank;
  logic [BANKS-1:0] mop_not_ready;
  logic page_twice;
  logic [SLOTS-1:0][SLOTS-1:0] older_transposed;

  always_comb begin
    for (int chan = 0; chan < CHANS; chan++) begin
      read_off_channel[chan] = read_event[chan] &&
          src_chan[slot_index(cres_slot[chan])] != CHAN_W'(chan);
    end
    for (int b = 0; b < BANKS; b++) begin
      mev_off_bank[b]  = mev_valid[b] && bank[slot_index(mev[b].slot)] != BANK_W'(b);
      mop_not_ready[b] = mop_valid[b] && !mop_ready[b][host_index(mop[b].host)];
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int other = 0; other < SLOTS; other++) begin
        older_transposed[slot][other] = older[other][slot];
      end
    end
    page_twice = 1'b0;
    for (int first = 0; first < SLOTS; first++) begin
      for (int second = first + 1; second < SLOTS; second++) begin
        page_twice |= slot_view[first].active && slot_view[second].active
            && page[first] == page[second];
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_assert
    a_chan_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(chan_grant[b]));

    a_one_op_grant :
    assert property (@(posedge clk) disable iff (!rst_n) bank_request[b] != '0 |-> $onehot(
        bank_grant[b]
    ));
  end

  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n) (older & older_transposed) == '0);

  a_mev_from_page_bank :
  assert property (@(posedge clk) disable iff (!rst_n) mev_off_bank == '0);

  a_copy_read_on_source :
  assert property (@(posedge clk) disable iff (!rst_n) read_off_channel == '0);

  a_mop_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) mop_not_ready == '0);

  a_frame_pop_only_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (frame_pop_ready & ~frame_pop_valid) == '0);

  a_one_slot_per_page :
  assert property (@(posedge clk) disable iff (!rst_n) !page_twice);

  a_allocate_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) allocate |-> $onehot(allocate_pick));

  a_one_done_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(report_arb_valid && request_fire && refuse));

  // A request waiting for a drain keeps its place
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    request_valid && !request_fire |=> request_valid && $stable(request));

  c_request_waits_for_drain :
  cover property (@(posedge clk) disable iff (!rst_n) request_valid && !refuse && host_full);

  c_drain_wait_no_slot_free :
  cover property (@(posedge clk) disable iff (!rst_n) request_valid && !refuse && slot_free == '0);

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !mreq_ready && mop_valid == '0 && creq_valid == '0);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        mreq_valid,
        mev_valid,
        mop_ready,
        cres_valid,
        held_done_valid,
        frame_pop_valid,
        creq_ready,
        fatal
      }
  ));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        mreq_ready,
        mdone_valid,
        mop_valid,
        creq_valid,
        frame_pop_ready,
        frame_return_valid,
        dfree_valid,
        fault_valid
      }
  ));
`endif

endmodule
