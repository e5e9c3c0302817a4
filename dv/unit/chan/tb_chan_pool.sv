// Channel copies on shared pool trackers

module tb_chan_pool;
  import gx_pkg::*;
  import tb_chan_pkg::*;

  localparam bit DUT_NEAR = 1'b0;
  localparam int DUT_CHAN = 2;
  localparam logic [63:0] MEMORY_SEED = 64'h5eed_0002;

  `include "tb_chan_harness.svh"

  localparam int COPY = CFG.copy_trackers;
  localparam int TRACKERS = CFG.trackers;
  localparam int RUN_CYCLES = 6000;
  localparam int SHORT_CYCLES = 2000;
  localparam int DRAIN_LIMIT = 20000;
  localparam int UNLIMITED = -1;

  // Memory slow enough that the address port can fill every reservation
  initial set_memory(400, 450, 4, 100);

  // Run state
  int failures;
  int cycle;
  logic hosts_on;
  logic copies_on;
  int credit[QUEUES];
  int next_tag[HOSTS];
  int next_page[HOSTS];
  int host_used[HOSTS];
  int host_peak[HOSTS];
  int host_done[HOSTS];
  int host_expected[HOSTS];
  int host_done_before[HOSTS];
  logic host_active[HOSTS];
  int host_budget[HOSTS];
  logic lending;
  logic tag_busy[HOSTS][256];
  int token_line;
  int write_line;
  logic [9:0] token_source[QUEUES];
  int copies_on_pool;
  int copies_total;
  int copies_peak;
  int pool_copies_peak;
  int copy_reads_done;
  int copy_writes_done;
  logic read_expected[1024];
  logic write_expected[1024];
  caddr_t read_address[1024];
  logic id_busy[TRACKERS];
  logic id_copy[TRACKERS];

  int unsigned checks;

  task automatic fail(string text);
    failures++;
    $display("%0t ERROR %s", $time, text);
  endtask

  // Copy read and write lines, away from the host region
  function automatic caddr_t copy_read_line(int unsigned index);
    return class_line(index);
  endfunction

  function automatic caddr_t copy_write_line(int unsigned index);
    return dest_line(0, 7, 0) + caddr_t'(index);
  endfunction

  // Cycle count
  always @(posedge clk) cycle <= cycle + 1;

  // Slot view, every slot owned by host slot % HOSTS
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_view[s] = '0;
      slot_view[s].host = GX_HOST_W'(s % HOSTS);
    end
  end

  // Egress and write data are always ready
  assign cpl_ready = '1;
  assign wdb_read_grant = '0;
  assign wdb_read_data = '0;

  // Feed the sub-queues
  // Every host keeps each of its queues full of reads. One queue per host also
  // carries copy tokens while copies run.
  always @(posedge clk) begin
    if (!rst_n) begin
      xq_valid <= '0;
      xq <= '0;
      for (int q = 0; q < QUEUES; q++) begin
        credit[q] = DEPTH;
      end
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        for (int h = 0; h < HOSTS; h++) begin
          if (xq_release[b][h]) begin
            credit[b*HOSTS+h]++;
          end
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        int h;
        int q;
        gx_xreq_t entry;
        h = (cycle + b) % HOSTS;
        q = b * HOSTS + h;
        xq_valid[b] <= 1'b0;
        entry = '0;
        entry.host = GX_HOST_W'(h);
        if (credit[q] == 0) begin
          continue;
        end
        if (b == 0 && copies_on && !read_expected[{4'(h), 6'(token_line)}]) begin
          logic [9:0] source;
          source = {4'(h), 6'(token_line)};
          entry.kind = GX_XQ_TOKEN;
          entry.slot = GX_SLOT_W'(h);
          entry.line = GX_LINE_W'(token_line);
          entry.caddr = copy_read_line(int'(source));
          read_expected[source] = 1'b1;
          read_address[source] = entry.caddr;
          token_line = (token_line + 1) % 64;
        end else if (hosts_on && host_active[h] && host_budget[h] != 0
            && !tag_busy[h][next_tag[h]]) begin
          entry.kind  = GX_XQ_READ;
          entry.tag   = GX_TAG_W'(next_tag[h]);
          entry.caddr = host_line(h, next_page[h], b);
          while (bank_of(
              entry.caddr, BANKS
          ) != b) begin
            next_page[h]++;
            entry.caddr = host_line(h, next_page[h], b);
          end
          next_page[h]++;
          tag_busy[h][next_tag[h]] = 1'b1;
          next_tag[h] = (next_tag[h] + 1) % 256;
          host_expected[h]++;
          if (host_budget[h] > 0) begin
            host_budget[h]--;
          end
        end else begin
          continue;
        end
        xq_valid[b] <= 1'b1;
        xq[b] <= entry;
        credit[q]--;
      end
    end
  end

  // Offer copy writes on the migration port
  always @(posedge clk) begin
    if (!rst_n) begin
      creq_valid <= '0;
      creq <= '0;
    end else begin
      if (creq_valid[MIGRATE_PORT] && creq_ready[MIGRATE_PORT]) begin
        creq_valid[MIGRATE_PORT] <= 1'b0;
      end
      if ((!creq_valid[MIGRATE_PORT] || creq_ready[MIGRATE_PORT]) && copies_on
          && !write_expected[write_line]) begin
        gx_creq_t request;
        request = '0;
        request.kind = GX_CLS_COPY_WRITE;
        request.unit = GX_SRC_MIGRATE;
        request.source = 10'(write_line);
        request.caddr = copy_write_line(write_line);
        request.data = initial_line(request.caddr) ^ '1;
        write_expected[write_line] = 1'b1;
        write_line = (write_line + 1) % 1024;
        creq_valid[MIGRATE_PORT] <= 1'b1;
        creq[MIGRATE_PORT] <= request;
      end
    end
  end

  // Take completions and class responses
  always @(posedge clk) begin
    for (int h = 0; h < HOSTS; h++) begin
      if (rst_n && cpl_valid[h] && cpl_ready[h]) begin
        checks++;
        if (cpl[h].host != GX_HOST_W'(h) || cpl[h].op != GX_OP_READ
            || cpl[h].status != GX_STATUS_OKAY || !tag_busy[h][cpl[h].tag]) begin
          fail($sformatf("unexpected completion host %0d tag %0d", h, cpl[h].tag));
        end
        tag_busy[h][cpl[h].tag] = 1'b0;
        host_used[h]--;
        host_done[h]++;
      end
    end
    if (rst_n && cres_valid) begin
      int source;
      source = int'(cres.source);
      checks++;
      if (cres.unit != GX_SRC_MIGRATE || cres.status != GX_CRES_OKAY) begin
        fail($sformatf("class response unit %0d status %0d", cres.unit, cres.status));
      end else if (cres.kind == GX_CLS_COPY_READ) begin
        if (!read_expected[source]) begin
          fail($sformatf("unexpected copy read response, source %h", source));
        end else if (cres.data != initial_line(read_address[source])) begin
          fail($sformatf("copy read data mismatch, source %h", source));
        end
        read_expected[source] = 1'b0;
        copy_reads_done++;
      end else if (cres.kind == GX_CLS_COPY_WRITE) begin
        if (!write_expected[source]) begin
          fail($sformatf("unexpected copy write response, source %h", source));
        end
        write_expected[source] = 1'b0;
        copy_writes_done++;
      end else begin
        fail($sformatf("class response of kind %0d", cres.kind));
      end
      copies_total--;
    end
  end

  // Count trackers at the address channels
  // A copy is counted until its response beat and a host read until its
  // completion is taken. The count lags the pool, so the check errs low.
  always @(posedge clk) begin
    if (rst_n) begin
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        id_busy[axi_rsp.r.id] = 1'b0;
        if (id_copy[axi_rsp.r.id] && 32'(axi_rsp.r.id) < POOL) begin
          copies_on_pool--;
        end
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        id_busy[axi_rsp.b.id] = 1'b0;
        if (id_copy[axi_rsp.b.id] && 32'(axi_rsp.b.id) < POOL) begin
          copies_on_pool--;
        end
      end
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        observe_address(axi_req.ar.id, axi_req.ar.addr[GX_AXI_ADDR_W-1:6]);
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        observe_address(axi_req.aw.id, axi_req.aw.addr[GX_AXI_ADDR_W-1:6]);
      end
      check_reservations();
    end
  end

  task automatic observe_address(logic [GX_AXI_ID_W-1:0] id, caddr_t caddr);
    logic copy;
    checks++;
    if (id_busy[id]) begin
      fail($sformatf("tracker %0d issued again while in flight", id));
    end
    id_busy[id] = 1'b1;
    copy = (region_of(caddr) != int'(REGION_HOST));
    id_copy[id] = copy;
    if (copy) begin
      copies_total++;
      if (32'(id) < POOL) begin
        copies_on_pool++;
      end
      if (copies_total > copies_peak) copies_peak = copies_total;
      if (copies_on_pool > pool_copies_peak) pool_copies_peak = copies_on_pool;
    end else begin
      int h;
      h = int'(host_of(caddr));
      if (32'(id) >= POOL) begin
        fail($sformatf("host %0d read on class tracker %0d", h, id));
      end
      host_used[h]++;
      if (host_used[h] > host_peak[h]) host_peak[h] = host_used[h];
    end
  endtask

  // Note whether the reservations leave no tracker shared
  task automatic set_lending();
    int reserved;
    reserved = 0;
    for (int h = 0; h < HOSTS; h++) begin
      reserved += int'(regs.host[h].tracker_min);
    end
    lending = (reserved >= POOL);
  endtask

  // Keep every host's unused reservation free
  // With the pool fully reserved, a host that holds no tracker may borrow one
  // from the idle reservations, and copies take no pool tracker.
  task automatic check_reservations();
    int claimed;
    claimed = copies_on_pool;
    for (int h = 0; h < HOSTS; h++) begin
      claimed += (host_used[h] > int'(regs.host[h].tracker_min)) ?
          host_used[h] : int'(regs.host[h].tracker_min);
    end
    checks++;
    if (!lending && claimed > POOL) begin
      fail($sformatf("copies on the pool and host reservations add up to %0d", claimed));
    end
    if (lending && copies_on_pool != 0) begin
      fail($sformatf("copies hold %0d pool trackers with the pool fully reserved", copies_on_pool));
    end
    for (int h = 0; h < HOSTS; h++) begin
      int limit;
      limit = (regs.host[h].tracker_min == '0) ? 1 : int'(regs.host[h].tracker_min);
      if (lending && host_used[h] > limit) begin
        fail($sformatf(
             "host %0d holds %0d trackers with the pool fully reserved, limit %0d",
             h,
             host_used[h],
             limit
             ));
      end
    end
  endtask

  // Run every host with the same limits
  task automatic run_phase(string name, int unsigned minimum, int unsigned maximum);
    $display("%0t phase %s: HOST_TRACKER_MIN %0d, HOST_TRACKER_MAX %0d", $time, name, minimum,
             maximum);
    for (int h = 0; h < HOSTS; h++) begin
      regs.host[h].tracker_min = 9'(minimum);
      regs.host[h].tracker_max = 9'(maximum);
      host_active[h] = 1'b1;
      host_budget[h] = UNLIMITED;
    end
    run_hosts(name, RUN_CYCLES);
    for (int h = 0; h < HOSTS; h++) begin
      if (host_peak[h] < int'(minimum)) begin
        fail($sformatf("host %0d held only %0d trackers, reserved %0d", h, host_peak[h], minimum));
      end
    end
  endtask

  // Run the active hosts and copies together, then drain
  task automatic run_hosts(string name, int cycles);
    int waited;
    set_lending();
    for (int h = 0; h < HOSTS; h++) begin
      host_peak[h] = 0;
      host_done_before[h] = host_done[h];
    end
    copies_peak = 0;
    pool_copies_peak = 0;
    copy_reads_done = 0;
    copy_writes_done = 0;
    hosts_on = 1'b1;
    copies_on = 1'b1;
    repeat (cycles) @(posedge clk);
    hosts_on = 1'b0;
    copies_on = 1'b0;

    // Drain
    waited = 0;
    while (waited < DRAIN_LIMIT && (memory_outstanding != 0 || copies_total != 0
        || read_expected.sum() with (int'(item)) != 0
        || write_expected.sum() with (int'(item)) != 0)) begin
      @(posedge clk);
      waited++;
    end
    repeat (50) @(posedge clk);
    if (waited >= DRAIN_LIMIT) begin
      fail($sformatf("%s did not drain", name));
    end
    for (int h = 0; h < HOSTS; h++) begin
      if (host_done[h] != host_expected[h]) begin
        fail($sformatf("host %0d completed %0d of %0d reads", h, host_done[h], host_expected[h]));
      end
    end
    $display(
        "%0t %s: %0d copy reads and %0d copy writes, at most %0d copies in flight, %0d on pool trackers",
        $time, name, copy_reads_done, copy_writes_done, copies_peak, pool_copies_peak);
    for (int h = 0; h < HOSTS; h++) begin
      if (host_active[h]) begin
        $display("%0t %s: host %0d completed %0d reads, held at most %0d trackers", $time, name, h,
                 host_done[h] - host_done_before[h], host_peak[h]);
      end
    end
  endtask

  initial begin
    failures = 0;
    cycle = 0;
    hosts_on = 1'b0;
    copies_on = 1'b0;
    token_line = 0;
    write_line = 0;
    copies_on_pool = 0;
    copies_total = 0;
    lending = 1'b0;
    for (int h = 0; h < HOSTS; h++) begin
      next_tag[h] = 0;
      next_page[h] = 0;
      host_used[h] = 0;
      host_done[h] = 0;
      host_expected[h] = 0;
      host_done_before[h] = 0;
      host_active[h] = 1'b1;
      host_budget[h] = UNLIMITED;
      for (int t = 0; t < 256; t++) tag_busy[h][t] = 1'b0;
    end
    for (int s = 0; s < 1024; s++) begin
      read_expected[s]  = 1'b0;
      write_expected[s] = 1'b0;
    end
    for (int t = 0; t < TRACKERS; t++) begin
      id_busy[t] = 1'b0;
      id_copy[t] = 1'b0;
    end
    regs = '0;
    regs.enable = 1'b1;
    regs.class_share = 13'd4096;
    regs.rate_burst = GX_RATE_BURST_W'(16);
    regs.rate_window = GX_RATE_WINDOW_W'(64);
    for (int h = 0; h < GX_MAX_HOSTS; h++) begin
      regs.host[h].weight = 8'd1;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // Hosts capped at their reservations leave 64 shared trackers to copies
    run_phase("shared", 20, 20);
    if (copies_peak <= COPY) begin
      fail($sformatf("copies stayed within the %0d class trackers", COPY));
    end
    if (pool_copies_peak < (POOL - HOSTS * 20) - 8) begin
      fail($sformatf(
           "copies took only %0d of %0d shared trackers", pool_copies_peak, POOL - HOSTS * 20));
    end

    // Reservations covering the whole pool leave copies their own trackers
    run_phase("reserved", POOL / HOSTS, 0);
    if (pool_copies_peak != 0 || copies_peak > COPY) begin
      fail($sformatf("copies took %0d pool trackers with the pool fully reserved", pool_copies_peak
           ));
    end
    if (copy_reads_done == 0 || copy_writes_done == 0) begin
      fail("copies stopped with the pool fully reserved");
    end

    // Reserve the whole pool for an idle host 0
    // Every other host has no reservation, borrows one tracker and is answered.
    set_memory(40, 60, 4, 100);
    $display("%0t phase idle owner: HOST_TRACKER_MIN %0d for idle host 0, 0 for the others", $time,
             POOL);
    for (int h = 0; h < HOSTS; h++) begin
      regs.host[h].tracker_min = (h == 0) ? 9'(POOL) : 9'd0;
      regs.host[h].tracker_max = 9'd0;
      host_active[h] = (h != 0);
      host_budget[h] = UNLIMITED;
    end
    run_hosts("idle owner", SHORT_CYCLES);
    for (int h = 1; h < HOSTS; h++) begin
      if (host_peak[h] != 1) begin
        fail($sformatf("host %0d held at most %0d trackers, expected one on loan", h, host_peak[h]
             ));
      end
    end

    // Reserve more than the pool for two busy hosts
    // The reserved hosts share what they leave, and the others borrow.
    set_memory(400, 450, 4, 100);
    $display("%0t phase over: HOST_TRACKER_MIN 200 and 100 for hosts 0 and 1, 0 for the others",
             $time);
    for (int h = 0; h < HOSTS; h++) begin
      regs.host[h].tracker_min = (h == 0) ? 9'd200 : (h == 1) ? 9'd100 : 9'd0;
      regs.host[h].tracker_max = 9'd0;
      host_active[h] = 1'b1;
      host_budget[h] = (h < 2) ? UNLIMITED : 8;
    end
    run_hosts("over", SHORT_CYCLES);
    if (host_peak[0] + host_peak[1] < POOL - (HOSTS - 2)) begin
      fail($sformatf("hosts 0 and 1 held only %0d and %0d trackers", host_peak[0], host_peak[1]));
    end

    if (memory_errors != 0) begin
      fail($sformatf("memory model reported %0d protocol errors", memory_errors));
    end
    $display("%0d passed, %0d failed", (checks > failures) ? checks - failures : 0, failures);
    if (failures != 0) begin
      $fatal(1, "pool copy testbench failed");
    end
    $finish;
  end

endmodule
