// Front-end unit testbench

module tb_frontend;
  import gx_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 60000;
  localparam int unsigned TIMEOUT_CYCLES = 1000000;

  logic clk;
  logic large_done;
  logic small_done;
  int   large_passed;
  int   large_failed;
  int   small_passed;
  int   small_failed;

  initial begin
    clk = 0;
    forever #5 clk = !clk;
  end

  tb_frontend_env #(
      .CFG(GX_CFG_LARGE),
      .HOST(3),
      .SEED(11),
      .RANDOM_CYCLES(RANDOM_CYCLES),
      .NAME("large")
  ) u_large (
      .clk(clk),
      .done(large_done),
      .passed(large_passed),
      .failed(large_failed)
  );

  tb_frontend_env #(
      .CFG(GX_CFG_FORMAL),
      .HOST(1),
      .SEED(23),
      .RANDOM_CYCLES(RANDOM_CYCLES),
      .NAME("formal")
  ) u_small (
      .clk(clk),
      .done(small_done),
      .passed(small_passed),
      .failed(small_failed)
  );

  // Wait for both builds and report
  initial begin
    int cycles;
    cycles = 0;
    while (!(large_done === 1'b1 && small_done === 1'b1) && cycles < TIMEOUT_CYCLES) begin
      @(posedge clk);
      cycles++;
      if (cycles % 20000 == 0) begin
        $display("tb_frontend: cycle %0d", cycles);
      end
    end
    if (!(large_done === 1'b1 && small_done === 1'b1)) begin
      $display("tb_frontend: timed out after %0d cycles", cycles);
      $display("%0d passed, %0d failed", large_passed + small_passed,
               large_failed + small_failed + 1);
      $fatal(1, "FAIL");
    end
    $display("%0d passed, %0d failed", large_passed + small_passed, large_failed + small_failed);
    if (large_failed + small_failed != 0 || large_passed + small_passed < 10000) begin
      $fatal(1, "FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule
