// Weighted round-robin arbiter unit testbench

module gx_wrr_arb_tb;
  timeunit 1ns; timeprecision 1ps;

  localparam int CONFIGS = 5;
  localparam int SIZES[CONFIGS] = '{8, 3, 5, 1, 16};
  localparam int WEIGHT_WIDTHS[CONFIGS] = '{8, 2, 4, 3, 3};
  localparam int PHASES = 7;
  localparam int PHASE_CYCLES = 3000;
  // Sticky requests stay up until they are served
  localparam bit STICKY[PHASES] = '{1, 0, 1, 1, 0, 1, 1};
  localparam int REQUEST_PERCENT[PHASES] = '{100, 50, 40, 70, 85, 100, 60};
  localparam int ADVANCE_PERCENT[PHASES] = '{100, 70, 60, 100, 90, 80, 50};
  // Largest weight drawn in the phase, 0 for all weights zero
  localparam int WEIGHT_LIMIT[PHASES] = '{4, 3, 6, 255, 2, 0, 40};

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
    localparam int WEIGHT_W = WEIGHT_WIDTHS[c];
    localparam int INDEX_W = ($clog2(N) > 0) ? $clog2(N) : 1;
    localparam int WEIGHT_MAX = (1 << WEIGHT_W) - 1;

    logic rst_n;
    logic [N-1:0] request;
    logic [N-1:0][WEIGHT_W-1:0] weight;
    logic advance;
    logic [N-1:0] grant;
    logic [INDEX_W-1:0] grant_index;
    logic grant_valid;

    int pointer;
    int used;
    int waiting[N];
    int bound[N];
    int last_served;
    int bound_reached;

    gx_wrr_arb #(
        .N(N),
        .WEIGHT_W(WEIGHT_W)
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .request(request),
        .weight(weight),
        .advance(advance),
        .grant(grant),
        .grant_index(grant_index),
        .grant_valid(grant_valid)
    );

    function automatic int turn_length(int i);
      return (weight[i] == 0) ? 1 : int'(weight[i]);
    endfunction

    // First requester at or after the pointer, in circular order
    function automatic int winner();
      for (int k = 0; k < N; k++) begin
        if (request[(pointer+k)%N]) begin
          return (pointer + k) % N;
        end
      end
      return -1;
    endfunction

    // Grant bound of each requester under the current weights
    task automatic set_weights(int limit);
      int total;
      total = 0;
      for (int i = 0; i < N; i++) begin
        weight[i] = WEIGHT_W'($urandom_range((limit < WEIGHT_MAX) ? limit : WEIGHT_MAX));
        total += turn_length(i);
      end
      for (int i = 0; i < N; i++) begin
        bound[i]   = total - turn_length(i);
        waiting[i] = 0;
      end
    endtask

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
              "n %0d %s: grant %b index %0d, expected index %0d (request %b, pointer %0d, used %0d)",
              N,
              where,
              grant,
              grant_index,
              expected,
              request,
              pointer,
              used
              ));
      end else begin
        check(grant === '0, $sformatf("n %0d %s: grant %b with no request", N, where, grant));
      end
    endtask

    task automatic clear_model();
      pointer = 0;
      used = 0;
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

    // Serve the winner, advance the turn and age the backlogged requesters
    // A grant that is not at the pointer starts a new turn, so the holder that
    // dropped its request loses what was left of its turn.
    task automatic account();
      int served;
      int count;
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
            bound_reached += (waiting[i] == bound[i]);
            check(
                waiting[i] <= bound[i], $sformatf(
                "n %0d: requester %0d passed over %0d times, bound %0d", N, i, waiting[i], bound[i]
                ));
          end
        end
        count = (served == pointer) ? used + 1 : 1;
        if (count >= turn_length(served)) begin
          pointer = (served + 1) % N;
          used = 0;
        end else begin
          pointer = served;
          used = count;
        end
        last_served = served;
      end
    endtask

    task automatic step(bit sticky, int request_percent, int advance_percent, bit reset_now,
                        bit first, int weight_limit);
      @(negedge clk);
      if (weight_limit >= 0) begin
        set_weights(weight_limit);
      end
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
      last_served = -1;
      bound_reached = 0;
      clear_model();
      set_weights(WEIGHT_LIMIT[0]);
      repeat (3) @(negedge clk);
      end_reset();

      // Weights change at the start of each phase, with the arbiter mid-turn
      for (int phase = 0; phase < PHASES; phase++) begin
        reset_cycle = $urandom_range(PHASE_CYCLES - 2);
        for (int cycle = 0; cycle < PHASE_CYCLES; cycle++) begin
          step(STICKY[phase], REQUEST_PERCENT[phase], ADVANCE_PERCENT[phase], cycle == reset_cycle,
               phase == 0 && cycle == 0 || cycle == reset_cycle + 1,
               (cycle == 0) ? WEIGHT_LIMIT[phase] : -1);
        end
        $display("n %0d: phase %0d done (weights up to %0d), %0d checks passed so far", N, phase,
                 WEIGHT_LIMIT[phase], passed);
      end

      // The bound must be met exactly at some point, not only respected
      check(N == 1 || bound_reached > 0, $sformatf("n %0d: grant bound never reached", N));
      @(negedge clk);
      request = '0;
      advance = 1'b0;
      done[c] = 1'b1;
    end
  end

  initial begin
    #10ms;
    $fatal(1, "gx_wrr_arb_tb: timeout");
  end

  initial begin
    wait (done == '1);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "gx_wrr_arb_tb: FAIL");
    end
    $finish;
  end

endmodule
