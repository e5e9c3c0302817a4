// Grant bound of the channel arbiter

module gx_wdrr_props #(
    parameter int unsigned HOSTS = 8,
    parameter int unsigned WEIGHT_W = 8,
    parameter int unsigned SHARE_W = 13,
    parameter int unsigned RUN_W = 24,
    // Excuse a wait in which a grant is held back, for use where the class
    // transfers that hold grants back are not seen
    parameter bit HOLD_EXCUSES = 1'b1,
    // Cycles of the bound beyond the climb and the other hosts' quanta
    parameter int unsigned RATE_LAG = 1
) (
    input logic clk,
    input logic rst_n,

    // Arbiter ports
    input logic [                          HOSTS-1:0]               eligible,
    input logic [                          HOSTS-1:0][WEIGHT_W-1:0] weight,
    input logic                                                     load,
    input logic [                          HOSTS-1:0]               costly,
    input logic [                          HOSTS-1:0]               charge,
    input logic                                                     grant_valid,
    input logic [(HOSTS > 1 ? $clog2(HOSTS) : 1)-1:0]               grant_host,

    // Arbiter state
    input logic                                       turn,
    input logic [(HOSTS > 1 ? $clog2(HOSTS) : 1)-1:0] next_host,
    input logic [                          HOSTS-1:0] credit_nonnegative,

    // Rate counter depth, and the class share of the channel in transfers per
    // 4,096 cycles
    input logic [        5:0] burst,
    input logic [SHARE_W-1:0] share
);

  localparam int unsigned HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam int unsigned WINDOW = 4096;
  localparam int unsigned SUM_W = WEIGHT_W + HOST_W + 1;
  localparam int unsigned WIDE_W = RUN_W + 14;

  typedef logic [WIDE_W-1:0] wide_t;

  localparam wide_t SPENT_MAX = {2'b01, {WIDE_W - 2{1'b0}}};

  logic [HOSTS-1:0] granted;
  logic [HOSTS-1:0] dirty;
  logic [HOSTS-1:0] dirty_next;
  logic [HOSTS-1:0] starts;
  logic [HOSTS-1:0] weight_moved;
  logic [HOSTS-1:0][WEIGHT_W-1:0] weight_seen;
  logic [HOSTS-1:0][2:0] charged_before;
  logic share_moved;
  logic [SHARE_W-1:0] share_seen;
  logic held;
  logic [HOSTS-1:0][SUM_W-1:0] others;
  logic [SUM_W-1:0] total;
  logic [HOSTS-1:0][SUM_W+6:0] climb;
  logic [HOSTS-1:0] waiting;
  logic [HOSTS-1:0][RUN_W-1:0] run;
  logic [HOSTS-1:0][RUN_W-1:0] run_now;
  logic [HOSTS-1:0] excused;
  logic [HOSTS-1:0] excused_now;
  logic [HOSTS-1:0] excuse;
  logic [HOSTS-1:0] in_bound;
  logic [HOSTS-1:0] tight;
  logic [HOSTS-1:0] checked;
  wide_t denominator;
  wide_t [HOSTS-1:0] numerator;
  wide_t [HOSTS-1:0] spent;
  wide_t [HOSTS-1:0] spent_now;

  // Grants taken and turns started
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      granted[h] = load && grant_host == HOST_W'(h);
      starts[h]  = turn && next_host == HOST_W'(h);
    end
  end

  // Mark hosts that may hold more than one quantum
  // A grant that cost nothing or a new weight can leave a host with extra
  // credit until its next turn starts from the quantum. A refund returns the
  // rate charge only, so it leaves the turn as it was.
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      weight_moved[h] = weight[h] != weight_seen[h];
      dirty_next[h]   = (dirty[h] && !starts[h]) || weight_moved[h] || (granted[h] && !costly[h]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty <= '0;
      weight_seen <= '0;
      charged_before <= '0;
      share_seen <= '0;
    end else begin
      dirty <= dirty_next;
      weight_seen <= weight;
      for (int h = 0; h < HOSTS; h++) begin
        charged_before[h] <= {charged_before[h][1:0], charge[h]};
      end
      share_seen <= share;
    end
  end

  assign share_moved = share != share_seen;
  assign held = grant_valid && !load;

  // Sum the weights of the other hosts, a weight of 0 counting as 1
  always_comb begin
    total = '0;
    for (int h = 0; h < HOSTS; h++) begin
      others[h] = '0;
      for (int i = 0; i < HOSTS; i++) begin
        if (i != h) begin
          others[h] += (weight[i] == '0) ? SUM_W'(1) : SUM_W'(weight[i]);
        end
      end
      total += (weight[h] == '0) ? SUM_W'(1) : SUM_W'(weight[h]);
    end
  end

  // Offered cycles a host at the floor of its counter needs to reach the sum
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      logic [SUM_W+6:0] depth;
      logic [SUM_W+6:0] quantum;
      depth = (SUM_W + 7)'((burst == '0) ? 6'd2 : 7'(burst) + 7'd1) * (SUM_W + 7)'(total);
      quantum = (weight[h] == '0) ? (SUM_W + 7)'(1) : (SUM_W + 7)'(weight[h]);
      climb[h] = (depth + quantum - (SUM_W + 7)'(1)) / quantum;
    end
  end

  // Bound of the specification, compared without a divide
  // A run of r cycles without a grant is within T when (r + 1) * (4096 - s)
  // is at most 4096 * Y + 4095 + s, where Y is the climb, the other hosts'
  // quanta and the lag. The product r * (4096 - s) is summed one term per
  // cycle of the run.
  assign denominator = wide_t'(WINDOW) - wide_t'(share);

  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      numerator[h] = ((wide_t'(others[h]) + wide_t'(climb[h]) + wide_t'(RATE_LAG)) << 12)
          + wide_t'(WINDOW - 1) + wide_t'(share);
    end
  end

  // Count the cycles a waiting host goes without a grant
  // A run is excused when a precondition of the bound fails in it: a charge
  // to the host or a debt, a host with extra credit, or a share change. A
  // charge reaches the credit up to three cycles late, so each one excuses
  // the three cycles after it as well.
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      excuse[h] = charge[h] || (charged_before[h] != '0) || !credit_nonnegative[h] || share_moved
          || (32'(share) >= WINDOW) || (HOLD_EXCUSES && held);
      for (int i = 0; i < HOSTS; i++) begin
        if (i != h) begin
          excuse[h] |= dirty[i] || dirty_next[i];
        end
      end
      waiting[h] = eligible[h] && !granted[h];
      run_now[h] = !waiting[h] ? '0 : (run[h] == '1) ? run[h] : run[h] + RUN_W'(1);
      excused_now[h] = waiting[h] && (excused[h] || excuse[h]);
      spent_now[h] = !waiting[h] ? '0 : (spent[h] >= SPENT_MAX) ? spent[h] : spent[h] + denominator;
      in_bound[h] = spent_now[h] + denominator <= numerator[h];
      tight[h] = spent_now[h] + 2 * denominator > numerator[h];
      checked[h] = waiting[h] && !excused_now[h];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= '0;
      spent <= '0;
      excused <= '0;
    end else begin
      run <= run_now;
      spent <= spent_now;
      excused <= excused_now;
    end
  end

`ifndef SYNTHESIS
  // Count the cycles checked against the bound
  longint unsigned cycles_checked;
  int unsigned longest_run;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < HOSTS; h++) begin
        cycles_checked += 64'(checked[h]);
        if (checked[h] && 32'(run_now[h]) > longest_run) begin
          longest_run <= 32'(run_now[h]);
        end
      end
    end
  end

  final begin
    $display("gx_wdrr_props: %m checked %0d waiting cycles, longest wait %0d", cycles_checked,
             longest_run);
  end
`endif

  // Check the bound
  for (genvar h = 0; h < HOSTS; h++) begin : g_host
    a_grant_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n) !checked[h] || in_bound[h]);

    c_run_at_others_weight :
    cover property (@(posedge clk) disable iff (!rst_n)
      checked[h] && 32'(run_now[h]) >= 32'(others[h]) && others[h] >= SUM_W'(2));

    c_run_at_bound :
    cover property (@(posedge clk) disable iff (!rst_n) checked[h] && tight[h]);

`ifndef SYNTHESIS
    a_granted_at_bound :
    assert property (@(posedge clk) disable iff (!rst_n) checked[h] && tight[h] |=> !checked[h]);
`endif
  end

endmodule
