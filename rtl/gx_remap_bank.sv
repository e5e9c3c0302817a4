// Remap bank

module gx_remap_bank
  import gx_pkg::*;
  import gx_remap_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter int unsigned BANK = 0,
    parameter int unsigned MISS_PER_HOST = 8,
    localparam int unsigned NC = CFG.near_chans + CFG.far_chans,
    localparam int unsigned NN = CFG.near_chans
) (
    input logic clk,
    input logic rst_n,
    input gx_regs_t regs,

    // Requests from the decoders
    input logic [CFG.hosts-1:0] dreq_valid,
    output logic [CFG.hosts-1:0] dreq_ready,
    input gx_dreq_t [CFG.hosts-1:0] dreq,

    // Migration operations and events
    input logic mop_valid,
    input gx_mop_t mop,
    output logic [CFG.hosts-1:0] mop_ready,
    input gx_slot_view_t [CFG.slots-1:0] slot_view,
    output logic mev_valid,
    output gx_mev_t mev,

    // Cold scanner visits
    input logic scan_valid,
    output logic scan_ready,
    input gx_scan_t scan,
    output logic scan_done_valid,
    output gx_scan_result_t scan_done,

    // Far accesses for the hot-page tracker
    output logic touch_valid,
    output gx_touch_t touch,

    // Translated sub-queues in the channels
    output logic [NC-1:0] xq_valid,
    output gx_xreq_t [NC-1:0] xq,
    input logic [NC-1:0][CFG.hosts-1:0] xq_release,

    // Epochs
    input logic [GX_EPOCH_W-1:0] epoch_current,
    output logic [1:0] epoch_add,

    // Table traffic on the near channels
    output logic [NN-1:0] creq_valid,
    input logic [NN-1:0] creq_ready,
    output gx_creq_t [NN-1:0] creq,
    input logic [NN-1:0][CFG.hosts-1:0] creq_host_ready,
    input logic [NN-1:0] cres_valid,
    input gx_cres_t [NN-1:0] cres,

    // Requests whose table read failed
    output logic [CFG.hosts-1:0] terr_valid,
    input logic [CFG.hosts-1:0] terr_ready,
    output gx_derr_t [CFG.hosts-1:0] terr,

    // Faults
    output logic fault_valid,
    output gx_fault_t fault,
    output logic [NN:0] fault_lost,
    output logic fatal_set,

    // Table init
    input  logic init_start,
    output logic init_done
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned MSHRS = CFG.mshrs;

  if (CFG.banks != 1 && CFG.banks != 4) begin : g_banks_check
    $error("gx_remap_bank: banks must be 1 or 4");
  end
  if (BANK >= CFG.banks) begin : g_bank_check
    $error("gx_remap_bank: BANK out of range");
  end

  // Arbiter
  logic grant_valid;
  gx_rop_t grant_op;
  logic [HOSTS-1:0] internal_valid;
  gx_rop_t [HOSTS-1:0] internal_op;
  logic [HOSTS-1:0][GX_MISS_W-1:0] free_entry;
  logic relock_valid;
  gx_rop_t relock_op;
  logic [HOSTS-1:0][1:0] xq_return;
  logic [HOSTS-1:0] fill_refund;
  logic [HOSTS-1:0] miss_return;
  logic [HOSTS-1:0] error_return;
  logic mop_done;

  // Storage
  logic address_valid;
  logic [GX_SET_W-1:0] address_set;
  logic [CFG.write_queue_depth-1:0] queue_valid;
  gx_line_write_t [CFG.write_queue_depth-1:0] queue_line;
  gx_grant_hold_t grant_hold;
  logic [CFG.ways-1:0][GX_TLINE_W-1:0] read_tag;
  logic [CFG.ways-1:0][GX_HOST_W-1:0] read_owner;
  logic [CFG.ways-1:0] read_locked;
  gx_tline_t [CFG.ways-1:0] read_line;
  logic [CFG.ways-1:0] read_valid;
  logic [CFG.ways-1:0] read_dirty;
  logic [CFG.ways-1:0] read_pinned;
  logic [CFG.ways-2:0] read_plru;
  gx_rchg_t change;
  gx_rchg_t write_change;

  // Lookup
  logic address_install;
  logic [GX_SET_W-1:0] address_install_set;
  logic read_install;
  logic [GX_SET_W-1:0] read_install_set;
  logic select_install;
  logic [GX_SET_W-1:0] select_install_set;
  logic select_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Only the fill source fields are read from the way-select stage.
  gx_rop_t select_op;
  // verilator lint_on UNUSEDSIGNAL
  logic xlate_valid;
  gx_rop_t xlate_op;
  logic xlate_hit;
  logic [GX_WAY_W-1:0] xlate_way;
  logic xlate_way_valid;
  logic xlate_way_dirty;
  logic xlate_way_locked;
  logic [GX_HOST_W-1:0] xlate_way_owner;
  logic [GX_TLINE_W-1:0] xlate_way_tag;
  logic xlate_victim_found;
  logic xlate_set_locked;
  logic locked_fault_valid;
  logic [GX_TLINE_W-1:0] locked_fault_tline;
  logic [GX_HOST_W-1:0] locked_fault_host;
  gx_entry_t xlate_entry;
  gx_tline_t xlate_line;
  logic [MSHRS-1:0] xlate_mshr_match;
  logic xlate_same_line;
  logic xlate_slot_hit;
  logic [GX_SLOT_W-1:0] xlate_slot;
  logic [HOSTS-1:0] at_quota;
  logic [HOSTS-1:0] over_quota;

  // Misses
  gx_miss_cmd_t miss_cmd;
  logic [MSHRS-1:0] mshr_valid;
  logic [MSHRS-1:0][GX_TLINE_W-1:0] mshr_tline;
  logic [MSHRS-1:0][GX_HOST_W-1:0] mshr_owner;
  logic [MSHRS-1:0] mshr_last;
  logic [MSHRS-1:0] mshr_alone;
  logic alloc_valid;
  logic [GX_MSHR_W-1:0] alloc_index;
  logic [HOSTS-1:0] can_alloc_host;
  logic [HOSTS-1:0] park_nonempty;
  logic [NN-1:0] chan_done_valid;
  logic [NN-1:0][GX_MSHR_W-1:0] chan_done_mshr;
  logic [NN-1:0] chan_done_error;
  logic buffer_hit_valid;
  logic [GX_MSHR_W-1:0] buffer_hit_mshr;
  logic [GX_WB_W-1:0] buffer_hit_index;

  // Walker
  logic fetch_valid;
  logic [GX_MSHR_W-1:0] fetch_mshr;
  logic [GX_TLINE_W-1:0] fetch_tline;
  logic [GX_HOST_W-1:0] fetch_host;
  logic data_read_valid;
  gx_tline_t fill_data;
  logic push_valid;
  logic [GX_TLINE_W-1:0] push_tline;
  logic [GX_HOST_W-1:0] push_owner;
  gx_tline_t push_data;
  logic push_reuse;
  logic [GX_WB_W-1:0] push_reuse_index;
  logic buffer_take;
  logic buffer_return;
  logic buffer_available;
  logic buffer_release_valid;
  logic [GX_WB_W-1:0] buffer_release_index;
  logic [CFG.writebacks-1:0] buffer_newest;
  logic [CFG.writebacks-1:0] buffer_error;
  logic [CFG.writebacks-1:0] buffer_reusable;
  logic relock_grant;
  logic relock_done;
  logic relock_bounce;
  logic [GX_WB_W-1:0] relock_index;

  gx_bank_queue #(
      .CFG(CFG),
      .MISS_PER_HOST(MISS_PER_HOST)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .dreq_valid(dreq_valid),
      .dreq_ready(dreq_ready),
      .dreq(dreq),
      .mop_valid(mop_valid),
      .mop(mop),
      .mop_ready(mop_ready),
      .scan_valid(scan_valid),
      .scan_ready(scan_ready),
      .scan(scan),
      .xq_release(xq_release),
      .xq_return(xq_return),
      .miss_return(miss_return),
      .error_return(error_return),
      .mop_done(mop_done),
      .internal_valid(internal_valid),
      .internal_op(internal_op),
      .free_entry(free_entry),
      .relock_valid(relock_valid),
      .relock_op(relock_op),
      .grant_hold(grant_hold),
      .fill_refund(fill_refund),
      .grant_valid(grant_valid),
      .grant_op(grant_op)
  );

  gx_remap_store #(
      .CFG(CFG)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .read_enable(address_valid),
      .read_set(address_set),
      .read_tag(read_tag),
      .read_owner(read_owner),
      .read_locked(read_locked),
      .read_line(read_line),
      .read_valid(read_valid),
      .read_dirty(read_dirty),
      .read_pinned(read_pinned),
      .read_plru(read_plru),
      .change(change),
      .write_change(write_change),
      .queue_valid(queue_valid),
      .queue_line(queue_line),
      .invalidate(init_start)
  );

  gx_remap_lookup #(
      .CFG(CFG)
  ) u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .grant_valid(grant_valid),
      .grant_op(grant_op),
      .address_valid(address_valid),
      .address_set(address_set),
      .read_tag(read_tag),
      .read_owner(read_owner),
      .read_locked(read_locked),
      .read_line(read_line),
      .read_valid(read_valid),
      .read_dirty(read_dirty),
      .read_pinned(read_pinned),
      .read_plru(read_plru),
      .change(change),
      .write_change(write_change),
      .queue_valid(queue_valid),
      .queue_line(queue_line),
      .grant_hold(grant_hold),
      .at_quota(at_quota),
      .over_quota(over_quota),
      .mshr_valid(mshr_valid),
      .mshr_tline(mshr_tline),
      .slot_view(slot_view),
      .address_install(address_install),
      .address_install_set(address_install_set),
      .read_install(read_install),
      .read_install_set(read_install_set),
      .select_install(select_install),
      .select_install_set(select_install_set),
      .select_valid(select_valid),
      .select_op(select_op),
      .xlate_valid(xlate_valid),
      .xlate_op(xlate_op),
      .xlate_hit(xlate_hit),
      .xlate_way(xlate_way),
      .xlate_way_valid(xlate_way_valid),
      .xlate_way_dirty(xlate_way_dirty),
      .xlate_way_locked(xlate_way_locked),
      .xlate_way_owner(xlate_way_owner),
      .xlate_way_tag(xlate_way_tag),
      .xlate_victim_found(xlate_victim_found),
      .xlate_set_locked(xlate_set_locked),
      .xlate_entry(xlate_entry),
      .xlate_line(xlate_line),
      .xlate_mshr_match(xlate_mshr_match),
      .xlate_same_line(xlate_same_line),
      .xlate_slot_hit(xlate_slot_hit),
      .xlate_slot(xlate_slot)
  );

  gx_remap_xlate #(
      .CFG(CFG),
      .BANK(BANK),
      .MISS_PER_HOST(MISS_PER_HOST)
  ) u_xlate (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .xlate_valid(xlate_valid),
      .xlate_op(xlate_op),
      .xlate_hit(xlate_hit),
      .xlate_way(xlate_way),
      .xlate_way_valid(xlate_way_valid),
      .xlate_way_dirty(xlate_way_dirty),
      .xlate_way_locked(xlate_way_locked),
      .xlate_way_owner(xlate_way_owner),
      .xlate_way_tag(xlate_way_tag),
      .xlate_victim_found(xlate_victim_found),
      .xlate_set_locked(xlate_set_locked),
      .xlate_entry(xlate_entry),
      .xlate_line(xlate_line),
      .xlate_mshr_match(xlate_mshr_match),
      .xlate_same_line(xlate_same_line),
      .xlate_slot_hit(xlate_slot_hit),
      .xlate_slot(xlate_slot),
      .fill_data(fill_data),
      .mshr_valid(mshr_valid),
      .mshr_last(mshr_last),
      .mshr_alone(mshr_alone),
      .alloc_valid(alloc_valid),
      .alloc_index(alloc_index),
      .can_alloc_host(can_alloc_host),
      .park_nonempty(park_nonempty),
      .miss_cmd(miss_cmd),
      .buffer_newest(buffer_newest),
      .buffer_error(buffer_error),
      .push_valid(push_valid),
      .push_tline(push_tline),
      .push_owner(push_owner),
      .push_data(push_data),
      .push_reuse(push_reuse),
      .push_reuse_index(push_reuse_index),
      .buffer_return(buffer_return),
      .buffer_release_valid(buffer_release_valid),
      .buffer_release_index(buffer_release_index),
      .relock_done(relock_done),
      .relock_bounce(relock_bounce),
      .relock_index(relock_index),
      .locked_fault_valid(locked_fault_valid),
      .locked_fault_tline(locked_fault_tline),
      .locked_fault_host(locked_fault_host),
      .fetch_valid(fetch_valid),
      .fetch_mshr(fetch_mshr),
      .fetch_tline(fetch_tline),
      .fetch_host(fetch_host),
      .change(change),
      .invalidate(init_start),
      .at_quota(at_quota),
      .over_quota(over_quota),
      .xq_return(xq_return),
      .fill_refund(fill_refund),
      .miss_return(miss_return),
      .error_return(error_return),
      .mop_done(mop_done),
      .xq_valid(xq_valid),
      .xq(xq),
      .epoch_current(epoch_current),
      .epoch_add(epoch_add),
      .slot_view(slot_view),
      .mev_valid(mev_valid),
      .mev(mev),
      .scan_done_valid(scan_done_valid),
      .scan_done(scan_done),
      .touch_valid(touch_valid),
      .touch(touch),
      .terr_valid(terr_valid),
      .terr_ready(terr_ready),
      .terr(terr)
  );

  gx_mshr #(
      .CFG(CFG),
      .MISS_PER_HOST(MISS_PER_HOST)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .grant_valid(grant_valid),
      .grant_op(grant_op),
      .internal_valid(internal_valid),
      .internal_op(internal_op),
      .free_entry(free_entry),
      .buffer_available(buffer_available),
      .buffer_reusable(buffer_reusable),
      .address_install(address_install),
      .address_install_set(address_install_set),
      .read_install(read_install),
      .read_install_set(read_install_set),
      .select_install(select_install),
      .select_install_set(select_install_set),
      .miss_cmd(miss_cmd),
      .mshr_valid(mshr_valid),
      .mshr_tline(mshr_tline),
      .mshr_owner(mshr_owner),
      .mshr_last(mshr_last),
      .mshr_alone(mshr_alone),
      .alloc_valid(alloc_valid),
      .alloc_index(alloc_index),
      .can_alloc_host(can_alloc_host),
      .park_nonempty(park_nonempty),
      .chan_done_valid(chan_done_valid),
      .chan_done_mshr(chan_done_mshr),
      .chan_done_error(chan_done_error),
      .buffer_hit_valid(buffer_hit_valid),
      .buffer_hit_mshr(buffer_hit_mshr),
      .buffer_hit_index(buffer_hit_index)
  );

  // Fill and relock data is read in the way-select stage
  assign data_read_valid = select_valid && rop_is_install(select_op.kind) && !select_op.error;
  assign buffer_take = grant_valid && rop_is_install(
      grant_op.kind
  ) && !grant_op.error && !grant_op.reuse_buffer;
  assign relock_grant = grant_valid && grant_op.kind == GX_ROP_RELOCK;

  gx_walker #(
      .CFG (CFG),
      .BANK(BANK)
  ) u_walker (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .fetch_valid(fetch_valid),
      .fetch_mshr(fetch_mshr),
      .fetch_tline(fetch_tline),
      .fetch_host(fetch_host),
      .chan_done_valid(chan_done_valid),
      .chan_done_mshr(chan_done_mshr),
      .chan_done_error(chan_done_error),
      .buffer_hit_valid(buffer_hit_valid),
      .buffer_hit_mshr(buffer_hit_mshr),
      .buffer_hit_index(buffer_hit_index),
      .mshr_owner(mshr_owner),
      .mshr_tline(mshr_tline),
      .data_read_valid(data_read_valid),
      .data_read_from_buffer(select_op.from_buffer),
      .data_read_chan(select_op.near_chan),
      .data_read_mshr(select_op.mshr),
      .data_read_buffer(select_op.buffer),
      .data_read(fill_data),
      .push_valid(push_valid),
      .push_tline(push_tline),
      .push_owner(push_owner),
      .push_data(push_data),
      .push_reuse(push_reuse),
      .push_reuse_index(push_reuse_index),
      .buffer_take(buffer_take),
      .buffer_return(buffer_return),
      .buffer_available(buffer_available),
      .buffer_release_valid(buffer_release_valid),
      .buffer_release_index(buffer_release_index),
      .buffer_newest(buffer_newest),
      .buffer_error(buffer_error),
      .buffer_reusable(buffer_reusable),
      .address_install(address_install),
      .address_install_set(address_install_set),
      .read_install(read_install),
      .read_install_set(read_install_set),
      .select_install(select_install),
      .select_install_set(select_install_set),
      .relock_valid(relock_valid),
      .relock_op(relock_op),
      .relock_grant(relock_grant),
      .relock_done(relock_done),
      .relock_bounce(relock_bounce),
      .relock_index(relock_index),
      .creq_valid(creq_valid),
      .creq_ready(creq_ready),
      .creq(creq),
      .creq_host_ready(creq_host_ready),
      .cres_valid(cres_valid),
      .cres(cres),
      .locked_fault_valid(locked_fault_valid),
      .locked_fault_tline(locked_fault_tline),
      .locked_fault_host(locked_fault_host),
      .fault_valid(fault_valid),
      .fault(fault),
      .fault_lost(fault_lost),
      .fatal_set(fatal_set),
      .init_start(init_start),
      .init_done(init_done)
  );

`ifndef SYNTHESIS
  // Visits accepted and not yet reported
  int unsigned visits_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visits_open <= 0;
    end else begin
      visits_open <= visits_open + 32'(scan_valid && scan_ready) - 32'(scan_done_valid);
    end
  end

  a_one_visit :
  assert property (@(posedge clk) disable iff (!rst_n) visits_open <= 1);

  a_visit_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) scan_done_valid |-> visits_open != 0);

  a_grant_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(grant_valid));

  a_mev_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {mev_valid, xq_valid, epoch_add, scan_done_valid, touch_valid}
  ));

  a_scan_done_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) scan_done_valid |-> !$isunknown(scan_done));

  a_touch_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) touch_valid |-> !$isunknown(touch));

  a_xq_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) xq_valid != '0 |-> !$isunknown(xq));
`endif

endmodule
