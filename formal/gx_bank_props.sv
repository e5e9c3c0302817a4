// Grant bound of the bank arbiter

module gx_bank_props #(
    parameter int unsigned HOSTS = 2,
    parameter int unsigned WEIGHT_W = 8,
    parameter int unsigned RUN_W = 8,
    // Cycles of the bound beyond the climb and the turns of the other hosts
    parameter int unsigned BANK_LAG = 8
) (
    input logic clk,
    input logic rst_n,

    // The host has a request that the arbiter may grant
    input logic [HOSTS-1:0] eligible,
    // Grants of the arbiter
    input logic grant_host,
    input logic [(HOSTS > 1 ? $clog2(HOSTS) : 1)-1:0] granted_host,
    input logic grant_relock,
    // Rate charges of the cycle
    input logic [HOSTS-1:0][1:0] charge,

    input logic [HOSTS-1:0][WEIGHT_W-1:0] weight,
    // Counter depth as the bank uses it, at least 2
    input logic [5:0] burst
);

  localparam int unsigned HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam int unsigned SUM_W = WEIGHT_W + HOST_W + 1;
  localparam int unsigned WIDE_W = SUM_W + RUN_W;

  typedef logic [WIDE_W-1:0] wide_t;

  logic [HOSTS-1:0] granted;
  logic [HOSTS-1:0] side_charge;
  logic [HOSTS-1:0][2:0] charged_before;
  logic [HOSTS-1:0][SUM_W-1:0] others;
  logic [SUM_W-1:0] total;
  wide_t [HOSTS-1:0] climb;
  wide_t [HOSTS-1:0] bound;
  logic [HOSTS-1:0] waiting;
  logic [HOSTS-1:0][RUN_W-1:0] run;
  logic [HOSTS-1:0][RUN_W-1:0] run_now;
  logic [HOSTS-1:0] excused;
  logic [HOSTS-1:0] excused_now;
  logic [HOSTS-1:0] checked;

  // Host grants, and charges that come from other work of the host
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      granted[h] = grant_host && granted_host == HOST_W'(h);
      side_charge[h] = charge[h] != '0 && !granted[h];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_before <= '0;
    end else begin
      for (int h = 0; h < HOSTS; h++) begin
        charged_before[h] <= {charged_before[h][1:0], side_charge[h]};
      end
    end
  end

  // Sum the quanta, a weight of 0 counting as 1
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

  // Bound of the specification, scaled by 3
  // The climb is the number of offered cycles a counter at its floor needs to
  // reach the sum. A visit or migration operation takes at most one cycle in
  // four while a host waits, so the other cycles are scaled by 4 / 3. A run
  // of r cycles is within T when 3 (r + 1) is at most 4 times those cycles.
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      wide_t depth;
      wide_t quantum;
      depth = (wide_t'(burst) + wide_t'(1)) * wide_t'(total);
      quantum = (weight[h] == '0) ? wide_t'(1) : wide_t'(weight[h]);
      climb[h] = (depth + quantum - wide_t'(1)) / quantum;
      bound[h] = wide_t'(4) * (climb[h] + wide_t'(2) * wide_t'(others[h]) + wide_t'(BANK_LAG));
    end
  end

  // Count the cycles a host waits with a request it may be granted
  // A run is excused once the host is charged for other work (a migration
  // operation or a relock of its pages) or any relock is granted. A charge
  // reaches the counter up to three cycles late.
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      waiting[h] = eligible[h] && !granted[h];
      run_now[h] = !waiting[h] ? '0 : (run[h] == '1) ? run[h] : run[h] + RUN_W'(1);
      excused_now[h] = waiting[h] && (excused[h] || side_charge[h] || charged_before[h] != '0
          || grant_relock);
      checked[h] = waiting[h] && !excused_now[h];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= '0;
      excused <= '0;
    end else begin
      run <= run_now;
      excused <= excused_now;
    end
  end

  for (genvar h = 0; h < HOSTS; h++) begin : g_host
    a_bank_grant_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        !checked[h] || wide_t'(3) * (wide_t'(run_now[h]) + wide_t'(1)) <= bound[h]);

    c_bank_wait_past_turns :
    cover property (@(posedge clk) disable iff (!rst_n)
        checked[h] && wide_t'(run_now[h]) >= climb[h] + wide_t'(others[h]));
  end

endmodule
