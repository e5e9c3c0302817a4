// Channel directed tests

module tb_chan_directed;
  import gx_pkg::*;
  import tb_chan_pkg::*;

  localparam bit DUT_NEAR = 1'b1;
  localparam int DUT_CHAN = 0;
  localparam logic [63:0] MEMORY_SEED = 64'h5eed_0d1e;

  `include "tb_chan_harness.svh"

  localparam int WDB_ENTRIES = 64;
  localparam longint WATCHDOG_CYCLES = 200_000;
  localparam int SETTLE_CYCLES = 200;

  // The pool test leaves exactly this many trackers to the hosts without a
  // reservation, and reserves the rest for one host that sends nothing.
  localparam int OPEN_TRACKERS = 4;
  localparam int RESERVED_HOST = 2;
  localparam int READ_HOST = 0;
  localparam int WRITE_HOST = 1;
  localparam int OFFSET_SPAN = 8;
  localparam int HOLD_HOST = 3;

  // Writes of the data-path tests, and the address share they must keep
  localparam int ORDER_WRITES = 16;
  localparam int BACKLOG_HOSTS = 4;
  localparam int BACKLOG_WRITES = 256;
  localparam int BACKLOG_READY = 50;
  localparam int BACKLOG_WINDOW = 1000;
  localparam real BACKLOG_AW_MIN = 0.95;

  // Streams of the issue-rate tests, one page of 64 lines at a time, in a
  // bank of their own per host
  localparam int STREAM_ACCESSES = 256;
  localparam int STREAM_START = 60;
  localparam int STREAM_WINDOW = 160;
  localparam int STREAM_TRACKERS = 48;
  localparam int ORDER_GROUPS = WDB_ENTRIES / 4;
  localparam int ORDER_READY = 30;
  localparam real STREAM_VALID_MIN = 0.95;

  // Error burst: one page of a host, and the cycles in which R and B must
  // both be taken for the test to reach its case
  localparam int BURST_HOST = 0;
  localparam int BURST_PAGE = 40;
  localparam int BURST_READS = 8;
  localparam int BURST_WRITES = 8;
  localparam int BURST_BOTH_MIN = 6;

  typedef struct packed {
    logic  write;
    logic  error;
    line_t data;
  } expect_t;

  typedef struct packed {
    logic [GX_HOST_W-1:0] host;
    logic [GX_TAG_W-1:0] tag;
    logic [GX_AXI_ADDR_W-1:0] info;
  } fault_expect_t;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Memory with a fixed latency
  initial set_memory(8, 8, 2, 100);

  // Results
  int failures = 0;
  int passed_tests = 0;
  int failed_tests = 0;
  int test_failures;

  task automatic fail(string text);
    failures++;
    $display("%0t ERROR %s", $time, text);
  endtask

  // Testbench state
  gx_xreq_t pending[BANKS][$];
  int credit[BANKS][HOSTS];
  line_t wdb_data[HOSTS*WDB_ENTRIES];
  expect_t expected[int];
  int delivered[int];
  int held[HOSTS];
  int id_host[int];
  logic [HOSTS-1:0] egress_open;
  int reserve[HOSTS];
  bit contention_seen;
  bit bypass_held_seen;
  bit over_reported;
  fault_expect_t fault_expect[$];
  int faults_logged;
  int faults_lost;
  int both_responses;

  function automatic int key_of(int unsigned host, int unsigned tag);
    return int'(host) * 256 + int'(tag);
  endfunction

  // Settings of every test
  task automatic configure();
    regs = '0;
    regs.enable = 1'b1;
    regs.class_share = 13'd512;
    for (int h = 0; h < GX_MAX_HOSTS; h++) begin
      regs.host[h].weight = 8'd1;
    end
    for (int h = 0; h < HOSTS; h++) begin
      regs.host[h].tracker_min = 9'(reserve[h]);
      regs.host[h].tracker_max = '0;
    end
  endtask

  task automatic reset_block();
    @(negedge clk);
    rst_n = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      pending[b].delete();
      for (int h = 0; h < HOSTS; h++) begin
        credit[b][h] = DEPTH;
      end
    end
    expected.delete();
    delivered.delete();
    id_host.delete();
    over_reported = 1'b0;
    fault_expect.delete();
    faults_logged = 0;
    faults_lost   = 0;
    for (int h = 0; h < HOSTS; h++) begin
      held[h] = 0;
    end
    configure();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  function automatic logic poisoned(caddr_t caddr);
    return poison_enable && ((caddr & poison_mask) == poison_match);
  endfunction

  // Queue one request for its sub-queue
  // An access to a poisoned line gets an error, which the channel logs as a
  // HOST_MEM fault with the line address.
  task automatic queue(int unsigned host, logic write, int unsigned tag, caddr_t caddr);
    gx_xreq_t x;
    logic bad;
    bad = poisoned(caddr);
    x = '0;
    x.kind = write ? GX_XQ_WRITE : GX_XQ_READ;
    x.host = GX_HOST_W'(host);
    x.tag = GX_TAG_W'(tag);
    x.wdb_index = GX_WDB_W'(tag % WDB_ENTRIES);
    x.caddr = caddr;
    if (write) begin
      wdb_data[host*WDB_ENTRIES+tag%WDB_ENTRIES] = {16{32'(tag) ^ 32'hc0ff_ee00 ^ caddr[31:0]}};
    end
    expected[key_of(host, tag)] = '{write: write, error: bad, data: initial_line(caddr)};
    if (bad) begin
      fault_expect.push_back('{host: GX_HOST_W'(host), tag: GX_TAG_W'(tag),
                             info: {caddr, GX_LINE_OFFSET_W'(0)}});
    end
    pending[bank_of(caddr, BANKS)].push_back(x);
  endtask

  // Sub-queue appends, one per bank and cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      xq_valid <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        for (int h = 0; h < HOSTS; h++) begin
          if (xq_release[b][h]) begin
            credit[b][h]++;
          end
        end
        if (pending[b].size() != 0 && credit[b][int'(pending[b][0].host)] > 0) begin
          credit[b][int'(pending[b][0].host)]--;
          xq[b] <= pending[b].pop_front();
          xq_valid[b] <= 1'b1;
        end else begin
          xq_valid[b] <= 1'b0;
        end
      end
    end
  end

  // Idle class ports and slots
  assign creq_valid = '0;
  assign creq = '0;
  assign slot_view = '0;

  // Write data, granted at once
  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      wdb_read_grant[h] = wdb_read_valid && wdb_read_host == GX_HOST_W'(h);
    end
  end

  always @(posedge clk) begin
    for (int h = 0; h < HOSTS; h++) begin
      if (wdb_read_grant[h]) begin
        wdb_read_data[h] <= '{strb: '1, data: wdb_data[h*WDB_ENTRIES+int'(wdb_read_index[5:0])]};
      end
    end
  end

  // Egress ready, opened and closed by the tests
  assign cpl_ready = egress_open;

  // Count the trackers each host holds, from its address beat to its completion
  always @(posedge clk) begin
    if (rst_n) begin
      if (axi_req.ar_valid && axi_rsp.ar_ready && 32'(axi_req.ar.id) < POOL) begin
        id_host[int'(axi_req.ar.id)] = host_of(axi_req.ar.addr[GX_AXI_ADDR_W-1:6]);
        held[id_host[int'(axi_req.ar.id)]]++;
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready && 32'(axi_req.aw.id) < POOL) begin
        id_host[int'(axi_req.aw.id)] = host_of(axi_req.aw.addr[GX_AXI_ADDR_W-1:6]);
        held[id_host[int'(axi_req.aw.id)]]++;
      end
      for (int h = 0; h < HOSTS; h++) begin
        if (cpl_valid[h] && cpl_ready[h]) begin
          take_completion(cpl[h]);
        end
      end
      if (fault_valid) begin
        take_fault(fault);
      end
      faults_lost += $countones(fault_lost);
      check_reservations();
    end
  end

  // Match a fault against the errors expected
  task automatic take_fault(gx_fault_t value);
    int found;
    found = -1;
    foreach (fault_expect[i]) begin
      if (found < 0 && fault_expect[i].host == value.host && fault_expect[i].tag == value.tag
          && fault_expect[i].info == value.info) begin
        found = i;
      end
    end
    if (value.code != GX_FAULT_HOST_MEM || found < 0) begin
      fail($sformatf(
           "unexpected fault code %0d host %0d tag %0d info %h",
           value.code,
           value.host,
           value.tag,
           value.info
           ));
    end else begin
      fault_expect.delete(found);
      faults_logged++;
    end
  endtask

  // Check a completion against the request and its memory line
  task automatic take_completion(gx_cpl_t cpl);
    int key;
    key = key_of(cpl.host, cpl.tag);
    held[int'(cpl.host)]--;
    if (!expected.exists(key)) begin
      fail($sformatf("unexpected completion host %0d tag %0d", cpl.host, cpl.tag));
      return;
    end
    delivered[key] = delivered.exists(key) ? delivered[key] + 1 : 1;
    if (delivered[key] > 1) begin
      fail($sformatf(
           "completion host %0d tag %0d delivered %0d times", cpl.host, cpl.tag, delivered[key]));
    end
    if ((cpl.op == GX_OP_WRITE) != expected[key].write) begin
      fail($sformatf("completion host %0d tag %0d has the wrong op", cpl.host, cpl.tag));
    end
    if (cpl.status != (expected[key].error ? GX_STATUS_MEM_ERROR : GX_STATUS_OKAY)) begin
      fail($sformatf("completion host %0d tag %0d status %0d", cpl.host, cpl.tag, cpl.status));
    end
    if (!expected[key].write && !expected[key].error && cpl.data != expected[key].data) begin
      fail($sformatf("read data mismatch host %0d tag %0d", cpl.host, cpl.tag));
    end
  endtask

  // Check that a waiting completion stays put
  logic [HOSTS-1:0] last_waiting;
  gx_cpl_t [HOSTS-1:0] last_cpl;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_waiting <= '0;
    end else begin
      for (int h = 0; h < HOSTS; h++) begin
        if (last_waiting[h] && !cpl_valid[h]) begin
          fail($sformatf(
               "waiting completion host %0d tag %0d withdrawn", last_cpl[h].host, last_cpl[h].tag));
        end else if (last_waiting[h] && cpl[h] != last_cpl[h]) begin
          fail($sformatf(
               "waiting completion host %0d tag %0d changed", last_cpl[h].host, last_cpl[h].tag));
        end
      end
      last_waiting <= cpl_valid & ~cpl_ready;
      last_cpl <= cpl;
    end
  end

  // Check the reservations of the pool
  // Every host counts its reserved trackers or the trackers it holds, if more,
  // and the sum never exceeds the pool. The address beat comes after the take,
  // so this count is never ahead of the block.
  task automatic check_reservations();
    int claimed;
    claimed = 0;
    for (int h = 0; h < HOSTS; h++) begin
      claimed += (held[h] > reserve[h]) ? held[h] : reserve[h];
    end
    if (claimed > POOL && !over_reported) begin
      over_reported = 1'b1;
      fail($sformatf(
           "trackers held and reserved add up to %0d, above the pool of %0d", claimed, POOL));
    end
  endtask

  // Note that the test reached its case
  // These probes only confirm the reach of a test and check nothing of the block.
  always @(posedge clk) begin
    if (rst_n && dut.u_pool.contention) begin
      contention_seen = 1'b1;
    end
    if (rst_n && dut.u_tracker.u_cpl.cpl_valid[0] && dut.u_tracker.u_cpl.cpl_bypass
        && !cpl_ready[dut.u_tracker.u_cpl.cpl[0].host]) begin
      bypass_held_seen = 1'b1;
    end
  end

  // Stop a test that makes no progress
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      fail($sformatf("still running after %0d cycles", WATCHDOG_CYCLES));
      $display("%0d passed, %0d failed", passed_tests, failed_tests + 1);
      $finish;
    end
  end

  // Wait for every expected completion
  task automatic drain(string name);
    int waited;
    @(negedge clk);
    egress_open = '1;
    waited = 0;
    while (waited < 2000 && delivered.size() < expected.size()) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    if (delivered.size() != expected.size()) begin
      fail($sformatf("%s: %0d of %0d completions delivered", name, delivered.size(), expected.size()
           ));
    end
    if (memory_errors != 0) begin
      fail($sformatf("%s: memory model reported %0d protocol errors", name, memory_errors));
    end
    if (fault_expect.size() != faults_lost) begin
      fail($sformatf(
           "%s: %0d faults neither logged nor lost, %0d reported lost",
           name,
           fault_expect.size(),
           faults_lost
           ));
    end
  endtask

  task automatic begin_test(string name);
    $display("%0t test %s", $time, name);
    test_failures = failures;
  endtask

  task automatic end_test(string name);
    if (failures == test_failures) begin
      passed_tests++;
      $display("%0t PASS %s", $time, name);
    end else begin
      failed_tests++;
      $display("%0t FAIL %s (%0d errors)", $time, name, failures - test_failures);
    end
  endtask

  // Tests

  // A read and a write of two hosts without reservations meet at the pool
  // when it has room for one more tracker. Exactly one of them may take it.
  // The write follows the read by each offset of the span in turn, so that
  // both reach the pool in the same cycle on some offset whatever the depth
  // of the two issue paths.
  task automatic test_pool_contention();
    begin_test("pool contention");
    contention_seen = 1'b0;
    for (int offset = -OFFSET_SPAN; offset <= OFFSET_SPAN; offset++) begin
      int granted;
      for (int h = 0; h < HOSTS; h++) begin
        reserve[h] = 0;
      end
      reserve[RESERVED_HOST] = POOL - OPEN_TRACKERS;
      @(negedge clk);
      egress_open = '0;
      reset_block();

      // Fill all but one open tracker, with completions held at the egress
      @(negedge clk);
      for (int i = 0; i < OPEN_TRACKERS - 1; i++) begin
        queue(READ_HOST, 1'b0, i, host_line(READ_HOST, 1, i));
      end
      repeat (SETTLE_CYCLES) @(posedge clk);
      if (held[READ_HOST] != OPEN_TRACKERS - 1) begin
        fail($sformatf(
             "offset %0d: host %0d holds %0d trackers after the fill, expected %0d",
             offset,
             READ_HOST,
             held[READ_HOST],
             OPEN_TRACKERS - 1
             ));
      end

      // Offer the read and the write
      fork
        begin
          repeat (1 + (offset < 0 ? -offset : 0)) @(negedge clk);
          queue(READ_HOST, 1'b0, 100, host_line(READ_HOST, 2, 0));
        end
        begin
          repeat (1 + (offset > 0 ? offset : 0)) @(negedge clk);
          queue(WRITE_HOST, 1'b1, 100, host_line(WRITE_HOST, 3, 0));
        end
      join
      repeat (SETTLE_CYCLES) @(posedge clk);
      granted = held[READ_HOST] + held[WRITE_HOST];
      $display("%0t offset %0d: read host holds %0d, write host holds %0d", $time, offset,
               held[READ_HOST], held[WRITE_HOST]);
      if (granted != OPEN_TRACKERS) begin
        fail($sformatf(
             "offset %0d: the open hosts hold %0d trackers, expected %0d",
             offset,
             granted,
             OPEN_TRACKERS
             ));
      end

      // Release the egress, and the waiting side takes its tracker
      drain($sformatf("offset %0d", offset));
    end
    if (!contention_seen) begin
      fail("the read and the write never met at the pool in one cycle");
    end
    end_test("pool contention");
  endtask

  // A read that takes the bypass to the output finds the egress closed in
  // the first cycle it is offered, and waits there for a few cycles
  task automatic test_held_bypass();
    int holds[3] = '{1, 2, 6};
    begin_test("held bypass");
    bypass_held_seen = 1'b0;
    for (int h = 0; h < HOSTS; h++) begin
      reserve[h] = 0;
    end
    foreach (holds[i]) begin
      caddr_t caddr;
      int key;
      @(negedge clk);
      egress_open = '1;
      reset_block();
      caddr = host_line(HOLD_HOST, 5, i);
      key   = key_of(HOLD_HOST, 7);
      @(negedge clk);
      queue(HOLD_HOST, 1'b0, 7, caddr);

      // Close the egress in the cycle the completion appears
      do @(negedge clk); while (cpl_valid == '0);
      if (!cpl_valid[HOLD_HOST] || cpl[HOLD_HOST].tag != GX_TAG_W'(7)) begin
        fail($sformatf(
             "hold %0d: the completion of host %0d tag 7 is not offered", holds[i], HOLD_HOST));
      end
      egress_open[HOLD_HOST] = 1'b0;
      repeat (holds[i]) @(negedge clk);
      if (delivered.exists(key)) begin
        fail($sformatf("hold %0d: completion taken while the egress was closed", holds[i]));
      end
      if (!cpl_valid[HOLD_HOST] || cpl[HOLD_HOST].tag != GX_TAG_W'(7)) begin
        fail($sformatf("hold %0d: the read completion is not waiting at the output", holds[i]));
      end
      drain($sformatf("hold %0d", holds[i]));
      if (!delivered.exists(key) || delivered[key] != 1) begin
        fail($sformatf(
             "hold %0d: completion delivered %0d times",
             holds[i],
             delivered.exists(
                 key
             ) ? delivered[key] : 0
             ));
      end
    end
    if (!bypass_held_seen) begin
      fail("no bypassed completion waited at a closed egress");
    end
    end_test("held bypass");
  endtask

  // A subordinate that waits for write data before it takes the address
  task automatic test_data_before_address();
    begin_test("data before address");
    for (int h = 0; h < HOSTS; h++) begin
      reserve[h] = 0;
    end
    @(negedge clk);
    egress_open = '1;
    aw_after_w  = 1'b1;
    reset_block();
    @(negedge clk);
    for (int i = 0; i < ORDER_WRITES; i++) begin
      queue(i % HOSTS, 1'b1, i, host_line(i % HOSTS, 10 + i, i));
    end
    drain("data before address");
    aw_after_w = 1'b0;
    end_test("data before address");
  endtask

  // Backlogged writes at a memory that takes addresses and data at random
  // Data beats that lag their addresses must not hold further addresses back.
  task automatic test_write_backlog();
    int unsigned valid_cycles;
    real busy;
    begin_test("write backlog");
    for (int h = 0; h < HOSTS; h++) begin
      reserve[h] = 0;
    end
    @(negedge clk);
    egress_open   = '1;
    ready_percent = BACKLOG_READY;
    reset_block();
    @(negedge clk);
    for (int i = 0; i < BACKLOG_WRITES; i++) begin
      for (int h = 0; h < BACKLOG_HOSTS; h++) begin
        queue(h, 1'b1, i, host_line(h, 20 + i / 64, i % 64));
      end
    end
    repeat (SETTLE_CYCLES) @(posedge clk);
    valid_cycles = 0;
    for (int c = 0; c < BACKLOG_WINDOW; c++) begin
      @(posedge clk);
      if (axi_req.aw_valid) begin
        valid_cycles++;
      end
    end
    busy = real'(valid_cycles) / real'(BACKLOG_WINDOW);
    $display("%0t write backlog: AW valid in %.1f%% of %0d cycles", $time, 100.0 * busy,
             BACKLOG_WINDOW);
    if (busy < BACKLOG_AW_MIN) begin
      fail($sformatf("AW valid in only %.1f%% of cycles with writes queued", 100.0 * busy));
    end
    ready_percent = 100;
    drain("write backlog");
    end_test("write backlog");
  endtask

  // Queue a stream of one host in pages of one bank
  // Pages 64 apart share their bank, and an offset of one moves the stream
  // to the next bank. Every access has a line and a tag of its own.
  task automatic queue_stream(int unsigned host, int unsigned bank, bit reads, bit writes);
    for (int i = 0; i < STREAM_ACCESSES; i++) begin
      logic write;
      write = writes && (!reads || i % 2 == 1);
      queue(host, write, i, host_line(host, 64 * (1 + i / 64) + bank, i % 64));
    end
  endtask

  // Count the cycles in which AR and AW are valid over a window
  task automatic measure_streams(string name);
    int unsigned ar_cycles;
    int unsigned aw_cycles;
    real ar_busy;
    real aw_busy;
    repeat (STREAM_START) @(posedge clk);
    ar_cycles = 0;
    aw_cycles = 0;
    for (int c = 0; c < STREAM_WINDOW; c++) begin
      @(posedge clk);
      ar_cycles += axi_req.ar_valid ? 1 : 0;
      aw_cycles += axi_req.aw_valid ? 1 : 0;
    end
    ar_busy = real'(ar_cycles) / real'(STREAM_WINDOW);
    aw_busy = real'(aw_cycles) / real'(STREAM_WINDOW);
    $display("%0t %s: AR valid in %.1f%%, AW valid in %.1f%% of %0d cycles", $time, name,
             100.0 * ar_busy, 100.0 * aw_busy, STREAM_WINDOW);
    if (ar_busy < STREAM_VALID_MIN || aw_busy < STREAM_VALID_MIN) begin
      fail($sformatf(
           "%s: AR valid in %.1f%% and AW in %.1f%% of cycles",
           name,
           100.0 * ar_busy,
           100.0 * aw_busy
           ));
    end
  endtask

  // One host reads and another writes, each at one access per cycle
  // Each direction then finishes one access per cycle, so the channel has to
  // hand the egress a read and a write completion in the same cycle. The
  // trackers open to the two hosts cover the round trip of both directions,
  // and a slower return uses them up within the settling time.
  task automatic test_two_completions();
    begin_test("two completions per cycle");
    for (int h = 0; h < HOSTS; h++) begin
      reserve[h] = 0;
    end
    reserve[RESERVED_HOST] = POOL - STREAM_TRACKERS;
    @(negedge clk);
    egress_open = '1;
    reset_block();
    @(negedge clk);
    fork
      queue_stream(0, 0, 1'b1, 1'b0);
      queue_stream(1, 1, 1'b0, 1'b1);
    join
    measure_streams("two completions per cycle");
    drain("two completions per cycle");
    end_test("two completions per cycle");
  endtask

  // Two hosts alternate reads and writes to different lines of their pages
  // Each sub-queue holds both kinds in turn, so the entry behind a head that
  // waits in one issue stage has to go to the other stage for the channel to
  // issue a read and a write in every cycle.
  task automatic test_mixed_queues();
    begin_test("mixed queues");
    for (int h = 0; h < HOSTS; h++) begin
      reserve[h] = 0;
    end
    @(negedge clk);
    egress_open = '1;
    reset_block();
    @(negedge clk);
    fork
      queue_stream(0, 0, 1'b1, 1'b1);
      queue_stream(1, 1, 1'b1, 1'b1);
    join
    measure_streams("mixed queues");
    drain("mixed queues");
    end_test("mixed queues");
  endtask

  // Reads and writes of one line follow each other in one sub-queue
  // Each group writes one line and reads it back, and reads another line and
  // then writes it, half of them with the two reads swapped so that accesses
  // of different lines alternate too. The entry behind a head goes to the
  // other stage only for another line, so the read of the first line returns
  // the written data and the read of the second line the old data. Two other hosts keep the address
  // queues full and the memory takes addresses at random, so that a head
  // often waits in its stage while the entry behind it could issue.
  task automatic test_same_line_order();
    begin_test("same line order");
    for (int h = 0; h < HOSTS; h++) begin
      reserve[h] = 0;
    end
    @(negedge clk);
    egress_open   = '1;
    ready_percent = ORDER_READY;
    reset_block();
    @(negedge clk);
    fork
      queue_stream(1, 1, 1'b1, 1'b0);
      queue_stream(2, 2, 1'b0, 1'b1);
    join
    for (int i = 0; i < ORDER_GROUPS; i++) begin
      caddr_t first;
      caddr_t second;
      first  = host_line(0, 64, 2 * i);
      second = host_line(0, 64, 2 * i + 1);
      queue(0, 1'b1, 4 * i, first);
      if (i % 2 == 0) begin
        queue(0, 1'b0, 4 * i + 1, second);
        queue(0, 1'b0, 4 * i + 2, first);
        expected[key_of(0, 4*i+2)].data = wdb_data[(4*i)%WDB_ENTRIES];
      end else begin
        queue(0, 1'b0, 4 * i + 1, first);
        expected[key_of(0, 4*i+1)].data = wdb_data[(4*i)%WDB_ENTRIES];
        queue(0, 1'b0, 4 * i + 2, second);
      end
      queue(0, 1'b1, 4 * i + 3, second);
    end
    drain("same line order");
    ready_percent = 100;
    end_test("same line order");
  endtask

  // A read and a write of one host meet at the pool when that host has one
  // reserved tracker left and the pool no room beyond the reservations.
  // Exactly one of them may take a tracker.
  task automatic test_last_reserved();
    begin_test("last reserved tracker");
    for (int offset = -OFFSET_SPAN; offset <= OFFSET_SPAN; offset++) begin
      for (int h = 0; h < HOSTS; h++) begin
        reserve[h] = 0;
      end
      reserve[READ_HOST] = OPEN_TRACKERS;
      reserve[RESERVED_HOST] = POOL - OPEN_TRACKERS;
      @(negedge clk);
      egress_open = '0;
      reset_block();

      // Use all but one reserved tracker, with completions held at the egress
      @(negedge clk);
      for (int i = 0; i < OPEN_TRACKERS - 1; i++) begin
        queue(READ_HOST, 1'b0, i, host_line(READ_HOST, 1, i));
      end
      repeat (SETTLE_CYCLES) @(posedge clk);

      // Offer a read and a write of the same host
      fork
        begin
          repeat (1 + (offset < 0 ? -offset : 0)) @(negedge clk);
          queue(READ_HOST, 1'b0, 100, host_line(READ_HOST, 2, 0));
        end
        begin
          repeat (1 + (offset > 0 ? offset : 0)) @(negedge clk);
          queue(READ_HOST, 1'b1, 101, host_line(READ_HOST, 3, 0));
        end
      join
      repeat (SETTLE_CYCLES) @(posedge clk);
      if (held[READ_HOST] != OPEN_TRACKERS) begin
        fail($sformatf(
             "offset %0d: host %0d holds %0d trackers, its reservation is %0d",
             offset,
             READ_HOST,
             held[READ_HOST],
             OPEN_TRACKERS
             ));
      end
      drain($sformatf("offset %0d", offset));
    end
    end_test("last reserved tracker");
  endtask

  // Reads and writes of one page fail, and the memory returns every R and B
  // back to back in the same cycles
  // The channel then has two faults to report in most cycles. Each must reach
  // the fault port or be reported lost, and every completion carries
  // MEM_ERROR.
  task automatic test_error_burst();
    begin_test("error burst");
    for (int h = 0; h < HOSTS; h++) begin
      reserve[h] = 0;
    end
    @(negedge clk);
    egress_open = '1;
    reset_block();
    poison_enable = 1'b1;
    poison_mask = '0;
    poison_match = '0;
    hold_responses = 1'b1;
    @(negedge clk);
    for (int i = 0; i < BURST_READS; i++) begin
      queue(BURST_HOST, 1'b0, i, host_line(BURST_HOST, BURST_PAGE, i));
    end
    for (int i = 0; i < BURST_WRITES; i++) begin
      queue(BURST_HOST, 1'b1, BURST_READS + i, host_line(BURST_HOST, BURST_PAGE, BURST_READS + i));
    end
    repeat (SETTLE_CYCLES) @(posedge clk);
    if (memory_outstanding != BURST_READS + BURST_WRITES) begin
      fail($sformatf(
           "the memory holds %0d accesses, expected %0d",
           memory_outstanding,
           BURST_READS + BURST_WRITES
           ));
    end

    // Release the responses and count the cycles that take an R and a B
    @(negedge clk);
    hold_responses = 1'b0;
    both_responses = 0;
    repeat (BURST_READS + BURST_WRITES + 4) begin
      @(posedge clk);
      if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.b_valid && axi_req.b_ready) begin
        both_responses++;
      end
    end
    drain("error burst");
    $display("%0t error burst: R and B taken together in %0d cycles, %0d faults logged, %0d lost",
             $time, both_responses, faults_logged, faults_lost);
    if (both_responses < BURST_BOTH_MIN) begin
      fail($sformatf("R and B were taken together in only %0d cycles", both_responses));
    end
    if (faults_logged + faults_lost != BURST_READS + BURST_WRITES) begin
      fail($sformatf(
           "%0d faults logged and %0d lost, expected %0d in all",
           faults_logged,
           faults_lost,
           BURST_READS + BURST_WRITES
           ));
    end
    poison_enable = 1'b0;
    end_test("error burst");
  endtask

  initial begin
    string only;
    egress_open = '0;
    for (int h = 0; h < HOSTS; h++) begin
      reserve[h] = 0;
    end
    configure();
    if (!$value$plusargs("test=%s", only)) begin
      only = "";
    end
    if (only == "" || only == "held_bypass") test_held_bypass();
    if (only == "" || only == "pool_contention") test_pool_contention();
    if (only == "" || only == "last_reserved") test_last_reserved();
    if (only == "" || only == "data_before_address") test_data_before_address();
    if (only == "" || only == "write_backlog") test_write_backlog();
    if (only == "" || only == "two_completions") test_two_completions();
    if (only == "" || only == "mixed_queues") test_mixed_queues();
    if (only == "" || only == "same_line_order") test_same_line_order();
    if (only == "" || only == "error_burst") test_error_burst();
    $display("%0d passed, %0d failed", passed_tests, failed_tests);
    $finish;
  end

endmodule
