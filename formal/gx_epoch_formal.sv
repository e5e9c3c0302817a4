// Proof harness of deferred frees in the epoch and reclamation manager

module gx_epoch_formal
  import gx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free inputs
    input logic                          init_start,
    input logic     [          1:0]      add_count,
    input logic     [GX_EPOCHS-1:0][1:0] done_count,
    input logic                          take_watched,
    input logic                          release_valid,
    input logic                          release_deferred,
    input gx_tier_e                      release_tier,
    input logic     [          3:0]      release_frame
);

  localparam gx_cfg_t CFG = GX_CFG_FORMAL;
  localparam int unsigned POOL_PAGES = 8;
  localparam int unsigned NEAR_FRAMES = 4;
  // Halves in flight at once, well below what the ring counters hold
  localparam int unsigned IN_FLIGHT_MAX = 3;
  localparam int unsigned COUNT_W = $clog2(IN_FLIGHT_MAX + 1);
  localparam int unsigned TOTAL_W = COUNT_W + 2;

  typedef enum logic [1:0] {
    FRAME_FREE     = 2'd0,
    FRAME_USED     = 2'd1,
    FRAME_DEFERRED = 2'd2
  } frame_state_e;

  logic started = 1'b0;
  gx_regs_t regs;
  logic [GX_COUNT_W-1:0] far_frames;
  gx_frame_t watched;
  gx_frame_t release_value;

  // Unit ports
  logic [GX_EPOCH_W-1:0] epoch_current;
  logic epoch_advance;
  logic [1:0] frame_pop_valid;
  logic [1:0][GX_FRAME_W-1:0] frame_pop;
  logic frame_return_valid;
  logic dfree_valid;
  logic [CFG.near_chans-1:0] creq_valid;
  gx_creq_t [CFG.near_chans-1:0] creq;
  logic [GX_COUNT_W-1:0] free_near;
  logic [GX_COUNT_W-1:0] free_far;
  logic [GX_COUNT_W-1:0] dfq_count;
  logic fatal_set;
  logic fault_valid;
  gx_fault_t fault;
  logic [CFG.near_chans:0] fault_lost;

  // Environment state
  logic inited;
  frame_state_e state;
  logic touched;
  logic freed_busy;
  logic [GX_EPOCHS-1:0][COUNT_W-1:0] in_flight_watched;
  logic [TOTAL_W-1:0] watched_total;
  logic [CFG.near_chans+CFG.far_chans-1:0][GX_EPOCHS-1:0][1:0] epoch_done;
  logic release_watched;
  logic reclaim_watched;

  // Start in reset, once
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk) started ? rst_n : !rst_n);

  // Pick the watched frame and the far tier size
  // Neither register has a reset, so the proof starts them from every value.
  always_ff @(posedge clk) begin
    watched <= watched;
    far_frames <= far_frames;
  end

  m_far_frames :
  assume property (@(posedge clk) far_frames >= GX_COUNT_W'(POOL_PAGES)
      && far_frames <= GX_COUNT_W'(POOL_PAGES + 4));

  m_watched_exists :
  assume property (@(posedge clk) watched.tier == GX_TIER_NEAR ?
      watched.frame < GX_FRAME_W'(NEAR_FRAMES) : GX_COUNT_W'(watched.frame) < far_frames);

  // Program the pool
  always_comb begin
    regs = '0;
    regs.pool_pages = (GX_POOL_PAGE_W + 1)'(POOL_PAGES);
    regs.near_frames = GX_COUNT_W'(NEAR_FRAMES);
    regs.far_frames = far_frames;
    regs.epoch_period_log2 = 5'd12;
  end

  // Free frames below 16 only, which covers both tiers at this size
  assign release_value = '{tier: release_tier, frame: GX_FRAME_W'(release_frame)};
  assign release_watched = release_valid && release_value == watched;
  assign reclaim_watched = u_epoch.release_head && u_epoch.dfq_head_frame == watched;
  assign frame_return_valid = release_valid && !release_deferred;
  assign dfree_valid = release_valid && release_deferred;

  // Count what is in flight to the watched frame
  always_comb begin
    watched_total = '0;
    for (int e = 0; e < GX_EPOCHS; e++) begin
      watched_total += TOTAL_W'(in_flight_watched[e]);
    end
  end

  // Translate and complete as the banks and channels do
  // Requests reach the watched frame only while a page or a migration holds
  // it, and every completion belongs to a request in flight in its epoch.
  // Requests to other frames are left out: they can only hold an advance or
  // a release back, and the free timer and stack room already do that.
  m_add_bound :
  assume property (@(posedge clk) disable iff (!rst_n)
      add_count <= 2'd2 && watched_total + TOTAL_W'(add_count) <= TOTAL_W'(IN_FLIGHT_MAX));

  m_add_watched_used :
  assume property (@(posedge clk) disable iff (!rst_n)
      add_count == '0 || (inited && state == FRAME_USED));

  for (genvar e = 0; e < GX_EPOCHS; e++) begin : g_epoch
    m_done_in_flight :
    assume property (@(posedge clk) disable iff (!rst_n)
        COUNT_W'(done_count[e]) <= in_flight_watched[e]);
  end

  always_comb begin
    epoch_done = '0;
    epoch_done[0] = done_count;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_watched <= '0;
    end else begin
      for (int e = 0; e < GX_EPOCHS; e++) begin
        in_flight_watched[e] <= in_flight_watched[e] - COUNT_W'(done_count[e])
            + ((epoch_current == GX_EPOCH_W'(e)) ? COUNT_W'(add_count) : '0);
      end
    end
  end

  // Take and free frames as the migration engine does
  // A frame goes straight back to its stack only if no request ever reached
  // it, and the stacks hand out only frames they hold.
  m_release_in_range :
  assume property (@(posedge clk) disable iff (!rst_n)
      !release_valid || GX_COUNT_W'(release_value.frame) < far_frames);

  m_release_watched :
  assume property (@(posedge clk) disable iff (!rst_n)
      !release_watched || (state == FRAME_USED
      && (release_deferred || (!touched && add_count == '0))));

  m_take_free :
  assume property (@(posedge clk) disable iff (!rst_n)
      !take_watched || (state == FRAME_FREE && inited && !release_watched));

  // Run table-init once, before any traffic
  m_init_once :
  assume property (@(posedge clk) disable iff (!rst_n) !(init_start && inited));

  // Follow the watched frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inited <= 1'b0;
      state <= FRAME_FREE;
      touched <= 1'b0;
      freed_busy <= 1'b0;
    end else if (init_start) begin
      inited <= 1'b1;
      state <= (watched.tier == GX_TIER_FAR && watched.frame < GX_FRAME_W'(POOL_PAGES)) ?
          FRAME_USED : FRAME_FREE;
      touched <= 1'b0;
      freed_busy <= 1'b0;
    end else begin
      if (take_watched) begin
        state   <= FRAME_USED;
        touched <= 1'b0;
      end else if (release_watched) begin
        state <= release_deferred ? FRAME_DEFERRED : FRAME_FREE;
        freed_busy <= watched_total != '0;
      end else if (reclaim_watched) begin
        state <= FRAME_FREE;
      end
      if (add_count != '0) begin
        touched <= 1'b1;
      end
    end
  end

  gx_epoch #(
      .CFG(CFG)
  ) u_epoch (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .epoch_current(epoch_current),
      .epoch_add(add_count),
      .epoch_done(epoch_done),
      .epoch_advance(epoch_advance),
      .frame_pop_valid(frame_pop_valid),
      .frame_pop_ready('0),
      .frame_pop(frame_pop),
      .frame_return_valid(frame_return_valid),
      .frame_return(release_value),
      .dfree_valid(dfree_valid),
      .dfree(release_value),
      .creq_valid(creq_valid),
      .creq_ready('0),
      .creq(creq),
      .cres_valid('0),
      .cres('0),
      .init_start(init_start),
      .free_near(free_near),
      .free_far(free_far),
      .dfq_count(dfq_count),
      .fatal_set(fatal_set),
      .fault_valid(fault_valid),
      .fault(fault),
      .fault_lost(fault_lost)
  );

  // A deferred frame goes back to its stack only once nothing is in flight to it
  a_reclaim_drained :
  assert property (@(posedge clk) disable iff (!rst_n) !reclaim_watched || watched_total == '0);

  a_reclaim_deferred :
  assert property (@(posedge clk) disable iff (!rst_n) !reclaim_watched || state == FRAME_DEFERRED);

  // Check that the ring counts what the environment has in flight
  for (genvar e = 0; e < GX_EPOCHS; e++) begin : g_ring
    a_ring_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_epoch.in_flight[e] == 5'(in_flight_watched[e]) + 5'(u_epoch.done_sum[e]));
  end

  // Reach the reclaim of a frame that was freed with requests in flight
  c_reclaim_after_busy_free :
  cover property (@(posedge clk) disable iff (!rst_n)
      reclaim_watched && state == FRAME_DEFERRED && freed_busy);

  c_free_while_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      release_watched && release_deferred && watched_total != '0);

endmodule
