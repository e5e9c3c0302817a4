// Class share limiter

module gx_share_limiter #(
    parameter int unsigned SHARE_W = 13,
    parameter int unsigned WINDOW_LOG2 = 12
) (
    input logic clk,
    input logic rst_n,

    // Transfers allowed per window of 2^WINDOW_LOG2 cycles
    input logic [SHARE_W-1:0] share,
    // A class transfer was accepted by the subordinate
    input logic transfer,

    // A transfer issued now may be accepted from the next cycle on
    output logic allow
);

  localparam int unsigned SUM_W = ((SHARE_W > WINDOW_LOG2) ? SHARE_W : WINDOW_LOG2) + 2;
  localparam logic [SUM_W-1:0] COST = SUM_W'(1) << WINDOW_LOG2;
  localparam logic [SUM_W-1:0] LEVEL_MAX = COST - SUM_W'(1);

  logic [WINDOW_LOG2-1:0] level;
  logic [SUM_W-1:0] filled;
  logic [SUM_W-1:0] spent;

  // Refill by share every cycle
  // The stored level stays below one transfer, so any window of 2^WINDOW_LOG2
  // cycles holds at most share transfers and no burst can build up. A cost is
  // paid only when the subordinate accepts, at least one cycle after issue,
  // so issue is allowed one refill early. Otherwise the cap would clip that
  // refill and the class would lose part of its share.
  assign filled = SUM_W'(level) + SUM_W'(share);
  assign allow  = (filled + SUM_W'(share) >= COST);

  // Clamp at zero, because share may be lowered while a transfer waits
  assign spent  = !transfer ? filled : (filled >= COST) ? filled - COST : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= '0;
    end else begin
      level <= (spent > LEVEL_MAX) ? LEVEL_MAX[WINDOW_LOG2-1:0] : spent[WINDOW_LOG2-1:0];
    end
  end

`ifndef SYNTHESIS
  a_transfer_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(transfer));
`endif

endmodule
