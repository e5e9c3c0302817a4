// LFSR unit testbench

module gx_lfsr_tb;
  timeunit 1ns; timeprecision 1ps;

  localparam int FIRST_WIDTH = 8;
  localparam int LAST_WIDTH = 32;
  localparam int WIDTHS = LAST_WIDTH - FIRST_WIDTH + 1;
  // Widths up to this one also run a whole period in simulation
  localparam int PERIOD_RUN_WIDTH = 20;
  localparam int RANDOM_CYCLES = 4000;

  logic clk;
  int unsigned passed;
  int unsigned failed;
  logic [WIDTHS-1:0] done;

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

  // Polynomial product modulo a polynomial of degree n, over GF(2)
  function automatic longint unsigned multiply_mod(longint unsigned a, longint unsigned b,
                                                   longint unsigned modulus, int n);
    longint unsigned product;
    product = 0;
    while (b != 0) begin
      if (b[0]) begin
        product ^= a;
      end
      b >>= 1;
      a <<= 1;
      if (a[n]) begin
        a ^= modulus;
      end
    end
    return product;
  endfunction

  // x to the power e, modulo the polynomial
  function automatic longint unsigned x_power(longint unsigned e, longint unsigned modulus, int n);
    longint unsigned result;
    longint unsigned base;
    result = 1;
    base   = 2;
    while (e != 0) begin
      if (e[0]) begin
        result = multiply_mod(result, base, modulus, n);
      end
      base = multiply_mod(base, base, modulus, n);
      e >>= 1;
    end
    return result;
  endfunction

  // A polynomial of degree n is primitive when x has order 2^n-1 modulo it
  function automatic bit is_primitive(longint unsigned modulus, int n);
    longint unsigned order;
    longint unsigned rest;
    longint unsigned factor;
    order = (64'd1 << n) - 1;
    if (x_power(order, modulus, n) != 1) begin
      return 1'b0;
    end
    rest   = order;
    factor = 2;
    while (factor * factor <= rest) begin
      if (rest % factor == 0) begin
        if (x_power(order / factor, modulus, n) == 1) begin
          return 1'b0;
        end
        while (rest % factor == 0) begin
          rest /= factor;
        end
      end
      factor++;
    end
    if (rest > 1 && x_power(order / rest, modulus, n) == 1) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  for (genvar w = FIRST_WIDTH; w <= LAST_WIDTH; w++) begin : g_width
    localparam logic [31:0] SEED_WORD = 32'h9E37_79B9 >> (32 - w);
    localparam logic [w-1:0] SEED = SEED_WORD[w-1:0];

    logic rst_n;
    logic enable;
    logic [w-1:0] value;

    logic [w-1:0] model;
    logic [w-1:0] mask;
    bit mask_known;

    gx_lfsr #(
        .WIDTH(w),
        .SEED (SEED)
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .enable(enable),
        .value(value)
    );

    // Learn the toggle mask from the first step that feeds back
    task automatic learn(logic [w-1:0] previous, logic [w-1:0] current);
      mask = current ^ (previous >> 1);
      mask_known = 1'b1;
      check(mask[w-1] === 1'b1, $sformatf("width %0d: feedback mask %h misses the top tap", w, mask
            ));
    endtask

    // Bit k of the mask is the coefficient of x^(w-1-k)
    function automatic longint unsigned polynomial(logic [w-1:0] toggles);
      longint unsigned result;
      result = 64'd1 << w;
      for (int k = 0; k < w; k++) begin
        if (toggles[k]) begin
          result |= 64'd1 << (w - 1 - k);
        end
      end
      return result;
    endfunction

    // Follow one rising edge in the model
    task automatic follow(logic [w-1:0] previous);
      if (enable) begin
        if (previous[0]) begin
          if (!mask_known) begin
            learn(previous, value);
          end
          model = (previous >> 1) ^ mask;
        end else begin
          model = previous >> 1;
        end
      end
    endtask

    task automatic compare(string where);
      check(value === model && value != '0, $sformatf(
            "width %0d %s: value %h, model %h", w, where, value, model));
    endtask

    // Release reset before a rising edge
    task automatic end_reset();
      @(negedge clk);
      enable = 1'b1;
      #3 rst_n = 1'b1;
      #1 compare("as reset ends");
      @(posedge clk);
      #1 follow(SEED);
    endtask

    task automatic reset_mid_run();
      #1 rst_n = 1'b0;
      model = SEED;
      #1 compare("at reset");
      repeat ($urandom_range(
          3, 1
      )) begin
        @(negedge clk);
        enable = 1'b1;
        #1 compare("during reset");
      end
      end_reset();
    endtask

    // Run one cycle against the model
    task automatic step(bit enable_now, bit reset_now);
      logic [w-1:0] previous;
      @(negedge clk);
      #1 compare("cycle");
      if (reset_now) begin
        reset_mid_run();
      end else begin
        previous = value;
        @(posedge clk);
        #1 follow(previous);
      end
      enable = enable_now;
    endtask

    initial begin
      int reset_cycle;
      int period;
      logic [w-1:0] start;
      done[w-FIRST_WIDTH] = 1'b0;
      mask_known = 1'b0;
      mask = '0;
      rst_n = 1'b0;
      enable = 1'b0;
      model = SEED;
      repeat (2) @(negedge clk);
      #1 compare("in reset");
      end_reset();

      // Random enables with one reset
      reset_cycle = $urandom_range(RANDOM_CYCLES - 1);
      for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
        step($urandom_range(99) < 70, cycle == reset_cycle);
      end
      check(mask_known, $sformatf("width %0d: no feedback step seen", w));
      check(is_primitive(polynomial(mask), w), $sformatf(
            "width %0d: feedback mask %h is not of maximal length", w, mask));
      $display("width %0d: random run done, mask %h, %0d checks passed so far", w, mask, passed);

      // Count a whole period
      if (w <= PERIOD_RUN_WIDTH) begin
        @(negedge clk);
        enable = 1'b1;
        start  = value;
        period = 0;
        do begin
          @(posedge clk);
          #1 period++;
        end while (value !== start && value != '0 && period < (1 << w));
        check(period == (1 << w) - 1, $sformatf(
              "width %0d: period %0d, expected %0d", w, period, (1 << w) - 1));
        $display("width %0d: period %0d", w, period);
      end

      @(negedge clk);
      enable = 1'b0;
      done[w-FIRST_WIDTH] = 1'b1;
    end
  end

  initial begin
    #100ms;
    $fatal(1, "gx_lfsr_tb: timeout");
  end

  initial begin
    wait (done == '1);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "gx_lfsr_tb: FAIL");
    end
    $finish;
  end

endmodule
