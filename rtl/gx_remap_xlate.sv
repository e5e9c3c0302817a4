// Remap bank translation stage

module gx_remap_xlate
  import gx_pkg::*;
  import gx_remap_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter int unsigned BANK = 0,
    parameter int unsigned MISS_PER_HOST = 8,
    localparam int unsigned NC = CFG.near_chans + CFG.far_chans
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The unit reads only a few register fields.
    input gx_regs_t regs,
    // verilator lint_on UNUSEDSIGNAL

    // Operation from the way-select stage
    input logic xlate_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The near channel of a fill matters only to the walker.
    input gx_rop_t xlate_op,
    // verilator lint_on UNUSEDSIGNAL
    input logic xlate_hit,
    input logic [GX_WAY_W-1:0] xlate_way,
    input logic xlate_way_valid,
    input logic xlate_way_dirty,
    input logic xlate_way_locked,
    input logic [GX_HOST_W-1:0] xlate_way_owner,
    input logic [GX_TLINE_W-1:0] xlate_way_tag,
    input logic xlate_victim_found,
    input logic xlate_set_locked,
    input gx_entry_t xlate_entry,
    input gx_tline_t xlate_line,
    input logic [CFG.mshrs-1:0] xlate_mshr_match,
    input logic xlate_same_line,
    input logic xlate_slot_hit,
    input logic [GX_SLOT_W-1:0] xlate_slot,

    // Line data of a fill or relock, read in the way-select stage
    input gx_tline_t fill_data,

    // Miss state
    input logic [CFG.mshrs-1:0] mshr_valid,
    input logic [CFG.mshrs-1:0] mshr_last,
    input logic [CFG.mshrs-1:0] mshr_alone,
    input logic alloc_valid,
    input logic [GX_MSHR_W-1:0] alloc_index,
    input logic [CFG.hosts-1:0] can_alloc_host,
    input logic [CFG.hosts-1:0] park_nonempty,
    output gx_miss_cmd_t miss_cmd,

    // Write-back buffer
    input logic [CFG.writebacks-1:0] buffer_newest,
    input logic [CFG.writebacks-1:0] buffer_error,
    output logic push_valid,
    output logic [GX_TLINE_W-1:0] push_tline,
    output logic [GX_HOST_W-1:0] push_owner,
    output gx_tline_t push_data,
    output logic push_reuse,
    output logic [GX_WB_W-1:0] push_reuse_index,
    output logic buffer_return,
    output logic buffer_release_valid,
    output logic [GX_WB_W-1:0] buffer_release_index,
    output logic relock_done,
    output logic relock_bounce,
    output logic [GX_WB_W-1:0] relock_index,

    // Fill that found every way of its set locked
    output logic locked_fault_valid,
    output logic [GX_TLINE_W-1:0] locked_fault_tline,
    output logic [GX_HOST_W-1:0] locked_fault_host,

    // Table fetch of a new miss
    output logic fetch_valid,
    output logic [GX_MSHR_W-1:0] fetch_mshr,
    output logic [GX_TLINE_W-1:0] fetch_tline,
    output logic [GX_HOST_W-1:0] fetch_host,

    // Line change
    output gx_rchg_t change,
    input logic invalidate,
    output logic [CFG.hosts-1:0] at_quota,
    output logic [CFG.hosts-1:0] over_quota,

    // Credits back to the bank queue, and the grant returned by a fill that
    // was charged for its request and installed nothing
    output logic [CFG.hosts-1:0][1:0] xq_return,
    output logic [CFG.hosts-1:0] fill_refund,
    output logic [CFG.hosts-1:0] miss_return,
    output logic [CFG.hosts-1:0] error_return,
    output logic mop_done,

    // Translated requests
    output logic [NC-1:0] xq_valid,
    output gx_xreq_t [NC-1:0] xq,
    input logic [GX_EPOCH_W-1:0] epoch_current,
    output logic [1:0] epoch_add,

    // Migration
    input gx_slot_view_t [CFG.slots-1:0] slot_view,
    output logic mev_valid,
    output gx_mev_t mev,

    // Visit results and far accesses
    output logic scan_done_valid,
    output gx_scan_result_t scan_done,
    output logic touch_valid,
    output gx_touch_t touch,

    // Failed table reads
    output logic [CFG.hosts-1:0] terr_valid,
    input logic [CFG.hosts-1:0] terr_ready,
    output gx_derr_t [CFG.hosts-1:0] terr
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned NF = CFG.far_chans;
  localparam int unsigned SET_W = $clog2(CFG.sets);
  localparam int unsigned HOST_INDEX_W = (CFG.hosts > 1) ? $clog2(CFG.hosts) : 1;
  localparam int unsigned CHAN_INDEX_W = $clog2(NC);
  localparam int unsigned MSHR_INDEX_W = $clog2(CFG.mshrs);
  localparam int unsigned BUFFER_INDEX_W = $clog2(CFG.writebacks);
  localparam int unsigned SLOT_INDEX_W = (CFG.slots > 1) ? $clog2(CFG.slots) : 1;

  // Index of a host field, which is as wide as the largest build
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [HOST_INDEX_W-1:0] host_index(logic [GX_HOST_W-1:0] host);
    return host[HOST_INDEX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Index of a channel field, which is as wide as the largest build
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [CHAN_INDEX_W-1:0] chan_index(logic [GX_CHAN_W-1:0] chan);
    return chan[CHAN_INDEX_W-1:0];
  endfunction

  function automatic logic [MSHR_INDEX_W-1:0] mshr_index(logic [GX_MSHR_W-1:0] mshr);
    return mshr[MSHR_INDEX_W-1:0];
  endfunction

  function automatic logic [BUFFER_INDEX_W-1:0] buffer_index(logic [GX_WB_W-1:0] buffer);
    return buffer[BUFFER_INDEX_W-1:0];
  endfunction

  function automatic logic [SLOT_INDEX_W-1:0] slot_index(logic [GX_SLOT_W-1:0] slot);
    return slot[SLOT_INDEX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  gx_xlate_action_e action;
  logic fill_locked;
  logic [GX_TLINE_W-1:0] tline;
  logic [GX_SET_W-1:0] set;
  logic [GX_SLOT_IN_TLINE_W-1:0] entry_slot;
  logic host_op;
  logic replay;
  logic [GX_MSHR_W-1:0] match_index;
  logic last_replay;
  logic fill_request;
  logic host_execute;
  logic op_write;
  gx_entry_t op_entry;

  logic pair;
  logic held;
  logic [GX_CHAN_W-1:0] source_chan;
  logic [GX_CADDR_W-1:0] source_caddr;
  logic [GX_CHAN_W-1:0] dest_chan;
  logic [GX_CADDR_W-1:0] dest_caddr;
  logic [GX_CHAN_W-1:0] token_chan;
  logic [GX_CADDR_W-1:0] token_caddr;
  logic install_ok;
  gx_entry_t new_entry;
  logic install_op;
  logic buffer_taken;
  logic victim_push;
  logic [GX_ENTRIES_PER_TLINE-1:0] accessed_mask;
  logic [GX_ENTRIES_PER_TLINE-1:0] cold_mask;
  logic far_access;
  logic [GX_CHAN_W-1:0] far_chan;

  logic [NC-1:0] xq_valid_next;
  gx_xreq_t [NC-1:0] xq_next;
  logic [1:0] epoch_add_next;
  logic mev_valid_next;
  gx_mev_t mev_next;
  logic scan_done_valid_next;
  gx_scan_result_t scan_done_next;
  logic touch_valid_next;
  gx_touch_t touch_next;
  logic [HOSTS-1:0][1:0] xq_return_next;
  logic [HOSTS-1:0] miss_return_next;
  logic mop_done_next;
  logic fetch_next;
  logic [HOSTS-1:0] terr_push;
  logic [HOSTS-1:0] terr_push_ready;
  gx_derr_t terr_data;
  gx_xreq_t [NC-1:0] xq_q;

  assign tline = page_tline(xlate_op.page);
  assign set = tline_set(tline, SET_W);
  assign entry_slot = xlate_op.page[GX_SLOT_IN_TLINE_W-1:0];
  assign host_op = rop_is_host(xlate_op.kind);
  assign replay = (xlate_op.source == GX_RSRC_REPLAY);

  assign last_replay = replay && mshr_last[mshr_index(xlate_op.mshr)] && !xlate_op.error;

  // Take the entry of a request that a fill carries from the installed line
  assign fill_request = (xlate_op.kind == GX_ROP_FILL) && xlate_op.with_request;
  assign op_write = fill_request ? xlate_op.request_write : (xlate_op.kind == GX_ROP_WRITE);
  assign op_entry = fill_request ? fill_data[entry_slot] : xlate_entry;

  // Decide what the operation does
  gx_remap_xlate_action #(
      .CFG(CFG)
  ) u_action (
      .clk(clk),
      .rst_n(rst_n),
      .xlate_valid(xlate_valid),
      .xlate_op(xlate_op),
      .xlate_hit(xlate_hit),
      .xlate_victim_found(xlate_victim_found),
      .xlate_set_locked(xlate_set_locked),
      .xlate_mshr_match(xlate_mshr_match),
      .xlate_same_line(xlate_same_line),
      .mshr_valid(mshr_valid),
      .alloc_valid(alloc_valid),
      .alloc_index(alloc_index),
      .can_alloc_host(can_alloc_host),
      .park_nonempty(park_nonempty),
      .buffer_newest(buffer_newest),
      .action(action),
      .match_index(match_index),
      .fill_locked(fill_locked)
  );

  assign host_execute = (action == GX_ACT_EXECUTE && host_op)
      || (action == GX_ACT_INSTALL && fill_request);

  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      fill_refund[host] = xlate_valid && fill_request && action != GX_ACT_INSTALL
          && xlate_op.host == GX_HOST_W'(host);
    end
  end

  // Place the source, the destination and a token
  gx_remap_xlate_place #(
      .CFG(CFG)
  ) u_place (
      .regs(regs),
      .op_line(xlate_op.line),
      .op_slot(xlate_op.slot),
      .entry_tier(op_entry.tier),
      .entry_frame(op_entry.frame),
      .entry_migrating(op_entry.migrating),
      .write(op_write),
      .page_slot_hit(xlate_slot_hit),
      .page_slot(xlate_slot),
      .slot_view(slot_view),
      .mev_valid(mev_valid),
      .mev(mev),
      .pair(pair),
      .held(held),
      .source_chan(source_chan),
      .source_caddr(source_caddr),
      .dest_chan(dest_chan),
      .dest_caddr(dest_caddr),
      .token_chan(token_chan),
      .token_caddr(token_caddr),
      .far_access(far_access),
      .far_chan(far_chan)
  );

  assign install_ok = (xlate_entry.tier != xlate_op.dst_tier) && !xlate_entry.migrating;

  // Access bits and cold entries of the line
  always_comb begin
    for (int slot = 0; slot < GX_ENTRIES_PER_TLINE; slot++) begin
      accessed_mask[slot] = xlate_line[slot].accessed;
      cold_mask[slot] = xlate_line[slot].tier == GX_TIER_NEAR && !xlate_line[slot].migrating
          && !xlate_line[slot].accessed;
    end
  end

  // Form the outputs of the operation
  always_comb begin
    gx_xreq_t request;
    change = '0;
    change.set = set;
    change.way = xlate_way;
    change.tline = tline;
    change.owner = xlate_op.host;
    change.slot = entry_slot;
    change.entry = xlate_entry;
    change.data = fill_data;
    miss_cmd = '0;
    miss_cmd.host = xlate_op.host;
    miss_cmd.entry = xlate_op.entry;
    miss_cmd.tline = tline;
    miss_cmd.mshr = xlate_op.mshr;
    xq_valid_next = '0;
    xq_next = '0;
    epoch_add_next = '0;
    mev_valid_next = 1'b0;
    mev_next = '0;
    mev_next.slot = xlate_op.slot;
    mev_next.line = xlate_op.line;
    mev_next.entry = xlate_entry;
    scan_done_valid_next = 1'b0;
    scan_done_next = '0;
    scan_done_next.host = xlate_op.host;
    scan_done_next.tline = tline;
    xq_return_next = '0;
    miss_return_next = '0;
    mop_done_next = 1'b0;
    fetch_next = 1'b0;
    terr_push = '0;
    terr_data.op = (xlate_op.kind == GX_ROP_WRITE) ? GX_OP_WRITE : GX_OP_READ;
    terr_data.tag = xlate_op.tag;
    buffer_taken = 1'b0;
    victim_push = 1'b0;
    buffer_release_valid = 1'b0;
    relock_done = 1'b0;
    relock_bounce = 1'b0;
    new_entry = xlate_entry;

    request = '0;
    request.host = xlate_op.host;
    request.tag = xlate_op.tag;
    request.wdb_index = xlate_op.wdb_index;
    request.line = xlate_op.line;

    case (action)
      GX_ACT_EXECUTE: begin
        miss_cmd.release_entry = 1'b1;
        miss_cmd.replay_done = replay;
        miss_cmd.park_pop = (xlate_op.source == GX_RSRC_PARK);
        miss_cmd.park_return = (xlate_op.source == GX_RSRC_PARK);
        miss_return_next[host_index(xlate_op.host)] = 1'b1;
        change.valid = 1'b1;
        change.unpin = last_replay;

        case (xlate_op.kind)
          GX_ROP_READ, GX_ROP_WRITE: begin
            // Set the access bit of a near entry, and translate below
            change.touch = 1'b1;
            if (xlate_entry.tier == GX_TIER_NEAR && !xlate_entry.accessed) begin
              change.access_write = 1'b1;
              change.entry.accessed = 1'b1;
              change.dirty = 1'b1;
            end
          end
          GX_ROP_INSTALL: begin
            mop_done_next  = 1'b1;
            mev_valid_next = 1'b1;
            if (install_ok) begin
              mev_next.kind = GX_MEV_INSTALLED;
              new_entry.migrating = 1'b1;
              change.entry_write = 1'b1;
              change.entry = new_entry;
              change.dirty = 1'b1;
            end else begin
              mev_next.kind = GX_MEV_INSTALL_FAIL;
            end
          end
          GX_ROP_COMMIT: begin
            mop_done_next = 1'b1;
            new_entry.migrating = 1'b0;
            new_entry.accessed = 1'b0;
            new_entry.tier = slot_view[slot_index(xlate_op.slot)].dst_tier;
            new_entry.frame = slot_view[slot_index(xlate_op.slot)].dst_frame;
            change.entry_write = 1'b1;
            change.access_write = 1'b1;
            change.entry = new_entry;
            change.dirty = 1'b1;
            mev_valid_next = 1'b1;
            mev_next.kind = GX_MEV_COMMITTED;
            mev_next.entry = new_entry;
          end
          GX_ROP_ABORT: begin
            mop_done_next = 1'b1;
            new_entry.migrating = 1'b0;
            change.entry_write = 1'b1;
            change.entry = new_entry;
            change.dirty = 1'b1;
            mev_valid_next = 1'b1;
            mev_next.kind = GX_MEV_ABORTED;
            mev_next.entry = new_entry;
          end
          GX_ROP_VISIT: begin
            // Report the cold entries and clear every access bit
            mop_done_next = 1'b1;
            scan_done_valid_next = 1'b1;
            scan_done_next.cold = cold_mask;
            change.access_clear = 1'b1;
            change.dirty = (accessed_mask != '0);
          end
          default: begin
          end
        endcase
      end

      GX_ACT_ERROR: begin
        // Fail a request that waited on a table read that failed
        miss_cmd.release_entry = 1'b1;
        miss_cmd.replay_done   = 1'b1;
        if (host_op) begin
          terr_push[host_index(xlate_op.host)] = 1'b1;
          xq_return_next[host_index(xlate_op.host)] = (xlate_op.kind == GX_ROP_WRITE) ? 2'd2 : 2'd1;
        end else begin
          miss_return_next[host_index(xlate_op.host)] = 1'b1;
          mop_done_next = 1'b1;
          scan_done_valid_next = (xlate_op.kind == GX_ROP_VISIT);
          scan_done_next.error = 1'b1;
          mev_valid_next = (xlate_op.kind != GX_ROP_VISIT);
          mev_next.kind = GX_MEV_FETCH_ERROR;
        end
      end

      GX_ACT_JOIN, GX_ACT_ALLOC: begin
        miss_cmd.link = 1'b1;
        miss_cmd.alloc = (action == GX_ACT_ALLOC);
        miss_cmd.alloc_mop = (action == GX_ACT_ALLOC) && !host_op;
        miss_cmd.mshr = (action == GX_ACT_ALLOC) ? alloc_index : match_index;
        miss_cmd.park_pop = (xlate_op.source == GX_RSRC_PARK);
        miss_cmd.park_return = (xlate_op.source == GX_RSRC_PARK);
        fetch_next = (action == GX_ACT_ALLOC);
      end

      GX_ACT_PARK: miss_cmd.park_append = 1'b1;

      GX_ACT_STAY: miss_cmd.park_return = 1'b1;

      GX_ACT_TOKEN: begin
        request.kind = GX_XQ_TOKEN;
        request.caddr = token_caddr;
        request.slot = xlate_op.slot;
        xq_valid_next[chan_index(token_chan)] = 1'b1;
        xq_next[chan_index(token_chan)] = request;
        mev_valid_next = 1'b1;
        mev_next.kind = GX_MEV_TOKEN;
      end

      GX_ACT_INSTALL: begin
        // Install the line in the victim way and write back a dirty victim
        change.valid   = 1'b1;
        change.install = 1'b1;
        change.touch   = 1'b1;
        if (xlate_op.kind == GX_ROP_FILL) begin
          // A fill whose request was the only one waiting leaves nothing to
          // replay, so its way is not pinned.
          change.pin = !(fill_request && mshr_alone[mshr_index(xlate_op.mshr)]);
          change.locked = xlate_op.from_buffer && buffer_error[buffer_index(xlate_op.buffer)];
          change.dirty = change.locked;
          miss_cmd.fill_done = 1'b1;
          miss_cmd.fill_request = fill_request;
          miss_cmd.release_entry = fill_request;
          miss_return_next[host_index(xlate_op.host)] = fill_request;
          buffer_release_valid = xlate_op.from_buffer;
          if (fill_request && op_entry.tier == GX_TIER_NEAR && !op_entry.accessed) begin
            change.data[entry_slot].accessed = 1'b1;
            change.dirty = 1'b1;
          end
        end else begin
          change.locked = 1'b1;
          change.dirty  = 1'b1;
          relock_done   = 1'b1;
        end
        victim_push  = xlate_way_valid && xlate_way_dirty;
        buffer_taken = victim_push;
      end

      GX_ACT_FILL_ERROR: begin
        miss_cmd.fill_done   = 1'b1;
        miss_cmd.fill_error  = 1'b1;
        buffer_release_valid = xlate_op.from_buffer;
      end

      GX_ACT_BOUNCE: begin
        miss_cmd.fill_bounce = (xlate_op.kind == GX_ROP_FILL);
        relock_bounce = (xlate_op.kind == GX_ROP_RELOCK);
      end

      GX_ACT_LOCK: begin
        change.valid  = 1'b1;
        change.lock   = 1'b1;
        change.locked = 1'b1;
        change.owner  = xlate_way_owner;
        relock_done   = 1'b1;
      end

      GX_ACT_SKIP: relock_done = 1'b1;

      default: begin
      end
    endcase

    // Translate a host read or write, also one that a fill carries
    if (host_execute) begin
      request.kind = op_write ? GX_XQ_WRITE : GX_XQ_READ;
      request.caddr = source_caddr;
      request.pair = pair;
      request.held = held;
      request.slot = pair ? xlate_slot : '0;
      xq_valid_next[chan_index(source_chan)] = 1'b1;
      xq_next[chan_index(source_chan)] = request;
      if (pair) begin
        request.caddr = dest_caddr;
        request.dest = 1'b1;
        xq_valid_next[chan_index(dest_chan)] = 1'b1;
        xq_next[chan_index(dest_chan)] = request;
      end
      epoch_add_next = pair ? 2'd2 : 2'd1;
      xq_return_next[host_index(xlate_op.host)] = (op_write && !pair) ? 2'd1 : 2'd0;
      mev_valid_next = held;
      mev_next.kind = GX_MEV_HELD;
      mev_next.slot = xlate_slot;
    end

    // Pass the whole new line and its tag
    // The entry and tag RAMs have no write mask, and younger operations take
    // the line as it is.
    if (!change.install) begin
      change.data = xlate_line;
      change.data[entry_slot].accessed = change.access_write ? change.entry.accessed
          : xlate_line[entry_slot].accessed;
      if (change.entry_write) begin
        change.data[entry_slot].migrating = change.entry.migrating;
        change.data[entry_slot].tier = change.entry.tier;
        change.data[entry_slot].frame = change.entry.frame;
      end
      if (change.access_clear) begin
        for (int slot = 0; slot < GX_ENTRIES_PER_TLINE; slot++) begin
          change.data[slot].accessed = 1'b0;
        end
      end
      change.owner  = xlate_way_owner;
      change.locked = xlate_way_locked || change.lock;
    end
  end

  // Far access of a host request
  always_comb begin
    touch_valid_next = host_execute && far_access;
    touch_next.host = xlate_op.host;
    touch_next.page = xlate_op.page;
    touch_next.far_chan = far_chan;
  end

  // Report a fill that found its set locked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_fault_valid <= 1'b0;
      locked_fault_tline <= '0;
      locked_fault_host  <= '0;
    end else begin
      locked_fault_valid <= xlate_valid && fill_locked;
      if (xlate_valid && fill_locked) begin
        locked_fault_tline <= tline;
        locked_fault_host  <= xlate_op.host;
      end
    end
  end

  // Return the write-back credit that a fill or relock did not use
  assign install_op = rop_is_install(xlate_op.kind) && !xlate_op.error;
  assign buffer_return = xlate_valid && install_op && !xlate_op.reuse_buffer && !buffer_taken;
  assign buffer_release_index = xlate_op.buffer;
  assign relock_index = xlate_op.buffer;

  // Victim write-back
  assign push_valid = victim_push;
  assign push_tline = tline_build(xlate_way_tag, set, GX_BANK_W'(BANK), SET_W, CFG.banks);
  assign push_owner = xlate_way_owner;
  assign push_data = xlate_line;
  assign push_reuse = xlate_op.reuse_buffer;
  assign push_reuse_index = xlate_op.buffer;

  // Lines held by each host
  gx_remap_quota #(
      .CFG(CFG)
  ) u_quota (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .invalidate(invalidate),
      .install(action == GX_ACT_INSTALL),
      .install_host(xlate_op.host),
      .victim_valid(xlate_way_valid),
      .victim_owner(xlate_way_owner),
      .at_quota(at_quota),
      .over_quota(over_quota)
  );

  // Output registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xq_valid <= '0;
      xq_q <= '0;
      epoch_add <= '0;
      mev_valid <= 1'b0;
      mev <= '0;
      scan_done_valid <= 1'b0;
      scan_done <= '0;
      touch_valid <= 1'b0;
      touch <= '0;
      xq_return <= '0;
      miss_return <= '0;
      mop_done <= 1'b0;
      fetch_valid <= 1'b0;
      fetch_mshr <= '0;
      fetch_tline <= '0;
      fetch_host <= '0;
    end else begin
      xq_valid <= xq_valid_next;
      for (int chan = 0; chan < NC; chan++) begin
        if (xq_valid_next[chan]) begin
          xq_q[chan] <= xq_next[chan];
        end
      end
      epoch_add <= epoch_add_next;
      mev_valid <= mev_valid_next;
      if (mev_valid_next) begin
        mev <= mev_next;
      end
      scan_done_valid <= scan_done_valid_next;
      if (scan_done_valid_next) begin
        scan_done <= scan_done_next;
      end
      touch_valid <= touch_valid_next;
      if (touch_valid_next) begin
        touch <= touch_next;
      end
      xq_return <= xq_return_next;
      miss_return <= miss_return_next;
      mop_done <= mop_done_next;
      fetch_valid <= fetch_next;
      if (fetch_next) begin
        fetch_mshr  <= alloc_index;
        fetch_tline <= tline;
        fetch_host  <= xlate_op.host;
      end
    end
  end

  // Tag every request with the epoch in which it is counted
  always_comb begin
    for (int chan = 0; chan < NC; chan++) begin
      xq[chan] = xq_q[chan];
      xq[chan].epoch = epoch_current;
    end
  end

  // Error completions, one queue per host
  for (genvar host = 0; host < HOSTS; host++) begin : g_terr
    gx_fifo #(
        .T(gx_derr_t),
        .DEPTH(MISS_PER_HOST)
    ) u_terr_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(terr_push[host]),
        .push_ready(terr_push_ready[host]),
        .push_data(terr_data),
        .pop_valid(terr_valid[host]),
        .pop_ready(terr_ready[host]),
        .pop_data(terr[host]),
        // verilator lint_off PINCONNECTEMPTY
        .count()
        // verilator lint_on PINCONNECTEMPTY
    );
    assign error_return[host] = terr_valid[host] && terr_ready[host];
  end

`ifndef SYNTHESIS
  int unsigned host_halves;
  always_comb begin
    host_halves = 0;
    for (int chan = 0; chan < NC; chan++) begin
      if (xq_valid[chan] && xq_q[chan].kind != GX_XQ_TOKEN) begin
        host_halves++;
      end
    end
  end

  a_pair_on_two_channels :
  assert property (@(posedge clk) disable iff (!rst_n)
    action == GX_ACT_EXECUTE && pair |-> source_chan != dest_chan);

  a_terr_space :
  assert property (@(posedge clk) disable iff (!rst_n) (terr_push & ~terr_push_ready) == '0);

  a_visit_reports_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_done_valid |-> xq_valid == '0 && !mev_valid && !touch_valid);

  a_touch_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) touch_valid |-> host_halves != 0);

  a_touch_far_channel :
  assert property (@(posedge clk) disable iff (!rst_n) touch_valid |-> 32'(touch.far_chan) < NF);

  a_xq_at_most_two :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(xq_valid) <= 2);

  a_epoch_add_counts_halves :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(epoch_add) == host_halves);
`endif

endmodule
