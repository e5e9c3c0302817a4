// Line compressor unit testbench

module gx_comp_encode_tb;
  timeunit 1ns; timeprecision 1ps;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_comp_model_pkg::*;
  import gx_comp_lines_pkg::*;

  localparam int unsigned SIDE_W = GX_SLOT_W + GX_LINE_W + 1;
  localparam int unsigned STAGES = 3;
  localparam int unsigned RANDOM_LINES = 20000;

  // Slot of the worked example of *Line codes*, from byte 31 down to byte 0
  localparam logic [COMP_SLOT_W-1:0] EXAMPLE_SLOT = {
    8'h20,
    {15{8'h00}},
    8'h38,
    8'h30,
    8'h28,
    8'h20,
    8'h18,
    8'h10,
    8'h08,
    8'h00,
    8'h00,
    8'h00,
    8'h7f,
    8'h00,
    8'h12,
    8'h34,
    8'h50,
    8'h00
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic in_valid;
  logic in_ready;
  logic [GX_DATA_W-1:0] in_line;
  logic [SIDE_W-1:0] in_side;
  logic out_ready;
  logic out_valid;
  logic out_fits;
  logic [3:0] out_code;
  logic [COMP_SLOT_W-1:0] out_slot;
  logic [SIDE_W-1:0] out_side;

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

  // Output handshake
  property output_held;
    @(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
        out_fits
    ) && $stable(
        out_code
    ) && $stable(
        out_slot
    ) && $stable(
        out_side
    );
  endproperty

  assert property (output_held)
  else fail("a slot changed or was withdrawn while out_ready was low");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_ready, out_valid}))
  else fail("in_ready or out_valid unknown after reset");

  // Lines in flight, in order of entry
  typedef struct {
    comp_line_t line;
    logic [SIDE_W-1:0] side;
    comp_result_t expected;
    string label;
    int hand_code;
    longint unsigned accepted;
  } entry_t;

  entry_t pending[$];
  entry_t stage[STAGES];
  bit stage_valid[STAGES];
  longint unsigned now;
  int unsigned stall_percent;
  int unsigned gap_percent;
  int unsigned lines_out;
  int unsigned latency_checks;
  entry_t offered;
  bit offering;

  // Stage model of the port list: a stage takes the line before it when it is empty or its
  // own line moves on in the same cycle
  function automatic bit stage_can_take(int unsigned index);
    if (index == STAGES - 1) return !stage_valid[index] || out_ready;
    return !stage_valid[index] || stage_can_take(index + 1);
  endfunction

  function automatic void stage_reset();
    foreach (stage_valid[index]) stage_valid[index] = 1'b0;
  endfunction

  function automatic void stage_step(bit take, entry_t entry);
    bit move[STAGES];
    foreach (move[index]) move[index] = stage_can_take(index);
    for (int index = STAGES - 1; index > 0; index--) begin
      if (move[index]) begin
        stage_valid[index] = stage_valid[index-1];
        stage[index] = stage[index-1];
      end
    end
    if (move[0]) begin
      stage_valid[0] = take;
      stage[0] = entry;
    end
  endfunction

  // Count the codes that fit a line, for the cover of the lowest-code rule
  function automatic void cover_line(entry_t entry);
    bit fits[COMP_CODES];
    int unsigned lowest = COMP_CODES;
    string name;
    for (int unsigned code = 0; code < COMP_CODES; code++) begin
      fits[code] = comp_code_fits(entry.line, COMP_CODE_W'(code));
      if (fits[code] && lowest == COMP_CODES) lowest = code;
    end

    // Check the model against the hand-worked code and the lowest code alone
    if (entry.hand_code != -2) begin
      void'(expect_true(
          entry.expected.fits ? int'(entry.expected.code) == entry.hand_code :
                            entry.hand_code == -1,
          $sformatf(
              "model gives fits %0d code %0d for %s, worked out as %0d",
              entry.expected.fits,
              entry.expected.code,
              entry.label,
              entry.hand_code)
      ));
    end
    void'(expect_true(
        entry.expected.fits == (lowest != COMP_CODES) &&
                          (lowest == COMP_CODES || entry.expected.code == COMP_CODE_W'(lowest)),
        $sformatf(
            "model code %0d against lowest fitting code %0d for %s",
            entry.expected.code,
            lowest,
            entry.label)
    ));

    if (!entry.expected.fits) cover_hit("comp_encode.no_fit");
    else cover_hit({"comp_encode.code_", comp_code_name(32'(entry.expected.code))});
    if (fits[CODE_REPEAT] && entry.line != '0 && fits[CODE_BASE8_DELTA1]) begin
      cover_hit("comp_encode.repeat_over_base_delta");
    end
    name = "";
    for (int unsigned code = CODE_BASE8_DELTA1; code < COMP_CODES; code++) begin
      if (fits[code]) name = {name, $sformatf("%0d", code)};
    end
    if (!fits[CODE_REPEAT] && name.len() > 1) cover_hit({"comp_encode.fits_codes_", name});
  endfunction

  // Cover the zero base and the delta limits of the slot that was produced
  function automatic void cover_slot(comp_slot_t slot);
    comp_code_t code = slot[COMP_SLOT_W-1-:COMP_CODE_W];
    comp_shape_t shape;
    int unsigned words;
    int unsigned masked = 0;
    longint unsigned delta;
    if (!comp_is_base_delta(code)) return;
    shape = comp_shape(code);
    words = COMP_LINE_W / shape.word_bits;
    for (int unsigned index = 0; index < words; index++) begin
      delta = 64'(slot >> comp_delta_lsb(shape, index)) & comp_mask(shape.delta_bits);
      if (slot[comp_mask_lsb(shape)+index]) begin
        masked++;
      end else if (delta == comp_mask(shape.delta_bits) >> 1) begin
        cover_hit("comp_encode.delta_max");
      end else if (delta == (comp_mask(shape.delta_bits) >> 1) + 1) begin
        cover_hit("comp_encode.delta_min");
      end
    end
    if (masked == words) cover_hit("comp_encode.zero_base_all");
    else if (masked != 0) cover_hit("comp_encode.zero_base_some");
  endfunction

  // Compare one slot taken at the output
  function automatic void check_output();
    entry_t entry;
    if (!expect_true(pending.size() != 0, "slot out with no line in flight")) return;
    entry = pending.pop_front();
    lines_out++;
    void'(expect_true(
        out_fits === entry.expected.fits && out_code === entry.expected.code &&
                          out_slot === entry.expected.slot && out_side === entry.side,
        $sformatf(
            "%s: line %h gave fits %b code %0d slot %h side %h, expected fits %b code %0d slot %h side %h",
            entry.label,
            entry.line,
            out_fits,
            out_code,
            out_slot,
            out_side,
            entry.expected.fits,
            entry.expected.code,
            entry.expected.slot,
            entry.side)
    ));
    if (entry.label == "worked example") begin
      void'(expect_true(
          out_slot === EXAMPLE_SLOT && entry.expected.slot == EXAMPLE_SLOT,
          $sformatf(
              "worked example slot %h, model %h, guide %h",
              out_slot,
              entry.expected.slot,
              EXAMPLE_SLOT)
      ));
      cover_hit("comp_encode.worked_example");
    end
    void'(expect_true(
        now - entry.accepted >= 64'(STAGES),
        $sformatf(
            "%s: out %0d cycles after it was taken", entry.label, now - entry.accepted)
    ));
    if (stall_percent == 0) begin
      latency_checks++;
      void'(expect_true(
          now - entry.accepted == 64'(STAGES),
          $sformatf(
              "%s: out %0d cycles after it was taken with out_ready high, expected %0d",
              entry.label,
              now - entry.accepted,
              STAGES)
      ));
    end
    if (out_fits === 1'b1) cover_slot(out_slot);
  endfunction

  // One cycle: drive after the falling edge, then check and step the models on what the
  // rising edge will take
  task automatic step(ref entry_t source[$]);
    bit take;
    @(negedge clk);
    if (!offering && source.size() != 0 && $urandom_range(99) >= gap_percent) begin
      offered  = source.pop_front();
      offering = 1'b1;
    end
    in_valid  = offering;
    in_line   = offering ? offered.line : random_full_line();
    in_side   = offering ? offered.side : SIDE_W'($urandom);
    out_ready = ($urandom_range(99) >= stall_percent);
    #1;

    void'(expect_true(
        in_ready === stage_can_take(
            0
        ),
        $sformatf(
            "in_ready %b with %0d lines held and out_ready %b",
            in_ready,
            stage_valid[0] + stage_valid[1] + stage_valid[2],
            out_ready)
    ));
    void'(expect_true(
        out_valid === stage_valid[STAGES-1],
        $sformatf(
            "out_valid %b, stage model %b", out_valid, stage_valid[STAGES-1])
    ));
    if (stage_valid[0] && stage_valid[1] && stage_valid[2] && !out_ready && in_valid) begin
      cover_hit("comp_encode.three_lines_held");
    end
    if (out_valid && !out_ready) cover_hit("comp_encode.output_stall");

    if (out_valid === 1'b1 && out_ready) check_output();
    take = in_valid && (in_ready === 1'b1);
    if (take) begin
      offered.accepted = now;
      pending.push_back(offered);
      cover_line(offered);
      offering = 1'b0;
    end
    stage_step(take, offered);
    now++;
    gx_check_pkg::cycle = now;
  endtask

  function automatic entry_t make_entry(comp_line_t line, string label, int hand_code);
    entry_t entry;
    entry.line = line;
    entry.side = SIDE_W'($urandom);
    entry.expected = comp_compress(line);
    entry.label = label;
    entry.hand_code = hand_code;
    return entry;
  endfunction

  // Run a list of lines through and wait for the last slot
  task automatic run(string name, ref entry_t source[$], input int unsigned stall,
                     input int unsigned gap);
    int unsigned budget;
    int unsigned count = source.size();
    int unsigned first = lines_out;
    stall_percent = stall;
    gap_percent = gap;
    budget = 100 + 20 * count;
    while ((source.size() != 0 || offering || pending.size() != 0) && budget != 0) begin
      step(source);
      budget--;
    end
    void'(expect_true(
        budget != 0, $sformatf("%s: %0d lines still in flight at the end", name, pending.size())
    ));
    note($sformatf(
         "%s: %0d lines in, %0d slots out, out_ready low %0d%%, gaps %0d%%",
         name,
         count,
         lines_out - first,
         stall,
         gap
         ));
  endtask

  task automatic reset_unit();
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    offering = 1'b0;
    pending.delete();
    stage_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Cover points that the run must hit
  localparam int unsigned POINTS = 18;
  localparam string POINT_NAMES[POINTS] = '{
      "comp_encode.code_zero",
      "comp_encode.code_repeat",
      "comp_encode.code_base8_delta1",
      "comp_encode.code_base4_delta1",
      "comp_encode.code_base8_delta2",
      "comp_encode.no_fit",
      "comp_encode.repeat_over_base_delta",
      "comp_encode.fits_codes_234",
      "comp_encode.fits_codes_24",
      "comp_encode.fits_codes_34",
      "comp_encode.delta_max",
      "comp_encode.delta_min",
      "comp_encode.zero_base_all",
      "comp_encode.zero_base_some",
      "comp_encode.worked_example",
      "comp_encode.three_lines_held",
      "comp_encode.output_stall",
      "comp_encode.reset_in_traffic"
  };

  initial begin
    entry_t source[$];
    directed_line_t directed[$];
    int unsigned fitting;
    in_valid  = 1'b0;
    in_line   = '0;
    in_side   = '0;
    out_ready = 1'b0;
    stage_reset();
    now = 0;
    lines_out = 0;
    latency_checks = 0;
    reset_unit();

    // Directed lines, back to back with out_ready high, then with stalls
    directed_lines(directed);
    foreach (directed[index]) begin
      source.push_back(make_entry(directed[index].line, directed[index].label, directed[index].code
                       ));
    end
    run("directed, no stalls", source, 0, 0);
    foreach (directed[index]) begin
      source.push_back(make_entry(directed[index].line, directed[index].label, directed[index].code
                       ));
    end
    run("directed, stalls", source, 40, 20);

    // Random lines under several stall and gap mixes
    fitting = 0;
    for (int phase = 0; phase < 4; phase++) begin
      for (int index = 0; index < RANDOM_LINES / 4; index++) begin
        source.push_back(make_entry(random_line(), "random line", -2));
        fitting += source[$].expected.fits;
      end
      case (phase)
        0: run("random, no stalls", source, 0, 0);
        1: run("random, out_ready low half the time", source, 50, 10);
        2: run("random, out_ready mostly low", source, 85, 0);
        default: run("random, sparse input", source, 20, 70);
      endcase
    end
    note($sformatf("random lines: %0d of %0d fit some code", fitting, RANDOM_LINES));
    void'(expect_true(
        fitting > RANDOM_LINES / 2 && fitting < RANDOM_LINES,
        $sformatf(
            "random lines: %0d of %0d fit, the mix must hold more fitting lines than not",
            fitting,
            RANDOM_LINES)
    ));

    // Reset with lines in flight, then traffic again
    for (int index = 0; index < 50; index++)
    source.push_back(make_entry(random_line(), "before reset", -2));
    stall_percent = 30;
    gap_percent   = 0;
    repeat (20) step(source);
    if (pending.size() != 0) cover_hit("comp_encode.reset_in_traffic");
    source.delete();
    reset_unit();
    @(negedge clk);
    void'(expect_true(out_valid === 1'b0, "out_valid set after reset"));
    for (int index = 0; index < 200; index++)
    source.push_back(make_entry(random_line(), "after reset", -2));
    run("random after reset", source, 30, 10);

    void'(expect_true(latency_checks > 0, "no latency measured with out_ready high"));
    foreach (POINT_NAMES[index]) begin
      void'(expect_true(covered.exists(POINT_NAMES[index]),
                        {"cover point not hit: ", POINT_NAMES[index]}));
    end
    if (!summary()) $fatal(1, "gx_comp_encode_tb: FAIL");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "gx_comp_encode_tb: timeout");
  end

endmodule
