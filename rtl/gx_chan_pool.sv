// Host tracker pool

module gx_chan_pool
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,

    input logic [CFG.hosts-1:0][8:0] tracker_min,
    input logic [CFG.hosts-1:0][8:0] tracker_max,

    // Read side
    input  logic                                                         read_want,
    input  logic [                               gx_log2(CFG.hosts)-1:0] read_host,
    output logic                                                         read_ok,
    output logic [                            gx_log2(CFG.trackers)-1:0] read_tracker,
    output logic [CFG.trackers-CFG.table_trackers-CFG.copy_trackers-1:0] read_onehot,
    output logic                                                         read_ready,
    input  logic                                                         read_take,

    // Write side
    input  logic                                                         write_want,
    input  logic [                               gx_log2(CFG.hosts)-1:0] write_host,
    output logic                                                         write_ok,
    output logic [                            gx_log2(CFG.trackers)-1:0] write_tracker,
    output logic [CFG.trackers-CFG.table_trackers-CFG.copy_trackers-1:0] write_onehot,
    output logic                                                         write_ready,
    input  logic                                                         write_take,

    // Trackers returned when their completions are taken, up to two a cycle
    input logic [1:0]                            free_valid,
    input logic [1:0][   gx_log2(CFG.hosts)-1:0] free_host,
    input logic [1:0][gx_log2(CFG.trackers)-1:0] free_tracker,

    // Copies above the class trackers, taking a side's tracker
    output logic                             copy_read_ok,
    input  logic                             copy_read_take,
    output logic                             copy_write_ok,
    input  logic                             copy_write_take,
    input  logic                             copy_free_valid,
    input  logic [gx_log2(CFG.trackers)-1:0] copy_free_tracker,

    // Copy owner of the beats accepted at the AXI port, registered
    input  logic                             r_accept,
    input  logic [gx_log2(CFG.trackers)-1:0] r_accept_id,
    input  logic                             b_accept,
    input  logic [gx_log2(CFG.trackers)-1:0] b_accept_id,
    output logic                             r_copy,
    output logic                             b_copy,

    // A new allocation by the host would pass
    output logic [CFG.hosts-1:0] hint
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned HOST_W = gx_log2(HOSTS);
  localparam int unsigned TRACKER_W = gx_log2(CFG.trackers);
  localparam int unsigned POOL = CFG.trackers - CFG.table_trackers - CFG.copy_trackers;
  localparam int unsigned INDEX_W = gx_log2(POOL);
  localparam int unsigned COUNT_W = $clog2(POOL + 1);
  localparam int unsigned LIMIT_W = 9;
  localparam int unsigned USED_W = (COUNT_W > LIMIT_W) ? COUNT_W : LIMIT_W;
  localparam int unsigned SUM_W = USED_W + HOST_W + 2;
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(POOL - 1);
  localparam logic [SUM_W-1:0] POOL_SIZE = SUM_W'(POOL);

  logic [TRACKER_W-1:0] free_list[POOL];
  logic [INDEX_W-1:0] read_index;
  logic [INDEX_W-1:0] second_index;
  logic [INDEX_W-1:0] write_index;
  logic [COUNT_W-1:0] count;
  logic read_slot_valid;
  logic [TRACKER_W-1:0] read_slot;
  logic write_slot_valid;
  logic [TRACKER_W-1:0] write_slot;
  logic [TRACKER_W-1:0] first_free;
  logic [TRACKER_W-1:0] second_free;
  logic read_refill;
  logic write_refill;
  logic [HOSTS-1:0][USED_W-1:0] used;
  logic [SUM_W-1:0] reserve_sum;
  logic [1:0] taken_last;
  logic favor_write;
  logic [POOL-1:0] copy_owned;
  logic [2**INDEX_W-1:0] copy_owned_lookup;
  logic [COUNT_W-1:0] copy_used;
  logic read_taken;
  logic write_taken;
  logic fully_reserved;
  logic [HOSTS-1:0] holds_none;

  logic [SUM_W-1:0] claimed;
  logic room_one;
  logic room_two;
  logic any_free;
  logic [USED_W-1:0] read_used;
  logic [USED_W-1:0] write_used;
  logic [USED_W-1:0] read_min;
  logic [USED_W-1:0] read_max;
  logic [USED_W-1:0] write_min;
  logic [USED_W-1:0] write_max;
  logic read_under_max;
  logic read_lent;
  logic read_reserved;
  logic read_alone;
  logic write_under_max;
  logic write_lent;
  logic write_reserved;
  logic write_alone;
  logic same_host;
  logic both_under_max;
  logic [1:0] both_pool_need;
  logic both_ok;
  logic contention;

  if (POOL < 2 || POOL > CFG.trackers) begin : g_pool_check
    $error("gx_chan_pool: the host pool needs at least two trackers");
  end

  // Flag reservations that leave no tracker shared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fully_reserved <= 1'b0;
    end else begin
      logic [SUM_W-1:0] total;
      total = '0;
      for (int h = 0; h < HOSTS; h++) begin
        total += SUM_W'(tracker_min[h]);
      end
      fully_reserved <= (total >= POOL_SIZE);
    end
  end

  // Lend one tracker to each host that holds none
  // With the pool fully reserved a host without a reservation finds no room
  // for good, so it may take a free tracker that another host has reserved.
  // It holds at most one, because the sum stays at the pool or above.
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      holds_none[h] = (used[h] == '0);
    end
  end

  // Measure the room left after every reservation
  // The sum is one cycle old, so the last cycle's allocations are added to
  // stay on the safe side.
  assign claimed = reserve_sum + SUM_W'(taken_last);
  assign room_one = (claimed + SUM_W'(1) <= POOL_SIZE);
  assign room_two = (claimed + SUM_W'(2) <= POOL_SIZE);

  // Offer side trackers to copies
  // A copy needs room for two, because the other side may give its tracker
  // to a host in the same cycle on the last room.
  assign copy_read_ok = read_slot_valid && room_two;
  assign copy_write_ok = write_slot_valid && room_two;
  assign read_taken = read_take || copy_read_take;
  assign write_taken = write_take || copy_write_take;

  // Look up the limits of both hosts
  assign read_used = used[read_host];
  assign read_min = USED_W'(tracker_min[read_host]);
  assign read_max = USED_W'(tracker_max[read_host]);
  assign write_used = used[write_host];
  assign write_min = USED_W'(tracker_min[write_host]);
  assign write_max = USED_W'(tracker_max[write_host]);

  // Check each side alone
  // Each side issues from a tracker index fetched the cycle before, so no
  // index depends on the other side's late decision.
  assign read_under_max = (read_max == '0) || (read_used < read_max);
  assign read_lent = fully_reserved && holds_none[read_host];
  assign read_reserved = (read_used < read_min) || read_lent;
  assign read_alone = read_slot_valid && read_under_max && (read_reserved || room_one);

  assign write_under_max = (write_max == '0) || (write_used < write_max);
  assign write_lent = fully_reserved && holds_none[write_host];
  assign write_reserved = (write_used < write_min) || write_lent;
  assign write_alone = write_slot_valid && write_under_max && (write_reserved || room_one);

  // Check both sides together
  assign same_host = (read_host == write_host);

  always_comb begin
    if (same_host) begin
      both_under_max = (read_max == '0) || (read_used + USED_W'(2) <= read_max);
      both_pool_need = 2'(!read_reserved) + 2'(!(read_used + USED_W'(1) < read_min));
    end else begin
      both_under_max = read_under_max && write_under_max;
      both_pool_need = 2'(!read_reserved) + 2'(!write_reserved);
    end
  end

  assign both_ok = both_under_max
      && ((both_pool_need == 2'd0) || (both_pool_need == 2'd1 && room_one) || room_two);

  // Alternate the last tracker between the sides
  assign contention = read_want && write_want && read_alone && write_alone && !both_ok;
  assign read_ok = read_alone && !(contention && favor_write);
  assign write_ok = write_alone && (!read_want || !read_alone || both_ok || favor_write);
  assign read_tracker = read_slot;
  assign read_ready = read_slot_valid;
  assign write_tracker = write_slot;
  assign write_ready = write_slot_valid;

  // Pad the copy marks to the index range
  // Class IDs lie past the pool, so a response index can reach the unused
  // entries, which read as zero.
  assign copy_owned_lookup = (2 ** INDEX_W)'(copy_owned);

  // Read the two oldest free trackers
  assign second_index = (read_index == LAST_INDEX) ? '0 : read_index + INDEX_W'(1);

  always_comb begin
    first_free  = '0;
    second_free = '0;
    for (int i = 0; i < POOL; i++) begin
      first_free |= free_list[i] & {TRACKER_W{read_index == INDEX_W'(i)}};
      second_free |= free_list[i] & {TRACKER_W{second_index == INDEX_W'(i)}};
    end
  end

  // Refill the side registers that are empty or taken
  assign read_refill = (!read_slot_valid || read_taken) && (count != '0);
  assign write_refill = (!write_slot_valid || write_taken) && (count > COUNT_W'(read_refill));

  // Hint the selection stage
  // The hint is a cycle old. A pick that no longer fits is turned back by the
  // exact check at issue.
  assign any_free = read_slot_valid || write_slot_valid || (count != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hint <= '0;
    end else begin
      for (int h = 0; h < HOSTS; h++) begin
        hint[h] <= any_free
            && (tracker_max[h] == '0 || used[h] < USED_W'(tracker_max[h]))
            && (used[h] < USED_W'(tracker_min[h]) || room_one || (fully_reserved && holds_none[h]));
      end
    end
  end

  // Update the free list, counts and reservation sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < POOL; i++) begin
        free_list[i] <= TRACKER_W'(i);
      end
      read_index <= '0;
      write_index <= '0;
      count <= COUNT_W'(POOL);
      read_slot_valid <= 1'b0;
      read_slot <= '0;
      read_onehot <= '0;
      write_slot_valid <= 1'b0;
      write_slot <= '0;
      write_onehot <= '0;
      used <= '0;
      reserve_sum <= '0;
      taken_last <= '0;
      favor_write <= 1'b0;
      copy_owned <= '0;
      copy_used <= '0;
      r_copy <= 1'b0;
      b_copy <= 1'b0;
    end else begin
      logic [  SUM_W-1:0] sum;
      logic [INDEX_W-1:0] host_index;
      logic [INDEX_W-1:0] copy_index;

      // Append the host trackers first, then the copy tracker
      host_index = (write_index == LAST_INDEX) ? '0 : write_index + INDEX_W'(1);
      if (!free_valid[0]) begin
        host_index = write_index;
      end
      copy_index = (host_index == LAST_INDEX) ? '0 : host_index + INDEX_W'(1);
      if (!free_valid[1]) begin
        copy_index = host_index;
      end
      for (int i = 0; i < POOL; i++) begin
        if (free_valid[0] && write_index == INDEX_W'(i)) begin
          free_list[i] <= free_tracker[0];
        end
        if (free_valid[1] && host_index == INDEX_W'(i)) begin
          free_list[i] <= free_tracker[1];
        end
        if (copy_free_valid && copy_index == INDEX_W'(i)) begin
          free_list[i] <= copy_free_tracker;
        end
      end
      if (copy_free_valid) begin
        write_index <= (copy_index == LAST_INDEX) ? '0 : copy_index + INDEX_W'(1);
      end else begin
        write_index <= copy_index;
      end
      if (read_refill && write_refill) begin
        read_index <= (second_index == LAST_INDEX) ? '0 : second_index + INDEX_W'(1);
      end else if (read_refill || write_refill) begin
        read_index <= second_index;
      end
      count <= count + COUNT_W'(free_valid[0]) + COUNT_W'(free_valid[1])
          + COUNT_W'(copy_free_valid) - COUNT_W'(read_refill) - COUNT_W'(write_refill);

      // Keep each slot also as a one-hot word for the per-tracker enables
      if (read_refill) begin
        read_slot   <= first_free;
        read_onehot <= POOL'(1) << first_free;
      end
      read_slot_valid <= read_refill || (read_slot_valid && !read_taken);
      if (write_refill) begin
        write_slot   <= read_refill ? second_free : first_free;
        write_onehot <= POOL'(1) << (read_refill ? second_free : first_free);
      end
      write_slot_valid <= write_refill || (write_slot_valid && !write_taken);

      for (int h = 0; h < HOSTS; h++) begin
        used[h] <= used[h]
            + USED_W'(read_take && read_host == HOST_W'(h))
            + USED_W'(write_take && write_host == HOST_W'(h))
            - USED_W'(free_valid[0] && free_host[0] == HOST_W'(h))
            - USED_W'(free_valid[1] && free_host[1] == HOST_W'(h));
      end

      // Mark the trackers that copies hold
      for (int t = 0; t < POOL; t++) begin
        if ((copy_read_take && read_onehot[t]) || (copy_write_take && write_onehot[t])) begin
          copy_owned[t] <= 1'b1;
        end else if (copy_free_valid && copy_free_tracker == TRACKER_W'(t)) begin
          copy_owned[t] <= 1'b0;
        end
      end
      copy_used <= copy_used + COUNT_W'(copy_read_take) + COUNT_W'(copy_write_take)
          - COUNT_W'(copy_free_valid);
      r_copy <= r_accept && 32'(r_accept_id) < POOL && copy_owned_lookup[INDEX_W'(r_accept_id)];
      b_copy <= b_accept && 32'(b_accept_id) < POOL && copy_owned_lookup[INDEX_W'(b_accept_id)];

      // Count copies like a host without a reservation
      sum = SUM_W'(copy_used);
      for (int h = 0; h < HOSTS; h++) begin
        sum += (used[h] > USED_W'(tracker_min[h])) ? SUM_W'(used[h]) : SUM_W'(tracker_min[h]);
      end
      reserve_sum <= sum;
      taken_last  <= 2'(read_taken) + 2'(write_taken);

      if (contention) begin
        favor_write <= !favor_write;
      end
    end
  end

`ifndef SYNTHESIS
  a_read_take_ok :
  assert property (@(posedge clk) disable iff (!rst_n) read_take |-> read_want && read_ok);

  a_write_take_ok :
  assert property (@(posedge clk) disable iff (!rst_n) write_take |-> write_want && write_ok);

  a_onehot_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    (read_slot_valid |-> read_onehot == POOL'(1) << read_slot)
    and (write_slot_valid |-> write_onehot == POOL'(1) << write_slot));

  a_sides_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_slot_valid && write_slot_valid |-> read_slot != write_slot);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(count) + 32'(read_slot_valid) + 32'(write_slot_valid) <= POOL);

  for (genvar f = 0; f < 2; f++) begin : g_free_checks
    a_free_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
      free_valid[f] |-> 32'(used[free_host[f]])
      >= 32'(free_valid[0] && free_host[0] == free_host[f])
      + 32'(free_valid[1] && free_host[1] == free_host[f]));

    a_host_free_not_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
      free_valid[f] |-> 32'(free_tracker[f]) < POOL && !copy_owned[INDEX_W'(free_tracker[f])]);

    a_frees_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
      free_valid[f] && copy_free_valid |-> free_tracker[f] != copy_free_tracker);
  end

  a_host_frees_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid[0] && free_valid[1] |-> free_tracker[0] != free_tracker[1]);

  a_copy_read_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_read_take |-> copy_read_ok && !read_take);

  a_copy_write_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_write_take |-> copy_write_ok && !write_take);

  a_copy_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_free_valid |-> 32'(copy_free_tracker) < POOL
    && copy_owned[INDEX_W'(copy_free_tracker)]);


  a_lent_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    fully_reserved && read_take && write_take && same_host && read_min <= USED_W'(1)
    |-> !read_lent);

  a_copy_used_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(copy_used) == $countones(copy_owned));


  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        read_want,
        read_take,
        write_want,
        write_take,
        free_valid,
        copy_read_take,
        copy_write_take,
        copy_free_valid
      }
  ));
`endif

endmodule
