// Round-robin arbiter unit testbench

module gx_rr_arb_tb;
  timeunit 1ns; timeprecision 1ps;

  localparam int CONFIGS = 7;
  localparam int SIZES[CONFIGS] = '{1, 2, 3, 4, 5, 8, 16};
  localparam int PHASES = 6;
  localparam int PHASE_CYCLES = 3000;
  // Sticky requests stay up until they are served
  localparam bit STICKY[PHASES] = '{0, 0, 1, 1, 1, 0};
  localparam int REQUEST_PERCENT[PHASES] = '{50, 15, 30, 100, 60, 90};
  localparam int ADVANCE_PERCENT[PHASES] = '{70, 100, 60, 100, 30, 80};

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
    localparam int N = SIZES[c];
    localparam int INDEX_W = ($clog2(N) > 0) ? $clog2(N) : 1;

    logic rst_n;
    logic [N-1:0] request;
    logic advance;
    logic [N-1:0] grant;
    logic [INDEX_W-1:0] grant_index;
    logic grant_valid;

    int pointer;
    int waiting[N];
    int longest_wait;
    int last_served;

    gx_rr_arb #(
        .N(N)
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .request(request),
        .advance(advance),
        .grant(grant),
        .grant_index(grant_index),
        .grant_valid(grant_valid)
    );

    // First requester at or after the pointer, in circular order
    function automatic int winner();
      for (int k = 0; k < N; k++) begin
        if (request[(pointer+k)%N]) begin
          return (pointer + k) % N;
        end
      end
      return -1;
    endfunction

    task automatic drive(bit sticky, int request_percent, int advance_percent);
      for (int i = 0; i < N; i++) begin
        if (!sticky || !request[i] || i == last_served) begin
          request[i] = ($urandom_range(99) < request_percent);
        end
      end
      advance = ($urandom_range(99) < advance_percent);
      last_served = -1;
    endtask

    task automatic compare(string where);
      int expected;
      expected = winner();
      check(grant_valid === (expected >= 0), $sformatf(
            "n %0d %s: grant_valid %b for request %b", N, where, grant_valid, request));
      if (expected >= 0) begin
        check(grant === N'(1) << expected && grant_index === INDEX_W'(expected), $sformatf(
              "n %0d %s: grant %b index %0d, expected index %0d (request %b, pointer %0d)",
              N,
              where,
              grant,
              grant_index,
              expected,
              request,
              pointer
              ));
      end else begin
        check(grant === '0, $sformatf("n %0d %s: grant %b with no request", N, where, grant));
      end
    endtask

    task automatic clear_model();
      pointer = 0;
      for (int i = 0; i < N; i++) begin
        waiting[i] = 0;
      end
    endtask

    // Release reset before a rising edge
    task automatic end_reset();
      @(negedge clk);
      request = '1;
      advance = 1'b0;
      #3 rst_n = 1'b1;
      #1 compare("as reset ends");
    endtask

    // Reset in mid-cycle with requests up
    task automatic reset_mid_run();
      #1 rst_n = 1'b0;
      clear_model();
      #1 compare("at reset");
      repeat ($urandom_range(
          3, 1
      )) begin
        @(negedge clk);
        drive(1'b0, 50, 100);
        #1 compare("during reset");
      end
      end_reset();
    endtask

    // Serve the winner and age every other backlogged requester
    task automatic account();
      int served;
      served = winner();
      for (int i = 0; i < N; i++) begin
        if (!request[i]) begin
          waiting[i] = 0;
        end
      end
      if (advance && served >= 0) begin
        for (int i = 0; i < N; i++) begin
          if (i == served) begin
            waiting[i] = 0;
          end else if (request[i]) begin
            waiting[i]++;
            longest_wait = (waiting[i] > longest_wait) ? waiting[i] : longest_wait;
            check(waiting[i] <= N - 1, $sformatf(
                  "n %0d: requester %0d passed over %0d times", N, i, waiting[i]));
          end
        end
        pointer = (served + 1) % N;
        last_served = served;
      end
    endtask

    task automatic step(bit sticky, int request_percent, int advance_percent, bit reset_now,
                        bit first);
      @(negedge clk);
      drive(sticky, request_percent, advance_percent);
      if (first) begin
        request = '1;
        advance = 1'b1;
      end
      #1 compare("cycle");
      if (reset_now) begin
        reset_mid_run();
      end else begin
        account();
      end
    endtask

    initial begin
      int reset_cycle;
      done[c] = 1'b0;
      rst_n = 1'b0;
      request = '0;
      advance = 1'b0;
      longest_wait = 0;
      last_served = -1;
      clear_model();
      repeat (3) @(negedge clk);
      end_reset();

      for (int phase = 0; phase < PHASES; phase++) begin
        reset_cycle = $urandom_range(PHASE_CYCLES - 2);
        for (int cycle = 0; cycle < PHASE_CYCLES; cycle++) begin
          step(STICKY[phase], REQUEST_PERCENT[phase], ADVANCE_PERCENT[phase], cycle == reset_cycle,
               phase == 0 && cycle == 0 || cycle == reset_cycle + 1);
        end
        $display("n %0d: phase %0d done (request %0d%%, advance %0d%%), %0d checks passed so far",
                 N, phase, REQUEST_PERCENT[phase], ADVANCE_PERCENT[phase], passed);
      end

      // Every requester waits exactly N-1 grants when all are backlogged
      check(longest_wait == N - 1, $sformatf(
            "n %0d: longest wait %0d, bound %0d was not reached", N, longest_wait, N - 1));
      @(negedge clk);
      request = '0;
      advance = 1'b0;
      done[c] = 1'b1;
    end
  end

  initial begin
    #10ms;
    $fatal(1, "gx_rr_arb_tb: timeout");
  end

  initial begin
    wait (done == '1);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "gx_rr_arb_tb: FAIL");
    end
    $finish;
  end

endmodule
