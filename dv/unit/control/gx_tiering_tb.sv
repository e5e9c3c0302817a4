// Automatic tiering testbench

module gx_tiering_tb;
  timeunit 1ns; timeprecision 1ps;
  import gx_pkg::*;

  localparam gx_cfg_t CFG = GX_CFG_LARGE;
  localparam int unsigned HOSTS = 8;
  localparam int unsigned CANDIDATES = 64;
  localparam int unsigned PAGES_PER_HOST = 1024;
  localparam int unsigned NEAR_FRAMES_VALUE = 100;
  localparam int unsigned FLIGHT_LIMIT = 16;
  localparam int unsigned PERIOD_LOG2 = 12;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam real HALF_PERIOD = 1.25;

  // A decision reads the elapsed time a few cycles before its request
  // reaches the engine, so qualification is checked against the time this
  // many cycles earlier, the more lenient side.
  localparam longint unsigned DECISION_SLACK = 16;

  // Register offsets, typed in from the register map
  localparam logic [15:0] CTRL = 16'h0004;
  localparam logic [15:0] NEAR_FRAMES = 16'h005C;
  localparam logic [15:0] EPOCH_PERIOD_LOG2 = 16'h0068;
  localparam logic [15:0] POLICY_CTRL = 16'h0078;
  localparam logic [15:0] CMD_PAGE = 16'h0080;
  localparam logic [15:0] CMD_TARGET = 16'h0084;
  localparam logic [15:0] CMD_RESERVE = 16'h0088;
  localparam logic [15:0] CMD_CAP = 16'h008C;
  localparam logic [15:0] CMD_BUDGET = 16'h0090;
  localparam logic [15:0] CMD = 16'h0094;
  localparam logic [15:0] QUEUE_STATUS = 16'h0098;
  localparam logic [15:0] CPL = 16'h009C;
  localparam logic [15:0] HOST_STATUS = 16'h0200;
  localparam logic [15:0] HOST_THRESHOLD = 16'h0300;
  localparam logic [15:0] HIST = 16'h0400;
  localparam logic [15:0] HOST_CONFIG = 16'h1000;
  localparam logic [31:0] PROMOTE = 32'h1;
  localparam logic [31:0] SWAP = 32'h2;
  localparam logic [2:0] OP_PIN = 3'd1;
  localparam logic [2:0] OP_UNPIN = 3'd2;
  localparam logic [2:0] OP_DEMOTE = 3'd3;
  localparam logic [2:0] OP_QUOTA = 3'd4;
  localparam logic [2:0] ST_DONE = 3'd0;

  typedef logic [GX_POOL_PAGE_W-1:0] page_t;

  typedef struct {
    gx_mreq_t request;
    longint unsigned due;
    gx_mdone_status_e status;
    bit held;
  } running_t;

  typedef struct {
    int unsigned host;
    gx_tier_e tier;
    gx_mreq_reason_e reason;
    bit automatic_move;
  } flight_t;

  typedef struct {
    longint unsigned reserve;
    longint unsigned cap;
    longint unsigned budget;
    int unsigned host;
  } quota_t;

  typedef struct {
    int unsigned host;
    page_t page;
    longint unsigned cycle;
  } forget_t;

  typedef struct {
    gx_mreq_t request;
    bit automatic_move;
    bit swap;
    longint unsigned cycle;
  } request_t;

  typedef struct {
    longint unsigned occupancy[HOSTS];
    longint unsigned near[HOSTS];
    longint unsigned far[HOSTS];
  } snapshot_t;

  // Clock, reset and results
  logic clk;
  logic rst_n;
  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // APB
  logic [15:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Unit connections
  gx_regs_t regs;
  logic fatal;
  logic cmd_valid;
  logic cmd_ready;
  gx_cmd_t cmd;
  logic cpl_valid;
  gx_cmd_cpl_t cpl;
  logic init_start;
  logic epoch_advance;
  logic [GX_COUNT_W-1:0] free_near;
  logic [GX_COUNT_W-1:0] host_near_occupancy[CFG.hosts];
  logic [GX_COUNT_W-1:0] host_reservation[CFG.hosts];
  logic [GX_COUNT_W-1:0] host_cap[CFG.hosts];
  logic [15:0] host_budget_left[CFG.hosts];
  logic [4:0] host_threshold[CFG.hosts];
  logic mreq_valid;
  logic mreq_ready;
  gx_mreq_t mreq;
  logic mdone_valid;
  gx_mdone_t mdone;
  logic cand_read_valid;
  logic [GX_HOST_W-1:0] cand_read_host;
  logic [5:0] cand_read_index;
  logic cand_data_valid;
  logic [GX_HOST_W-1:0] cand_data_host;
  logic [5:0] cand_data_index;
  gx_hot_entry_t cand_data;
  logic forget_valid;
  logic [GX_HOST_W-1:0] forget_host;
  logic [GX_POOL_PAGE_W-1:0] forget_page;
  logic [CFG.hosts-1:0][GX_HIST_BINS-1:0][GX_HIST_W-1:0] hist;
  logic [2:0] sample_drops;
  logic [CFG.hosts-1:0] cold_valid;
  gx_cold_entry_t [CFG.hosts-1:0] cold_head;
  logic [CFG.hosts-1:0] cold_take;

  gx_csr #(
      .CFG(CFG),
      .N_FAULT(1),
      .N_FATAL(1)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(3'd0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .regs(regs),
      .fatal(fatal),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd(cmd),
      .cpl_valid(cpl_valid),
      .cpl(cpl),
      .fault_valid(1'b0),
      .fault('0),
      .fault_lost('0),
      .fatal_set(1'b0),
      .init_start(init_start),
      .init_done(1'b0),
      .epoch_current('0),
      .free_near(free_near),
      .free_far('0),
      .dfq_count('0),
      .host_near_occupancy(host_near_occupancy),
      .host_reservation(host_reservation),
      .host_cap(host_cap),
      .host_budget_left(host_budget_left),
      .host_threshold(host_threshold),
      .hist(hist),
      .sample_drops(sample_drops)
  );

  gx_policy #(
      .CFG(CFG)
  ) u_policy (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .fatal(fatal),
      .init_start(init_start),
      .epoch_advance(epoch_advance),
      .free_near(free_near),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd(cmd),
      .cpl_valid(cpl_valid),
      .cpl(cpl),
      .mreq_valid(mreq_valid),
      .mreq_ready(mreq_ready),
      .mreq(mreq),
      .mdone_valid(mdone_valid),
      .mdone(mdone),
      .cand_read_valid(cand_read_valid),
      .cand_read_host(cand_read_host),
      .cand_read_index(cand_read_index),
      .cand_data_valid(cand_data_valid),
      .cand_data_host(cand_data_host),
      .cand_data_index(cand_data_index),
      .cand_data(cand_data),
      .forget_valid(forget_valid),
      .forget_host(forget_host),
      .forget_page(forget_page),
      .hist(hist),
      .cold_valid(cold_valid),
      .cold_head(cold_head),
      .cold_take(cold_take),
      .host_near_occupancy(host_near_occupancy),
      .host_reservation(host_reservation),
      .host_cap(host_cap),
      .host_budget_left(host_budget_left),
      .host_threshold(host_threshold)
  );

  gx_control_tracker #(
      .CFG(CFG)
  ) u_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .epoch_advance(epoch_advance),
      .cand_read_valid(cand_read_valid),
      .cand_read_host(cand_read_host),
      .cand_read_index(cand_read_index),
      .cand_data_valid(cand_data_valid),
      .cand_data_host(cand_data_host),
      .cand_data_index(cand_data_index),
      .cand_data(cand_data),
      .forget_valid(forget_valid),
      .forget_host(forget_host),
      .forget_page(forget_page),
      .hist(hist),
      .sample_drops(sample_drops)
  );

  gx_control_scanner #(
      .CFG(CFG)
  ) u_scanner (
      .clk(clk),
      .rst_n(rst_n),
      .cold_valid(cold_valid),
      .cold_head(cold_head),
      .cold_take(cold_take)
  );

  // Checks and progress
  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [cycle %0d] %s", cycle, what);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // APB driver
  // Inputs change at the falling edge. Only one process uses the bus at a
  // time.
  task automatic apb_transfer(input bit write, input logic [15:0] address, input logic [31:0] data,
                              output logic [31:0] rdata, output bit error);
    @(negedge clk);
    paddr = address;
    pwrite = write;
    pwdata = data;
    pstrb = write ? 4'hF : 4'h0;
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    while (!pready) begin
      @(negedge clk);
    end
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #(HALF_PERIOD / 4);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_register(input logic [15:0] address, input logic [31:0] data);
    logic [31:0] unused;
    bit error;
    apb_transfer(1'b1, address, data, unused, error);
    check(!error, $sformatf("write 0x%04h gets no error", address));
  endtask

  task automatic read_register(input logic [15:0] address, output logic [31:0] data);
    bit error;
    apb_transfer(1'b0, address, '0, data, error);
    check(!error, $sformatf("read 0x%04h gets no error", address));
  endtask

  task automatic expect_register(input logic [15:0] address, input logic [31:0] expected,
                                 input string what);
    logic [31:0] data;
    read_register(address, data);
    check(data == expected, $sformatf(
          "%s: 0x%04h reads 0x%08h, expected 0x%08h", what, address, data, expected));
  endtask

  // Migration engine stand-in
  // Requests are accepted while ready is high and end after their delay with
  // the chosen status, unless held. One end per cycle.
  running_t running[$];
  gx_mdone_t done_queue[$];
  bit engine_ready;
  bit engine_random_ready;
  bit engine_pause;
  bit engine_hold_all;
  bit engine_hold_page[page_t];
  int unsigned engine_delay_min;
  int unsigned engine_delay_max;
  gx_mdone_status_e engine_status;
  bit engine_random_status;

  always @(negedge clk) begin
    mreq_ready <= engine_ready && (!engine_random_ready || $urandom_range(0, 3) != 0);
  end

  function automatic gx_mdone_status_e draw_status();
    int unsigned draw;
    if (!engine_random_status) begin
      return engine_status;
    end
    draw = $urandom_range(0, 99);
    if (draw < 70) begin
      return GX_MDONE_COMMITTED;
    end else if (draw < 80) begin
      return GX_MDONE_IN_PLACE;
    end else if (draw < 90) begin
      return GX_MDONE_ABORTED;
    end
    return GX_MDONE_REFUSED;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running.delete();
    end else if (mreq_valid && mreq_ready) begin
      running_t entry;
      foreach (running[index]) begin
        check(running[index].request.page != mreq.page, $sformatf(
              "one migration per page in flight (page %0d)", mreq.page));
      end
      check(running.size() < FLIGHT_LIMIT, "at most 16 migrations in flight");
      entry.request = mreq;
      entry.due = cycle + longint'($urandom_range(engine_delay_min, engine_delay_max));
      entry.status = draw_status();
      entry.held = engine_hold_all || engine_hold_page.exists(mreq.page);
      running.push_back(entry);
    end
  end

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mdone_valid <= 1'b0;
      mdone <= '0;
      done_queue.delete();
    end else begin
      gx_mdone_t next_done;
      bit have_done;
      have_done = 1'b0;
      next_done = '0;
      if (done_queue.size() > 0) begin
        next_done = done_queue.pop_front();
        have_done = 1'b1;
      end else if (!engine_pause) begin
        int chosen;
        chosen = -1;
        foreach (running[index]) begin
          if (chosen < 0 && !running[index].held && running[index].due <= cycle) begin
            chosen = index;
          end
        end
        if (chosen >= 0) begin
          next_done.status = running[chosen].status;
          next_done.reason = running[chosen].request.reason;
          next_done.host = running[chosen].request.host;
          next_done.page = running[chosen].request.page;
          next_done.dst_tier = running[chosen].request.dst_tier;
          running.delete(chosen);
          have_done = 1'b1;
        end
      end
      mdone_valid <= have_done;
      mdone <= next_done;
    end
  end

  // End a held migration in a chosen cycle
  // The engine shows the end in that cycle, and the block takes it at the
  // next edge.
  task automatic release_page_at(input page_t page, input gx_mdone_status_e status,
                                 input longint unsigned due);
    bit found;
    found = 1'b0;
    engine_hold_page.delete(page);
    foreach (running[index]) begin
      if (!found && running[index].request.page == page) begin
        running[index].held = 1'b0;
        running[index].due = due;
        running[index].status = status;
        found = 1'b1;
      end
    end
    check(found, $sformatf("page %0d has a migration to release", page));
  endtask

  // End a held migration now
  task automatic release_page(input page_t page, input gx_mdone_status_e status);
    release_page_at(page, status, cycle);
  endtask

  task automatic release_all(input gx_mdone_status_e status);
    engine_hold_page.delete();
    engine_hold_all = 1'b0;
    foreach (running[index]) begin
      if (running[index].held) begin
        running[index].held = 1'b0;
        running[index].due = cycle;
        running[index].status = status;
      end
    end
  endtask

  task automatic wait_engine_idle(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while ((running.size() > 0 || mreq_valid || mdone_valid) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(running.size() == 0 && !mreq_valid, "migration engine idle");
    repeat (4) @(posedge clk);
  endtask

  // Reference model
  // Written from the interface specification: per-host occupancy O,
  // reservation R, cap C, budget and moves in flight to near (N) and far (F).
  longint unsigned m_occupancy[HOSTS];
  longint unsigned m_near[HOSTS];
  longint unsigned m_far[HOSTS];
  longint unsigned m_reserve[HOSTS];
  longint unsigned m_cap[HOSTS];
  longint unsigned m_budget[HOSTS];
  longint unsigned m_budget_left[HOSTS];
  int unsigned m_threshold[HOSTS];
  longint unsigned m_finished[HOSTS][GX_HIST_BINS];
  bit m_pinned[page_t];
  flight_t m_flight[page_t];
  int unsigned m_taken[page_t];
  longint unsigned m_promoted[page_t];
  int unsigned m_read_count[page_t];
  int unsigned m_read_host[page_t];
  quota_t m_quota_sent[int unsigned];
  longint unsigned m_epoch_start;
  bit m_enable;
  bit m_promote;
  bit m_swap;
  longint unsigned m_free_recent[$];
  snapshot_t m_history[$];
  bit request_waiting;
  request_t request_shown;

  // Observations
  request_t requests[$];
  forget_t forgets_expected[$];
  forget_t forgets_seen[$];
  longint unsigned completion_cycles[$];
  int unsigned promotions[HOSTS];
  int unsigned cap_demotions[HOSTS];
  int unsigned swap_demotions[HOSTS];
  int unsigned late_reads;
  int unsigned takes_seen[HOSTS];

  function automatic longint signed headroom_of(int unsigned host, longint unsigned free_value);
    longint signed cap_left;
    longint signed pool_left;
    longint signed others;
    others = 0;
    for (int other = 0; other < HOSTS; other++) begin
      if (other != host) begin
        longint signed covered;
        covered = longint'(m_occupancy[other] + m_near[other]);
        if (longint'(m_reserve[other]) > covered) begin
          others += longint'(m_reserve[other]) - covered;
        end
      end
    end
    cap_left  = longint'(m_cap[host]) - longint'(m_occupancy[host] + m_near[host]);
    pool_left = longint'(free_value) - others;
    if (cap_left < pool_left) begin
      return (cap_left > 0) ? cap_left : 0;
    end
    return (pool_left > 0) ? pool_left : 0;
  endfunction

  function automatic longint unsigned free_now();
    return longint'(free_near);
  endfunction

  // The largest free count of the last cycles, for decisions made on an
  // older value
  function automatic longint unsigned free_recent();
    longint unsigned best;
    best = longint'(free_near);
    foreach (m_free_recent[index]) begin
      if (m_free_recent[index] > best) begin
        best = m_free_recent[index];
      end
    end
    return best;
  endfunction

  function automatic bit over_cap(int unsigned host);
    return m_occupancy[host] > m_cap[host] + m_far[host];
  endfunction

  function automatic bit above_reserve(int unsigned host);
    return m_occupancy[host] > m_reserve[host] + m_far[host];
  endfunction

  function automatic bit at_cap(int unsigned host);
    return m_occupancy[host] + m_near[host] >= m_cap[host] + m_far[host];
  endfunction

  // A move that ended in the cycle of a decision is not yet seen by it, so
  // the host may have been at its cap in any of the last few cycles
  function automatic bit swap_allowed(int unsigned host);
    bit at_cap_recently;
    at_cap_recently = at_cap(host);
    foreach (m_history[index]) begin
      at_cap_recently |= m_history[index].occupancy[host] + m_history[index].near[host] >=
          m_cap[host] + m_history[index].far[host];
    end
    return m_swap && at_cap_recently && m_budget_left[host] >= 2 && above_reserve(host);
  endfunction

  // e * 2^P >= 2^T * max(t, 2^(P-4))
  function automatic bit qualifies(longint unsigned count, int unsigned threshold,
                                   longint unsigned elapsed);
    longint unsigned scaled;
    scaled = (elapsed > (64'd1 << (PERIOD_LOG2 - 4))) ? elapsed : (64'd1 << (PERIOD_LOG2 - 4));
    if (threshold >= GX_HIST_BINS) begin
      return 1'b0;
    end
    return (count << PERIOD_LOG2) >= (scaled << threshold);
  endfunction

  function automatic int unsigned threshold_of(int unsigned host, longint unsigned room);
    for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
      if (m_finished[host][bin] <= room) begin
        return bin;
      end
    end
    return GX_HIST_BINS;
  endfunction

  function automatic int unsigned owner_of(page_t page);
    return int'(page) / PAGES_PER_HOST;
  endfunction

  // Check an automatic promotion
  function automatic void check_promotion(gx_mreq_t request);
    int unsigned host;
    longint unsigned elapsed;
    host = 32'(request.host);
    elapsed = cycle - m_epoch_start;
    elapsed = (elapsed > DECISION_SLACK) ? elapsed - DECISION_SLACK : 0;
    check(request.dst_tier == GX_TIER_NEAR, "a promotion goes to near");
    check(m_promote && m_enable, $sformatf(
          "promotion of page %0d only with PROMOTE and ENABLE", request.page));
    check(m_read_count.exists(request.page) && m_read_host[request.page] == host, $sformatf(
          "promoted page %0d was read as a candidate of host %0d", request.page, host));
    if (m_read_count.exists(request.page)) begin
      check(qualifies(longint'(m_read_count[request.page]), m_threshold[host], elapsed), $sformatf(
            "page %0d of host %0d qualifies (count %0d, T %0d, t %0d)",
            request.page,
            host,
            m_read_count[request.page],
            m_threshold[host],
            elapsed
            ));
    end
    check(!m_pinned.exists(request.page), $sformatf("promoted page %0d is not pinned", request.page
          ));
    check(!m_flight.exists(request.page), $sformatf(
          "promoted page %0d is not in flight", request.page));
    check(!m_promoted.exists(request.page) || u_tracker.offered.exists(request.page), $sformatf(
          "page %0d is promoted again after its promotion ended in cycle %0d",
          request.page,
          m_promoted.exists(
              request.page
          ) ? m_promoted[request.page] : 0
          ));
    check(m_budget_left[host] >= 1, $sformatf("host %0d has budget for a promotion", host));
    check(headroom_of(host, free_recent()) >= 1, $sformatf(
          "host %0d has headroom for a promotion (O %0d N %0d C %0d)",
          host,
          m_occupancy[host],
          m_near[host],
          m_cap[host]
          ));
    if (m_budget_left[host] > 0) begin
      m_budget_left[host]--;
    end
    promotions[host]++;
  endfunction

  // Check an automatic demotion, and say whether it was a swap
  function automatic bit check_demotion(gx_mreq_t request);
    int unsigned host;
    bit swap;
    host = m_taken[request.page];
    swap = 1'b0;
    m_taken.delete(request.page);
    check(32'(request.host) == host, $sformatf(
          "demotion of page %0d for host %0d, its own", request.page, host));
    check(request.dst_tier == GX_TIER_FAR, "a demotion goes to far");
    check(m_enable, "demotion only with ENABLE");
    check(above_reserve(host), $sformatf(
          "host %0d stays at or above its reservation (O %0d F %0d R %0d)",
          host,
          m_occupancy[host],
          m_far[host],
          m_reserve[host]
          ));
    check(!m_pinned.exists(request.page), $sformatf("demoted page %0d is not pinned", request.page
          ));
    check(!m_flight.exists(request.page), $sformatf(
          "demoted page %0d is not in flight", request.page));
    if (over_cap(host)) begin
      cap_demotions[host]++;
    end else begin
      swap = 1'b1;
      check(swap_allowed(host), $sformatf(
            "swap of host %0d allowed (SWAP %0d O %0d N %0d F %0d C %0d R %0d budget %0d)",
            host,
            m_swap,
            m_occupancy[host],
            m_near[host],
            m_far[host],
            m_cap[host],
            m_reserve[host],
            m_budget_left[host]
            ));
      if (m_budget_left[host] > 0) begin
        m_budget_left[host]--;
      end
      swap_demotions[host]++;
    end
    return swap;
  endfunction

  // Observe the block's ports
  always @(posedge clk) begin
    if (!rst_n) begin
      request_waiting = 1'b0;
    end else begin
      // Keep the moves of the last cycles
      m_history.push_back('{m_occupancy, m_near, m_far});
      if (m_history.size() > 4) begin
        void'(m_history.pop_front());
      end

      // Remember recent free counts
      m_free_recent.push_back(longint'(free_near));
      if (m_free_recent.size() > 16) begin
        void'(m_free_recent.pop_front());
      end

      // Cold takes
      for (int host = 0; host < HOSTS; host++) begin
        if (cold_take[host]) begin
          takes_seen[host]++;
          check(over_cap(host) || swap_allowed(host), $sformatf(
                "take from host %0d needed (O %0d N %0d F %0d C %0d R %0d)",
                host,
                m_occupancy[host],
                m_near[host],
                m_far[host],
                m_cap[host],
                m_reserve[host]
                ));
          m_taken[cold_head[host].page] = host;
        end
      end

      // Forget events
      if (forget_valid) begin
        forget_t seen;
        seen.host  = 32'(forget_host);
        seen.page  = forget_page;
        seen.cycle = cycle;
        forgets_seen.push_back(seen);
      end

      // Completions of quotas take effect
      if (cpl_valid) begin
        completion_cycles.push_back(cycle);
        if (cpl.op == GX_CMD_QUOTA && cpl.status == GX_CMD_DONE && m_quota_sent.exists(
                32'(cpl.id)
            )) begin
          quota_t quota;
          quota = m_quota_sent[32'(cpl.id)];
          m_reserve[quota.host] = quota.reserve;
          m_cap[quota.host] = quota.cap;
          m_budget[quota.host] = quota.budget;
          m_budget_left[quota.host] = quota.budget;
        end
      end

      // Check a request in the first cycle it is shown, one cycle after its
      // decision, and count it when the engine takes it
      if (mreq_valid && !request_waiting) begin
        request_shown.request = mreq;
        request_shown.swap = 1'b0;
        request_shown.automatic_move = 1'b0;
        if (mreq.reason == GX_MREQ_PROMOTE) begin
          request_shown.automatic_move = 1'b1;
          check_promotion(mreq);
        end else if (mreq.reason == GX_MREQ_DEMOTE && m_taken.exists(mreq.page)) begin
          request_shown.automatic_move = 1'b1;
          request_shown.swap = check_demotion(mreq);
        end
      end
      if (mreq_valid) begin
        check(mreq == request_shown.request, "a request holds until it is taken");
      end

      // Candidate counts as the engine read them
      // A read that returns in the cycle a request is shown came after its
      // decision, so it is taken only after the request has been checked.
      if (cand_data_valid && cand_data.valid) begin
        if (mreq_valid && mreq.reason == GX_MREQ_PROMOTE && mreq.page == cand_data.page &&
            m_read_count.exists(
                cand_data.page
            ) && 32'(cand_data.count) != m_read_count[cand_data.page]) begin
          late_reads++;
        end
        m_read_count[cand_data.page] = 32'(cand_data.count);
        m_read_host[cand_data.page]  = 32'(cand_data_host);
      end
      request_waiting = mreq_valid && !mreq_ready;
      if (mreq_valid && mreq_ready) begin
        request_t seen;
        flight_t  entry;
        seen = request_shown;
        seen.cycle = cycle;
        if (mreq.reason == GX_MREQ_PIN) begin
          m_pinned[mreq.page] = 1'b1;
        end
        requests.push_back(seen);
        entry.host = 32'(mreq.host);
        entry.tier = mreq.dst_tier;
        entry.reason = mreq.reason;
        entry.automatic_move = seen.automatic_move;
        m_flight[mreq.page] = entry;
        if (mreq.dst_tier == GX_TIER_NEAR) begin
          m_near[mreq.host]++;
        end else begin
          m_far[mreq.host]++;
        end
      end

      // Migration ends
      if (mdone_valid) begin
        int unsigned host;
        host = 32'(mdone.host);
        check(m_flight.exists(mdone.page), $sformatf("end of page %0d matches a request", mdone.page
              ));
        m_flight.delete(mdone.page);
        if (mdone.dst_tier == GX_TIER_NEAR) begin
          m_near[host]--;
        end else begin
          m_far[host]--;
        end
        if (mdone.status == GX_MDONE_COMMITTED) begin
          if (mdone.dst_tier == GX_TIER_NEAR) begin
            m_occupancy[host]++;
          end else if (m_occupancy[host] > 0) begin
            m_occupancy[host]--;
          end
        end
        if (mdone.reason == GX_MREQ_PIN &&
            (mdone.status == GX_MDONE_ABORTED || mdone.status == GX_MDONE_REFUSED)) begin
          m_pinned.delete(mdone.page);
        end
        // A page is near after a move to near, until a demotion commits
        if (mdone.dst_tier == GX_TIER_NEAR &&
            (mdone.status == GX_MDONE_COMMITTED || mdone.status == GX_MDONE_IN_PLACE)) begin
          m_promoted[mdone.page] = cycle;
        end
        if (mdone.dst_tier == GX_TIER_FAR && mdone.status == GX_MDONE_COMMITTED) begin
          m_promoted.delete(mdone.page);
        end
        // Every promotion end, and a pin that leaves its page near, forgets it
        if (mdone.reason == GX_MREQ_PROMOTE || (mdone.reason == GX_MREQ_PIN &&
            mdone.dst_tier == GX_TIER_NEAR && (mdone.status == GX_MDONE_COMMITTED ||
            mdone.status == GX_MDONE_IN_PLACE))) begin
          forget_t expected;
          expected.host  = host;
          expected.page  = mdone.page;
          expected.cycle = cycle;
          forgets_expected.push_back(expected);
        end
      end
    end
  end

  // Taken pages that never become a request are dropped
  task automatic forget_drops();
    m_taken.delete();
  endtask

  task automatic reset_model();
    for (int host = 0; host < HOSTS; host++) begin
      m_occupancy[host] = 0;
      m_near[host] = 0;
      m_far[host] = 0;
      m_reserve[host] = 0;
      m_cap[host] = 0;
      m_budget[host] = 0;
      m_budget_left[host] = 0;
      m_threshold[host] = GX_HIST_BINS;
      promotions[host] = 0;
      cap_demotions[host] = 0;
      swap_demotions[host] = 0;
      takes_seen[host] = 0;
      for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
        m_finished[host][bin] = 0;
      end
    end
    m_pinned.delete();
    m_flight.delete();
    m_taken.delete();
    m_promoted.delete();
    m_read_count.delete();
    m_read_host.delete();
    m_quota_sent.delete();
    m_free_recent.delete();
    m_history.delete();
    requests.delete();
    forgets_expected.delete();
    forgets_seen.delete();
    completion_cycles.delete();
    m_epoch_start = cycle;
    m_enable = 1'b0;
    m_promote = 1'b0;
    m_swap = 1'b0;
  endtask

  function automatic void clear_counts();
    for (int host = 0; host < HOSTS; host++) begin
      promotions[host] = 0;
      cap_demotions[host] = 0;
      swap_demotions[host] = 0;
      takes_seen[host] = 0;
    end
    requests.delete();
  endfunction

  // Compare the forget events with the promotion ends
  task automatic check_forgets(input string what);
    int unsigned matched;
    matched = 0;
    repeat (4) @(posedge clk);
    while (forgets_expected.size() > 0 && forgets_seen.size() > 0) begin
      forget_t expected;
      forget_t seen;
      expected = forgets_expected.pop_front();
      seen = forgets_seen.pop_front();
      check(
          seen.host == expected.host && seen.page == expected.page &&
                seen.cycle - expected.cycle <= 2,
          $sformatf(
          "%s: forget of host %0d page %0d after %0d cycles, expected host %0d page %0d",
          what,
          seen.host,
          seen.page,
          seen.cycle - expected.cycle,
          expected.host,
          expected.page
          ));
      matched++;
    end
    check(forgets_expected.size() == 0 && forgets_seen.size() == 0, $sformatf(
          "%s: one forget for each of %0d promotion ends (%0d missing, %0d extra)",
          what,
          matched,
          forgets_expected.size(),
          forgets_seen.size()
          ));
    forgets_expected.delete();
    forgets_seen.delete();
  endtask

  // Command helpers
  int unsigned next_id;

  task automatic push_command(input logic [2:0] op, input page_t page, input gx_tier_e tier,
                              input int unsigned host, input longint unsigned reserve,
                              input longint unsigned cap, input longint unsigned budget,
                              output logic [7:0] id);
    id = 8'(next_id);
    next_id++;
    if (op == OP_QUOTA) begin
      quota_t quota;
      quota.host = host;
      quota.reserve = reserve;
      quota.cap = cap;
      quota.budget = budget;
      m_quota_sent[32'(id)] = quota;
    end
    if (op == OP_UNPIN) begin
      m_pinned.delete(page);
    end
    write_register(CMD_PAGE, 32'(page));
    write_register(CMD_TARGET, {23'd0, tier, 5'd0, 3'(host)});
    write_register(CMD_RESERVE, 32'(reserve));
    write_register(CMD_CAP, 32'(cap));
    write_register(CMD_BUDGET, 32'(budget));
    write_register(CMD, {16'd0, id, 5'd0, op});
  endtask

  task automatic wait_completion(input logic [7:0] id, input logic [2:0] status, input string what);
    logic [31:0] data;
    int unsigned polls;
    polls = 0;
    data  = '0;
    while (!data[31] && polls < 2000) begin
      read_register(CPL, data);
      polls++;
    end
    check(data[31] && data[15:8] == id && data[6:4] == status, $sformatf(
          "%s: completion id %0d status %0d (read 0x%08h)", what, id, status, data));
  endtask

  task automatic run_quota(input int unsigned host, input longint unsigned reserve,
                           input longint unsigned cap, input longint unsigned budget);
    logic [7:0] id;
    push_command(OP_QUOTA, '0, GX_TIER_NEAR, host, reserve, cap, budget, id);
    wait_completion(id, ST_DONE, $sformatf("quota of host %0d", host));
  endtask

  task automatic set_policy(input logic [31:0] value);
    // Enables take effect in the model first and are withdrawn a few cycles
    // after the write, so the model never lags the block toward less
    // permission. A decision made in the cycle the register changes is shown
    // a cycle later.
    if (value[0]) m_promote = 1'b1;
    if (value[1]) m_swap = 1'b1;
    write_register(POLICY_CTRL, value);
    repeat (3) @(posedge clk);
    m_promote = value[0];
    m_swap = value[1];
  endtask

  task automatic set_enable(input bit value);
    if (value) m_enable = 1'b1;
    write_register(CTRL, 32'(value));
    m_enable = value;
  endtask

  // Give every host a histogram that puts its threshold at a chosen bin for
  // its headroom now, or no threshold with 16
  task automatic shape_histogram(input int unsigned host, input int unsigned bin,
                                 input longint unsigned room);
    for (int index = 0; index < GX_HIST_BINS; index++) begin
      longint unsigned value;
      if (index < int'(bin)) begin
        value = room + 1 + longint'(GX_HIST_BINS) - longint'(index);
      end else begin
        value = (room > longint'(index) - longint'(bin)) ? room - (longint'(index) - longint'(bin)) : 0;
      end
      if (value > 64'hFFFF) begin
        value = 64'hFFFF;
      end
      u_tracker.counting[host][index] = 16'(value);
    end
  endtask

  // Advance the epoch with the block quiet, and check every threshold
  task automatic advance_epoch(input string what);
    @(negedge clk);
    for (int host = 0; host < HOSTS; host++) begin
      for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
        m_finished[host][bin] = longint'(u_tracker.counting[host][bin]);
      end
      m_threshold[host]   = threshold_of(host, headroom_of(host, free_now()));
      m_budget_left[host] = m_budget[host];
    end
    u_tracker.hist_delay = $urandom_range(0, 12);
    epoch_advance = 1'b1;
    @(negedge clk);
    epoch_advance = 1'b0;
    m_epoch_start = cycle;
    repeat (HOSTS + 24) @(posedge clk);
    for (int host = 0; host < HOSTS; host++) begin
      expect_register(HOST_THRESHOLD + 16'(16 * host), 32'(m_threshold[host]), $sformatf(
                      "%s: HOST_THRESHOLD[%0d]", what, host));
    end
  endtask

  // Compare the status registers with the model
  task automatic check_status(input string what, input bit budgets);
    for (int host = 0; host < HOSTS; host++) begin
      expect_register(HOST_STATUS + 16'(16 * host), 32'(m_occupancy[host]), $sformatf(
                      "%s: HOST_NEAR_OCCUPANCY[%0d]", what, host));
      if (budgets) begin
        expect_register(HOST_STATUS + 16'(16 * host + 12), 32'(m_budget_left[host]), $sformatf(
                        "%s: HOST_BUDGET_LEFT[%0d]", what, host));
      end
    end
  endtask

  task automatic setup_block();
    for (int host = 0; host < HOSTS; host++) begin
      write_register(HOST_CONFIG + 16'(256 * host), 32'(PAGES_PER_HOST * host));
      write_register(HOST_CONFIG + 16'(256 * host + 4), 32'(PAGES_PER_HOST));
    end
    write_register(NEAR_FRAMES, 32'(NEAR_FRAMES_VALUE));
    write_register(EPOCH_PERIOD_LOG2, 32'(PERIOD_LOG2));
    set_enable(1'b1);
    @(negedge clk);
    free_near = 30'(NEAR_FRAMES_VALUE);
  endtask

  task automatic reset_block();
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    epoch_advance = 1'b0;
    free_near = '0;
    engine_ready = 1'b1;
    engine_random_ready = 1'b0;
    engine_pause = 1'b0;
    engine_hold_all = 1'b0;
    engine_hold_page.delete();
    engine_delay_min = 20;
    engine_delay_max = 20;
    engine_status = GX_MDONE_COMMITTED;
    engine_random_status = 1'b0;
    u_tracker.clear();
    u_scanner.clear();
    for (int host = 0; host < HOSTS; host++) begin
      for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
        u_tracker.counting[host][bin] = '0;
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    reset_model();
    setup_block();
  endtask

  function automatic int unsigned count_requests(gx_mreq_reason_e reason, int unsigned host,
                                                 bit automatic_only);
    int unsigned total;
    total = 0;
    foreach (requests[index]) begin
      if (requests[index].request.reason == reason && 32'(requests[index].request.host) == host &&
          (!automatic_only || requests[index].automatic_move)) begin
        total++;
      end
    end
    return total;
  endfunction

  function automatic int unsigned count_page_requests(page_t page, gx_mreq_reason_e reason);
    int unsigned total;
    total = 0;
    foreach (requests[index]) begin
      if (requests[index].request.page == page && requests[index].request.reason == reason) begin
        total++;
      end
    end
    return total;
  endfunction

  function automatic bit requested(page_t page, gx_mreq_reason_e reason);
    foreach (requests[index]) begin
      if (requests[index].request.page == page && requests[index].request.reason == reason) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int request_position(page_t page, gx_mreq_reason_e reason);
    foreach (requests[index]) begin
      if (requests[index].request.page == page && requests[index].request.reason == reason) begin
        return index;
      end
    end
    return -1;
  endfunction

  // Page k of host h
  function automatic page_t page_of(int unsigned host, int unsigned index);
    return page_t'(PAGES_PER_HOST * host + index);
  endfunction

  // Read completions until the queue is empty
  task automatic drain_completions();
    logic [31:0] data;
    data = 32'h8000_0000;
    while (data[31]) begin
      read_register(CPL, data);
    end
  endtask

  // Wait until a request of a page is seen, or the limit passes
  task automatic wait_request(input page_t page, input gx_mreq_reason_e reason,
                              input int unsigned limit, input string what);
    int unsigned waited;
    waited = 0;
    while (!requested(
        page, reason
    ) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(requested(page, reason), $sformatf("%s: page %0d requested", what, page));
  endtask

  // Pin a far page in place
  task automatic pin_far(input page_t page);
    logic [7:0] id;
    engine_hold_page[page] = 1'b1;
    push_command(OP_PIN, page, GX_TIER_FAR, 0, 0, 0, 0, id);
    wait_request(page, GX_MREQ_PIN, 200, "pin far");
    release_page(page, GX_MDONE_IN_PLACE);
    wait_completion(id, ST_DONE, $sformatf("pin of page %0d", page));
  endtask

  // Promote pages 0 to count - 1 of a host with threshold 0
  task automatic fill_near(input int unsigned host, input int unsigned count);
    int unsigned waited;
    for (int index = 0; index < int'(count); index++) begin
      u_tracker.put(host, index, page_of(host, index), 5000);
    end
    set_policy(PROMOTE);
    waited = 0;
    while (m_occupancy[host] < longint'(count) && waited < 20_000) begin
      @(posedge clk);
      waited++;
    end
    set_policy(0);
    wait_engine_idle(2000);
    check(m_occupancy[host] == longint'(count), $sformatf(
          "host %0d holds %0d near pages (%0d)", host, count, m_occupancy[host]));
  endtask

  function automatic int unsigned total_takes();
    int unsigned total;
    total = 0;
    for (int host = 0; host < HOSTS; host++) begin
      total += takes_seen[host];
    end
    return total;
  endfunction

  // Tests
  task automatic test_thresholds();
    $display("[%0d] test: thresholds from finished histograms and headroom", cycle);
    for (int round = 0; round < 10; round++) begin
      longint unsigned reserve_left;
      longint unsigned free_values  [6];
      reserve_left = longint'(NEAR_FRAMES_VALUE);
      free_values  = '{0, 5, 50, 100, 1000, 64'h3FFF_FFFF};

      // Quotas whose reservations fit
      for (int host = 0; host < HOSTS; host++) begin
        run_quota(host, 0, longint'(NEAR_FRAMES_VALUE), 0);
      end
      for (int host = 0; host < HOSTS; host++) begin
        longint unsigned reserve;
        longint unsigned cap;
        reserve = longint'($urandom_range(0, (reserve_left < 25) ? 32'(reserve_left) : 25));
        reserve_left -= reserve;
        cap = longint'($urandom_range(32'(reserve), NEAR_FRAMES_VALUE));
        run_quota(host, reserve, cap, longint'($urandom_range(0, 9)));
      end
      @(negedge clk);
      free_near = 30'(free_values[$urandom_range(0, 5)]);
      repeat (20) @(posedge clk);

      // Histograms around each host's headroom
      for (int host = 0; host < HOSTS; host++) begin
        longint unsigned room;
        room = headroom_of(host, free_now());
        if ($urandom_range(0, 3) == 0) begin
          for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
            u_tracker.counting[host][bin] = 16'($urandom_range(0, 120));
          end
        end else begin
          shape_histogram(host, $urandom_range(0, GX_HIST_BINS), room);
        end
      end

      // The previous epoch shows until the advance
      for (int step = 0; step < 4; step++) begin
        int unsigned host;
        int unsigned bin;
        host = $urandom_range(0, HOSTS - 1);
        bin  = $urandom_range(0, GX_HIST_BINS - 1);
        expect_register(HIST + 16'(64 * host + 4 * bin), 32'(m_finished[host][bin]), $sformatf(
                        "round %0d: HIST[%0d][%0d] before the advance", round, host, bin));
      end
      advance_epoch($sformatf("round %0d", round));
      for (int host = 0; host < HOSTS; host++) begin
        for (int bin = 0; bin < GX_HIST_BINS; bin += 5) begin
          expect_register(HIST + 16'(64 * host + 4 * bin), 32'(m_finished[host][bin]), $sformatf(
                          "round %0d: HIST[%0d][%0d]", round, host, bin));
        end
      end
    end

    // Headroom at the edge of the 16-bit bins
    $display("[%0d] test: thresholds with headroom around 65,535", cycle);
    write_register(NEAR_FRAMES, 32'd1_000_000);
    @(negedge clk);
    free_near = 30'h3FFF_FFFF;
    run_quota(0, 0, 65_535, 0);
    run_quota(1, 0, 65_534, 0);
    run_quota(2, 0, 900_000, 0);
    run_quota(3, 0, 0, 0);
    for (int host = 0; host < HOSTS; host++) begin
      for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
        u_tracker.counting[host][bin] = 16'hFFFF;
      end
    end
    u_tracker.counting[1][9]  = 16'hFFFE;
    u_tracker.counting[3][15] = 16'h0000;
    advance_epoch("wide headroom");
    check(m_threshold[0] == 0 && m_threshold[1] == 9 && m_threshold[2] == 0 && m_threshold[3] == 15,
          "model thresholds of the wide case are 0, 9, 0 and 15");
    write_register(NEAR_FRAMES, 32'(NEAR_FRAMES_VALUE));
  endtask

  task automatic test_promotions();
    int unsigned qualifying_counts[5];
    page_t pinned;
    page_t held;
    page_t busy;
    $display("[%0d] test: promotions within budget and headroom", cycle);
    run_quota(0, 0, 10, 3);
    run_quota(1, 0, 50, 20);
    run_quota(2, 0, 50, 0);
    run_quota(3, 0, 0, 10);
    run_quota(4, 0, 2, 10);
    run_quota(5, 0, 50, 5);
    run_quota(6, 0, 50, 5);
    run_quota(7, 0, 50, 10);
    for (int host = 0; host < HOSTS; host++) begin
      shape_histogram(host, 8, headroom_of(host, free_now()));
    end
    shape_histogram(5, 16, headroom_of(5, free_now()));
    shape_histogram(6, 0, headroom_of(6, free_now()));
    advance_epoch("promotions");
    check(m_threshold[0] == 8 && m_threshold[5] == 16 && m_threshold[6] == 0,
          "model thresholds are 8, 16 and 0 where shaped");

    // Candidates: at T = 8 a count of 250 or more qualifies until t = 4000
    qualifying_counts = '{300, 1000, 5000, 2000, 400};
    u_tracker.put(0, 0, page_of(0, 100), 300);
    u_tracker.put(0, 5, page_of(0, 105), 1000);
    u_tracker.put(0, 9, page_of(0, 109), 5000);
    u_tracker.put(0, 20, page_of(0, 120), 2000);
    u_tracker.put(0, 63, page_of(0, 163), 400);
    u_tracker.put(0, 33, page_of(0, 133), 10);
    u_tracker.put(0, 40, page_of(0, 140), 15);
    for (int index = 0; index < 8; index++) begin
      u_tracker.put(1, 3 * index, page_of(1, 200 + index), 260 + 100 * index);
    end
    pinned = page_of(1, 500);
    u_tracker.put(1, 50, pinned, 3000);
    for (int index = 0; index < 3; index++) begin
      u_tracker.put(2, index, page_of(2, index), 3000);
      u_tracker.put(3, index, page_of(3, index), 3000);
      u_tracker.put(5, index, page_of(5, index), 60000);
      u_tracker.put(6, 10 + index, page_of(6, index), index + 1);
    end
    u_tracker.put(6, 20, page_of(6, 20), 0);
    for (int index = 0; index < 4; index++) begin
      u_tracker.put(4, 7 * index, page_of(4, index), 3000);
    end
    pin_far(pinned);
    clear_counts();

    set_policy(PROMOTE);
    repeat (2500) @(posedge clk);
    set_policy(0);
    wait_engine_idle(2000);
    check(promotions[0] == 3, $sformatf("host 0 promotes 3 of 5 on its budget (%0d)", promotions[0]
          ));
    check(!requested(page_of(0, 133), GX_MREQ_PROMOTE) && !requested(
          page_of(0, 140), GX_MREQ_PROMOTE), "counts below 16 never qualify");
    check(promotions[1] == 8, $sformatf("host 1 promotes its 8 (%0d)", promotions[1]));
    check(!requested(pinned, GX_MREQ_PROMOTE), "a pinned page is not promoted");
    check(promotions[2] == 0, "host 2 without budget promotes nothing");
    check(promotions[3] == 0, "host 3 without headroom promotes nothing");
    check(promotions[4] == 2, $sformatf("host 4 promotes 2 on its headroom (%0d)", promotions[4]));
    check(promotions[5] == 0, "host 5 with threshold 16 promotes nothing");
    check(promotions[6] == 3, $sformatf(
          "host 6 at threshold 0 promotes counts 1 to 3 (%0d)", promotions[6]));
    check(!requested(page_of(6, 20), GX_MREQ_PROMOTE), "a count of 0 never qualifies");
    check(promotions[7] == 0, "host 7 has no candidates");
    check(total_takes() == 0, "promotions take no cold candidates");
    check_forgets("promotions");
    check_status("promotions", 1'b1);

    // Pages in flight are not promoted again, nor while a demotion runs
    $display("[%0d] test: no promotion of a page in flight", cycle);
    clear_counts();
    held = page_of(7, 10);
    busy = page_of(1, 600);
    engine_hold_page[held] = 1'b1;
    engine_hold_page[busy] = 1'b1;
    begin
      logic [7:0] id;
      push_command(OP_DEMOTE, busy, GX_TIER_FAR, 0, 0, 0, 0, id);
      wait_request(busy, GX_MREQ_DEMOTE, 200, "command demotion");
      u_tracker.put(7, 10, held, 5000);
      u_tracker.put(1, 60, busy, 5000);
      set_policy(PROMOTE);
      repeat (2000) @(posedge clk);
      check(count_requests(GX_MREQ_PROMOTE, 7, 1'b1) == 1, "a held promotion is requested once");
      check(!requested(busy, GX_MREQ_PROMOTE), "no promotion while a demotion of the page runs");
      release_page(busy, GX_MDONE_IN_PLACE);
      wait_completion(id, ST_DONE, "command demotion in place");
      wait_request(busy, GX_MREQ_PROMOTE, 1500, "promotion after the demotion ends");
      release_page(held, GX_MDONE_ABORTED);
      set_policy(0);
      wait_engine_idle(2000);
    end
    check_forgets("in flight");

    // The budget refills at the next epoch
    $display("[%0d] test: budget refilled at the epoch advance", cycle);
    clear_counts();
    for (int host = 0; host < HOSTS; host++) begin
      shape_histogram(host, 8, headroom_of(host, free_now()));
    end
    advance_epoch("refill");
    set_policy(PROMOTE);
    repeat (2000) @(posedge clk);
    set_policy(0);
    wait_engine_idle(2000);
    check(promotions[0] == 2, $sformatf("host 0 promotes its last 2 candidates (%0d)", promotions[0]
          ));
    check(promotions[7] == 0 && u_tracker.find(7, page_of(7, 10)) < 0, $sformatf(
          "the aborted promotion was forgotten and is not promoted again (%0d)", promotions[7]));
    check_forgets("refill");
    check_status("refill", 1'b1);
  endtask

  // The hottest kept candidate of each host goes first
  // With no headroom the walk sees every candidate, so when the cap is raised
  // each host's first promotion must be its highest count, whatever entry
  // holds it.
  task automatic test_hottest_first();
    page_t hottest[2];
    int unsigned best[2];
    int limit;
    $display("[%0d] test: the hottest kept candidate of each host goes first", cycle);
    for (int host = 0; host < 2; host++) begin
      run_quota(host, 0, 60, 60);
    end
    for (int host = 0; host < HOSTS; host++) begin
      shape_histogram(host, 0, headroom_of(host, free_now()));
    end
    advance_epoch("hottest first");
    for (int host = 0; host < 2; host++) begin
      run_quota(host, 0, 0, 60);
      best[host] = 0;
      for (int index = 0; index < 24; index++) begin
        int unsigned count;
        int unsigned entry;
        page_t page;
        count = 100 * (((index * 7 + host * 5) % 24) + 1);
        entry = (index * 37 + host * 11) % CANDIDATES;
        page  = page_of(host, 300 + index);
        u_tracker.put(host, entry, page, count);
        if (count > best[host]) begin
          best[host] = count;
          hottest[host] = page;
        end
      end
    end
    clear_counts();
    set_policy(PROMOTE);
    repeat (2 * CANDIDATES * HOSTS) @(posedge clk);
    check(count_requests(GX_MREQ_PROMOTE, 0, 1'b1) == 0 && count_requests(GX_MREQ_PROMOTE, 1, 1'b1
          ) == 0, "no promotion without headroom");
    for (int host = 0; host < 2; host++) begin
      run_quota(host, 0, 60, 60);
    end
    limit = 2000;
    while ((count_requests(
        GX_MREQ_PROMOTE, 0, 1'b1
    ) == 0 || count_requests(
        GX_MREQ_PROMOTE, 1, 1'b1
    ) == 0) && limit > 0) begin
      @(posedge clk);
      limit--;
    end
    for (int host = 0; host < 2; host++) begin
      int first;
      first = -1;
      foreach (requests[index]) begin
        if (first < 0 && requests[index].request.reason == GX_MREQ_PROMOTE &&
            32'(requests[index].request.host) == host) begin
          first = index;
        end
      end
      check(first >= 0 && requests[first].request.page == hottest[host], $sformatf(
            "host %0d promotes its count of %0d first (page %0d, first request %0d)",
            host,
            best[host],
            hottest[host],
            (first >= 0) ? requests[first].request.page : -1
            ));
    end
    set_policy(0);
    wait_engine_idle(4000);
    check_forgets("hottest first");
  endtask

  task automatic test_elapsed_scaling();
    $display("[%0d] test: qualification scaled to the elapsed part of the epoch", cycle);
    run_quota(6, 0, 90, 60);
    shape_histogram(6, 8, headroom_of(6, free_now()));
    advance_epoch("late");

    // At T = 8 and t from 2000 to 2600: 100 no longer qualifies, 200 does
    u_tracker.put(6, 0, page_of(6, 1), 100);
    u_tracker.put(6, 1, page_of(6, 2), 200);
    u_tracker.put(6, 2, page_of(6, 3), 15);
    u_tracker.put(6, 3, page_of(6, 4), 16);
    while (cycle - m_epoch_start < 2000) begin
      @(posedge clk);
    end
    clear_counts();
    set_policy(PROMOTE);
    while (cycle - m_epoch_start < 2600) begin
      @(posedge clk);
    end
    set_policy(0);
    wait_engine_idle(2000);
    check(requested(page_of(6, 2), GX_MREQ_PROMOTE), "a count of 200 qualifies at t = 2000");
    check(!requested(page_of(6, 1), GX_MREQ_PROMOTE), "a count of 100 does not at t = 2000");
    check(!requested(page_of(6, 3), GX_MREQ_PROMOTE) && !requested(page_of(6, 4), GX_MREQ_PROMOTE),
          "counts of 15 and 16 do not either");

    // Early in the epoch the elapsed time counts as 2^(P-4)
    $display("[%0d] test: qualification floor early in the epoch", cycle);
    u_tracker.clear();
    for (int index = 0; index < CANDIDATES; index++) begin
      u_tracker.put(6, index, page_of(6, 100 + index), (index % 2 == 0) ? 16 : 15);
    end
    shape_histogram(6, 8, headroom_of(6, free_now()));
    clear_counts();
    m_promote = 1'b1;
    @(negedge clk);
    for (int host = 0; host < HOSTS; host++) begin
      for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
        m_finished[host][bin] = longint'(u_tracker.counting[host][bin]);
      end
      m_threshold[host]   = threshold_of(host, headroom_of(host, free_now()));
      m_budget_left[host] = m_budget[host];
    end
    epoch_advance = 1'b1;
    @(negedge clk);
    epoch_advance = 1'b0;
    m_epoch_start = cycle;
    write_register(POLICY_CTRL, PROMOTE);
    repeat (1500) @(posedge clk);
    set_policy(0);
    wait_engine_idle(2000);
    check(promotions[6] > 0, $sformatf(
          "counts of 16 qualify while t <= 256 (%0d promoted)", promotions[6]));
    foreach (requests[index]) begin
      check(requests[index].cycle - m_epoch_start <= 256 + DECISION_SLACK, $sformatf(
            "early promotion of page %0d at t = %0d",
            requests[index].request.page,
            requests[index].cycle - m_epoch_start
            ));
      check((32'(requests[index].request.page) - 32'(page_of(6, 100))) % 2 == 0,
            "only counts of 16 qualify");
    end
    check_forgets("scaling");
  endtask

  task automatic test_swaps();
    page_t pinned;
    $display("[%0d] test: swaps at the cap", cycle);
    run_quota(2, 1, 3, 10);
    shape_histogram(2, 0, headroom_of(2, free_now()));
    advance_epoch("swaps");
    fill_near(2, 3);
    u_tracker.put(2, 10, page_of(2, 10), 1000);
    u_scanner.push(2, page_of(2, 0), 3);
    u_scanner.push(2, page_of(2, 1), 1);
    u_scanner.push(3, page_of(3, 7), 5);
    u_scanner.push(5, page_of(5, 9), 2);
    clear_counts();

    set_policy(PROMOTE);
    repeat (1500) @(posedge clk);
    check(total_takes() == 0 && requests.size() == 0, "no swap without SWAP");

    set_policy(PROMOTE | SWAP);
    wait_request(page_of(2, 10), GX_MREQ_PROMOTE, 4000, "promotion after a swap");
    check(request_position(page_of(2, 0), GX_MREQ_DEMOTE) >= 0 && request_position(
          page_of(2, 0), GX_MREQ_DEMOTE) < request_position(page_of(2, 10), GX_MREQ_PROMOTE),
          "the coldest page is demoted before the promotion");
    check(swap_demotions[2] == 1 && takes_seen[2] == 1, "one swap demotion, one take");
    wait_engine_idle(2000);

    $display("[%0d] test: no swap without budget for both moves", cycle);
    clear_counts();
    run_quota(2, 1, 3, 1);
    u_tracker.put(2, 11, page_of(2, 11), 1000);
    repeat (1500) @(posedge clk);
    check(total_takes() == 0 && requests.size() == 0, "no swap on a budget of 1");

    $display("[%0d] test: no swap below the reservation", cycle);
    run_quota(2, 3, 3, 10);
    repeat (1500) @(posedge clk);
    check(total_takes() == 0 && requests.size() == 0, "no swap at O = R");

    $display("[%0d] test: a pinned cold page is dropped", cycle);
    pinned = page_of(2, 900);
    pin_far(pinned);
    run_quota(2, 2, 3, 10);
    u_scanner.push(2, pinned, 9);
    clear_counts();
    wait_request(page_of(2, 11), GX_MREQ_PROMOTE, 4000, "promotion after the second swap");
    check(!requested(pinned, GX_MREQ_DEMOTE), "the pinned head is not demoted");
    check(requested(page_of(2, 1), GX_MREQ_DEMOTE), "the next head is demoted instead");
    check(takes_seen[2] == 2, $sformatf("two takes for one swap (%0d)", takes_seen[2]));
    check(takes_seen[3] == 0 && takes_seen[5] == 0, "no other host loses a cold page");
    check(u_scanner.lists[3].size() == 1 && u_scanner.lists[5].size() == 1,
          "other hosts keep their lists");
    wait_engine_idle(2000);

    // A swap decided while ENABLE is clear waits for its take, and the cap
    // is raised before the take can happen
    $display("[%0d] test: a waiting swap is dropped when the cap is raised", cycle);
    check(m_occupancy[2] == 3 && m_cap[2] == 3, "host 2 at its cap of 3");
    set_enable(1'b0);
    run_quota(2, 2, 3, 10);
    u_tracker.put(2, 12, page_of(2, 12), 1000);
    u_scanner.push(2, page_of(2, 2), 1);
    clear_counts();
    repeat (1200) @(posedge clk);
    run_quota(2, 2, 5, 10);
    repeat (50) @(posedge clk);
    set_enable(1'b1);
    wait_request(page_of(2, 12), GX_MREQ_PROMOTE, 2000, "promotion on the raised cap");
    check(takes_seen[2] == 0 && swap_demotions[2] == 0, $sformatf(
          "no take for a swap that is no longer needed (%0d takes)", takes_seen[2]));
    set_policy(0);
    wait_engine_idle(2000);
    forget_drops();
    check_forgets("swaps");
    check_status("swaps", 1'b1);
  endtask

  task automatic test_cap_demotions();
    page_t pinned;
    int unsigned earlier;
    $display("[%0d] test: demotions down to a cut cap", cycle);
    run_quota(5, 2, 6, 10);
    shape_histogram(5, 0, headroom_of(5, free_now()));
    advance_epoch("cap");
    fill_near(5, 6);
    pinned = page_of(5, 900);
    pin_far(pinned);
    u_scanner.push(5, pinned, 9);
    for (int index = 0; index < 6; index++) begin
      u_scanner.push(5, page_of(5, index), index + 1);
    end
    u_scanner.push(4, page_of(4, 3), 4);
    clear_counts();
    engine_hold_all = 1'b1;
    run_quota(5, 2, 3, 0);
    repeat (1000) @(posedge clk);
    check(cap_demotions[5] == 3, $sformatf(
          "3 demotions from 6 to a cap of 3 (%0d)", cap_demotions[5]));
    check(takes_seen[5] == 4, $sformatf("the pinned head and 3 more taken (%0d)", takes_seen[5]));
    check(!requested(pinned, GX_MREQ_DEMOTE), "the pinned head is dropped");
    release_all(GX_MDONE_COMMITTED);
    wait_engine_idle(2000);
    repeat (500) @(posedge clk);
    check(cap_demotions[5] == 3 && m_occupancy[5] == 3, "host 5 stops at its cap");

    $display("[%0d] test: an aborted cap demotion is replaced", cycle);
    clear_counts();
    engine_hold_all = 1'b1;
    run_quota(5, 2, 2, 0);
    repeat (300) @(posedge clk);
    check(cap_demotions[5] == 1, $sformatf("one demotion to a cap of 2 (%0d)", cap_demotions[5]));
    release_all(GX_MDONE_ABORTED);
    engine_hold_all = 1'b1;
    repeat (300) @(posedge clk);
    check(cap_demotions[5] == 2, $sformatf("another after the abort (%0d)", cap_demotions[5]));
    release_all(GX_MDONE_COMMITTED);
    wait_engine_idle(2000);
    check(m_occupancy[5] == 2, "host 5 at a cap of 2");

    $display("[%0d] test: a cap demotion waits for a cold candidate", cycle);
    u_scanner.lists[5].delete();
    clear_counts();
    run_quota(5, 0, 1, 0);
    repeat (500) @(posedge clk);
    check(takes_seen[5] == 0 && requests.size() == 0, "no demotion without a candidate");
    earlier = cap_demotions[5];
    u_scanner.push(5, page_of(5, 0), 1);
    repeat (300) @(posedge clk);
    check(cap_demotions[5] == earlier + 1, "the new candidate is demoted");
    wait_engine_idle(2000);
    check(m_occupancy[5] == 1, "host 5 at a cap of 1");
    check(takes_seen[4] == 0 && u_scanner.lists[4].size() == 1, "host 4 keeps its cold page");
    forget_drops();
    check_status("cap", 1'b1);
  endtask

  task automatic test_priority();
    logic [7:0] id;
    longint unsigned last_command;
    int first_automatic;
    $display("[%0d] test: commands go before automatic moves", cycle);
    run_quota(1, 0, 4, 4);
    run_quota(3, 0, 2, 2);
    for (int host = 0; host < HOSTS; host++) begin
      shape_histogram(host, 0, headroom_of(host, free_now()));
    end
    advance_epoch("priority");
    fill_near(1, 4);
    for (int index = 0; index < 3; index++) begin
      u_scanner.push(1, page_of(1, index), 2);
    end

    // Fill the completion queue so that the next commands wait in the queue
    for (int command = 0; command < 8; command++) begin
      push_command(OP_QUOTA, '0, GX_TIER_NEAR, 6, 0, 10, 1, id);
    end
    repeat (100) @(posedge clk);
    // The cut, then unpins of unpinned pages, which change no state
    push_command(OP_QUOTA, '0, GX_TIER_NEAR, 1, 0, 1, 0, id);
    write_register(CMD_PAGE, 32'(page_of(1, 1000)));
    for (int command = 0; command < 7; command++) begin
      write_register(CMD, {16'd0, 8'(next_id), 5'd0, OP_UNPIN});
      next_id++;
    end
    clear_counts();
    completion_cycles.delete();
    for (int command = 0; command < 16; command++) begin
      logic [31:0] data;
      read_register(CPL, data);
    end
    repeat (300) @(posedge clk);
    drain_completions();
    check(completion_cycles.size() == 8, $sformatf(
          "8 queued commands complete (%0d)", completion_cycles.size()));
    last_command = completion_cycles[completion_cycles.size()-1];
    first_automatic = -1;
    foreach (requests[index]) begin
      if (first_automatic < 0 && requests[index].automatic_move) begin
        first_automatic = index;
      end
    end
    check(first_automatic >= 0, "the cap cut demotes");
    if (first_automatic >= 0) begin
      check(requests[first_automatic].cycle >= last_command, $sformatf(
            "first automatic request (reason %0d, page %0d) at %0d, after the last queued command at %0d",
            requests[first_automatic].request.reason,
            requests[first_automatic].request.page,
            requests[first_automatic].cycle,
            last_command
            ));
    end
    wait_engine_idle(2000);

    // Every other host has a qualifying candidate in every entry, so a
    // promotion is ready in every cycle of the take
    $display("[%0d] test: cap demotions go before promotions", cycle);
    fill_near(3, 2);
    for (int host = 4; host < HOSTS; host++) begin
      for (int index = 0; index < CANDIDATES; index++) begin
        u_tracker.put(host, index, page_of(host, index), 5000);
      end
      run_quota(host, 0, 10, 5);
    end
    u_scanner.push(3, page_of(3, 0), 1);
    set_enable(1'b0);
    run_quota(3, 0, 1, 0);
    set_policy(PROMOTE);
    clear_counts();
    repeat (100) @(posedge clk);
    check(requests.size() == 0, "nothing moves while ENABLE is clear");
    set_enable(1'b1);
    repeat (300) @(posedge clk);
    check(count_requests(GX_MREQ_PROMOTE, 7, 1'b1) > 0, "promotions follow the demotion");
    check(
        requests.size() >= 2 && requests[0].request.reason == GX_MREQ_DEMOTE &&
              requests[0].request.host == 3,
        $sformatf(
        "the cap demotion is requested first (reason %0d host %0d)",
        requests[0].request.reason,
        requests[0].request.host
        ));
    set_policy(0);
    wait_engine_idle(2000);
    forget_drops();
    check_forgets("priority");
    check_status("priority", 1'b1);
  endtask

  // A cold page taken while a command decides a move of the same page
  // The page enters the cold list at a sweep of offsets from the write that
  // pushes the command, so that the take meets the command's decision in
  // every stage from the compare to the hold register.
  task automatic test_take_races();
    page_t page;
    $display("[%0d] test: a take racing a command on the same page", cycle);
    run_quota(4, 0, 50, 12);
    shape_histogram(4, 0, headroom_of(4, free_now()));
    advance_epoch("take races");
    fill_near(4, 12);
    run_quota(4, 0, 1, 0);
    engine_hold_all = 1'b1;
    for (int offset = 0; offset < 11; offset++) begin
      logic [ 7:0] id;
      logic [31:0] data;
      page = page_of(4, offset);
      clear_counts();
      id = 8'(next_id);
      next_id++;
      write_register(CMD_PAGE, 32'(page));
      fork
        write_register(CMD, {16'd0, id, 5'd0, OP_DEMOTE});
        begin
          repeat (offset) @(negedge clk);
          u_scanner.push(4, page, 1);
        end
      join
      repeat (200) @(posedge clk);
      check(count_requests(GX_MREQ_DEMOTE, 4, 1'b0) == 1, $sformatf(
            "offset %0d: one demotion of page %0d (%0d requests, %0d takes)",
            offset,
            page,
            count_requests(
                GX_MREQ_DEMOTE, 4, 1'b0
            ),
            takes_seen[4]
            ));
      release_all(GX_MDONE_IN_PLACE);
      engine_hold_all = 1'b1;
      wait_engine_idle(500);
      data = '0;
      while (!data[31]) begin
        read_register(CPL, data);
      end
      check(data[15:8] == id && (data[6:4] == ST_DONE || data[6:4] == 3'd1), $sformatf(
            "offset %0d: the command completes DONE, or BUSY behind the automatic demotion (0x%08h)",
            offset,
            data
            ));
      forget_drops();
    end
    engine_hold_all = 1'b0;
  endtask

  // A move to near ends just before another host decides
  // Host 3 holds back 10 frames of reservation out of 10 free. Its promotion
  // in flight frees one frame for host 1 until it is aborted a few cycles
  // later, so host 1 must not promote on the stale sum. The end comes at
  // varied delays so that host 1's turn in the walk meets the stale window.
  task automatic test_settle();
    $display("[%0d] test: decisions wait for the sums after a migration end", cycle);
    run_quota(3, 10, 20, 16);
    run_quota(1, 0, 50, 64);
    @(negedge clk);
    free_near = 30'd10;
    for (int host = 0; host < HOSTS; host++) begin
      shape_histogram(host, 0, headroom_of(host, free_now()));
    end
    advance_epoch("settle");
    for (int index = 0; index < CANDIDATES; index++) begin
      u_tracker.put(1, index, page_of(1, index), 5000);
    end
    engine_status = GX_MDONE_ABORTED;
    clear_counts();
    set_policy(PROMOTE);
    for (int trial = 0; trial < 14; trial++) begin
      engine_delay_min = 2 + trial % 7;
      engine_delay_max = 2 + trial % 7;
      u_tracker.put(3, trial, page_of(3, trial), 5000);
      wait_request(page_of(3, trial), GX_MREQ_PROMOTE, 2000, $sformatf("trial %0d", trial));
      repeat (40) @(posedge clk);
    end
    set_policy(0);
    wait_engine_idle(500);
    check(promotions[3] == 14, $sformatf("host 3 promotes 14 times (%0d)", promotions[3]));
    check(promotions[1] == 0, $sformatf("host 1 never has headroom (%0d promotions)", promotions[1]
          ));
    engine_delay_min = 20;
    engine_delay_max = 20;
    engine_status = GX_MDONE_COMMITTED;
    check_forgets("settle");
  endtask

  // A candidate read that meets the end of its page's promotion
  // One page of host 7 sits in entry 9 while its promotion is held. The end
  // is timed from the read of entry 8, which the walk makes 8 cycles before
  // that of entry 9, so that the block takes it from four cycles before to
  // two cycles after the read of the page. The sweep repeats for removals
  // that lag the forget by 0 to 2 cycles. The tracker hides the page from
  // every answer after the forget, so only an answer in the cycle of the
  // forget returns it, and the flight table must then still block it.
  task automatic test_forget_window();
    localparam int unsigned HOST = 7;
    localparam int unsigned ENTRY = 9;
    int unsigned trial;
    $display("[%0d] test: candidate reads around the end of a promotion", cycle);
    run_quota(HOST, 0, 64, 40);
    shape_histogram(HOST, 0, headroom_of(HOST, free_now()));
    advance_epoch("forget window");
    clear_counts();
    set_policy(PROMOTE);
    trial = 0;
    for (int lag = 0; lag <= 2; lag++) begin
      u_tracker.forget_lag = lag;
      for (int offset = -(lag + 2); offset <= 2; offset++) begin
        page_t page;
        longint unsigned read_cycle;
        longint unsigned done_cycle;
        int unsigned waited;
        bit stale;
        page = page_of(HOST, 100 + trial);
        trial++;

        // Promote the page and hold its migration
        engine_hold_page[page] = 1'b1;
        u_tracker.put(HOST, ENTRY, page, 5000);
        wait_request(page, GX_MREQ_PROMOTE, 2000, $sformatf("lag %0d offset %0d", lag, offset));

        // Find the read of the entry before, then end the migration
        waited = 0;
        do begin
          @(posedge clk);
          waited++;
        end while (!(cand_read_valid && 32'(cand_read_host) == HOST &&
                     32'(cand_read_index) == ENTRY - 1) && waited < 2000);
        read_cycle = cycle + 8;
        done_cycle = longint'(longint'(read_cycle) + longint'(offset));
        release_page_at(page, GX_MDONE_COMMITTED, done_cycle - 1);

        // Check that the read came as planned, and what it returned
        while (cycle < read_cycle) begin
          @(posedge clk);
        end
        check(cand_read_valid && 32'(cand_read_host) == HOST && 32'(cand_read_index) == ENTRY,
              $sformatf(
              "lag %0d offset %0d: entry %0d read in cycle %0d", lag, offset, ENTRY, read_cycle));
        repeat (2) @(posedge clk);
        stale = longint'(read_cycle) + 2 <= longint'(done_cycle);
        check(cand_data_valid && cand_data.valid == stale && (!stale || cand_data.page == page),
              $sformatf(
              "lag %0d offset %0d: the read %s the page", lag, offset, stale ? "returns" : "misses"
              ));

        // Leave time for a second promotion
        repeat (700) @(posedge clk);
        check(count_page_requests(page, GX_MREQ_PROMOTE) == 1, $sformatf(
              "lag %0d offset %0d: page %0d promoted once (%0d requests)",
              lag,
              offset,
              page,
              count_page_requests(
                  page, GX_MREQ_PROMOTE
              )
              ));
      end
    end
    set_policy(0);
    wait_engine_idle(2000);
    u_tracker.forget_lag = 0;
    check(m_occupancy[HOST] == longint'(trial), $sformatf(
          "host %0d holds the %0d promoted pages (%0d)", HOST, trial, m_occupancy[HOST]));
    check_forgets("forget window");
    check_status("forget window", 1'b1);
  endtask

  // A swap whose kept page is pinned before the demotion is sent
  // With ENABLE clear the swap waits for its take. The pin command is queued
  // first, so once ENABLE is set it is decided ahead of the demotion, and the
  // pinned page can no longer be promoted.
  task automatic test_swap_partner();
    localparam int unsigned HOST = 2;
    page_t kept;
    page_t cold;
    logic [7:0] id;
    longint unsigned budget;
    $display("[%0d] test: a swap whose kept page is pinned", cycle);
    run_quota(HOST, 1, 3, 10);
    shape_histogram(HOST, 0, headroom_of(HOST, free_now()));
    advance_epoch("swap partner");
    fill_near(HOST, 3);
    kept = page_of(HOST, 10);
    cold = page_of(HOST, 0);

    // Let the swap start and wait for its take
    set_enable(1'b0);
    u_tracker.put(HOST, 10, kept, 1000);
    u_scanner.push(HOST, cold, 3);
    clear_counts();
    budget = m_budget_left[HOST];
    set_policy(PROMOTE | SWAP);
    repeat (1200) @(posedge clk);
    check(requests.size() == 0, "nothing requested while ENABLE is clear");

    // Pin the kept page in place ahead of the take
    engine_hold_page[kept] = 1'b1;
    push_command(OP_PIN, kept, GX_TIER_FAR, 0, 0, 0, 0, id);
    set_enable(1'b1);
    wait_request(kept, GX_MREQ_PIN, 400, "pin of the kept page");
    release_page(kept, GX_MDONE_IN_PLACE);
    wait_completion(id, ST_DONE, $sformatf("pin of page %0d", kept));
    repeat (1500) @(posedge clk);
    check(!requested(cold, GX_MREQ_DEMOTE) && swap_demotions[HOST] == 0, $sformatf(
          "no swap demotion once the kept page %0d is pinned (%0d)", kept, swap_demotions[HOST]));
    check(!requested(kept, GX_MREQ_PROMOTE), "the pinned page is not promoted");
    check(m_budget_left[HOST] == budget, $sformatf(
          "host %0d keeps its budget of %0d (%0d)", HOST, budget, m_budget_left[HOST]));
    set_policy(0);
    wait_engine_idle(2000);
    forget_drops();
    check_forgets("swap partner");
    check_status("swap partner", 1'b1);
  endtask

  // A candidate pinned to near, then unpinned in the same epoch
  // The page keeps a high count in the candidates while its pin runs, so the
  // walk reaches it again as soon as promotions are enabled after the unpin.
  task automatic test_pin_unpin();
    localparam int unsigned HOST = 5;
    localparam int unsigned ENTRY = 3;
    page_t page;
    logic [7:0] id;
    $display("[%0d] test: a candidate pinned to near and unpinned", cycle);
    run_quota(HOST, 0, 64, 40);
    shape_histogram(HOST, 0, headroom_of(HOST, free_now()));
    advance_epoch("pin and unpin");
    clear_counts();
    page = page_of(HOST, 300);
    u_tracker.put(HOST, ENTRY, page, 5000);

    // Pin the page to near and commit its move
    engine_hold_page[page] = 1'b1;
    push_command(OP_PIN, page, GX_TIER_NEAR, 0, 0, 0, 0, id);
    wait_request(page, GX_MREQ_PIN, 200, "pin to near");
    release_page(page, GX_MDONE_COMMITTED);
    wait_completion(id, ST_DONE, $sformatf("pin of page %0d to near", page));
    check(!u_tracker.offered.exists(page), $sformatf(
          "page %0d left the candidates when its pin to near ended", page));

    // Lift the pin and let the walk run
    push_command(OP_UNPIN, page, GX_TIER_FAR, 0, 0, 0, 0, id);
    wait_completion(id, ST_DONE, $sformatf("unpin of page %0d", page));
    set_policy(PROMOTE);
    repeat (700) @(posedge clk);
    check(count_page_requests(page, GX_MREQ_PROMOTE) == 0, $sformatf(
          "near page %0d is not promoted after its unpin (%0d requests)",
          page,
          count_page_requests(
              page, GX_MREQ_PROMOTE
          )
          ));
    set_policy(0);
    wait_engine_idle(2000);
    check_forgets("pin and unpin");
    check_status("pin and unpin", 1'b1);
  endtask

  // Random traffic with every request checked by the model
  task automatic random_quotas();
    longint unsigned reserve_left;
    reserve_left = longint'(NEAR_FRAMES_VALUE);
    for (int host = 0; host < HOSTS; host++) begin
      longint unsigned reserve;
      reserve = longint'($urandom_range(0, (reserve_left < 8) ? 32'(reserve_left) : 8));
      reserve_left -= reserve;
      run_quota(host, reserve, longint'($urandom_range(32'(reserve), 30)), longint'($urandom_range(
                0, 12)));
    end
  endtask

  task automatic random_candidates();
    for (int host = 0; host < HOSTS; host++) begin
      for (int index = 0; index < CANDIDATES; index++) begin
        if ($urandom_range(0, 2) == 0) begin
          u_tracker.entries[host][index].valid = 1'b0;
        end else begin
          u_tracker.put(host, index, page_of(host, $urandom_range(0, 127)), $urandom_range(0, 3
                        ) == 0 ? $urandom_range(0, 40) : $urandom_range(0, 6000));
        end
      end
    end
  endtask

  task automatic random_cold();
    for (int host = 0; host < HOSTS; host++) begin
      int unsigned count;
      count = $urandom_range(0, 4);
      for (int entry = 0; entry < int'(count); entry++) begin
        u_scanner.push(host, page_of(host, $urandom_range(0, 127)), $urandom_range(1, 15));
      end
    end
  endtask

  task automatic quiet_block();
    set_policy(0);
    engine_random_ready = 1'b0;
    engine_pause = 1'b1;
    while (mreq_valid) begin
      @(posedge clk);
    end
    repeat (24) @(posedge clk);
    forget_drops();
  endtask

  task automatic random_command();
    logic [7:0] id;
    int unsigned host;
    page_t page;
    int unsigned draw;
    host = $urandom_range(0, HOSTS - 1);
    page = page_of(host, $urandom_range(0, 127));
    draw = $urandom_range(0, 9);
    if (draw < 3) begin
      push_command(OP_PIN, page, gx_tier_e'($urandom_range(0, 1)), 0, 0, 0, 0, id);
    end else if (draw < 6) begin
      push_command(OP_UNPIN, page, GX_TIER_FAR, 0, 0, 0, 0, id);
    end else if (draw < 8) begin
      push_command(OP_DEMOTE, page, GX_TIER_FAR, 0, 0, 0, 0, id);
    end else begin
      longint unsigned reserve;
      reserve = m_reserve[host];
      push_command(OP_QUOTA, '0, GX_TIER_NEAR, host, reserve, longint'($urandom_range(
                   32'(reserve), 30)), longint'($urandom_range(0, 12)), id);
    end
  endtask

  // Cut the cap of the host with the most near pages below its occupancy
  task automatic cut_fullest_cap();
    logic [7:0] id;
    int fullest;
    fullest = -1;
    for (int host = 0; host < HOSTS; host++) begin
      if (m_occupancy[host] > m_reserve[host] + 1 &&
          (fullest < 0 || m_occupancy[host] > m_occupancy[fullest])) begin
        fullest = host;
      end
    end
    if (fullest >= 0) begin
      push_command(OP_QUOTA, '0, GX_TIER_NEAR, fullest, m_reserve[fullest],
                   m_occupancy[fullest] - 2, m_budget[fullest], id);
    end
  endtask

  task automatic test_random();
    int unsigned total_promotions;
    int unsigned total_demotions;
    $display("[%0d] test: random traffic against the model", cycle);
    random_quotas();
    engine_delay_min = 5;
    engine_delay_max = 300;
    engine_random_status = 1'b1;
    total_promotions = 0;
    total_demotions = 0;
    for (int epoch = 0; epoch < 8; epoch++) begin
      quiet_block();
      @(negedge clk);
      free_near = 30'($urandom_range(20, 120));
      repeat (8) @(posedge clk);
      for (int host = 0; host < HOSTS; host++) begin
        if ($urandom_range(0, 1) == 0) begin
          shape_histogram(host, $urandom_range(0, 12), headroom_of(host, free_now()));
        end else begin
          for (int bin = 0; bin < GX_HIST_BINS; bin++) begin
            u_tracker.counting[host][bin] = 16'($urandom_range(0, 40));
          end
        end
      end
      advance_epoch($sformatf("random epoch %0d", epoch));
      random_candidates();
      random_cold();
      engine_pause = 1'b0;
      engine_random_ready = 1'b1;
      set_policy(($urandom_range(0, 4) != 0 ? PROMOTE : 0) | ($urandom_range(0, 1
                 ) != 0 ? SWAP : 0));
      $display("[%0d] random epoch %0d: POLICY_CTRL %0d, free_near %0d", cycle, epoch, {
               m_swap, m_promote}, free_near);
      cut_fullest_cap();
      while (cycle - m_epoch_start < 4500) begin
        logic [31:0] data;
        int unsigned draw;
        draw = $urandom_range(0, 19);
        if (draw == 0) begin
          random_command();
        end else if (draw < 4) begin
          read_register(CPL, data);
        end else if (draw < 6) begin
          // Counts grow, and an entry is sometimes replaced
          int unsigned host;
          int unsigned index;
          host  = $urandom_range(0, HOSTS - 1);
          index = $urandom_range(0, CANDIDATES - 1);
          if (u_tracker.entries[host][index].valid && $urandom_range(0, 3) != 0) begin
            u_tracker.entries[host][index].count += 16'($urandom_range(1, 200));
          end else begin
            u_tracker.put(host, index, page_of(host, $urandom_range(0, 127)), $urandom_range(0, 6000
                          ));
          end
        end else if (draw == 6) begin
          random_cold();
        end
        repeat ($urandom_range(5, 60)) @(posedge clk);
      end
      for (int host = 0; host < HOSTS; host++) begin
        total_promotions += promotions[host];
        total_demotions += cap_demotions[host] + swap_demotions[host];
      end
      clear_counts();
    end

    // Drain and compare
    quiet_block();
    engine_pause = 1'b0;
    wait_engine_idle(20_000);
    for (int poll = 0; poll < 40; poll++) begin
      logic [31:0] data;
      read_register(CPL, data);
    end
    $display("[%0d] random traffic: %0d promotions, %0d automatic demotions", cycle,
             total_promotions, total_demotions);
    $display("[%0d] random traffic: %0d reads of a promoted page changed its count as it was shown",
             cycle, late_reads);
    check(total_promotions > 20, $sformatf("random traffic promotes (%0d)", total_promotions));
    check(total_demotions > 5, $sformatf("random traffic demotes (%0d)", total_demotions));
    check_forgets("random");
    check_status("random", 1'b0);
  endtask

  task automatic test_reset_in_traffic();
    bit quiet;
    $display("[%0d] test: reset in mid-traffic", cycle);
    random_candidates();
    random_cold();
    engine_random_ready = 1'b1;
    set_policy(PROMOTE | SWAP);
    repeat (700) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    quiet = 1'b1;
    repeat (3) begin
      @(negedge clk);
      quiet &= !cand_read_valid && cold_take == '0 && !mreq_valid && !forget_valid;
    end
    check(quiet, "no reads, takes, requests or forgets in reset");
    rst_n = 1'b1;
    running.delete();
    done_queue.delete();
    reset_model();
    for (int host = 0; host < HOSTS; host++) begin
      expect_register(HOST_THRESHOLD + 16'(16 * host), 32'h10, "HOST_THRESHOLD after reset");
    end
    expect_register(POLICY_CTRL, 32'h0, "POLICY_CTRL after reset");
    repeat (200) @(posedge clk);
    check(requests.size() == 0, "no request after reset");
  endtask

  initial begin
    passed  = 0;
    failed  = 0;
    cycle   = 0;
    next_id = 1;
    paddr   = '0;
    pwrite  = 1'b0;
    pwdata  = '0;
    pstrb   = '0;
    psel    = 1'b0;
    penable = 1'b0;
    rst_n   = 1'b1;
    #(HALF_PERIOD / 4);
    rst_n = 1'b0;

    reset_block();
    test_thresholds();
    reset_block();
    test_promotions();
    reset_block();
    test_hottest_first();
    reset_block();
    test_elapsed_scaling();
    reset_block();
    test_swaps();
    reset_block();
    test_cap_demotions();
    reset_block();
    test_priority();
    reset_block();
    test_take_races();
    reset_block();
    test_settle();
    reset_block();
    test_forget_window();
    reset_block();
    test_pin_unpin();
    reset_block();
    test_swap_partner();
    reset_block();
    test_random();
    test_reset_in_traffic();

    check(u_scanner.bad_takes == 0, "every take came while its head was shown");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tiering testbench failed");
    end
    $finish;
  end

endmodule
