// FIFO unit testbench

module gx_fifo_tb;
  timeunit 1ns; timeprecision 1ps;

  localparam int CONFIGS = 6;
  localparam int DEPTHS[CONFIGS] = '{1, 2, 3, 4, 5, 8};
  localparam int PHASES = 6;
  localparam int PHASE_CYCLES = 2000;
  localparam int PUSH_PERCENT[PHASES] = '{50, 90, 20, 100, 60, 75};
  localparam int POP_PERCENT[PHASES] = '{50, 20, 90, 100, 60, 40};

  typedef struct packed {
    logic [3:0]  tag;
    logic [12:0] payload;
  } entry_t;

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
    localparam int unsigned DEPTH = DEPTHS[c];
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

    logic rst_n;
    logic push_valid;
    logic push_ready;
    entry_t push_data;
    logic pop_valid;
    logic pop_ready;
    entry_t pop_data;
    logic [COUNT_W-1:0] count;

    entry_t model[$];
    int cycles_since_reset;

    gx_fifo #(
        .T(entry_t),
        .DEPTH(DEPTH)
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(push_valid),
        .push_ready(push_ready),
        .push_data(push_data),
        .pop_valid(pop_valid),
        .pop_ready(pop_ready),
        .pop_data(pop_data),
        .count(count)
    );

    // Drive one cycle of random traffic
    task automatic drive(int push_percent, int pop_percent);
      push_valid = ($urandom_range(99) < push_percent);
      push_data  = entry_t'($urandom);
      pop_ready  = ($urandom_range(99) < pop_percent);
    endtask

    // Compare the outputs with the model
    task automatic compare(string where);
      bit expect_ready;
      expect_ready = (model.size() != DEPTH);
      check(count === COUNT_W'(model.size()), $sformatf(
            "depth %0d %s: count %0d, model %0d", DEPTH, where, count, model.size()));
      check(pop_valid === (model.size() != 0), $sformatf(
            "depth %0d %s: pop_valid %b, model size %0d", DEPTH, where, pop_valid, model.size()));
      check(push_ready === expect_ready, $sformatf(
            "depth %0d %s: push_ready %b, expected %b", DEPTH, where, push_ready, expect_ready));
      if (model.size() != 0) begin
        check(pop_data === model[0], $sformatf(
              "depth %0d %s: pop_data %h, expected %h", DEPTH, where, pop_data, model[0]));
      end
    endtask

    // Check the reset values
    task automatic check_in_reset(string where);
      check(count === '0 && pop_valid === 1'b0 && push_ready === 1'b0, $sformatf(
            "depth %0d %s: count %0d pop_valid %b push_ready %b in reset",
            DEPTH,
            where,
            count,
            pop_valid,
            push_ready
            ));
    endtask

    // Release reset before a rising edge with traffic at the inputs
    task automatic end_reset();
      @(negedge clk);
      drive(100, 100);
      #3 rst_n = 1'b1;
      #1 check_in_reset("as reset ends");
      cycles_since_reset = 0;
    endtask

    // Reset in mid-cycle and hold it with traffic at the inputs
    task automatic reset_mid_run();
      #1 rst_n = 1'b0;
      model.delete();
      #1 check_in_reset("at reset");
      repeat ($urandom_range(
          3, 1
      )) begin
        @(negedge clk);
        drive(100, 100);
        #1 check_in_reset("during reset");
      end
      end_reset();
    endtask

    // Run one cycle against the model
    task automatic step(int push_percent, int pop_percent, bit reset_now);
      bit push_fire;
      bit pop_fire;
      @(negedge clk);
      drive(push_percent, pop_percent);
      if (cycles_since_reset == 0) begin
        push_valid = 1'b1;
        pop_ready  = 1'b1;
      end
      #1 compare("cycle");
      if (reset_now) begin
        reset_mid_run();
      end else begin
        push_fire = push_valid && push_ready;
        pop_fire  = pop_valid && pop_ready;
        if (pop_fire) begin
          void'(model.pop_front());
        end
        if (push_fire) begin
          model.push_back(push_data);
        end
        cycles_since_reset++;
      end
    endtask

    initial begin
      int reset_cycle;
      done[c] = 1'b0;
      rst_n = 1'b0;
      push_valid = 1'b0;
      pop_ready = 1'b0;
      push_data = '0;
      cycles_since_reset = 0;
      repeat (3) @(negedge clk);
      end_reset();

      for (int phase = 0; phase < PHASES; phase++) begin
        reset_cycle = $urandom_range(PHASE_CYCLES - 1);
        for (int cycle = 0; cycle < PHASE_CYCLES; cycle++) begin
          step(PUSH_PERCENT[phase], POP_PERCENT[phase], cycle == reset_cycle);
        end
        $display("depth %0d: phase %0d done (push %0d%%, pop %0d%%), %0d checks passed so far",
                 DEPTH, phase, PUSH_PERCENT[phase], POP_PERCENT[phase], passed);
      end

      // Fill completely, then drain
      for (int cycle = 0; cycle < 4 * DEPTH + 4; cycle++) begin
        step(100, 0, 1'b0);
      end
      check(model.size() == DEPTH, $sformatf("depth %0d: fill reached %0d", DEPTH, model.size()));
      for (int cycle = 0; cycle < 4 * DEPTH + 4; cycle++) begin
        step(0, 100, 1'b0);
      end
      check(model.size() == 0, $sformatf("depth %0d: drain left %0d", DEPTH, model.size()));
      done[c] = 1'b1;
    end
  end

  initial begin
    #10ms;
    $fatal(1, "gx_fifo_tb: timeout");
  end

  initial begin
    wait (done == '1);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "gx_fifo_tb: FAIL");
    end
    $finish;
  end

endmodule
