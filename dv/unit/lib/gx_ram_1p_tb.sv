// Single-port RAM unit testbench

module gx_ram_1p_tb;
  timeunit 1ns; timeprecision 1ps;

  localparam int CONFIGS = 5;
  localparam int WIDTHS[CONFIGS] = '{32, 39, 8, 64, 40};
  localparam int DEPTHS[CONFIGS] = '{256, 100, 2, 16, 300};
  localparam int PHASES = 4;
  localparam int PHASE_CYCLES = 4000;
  localparam int ENABLE_PERCENT[PHASES] = '{60, 90, 30, 100};
  localparam int WRITE_PERCENT[PHASES] = '{50, 80, 20, 40};
  localparam int HOT_ADDRESSES = 4;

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
    localparam int ADDRESS_W = $clog2(DEPTH);

    logic enable;
    logic write;
    logic [ADDRESS_W-1:0] address;
    logic [WIDTH-1:0] write_data;
    logic [WIDTH-1:0] read_data;

    logic [WIDTH-1:0] shadow[DEPTH];
    bit written[DEPTH];
    logic [WIDTH-1:0] expected;
    bit expected_known;
    bit read_before;
    int reads_checked;
    int idle_checked;

    gx_ram_1p #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk(clk),
        .enable(enable),
        .write(write),
        .address(address),
        .write_data(write_data),
        .read_data(read_data)
    );

    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word;
      word = '0;
      for (int i = 0; i < WIDTH; i += 32) begin
        word = (word << 32) | WIDTH'($urandom);
      end
      return word;
    endfunction

    // Half of the accesses go to a few hot addresses
    function automatic int random_address();
      if ($urandom_range(1) == 1) begin
        return $urandom_range((HOT_ADDRESSES < DEPTH ? HOT_ADDRESSES : DEPTH) - 1);
      end
      return $urandom_range(DEPTH - 1);
    endfunction

    // Compare after a read, and expect x after any other cycle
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
      end else if (expected_known) begin
        reads_checked++;
        check(read_data === expected, $sformatf(
              "%0dx%0d %s: read_data %h, expected %h", DEPTH, WIDTH, where, read_data, expected));
      end
    endtask

    task automatic step(bit enable_now, bit write_now, int address_now);
      @(negedge clk);
      enable = enable_now;
      write = write_now;
      address = ADDRESS_W'(address_now);
      write_data = random_word();
      #1 compare("cycle");
      read_before = enable_now && !write_now;
      if (enable && !write) begin
        expected = shadow[address_now];
        expected_known = written[address_now];
      end
      if (enable && write) begin
        shadow[address_now]  = write_data;
        written[address_now] = 1'b1;
      end
    endtask

    initial begin
      done[c] = 1'b0;
      enable = 1'b0;
      write = 1'b0;
      address = '0;
      write_data = '0;
      expected_known = 1'b0;
      read_before = 1'b0;
      reads_checked = 0;
      idle_checked = 0;
      for (int i = 0; i < DEPTH; i++) begin
        written[i] = 1'b0;
      end

      for (int phase = 0; phase < PHASES; phase++) begin
        for (int cycle = 0; cycle < PHASE_CYCLES; cycle++) begin
          step($urandom_range(99) < ENABLE_PERCENT[phase], $urandom_range(99
               ) < WRITE_PERCENT[phase], random_address());
        end
        $display("%0dx%0d: phase %0d done, %0d reads checked, %0d idle, %0d checks passed so far",
                 DEPTH, WIDTH, phase, reads_checked, idle_checked, passed);
      end

      // Write every address, then read each back
      for (int i = 0; i < DEPTH; i++) begin
        step(1'b1, 1'b1, i);
      end
      for (int i = 0; i < DEPTH; i++) begin
        step(1'b1, 1'b0, i);
        step(1'b0, 1'b0, i);
      end
      step(1'b0, 1'b0, 0);
      check(reads_checked > DEPTH, $sformatf(
            "%0dx%0d: only %0d reads checked", DEPTH, WIDTH, reads_checked));
`ifndef VERILATOR
      check(idle_checked > DEPTH, $sformatf(
            "%0dx%0d: only %0d idle cycles checked", DEPTH, WIDTH, idle_checked));
`endif
      done[c] = 1'b1;
    end
  end

  initial begin
    #10ms;
    $fatal(1, "gx_ram_1p_tb: timeout");
  end

  initial begin
    wait (done == '1);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "gx_ram_1p_tb: FAIL");
    end
    $finish;
  end

endmodule
