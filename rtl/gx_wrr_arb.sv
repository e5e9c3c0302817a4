// Weighted round-robin arbiter

module gx_wrr_arb #(
    parameter int unsigned N = 8,
    parameter int unsigned WEIGHT_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] request,
    input logic [N-1:0][WEIGHT_W-1:0] weight,
    input logic advance,
    output logic [N-1:0] grant,
    output logic [($clog2(N) > 0 ? $clog2(N) - 1 : 0):0] grant_index,
    output logic grant_valid
);

  localparam int unsigned INDEX_W = ($clog2(N) > 0) ? $clog2(N) : 1;
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(N - 1);

  logic [INDEX_W-1:0] pointer;
  logic [WEIGHT_W-1:0] used;
  logic [N-1:0] upper_request;
  logic [N-1:0] upper_grant;
  logic [N-1:0] lower_grant;
  logic [WEIGHT_W-1:0] grant_weight;
  logic [WEIGHT_W-1:0] turn_count;
  logic turn_done;

  // Requests at or above the pointer
  always_comb begin
    for (int i = 0; i < N; i++) begin
      upper_request[i] = request[i] && (INDEX_W'(i) >= pointer);
    end
  end

  // Pick the lowest request of each half
  assign upper_grant = upper_request & (~upper_request + N'(1));
  assign lower_grant = request & (~request + N'(1));

  assign grant = (upper_request != '0) ? upper_grant : lower_grant;
  assign grant_valid = (request != '0);

  // Encode the grant and select its weight
  always_comb begin
    grant_index  = '0;
    grant_weight = '0;
    for (int i = 0; i < N; i++) begin
      grant_index |= grant[i] ? INDEX_W'(i) : '0;
      grant_weight |= grant[i] ? weight[i] : '0;
    end
  end

  // Count advances in the current turn
  // A grant away from the pointer starts a new turn, so a holder that dropped
  // its request has lost the rest of its turn. Weight 0 counts as 1.
  assign turn_count = (grant_index == pointer) ? used + WEIGHT_W'(1) : WEIGHT_W'(1);
  assign turn_done  = (turn_count >= grant_weight);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= '0;
      used <= '0;
    end else if (advance && grant_valid) begin
      if (turn_done) begin
        pointer <= (grant_index == LAST_INDEX) ? '0 : grant_index + INDEX_W'(1);
        used <= '0;
      end else begin
        pointer <= grant_index;
        used <= turn_count;
      end
    end
  end

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (request != '0));

  a_grant_index :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_index]);

  a_advance_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(advance));
`endif

endmodule
