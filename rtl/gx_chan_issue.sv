// Channel read and write issue stages

module gx_chan_issue
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter int unsigned HASH_W = 12
) (
    input logic clk,
    input logic rst_n,

    // Heads picked for each stage
    input  logic                                        read_pick_valid,
    input  logic     [gx_log2(CFG.banks*CFG.hosts)-1:0] read_pick_queue,
    input  gx_xreq_t                                    read_pick_entry,
    input  logic                                        read_pick_spec,
    input  logic                                        read_pick_charged,
    input  logic     [                      HASH_W-1:0] read_pick_hash,
    input  logic     [         CFG.banks*CFG.hosts-1:0] read_cand_position,
    output logic                                        read_load,
    output logic     [                   CFG.hosts-1:0] read_refund,
    output logic     [                   CFG.hosts-1:0] read_charge,
    input  logic                                        write_pick_valid,
    input  logic     [gx_log2(CFG.banks*CFG.hosts)-1:0] write_pick_queue,
    input  gx_xreq_t                                    write_pick_entry,
    input  logic                                        write_pick_spec,
    input  logic                                        write_pick_charged,
    input  logic     [                      HASH_W-1:0] write_pick_hash,
    input  logic     [         CFG.banks*CFG.hosts-1:0] write_cand_position,
    output logic                                        write_load,
    output logic     [                   CFG.hosts-1:0] write_refund,
    output logic     [                   CFG.hosts-1:0] write_charge,

    // Class traffic on the address ports, and table traffic charged to hosts
    input logic                          class_read_issue,
    input logic                          class_read_charge_valid,
    input logic [gx_log2(CFG.hosts)-1:0] class_read_charge_host,
    input logic                          class_write_issue,
    input logic                          class_write_charge_valid,
    input logic [gx_log2(CFG.hosts)-1:0] class_write_charge_host,

    // Read stage
    output logic                                        read_valid,
    output logic     [gx_log2(CFG.banks*CFG.hosts)-1:0] read_queue,
    output logic     [         CFG.banks*CFG.hosts-1:0] read_onehot,
    output logic                                        read_position,
    output gx_xreq_t                                    read_entry,
    output logic     [                      HASH_W-1:0] read_hash,
    output logic     [          gx_log2(CFG.hosts)-1:0] read_host,
    input  logic                                        read_conflict,
    input  logic                                        read_ok,
    input  logic                                        ar_room,
    output logic                                        read_want,
    output logic                                        read_move,
    output logic                                        read_issue,
    output logic                                        read_cancel,

    // Write stage
    output logic                                        write_valid,
    output logic     [gx_log2(CFG.banks*CFG.hosts)-1:0] write_queue,
    output logic     [         CFG.banks*CFG.hosts-1:0] write_onehot,
    output logic                                        write_position,
    output gx_xreq_t                                    write_entry,
    output logic                                        write_drop,
    output logic     [                      HASH_W-1:0] write_hash,
    output logic     [          gx_log2(CFG.hosts)-1:0] write_host,
    input  logic                                        write_conflict,
    input  logic                                        write_ok,
    input  logic                                        aw_room,
    input  logic                                        w_room,
    output logic                                        write_issue,
    output logic                                        write_done,
    output logic                                        write_cancel,

    // Write data
    output logic                 wdb_read_valid,
    output logic [GX_HOST_W-1:0] wdb_read_host,
    output logic [ GX_WDB_W-1:0] wdb_read_index,
    input  logic [CFG.hosts-1:0] wdb_read_grant,

    // Sub-queue pops, credits and held halves
    output logic [CFG.banks*CFG.hosts-1:0]                queue_pop,
    output logic [CFG.banks*CFG.hosts-1:0]                queue_pop_next,
    output logic [          CFG.banks-1:0][CFG.hosts-1:0] xq_release,
    output logic                                          held_done_valid,
    output logic [          GX_SLOT_W-1:0]                held_done_slot
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned QUEUES = BANKS * HOSTS;
  localparam int unsigned HOST_W = gx_log2(HOSTS);
  localparam int unsigned OWED_W = $clog2(CFG.xq_depth + 1);

  logic [QUEUES-1:0][OWED_W-1:0] release_owed;
  logic read_charged;
  logic read_is_token;
  logic read_done;
  logic write_charged;
  logic [HOSTS-1:0] write_host_onehot;
  logic write_granted;
  logic wdb_request;
  logic [GX_HOST_W-1:0] wdb_host;
  logic [GX_WDB_W-1:0] wdb_index;
  logic write_drop_done;

  // Pop each finished stage's entry at its place in the sub-queue
  assign queue_pop = ({QUEUES{read_done && !read_position}} & read_onehot)
      | ({QUEUES{write_done && !write_position}} & write_onehot);
  assign queue_pop_next = ({QUEUES{read_done && read_position}} & read_onehot)
      | ({QUEUES{write_done && write_position}} & write_onehot);

  // Charge table traffic and return cancelled grants
  always_comb begin
    read_charge  = '0;
    write_charge = '0;
    read_refund  = '0;
    write_refund = '0;
    if (class_read_charge_valid) begin
      read_charge[class_read_charge_host] = 1'b1;
    end
    if (class_write_charge_valid) begin
      write_charge[class_write_charge_host] = 1'b1;
    end
    if (read_cancel && read_charged) begin
      read_refund[read_host] = 1'b1;
    end
    if (write_cancel && write_charged) begin
      write_refund[write_host] = 1'b1;
    end
  end

  // Issue the read head, or move a token to the copy-read queue
  // A head that meets an older access of its line, or whose host has no
  // tracker, goes back to its sub-queue. One that loses the address port to
  // class traffic waits in place.
  assign read_host = HOST_W'(read_entry.host);
  assign read_is_token = (read_entry.kind == GX_XQ_TOKEN);
  assign read_want = read_valid && !read_is_token;
  assign read_move = read_valid && read_is_token && !read_conflict;
  assign read_issue = read_want && !read_conflict && read_ok && ar_room && !class_read_issue;
  assign read_cancel = read_valid && (read_conflict || (read_want && !read_ok));
  assign read_done = read_move || read_issue;
  assign read_load = read_pick_valid
      && (!read_valid || read_done || (read_cancel && !read_pick_spec));

  // Keep the stage's place in its sub-queue as entries ahead of it leave
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_queue <= '0;
      read_onehot <= '0;
      read_position <= 1'b0;
      read_entry <= '0;
      read_charged <= 1'b0;
      read_hash <= '0;
    end else if (read_load) begin
      read_valid <= 1'b1;
      read_queue <= read_pick_queue;
      read_onehot <= QUEUES'(1) << read_pick_queue;
      read_position <= read_cand_position[read_pick_queue] && !queue_pop[read_pick_queue];
      read_entry <= read_pick_entry;
      read_charged <= read_pick_charged;
      read_hash <= read_pick_hash;
    end else if (read_done || read_cancel) begin
      read_valid <= 1'b0;
    end else if (queue_pop[read_queue]) begin
      read_position <= 1'b0;
    end
  end

  // Issue the write head, or drop it
  // Dropped halves take a tracker too, so they complete through the same
  // path as every other host access.
  assign write_host = HOST_W'(write_entry.host);

  // Match the grant against the stage's host
  // Each sub-queue holds one host, so the host comes from the registered
  // sub-queue bits and no decode sits on the grant path.
  always_comb begin
    write_host_onehot = '0;
    for (int b = 0; b < BANKS; b++) begin
      write_host_onehot |= write_onehot[b*HOSTS+:HOSTS];
    end
  end

  assign write_granted = (wdb_read_grant & write_host_onehot) != '0;
  assign write_issue = write_valid && !write_drop && !write_conflict && write_ok && aw_room
      && w_room && write_granted && !class_write_issue;
  assign write_drop_done = write_valid && write_drop && write_ok;
  assign write_cancel = write_valid && ((!write_drop && write_conflict) || !write_ok);
  assign write_done = write_issue || write_drop_done;
  assign write_load = write_pick_valid
      && (!write_valid || write_done || (write_cancel && !write_pick_spec));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      write_queue <= '0;
      write_onehot <= '0;
      write_position <= 1'b0;
      write_entry <= '0;
      write_drop <= 1'b0;
      write_charged <= 1'b0;
      write_hash <= '0;
    end else if (write_load) begin
      write_valid <= 1'b1;
      write_queue <= write_pick_queue;
      write_onehot <= QUEUES'(1) << write_pick_queue;
      write_position <= write_cand_position[write_pick_queue] && !queue_pop[write_pick_queue];
      write_entry <= write_pick_entry;
      write_drop <= !write_pick_charged;
      write_charged <= write_pick_charged;
      write_hash <= write_pick_hash;
    end else if (write_done || write_cancel) begin
      write_valid <= 1'b0;
    end else if (queue_pop[write_queue]) begin
      write_position <= 1'b0;
    end
  end

  // Request the write-data read from registers of its own
  // The request and its grant cross the top in one cycle, so the port gets
  // registers that drive nothing else. They load on charged entries only,
  // which keeps synthesis from merging them with the write stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdb_request <= 1'b0;
      wdb_host <= '0;
      wdb_index <= '0;
    end else if (write_load) begin
      wdb_request <= write_pick_charged;
      if (write_pick_charged) begin
        wdb_host  <= write_pick_entry.host;
        wdb_index <= write_pick_entry.wdb_index;
      end
    end else if (write_done || write_cancel) begin
      wdb_request <= 1'b0;
    end
  end

  assign wdb_read_valid = wdb_request;
  assign wdb_read_host  = wdb_host;
  assign wdb_read_index = wdb_index;

  // Return sub-queue credits and report held halves
  // A sub-queue that loses two entries in one cycle returns the second credit
  // a cycle later, because each sub-queue has one release line. Its pops
  // average at most one a cycle, as the bank appends at most one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xq_release <= '0;
      release_owed <= '0;
      held_done_valid <= 1'b0;
      held_done_slot <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        for (int h = 0; h < HOSTS; h++) begin
          logic [OWED_W:0] due;
          due = (OWED_W + 1)'(release_owed[b*HOSTS+h]) + (OWED_W + 1)'(queue_pop[b*HOSTS+h])
              + (OWED_W + 1)'(queue_pop_next[b*HOSTS+h]);
          xq_release[b][h] <= (due != '0);
          release_owed[b*HOSTS+h] <= (due == '0) ? '0 : OWED_W'(due - 1'b1);
        end
      end
      held_done_valid <= write_done && write_entry.held;
      if (write_done && write_entry.held) begin
        held_done_slot <= write_entry.slot;
      end
    end
  end

`ifndef SYNTHESIS
  a_one_ar :
  assert property (@(posedge clk) disable iff (!rst_n) !(class_read_issue && read_issue));

  a_one_aw :
  assert property (@(posedge clk) disable iff (!rst_n) !(class_write_issue && write_issue));

  a_wdb_granted :
  assert property (@(posedge clk) disable iff (!rst_n) write_issue |-> wdb_read_grant[write_host]);

  a_wdb_request_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    wdb_read_valid == (write_valid && !write_drop));

  a_wdb_request_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    wdb_read_valid |-> wdb_read_host == write_entry.host
      && wdb_read_index == write_entry.wdb_index);

  a_write_host_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid |-> write_host_onehot == HOSTS'(1) << write_host);

  a_wdb_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    wdb_read_valid && !wdb_read_grant[write_host] && !write_cancel
    |=> wdb_read_valid && $stable(
      {wdb_read_host, wdb_read_index}
  ));

  a_sides_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid && write_valid && read_queue == write_queue |-> read_position != write_position);

  for (genvar q = 0; q < QUEUES; q++) begin : g_release_checks
    a_release_owed_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(release_owed[q]) < CFG.xq_depth);
  end

  a_drop_is_destination :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && write_drop |-> write_entry.held && write_entry.dest);

  c_read_behind :
  cover property (@(posedge clk) disable iff (!rst_n) read_issue && read_position);

  c_write_behind :
  cover property (@(posedge clk) disable iff (!rst_n) write_issue && write_position);

  c_two_pops :
  cover property (@(posedge clk) disable iff (!rst_n) (queue_pop & queue_pop_next) != '0);

  a_release_one_per_side :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      queue_pop
  ) + $countones(
      queue_pop_next
  ) <= 2);

  a_stage_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) (read_valid |-> !$isunknown(
      {read_conflict, read_ok, ar_room, class_read_issue}
  )) and(write_valid |-> !$isunknown(
      {write_conflict, write_ok, aw_room, w_room, wdb_read_grant}
  )));
`endif

endmodule
