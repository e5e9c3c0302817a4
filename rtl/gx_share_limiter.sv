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
  localparam int unsigned BUCKETS = 17;
  localparam int unsigned BUCKET_LOG2 = WINDOW_LOG2 - 4;
  localparam int unsigned BUCKET_INDEX_W = 5;
  localparam logic [BUCKET_INDEX_W-1:0] LAST_BUCKET = BUCKET_INDEX_W'(BUCKETS - 1);
  localparam int unsigned BUCKET_W = BUCKET_LOG2 + 1;
  localparam int unsigned RECENT_W = WINDOW_LOG2 + 2;

  logic [WINDOW_LOG2-1:0] level;
  logic [SUM_W-1:0] filled;
  logic [SUM_W-1:0] spent;
  logic paced_allow;

  logic [SHARE_W-1:0] share_last;
  logic share_cut;
  logic [BUCKETS-1:0] bucket_old;
  logic [BUCKET_LOG2-1:0] bucket_age;
  logic [BUCKET_INDEX_W-1:0] bucket_index;
  logic [BUCKET_INDEX_W-1:0] bucket_next;
  logic [BUCKETS-1:0][BUCKET_W-1:0] bucket;
  logic [RECENT_W-1:0] recent;
  logic recent_room;

  // Refill by share every cycle
  // The stored level stays below one transfer, so any window of 2^WINDOW_LOG2
  // cycles holds at most share transfers and no burst can build up. A cost is
  // paid only when the subordinate accepts, at least one cycle after issue,
  // so issue is allowed one refill early. Otherwise the cap would clip that
  // refill and the class would lose part of its share.
  assign filled = SUM_W'(level) + SUM_W'(share);
  assign paced_allow = (filled + SUM_W'(share) >= COST);

  // Clamp at zero, because share may be lowered while a transfer waits
  assign spent = !transfer ? filled : (filled >= COST) ? filled - COST : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= '0;
    end else begin
      level <= (spent > LEVEL_MAX) ? LEVEL_MAX[WINDOW_LOG2-1:0] : spent[WINDOW_LOG2-1:0];
    end
  end

  // Count recent transfers in buckets of 1/16 window
  // Sixteen whole buckets and the one being filled cover the trailing window
  // and up to one bucket more, so the sum never counts fewer transfers than
  // the window holds.
  assign bucket_next = (bucket_index == LAST_BUCKET) ? '0 : bucket_index + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_age <= '0;
      bucket_index <= '0;
      bucket <= '0;
    end else begin
      bucket_age <= bucket_age + 1'b1;
      for (int b = 0; b < BUCKETS; b++) begin
        if (bucket_age == '1 && bucket_next == BUCKET_INDEX_W'(b)) begin
          bucket[b] <= '0;
        end else if (transfer && bucket_index == BUCKET_INDEX_W'(b)) begin
          bucket[b] <= bucket[b] + 1'b1;
        end
      end
      if (bucket_age == '1) begin
        bucket_index <= bucket_next;
      end
    end
  end

  // Sum the buckets
  always_comb begin
    recent = '0;
    for (int b = 0; b < BUCKETS; b++) begin
      recent += RECENT_W'(bucket[b]);
    end
  end

  // Hold the class after a cut until the trailing window is under the new share
  // Without this a window that straddles a cut could hold the old share's
  // transfers and then the new share's on top. The margin of one covers a
  // transfer accepted in this cycle, which the buckets do not show yet.
  // The hold lasts only while a bucket still counts transfers from before
  // the cut. A fixed hold of a whole window also counted the transfers paced
  // at the new share, and near its end it stopped the class for up to a
  // bucket although no old transfer was left.
  assign share_cut   = share < share_last;
  assign recent_room = SUM_W'(recent) + SUM_W'(1) < SUM_W'(share);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_last <= '0;
      bucket_old <= '0;
    end else begin
      share_last <= share;
      for (int b = 0; b < BUCKETS; b++) begin
        if (bucket_age == '1 && bucket_next == BUCKET_INDEX_W'(b)) begin
          bucket_old[b] <= 1'b0;
        end else if (share_cut) begin
          bucket_old[b] <= bucket[b] != '0 || (transfer && bucket_index == BUCKET_INDEX_W'(b));
        end
      end
    end
  end

  assign allow = paced_allow && (bucket_old == '0 || recent_room) && !share_cut;

`ifndef SYNTHESIS
  logic [BUCKETS-1:0] bucket_filled;

  always_comb begin
    for (int b = 0; b < BUCKETS; b++) begin
      bucket_filled[b] = bucket[b] != '0;
    end
  end

  a_bucket_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) bucket_index <= LAST_BUCKET);

  a_bucket_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) transfer |-> bucket[bucket_index] != '1);

  a_old_counted :
  assert property (@(posedge clk) disable iff (!rst_n) (bucket_old & ~bucket_filled) == '0);

  a_transfer_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(transfer));
`endif

endmodule
