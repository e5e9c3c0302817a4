// Test programs, one picked by +test=NAME

module gx_tests;
  import gx_check_pkg::*;

  gx_test_loopback u_loopback ();
  gx_test_mem_model u_mem_model ();
  gx_test_regs u_regs ();
  gx_test_reset u_reset ();
  gx_test_main u_main ();
  gx_test_random u_random ();
  gx_test_flush u_flush ();
  gx_test_errors u_errors ();
  gx_test_corners u_corners ();
  gx_test_review u_review ();
  gx_test_latency u_latency ();
  gx_test_commands u_commands ();
  gx_test_dfq u_dfq ();
  gx_test_init_state u_init_state ();
  gx_test_tiering u_tiering ();
  gx_test_sketch u_sketch ();
  gx_test_zipf u_zipf ();
  gx_test_isolation u_isolation ();
  gx_test_throughput u_throughput ();
  gx_test_tags u_tags ();
  gx_test_flush_tags u_flush_tags ();
  gx_test_weights u_weights ();
  gx_test_alone_then_all u_alone_then_all ();
  gx_test_table_backlog u_table_backlog ();
  gx_test_slots16 u_slots16 ();
  gx_test_share_change u_share_change ();
  gx_test_hot_lines u_hot_lines ();
  gx_test_drain_wait u_drain_wait ();
  gx_test_reclaim u_reclaim ();
  gx_test_wb_fail u_wb_fail ();
  gx_test_tracker_min u_tracker_min ();
  gx_test_fault_lost u_fault_lost ();

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "";
    note($sformatf("test %s", name));
    case (name)
      "loopback": u_loopback.run();
      "mem_model": u_mem_model.run();
      "regs": u_regs.run();
      "reset": u_reset.run();
      "main": u_main.run();
      "random": u_random.run();
      "flush": u_flush.run();
      "errors": u_errors.run();
      "corners": u_corners.run();
      "review": u_review.run();
      "latency": u_latency.run();
      "commands": u_commands.run();
      "dfq": u_dfq.run();
      "init_state": u_init_state.run();
      "tiering": u_tiering.run();
      "sketch": u_sketch.run();
      "zipf": u_zipf.run();
      "isolation": u_isolation.run();
      "throughput": u_throughput.run();
      "tags": u_tags.run();
      "flush_tags": u_flush_tags.run();
      "weights": u_weights.run();
      "alone_then_all": u_alone_then_all.run();
      "table_backlog": u_table_backlog.run();
      "slots16": u_slots16.run();
      "share_change": u_share_change.run();
      "hot_lines": u_hot_lines.run();
      "drain_wait": u_drain_wait.run();
      "reclaim": u_reclaim.run();
      "wb_fail": u_wb_fail.run();
      "tracker_min": u_tracker_min.run();
      "fault_lost": u_fault_lost.run();
      default: begin
        fail($sformatf("no test named '%s'", name));
        tb.finish_test();
      end
    endcase
  end

endmodule
