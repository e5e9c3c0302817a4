// Remap bank queues and arbiter

module gx_bank_queue
  import gx_pkg::*;
  import gx_remap_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter int unsigned MISS_PER_HOST = 8,
    localparam int unsigned NC = CFG.near_chans + CFG.far_chans
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The unit reads only a few register fields.
    input gx_regs_t regs,
    // verilator lint_on UNUSEDSIGNAL

    // Requests from the decoders
    input logic [CFG.hosts-1:0] dreq_valid,
    output logic [CFG.hosts-1:0] dreq_ready,
    input gx_dreq_t [CFG.hosts-1:0] dreq,

    // Migration operations
    input logic mop_valid,
    input gx_mop_t mop,
    output logic [CFG.hosts-1:0] mop_ready,

    // Cold scanner visits
    input logic scan_valid,
    output logic scan_ready,
    input gx_scan_t scan,

    // Credits coming back
    input logic [NC-1:0][CFG.hosts-1:0] xq_release,
    input logic [CFG.hosts-1:0][1:0] xq_return,
    input logic [CFG.hosts-1:0] miss_return,
    input logic [CFG.hosts-1:0] error_return,
    input logic mop_done,

    // Operations of the miss buffer and the write-back buffer
    input logic [CFG.hosts-1:0] internal_valid,
    input gx_rop_t [CFG.hosts-1:0] internal_op,
    input logic [CFG.hosts-1:0][GX_MISS_W-1:0] free_entry,
    input logic relock_valid,
    input gx_rop_t relock_op,

    // Grants held back for the remap write queue
    input gx_grant_hold_t grant_hold,

    // A fill charged for its request that installed nothing
    input logic [CFG.hosts-1:0] fill_refund,

    // Granted operation
    output logic grant_valid,
    output gx_rop_t grant_op
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned HOST_INDEX_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;

  // Index of a host field, which is as wide as the largest build
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [HOST_INDEX_W-1:0] host_index(logic [GX_HOST_W-1:0] host);
    return host[HOST_INDEX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL
  localparam int unsigned XQ_SPARE = 1;
  localparam int unsigned XQ_W = $clog2(CFG.xq_depth + XQ_SPARE + 1);
  localparam int unsigned MISS_W = $clog2(MISS_PER_HOST + 1);
  localparam int unsigned RELEASE_W = $clog2(NC + 3);
  localparam int unsigned MOP_LIMIT = mop_limit(CFG.mshrs);
  localparam int unsigned PENDING_W = $clog2(MOP_LIMIT + 1);
  localparam int unsigned MOP_FIFO_DEPTH = 2;

  // Grants between two migration operations while hosts wait
  localparam int unsigned MOP_GAP = 3;
  localparam int unsigned GAP_W = $clog2(MOP_GAP + 1);

  logic [HOSTS-1:0] fifo_valid;
  logic [HOSTS-1:0] fifo_pop;
  gx_dreq_t [HOSTS-1:0] fifo_head;
  logic [HOSTS-1:0][XQ_W-1:0] xq_avail;
  logic [HOSTS-1:0] xq_place;
  logic [HOSTS-1:0][MISS_W-1:0] miss_avail;
  logic [HOSTS-1:0][1:0] xq_take;
  logic [HOSTS-1:0][1:0] miss_take;
  logic [HOSTS-1:0][RELEASE_W-1:0] xq_give;
  logic [HOSTS-1:0][1:0] miss_give;

  logic mop_fifo_ready;
  logic mop_accept;
  logic mop_in_valid;
  gx_mop_t mop_in;
  logic [HOST_INDEX_W-1:0] mop_in_host;
  logic mop_in_token;
  logic mop_in_move;
  logic mop_head_valid;
  logic mop_pop;
  gx_mop_t mop_head;
  logic [PENDING_W-1:0] mop_pending;
  logic [GAP_W-1:0] mop_gap;
  logic mop_claim;

  logic visit_valid;
  logic visit_pop;
  gx_scan_t visit_head;
  logic [1:0] visit_miss_need;
  logic visit_eligible;

  logic [HOSTS-1:0] new_ready;
  logic [HOSTS-1:0] host_request;
  logic [HOSTS-1:0] held;
  logic [HOSTS-1:0] spare_request;
  logic [HOSTS-1:0] spare_upper;
  logic [HOSTS-1:0] spare_tiered;
  logic [HOSTS-1:0] tier_request;
  logic [GX_RATE_BURST_W-1:0] bank_burst;
  logic [HOSTS-1:0] host_empty;
  logic [HOSTS-1:0][1:0] rate_charge;
  logic [HOSTS-1:0] in_rate;
  logic [HOSTS-1:0] weighted_grant;
  logic [HOST_INDEX_W-1:0] weighted_host;
  logic weighted_valid;
  logic weighted_ok;
  logic [HOSTS-1:0] spare_grant;
  logic [HOST_INDEX_W-1:0] spare_host;
  logic spare_valid;
  logic [HOSTS-1:0] host_grant;
  logic [HOST_INDEX_W-1:0] granted_host;
  logic host_grant_valid;
  logic [HOSTS-1:0][GX_WEIGHT_W-1:0] weight;
  logic grant_relock;
  logic writer_held;
  logic bubble;
  logic grant_visit;
  logic grant_mop;
  logic grant_host;
  gx_rop_t new_op;
  gx_rop_t mop_op;
  gx_rop_t visit_op;

  // Per-host request queues
  for (genvar host = 0; host < HOSTS; host++) begin : g_host
    gx_fifo #(
        .T(gx_dreq_t),
        .DEPTH(CFG.bank_queue_depth)
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(dreq_valid[host]),
        .push_ready(dreq_ready[host]),
        .push_data(dreq[host]),
        .pop_valid(fifo_valid[host]),
        .pop_ready(fifo_pop[host]),
        .pop_data(fifo_head[host]),
        // verilator lint_off PINCONNECTEMPTY
        .count()
        // verilator lint_on PINCONNECTEMPTY
    );

    // Translated sub-queue entries of this host in this bank
    // The counter holds one spare place above the sub-queue depth. An
    // operation is admitted while a place is free besides the spare, and a
    // write then takes two, so it may use the spare. The two halves of a
    // split write go to different channels, so no sub-queue gets more entries
    // than there are operations, and at most xq_depth operations hold places.
    gx_credit #(
        .MAX(CFG.xq_depth + XQ_SPARE),
        .INIT(CFG.xq_depth + XQ_SPARE),
        .TAKE_W(2),
        .GIVE_W(RELEASE_W)
    ) u_xq_credit (
        .clk  (clk),
        .rst_n(rst_n),
        .take (xq_take[host]),
        .give (xq_give[host]),
        .avail(xq_avail[host])
    );

    // Miss buffer entries of this host
    gx_credit #(
        .MAX(MISS_PER_HOST),
        .INIT(MISS_PER_HOST),
        .TAKE_W(2),
        .GIVE_W(2)
    ) u_miss_credit (
        .clk  (clk),
        .rst_n(rst_n),
        .take (miss_take[host]),
        .give (miss_give[host]),
        .avail(miss_avail[host])
    );
  end

  // Find hosts with a sub-queue place free besides the spare
  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      xq_place[host] = 32'(xq_avail[host]) > XQ_SPARE;
    end
  end

  // Sum the credits returned this cycle
  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      xq_give[host] = RELEASE_W'(xq_return[host]);
      for (int chan = 0; chan < NC; chan++) begin
        xq_give[host] = xq_give[host] + RELEASE_W'(xq_release[chan][host]);
      end
      miss_give[host] = 2'(miss_return[host]) + 2'(error_return[host]);
    end
  end

  // Migration operation input register
  // An operation is registered on arrival and takes its credit in the next
  // cycle, ahead of the host requests, so the offer of the migration engine
  // never reaches the arbiter or the RAM address in its own cycle.
  assign mop_in_host = host_index(mop_in.host);
  assign mop_in_token = (mop_in.kind == GX_MOP_TOKEN);
  assign mop_in_move = mop_in_valid && mop_fifo_ready
      && (mop_in_token ? xq_place[mop_in_host] : miss_avail[mop_in_host] != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mop_in_valid <= 1'b0;
      mop_in <= '0;
    end else begin
      if (mop_accept) begin
        mop_in_valid <= 1'b1;
        mop_in <= mop;
      end else if (mop_in_move) begin
        mop_in_valid <= 1'b0;
      end
    end
  end

  // Migration operation queue
  // A token takes its translated sub-queue entry and the other kinds a miss
  // buffer entry as they enter.
  gx_fifo #(
      .T(gx_mop_t),
      .DEPTH(MOP_FIFO_DEPTH)
  ) u_mop_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(mop_in_move),
      .push_ready(mop_fifo_ready),
      .push_data(mop_in),
      .pop_valid(mop_head_valid),
      .pop_ready(mop_pop),
      .pop_data(mop_head),
      // verilator lint_off PINCONNECTEMPTY
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Ready is the same for every kind so that it never depends on the
  // operation offered. A waiting visit keeps one place of the pending count
  // for itself, so a steady stream of migration operations cannot hold it off.
  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      mop_ready[host] = mop_fifo_ready && (!mop_in_valid || mop_in_move)
          && xq_place[host] && miss_avail[host] != '0
          && 32'(mop_pending) + 32'(visit_valid) < MOP_LIMIT;
    end
  end

  assign mop_accept = mop_valid && mop_ready[host_index(mop.host)];
  assign mop_claim  = mop_accept && mop.kind != GX_MOP_TOKEN;

  // Count the operations that may wait on a table fetch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mop_pending <= '0;
    end else begin
      mop_pending <= mop_pending
          + (mop_claim ? PENDING_W'(1) : '0)
          + (grant_visit ? PENDING_W'(1) : '0)
          - (mop_done ? PENDING_W'(1) : '0);
    end
  end

  // Scanner visits
  // A visit takes its owner's miss-buffer credit when it is granted, and one
  // more is needed when a migration operation of that host takes one at once.
  gx_fifo #(
      .T(gx_scan_t),
      .DEPTH(1)
  ) u_visit_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(scan_valid),
      .push_ready(scan_ready),
      .push_data(scan),
      .pop_valid(visit_valid),
      .pop_ready(visit_pop),
      .pop_data(visit_head),
      // verilator lint_off PINCONNECTEMPTY
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_comb begin
    visit_miss_need = (mop_in_move && !mop_in_token && mop_in.host == visit_head.host) ?
        2'd2 : 2'd1;
    visit_eligible = visit_valid && 32'(mop_pending) < MOP_LIMIT &&
        32'(miss_avail[host_index(visit_head.host)]) >= 32'(visit_miss_need);
  end

  // New host requests with their credits
  // A migration operation entering its queue in the same cycle has taken a
  // credit first, so a request needs one more. A host whose next operation
  // writes a line is held while the write queue lacks room for it.
  always_comb begin
    logic [2:0] xq_need;
    logic [1:0] miss_need;
    for (int host = 0; host < HOSTS; host++) begin
      xq_need   = 3'(XQ_SPARE + 1);
      miss_need = 2'd1;
      if (mop_in_move && mop_in.host == GX_HOST_W'(host)) begin
        if (mop_in_token) begin
          xq_need = xq_need + 3'd1;
        end else begin
          miss_need = 2'd2;
        end
      end
      new_ready[host] = fifo_valid[host] && 32'(xq_avail[host]) >= 32'(xq_need)
          && 32'(miss_avail[host]) >= 32'(miss_need);
      host_request[host] = internal_valid[host] || new_ready[host];
      held[host] = internal_valid[host] && rop_writes_line(internal_op[host].kind) &&
          grant_hold.no_room;
      weight[host] = regs.host[host].weight;
    end
  end

  // Charge every grant to its host
  // An operation that writes a line costs the bank a write bubble as well, so
  // it counts as two grants, and a fill that carries its request three.
  // Scanner visits are charged to no host and take their cycle from all of
  // them.
  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      host_empty[host]  = !fifo_valid[host] && !internal_valid[host];
      rate_charge[host] = '0;
      if (grant_relock && relock_op.host == GX_HOST_W'(host)) begin
        rate_charge[host] = 2'd2;
      end
      if (grant_mop && mop_head.host == GX_HOST_W'(host)) begin
        rate_charge[host] = (mop_head.kind == GX_MOP_TOKEN) ? 2'd1 : 2'd2;
      end
      if (grant_host && granted_host == HOST_INDEX_W'(host)) begin
        if (grant_op.kind == GX_ROP_FILL) begin
          rate_charge[host] = grant_op.with_request ? 2'd3 : 2'd2;
        end else begin
          rate_charge[host] = 2'd1;
        end
      end
    end
  end

  // Keep a burst of at least 2, so that three grants charged at once to a
  // counter at the weight sum stay within its floor
  assign bank_burst = (regs.rate_burst < GX_RATE_BURST_W'(2)) ? GX_RATE_BURST_W'(2) :
      regs.rate_burst;

  gx_rate_tier #(
      .HOSTS(HOSTS),
      .WEIGHT_W(GX_WEIGHT_W),
      .BURST_W(GX_RATE_BURST_W),
      .WINDOW_W(GX_RATE_WINDOW_W),
      .CHARGE_W(2)
  ) u_rate (
      .clk(clk),
      .rst_n(rst_n),
      .weight(weight),
      .burst(bank_burst),
      .window(regs.rate_window),
      .offered(!grant_visit),
      .charge(rate_charge),
      .refund(fill_refund),
      .empty(host_empty),
      .request(host_request),
      .in_rate(in_rate),
      .tiered(tier_request)
  );

  // Weighted round robin over hosts, within the tier served
  // A replay, fill or parked retry is granted in the turn of its host, so a
  // host's misses come out of its own share of the bank.
  gx_wrr_arb #(
      .N(HOSTS),
      .WEIGHT_W(GX_WEIGHT_W)
  ) u_host_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(tier_request),
      .weight(weight),
      .advance(grant_host && weighted_ok),
      .grant(weighted_grant),
      .grant_index(weighted_host),
      .grant_valid(weighted_valid)
  );

  // Grant another host in place of a held one
  // The weighted round robin keeps its pointer and turn, so the held host
  // loses none of its turn, and the others take the cycle in plain rotation.
  always_comb begin
    spare_request = host_request & ~held;
    spare_upper   = spare_request & in_rate;
    spare_tiered  = (spare_upper != '0) ? spare_upper : spare_request;
  end

  gx_rr_arb #(
      .N(HOSTS)
  ) u_spare_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(spare_tiered),
      .advance(grant_host && !weighted_ok),
      .grant(spare_grant),
      .grant_index(spare_host),
      .grant_valid(spare_valid)
  );

  assign weighted_ok = weighted_valid && !held[weighted_host];
  assign host_grant = weighted_ok ? weighted_grant : spare_grant;
  assign granted_host = weighted_ok ? weighted_host : spare_host;
  assign host_grant_valid = weighted_ok || spare_valid;

  // Leave a cycle empty for the write queue
  // A queued line waits while a host within its rate has a request. It takes
  // a cycle that only hosts outside their rate want, or one as soon as a line
  // writer is held back for room.
  always_comb begin
    writer_held = relock_valid || (mop_head_valid && rop_writes_line(mop_op.kind));
    for (int host = 0; host < HOSTS; host++) begin
      writer_held |= internal_valid[host] && rop_writes_line(internal_op[host].kind);
    end
    writer_held &= grant_hold.no_room;
  end

  assign bubble = grant_hold.waiting && (writer_held || (host_request & in_rate) == '0);

  // Relocks first, then a visit or a migration operation within their share
  assign grant_relock = relock_valid && !bubble && !grant_hold.no_room;
  assign grant_visit = !bubble && !grant_relock && visit_eligible
      && (mop_gap == '0 || !host_grant_valid);
  assign grant_mop = !bubble && !(grant_hold.no_room && rop_writes_line(
      mop_op.kind
  )) && !grant_relock && !grant_visit && mop_head_valid && (mop_gap == '0 || !host_grant_valid);
  assign grant_host = !bubble && !grant_relock && !grant_visit && !grant_mop && host_grant_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mop_gap <= '0;
    end else if (grant_mop || grant_visit) begin
      mop_gap <= GAP_W'(MOP_GAP);
    end else if (mop_gap != '0) begin
      mop_gap <= mop_gap - GAP_W'(1);
    end
  end

  // Form the operations
  always_comb begin
    gx_dreq_t head;
    head = fifo_head[granted_host];
    new_op = '0;
    new_op.kind = (head.op == GX_OP_WRITE) ? GX_ROP_WRITE : GX_ROP_READ;
    new_op.source = GX_RSRC_NEW;
    new_op.host[HOST_INDEX_W-1:0] = granted_host;
    new_op.entry = free_entry[granted_host];
    new_op.tag = head.tag;
    new_op.wdb_index = head.wdb_index;
    new_op.page = head.page;
    new_op.line = head.line;

    mop_op = '0;
    case (mop_head.kind)
      GX_MOP_INSTALL: mop_op.kind = GX_ROP_INSTALL;
      GX_MOP_TOKEN: mop_op.kind = GX_ROP_TOKEN;
      GX_MOP_COMMIT: mop_op.kind = GX_ROP_COMMIT;
      default: mop_op.kind = GX_ROP_ABORT;
    endcase
    mop_op.source = GX_RSRC_NEW;
    mop_op.host = mop_head.host;
    mop_op.entry = free_entry[host_index(mop_head.host)];
    mop_op.page = mop_head.page;
    mop_op.line = mop_head.line;
    mop_op.slot = mop_head.slot;
    mop_op.dst_tier = mop_head.dst_tier;

    visit_op = '0;
    visit_op.kind = GX_ROP_VISIT;
    visit_op.source = GX_RSRC_NEW;
    visit_op.host = visit_head.host;
    visit_op.entry = free_entry[host_index(visit_head.host)];
    visit_op.page = {visit_head.tline, GX_SLOT_IN_TLINE_W'(0)};
  end

  always_comb begin
    grant_valid = grant_relock || grant_visit || grant_mop || grant_host;
    if (grant_relock) begin
      grant_op = relock_op;
    end else if (grant_visit) begin
      grant_op = visit_op;
    end else if (grant_mop) begin
      grant_op = mop_op;
    end else if (internal_valid[granted_host]) begin
      grant_op = internal_op[granted_host];
    end else begin
      grant_op = new_op;
    end
  end

  // Pop the queues and take the credits
  assign mop_pop   = grant_mop;
  assign visit_pop = grant_visit;

  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      fifo_pop[host]  = grant_host && host_grant[host] && !internal_valid[host];
      xq_take[host]   = '0;
      miss_take[host] = '0;
      if (fifo_pop[host]) begin
        xq_take[host]   = (fifo_head[host].op == GX_OP_WRITE) ? 2'd2 : 2'd1;
        miss_take[host] = 2'd1;
      end
      if (grant_visit && visit_head.host == GX_HOST_W'(host)) begin
        miss_take[host] = 2'd1;
      end
      if (mop_in_move && mop_in.host == GX_HOST_W'(host)) begin
        if (mop_in_token) begin
          xq_take[host] = xq_take[host] + 2'd1;
        end else begin
          miss_take[host] = miss_take[host] + 2'd1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_bubble_empty :
  assert property (@(posedge clk) disable iff (!rst_n) bubble |-> !grant_valid);

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {grant_relock, grant_visit, grant_mop, grant_host}
  ));

  a_scan_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(scan_valid));

  a_scan_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) scan_valid |-> !$isunknown(scan));

  logic scan_stalled;
  assign scan_stalled = scan_valid && !scan_ready;

  a_scan_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) scan_stalled |=> scan_valid);

  a_scan_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n) scan_stalled |=> $stable(scan));

  a_visit_credit :
  assert property (@(posedge clk) disable iff (!rst_n) grant_visit |-> miss_avail[host_index(
      visit_head.host
  )] != '0);

  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(mop_pending) <= MOP_LIMIT);

  a_pending_done :
  assert property (@(posedge clk) disable iff (!rst_n) mop_done |-> mop_pending != '0);

  a_mop_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(mop_valid));

  a_mop_host_known :
  assert property (@(posedge clk) disable iff (!rst_n) mop_valid |-> !$isunknown(mop));

  a_dreq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(dreq_valid));

  a_tier_served_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_host && (host_request & ~held & in_rate) != '0 |-> in_rate[granted_host]);

  a_held_not_granted :
  assert property (@(posedge clk) disable iff (!rst_n) grant_host |-> !held[granted_host]);

  a_refund_after_charge :
  assert property (@(posedge clk) disable iff (!rst_n) fill_refund != '0 |-> $onehot(fill_refund));

  for (genvar host = 0; host < HOSTS; host++) begin : g_xq_checks
    a_admit_on_place :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_pop[host] |-> xq_place[host]);

    a_token_on_place :
    assert property (@(posedge clk) disable iff (!rst_n)
      mop_in_move && mop_in_token && mop_in_host == HOST_INDEX_W'(host) |-> xq_place[host]);
  end

  a_internal_granted_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_host |-> !(internal_valid[granted_host] && fifo_pop[granted_host]));
`endif

endmodule
