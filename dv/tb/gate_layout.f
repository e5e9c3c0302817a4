--timescale 1ns/1ps
+define+GX_TB_LAYOUT
rtl/gx_pkg.sv
-f dv/tb/bench.f
dv/tb/gx_tb_netlist_tests.sv
dv/tests/gx_test_loopback.sv
dv/tests/gx_test_mem_model.sv
dv/tests/gx_test_regs.sv
dv/tests/gx_test_reset.sv
dv/tests/gx_test_main.sv
dv/tests/gx_test_random.sv
dv/tests/gx_test_flush.sv
dv/tests/gx_test_errors.sv
dv/tests/gx_test_corners.sv
dv/tests/gx_test_review.sv
dv/tests/gx_test_latency.sv
dv/tests/gx_test_commands.sv
dv/tests/gx_test_dfq.sv
dv/tests/gx_test_init_state.sv
dv/tests/gx_test_tiering.sv
dv/tests/gx_test_throughput.sv
dv/tests/gx_test_tags.sv
dv/tests/gx_test_flush_tags.sv
dv/tests/gx_test_sketch.sv
dv/tests/gx_test_weights.sv
dv/tests/gx_test_alone_then_all.sv
dv/tests/gx_test_table_backlog.sv
dv/tests/gx_test_slots16.sv
dv/tests/gx_test_share_change.sv
dv/tests/gx_test_hot_lines.sv
dv/tests/gx_test_drain_wait.sv
dv/tests/gx_test_reclaim.sv
dv/tests/gx_test_wb_fail.sv
dv/tests/gx_test_tracker_min.sv
dv/tests/gx_test_fault_lost.sv
dv/tests/gx_tests.sv
-f dv/macros/models.f
