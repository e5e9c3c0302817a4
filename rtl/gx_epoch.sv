// Epoch and reclamation manager

module gx_epoch
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    input gx_regs_t regs,

    // Epoch ring
    output logic [GX_EPOCH_W-1:0] epoch_current,
    input logic [CFG.banks-1:0][1:0] epoch_add,
    input logic [CFG.near_chans+CFG.far_chans-1:0][GX_EPOCHS-1:0][1:0] epoch_done,
    output logic epoch_advance,

    // Free frames, one stack per tier
    output logic      [1:0]                 frame_pop_valid,
    input  logic      [1:0]                 frame_pop_ready,
    output logic      [1:0][GX_FRAME_W-1:0] frame_pop,
    input  logic                            frame_return_valid,
    input  gx_frame_t                       frame_return,
    input  logic                            dfree_valid,
    input  gx_frame_t                       dfree,

    // Near channel class ports
    output logic     [CFG.near_chans-1:0] creq_valid,
    input  logic     [CFG.near_chans-1:0] creq_ready,
    output gx_creq_t [CFG.near_chans-1:0] creq,
    input  logic     [CFG.near_chans-1:0] cres_valid,
    input  gx_cres_t [CFG.near_chans-1:0] cres,

    // Control and status
    input  logic                       init_start,
    output logic      [GX_COUNT_W-1:0] free_near,
    output logic      [GX_COUNT_W-1:0] free_far,
    output logic      [GX_COUNT_W-1:0] dfq_count,
    output logic                       fatal_set,
    output logic                       fault_valid,
    output gx_fault_t                  fault,
    output logic      [CFG.near_chans:0] fault_lost
);

  localparam int unsigned NN = CFG.near_chans;
  localparam int unsigned NC = CFG.near_chans + CFG.far_chans;

  // Every request half in flight holds a sub-queue credit or a tracker. A
  // bank may give one credit per host beyond the sub-queue depth.
  localparam int unsigned IN_FLIGHT_MAX = CFG.banks * CFG.hosts * (CFG.xq_depth + 1) + NC * CFG.trackers;
  localparam int unsigned COUNTER_W = $clog2(IN_FLIGHT_MAX + 1);
  localparam int unsigned COUNTER_SUM_W = COUNTER_W + 1;
  localparam int unsigned ADD_W = $clog2(2 * CFG.banks + 1);
  localparam int unsigned DONE_W = $clog2(3 * NC + 1);
  localparam int unsigned PERIOD_MIN_LOG2 = 12;
  localparam int unsigned PERIOD_MAX_LOG2 = 26;
  localparam int unsigned TIMER_W = PERIOD_MAX_LOG2 + 1;

  localparam int unsigned LISTS = 3;
  localparam int unsigned LIST_W = 2;
  localparam int unsigned NEAR_LIST = 0;
  localparam int unsigned FAR_LIST = 1;
  localparam int unsigned DFQ_LIST = 2;
  localparam int unsigned LINE_W = 27;
  localparam int unsigned DFQ_LINES = (CFG.dfq_top / 16 > 2) ? CFG.dfq_top / 16 : 2;
  localparam int unsigned TAG_W = $clog2(DFQ_LINES);
  localparam int unsigned LIST_WRITES = 4;
  localparam int unsigned LIST_READS = 2 + DFQ_LINES;

  // Epoch ring state
  logic [GX_EPOCHS-1:0][COUNTER_W-1:0] in_flight;
  logic [GX_EPOCHS-1:0][COUNTER_SUM_W-1:0] in_flight_sum;
  logic [GX_EPOCHS-1:0][DONE_W-1:0] done_sum;
  logic [GX_EPOCHS-1:0][DONE_W-1:0] done_sum_next;
  logic [ADD_W-1:0] add_sum;
  logic [GX_EPOCHS-1:0] drained;
  logic [GX_EPOCHS-1:0] releasable;
  logic [GX_EPOCH_W-1:0] epoch_next;
  logic [TIMER_W-1:0] timer;
  logic [TIMER_W-1:0] period_mask;
  logic [TIMER_W-1:0] period_mask_next;
  logic expired;
  logic advance;

  // Reclamation state
  logic [GX_COUNT_W-1:0] near_span;
  logic [GX_COUNT_W-1:0] far_start;
  logic [GX_COUNT_W-1:0] far_span;
  logic [LINE_W-1:0] ring_lines;
  logic list_failed;
  logic release_head;
  logic dfq_head_valid;
  logic [GX_EPOCH_W-1:0] dfq_head_epoch;
  gx_frame_t dfq_head_frame;
  logic [1:0] stack_push;
  logic [1:0][GX_FRAME_W-1:0] stack_frame;
  logic [1:0] stack_room;
  logic [1:0] return_to;

  // Line port wiring
  logic [LISTS-1:0][GX_CPAGE_W-1:0] region_base;
  logic [LISTS-1:0] spill_valid;
  logic [LISTS-1:0] spill_ready;
  logic [LISTS-1:0][LINE_W-1:0] spill_line;
  logic [LISTS-1:0][GX_DATA_W-1:0] spill_data;
  logic [LISTS-1:0] fill_valid;
  logic [LISTS-1:0] fill_ready;
  logic [LISTS-1:0][LINE_W-1:0] fill_line;
  logic [LISTS-1:0][TAG_W-1:0] fill_tag;
  logic [NN:0] lane_valid;
  logic [NN:0][LIST_W-1:0] lane_list;
  logic [NN:0][TAG_W-1:0] lane_tag;
  logic [NN:0] lane_error;
  logic [NN:0][GX_DATA_W-1:0] lane_data;
  logic list_error;
  logic list_error_write;
  logic [LIST_W-1:0] list_error_list;
  logic [GX_CADDR_W-1:0] list_error_caddr;
  logic [NN-1:0] list_error_dropped;
  logic dfq_overflow;

  // Sum the halves appended and completed
  always_comb begin
    add_sum = '0;
    for (int b = 0; b < CFG.banks; b++) begin
      add_sum += ADD_W'(epoch_add[b]);
    end
    for (int e = 0; e < GX_EPOCHS; e++) begin
      done_sum_next[e] = '0;
      for (int c = 0; c < NC; c++) begin
        done_sum_next[e] += DONE_W'(epoch_done[c][e]);
      end
    end
  end

  // Count the ring
  // Completions are applied a cycle late, which can only hold an advance or
  // a release back. Appends count at once, because the epoch they were
  // tagged with may stop being current at the next edge.
  always_comb begin
    for (int e = 0; e < GX_EPOCHS; e++) begin
      in_flight_sum[e] = COUNTER_SUM_W'(in_flight[e]) - COUNTER_SUM_W'(done_sum[e]) +
          ((epoch_current == GX_EPOCH_W'(e)) ? COUNTER_SUM_W'(add_sum) : '0);
      drained[e] = in_flight[e] == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
      done_sum  <= '0;
    end else begin
      for (int e = 0; e < GX_EPOCHS; e++) begin
        in_flight[e] <= COUNTER_W'(in_flight_sum[e]);
      end
      done_sum <= done_sum_next;
    end
  end

  // Derive the period from the register
  always_comb begin
    logic [4:0] period_log2;
    period_log2 = regs.epoch_period_log2;
    if (period_log2 < 5'(PERIOD_MIN_LOG2)) begin
      period_log2 = 5'(PERIOD_MIN_LOG2);
    end else if (period_log2 > 5'(PERIOD_MAX_LOG2)) begin
      period_log2 = 5'(PERIOD_MAX_LOG2);
    end
    for (int i = 0; i < TIMER_W; i++) begin
      period_mask_next[i] = 5'(i) >= period_log2;
    end
  end

  // Time the epoch
  // The timer restarts at one, so the advance comes exactly a period after
  // the previous one when nothing holds it back.
  assign expired = (timer & period_mask) != '0;
  assign epoch_next = epoch_current + GX_EPOCH_W'(1);
  assign advance = expired && drained[epoch_next];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_mask <= {1'b1, {TIMER_W - 1{1'b0}}};
      timer <= TIMER_W'(1);
      epoch_current <= '0;
      epoch_advance <= 1'b0;
    end else begin
      period_mask   <= period_mask_next;
      epoch_advance <= advance;
      if (advance) begin
        timer <= TIMER_W'(1);
        epoch_current <= epoch_next;
      end else if (!expired) begin
        timer <= timer + TIMER_W'(1);
      end
    end
  end

  // Find the epochs whose frames may be released
  // An entry of epoch x is released once x is past and x and every older
  // epoch still in the ring have drained. An entry that waited through four
  // advances looks younger than it is, which only delays it.
  always_comb begin
    for (int x = 0; x < GX_EPOCHS; x++) begin
      logic [GX_EPOCH_W-1:0] distance;
      distance = GX_EPOCH_W'(x) - epoch_current;
      releasable[x] = distance != '0;
      for (int k = 1; k < GX_EPOCHS; k++) begin
        if (k <= 32'(distance) && !drained[GX_EPOCH_W'(32'(epoch_current)+k)]) begin
          releasable[x] = 1'b0;
        end
      end
    end
  end

  // Release the head of the queue
  // A return to the same tier takes the stack in that cycle, so the release
  // waits one cycle.
  always_comb begin
    for (int t = 0; t < 2; t++) begin
      return_to[t] = frame_return_valid && frame_return.tier == gx_tier_e'(t);
    end
  end

  assign release_head = dfq_head_valid && releasable[dfq_head_epoch] &&
      stack_room[dfq_head_frame.tier] && !return_to[dfq_head_frame.tier] && !init_start;

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      stack_push[t]  = return_to[t] || (release_head && dfq_head_frame.tier == gx_tier_e'(t));
      stack_frame[t] = return_to[t] ? frame_return.frame : dfq_head_frame.frame;
    end
  end

  // Leave the fields of other units
  logic unused_regs;
  assign unused_regs = ^{regs.host, regs.enable, regs.table_base, regs.near_base, regs.far_base,
                         regs.class_share, regs.credit_timeout, regs.scan_interval,
                         regs.sample_log2, regs.promote_enable, regs.swap_enable};

  // Register the init values
  // Frame counts are registered a cycle ahead of init_start. Register writes
  // take two APB cycles, so they have settled by then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_span  <= '0;
      far_start  <= '0;
      far_span   <= '0;
      ring_lines <= '0;
    end else begin
      near_span <= regs.near_frames;
      far_start <= regs.pool_pages;
      far_span <= (regs.far_frames > regs.pool_pages) ? regs.far_frames - regs.pool_pages : '0;
      ring_lines <= LINE_W'(((GX_COUNT_W + 1)'(regs.near_frames) +
          (GX_COUNT_W + 1)'(regs.far_frames) + (GX_COUNT_W + 1)'(15)) >> 4);
    end
  end

  // Stop offering frames after a list fault
  // A failed line write can leave stale frame numbers in memory, so no frame
  // read back afterwards can be trusted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_failed <= 1'b0;
    end else if (fatal_set) begin
      list_failed <= 1'b1;
    end
  end

  // Near stack
  gx_free_stack #(
      .CFG(CFG),
      .LIST(NEAR_LIST),
      .LIST_W(LIST_W),
      .LINE_W(LINE_W),
      .TAG_W(TAG_W)
  ) u_near_stack (
      .clk(clk),
      .rst_n(rst_n),
      .init(init_start),
      .bump_start('0),
      .bump_span(near_span),
      .stop(list_failed),
      .push_valid(stack_push[GX_TIER_NEAR]),
      .push_frame(stack_frame[GX_TIER_NEAR]),
      .push_room(stack_room[GX_TIER_NEAR]),
      .pop_valid(frame_pop_valid[GX_TIER_NEAR]),
      .pop_ready(frame_pop_ready[GX_TIER_NEAR]),
      .pop_frame(frame_pop[GX_TIER_NEAR]),
      .spill_valid(spill_valid[NEAR_LIST]),
      .spill_ready(spill_ready[NEAR_LIST]),
      .spill_line(spill_line[NEAR_LIST]),
      .spill_data(spill_data[NEAR_LIST]),
      .fill_valid(fill_valid[NEAR_LIST]),
      .fill_ready(fill_ready[NEAR_LIST]),
      .fill_line(fill_line[NEAR_LIST]),
      .fill_tag(fill_tag[NEAR_LIST]),
      .lane_valid(lane_valid),
      .lane_list(lane_list),
      .lane_error(lane_error),
      .lane_data(lane_data),
      .free_count(free_near)
  );

  // Far stack
  gx_free_stack #(
      .CFG(CFG),
      .LIST(FAR_LIST),
      .LIST_W(LIST_W),
      .LINE_W(LINE_W),
      .TAG_W(TAG_W)
  ) u_far_stack (
      .clk(clk),
      .rst_n(rst_n),
      .init(init_start),
      .bump_start(far_start),
      .bump_span(far_span),
      .stop(list_failed),
      .push_valid(stack_push[GX_TIER_FAR]),
      .push_frame(stack_frame[GX_TIER_FAR]),
      .push_room(stack_room[GX_TIER_FAR]),
      .pop_valid(frame_pop_valid[GX_TIER_FAR]),
      .pop_ready(frame_pop_ready[GX_TIER_FAR]),
      .pop_frame(frame_pop[GX_TIER_FAR]),
      .spill_valid(spill_valid[FAR_LIST]),
      .spill_ready(spill_ready[FAR_LIST]),
      .spill_line(spill_line[FAR_LIST]),
      .spill_data(spill_data[FAR_LIST]),
      .fill_valid(fill_valid[FAR_LIST]),
      .fill_ready(fill_ready[FAR_LIST]),
      .fill_line(fill_line[FAR_LIST]),
      .fill_tag(fill_tag[FAR_LIST]),
      .lane_valid(lane_valid),
      .lane_list(lane_list),
      .lane_error(lane_error),
      .lane_data(lane_data),
      .free_count(free_far)
  );

  // Deferred-free queue
  gx_dfq #(
      .CFG(CFG),
      .LIST(DFQ_LIST),
      .LIST_W(LIST_W),
      .LINE_W(LINE_W),
      .TAG_W(TAG_W)
  ) u_dfq (
      .clk(clk),
      .rst_n(rst_n),
      .init(init_start),
      .ring_lines_init(ring_lines),
      .push_valid(dfree_valid),
      .push_epoch(epoch_current),
      .push_frame(dfree),
      .head_valid(dfq_head_valid),
      .head_epoch(dfq_head_epoch),
      .head_frame(dfq_head_frame),
      .head_pop(release_head),
      .spill_valid(spill_valid[DFQ_LIST]),
      .spill_ready(spill_ready[DFQ_LIST]),
      .spill_line(spill_line[DFQ_LIST]),
      .spill_data(spill_data[DFQ_LIST]),
      .fill_valid(fill_valid[DFQ_LIST]),
      .fill_ready(fill_ready[DFQ_LIST]),
      .fill_line(fill_line[DFQ_LIST]),
      .fill_tag(fill_tag[DFQ_LIST]),
      .lane_valid(lane_valid),
      .lane_list(lane_list),
      .lane_tag(lane_tag),
      .lane_error(lane_error),
      .lane_data(lane_data),
      .count(dfq_count),
      .overflow(dfq_overflow)
  );

  // Line port to near memory
  assign region_base[NEAR_LIST] = regs.near_stack_base;
  assign region_base[FAR_LIST]  = regs.far_stack_base;
  assign region_base[DFQ_LIST]  = regs.dfq_base;

  gx_list_port #(
      .CFG(CFG),
      .LISTS(LISTS),
      .LIST_W(LIST_W),
      .LINE_W(LINE_W),
      .TAG_W(TAG_W),
      .WRITES(LIST_WRITES),
      .READS(LIST_READS)
  ) u_list_port (
      .clk(clk),
      .rst_n(rst_n),
      .init(init_start),
      .region_base(region_base),
      .spill_valid(spill_valid),
      .spill_ready(spill_ready),
      .spill_line(spill_line),
      .spill_data(spill_data),
      .fill_valid(fill_valid),
      .fill_ready(fill_ready),
      .fill_line(fill_line),
      .fill_tag(fill_tag),
      .lane_valid(lane_valid),
      .lane_list(lane_list),
      .lane_tag(lane_tag),
      .lane_error(lane_error),
      .lane_data(lane_data),
      .creq_valid(creq_valid),
      .creq_ready(creq_ready),
      .creq(creq),
      .cres_valid(cres_valid),
      .cres(cres),
      .error_valid(list_error),
      .error_write(list_error_write),
      .error_list(list_error_list),
      .error_caddr(list_error_caddr),
      .error_dropped(list_error_dropped)
  );

  // Report list faults
  // A failed response wins over a queue overflow in the same cycle, and the
  // overflow is then counted as lost, as are the failed responses of other
  // channels in that cycle. The tag carries the list in bits 1:0, a write in
  // bit 2 and an overflow in bit 3.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_set <= 1'b0;
      fault_valid <= 1'b0;
      fault <= '0;
      fault_lost <= '0;
    end else begin
      fault_lost  <= {list_error && dfq_overflow, list_error_dropped};
      fatal_set   <= list_error || dfq_overflow;
      fault_valid <= list_error || dfq_overflow;
      fault.code  <= GX_FAULT_LIST;
      fault.host  <= '0;
      if (list_error) begin
        fault.tag  <= GX_TAG_W'({1'b0, list_error_write, list_error_list});
        fault.info <= {list_error_caddr, {GX_LINE_OFFSET_W{1'b0}}};
      end else begin
        fault.tag  <= GX_TAG_W'({1'b1, 1'b0, LIST_W'(DFQ_LIST)});
        fault.info <= '0;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar e = 0; e < GX_EPOCHS; e++) begin : g_ring_checks
    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) !in_flight_sum[e][COUNTER_SUM_W-1]);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(in_flight_sum[e]) <= IN_FLIGHT_MAX);
  end

  a_add_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(add_sum) <= 2 * CFG.banks);

  a_advance_drained :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> in_flight[epoch_next] == '0);

  a_advance_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_advance |-> $changed(epoch_current));

  a_release_past :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_head |-> dfq_head_epoch != epoch_current);

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {epoch_add, epoch_done, frame_return_valid, dfree_valid, init_start, frame_pop_ready}
  ));
`endif

endmodule
