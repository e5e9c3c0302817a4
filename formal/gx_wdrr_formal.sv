// Proof harness of the channel arbiter, its rate tier and the class share limiter

module gx_wdrr_formal #(
    parameter int unsigned HOSTS = 2,
    parameter int unsigned SHARE = 512,
    // Weights are held below WEIGHT_LIMIT
    parameter int unsigned WEIGHT_LIMIT = 4
) (
    input logic clk,
    input logic rst_n,

    // Free inputs
    input logic [HOSTS-1:0] eligible,
    input logic [HOSTS-1:0] empty,
    input logic [HOSTS-1:0] costly,
    input logic [HOSTS-1:0] refund,
    input logic [HOSTS-1:0] charge,
    input logic             class_want,
    input logic             class_charged
);

  localparam int unsigned HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam int unsigned SHARE_W = 13;
  localparam int unsigned BURST_W = 2;
  localparam int unsigned WINDOW_W = 2;

  logic started = 1'b0;
  logic [HOSTS-1:0][7:0] weight;
  logic [BURST_W-1:0] burst;
  logic [WINDOW_W-1:0] window;
  logic [HOSTS-1:0] tiered;
  logic [HOSTS-1:0] in_rate;
  logic [HOSTS-1:0][1:0] rate_charge;
  logic load;
  logic grant_valid;
  logic [HOST_W-1:0] grant_host;
  logic [HOSTS-1:0] grant_onehot;
  logic allow;
  logic class_issue;
  logic class_pending;

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk) started || !rst_n);

  // Hold the weights at any value below the limit, the burst below 4 and the window below 4
  // The registers have no reset, so the proof starts them from every value. The
  // limits keep the runs short enough for the proof to finish in minutes.
  always_ff @(posedge clk) begin
    weight <= weight;
    burst  <= burst;
    window <= window;
  end

  // A host with a head has something queued
  m_eligible_queued :
  assume property (@(posedge clk) (eligible & empty) == '0);

  for (genvar h = 0; h < HOSTS; h++) begin : g_weight
    m_weight_small :
    assume property (@(posedge clk) 32'(weight[h]) < WEIGHT_LIMIT);
  end

  // Issue class transfers through the limiter
  // A class transfer is accepted in the cycle after its issue, because the
  // memory accepts every cycle, and only one waits for acceptance at a time.
  assign class_issue = class_want && allow && !class_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_pending <= 1'b0;
    end else begin
      class_pending <= class_issue;
    end
  end

  gx_share_limiter #(
      .SHARE_W(SHARE_W),
      .WINDOW_LOG2(12)
  ) u_limiter (
      .clk(clk),
      .rst_n(rst_n),
      .share(SHARE_W'(SHARE)),
      .transfer(class_pending),
      .allow(allow)
  );

  // Take every grant that class traffic leaves
  assign load = grant_valid && !class_issue;

  // Rank the hosts by rate
  // A class transfer charged to a host leaves the cycle offered. Any host may
  // be charged in any cycle, and any grant may be refunded later.
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      rate_charge[h] = 2'(load && grant_onehot[h] && costly[h]) + 2'(charge[h]);
    end
  end

  gx_rate_tier #(
      .HOSTS(HOSTS),
      .WEIGHT_W(8),
      .BURST_W(BURST_W),
      .WINDOW_W(WINDOW_W),
      .CHARGE_W(2)
  ) u_rate (
      .clk(clk),
      .rst_n(rst_n),
      .weight(weight),
      .burst(burst),
      .window(window),
      .offered(!class_issue || class_charged),
      .charge(rate_charge),
      .refund(refund),
      .empty(empty),
      .request(eligible),
      .in_rate(in_rate),
      .tiered(tiered)
  );

  gx_chan_wdrr #(
      .HOSTS(HOSTS),
      .WEIGHT_W(8),
      .CREDIT_W(12)
  ) u_wdrr (
      .clk(clk),
      .rst_n(rst_n),
      .eligible(tiered),
      .weight(weight),
      .load(load),
      .costly(costly),
      .charge(charge),
      .grant_valid(grant_valid),
      .grant_host(grant_host),
      .grant_onehot(grant_onehot)
  );

  gx_wdrr_props #(
      .HOSTS(HOSTS),
      .WEIGHT_W(8),
      .SHARE_W(SHARE_W),
      .RUN_W(12),
      .HOLD_EXCUSES(1'b0)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .eligible(eligible),
      .weight(weight),
      .load(load),
      .costly(costly),
      .charge(charge),
      .grant_valid(grant_valid),
      .grant_host(grant_host),
      .turn(u_wdrr.turn),
      .next_host(u_wdrr.next_host),
      .credit_nonnegative(u_wdrr.at_least_zero),
      .burst(6'(burst)),
      .share(SHARE_W'(SHARE))
  );

  // Reach a wait that a class transfer lengthens
  if (SHARE != 0) begin : g_class_cover
    c_wait_with_class :
    cover property (@(posedge clk) disable iff (!rst_n)
        class_issue && u_props.checked[0] && 32'(u_props.run_now[0]) >= 2);
  end

  // Reach a wait that the climb of a counter from its floor lengthens
  c_wait_past_quanta :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_props.checked[0] && 32'(u_props.run_now[0]) > 32'(u_props.others[0]) + 2
      && refund != '0);

endmodule
