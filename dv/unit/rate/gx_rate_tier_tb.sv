// Rate tier unit testbench

module gx_rate_tier_tb;
  timeunit 1ns; timeprecision 1ps;

  localparam int HOSTS = 4;
  localparam int WEIGHT_W = 8;
  localparam int BURST_W = 6;
  localparam int WINDOW_W = 10;
  localparam int CHARGE_W = 2;
  localparam int HOST_W = 2;
  localparam int AGE_MAX = 2 ** WINDOW_W - 1;

  // Constant term of the grant bound T(h) of Channel sharing
  localparam int RATE_LAG = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned passed;
  int unsigned failed;

  always #5 clk = ~clk;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $error("%s", what);
    end
  endfunction

  // Shared settings
  logic [HOSTS-1:0][WEIGHT_W-1:0] weight;
  logic [BURST_W-1:0] burst;
  logic [WINDOW_W-1:0] window;

  function automatic int quantum(int h);
    return (weight[h] == 0) ? 1 : int'(weight[h]);
  endfunction

  function automatic int total();
    int sum = 0;
    for (int h = 0; h < HOSTS; h++) sum += quantum(h);
    return sum;
  endfunction

  function automatic int limit();
    return ((burst == 0) ? 1 : int'(burst)) * total();
  endfunction

  // Counters alone, against a model
  logic offered;
  logic [HOSTS-1:0][CHARGE_W-1:0] charge;
  logic [HOSTS-1:0] refund;
  logic [HOSTS-1:0] empty;
  logic [HOSTS-1:0] request;
  logic [HOSTS-1:0] in_rate;
  logic [HOSTS-1:0] tiered;

  gx_rate_tier #(
      .HOSTS(HOSTS),
      .WEIGHT_W(WEIGHT_W),
      .BURST_W(BURST_W),
      .WINDOW_W(WINDOW_W),
      .CHARGE_W(CHARGE_W)
  ) u_tier (
      .clk(clk),
      .rst_n(rst_n),
      .weight(weight),
      .burst(burst),
      .window(window),
      .offered(offered),
      .charge(charge),
      .refund(refund),
      .empty(empty),
      .request(request),
      .in_rate(in_rate),
      .tiered(tiered)
  );

  int model_counter[HOSTS];
  int model_age[HOSTS];
  bit model_at_rate[HOSTS];
  bit model_recent[HOSTS];
  bit last_offered;
  int last_net[HOSTS];
  int settle;
  int at_top[HOSTS];
  int at_floor[HOSTS];

  task automatic model_reset();
    for (int h = 0; h < HOSTS; h++) begin
      model_counter[h] = 0;
      model_age[h] = 0;
      model_at_rate[h] = 1'b0;
      model_recent[h] = 1'b1;
      last_net[h] = 0;
    end
    last_offered = 1'b0;
    settle = 3;
  endtask

  // Step the model at the rising edge, from the inputs of the ending cycle
  always @(posedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < HOSTS; h++) begin
        int sum = model_counter[h] + (last_offered ? quantum(h) : 0) - last_net[h] * total();
        model_counter[h] = (sum > limit()) ? limit() : (sum < -limit()) ? -limit() : sum;
        model_at_rate[h] = (sum >= total());
        model_age[h] = empty[h] ? 0 : (model_age[h] == AGE_MAX) ? AGE_MAX : model_age[h] + 1;
        model_recent[h] = (model_age[h] < int'(window));
        last_net[h] = int'(charge[h]) - int'(refund[h]);
        at_top[h] += (model_counter[h] == limit());
        at_floor[h] += (model_counter[h] == -limit());
      end
      last_offered = offered;
      if (settle > 0) settle--;
    end
  end

  function automatic void compare_model(string where);
    logic [HOSTS-1:0] upper;
    logic [HOSTS-1:0] expected;
    if (settle > 0) return;
    for (int h = 0; h < HOSTS; h++) begin
      check(in_rate[h] === (model_at_rate[h] || model_recent[h]), $sformatf(
            "%s: host %0d in_rate %b, model counter %0d of limit %0d, age %0d",
            where,
            h,
            in_rate[h],
            model_counter[h],
            limit(),
            model_age[h]
            ));
      check(u_tier.counter[h] == model_counter[h], $sformatf(
            "%s: host %0d counter %0d, model %0d", where, h, u_tier.counter[h], model_counter[h]));
      upper[h] = request[h] && (model_at_rate[h] || model_recent[h]);
    end
    expected = (upper != '0) ? upper : request;
    check(tiered === expected, $sformatf("%s: tiered %b, expected %b", where, tiered, expected));
  endfunction

  // Drive random inputs and compare at every falling edge. Percentages bias the counters up
  // or down, so that both limits are reached.
  task automatic random_run(string name, int cycles, int offered_percent, int charge_percent,
                            int empty_percent);
    repeat (cycles) begin
      @(negedge clk);
      compare_model(name);
      offered = ($urandom_range(99) < offered_percent);
      for (int h = 0; h < HOSTS; h++) begin
        charge[h]  = ($urandom_range(99) < charge_percent) ? CHARGE_W'($urandom_range(3, 1)) : '0;
        refund[h]  = ($urandom_range(99) < 5);
        empty[h]   = ($urandom_range(99) < empty_percent);
        request[h] = !empty[h] && ($urandom_range(99) < 80);
      end
    end
  endtask

  task automatic set_weights(int w0, int w1, int w2, int w3);
    weight = {WEIGHT_W'(w3), WEIGHT_W'(w2), WEIGHT_W'(w1), WEIGHT_W'(w0)};
  endtask

  task automatic counter_phase(string name, int b, int win);
    burst  = BURST_W'(b);
    window = WINDOW_W'(win);
    restart();
    for (int h = 0; h < HOSTS; h++) begin
      at_top[h]   = 0;
      at_floor[h] = 0;
    end
    random_run({name, " rising"}, 3000, 100, 3, 5);
    random_run({name, " falling"}, 3000, 20, 90, 5);
    random_run({name, " mixed"}, 3000, 70, 20, 30);
    for (int h = 0; h < HOSTS; h++) begin
      check(at_top[h] > 0, $sformatf("%s: host %0d never at the upper limit", name, h));
      check(at_floor[h] > 0, $sformatf("%s: host %0d never at the lower limit", name, h));
    end
    $display("counters %s: weights %p, burst %0d, window %0d, %0d checks passed so far", name,
             weight, b, win, passed);
  endtask

  // Channel arrangement: the tier over the deficit round robin
  logic [HOSTS-1:0] arb_eligible;
  logic [HOSTS-1:0] arb_tiered;
  logic [HOSTS-1:0] arb_in_rate;
  logic [HOSTS-1:0][CHARGE_W-1:0] arb_charge;
  logic arb_valid;
  logic [HOST_W-1:0] arb_host;
  logic [HOSTS-1:0] arb_onehot;
  logic [HOSTS-1:0] plain_eligible;
  logic plain_valid;
  logic [HOST_W-1:0] plain_host;
  logic [HOSTS-1:0] plain_onehot;
  logic [HOSTS-1:0] arb_empty;

  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      arb_charge[h] = CHARGE_W'(arb_valid && arb_onehot[h]);
      arb_empty[h]  = !arb_eligible[h];
    end
  end

  gx_rate_tier #(
      .HOSTS(HOSTS),
      .WEIGHT_W(WEIGHT_W),
      .BURST_W(BURST_W),
      .WINDOW_W(WINDOW_W),
      .CHARGE_W(CHARGE_W)
  ) u_arb_tier (
      .clk(clk),
      .rst_n(rst_n),
      .weight(weight),
      .burst(burst),
      .window(window),
      .offered(1'b1),
      .charge(arb_charge),
      .refund('0),
      .empty(arb_empty),
      .request(arb_eligible),
      .in_rate(arb_in_rate),
      .tiered(arb_tiered)
  );

  gx_chan_wdrr #(
      .HOSTS(HOSTS),
      .WEIGHT_W(WEIGHT_W),
      .CREDIT_W(12)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .eligible(arb_tiered),
      .weight(weight),
      .load(arb_valid),
      .costly('1),
      .charge('0),
      .grant_valid(arb_valid),
      .grant_host(arb_host),
      .grant_onehot(arb_onehot)
  );

  // The same arbiter without the tier, fed by the same arrivals
  gx_chan_wdrr #(
      .HOSTS(HOSTS),
      .WEIGHT_W(WEIGHT_W),
      .CREDIT_W(12)
  ) u_plain (
      .clk(clk),
      .rst_n(rst_n),
      .eligible(plain_eligible),
      .weight(weight),
      .load(plain_valid),
      .costly('1),
      .charge('0),
      .grant_valid(plain_valid),
      .grant_host(plain_host),
      .grant_onehot(plain_onehot)
  );

  // Queues of arrival times, per host and arbiter
  longint unsigned now;
  longint unsigned tier_queue[HOSTS][$];
  longint unsigned plain_queue[HOSTS][$];
  longint unsigned tier_wait_sum[HOSTS];
  longint unsigned plain_wait_sum[HOSTS];
  longint unsigned tier_served[HOSTS];
  longint unsigned plain_served[HOSTS];
  int waiting[HOSTS];
  int longest[HOSTS];
  int bound[HOSTS];
  bit backlogged[HOSTS];
  bit checking;

  // Serve the grant of each arbiter at the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      now++;
      for (int h = 0; h < HOSTS; h++) begin
        if (arb_valid && arb_onehot[h]) begin
          tier_wait_sum[h] += now - tier_queue[h].pop_front();
          tier_served[h]++;
          waiting[h] = 0;
        end else if (arb_eligible[h]) begin
          waiting[h]++;
          if (checking) begin
            if (waiting[h] > longest[h]) longest[h] = waiting[h];
            check(waiting[h] < bound[h], $sformatf(
                  "host %0d waited %0d cycles, bound T %0d (weights %p, burst %0d)",
                  h,
                  waiting[h],
                  bound[h],
                  weight,
                  burst
                  ));
          end
        end else begin
          waiting[h] = 0;
        end
        if (plain_valid && plain_onehot[h]) begin
          plain_wait_sum[h] += now - plain_queue[h].pop_front();
          plain_served[h]++;
        end
      end
    end
  end

  // Offer the heads and add arrivals at the falling edge
  task automatic arrive(int percent[HOSTS]);
    @(negedge clk);
    for (int h = 0; h < HOSTS; h++) begin
      if (backlogged[h]) begin
        while (tier_queue[h].size() < 4) tier_queue[h].push_back(now);
        while (plain_queue[h].size() < 4) plain_queue[h].push_back(now);
      end else if ($urandom_range(999) < percent[h]) begin
        tier_queue[h].push_back(now);
        plain_queue[h].push_back(now);
      end
      arb_eligible[h]   = (tier_queue[h].size() != 0);
      plain_eligible[h] = (plain_queue[h].size() != 0);
    end
  endtask

  task automatic clear_queues();
    for (int h = 0; h < HOSTS; h++) begin
      tier_queue[h].delete();
      plain_queue[h].delete();
      tier_wait_sum[h] = 0;
      plain_wait_sum[h] = 0;
      tier_served[h] = 0;
      plain_served[h] = 0;
      waiting[h] = 0;
      longest[h] = 0;
      backlogged[h] = 1'b0;
    end
    arb_eligible   = '0;
    plain_eligible = '0;
  endtask

  task automatic restart();
    @(negedge clk);
    rst_n = 1'b0;
    clear_queues();
    model_reset();
    offered = 1'b0;
    charge = '0;
    refund = '0;
    empty = '1;
    request = '0;
    now = 0;
    #2 rst_n = 1'b1;

    // Let the weight sum and the limits settle before any charge
    repeat (4) @(negedge clk);
  endtask

  // Host 0 is always backlogged and takes more than its share, host 1 asks for exactly its
  // weighted share, and the others for half of theirs
  task automatic share_phase(int cycles);
    int percent[HOSTS];
    real tier_mean;
    real plain_mean;
    restart();
    backlogged[0] = 1'b1;
    for (int h = 1; h < HOSTS; h++) percent[h] = (1000 * quantum(h)) / total() / ((h == 1) ? 1 : 2);
    percent[0] = 0;
    repeat (cycles) arrive(percent);
    for (int h = 1; h < HOSTS; h++) begin
      tier_mean  = real'(tier_wait_sum[h]) / real'(tier_served[h]);
      plain_mean = real'(plain_wait_sum[h]) / real'(plain_served[h]);
      $display(
          "share: host %0d at %0d per 1000 cycles, mean wait %0.2f with the tier, %0.2f without, backlog %0d and %0d",
          h, percent[h], tier_mean, plain_mean, tier_queue[h].size(), plain_queue[h].size());
      check(tier_mean < plain_mean, $sformatf(
            "share: host %0d waits %0.2f with the tier against %0.2f without",
            h,
            tier_mean,
            plain_mean
            ));
      check(tier_mean <= 4.0, $sformatf(
            "share: host %0d waits %0.2f on average with the tier, limit 4", h, tier_mean));
      check(tier_queue[h].size() <= 8, $sformatf(
            "share: host %0d ends with %0d waiting", h, tier_queue[h].size()));
    end
    check(tier_served[0] > 0, "share: the backlogged host was never served");
  endtask

  // Grant bound of Channel sharing, every cycle offered
  function automatic int grant_bound(int h);
    int others = 0;
    int b = (burst == 0) ? 1 : int'(burst);
    for (int i = 0; i < HOSTS; i++) if (i != h) others += quantum(i);
    return ((b + 1) * total() + quantum(h) - 1) / quantum(h) + RATE_LAG + others;
  endfunction

  // One host alone at full rate, then every host
  task automatic bound_phase(int alone, int alone_cycles, int all_cycles);
    int none[HOSTS];
    restart();
    for (int h = 0; h < HOSTS; h++) begin
      none[h]  = 0;
      bound[h] = grant_bound(h);
    end
    backlogged[alone] = 1'b1;
    repeat (alone_cycles) arrive(none);
    checking = 1'b1;
    for (int h = 0; h < HOSTS; h++) begin
      backlogged[h]  = 1'b1;
      tier_served[h] = 0;
    end
    repeat (all_cycles) arrive(none);
    checking = 1'b0;
    for (int h = 0; h < HOSTS; h++) begin
      check(tier_served[h] > 0, $sformatf("bound: host %0d never granted", h));
    end
    $display("bound: weights %p, burst %0d, host %0d alone first: longest waits %p against %p",
             weight, burst, alone, longest, bound);
    check(longest[alone] * 2 > bound[alone], $sformatf(
          "bound: host %0d waited at most %0d, not near its bound %0d",
          alone,
          longest[alone],
          bound[alone]
          ));
  endtask

  // Grants of backlogged hosts follow the weights
  task automatic weight_phase(int cycles);
    int none[HOSTS];
    restart();
    for (int h = 0; h < HOSTS; h++) begin
      none[h] = 0;
      backlogged[h] = 1'b1;
    end
    repeat (cycles) arrive(none);
    for (int h = 0; h < HOSTS; h++) begin
      real share = real'(tier_served[h]) / real'(now);
      real wanted = real'(quantum(h)) / real'(total());
      check(share > wanted - 0.01 && share < wanted + 0.01, $sformatf(
            "weights %p: host %0d took %0.4f of the grants, weight share %0.4f",
            weight,
            h,
            share,
            wanted
            ));
    end
  endtask

  initial begin
    checking = 1'b0;
    set_weights(1, 1, 1, 1);
    burst  = BURST_W'(16);
    window = WINDOW_W'(64);
    restart();

    // Counters against the model, at both limits
    set_weights(1, 2, 3, 4);
    counter_phase("weights 1 to 4", 2, 8);
    set_weights(0, 255, 0, 255);
    counter_phase("weights 0 and 255", 1, 0);
    set_weights(255, 255, 255, 255);
    counter_phase("weights 255", 63, 1023);
    set_weights(0, 0, 0, 0);
    counter_phase("weights 0, burst 0", 0, 3);

    // A host at exactly its share against a backlogged one
    set_weights(1, 1, 1, 1);
    burst  = BURST_W'(16);
    window = WINDOW_W'(64);
    share_phase(40000);
    set_weights(2, 1, 3, 2);
    share_phase(40000);

    // Grant bound after one host ran alone, then every host backlogged
    set_weights(1, 1, 1, 1);
    bound_phase(0, 2000, 3000);
    set_weights(1, 2, 3, 4);
    burst = BURST_W'(4);
    bound_phase(0, 2000, 3000);
    bound_phase(3, 2000, 3000);
    set_weights(0, 255, 1, 255);
    burst = BURST_W'(1);
    bound_phase(0, 3000, 6000);
    set_weights(255, 0, 255, 0);
    burst  = BURST_W'(0);
    window = WINDOW_W'(0);
    bound_phase(1, 3000, 6000);

    // Shares of backlogged hosts, weights 0 and 255 included
    burst  = BURST_W'(16);
    window = WINDOW_W'(64);
    set_weights(255, 0, 1, 255);
    weight_phase(40000);
    set_weights(3, 1, 2, 2);
    weight_phase(20000);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "gx_rate_tier_tb: FAIL");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "gx_rate_tier_tb: timeout");
  end

endmodule
