// Line decompressor unit testbench

module gx_comp_decode_tb;
  timeunit 1ns; timeprecision 1ps;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_comp_model_pkg::*;
  import gx_comp_lines_pkg::*;

  localparam int unsigned CODE_VALUES = 1 << COMP_CODE_W;
  localparam int unsigned SLOTS_PER_CODE = 600;
  localparam int unsigned ROUND_TRIP_LINES = 20000;

  logic [GX_DATA_W-1:0] beat;
  logic half;
  logic compressed;
  logic [GX_DATA_W-1:0] line;

  gx_comp_decode dut (
      .beat(beat),
      .half(half),
      .compressed(compressed),
      .line(line)
  );

  // Apply one beat and return the line
  task automatic apply(comp_line_t value, bit which_half, bit is_compressed,
                       output comp_line_t result);
    beat = value;
    half = which_half;
    compressed = is_compressed;
    #1;
    result = line;
    gx_check_pkg::cycle++;
  endtask

  // Decode a slot in a random half of a beat whose other half is random
  task automatic decode(comp_slot_t slot, output comp_line_t result, output bit which_half);
    which_half = ($urandom_range(1) == 1);
    apply(comp_beat_with_slot(random_full_line(), slot, 32'(which_half)), which_half, 1'b1, result);
  endtask

  function automatic comp_slot_t random_slot(comp_code_t code);
    comp_slot_t slot;
    for (int index = 0; index < COMP_SLOT_W / 32; index++) slot[32*index+:32] = $urandom;
    slot[COMP_SLOT_W-1-:COMP_CODE_W] = code;
    return slot;
  endfunction

  // Slot from its fields, each at its place in *Line codes*
  function automatic comp_slot_t field_slot(comp_code_t code, longint unsigned base,
                                            longint unsigned deltas[16], logic [15:0] mask);
    comp_shape_t shape = comp_shape(code);
    int unsigned words = COMP_LINE_W / shape.word_bits;
    comp_slot_t slot = '0;
    longint unsigned field = base & comp_mask(shape.word_bits);
    slot |= comp_slot_t'(field);
    for (int unsigned index = 0; index < words; index++) begin
      field = deltas[index] & comp_mask(shape.delta_bits);
      slot |= comp_slot_t'(field) << comp_delta_lsb(shape, index);
      slot[comp_mask_lsb(shape)+index] = mask[index];
    end
    slot[COMP_SLOT_W-1-:COMP_CODE_W] = code;
    return slot;
  endfunction

  function automatic void check_place(longint unsigned comp_base, longint unsigned frame,
                                      int unsigned far_chans, int unsigned line_index,
                                      int unsigned channel, longint unsigned address,
                                      int unsigned which_half);
    int unsigned got_channel = comp_frame_channel(frame, far_chans);
    longint unsigned got_address = comp_beat_address(comp_base, frame, far_chans, line_index);
    int unsigned got_half = comp_line_half(line_index);
    void'(expect_true(
        got_channel == channel && got_address == address && got_half == which_half,
        $sformatf(
            "line %0d of frame %0d on %0d far channels: channel %0d, address %h, half %0d",
            line_index,
            frame,
            far_chans,
            got_channel,
            got_address,
            got_half)
    ));
  endfunction

  function automatic void check_line(comp_line_t got, comp_line_t expected, string what);
    void'(
        expect_true(got === expected, $sformatf("%s: line %h, expected %h", what, got, expected)));
  endfunction

  // Cover wraps of base plus delta and the delta limits of a slot
  function automatic void cover_fields(comp_slot_t slot);
    comp_code_t code = slot[COMP_SLOT_W-1-:COMP_CODE_W];
    comp_shape_t shape;
    longint unsigned base;
    longint unsigned delta;
    longint unsigned limit;
    if (!comp_is_base_delta(code)) return;
    shape = comp_shape(code);
    base  = 64'(slot) & comp_mask(shape.word_bits);
    limit = comp_mask(shape.delta_bits) >> 1;
    for (int unsigned index = 0; index < COMP_LINE_W / shape.word_bits; index++) begin
      delta = 64'(slot >> comp_delta_lsb(shape, index)) & comp_mask(shape.delta_bits);
      if (slot[comp_mask_lsb(shape)+index]) continue;
      if (delta == limit) cover_hit("comp_decode.delta_max");
      if (delta == limit + 1) cover_hit("comp_decode.delta_min");
      if (delta <= limit && delta > comp_mask(shape.word_bits) - base) begin
        cover_hit("comp_decode.wrap_up");
      end
      if (delta > limit && base < (comp_mask(shape.delta_bits) + 1 - delta)) begin
        cover_hit("comp_decode.wrap_down");
      end
    end
  endfunction

  // Cover points that the run must hit
  localparam int unsigned POINTS = 14;
  localparam string POINT_NAMES[POINTS] = '{
      "comp_decode.code_zero",
      "comp_decode.code_repeat",
      "comp_decode.code_base8_delta1",
      "comp_decode.code_base4_delta1",
      "comp_decode.code_base8_delta2",
      "comp_decode.code_unused",
      "comp_decode.unused_bits_set",
      "comp_decode.delta_max",
      "comp_decode.delta_min",
      "comp_decode.wrap_up",
      "comp_decode.wrap_down",
      "comp_decode.round_trip",
      "comp_decode.upper_half",
      "comp_decode.pass_through"
  };

  initial begin
    comp_line_t got;
    comp_line_t clean_line;
    comp_slot_t slot;
    comp_slot_t clean;
    comp_slot_t used;
    comp_line_t value;
    comp_result_t result;
    directed_line_t directed[$];
    longint unsigned deltas[16];
    bit which_half;
    int unsigned trips;
    comp_strobe_t strobes;

    // Place of a line in a compressed frame, worked out by hand from *Compressed frames*
    check_place(64'h100, 5, 2, 9, 1, 64'h10_1100, 1);
    check_place(64'h1, 3, 1, 0, 0, 64'h2800, 0);
    check_place(64'h20, 7, 4, 63, 3, 64'h2_0fc0, 1);
    strobes = comp_half_strobes(0);
    void'(expect_true(strobes == 64'h0000_0000_ffff_ffff, "strobes of the lower half"));
    strobes = comp_half_strobes(1);
    void'(expect_true(strobes == 64'hffff_ffff_0000_0000, "strobes of the upper half"));
    value = random_full_line();
    slot  = comp_slot_of_beat(value, 0);
    void'(expect_true(slot == value[255:0], "slot of the lower half"));
    slot = comp_slot_of_beat(value, 1);
    void'(expect_true(slot == value[511:256], "slot of the upper half"));

    // Every code with random payloads, unused payload bits included
    for (int unsigned code = 0; code < CODE_VALUES; code++) begin
      used = comp_used_bits(COMP_CODE_W'(code));
      for (int unsigned index = 0; index < SLOTS_PER_CODE; index++) begin
        slot = random_slot(COMP_CODE_W'(code));
        decode(slot, got, which_half);
        check_line(got, comp_decompress(slot), $sformatf(
                   "code %0d slot %h half %0d", code, slot, which_half));
        if (code == CODE_ZERO || code >= COMP_CODES) begin
          check_line(got, '0, $sformatf("code %0d slot %h", code, slot));
        end
        cover_fields(slot);

        // Clear the unused bits, which must not change the line
        clean = slot & used;
        if (clean != slot) cover_hit("comp_decode.unused_bits_set");
        decode(clean, clean_line, which_half);
        check_line(clean_line, got, $sformatf(
                   "code %0d slot %h with unused bits cleared", code, clean));
      end
      if (code < COMP_CODES) cover_hit({"comp_decode.code_", comp_code_name(code)});
      else cover_hit("comp_decode.code_unused");
    end
    note($sformatf("every code: %0d random slots each", SLOTS_PER_CODE));

    // Fields at their limits, with and without the zero base, against the model and by hand
    for (int unsigned code = CODE_BASE8_DELTA1; code < COMP_CODES; code++) begin
      automatic comp_shape_t shape = comp_shape(COMP_CODE_W'(code));
      automatic longint unsigned top = comp_mask(shape.delta_bits) >> 1;
      automatic
      longint unsigned
      bases[6] = '{
          0,
          1,
          top,
          comp_mask(shape.word_bits),
          comp_mask(shape.word_bits) >> 1,
          (comp_mask(shape.word_bits) >> 1) + 1
      };
      foreach (bases[base_index]) begin
        for (int round = 0; round < 4; round++) begin
          automatic logic [15:0] mask = (round == 0) ? '0 : (round == 1) ? '1 : 16'($urandom);
          for (int index = 0; index < 16; index++) begin
            deltas[index] = (index % 4 == 0) ? top : (index % 4 == 1) ? top + 1 :
                (index % 4 == 2) ? comp_mask(shape.delta_bits) : 64'($urandom);
          end
          slot = field_slot(COMP_CODE_W'(code), bases[base_index], deltas, mask);
          decode(slot, got, which_half);
          check_line(got, comp_decompress(slot), $sformatf("code %0d limits, slot %h", code, slot));
          for (int unsigned index = 0; index < COMP_LINE_W / shape.word_bits; index++) begin
            automatic
            longint unsigned
            word = comp_sext(
                deltas[index], shape.delta_bits, shape.word_bits
            );
            if (!mask[index]) word = (word + bases[base_index]) & comp_mask(shape.word_bits);
            void'(expect_true(
                comp_word(
                    got, shape.word_bits, index
                ) == word,
                $sformatf(
                    "code %0d limits, word %0d is %h, expected %h",
                    code,
                    index,
                    comp_word(
                        got, shape.word_bits, index
                    ),
                    word)
            ));
          end
          cover_fields(slot);
        end
      end
    end
    note("base and delta limits done");

    // Round trip through the model's compressor, both halves
    directed_lines(directed);
    trips = 0;
    for (int index = 0; index < directed.size() + ROUND_TRIP_LINES; index++) begin
      value  = (index < directed.size()) ? directed[index].line : random_line();
      result = comp_compress(value);
      if (!result.fits) continue;
      decode(result.slot, got, which_half);
      check_line(got, value, $sformatf("round trip, code %0d, half %0d", result.code, which_half));
      trips++;
      cover_hit("comp_decode.round_trip");
      if (which_half) cover_hit("comp_decode.upper_half");
    end
    note($sformatf("round trip: %0d fitting lines of %0d", trips, directed.size() + ROUND_TRIP_LINES
         ));

    // Beats of uncompressed frames pass unchanged, whatever their code bits
    for (int index = 0; index < 2000; index++) begin
      value = random_full_line();
      if (index % 4 == 0) value[COMP_SLOT_W-1-:COMP_CODE_W] = COMP_CODE_W'(index / 4);
      apply(value, index[1], 1'b0, got);
      check_line(got, value, "uncompressed beat");
      cover_hit("comp_decode.pass_through");
    end
    note("pass-through done");

    foreach (POINT_NAMES[index]) begin
      void'(expect_true(covered.exists(POINT_NAMES[index]),
                        {"cover point not hit: ", POINT_NAMES[index]}));
    end
    if (!summary()) $fatal(1, "gx_comp_decode_tb: FAIL");
    $finish;
  end

endmodule
