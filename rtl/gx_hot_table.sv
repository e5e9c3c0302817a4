// Hot candidate table of one host

module gx_hot_table
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    localparam int unsigned INDEX_W = (CFG.candidates > 1) ? $clog2(CFG.candidates) : 1
) (
    input logic clk,
    input logic rst_n,
    // Samples of this host, and the marker of the first cycle of a new epoch
    input logic sample_valid,
    input logic [GX_POOL_PAGE_W-1:0] sample_page,
    input logic [GX_SKETCH_W-1:0] sample_estimate,
    input logic epoch_start,
    // Removal, with the entries that hold the page now
    input logic forget_valid,
    input logic [GX_POOL_PAGE_W-1:0] forget_page,
    input logic [CFG.candidates-1:0] forget_match,
    // Entries by number
    output logic [CFG.candidates-1:0] entry_valid,
    output logic [CFG.candidates-1:0][GX_POOL_PAGE_W-1:0] entry_page,
    input logic [INDEX_W-1:0] read_index,
    output gx_hot_entry_t read_entry
);

  localparam int unsigned ENTRIES = CFG.candidates;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [ENTRIES-1:0] entries_t;

  // One place of the order by estimate, then entry number
  // Places that no entry has used since the epoch began sort last, by entry
  // number, so the first of them holds the lowest such entry.
  typedef struct packed {
    logic unused;
    logic [GX_SKETCH_W-1:0] estimate;
    index_t index;
  } place_t;

  if (ENTRIES < 2 || (ENTRIES & (ENTRIES - 1)) != 0) begin : g_entries_check
    $error("gx_hot_table: candidates must be a power of two, at least 2");
  end

  function automatic index_t encode(entries_t onehot);
    index_t index = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      index |= onehot[i] ? index_t'(i) : '0;
    end
    return index;
  endfunction

  function automatic entries_t decode(index_t index);
    entries_t onehot = '0;
    onehot[index] = 1'b1;
    return onehot;
  endfunction

  // Set every bit from the lowest set bit up, in log steps
  function automatic entries_t prefix_or(entries_t bits);
    entries_t spread = bits;
    for (int step = 1; step < ENTRIES; step *= 2) begin
      spread |= spread << step;
    end
    return spread;
  endfunction

  // Order of the entries
  // The entries are kept sorted in a shift list, so the smallest estimate is
  // always at place 0 and no search for it is needed. The list and the entry
  // pages stay in flops, because every sample compares all 64 pages and moves
  // places of the list in one cycle.
  place_t [ENTRIES-1:0] order;
  place_t [ENTRIES-1:0] order_next;

  // Match stage
  logic match_valid;
  logic match_start;
  logic [GX_POOL_PAGE_W-1:0] match_page;
  logic [GX_SKETCH_W-1:0] match_estimate;
  entries_t match_hit;
  entries_t free_below;
  entries_t free_first;
  entries_t free_rest;
  entries_t free_second;

  // Update stage
  logic update_valid;
  logic update_start;
  logic [GX_POOL_PAGE_W-1:0] update_page;
  logic [GX_SKETCH_W-1:0] update_estimate;
  logic update_found;
  index_t update_found_index;
  logic update_found_is_min;
  logic update_found_forgotten;
  logic update_same;
  logic update_first_valid;
  index_t update_first;
  logic update_second_valid;
  index_t update_second;

  // Change made by the update stage and the removal in the last cycle
  logic last_write;
  logic last_insert;
  logic last_replace;
  index_t last_index;
  logic last_forget;
  index_t last_forget_index;
  logic last_forget_written;

  // Decision of the update stage
  logic follows;
  logic found;
  index_t found_index;
  logic base_valid;
  index_t base_index;
  logic free_valid;
  index_t free_index;
  logic refresh;
  logic insert;
  logic replace;
  logic write;
  index_t target;
  entries_t below;
  entries_t moved;
  entries_t after;
  logic rises;

  // Removal
  logic forget_same;
  logic forget_written;
  logic forget_evicted;
  logic forget_found;
  entries_t forget_clear;

  // Find the page and the two lowest free entries
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      match_hit[i] = entry_valid[i] && entry_page[i] == match_page;
    end
  end

  assign free_below  = prefix_or(~entry_valid) << 1;
  assign free_first  = ~entry_valid & ~free_below;
  assign free_rest   = ~entry_valid & free_below;
  assign free_second = free_rest & ~(prefix_or(free_rest) << 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_valid  <= 1'b0;
      match_start  <= 1'b0;
      update_valid <= 1'b0;
      update_start <= 1'b0;
    end else begin
      match_valid  <= sample_valid;
      match_start  <= epoch_start;
      update_valid <= match_valid;
      update_start <= match_start;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid) begin
      match_page <= sample_page;
      match_estimate <= sample_estimate;
    end
  end

  // Move the sample to the update stage with what the match stage found
  // Each finding is corrected in the update stage for the change made in
  // the same cycle, which the match stage could not see.
  always_ff @(posedge clk) begin
    if (match_valid) begin
      update_page <= match_page;
      update_estimate <= match_estimate;
      update_found <= match_hit != '0;
      update_found_index <= encode(match_hit);
      update_found_is_min <= encode(match_hit) == order[0].index;
      update_found_forgotten <= forget_valid && (match_hit & forget_match) != '0;
      update_same <= update_valid && update_page == match_page;
      update_first_valid <= free_first != '0;
      update_first <= encode(free_first);
      update_second_valid <= free_second != '0;
      update_second <= encode(free_second);
    end
  end

  // Correct the page search
  assign follows = update_same && last_write;
  assign found = !update_start && (follows ? !last_forget_written :
      update_found && !update_found_forgotten && !(last_replace && update_found_is_min));
  assign found_index = follows ? last_index : update_found_index;

  // Correct the lowest free entry
  // An insert in the last cycle used the first free entry of the match
  // stage, and a removal may have freed a lower one.
  assign base_valid = last_insert ? update_second_valid : update_first_valid;
  assign base_index = last_insert ? update_second : update_first;

  always_comb begin
    if (update_start) begin
      free_valid = 1'b1;
      free_index = '0;
    end else if (last_forget && (!base_valid || last_forget_index < base_index)) begin
      free_valid = 1'b1;
      free_index = last_forget_index;
    end else begin
      free_valid = base_valid;
      free_index = base_index;
    end
  end

  // Pick the rule
  assign refresh = update_valid && found;
  assign insert  = update_valid && !found && free_valid;
  assign replace = update_valid && !found && !free_valid && update_estimate > order[0].estimate;
  assign write   = refresh || insert || replace;

  always_comb begin
    if (refresh) begin
      target = found_index;
    end else if (insert) begin
      target = free_index;
    end else begin
      target = order[0].index;
    end
  end

  // Compare every place with the new key of the target entry
  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      below[k] = !order[k].unused && (order[k].estimate < update_estimate ||
          (order[k].estimate == update_estimate && order[k].index < target));
      moved[k] = write && order[k].index == target;
    end
  end

  assign after = prefix_or(moved) << 1;
  assign rises = (moved & below) != '0;

  // Take the target out and put it back in order
  // When the target rises, the places from it up to its new place take the
  // entry above them. Otherwise the places from its new place up to it take
  // the entry below them.
  for (genvar k = 0; k < ENTRIES; k++) begin : g_place
    logic   below_up;
    logic   below_down;
    logic   from_target;
    logic   to_target;
    logic   take_new;
    logic   take_up;
    logic   take_down;
    place_t place_up;
    place_t place_down;

    if (k < ENTRIES - 1) begin : g_up
      assign below_up = below[k+1];
      assign place_up = order[k+1];
    end else begin : g_top
      assign below_up = 1'b0;
      assign place_up = order[k];
    end

    if (k > 0) begin : g_down
      assign below_down = below[k-1];
      assign place_down = order[k-1];
    end else begin : g_bottom
      assign below_down = 1'b1;
      assign place_down = order[k];
    end

    assign from_target = after[k] || moved[k];
    assign to_target = !after[k];
    assign take_new = rises ? (from_target && below[k] && !below_up) :
        (write && to_target && !below[k] && below_down);
    assign take_up = rises && from_target && below_up;
    assign take_down = !rises && write && to_target && !below_down;

    always_comb begin
      if (take_new) begin
        order_next[k] = '{unused: 1'b0, estimate: update_estimate, index: target};
      end else if (take_up) begin
        order_next[k] = place_up;
      end else if (take_down) begin
        order_next[k] = place_down;
      end else begin
        order_next[k] = order[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < ENTRIES; k++) begin
        order[k] <= '{unused: 1'b1, estimate: '0, index: index_t'(k)};
      end
    end else if (match_start) begin
      for (int k = 0; k < ENTRIES; k++) begin
        order[k] <= '{unused: 1'b1, estimate: '0, index: index_t'(k)};
      end
    end else begin
      order <= order_next;
    end
  end

  // Resolve the removal after this cycle's change
  // A replacement of the entry that holds the page already removed it, and
  // the new page of that entry must stay.
  assign forget_same = update_valid && forget_page == update_page;
  assign forget_written = forget_valid && forget_same && write;
  assign forget_evicted = replace && forget_match[order[0].index];
  assign forget_found = forget_valid && forget_match != '0 && !forget_evicted;
  assign forget_clear = (forget_written ? decode(target) : '0) | (forget_found ? forget_match : '0);

  // Entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else if (match_start) begin
      entry_valid <= '0;
    end else begin
      entry_valid <= (entry_valid | (insert ? decode(target) : '0)) & ~forget_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      entry_page[target] <= update_page;
    end
  end

  // Remember this cycle's change for the next update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write <= 1'b0;
      last_insert <= 1'b0;
      last_replace <= 1'b0;
      last_index <= '0;
      last_forget <= 1'b0;
      last_forget_index <= '0;
      last_forget_written <= 1'b0;
    end else if (match_start) begin
      last_write <= 1'b0;
      last_insert <= 1'b0;
      last_replace <= 1'b0;
      last_index <= '0;
      last_forget <= 1'b0;
      last_forget_index <= '0;
      last_forget_written <= 1'b0;
    end else begin
      last_write <= write;
      last_insert <= insert;
      last_replace <= replace;
      last_index <= target;
      last_forget <= forget_written || forget_found;
      last_forget_index <= forget_written ? target : encode(forget_match);
      last_forget_written <= forget_written;
    end
  end

  // Read one entry
  always_comb begin
    logic [GX_SKETCH_W-1:0] estimate;
    estimate = '0;
    for (int k = 0; k < ENTRIES; k++) begin
      estimate |= (order[k].index == read_index) ? order[k].estimate : '0;
    end
    if (entry_valid[read_index]) begin
      read_entry = '{valid: 1'b1, page: entry_page[read_index], count: estimate};
    end else begin
      read_entry = '0;
    end
  end

`ifndef SYNTHESIS
  // Reference values computed straight from the entries
  logic check_found;
  index_t check_found_index;
  logic check_free_valid;
  index_t check_free_index;
  logic check_unique;
  entries_t check_seen;
  logic check_sorted;
  logic check_unused;

  always_comb begin
    check_found = 1'b0;
    check_found_index = '0;
    check_free_valid = 1'b0;
    check_free_index = '0;
    check_unique = 1'b1;
    check_seen = '0;
    check_sorted = 1'b1;
    check_unused = 1'b1;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (entry_valid[i] && entry_page[i] == update_page) begin
        check_found = 1'b1;
        check_found_index = index_t'(i);
      end
      if (!entry_valid[i]) begin
        check_free_valid = 1'b1;
        check_free_index = index_t'(i);
      end
      if (write && index_t'(i) != target && entry_valid[i] && entry_page[i] == update_page) begin
        check_unique = 1'b0;
      end
    end
    for (int k = 0; k < ENTRIES; k++) begin
      check_seen[order[k].index] = 1'b1;
      if (order[k].unused && entry_valid[order[k].index]) begin
        check_unused = 1'b0;
      end
    end
    for (int k = 1; k < ENTRIES; k++) begin
      if (order[k-1] >= order[k]) begin
        check_sorted = 1'b0;
      end
    end
  end

  a_found_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid && !update_start |-> found == check_found);

  a_found_index_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid && found |-> found_index == check_found_index);

  a_free_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid && !update_start |->
      free_valid == check_free_valid && (!free_valid || free_index == check_free_index));

  a_fresh_empty :
  assert property (@(posedge clk) disable iff (!rst_n) update_start |-> entry_valid == '0);

  a_one_rule :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({refresh, insert, replace}));

  a_moved_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(moved) && (write == (moved != '0)));

  a_page_unique :
  assert property (@(posedge clk) disable iff (!rst_n) check_unique);

  a_order_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) check_seen == '1);

  a_order_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) check_sorted);

  a_unused_free :
  assert property (@(posedge clk) disable iff (!rst_n) check_unused);

  a_full_min_first :
  assert property (@(posedge clk) disable iff (!rst_n) replace |-> !order[0].unused);

  a_forget_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(forget_match));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sample_valid, epoch_start, forget_valid, write, forget_clear}
  ));
`endif

endmodule
