// Loopback self-test of the testbench

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_loopback;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam int unsigned CHANNELS = TB_CHANNELS;
  localparam longint unsigned REGION_LINES = 512;

  function automatic hline_t region_base(int unsigned host);
    return hline_t'(64'h4000 * (64'(host) + 1));
  endfunction

  // Give every host random traffic over its own region
  task automatic start_traffic(int unsigned count, int unsigned rate);
    for (int host = 0; host < HOSTS; host++) begin
      host_ctl[host].region_first.delete();
      host_ctl[host].region_lines.delete();
      host_ctl[host].add_region(region_base(host), REGION_LINES);
      host_ctl[host].add_region(region_base(host) + 7, 4);
      host_ctl[host].start_random(count, rate, 45);
    end
  endtask

  task automatic set_memory(bit reorder, int unsigned ready_percent, int unsigned write_delay_max);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      mem[channel].set_timing(reorder, 8, write_delay_max, ready_percent);
    end
  endtask

  task automatic expect_credits(int unsigned expected, string when);
    env.cycles(40);
    for (int host = 0; host < HOSTS; host++) begin
      void'(expect_true(
          host_ctl[host].credits == expected,
          $sformatf(
              "%s: host %0d holds %0d credits, expected %0d",
              when,
              host,
              host_ctl[host].credits,
              expected)
      ));
    end
  endtask

  task automatic directed_pairs();
    line_t data;
    note("directed writes and reads on every host");
    for (int host = 0; host < HOSTS; host++) begin
      data = random_line();
      host_ctl[host].write(region_base(host), data);
      host_ctl[host].read(region_base(host));
      host_ctl[host].write(region_base(host), random_line(), 64'h0000_0000_FFFF_0000);
      host_ctl[host].read(region_base(host));
      host_ctl[host].read(region_base(host) + 1);
    end
    env.wait_idle(20_000, "directed pairs");
  endtask

  task automatic random_phase(string name, int unsigned count);
    note($sformatf("random traffic: %s", name));
    start_traffic(count, 60);
    env.wait_idle(400_000, name);
  endtask

  // Hold every response credit of the last host, then give them back
  task automatic withhold_phase();
    longint unsigned received;
    note("the last host withholds its response credits");
    env.cycles(100);
    host_ctl[HOSTS-1].withhold_all = 1'b1;
    env.cycles(4);
    received = host_ctl[HOSTS-1].received;
    for (int index = 0; index < 40; index++)
      host_ctl[HOSTS-1].read(region_base(HOSTS - 1) + hline_t'(index));
    env.cycles(3_000);
    void'(expect_true(
        host_ctl[HOSTS-1].received - received <= 16,
        $sformatf(
            "the last host got %0d responses on 16 credits", host_ctl[HOSTS-1].received - received)
    ));
    void'(expect_true(
        host_ctl[HOSTS-1].rsp_credits_held == 0, "the last host did not use all credits"
    ));
    host_ctl[HOSTS-1].withhold_all = 1'b0;
    env.wait_idle(20_000, "withheld responses");
  endtask

  task automatic error_phase();
    hline_t line_addr = region_base(0) + 3;
    note("error injection on one line of host 0");
    void'(mem[0].add_error(caddr_t'(line_addr), caddr_t'(line_addr), 1'b1, 1'b1));
    model.set_poison(0, line_addr, 1'b1);
    host_ctl[0].read(line_addr);
    host_ctl[0].write(line_addr, random_line());
    host_ctl[0].read(line_addr + 1);
    env.wait_idle(20_000, "error injection");
    mem[0].clear_rules();
    model.set_poison(0, line_addr, 1'b0);
    host_ctl[0].write(line_addr, random_line());
    host_ctl[0].read(line_addr);
    env.wait_idle(20_000, "after error injection");
  endtask

  task automatic drop_phase();
    host_item_t item;
    longint unsigned sent_before;
    note("dropped requests: busy tag and missing credit");
    set_memory(1'b0, 0, 0);
    item = '{GX_OP_READ, region_base(1), '0, '0, 1'b1, 8'd17, DROP_NONE};
    host_ctl[1].push(item);
    item = '{GX_OP_WRITE, region_base(1), '1, random_line(), 1'b1, 8'd17, DROP_NONE};
    host_ctl[1].push(item);
    for (int index = 0; index < 40; index++)
      host_ctl[1].read(region_base(1) + 32 + hline_t'(index));
    item = '{GX_OP_WRITE, region_base(1) + 2, '1, random_line(), 1'b0, '0, DROP_NO_CREDIT};
    host_ctl[1].push(item);
    sent_before = host_ctl[1].dropped_sent;
    env.cycles(300);
    void'(expect_true(host_ctl[1].dropped_sent == sent_before + 2, "drops were not sent"));
    set_memory(1'b0, 100, 0);
    env.wait_idle(20_000, "drops");
    host_ctl[1].read(region_base(1) + 2);
    env.wait_idle(20_000, "read after drops");
  endtask

  task automatic flush_phase();
    host_item_t item;
    note("flush of host 1 in mid-traffic");
    set_memory(1'b1, 70, 60);
    start_traffic(600, 70);
    env.cycles(300);
    host_ctl[1].random_left = 0;
    host_ctl[1].flush = 1'b1;
    item = '{GX_OP_WRITE, region_base(1) + 5, '1, random_line(), 1'b0, '0, DROP_FLUSHING};
    host_ctl[1].push(item);
    for (int count = 0; count < 4_000 && tb.flush_done[1] !== 1'b1; count++) env.cycles(1);
    void'(expect_true(tb.flush_done[1] === 1'b1, "flush_done not raised"));
    model.check_data_placement("at flush_done", 1);
    env.cycles(200);
    host_ctl[1].flush = 1'b0;
    expect_credits_host(1, 16);
    host_ctl[1].read(region_base(1) + 5);
    env.wait_idle(400_000, "traffic around the flush");
  endtask

  task automatic expect_credits_host(int unsigned host, int unsigned expected);
    env.cycles(40);
    void'(expect_true(
        host_ctl[host].credits == expected,
        $sformatf(
            "host %0d holds %0d credits after flush", host, host_ctl[host].credits)
    ));
  endtask

  task automatic reset_phase();
    note("reset in mid-traffic");
    start_traffic(2_000, 80);
    env.cycles(500);
    for (int host = 0; host < HOSTS; host++) begin
      host_ctl[host].random_left = 0;
      host_ctl[host].items.delete();
    end
    host_ctl[0].reset_probe = 1'b1;
    host_ctl[0].probe = '{GX_OP_READ, 8'd99, region_base(0), '0, '0};
    tb.reset_block(4);
    expect_credits(16, "after reset");
    for (int host = 0; host < HOSTS; host++) host_ctl[host].read(region_base(host) + 9);
    env.wait_idle(20_000, "access after reset");
  endtask

  task automatic run();
    if (!TB_LOOPBACK) begin
      fail("this test runs on the loopback stand-in only");
      tb.finish_test();
    end
    tb.reset_block();
    expect_credits(16, "after reset");
    directed_pairs();
    set_memory(1'b0, 100, 0);
    random_phase("in order, no backpressure", 800);
    set_memory(1'b1, 60, 80);
    for (int host = 0; host < HOSTS; host++) host_ctl[host].withhold_percent = 70;
    random_phase("reordering memory, backpressure and withheld credits", 800);
    for (int host = 0; host < HOSTS; host++) host_ctl[host].withhold_percent = 0;
    withhold_phase();
    error_phase();
    drop_phase();
    flush_phase();
    reset_phase();
    env.settle();
    model.check_data_placement("end of test");
    for (int channel = 0; channel < CHANNELS; channel++) begin
      note($sformatf(
           "%s: %0d reads, %0d writes, %0d error responses, peak %0d/%0d in flight",
           mem[channel].name,
           mem[channel].reads,
           mem[channel].writes,
           mem[channel].error_responses,
           mem[channel].peak_reads,
           mem[channel].peak_writes
           ));
    end
    tb.finish_test();
  endtask

endmodule
