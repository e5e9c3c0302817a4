// Guaranteed-rate counters of one host arbiter

module gx_rate_tier #(
    parameter int unsigned HOSTS = 8,
    parameter int unsigned WEIGHT_W = 8,
    parameter int unsigned BURST_W = 6,
    parameter int unsigned WINDOW_W = 10,
    // Grants charged to one host in one cycle, at most 2**CHARGE_W - 1
    parameter int unsigned CHARGE_W = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [   HOSTS-1:0][WEIGHT_W-1:0] weight,
    input logic [ BURST_W-1:0]               burst,
    input logic [WINDOW_W-1:0]               window,

    // The cycle was offered to hosts
    input logic                           offered,
    input logic [HOSTS-1:0][CHARGE_W-1:0] charge,
    input logic [HOSTS-1:0]               refund,
    // The host has nothing queued at this arbiter
    input logic [HOSTS-1:0]               empty,
    input logic [HOSTS-1:0]               request,

    output logic [HOSTS-1:0] in_rate,
    // Requests of the tier to serve
    output logic [HOSTS-1:0] tiered
);

  localparam int unsigned HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam int unsigned SUM_W = WEIGHT_W + HOST_W;
  localparam int unsigned LIMIT_W = SUM_W + BURST_W;
  localparam int unsigned COUNT_W = LIMIT_W + 2;
  localparam int unsigned STEPS = 2 ** CHARGE_W + 1;
  localparam logic [WINDOW_W-1:0] AGE_MAX = '1;

  typedef logic signed [COUNT_W-1:0] count_t;

  logic [SUM_W-1:0] total;
  logic [LIMIT_W-1:0] limit;
  count_t step[STEPS];
  logic [HOSTS-1:0][WEIGHT_W-1:0] quantum;
  logic offered_seen;
  logic [HOSTS-1:0][CHARGE_W-1:0] charge_seen;
  logic [HOSTS-1:0] refund_seen;
  count_t counter[HOSTS];
  logic [HOSTS-1:0] at_rate;
  logic [HOSTS-1:0][WINDOW_W-1:0] age;
  logic [HOSTS-1:0] recent;
  logic [HOSTS-1:0] upper;

  // Register the weight sum and the counter limits
  // The registers change rarely, so the product of the burst and the sum
  // settles two cycles after a write. A burst of 0 acts as 1, so that a
  // counter can always reach the sum.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total   <= SUM_W'(HOSTS);
      limit   <= LIMIT_W'(HOSTS);
      quantum <= '0;
      for (int s = 0; s < STEPS; s++) begin
        step[s] <= '0;
      end
    end else begin
      logic [SUM_W-1:0] sum;
      sum = '0;
      for (int h = 0; h < HOSTS; h++) begin
        quantum[h] <= (weight[h] == '0) ? WEIGHT_W'(1) : weight[h];
        sum += (weight[h] == '0) ? SUM_W'(1) : SUM_W'(weight[h]);
      end
      total <= sum;
      limit <= (burst == '0) ? LIMIT_W'(total) : LIMIT_W'(burst) * LIMIT_W'(total);

      // Keep the total times every net number of charges, a refund included
      for (int s = 0; s < STEPS; s++) begin
        step[s] <= count_t'(s - 1) * count_t'(total);
      end
    end
  end

  // Register the charges
  // Charges are known late in the cycle of the grant and are applied in the
  // next one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_seen <= 1'b0;
      charge_seen  <= '0;
      refund_seen  <= '0;
    end else begin
      offered_seen <= offered;
      charge_seen  <= charge;
      refund_seen  <= refund;
    end
  end

  // Update the counters
  // A counter past a limit is pulled back to it. The limit is never below the
  // total, so the clamp cannot change whether a counter reaches the total.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_rate <= '0;
      for (int h = 0; h < HOSTS; h++) begin
        counter[h] <= '0;
      end
    end else begin
      for (int h = 0; h < HOSTS; h++) begin
        count_t gain;
        count_t sum;
        gain = offered_seen ? count_t'(quantum[h]) : '0;
        sum  = counter[h] + gain - step[int'(charge_seen[h])+1-int'(refund_seen[h])];
        if (sum > count_t'(limit)) begin
          counter[h] <= count_t'(limit);
        end else if (sum < -count_t'(limit)) begin
          counter[h] <= -count_t'(limit);
        end else begin
          counter[h] <= sum;
        end
        at_rate[h] <= sum >= count_t'(total);
      end
    end
  end

  // Age each queue since it was last empty
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= '0;
      recent <= '1;
    end else begin
      for (int h = 0; h < HOSTS; h++) begin
        logic [WINDOW_W-1:0] next_age;
        next_age = empty[h] ? '0 : (age[h] == AGE_MAX) ? age[h] : age[h] + WINDOW_W'(1);
        age[h] <= next_age;
        recent[h] <= next_age < window;
      end
    end
  end

  assign in_rate = at_rate | recent;

  // Serve hosts within their rate first
  assign upper   = request & in_rate;
  assign tiered  = (upper != '0) ? upper : request;

`ifndef SYNTHESIS
  for (genvar h = 0; h < HOSTS; h++) begin : g_host_checks
    a_counter_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) $stable(
        limit
    ) |-> counter[h] <= count_t'(limit) && counter[h] >= -count_t'(limit));

    a_at_rate :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        $stable(total) && $stable(limit)
    ) && $stable(
        total
    ) |-> at_rate[h] == (counter[h] >= count_t'(total)));
  end

  a_tiered :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tiered & ~request) == '0 && ((tiered != '0) == (request != '0)));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {offered, charge, refund, empty, request}
  ));
`endif

endmodule
