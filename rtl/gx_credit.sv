// Credit counter

module gx_credit #(
    parameter int unsigned MAX = 16,
    parameter int unsigned INIT = MAX,
    parameter int unsigned TAKE_W = 1,
    parameter int unsigned GIVE_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [TAKE_W-1:0] take,
    input logic [GIVE_W-1:0] give,
    output logic [$clog2(MAX+1)-1:0] avail
);

  localparam int unsigned AVAIL_W = $clog2(MAX + 1);
  localparam int unsigned WIDEST_W = (AVAIL_W > GIVE_W) ?
      ((AVAIL_W > TAKE_W) ? AVAIL_W : TAKE_W) : ((GIVE_W > TAKE_W) ? GIVE_W : TAKE_W);
  localparam int unsigned SUM_W = WIDEST_W + 1;
  localparam logic [SUM_W-1:0] MAX_SUM = SUM_W'(MAX);

  logic [SUM_W-1:0] avail_sum;

  if (INIT > MAX) begin : g_init_check
    $error("gx_credit: INIT must not exceed MAX");
  end

  // Next balance
  // The sum is a bit wider than every operand so that the assertions see a
  // balance above MAX before it is cut to the width of avail.
  assign avail_sum = SUM_W'(avail) + SUM_W'(give) - SUM_W'(take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail <= AVAIL_W'(INIT);
    end else begin
      avail <= AVAIL_W'(avail_sum);
    end
  end

`ifndef SYNTHESIS
  a_take_within_avail :
  assert property (@(posedge clk) disable iff (!rst_n) SUM_W'(take) <= SUM_W'(avail));

  a_never_above_max :
  assert property (@(posedge clk) disable iff (!rst_n)
    SUM_W'(take) > SUM_W'(avail) || avail_sum <= MAX_SUM);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({take, give}));
`endif

endmodule
