// Host flags of the automatic policy

module gx_policy_flags
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    input gx_regs_t regs,

    // Accounting of the policy engine, and a change to it
    input logic [GX_COUNT_W-1:0] occupancy[CFG.hosts],
    input logic [GX_COUNT_W-1:0] reservation[CFG.hosts],
    input logic [GX_COUNT_W-1:0] cap[CFG.hosts],
    input logic [$clog2(CFG.slots+1)-1:0] pending_near[CFG.hosts],
    input logic [$clog2(CFG.slots+1)-1:0] pending_far[CFG.hosts],
    input logic [15:0] budget_left[CFG.hosts],
    input logic change,

    // Flags, one cycle behind their operands
    output logic [CFG.hosts-1:0] over_cap,
    output logic [CFG.hosts-1:0] above_reserve,
    output logic [CFG.hosts-1:0] at_cap,
    output logic [CFG.hosts-1:0] budget_one,
    output logic [CFG.hosts-1:0] budget_two,
    output logic [CFG.hosts-1:0] slot_room,
    output logic [CFG.hosts-1:0] covering,
    output logic settled
);

  // Sizes
  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned PENDING_W = $clog2(SLOTS + 1);
  localparam int unsigned MOVES_W = PENDING_W + 1;
  localparam int unsigned MARGIN_W = GX_COUNT_W + 1;

  // Cycles from a change of the policy engine's counters until the headroom
  // read by the automatic policy is current: counter, occupied sum,
  // shortfall, two adder levels, shortfall total, free margin, per-host pool
  // margin and headroom. The host flags take three (counter, operand sums and
  // compare), well inside this.
  localparam int unsigned SETTLE = 8;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  // Operands of the flags
  logic [GX_COUNT_W-1:0] flag_occupancy[HOSTS];
  logic [MARGIN_W-1:0] flag_near[HOSTS];
  logic [MARGIN_W-1:0] flag_cap[HOSTS];
  logic [MARGIN_W-1:0] flag_reserve[HOSTS];
  logic [SETTLE_W-1:0] settle;

  // Flag each host's position against its quota
  // A host's moves to far in flight count as done here, so that one over its
  // cap is not demoted twice for one frame and a swap is not repeated while
  // its demotion runs. The sums are registered a cycle ahead of the compares
  // to split the carry chains, and the settle count hides the extra cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int host = 0; host < HOSTS; host++) begin
        flag_occupancy[host] <= '0;
        flag_near[host] <= '0;
        flag_cap[host] <= '0;
        flag_reserve[host] <= '0;
      end
    end else begin
      for (int host = 0; host < HOSTS; host++) begin
        flag_occupancy[host] <= occupancy[host];
        flag_near[host] <= MARGIN_W'(occupancy[host]) + MARGIN_W'(pending_near[host]);
        flag_cap[host] <= MARGIN_W'(cap[host]) + MARGIN_W'(pending_far[host]);
        flag_reserve[host] <= MARGIN_W'(reservation[host]) + MARGIN_W'(pending_far[host]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      over_cap <= '0;
      above_reserve <= '0;
      at_cap <= '0;
      budget_one <= '0;
      budget_two <= '0;
      slot_room <= '0;
    end else begin
      for (int host = 0; host < HOSTS; host++) begin
        over_cap[host] <= MARGIN_W'(flag_occupancy[host]) > flag_cap[host];
        above_reserve[host] <= MARGIN_W'(flag_occupancy[host]) > flag_reserve[host];
        at_cap[host] <= flag_near[host] >= flag_cap[host];
        budget_one[host] <= budget_left[host] != '0;
        budget_two[host] <= budget_left[host] > 16'd1;
        slot_room[host] <= regs.host[host].slot_limit == '0 ||
            MOVES_W'(pending_near[host]) + MOVES_W'(pending_far[host]) <
            MOVES_W'(regs.host[host].slot_limit);
      end
    end
  end

  // Flag the hosts whose moves to near in flight cover part of their reservation
  // The end of such a move lowers the headroom of every other host, and it can
  // end in the very cycle of a decision, before the sums have seen it. While
  // one is in flight, another host is promoted only with a headroom of two.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      covering <= '0;
    end else begin
      for (int host = 0; host < HOSTS; host++) begin
        covering[host] <= pending_near[host] != '0 && reservation[host] > occupancy[host];
      end
    end
  end

  // Wait for the flags after every change
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle <= SETTLE_W'(SETTLE);
    end else if (change) begin
      settle <= SETTLE_W'(SETTLE);
    end else if (settle != '0) begin
      settle <= settle - SETTLE_W'(1);
    end
  end

  assign settled = settle == '0;

`ifndef SYNTHESIS
  a_settle_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(settle) <= SETTLE);

  a_change_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(change));
`endif

endmodule
