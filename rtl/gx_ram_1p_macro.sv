// Single-port RAM on SRAM macros

module gx_ram_1p_macro #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input logic clk,
    input logic enable,
    input logic write,
    input logic [$clog2(DEPTH)-1:0] address,
    input logic [WIDTH-1:0] write_data,
    output logic [WIDTH-1:0] read_data
);

  localparam int unsigned ADDRESS_W = $clog2(DEPTH);

  // SRAM sizes of the PDK, area in 0.1 um2
  localparam int unsigned SHAPES = 9;
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{256, 256, 256, 2048, 128, 64, 64, 64, 64};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{256, 32, 34, 39, 64, 256, 21, 25, 28};
  localparam int unsigned SHAPE_AREA[SHAPES] = '{
      27519,
      3440,
      3655,
      33539,
      3440,
      15174,
      564,
      672,
      752
  };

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

  function automatic logic [ROW_W-1:0] row_of(logic [ADDRESS_W-1:0] word_address);
    logic [ADDRESS_W+TILE_ADDRESS_W-1:0] wide_address;
    wide_address = (ADDRESS_W + TILE_ADDRESS_W)'(word_address);
    return ROW_W'(wide_address >> TILE_ADDRESS_W);
  endfunction

  logic [TILE_ADDRESS_W-1:0] tile_address;
  logic [PADDED_W-1:0] tile_write_data;

  assign tile_address = TILE_ADDRESS_W'(address);
  assign tile_write_data = PADDED_W'(write_data);

  // Remember the row of the read
  // The macros change rd_out on writes and idle cycles, and the port makes no
  // promise for those cycles either, so the output is taken straight from the
  // row read last.
  logic [ROW_W-1:0] read_row;
  logic [WIDTH-1:0] macro_data;

  always_ff @(posedge clk) begin
    if (enable && !write) begin
      read_row <= row_of(address);
    end
  end

  assign read_data = macro_data;

  // Tiles, ROWS deep and COLUMNS wide
  logic [PADDED_W-1:0] row_read_data[ROWS];

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic row_enable;

    assign row_enable = enable && row_of(address) == ROW_W'(row);

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      gx_macro_1p #(
          .WIDTH(TILE_WIDTH),
          .DEPTH(TILE_DEPTH)
      ) u_tile (
          .clk(clk),
          .enable(row_enable),
          .write(write),
          .address(tile_address),
          .write_data(tile_write_data[column*TILE_WIDTH+:TILE_WIDTH]),
          .read_data(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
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

endmodule
