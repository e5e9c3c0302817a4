// Per-host quota accounting

module gx_policy_quota
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic init_start,
    input logic epoch_advance,
    input logic [GX_COUNT_W-1:0] free_near,

    // Requests entering the flight table, and migration ends
    input logic issue_valid,
    input logic [GX_HOST_W-1:0] issue_host,
    input gx_tier_e issue_tier,
    input logic done_valid,
    input logic [GX_HOST_W-1:0] done_host,
    input gx_tier_e done_tier,
    input logic done_committed,

    // Quota changes, and budget spent by automatic moves
    input logic quota_valid,
    input logic [GX_HOST_W-1:0] quota_host,
    input logic [GX_COUNT_W-1:0] quota_reserve,
    input logic [GX_COUNT_W-1:0] quota_cap,
    input logic [15:0] quota_budget,
    input logic spend_valid,
    input logic [GX_HOST_W-1:0] spend_host,

    // Counters
    output logic [GX_COUNT_W-1:0] occupancy[CFG.hosts],
    output logic [$clog2(CFG.slots+1)-1:0] pending_near[CFG.hosts],
    output logic [$clog2(CFG.slots+1)-1:0] pending_far[CFG.hosts],
    output logic [GX_COUNT_W-1:0] reservation[CFG.hosts],
    output logic [GX_COUNT_W-1:0] cap[CFG.hosts],
    output logic [15:0] budget_left[CFG.hosts],

    // Sums
    output logic [GX_COUNT_W:0] occupied[CFG.hosts],
    output logic [GX_COUNT_W-1:0] shortfall[GX_MAX_HOSTS],
    output logic [GX_COUNT_W+GX_HOST_W-1:0] shortfall_sum,
    output logic [GX_COUNT_W+GX_HOST_W-1:0] reservation_total,
    output logic [GX_COUNT_W-1:0] headroom[CFG.hosts]
);

  // Sizes
  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned PENDING_W = $clog2(CFG.slots + 1);
  localparam int unsigned SUM_W = GX_COUNT_W + GX_HOST_W;
  localparam int unsigned MARGIN_W = SUM_W + 2;
  localparam int unsigned PAIRS = GX_MAX_HOSTS / 2;
  localparam int unsigned QUADS = GX_MAX_HOSTS / 4;

  logic [15:0] budget[HOSTS];
  logic [HOSTS-1:0] issue_here;
  logic [HOSTS-1:0] done_here;
  logic [HOSTS-1:0] quota_here;
  logic [HOSTS-1:0] spend_here;
  logic [GX_COUNT_W-1:0] reservation_padded[GX_MAX_HOSTS];
  logic [SUM_W-1:0] shortfall_pair[PAIRS];
  logic [SUM_W-1:0] shortfall_quad[QUADS];
  logic [SUM_W-1:0] reservation_pair[PAIRS];
  logic [SUM_W-1:0] reservation_quad[QUADS];
  logic signed [MARGIN_W-1:0] free_margin;
  logic signed [MARGIN_W-1:0] cap_margin[HOSTS];
  logic signed [MARGIN_W-1:0] pool_margin[HOSTS];

  // Decode the events
  always_comb begin
    for (int host = 0; host < HOSTS; host++) begin
      issue_here[host] = issue_valid && issue_host == GX_HOST_W'(host);
      done_here[host]  = done_valid && done_host == GX_HOST_W'(host);
      quota_here[host] = quota_valid && quota_host == GX_HOST_W'(host);
      spend_here[host] = spend_valid && spend_host == GX_HOST_W'(host);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int host = 0; host < HOSTS; host++) begin
        occupancy[host] <= '0;
        pending_near[host] <= '0;
        pending_far[host] <= '0;
        reservation[host] <= '0;
        cap[host] <= '0;
        budget[host] <= '0;
        budget_left[host] <= '0;
      end
    end else begin
      for (int host = 0; host < HOSTS; host++) begin
        // Count requests in flight per direction
        pending_near[host] <= pending_near[host] +
            PENDING_W'(issue_here[host] && issue_tier == GX_TIER_NEAR) -
            PENDING_W'(done_here[host] && done_tier == GX_TIER_NEAR);
        pending_far[host] <= pending_far[host] +
            PENDING_W'(issue_here[host] && issue_tier == GX_TIER_FAR) -
            PENDING_W'(done_here[host] && done_tier == GX_TIER_FAR);

        // Move occupancy on commits
        // A commit to far at zero occupancy can only follow a pool range change
        // by software, so the count stays at zero instead of wrapping.
        if (init_start) begin
          occupancy[host] <= '0;
        end else if (done_here[host] && done_committed) begin
          if (done_tier == GX_TIER_NEAR) begin
            occupancy[host] <= occupancy[host] + GX_COUNT_W'(1);
          end else if (occupancy[host] != '0) begin
            occupancy[host] <= occupancy[host] - GX_COUNT_W'(1);
          end
        end

        // Apply a quota, refill the budget, spend it
        if (quota_here[host]) begin
          reservation[host] <= quota_reserve;
          cap[host] <= quota_cap;
          budget[host] <= quota_budget;
          budget_left[host] <= quota_budget;
        end else if (epoch_advance) begin
          budget_left[host] <= budget[host];
        end else if (spend_here[host]) begin
          budget_left[host] <= budget_left[host] - 16'd1;
        end
      end
    end
  end

  // Shortfall sums
  always_comb begin
    for (int host = 0; host < GX_MAX_HOSTS; host++) begin
      reservation_padded[host] = '0;
    end
    for (int host = 0; host < HOSTS; host++) begin
      reservation_padded[host] = reservation[host];
    end
  end

  // Every stage is registered. Reservations not yet covered by occupancy or
  // by moves to near in flight are held back from the other hosts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int host = 0; host < HOSTS; host++) begin
        occupied[host] <= '0;
      end
      for (int host = 0; host < GX_MAX_HOSTS; host++) begin
        shortfall[host] <= '0;
      end
      for (int pair = 0; pair < PAIRS; pair++) begin
        shortfall_pair[pair]   <= '0;
        reservation_pair[pair] <= '0;
      end
      for (int quad = 0; quad < QUADS; quad++) begin
        shortfall_quad[quad]   <= '0;
        reservation_quad[quad] <= '0;
      end
      shortfall_sum <= '0;
      reservation_total <= '0;
    end else begin
      for (int host = 0; host < HOSTS; host++) begin
        occupied[host] <= (GX_COUNT_W + 1)'(occupancy[host]) + (GX_COUNT_W + 1)'(pending_near[host]);
        if ((GX_COUNT_W + 1)'(reservation[host]) > occupied[host]) begin
          shortfall[host] <= GX_COUNT_W'((GX_COUNT_W + 1)'(reservation[host]) - occupied[host]);
        end else begin
          shortfall[host] <= '0;
        end
      end
      for (int pair = 0; pair < PAIRS; pair++) begin
        shortfall_pair[pair] <= SUM_W'(shortfall[2*pair]) + SUM_W'(shortfall[2*pair+1]);
        reservation_pair[pair] <= SUM_W'(reservation_padded[2*pair]) +
            SUM_W'(reservation_padded[2*pair+1]);
      end
      for (int quad = 0; quad < QUADS; quad++) begin
        shortfall_quad[quad]   <= shortfall_pair[2*quad] + shortfall_pair[2*quad+1];
        reservation_quad[quad] <= reservation_pair[2*quad] + reservation_pair[2*quad+1];
      end
      shortfall_sum <= shortfall_quad[0] + shortfall_quad[1];
      reservation_total <= reservation_quad[0] + reservation_quad[1];
    end
  end

  // Headroom of each host
  // min(C - (O + N), free_near - shortfall of the other hosts), never below 0.
  // The pool term is free_near - total + own shortfall, built in two stages.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_margin <= '0;
      for (int host = 0; host < HOSTS; host++) begin
        cap_margin[host] <= '0;
        pool_margin[host] <= '0;
        headroom[host] <= '0;
      end
    end else begin
      free_margin <= $signed(MARGIN_W'(free_near)) - $signed(MARGIN_W'(shortfall_sum));
      for (int host = 0; host < HOSTS; host++) begin
        cap_margin[host]  <= $signed(MARGIN_W'(cap[host])) - $signed(MARGIN_W'(occupied[host]));
        pool_margin[host] <= free_margin + $signed(MARGIN_W'(shortfall[host]));
        if (cap_margin[host] <= 0 || pool_margin[host] <= 0) begin
          headroom[host] <= '0;
        end else if (cap_margin[host] < pool_margin[host]) begin
          headroom[host] <= GX_COUNT_W'(cap_margin[host]);
        end else begin
          headroom[host] <= GX_COUNT_W'(pool_margin[host]);
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Counts never wrap
  for (genvar host = 0; host < HOSTS; host++) begin : g_host
    a_near_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      done_here[host] && done_tier == GX_TIER_NEAR |-> pending_near[host] != '0);

    a_far_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      done_here[host] && done_tier == GX_TIER_FAR |-> pending_far[host] != '0);

    a_pending_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(pending_near[host]) + 32'(pending_far[host]) <= CFG.slots);

    a_budget_spent :
    assert property (@(posedge clk) disable iff (!rst_n)
      spend_here[host] && !quota_here[host] && !epoch_advance |-> budget_left[host] != '0);
  end

  a_events_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {issue_valid, done_valid, quota_valid, spend_valid, init_start, epoch_advance}
  ));
`endif

endmodule
