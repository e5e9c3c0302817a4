// Promotion thresholds

module gx_policy_threshold
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE,
    localparam int unsigned PERIOD_LOG2_MAX = 26,
    localparam int unsigned ELAPSED_W = PERIOD_LOG2_MAX + GX_SKETCH_W + 1,
    localparam int unsigned SCALED_W = ELAPSED_W + GX_HIST_BINS - 1
) (
    input logic clk,
    input logic rst_n,
    input gx_regs_t regs,
    input logic epoch_advance,
    input logic [CFG.hosts-1:0][GX_HIST_BINS-1:0][GX_HIST_W-1:0] hist,
    input logic [GX_COUNT_W-1:0] headroom[CFG.hosts],

    // Time since the epoch began
    output logic [4:0] period_log2,
    output logic [SCALED_W-1:0] fraction_mask,
    output logic [ELAPSED_W-1:0] elapsed_floor,

    // Threshold bin of each host, 16 for none
    output logic [4:0] threshold[CFG.hosts],
    output logic threshold_busy
);

  // Sizes
  localparam int unsigned HOSTS = CFG.hosts;
  localparam int unsigned HOST_INDEX_W = gx_log2(HOSTS);
  localparam int unsigned BIN_W = 5;
  localparam int unsigned ROOM_W = GX_HIST_W + 1;
  localparam int unsigned PERIOD_LOG2_MIN = 12;
  localparam int unsigned FLOOR_SHIFT = 4;
  localparam logic [HOST_INDEX_W-1:0] LAST_HOST = HOST_INDEX_W'(HOSTS - 1);
  localparam logic [BIN_W-1:0] NO_THRESHOLD = BIN_W'(GX_HIST_BINS);

  // The tracker shows the finished histograms a few cycles after the advance,
  // once its sketch pipelines have turned over, so the threshold scan starts
  // this many cycles after it. An assertion checks that the histograms hold
  // still from then on.
  localparam int unsigned HIST_LAG = 16;
  localparam int unsigned LAG_W = $clog2(HIST_LAG + 1);

  // Lowest bin whose count fits, or 16
  function automatic logic [BIN_W-1:0] first_fit(logic [GX_HIST_BINS-1:0] fitting);
    logic [BIN_W-1:0] bin;
    bin = NO_THRESHOLD;
    for (int index = GX_HIST_BINS - 1; index >= 0; index--) begin
      if (fitting[index]) begin
        bin = BIN_W'(index);
      end
    end
    return bin;
  endfunction

  function automatic logic [ROOM_W-1:0] room_limit(logic [GX_COUNT_W-1:0] value);
    return (value > GX_COUNT_W'({ROOM_W{1'b1}})) ? '1 : ROOM_W'(value);
  endfunction

  // Epoch timer
  logic [ELAPSED_W-1:0] elapsed;
  logic [ELAPSED_W-1:0] scaled_floor;

  // Histogram rows and their fit
  logic [LAG_W-1:0] hist_wait;
  logic threshold_run;
  logic [HOST_INDEX_W-1:0] threshold_host;
  logic row_valid;
  logic [HOST_INDEX_W-1:0] row_host;
  logic [GX_HIST_BINS-1:0][GX_HIST_W-1:0] row;
  logic [ROOM_W-1:0] row_room;
  logic fits_valid;
  logic [HOST_INDEX_W-1:0] fits_host;
  logic [GX_HIST_BINS-1:0] fits;

  // Count cycles since the epoch began
  // The period is copied next to its shifters, which it drives with a large
  // fan-out, and its fraction mask is formed one cycle ahead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_log2 <= 5'(PERIOD_LOG2_MIN);
      fraction_mask <= '0;
      elapsed <= '0;
      elapsed_floor <= '0;
    end else begin
      period_log2   <= regs.epoch_period_log2;
      fraction_mask <= ~({SCALED_W{1'b1}} << period_log2);
      if (epoch_advance) begin
        elapsed <= '0;
      end else if (elapsed != '1) begin
        elapsed <= elapsed + ELAPSED_W'(1);
      end
      elapsed_floor <= (elapsed > scaled_floor) ? elapsed : scaled_floor;
    end
  end

  assign scaled_floor = ELAPSED_W'(1) << (period_log2 - 5'(FLOOR_SHIFT));

  // Wait for the finished histograms, then copy one host's row per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_wait <= '0;
      threshold_run <= 1'b0;
      threshold_host <= '0;
    end else if (epoch_advance) begin
      hist_wait <= LAG_W'(HIST_LAG);
      threshold_run <= 1'b0;
    end else if (hist_wait != '0) begin
      hist_wait <= hist_wait - LAG_W'(1);
      threshold_run <= hist_wait == LAG_W'(1);
      threshold_host <= '0;
    end else if (threshold_run) begin
      threshold_run  <= threshold_host != LAST_HOST;
      threshold_host <= threshold_host + HOST_INDEX_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid  <= 1'b0;
      fits_valid <= 1'b0;
    end else begin
      row_valid  <= threshold_run;
      fits_valid <= row_valid;
    end
  end

  // Compare every bin with the headroom
  always_ff @(posedge clk) begin
    row_host <= threshold_host;
    row <= hist[threshold_host];
    row_room <= room_limit(headroom[threshold_host]);
    fits_host <= row_host;
    for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
      fits[bin] <= ROOM_W'(row[bin]) <= row_room;
    end
  end

  // Store the lowest bin that fits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int host = 0; host < HOSTS; host++) begin
        threshold[host] <= NO_THRESHOLD;
      end
    end else if (fits_valid) begin
      threshold[fits_host] <= first_fit(fits);
    end
  end

  assign threshold_busy = hist_wait != '0 || threshold_run || row_valid || fits_valid;

`ifndef SYNTHESIS
  // The finished histograms hold still while the thresholds are derived
  a_hist_stable :
  assert property (@(posedge clk) disable iff (!rst_n) threshold_run || row_valid |-> $stable(
      hist
  ) || epoch_advance);

  a_period_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(period_log2) >= PERIOD_LOG2_MIN && 32'(period_log2) <= PERIOD_LOG2_MAX);
`endif

endmodule
