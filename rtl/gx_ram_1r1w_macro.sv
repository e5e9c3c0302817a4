// Two-port RAM on register file macros

module gx_ram_1r1w_macro #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WRITE_EN_W = 1
) (
    input logic clk,
    input logic read_enable,
    input logic [$clog2(DEPTH)-1:0] read_address,
    output logic [WIDTH-1:0] read_data,
    input logic [WRITE_EN_W-1:0] write_enable,
    input logic [$clog2(DEPTH)-1:0] write_address,
    input logic [WIDTH-1:0] write_data
);

  localparam int unsigned ADDRESS_W = $clog2(DEPTH);
  localparam int unsigned SLICE_W = WIDTH / WRITE_EN_W;

  // Register file sizes of the PDK, area in 0.1 um2
  localparam int unsigned SHAPES = 3;
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{128, 64, 32};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{64, 64, 46};
  localparam int unsigned SHAPE_AREA[SHAPES] = '{2752, 2293, 824};

  function automatic int unsigned tile_area(int unsigned depth, int unsigned width,
                                            int unsigned area);
    return ((DEPTH + depth - 1) / depth) * ((WIDTH + width - 1) / width) * area;
  endfunction

  // Pick the size that needs the least macro area
  function automatic int unsigned best_shape();
    int unsigned best;
    int unsigned best_area;
    int unsigned area;
    best = 0;
    best_area = tile_area(SHAPE_DEPTH[0], SHAPE_WIDTH[0], SHAPE_AREA[0]);
    for (int unsigned shape = 1; shape < SHAPES; shape++) begin
      area = tile_area(SHAPE_DEPTH[shape], SHAPE_WIDTH[shape], SHAPE_AREA[shape]);
      if (area < best_area) begin
        best = shape;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int unsigned SHAPE = best_shape();
  localparam int unsigned TILE_DEPTH = SHAPE_DEPTH[SHAPE];
  localparam int unsigned TILE_WIDTH = SHAPE_WIDTH[SHAPE];
  localparam int unsigned TILE_ADDRESS_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * TILE_WIDTH;

  function automatic logic [ROW_W-1:0] row_of(logic [ADDRESS_W-1:0] address);
    logic [ADDRESS_W+TILE_ADDRESS_W-1:0] wide_address;
    wide_address = (ADDRESS_W + TILE_ADDRESS_W)'(address);
    return ROW_W'(wide_address >> TILE_ADDRESS_W);
  endfunction

  // Remember the row of the read
  // The port never reads the word written in the same cycle, so the macros
  // take the write at once and the output comes straight from the row read
  // last.
  logic [ROW_W-1:0] read_row;
  logic [WIDTH-1:0] macro_data;

  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_row <= row_of(read_address);
    end
  end

  assign read_data = macro_data;

  // Widen the slice enables to bits of the tile columns
  logic [PADDED_W-1:0] tile_write_data;
  logic [PADDED_W-1:0] tile_write_mask;

  always_comb begin
    tile_write_data = PADDED_W'(write_data);
    tile_write_mask = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      tile_write_mask[bit_index] = write_enable[bit_index/SLICE_W];
    end
  end

  // Tiles, ROWS deep and COLUMNS wide
  logic [TILE_ADDRESS_W-1:0] read_tile_address;
  logic [TILE_ADDRESS_W-1:0] write_tile_address;
  logic [PADDED_W-1:0] row_read_data[ROWS];

  assign read_tile_address  = TILE_ADDRESS_W'(read_address);
  assign write_tile_address = TILE_ADDRESS_W'(write_address);

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic row_read;
    logic row_write;

    assign row_read  = read_enable && row_of(read_address) == ROW_W'(row);
    assign row_write = write_enable != '0 && row_of(write_address) == ROW_W'(row);

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      logic [TILE_WIDTH-1:0] column_mask;
      logic column_write;

      assign column_mask  = tile_write_mask[column*TILE_WIDTH+:TILE_WIDTH];
      assign column_write = row_write && column_mask != '0;

      gx_macro_1r1w #(
          .WIDTH(TILE_WIDTH),
          .DEPTH(TILE_DEPTH)
      ) u_tile (
          .clk(clk),
          .read_enable(row_read),
          .read_address(read_tile_address),
          .read_data(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
          .write_enable(column_write),
          .write_address(write_tile_address),
          .write_data(tile_write_data[column*TILE_WIDTH+:TILE_WIDTH]),
          .write_mask(column_mask)
      );
    end
  end

  always_comb begin
    macro_data = row_read_data[0][WIDTH-1:0];
    for (int row = 1; row < ROWS; row++) begin
      if (read_row == ROW_W'(row)) begin
        macro_data = row_read_data[row][WIDTH-1:0];
      end
    end
  end

  if (WRITE_EN_W < 1 || WIDTH % WRITE_EN_W != 0) begin : g_slice_check
    $error("gx_ram_1r1w_macro: WIDTH must be a multiple of WRITE_EN_W");
  end

endmodule
