// Line compressor smoke testbench

module gx_comp_encode_smoke_tb;
  timeunit 1ns; timeprecision 1ps;
  import gx_pkg::*;

  localparam int unsigned SIDE_W = 16;
  localparam int unsigned SLOT_W = GX_DATA_W / 2;
  localparam int unsigned WORDS = GX_DATA_W / 64;
  localparam int unsigned RANDOM_LINES = 20000;
  localparam int unsigned DRAIN_CYCLES = 20;

  typedef logic [63:0] word_t;
  typedef logic [GX_DATA_W-1:0] line_t;
  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct {
    string name;
    line_t line;
    bit    fits;
    int    code;
    slot_t slot;
  } vector_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  line_t in_line;
  logic [SIDE_W-1:0] in_side;
  logic out_ready;
  logic out_valid;
  logic out_fits;
  logic [3:0] out_code;
  slot_t out_slot;
  logic [SIDE_W-1:0] out_side;

  int unsigned passed;
  int unsigned failed;
  int unsigned fit_counts[6];
  vector_t vectors[$];
  vector_t sent[$];
  int unsigned taken_lines;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  gx_comp_encode #(
      .SIDE_W(SIDE_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_line(in_line),
      .in_side(in_side),
      .out_ready(out_ready),
      .out_valid(out_valid),
      .out_fits(out_fits),
      .out_code(out_code),
      .out_slot(out_slot),
      .out_side(out_side)
  );

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // Build a line from eight 64-bit words, word 0 lowest
  function automatic line_t line_of(word_t words[WORDS]);
    line_t line;
    for (int i = 0; i < WORDS; i++) begin
      line[64*i+:64] = words[i];
    end
    return line;
  endfunction

  // Decode a slot by the table of line codes
  function automatic line_t decode(slot_t slot);
    line_t line;
    logic [63:0] base;
    line = '0;
    base = slot[63:0];
    case (slot[255:252])
      4'd1: for (int i = 0; i < 8; i++) line[64*i+:64] = base;
      4'd2:
      for (int i = 0; i < 8; i++) begin
        line[64*i+:64] = (slot[128+i] ? 64'd0 : base) + {{56{slot[64+8*i+7]}}, slot[64+8*i+:8]};
      end
      4'd3:
      for (int i = 0; i < 16; i++) begin
        line[32*i+:32] = (slot[160+i] ? 32'd0 : base[31:0]) + {{24{slot[32+8*i+7]}}, slot[32+8*i+:8]};
      end
      4'd4:
      for (int i = 0; i < 8; i++) begin
        line[64*i+:64] = (slot[192+i] ? 64'd0 : base) + {{48{slot[64+16*i+15]}}, slot[64+16*i+:16]};
      end
      default: line = '0;
    endcase
    return line;
  endfunction

  // Add the vectors whose slots were worked out by hand from the line codes
  task automatic add_vector(string name, word_t words[WORDS], bit fits, int code, slot_t slot);
    vector_t vector;
    vector.name = name;
    vector.line = line_of(words);
    vector.fits = fits;
    vector.code = code;
    vector.slot = slot;
    vectors.push_back(vector);
  endtask

  task automatic add_directed();
    word_t words[WORDS];
    word_t x;

    words = '{default: 64'd0};
    add_vector("zero", words, 1'b1, 0, '0);

    words = '{default: 64'h0123_4567_89AB_CDEF};
    add_vector("repeat", words, 1'b1, 1, {4'h1, 188'h0, 64'h0123_4567_89AB_CDEF});

    for (int i = 0; i < WORDS; i++) words[i] = 64'h0000_7F00_1234_5000 + 64'(8 * i);
    add_vector("worked example", words, 1'b1, 2, {
               4'h2, 116'h0, 8'h00, 64'h3830_2820_1810_0800, 64'h0000_7F00_1234_5000});

    x = 64'h0000_1000_0000_0000;
    words = '{64'd5, -64'd3, x, x + 64'd127, x - 64'd128, 64'h10, x + 64'd1, 64'd0};
    add_vector("mixed bases", words, 1'b1, 2, {4'h2, 116'h0, 8'hA3, 64'h0001_1080_7F00_FD05, x});

    for (int i = 0; i < WORDS; i++) words[i] = 64'(i + 1);
    add_vector("all zero base", words, 1'b1, 2, {4'h2, 116'h0, 8'hFF, 64'h0807_0605_0403_0201, 64'h0
               });

    words = '{
        64'd0,
        64'h8000_0000_0000_0000,
        64'h7FFF_FFFF_FFFF_FFFF,
        64'd0,
        64'd0,
        64'd0,
        64'd0,
        64'd0
    };
    add_vector("wrapping delta", words, 1'b1, 2, {
               4'h2, 116'h0, 8'hF9, 64'h0000_0000_00FF_0000, 64'h8000_0000_0000_0000});

    words = '{64'h7F, 64'hFFFF_FFFF_FFFF_FF80, 64'h80, 64'd0, 64'd0, 64'd0, 64'd0, 64'd0};
    add_vector("zero base edges", words, 1'b1, 2, {
               4'h2, 116'h0, 8'hFB, 64'h0000_0000_0000_807F, 64'h80});

    for (int i = 0; i < WORDS; i++) begin
      words[i] = {32'h8000_0000 + 32'(2 * i + 1), 32'h8000_0000 + 32'(2 * i)};
    end
    add_vector("32-bit words", words, 1'b1, 3, {
               4'h3, 76'h0, 16'h0000, 128'h0F0E_0D0C_0B0A_0908_0706_0504_0302_0100, 32'h8000_0000});

    for (int i = 0; i < WORDS; i++) words[i] = 64'h1234_5678_0000_0000 + 64'(1000 * i);
    add_vector(
        "16-bit deltas", words, 1'b1, 4, {
        4'h4, 52'h0, 8'h00, 128'h1B58_1770_1388_0FA0_0BB8_07D0_03E8_0000, 64'h1234_5678_0000_0000});

    words = '{default: 64'd0};
    words[0] = x;
    words[1] = x + 64'd128;
    add_vector("delta of 128", words, 1'b1, 4, {
               4'h4, 52'h0, 8'hFC, 128'h0000_0000_0000_0000_0000_0000_0080_0000, x});

    for (int i = 0; i < WORDS; i++) words[i] = 64'h0123_4567_89AB_CDEF * 64'(i + 1);
    add_vector("no fit", words, 1'b0, 0, '0);
  endtask

  // Draw a delta of up to a given size on either side of zero
  function automatic word_t near_zero(int spread);
    return 64'($urandom_range(2 * spread)) - 64'(spread);
  endfunction

  // Draw a line near the edges of the codes
  function automatic line_t random_line();
    line_t line;
    word_t base;
    int kind;
    int spread;
    kind   = $urandom_range(5);
    base   = {$urandom, $urandom};
    spread = (kind == 4) ? 33000 : 130;
    for (int i = 0; i < WORDS; i++) begin
      word_t word;
      case (kind)
        0: word = 64'd0;
        1: word = ($urandom_range(9) == 0) ? base + near_zero(1) : base;
        3: begin
          word[31:0] = ($urandom_range(3) == 0) ? 32'(near_zero(spread)) :
              base[31:0] + 32'(near_zero(spread));
          word[63:32] = ($urandom_range(3) == 0) ? 32'(near_zero(spread)) :
              base[31:0] + 32'(near_zero(spread));
        end
        default: word = ($urandom_range(3) == 0) ? near_zero(spread) : base + near_zero(spread);
      endcase
      line[64*i+:64] = word;
    end
    if (kind == 5) begin
      line[64*$urandom_range(WORDS-1)+:64] = {$urandom, $urandom};
    end
    return line;
  endfunction

  // Drive the input and the backpressure
  // An offered line is held until it is taken.
  task automatic send_all(int valid_percent, int ready_percent, int count);
    int index;
    bit offered;
    vector_t vector;
    index   = 0;
    offered = 1'b0;
    while (index < count) begin
      @(negedge clk);
      out_ready = ($urandom_range(99) < ready_percent);
      if (!offered && $urandom_range(99) < valid_percent) begin
        if (index < vectors.size()) begin
          vector = vectors[index];
        end else begin
          vector.name = "random";
          vector.line = random_line();
          vector.code = -1;
        end
        offered = 1'b1;
      end
      in_valid = offered;
      in_line  = vector.line;
      in_side  = SIDE_W'(taken_lines);
      @(posedge clk);
      if (offered && in_ready) begin
        sent.push_back(vector);
        taken_lines++;
        offered = 1'b0;
        index++;
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  // Check each slot that leaves
  int unsigned received;
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      vector_t vector;
      if (sent.size() == 0) begin
        check(1'b0, "a slot left with no line sent");
      end else begin
        vector = sent.pop_front();
        check(out_side === SIDE_W'(received), $sformatf("line %0d: sideband %0d", received, out_side
              ));
        if (vector.code >= 0) begin
          check(
              out_fits === vector.fits && out_code === 4'(vector.code) && out_slot === vector.slot,
              $sformatf(
              "%s: fits %b code %0d slot %h, expected fits %b code %0d slot %h",
              vector.name,
              out_fits,
              out_code,
              out_slot,
              vector.fits,
              vector.code,
              vector.slot
              ));
        end
        if (out_fits === 1'b1) begin
          check(decode(out_slot) === vector.line, $sformatf(
                "line %0d (%s): slot %h decodes to another line", received, vector.name, out_slot));
          fit_counts[int'(out_code)]++;
        end else begin
          fit_counts[5]++;
        end
      end
      received++;
    end
  end

  // Check that a full pipeline takes a line every cycle
  task automatic check_rate();
    int unsigned taken;
    taken = 0;
    @(negedge clk);
    out_ready = 1'b1;
    in_valid  = 1'b1;
    for (int cycle = 0; cycle < 100; cycle++) begin
      in_line = random_line();
      in_side = SIDE_W'(taken_lines);
      @(posedge clk);
      if (in_ready) begin
        vector_t vector;
        vector.name = "rate";
        vector.line = in_line;
        vector.code = -1;
        sent.push_back(vector);
        taken_lines++;
        taken++;
      end
      @(negedge clk);
    end
    in_valid = 1'b0;
    check(taken == 100, $sformatf("took %0d lines in 100 cycles at full rate", taken));
  endtask

  initial begin
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_line = '0;
    in_side = '0;
    out_ready = 1'b0;
    received = 0;
    taken_lines = 0;
    add_directed();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    send_all(100, 100, vectors.size());
    $display("directed lines sent, %0d checks passed so far", passed);
    check_rate();
    $display("full rate done, %0d checks passed so far", passed);
    send_all(70, 60, vectors.size() + RANDOM_LINES);
    send_all(100, 30, vectors.size() + 1000);
    out_ready = 1'b1;
    repeat (DRAIN_CYCLES) @(posedge clk);
    check(sent.size() == 0, $sformatf("%0d lines never left", sent.size()));
    $display("random lines done, codes 0 to 4 and no fit: %0d %0d %0d %0d %0d %0d", fit_counts[0],
             fit_counts[1], fit_counts[2], fit_counts[3], fit_counts[4], fit_counts[5]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "gx_comp_encode_smoke_tb: FAIL");
    end
    $finish;
  end

endmodule
