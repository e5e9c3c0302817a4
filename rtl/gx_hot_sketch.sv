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
    // Estimate three cycles later, with the marker delayed alike
    output logic estimate_valid,
    output logic [GX_HOST_W-1:0] estimate_host,
    output logic [GX_POOL_PAGE_W-1:0] estimate_page,
    output logic [GX_SKETCH_W-1:0] estimate,
    output logic estimate_epoch_start
);

  localparam int unsigned ROWS = CFG.sketch_rows;
  localparam int unsigned COLUMNS = CFG.sketch_cols;
  localparam int unsigned COLUMN_W = $clog2(COLUMNS);
  localparam logic [GX_SKETCH_W-1:0] COUNT_MAX = '1;

  typedef logic [COLUMN_W-1:0] column_t;
  typedef logic [ROWS-1:0][GX_SKETCH_W-1:0] counts_t;

  if (ROWS < 1) begin : g_rows_check
    $error("gx_hot_sketch: sketch_rows must be at least 1");
  end
  if (COLUMNS < 2 || (COLUMNS & (COLUMNS - 1)) != 0) begin : g_columns_check
    $error("gx_hot_sketch: sketch_cols must be a power of two");
  end

  // Fold the page into one column number
  function automatic column_t fold(logic [GX_POOL_PAGE_W-1:0] page);
    column_t folded = '0;
    for (int i = 0; i < GX_POOL_PAGE_W; i++) begin
      folded[i%COLUMN_W] ^= page[i];
    end
    return folded;
  endfunction

  // Column of row r: the fold rotated left by 3r
  function automatic column_t row_column(column_t folded, int unsigned row);
    column_t rotated;
    for (int i = 0; i < COLUMN_W; i++) begin
      rotated[(i+3*row)%COLUMN_W] = folded[i];
    end
    return rotated;
  endfunction

  // Read stage
  logic read_valid;
  logic read_start;
  logic [GX_HOST_W-1:0] read_host;
  logic [GX_POOL_PAGE_W-1:0] read_page;
  column_t read_fold;

  // Add stage, while the rows return their counters
  logic add_valid;
  logic add_start;
  logic add_written;
  logic [GX_HOST_W-1:0] add_host;
  logic [GX_POOL_PAGE_W-1:0] add_page;
  column_t add_fold;
  counts_t row_data;
  counts_t add_count;
  counts_t add_next;
  logic forward_write;
  logic forward_hold;

  // Write stage
  logic write_valid;
  logic write_live;
  logic write_start;
  logic [GX_HOST_W-1:0] write_host;
  logic [GX_POOL_PAGE_W-1:0] write_page;
  column_t write_fold;
  counts_t write_count;
  logic [GX_SKETCH_W-1:0] write_min;

  // Output stage, which also forwards what it wrote last cycle
  logic hold_valid;
  logic hold_live;
  column_t hold_fold;
  counts_t hold_count;

  // Columns written in this epoch
  // The rows are never cleared. A column whose bit is clear reads as zero,
  // and every row of one fold is written together, so one bit covers all rows.
  logic [COLUMNS-1:0] written;

  // Register the sample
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
      read_fold <= fold(sample_page);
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
        .read_enable(read_valid),
        .read_address(row_column(read_fold, row)),
        .read_data(row_data[row]),
        .write_enable(write_valid && write_live),
        .write_address(row_column(write_fold, row)),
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
      add_written <= 1'b0;
    end else begin
      add_valid   <= read_valid;
      add_start   <= read_start;
      add_written <= read_valid && !read_start && written[read_fold];
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      add_host <= read_host;
      add_page <= read_page;
      add_fold <= read_fold;
    end
  end

  // Forward counters of the same fold still on their way into the rows
  // A read in the cycle of a write returns the old word, so both the write
  // stage and the stage after it can be younger than the rows.
  assign forward_write = write_valid && write_live && write_fold == add_fold;
  assign forward_hold  = hold_valid && hold_live && hold_fold == add_fold;

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      if (forward_write) begin
        add_count[row] = write_count[row];
      end else if (forward_hold) begin
        add_count[row] = hold_count[row];
      end else if (add_written) begin
        add_count[row] = row_data[row];
      end else begin
        add_count[row] = '0;
      end
      add_next[row] = (add_count[row] == COUNT_MAX) ? COUNT_MAX : add_count[row] + GX_SKETCH_W'(1);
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
      write_host  <= add_host;
      write_page  <= add_page;
      write_fold  <= add_fold;
      write_count <= add_next;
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

  // Mark the fold as written in this epoch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else if (read_start) begin
      written <= '0;
    end else if (write_valid && write_live) begin
      written[write_fold] <= 1'b1;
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
      hold_fold <= write_fold;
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

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({sample_valid, epoch_start}));
`endif

endmodule
