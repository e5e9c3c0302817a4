// Table line write-back buffer

module gx_wb_buffer
  import gx_pkg::*;
  import gx_remap_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,

    // Dirty victim from the translation stage
    input logic push_valid,
    input logic [GX_TLINE_W-1:0] push_tline,
    input logic [GX_HOST_W-1:0] push_owner,
    input gx_tline_t push_data,

    // Victim of a fill or relock that takes over the entry it came from
    input logic push_reuse,
    input logic [GX_WB_W-1:0] push_reuse_index,

    // Entries reserved by fills and relocks in the pipeline
    input  logic take,
    input  logic give,
    output logic available,

    // Table fetch served from the newest copy of its line
    input logic lookup_valid,
    input logic [GX_TLINE_W-1:0] lookup_tline,
    output logic lookup_hit,
    output logic [GX_WB_W-1:0] lookup_index,
    input logic release_valid,
    input logic [GX_WB_W-1:0] release_index,

    // Line data for a fill or relock, the next cycle on read_data
    input logic data_read_valid,
    input logic [GX_WB_W-1:0] data_read_index,
    output gx_tline_t read_data,

    // Write issue, data the next cycle on read_data
    output logic issue_valid,
    output logic [GX_WB_W-1:0] issue_index,
    output logic [GX_TLINE_W-1:0] issue_tline,
    input logic issue_start,

    // Write responses
    input logic [CFG.near_chans-1:0] response_valid,
    input logic [CFG.near_chans-1:0][GX_WB_W-1:0] response_index,
    input logic [CFG.near_chans-1:0] response_error,

    // Relock of a line whose write failed
    output logic relock_valid,
    output logic [GX_WB_W-1:0] relock_index,
    output logic [GX_TLINE_W-1:0] relock_tline,
    output logic [GX_HOST_W-1:0] relock_owner,
    input logic relock_grant,
    input logic relock_done,
    input logic relock_bounce,
    input logic [GX_WB_W-1:0] relock_done_index,

    output logic [CFG.writebacks-1:0] newest,
    output logic [CFG.writebacks-1:0] failed,
    output logic [CFG.writebacks-1:0] reusable,
    output logic [CFG.writebacks-1:0][GX_TLINE_W-1:0] entry_tline,
    output logic [CFG.writebacks-1:0][GX_HOST_W-1:0] entry_owner
);

  localparam int unsigned ENTRIES = CFG.writebacks;
  localparam int unsigned NN = CFG.near_chans;
  localparam int unsigned COUNT_W = $clog2(CFG.writebacks + 1);
  localparam int unsigned RESERVED_W = 3;
  localparam int unsigned INDEX_W = $clog2(CFG.writebacks);

  if (CFG.writebacks < 2 || CFG.writebacks > (1 << GX_WB_W)) begin : g_entries_check
    $error("gx_wb_buffer: writebacks must be from 2 to 8");
  end

  logic [ENTRIES-1:0] valid;
  logic [ENTRIES-1:0][GX_TLINE_W-1:0] tline;
  logic [ENTRIES-1:0][GX_HOST_W-1:0] owner;
  logic [ENTRIES-1:0] issued;
  logic [ENTRIES-1:0] responded;
  logic [ENTRIES-1:0] pinned;
  logic [ENTRIES-1:0] relock_pending;
  logic [ENTRIES-1:0] relock_busy;
  logic [ENTRIES-1:0][ENTRIES-1:0] older;

  logic [ENTRIES-1:0] same_line;
  logic [ENTRIES-1:0] lookup_match;
  logic [ENTRIES-1:0] blocked;
  logic [ENTRIES-1:0] ready_to_issue;
  logic [ENTRIES-1:0] finished;
  logic [ENTRIES-1:0] freeing;
  logic finished_pinned;
  logic [ENTRIES-1:0] relock_ready;
  logic [INDEX_W-1:0] push_index;
  logic [INDEX_W-1:0] reuse_entry;
  logic push_new;
  logic [INDEX_W-1:0] lookup_entry;
  logic [INDEX_W-1:0] issue_entry;
  logic [INDEX_W-1:0] relock_entry;
  logic [INDEX_W-1:0] release_entry;
  logic [INDEX_W-1:0] relock_done_entry;
  logic [NN-1:0][INDEX_W-1:0] response_entry;
  logic [COUNT_W-1:0] next_free;
  logic [15:0] available_after;
  logic [RESERVED_W-1:0] reserved;

  // Pick the lowest set bit
  function automatic logic [INDEX_W-1:0] lowest(logic [ENTRIES-1:0] mask);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (mask[entry]) begin
        index = INDEX_W'(entry);
      end
    end
    return index;
  endfunction

  // Index of a buffer field, which is as wide as the largest build
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [INDEX_W-1:0] entry_index(logic [GX_WB_W-1:0] index);
    return index[INDEX_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Narrow the indexes coming in and widen those going out
  always_comb begin
    release_entry = entry_index(release_index);
    reuse_entry = entry_index(push_reuse_index);
    relock_done_entry = entry_index(relock_done_index);
    for (int chan = 0; chan < NN; chan++) begin
      response_entry[chan] = entry_index(response_index[chan]);
    end
    lookup_index = '0;
    lookup_index[INDEX_W-1:0] = lookup_entry;
    issue_index = '0;
    issue_index[INDEX_W-1:0] = issue_entry;
    relock_index = '0;
    relock_index[INDEX_W-1:0] = relock_entry;
  end

  // Match lines, and find what can be issued and freed
  // An entry waits while an older write of its line has no response yet,
  // because AXI keeps no order between writes with different IDs.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      same_line[entry] = valid[entry] && tline[entry] == push_tline;
      lookup_match[entry] = valid[entry] && newest[entry] && tline[entry] == lookup_tline;
      blocked[entry] = (older[entry] & valid & ~responded) != '0;
      ready_to_issue[entry] = valid[entry] && !issued[entry] && !blocked[entry];
      relock_ready[entry] = valid[entry] && relock_pending[entry] && !relock_busy[entry];
    end
    push_index   = push_reuse ? reuse_entry : lowest(~valid);
    lookup_hit   = lookup_valid && (lookup_match != '0);
    lookup_entry = lowest(lookup_match);

    // An entry that a fetch pins in this cycle stays, even when its write
    // response came back, because the fill will read it.
    for (int entry = 0; entry < ENTRIES; entry++) begin
      finished[entry] = valid[entry] && responded[entry] && !pinned[entry]
          && !relock_pending[entry] && !relock_busy[entry];
      freeing[entry] = finished[entry] && !(lookup_hit && lookup_entry == INDEX_W'(entry));
    end
    issue_valid  = (ready_to_issue != '0);
    issue_entry  = lowest(ready_to_issue);
    issue_tline  = tline[issue_entry];
    relock_valid = (relock_ready != '0);
    relock_entry = lowest(relock_ready);
    relock_tline = tline[relock_entry];
    relock_owner = owner[relock_entry];
  end

  assign entry_tline = tline;
  assign entry_owner = owner;

  // Find the entries a fill can take over for its victim
  // Once the write has its response and no relock is left, only the fill
  // that pinned the entry still needs it.
  assign reusable = valid & responded & ~relock_pending & ~relock_busy;

  // Count only pushes into a free entry
  assign push_new = push_valid && !push_reuse;

  // Reservations of fills and relocks in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      reserved <= reserved + RESERVED_W'(take) - RESERVED_W'(push_new) - RESERVED_W'(give);
    end
  end

  // Compare free entries with reservations for each late change
  // The pipeline reads available early in the cycle, so it is registered from
  // the counts of the next cycle. A fetch that pins a finished entry, take,
  // push and give arrive late and only select among the compares.
  assign next_free = COUNT_W'($countones(~valid | finished));
  assign finished_pinned = lookup_valid && (lookup_match & finished) != '0;

  always_comb begin
    for (int change = 0; change < 16; change++) begin
      logic [RESERVED_W-1:0] reserved_after;
      logic [COUNT_W-1:0] free_after;
      reserved_after = reserved + RESERVED_W'(change[2]) - RESERVED_W'(change[1])
          - RESERVED_W'(change[0]);
      free_after = next_free - COUNT_W'(change[3]) - COUNT_W'(change[1]);
      available_after[change] = 32'(free_after) > 32'(reserved_after);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      available <= 1'b1;
    end else begin
      available <= available_after[{finished_pinned, take, push_new, give}];
    end
  end

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
      tline <= '0;
      owner <= '0;
      issued <= '0;
      responded <= '0;
      failed <= '0;
      newest <= '0;
      pinned <= '0;
      relock_pending <= '0;
      relock_busy <= '0;
      older <= '0;
    end else begin
      // Free entries that are done, and forget them as older writes
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (freeing[entry]) begin
          valid[entry] <= 1'b0;
          for (int other = 0; other < ENTRIES; other++) begin
            older[other][entry] <= 1'b0;
          end
        end
      end

      // Take a dirty victim as the newest copy of its line
      // A free entry is never pinned or waiting on a relock, so the push
      // leaves those flags alone and keeps off their late paths. A reused
      // entry has them cleared in the same cycle by the release or the relock
      // that pushes into it.
      if (push_valid) begin
        valid[push_index] <= 1'b1;
        tline[push_index] <= push_tline;
        owner[push_index] <= push_owner;
        issued[push_index] <= 1'b0;
        responded[push_index] <= 1'b0;
        failed[push_index] <= 1'b0;
        newest[push_index] <= 1'b1;
        older[push_index] <= same_line & ~responded & ~freeing;
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (same_line[entry]) begin
            newest[entry] <= 1'b0;
          end
          if (push_reuse) begin
            older[entry][reuse_entry] <= 1'b0;
          end
        end
      end

      // Serve a fetch from the buffer
      if (lookup_hit) begin
        pinned[lookup_entry] <= 1'b1;
      end
      if (release_valid) begin
        pinned[release_entry] <= 1'b0;
      end

      if (issue_start) begin
        issued[issue_entry] <= 1'b1;
      end

      // Write responses
      // A failed write of the newest copy puts the line back in the cache.
      for (int chan = 0; chan < NN; chan++) begin
        if (response_valid[chan]) begin
          responded[response_entry[chan]] <= 1'b1;
          if (response_error[chan]) begin
            failed[response_entry[chan]] <= 1'b1;
            relock_pending[response_entry[chan]] <= newest[response_entry[chan]];
          end
        end
      end

      // Relocks
      if (relock_grant) begin
        relock_busy[relock_entry] <= 1'b1;
      end
      if (relock_done) begin
        relock_busy[relock_done_entry] <= 1'b0;
        relock_pending[relock_done_entry] <= 1'b0;
      end
      if (relock_bounce) begin
        relock_busy[relock_done_entry] <= 1'b0;
      end
    end
  end

  // Line data
  gx_ram_1r1w #(
      .WIDTH($bits(gx_tline_t)),
      .DEPTH(ENTRIES),
      .WRITE_EN_W(1)
  ) u_data_ram (
      .clk(clk),
      .read_enable(data_read_valid || issue_start),
      .read_address(data_read_valid ? entry_index(data_read_index) : issue_entry),
      .read_data(read_data),
      .write_enable(push_valid),
      .write_address(push_index),
      .write_data(push_data)
  );

`ifndef SYNTHESIS
  a_available_count :
  assert property (@(posedge clk) disable iff (!rst_n) available == ($countones(
      ~valid
  ) > 32'(reserved)));

  a_free_entries_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (~valid & (pinned | relock_pending | relock_busy)) == '0);

  a_push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) push_new |-> reserved != '0 && valid != '1);

  a_reuse_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_valid && push_reuse |-> valid[reuse_entry] && responded[reuse_entry]
      && (relock_done && relock_done_entry == reuse_entry
          || release_valid && release_entry == reuse_entry && !relock_pending[reuse_entry]
             && !relock_busy[reuse_entry]));

  a_reuse_not_fetched :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_valid && push_reuse |-> !(lookup_hit && lookup_entry == reuse_entry)
      && (!pinned[reuse_entry] || release_valid && release_entry == reuse_entry));

  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reserved) <= ENTRIES);

  a_give_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    give |-> 32'(reserved) + 32'(take) >= 1 + 32'(push_new));

  a_one_newest :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> $onehot0(lookup_match));

  a_pin_once :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_hit |-> !pinned[lookup_entry]);

  a_issue_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue_start |-> !data_read_valid && issue_valid);

  a_response_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    response_valid[0] |-> valid[response_entry[0]] && issued[response_entry[0]]
      && !responded[response_entry[0]]);

  a_pinned_kept :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_hit |=> valid[$past(
      lookup_entry
  )] && pinned[$past(
      lookup_entry
  )]);

  a_release_pinned :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> pinned[release_entry]);

  a_one_write_per_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_start |-> (older[issue_entry] & valid & ~responded) == '0);
`endif

endmodule
