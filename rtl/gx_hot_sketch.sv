// Count-min sketch of one far channel

module gx_hot_sketch
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    // Sample, and the marker of the first cycle of a new epoch
    input logic sample_valid,
    input logic [GX_HOST_W-1:0] sample_host,
    input logic [GX_POOL_PAGE_W-1:0] sample_page,
    input logic epoch_start,
    // Estimate four cycles later, with the marker delayed alike
    output logic estimate_valid,
    output logic [GX_HOST_W-1:0] estimate_host,
    output logic [GX_POOL_PAGE_W-1:0] estimate_page,
    output logic [GX_SKETCH_W-1:0] estimate,
    output logic estimate_epoch_start
);

  localparam int unsigned ROWS = CFG.sketch_rows;
  localparam int unsigned COLUMNS = CFG.sketch_cols;
  localparam int unsigned COLUMN_W = $clog2(COLUMNS);
  localparam int unsigned SLICES = (GX_POOL_PAGE_W + COLUMN_W - 1) / COLUMN_W;
  localparam int unsigned PADDED_W = SLICES * COLUMN_W;
  localparam logic [GX_SKETCH_W-1:0] COUNT_MAX = '1;

  typedef logic [COLUMN_W-1:0] column_t;
  typedef logic [ROWS-1:0][COLUMN_W-1:0] columns_t;
  typedef logic [ROWS-1:0][GX_SKETCH_W-1:0] counts_t;
  typedef logic [ROWS-1:0][COLUMNS-1:0] row_bits_t;

  if (ROWS < 1) begin : g_rows_check
    $error("gx_hot_sketch: sketch_rows must be at least 1");
  end
  if (COLUMNS < 2 || (COLUMNS & (COLUMNS - 1)) != 0) begin : g_columns_check
    $error("gx_hot_sketch: sketch_cols must be a power of two");
  end

  function automatic column_t rotate_left(column_t value, int unsigned amount);
    column_t rotated;
    for (int i = 0; i < COLUMN_W; i++) begin
      rotated[(i+amount)%COLUMN_W] = value[i];
    end
    return rotated;
  endfunction

  // Column of a page in one row
  // Slice k of the page is rotated left by r * k * (k + 1) / 2, which gives
  // the 0, r and 3r of the three slices of a 1,024-column row. Narrower rows
  // have more slices and carry the series on.
  function automatic column_t row_column(logic [GX_POOL_PAGE_W-1:0] page, int unsigned row);
    logic [PADDED_W-1:0] padded = PADDED_W'(page);
    column_t column = '0;
    int unsigned step = 0;
    for (int slice = 0; slice < SLICES; slice++) begin
      step += slice;
      column ^= rotate_left(padded[slice*COLUMN_W+:COLUMN_W], (step * row) % COLUMN_W);
    end
    return column;
  endfunction

  // Read stage
  logic read_valid;
  logic read_start;
  logic [GX_HOST_W-1:0] read_host;
  logic [GX_POOL_PAGE_W-1:0] read_page;
  columns_t read_column;
  logic [ROWS-1:0] read_enable;
  logic [ROWS-1:0] read_collides;

  // Add stage, while the rows return their counters
  logic add_valid;
  logic add_start;
  logic [ROWS-1:0] add_written;
  logic [ROWS-1:0] add_skipped;
  logic [GX_HOST_W-1:0] add_host;
  logic [GX_POOL_PAGE_W-1:0] add_page;
  columns_t add_column;
  counts_t row_data;
  counts_t add_count;
  counts_t add_raised;
  logic [GX_SKETCH_W-1:0] add_min;
  counts_t add_next;
  logic [ROWS-1:0] forward_write;
  logic [ROWS-1:0] forward_hold;

  // Write stage
  logic write_valid;
  logic write_live;
  logic write_start;
  logic [GX_HOST_W-1:0] write_host;
  logic [GX_POOL_PAGE_W-1:0] write_page;
  columns_t write_column;
  counts_t write_count;
  logic [GX_SKETCH_W-1:0] write_min;

  // Output stage, which also forwards what it wrote last cycle
  logic hold_valid;
  logic hold_live;
  columns_t hold_column;
  counts_t hold_count;

  // Counters written in this epoch
  // The rows are never cleared. A counter whose bit is clear reads as zero.
  row_bits_t written;

  // Register the sample and its columns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_start <= 1'b0;
    end else begin
      read_valid <= sample_valid;
      read_start <= epoch_start;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid) begin
      read_host <= sample_host;
      read_page <= sample_page;
      for (int row = 0; row < ROWS; row++) begin
        read_column[row] <= row_column(sample_page, row);
      end
    end
  end

  // Skip the read of a counter that the write stage writes in this cycle
  // The RAM must never read an address while writing it. The counter being
  // written reaches the add stage through the forward from the stage after the
  // write, so the read is not needed.
  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      read_collides[row] = write_valid && write_live && write_column[row] == read_column[row];
      read_enable[row]   = read_valid && !read_collides[row];
    end
  end

  // Rows
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    gx_ram_1r1w #(
        .WIDTH(GX_SKETCH_W),
        .DEPTH(COLUMNS),
        .WRITE_EN_W(1)
    ) u_row (
        .clk(clk),
        .read_enable(read_enable[row]),
        .read_address(read_column[row]),
        .read_data(row_data[row]),
        .write_enable(write_valid && write_live),
        .write_address(write_column[row]),
        .write_data(write_count[row])
    );
  end

  // Move the sample to the add stage
  // The marker at the read stage starts the epoch. Older samples still ahead
  // of it stop writing and forwarding, so nothing of theirs reaches the new
  // epoch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid   <= 1'b0;
      add_start   <= 1'b0;
      add_written <= '0;
      add_skipped <= '0;
    end else begin
      add_valid <= read_valid;
      add_start <= read_start;
      for (int row = 0; row < ROWS; row++) begin
        add_written[row] <= read_valid && !read_start && written[row][read_column[row]];
        add_skipped[row] <= read_valid && read_collides[row];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      add_host   <= read_host;
      add_page   <= read_page;
      add_column <= read_column;
    end
  end

  // Forward counters still on their way into the rows
  // The write stage is younger than the rows, and so is the stage after it
  // where the read of that counter was skipped. Each row compares its own
  // column, because two pages can share a counter in one row and not in the
  // others. A skipped read whose write was dropped at an epoch start reads as
  // zero.
  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      forward_write[row] = write_valid && write_live && write_column[row] == add_column[row];
      forward_hold[row]  = hold_valid && hold_live && hold_column[row] == add_column[row];
      if (forward_write[row]) begin
        add_count[row] = write_count[row];
      end else if (forward_hold[row]) begin
        add_count[row] = hold_count[row];
      end else if (add_written[row] && !add_skipped[row]) begin
        add_count[row] = row_data[row];
      end else begin
        add_count[row] = '0;
      end
      add_raised[row] = (add_count[row] == COUNT_MAX) ? COUNT_MAX :
          add_count[row] + GX_SKETCH_W'(1);
    end
  end

  // Raise only the counters at the page's smallest count
  // The others already count more than this page had, so leaving them keeps
  // the pages that share them from gaining its samples.
  always_comb begin
    add_min = add_count[0];
    for (int row = 1; row < ROWS; row++) begin
      if (add_count[row] < add_min) begin
        add_min = add_count[row];
      end
    end
    for (int row = 0; row < ROWS; row++) begin
      add_next[row] = (add_count[row] == add_min) ? add_raised[row] : add_count[row];
    end
  end

  // Move the sample to the write stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      write_live  <= 1'b0;
      write_start <= 1'b0;
    end else begin
      write_valid <= add_valid;
      write_live  <= add_valid && !read_start;
      write_start <= add_start;
    end
  end

  always_ff @(posedge clk) begin
    if (add_valid) begin
      write_host   <= add_host;
      write_page   <= add_page;
      write_column <= add_column;
      write_count  <= add_next;
    end
  end

  // Take the smallest counter as the estimate
  always_comb begin
    write_min = write_count[0];
    for (int row = 1; row < ROWS; row++) begin
      if (write_count[row] < write_min) begin
        write_min = write_count[row];
      end
    end
  end

  // Mark the counters written in this epoch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else if (read_start) begin
      written <= '0;
    end else if (write_valid && write_live) begin
      for (int row = 0; row < ROWS; row++) begin
        written[row][write_column[row]] <= 1'b1;
      end
    end
  end

  // Output stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      hold_live <= 1'b0;
      estimate_epoch_start <= 1'b0;
    end else begin
      hold_valid <= write_valid;
      hold_live <= write_valid && write_live && !read_start;
      estimate_epoch_start <= write_start;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      hold_column <= write_column;
      hold_count <= write_count;
      estimate_host <= write_host;
      estimate_page <= write_page;
      estimate <= write_min;
    end
  end

  assign estimate_valid = hold_valid;

`ifndef SYNTHESIS
  logic min_below_all;
  logic min_taken;

  always_comb begin
    min_below_all = 1'b1;
    min_taken = 1'b0;
    for (int row = 0; row < ROWS; row++) begin
      min_below_all &= write_min <= write_count[row];
      min_taken |= write_min == write_count[row];
    end
  end

  a_estimate_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) estimate_valid |-> estimate != '0);

  a_estimate_one_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    add_valid |=> write_min == COUNT_MAX || write_min == $past(
      add_min
  ) + GX_SKETCH_W'(1));

  a_estimate_is_min :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> min_below_all && min_taken);

  a_live_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!write_live || write_valid) && (!hold_live || hold_valid));

  a_forward_known :
  assert property (@(posedge clk) disable iff (!rst_n) add_valid |-> !$isunknown(
      {forward_write, forward_hold, add_written}
  ));

  a_counts_known :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !$isunknown(write_count));

  // A skipped read is served by the forward from the stage after the write
  a_skip_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
    add_valid && !add_start |-> (add_skipped & ~(forward_write | forward_hold) & add_written) == '0);

  a_written_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) read_start |=> written == '0);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({sample_valid, epoch_start}));
`endif

endmodule
