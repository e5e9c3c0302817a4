// Deferred-free queue

module gx_dfq
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter int unsigned LIST = 2,
    parameter int unsigned LIST_W = 2,
    parameter int unsigned LINE_W = 27,
    parameter int unsigned TAG_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic init,
    input logic [LINE_W-1:0] ring_lines_init,

    // Frames freed by the migration engine
    input logic                       push_valid,
    input logic      [GX_EPOCH_W-1:0] push_epoch,
    input gx_frame_t                  push_frame,

    // Oldest entry
    output logic                       head_valid,
    output logic      [GX_EPOCH_W-1:0] head_epoch,
    output gx_frame_t                  head_frame,
    input  logic                       head_pop,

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
    input logic [CFG.near_chans:0][    TAG_W-1:0] lane_tag,
    input logic [CFG.near_chans:0]                lane_error,
    input logic [CFG.near_chans:0][GX_DATA_W-1:0] lane_data,

    output logic [GX_COUNT_W-1:0] count,
    output logic                  overflow
);

  localparam int unsigned TOP = CFG.dfq_top;
  localparam int unsigned LANES = CFG.near_chans + 1;
  localparam int unsigned LINE = GX_DATA_W / 32;
  localparam int unsigned LINE_INDEX_W = $clog2(LINE);
  localparam int unsigned INDEX_W = $clog2(TOP);
  localparam int unsigned USED_W = $clog2(TOP + 1);
  localparam int unsigned SUM_W = USED_W + 2;
  // Keep every entry on chip at the proof size only. The configuration check
  // refuses every top that does not spill.
  localparam bit SPILL = (TOP >= 2 * LINE) && (TOP % LINE == 0);
  localparam int unsigned HEAD_LINES = SPILL ? TOP / LINE : 1;
  localparam int unsigned PENDING_W = $clog2(HEAD_LINES + 1);
  localparam int unsigned ASSEMBLY_W = $clog2(LINE + 1);

  if (TOP < 2 || (TOP & (TOP - 1)) != 0) begin : g_top_check
    $error("gx_dfq: dfq_top must be a power of two");
  end
  if (SPILL && (1 << TAG_W) < HEAD_LINES) begin : g_tag_check
    $error("gx_dfq: TAG_W too narrow for the head lines");
  end

  // Entry layout of a list line
  typedef struct packed {
    logic [GX_EPOCH_W-1:0] epoch;
    gx_tier_e tier;
    logic [GX_FRAME_W-1:0] frame;
  } dfq_entry_t;

  // Tail buffer
  dfq_entry_t tail_entry[TOP];
  logic [INDEX_W-1:0] tail_write;
  logic [INDEX_W-1:0] tail_read;
  logic [USED_W-1:0] tail_count;

  // Line being assembled for memory
  dfq_entry_t [LINE-1:0] assembly;
  logic [ASSEMBLY_W-1:0] assembly_count;

  // Head buffer
  dfq_entry_t head_entry[TOP];
  logic [TOP-1:0] head_full;
  logic [TOP-1:0] head_bubble;
  logic [INDEX_W-1:0] head_write;
  logic [INDEX_W-1:0] head_read;
  logic [USED_W-1:0] head_used;
  logic [HEAD_LINES-1:0] line_pending;

  // Lines in near memory
  logic [LINE_W-1:0] ring_lines;
  logic [LINE_W-1:0] ring_spare;
  logic [LINE_W-1:0] write_line;
  logic [LINE_W-1:0] read_line;
  logic [LINE_W-1:0] memory_lines;
  logic [LINE_W-1:0] ring_used;
  logic [PENDING_W-1:0] fills_pending;

  dfq_entry_t push_entry;
  dfq_entry_t tail_head;
  dfq_entry_t head_now;
  logic push_write;
  logic memory_busy;
  logic move_direct;
  logic assembly_start;
  logic assembly_take;
  logic tail_pop;
  logic ring_room;
  logic spill_fire;
  logic fill_fire;
  logic [LINE_INDEX_W-1:0] head_offset;
  logic [LINE_INDEX_W:0] pad;
  logic [USED_W:0] head_free;
  logic [INDEX_W-1:0] fill_start;
  logic [HEAD_LINES-1:0] fill_slot;
  logic [LANES-1:0] lane_mine;
  logic [HEAD_LINES-1:0] land;
  logic [HEAD_LINES-1:0] land_fail;
  logic [GX_DATA_W-1:0] land_data[HEAD_LINES];
  logic [PENDING_W-1:0] lands;
  logic [PENDING_W-1:0] land_fails;
  logic bubble_pop;
  logic head_take;
  logic [SUM_W-1:0] head_used_sum;

  assign push_entry = '{epoch: push_epoch, tier: push_frame.tier, frame: push_frame.frame};
  // Drop a free that finds the tail full
  // The frame leaks and the error is reported, which is safer than
  // overwriting an entry that is still queued.
  assign overflow = push_valid && !init && 32'(tail_count) == TOP && !tail_pop;
  assign push_write = push_valid && !init && !overflow;
  assign tail_head = tail_entry[tail_read];

  // Send the tail straight to the head while memory holds nothing older
  // Lines still being read back already own their head slots, so entries
  // appended behind them stay in order.
  assign memory_busy = memory_lines != '0 || assembly_count != '0;
  assign move_direct = tail_count != '0 && !memory_busy && 32'(head_used) < TOP;

  // Otherwise gather whole lines for memory
  assign assembly_start = SPILL && assembly_count == '0 && 32'(tail_count) >= LINE && !move_direct;
  assign assembly_take = assembly_start || (assembly_count != '0 && 32'(assembly_count) != LINE);
  assign tail_pop = move_direct || assembly_take;

  // Write a full line out
  // The spare lines in the ring cover reads that return out of order, so a
  // line is never rewritten while its read is outstanding.
  assign ring_room = ring_used < ring_spare;
  assign spill_valid = SPILL && 32'(assembly_count) == LINE && ring_room;
  assign spill_line = write_line;
  assign spill_data = assembly;
  assign spill_fire = spill_valid && spill_ready;

  // Read the oldest line back into an aligned head line
  // Entries left before the next line boundary are marked as bubbles, so
  // every fill lands on whole line slots and needs no rotation.
  assign head_offset = LINE_INDEX_W'(head_write);
  assign pad = (head_offset == '0) ? '0 : (LINE_INDEX_W + 1)'(LINE) - {1'b0, head_offset};
  assign head_free = (USED_W + 1)'(TOP) - {1'b0, head_used};
  assign fill_start = INDEX_W'(32'(head_write) + 32'(pad));
  assign fill_valid = SPILL && memory_lines != '0 && 32'(fills_pending) < HEAD_LINES &&
      32'(head_free) >= 32'(pad) + LINE;
  assign fill_line = read_line;
  assign fill_tag = TAG_W'(32'(fill_start) >> LINE_INDEX_W);
  assign fill_fire = fill_valid && fill_ready;

  always_comb begin
    for (int s = 0; s < HEAD_LINES; s++) begin
      fill_slot[s] = fill_fire && 32'(fill_tag) == s;
    end
  end

  // Take the lines that come back
  always_comb begin
    lands = '0;
    land_fails = '0;
    for (int l = 0; l < LANES; l++) begin
      lane_mine[l] = SPILL && lane_valid[l] && lane_list[l] == LIST_W'(LIST);
      lands += PENDING_W'(lane_mine[l]);
      land_fails += PENDING_W'(lane_mine[l] && lane_error[l]);
    end
    for (int s = 0; s < HEAD_LINES; s++) begin
      land[s] = 1'b0;
      land_fail[s] = 1'b0;
      land_data[s] = '0;
      for (int l = 0; l < LANES; l++) begin
        if (lane_mine[l] && 32'(lane_tag[l]) == s) begin
          land[s] = 1'b1;
          land_fail[s] = lane_error[l];
          land_data[s] = lane_data[l];
        end
      end
    end
  end

  // Pop the head, dropping bubbles on the way
  assign head_now = head_entry[head_read];
  assign head_valid = head_full[head_read] && !head_bubble[head_read];
  assign head_epoch = head_now.epoch;
  assign head_frame = '{tier: head_now.tier, frame: head_now.frame};
  assign bubble_pop = head_full[head_read] && head_bubble[head_read];
  assign head_take = bubble_pop || (head_valid && head_pop);

  assign head_used_sum = SUM_W'(head_used) + SUM_W'(move_direct) - SUM_W'(head_take) +
      (fill_fire ? SUM_W'(pad) + SUM_W'(LINE) : '0);

  // Store entries
  always_ff @(posedge clk) begin
    if (push_write) begin
      tail_entry[tail_write] <= push_entry;
    end
    if (assembly_take) begin
      assembly[LINE_INDEX_W'(assembly_count)] <= tail_head;
    end
    for (int i = 0; i < TOP; i++) begin
      if (move_direct && head_write == INDEX_W'(i)) begin
        head_entry[i] <= tail_head;
      end
      if (land[i/LINE] && !land_fail[i/LINE]) begin
        head_entry[i] <= land_data[i/LINE][(i%LINE)*32+:32];
      end
    end
  end

  // Mark head entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_full <= '0;
      head_bubble <= '0;
      line_pending <= '0;
    end else if (init) begin
      head_full <= '0;
      head_bubble <= '0;
      line_pending <= '0;
    end else begin
      for (int i = 0; i < TOP; i++) begin
        if (head_take && head_read == INDEX_W'(i)) begin
          head_full[i] <= 1'b0;
        end
        if (move_direct && head_write == INDEX_W'(i)) begin
          head_full[i]   <= 1'b1;
          head_bubble[i] <= 1'b0;
        end
        if (fill_fire && (i >> LINE_INDEX_W) == (32'(head_write) >> LINE_INDEX_W) &&
            pad != '0 && INDEX_W'(i) >= head_write) begin
          head_full[i]   <= 1'b1;
          head_bubble[i] <= 1'b1;
        end
        if (land[i/LINE]) begin
          head_full[i]   <= 1'b1;
          head_bubble[i] <= land_fail[i/LINE];
        end
      end
      line_pending <= (line_pending | fill_slot) & ~land;
    end
  end

  // Move the pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_write <= '0;
      tail_read <= '0;
      tail_count <= '0;
      assembly_count <= '0;
      head_write <= '0;
      head_read <= '0;
      head_used <= '0;
      ring_lines <= '0;
      ring_spare <= '0;
      write_line <= '0;
      read_line <= '0;
      memory_lines <= '0;
      ring_used <= '0;
      fills_pending <= '0;
      count <= '0;
    end else if (init) begin
      tail_write <= '0;
      tail_read <= '0;
      tail_count <= '0;
      assembly_count <= '0;
      head_write <= '0;
      head_read <= '0;
      head_used <= '0;
      ring_lines <= ring_lines_init;
      ring_spare <= (32'(ring_lines_init) > HEAD_LINES) ? ring_lines_init - LINE_W'(HEAD_LINES) : '0;
      write_line <= '0;
      read_line <= '0;
      memory_lines <= '0;
      ring_used <= '0;
      fills_pending <= '0;
      count <= '0;
    end else begin
      tail_write <= tail_write + INDEX_W'(push_write);
      tail_read  <= tail_read + INDEX_W'(tail_pop);
      tail_count <= tail_count + USED_W'(push_write) - USED_W'(tail_pop);

      if (spill_fire) begin
        assembly_count <= '0;
      end else if (assembly_take) begin
        assembly_count <= assembly_count + ASSEMBLY_W'(1);
      end

      head_read <= head_read + INDEX_W'(head_take);
      head_used <= USED_W'(head_used_sum);
      if (fill_fire) begin
        head_write <= fill_start + INDEX_W'(LINE);
      end else if (move_direct) begin
        head_write <= head_write + INDEX_W'(1);
      end

      if (spill_fire) begin
        write_line <= (write_line + LINE_W'(1) == ring_lines) ? '0 : write_line + LINE_W'(1);
      end
      if (fill_fire) begin
        read_line <= (read_line + LINE_W'(1) == ring_lines) ? '0 : read_line + LINE_W'(1);
      end
      memory_lines <= memory_lines + LINE_W'(spill_fire) - LINE_W'(fill_fire);
      ring_used <= ring_used + LINE_W'(spill_fire) - LINE_W'(lands);
      fills_pending <= fills_pending + PENDING_W'(fill_fire) - lands;

      count <= count + GX_COUNT_W'(push_write) - GX_COUNT_W'(head_valid && head_pop) -
          (GX_COUNT_W'(land_fails) << LINE_INDEX_W);
    end
  end

`ifndef SYNTHESIS
  a_tail_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(tail_count) <= TOP);

  a_head_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !init |-> 32'(head_used_sum) <= TOP);

  a_assembly_has_input :
  assert property (@(posedge clk) disable iff (!rst_n) assembly_take |-> tail_count != '0);

  a_land_expected :
  assert property (@(posedge clk) disable iff (!rst_n) (land & ~line_pending) == '0);

  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !init |-> ring_used <= ring_lines);

  a_pop_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid);

  a_count_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && head_pop |-> count != '0);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push_valid, head_pop, init}));
`endif

endmodule
