// Weighted deficit round robin over hosts

module gx_chan_wdrr #(
    parameter int unsigned HOSTS = 8,
    parameter int unsigned WEIGHT_W = 8,
    parameter int unsigned CREDIT_W = 12
) (
    input logic clk,
    input logic rst_n,

    input logic [HOSTS-1:0]               eligible,
    input logic [HOSTS-1:0][WEIGHT_W-1:0] weight,

    // The grant was taken
    input logic load,
    // The candidate of each host costs one line if it is granted
    input logic [HOSTS-1:0] costly,
    // Extra charges, one line each
    input logic [HOSTS-1:0] charge,

    output logic                                       grant_valid,
    output logic [(HOSTS > 1 ? $clog2(HOSTS) : 1)-1:0] grant_host,
    output logic [                          HOSTS-1:0] grant_onehot
);

  localparam int unsigned HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam int unsigned WIDE_W = CREDIT_W + 2;
  localparam int CREDIT_MIN = -(2 ** (CREDIT_W - 1));

  typedef logic signed [CREDIT_W-1:0] credit_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  credit_t credit[HOSTS];
  credit_t quantum[HOSTS];
  credit_t kept_credit[HOSTS];
  credit_t turned_credit[HOSTS];
  logic [HOSTS-1:0] pending_charge;
  logic [HOSTS-1:0] pending_extra;
  logic [HOSTS-1:0] at_least_zero;
  logic [HOSTS-1:0] above_zero;
  logic [HOSTS-1:0] above_one;
  logic [HOSTS-1:0][2:0] kept_flags;
  logic [HOSTS-1:0][2:0] turned_flags;
  logic [HOSTS-1:0] positive;
  logic [HOSTS-1:0] renewable;
  logic [HOST_W-1:0] current;
  logic [HOSTS-1:0] upper;
  logic [HOSTS-1:0] upper_pick;
  logic [HOSTS-1:0] lower_pick;
  logic [HOSTS-1:0] next_onehot;
  logic [HOST_W-1:0] next_host;
  logic next_valid;
  logic stay;
  logic turn;

  if (CREDIT_W <= WEIGHT_W + 1) begin : g_width_check
    $error("gx_chan_wdrr: CREDIT_W must exceed WEIGHT_W + 1");
  end

  // Register the quanta
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < HOSTS; h++) begin
        quantum[h] <= credit_t'(1);
      end
    end else begin
      for (int h = 0; h < HOSTS; h++) begin
        quantum[h] <= (weight[h] == '0) ? credit_t'(1) : credit_t'(weight[h]);
      end
    end
  end

  // Read each credit as corrected by last cycle's grant
  // The grant is known late in the cycle, so it is applied a cycle later and
  // meanwhile taken into account here. An extra charge is applied a cycle
  // later too, and only then seen. A grant cancelled later keeps its cost, so
  // that the turn it used is not given again.
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      wide_t topped;
      topped = wide_t'(credit[h]) + wide_t'(quantum[h]);
      if (pending_charge[h]) begin
        positive[h]  = above_one[h];
        renewable[h] = (topped > 1);
      end else begin
        positive[h]  = above_zero[h];
        renewable[h] = (topped > 0);
      end
    end
  end

  // Stay while the current host has credit and a head
  assign stay = eligible[current] && positive[current];

  // Find the next eligible host, the current one last
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      upper[h] = eligible[h] && (HOST_W'(h) > current);
    end
  end

  assign upper_pick  = upper & (~upper + HOSTS'(1));
  assign lower_pick  = eligible & (~eligible + HOSTS'(1));
  assign next_onehot = (upper != '0) ? upper_pick : lower_pick;
  assign next_valid  = (eligible != '0);

  always_comb begin
    next_host = '0;
    for (int h = 0; h < HOSTS; h++) begin
      next_host |= next_onehot[h] ? HOST_W'(h) : '0;
    end
  end

  // Grant the current host or start the next turn
  // A turn starts with the quantum, less any debt, and never with more, so a
  // host that sat out keeps no savings.
  assign turn = !stay && next_valid;
  // Grant the next host in debt too when no eligible host could be granted,
  // so that debt alone never leaves the channel idle.
  assign grant_valid = stay || (next_valid && (renewable[next_host]
      || (eligible & renewable) == '0));
  assign grant_host = stay ? current : next_host;
  assign grant_onehot = !grant_valid ? '0 : stay ? HOSTS'(1) << current : next_onehot;

  // Work out the credit a host ends the cycle with, in its turn or not
  // The pending charges are registered, so only the choice between the two
  // waits for the turn.
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      wide_t kept;
      wide_t turned;
      kept = wide_t'(credit[h]) - wide_t'(pending_charge[h]) - wide_t'(pending_extra[h]);
      turned = (kept > 0) ? wide_t'(quantum[h]) : kept + wide_t'(quantum[h]);
      kept_credit[h] = (kept < wide_t'(CREDIT_MIN)) ? credit_t'(CREDIT_MIN) : credit_t'(kept);
      turned_credit[h] = (turned < wide_t'(CREDIT_MIN)) ? credit_t'(CREDIT_MIN) : credit_t'(turned);
      kept_flags[h] = {kept_credit[h] > 1, kept_credit[h] > 0, kept_credit[h] >= 0};
      turned_flags[h] = {turned_credit[h] > 1, turned_credit[h] > 0, turned_credit[h] >= 0};
    end
  end

  // Update credits, pending amounts and the turn
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current <= '0;
      pending_charge <= '0;
      pending_extra <= '0;
      above_one <= '0;
      above_zero <= '0;
      at_least_zero <= '1;
      for (int h = 0; h < HOSTS; h++) begin
        credit[h] <= '0;
      end
    end else begin
      if (turn) begin
        current <= next_host;
      end
      for (int h = 0; h < HOSTS; h++) begin
        logic starts;
        starts = turn && next_host == HOST_W'(h);
        credit[h] <= starts ? turned_credit[h] : kept_credit[h];
        {above_one[h], above_zero[h], at_least_zero[h]} <= starts ? turned_flags[h] : kept_flags[h];
        pending_charge[h] <= load && grant_host == HOST_W'(h) && costly[h];
        pending_extra[h] <= charge[h];
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar h = 0; h < HOSTS; h++) begin : g_host_checks
    a_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
      above_zero[h] == (credit[h] > 0) && above_one[h] == (credit[h] > 1)
      && at_least_zero[h] == (credit[h] >= 0));

    a_credit_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) credit[h] <= credit_t'(2 ** WEIGHT_W));

  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid |-> grant_onehot == HOSTS'(1) << grant_host);

  a_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> eligible[grant_host]);

  a_load_granted :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> grant_valid);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({eligible, load, charge}));
`endif

endmodule
