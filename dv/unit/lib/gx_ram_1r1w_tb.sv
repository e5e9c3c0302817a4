// Two-port RAM unit testbench

module gx_ram_1r1w_tb;
  timeunit 1ns; timeprecision 1ps;

  localparam int CONFIGS = 6;
  localparam int WIDTHS[CONFIGS] = '{32, 64, 36, 8, 39, 96};
  localparam int DEPTHS[CONFIGS] = '{256, 16, 6, 2, 64, 200};
  localparam int SLICES[CONFIGS] = '{1, 8, 3, 1, 1, 3};
  localparam int PHASES = 4;
  localparam int PHASE_CYCLES = 4000;
  localparam int READ_PERCENT[PHASES] = '{60, 90, 30, 100};
  localparam int WRITE_PERCENT[PHASES] = '{50, 80, 20, 100};
  localparam int FOLLOW_PERCENT[PHASES] = '{30, 10, 50, 60};

  logic clk;
  int unsigned passed;
  int unsigned failed;
  logic [CONFIGS-1:0] done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  for (genvar c = 0; c < CONFIGS; c++) begin : g_config
    localparam int WIDTH = WIDTHS[c];
    localparam int DEPTH = DEPTHS[c];
    localparam int WRITE_EN_W = SLICES[c];
    localparam int SLICE_W = WIDTH / WRITE_EN_W;
    localparam int ADDRESS_W = $clog2(DEPTH);

    logic read_enable;
    logic [ADDRESS_W-1:0] read_address;
    logic [WIDTH-1:0] read_data;
    logic [WRITE_EN_W-1:0] write_enable;
    logic [ADDRESS_W-1:0] write_address;
    logic [WIDTH-1:0] write_data;

    logic [WIDTH-1:0] shadow[DEPTH];
    logic [WRITE_EN_W-1:0] written[DEPTH];
    logic [WIDTH-1:0] expected;
    logic [WIDTH-1:0] known_bits;
    bit read_before;
    int last_write_at;
    int reads_checked;
    int idle_checked;
    int follows;

    gx_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .WRITE_EN_W(WRITE_EN_W)
    ) dut (
        .clk(clk),
        .read_enable(read_enable),
        .read_address(read_address),
        .read_data(read_data),
        .write_enable(write_enable),
        .write_address(write_address),
        .write_data(write_data)
    );

    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word;
      word = '0;
      for (int i = 0; i < WIDTH; i += 32) begin
        word = (word << 32) | WIDTH'($urandom);
      end
      return word;
    endfunction

    // Slice enables widened to data bits
    function automatic logic [WIDTH-1:0] slice_bits(logic [WRITE_EN_W-1:0] slices);
      logic [WIDTH-1:0] bits;
      for (int i = 0; i < WIDTH; i++) begin
        bits[i] = slices[i/SLICE_W];
      end
      return bits;
    endfunction

    // Compare after a read, only the slices written before it
    // A two-state simulator has no x, so the idle output is checked only in
    // four states.
    task automatic compare(string where);
      if (!read_before) begin
`ifndef VERILATOR
        idle_checked++;
        check($isunknown(read_data), $sformatf(
              "%0dx%0d %s: read_data %h known in a cycle after no read",
              DEPTH,
              WIDTH,
              where,
              read_data
              ));
`endif
      end else if (known_bits != '0) begin
        reads_checked++;
        check((read_data & known_bits) === (expected & known_bits), $sformatf(
              "%0dx%0d %s: read_data %h, expected %h under %h",
              DEPTH,
              WIDTH,
              where,
              read_data,
              expected,
              known_bits
              ));
      end
    endtask

    task automatic step(bit read_now, int read_at, logic [WRITE_EN_W-1:0] slices, int write_at);
      logic [WIDTH-1:0] write_bits;
      @(negedge clk);
      read_enable = read_now;
      read_address = ADDRESS_W'(read_at);
      write_enable = slices;
      write_address = ADDRESS_W'(write_at);
      write_data = random_word();
      #1 compare("cycle");

      read_before = read_now;
      if (read_enable) begin
        follows += (read_at == last_write_at);
        expected   = shadow[read_at];
        known_bits = slice_bits(written[read_at]);
      end
      last_write_at = slices != '0 ? write_at : -1;
      write_bits = slice_bits(slices);
      shadow[write_at] = (shadow[write_at] & ~write_bits) | (write_data & write_bits);
      written[write_at] |= slices;
    endtask

    initial begin
      int read_at;
      int write_at;
      logic [WRITE_EN_W-1:0] slices;
      done[c] = 1'b0;
      read_enable = 1'b0;
      write_enable = '0;
      read_address = '0;
      write_address = '0;
      write_data = '0;
      known_bits = '0;
      read_before = 1'b0;
      last_write_at = -1;
      reads_checked = 0;
      idle_checked = 0;
      follows = 0;
      for (int i = 0; i < DEPTH; i++) begin
        written[i] = '0;
        shadow[i]  = '0;
      end

      for (int phase = 0; phase < PHASES; phase++) begin
        for (int cycle = 0; cycle < PHASE_CYCLES; cycle++) begin
          // Read the word written last cycle now and then, and never the
          // word written in this one
          read_at = $urandom_range(DEPTH - 1);
          if (last_write_at >= 0 && $urandom_range(99) < FOLLOW_PERCENT[phase]) begin
            read_at = last_write_at;
          end
          write_at = $urandom_range(DEPTH - 1);
          slices   = '0;
          if ($urandom_range(99) < WRITE_PERCENT[phase]) begin
            slices = WRITE_EN_W'($urandom);
            while (write_at == read_at) begin
              write_at = $urandom_range(DEPTH - 1);
            end
          end
          step($urandom_range(99) < READ_PERCENT[phase], read_at, slices, write_at);
        end
        $display("%0dx%0d: phase %0d done, %0d reads checked, %0d right after a write, %0d idle",
                 DEPTH, WIDTH, phase, reads_checked, follows, idle_checked);
      end

      // Write every address whole, then read each back while the next one is
      // rewritten
      for (int i = 0; i < DEPTH; i++) begin
        step(1'b0, 0, '1, i);
      end
      for (int i = 0; i < DEPTH; i++) begin
        step(1'b1, i, '1, (i + 1) % DEPTH);
        step(1'b0, 0, '0, 0);
      end
      step(1'b0, 0, '0, 0);
      check(follows > DEPTH, $sformatf(
            "%0dx%0d: only %0d reads right after a write", DEPTH, WIDTH, follows));
`ifndef VERILATOR
      check(idle_checked > DEPTH, $sformatf(
            "%0dx%0d: only %0d idle cycles checked", DEPTH, WIDTH, idle_checked));
`endif
      done[c] = 1'b1;
    end
  end

  initial begin
    #10ms;
    $fatal(1, "gx_ram_1r1w_tb: timeout");
  end

  initial begin
    wait (done == '1);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "gx_ram_1r1w_tb: FAIL");
    end
    $finish;
  end

endmodule
