// Line decompressor

module gx_comp_decode
  import gx_pkg::*;
(
    input logic [GX_DATA_W-1:0] beat,
    input logic half,
    input logic compressed,
    output logic [GX_DATA_W-1:0] line
);

  localparam int unsigned LONG_W = 64;
  localparam int unsigned LONGS = GX_DATA_W / LONG_W;
  localparam int unsigned SHORT_W = 32;
  localparam int unsigned SHORTS = GX_DATA_W / SHORT_W;
  localparam int unsigned BYTE_DELTA_W = 8;
  localparam int unsigned WIDE_DELTA_W = 16;

  // Slot fields
  localparam int unsigned CODE_LSB = GX_COMP_SLOT_W - GX_COMP_CODE_W;
  localparam int unsigned BASE_LSB = 0;
  localparam int unsigned LONG_BYTE_DELTA_LSB = 64;
  localparam int unsigned LONG_BYTE_MASK_LSB = 128;
  localparam int unsigned SHORT_BYTE_DELTA_LSB = 32;
  localparam int unsigned SHORT_BYTE_MASK_LSB = 160;
  localparam int unsigned LONG_WIDE_DELTA_LSB = 64;
  localparam int unsigned LONG_WIDE_MASK_LSB = 192;

  logic [GX_COMP_SLOT_W-1:0] slot;
  logic [GX_COMP_CODE_W-1:0] code;
  logic [LONG_W-1:0] long_base;
  logic [SHORT_W-1:0] short_base;
  logic [LONGS-1:0][LONG_W-1:0] repeat_line;
  logic [LONGS-1:0][LONG_W-1:0] long_byte_line;
  logic [SHORTS-1:0][SHORT_W-1:0] short_byte_line;
  logic [LONGS-1:0][LONG_W-1:0] long_wide_line;
  logic take_beat;
  logic take_repeat;
  logic take_long_byte;
  logic take_short_byte;
  logic take_long_wide;

  // Pick the slot of the line
  assign slot = half ? beat[GX_DATA_W-1:GX_COMP_SLOT_W] : beat[GX_COMP_SLOT_W-1:0];
  assign code = slot[CODE_LSB+:GX_COMP_CODE_W];
  assign long_base = slot[BASE_LSB+:LONG_W];
  assign short_base = slot[BASE_LSB+:SHORT_W];

  // Repeat the first word
  assign repeat_line = {LONGS{long_base}};

  // Add base and delta of each word
  for (genvar i = 0; i < LONGS; i++) begin : g_long
    logic signed [BYTE_DELTA_W-1:0] byte_delta;
    logic signed [WIDE_DELTA_W-1:0] wide_delta;
    logic [LONG_W-1:0] byte_base;
    logic [LONG_W-1:0] wide_base;

    assign byte_delta = slot[LONG_BYTE_DELTA_LSB+BYTE_DELTA_W*i+:BYTE_DELTA_W];
    assign wide_delta = slot[LONG_WIDE_DELTA_LSB+WIDE_DELTA_W*i+:WIDE_DELTA_W];
    assign byte_base = slot[LONG_BYTE_MASK_LSB+i] ? '0 : long_base;
    assign wide_base = slot[LONG_WIDE_MASK_LSB+i] ? '0 : long_base;

    assign long_byte_line[i] = byte_base + LONG_W'(byte_delta);
    assign long_wide_line[i] = wide_base + LONG_W'(wide_delta);
  end

  for (genvar i = 0; i < SHORTS; i++) begin : g_short
    logic signed [BYTE_DELTA_W-1:0] byte_delta;
    logic [SHORT_W-1:0] byte_base;

    assign byte_delta = slot[SHORT_BYTE_DELTA_LSB+BYTE_DELTA_W*i+:BYTE_DELTA_W];
    assign byte_base = slot[SHORT_BYTE_MASK_LSB+i] ? '0 : short_base;

    assign short_byte_line[i] = byte_base + SHORT_W'(byte_delta);
  end

  // Select by code
  // Codes ZERO and 5 to 15 select nothing and give a zero line.
  assign take_beat = !compressed;
  assign take_repeat = compressed && code == GX_COMP_CODE_REPEAT;
  assign take_long_byte = compressed && code == GX_COMP_CODE_BASE8_DELTA1;
  assign take_short_byte = compressed && code == GX_COMP_CODE_BASE4_DELTA1;
  assign take_long_wide = compressed && code == GX_COMP_CODE_BASE8_DELTA2;

  assign line = ({GX_DATA_W{take_beat}} & beat)
      | ({GX_DATA_W{take_repeat}} & repeat_line)
      | ({GX_DATA_W{take_long_byte}} & long_byte_line)
      | ({GX_DATA_W{take_short_byte}} & short_byte_line)
      | ({GX_DATA_W{take_long_wide}} & long_wide_line);

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({beat, half, compressed})) begin
      a_line_known : assert final (!$isunknown(line));
    end
    if (compressed === 1'b0) begin
      a_beat_passed : assert final (line === beat);
    end
  end
`endif

endmodule
