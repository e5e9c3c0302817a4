// Tag reuse after a flush

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_flush_tags;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam longint unsigned PAGES = 32;
  localparam longint unsigned SLOW_PAGE = 5;
  localparam longint unsigned FAST_PAGE = 6;
  localparam longint unsigned OTHER_PAGE = 7;
  localparam int unsigned SLOW_DELAY = 1_500;
  localparam int unsigned TAGS_USED = 48;
  localparam int unsigned LATE_RELEASE = 300;

  typedef struct {
    int unsigned tag;
    gx_op_e op;
    hline_t line_addr;
  } used_t;

  setup_t setup;
  used_t used[GX_MAX_HOSTS][$];
  int unsigned dropped_tag[GX_MAX_HOSTS];
  longint unsigned sent_at_release[GX_MAX_HOSTS];
  longint unsigned received_at_release[GX_MAX_HOSTS];
  longint unsigned done_cycle[GX_MAX_HOSTS];
  longint unsigned first_send_cycle[GX_MAX_HOSTS];
  int unsigned reuse_count[GX_MAX_HOSTS];
  int unsigned case_count;

  // Record the first request a host sends after its release
  always @(posedge tb.clk) begin
    for (int host = 0; host < HOSTS; host++) begin
      if (first_send_cycle[host] == 0 && done_cycle[host] != 0 && tb.host_req_valid[host] === 1'b1 &&
          !host_ctl[host].flush) begin
        first_send_cycle[host] = cycle;
      end
    end
  end

  function automatic host_item_t with_tag(gx_op_e op, hline_t line_addr, int unsigned tag,
                                          drop_kind_e drop = DROP_NONE);
    host_item_t item;
    item.op = op;
    item.line_addr = line_addr;
    item.strb = (op == GX_OP_WRITE) ? (($urandom_range(2) == 0) ? random_partial_strobe() : '1) :
        '0;
    item.data = (op == GX_OP_WRITE) ? random_line() : '0;
    item.tag_given = 1'b1;
    item.tag = GX_TAG_W'(tag);
    item.drop = drop;
    return item;
  endfunction

  // Slow down every access to the slow page of each host
  task automatic slow_pages();
    for (int host = 0; host < HOSTS; host++) begin
      location_t first = model.frame_line('{GX_TIER_FAR, env.pool_page(host, SLOW_PAGE)}, 0);
      location_t last = model.frame_line('{GX_TIER_FAR, env.pool_page(host, SLOW_PAGE)}, 63);
      void'(mem[first.channel].add_delay(first.caddr, last.caddr, 1'b1, 1'b1, SLOW_DELAY));
    end
  endtask

  // Requests with distinct tags, half of them answered at once and the rest held in memory. The
  // block holds 16 response credits, so the last answers wait at the port. Every request has a
  // line of its own, because an access that waits for an earlier one to its line holds up the
  // host's later accesses too.
  task automatic fill_tags(int unsigned host);
    int unsigned tags[$];
    used[host].delete();
    for (int tag = 0; tag < GX_TAGS; tag++) tags.push_back(tag);
    tags.shuffle();
    for (int unsigned index = 0; index < TAGS_USED; index++) begin
      gx_op_e op = (index % 2 == 0) ? GX_OP_WRITE : GX_OP_READ;
      longint unsigned page = (index < TAGS_USED / 2) ? FAST_PAGE : SLOW_PAGE;
      hline_t line_addr = host_line(host, page, index % (TAGS_USED / 2));
      used[host].push_back('{tags[index], op, line_addr});
      host_ctl[host].push(with_tag(op, line_addr, tags[index]));
    end
    dropped_tag[host] = tags[0];
  endtask

  // Flush, release at once or later, and send the same tags again at the first credits
  task automatic flush_host(int unsigned host, bit release_at_once);
    int unsigned waited = 0;
    host_item_t  drop;
    host_ctl[host].flush = 1'b1;
    drop = with_tag(GX_OP_WRITE, host_line(host, OTHER_PAGE, 9), dropped_tag[host], DROP_FLUSHING);
    host_ctl[host].push(drop);
    while (tb.flush_done[host] !== 1'b1 && waited < 20_000) begin
      env.cycles(1);
      waited++;
    end
    if (!expect_true(
            tb.flush_done[host] === 1'b1,
            $sformatf(
                "host %0d: flush_done not raised in 20000 cycles", host)
        )) begin
      return;
    end
    done_cycle[host] = cycle;
    note($sformatf("host %0d: flush_done after %0d cycles", host, waited));
    model.check_data_placement($sformatf("host %0d at flush_done", host), host);

    // Queue the reuses before the release, so that they leave with the first credits
    queue_reuses(host);
    if (!release_at_once) env.cycles(LATE_RELEASE);
    void'(expect_true(
        host_ctl[host].drops.size() == 0,
        $sformatf(
            "host %0d: request during flush never sent", host)
    ));
    sent_at_release[host] = host_ctl[host].sent;
    received_at_release[host] = host_ctl[host].received;
    first_send_cycle[host] = 0;
    host_ctl[host].withhold_all = 1'b0;
    host_ctl[host].flush = 1'b0;
  endtask

  // Every tag of the flush used again, with the other op, half on the same line
  task automatic queue_reuses(int unsigned host);
    used_t order[$] = used[host];
    order.shuffle();
    foreach (order[index]) begin
      gx_op_e op = (order[index].op == GX_OP_WRITE) ? GX_OP_READ : GX_OP_WRITE;
      hline_t line_addr = order[index].line_addr;
      if (index % 4 == 1) line_addr = host_line(host, SLOW_PAGE, TAGS_USED / 2 + index / 4);
      if (index % 4 == 3) line_addr = host_line(host, OTHER_PAGE, 16 + index / 4);
      host_ctl[host].push(with_tag(op, line_addr, order[index].tag));
    end
    reuse_count[host] = order.size();
  endtask

  // Reuse an outstanding tag in the cycle of its response
  task automatic reuse_in_response_cycle(int unsigned host);
    longint unsigned reused = host_ctl[host].reused;
    longint unsigned start = cycle;
    int tag = -1;
    gx_host_req_t request = '0;
    while (host_ctl[host].items.size() > 0 && cycle - start < 10_000) env.cycles(1);
    for (int candidate = 0; candidate < GX_TAGS && tag < 0; candidate++) begin
      if (host_ctl[host].tag_busy[candidate]) tag = candidate;
    end
    if (!expect_true(
            tag >= 0, $sformatf("host %0d: no tag outstanding after the reuses went out", host)
        )) begin
      return;
    end
    request.op = GX_OP_READ;
    request.tag = GX_TAG_W'(tag);
    request.line_addr = host_line(host, FAST_PAGE, 40);
    host_ctl[host].reuse_on_response(request);
    while (host_ctl[host].reused == reused && cycle - start < 10_000) env.cycles(1);
    void'(expect_true(
        host_ctl[host].reused == reused + 1,
        $sformatf(
            "host %0d: tag %0d not reused in the cycle of its response", host, tag)
    ));
    reuse_count[host]++;
  endtask

  // Responses after the release: one for each request sent since, none more
  task automatic check_responses(int unsigned host);
    longint unsigned sent = host_ctl[host].sent - sent_at_release[host];
    longint unsigned received = host_ctl[host].received - received_at_release[host];
    void'(expect_true(
        sent == reuse_count[host],
        $sformatf(
            "host %0d: %0d requests sent after the release, %0d planned",
            host,
            sent,
            reuse_count[host])
    ));
    void'(expect_true(
        received == sent,
        $sformatf(
            "host %0d: %0d responses after the release for %0d requests", host, received, sent)
    ));
    void'(expect_true(
        first_send_cycle[host] > done_cycle[host],
        $sformatf(
            "host %0d: nothing sent after the release", host)
    ));
    note($sformatf(
         "host %0d: first reuse %0d cycles after flush_done, %0d responses",
         host,
         first_send_cycle[host] - done_cycle[host],
         received
         ));
  endtask

  // One FLUSHING fault per flushed host and nothing else, TAG_BUSY above all
  task automatic check_faults(int unsigned hosts[$]);
    env.faults.delete();
    env.drain_faults();
    void'(expect_true(env.take_faults(FAULT_TAG_BUSY) == 0, "TAG_BUSY fault after a flush"));
    foreach (hosts[index]) begin
      int unsigned host = hosts[index];
      void'(expect_true(
          env.take_faults(
              FAULT_FLUSHING, host, longint'(host_line(host, OTHER_PAGE, 9))
          ) == 1,
          $sformatf(
              "host %0d: not one FLUSHING fault", host)
      ));
    end
    void'(expect_true(env.faults.size() == 0, $sformatf("%0d other faults", env.faults.size())));
  endtask

  // Flush the hosts together with their tags outstanding, then reuse every tag
  task automatic flush_case(int unsigned hosts[$], bit release_at_once, bit others_busy);
    string text = "";
    case_count++;
    foreach (hosts[index]) text = {text, $sformatf(" %0d", hosts[index])};
    note($sformatf(
         "case %0d: flush of host%s, release %s",
         case_count,
         text,
         release_at_once ? "at flush_done" : $sformatf(
             "%0d cycles later", LATE_RELEASE
         )
         ));
    env.faults.delete();
    env.drain_faults();
    env.faults.delete();
    if (others_busy) begin
      for (int other = 0; other < HOSTS; other++) begin
        if (!(other inside {hosts})) begin
          host_ctl[other].region_first.delete();
          host_ctl[other].region_lines.delete();
          host_ctl[other].add_region(host_line(other, 8, 0), 8 * GX_LINES_PER_PAGE);
          host_ctl[other].start_random(600, 40, 50);
        end
      end
    end

    // Stop the response credits, so that early responses wait at the port
    foreach (hosts[index]) begin
      host_ctl[hosts[index]].withhold_all = 1'b1;
      fill_tags(hosts[index]);
    end
    foreach (hosts[index]) begin
      automatic int unsigned host = hosts[index];
      longint unsigned start = cycle;
      while (host_ctl[host].items.size() > 0 && cycle - start < 5_000) env.cycles(1);
      void'(expect_true(
          host_ctl[host].items.size() == 0,
          $sformatf(
              "host %0d: requests before the flush not sent", host)
      ));
    end
    env.cycles(200);
    foreach (hosts[index]) begin
      int unsigned host = hosts[index];
      note($sformatf("host %0d: %0d outstanding at the flush", host, host_ctl[host].outstanding));
      void'(expect_true(
          host_ctl[host].outstanding >= TAGS_USED / 2,
          $sformatf(
              "host %0d: only %0d outstanding at the flush", host, host_ctl[host].outstanding)
      ));
    end

    // Flush every host at once
    foreach (hosts[index]) begin
      fork
        automatic int unsigned host = hosts[index];
        flush_host(host, release_at_once);
      join_none
    end
    wait fork;

    // Reuse a tag in the cycle of its response too
    foreach (hosts[index]) begin
      fork
        automatic int unsigned host = hosts[index];
        reuse_in_response_cycle(host);
      join_none
    end
    wait fork;
    env.wait_idle(60_000, $sformatf("case %0d", case_count));
    env.cycles(2_000);
    foreach (hosts[index]) check_responses(hosts[index]);
    check_faults(hosts);
  endtask

  task automatic run();
    int unsigned everyone[$];
    env.cycles(1);
    setup = default_setup(HOSTS, PAGES);
    tb.reset_block();
    env.configure(setup);

    // Writes land when they are answered, so data at flush_done shows completed writes
    for (int channel = 0; channel < TB_CHANNELS; channel++) mem[channel].set_timing(1, 4, 8, 100);
    for (int host = 0; host < HOSTS; host++) begin
      for (longint unsigned page = 0; page < PAGES; page += GX_ENTRIES_PER_TLINE) begin
        host_ctl[host].read(host_line(host, page, 0));
      end
    end
    env.wait_idle(20_000, "warm-up");
    slow_pages();

    for (int host = 0; host < HOSTS; host++) begin
      flush_case('{host}, host % 2 == 0, 1'b1);
      model.check_data_placement($sformatf("after case %0d", case_count), host);
    end
    for (int host = 0; host < HOSTS; host++) everyone.push_back(host);
    flush_case(everyone, 1'b1, 1'b0);
    flush_case(everyone, 1'b0, 1'b0);
    for (int channel = 0; channel < TB_CHANNELS; channel++) mem[channel].clear_rules();
    env.check_quiescent("end of test", 1'b0);
    tb.finish_test();
  endtask

endmodule
