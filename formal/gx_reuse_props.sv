// Channel check that no frame is reused under a request, for simulation

module gx_reuse_props
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    parameter bit NEAR = 1'b1,
    parameter int unsigned CHAN = 0
) (
    input logic     clk,
    input logic     rst_n,
    input gx_regs_t regs,

    // Translated halves appended to the sub-queues
    input logic     [CFG.banks-1:0] xq_valid,
    input gx_xreq_t [CFG.banks-1:0] xq,

    // Host trackers taken and completed
    input logic                             read_issue,
    input logic                             write_done,
    input logic                             write_drop,
    input logic [gx_log2(CFG.trackers)-1:0] read_tracker,
    input logic [gx_log2(CFG.trackers)-1:0] write_tracker,
    input logic [           GX_CADDR_W-1:0] read_caddr,
    input logic [           GX_CADDR_W-1:0] write_caddr,
    input logic                             r_done,
    input logic [gx_log2(CFG.trackers)-1:0] r_id,
    input logic                             b_done,
    input logic [gx_log2(CFG.trackers)-1:0] b_id,

    // Migrations
    input gx_slot_view_t [CFG.slots-1:0] slot_view
);

`ifndef SYNTHESIS
  localparam int unsigned TIER_CHANS = NEAR ? CFG.near_chans : CFG.far_chans;
  localparam int unsigned TIER_INDEX = NEAR ? CHAN : CHAN - CFG.near_chans;
  localparam int unsigned CPAGE_SHIFT = (TIER_CHANS > 1) ? $clog2(TIER_CHANS) : 0;

  typedef logic [GX_CPAGE_W-1:0] cpage_t;

  // Halves in flight per channel page, and the page of each busy tracker
  int unsigned in_flight[cpage_t];
  cpage_t tracker_page[int unsigned];
  logic [CFG.slots-1:0] active_seen;
  logic [CFG.slots-1:0] reused_busy;
  logic [CFG.slots-1:0] reused_here;

  function automatic cpage_t page_of(logic [GX_CADDR_W-1:0] caddr);
    return caddr[GX_CADDR_W-1:GX_LINE_W];
  endfunction

  function automatic void finish(cpage_t page);
    if (in_flight.exists(page) && in_flight[page] != 0) begin
      in_flight[page]--;
    end
  endfunction

  // Count halves from their append to their completion
  // A read completes with its R beat, a write with its B, and a dropped half
  // when it takes its tracker.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight.delete();
      tracker_page.delete();
    end else begin
      for (int b = 0; b < CFG.banks; b++) begin
        if (xq_valid[b] && xq[b].kind != GX_XQ_TOKEN) begin
          in_flight[page_of(xq[b].caddr)]++;
        end
      end
      if (read_issue) begin
        tracker_page[read_tracker] = page_of(read_caddr);
      end
      if (write_done && !write_drop) begin
        tracker_page[write_tracker] = page_of(write_caddr);
      end
      if (write_done && write_drop) begin
        finish(page_of(write_caddr));
      end
      if (r_done && tracker_page.exists(r_id)) begin
        finish(tracker_page[r_id]);
      end
      if (b_done && tracker_page.exists(b_id)) begin
        finish(tracker_page[b_id]);
      end
    end
  end

  // Look at each migration as its destination becomes visible
  // A request can reach the destination only after the slot is active, so
  // any half then in flight to its page was translated for an earlier owner.
  always_comb begin
    for (int s = 0; s < CFG.slots; s++) begin
      logic [GX_FRAME_W-1:0] frame;
      cpage_t page;
      frame = slot_view[s].dst_frame;
      page = cpage_t'(frame >> CPAGE_SHIFT)
          + ((slot_view[s].dst_tier == GX_TIER_NEAR) ? regs.near_base : regs.far_base);
      reused_here[s] = slot_view[s].active && !active_seen[s]
          && ((slot_view[s].dst_tier == GX_TIER_NEAR) == NEAR)
          && (32'(frame) % TIER_CHANS) == TIER_INDEX;
      reused_busy[s] = reused_here[s] && in_flight.exists(page) && in_flight[page] != 0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_seen <= '0;
    end else begin
      for (int s = 0; s < CFG.slots; s++) begin
        active_seen[s] <= slot_view[s].active;
      end
    end
  end

  // Count the frames checked
  int unsigned reuses_checked;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      reuses_checked += 32'($countones(reused_here));
    end
  end

  final begin
    $display("gx_reuse_props: channel %0d checked %0d destination frames", CHAN, reuses_checked);
  end

  for (genvar s = 0; s < CFG.slots; s++) begin : g_slot
    a_frame_reused_drained :
    assert property (@(posedge clk) disable iff (!rst_n) reused_here[s] |-> !reused_busy[s]);

    c_frame_reused :
    cover property (@(posedge clk) disable iff (!rst_n) reused_here[s]);
  end
`endif

endmodule
