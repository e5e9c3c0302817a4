// Tag reuse and a full tag space

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_tags;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam longint unsigned PAGES = 64;
  localparam int unsigned REUSE_CASES = 16;
  localparam int unsigned SLOW_DELAY = 3_000;
  localparam int unsigned FULL_REQUESTS = 400;
  localparam longint unsigned FULL_PAGES = (FULL_REQUESTS + GX_LINES_PER_PAGE - 1) / GX_LINES_PER_PAGE;

  setup_t setup;
  int unsigned peak[GX_MAX_HOSTS];
  bit watching;

  // Track the most requests each host has had outstanding
  always @(posedge tb.clk) begin
    if (watching) begin
      for (int host = 0; host < HOSTS; host++) begin
        if (host_ctl[host].outstanding > peak[host]) peak[host] = host_ctl[host].outstanding;
      end
    end
  end

  function automatic gx_host_req_t request_of(gx_op_e op, hline_t line_addr, int unsigned tag);
    gx_host_req_t request = '0;
    request.op = op;
    request.tag = GX_TAG_W'(tag);
    request.line_addr = line_addr;
    if (op == GX_OP_WRITE) begin
      request.strb = ($urandom_range(3) == 0) ? random_partial_strobe() : '1;
      request.data = random_line();
    end
    return request;
  endfunction

  // A request with a tag chosen by the test
  function automatic host_item_t with_tag(gx_op_e op, hline_t line_addr, int unsigned tag);
    host_item_t item;
    item.op = op;
    item.line_addr = line_addr;
    item.strb = (op == GX_OP_WRITE) ? '1 : '0;
    item.data = (op == GX_OP_WRITE) ? random_line() : '0;
    item.tag_given = 1'b1;
    item.tag = GX_TAG_W'(tag);
    item.drop = DROP_NONE;
    return item;
  endfunction

  // Send a request, then reuse its tag for another one in the cycle of its response
  task automatic reuse_case(int unsigned index);
    int unsigned host = index % HOSTS;
    int unsigned tag = $urandom_range(GX_TAGS - 1);
    longint unsigned page = $urandom_range(PAGES - 1);
    int unsigned line = $urandom_range(GX_LINES_PER_PAGE - 1);
    hline_t first_line = host_line(host, page, line);
    hline_t second_line = (index % 4 < 2) ? first_line : host_line(host, (page + 1) % PAGES, line);
    gx_op_e first_op = (index % 2 == 0) ? GX_OP_WRITE : GX_OP_READ;
    gx_op_e second_op = (index % 3 == 0) ? GX_OP_WRITE : GX_OP_READ;
    longint unsigned reused = host_ctl[host].reused;
    longint unsigned start = cycle;

    // Wait for the first request to go out before arming the reuse
    host_ctl[host].push(with_tag(first_op, first_line, tag));
    while (!host_ctl[host].tag_busy[tag] && cycle - start < 1_000) env.cycles(1);
    if (!expect_true(host_ctl[host].tag_busy[tag], $sformatf("host %0d: tag %0d never sent",
                                                               host, tag))) begin
      return;
    end
    host_ctl[host].reuse_on_response(request_of(second_op, second_line, tag));
    while (host_ctl[host].reused == reused && cycle - start < 5_000) env.cycles(1);
    void'(expect_true(
        host_ctl[host].reused == reused + 1,
        $sformatf(
            "host %0d: the response of tag %0d did not come within 5000 cycles", host, tag)
    ));
    env.wait_idle(5_000, $sformatf("reuse case %0d", index));
  endtask

  // Requests with a busy tag are dropped, so the fault check below can fail
  task automatic busy_tag_drop(int unsigned host);
    int unsigned tag = 17;
    host_ctl[host].push(with_tag(GX_OP_READ, host_line(host, 3, 9), tag));
    host_ctl[host].push(with_tag(GX_OP_READ, host_line(host, 4, 9), tag));
    env.wait_idle(5_000, "busy-tag drop");
  endtask

  task automatic reuse_in_response_cycle();
    int unsigned drops = 0;
    longint unsigned reused = 0;
    note($sformatf("%0d requests that reuse a tag in the cycle of its response", REUSE_CASES));
    env.faults.delete();
    env.drain_faults();
    env.faults.delete();
    for (int index = 0; index < REUSE_CASES; index++) reuse_case(index);
    for (int host = 0; host < HOSTS; host++) reused += host_ctl[host].reused;
    void'(expect_true(reused == REUSE_CASES, $sformatf(
                      "%0d of %0d reuses sent", reused, REUSE_CASES)));
    busy_tag_drop(0);
    env.drain_faults();
    drops = env.take_faults(FAULT_TAG_BUSY);
    void'(expect_true(drops == 1, $sformatf(
                      "%0d TAG_BUSY faults, 1 expected from the planted busy tag", drops)));
    void'(expect_true(env.faults.size() == 0, $sformatf("%0d other faults", env.faults.size())));
    note($sformatf(
         "%0d reuses accepted and answered, the planted busy tag dropped once", reused));
  endtask

  // Every request to its own line, so that no request waits on an earlier one to its line.
  // Every write_every-th request is a write (0 for reads only, 1 for writes only).
  task automatic start_full(int unsigned host, longint unsigned first_page,
                            int unsigned write_every);
    for (int unsigned index = 0; index < FULL_REQUESTS; index++) begin
      hline_t line_addr = host_line(host, first_page + index / GX_LINES_PER_PAGE,
                                    index % GX_LINES_PER_PAGE);
      if (write_every != 0 && index % write_every == write_every - 1) begin
        host_ctl[host].write(line_addr, random_line());
      end else begin
        host_ctl[host].read(line_addr);
      end
    end
  endtask

  function automatic string mix_name(int unsigned write_every);
    if (write_every == 0) return "reads only";
    if (write_every == 1) return "writes only";
    return $sformatf("one write in %0d", write_every);
  endfunction

  // Slow memory holds every request of one host, so that all 256 tags are outstanding
  task automatic full_tags_slow_memory(int unsigned write_every);
    int unsigned host = 0;
    int rules[TB_CHANNELS];
    longint unsigned delayed = 0;
    location_t first = model.frame_line('{GX_TIER_FAR, env.pool_page(host, 0)}, 0);
    location_t last = model.frame_line('{GX_TIER_FAR, env.pool_page(host, FULL_PAGES)}, 63);
    note($sformatf("host %0d: %0d requests (%s) with memory slowed by %0d cycles", host,
                   FULL_REQUESTS, mix_name(write_every), SLOW_DELAY));

    // Delay both far channels over the pages of the requests
    for (int channel = TB_NEAR_CHANS; channel < TB_CHANNELS; channel++) begin
      rules[channel] = mem[channel].add_delay(
          first.caddr, last.caddr, 1'b1, 1'b1, SLOW_DELAY);
    end
    peak[host] = 0;
    watching = 1'b1;
    start_full(host, 0, write_every);
    env.wait_idle(100_000, "requests against slow memory");
    watching = 1'b0;
    for (int channel = TB_NEAR_CHANS; channel < TB_CHANNELS; channel++) begin
      delayed += mem[channel].rule_hits(rules[channel]);
      mem[channel].clear_rules();
    end
    note($sformatf("host %0d, %s: at most %0d outstanding, %0d delayed accesses", host,
                   mix_name(write_every), peak[host], delayed));
    void'(expect_true(delayed >= FULL_REQUESTS, "delay rule met too few accesses"));
    void'(expect_true(peak[host] == GX_TAGS, $sformatf(
                      "host %0d, %s: only %0d outstanding requests", host,
                      mix_name(write_every), peak[host])));
  endtask

  // Withheld response credits hold every response, while the block takes all 256 requests
  task automatic full_tags_withheld_credits();
    int unsigned host = HOSTS - 1;
    longint unsigned received;
    note($sformatf("host %0d: %0d requests with response credits withheld", host,
                   FULL_REQUESTS));
    peak[host] = 0;
    watching = 1'b1;
    host_ctl[host].withhold_all = 1'b1;
    received = host_ctl[host].received;
    start_full(host, 16, 4);
    for (int count = 0; count < 10_000 && host_ctl[host].outstanding < GX_TAGS; count++) begin
      env.cycles(1);
    end
    env.cycles(2_000);
    note($sformatf(
         "host %0d: %0d outstanding, %0d responses with credits held back, %0d request credits held, %0d requests waiting",
         host, host_ctl[host].outstanding, host_ctl[host].received - received,
         host_ctl[host].credits, host_ctl[host].items.size()));
    void'(expect_true(host_ctl[host].outstanding == GX_TAGS, $sformatf(
                      "host %0d holds %0d outstanding requests with its credits withheld",
                      host, host_ctl[host].outstanding)));
    void'(expect_true(host_ctl[host].received - received <= host_ctl[host].rsp_buffer,
                      $sformatf("%0d responses with at most %0d response credits given",
                                host_ctl[host].received - received, host_ctl[host].rsp_buffer)));
    host_ctl[host].withhold_all = 1'b0;
    env.wait_idle(100_000, "requests after the credits return");
    watching = 1'b0;
    void'(expect_true(peak[host] == GX_TAGS, $sformatf(
                      "host %0d reached only %0d outstanding requests", host, peak[host])));
  endtask

  task automatic run();
    env.cycles(1);
    setup = default_setup(HOSTS, PAGES);
    tb.reset_block();
    env.configure(setup);

    // Warm the table lines of the pages the test uses
    for (int host = 0; host < HOSTS; host++) begin
      for (longint unsigned page = 0; page < PAGES; page += GX_ENTRIES_PER_TLINE) begin
        host_ctl[host].read(host_line(host, page, 0));
      end
    end
    env.wait_idle(20_000, "warm-up");

    reuse_in_response_cycle();
    full_tags_slow_memory(0);
    full_tags_slow_memory(1);
    full_tags_slow_memory(4);
    full_tags_withheld_credits();
    void'(expect_true(covered.exists("host.all_tags_outstanding"),
                      "cover point host.all_tags_outstanding not hit"));
    env.check_quiescent("end of test", 1'b0);
    tb.finish_test();
  endtask

endmodule
