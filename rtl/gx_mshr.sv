// Remap bank miss buffer and MSHRs

module gx_mshr
  import gx_pkg::*;
  import gx_remap_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter int unsigned MISS_PER_HOST = 8
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The unit reads only a few register fields.
    input gx_regs_t regs,
    // verilator lint_on UNUSEDSIGNAL

    // Grant of the bank arbiter
    input logic grant_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The fill source fields of a grant are not needed here.
    input gx_rop_t grant_op,
    // verilator lint_on UNUSEDSIGNAL

    // Replays, fills and parked retries offered to the arbiter
    output logic [CFG.hosts-1:0] internal_valid,
    output gx_rop_t [CFG.hosts-1:0] internal_op,
    output logic [CFG.hosts-1:0][GX_MISS_W-1:0] free_entry,

    // Fills wait for a write-back credit and for a set without an install
    input logic buffer_available,
    input logic [CFG.writebacks-1:0] buffer_reusable,
    input logic address_install,
    input logic [GX_SET_W-1:0] address_install_set,
    input logic read_install,
    input logic [GX_SET_W-1:0] read_install_set,
    input logic select_install,
    input logic [GX_SET_W-1:0] select_install_set,

    // Translation stage
    input gx_miss_cmd_t miss_cmd,
    output logic [CFG.mshrs-1:0] mshr_valid,
    output logic [CFG.mshrs-1:0][GX_TLINE_W-1:0] mshr_tline,
    output logic [CFG.mshrs-1:0][GX_HOST_W-1:0] mshr_owner,
    output logic [CFG.mshrs-1:0] mshr_last,
    output logic [CFG.mshrs-1:0] mshr_alone,
    output logic alloc_valid,
    output logic [GX_MSHR_W-1:0] alloc_index,
    output logic [CFG.hosts-1:0] can_alloc_host,
    output logic [CFG.hosts-1:0] park_nonempty,

    // Table fetch results
    input logic [CFG.near_chans-1:0] chan_done_valid,
    input logic [CFG.near_chans-1:0][GX_MSHR_W-1:0] chan_done_mshr,
    input logic [CFG.near_chans-1:0] chan_done_error,
    input logic buffer_hit_valid,
    input logic [GX_MSHR_W-1:0] buffer_hit_mshr,
    input logic [GX_WB_W-1:0] buffer_hit_index
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned MSHRS = CFG.mshrs;
  localparam int unsigned NN = CFG.near_chans;
  localparam int unsigned ENTRIES = MISS_PER_HOST;
  localparam int unsigned SET_W = $clog2(CFG.sets);
  localparam int unsigned USED_W = $clog2(CFG.mshrs + 1);
  localparam int unsigned WAIT_W = $clog2(MISS_PER_HOST + 1);
  localparam int unsigned RESERVE = mop_limit(CFG.mshrs);
  localparam int unsigned HOST_INDEX_W = (CFG.hosts > 1) ? $clog2(CFG.hosts) : 1;
  localparam int unsigned ENTRY_INDEX_W = (MISS_PER_HOST > 1) ? $clog2(MISS_PER_HOST) : 1;
  localparam int unsigned MSHR_INDEX_W = $clog2(CFG.mshrs);
  localparam int unsigned BUFFER_INDEX_W = $clog2(CFG.writebacks);

  // Index of a host field, which is as wide as the largest build
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [HOST_INDEX_W-1:0] host_index(logic [GX_HOST_W-1:0] host);
    return host[HOST_INDEX_W-1:0];
  endfunction

  function automatic logic [ENTRY_INDEX_W-1:0] entry_index(logic [GX_MISS_W-1:0] entry);
    return entry[ENTRY_INDEX_W-1:0];
  endfunction

  function automatic logic [MSHR_INDEX_W-1:0] mshr_index(logic [GX_MSHR_W-1:0] mshr);
    return mshr[MSHR_INDEX_W-1:0];
  endfunction

  function automatic logic [BUFFER_INDEX_W-1:0] buffer_slot(logic [GX_WB_W-1:0] buffer);
    return buffer[BUFFER_INDEX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  if (MISS_PER_HOST < 1 || MISS_PER_HOST > (1 << GX_MISS_W)) begin : g_entries_check
    $error("gx_mshr: MISS_PER_HOST must be from 1 to 8");
  end
  if (CFG.mshrs < 2 || CFG.mshrs > (1 << GX_MSHR_W)) begin : g_mshrs_check
    $error("gx_mshr: mshrs must be from 2 to 32");
  end

  // Miss buffer, one pool of entries per host
  gx_miss_payload_t payload[HOSTS][ENTRIES];
  logic [ENTRY_INDEX_W-1:0] next_entry[HOSTS][ENTRIES];
  logic [MSHR_INDEX_W-1:0] wait_mshr[HOSTS][ENTRIES];
  logic [HOSTS-1:0][ENTRIES-1:0] entry_free;

  // MSHR table
  gx_mshr_state_e state[MSHRS];
  logic [MSHRS-1:0] error;
  logic [MSHRS-1:0] mop_owned;
  logic [MSHRS-1:0][ENTRY_INDEX_W-1:0] list_head;
  logic [MSHRS-1:0][ENTRY_INDEX_W-1:0] list_tail;
  logic [MSHRS-1:0][WAIT_W-1:0] list_count;
  logic [MSHRS-1:0][WAIT_W-1:0] pending;
  logic [MSHRS-1:0] from_buffer;
  logic [MSHRS-1:0][GX_WB_W-1:0] buffer_index;
  logic [MSHRS-1:0][GX_NEAR_W-1:0] near_chan;
  logic [USED_W-1:0] used_count;
  logic [HOSTS-1:0][USED_W-1:0] host_count;

  // Replay and park lists, one each per host
  logic [HOSTS-1:0] replay_nonempty;
  logic [HOSTS-1:0][ENTRY_INDEX_W-1:0] replay_head;
  logic [HOSTS-1:0][ENTRY_INDEX_W-1:0] replay_tail;
  logic [HOSTS-1:0][ENTRY_INDEX_W-1:0] park_head;
  logic [HOSTS-1:0][ENTRY_INDEX_W-1:0] park_tail;
  logic [HOSTS-1:0] park_inflight;

  logic [MSHRS-1:0] fill_ready;
  logic [MSHRS-1:0] fill_reuse;
  logic [HOSTS-1:0] fill_valid;
  logic [HOSTS-1:0][MSHR_INDEX_W-1:0] fill_mshr;
  logic [HOSTS-1:0] park_valid;
  logic closing;
  logic fill_closing;
  logic close;
  logic [MSHR_INDEX_W-1:0] cmd_mshr;
  logic [ENTRY_INDEX_W-1:0] cmd_entry;
  logic [ENTRY_INDEX_W-1:0] grant_entry;
  logic [MSHR_INDEX_W-1:0] grant_mshr;
  logic [MSHR_INDEX_W-1:0] hit_mshr;

  assign cmd_mshr = mshr_index(miss_cmd.mshr);
  assign cmd_entry = entry_index(miss_cmd.entry);
  assign grant_entry = entry_index(grant_op.entry);
  assign grant_mshr = mshr_index(grant_op.mshr);
  assign hit_mshr = mshr_index(buffer_hit_mshr);
  assign closing = miss_cmd.replay_done && pending[cmd_mshr] == WAIT_W'(1);
  assign fill_closing = miss_cmd.fill_done && miss_cmd.fill_request
      && list_count[cmd_mshr] == WAIT_W'(1);
  assign close = closing || fill_closing;

  // Free entries and allocation
  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      free_entry[host] = '0;
      for (int index = ENTRIES - 1; index >= 0; index--) begin
        if (entry_free[host][index]) begin
          free_entry[host] = '0;
          free_entry[host][ENTRY_INDEX_W-1:0] = ENTRY_INDEX_W'(index);
        end
      end
    end
    alloc_index = '0;
    for (int index = MSHRS - 1; index >= 0; index--) begin
      if (!mshr_valid[index]) begin
        alloc_index = '0;
        alloc_index[MSHR_INDEX_W-1:0] = MSHR_INDEX_W'(index);
      end
    end
    alloc_valid = (mshr_valid != '1);
  end

  // Per-host MSHR quota, with MSHRs held back for migration operations
  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      can_alloc_host[host] = (32'(used_count) + RESERVE < MSHRS)
          && (regs.host[host].mshr_quota == '0
          || 32'(host_count[host]) < 32'(regs.host[host].mshr_quota));
      park_nonempty[host] = park_valid[host];
    end
    for (int index = 0; index < MSHRS; index++) begin
      mshr_last[index]  = (pending[index] == WAIT_W'(1));
      mshr_alone[index] = (list_count[index] == WAIT_W'(1));
    end
  end

  // Fills ready to enter the pipeline
  // A fill waits while a fill or relock of its set is in the address, read
  // or way-select stage, because both would choose their victim from one
  // state. A fill served from a buffer entry whose write has its response
  // takes that entry over for its victim and needs no free one, because the
  // buffer may be full of such entries.
  always_comb begin
    logic [GX_SET_W-1:0] set;
    for (int index = 0; index < MSHRS; index++) begin
      set = tline_set(mshr_tline[index], SET_W);
      fill_reuse[index] = from_buffer[index] && buffer_reusable[buffer_slot(buffer_index[index])];
      fill_ready[index] = mshr_valid[index] && state[index] == GX_MSHR_READY
          && (error[index] || ((buffer_available || fill_reuse[index])
          && !(address_install && address_install_set == set)
          && !(read_install && read_install_set == set)
          && !(select_install && select_install_set == set)));
    end
    for (int host = 0; host < HOSTS; host++) begin
      fill_valid[host] = 1'b0;
      fill_mshr[host]  = '0;
      for (int index = MSHRS - 1; index >= 0; index--) begin
        if (fill_ready[index] && mshr_owner[index] == GX_HOST_W'(host)) begin
          fill_valid[host] = 1'b1;
          fill_mshr[host]  = MSHR_INDEX_W'(index);
        end
      end
    end
  end

  // Offer one operation per host: a replay, else a fill, else a parked retry
  // A fill carries the host read or write at the head of its MSHR, which the
  // translation stage translates on the installed line.
  always_comb begin
    gx_miss_payload_t fields;
    // verilator lint_off UNUSEDSIGNAL
    // A fill carries only the host request fields of its first operation.
    gx_miss_payload_t first;
    // verilator lint_on UNUSEDSIGNAL
    logic [ENTRY_INDEX_W-1:0] first_entry;
    gx_rop_t op;
    for (int host = 0; host < HOSTS; host++) begin
      first_entry = list_head[fill_mshr[host]];
      first = payload[host][first_entry];
      op = '0;
      op.host = GX_HOST_W'(host);
      if (replay_nonempty[host]) begin
        fields = payload[host][replay_head[host]];
        op.source = GX_RSRC_REPLAY;
        op.entry[ENTRY_INDEX_W-1:0] = replay_head[host];
        op.mshr[MSHR_INDEX_W-1:0] = wait_mshr[host][replay_head[host]];
        op.error = error[wait_mshr[host][replay_head[host]]];
      end else begin
        fields = payload[host][park_head[host]];
        op.source = GX_RSRC_PARK;
        op.entry[ENTRY_INDEX_W-1:0] = park_head[host];
      end
      op.kind = fields.kind;
      op.tag = fields.tag;
      op.wdb_index = fields.wdb_index;
      op.page = fields.page;
      op.line = fields.line;
      op.slot = fields.slot;
      op.dst_tier = fields.dst_tier;
      if (!replay_nonempty[host] && fill_valid[host]) begin
        op = '0;
        op.kind = GX_ROP_FILL;
        op.source = GX_RSRC_NEW;
        op.host = GX_HOST_W'(host);
        op.page = {mshr_tline[fill_mshr[host]], GX_SLOT_IN_TLINE_W'(0)};
        op.mshr[MSHR_INDEX_W-1:0] = fill_mshr[host];
        op.error = error[fill_mshr[host]];
        op.from_buffer = from_buffer[fill_mshr[host]];
        op.buffer = buffer_index[fill_mshr[host]];
        op.reuse_buffer = fill_reuse[fill_mshr[host]] && !error[fill_mshr[host]];
        op.near_chan = near_chan[fill_mshr[host]];
        if (!error[fill_mshr[host]] && rop_is_host(first.kind)) begin
          op.with_request = 1'b1;
          op.request_write = (first.kind == GX_ROP_WRITE);
          op.entry[ENTRY_INDEX_W-1:0] = first_entry;
          op.tag = first.tag;
          op.wdb_index = first.wdb_index;
          op.page = first.page;
          op.line = first.line;
        end
      end
      internal_op[host] = op;
      internal_valid[host] = replay_nonempty[host] || fill_valid[host]
          || (park_valid[host] && !park_inflight[host] && can_alloc_host[host]);
    end
  end

  // Miss buffer entries and lists
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_free <= '1;
      replay_nonempty <= '0;
      replay_head <= '0;
      replay_tail <= '0;
      park_valid <= '0;
      park_head <= '0;
      park_tail <= '0;
      park_inflight <= '0;
      for (int host = 0; host < HOSTS; host++) begin
        for (int index = 0; index < ENTRIES; index++) begin
          next_entry[host][index] <= '0;
          wait_mshr[host][index]  <= '0;
        end
      end
    end else begin
      logic pop;
      logic [HOST_INDEX_W-1:0] pop_host;
      logic list_nonempty;
      logic [ENTRY_INDEX_W-1:0] list_first;
      logic [ENTRY_INDEX_W-1:0] list_last;
      logic append;
      logic [HOST_INDEX_W-1:0] host;

      // Take an entry for a new operation
      if (grant_valid && grant_op.source == GX_RSRC_NEW && rop_is_lookup(grant_op.kind)) begin
        entry_free[host_index(grant_op.host)][grant_entry] <= 1'b0;
      end

      // Give back the entry of a finished operation
      if (miss_cmd.release_entry) begin
        entry_free[host_index(miss_cmd.host)][cmd_entry] <= 1'b1;
      end

      // Issue a parked retry
      if (grant_valid && grant_op.source == GX_RSRC_PARK) begin
        park_inflight[host_index(grant_op.host)] <= 1'b1;
      end
      if (miss_cmd.park_return) begin
        park_inflight[host_index(miss_cmd.host)] <= 1'b0;
      end

      // Update the replay list of one host
      // The arbiter pops the head while the translation stage may append to
      // the tail in the same cycle.
      pop = grant_valid && grant_op.source == GX_RSRC_REPLAY;
      pop_host = host_index(grant_op.host);
      host = host_index(miss_cmd.host);
      append = 1'b0;
      list_first = cmd_entry;
      list_last = cmd_entry;
      if (miss_cmd.link && !miss_cmd.alloc && state[cmd_mshr] == GX_MSHR_REPLAY) begin
        append = 1'b1;
      end
      if (miss_cmd.fill_done) begin
        append = !fill_closing;
        list_first = miss_cmd.fill_request ? next_entry[host][list_head[cmd_mshr]] :
            list_head[cmd_mshr];
        list_last = list_tail[cmd_mshr];
      end
      for (int index = 0; index < HOSTS; index++) begin
        list_nonempty = replay_nonempty[index];
        if (pop && pop_host == HOST_INDEX_W'(index)) begin
          if (replay_head[index] == replay_tail[index]) begin
            list_nonempty = 1'b0;
          end
          replay_head[index] <= next_entry[index][replay_head[index]];
        end
        if (append && host == HOST_INDEX_W'(index)) begin
          if (!list_nonempty) begin
            replay_head[index] <= list_first;
          end else begin
            next_entry[index][replay_tail[index]] <= list_first;
          end
          replay_tail[index] <= list_last;
          list_nonempty = 1'b1;
        end
        replay_nonempty[index] <= list_nonempty;
      end

      // Add a waiting entry to an MSHR list
      if (miss_cmd.link) begin
        wait_mshr[host][cmd_entry] <= cmd_mshr;
        if (!miss_cmd.alloc && state[cmd_mshr] != GX_MSHR_REPLAY) begin
          next_entry[host][list_tail[cmd_mshr]] <= cmd_entry;
        end
      end

      // Park behind the host's earlier parked operations
      if (miss_cmd.park_append) begin
        if (!park_valid[host]) begin
          park_head[host] <= cmd_entry;
        end else begin
          next_entry[host][park_tail[host]] <= cmd_entry;
        end
        park_tail[host]  <= cmd_entry;
        park_valid[host] <= 1'b1;
      end
      if (miss_cmd.park_pop) begin
        park_head[host] <= next_entry[host][park_head[host]];
        if (park_head[host] == park_tail[host]) begin
          park_valid[host] <= 1'b0;
        end
      end
    end
  end

  // Payload of a new operation
  always_ff @(posedge clk) begin
    if (grant_valid && grant_op.source == GX_RSRC_NEW && rop_is_lookup(grant_op.kind)) begin
      payload[host_index(
          grant_op.host
      )][grant_entry] <=
      '{
          kind: grant_op.kind,
          tag: grant_op.tag,
          wdb_index: grant_op.wdb_index,
          page: grant_op.page,
          line: grant_op.line,
          slot: grant_op.slot,
          dst_tier: grant_op.dst_tier
      };
    end
  end

  // MSHR table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_valid <= '0;
      error <= '0;
      mop_owned <= '0;
      mshr_tline <= '0;
      mshr_owner <= '0;
      list_head <= '0;
      list_tail <= '0;
      list_count <= '0;
      pending <= '0;
      from_buffer <= '0;
      buffer_index <= '0;
      near_chan <= '0;
      used_count <= '0;
      host_count <= '0;
      for (int index = 0; index < MSHRS; index++) begin
        state[index] <= GX_MSHR_FETCH;
      end
    end else begin
      // Table data arrived from a near channel or the write-back buffer
      for (int chan = 0; chan < NN; chan++) begin
        if (chan_done_valid[chan]) begin
          state[mshr_index(chan_done_mshr[chan])] <= GX_MSHR_READY;
          error[mshr_index(chan_done_mshr[chan])] <= chan_done_error[chan];
          from_buffer[mshr_index(chan_done_mshr[chan])] <= 1'b0;
          near_chan[mshr_index(chan_done_mshr[chan])] <= GX_NEAR_W'(chan);
        end
      end
      if (buffer_hit_valid) begin
        state[hit_mshr] <= GX_MSHR_READY;
        error[hit_mshr] <= 1'b0;
        from_buffer[hit_mshr] <= 1'b1;
        buffer_index[hit_mshr] <= buffer_hit_index;
      end

      // A fill enters the pipeline
      if (grant_valid && grant_op.kind == GX_ROP_FILL) begin
        state[grant_mshr] <= GX_MSHR_FILLING;
      end

      // Translation stage updates
      if (miss_cmd.link && miss_cmd.alloc) begin
        mshr_valid[cmd_mshr] <= 1'b1;
        state[cmd_mshr] <= GX_MSHR_FETCH;
        error[cmd_mshr] <= 1'b0;
        mop_owned[cmd_mshr] <= miss_cmd.alloc_mop;
        mshr_tline[cmd_mshr] <= miss_cmd.tline;
        mshr_owner[cmd_mshr] <= miss_cmd.host;
        list_head[cmd_mshr] <= cmd_entry;
        list_tail[cmd_mshr] <= cmd_entry;
        list_count[cmd_mshr] <= WAIT_W'(1);
      end else if (miss_cmd.link && state[cmd_mshr] == GX_MSHR_REPLAY) begin
        pending[cmd_mshr] <= pending[cmd_mshr] + WAIT_W'(1);
      end else if (miss_cmd.link) begin
        list_tail[cmd_mshr]  <= cmd_entry;
        list_count[cmd_mshr] <= list_count[cmd_mshr] + WAIT_W'(1);
      end
      if (miss_cmd.fill_done) begin
        state[cmd_mshr]   <= GX_MSHR_REPLAY;
        error[cmd_mshr]   <= miss_cmd.fill_error;
        pending[cmd_mshr] <= list_count[cmd_mshr] - WAIT_W'(miss_cmd.fill_request);
        if (fill_closing) begin
          mshr_valid[cmd_mshr] <= 1'b0;
        end
      end
      if (miss_cmd.fill_bounce) begin
        state[cmd_mshr] <= GX_MSHR_READY;
      end
      if (miss_cmd.replay_done) begin
        pending[cmd_mshr] <= pending[cmd_mshr] - WAIT_W'(1);
        if (closing) begin
          mshr_valid[cmd_mshr] <= 1'b0;
        end
      end

      // Count MSHRs in use
      used_count <= used_count + USED_W'(miss_cmd.link && miss_cmd.alloc) - USED_W'(close);
      for (int host = 0; host < HOSTS; host++) begin
        host_count[host] <= host_count[host]
            + USED_W'(miss_cmd.link && miss_cmd.alloc && !miss_cmd.alloc_mop
                      && miss_cmd.host == GX_HOST_W'(host))
            - USED_W'(close && !mop_owned[cmd_mshr] && mshr_owner[cmd_mshr] == GX_HOST_W'(host));
      end
    end
  end

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    miss_cmd.link && miss_cmd.alloc |-> !mshr_valid[cmd_mshr]);

  a_join_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    miss_cmd.link && !miss_cmd.alloc |-> mshr_valid[cmd_mshr]
      && mshr_owner[cmd_mshr] == miss_cmd.host);

  a_grant_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid && grant_op.source == GX_RSRC_NEW && rop_is_lookup(
      grant_op.kind
  ) |-> entry_free[host_index(
      grant_op.host
  )][grant_entry]);

  a_release_entry_used :
  assert property (@(posedge clk) disable iff (!rst_n)
    miss_cmd.release_entry |-> !entry_free[host_index(
      miss_cmd.host
  )][cmd_entry]);

  a_fill_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid && grant_op.kind == GX_ROP_FILL
      |-> mshr_valid[grant_mshr] && state[grant_mshr] == GX_MSHR_READY);

  a_fill_done_filling :
  assert property (@(posedge clk) disable iff (!rst_n)
    miss_cmd.fill_done || miss_cmd.fill_bounce |-> state[cmd_mshr] == GX_MSHR_FILLING);

  a_fill_request_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    miss_cmd.fill_done && miss_cmd.fill_request |-> cmd_entry == list_head[cmd_mshr]);

  a_replay_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    miss_cmd.replay_done |-> mshr_valid[cmd_mshr] && state[cmd_mshr] == GX_MSHR_REPLAY
      && pending[cmd_mshr] != '0);

  a_park_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) miss_cmd.park_pop |-> park_valid[host_index(
      miss_cmd.host
  )] && park_head[host_index(
      miss_cmd.host
  )] == cmd_entry);

  a_fetch_result_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_hit_valid |-> mshr_valid[hit_mshr] && state[hit_mshr] == GX_MSHR_FETCH);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(used_count) <= MSHRS);

  a_used_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(used_count) == $countones(mshr_valid));
`endif

endmodule
