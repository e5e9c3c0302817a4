// Copy-rate test program

module gx_tests;
  import gx_check_pkg::*;

  gx_test_copy_rate u_copy_rate ();

  initial begin
    note("test copy_rate");
    u_copy_rate.run();
  end

endmodule
