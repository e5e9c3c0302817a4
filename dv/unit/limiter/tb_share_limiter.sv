// Class share limiter testbench

module tb_share_limiter;
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned SHARE_W = 13;
  localparam int unsigned WINDOW_LOG2 = 12;
  localparam int unsigned WINDOW = 1 << WINDOW_LOG2;

  typedef struct {
    string name;
    int unsigned first_share;
    int unsigned second_share;
    int unsigned toggle_period;
    int unsigned cycles;
    int unsigned want_percent;
    int unsigned max_delay;
    bit rate_check;
  } phase_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [SHARE_W-1:0] share;
  logic transfer;
  logic allow;

  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle = 0;

  // Per-cycle history for the window checks
  int unsigned share_at[$];
  bit transfer_at[$];
  int unsigned issue_of[int unsigned];
  int unsigned issue_cycle;

  gx_share_limiter #(
      .SHARE_W(SHARE_W),
      .WINDOW_LOG2(WINDOW_LOG2)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .share(share),
      .transfer(transfer),
      .allow(allow)
  );

  always #5 clk = ~clk;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $error("[%0d] %s", cycle, what);
    end
  endfunction

  // Issue like the class does: one transfer waits for acceptance at a time
  bit pending;
  int unsigned accept_in;
  int unsigned want_percent;
  int unsigned max_delay;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      share_at.push_back(int'(share));
      transfer_at.push_back(transfer);
      cycle <= cycle + 1;
    end
  end

  // Drive the issuing side between edges
  task automatic step(logic [SHARE_W-1:0] next_share);
    @(posedge clk);
    #1;
    share = next_share;
    #1;
    if (pending && transfer) begin
      pending = 1'b0;
    end
    transfer = 1'b0;
    if (pending) begin
      if (accept_in <= 1) begin
        transfer = 1'b1;
        issue_of[share_at.size()] = issue_cycle;
      end else begin
        accept_in--;
      end
    end else if (allow && ($urandom_range(99) < want_percent)) begin
      pending = 1'b1;
      issue_cycle = share_at.size();
      accept_in = $urandom_range(max_delay, 1);
    end
  endtask

  // Check every window of the run against the share-change rule
  task automatic check_windows(int unsigned from, int unsigned to, string name, bit rate_check);
    int unsigned count;
    int unsigned changes;
    int unsigned worst_excess;
    int unsigned windows;
    int unsigned low_windows;
    int unsigned trailing_checks;
    int unsigned max_queue[$];
    bit change_at[$];
    count = 0;
    changes = 0;
    worst_excess = 0;
    windows = 0;
    low_windows = 0;
    trailing_checks = 0;
    for (int unsigned t = 0; t < share_at.size(); t++) begin
      change_at.push_back(t > 0 && share_at[t] != share_at[t-1]);
    end

    // Slide the window [t - WINDOW + 1, t] with its transfer count, change count and the
    // largest share in force from the cycle before it
    for (int unsigned t = from; t < to; t++) begin
      int unsigned first;
      int unsigned bound;
      count += transfer_at[t];
      changes += change_at[t];
      while (max_queue.size() > 0 && share_at[max_queue[$]] <= share_at[t])
      void'(max_queue.pop_back());
      max_queue.push_back(t);
      if (t < from + WINDOW) continue;
      first = t - WINDOW + 1;
      count -= transfer_at[first-1];
      changes -= change_at[first-1];
      while (max_queue[0] < first - 1) void'(max_queue.pop_front());
      bound = (changes != 0) ? share_at[max_queue[0]] : share_at[first];
      windows++;
      if (count > bound && count - bound > worst_excess) worst_excess = count - bound;
      check(count <= bound, $sformatf(
            "%s: %0d transfers in the window from cycle %0d, bound %0d", name, count, first, bound
            ));

      // A transfer never finds more than the share it was issued and accepted under in the
      // window that it closes, so a cut holds the class until old transfers age out
      if (transfer_at[t]) begin
        int unsigned limit = 0;
        for (int unsigned c = issue_of[t]; c <= t; c++) begin
          if (share_at[c] > limit) limit = share_at[c];
        end
        trailing_checks++;
        check(count <= limit, $sformatf(
              "%s: transfer at cycle %0d closes a window of %0d transfers, share %0d",
              name,
              t,
              count,
              limit
              ));
      end
      if (rate_check && changes == 0 && count + 1 < bound && bound <= WINDOW / 2) low_windows++;
    end
    check(windows > 0, $sformatf("%s: no whole window was checked", name));
    if (rate_check) begin
      check(
          low_windows == 0, $sformatf(
          "%s: %0d windows without a change held fewer than share - 1 transfers", name, low_windows
          ));
    end
    $display("[%0d] %s: %0d windows and %0d closing transfers checked, worst excess %0d", cycle,
             name, windows, trailing_checks, worst_excess);
  endtask

  task automatic run_phase(phase_t phase);
    int unsigned from;
    logic [SHARE_W-1:0] next_share;
    from = share_at.size();
    want_percent = phase.want_percent;
    max_delay = phase.max_delay;
    next_share = SHARE_W'(phase.first_share);
    for (int unsigned t = 0; t < phase.cycles; t++) begin
      if (phase.toggle_period != 0 && t % phase.toggle_period == phase.toggle_period - 1) begin
        next_share = (next_share == SHARE_W'(phase.first_share)) ? SHARE_W'(phase.second_share) :
            SHARE_W'(phase.first_share);
      end
      step(next_share);
    end
    check_windows(from, share_at.size(), phase.name, phase.rate_check);
  endtask

  initial begin
    phase_t phases[$];
    share = SHARE_W'(512);
    transfer = 1'b0;
    pending = 1'b0;
    passed = 0;
    failed = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Constant shares, then shares lowered and raised in mid-stream, then fast toggling
    phases.push_back('{"share 512", 512, 512, 0, 3 * WINDOW, 100, 1, 1'b1});
    phases.push_back('{"share 2048", 2048, 2048, 0, 3 * WINDOW, 100, 1, 1'b1});
    phases.push_back('{"share 37, late acceptance", 37, 37, 0, 3 * WINDOW, 100, 6, 1'b0});
    phases.push_back('{"2048 lowered to 512", 2048, 512, 2 * WINDOW + 1234, 4 * WINDOW, 100, 1, 1'b0
                     });
    phases.push_back('{"512 lowered to 1", 512, 1, WINDOW + 77, 3 * WINDOW, 100, 3, 1'b0});
    phases.push_back('{"64 raised to 2048", 64, 2048, WINDOW + 500, 3 * WINDOW, 100, 1, 1'b0});
    phases.push_back('{"4095 and 0 every 3 cycles", 4095, 0, 3, 3 * WINDOW, 100, 2, 1'b0});
    phases.push_back('{"2048 and 1 every 5 cycles", 2048, 1, 5, 3 * WINDOW, 90, 4, 1'b0});
    phases.push_back('{"1000 and 300 every 700 cycles", 1000, 300, 700, 4 * WINDOW, 70, 8, 1'b0});
    foreach (phases[index]) begin
      $display("[%0d] phase %s", cycle, phases[index].name);
      run_phase(phases[index]);
    end

    // Windows across the phase boundaries hold share changes too
    check_windows(0, share_at.size(), "whole run", 1'b0);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
