// Line stimulus for the line code benches

package gx_comp_lines_pkg;
  import gx_comp_model_pkg::*;

  typedef longint unsigned word64_t;

  // Directed line with the code worked out by hand from the rules, -1 for none
  typedef struct {
    comp_line_t line;
    int code;
    string label;
  } directed_line_t;

  function automatic comp_line_t words64(word64_t words[8]);
    comp_line_t line = '0;
    foreach (words[index]) line[64*index+:64] = words[index];
    return line;
  endfunction

  function automatic comp_line_t words32(int unsigned words[16]);
    comp_line_t line = '0;
    foreach (words[index]) line[32*index+:32] = words[index];
    return line;
  endfunction

  function automatic word64_t random64();
    return {$urandom, $urandom};
  endfunction

  function automatic comp_line_t random_full_line();
    comp_line_t line;
    for (int index = 0; index < COMP_LINE_W / 32; index++) line[32*index+:32] = $urandom;
    return line;
  endfunction

  // Signed delta in [-limit, limit - 1], often at one of its ends
  function automatic longint signed near_limit(longint signed limit);
    case ($urandom_range(
        7
    ))
      0: return limit - 1;
      1: return -limit;
      default: return longint'($urandom_range(32'(2 * limit - 1))) - limit;
    endcase
  endfunction

  // Base value, often at a sign or carry boundary
  function automatic word64_t random_base(int unsigned word_bits);
    word64_t base;
    case ($urandom_range(
        9
    ))
      0: base = 64'h7fff_ffff_ffff_ff00 + 64'($urandom_range(255));
      1: base = 64'h8000_0000_0000_0000 + 64'($urandom_range(255));
      2: base = '1 - 64'($urandom_range(40000));
      3: base = 64'($urandom_range(40000));
      4: base = 64'h0000_0000_7fff_ff00 + 64'($urandom_range(255));
      5: base = 64'h0000_0000_8000_0000 + 64'($urandom_range(255));
      default: base = random64();
    endcase
    return base & comp_mask(word_bits);
  endfunction

  // Line built around a base for one base-delta shape. Words are near the base, near zero, or
  // now and then anything, and one word of a line in eight lies one step past a delta limit.
  function automatic comp_line_t random_delta_line(int unsigned word_bits, int unsigned delta_bits,
                                                   int unsigned zero_percent,
                                                   int unsigned wild_percent);
    comp_line_t line = '0;
    int unsigned words = COMP_LINE_W / word_bits;
    longint signed limit = longint'(1) << (delta_bits - 1);
    word64_t base = random_base(word_bits);
    word64_t word;
    int unsigned pick;
    int past = ($urandom_range(7) == 0) ? int'($urandom_range(words - 1)) : -1;
    for (int unsigned index = 0; index < words; index++) begin
      pick = $urandom_range(99);
      if (index == past) word = base + word64_t'(($urandom_range(1) == 1) ? limit : -limit - 1);
      else if (pick < zero_percent) word = word64_t'(near_limit(limit));
      else if (pick < zero_percent + wild_percent) word = random64();
      else word = base + word64_t'(near_limit(limit));
      word &= comp_mask(word_bits);
      line |= comp_line_t'(word) << (word_bits * index);
    end
    return line;
  endfunction

  // Random line, biased toward lines that some code fits
  function automatic comp_line_t random_line();
    comp_line_t line;
    word64_t value;
    case ($urandom_range(
        13
    ))
      0: line = '0;
      1: begin
        value = ($urandom_range(1) == 1) ? random64() : word64_t'(near_limit(200));
        for (int index = 0; index < 8; index++) line[64*index+:64] = value;
      end
      2, 3: line = random_delta_line(64, 8, 15, 1);
      4: line = random_delta_line(64, 8, 100, 0);
      5, 6: line = random_delta_line(32, 8, 15, 1);
      7: line = random_delta_line(32, 8, 100, 0);
      8, 9: line = random_delta_line(64, 16, 15, 1);
      10: line = random_delta_line(64, 16, 100, 0);
      11:
      line = random_delta_line(64, 8, 10, 0) ^
          (comp_line_t'($urandom) << (64 * $urandom_range(7) + 32));
      12: begin
        line = random_full_line();
        for (int index = 0; index < 64; index++) if ($urandom_range(7) != 0) line[8*index+:8] = '0;
      end
      default: line = random_full_line();
    endcase
    return line;
  endfunction

  // Directed lines: every code, the limits of every delta, the choice of the base, lines that
  // fit several codes and lines that fit none
  function automatic void directed_lines(ref directed_line_t lines[$]);
    word64_t w[8];
    int unsigned v[16];
    comp_line_t line;

    // Zero and repeat
    lines.push_back('{'0, 0, "zero line"});
    foreach (w[i]) w[i] = 64'h0123_4567_89ab_cdef;
    lines.push_back('{words64(w), 1, "repeat of a wide word"});
    foreach (w[i]) w[i] = '1;
    lines.push_back('{words64(w), 1, "repeat of all ones"});
    foreach (w[i]) w[i] = 64'd5;
    lines.push_back('{words64(w), 1, "repeat of 5, which every base-delta code fits"});
    foreach (w[i]) w[i] = 64'h0000_1234_0000_1234;
    lines.push_back('{words64(w), 1, "repeat of two equal 32-bit halves"});
    foreach (w[i]) w[i] = 64'h8000_0000_0000_0000;
    lines.push_back('{words64(w), 1, "repeat of the sign bit"});

    // Worked example of the interface guide
    foreach (w[i]) w[i] = 64'h0000_7f00_1234_5000 + 64'(8 * i);
    lines.push_back('{words64(w), 2, "worked example"});

    // base8_delta1 at its delta limits and across the sign boundary
    foreach (w[i]) w[i] = 64'h1111_2222_3333_4444;
    w[3] = w[0] + 127;
    w[6] = w[0] - 128;
    lines.push_back('{words64(w), 2, "base8_delta1 deltas +127 and -128"});
    w[3] = w[0] + 128;
    lines.push_back('{words64(w), 4, "delta +128, base8_delta2"});
    w[3] = w[0] + 127;
    w[6] = w[0] - 129;
    lines.push_back('{words64(w), 4, "delta -129, base8_delta2"});
    foreach (w[i]) w[i] = 64'h7fff_ffff_ffff_fff0 + 64'(9 * i);
    lines.push_back('{words64(w), 2, "base8_delta1 up across 2^63"});
    foreach (w[i]) w[i] = 64'h8000_0000_0000_0010 - 64'(9 * i);
    lines.push_back('{words64(w), 2, "base8_delta1 down across 2^63"});
    foreach (w[i]) w[i] = 64'hffff_ffff_ffff_ff00 + 64'(i);
    w[7] = 64'hffff_ffff_ffff_ff80;
    lines.push_back('{words64(w), 2, "base8_delta1 base -256, word 7 at -128 on the zero base"});

    // Choice of the base and of the zero base
    foreach (w[i]) w[i] = 64'h0000_0000_0000_1000;
    w[0] = 64'd3;
    w[1] = '1;
    w[2] = 64'h0000_0000_0000_1070;
    lines.push_back('{words64(w), 2, "base8_delta1 base is word 2"});
    foreach (w[i]) w[i] = word64_t'(longint'(i) - 100);
    w[5] = 64'd2000;
    lines.push_back('{words64(w), 2, "base8_delta1 base is word 5, the only word off the zero base"
                    });
    foreach (w[i]) w[i] = 64'd200 + 64'(i);
    w[4] = 64'd100;
    w[5] = 64'd127;
    lines.push_back('{words64(w), 2, "words within a delta of the base that fit the zero base"});
    foreach (w[i]) w[i] = word64_t'(longint'(36 * i) - 128);
    lines.push_back('{words64(w), 2, "base8_delta1 every word on the zero base"});
    w[0] = 64'h0000_0001_0000_1000;
    w[1] = w[0] + 200;
    for (int i = 2; i < 8; i++) w[i] = w[0] + 100;
    lines.push_back('{words64(w), 4, "base is the first word, not the middle one, base8_delta2"});
    w[0] = 64'h1000_0000_0000_0000;
    w[1] = w[0] + 40000;
    for (int i = 2; i < 8; i++) w[i] = w[0] + 20000;
    lines.push_back('{words64(w), -1, "base is the first word, not the middle one, no code"});

    // base4_delta1
    foreach (v[i]) v[i] = 32'h89ab_cdef + 32'(i * 3);
    v[4]  = 32'h89ab_cdef + 127;
    v[9]  = 32'h89ab_cdef - 128;
    v[12] = 32'hffff_ff80;
    v[13] = 32'h0000_007f;
    lines.push_back('{words32(v), 3, "base4_delta1 deltas +127 and -128, words on the zero base"});
    v[4] = 32'h89ab_cdef + 128;
    lines.push_back('{words32(v), -1, "base4_delta1 delta +128, no code"});
    foreach (v[i]) v[i] = 32'h7fff_fff0 + 32'(i * 2);
    lines.push_back('{words32(v), 3, "base4_delta1 up across 2^31"});
    foreach (v[i]) v[i] = 32'h8000_0008 - 32'(i * 2);
    lines.push_back('{words32(v), 3, "base4_delta1 down across 2^31"});
    foreach (v[i]) v[i] = 32'(15 * i - 120);
    lines.push_back('{words32(v), 3, "base4_delta1 every word on the zero base"});
    foreach (v[i]) v[i] = 32'h4000_0000 + 32'(i);
    lines.push_back('{words32(v), 3, "base4_delta1 with 64-bit deltas too wide"});
    foreach (v[i]) v[i] = 32'd400;
    v[0]  = 32'd5;
    v[15] = 32'hffff_ff80;
    lines.push_back('{words32(v), 3, "base4_delta1 base is word 1"});
    foreach (w[i]) w[i] = 64'h0000_0001_0000_0000;
    w[1] = 64'd200;
    lines.push_back('{words64(w), 3, "base4_delta1 and base8_delta2 fit, not base8_delta1"});

    // base8_delta2
    foreach (w[i]) w[i] = 64'hdead_beef_0000_0000 + 64'(i * 1000);
    w[2] = 64'hdead_beef_0000_0000 + 32767;
    w[5] = 64'hdead_beef_0000_0000 - 32768;
    lines.push_back('{words64(w), 4, "base8_delta2 deltas +32767 and -32768"});
    w[2] = 64'hdead_beef_0000_0000 + 32768;
    lines.push_back('{words64(w), -1, "base8_delta2 delta +32768, no code"});
    w[2] = 64'hdead_beef_0000_0000 + 32767;
    w[5] = 64'hdead_beef_0000_0000 - 32769;
    lines.push_back('{words64(w), -1, "base8_delta2 delta -32769, no code"});
    foreach (w[i]) w[i] = 64'h7fff_ffff_ffff_c000 + 64'(i * 4000);
    lines.push_back('{words64(w), 4, "base8_delta2 up across 2^63"});
    foreach (w[i]) w[i] = word64_t'(longint'(9000 * i) - 32768);
    lines.push_back('{words64(w), 4, "base8_delta2 every word on the zero base"});
    foreach (w[i]) w[i] = 64'hffff_ffff_ffff_7fff - 64'(i * 1000);
    w[0] = 64'hffff_ffff_ffff_8000;
    lines.push_back('{words64(w), 4, "base8_delta2 word 0 on the zero base, base is word 1"});

    // Lines that fit several base-delta codes
    foreach (w[i]) w[i] = 64'h0000_0040_0000_0000 + 64'(i);
    lines.push_back('{words64(w), 2, "every base-delta code fits"});
    foreach (w[i]) w[i] = 64'h0000_4000_0000_1000 + 64'(i * 20);
    w[7] = 64'h0000_4000_0000_1000 - 64'd100;
    lines.push_back('{words64(w), 2, "base8_delta1 and base8_delta2 fit, not base4_delta1"});

    // Lines that fit no code, or only by a narrow margin
    foreach (w[i]) w[i] = 64'h0000_0040_0000_0000 + 64'(i * 40000);
    lines.push_back('{words64(w), -1, "deltas of 40000, no code"});
    line = '0;
    line[COMP_LINE_W-1] = 1'b1;
    lines.push_back('{line, 2, "top bit alone, base is word 7"});
    line = '0;
    line[0] = 1'b1;
    lines.push_back('{line, 2, "bottom bit alone"});
    foreach (w[i]) w[i] = 64'h0000_0100_0000_0000 << i;
    lines.push_back('{words64(w), -1, "powers of two, no code"});
  endfunction

endpackage
