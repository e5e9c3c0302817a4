// Host memory faults in bursts, logged or counted as lost

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_fault_lost;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam int unsigned NEAR_CHANS = TB_NEAR_CHANS;
  localparam int unsigned FAR_CHANS = TB_FAR_CHANS;
  localparam int unsigned CHANNELS = TB_CHANNELS;
  localparam longint unsigned PAGES = 64;

  // Held accesses are released once every one of them is past the far latency and jitter
  localparam int unsigned DUE_MARGIN = 200;
  localparam int unsigned ISSUE_LIMIT = 5_000;

  // FAULT_LOST trails a loss by up to three cycles
  localparam int unsigned LOST_SETTLE = 8;

  // Random phase: pages per host, requests per host, and the hold and free times of the bursts
  localparam longint unsigned RANDOM_PAGES = 8;
  localparam int unsigned RANDOM_REQUESTS = (HOSTS > 2) ? 400 : 1_000;
  localparam int unsigned HOLD_CYCLES = 300;
  localparam int unsigned FREE_CYCLES = 200;
  localparam int unsigned DRAIN_GAP = 150;

  typedef struct {
    int unsigned host;
    int unsigned tag;
    gx_op_e op;
    logic [43:0] address;
  } access_t;

  setup_t setup;

  // Responses with MEM_ERROR, by host
  longint unsigned mem_errors[HOSTS];

  // R and B handshakes of the far channels while recording
  bit recording;
  longint unsigned now;
  longint unsigned r_cycles[CHANNELS][$];
  longint unsigned b_cycles[CHANNELS][$];

  // Faults read from the log and lost-fault counts, since the last clear
  fault_t logged[$];
  longint unsigned lost_total;

  always @(posedge tb.clk) begin
    now++;
    if (tb.rst_n === 1'b1) begin
      for (int host = 0; host < HOSTS; host++) begin
        if (tb.host_rsp_valid[host] === 1'b1 && tb.host_rsp[host].status == GX_STATUS_MEM_ERROR) begin
          mem_errors[host]++;
        end
      end
      if (recording) begin
        for (int channel = NEAR_CHANS; channel < CHANNELS; channel++) begin
          if (tb.axi_rsp[channel].r_valid === 1'b1 && tb.axi_req[channel].r_ready === 1'b1) begin
            r_cycles[channel].push_back(now);
          end
          if (tb.axi_rsp[channel].b_valid === 1'b1 && tb.axi_req[channel].b_ready === 1'b1) begin
            b_cycles[channel].push_back(now);
          end
        end
      end
    end
  end

  function automatic longint unsigned mem_error_total();
    longint unsigned total = 0;
    for (int host = 0; host < HOSTS; host++) total += mem_errors[host];
    return total;
  endfunction

  // Page of a host whose home frame lies on the given far channel
  function automatic longint unsigned page_on(int unsigned host, int unsigned far_index,
                                              longint unsigned first);
    longint unsigned page = first;
    while ((env.pool_page(host, page) % FAR_CHANS) != far_index) page++;
    return page;
  endfunction

  function automatic logic [43:0] axi_address(int unsigned host, hline_t line_addr);
    location_t where;
    void'(model.locate(host, line_addr, where));
    return {where.caddr, 6'd0};
  endfunction

  // Pop every entry of the fault log, without a note per entry
  task automatic drain_log();
    logic [31:0] head;
    logic [31:0] info_low;
    logic [31:0] info_high;
    for (int count = 0; count < 2 * TB_CFG.fault_depth; count++) begin
      env.reg_read(FAULT, head);
      if (!head[VALID_BIT]) return;
      env.reg_read(FAULT_INFO_LO, info_low);
      env.reg_read(FAULT_INFO_HI, info_high);
      logged.push_back('{fault_code_e'(head[3:0]), 32'(head[6:4]), 32'(head[15:8]),
                       {info_high[11:0], info_low}});
    end
  endtask

  task automatic read_lost();
    logic [31:0] data;
    env.reg_read(FAULT_LOST, data);
    lost_total += data[15:0];
  endtask

  // Empty the log and the lost count after the accesses have settled
  task automatic collect();
    logic [31:0] data;
    env.cycles(LOST_SETTLE);
    drain_log();
    read_lost();
    env.reg_read(QUEUE_STATUS, data);
    void'(expect_true(
        data[23:16] == 0,
        $sformatf(
            "fault log still holds %0d entries after it read empty", data[23:16])
    ));
    env.reg_read(FAULT_LOST, data);
    void'(expect_true(
        data[15:0] == 0,
        $sformatf(
            "FAULT_LOST reads %0d right after a read, expected 0 since it clears what it returned",
            data[15:0])
    ));
  endtask

  task automatic start_count();
    logged.delete();
    lost_total = 0;
    for (int host = 0; host < HOSTS; host++) mem_errors[host] = 0;
  endtask

  // Fail every host access on every far channel
  task automatic fail_far_channels();
    for (int channel = NEAR_CHANS; channel < CHANNELS; channel++) begin
      void'(mem[channel].add_error('0, '1, 1'b1, 1'b1));
    end
  endtask

  task automatic clear_far_rules();
    for (int channel = NEAR_CHANS; channel < CHANNELS; channel++) mem[channel].clear_rules();
  endtask

  // Check that every access of a burst left one HOST_MEM fault, in the log or in FAULT_LOST
  task automatic check_burst(string name, access_t accesses[$]);
    int unsigned host_mem = 0;
    int unsigned matched = 0;
    int unsigned others = 0;
    bit used[] = new[accesses.size()];
    longint unsigned expected_errors = accesses.size();
    foreach (logged[index]) begin
      bit found = 1'b0;
      if (logged[index].code != FAULT_HOST_MEM) begin
        others++;
        fail($sformatf(
             "%s: fault %s logged, only HOST_MEM faults expected", name, fault_text(logged[index])
             ));
        continue;
      end
      host_mem++;
      foreach (accesses[access]) begin
        if (!found && !used[access] && logged[index].host == accesses[access].host &&
            logged[index].tag == accesses[access].tag &&
            logged[index].info == accesses[access].address) begin
          used[access] = 1'b1;
          found = 1'b1;
          matched++;
        end
      end
      void'(expect_true(
          found,
          $sformatf(
              "%s: fault %s matches no failed access (host, tag and AXI address) or repeats one",
              name,
              fault_text(
                  logged[index]
              ))
      ));
    end
    note($sformatf(
         "%s: %0d MEM_ERROR responses, %0d HOST_MEM faults logged, FAULT_LOST %0d",
         name,
         mem_error_total(),
         host_mem,
         lost_total
         ));
    void'(expect_true(
        mem_error_total() == expected_errors,
        $sformatf(
            "%s: %0d MEM_ERROR responses, expected one for each of the %0d failed accesses",
            name,
            mem_error_total(),
            expected_errors)
    ));
    void'(expect_true(
        longint'(matched) + lost_total == expected_errors,
        $sformatf(
            "%s: %0d HOST_MEM faults logged and %0d counted in FAULT_LOST for %0d failed host accesses; each fault must be logged or counted as lost (interface specification, Faults and interrupts)",
            name,
            matched,
            lost_total,
            expected_errors)
    ));
    if (lost_total > 0) cover_hit("fault.lost_counted");
    if (host_mem == expected_errors) cover_hit("fault.burst_all_logged");
  endtask

  // Check that the memory gave the held responses back to back, the R and B beats side by side
  function automatic void check_back_to_back(string name, int unsigned reads, int unsigned writes);
    int unsigned read_beats = 0;
    int unsigned write_beats = 0;
    for (int channel = NEAR_CHANS; channel < CHANNELS; channel++) begin
      read_beats += r_cycles[channel].size();
      write_beats += b_cycles[channel].size();
    end
    void'(expect_true(
        read_beats == reads && write_beats == writes,
        $sformatf(
            "%s: %0d R and %0d B beats after the release, expected %0d and %0d",
            name,
            read_beats,
            write_beats,
            reads,
            writes)
    ));
    for (int channel = NEAR_CHANS; channel < CHANNELS; channel++) begin
      bit reads_ok = 1'b1;
      bit writes_ok = 1'b1;
      if (r_cycles[channel].size() + b_cycles[channel].size() > 0) begin
        note($sformatf(
             "%s: channel %0d gave %0d R beats from cycle %0d and %0d B beats from cycle %0d",
             name,
             channel,
             r_cycles[channel].size(),
             r_cycles[channel].size() > 0 ? r_cycles[channel][0] : 0,
             b_cycles[channel].size(),
             b_cycles[channel].size() > 0 ? b_cycles[channel][0] : 0
             ));
      end
      for (int index = 1; index < r_cycles[channel].size(); index++) begin
        if (r_cycles[channel][index] != r_cycles[channel][index-1] + 1) reads_ok = 1'b0;
      end
      for (int index = 1; index < b_cycles[channel].size(); index++) begin
        if (b_cycles[channel][index] != b_cycles[channel][index-1] + 1) writes_ok = 1'b0;
      end
      if (r_cycles[channel].size() > 0 && b_cycles[channel].size() > 0 &&
          r_cycles[channel][0] != b_cycles[channel][0]) begin
        reads_ok = 1'b0;
      end
      void'(expect_true(
          reads_ok && writes_ok,
          $sformatf(
              "%s: channel %0d gave %0d R and %0d B beats not back to back from one cycle",
              name,
              channel,
              r_cycles[channel].size(),
              b_cycles[channel].size())
      ));
    end
  endfunction

  // Hosts below senders each send reads and writes to distinct lines of one far page, whose far
  // channel holds them all and then returns every R and B at once
  task automatic burst(string name, int unsigned senders, int unsigned reads, int unsigned writes);
    access_t accesses[$];
    int holds[CHANNELS];
    int unsigned total = senders * (reads + writes);
    int unsigned seen;
    longint unsigned start;
    note($sformatf(
         "%s: %0d host%s, %0d reads and %0d writes each, held and released together",
         name,
         senders,
         senders > 1 ? "s" : "",
         reads,
         writes
         ));
    start_count();
    fail_far_channels();
    for (int channel = NEAR_CHANS; channel < CHANNELS; channel++) begin
      holds[channel] = mem[channel].add_hold('0, '1, 1'b1, 1'b1);
      r_cycles[channel].delete();
      b_cycles[channel].delete();
    end

    // Queue the requests with tags of their own
    for (int host = 0; host < senders; host++) begin
      longint unsigned page = page_on(host, host % FAR_CHANS, 2);
      for (int index = 0; index < reads + writes; index++) begin
        bit is_read = index < reads;
        hline_t line_addr = host_line(host, page, index);
        int unsigned tag = 16 + index;
        gx_op_e op = is_read ? GX_OP_READ : GX_OP_WRITE;
        mask_t strobe = is_read ? mask_t'(0) : '1;
        line_t data = is_read ? line_t'(0) : random_line();
        model.set_poison(host, line_addr, 1'b1);
        host_ctl[host].push('{op, line_addr, strobe, data, 1'b1, GX_TAG_W'(tag), DROP_NONE});
        accesses.push_back('{host, tag, op, axi_address(host, line_addr)});
      end
    end

    // Wait until the memory holds every access, then let them go
    start = cycle;
    do begin
      env.cycles(1);
      seen = 0;
      for (int channel = NEAR_CHANS; channel < CHANNELS; channel++) begin
        seen += mem[channel].rule_hits(holds[channel]);
      end
    end while (seen < total && cycle - start < ISSUE_LIMIT);
    void'(expect_true(
        seen == total,
        $sformatf(
            "%s: the far channels took %0d of the %0d accesses in %0d cycles",
            name,
            seen,
            total,
            ISSUE_LIMIT)
    ));
    env.cycles(DUE_MARGIN);
    recording = 1'b1;
    for (int channel = NEAR_CHANS; channel < CHANNELS; channel++) begin
      mem[channel].release_hold(holds[channel]);
    end
    note($sformatf("%s: %0d accesses held, released", name, seen));
    env.wait_idle(20_000, name);
    recording = 1'b0;
    clear_far_rules();
    check_back_to_back(name, senders * reads, senders * writes);

    // Read the log and the lost count, then compare with the accesses
    collect();
    check_burst(name, accesses);
    for (int host = 0; host < senders; host++) begin
      longint unsigned page = page_on(host, host % FAR_CHANS, 2);
      for (int index = 0; index < reads + writes; index++) begin
        model.set_poison(host, host_line(host, page, index), 1'b0);
      end
    end
  endtask

  // Hold and release every far channel in turns, so that errors come in bursts
  bit pulsing;
  bit pulse_running;

  task automatic pulse_holds();
    int holds[CHANNELS];
    pulse_running = 1'b1;
    while (pulsing) begin
      for (int channel = NEAR_CHANS; channel < CHANNELS; channel++) begin
        holds[channel] = mem[channel].add_hold('0, '1, 1'b1, 1'b1);
      end
      env.cycles(HOLD_CYCLES);
      for (int channel = NEAR_CHANS; channel < CHANNELS; channel++) begin
        mem[channel].release_hold(holds[channel]);
      end
      env.cycles(FREE_CYCLES);
    end
    pulse_running = 1'b0;
  endtask

  // Read the log out while the traffic runs
  bit draining;
  bit drain_running;

  task automatic drain_during_traffic();
    drain_running = 1'b1;
    while (draining) begin
      drain_log();
      read_lost();
      env.cycles(DRAIN_GAP);
    end
    drain_running = 1'b0;
  endtask

  // Every host reads and writes its pages at random, and every host access fails
  task automatic random_phase();
    bit region_address[logic [43:0]];
    int unsigned region_host[logic [43:0]];
    int unsigned host_mem = 0;
    longint unsigned errors;
    note($sformatf(
         "random phase: %0d hosts, %0d requests each, every host access fails",
         HOSTS,
         RANDOM_REQUESTS
         ));
    start_count();
    fail_far_channels();
    for (int host = 0; host < HOSTS; host++) begin
      for (longint unsigned page = 0; page < RANDOM_PAGES; page++) begin
        for (int line = 0; line < GX_LINES_PER_PAGE; line++) begin
          hline_t line_addr = host_line(host, page, line);
          logic [43:0] address = axi_address(host, line_addr);
          model.set_poison(host, line_addr, 1'b1);
          region_address[address] = 1'b1;
          region_host[address] = host;
        end
      end
      host_ctl[host].region_first.delete();
      host_ctl[host].region_lines.delete();
      host_ctl[host].add_region(host_line(host, 0, 0), RANDOM_PAGES * GX_LINES_PER_PAGE);
      host_ctl[host].start_random(RANDOM_REQUESTS, 60, 50);
    end
    pulsing  = 1'b1;
    draining = 1'b1;
    fork
      pulse_holds();
      drain_during_traffic();
    join_none
    env.wait_idle(400_000, "random traffic");

    // Stop the helpers and wait for their last turn
    pulsing  = 1'b0;
    draining = 1'b0;
    env.cycles(1);
    while (pulse_running || drain_running) env.cycles(1);
    env.wait_idle(20_000, "held accesses");
    clear_far_rules();
    collect();

    // Compare what the log and its lost count hold with the error responses
    errors = mem_error_total();
    foreach (logged[index]) begin
      if (logged[index].code != FAULT_HOST_MEM) begin
        fail($sformatf(
             "random phase: fault %s logged, only HOST_MEM faults expected",
             fault_text(
                 logged[index]
             )
             ));
        continue;
      end
      host_mem++;
      void'(expect_true(
          region_address.exists(
              logged[index].info
          ) && region_host[logged[index].info] == logged[index].host,
          $sformatf(
              "random phase: fault %s names no line of its host's pages", fault_text(logged[index]))
      ));
    end
    note($sformatf(
         "random phase: %0d MEM_ERROR responses, %0d HOST_MEM faults logged, FAULT_LOST %0d in all",
         errors,
         host_mem,
         lost_total
         ));
    void'(expect_true(
        errors == longint'(HOSTS) * RANDOM_REQUESTS,
        $sformatf(
            "random phase: %0d MEM_ERROR responses for %0d requests that all fail",
            errors,
            HOSTS * RANDOM_REQUESTS)
    ));
    void'(expect_true(
        longint'(logged.size()) + lost_total == errors,
        $sformatf(
            "random phase: %0d MEM_ERROR responses, but %0d faults logged and %0d counted in FAULT_LOST; each fault must be logged or counted as lost (interface specification, Faults and interrupts)",
            errors,
            logged.size(),
            lost_total)
    ));
    if (lost_total > 0) cover_hit("fault.lost_counted");
    for (int host = 0; host < HOSTS; host++) begin
      for (longint unsigned page = 0; page < RANDOM_PAGES; page++) begin
        for (int line = 0; line < GX_LINES_PER_PAGE; line++) begin
          model.set_poison(host, host_line(host, page, line), 1'b0);
        end
      end
    end
  endtask

  task automatic run();
    logic [31:0] data;
    env.cycles(1);
    setup = default_setup(HOSTS, PAGES);
    tb.reset_block();
    env.configure(setup);

    // Start from an empty log and a zero lost count
    start_count();
    collect();
    void'(expect_true(
        logged.size() == 0 && lost_total == 0,
        $sformatf(
            "%0d faults logged and %0d lost before the test", logged.size(), lost_total)
    ));

    burst("reads and writes of one host", 1, 8, 8);
    burst("reads of one host", 1, 16, 0);
    burst("writes of one host", 1, 0, 16);
    if (HOSTS > 1) burst("reads and writes of two hosts", 2, 8, 8);
    random_phase();

    // Check that the far pages work again
    for (int host = 0; host < HOSTS; host++) begin
      host_ctl[host].start_random(100, 50, 50);
    end
    env.wait_idle(50_000, "traffic without errors");
    env.reg_read(STATUS, data);
    void'(expect_true(!data[STATUS_FATAL], "host memory errors set STATUS.FATAL"));
    env.check_quiescent("end of test", 1'b0);
    tb.finish_test();
  endtask

endmodule
