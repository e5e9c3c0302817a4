// Remap bank lookup stages

module gx_remap_lookup
  import gx_pkg::*;
  import gx_remap_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    localparam int unsigned QUEUE_DEPTH = CFG.write_queue_depth
) (
    input logic clk,
    input logic rst_n,

    // Granted operation
    input logic grant_valid,
    input gx_rop_t grant_op,

    // Set read by the address stage
    output logic address_valid,
    output logic [GX_SET_W-1:0] address_set,

    // Storage read data
    input logic [CFG.ways-1:0][GX_TLINE_W-1:0] read_tag,
    input logic [CFG.ways-1:0][GX_HOST_W-1:0] read_owner,
    input logic [CFG.ways-1:0] read_locked,
    input gx_tline_t [CFG.ways-1:0] read_line,
    input logic [CFG.ways-1:0] read_valid,
    input logic [CFG.ways-1:0] read_dirty,
    input logic [CFG.ways-1:0] read_pinned,
    input logic [CFG.ways-2:0] read_plru,

    // Change made by the translation stage this cycle, the change register
    // and the queued lines
    input gx_rchg_t change,
    // verilator lint_off UNUSEDSIGNAL
    // Only the fields that the RAMs and flops take are read.
    input gx_rchg_t write_change,
    // verilator lint_on UNUSEDSIGNAL
    input logic [QUEUE_DEPTH-1:0] queue_valid,
    input gx_line_write_t [QUEUE_DEPTH-1:0] queue_line,
    output gx_grant_hold_t grant_hold,

    // Replacement quotas
    input logic [CFG.hosts-1:0] at_quota,
    input logic [CFG.hosts-1:0] over_quota,

    // Open misses and migration slots
    input logic [CFG.mshrs-1:0] mshr_valid,
    input logic [CFG.mshrs-1:0][GX_TLINE_W-1:0] mshr_tline,
    input gx_slot_view_t [CFG.slots-1:0] slot_view,

    // Fill and relock sets in flight
    output logic address_install,
    output logic [GX_SET_W-1:0] address_install_set,
    output logic read_install,
    output logic [GX_SET_W-1:0] read_install_set,
    output logic select_install,
    output logic [GX_SET_W-1:0] select_install_set,

    // Operation in the way-select stage
    output logic select_valid,
    output gx_rop_t select_op,

    // Translation stage inputs
    output logic xlate_valid,
    output gx_rop_t xlate_op,
    output logic xlate_hit,
    output logic [GX_WAY_W-1:0] xlate_way,
    output logic xlate_way_valid,
    output logic xlate_way_dirty,
    output logic xlate_way_locked,
    output logic [GX_HOST_W-1:0] xlate_way_owner,
    output logic [GX_TLINE_W-1:0] xlate_way_tag,
    output logic xlate_victim_found,
    output logic xlate_set_locked,
    output gx_entry_t xlate_entry,
    output gx_tline_t xlate_line,
    output logic [CFG.mshrs-1:0] xlate_mshr_match,
    output logic xlate_same_line,
    output logic xlate_slot_hit,
    output logic [GX_SLOT_W-1:0] xlate_slot
);

  localparam int unsigned WAYS = CFG.ways;
  localparam int unsigned SET_W = $clog2(CFG.sets);
  localparam int unsigned WAY_W = $clog2(CFG.ways);
  localparam int unsigned MSHRS = CFG.mshrs;
  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned HOST_INDEX_W = (CFG.hosts > 1) ? $clog2(CFG.hosts) : 1;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 6);
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);

  // Index of a host field, which is as wide as the largest build
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [HOST_INDEX_W-1:0] host_index(logic [GX_HOST_W-1:0] host);
    return host[HOST_INDEX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Way state carried with an operation
  typedef struct packed {
    logic hit;
    logic [GX_WAY_W-1:0] way;
    logic valid;
    logic dirty;
    logic locked;
    logic [GX_HOST_W-1:0] owner;
    logic [GX_TLINE_W-1:0] tag;
    logic victim_found;
    logic set_locked;
  } way_state_t;

  gx_rop_t address_op;
  logic [COUNT_W-1:0] queued;
  logic [COUNT_W-1:0] writes_ahead;
  logic queue_pop;

  logic read_stage_valid;
  gx_rop_t read_op;
  logic [GX_TLINE_W-1:0] read_tline;
  logic [GX_SET_W-1:0] read_set;
  logic [GX_TLINE_W-1:0] read_tag_of_op;
  logic [WAYS-1:0] forward_hit;
  logic [WAYS-1:0][QUEUE_W-1:0] forward_index;
  logic held_set;
  logic [WAY_W-1:0] held_way;
  logic [GX_ENTRIES_PER_TLINE-1:0] held_access;
  logic [WAYS-1:0] held_line;
  logic [WAYS-1:0] queue_forward;
  logic [WAYS-1:0] base_locked;
  logic [WAYS-1:0][GX_HOST_W-1:0] base_owner;
  logic [WAYS-1:0][GX_TLINE_W-1:0] base_tag;
  gx_tline_t [WAYS-1:0] base_line;

  logic [WAYS-1:0] meta_valid;
  logic [WAYS-1:0] meta_dirty;
  logic [WAYS-1:0] meta_pinned;
  logic [WAYS-1:0] meta_locked;
  logic [WAYS-1:0][GX_HOST_W-1:0] meta_owner;
  logic [WAYS-1:0][GX_TLINE_W-1:0] meta_tag;
  logic [WAYS-1:0] hit_vector;
  logic [WAYS-1:0] free_ways;
  logic [WAYS-1:0] candidates;
  logic [WAYS-1:0] clean_candidates;
  logic [WAYS-1:0] own_candidates;
  logic [WAYS-1:0] over_candidates;
  logic requester_at_quota;
  logic [WAY_W-1:0] hit_way;
  logic [WAY_W-1:0] free_way;
  logic [WAY_W-1:0] victim_way;
  logic [WAY_W-1:0] read_sel_way;
  way_state_t read_state;
  gx_tline_t read_sel_line;
  way_state_t read_state_next;
  gx_tline_t read_line_next;

  logic select_stage_valid;
  gx_rop_t select_stage_op;
  way_state_t select_state;
  gx_tline_t select_line;
  logic [GX_TLINE_W-1:0] select_tline;
  logic [GX_SET_W-1:0] select_set;
  way_state_t select_state_next;
  gx_tline_t select_line_next;
  gx_entry_t select_entry_next;
  logic [MSHRS-1:0] mshr_match_next;
  logic [SLOTS-1:0] slot_match;
  logic [GX_SLOT_W-1:0] slot_index_next;

  // Pick the oldest way of a mask from the replacement tree
  function automatic logic [WAY_W-1:0] plru_pick(logic [WAYS-1:0] mask, logic [WAYS-2:0] tree);
    logic [2*WAYS-1:0] any;
    int unsigned node;
    any = '0;
    for (int way = 0; way < WAYS; way++) begin
      any[WAYS+way] = mask[way];
    end
    for (int index = WAYS - 1; index >= 1; index--) begin
      any[index] = any[2*index] | any[2*index+1];
    end
    node = 1;
    for (int level = 0; level < WAY_W; level++) begin
      if (tree[node-1]) begin
        node = any[2*node+1] ? 2 * node + 1 : 2 * node;
      end else begin
        node = any[2*node] ? 2 * node : 2 * node + 1;
      end
    end
    return WAY_W'(node - WAYS);
  endfunction

  function automatic logic [WAY_W-1:0] first_way(logic [WAYS-1:0] mask);
    logic [WAY_W-1:0] way;
    way = '0;
    for (int index = WAYS - 1; index >= 0; index--) begin
      if (mask[index]) begin
        way = WAY_W'(index);
      end
    end
    return way;
  endfunction

  // Apply the current change to an operation that already chose its way
  // An install of the operation's own line turns it into a hit, and an
  // install over its hit way turns it into a miss. Fills and relocks of one
  // set never overlap, so an install never moves a victim.
  // verilator lint_off UNUSEDSIGNAL
  function automatic void patch_state(input logic [GX_TLINE_W-1:0] tline, input gx_rop_kind_e kind,
                                      input gx_rchg_t update, input way_state_t state,
                                      input gx_tline_t line, output way_state_t state_out,
                                      output gx_tline_t line_out);
    // verilator lint_on UNUSEDSIGNAL
    logic [GX_SET_W-1:0] set;
    logic lookup;
    logic chosen;
    set = tline_set(tline, SET_W);
    lookup = rop_is_lookup(kind);
    chosen = state.hit || rop_is_install(kind);
    state_out = state;
    line_out = line;
    if (update.valid && update.set == set) begin
      if (update.install) begin
        if (lookup && update.tline == tline) begin
          state_out.hit = 1'b1;
          state_out.way = update.way;
          state_out.valid = 1'b1;
          state_out.dirty = update.dirty;
          state_out.locked = update.locked;
          state_out.owner = update.owner;
          state_out.tag = tline_tag(update.tline, SET_W, CFG.banks);
          line_out = update.data;
        end else if (lookup && state.hit && state.way == update.way) begin
          state_out.hit = 1'b0;
        end
      end else if (chosen && state.way == update.way) begin
        line_out = update.data;
        if (update.dirty) begin
          state_out.dirty = 1'b1;
        end
        if (update.lock) begin
          state_out.locked = 1'b1;
        end
      end
    end
  endfunction

  // Address stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_valid <= 1'b0;
      address_op <= '0;
    end else begin
      address_valid <= grant_valid;
      if (grant_valid) begin
        address_op <= grant_op;
      end
    end
  end

  assign address_set = tline_set(page_tline(address_op.page), SET_W);

  // Report queued lines and room to the arbiter
  // A line that is written in this cycle no longer counts, because it has
  // left the queue by the next cycle. Room is counted for the line in the
  // change register and for every operation that can write a line from its
  // grant on.
  always_comb begin
    writes_ahead = COUNT_W'(change_writes_line(write_change)) +
        COUNT_W'(address_valid && rop_writes_line(address_op.kind)) +
        COUNT_W'(read_stage_valid && rop_writes_line(read_op.kind)) +
        COUNT_W'(select_stage_valid && rop_writes_line(select_stage_op.kind)) +
        COUNT_W'(xlate_valid && rop_writes_line(xlate_op.kind));
    queued = COUNT_W'($countones(queue_valid));
    queue_pop = (queue_valid[0] || change_writes_line(write_change)) && !address_valid;
    grant_hold.waiting = queued + COUNT_W'(change_writes_line(write_change)) > COUNT_W'(queue_pop);
    grant_hold.no_room = 32'(queued) - 32'(queue_pop) + 32'(writes_ahead) + 1 > QUEUE_DEPTH;
  end

  // RAM read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_stage_valid <= 1'b0;
      read_op <= '0;
    end else begin
      read_stage_valid <= address_valid;
      if (address_valid) begin
        read_op <= address_op;
      end
    end
  end

  assign read_tline = page_tline(read_op.page);
  assign read_set = tline_set(read_tline, SET_W);
  assign read_tag_of_op = tline_tag(read_tline, SET_W, CFG.banks);

  // Find the newest queued line of each way of the set
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      forward_hit[way]   = 1'b0;
      forward_index[way] = '0;
      for (int index = 0; index < QUEUE_DEPTH; index++) begin
        if (queue_valid[index] && queue_line[index].set == read_set
            && queue_line[index].way[WAY_W-1:0] == WAY_W'(way)) begin
          forward_hit[way]   = 1'b1;
          forward_index[way] = QUEUE_W'(index);
        end
      end
    end
  end

  // Put the change register's writes to the set in place of the RAM read
  // The register was loaded on the edge of this read and writes the RAMs and
  // the flops only on the next edge, so it is newer than every queued line.
  // Its line replaces the RAM read of its way and turns off the queue forward
  // there, which keeps it off the late way select.
  assign held_set = write_change.valid && write_change.set == read_set;
  assign held_way = write_change.way[WAY_W-1:0];
  assign held_access = held_set ? change_access_mask(write_change) : '0;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      held_line[way] = held_set && change_writes_line(write_change) && held_way == WAY_W'(way);
      queue_forward[way] = forward_hit[way] && !held_line[way];
      base_locked[way] = held_line[way] ? write_change.locked : read_locked[way];
      base_owner[way] = held_line[way] ? write_change.owner : read_owner[way];
      base_tag[way] = held_line[way] ? tline_tag(write_change.tline, SET_W, CFG.banks) :
          read_tag[way];
      base_line[way] = held_line[way] ? write_change.data : read_line[way];
      for (int slot = 0; slot < GX_ENTRIES_PER_TLINE; slot++) begin
        base_line[way][slot].accessed = (held_access[slot] && held_way == WAY_W'(way)) ?
            write_change.data[slot].accessed : read_line[way][slot].accessed;
      end
    end
  end

  // Add the queued lines and the flop changes that the read missed
  always_comb begin
    meta_valid = read_valid;
    meta_dirty = read_dirty;
    meta_pinned = read_pinned;
    meta_locked = base_locked;
    meta_owner = base_owner;
    meta_tag = base_tag;
    for (int way = 0; way < WAYS; way++) begin
      if (queue_forward[way]) begin
        meta_locked[way] = queue_line[forward_index[way]].locked;
        meta_owner[way] = queue_line[forward_index[way]].owner;
        meta_tag[way] = tline_tag(queue_line[forward_index[way]].tline, SET_W, CFG.banks);
      end
    end
    if (held_set) begin
      if (write_change.install) begin
        meta_valid[held_way]  = 1'b1;
        meta_dirty[held_way]  = write_change.dirty;
        meta_pinned[held_way] = write_change.pin;
      end else begin
        if (write_change.dirty) begin
          meta_dirty[held_way] = 1'b1;
        end
        if (write_change.unpin) begin
          meta_pinned[held_way] = 1'b0;
        end
      end
    end
  end

  // Compare the tags
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      hit_vector[way] = meta_valid[way] && meta_tag[way] == read_tag_of_op;
    end
  end

  assign hit_way = first_way(hit_vector);

  // Choose a victim for a fill or a relock
  // A relock prefers a clean line so that it needs no write-back. A fill takes
  // its own oldest line when its owner is at quota, else the oldest line of a
  // host over quota, else the oldest line.
  always_comb begin
    free_ways = ~meta_valid;
    candidates = meta_valid & ~meta_locked & ~meta_pinned;
    clean_candidates = candidates & ~meta_dirty;
    for (int way = 0; way < WAYS; way++) begin
      own_candidates[way]  = candidates[way] && meta_owner[way] == read_op.host;
      over_candidates[way] = candidates[way] && over_quota[host_index(meta_owner[way])];
    end
    requester_at_quota = at_quota[host_index(read_op.host)];
    free_way = first_way(free_ways);
    if (free_ways != '0) begin
      victim_way = free_way;
    end else if (read_op.kind == GX_ROP_RELOCK && clean_candidates != '0) begin
      victim_way = plru_pick(clean_candidates, read_plru);
    end else if (read_op.kind == GX_ROP_FILL && requester_at_quota && own_candidates != '0) begin
      victim_way = plru_pick(own_candidates, read_plru);
    end else if (read_op.kind == GX_ROP_FILL && over_candidates != '0) begin
      victim_way = plru_pick(over_candidates, read_plru);
    end else begin
      victim_way = plru_pick(candidates, read_plru);
    end
  end

  // Select the way and its line
  always_comb begin
    if (read_op.kind == GX_ROP_RELOCK && hit_vector != '0) begin
      read_sel_way = hit_way;
    end else if (rop_is_install(read_op.kind)) begin
      read_sel_way = victim_way;
    end else begin
      read_sel_way = hit_way;
    end
    read_state.hit = (hit_vector != '0);
    read_state.way = '0;
    read_state.way[WAY_W-1:0] = read_sel_way;
    read_state.valid = meta_valid[read_sel_way];
    read_state.dirty = meta_dirty[read_sel_way];
    read_state.locked = meta_locked[read_sel_way];
    read_state.owner = meta_owner[read_sel_way];
    read_state.tag = meta_tag[read_sel_way];
    read_state.victim_found = (free_ways != '0) || (candidates != '0);
    read_state.set_locked = (meta_valid & meta_locked) == '1;
    read_sel_line = base_line[read_sel_way];
    if (queue_forward[read_sel_way]) begin
      read_sel_line = queue_line[forward_index[read_sel_way]].data;
      for (int slot = 0; slot < GX_ENTRIES_PER_TLINE; slot++) begin
        read_sel_line[slot].accessed = base_line[read_sel_way][slot].accessed;
      end
    end
    patch_state(read_tline, read_op.kind, change, read_state, read_sel_line, read_state_next,
                read_line_next);
  end

  // Way-select stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_stage_valid <= 1'b0;
      select_stage_op <= '0;
      select_state <= '0;
    end else begin
      select_stage_valid <= read_stage_valid;
      if (read_stage_valid) begin
        select_stage_op <= read_op;
        select_state <= read_state_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_stage_valid) begin
      select_line <= read_line_next;
    end
  end

  assign select_tline = page_tline(select_stage_op.page);
  assign select_set   = tline_set(select_tline, SET_W);

  // Apply the current change and pick the entry
  always_comb begin
    gx_tline_t patched_line;
    patch_state(select_tline, select_stage_op.kind, change, select_state, select_line,
                select_state_next, patched_line);
    select_line_next  = patched_line;
    select_entry_next = patched_line[select_stage_op.page[GX_SLOT_IN_TLINE_W-1:0]];
  end

  // Match the open misses and the migration slots
  always_comb begin
    for (int index = 0; index < MSHRS; index++) begin
      mshr_match_next[index] = mshr_valid[index] && mshr_tline[index] == select_tline;
    end
    slot_index_next = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_match[slot] = slot_view[slot].active && slot_view[slot].page == select_stage_op.page;
      if (slot_match[slot]) begin
        slot_index_next = GX_SLOT_W'(slot);
      end
    end
  end

  // Translation stage inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlate_valid <= 1'b0;
      xlate_op <= '0;
      xlate_hit <= 1'b0;
      xlate_way <= '0;
      xlate_way_valid <= 1'b0;
      xlate_way_dirty <= 1'b0;
      xlate_way_locked <= 1'b0;
      xlate_way_owner <= '0;
      xlate_way_tag <= '0;
      xlate_victim_found <= 1'b0;
      xlate_set_locked <= 1'b0;
      xlate_entry <= '0;
      xlate_mshr_match <= '0;
      xlate_same_line <= 1'b0;
      xlate_slot_hit <= 1'b0;
      xlate_slot <= '0;
    end else begin
      xlate_valid <= select_stage_valid;
      if (select_stage_valid) begin
        xlate_op <= select_stage_op;
        xlate_hit <= select_state_next.hit;
        xlate_way <= select_state_next.way;
        xlate_way_valid <= select_state_next.valid;
        xlate_way_dirty <= select_state_next.dirty;
        xlate_way_locked <= select_state_next.locked;
        xlate_way_owner <= select_state_next.owner;
        xlate_way_tag <= select_state_next.tag;
        xlate_victim_found <= select_state_next.victim_found;
        xlate_set_locked <= select_state_next.set_locked;
        xlate_entry <= select_entry_next;
        xlate_mshr_match <= mshr_match_next;
        xlate_same_line <= xlate_valid && page_tline(xlate_op.page) == select_tline;
        xlate_slot_hit <= (slot_match != '0);
        xlate_slot <= slot_index_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (select_stage_valid) begin
      xlate_line <= select_line_next;
    end
  end

  // Install hazards seen by the arbiter
  // A fill that only reports a failed fetch installs nothing.
  assign address_install = address_valid && rop_is_install(address_op.kind) && !address_op.error;
  assign address_install_set = address_set;
  assign read_install = read_stage_valid && rop_is_install(read_op.kind) && !read_op.error;
  assign read_install_set = read_set;
  assign select_install = select_stage_valid && rop_is_install(
      select_stage_op.kind
  ) && !select_stage_op.error;
  assign select_install_set = select_set;
  assign select_valid = select_stage_valid;
  assign select_op = select_stage_op;

`ifndef SYNTHESIS
  a_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) read_stage_valid |-> $onehot0(hit_vector));

  a_slot_once :
  assert property (@(posedge clk) disable iff (!rst_n) select_stage_valid |-> $onehot0(slot_match));

  a_mshr_once :
  assert property (@(posedge clk) disable iff (!rst_n) select_stage_valid |-> $onehot0(
      mshr_match_next
  ));

  a_install_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_install && select_install |-> read_install_set != select_install_set);

  a_install_apart_address :
  assert property (@(posedge clk) disable iff (!rst_n) address_install |-> !(read_install
      && read_install_set == address_install_set) && !(select_install
      && select_install_set == address_install_set));

  a_hold_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({address_valid, grant_hold}));

  a_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid && rop_writes_line(
      grant_op.kind
  ) |-> !grant_hold.no_room);

  a_stage_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {address_valid, read_stage_valid, select_stage_valid, xlate_valid}
  ));
`endif

endmodule
