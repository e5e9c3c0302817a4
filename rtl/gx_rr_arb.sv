// Round-robin arbiter

module gx_rr_arb #(
    parameter int unsigned N = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] request,
    input logic advance,
    output logic [N-1:0] grant,
    output logic [($clog2(N) > 0 ? $clog2(N) - 1 : 0):0] grant_index,
    output logic grant_valid
);

  localparam int unsigned INDEX_W = ($clog2(N) > 0) ? $clog2(N) : 1;
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(N - 1);

  logic [INDEX_W-1:0] pointer;
  logic [N-1:0] upper_request;
  logic [N-1:0] upper_grant;
  logic [N-1:0] lower_grant;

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

  // Encode the grant
  always_comb begin
    grant_index = '0;
    for (int i = 0; i < N; i++) begin
      grant_index |= grant[i] ? INDEX_W'(i) : '0;
    end
  end

  // Move past the winner on advance
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (advance && grant_valid) begin
      pointer <= (grant_index == LAST_INDEX) ? '0 : grant_index + INDEX_W'(1);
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
