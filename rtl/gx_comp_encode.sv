// Line compressor

module gx_comp_encode
  import gx_pkg::*;
#(
    parameter int unsigned SIDE_W = GX_SLOT_W + GX_LINE_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Lines from the copy buffer
    input  logic                 in_valid,
    output logic                 in_ready,
    input  logic [GX_DATA_W-1:0] in_line,
    input  logic [   SIDE_W-1:0] in_side,

    // Slots to the far write
    input  logic                      out_ready,
    output logic                      out_valid,
    output logic                      out_fits,
    output logic [GX_COMP_CODE_W-1:0] out_code,
    output logic [GX_COMP_SLOT_W-1:0] out_slot,
    output logic [        SIDE_W-1:0] out_side
);

  localparam int unsigned PAYLOAD_W = GX_COMP_SLOT_W - GX_COMP_CODE_W;
  localparam int unsigned LONG_W = 64;
  localparam int unsigned SHORT_W = 32;
  localparam int unsigned LONGS = GX_DATA_W / LONG_W;

  localparam int unsigned BASE8_DELTA1_W = LONG_W + LONGS * 8 + LONGS;
  localparam int unsigned BASE4_DELTA1_W = SHORT_W + (GX_DATA_W / SHORT_W) * 9;
  localparam int unsigned BASE8_DELTA2_W = LONG_W + LONGS * 16 + LONGS;

  // Pipeline control
  logic first_valid;
  logic second_valid;
  logic first_ready;
  logic second_ready;
  logic third_ready;
  logic load_first;
  logic load_second;
  logic load_third;

  // Stage 1
  logic [LONGS-1:0][LONG_W-1:0] in_words;
  logic line_zero;
  logic line_repeat;
  logic [GX_DATA_W-1:0] first_line;
  logic [SIDE_W-1:0] first_side;
  logic first_zero;
  logic first_repeat;

  // Stage 2
  logic [LONG_W-1:0] second_value;
  logic [SIDE_W-1:0] second_side;
  logic second_zero;
  logic second_repeat;
  logic base8_delta1_fits;
  logic base4_delta1_fits;
  logic base8_delta2_fits;
  logic [BASE8_DELTA1_W-1:0] base8_delta1_payload;
  logic [BASE4_DELTA1_W-1:0] base4_delta1_payload;
  logic [BASE8_DELTA2_W-1:0] base8_delta2_payload;

  // Stage 3
  logic choice_fits;
  logic [GX_COMP_CODE_W-1:0] choice_code;
  logic [PAYLOAD_W-1:0] choice_payload;

  // Advance a stage when it is empty or its line moves on
  assign third_ready = !out_valid || out_ready;
  assign second_ready = !second_valid || third_ready;
  assign first_ready = !first_valid || second_ready;
  assign in_ready = first_ready;

  assign load_first = in_valid && first_ready;
  assign load_second = first_valid && second_ready;
  assign load_third = second_valid && third_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid <= 1'b0;
      second_valid <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      if (first_ready) begin
        first_valid <= in_valid;
      end
      if (second_ready) begin
        second_valid <= first_valid;
      end
      if (third_ready) begin
        out_valid <= second_valid;
      end
    end
  end

  // Check for a zero line and a repeated word
  assign in_words  = in_line;
  assign line_zero = (in_line == '0);

  always_comb begin
    line_repeat = 1'b1;
    for (int i = 1; i < LONGS; i++) begin
      line_repeat = line_repeat && (in_words[i] == in_words[0]);
    end
  end

  always_ff @(posedge clk) begin
    if (load_first) begin
      first_line   <= in_line;
      first_side   <= in_side;
      first_zero   <= line_zero;
      first_repeat <= line_repeat;
    end
  end

  // Fit the base-delta codes over stages 1 and 2
  gx_comp_encode_delta #(
      .WORD_W (LONG_W),
      .DELTA_W(8)
  ) u_base8_delta1 (
      .clk        (clk),
      .load_first (load_first),
      .line       (in_line),
      .load_second(load_second),
      .first_line (first_line),
      .fits       (base8_delta1_fits),
      .payload    (base8_delta1_payload)
  );

  gx_comp_encode_delta #(
      .WORD_W (SHORT_W),
      .DELTA_W(8)
  ) u_base4_delta1 (
      .clk        (clk),
      .load_first (load_first),
      .line       (in_line),
      .load_second(load_second),
      .first_line (first_line),
      .fits       (base4_delta1_fits),
      .payload    (base4_delta1_payload)
  );

  gx_comp_encode_delta #(
      .WORD_W (LONG_W),
      .DELTA_W(16)
  ) u_base8_delta2 (
      .clk        (clk),
      .load_first (load_first),
      .line       (in_line),
      .load_second(load_second),
      .first_line (first_line),
      .fits       (base8_delta2_fits),
      .payload    (base8_delta2_payload)
  );

  // Stage 2
  always_ff @(posedge clk) begin
    if (load_second) begin
      second_value  <= first_line[LONG_W-1:0];
      second_side   <= first_side;
      second_zero   <= first_zero;
      second_repeat <= first_repeat;
    end
  end

  // Choose the lowest code that fits
  always_comb begin
    choice_fits = 1'b1;
    choice_code = GX_COMP_CODE_ZERO;
    choice_payload = '0;
    if (second_zero) begin
      choice_code = GX_COMP_CODE_ZERO;
    end else if (second_repeat) begin
      choice_code = GX_COMP_CODE_REPEAT;
      choice_payload = PAYLOAD_W'(second_value);
    end else if (base8_delta1_fits) begin
      choice_code = GX_COMP_CODE_BASE8_DELTA1;
      choice_payload = PAYLOAD_W'(base8_delta1_payload);
    end else if (base4_delta1_fits) begin
      choice_code = GX_COMP_CODE_BASE4_DELTA1;
      choice_payload = PAYLOAD_W'(base4_delta1_payload);
    end else if (base8_delta2_fits) begin
      choice_code = GX_COMP_CODE_BASE8_DELTA2;
      choice_payload = PAYLOAD_W'(base8_delta2_payload);
    end else begin
      choice_fits = 1'b0;
    end
  end

  // Stage 3
  always_ff @(posedge clk) begin
    if (load_third) begin
      out_fits <= choice_fits;
      out_code <= choice_code;
      out_slot <= {choice_code, choice_payload};
      out_side <= second_side;
    end
  end

`ifndef SYNTHESIS
  logic out_stalled;
  assign out_stalled = out_valid && !out_ready;

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid, out_ready, first_valid, second_valid, out_valid}
  ));

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_fits, out_code}
  ));

  a_code_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_code <= GX_COMP_CODE_BASE8_DELTA2);

  a_code_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_slot[GX_COMP_SLOT_W-1-:GX_COMP_CODE_W] == out_code);

  a_no_fit_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_fits |-> out_code == GX_COMP_CODE_ZERO && out_slot == '0);

  // Give the payload width of each code
  function automatic int unsigned payload_width(logic [GX_COMP_CODE_W-1:0] code);
    case (code)
      GX_COMP_CODE_REPEAT: return LONG_W;
      GX_COMP_CODE_BASE8_DELTA1: return BASE8_DELTA1_W;
      GX_COMP_CODE_BASE4_DELTA1: return BASE4_DELTA1_W;
      GX_COMP_CODE_BASE8_DELTA2: return BASE8_DELTA2_W;
      default: return 0;
    endcase
  endfunction

  a_unused_bits_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (out_slot[PAYLOAD_W-1:0] >> payload_width(
      out_code
  )) == '0);

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_stalled |=> out_valid && $stable(
      {out_fits, out_code, out_slot, out_side}
  ));

  a_ready_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(first_valid && second_valid && out_valid) |-> in_ready);
`endif

endmodule
