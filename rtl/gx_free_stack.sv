// Free-frame stack of one tier

module gx_free_stack
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter int unsigned LIST = 0,
    parameter int unsigned LIST_W = 2,
    parameter int unsigned LINE_W = 27,
    parameter int unsigned TAG_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic init,
    input logic [GX_COUNT_W-1:0] bump_start,
    input logic [GX_COUNT_W-1:0] bump_span,
    input logic stop,

    // Frames coming back
    input  logic                  push_valid,
    input  logic [GX_FRAME_W-1:0] push_frame,
    output logic                  push_room,

    // Frame offered to the migration engine
    output logic                  pop_valid,
    input  logic                  pop_ready,
    output logic [GX_FRAME_W-1:0] pop_frame,

    // Line port
    output logic                 spill_valid,
    input  logic                 spill_ready,
    output logic [   LINE_W-1:0] spill_line,
    output logic [GX_DATA_W-1:0] spill_data,
    output logic                 fill_valid,
    input  logic                 fill_ready,
    output logic [   LINE_W-1:0] fill_line,
    output logic [    TAG_W-1:0] fill_tag,

    input logic [CFG.near_chans:0]                lane_valid,
    input logic [CFG.near_chans:0][   LIST_W-1:0] lane_list,
    input logic [CFG.near_chans:0]                lane_error,
    input logic [CFG.near_chans:0][GX_DATA_W-1:0] lane_data,

    output logic [GX_COUNT_W-1:0] free_count
);

  localparam int unsigned TOP = CFG.stack_top;
  localparam int unsigned LANES = CFG.near_chans + 1;
  localparam int unsigned LINE = GX_DATA_W / 32;
  localparam int unsigned INDEX_W = $clog2(TOP);
  localparam int unsigned DEPTH_W = $clog2(TOP + 1);
  localparam int unsigned SUM_W = DEPTH_W + 2;
  localparam int unsigned SLOTS = (TOP >= LINE) ? TOP / LINE : 1;
  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned FILL_MARK = LINE;
  localparam int unsigned SPILL_MARK = 2 * LINE + LINE / 2;

  // Room is kept for one returned frame per migration slot, because a
  // return can never be refused.
  localparam int unsigned RELEASE_LIMIT = (TOP > CFG.slots) ? TOP - CFG.slots : 1;
  // Keep every frame on chip at the proof size only. The configuration check
  // refuses every top that does not spill.
  localparam bit SPILL = (TOP % LINE == 0) && (RELEASE_LIMIT > SPILL_MARK);

  if (TOP < 2 || (TOP & (TOP - 1)) != 0) begin : g_top_check
    $error("gx_free_stack: stack_top must be a power of two");
  end

  logic [GX_FRAME_W-1:0] entry[TOP];
  logic [TOP-1:0] entry_valid;
  logic [INDEX_W-1:0] base;
  logic [INDEX_W-1:0] top;
  logic [DEPTH_W-1:0] depth;
  logic [LINE_W-1:0] memory_lines;
  logic [LINE_W-1:0] memory_last;
  logic fill_pending;
  logic [GX_COUNT_W-1:0] bump_next;
  logic [GX_COUNT_W-1:0] bump_left;
  logic offer_valid;
  logic [GX_FRAME_W-1:0] offer_frame;

  logic [INDEX_W-1:0] top_index;
  logic [SLOT_W-1:0] base_slot;
  logic [SLOT_W-1:0] reserve_slot;
  logic stack_ready;
  logic memory_empty;
  logic offer_open;
  logic take_stack;
  logic take_bump;
  logic pop_fire;
  logic push_write;
  logic [INDEX_W-1:0] push_index;
  logic spill_fire;
  logic fill_fire;
  logic [LANES-1:0] lane_mine;
  logic land;
  logic land_fail;
  logic [GX_DATA_W-1:0] land_data;
  logic [SUM_W-1:0] depth_sum;
  logic [TOP-1:0] entry_write;
  logic [GX_FRAME_W-1:0] entry_next[TOP];

  assign top_index = top - INDEX_W'(1);
  assign base_slot = SLOT_W'(32'(base) >> $clog2(LINE));
  assign reserve_slot = base_slot - SLOT_W'(1);

  // Offer the top of the stack, or a frame never used
  assign stack_ready = depth != '0 && entry_valid[top_index];
  assign memory_empty = memory_lines == '0 && !fill_pending;
  assign offer_open = !offer_valid || pop_ready;
  assign take_stack = offer_open && !stop && stack_ready;
  assign take_bump = offer_open && !stop && depth == '0 && memory_empty && bump_left != '0;
  assign pop_fire = offer_valid && pop_ready;
  assign pop_valid = offer_valid;
  assign pop_frame = offer_frame;

  // Push onto the slot the offer leaves
  assign push_write = push_valid && !init;
  assign push_index = take_stack ? top_index : top;
  assign push_room = 32'(depth) < RELEASE_LIMIT;

  // Spill the bottom line, fill one back under it
  assign spill_valid = SPILL && 32'(depth) >= SPILL_MARK && !fill_pending;
  assign fill_valid = SPILL && 32'(depth) < FILL_MARK && memory_lines != '0 && !fill_pending;
  assign spill_line = memory_lines;
  assign fill_line = memory_last;
  assign fill_tag = '0;
  assign spill_fire = spill_valid && spill_ready;
  assign fill_fire = fill_valid && fill_ready;

  always_comb begin
    spill_data = '0;
    for (int i = 0; i < TOP; i++) begin
      if (SPILL && (i / LINE) == 32'(base_slot)) begin
        spill_data[(i%LINE)*32+:32] = 32'(entry[i]);
      end
    end
  end

  // Take the line that comes back
  always_comb begin
    land = 1'b0;
    land_fail = 1'b0;
    land_data = '0;
    for (int l = 0; l < LANES; l++) begin
      lane_mine[l] = lane_valid[l] && lane_list[l] == LIST_W'(LIST);
      if (lane_mine[l]) begin
        land = 1'b1;
        land_fail = lane_error[l];
        land_data = lane_data[l];
      end
    end
  end

  // A failed fill drops its reserved line, which is always the bottom one.
  assign depth_sum = SUM_W'(depth) + SUM_W'(push_write) - SUM_W'(take_stack) +
      (fill_fire ? SUM_W'(LINE) : '0) - (spill_fire ? SUM_W'(LINE) : '0) -
      (land && land_fail ? SUM_W'(LINE) : '0);

  // Write entries
  always_comb begin
    for (int i = 0; i < TOP; i++) begin
      entry_write[i] = push_write && push_index == INDEX_W'(i);
      entry_next[i]  = push_frame;
      if (SPILL && land && !land_fail && (i / LINE) == 32'(base_slot)) begin
        entry_write[i] = 1'b1;
        entry_next[i]  = land_data[(i%LINE)*32+:GX_FRAME_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < TOP; i++) begin
      if (entry_write[i]) begin
        entry[i] <= entry_next[i];
      end
    end
  end

  // Track valid entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else if (init) begin
      entry_valid <= '0;
    end else begin
      for (int i = 0; i < TOP; i++) begin
        if (SPILL && fill_fire && (i / LINE) == 32'(reserve_slot)) begin
          entry_valid[i] <= 1'b0;
        end
        if (entry_write[i]) begin
          entry_valid[i] <= 1'b1;
        end
      end
    end
  end

  // Move the pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base <= '0;
      top <= '0;
      depth <= '0;
      memory_lines <= '0;
      memory_last <= '0;
      fill_pending <= 1'b0;
      bump_next <= '0;
      bump_left <= '0;
      offer_valid <= 1'b0;
      offer_frame <= '0;
      free_count <= '0;
    end else if (init) begin
      base <= '0;
      top <= '0;
      depth <= '0;
      memory_lines <= '0;
      memory_last <= '0;
      fill_pending <= 1'b0;
      bump_next <= bump_start;
      bump_left <= bump_span;
      offer_valid <= 1'b0;
      free_count <= bump_span;
    end else begin
      top   <= top + INDEX_W'(push_write) - INDEX_W'(take_stack);
      depth <= DEPTH_W'(depth_sum);

      // Keep the index of the last line in memory in a register of its own
      // to keep the decrement off the fill request path.
      if (spill_fire) begin
        base <= base + INDEX_W'(LINE);
        memory_lines <= memory_lines + LINE_W'(1);
        memory_last <= memory_lines;
      end else if (fill_fire) begin
        base <= base - INDEX_W'(LINE);
        memory_lines <= memory_lines - LINE_W'(1);
        memory_last <= memory_last - LINE_W'(1);
      end else if (land && land_fail) begin
        base <= base + INDEX_W'(LINE);
      end

      if (fill_fire) begin
        fill_pending <= 1'b1;
      end else if (land) begin
        fill_pending <= 1'b0;
      end

      if (take_stack) begin
        offer_valid <= 1'b1;
        offer_frame <= entry[top_index];
      end else if (take_bump) begin
        offer_valid <= 1'b1;
        offer_frame <= bump_next[GX_FRAME_W-1:0];
        bump_next   <= bump_next + GX_COUNT_W'(1);
        bump_left   <= bump_left - GX_COUNT_W'(1);
      end else if (pop_fire) begin
        offer_valid <= 1'b0;
      end

      free_count <= free_count + GX_COUNT_W'(push_write) - GX_COUNT_W'(pop_fire) -
          (land && land_fail ? GX_COUNT_W'(LINE) : '0);
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !init |-> 32'(depth_sum) <= TOP);

  a_offer_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid && !pop_ready && !init |=> pop_valid && $stable(
      pop_frame
  ));

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) pop_fire |-> free_count != '0);

  a_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_mine));

  a_land_expected :
  assert property (@(posedge clk) disable iff (!rst_n) land |-> fill_pending);

  a_spill_or_fill :
  assert property (@(posedge clk) disable iff (!rst_n) !(spill_valid && fill_valid));

  a_memory_lines :
  assert property (@(posedge clk) disable iff (!rst_n) spill_fire |-> memory_lines != '1);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {push_valid, pop_ready, init, stop}
  ));
`endif

endmodule
