// Channel host trackers

module gx_chan_tracker
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter int unsigned HASH_W = 12
) (
    input logic clk,
    input logic rst_n,

    // Hazard lookups of the two issue stages
    input  logic [   gx_log2(CFG.hosts)-1:0] read_check_host,
    input  logic [               HASH_W-1:0] read_check_hash,
    output logic                             read_conflict,
    output logic [gx_log2(CFG.trackers)-1:0] read_conflict_tracker,
    input  logic [   gx_log2(CFG.hosts)-1:0] write_check_host,
    input  logic [               HASH_W-1:0] write_check_hash,
    output logic                             write_conflict,
    output logic [gx_log2(CFG.trackers)-1:0] write_conflict_tracker,

    // Read issue
    // The tracker in the issue slot is free, so its fields are written every
    // cycle while the slot holds it, and only the issue itself is late.
    input logic                                                         read_prepare,
    input logic                                                         read_alloc,
    input logic [                            gx_log2(CFG.trackers)-1:0] read_tracker,
    input logic [CFG.trackers-CFG.table_trackers-CFG.copy_trackers-1:0] read_onehot,
    input logic [                               gx_log2(CFG.hosts)-1:0] read_host,
    input logic [                                           HASH_W-1:0] read_hash,
    input logic [                                         GX_TAG_W-1:0] read_tag,
    input logic [                                       GX_EPOCH_W-1:0] read_epoch,
    input logic [                                       GX_CADDR_W-1:0] read_caddr,

    // Write issue or drop
    input logic                                                         write_prepare,
    input logic                                                         write_alloc,
    input logic                                                         write_drop,
    input logic [                            gx_log2(CFG.trackers)-1:0] write_tracker,
    input logic [CFG.trackers-CFG.table_trackers-CFG.copy_trackers-1:0] write_onehot,
    input logic [                               gx_log2(CFG.hosts)-1:0] write_host,
    input logic [                                           HASH_W-1:0] write_hash,
    input logic [                                         GX_TAG_W-1:0] write_tag,
    input logic [                                       GX_EPOCH_W-1:0] write_epoch,
    input logic                                                         write_pair,
    input logic [                                       GX_CADDR_W-1:0] write_caddr,

    // Beats accepted at the AXI port this cycle, for the owner lookup
    input logic                             r_accept,
    input logic [gx_log2(CFG.trackers)-1:0] r_accept_id,
    input logic                             b_accept,
    input logic [gx_log2(CFG.trackers)-1:0] b_accept_id,

    // Responses for host trackers, registered
    input logic                             r_valid,
    input logic [gx_log2(CFG.trackers)-1:0] r_id,
    input logic                             r_error,
    input logic [            GX_DATA_W-1:0] r_data,
    input logic                             b_valid,
    input logic [gx_log2(CFG.trackers)-1:0] b_id,
    input logic                             b_error,

    // Completions, one bus per host
    output logic    [CFG.hosts-1:0] cpl_valid,
    output gx_cpl_t [CFG.hosts-1:0] cpl,
    input  logic    [CFG.hosts-1:0] cpl_ready,

    // Trackers returned to the pool, one per port
    output logic [1:0]                            free_valid,
    output logic [1:0][   gx_log2(CFG.hosts)-1:0] free_host,
    output logic [1:0][gx_log2(CFG.trackers)-1:0] free_tracker,

    output logic [GX_EPOCHS-1:0][1:0] epoch_done,

    // HOST_MEM faults, and those dropped by a full queue (read, write)
    output logic            fault_valid,
    output gx_fault_t       fault,
    output logic      [1:0] fault_lost
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned HOST_W = gx_log2(HOSTS);
  localparam int unsigned TRACKER_W = gx_log2(CFG.trackers);
  localparam int unsigned POOL = CFG.trackers - CFG.table_trackers - CFG.copy_trackers;
  localparam int unsigned POOL_W = $clog2(POOL);
  localparam int unsigned TREE = 2 ** POOL_W;
  localparam int unsigned SIDES = 2;
  localparam int unsigned WRITE_SIDE = 1;
  localparam int unsigned LOOKUP_W = HOST_W + GX_TAG_W + GX_EPOCH_W;
  localparam int unsigned PICK_W = 2 + GX_TAG_W;
  localparam int unsigned FAULT_DEPTH = 2;

  typedef struct packed {
    logic [HOST_W-1:0]   host;
    logic [GX_TAG_W-1:0] tag;
  } fault_source_t;

  // Per-tracker state
  logic [POOL-1:0] outstanding;
  logic [POOL-1:0] is_write;
  logic [POOL-1:0] pair;
  logic [POOL-1:0] error;
  logic [HOST_W-1:0] owner[POOL];
  logic [HASH_W-1:0] hash[POOL];
  logic [GX_TAG_W-1:0] tag[POOL];
  logic [GX_EPOCH_W-1:0] epoch[POOL];

  logic [POOL_W-1:0] r_index;
  logic [POOL_W-1:0] b_index;
  logic [SIDES-1:0][POOL_W-1:0] pick_index;
  logic [LOOKUP_W-1:0] r_lookup;
  logic [LOOKUP_W-1:0] b_lookup;
  logic [HOST_W-1:0] r_owner;
  logic [GX_TAG_W-1:0] r_tag;
  logic [GX_EPOCH_W-1:0] r_epoch;
  logic [HOST_W-1:0] b_owner;
  logic [GX_TAG_W-1:0] b_tag;
  logic [GX_EPOCH_W-1:0] b_epoch;
  logic [SIDES-1:0] pick_pair;
  logic [SIDES-1:0] pick_error;
  logic [SIDES-1:0][GX_TAG_W-1:0] pick_tag;
  logic [SIDES-1:0][TRACKER_W-1:0] pick_tracker;
  logic [POOL-1:0] read_match;
  logic [POOL-1:0] write_match;

  logic drop_valid;
  logic [SIDES-1:0] port_cpl_valid;
  gx_cpl_t [SIDES-1:0] port_cpl;
  logic [HOST_W-1:0] drop_host;
  logic [TRACKER_W-1:0] drop_tracker;

  logic r_fault_event;
  logic b_fault_event;
  logic r_fault_stage;
  logic b_fault_stage;
  fault_source_t r_fault_source;
  fault_source_t b_fault_source;
  logic [GX_CADDR_W-1:0] r_fault_caddr;
  logic [GX_CADDR_W-1:0] b_fault_caddr;
  gx_fault_t r_fault;
  gx_fault_t b_fault;
  logic r_fault_ready;
  logic b_fault_ready;
  logic r_fault_valid;
  logic b_fault_valid;
  logic [1:0] r_fault_count;
  logic [1:0] b_fault_count;
  gx_fault_t r_fault_head;
  gx_fault_t b_fault_head;
  logic fault_turn;
  logic fault_pick_r;
  logic fault_pick_b;

  // Compare against outstanding accesses
  // A tracker whose response is taken this cycle still counts. The head then
  // goes back for one try and finds the line clear.
  always_comb begin
    for (int t = 0; t < POOL; t++) begin
      read_match[t] = outstanding[t] && is_write[t] && owner[t] == read_check_host
          && hash[t] == read_check_hash;
      write_match[t] = outstanding[t] && owner[t] == write_check_host
          && hash[t] == write_check_hash;
    end
  end

  assign read_conflict  = (read_match != '0);
  assign write_conflict = (write_match != '0);

  // Report the lowest conflicting tracker
  // A balanced tree of pairwise picks keeps this to log2 of the pool deep.
  always_comb begin
    logic [  TREE-1:0] read_any [POOL_W+1];
    logic [  TREE-1:0] write_any[POOL_W+1];
    logic [POOL_W-1:0] read_at  [POOL_W+1] [TREE];
    logic [POOL_W-1:0] write_at [POOL_W+1] [TREE];
    read_any[0]  = TREE'(read_match);
    write_any[0] = TREE'(write_match);
    for (int i = 0; i < TREE; i++) begin
      read_at[0][i]  = POOL_W'(i);
      write_at[0][i] = POOL_W'(i);
    end
    for (int level = 1; level <= POOL_W; level++) begin
      read_any[level]  = '0;
      write_any[level] = '0;
      for (int i = 0; i < TREE; i++) begin
        read_at[level][i]  = '0;
        write_at[level][i] = '0;
      end
      for (int i = 0; i < (TREE >> level); i++) begin
        read_any[level][i] = read_any[level-1][2*i] || read_any[level-1][2*i+1];
        read_at[level][i] = read_any[level-1][2*i] ?
            read_at[level-1][2*i] : read_at[level-1][2*i+1];
        write_any[level][i] = write_any[level-1][2*i] || write_any[level-1][2*i+1];
        write_at[level][i] = write_any[level-1][2*i] ?
            write_at[level-1][2*i] : write_at[level-1][2*i+1];
      end
    end
    read_conflict_tracker  = TRACKER_W'(read_at[POOL_W][0]);
    write_conflict_tracker = TRACKER_W'(write_at[POOL_W][0]);
  end

  // Narrow the indices
  assign r_index = POOL_W'(r_id);
  assign b_index = POOL_W'(b_id);
  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      pick_index[side] = POOL_W'(pick_tracker[side]);
    end
  end

  // Look up the owner of an accepted beat
  // The lookup is made on the beat as it is taken and registered with it, so
  // the completion lists see a registered host. Every large lookup here is an
  // AND-OR select, because the index matches one entry at most.
  always_comb begin
    r_lookup = '0;
    b_lookup = '0;
    for (int t = 0; t < POOL; t++) begin
      r_lookup |= {owner[t], tag[t], epoch[t]} & {LOOKUP_W{r_accept_id == TRACKER_W'(t)}};
      b_lookup |= {owner[t], tag[t], epoch[t]} & {LOOKUP_W{b_accept_id == TRACKER_W'(t)}};
    end
  end

  always_ff @(posedge clk) begin
    if (r_accept) begin
      {r_owner, r_tag, r_epoch} <= r_lookup;
    end
    if (b_accept) begin
      {b_owner, b_tag, b_epoch} <= b_lookup;
    end
  end

  // Read the tracker arrays for each side's pick
  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      logic [PICK_W-1:0] picked;
      picked = '0;
      for (int t = 0; t < POOL; t++) begin
        picked |= {pair[t], error[t], tag[t]} & {PICK_W{pick_index[side] == POOL_W'(t)}};
      end
      {pick_pair[side], pick_error[side], pick_tag[side]} = picked;
    end
  end

  // Register dropped halves before they join the lists
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid <= 1'b0;
      drop_host <= '0;
      drop_tracker <= '0;
    end else begin
      drop_valid <= write_alloc && write_drop;
      drop_host <= write_host;
      drop_tracker <= write_tracker;
    end
  end

  // Keep the per-host completion lists
  gx_chan_tracker_cpl #(
      .CFG(CFG)
  ) u_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .r_valid(r_valid),
      .r_id(r_id),
      .r_error(r_error),
      .r_data(r_data),
      .r_owner(r_owner),
      .r_tag(r_tag),
      .b_valid(b_valid),
      .b_id(b_id),
      .b_owner(b_owner),
      .drop_valid(drop_valid),
      .drop_host(drop_host),
      .drop_tracker(drop_tracker),
      .pick_tracker(pick_tracker),
      .pick_pair(pick_pair),
      .pick_error(pick_error),
      .pick_tag(pick_tag),
      .cpl_valid(port_cpl_valid),
      .cpl(port_cpl),
      .cpl_ready(cpl_ready),
      .free_valid(free_valid),
      .free_host(free_host),
      .free_tracker(free_tracker)
  );

  // Route each port's completion to its host
  // The ports never address one host in the same cycle. Only reads carry
  // data, so every bus takes its data from the read port.
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      logic read_here;
      read_here = port_cpl_valid[0] && port_cpl[0].host == GX_HOST_W'(h);
      cpl_valid[h] = read_here || (port_cpl_valid[1] && port_cpl[1].host == GX_HOST_W'(h));
      cpl[h] = read_here ? port_cpl[0] : port_cpl[1];
      cpl[h].data = port_cpl[0].data;
    end
  end

  // Record tracker state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (int t = 0; t < POOL; t++) begin
        if (read_alloc && read_onehot[t]) begin
          outstanding[t] <= 1'b1;
        end else if (write_alloc && write_onehot[t]) begin
          outstanding[t] <= !write_drop;
        end else if ((r_valid && r_id == TRACKER_W'(t)) || (b_valid && b_id == TRACKER_W'(t))) begin
          outstanding[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < POOL; t++) begin
      if (read_prepare && read_onehot[t]) begin
        is_write[t] <= 1'b0;
        pair[t] <= 1'b0;
        error[t] <= 1'b0;
        owner[t] <= read_host;
        hash[t] <= read_hash;
        tag[t] <= read_tag;
        epoch[t] <= read_epoch;
      end else if (write_prepare && write_onehot[t]) begin
        is_write[t] <= 1'b1;
        pair[t] <= write_pair;
        error[t] <= 1'b0;
        owner[t] <= write_host;
        hash[t] <= write_hash;
        tag[t] <= write_tag;
        epoch[t] <= write_epoch;
      end else begin
        if (r_valid && r_id == TRACKER_W'(t) && r_error) begin
          error[t] <= 1'b1;
        end
        if (b_valid && b_id == TRACKER_W'(t) && b_error) begin
          error[t] <= 1'b1;
        end
      end
    end
  end

  // Count completed halves by epoch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_done <= '0;
    end else begin
      for (int e = 0; e < GX_EPOCHS; e++) begin
        epoch_done[e] <= 2'(r_valid && r_epoch == GX_EPOCH_W'(e))
            + 2'(b_valid && b_epoch == GX_EPOCH_W'(e))
            + 2'(write_alloc && write_drop && write_epoch == GX_EPOCH_W'(e));
      end
    end
  end

  // Look up addresses for the fault log
  // Two ports, because an allocation can be written in the cycle of an error
  // read.
  assign r_fault_event = r_valid && r_error;
  assign b_fault_event = b_valid && b_error;

  gx_ram_1r1w #(
      .WIDTH(GX_CADDR_W),
      .DEPTH(POOL),
      .WRITE_EN_W(1)
  ) u_read_address (
      .clk(clk),
      .read_enable(r_fault_event),
      .read_address(r_index),
      .read_data(r_fault_caddr),
      .write_enable(read_alloc),
      .write_address(POOL_W'(read_tracker)),
      .write_data(read_caddr)
  );

  gx_ram_1r1w #(
      .WIDTH(GX_CADDR_W),
      .DEPTH(POOL),
      .WRITE_EN_W(1)
  ) u_write_address (
      .clk(clk),
      .read_enable(b_fault_event),
      .read_address(b_index),
      .read_data(b_fault_caddr),
      .write_enable(write_alloc && !write_drop),
      .write_address(POOL_W'(write_tracker)),
      .write_data(write_caddr)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_fault_stage  <= 1'b0;
      b_fault_stage  <= 1'b0;
      r_fault_source <= '0;
      b_fault_source <= '0;
    end else begin
      r_fault_stage <= r_fault_event;
      b_fault_stage <= b_fault_event;
      if (r_fault_event) begin
        r_fault_source <= '{host: r_owner, tag: r_tag};
      end
      if (b_fault_event) begin
        b_fault_source <= '{host: b_owner, tag: b_tag};
      end
    end
  end

  assign r_fault = '{
          code: GX_FAULT_HOST_MEM,
          host: GX_HOST_W'(r_fault_source.host),
          tag: r_fault_source.tag,
          info: {r_fault_caddr, GX_LINE_OFFSET_W'(0)}
      };
  assign b_fault = '{
          code: GX_FAULT_HOST_MEM,
          host: GX_HOST_W'(b_fault_source.host),
          tag: b_fault_source.tag,
          info: {b_fault_caddr, GX_LINE_OFFSET_W'(0)}
      };

  // Queue faults of each direction
  // A fault that finds its queue full is dropped and reported as lost. The
  // host still gets MEM_ERROR in its response.
  gx_fifo #(
      .T(gx_fault_t),
      .DEPTH(FAULT_DEPTH)
  ) u_r_fault_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(r_fault_stage),
      .push_ready(r_fault_ready),
      .push_data(r_fault),
      .pop_valid(r_fault_valid),
      .pop_ready(fault_pick_r),
      .pop_data(r_fault_head),
      .count(r_fault_count)
  );

  gx_fifo #(
      .T(gx_fault_t),
      .DEPTH(FAULT_DEPTH)
  ) u_b_fault_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(b_fault_stage),
      .push_ready(b_fault_ready),
      .push_data(b_fault),
      .pop_valid(b_fault_valid),
      .pop_ready(fault_pick_b),
      .pop_data(b_fault_head),
      .count(b_fault_count)
  );

  // Report the faults dropped by the queues
  assign fault_lost   = {b_fault_stage && !b_fault_ready, r_fault_stage && !r_fault_ready};

  // Alternate the two queues onto the fault port
  assign fault_pick_r = r_fault_valid && (!b_fault_valid || !fault_turn);
  assign fault_pick_b = b_fault_valid && !fault_pick_r;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid <= 1'b0;
      fault <= '0;
      fault_turn <= 1'b0;
    end else begin
      fault_valid <= fault_pick_r || fault_pick_b;
      if (fault_pick_r) begin
        fault <= r_fault_head;
        fault_turn <= 1'b1;
      end else if (fault_pick_b) begin
        fault <= b_fault_head;
        fault_turn <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_cpl_one_port_per_host :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_cpl_valid == 2'b11 |-> port_cpl[0].host != port_cpl[1].host);

  // Accept responses only for accesses in flight
  a_r_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_valid |-> 32'(r_id) < POOL && outstanding[r_index] && !is_write[r_index]);

  a_b_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_valid |-> 32'(b_id) < POOL && outstanding[b_index] && is_write[b_index]);

  a_alloc_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_alloc |-> read_prepare && 32'(read_tracker) < POOL
    && !outstanding[POOL_W'(read_tracker)]);

  a_write_alloc_prepared :
  assert property (@(posedge clk) disable iff (!rst_n) write_alloc |-> write_prepare);

  a_prepare_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_prepare && write_prepare |-> read_tracker != write_tracker);

  a_alloc_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_alloc && write_alloc |-> read_tracker != write_tracker);

  for (genvar side = 0; side < SIDES; side++) begin : g_side_checks
    a_cpl_done :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_cpl_valid[side] |-> !outstanding[POOL_W'(free_tracker[side])]
      && is_write[POOL_W'(free_tracker[side])] == (side == WRITE_SIDE));
  end

  c_read_fault_backlog :
  cover property (@(posedge clk) disable iff (!rst_n) r_fault_count == 2'd2);

  c_write_fault_backlog :
  cover property (@(posedge clk) disable iff (!rst_n) b_fault_count == 2'd2);

  c_read_fault_lost :
  cover property (@(posedge clk) disable iff (!rst_n) r_fault_stage && !r_fault_ready);

  c_write_fault_lost :
  cover property (@(posedge clk) disable iff (!rst_n) b_fault_stage && !b_fault_ready);

  c_both_faults_lost :
  cover property (@(posedge clk) disable iff (!rst_n) fault_lost == 2'b11);

  // Drop a fault only at a full queue
  a_read_lost_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    fault_lost[0] |-> r_fault_count == 2'(FAULT_DEPTH));

  a_write_lost_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    fault_lost[1] |-> b_fault_count == 2'(FAULT_DEPTH));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {read_alloc, write_alloc, write_drop, r_valid, b_valid, cpl_ready}
  ));
`endif

endmodule
