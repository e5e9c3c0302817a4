// Channel completion lists

module gx_chan_tracker_cpl
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,

    // Responses for host trackers, registered, with their owner
    input logic                             r_valid,
    input logic [gx_log2(CFG.trackers)-1:0] r_id,
    input logic                             r_error,
    input logic [            GX_DATA_W-1:0] r_data,
    input logic [   gx_log2(CFG.hosts)-1:0] r_owner,
    input logic [             GX_TAG_W-1:0] r_tag,
    input logic                             b_valid,
    input logic [gx_log2(CFG.trackers)-1:0] b_id,
    input logic [   gx_log2(CFG.hosts)-1:0] b_owner,

    // Dropped write halves, registered
    input logic                             drop_valid,
    input logic [   gx_log2(CFG.hosts)-1:0] drop_host,
    input logic [gx_log2(CFG.trackers)-1:0] drop_tracker,

    // Tracker fields of each side's pick
    output logic [1:0][gx_log2(CFG.trackers)-1:0] pick_tracker,
    input  logic [1:0]                            pick_pair,
    input  logic [1:0]                            pick_error,
    input  logic [1:0][             GX_TAG_W-1:0] pick_tag,

    // Completions to the egress, reads on port 0 and writes on port 1
    output logic    [          1:0] cpl_valid,
    output gx_cpl_t [          1:0] cpl,
    input  logic    [CFG.hosts-1:0] cpl_ready,

    // Trackers returned to the pool, one per port
    output logic [1:0]                            free_valid,
    output logic [1:0][   gx_log2(CFG.hosts)-1:0] free_host,
    output logic [1:0][gx_log2(CFG.trackers)-1:0] free_tracker
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned HOST_W = gx_log2(HOSTS);
  localparam int unsigned TRACKER_W = gx_log2(CFG.trackers);
  localparam int unsigned POOL = CFG.trackers - CFG.table_trackers - CFG.copy_trackers;
  localparam int unsigned COUNT_W = $clog2(POOL + 1);
  localparam int unsigned POOL_W = $clog2(POOL);
  localparam int unsigned EVENTS = 3;
  localparam int unsigned SIDES = 2;
  localparam int unsigned READ_SIDE = 0;
  localparam int unsigned WRITE_SIDE = 1;

  // Links of the per-host lists
  logic [TRACKER_W-1:0] link[POOL];

  // Per-host completion lists of each side
  logic [TRACKER_W-1:0] list_head[SIDES][HOSTS];
  logic [TRACKER_W-1:0] list_tail[SIDES][HOSTS];
  logic [COUNT_W-1:0] list_count[SIDES][HOSTS];

  logic [POOL_W-1:0] r_index;
  logic [SIDES-1:0][POOL_W-1:0] pick_index;
  logic [SIDES-1:0][HOST_W-1:0] cpl_host;
  logic [SIDES-1:0][HOSTS-1:0][TRACKER_W-1:0] head_link;

  logic [EVENTS-1:0] event_valid;
  logic [EVENTS-1:0] event_side;
  logic [EVENTS-1:0][HOST_W-1:0] event_host;
  logic [EVENTS-1:0][TRACKER_W-1:0] event_tracker;
  logic [EVENTS-1:0] link_valid;
  logic [EVENTS-1:0][TRACKER_W-1:0] link_address;
  logic [EVENTS-1:0] pending_link_valid;
  logic [EVENTS-1:0][TRACKER_W-1:0] pending_link_address;
  logic [EVENTS-1:0][TRACKER_W-1:0] pending_link;

  logic [SIDES-1:0] output_free;
  logic [SIDES-1:0] keeps;
  logic [HOSTS-1:0] just_taken;
  logic [HOSTS-1:0] read_open;
  logic [HOSTS-1:0] read_request;
  logic [HOSTS-1:0] read_grant;
  logic read_pick;
  logic [HOST_W-1:0] read_pick_host;
  logic [HOSTS-1:0] write_open;
  logic [HOSTS-1:0] write_request;
  logic [HOSTS-1:0] write_grant;
  logic write_pick;
  logic [HOST_W-1:0] write_pick_host;
  logic [SIDES-1:0][HOSTS-1:0] pick_grant;
  logic [SIDES-1:0][HOST_W-1:0] pick_host;
  logic [SIDES-1:0] pick;
  logic [SIDES-1:0] taken;
  logic read_next_valid;
  logic [HOST_W-1:0] read_next_host;

  logic bypass;
  logic [SIDES-1:0] cpl_hold;
  logic cpl_bypass;
  logic [SIDES-1:0][TRACKER_W-1:0] cpl_tracker;
  gx_cpl_t [SIDES-1:0] cpl_info;
  logic buffer_read;
  logic [GX_DATA_W-1:0] buffer_data;
  logic cpl_kept;
  logic [GX_DATA_W-1:0] kept_data;

  // Narrow the indices
  assign r_index = POOL_W'(r_id);
  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      pick_index[side] = POOL_W'(pick_tracker[side]);
      cpl_host[side]   = HOST_W'(cpl_info[side].host);
    end
  end

  // Read each list head's link, forwarding a link still on its way in
  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      for (int h = 0; h < HOSTS; h++) begin
        head_link[side][h] = '0;
        for (int t = 0; t < POOL; t++) begin
          head_link[side][h] |= link[t] & {TRACKER_W{POOL_W'(list_head[side][h]) == POOL_W'(t)}};
        end
        for (int i = 0; i < EVENTS; i++) begin
          if (pending_link_valid[i] && pending_link_address[i] == list_head[side][h]) begin
            head_link[side][h] = pending_link[i];
          end
        end
      end
    end
  end

  // Order the completion events
  assign event_valid[0] = r_valid && !bypass;
  assign event_side[0] = 1'(READ_SIDE);
  assign event_host[0] = r_owner;
  assign event_tracker[0] = r_id;
  assign event_valid[1] = b_valid;
  assign event_side[1] = 1'(WRITE_SIDE);
  assign event_host[1] = b_owner;
  assign event_tracker[1] = b_id;
  assign event_valid[2] = drop_valid;
  assign event_side[2] = 1'(WRITE_SIDE);
  assign event_host[2] = drop_host;
  assign event_tracker[2] = drop_tracker;

  // Pick a completion of each side for a host that can take one
  // Hosts taken this cycle come last. Their cpl_ready may fall after the take,
  // and a completion presented to them next cycle would hold up the others.
  // The read side picks first, and the write side leaves out the host that
  // the read side will present, because both share that host's egress port.
  assign taken[READ_SIDE] = cpl_valid[READ_SIDE] && cpl_ready[cpl_host[READ_SIDE]];
  assign taken[WRITE_SIDE] = cpl_valid[WRITE_SIDE] && cpl_ready[cpl_host[WRITE_SIDE]];

  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      output_free[side] = !cpl_valid[side] || taken[side];
      keeps[side] = cpl_valid[side] && !taken[side];
    end
    for (int h = 0; h < HOSTS; h++) begin
      just_taken[h] = (taken[READ_SIDE] && cpl_host[READ_SIDE] == HOST_W'(h))
          || (taken[WRITE_SIDE] && cpl_host[WRITE_SIDE] == HOST_W'(h));
    end
  end

  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      read_open[h] = output_free[READ_SIDE] && cpl_ready[h] && (list_count[READ_SIDE][h] != '0)
          && !(keeps[WRITE_SIDE] && cpl_host[WRITE_SIDE] == HOST_W'(h));
    end
    read_request = ((read_open & ~just_taken) != '0) ? (read_open & ~just_taken) : read_open;
  end

  gx_rr_arb #(
      .N(HOSTS)
  ) u_read_pick_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(read_request),
      .advance(read_pick),
      .grant(read_grant),
      .grant_index(read_pick_host),
      .grant_valid(read_pick)
  );

  // Send a read straight to the output
  // A read beat whose host has nothing listed goes to the output register in
  // the cycle after the beat, when no list competes for it. The buffer is
  // still written, and the list remains the way in when the output is busy.
  assign bypass = r_valid && output_free[READ_SIDE] && cpl_ready[r_owner]
      && (list_count[READ_SIDE][r_owner] == '0)
      && !(keeps[WRITE_SIDE] && cpl_host[WRITE_SIDE] == r_owner) && (read_open == '0);

  assign read_next_valid = keeps[READ_SIDE] || read_pick || bypass;
  assign read_next_host = keeps[READ_SIDE] ? cpl_host[READ_SIDE]
      : read_pick ? read_pick_host : r_owner;

  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      write_open[h] = output_free[WRITE_SIDE] && cpl_ready[h]
          && (list_count[WRITE_SIDE][h] != '0)
          && !(read_next_valid && read_next_host == HOST_W'(h));
    end
    write_request = ((write_open & ~just_taken) != '0) ? (write_open & ~just_taken) : write_open;
  end

  gx_rr_arb #(
      .N(HOSTS)
  ) u_write_pick_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(write_request),
      .advance(write_pick),
      .grant(write_grant),
      .grant_index(write_pick_host),
      .grant_valid(write_pick)
  );

  assign pick = {write_pick, read_pick};
  assign pick_host = {write_pick_host, read_pick_host};
  assign pick_grant = {write_grant, read_grant};

  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      pick_tracker[side] = list_head[side][pick_host[side]];
    end
  end

  // Find each event's predecessor in its host list
  // The tail is linked even when a pick empties the list in the same cycle.
  // That link belongs to a tracker on its way out and is never read, and the
  // pick then stays off this path. Links are written a cycle later, to keep
  // the predecessor search apart from the decode of 224 entries.
  always_comb begin
    for (int i = 0; i < EVENTS; i++) begin
      link_valid[i]   = event_valid[i] && (list_count[event_side[i]][event_host[i]] != '0);
      link_address[i] = list_tail[event_side[i]][event_host[i]];
      for (int j = 0; j < i; j++) begin
        if (event_valid[j] && event_side[j] == event_side[i] && event_host[j] == event_host[i])
        begin
          link_valid[i]   = event_valid[i];
          link_address[i] = event_tracker[j];
        end
      end
    end
  end

  // Write the links
  always_ff @(posedge clk) begin
    for (int t = 0; t < POOL; t++) begin
      for (int i = 0; i < EVENTS; i++) begin
        if (pending_link_valid[i] && pending_link_address[i] == TRACKER_W'(t)) begin
          link[t] <= pending_link[i];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_link_valid <= '0;
      pending_link_address <= '0;
      pending_link <= '0;
    end else begin
      pending_link_valid <= link_valid;
      pending_link_address <= link_address;
      pending_link <= event_tracker;
    end
  end

  // Update the completion lists
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int side = 0; side < SIDES; side++) begin
        for (int h = 0; h < HOSTS; h++) begin
          list_head[side][h]  <= '0;
          list_tail[side][h]  <= '0;
          list_count[side][h] <= '0;
        end
      end
    end else begin
      for (int side = 0; side < SIDES; side++) begin
        for (int h = 0; h < HOSTS; h++) begin
          logic popped;
          logic [COUNT_W-1:0] remaining;
          logic [COUNT_W-1:0] added;
          logic first_found;
          logic [TRACKER_W-1:0] first;
          logic [TRACKER_W-1:0] last;

          popped = pick[side] && pick_host[side] == HOST_W'(h);
          remaining = list_count[side][h] - COUNT_W'(popped);
          added = '0;
          first_found = 1'b0;
          first = '0;
          last = list_tail[side][h];
          for (int i = 0; i < EVENTS; i++) begin
            if (event_valid[i] && event_side[i] == 1'(side) && event_host[i] == HOST_W'(h)) begin
              added += COUNT_W'(1);
              last = event_tracker[i];
              if (!first_found) begin
                first = event_tracker[i];
              end
              first_found = 1'b1;
            end
          end

          list_count[side][h] <= remaining + added;
          list_tail[side][h]  <= last;
          if (remaining == '0 && first_found) begin
            list_head[side][h] <= first;
          end else if (popped) begin
            list_head[side][h] <= head_link[side][h];
          end
        end
      end
    end
  end

  // Present one completion per side
  // A completion that the egress does not take stays put. Buffer data is valid
  // only in the cycle after the read, so a held read keeps it in the register
  // of bypassed data.
  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      cpl_hold[side] = cpl_valid[side] && !cpl_ready[cpl_host[side]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid <= '0;
      cpl_bypass <= 1'b0;
      cpl_kept <= 1'b0;
      cpl_info <= '0;
      cpl_tracker <= '0;
    end else begin
      if (cpl_hold[READ_SIDE]) begin
        cpl_kept <= 1'b1;
      end else begin
        cpl_kept <= bypass;
        cpl_valid[READ_SIDE] <= pick[READ_SIDE] || bypass;
        cpl_bypass <= bypass;
        if (bypass) begin
          cpl_tracker[READ_SIDE] <= r_id;
          cpl_info[READ_SIDE].host <= GX_HOST_W'(r_owner);
          cpl_info[READ_SIDE].tag <= r_tag;
          cpl_info[READ_SIDE].status <= r_error ? GX_STATUS_MEM_ERROR : GX_STATUS_OKAY;
        end else if (pick[READ_SIDE]) begin
          cpl_tracker[READ_SIDE] <= pick_tracker[READ_SIDE];
          cpl_info[READ_SIDE].host <= GX_HOST_W'(pick_host[READ_SIDE]);
          cpl_info[READ_SIDE].tag <= pick_tag[READ_SIDE];
          cpl_info[READ_SIDE].status <= pick_error[READ_SIDE] ? GX_STATUS_MEM_ERROR
              : GX_STATUS_OKAY;
        end
      end
      cpl_info[READ_SIDE].op   <= GX_OP_READ;
      cpl_info[READ_SIDE].pair <= 1'b0;
      cpl_info[READ_SIDE].data <= '0;

      if (!cpl_hold[WRITE_SIDE]) begin
        cpl_valid[WRITE_SIDE] <= pick[WRITE_SIDE];
        if (pick[WRITE_SIDE]) begin
          cpl_tracker[WRITE_SIDE] <= pick_tracker[WRITE_SIDE];
          cpl_info[WRITE_SIDE].host <= GX_HOST_W'(pick_host[WRITE_SIDE]);
          cpl_info[WRITE_SIDE].tag <= pick_tag[WRITE_SIDE];
          cpl_info[WRITE_SIDE].pair <= pick_pair[WRITE_SIDE];
          cpl_info[WRITE_SIDE].status <= pick_error[WRITE_SIDE] ? GX_STATUS_MEM_ERROR
              : GX_STATUS_OKAY;
        end
      end
      cpl_info[WRITE_SIDE].op   <= GX_OP_WRITE;
      cpl_info[WRITE_SIDE].data <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (bypass) begin
      kept_data <= r_data;
    end else if (cpl_hold[READ_SIDE] && !cpl_kept) begin
      kept_data <= buffer_data;
    end
  end

  always_comb begin
    cpl = cpl_info;
    cpl[READ_SIDE].data = cpl_kept ? kept_data : buffer_data;
  end

  assign free_valid = taken;

  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      free_host[side] = cpl_host[side];
      free_tracker[side] = cpl_tracker[side];
    end
  end

  // Store read data
  // Two ports, because a read beat is written in the cycle that an earlier
  // completion is read.
  assign buffer_read = pick[READ_SIDE];

  gx_ram_1r1w #(
      .WIDTH(GX_DATA_W),
      .DEPTH(POOL),
      .WRITE_EN_W(1)
  ) u_buffer (
      .clk(clk),
      .read_enable(buffer_read),
      .read_address(pick_index[READ_SIDE]),
      .read_data(buffer_data),
      .write_enable(r_valid),
      .write_address(r_index),
      .write_data(r_data)
  );

`ifndef SYNTHESIS
  for (genvar side = 0; side < SIDES; side++) begin : g_side_checks
    a_cpl_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid[side] && !cpl_ready[cpl_host[side]] |=> cpl_valid[side] && $stable(
        cpl[side]
    ));

    a_pick_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
      pick[side] |-> pick_grant[side][pick_host[side]]);

    a_pick_listed :
    assert property (@(posedge clk) disable iff (!rst_n)
      pick[side] |-> list_count[side][pick_host[side]] != '0 && 32'(pick_tracker[side]) < POOL);
  end

  // The two ports share each host's egress port
  a_ports_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid[READ_SIDE] && cpl_valid[WRITE_SIDE] |-> cpl_host[READ_SIDE] != cpl_host[WRITE_SIDE]);

  a_frees_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid[READ_SIDE] && free_valid[WRITE_SIDE] |->
    free_tracker[READ_SIDE] != free_tracker[WRITE_SIDE]);

  a_bypass_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    bypass |-> !pick[READ_SIDE] && !cpl_hold[READ_SIDE] && list_count[READ_SIDE][r_owner] == '0);

  a_buffer_read_before :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid[READ_SIDE] && !cpl_kept |-> $past(
      buffer_read
  ) && $past(
      pick_tracker[READ_SIDE]
  ) == cpl_tracker[READ_SIDE]);

  a_bypass_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid[READ_SIDE] && cpl_bypass |-> cpl_kept);

  a_events_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {r_valid, b_valid, drop_valid, cpl_ready}
  ));

  c_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) bypass);

  c_buffer_kept :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_hold[READ_SIDE] && !cpl_kept);

  c_bypass_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    cpl_valid[READ_SIDE] && cpl_bypass && cpl_hold[READ_SIDE]);

  c_both_ports :
  cover property (@(posedge clk) disable iff (!rst_n) taken[READ_SIDE] && taken[WRITE_SIDE]);
`endif

endmodule
