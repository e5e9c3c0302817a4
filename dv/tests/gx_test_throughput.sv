// Translation throughput on remap-cache hits

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_throughput;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam int unsigned CHANNELS = TB_CHANNELS;
  localparam int unsigned NEAR_CHANS = TB_NEAR_CHANS;
  localparam int unsigned BANKS = 4;

  // A host owns 1,024 pool pages, so its table lines start on a multiple of 64 and its table
  // line k sits on bank k for k below 4. Host h streams to table line h mod 4.
  localparam longint unsigned PAGES = 1024;
  localparam int unsigned STREAM_PAGES = 4;
  localparam int unsigned QUEUED = 32;
  localparam int unsigned WARMUP = 2_000;
  localparam int unsigned WINDOW = 10_000;
  localparam logic [3:0] CLASS_QOS = 4'd1;
  localparam int unsigned SHARE = 512;

  // The pins run at the largest share, to keep the set-up short
  localparam int unsigned SETUP_SHARE = 4096;

  // One hit per bank per cycle, less 2% for cycles in which a bank queue runs empty
  localparam real PROMISED_RATE = 4.0;
  localparam real RATE_LIMIT = 3.92;

  bit active;
  bit measuring;
  bit streaming;
  int unsigned feeders_running;

  // Pages of each host, in the order near 0, near 1, far 0, far 1
  longint unsigned stream_pages[HOSTS][$];
  int unsigned owner[longint unsigned];

  // Counts of the window
  longint unsigned reads[CHANNELS];
  longint unsigned writes[CHANNELS];
  longint unsigned class_transfers[CHANNELS];
  longint unsigned ar_waits[CHANNELS];
  longint unsigned aw_waits[CHANNELS];
  longint unsigned in_flight_sum[CHANNELS];
  int unsigned in_flight_peak[CHANNELS];
  longint unsigned host_issued[HOSTS];
  longint unsigned presented[HOSTS];

  // Transactions in flight on each channel, from the first AR or AW on
  int unsigned in_flight[CHANNELS];

  function automatic longint unsigned page_key(int unsigned channel, caddr_t caddr);
    return (longint'(channel) << 40) | longint'(caddr >> GX_LINE_W);
  endfunction

  function automatic void count_issue(int unsigned channel, bit is_write, gx_axi_ax_t ax);
    longint unsigned key = page_key(channel, caddr_t'(ax.addr >> GX_LINE_OFFSET_W));
    in_flight[channel]++;
    if (!measuring) return;
    if (ax.qos == CLASS_QOS) begin
      class_transfers[channel]++;
      return;
    end
    if (is_write) writes[channel]++;
    else reads[channel]++;
    if (owner.exists(key)) host_issued[owner[key]]++;
  endfunction

  // Sample the ports as the block does, at every rising edge
  always @(posedge tb.clk) begin
    if (active && tb.rst_n === 1'b1) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (tb.axi_req[channel].ar_valid === 1'b1) begin
          if (tb.axi_rsp[channel].ar_ready === 1'b1) begin
            count_issue(channel, 1'b0, tb.axi_req[channel].ar);
          end else if (measuring) begin
            ar_waits[channel]++;
          end
        end
        if (tb.axi_req[channel].aw_valid === 1'b1) begin
          if (tb.axi_rsp[channel].aw_ready === 1'b1) begin
            count_issue(channel, 1'b1, tb.axi_req[channel].aw);
          end else if (measuring) begin
            aw_waits[channel]++;
          end
        end
        if (tb.axi_rsp[channel].r_valid === 1'b1 && tb.axi_req[channel].r_ready === 1'b1) begin
          in_flight[channel]--;
        end
        if (tb.axi_rsp[channel].b_valid === 1'b1 && tb.axi_req[channel].b_ready === 1'b1) begin
          in_flight[channel]--;
        end
        if (measuring) begin
          in_flight_sum[channel] += in_flight[channel];
          if (in_flight[channel] > in_flight_peak[channel]) begin
            in_flight_peak[channel] = in_flight[channel];
          end
        end
      end
      if (measuring) begin
        for (int host = 0; host < HOSTS; host++) begin
          if (tb.host_req_valid[host] === 1'b1) presented[host]++;
        end
      end
    end
  end

  // Pin pages of the host's table line until each near channel holds one
  task automatic place_pages(int unsigned host);
    longint unsigned first = (host % BANKS) * GX_ENTRIES_PER_TLINE;
    longint near_page[2] = '{-1, -1};
    cpl_status_e status;
    for (longint unsigned page = first + 2; page < first + 10; page++) begin
      int unsigned channel;
      if (near_page[0] >= 0 && near_page[1] >= 0) break;
      env.command(OP_PIN, env.pool_page(host, page), 0, GX_TIER_NEAR, 0, 0, 0, status);
      if (!expect_true(
              status == CPL_DONE,
              $sformatf(
                  "PIN of host %0d page %0d completed %s", host, page, status.name())
          )) begin
        return;
      end
      env.learn_frame(host, page, GX_TIER_NEAR);
      channel = model.frame_line(model.place_of(env.pool_page(host, page)), 0).channel;
      if (near_page[channel] < 0) near_page[channel] = longint'(page);
    end
    if (!expect_true(
            near_page[0] >= 0 && near_page[1] >= 0,
            $sformatf(
                "host %0d: no near page on both near channels", host)
        )) begin
      return;
    end
    stream_pages[host] = '{near_page[0], near_page[1], first, first + 1};
    for (int index = 0; index < stream_pages[host].size(); index++) begin
      location_t where = model.frame_line(
          model.place_of(env.pool_page(host, stream_pages[host][index])), 0
      );
      owner[page_key(where.channel, where.caddr)] = host;
    end
    note($sformatf("host %0d streams to pages %p", host, stream_pages[host]));
  endtask

  // Keep the host's queue filled: pages in turn, even lines read and odd lines written, so that
  // no two accesses to one line are ever in flight together
  task automatic feed(int unsigned host);
    longint unsigned index = 0;
    feeders_running++;
    while (streaming) begin
      while (host_ctl[host].items.size() < QUEUED) begin
        longint unsigned step = index / STREAM_PAGES;
        hline_t address = host_line(
            host, stream_pages[host][index%STREAM_PAGES], int'(step % GX_LINES_PER_PAGE)
        );
        if (step % 2 == 0) host_ctl[host].read(address);
        else host_ctl[host].write(address, random_line());
        index++;
      end
      env.cycles(1);
    end
    feeders_running--;
  endtask

  function automatic void clear_counts();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      reads[channel] = 0;
      writes[channel] = 0;
      class_transfers[channel] = 0;
      ar_waits[channel] = 0;
      aw_waits[channel] = 0;
      in_flight_sum[channel] = 0;
      in_flight_peak[channel] = 0;
    end
    for (int host = 0; host < HOSTS; host++) begin
      host_issued[host] = 0;
      presented[host]   = 0;
    end
  endfunction

  task automatic report();
    longint unsigned total = 0;
    longint unsigned table_transfers = 0;
    real rate;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      total += reads[channel] + writes[channel];
      table_transfers += class_transfers[channel];
      note($sformatf(
           "channel %0d: %0.3f AR and %0.3f AW per cycle (limit 1 each), %0d class, ready low for %0.1f%% and %0.1f%% of AR and AW offers, %0.1f in flight on average, %0d at most",
           channel,
           real'(reads[channel]) / real'(WINDOW),
           real'(writes[channel]) / real'(WINDOW),
           class_transfers[channel],
           100.0 * real'(ar_waits[channel]) / real'(reads[channel] + ar_waits[channel] + 1),
           100.0 * real'(aw_waits[channel]) / real'(writes[channel] + aw_waits[channel] + 1),
           real'(in_flight_sum[channel]) / real'(WINDOW),
           in_flight_peak[channel]
           ));
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      longint unsigned issued = 0;
      for (int host = bank; host < HOSTS; host += BANKS) issued += host_issued[host];
      note($sformatf(
           "bank %0d: %0.3f translated requests per cycle (limit 1)",
           bank,
           real'(issued) / real'(WINDOW)
           ));
    end
    for (int host = 0; host < HOSTS; host++) begin
      note($sformatf(
           "host %0d: %0.3f requests per cycle issued, a request presented in %0.1f%% of cycles (the others wait for a credit)",
           host,
           real'(host_issued[host]) / real'(WINDOW),
           100.0 * real'(presented[host]) / real'(WINDOW)
           ));
    end
    void'(expect_true(
        table_transfers == 0,
        $sformatf(
            "%0d class transfers in the window, so not every request hit", table_transfers)
    ));
    rate = real'(total) / real'(WINDOW);
    note($sformatf(
         "translation rate %0.3f requests per cycle over %0d cycles, promised %0.1f, check at least %0.2f",
         rate,
         WINDOW,
         PROMISED_RATE,
         RATE_LIMIT
         ));
    void'(expect_true(
        rate >= RATE_LIMIT,
        $sformatf(
            "translation rate %0.3f per cycle, below %0.2f", rate, RATE_LIMIT)
    ));
  endtask

  task automatic run();
    setup_t setup;
    active = 1'b1;
    env.cycles(1);
    if (!expect_true(
            HOSTS == 8 && NEAR_CHANS == 2, "the throughput test needs the large build"
        )) begin
      tb.finish_test();
      return;
    end
    setup = default_setup(HOSTS, PAGES);
    setup.class_share = SETUP_SHARE;
    tb.reset_block();
    env.configure(setup);

    // Place the pages and warm their table lines
    for (int host = 0; host < HOSTS; host++) begin
      place_pages(host);
      if (stream_pages[host].size() != STREAM_PAGES) begin
        tb.finish_test();
        return;
      end
    end
    env.reg_write(CLASS_SHARE, SHARE);
    for (int host = 0; host < HOSTS; host++) begin
      for (int index = 0; index < STREAM_PAGES; index++) begin
        host_ctl[host].read(host_line(host, stream_pages[host][index], 0));
      end
    end
    env.wait_idle(20_000, "warm-up reads");
    env.settle();

    // Stream at full rate and measure after the queues fill
    note("streams start");
    streaming = 1'b1;
    for (int host = 0; host < HOSTS; host++) begin
      fork
        automatic int unsigned stream_host = host;
        feed(stream_host);
      join_none
    end
    env.cycles(WARMUP);
    clear_counts();
    measuring = 1'b1;
    env.cycles(WINDOW);
    measuring = 1'b0;
    streaming = 1'b0;
    wait (feeders_running == 0);
    env.wait_idle(100_000, "drain");
    report();
    env.check_quiescent("end of test", 1'b0);
    tb.finish_test();
  endtask

endmodule
