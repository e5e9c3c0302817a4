// Channel sub-queue head status

module gx_chan_heads
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter int unsigned HASH_W = 12
) (
    input logic clk,
    input logic rst_n,

    // Sub-queue heads, indexed bank * hosts + host
    input logic          [CFG.banks*CFG.hosts-1:0]             head_valid,
    input gx_xreq_t      [CFG.banks*CFG.hosts-1:0]             head,
    input logic          [CFG.banks*CFG.hosts-1:0]             next_valid,
    input gx_xreq_t      [CFG.banks*CFG.hosts-1:0]             next,
    input logic          [CFG.banks*CFG.hosts-1:0][HASH_W-1:0] head_hash,
    input logic          [CFG.banks*CFG.hosts-1:0][HASH_W-1:0] next_hash,
    input logic          [CFG.banks*CFG.hosts-1:0]             queue_pop,
    input gx_slot_view_t [          CFG.slots-1:0]             slot_view,

    // A new tracker allocation by the host would pass
    input logic [CFG.hosts-1:0] hint,
    input logic [$clog2(CFG.class_depth + 1)-1:0] token_count,

    // Issue stages, with their sub-queue as a one-hot word
    // A stage holds the head of its sub-queue, or with the position bit set
    // the entry behind it
    input logic                                read_valid,
    input logic      [CFG.banks*CFG.hosts-1:0] read_onehot,
    input logic                                read_position,
    input gx_xkind_e                           read_kind,
    input logic                                read_move,
    input logic      [ gx_log2(CFG.hosts)-1:0] read_host,
    input logic                                write_valid,
    input logic      [CFG.banks*CFG.hosts-1:0] write_onehot,
    input logic                                write_position,
    input logic                                write_drop,

    // Heads sent back to wait for an older access
    input logic                             read_wait,
    input logic [gx_log2(CFG.trackers)-1:0] read_wait_tracker,
    input logic                             write_wait,
    input logic [gx_log2(CFG.trackers)-1:0] write_wait_tracker,

    // Host accesses finished at the memory
    input logic                             r_done,
    input logic [gx_log2(CFG.trackers)-1:0] r_id,
    input logic                             b_done,
    input logic [gx_log2(CFG.trackers)-1:0] b_id,

    // Candidates of the two directions
    // A candidate with its position bit set is the entry behind the head
    output logic     [CFG.banks*CFG.hosts-1:0]             read_cand_valid,
    output gx_xreq_t [CFG.banks*CFG.hosts-1:0]             read_cand_entry,
    output logic     [CFG.banks*CFG.hosts-1:0]             read_cand_position,
    output logic     [CFG.banks*CFG.hosts-1:0]             read_cand_spec,
    output logic     [CFG.banks*CFG.hosts-1:0]             read_cand_charged,
    output logic     [CFG.banks*CFG.hosts-1:0][HASH_W-1:0] read_cand_hash,
    output logic     [CFG.banks*CFG.hosts-1:0]             write_cand_valid,
    output gx_xreq_t [CFG.banks*CFG.hosts-1:0]             write_cand_entry,
    output logic     [CFG.banks*CFG.hosts-1:0]             write_cand_position,
    output logic     [CFG.banks*CFG.hosts-1:0]             write_cand_spec,
    output logic     [CFG.banks*CFG.hosts-1:0]             write_cand_charged,
    output logic     [CFG.banks*CFG.hosts-1:0][HASH_W-1:0] write_cand_hash,

    // Slots with a held write waiting at a head
    output logic [CFG.slots-1:0] held_waiting
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned QUEUES = BANKS * HOSTS;
  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned HOST_W = gx_log2(HOSTS);
  localparam int unsigned BANK_INDEX_W = gx_log2(BANKS);
  localparam int unsigned SLOT_INDEX_W = gx_log2(SLOTS);
  localparam int unsigned TRACKER_W = gx_log2(CFG.trackers);

  logic [QUEUES-1:0] held_ok;
  logic [QUEUES-1:0] held_abort;
  logic [HOSTS-1:0][BANK_INDEX_W-1:0] held_pointer;
  logic [QUEUES-1:0] wait_valid;
  logic [TRACKER_W-1:0] wait_tracker[QUEUES];
  logic read_wait_done;
  logic write_wait_done;
  logic token_room;
  logic [HOSTS-1:0] token_request;
  logic [HOSTS-1:0] token_owner;
  logic [HOST_W-1:0] token_pointer;

  // Check held heads against their slot, one bank per host and cycle
  // The slot record and its line state stay put while a held half waits, so
  // a result may be kept until the head leaves.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_ok <= '0;
      held_abort <= '0;
      held_pointer <= '0;
    end else begin
      for (int h = 0; h < HOSTS; h++) begin
        logic found;
        logic [BANK_INDEX_W-1:0] bank;
        logic [BANKS-1:0] waiting;

        for (int b = 0; b < BANKS; b++) begin
          waiting[b] = head_valid[b*HOSTS+h] && head[b*HOSTS+h].kind == GX_XQ_WRITE
              && head[b*HOSTS+h].held && !held_ok[b*HOSTS+h];
        end
        found = 1'b0;
        bank  = '0;
        for (int b = BANKS - 1; b >= 0; b--) begin
          if (waiting[b] && BANK_INDEX_W'(b) >= held_pointer[h]) begin
            bank  = BANK_INDEX_W'(b);
            found = 1'b1;
          end
        end
        if (!found) begin
          for (int b = BANKS - 1; b >= 0; b--) begin
            if (waiting[b]) begin
              bank  = BANK_INDEX_W'(b);
              found = 1'b1;
            end
          end
        end

        if (found) begin
          logic [SLOT_INDEX_W-1:0] slot;
          logic [GX_LINE_W-1:0] line;
          slot = SLOT_INDEX_W'(head[int'(bank)*HOSTS+h].slot);
          line = head[int'(bank)*HOSTS+h].line;
          held_ok[int'(bank)*HOSTS+h] <= slot_view[slot].copied[line] || slot_view[slot].aborted;
          held_abort[int'(bank)*HOSTS+h] <= slot_view[slot].aborted;
          held_pointer[h] <= (int'(bank) == BANKS - 1) ? '0 : bank + BANK_INDEX_W'(1);
        end
      end

      for (int q = 0; q < QUEUES; q++) begin
        if (queue_pop[q]) begin
          held_ok[q] <= 1'b0;
          held_abort[q] <= 1'b0;
        end
      end
    end
  end

  // Collect slots with a held write waiting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_waiting <= '0;
    end else begin
      logic [SLOTS-1:0] slots;
      slots = '0;
      for (int q = 0; q < QUEUES; q++) begin
        if (head_valid[q] && head[q].kind == GX_XQ_WRITE && head[q].held && !held_ok[q]) begin
          slots[SLOT_INDEX_W'(head[q].slot)] = 1'b1;
        end
      end
      held_waiting <= slots;
    end
  end

  // Hold back heads that met an older access of their line
  // Such a head is offered again once that tracker's response is in. If the
  // response is taken in the same cycle, the head is offered again at once.
  assign read_wait_done = (r_done && r_id == read_wait_tracker)
      || (b_done && b_id == read_wait_tracker);
  assign write_wait_done = (r_done && r_id == write_wait_tracker)
      || (b_done && b_id == write_wait_tracker);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid <= '0;
      for (int q = 0; q < QUEUES; q++) begin
        wait_tracker[q] <= '0;
      end
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        if (read_wait && !read_wait_done && read_onehot[q]) begin
          wait_valid[q]   <= 1'b1;
          wait_tracker[q] <= read_wait_tracker;
        end else if (write_wait && !write_wait_done && write_onehot[q]) begin
          wait_valid[q]   <= 1'b1;
          wait_tracker[q] <= write_wait_tracker;
        end else if ((r_done && r_id == wait_tracker[q]) || (b_done && b_id == wait_tracker[q])) begin
          wait_valid[q] <= 1'b0;
        end
      end
    end
  end

  // Give copy-read room to one host at a time, round robin
  // Hosts that always have other heads would otherwise take every freed place
  // and starve a host whose only waiting head is a token.
  assign token_room = (32'(token_count) + 32'(read_valid && read_kind == GX_XQ_TOKEN)
      < CFG.class_depth);

  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      token_request[h] = 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        token_request[h] |= head_valid[b*HOSTS+h] && head[b*HOSTS+h].kind == GX_XQ_TOKEN
            && !wait_valid[b*HOSTS+h]
            && !(read_valid && read_onehot[b*HOSTS+h]);
      end
    end
  end

  always_comb begin
    logic found;
    found = 1'b0;
    token_owner = '0;
    for (int h = 0; h < HOSTS; h++) begin
      if (!found && token_request[h] && HOST_W'(h) >= token_pointer) begin
        token_owner[h] = 1'b1;
        found = 1'b1;
      end
    end
    for (int h = 0; h < HOSTS; h++) begin
      if (!found && token_request[h]) begin
        token_owner[h] = 1'b1;
        found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_pointer <= '0;
    end else if (read_move) begin
      token_pointer <= (32'(read_host) == HOSTS - 1) ? '0 : read_host + HOST_W'(1);
    end
  end

  // Offer every sub-queue's candidate
  // While a head sits in an issue stage, the entry behind it may be picked
  // for the same direction, so one sub-queue can issue every cycle. The entry
  // behind may also go to the other direction when it is a plain read or
  // write of another line, because a host's accesses to different lines have
  // no order. A sub-queue that alternates reads and writes then issues one
  // entry per cycle too.
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      logic in_read;
      logic in_write;
      logic head_in_read;
      logic head_in_write;
      logic idle;
      logic allowed;
      logic head_read;
      logic head_token;
      logic head_write;
      logic next_read;
      logic next_write;
      logic next_apart;
      logic resolved;
      logic drop;

      in_read = read_valid && read_onehot[q];
      in_write = write_valid && write_onehot[q];
      head_in_read = in_read && !read_position;
      head_in_write = in_write && !write_position;
      idle = !head_in_read && !head_in_write && !wait_valid[q];
      allowed = hint[q%HOSTS];

      head_read = head_valid[q] && head[q].kind == GX_XQ_READ;
      head_token = head_valid[q] && head[q].kind == GX_XQ_TOKEN;
      head_write = head_valid[q] && head[q].kind == GX_XQ_WRITE;
      next_read = next_valid[q] && next[q].kind == GX_XQ_READ;
      next_write = next_valid[q] && next[q].kind == GX_XQ_WRITE && !next[q].held;
      next_apart = next_hash[q] != head_hash[q] && !wait_valid[q];
      resolved = !head[q].held || held_ok[q];
      drop = head[q].held && held_abort[q] && head[q].dest;

      read_cand_valid[q] = (idle && ((head_read && allowed)
          || (head_token && token_room && token_owner[q%HOSTS])))
          || (head_in_read && read_kind == GX_XQ_READ && next_read && !wait_valid[q] && allowed)
          || (head_in_write && !in_read && next_read && next_apart && allowed);
      read_cand_position[q] = head_in_read || head_in_write;
      read_cand_entry[q] = read_cand_position[q] ? next[q] : head[q];
      read_cand_hash[q] = read_cand_position[q] ? next_hash[q] : head_hash[q];
      read_cand_spec[q] = head_in_read;
      read_cand_charged[q] = read_cand_position[q] || head_read;

      write_cand_valid[q] = (idle && head_write && resolved && allowed)
          || (head_in_write && !write_drop && next_write && !wait_valid[q] && allowed)
          || (head_in_read && read_kind == GX_XQ_READ && !in_write && next_write && next_apart
              && allowed);
      write_cand_position[q] = head_in_write || head_in_read;
      write_cand_entry[q] = write_cand_position[q] ? next[q] : head[q];
      write_cand_hash[q] = write_cand_position[q] ? next_hash[q] : head_hash[q];
      write_cand_spec[q] = head_in_write;
      write_cand_charged[q] = write_cand_position[q] || !drop;
    end
  end

`ifndef SYNTHESIS
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_checks
    a_held_resolved :
    assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop[q] && head[q].kind == GX_XQ_WRITE && head[q].held |-> held_ok[q]);

    a_no_pick_while_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
      wait_valid[q] |-> !read_cand_valid[q] && !write_cand_valid[q]);

    a_one_stage_per_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && read_onehot[q] && write_valid && write_onehot[q]
      |-> read_position != write_position);

    a_pop_head :
    assert property (@(posedge clk) disable iff (!rst_n) queue_pop[q] |-> head_valid[q]);
  end

  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) (read_valid |-> $onehot(
      read_onehot
  )) and(write_valid |-> $onehot(
      write_onehot
  )));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {head_valid, queue_pop, read_valid, write_valid, read_wait, write_wait}
  ));
`endif

endmodule
