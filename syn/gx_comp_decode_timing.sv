// Decompressor timing wrapper

module gx_comp_decode_timing
  import gx_pkg::*;
(
    input logic clk,
    input logic [GX_DATA_W-1:0] beat,
    input logic half,
    input logic compressed,
    output logic [GX_DATA_W-1:0] line
);

  logic [GX_DATA_W-1:0] beat_q;
  logic half_q;
  logic compressed_q;
  logic [GX_DATA_W-1:0] line_d;

  // Register the inputs
  always_ff @(posedge clk) begin
    beat_q <= beat;
    half_q <= half;
    compressed_q <= compressed;
  end

  gx_comp_decode u_decode (
      .beat(beat_q),
      .half(half_q),
      .compressed(compressed_q),
      .line(line_d)
  );

  // Register the line
  always_ff @(posedge clk) begin
    line <= line_d;
  end

endmodule
