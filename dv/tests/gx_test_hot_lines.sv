// Many hosts on few table lines

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_hot_lines;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  // Each host's pool range starts on a table line, so every host has one table line of its own,
  // and two hosts share each bank in the large build
  localparam int unsigned HOSTS = TB_HOSTS;
  localparam longint unsigned RANGE_PAGES = GX_ENTRIES_PER_TLINE;
  localparam longint unsigned TABLE_LINES = HOSTS;

  // Table lines this far apart share a bank, and a set if the set index is taken from the low
  // bits of the line number
  longint unsigned conflict_stride = TB_CFG.banks * TB_CFG.sets;
  localparam int unsigned CONFLICT_LINES = TB_CFG.ways + 2;

  int unsigned rounds = 4;
  int unsigned round_requests = 200;

  // Pages of each host that the traffic and the commands use, and lines of each page
  longint unsigned pages = 6;
  int unsigned lines_per_page = 4;

  // Parts of the stimulus, each of which can be turned off to reduce a failure
  bit use_commands = 1'b1;
  bit use_reuse = 1'b1;
  bit use_flush = 1'b1;
  bit use_evictions = 1'b1;
  bit use_repeats = 1'b1;
  bit use_timing = 1'b1;

  setup_t setup;
  gx_tb_command_book book;
  bit traffic_running;
  bit commands_done;
  bit reuses_done;
  bit flush_busy[GX_MAX_HOSTS];
  longint migrating_page = -1;

  // Statistics
  int unsigned commands_run;
  int unsigned flushes;
  int unsigned reuses_armed;
  int unsigned reuses_missed;

  // Latency of each memory model as the testbench set it
  int unsigned base_latency[TB_CHANNELS];

  // Pins, unpins and demotions of the hot pages, one after another while traffic runs. Half of
  // them move pages of the last host, whose table line its own evictions push out, so that its
  // fills meet copies.
  task automatic command_stream();
    commands_done = 1'b0;
    while (traffic_running) begin
      int unsigned host = $urandom_range(1) ? HOSTS - 1 : $urandom_range(HOSTS - 1);
      longint unsigned page = $urandom_range(pages - 1);
      cmd_op_e op = cmd_op_e'($urandom_range(3, 1));
      gx_tier_e tier = gx_tier_e'($urandom_range(2) == 0);
      migrating_page = longint'(env.pool_page(host, page));
      book.run(op, host, page, tier, setup);
      commands_run++;
      migrating_page = -1;
      env.cycles($urandom_range(60));
    end
    commands_done = 1'b1;
  endtask

  // Host line of one of the few lines of a hot page that the hosts use
  function automatic hline_t hot_line(int unsigned host);
    return host_line(host, $urandom_range(pages - 1), $urandom_range(lines_per_page - 1));
  endfunction

  function automatic mask_t draw_strobe();
    return ($urandom_range(2) == 0) ? random_partial_strobe() : '1;
  endfunction

  // Reads and writes of the hot lines, often several of one line back to back
  function automatic void queue_burst(int unsigned host, int unsigned count);
    int unsigned queued = 0;
    while (queued < count) begin
      hline_t line_addr = hot_line(host);
      int unsigned pattern = $urandom_range(5);
      case (pattern)
        0: host_ctl[host].read(line_addr);
        1: host_ctl[host].write(line_addr, random_line(), draw_strobe());
        2: begin
          host_ctl[host].write(line_addr, random_line(), draw_strobe());
          host_ctl[host].read(line_addr);
        end
        3: begin
          host_ctl[host].read(line_addr);
          host_ctl[host].write(line_addr, random_line(), draw_strobe());
          host_ctl[host].read(line_addr);
        end
        4: begin
          host_ctl[host].write(line_addr, random_line(), draw_strobe());
          host_ctl[host].write(line_addr, random_line(), draw_strobe());
          host_ctl[host].read(line_addr);
        end
        default: begin
          host_ctl[host].write(line_addr, random_line(), draw_strobe());
          host_ctl[host].read(hot_line(host));
          host_ctl[host].read(line_addr);
        end
      endcase
      queued = host_ctl[host].items.size();
    end
  endfunction

  // Host line of the sweep extent whose page has its entry in the given table line
  function automatic hline_t sweep_line(longint unsigned table_line);
    longint unsigned first = setup.extent[HOSTS-1][SWEEP_EXTENT].pool_page;
    longint unsigned index = table_line * GX_ENTRIES_PER_TLINE - first;
    return hline_t'((SWEEP_HPA_PAGE + index) << GX_LINE_W);
  endfunction

  // Reads of table lines that share a bank, and in most of these runs a set, with each host's
  // line. They push hot lines out of the cache now and then, mostly the last host's own, because
  // replacement is aware of the owner. The reads go ahead of the host's queued requests, so that
  // they land in the middle of a burst.
  function automatic void queue_evictions(longint unsigned first_line = 0);
    int unsigned host = HOSTS - 1;
    host_item_t reads[$];
    for (longint unsigned table_line = first_line; table_line < TABLE_LINES; table_line++) begin
      for (int unsigned step = 1; step <= CONFLICT_LINES; step++) begin
        reads.push_back('{GX_OP_READ, sweep_line(table_line + step * conflict_stride), '0, '0, 1'b0,
                        '0, DROP_NONE});
      end
    end
    for (int index = reads.size() - 1; index >= 0; index--)
    host_ctl[host].items.push_front(reads[index]);
  endfunction

  // Table reads of the hot lines seen at the near memory models
  function automatic int unsigned refills();
    int unsigned count = 0;
    for (longint unsigned table_line = 0; table_line < TABLE_LINES; table_line++) begin
      location_t where = model.table_line(table_line);
      if (mem[where.channel].watched.exists(where.caddr))
        count += mem[where.channel].watched[where.caddr];
    end
    return count;
  endfunction

  function automatic string refill_text();
    string text = "";
    for (longint unsigned table_line = 0; table_line < TABLE_LINES; table_line++) begin
      location_t where = model.table_line(table_line);
      text = {
        text, $sformatf("%s%0d", table_line ? " " : "", mem[where.channel].watched[where.caddr])
      };
    end
    return text;
  endfunction

  // Requests sent in the cycle in which the block answers the same tag, on the same line
  task automatic reuse_stream();
    reuses_done = 1'b0;
    while (traffic_running) begin
      int unsigned host = $urandom_range(HOSTS - 1);
      gx_tb_host_ctl ctl = host_ctl[host];
      int tag = -1;
      int unsigned start = $urandom_range(GX_TAGS - 1);
      env.cycles($urandom_range(40, 5));
      if (flush_busy[host] || ctl.reuse_armed || ctl.outstanding == 0) continue;
      for (int step = 0; step < GX_TAGS && tag < 0; step++) begin
        int candidate = (start + step) % GX_TAGS;
        if (ctl.tag_busy[candidate] && model.is_pending(host, candidate)) tag = candidate;
      end
      if (tag < 0) continue;
      begin
        gx_host_req_t request = '0;
        request.tag = GX_TAG_W'(tag);
        request.line_addr = model.pending[host*GX_TAGS+tag].line_addr;
        if (request.line_addr >= hline_t'(SWEEP_HPA_PAGE << GX_LINE_W)) continue;
        if ($urandom_range(1) == 0) begin
          request.op = GX_OP_READ;
        end else begin
          request.op   = GX_OP_WRITE;
          request.data = random_line();
          request.strb = draw_strobe();
        end
        ctl.reuse_on_response(request);
        reuses_armed++;
      end

      // A response that came without a credit for the reuse leaves it armed: send it normally
      while (ctl.reuse_armed && ctl.tag_busy[tag]) env.cycles(1);
      if (ctl.reuse_armed) begin
        ctl.reuse_armed = 1'b0;
        ctl.push('{gx_op_e'(ctl.reuse_request.op), ctl.reuse_request.line_addr,
                 ctl.reuse_request.strb, ctl.reuse_request.data, 1'b0, '0, DROP_NONE});
        reuses_missed++;
      end
    end
    reuses_done = 1'b1;
  endtask

  // Lines of the host whose page has a known frame, compared with memory at flush_done
  function automatic void check_flushed_host(int unsigned host);
    int unsigned checked = 0;
    int unsigned wrong_lines = 0;
    foreach (model.shadow[key]) begin
      shadow_t line = model.shadow[key];
      longint unsigned page;
      location_t where;
      mask_t wrong;
      if (line.host != host || line.known == '0) continue;
      if (!model.translate(host, line.line_addr, page)) continue;
      if (book.moved.exists(page) || longint'(page) == migrating_page) continue;
      void'(model.locate(host, line.line_addr, where));
      wrong = mismatch_bytes(mem[where.channel].read_line(where.caddr), line.data, line.known);
      checked++;
      if (wrong != '0) begin
        wrong_lines++;
        fail($sformatf(
             "host %0d at flush_done: line %h not in channel %0d line %h (bytes %h differ)",
             host,
             line.line_addr,
             where.channel,
             where.caddr,
             wrong
             ));
      end
    end
    if (wrong_lines == 0) begin
      pass($sformatf("host %0d at flush_done: %0d lines of unmoved pages in memory", host, checked
           ));
    end
  endfunction

  // Flush one host in the middle of its burst, then release it
  task automatic flush_one(int unsigned host);
    int unsigned waited = 0;
    flush_busy[host] = 1'b1;
    while (host_ctl[host].reuse_armed) env.cycles(1);
    note($sformatf("host %0d: flush with %0d outstanding", host, host_ctl[host].outstanding));
    host_ctl[host].flush = 1'b1;
    env.cycles(2);
    while (tb.flush_done[host] !== 1'b1 && waited < 40_000) begin
      env.cycles(1);
      waited++;
    end
    if (expect_true(
            tb.flush_done[host] === 1'b1,
            $sformatf(
                "host %0d: flush_done not raised in 40000 cycles", host)
        )) begin
      check_flushed_host(host);
    end
    env.cycles($urandom_range(200));
    host_ctl[host].flush = 1'b0;
    flushes++;
    env.cycles(4);
    flush_busy[host] = 1'b0;
  endtask

  // Memory timing, credits and tag order of one round
  task automatic draw_round(int unsigned round);
    if (!use_timing) return;
    for (int channel = 0; channel < TB_CHANNELS; channel++) begin
      mem[channel].set_timing($urandom_range(1), $urandom_range(16), $urandom_range(60),
                              $urandom_range(100, 50));
      mem[channel].aw_ready_percent = ($urandom_range(2) == 0) ? $urandom_range(60, 10) : 100;
      mem[channel].latency = ($urandom_range(1) == 0) ? base_latency[channel] :
          $urandom_range(base_latency[channel], 4);
    end
    for (int host = 0; host < HOSTS; host++) begin
      host_ctl[host].withhold_percent = ($urandom_range(3) == 0) ? $urandom_range(80) : 0;
      host_ctl[host].rsp_buffer = $urandom_range(32, 4);
      host_ctl[host].reuse_freed_tags = $urandom_range(3) != 0;
    end
  endtask

  task automatic run_round(int unsigned round);
    int unsigned flushed = ($urandom_range(1) == 0) ? $urandom_range(HOSTS - 1) : HOSTS;
    int unsigned refills_before = refills();
    if (!use_flush) flushed = HOSTS;
    draw_round(round);

    // Push the hot lines out while the other hosts are quiet
    if (use_evictions) begin
      queue_evictions();
      env.wait_idle(100_000, $sformatf("round %0d evictions", round));
    end

    // Every host on the hot lines at once, with the last host's line pushed out again and again
    note($sformatf(
         "round %0d: %0d requests a host%s",
         round,
         round_requests,
         flushed < HOSTS ? $sformatf(
             ", host %0d flushed", flushed
         ) : ""
         ));
    for (int host = 0; host < HOSTS; host++) queue_burst(host, round_requests);
    fork
      if (use_evictions) begin
        env.cycles(round_requests / 2);
        queue_evictions();
        repeat (use_repeats ? round_requests / 25 : 0) begin
          env.cycles($urandom_range(300, 60));
          queue_evictions(TABLE_LINES - 1);
        end
      end
      if (flushed < HOSTS) begin
        env.cycles($urandom_range(round_requests, 20));
        flush_one(flushed);
      end
    join
    env.wait_idle(400_000, $sformatf("round %0d traffic", round));
    note($sformatf(
         "round %0d: %0d table reads of the hot lines (%s)",
         round,
         refills() - refills_before,
         refill_text()
         ));
  endtask

  task automatic run();
    void'($value$plusargs("hot_rounds=%d", rounds));
    void'($value$plusargs("hot_requests=%d", round_requests));
    void'($value$plusargs("hot_pages=%d", pages));
    void'($value$plusargs("hot_lines_per_page=%d", lines_per_page));
    void'($value$plusargs("hot_stride=%d", conflict_stride));
    void'($value$plusargs("hot_commands=%d", use_commands));
    void'($value$plusargs("hot_reuse=%d", use_reuse));
    void'($value$plusargs("hot_flush=%d", use_flush));
    void'($value$plusargs("hot_evictions=%d", use_evictions));
    void'($value$plusargs("hot_timing=%d", use_timing));
    void'($value$plusargs("hot_repeats=%d", use_repeats));
    env.cycles(1);
    book = new(pages);
    setup = add_sweep(default_setup(HOSTS, RANGE_PAGES), HOSTS);
    setup.near_frames = 128;
    for (int host = 0; host < HOSTS; host++) begin
      setup.cap[host] = pages / 2;
      setup.weight[host] = $urandom_range(4, 1);
    end
    for (int channel = 0; channel < TB_CHANNELS; channel++)
      base_latency[channel] = mem[channel].latency;
    tb.reset_block();
    env.configure(setup);
    model.preload_pages(0, 0, HOSTS * RANGE_PAGES);
    for (longint unsigned table_line = 0; table_line < TABLE_LINES; table_line++) begin
      location_t where = model.table_line(table_line);
      mem[where.channel].watched[where.caddr] = 0;
    end
    note($sformatf(
         "%0d hosts on %0d pages each, one table line a host, %0d rounds", HOSTS, pages, rounds));

    traffic_running = 1'b1;
    commands_done = !use_commands;
    reuses_done = !use_reuse;
    fork
      if (use_commands) command_stream();
      if (use_reuse) reuse_stream();
    join_none
    for (int round = 0; round < rounds; round++) run_round(round);
    traffic_running = 1'b0;
    wait (commands_done && reuses_done);
    env.wait_idle(400_000, "last requests");

    // A hot line must have been read from the table again after its first fill
    note($sformatf(
         "%0d commands, %0d migrations, %0d flushes, %0d reuses armed (%0d missed, %0d sent)",
         commands_run,
         book.migrations,
         flushes,
         reuses_armed,
         reuses_missed,
         reuses_armed - reuses_missed
         ));
    note($sformatf("table reads of each host's line: %s", refill_text()));
    void'(expect_true(
        !use_evictions || refills() > TABLE_LINES,
        $sformatf(
            "%0d table reads of %0d hot lines, no line was filled again", refills(), TABLE_LINES)
    ));
    void'(expect_true(
        !use_commands || pages < 2 || book.migrations > 0, "no page moved during the rounds"
    ));

    for (int channel = 0; channel < TB_CHANNELS; channel++) begin
      mem[channel].set_timing(0, 4, 0, 100);
      mem[channel].aw_ready_percent = 100;
      mem[channel].latency = base_latency[channel];
    end
    for (int host = 0; host < HOSTS; host++) begin
      host_ctl[host].withhold_percent = 0;
      host_ctl[host].reuse_freed_tags = 1'b0;
    end
    book.learn_moved_pages();
    env.check_quiescent("end of test");
    tb.finish_test();
  endtask

endmodule
