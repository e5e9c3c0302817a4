// Credit counter unit testbench

module gx_credit_tb;
  timeunit 1ns; timeprecision 1ps;

  localparam int CONFIGS = 5;
  localparam int MAXES[CONFIGS] = '{16, 256, 20, 1, 5};
  localparam int INITS[CONFIGS] = '{16, 256, 7, 1, 0};
  localparam int TAKE_WIDTHS[CONFIGS] = '{1, 2, 3, 1, 2};
  localparam int GIVE_WIDTHS[CONFIGS] = '{1, 3, 2, 1, 4};
  localparam int PHASES = 4;
  localparam int PHASE_CYCLES = 3000;
  localparam int TAKE_PERCENT[PHASES] = '{50, 90, 10, 70};
  localparam int GIVE_PERCENT[PHASES] = '{50, 10, 90, 70};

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
    localparam int unsigned MAX = MAXES[c];
    localparam int unsigned INIT = INITS[c];
    localparam int unsigned TAKE_W = TAKE_WIDTHS[c];
    localparam int unsigned GIVE_W = GIVE_WIDTHS[c];
    localparam int unsigned AVAIL_W = $clog2(MAX + 1);
    localparam int TAKE_LIMIT = (1 << TAKE_W) - 1;
    localparam int GIVE_LIMIT = (1 << GIVE_W) - 1;

    logic rst_n;
    logic [TAKE_W-1:0] take;
    logic [GIVE_W-1:0] give;
    logic [AVAIL_W-1:0] avail;

    int model;
    int low_seen;
    int high_seen;
    bit first_after_reset;

    gx_credit #(
        .MAX(MAX),
        .INIT(INIT),
        .TAKE_W(TAKE_W),
        .GIVE_W(GIVE_W)
    ) dut (
        .clk  (clk),
        .rst_n(rst_n),
        .take (take),
        .give (give),
        .avail(avail)
    );

    function automatic int min2(int a, int b);
      return (a < b) ? a : b;
    endfunction

    // Draw a legal take and give
    // Credits given back are only those held outside, so the balance never
    // passes MAX.
    task automatic drive(int take_percent, int give_percent);
      int take_room;
      int give_room;
      take_room = min2(model, TAKE_LIMIT);
      give_room = min2(MAX - model, GIVE_LIMIT);
      take = '0;
      give = '0;
      if (take_room > 0 && $urandom_range(99) < take_percent) begin
        take = TAKE_W'($urandom_range(take_room, 1));
      end
      if (give_room > 0 && $urandom_range(99) < give_percent) begin
        give = GIVE_W'($urandom_range(give_room, 1));
      end
    endtask

    task automatic compare(string where);
      check(avail === AVAIL_W'(model), $sformatf(
            "max %0d %s: avail %0d, model %0d", MAX, where, avail, model));
    endtask

    // Release reset before a rising edge
    task automatic end_reset();
      @(negedge clk);
      take = '0;
      give = '0;
      #3 rst_n = 1'b1;
      #1 compare("as reset ends");
      first_after_reset = 1'b1;
    endtask

    // Reset in mid-cycle, with credits moving at the inputs
    task automatic reset_mid_run();
      #1 rst_n = 1'b0;
      model = INIT;
      #1 compare("at reset");
      repeat ($urandom_range(
          3, 1
      )) begin
        @(negedge clk);
        take = TAKE_W'(min2(INIT, TAKE_LIMIT));
        give = '0;
        #1 compare("during reset");
      end
      end_reset();
    endtask

    task automatic step(int take_percent, int give_percent, bit reset_now);
      @(negedge clk);
      drive(first_after_reset ? 100 : take_percent, give_percent);
      first_after_reset = 1'b0;
      #1 compare("cycle");
      if (reset_now) begin
        reset_mid_run();
      end else begin
        model = model - int'(take) + int'(give);
        low_seen += (model == 0);
        high_seen += (model == MAX);
      end
    endtask

    initial begin
      int reset_cycle;
      done[c] = 1'b0;
      rst_n = 1'b0;
      take = '0;
      give = '0;
      model = INIT;
      low_seen = 0;
      high_seen = 0;
      repeat (3) @(negedge clk);
      #1 compare("in reset");
      end_reset();

      for (int phase = 0; phase < PHASES; phase++) begin
        reset_cycle = $urandom_range(PHASE_CYCLES - 1);
        for (int cycle = 0; cycle < PHASE_CYCLES; cycle++) begin
          step(TAKE_PERCENT[phase], GIVE_PERCENT[phase], cycle == reset_cycle);
        end
        $display("max %0d: phase %0d done (take %0d%%, give %0d%%), %0d checks passed so far", MAX,
                 phase, TAKE_PERCENT[phase], GIVE_PERCENT[phase], passed);
      end

      @(negedge clk);
      take = '0;
      give = '0;

      // Both ends of the range must have been reached
      check(low_seen > 0 && high_seen > 0, $sformatf(
            "max %0d: balance reached 0 %0d times and MAX %0d times", MAX, low_seen, high_seen));
      done[c] = 1'b1;
    end
  end

  initial begin
    #10ms;
    $fatal(1, "gx_credit_tb: timeout");
  end

  initial begin
    wait (done == '1);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "gx_credit_tb: FAIL");
    end
    $finish;
  end

endmodule
