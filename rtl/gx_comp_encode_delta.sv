// Base-delta code fit

module gx_comp_encode_delta
  import gx_pkg::*;
#(
    parameter int unsigned WORD_W = 64,
    parameter int unsigned DELTA_W = 8,
    localparam int unsigned WORDS = GX_DATA_W / WORD_W,
    localparam int unsigned PAYLOAD_W = WORD_W + WORDS * DELTA_W + WORDS
) (
    input logic clk,

    // Stage 1 takes the line from the unit's input
    input logic                 load_first,
    input logic [GX_DATA_W-1:0] line,

    // Stage 2 takes the line from the unit's stage 1 register
    input logic                 load_second,
    input logic [GX_DATA_W-1:0] first_line,

    // Result of stage 2, with the payload as {M, D, B}
    output logic                 fits,
    output logic [PAYLOAD_W-1:0] payload
);

  localparam int unsigned HIGH_W = WORD_W - DELTA_W + 1;
  localparam int unsigned LOW_W = DELTA_W - 1;

  logic [WORDS-1:0][WORD_W-1:0] words;
  logic [WORDS-1:0] zero_fit;
  logic [WORDS-1:0] first_mask;

  logic [WORDS-1:0][WORD_W-1:0] first_words;
  logic [WORD_W-1:0] base;
  logic [WORDS-1:0][DELTA_W-1:0] deltas;
  logic [WORDS-1:0] word_fit;

  if (GX_DATA_W % WORD_W != 0 || DELTA_W < 2 || DELTA_W >= WORD_W) begin : g_width_check
    $error("gx_comp_encode_delta: WORD_W must divide the line and exceed DELTA_W");
  end

  // Test that the bits above a delta are all copies of its sign
  function automatic logic sign_extends(logic [HIGH_W-1:0] high);
    return (high == '0) || (high == '1);
  endfunction

  // Test that the word less the base extends the sign of its delta
  // The high bits of the difference are word_high + ~base_high + carry, where
  // the carry is clear on a borrow out of the low bits. Rather than run a
  // carry chain through that sum, each bit is checked against the carry that
  // a sum of all zeros or of all ones would need from the bit below, which
  // keeps the test a few gates deep.
  function automatic logic difference_fits(logic [WORD_W-1:0] word, logic [WORD_W-1:0] base_word);
    logic [HIGH_W-1:0] left;
    logic [HIGH_W-1:0] right;
    logic [HIGH_W-1:0] toggle;
    logic [HIGH_W-2:0] either;
    logic [HIGH_W-2:0] both;
    logic carry;
    logic all_zeros;
    logic all_ones;
    left = word[WORD_W-1:LOW_W];
    right = ~base_word[WORD_W-1:LOW_W];
    carry = (word[LOW_W-1:0] >= base_word[LOW_W-1:0]);
    toggle = left ^ right;
    either = left[HIGH_W-2:0] | right[HIGH_W-2:0];
    both = left[HIGH_W-2:0] & right[HIGH_W-2:0];
    all_zeros = (toggle[0] == carry) && (toggle[HIGH_W-1:1] == either);
    all_ones = (toggle[0] != carry) && (~toggle[HIGH_W-1:1] == both);
    return all_zeros || all_ones;
  endfunction

  // Split the line into words
  assign words = line;
  assign first_words = first_line;

  // Find the words that fit the zero base
  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      zero_fit[i] = sign_extends(words[i][WORD_W-1:LOW_W]);
    end
  end

  // Stage 1
  always_ff @(posedge clk) begin
    if (load_first) begin
      first_mask <= zero_fit;
    end
  end

  // Take the first word outside the zero base as B
  always_comb begin
    logic lower_fit;
    lower_fit = 1'b1;
    base = '0;
    for (int i = 0; i < WORDS; i++) begin
      if (lower_fit && !first_mask[i]) begin
        base = base | first_words[i];
      end
      lower_fit = lower_fit && first_mask[i];
    end
  end

  // Fit each word to its base
  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      deltas[i]   = first_words[i][DELTA_W-1:0] - (first_mask[i] ? '0 : base[DELTA_W-1:0]);
      word_fit[i] = first_mask[i] || difference_fits(first_words[i], base);
    end
  end

  // Stage 2
  always_ff @(posedge clk) begin
    if (load_second) begin
      fits <= &word_fit;
      payload <= {first_mask, deltas, base};
    end
  end

`ifndef SYNTHESIS
  logic [WORDS-1:0] plain_fit;

  // Fit the words by a plain subtraction
  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      logic [HIGH_W-1:0] difference_high;
      difference_high = HIGH_W'((first_words[i] - base) >> LOW_W);
      plain_fit[i] = first_mask[i] || sign_extends(difference_high);
    end
  end

  a_fit_matches_subtraction :
  assert property (@(posedge clk) load_second |-> word_fit == plain_fit);
`endif

endmodule
