// Cold candidate lists

module gx_cold_lists
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    // Visit result, one at a time
    input logic result_valid,
    input logic [GX_HOST_W-1:0] result_host,
    input logic [GX_TLINE_W-1:0] result_tline,
    input logic [GX_ENTRIES_PER_TLINE-1:0] result_cold,
    output logic result_done,
    // Coldest candidate of each host
    output logic [CFG.hosts-1:0] cold_valid,
    output gx_cold_entry_t [CFG.hosts-1:0] cold_head,
    input logic [CFG.hosts-1:0] cold_take
);

  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned ENTRIES = CFG.cold_candidates;
  localparam int unsigned ENTRY_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int unsigned ENTRY_PAD = 2 ** ENTRY_W;
  localparam int unsigned SLOTS = GX_ENTRIES_PER_TLINE;
  localparam int unsigned SLOT_W = GX_SLOT_IN_TLINE_W;
  localparam logic [GX_COLD_W-1:0] SWEEPS_MAX = '1;
  localparam logic [GX_COLD_W-1:0] SWEEPS_FIRST = GX_COLD_W'(1);

  typedef enum logic [1:0] {
    UPDATE_IDLE,
    UPDATE_MATCH,
    UPDATE_RULES,
    UPDATE_INSERT
  } update_state_e;

  typedef struct packed {
    logic found;
    logic [ENTRY_W-1:0] index;
    logic [GX_COLD_W-1:0] sweeps;
  } head_pick_t;

  if (HOSTS < 1 || HOSTS > GX_MAX_HOSTS) begin : g_hosts_check
    $error("gx_cold_lists: hosts must be 1 to %0d", GX_MAX_HOSTS);
  end
  if (ENTRIES < 1) begin : g_entries_check
    $error("gx_cold_lists: cold_candidates must be at least 1");
  end

  // Keep the higher count, and the lower entry of equal counts
  function automatic head_pick_t pick_better(head_pick_t low, head_pick_t high);
    logic take_high;
    take_high = high.found && (!low.found || high.sweeps > low.sweeps);
    return take_high ? high : low;
  endfunction

  // Balanced tournament over one list
  function automatic head_pick_t pick_head(logic [ENTRY_PAD-1:0] valid,
                                           logic [ENTRY_PAD-1:0][GX_COLD_W-1:0] sweeps);
    head_pick_t node[2*ENTRY_PAD];
    node[0] = '0;
    for (int i = 0; i < ENTRY_PAD; i++) begin
      node[ENTRY_PAD+i].found  = valid[i];
      node[ENTRY_PAD+i].index  = ENTRY_W'(i);
      node[ENTRY_PAD+i].sweeps = sweeps[i];
    end
    for (int i = ENTRY_PAD - 1; i >= 1; i--) begin
      node[i] = pick_better(node[2*i], node[2*i+1]);
    end
    return node[1];
  endfunction

  // Lists
  logic [ENTRIES-1:0] entry_valid[HOSTS];
  gx_cold_entry_t entry[HOSTS][ENTRIES];

  // Update pipeline
  update_state_e update_state;
  update_state_e update_state_next;
  logic [GX_HOST_W-1:0] update_host;
  logic [GX_HOST_W-1:0] update_host_next;
  logic [GX_TLINE_W-1:0] update_tline;
  logic [SLOTS-1:0] update_cold;
  logic [ENTRIES-1:0] line_match;
  logic [SLOTS-1:0] pending;

  // List of the host being updated
  logic [ENTRIES-1:0] host_valid;
  gx_cold_entry_t host_entry[ENTRIES];
  logic [ENTRIES-1:0] line_hit;
  logic [ENTRIES-1:0] entry_cold;
  logic [SLOTS-1:0] listed;
  logic [ENTRIES-1:0] host_free;
  logic insert_valid;
  logic [SLOT_W-1:0] insert_slot;
  logic [ENTRY_W-1:0] insert_entry;
  logic [ENTRIES-1:0] entry_drop;
  logic [ENTRIES-1:0] entry_raise;
  logic insert_write;

  // Heads
  head_pick_t head_pick[HOSTS];
  logic [ENTRY_W-1:0] head_index[HOSTS];
  logic [HOSTS-1:0] host_busy_next;

  // Select the host's list
  always_comb begin
    host_valid = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      host_entry[e] = '0;
    end
    for (int h = 0; h < HOSTS; h++) begin
      if (update_host == GX_HOST_W'(h)) begin
        host_valid = entry_valid[h];
        for (int e = 0; e < ENTRIES; e++) begin
          host_entry[e] = entry[h][e];
        end
      end
    end
  end

  // Find listed pages of the line
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      line_hit[e] = host_valid[e] && (host_entry[e].page[GX_POOL_PAGE_W-1:SLOT_W] == update_tline);
    end
  end

  // Look up the cold bit of each listed page
  always_comb begin
    listed = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      entry_cold[e] = update_cold[host_entry[e].page[SLOT_W-1:0]];
      if (line_match[e]) begin
        listed[host_entry[e].page[SLOT_W-1:0]] = 1'b1;
      end
    end
  end

  // Pick the next new page and the lowest free entry
  always_comb begin
    host_free = ~host_valid;
    insert_slot = '0;
    insert_entry = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (pending[s]) begin
        insert_slot = SLOT_W'(s);
      end
    end
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (host_free[e]) begin
        insert_entry = ENTRY_W'(e);
      end
    end
    insert_valid = (pending != '0) && (host_free != '0);
  end

  // Drop listed pages that warmed up, and count a sweep for the rest
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_drop[e] = (update_state == UPDATE_RULES) && line_match[e] && !entry_cold[e];
      entry_raise[e] = (update_state == UPDATE_RULES) && line_match[e] && entry_cold[e] &&
          (host_entry[e].cold_sweeps != SWEEPS_MAX);
    end
  end

  assign insert_write = (update_state == UPDATE_INSERT) && insert_valid;

  // Sequence one result
  always_comb begin
    update_state_next = update_state;
    update_host_next  = update_host;
    case (update_state)
      UPDATE_IDLE: begin
        if (result_valid) begin
          update_state_next = UPDATE_MATCH;
          update_host_next  = result_host;
        end
      end
      UPDATE_MATCH: update_state_next = UPDATE_RULES;
      UPDATE_RULES: update_state_next = UPDATE_INSERT;
      UPDATE_INSERT: begin
        if (!insert_valid) begin
          update_state_next = UPDATE_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_state <= UPDATE_IDLE;
      update_host <= '0;
      update_tline <= '0;
      update_cold <= '0;
      line_match <= '0;
      pending <= '0;
      result_done <= 1'b0;
    end else begin
      update_state <= update_state_next;
      update_host  <= update_host_next;
      result_done  <= (update_state == UPDATE_INSERT) && !insert_valid;

      // Capture the result
      if (update_state == UPDATE_IDLE && result_valid) begin
        update_tline <= result_tline;
        update_cold  <= result_cold;
      end

      // Register the line match
      if (update_state == UPDATE_MATCH) begin
        line_match <= line_hit;
      end

      // Keep the cold pages that are not listed
      if (update_state == UPDATE_RULES) begin
        pending <= update_cold & ~listed;
      end else if (insert_write) begin
        pending[insert_slot] <= 1'b0;
      end
    end
  end

  // Apply takes, then the update
  // A take is only legal while cold_valid is high, and cold_valid of the updated host is low
  // from the cycle after its result arrives, so a take and an update never meet on one list.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < HOSTS; h++) begin
        entry_valid[h] <= '0;
      end
    end else begin
      for (int h = 0; h < HOSTS; h++) begin
        if (cold_take[h]) begin
          entry_valid[h][head_index[h]] <= 1'b0;
        end
        if (update_host == GX_HOST_W'(h)) begin
          for (int e = 0; e < ENTRIES; e++) begin
            if (entry_drop[e]) begin
              entry_valid[h][e] <= 1'b0;
            end
          end
          if (insert_write) begin
            entry_valid[h][insert_entry] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < HOSTS; h++) begin
      if (update_host == GX_HOST_W'(h)) begin
        for (int e = 0; e < ENTRIES; e++) begin
          // Count another cold sweep
          if (entry_raise[e]) begin
            entry[h][e].cold_sweeps <= entry[h][e].cold_sweeps + GX_COLD_W'(1);
          end

          // Enter a new page
          if (insert_write && insert_entry == ENTRY_W'(e)) begin
            entry[h][e].page <= {update_tline, insert_slot};
            entry[h][e].cold_sweeps <= SWEEPS_FIRST;
          end
        end
      end
    end
  end

  // Pick each head from the lists of the previous cycle
  for (genvar h = 0; h < HOSTS; h++) begin : g_head
    logic [ENTRY_PAD-1:0][GX_COLD_W-1:0] sweeps;

    always_comb begin
      sweeps = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        sweeps[e] = entry[h][e].cold_sweeps;
      end
    end

    assign head_pick[h] = pick_head(ENTRY_PAD'(entry_valid[h]), sweeps);
  end

  // Hold a head back while its list changes
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      host_busy_next[h] = (update_state_next != UPDATE_IDLE) && (update_host_next == GX_HOST_W'(h));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cold_valid <= '0;
      cold_head  <= '0;
      for (int h = 0; h < HOSTS; h++) begin
        head_index[h] <= '0;
      end
    end else begin
      for (int h = 0; h < HOSTS; h++) begin
        cold_valid[h] <= head_pick[h].found && !cold_take[h] && !host_busy_next[h];
        head_index[h] <= head_pick[h].index;
        cold_head[h]  <= '0;
        for (int e = 0; e < ENTRIES; e++) begin
          if (head_pick[h].found && head_pick[h].index == ENTRY_W'(e)) begin
            cold_head[h] <= entry[h][e];
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic sweeps_in_range;
  logic pages_unique;
  logic update_idle;

  assign update_idle = (update_state == UPDATE_IDLE);

  // Check every listed entry
  // A count that wrapped past its maximum would read as zero.
  always_comb begin
    sweeps_in_range = 1'b1;
    pages_unique = 1'b1;
    for (int h = 0; h < HOSTS; h++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (entry_valid[h][e] && entry[h][e].cold_sweeps == '0) begin
          sweeps_in_range = 1'b0;
        end
        for (int other = e + 1; other < ENTRIES; other++) begin
          if (entry_valid[h][e] && entry_valid[h][other] &&
              entry[h][e].page == entry[h][other].page) begin
            pages_unique = 1'b0;
          end
        end
      end
    end
  end

  a_sweeps_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) sweeps_in_range);

  a_pages_unique :
  assert property (@(posedge clk) disable iff (!rst_n) pages_unique);

  a_result_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> update_idle);

  a_take_while_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (cold_take & ~cold_valid) == '0);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({result_valid, cold_take}));

  for (genvar h = 0; h < HOSTS; h++) begin : g_head_checks
    logic head_listed;
    logic head_highest;

    always_comb begin
      head_listed  = entry_valid[h][head_index[h]] && entry[h][head_index[h]] == cold_head[h];
      head_highest = 1'b1;
      for (int e = 0; e < ENTRIES; e++) begin
        if (entry_valid[h][e] && entry[h][e].cold_sweeps > cold_head[h].cold_sweeps) begin
          head_highest = 1'b0;
        end
      end
    end

    a_head_listed :
    assert property (@(posedge clk) disable iff (!rst_n) cold_valid[h] |-> head_listed);

    a_head_highest :
    assert property (@(posedge clk) disable iff (!rst_n) cold_valid[h] |-> head_highest);

    a_take_drops_valid :
    assert property (@(posedge clk) disable iff (!rst_n) cold_take[h] |=> !cold_valid[h]);
  end
`endif

endmodule
