// Galois LFSR

module gx_lfsr #(
    parameter int unsigned WIDTH = 16,
    parameter logic [WIDTH-1:0] SEED = 1
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    output logic [WIDTH-1:0] value
);

  // Toggle masks of maximal-length polynomials
  // Bit k of a mask is the tap k+1 of a right-shifting register, so every mask
  // has its top bit set.
  function automatic logic [31:0] tap_mask(int unsigned width);
    case (width)
      8: return 32'h0000_00B8;
      9: return 32'h0000_0110;
      10: return 32'h0000_0240;
      11: return 32'h0000_0500;
      12: return 32'h0000_0829;
      13: return 32'h0000_100D;
      14: return 32'h0000_2015;
      15: return 32'h0000_6000;
      16: return 32'h0000_D008;
      17: return 32'h0001_2000;
      18: return 32'h0002_0400;
      19: return 32'h0004_0023;
      20: return 32'h0009_0000;
      21: return 32'h0014_0000;
      22: return 32'h0030_0000;
      23: return 32'h0042_0000;
      24: return 32'h00E1_0000;
      25: return 32'h0120_0000;
      26: return 32'h0200_0023;
      27: return 32'h0400_0013;
      28: return 32'h0900_0000;
      29: return 32'h1400_0000;
      30: return 32'h2000_0029;
      31: return 32'h4800_0000;
      32: return 32'h8020_0003;
      default: return 32'h0;
    endcase
  endfunction

  localparam logic [31:0] MASK_WORD = tap_mask(WIDTH);
  localparam logic [WIDTH-1:0] TAPS = MASK_WORD[WIDTH-1:0];

  if (WIDTH < 8 || WIDTH > 32) begin : g_width_check
    $error("gx_lfsr: WIDTH must be 8 to 32");
  end
  if (SEED == '0) begin : g_seed_check
    $error("gx_lfsr: SEED must not be zero");
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value <= SEED;
    end else if (enable) begin
      value <= (value >> 1) ^ (value[0] ? TAPS : '0);
    end
  end

`ifndef SYNTHESIS
  a_never_zero :
  assert property (@(posedge clk) disable iff (!rst_n) value != '0);

  a_enable_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(enable));
`endif

endmodule
