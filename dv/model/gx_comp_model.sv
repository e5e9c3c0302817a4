// Line code reference model

package gx_comp_model_pkg;

  localparam int unsigned COMP_LINE_W = 512;
  localparam int unsigned COMP_SLOT_W = 256;
  localparam int unsigned COMP_CODE_W = 4;
  localparam int unsigned COMP_BEAT_BYTES = COMP_LINE_W / 8;
  localparam int unsigned COMP_SLOT_BYTES = COMP_SLOT_W / 8;
  localparam int unsigned COMP_FRAME_BYTES = 2048;

  typedef logic [COMP_LINE_W-1:0] comp_line_t;
  typedef logic [COMP_SLOT_W-1:0] comp_slot_t;
  typedef logic [COMP_CODE_W-1:0] comp_code_t;
  typedef logic [COMP_BEAT_BYTES-1:0] comp_strobe_t;

  typedef enum int unsigned {
    CODE_ZERO = 0,
    CODE_REPEAT = 1,
    CODE_BASE8_DELTA1 = 2,
    CODE_BASE4_DELTA1 = 3,
    CODE_BASE8_DELTA2 = 4
  } comp_code_e;

  localparam int unsigned COMP_CODES = 5;

  typedef struct {
    bit fits;
    comp_code_t code;
    comp_slot_t slot;
  } comp_result_t;

  // Word and delta widths of the base-delta codes
  typedef struct {
    int unsigned word_bits;
    int unsigned delta_bits;
  } comp_shape_t;

  function automatic bit comp_is_base_delta(comp_code_t code);
    return 32'(code) inside {CODE_BASE8_DELTA1, CODE_BASE4_DELTA1, CODE_BASE8_DELTA2};
  endfunction

  function automatic comp_shape_t comp_shape(comp_code_t code);
    case (code)
      COMP_CODE_W'(CODE_BASE8_DELTA1): return '{64, 8};
      COMP_CODE_W'(CODE_BASE4_DELTA1): return '{32, 8};
      COMP_CODE_W'(CODE_BASE8_DELTA2): return '{64, 16};
      default: return '{0, 0};
    endcase
  endfunction

  function automatic string comp_code_name(int unsigned code);
    case (code)
      CODE_ZERO: return "zero";
      CODE_REPEAT: return "repeat";
      CODE_BASE8_DELTA1: return "base8_delta1";
      CODE_BASE4_DELTA1: return "base4_delta1";
      CODE_BASE8_DELTA2: return "base8_delta2";
      default: return $sformatf("unused%0d", code);
    endcase
  endfunction

  function automatic longint unsigned comp_mask(int unsigned bits);
    return (bits >= 64) ? '1 : ((64'd1 << bits) - 1);
  endfunction

  function automatic longint unsigned comp_word(comp_line_t line, int unsigned word_bits,
                                                int unsigned index);
    return 64'(line >> (word_bits * index)) & comp_mask(word_bits);
  endfunction

  // Sign-extend the low delta_bits of value to word_bits
  function automatic longint unsigned comp_sext(longint unsigned value, int unsigned delta_bits,
                                                int unsigned word_bits);
    longint unsigned low = value & comp_mask(delta_bits);
    if (low[delta_bits-1]) low |= ~comp_mask(delta_bits);
    return low & comp_mask(word_bits);
  endfunction

  function automatic bit comp_fits_zero_base(longint unsigned word, comp_shape_t shape);
    return word == comp_sext(word, shape.delta_bits, shape.word_bits);
  endfunction

  // Slot bit positions of the base-delta fields
  function automatic int unsigned comp_delta_lsb(comp_shape_t shape, int unsigned index);
    return shape.word_bits + shape.delta_bits * index;
  endfunction

  function automatic int unsigned comp_mask_lsb(comp_shape_t shape);
    return shape.word_bits + shape.delta_bits * (COMP_LINE_W / shape.word_bits);
  endfunction

  // Payload bits that some field of the code names
  function automatic comp_slot_t comp_used_bits(comp_code_t code);
    comp_slot_t  used = '0;
    comp_shape_t shape;
    int unsigned words;
    used[COMP_SLOT_W-1-:COMP_CODE_W] = '1;
    if (code == COMP_CODE_W'(CODE_REPEAT)) used[63:0] = '1;
    if (comp_is_base_delta(code)) begin
      shape = comp_shape(code);
      words = COMP_LINE_W / shape.word_bits;
      for (int unsigned bit_index = 0; bit_index < comp_mask_lsb(shape) + words; bit_index++) begin
        used[bit_index] = 1'b1;
      end
    end
    return used;
  endfunction

  // Try one base-delta code
  function automatic bit comp_try_base_delta(comp_line_t line, comp_code_t code,
                                             output comp_slot_t slot);
    comp_shape_t shape = comp_shape(code);
    int unsigned words = COMP_LINE_W / shape.word_bits;
    longint unsigned base = 0;
    bit base_found = 1'b0;
    longint unsigned word;
    longint unsigned delta;
    slot = '0;

    // Pick the base
    for (int unsigned index = 0; index < words; index++) begin
      word = comp_word(line, shape.word_bits, index);
      if (!base_found && !comp_fits_zero_base(word, shape)) begin
        base = word;
        base_found = 1'b1;
      end
    end

    // Fill the fields, failing on the first word out of range
    slot |= comp_slot_t'(base);
    for (int unsigned index = 0; index < words; index++) begin
      word = comp_word(line, shape.word_bits, index);
      if (comp_fits_zero_base(word, shape)) begin
        delta = word & comp_mask(shape.delta_bits);
        slot |= comp_slot_t'(1) << (comp_mask_lsb(shape) + index);
      end else begin
        delta = (word - base) & comp_mask(shape.word_bits);
        if (delta != comp_sext(delta, shape.delta_bits, shape.word_bits)) begin
          slot = '0;
          return 1'b0;
        end
        delta &= comp_mask(shape.delta_bits);
      end
      slot |= comp_slot_t'(delta) << comp_delta_lsb(shape, index);
    end
    slot[COMP_SLOT_W-1-:COMP_CODE_W] = code;
    return 1'b1;
  endfunction

  // Each code alone, for cover and for checks of the lowest-code rule
  function automatic bit comp_code_fits(comp_line_t line, comp_code_t code);
    comp_slot_t unused_slot;
    case (code)
      COMP_CODE_W'(CODE_ZERO): return line == '0;
      COMP_CODE_W'(CODE_REPEAT): begin
        for (int unsigned index = 1; index < COMP_LINE_W / 64; index++) begin
          if (comp_word(line, 64, index) != comp_word(line, 64, 0)) return 1'b0;
        end
        return 1'b1;
      end
      default: begin
        if (!comp_is_base_delta(code)) return 1'b0;
        return comp_try_base_delta(line, code, unused_slot);
      end
    endcase
  endfunction

  // Slot of a line under the lowest code that fits it. A line that fits no code gives fits
  // clear, code 0 and a zero slot.
  function automatic comp_result_t comp_compress(comp_line_t line);
    comp_result_t result;
    result.fits = 1'b0;
    result.code = '0;
    result.slot = '0;
    if (line == '0) begin
      result.fits = 1'b1;
      return result;
    end
    if (comp_code_fits(line, COMP_CODE_W'(CODE_REPEAT))) begin
      result.fits = 1'b1;
      result.code = COMP_CODE_W'(CODE_REPEAT);
      result.slot[63:0] = line[63:0];
      result.slot[COMP_SLOT_W-1-:COMP_CODE_W] = result.code;
      return result;
    end
    for (int unsigned code = CODE_BASE8_DELTA1; code <= CODE_BASE8_DELTA2; code++) begin
      if (comp_try_base_delta(line, COMP_CODE_W'(code), result.slot)) begin
        result.fits = 1'b1;
        result.code = COMP_CODE_W'(code);
        return result;
      end
    end
    return result;
  endfunction

  // Line that a slot decodes to, for every code
  function automatic comp_line_t comp_decompress(comp_slot_t slot);
    comp_line_t line = '0;
    comp_code_t code = slot[COMP_SLOT_W-1-:COMP_CODE_W];
    comp_shape_t shape;
    int unsigned words;
    longint unsigned base;
    longint unsigned delta;
    longint unsigned word;

    if (code == COMP_CODE_W'(CODE_REPEAT)) begin
      for (int unsigned index = 0; index < COMP_LINE_W / 64; index++) begin
        line[64*index+:64] = slot[63:0];
      end
    end else if (comp_is_base_delta(code)) begin
      shape = comp_shape(code);
      words = COMP_LINE_W / shape.word_bits;
      base  = 64'(slot) & comp_mask(shape.word_bits);
      for (int unsigned index = 0; index < words; index++) begin
        delta = 64'(slot >> comp_delta_lsb(shape, index));
        word = slot[comp_mask_lsb(shape)+index] ? 0 : base;
        word = (word + comp_sext(delta, shape.delta_bits, shape.word_bits)) &
            comp_mask(shape.word_bits);
        line |= comp_line_t'(word) << (shape.word_bits * index);
      end
    end
    return line;
  endfunction

  // Place of line L in its compressed frame
  function automatic int unsigned comp_line_half(int unsigned line_index);
    return line_index % 2;
  endfunction

  function automatic int unsigned comp_line_beat_offset(int unsigned line_index);
    return (line_index >> 1) * COMP_BEAT_BYTES;
  endfunction

  // Far channel and byte address of the beat of line L of compressed frame c
  function automatic int unsigned comp_frame_channel(longint unsigned frame,
                                                     int unsigned far_chans);
    return int'(frame % 64'(far_chans));
  endfunction

  function automatic longint unsigned comp_beat_address(
      longint unsigned comp_base, longint unsigned frame, int unsigned far_chans,
      int unsigned line_index);
    int unsigned shift = (far_chans > 1) ? $clog2(far_chans) : 0;
    return comp_base * 4096 + (frame >> shift) * COMP_FRAME_BYTES + 64'(comp_line_beat_offset(
        line_index
    ));
  endfunction

  // Slot within a beat, and the strobes of a copy write
  function automatic comp_strobe_t comp_half_strobes(int unsigned half);
    return (half == 0) ? comp_strobe_t'({COMP_SLOT_BYTES{1'b1}}) :
        comp_strobe_t'({COMP_SLOT_BYTES{1'b1}}) << COMP_SLOT_BYTES;
  endfunction

  function automatic comp_slot_t comp_slot_of_beat(comp_line_t beat, int unsigned half);
    return beat[COMP_SLOT_W*half+:COMP_SLOT_W];
  endfunction

  function automatic comp_line_t comp_beat_with_slot(comp_line_t beat, comp_slot_t slot,
                                                     int unsigned half);
    comp_line_t result = beat;
    result[COMP_SLOT_W*half+:COMP_SLOT_W] = slot;
    return result;
  endfunction

endpackage
