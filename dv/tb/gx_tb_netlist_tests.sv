// Tests left out of netlist runs

// The zipf and isolation tests read signals inside the block, which a netlist
// does not keep. In a netlist run these modules stand in for them and fail.

module gx_test_zipf;
  import gx_check_pkg::*;

  task automatic run();
    fail("the zipf test reads signals inside the block and cannot run on a netlist");
    tb.finish_test();
  endtask

endmodule

module gx_test_isolation;
  import gx_check_pkg::*;

  task automatic run();
    fail("the isolation test reads signals inside the block and cannot run on a netlist");
    tb.finish_test();
  endtask

endmodule
