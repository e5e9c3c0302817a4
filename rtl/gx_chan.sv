// Memory channel scheduler and AXI4 manager

module gx_chan
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter bit NEAR = 1'b1,
    parameter int unsigned CHAN = 0,
    parameter type axi_req_t = gx_axi_req_t,
    parameter type axi_rsp_t = gx_axi_rsp_t
) (
    input logic     clk,
    input logic     rst_n,
    input gx_regs_t regs,

    // Translated sub-queues
    input  logic     [CFG.banks-1:0]                xq_valid,
    input  gx_xreq_t [CFG.banks-1:0]                xq,
    output logic     [CFG.banks-1:0][CFG.hosts-1:0] xq_release,

    // Class ports
    input  logic     [CFG.banks+1:0] creq_valid,
    output logic     [CFG.banks+1:0] creq_ready,
    input  gx_creq_t [CFG.banks+1:0] creq,
    output logic     [CFG.hosts-1:0] creq_host_ready,
    output logic                     cres_valid,
    output gx_cres_t                 cres,

    // Migration
    input  gx_slot_view_t [CFG.slots-1:0] slot_view,
    output logic                          held_done_valid,
    output logic          [GX_SLOT_W-1:0] held_done_slot,

    // Write data
    output logic                      wdb_read_valid,
    output logic      [GX_HOST_W-1:0] wdb_read_host,
    output logic      [ GX_WDB_W-1:0] wdb_read_index,
    input  logic      [CFG.hosts-1:0] wdb_read_grant,
    input  gx_wdata_t [CFG.hosts-1:0] wdb_read_data,

    // Completions, one bus per host
    output logic    [CFG.hosts-1:0] cpl_valid,
    output gx_cpl_t [CFG.hosts-1:0] cpl,
    input  logic    [CFG.hosts-1:0] cpl_ready,

    output logic [GX_EPOCHS-1:0][1:0] epoch_done,

    // AXI4 manager
    output axi_req_t axi_req,
    input  axi_rsp_t axi_rsp,

    // HOST_MEM faults, and those dropped on the way (read, write)
    output logic            fault_valid,
    output gx_fault_t       fault,
    output logic      [1:0] fault_lost
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned QUEUES = BANKS * HOSTS;
  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned HOST_W = gx_log2(HOSTS);
  localparam int unsigned QUEUE_W = gx_log2(QUEUES);
  localparam int unsigned TRACKER_W = gx_log2(CFG.trackers);
  localparam int unsigned POOL = CFG.trackers - CFG.table_trackers - CFG.copy_trackers;
  localparam int unsigned HASH_W = 12;
  localparam int unsigned TOKEN_COUNT_W = $clog2(CFG.class_depth + 1);

  if (TRACKER_W > GX_AXI_ID_W) begin : g_id_check
    $error("gx_chan: tracker index does not fit the AXI ID");
  end
  if (CHAN >= GX_MAX_CHANS) begin : g_chan_check
    $error("gx_chan: CHAN out of range");
  end

  // Sub-queue heads and candidates
  logic [QUEUES-1:0] head_valid;
  gx_xreq_t [QUEUES-1:0] head;
  logic [QUEUES-1:0] next_valid;
  gx_xreq_t [QUEUES-1:0] next;
  logic [QUEUES-1:0][HASH_W-1:0] head_hash;
  logic [QUEUES-1:0][HASH_W-1:0] next_hash;
  logic [QUEUES-1:0][HASH_W-1:0] read_cand_hash;
  logic [QUEUES-1:0][HASH_W-1:0] write_cand_hash;
  logic [QUEUES-1:0] queue_pop;
  logic [QUEUES-1:0] queue_pop_next;
  logic [QUEUES-1:0] read_cand_valid;
  gx_xreq_t [QUEUES-1:0] read_cand_entry;
  logic [QUEUES-1:0] read_cand_position;
  logic [QUEUES-1:0] read_cand_spec;
  logic [QUEUES-1:0] read_cand_charged;
  logic [QUEUES-1:0] write_cand_valid;
  gx_xreq_t [QUEUES-1:0] write_cand_entry;
  logic [QUEUES-1:0] write_cand_position;
  logic [QUEUES-1:0] write_cand_spec;
  logic [QUEUES-1:0] write_cand_charged;
  logic [SLOTS-1:0] held_waiting;
  logic [SLOTS-1:0] slot_aborted;
  logic [SLOTS-1:0][HOST_W-1:0] slot_host;
  logic [HOSTS-1:0] hint;
  logic [TOKEN_COUNT_W-1:0] token_count;
  logic [HOSTS-1:0][GX_WEIGHT_W-1:0] weight;
  logic [HOSTS-1:0][8:0] tracker_min;
  logic [HOSTS-1:0][8:0] tracker_max;
  logic [HOSTS-1:0] host_empty;
  logic [HOSTS-1:0] read_in_rate;

  // Read selection and issue
  logic read_pick_valid;
  logic [QUEUE_W-1:0] read_pick_queue;
  gx_xreq_t read_pick_entry;
  logic read_pick_spec;
  logic read_pick_charged;
  logic read_valid;
  logic [QUEUE_W-1:0] read_queue;
  logic [QUEUES-1:0] read_onehot;
  logic read_position;
  logic [HASH_W-1:0] read_pick_hash;
  gx_xreq_t read_entry;
  logic [HASH_W-1:0] read_hash;
  logic [HOST_W-1:0] read_host;
  logic read_conflict;
  logic [TRACKER_W-1:0] read_conflict_tracker;
  logic read_ok;
  logic [TRACKER_W-1:0] read_tracker;
  logic [POOL-1:0] read_tracker_onehot;
  logic read_ready;
  logic read_want;
  logic read_move;
  logic read_issue;
  logic read_cancel;
  logic read_load;
  logic [HOSTS-1:0] read_refund;
  logic [HOSTS-1:0] read_charge;

  // Write selection and issue
  logic write_pick_valid;
  logic [QUEUE_W-1:0] write_pick_queue;
  gx_xreq_t write_pick_entry;
  logic write_pick_spec;
  logic write_pick_charged;
  logic write_valid;
  logic [QUEUE_W-1:0] write_queue;
  logic [QUEUES-1:0] write_onehot;
  logic write_position;
  logic [HASH_W-1:0] write_pick_hash;
  gx_xreq_t write_entry;
  logic write_drop;
  logic [HASH_W-1:0] write_hash;
  logic [HOST_W-1:0] write_host;
  logic write_conflict;
  logic [TRACKER_W-1:0] write_conflict_tracker;
  logic write_ok;
  logic [TRACKER_W-1:0] write_tracker;
  logic [POOL-1:0] write_tracker_onehot;
  logic write_ready;
  logic write_issue;
  logic write_cancel;
  logic write_done;
  logic write_load;
  logic [HOSTS-1:0] write_refund;
  logic [HOSTS-1:0] write_charge;

  // Class traffic
  logic class_read_issue;
  logic [TRACKER_W-1:0] class_read_tracker;
  logic [GX_CADDR_W-1:0] class_read_caddr;
  logic class_write_issue;
  logic [TRACKER_W-1:0] class_write_tracker;
  logic [GX_CADDR_W-1:0] class_write_caddr;
  logic [GX_DATA_W-1:0] class_write_data;
  logic class_read_charge_valid;
  logic [HOST_W-1:0] class_read_charge_host;
  logic class_write_charge_valid;
  logic [HOST_W-1:0] class_write_charge_host;

  // Copies on pool trackers
  logic copy_read_ok;
  logic copy_write_ok;
  logic class_read_borrow;
  logic class_write_borrow;
  logic borrow_free_valid;
  logic [TRACKER_W-1:0] borrow_free_tracker;
  logic r_borrowed;
  logic b_borrowed;

  // AXI port
  logic ar_room;
  logic aw_room;
  logic w_room;
  logic ar_class_transfer;
  logic aw_class_transfer;
  logic r_valid;
  logic [TRACKER_W-1:0] r_id;
  logic r_error;
  logic [GX_DATA_W-1:0] r_data;
  logic b_valid;
  logic [TRACKER_W-1:0] b_id;
  logic b_error;
  logic r_host;
  logic b_host;

  // Trackers returned by the read and write ports
  logic [1:0] free_valid;
  logic [1:0][HOST_W-1:0] free_host;
  logic [1:0][TRACKER_W-1:0] free_tracker;

  // Unpack per-host settings
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      weight[h] = regs.host[h].weight;
      tracker_min[h] = regs.host[h].tracker_min;
      tracker_max[h] = regs.host[h].tracker_max;
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_aborted
    assign slot_aborted[s] = slot_view[s].aborted;
    assign slot_host[s] = HOST_W'(slot_view[s].host);
  end

  // Find hosts with no sub-queue entry
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      host_empty[h] = 1'b1;
      for (int b = 0; b < BANKS; b++) begin
        host_empty[h] &= !head_valid[b*HOSTS+h];
      end
    end
  end

  // Keep the sub-queues of each bank
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    gx_chan_subq_bank #(
        .CFG   (CFG),
        .HASH_W(HASH_W)
    ) u_subq (
        .clk(clk),
        .rst_n(rst_n),
        .push(xq_valid[b]),
        .push_data(xq[b]),
        .pop(queue_pop[b*HOSTS+:HOSTS]),
        .pop_next(queue_pop_next[b*HOSTS+:HOSTS]),
        .read_valid(read_valid),
        .read_onehot(read_onehot[b*HOSTS+:HOSTS]),
        .read_position(read_position),
        .write_valid(write_valid),
        .write_onehot(write_onehot[b*HOSTS+:HOSTS]),
        .write_position(write_position),
        .head_valid(head_valid[b*HOSTS+:HOSTS]),
        .head(head[b*HOSTS+:HOSTS]),
        .head_hash(head_hash[b*HOSTS+:HOSTS]),
        .next_valid(next_valid[b*HOSTS+:HOSTS]),
        .next(next[b*HOSTS+:HOSTS]),
        .next_hash(next_hash[b*HOSTS+:HOSTS])
    );
  end

  // Track head status
  gx_chan_heads #(
      .CFG(CFG),
      .HASH_W(HASH_W)
  ) u_heads (
      .clk(clk),
      .rst_n(rst_n),
      .head_valid(head_valid),
      .head(head),
      .next_valid(next_valid),
      .next(next),
      .head_hash(head_hash),
      .next_hash(next_hash),
      .queue_pop(queue_pop),
      .slot_view(slot_view),
      .hint(hint),
      .token_count(token_count),
      .read_valid(read_valid),
      .read_onehot(read_onehot),
      .read_position(read_position),
      .read_kind(read_entry.kind),
      .read_move(read_move),
      .read_host(read_host),
      .write_valid(write_valid),
      .write_onehot(write_onehot),
      .write_position(write_position),
      .write_drop(write_drop),
      .read_wait(read_cancel && read_conflict),
      .read_wait_tracker(read_conflict_tracker),
      .write_wait(write_cancel && write_conflict),
      .write_wait_tracker(write_conflict_tracker),
      .r_done(r_host),
      .r_id(r_id),
      .b_done(b_host),
      .b_id(b_id),
      .read_cand_valid(read_cand_valid),
      .read_cand_entry(read_cand_entry),
      .read_cand_position(read_cand_position),
      .read_cand_spec(read_cand_spec),
      .read_cand_charged(read_cand_charged),
      .read_cand_hash(read_cand_hash),
      .write_cand_valid(write_cand_valid),
      .write_cand_entry(write_cand_entry),
      .write_cand_position(write_cand_position),
      .write_cand_spec(write_cand_spec),
      .write_cand_charged(write_cand_charged),
      .write_cand_hash(write_cand_hash),
      .held_waiting(held_waiting)
  );

  // Pick a read head
  gx_chan_select #(
      .CFG(CFG),
      .HASH_W(HASH_W)
  ) u_read_select (
      .clk(clk),
      .rst_n(rst_n),
      .cand_valid(read_cand_valid),
      .cand_entry(read_cand_entry),
      .cand_spec(read_cand_spec),
      .cand_charged(read_cand_charged),
      .cand_hash(read_cand_hash),
      .weight(weight),
      .rate_burst(regs.rate_burst),
      .rate_window(regs.rate_window),
      .load(read_load),
      .refund(read_refund),
      .charge(read_charge),
      .offered(!class_read_issue || class_read_charge_valid),
      .empty(host_empty),
      .in_rate(read_in_rate),
      .pick_valid(read_pick_valid),
      .pick_queue(read_pick_queue),
      .pick_entry(read_pick_entry),
      .pick_spec(read_pick_spec),
      .pick_charged(read_pick_charged),
      .pick_hash(read_pick_hash)
  );

  // Pick a write head
  gx_chan_select #(
      .CFG(CFG),
      .HASH_W(HASH_W)
  ) u_write_select (
      .clk(clk),
      .rst_n(rst_n),
      .cand_valid(write_cand_valid),
      .cand_entry(write_cand_entry),
      .cand_spec(write_cand_spec),
      .cand_charged(write_cand_charged),
      .cand_hash(write_cand_hash),
      .weight(weight),
      .rate_burst(regs.rate_burst),
      .rate_window(regs.rate_window),
      .load(write_load),
      .refund(write_refund),
      .charge(write_charge),
      .offered(!class_write_issue || class_write_charge_valid),
      .empty(host_empty),
      // verilator lint_off PINCONNECTEMPTY
      .in_rate(),
      // verilator lint_on PINCONNECTEMPTY
      .pick_valid(write_pick_valid),
      .pick_queue(write_pick_queue),
      .pick_entry(write_pick_entry),
      .pick_spec(write_pick_spec),
      .pick_charged(write_pick_charged),
      .pick_hash(write_pick_hash)
  );

  // Issue the picked heads
  gx_chan_issue #(
      .CFG(CFG),
      .HASH_W(HASH_W)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .read_pick_valid(read_pick_valid),
      .read_pick_queue(read_pick_queue),
      .read_pick_entry(read_pick_entry),
      .read_pick_spec(read_pick_spec),
      .read_pick_charged(read_pick_charged),
      .read_pick_hash(read_pick_hash),
      .read_cand_position(read_cand_position),
      .read_load(read_load),
      .read_refund(read_refund),
      .read_charge(read_charge),
      .write_pick_valid(write_pick_valid),
      .write_pick_queue(write_pick_queue),
      .write_pick_entry(write_pick_entry),
      .write_pick_spec(write_pick_spec),
      .write_pick_charged(write_pick_charged),
      .write_pick_hash(write_pick_hash),
      .write_cand_position(write_cand_position),
      .write_load(write_load),
      .write_refund(write_refund),
      .write_charge(write_charge),
      .class_read_issue(class_read_issue),
      .class_read_charge_valid(class_read_charge_valid),
      .class_read_charge_host(class_read_charge_host),
      .class_write_issue(class_write_issue),
      .class_write_charge_valid(class_write_charge_valid),
      .class_write_charge_host(class_write_charge_host),
      .read_valid(read_valid),
      .read_queue(read_queue),
      .read_onehot(read_onehot),
      .read_position(read_position),
      .read_entry(read_entry),
      .read_hash(read_hash),
      .read_host(read_host),
      .read_conflict(read_conflict),
      .read_ok(read_ok),
      .ar_room(ar_room),
      .read_want(read_want),
      .read_move(read_move),
      .read_issue(read_issue),
      .read_cancel(read_cancel),
      .write_valid(write_valid),
      .write_queue(write_queue),
      .write_onehot(write_onehot),
      .write_position(write_position),
      .write_entry(write_entry),
      .write_drop(write_drop),
      .write_hash(write_hash),
      .write_host(write_host),
      .write_conflict(write_conflict),
      .write_ok(write_ok),
      .aw_room(aw_room),
      .w_room(w_room),
      .write_issue(write_issue),
      .write_done(write_done),
      .write_cancel(write_cancel),
      .wdb_read_valid(wdb_read_valid),
      .wdb_read_host(wdb_read_host),
      .wdb_read_index(wdb_read_index),
      .wdb_read_grant(wdb_read_grant),
      .queue_pop(queue_pop),
      .queue_pop_next(queue_pop_next),
      .xq_release(xq_release),
      .held_done_valid(held_done_valid),
      .held_done_slot(held_done_slot)
  );

  // Allocate host trackers
  gx_chan_pool #(
      .CFG(CFG)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .tracker_min(tracker_min),
      .tracker_max(tracker_max),
      .read_want(read_want),
      .read_host(read_host),
      .read_ok(read_ok),
      .read_tracker(read_tracker),
      .read_onehot(read_tracker_onehot),
      .read_ready(read_ready),
      .read_take(read_issue),
      .write_want(write_valid),
      .write_host(write_host),
      .write_ok(write_ok),
      .write_tracker(write_tracker),
      .write_onehot(write_tracker_onehot),
      .write_ready(write_ready),
      .write_take(write_done),
      .free_valid(free_valid),
      .free_host(free_host),
      .free_tracker(free_tracker),
      .copy_read_ok(copy_read_ok),
      .copy_read_take(class_read_borrow),
      .copy_write_ok(copy_write_ok),
      .copy_write_take(class_write_borrow),
      .copy_free_valid(borrow_free_valid),
      .copy_free_tracker(borrow_free_tracker),
      .r_accept(axi_rsp.r_valid && axi_req.r_ready),
      .r_accept_id(TRACKER_W'(axi_rsp.r.id)),
      .b_accept(axi_rsp.b_valid && axi_req.b_ready),
      .b_accept_id(TRACKER_W'(axi_rsp.b.id)),
      .r_copy(r_borrowed),
      .b_copy(b_borrowed),
      .hint(hint)
  );

  gx_chan_tracker #(
      .CFG(CFG),
      .HASH_W(HASH_W)
  ) u_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .read_check_host(read_host),
      .read_check_hash(read_hash),
      .read_conflict(read_conflict),
      .read_conflict_tracker(read_conflict_tracker),
      .write_check_host(write_host),
      .write_check_hash(write_hash),
      .write_conflict(write_conflict),
      .write_conflict_tracker(write_conflict_tracker),
      .read_prepare(read_ready),
      .read_alloc(read_issue),
      .read_tracker(read_tracker),
      .read_onehot(read_tracker_onehot),
      .read_host(read_host),
      .read_hash(read_hash),
      .read_tag(read_entry.tag),
      .read_epoch(read_entry.epoch),
      .read_caddr(read_entry.caddr),
      .write_prepare(write_ready),
      .write_alloc(write_done),
      .write_drop(write_drop),
      .write_tracker(write_tracker),
      .write_onehot(write_tracker_onehot),
      .write_host(write_host),
      .write_hash(write_hash),
      .write_tag(write_entry.tag),
      .write_epoch(write_entry.epoch),
      .write_pair(write_entry.pair),
      .write_caddr(write_entry.caddr),
      .r_accept(axi_rsp.r_valid && axi_req.r_ready),
      .r_accept_id(TRACKER_W'(axi_rsp.r.id)),
      .b_accept(axi_rsp.b_valid && axi_req.b_ready),
      .b_accept_id(TRACKER_W'(axi_rsp.b.id)),
      .r_valid(r_host),
      .r_id(r_id),
      .r_error(r_error),
      .r_data(r_data),
      .b_valid(b_host),
      .b_id(b_id),
      .b_error(b_error),
      .cpl_valid(cpl_valid),
      .cpl(cpl),
      .cpl_ready(cpl_ready),
      .free_valid(free_valid),
      .free_host(free_host),
      .free_tracker(free_tracker),
      .epoch_done(epoch_done),
      .fault_valid(fault_valid),
      .fault(fault),
      .fault_lost(fault_lost)
  );

  // Schedule class traffic
  gx_chan_class #(
      .CFG (CFG),
      .NEAR(NEAR)
  ) u_class (
      .clk(clk),
      .rst_n(rst_n),
      .class_share(regs.class_share),
      .creq_valid(creq_valid),
      .creq_ready(creq_ready),
      .creq(creq),
      .creq_host_ready(creq_host_ready),
      .token_push(read_move),
      .token_caddr(read_entry.caddr),
      .token_slot(read_entry.slot),
      .token_line(read_entry.line),
      .token_count(token_count),
      .slot_aborted(slot_aborted),
      .held_waiting(held_waiting),
      .slot_host(slot_host),
      .in_rate(read_in_rate),
      .weight(weight),
      .ar_room(ar_room),
      .aw_room(aw_room),
      .w_room(w_room),
      .read_issue(class_read_issue),
      .read_tracker(class_read_tracker),
      .read_caddr(class_read_caddr),
      .write_issue(class_write_issue),
      .write_tracker(class_write_tracker),
      .write_caddr(class_write_caddr),
      .write_data(class_write_data),
      .ar_transfer(ar_class_transfer),
      .aw_transfer(aw_class_transfer),
      .pool_read_ok(copy_read_ok),
      .pool_read_tracker(read_tracker),
      .read_borrow(class_read_borrow),
      .pool_write_ok(copy_write_ok && !(write_valid && write_drop)),
      .pool_write_tracker(write_tracker),
      .write_borrow(class_write_borrow),
      .borrow_free_valid(borrow_free_valid),
      .borrow_free_tracker(borrow_free_tracker),
      .read_charge_valid(class_read_charge_valid),
      .read_charge_host(class_read_charge_host),
      .write_charge_valid(class_write_charge_valid),
      .write_charge_host(class_write_charge_host),
      .r_valid(r_valid && !r_host),
      .r_id(r_id),
      .r_error(r_error),
      .r_data(r_data),
      .b_valid(b_valid && !b_host),
      .b_id(b_id),
      .b_error(b_error),
      .r_borrowed(r_borrowed),
      .b_borrowed(b_borrowed),
      .cres_valid(cres_valid),
      .cres(cres)
  );

  // Drive the AXI4 port
  gx_chan_axi #(
      .CFG(CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .ar_push(class_read_issue || read_issue),
      .ar_class(class_read_issue),
      .ar_id(class_read_issue ? class_read_tracker : read_tracker),
      .ar_caddr(class_read_issue ? class_read_caddr : read_entry.caddr),
      .ar_room(ar_room),
      .aw_push(class_write_issue || write_issue),
      .aw_id(class_write_issue ? class_write_tracker : write_tracker),
      .aw_caddr(class_write_issue ? class_write_caddr : write_entry.caddr),
      .aw_class(class_write_issue),
      .aw_class_data(class_write_data),
      .aw_host(write_host),
      .wdb_read_data(wdb_read_data),
      .aw_room(aw_room),
      .w_room(w_room),
      .ar_class_transfer(ar_class_transfer),
      .aw_class_transfer(aw_class_transfer),
      .r_valid(r_valid),
      .r_id(r_id),
      .r_error(r_error),
      .r_data(r_data),
      .b_valid(b_valid),
      .b_id(b_id),
      .b_error(b_error),
      .axi_req(axi_req),
      .axi_rsp(axi_rsp)
  );

  assign r_host = r_valid && 32'(r_id) < POOL && !r_borrowed;
  assign b_host = b_valid && 32'(b_id) < POOL && !b_borrowed;

`ifndef SYNTHESIS
  a_read_head_in_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid |-> read_position ? next_valid[read_queue] && next[read_queue] == read_entry
    : head_valid[read_queue] && head[read_queue] == read_entry);

  a_write_head_in_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid |-> write_position ? next_valid[write_queue] && next[write_queue] == write_entry
    : head_valid[write_queue] && head[write_queue] == write_entry);

  a_behind_is_other_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    (read_valid && read_position |-> read_hash != head_hash[read_queue])
    and (write_valid && write_position |-> write_hash != head_hash[write_queue]));

  for (genvar b = 0; b < BANKS; b++) begin : g_xq_checks
    a_xq_host_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) xq_valid[b] |-> 32'(xq[b].host) < HOSTS);
  end
`endif

endmodule
