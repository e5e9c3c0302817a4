// Channel unit testbench

module tb;
  import gx_pkg::*;
  import tb_chan_pkg::*;

  localparam bit DUT_NEAR = 1'b1;
  localparam int DUT_CHAN = 0;
  localparam logic [63:0] MEMORY_SEED = 64'h5eed_0001;

  `include "tb_chan_harness.svh"

  localparam int EPOCH_PORT = BANKS + 1;
  // Constant term of the grant bound T(h) of Channel sharing
  localparam int RATE_LAG = 1;
  localparam int WINDOW = 4096;
  localparam int PACING_WINDOW = 512;
  localparam int WDB_ENTRIES = 64;
  localparam int CLASS_LINES = 256;
  localparam int DRAIN_LIMIT = 40000;
  localparam int PHASE_LIMIT = 150000;

  // Item waiting for its sub-queue
  typedef struct packed {
    gx_xreq_t x;
    line_t data;
    strb_t strb;
    logic drop;
  } item_t;

  // Expected host completions of one tag
  typedef struct packed {
    logic [7:0] count;
    logic write;
    logic pair;
    gx_status_e status;
    logic check;
    line_t data;
    logic has_wdb;
    logic [5:0] wdb;
  } cpl_expect_t;

  // Expected class response
  typedef struct packed {
    gx_cstatus_e status;
    logic check;
    logic may_drop;
    logic must_drop;
    line_t data;
    logic [8:0] class_index;
    logic class_busy;
  } cres_expect_t;

  typedef struct packed {
    logic [GX_HOST_W-1:0] host;
    logic [GX_TAG_W-1:0] tag;
    logic [GX_AXI_ADDR_W-1:0] info;
  } fault_expect_t;

  // Random numbers from a fixed seed
  logic [63:0] rng;

  function automatic logic [31:0] raw32();
    rng = mix64(rng);
    return rng[31:0];
  endfunction

  function automatic int unsigned draw(int unsigned low, int unsigned high);
    rng = mix64(rng);
    return (high <= low) ? low : low + int'(rng[31:0] % (high - low + 1));
  endfunction

  function automatic logic chance(int unsigned percent);
    return draw(1, 100) <= percent;
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int i = 0; i < GX_DATA_W / 32; i++) begin
      value[i*32+:32] = raw32();
    end
    return value;
  endfunction

  function automatic strb_t random_strobe();
    strb_t value;
    if (chance(50)) begin
      return '1;
    end
    for (int i = 0; i < GX_STRB_W / 32; i++) begin
      value[i*32+:32] = raw32();
    end
    return value;
  endfunction

  // Failures
  int failures;
  int phase_failures;
  string phase_name;
  int phase_start;
  int passed_phases;
  int failed_phases;
  int cycle;

  task automatic fail(string text);
    failures++;
    if (failures - phase_failures <= 40) begin
      $display("%0t ERROR %s", $time, text);
    end
  endtask

  // Testbench state
  item_t pending[QUEUES][$];
  int credit[QUEUES];
  int append_percent;
  line_t shadow[caddr_t];
  cpl_expect_t cpl_expect[int];
  cres_expect_t cres_expect[int];
  fault_expect_t fault_expect[$];
  int faults_logged;
  int faults_lost;
  bit tag_busy[HOSTS*256];
  bit wdb_busy[HOSTS*WDB_ENTRIES];
  line_t wdb_data[HOSTS*WDB_ENTRIES];
  strb_t wdb_strb[HOSTS*WDB_ENTRIES];
  bit class_line_busy[CLASS_LINES];
  gx_creq_t class_pending[PORTS][$];
  int class_sequence;
  int class_percent;
  gx_slot_view_t slot_state[SLOTS];
  int held_slot_line[caddr_t];
  bit dropped_line[caddr_t];
  int epoch_expected[GX_EPOCHS];
  int epoch_seen[GX_EPOCHS];
  int held_expected[SLOTS];
  int held_seen[SLOTS];

  // Egress and write-data models
  int unsigned egress_keep_percent[HOSTS];
  int unsigned egress_rise_percent[HOSTS];
  int unsigned grant_percent;
  logic [HOSTS-1:0] grant_enable;
  int hol_cycles;

  // Observed traffic
  int outstanding_host[HOSTS];
  int peak_outstanding[HOSTS];
  int grants[HOSTS];
  int completions[HOSTS];
  int backlog[HOSTS];
  int last_grant[HOSTS];
  int low_backlog[HOSTS];
  int gap_bound[HOSTS];
  int worst_gap[HOSTS];
  bit gap_check;
  bit count_grants;
  int class_read_times[$];
  int class_write_times[$];
  int class_reads;
  int class_writes;
  int class_read_responses;
  int class_write_responses;
  int class_b_times[$];
  int write_wait_bound;
  int worst_write_wait;
  int share;
  int hazard_raw;
  int hazard_war;
  int hazard_waw;
  int unfinished_read[caddr_t];
  int unfinished_write[caddr_t];
  caddr_t id_line[256];
  int held_order[caddr_t];
  int writes_appended[caddr_t];
  int writes_issued[caddr_t];
  bit token_busy[int];
  bit token_done[int];
  bit slot_will_abort[SLOTS];
  bit stop_traffic;
  bit measure_latency;
  int append_mark;
  int ar_mark;
  int r_mark;
  int cpl_mark;
  bit first_append;
  item_t first_item;
  bit first_request;
  gx_creq_t first_creq;

  // Keys
  function automatic int cpl_key(logic [GX_HOST_W-1:0] host, logic [GX_TAG_W-1:0] tag);
    return int'(host) * 256 + int'(tag);
  endfunction

  function automatic int cres_key(gx_ckind_e kind, gx_src_unit_e unit, logic [9:0] source);
    return int'({kind, unit, source});
  endfunction

  function automatic line_t shadow_load(caddr_t caddr);
    return shadow.exists(caddr) ? shadow[caddr] : initial_line(caddr);
  endfunction

  function automatic logic poisoned(caddr_t caddr);
    return poison_enable && ((caddr & poison_mask) == poison_match);
  endfunction

  // Settings that every phase starts from
  task automatic default_settings();
    int rate_value;
    regs = '0;
    regs.enable = 1'b1;
    regs.class_share = 13'd512;
    regs.rate_burst = GX_RATE_BURST_W'(16);
    regs.rate_window = GX_RATE_WINDOW_W'(64);
    if ($value$plusargs("rate_burst=%d", rate_value))
      regs.rate_burst = GX_RATE_BURST_W'(rate_value);
    if ($value$plusargs("rate_window=%d", rate_value)) begin
      regs.rate_window = GX_RATE_WINDOW_W'(rate_value);
    end
    for (int h = 0; h < GX_MAX_HOSTS; h++) begin
      regs.host[h].weight = 8'd1;
    end
    set_memory(20, 60, 30, 90);
    append_percent = 90;
    class_percent  = 80;
    grant_percent  = 85;
    for (int h = 0; h < HOSTS; h++) begin
      egress_keep_percent[h] = 60;
      egress_rise_percent[h] = 60;
    end
    gap_check = 1'b0;
    count_grants = 1'b0;
    share = 512;
  endtask

  // Forget everything that was in flight
  task automatic clear_state();
    for (int q = 0; q < QUEUES; q++) begin
      pending[q].delete();
      credit[q] = DEPTH;
    end
    for (int p = 0; p < PORTS; p++) begin
      class_pending[p].delete();
    end
    shadow.delete();
    cpl_expect.delete();
    cres_expect.delete();
    fault_expect.delete();
    faults_logged = 0;
    faults_lost   = 0;
    held_slot_line.delete();
    held_order.delete();
    writes_appended.delete();
    writes_issued.delete();
    dropped_line.delete();
    unfinished_read.delete();
    unfinished_write.delete();
    for (int i = 0; i < HOSTS * 256; i++) begin
      tag_busy[i] = 1'b0;
    end
    for (int i = 0; i < HOSTS * WDB_ENTRIES; i++) begin
      wdb_busy[i] = 1'b0;
    end
    for (int i = 0; i < CLASS_LINES; i++) begin
      class_line_busy[i] = 1'b0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      slot_state[s] = '0;
      held_expected[s] = 0;
      held_seen[s] = 0;
    end
    for (int e = 0; e < GX_EPOCHS; e++) begin
      epoch_expected[e] = 0;
      epoch_seen[e] = 0;
    end
    for (int h = 0; h < HOSTS; h++) begin
      outstanding_host[h] = 0;
      peak_outstanding[h] = 0;
      grants[h] = 0;
      completions[h] = 0;
      backlog[h] = 0;
      last_grant[h] = cycle;
      low_backlog[h] = 0;
      worst_gap[h] = 0;
    end
    token_busy.delete();
    token_done.delete();
    for (int s = 0; s < SLOTS; s++) begin
      slot_will_abort[s] = 1'b0;
    end
    class_read_times.delete();
    class_write_times.delete();
    class_reads = 0;
    class_writes = 0;
    class_read_responses = 0;
    class_write_responses = 0;
    class_b_times.delete();
    write_wait_bound = 0;
    worst_write_wait = 0;
    hol_cycles = 0;
  endtask

  // Sub-queue appends, one per bank and cycle
  // Expected values are taken from the shadow when an entry is appended,
  // because appends of one host to one line follow program order.
  task automatic account_append(item_t item);
    gx_xreq_t x;
    int key;
    logic bad;
    x   = item.x;
    key = cpl_key(x.host, x.tag);
    bad = poisoned(x.caddr);
    case (x.kind)
      GX_XQ_READ: begin
        cpl_expect[key] = '{
            count: 8'd1,
            write: 1'b0,
            pair: 1'b0,
            status: bad ? GX_STATUS_MEM_ERROR : GX_STATUS_OKAY,
            check: !bad,
            data: shadow_load(x.caddr),
            has_wdb: 1'b0,
            wdb: '0
        };
        epoch_expected[x.epoch]++;
        backlog[x.host]++;
        if (unfinished_write.exists(x.caddr) && unfinished_write[x.caddr] > 0) begin
          hazard_raw++;
        end
        unfinished_read[x.caddr] = unfinished_read.exists(x.caddr) ? unfinished_read[x.caddr] + 1 :
            1;
        if (bad) begin
          fault_expect.push_back('{host: x.host, tag: x.tag, info: {x.caddr, 6'd0}});
        end
      end
      GX_XQ_WRITE: begin
        // Expect both halves of a pair at the first one, because the first can
        // complete before the second is appended and its tag must stay busy.
        if (cpl_expect.exists(key)) begin
          if (!x.pair) cpl_expect[key].count++;
        end else begin
          cpl_expect[key] = '{
              count: x.pair ? 8'd2 : 8'd1,
              write: 1'b1,
              pair: x.pair,
              status: bad && !item.drop ? GX_STATUS_MEM_ERROR : GX_STATUS_OKAY,
              check: 1'b0,
              data: '0,
              has_wdb: 1'b1,
              wdb: x.wdb_index[5:0]
          };
        end
        epoch_expected[x.epoch]++;
        if (x.held) begin
          held_expected[x.slot]++;
          held_slot_line[x.caddr] = int'(x.slot) * 64 + int'(x.line);
          held_order[x.caddr] = writes_appended.exists(x.caddr) ? writes_appended[x.caddr] : 0;
        end
        if (!item.drop) begin
          writes_appended[x.caddr] = writes_appended.exists(x.caddr) ?
              writes_appended[x.caddr] + 1 : 1;
        end
        if (item.drop) begin
          dropped_line[x.caddr] = 1'b1;
        end else begin
          if (unfinished_write.exists(x.caddr) && unfinished_write[x.caddr] > 0) begin
            hazard_waw++;
          end
          if (unfinished_read.exists(x.caddr) && unfinished_read[x.caddr] > 0) begin
            hazard_war++;
          end
          unfinished_write[x.caddr] = unfinished_write.exists(x.caddr) ?
              unfinished_write[x.caddr] + 1 : 1;
          if (bad) begin
            fault_expect.push_back('{host: x.host, tag: x.tag, info: {x.caddr, 6'd0}});
          end else begin
            shadow[x.caddr] = merge_line(shadow_load(x.caddr), item.data, item.strb);
          end
        end
      end
      default: begin
        // A copy of a slot that aborts may return any data.
        cres_expect[cres_key(
            GX_CLS_COPY_READ, GX_SRC_MIGRATE, {x.slot, x.line}
        )] =
        '{
            status: bad ? GX_CRES_ERROR : GX_CRES_OKAY,
            check: !bad && !slot_will_abort[x.slot] && !slot_state[x.slot].aborted,
            may_drop: slot_will_abort[x.slot] || slot_state[x.slot].aborted,
            must_drop: slot_state[x.slot].aborted,
            data: shadow_load(x.caddr),
            class_index: '0,
            class_busy: 1'b0
        };
      end
    endcase
  endtask

  always @(posedge clk or posedge rst_n) begin
    if (!rst_n) begin
      xq_valid <= '0;
    end else if (!clk) begin
      // Reset just ended: offer the access of the first cycle
      if (first_append) begin
        xq[bank_of(first_item.x.caddr, BANKS)] <= first_item.x;
        xq_valid[bank_of(first_item.x.caddr, BANKS)] <= 1'b1;
        credit[int'(bank_of(first_item.x.caddr, BANKS))*HOSTS+int'(first_item.x.host)]--;
        account_append(first_item);
        first_append = 1'b0;
      end
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        for (int h = 0; h < HOSTS; h++) begin
          if (xq_release[b][h]) begin
            credit[b*HOSTS+h]++;
            if (credit[b*HOSTS+h] > DEPTH) begin
              fail($sformatf("release without entry, bank %0d host %0d", b, h));
            end
          end
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        int start;
        int chosen;
        start  = int'(draw(0, HOSTS - 1));
        chosen = -1;
        for (int i = 0; i < HOSTS; i++) begin
          int h;
          h = (start + i) % HOSTS;
          if (chosen < 0 && pending[b*HOSTS+h].size() != 0 && credit[b*HOSTS+h] > 0) begin
            chosen = h;
          end
        end
        if (chosen >= 0 && chance(append_percent)) begin
          item_t item;
          item = pending[b*HOSTS+chosen].pop_front();
          credit[b*HOSTS+chosen]--;
          xq[b] <= item.x;
          xq_valid[b] <= 1'b1;
          account_append(item);
          if (measure_latency) begin
            append_mark = cycle;
          end
        end else begin
          xq_valid[b] <= 1'b0;
        end
      end
    end
  end

  // Class ports
  always @(posedge clk or posedge rst_n) begin
    if (!rst_n) begin
      creq_valid <= '0;
    end else if (!clk) begin
      if (first_request) begin
        creq[0] <= first_creq;
        creq_valid[0] <= 1'b1;
        first_request = 1'b0;
      end
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        logic busy;
        busy = creq_valid[p] && !creq_ready[p];
        if (!busy) begin
          if (class_pending[p].size() != 0 && chance(class_percent)) begin
            creq[p] <= class_pending[p].pop_front();
            creq_valid[p] <= 1'b1;
          end else begin
            creq_valid[p] <= 1'b0;
          end
        end
      end
    end
  end

  // Slot state as the migration engine registers it
  always @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_view[s] <= slot_state[s];
    end
  end

  // Write-data buffer of every host
  always @(posedge clk) begin
    for (int h = 0; h < HOSTS; h++) begin
      grant_enable[h] <= chance(grant_percent);
      if (wdb_read_grant[h]) begin
        wdb_read_data[h] <= '{
            strb: wdb_strb[h*WDB_ENTRIES+int'(wdb_read_index[5:0])],
            data: wdb_data[h*WDB_ENTRIES+int'(wdb_read_index[5:0])]
        };
      end else begin
        wdb_read_data[h] <= '{strb: strb_t'(raw32()), data: random_line()};
      end
    end
  end

  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      wdb_read_grant[h] = wdb_read_valid && wdb_read_host == GX_HOST_W'(h) && grant_enable[h];
    end
  end

  // Egress model
  // A host's ready stays high until a completion for it is taken.
  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_ready <= '0;
    end else begin
      for (int h = 0; h < HOSTS; h++) begin
        if (cpl_ready[h]) begin
          if (cpl_valid[h]) begin
            cpl_ready[h] <= chance(egress_keep_percent[h]);
          end
        end else begin
          cpl_ready[h] <= chance(egress_rise_percent[h]);
        end
      end
    end
  end

  // Note the completions presented right after their host took one
  // Ready may fall after a take, and the block cannot see it in advance. A
  // completion presented in the cycle after a take of its host may wait, and
  // any other wait for a host that is not ready is a failure.
  logic [HOSTS-1:0] cpl_valid_last;
  logic [HOSTS-1:0] cpl_taken_last;
  logic [HOSTS-1:0] after_take_last;
  logic [HOSTS-1:0] presented_after_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_valid_last  <= '0;
      cpl_taken_last  <= '0;
      after_take_last <= '0;
    end else begin
      cpl_valid_last  <= cpl_valid;
      cpl_taken_last  <= cpl_valid & cpl_ready;
      after_take_last <= presented_after_take;
    end
  end

  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      presented_after_take[h] = (cpl_valid_last[h] && !cpl_taken_last[h]) ? after_take_last[h]
          : cpl_taken_last[h];
    end
  end

  // Completions
  task automatic take_completion(gx_cpl_t cpl);
    int key;
    int h;
    key = cpl_key(cpl.host, cpl.tag);
    h   = int'(cpl.host);
    if (!cpl_expect.exists(key)) begin
      fail($sformatf("unexpected completion host %0d tag %0d", cpl.host, cpl.tag));
      return;
    end
    if ((cpl.op == GX_OP_WRITE) != cpl_expect[key].write) begin
      fail($sformatf("completion host %0d tag %0d has the wrong op", cpl.host, cpl.tag));
    end
    if (cpl.pair != cpl_expect[key].pair) begin
      fail($sformatf("completion host %0d tag %0d has the wrong pair bit", cpl.host, cpl.tag));
    end
    if (cpl.status != cpl_expect[key].status) begin
      fail($sformatf(
           "completion host %0d tag %0d status %0d, expected %0d",
           cpl.host,
           cpl.tag,
           cpl.status,
           cpl_expect[key].status
           ));
    end
    if (cpl_expect[key].check && cpl.data != cpl_expect[key].data) begin
      fail($sformatf("read data mismatch host %0d tag %0d", cpl.host, cpl.tag));
    end
    completions[h]++;
    outstanding_host[h]--;
    cpl_expect[key].count--;
    if (cpl_expect[key].count == 0) begin
      if (cpl_expect[key].has_wdb) begin
        wdb_busy[h*WDB_ENTRIES+int'(cpl_expect[key].wdb)] = 1'b0;
      end
      tag_busy[h*256+int'(cpl.tag)] = 1'b0;
      cpl_expect.delete(key);
    end
  endtask

  // Class responses
  task automatic take_class_response();
    int key;
    key = cres_key(cres.kind, cres.unit, cres.source);
    if (!cres_expect.exists(key)) begin
      fail(
          $sformatf(
          "unexpected class response kind %0d unit %0d source %h", cres.kind, cres.unit, cres.source
          ));
      return;
    end
    if (cres.status == GX_CRES_DROPPED) begin
      if (!cres_expect[key].may_drop) begin
        fail($sformatf("class request kind %0d source %h dropped", cres.kind, cres.source));
      end
    end else begin
      if (cres_expect[key].must_drop) begin
        fail($sformatf("token of aborted slot, source %h, was not dropped", cres.source));
      end
      if (cres.status != cres_expect[key].status) begin
        fail($sformatf(
             "class response kind %0d source %h status %0d, expected %0d",
             cres.kind,
             cres.source,
             cres.status,
             cres_expect[key].status
             ));
      end
      if (cres_expect[key].check && cres.data != cres_expect[key].data) begin
        fail($sformatf("class read data mismatch kind %0d source %h", cres.kind, cres.source));
      end
    end
    if (cres_expect[key].class_busy) begin
      class_line_busy[int'(cres_expect[key].class_index)] = 1'b0;
    end
    if (token_busy.exists(key)) begin
      token_busy.delete(key);
    end
    token_done[key] = 1'b1;
    cres_expect.delete(key);
  endtask

  // Class transfers in any window
  task automatic count_class(ref int times[$], input string name);
    int limit;
    int count;
    while (times.size() != 0 && times[0] <= cycle - WINDOW) begin
      void'(times.pop_front());
    end
    times.push_back(cycle);
    if (times.size() > share) begin
      fail($sformatf(
           "%0d class %s transfers in %0d cycles, share %0d", times.size(), name, WINDOW, share));
    end
    limit = (4095 + share * PACING_WINDOW) / 4096;
    count = 0;
    foreach (times[i]) begin
      if (times[i] > cycle - PACING_WINDOW) begin
        count++;
      end
    end
    if (count > limit) begin
      fail($sformatf(
           "%0d class %s transfers in %0d cycles, pacing allows %0d",
           count,
           name,
           PACING_WINDOW,
           limit
           ));
    end
  endtask

  task automatic finish_access(ref int unfinished[caddr_t], input caddr_t caddr);
    if (unfinished.exists(caddr)) begin
      unfinished[caddr]--;
      if (unfinished[caddr] <= 0) begin
        unfinished.delete(caddr);
      end
    end
  endtask

  // Host access seen at the address channel
  task automatic observe_host_access(logic [GX_AXI_ID_W-1:0] id, caddr_t caddr, logic write);
    int h;
    h = int'(host_of(caddr));
    id_line[id] = caddr;
    outstanding_host[h]++;
    if (outstanding_host[h] > peak_outstanding[h]) begin
      peak_outstanding[h] = outstanding_host[h];
    end
    if (regs.host[h].tracker_max != '0 && outstanding_host[h] > int'(regs.host[h].tracker_max))
      begin
      fail(
          $sformatf(
          "host %0d has %0d trackers, maximum %0d", h, outstanding_host[h], regs.host[h].tracker_max
          ));
    end
    if (write) begin
      int order;
      order = writes_issued.exists(caddr) ? writes_issued[caddr] : 0;
      writes_issued[caddr] = order + 1;
      if (held_slot_line.exists(caddr) && held_order[caddr] == order) begin
        int slot;
        int line;
        slot = held_slot_line[caddr] / 64;
        line = held_slot_line[caddr] % 64;
        if (!slot_state[slot].copied[line] && !slot_state[slot].aborted) begin
          fail($sformatf("held write to %h issued before its line was released", caddr));
        end
      end
    end
    if (write && dropped_line.exists(caddr)) begin
      fail($sformatf("dropped half to %h reached memory", caddr));
    end
    if (!write) begin
      backlog[h]--;
      if (count_grants) begin
        grants[h]++;
      end
      if (gap_check && low_backlog[h] >= 6 && cycle - last_grant[h] > gap_bound[h]) begin
        fail($sformatf(
             "host %0d waited %0d cycles between grants, bound %0d",
             h,
             cycle - last_grant[h],
             gap_bound[h]
             ));
      end
      if (gap_check && low_backlog[h] >= 6 && cycle - last_grant[h] > worst_gap[h]) begin
        worst_gap[h] = cycle - last_grant[h];
      end
      last_grant[h]  = cycle;
      low_backlog[h] = backlog[h];
    end
  endtask

  // Monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      int reserved;

      for (int h = 0; h < HOSTS; h++) begin
        if (cpl_valid[h] && cpl[h].host != GX_HOST_W'(h)) begin
          fail($sformatf("completion of host %0d on the bus of host %0d", cpl[h].host, h));
        end
        if (cpl_valid[h] && cpl_ready[h]) begin
          take_completion(cpl[h]);
          if (measure_latency) begin
            cpl_mark = cycle;
          end
        end
      end
      if (measure_latency && axi_req.ar_valid && axi_rsp.ar_ready) begin
        ar_mark = cycle;
      end
      if (measure_latency && axi_rsp.r_valid && axi_req.r_ready) begin
        r_mark = cycle;
      end
      for (int h = 0; h < HOSTS; h++) begin
        if (cpl_valid[h] && !cpl_ready[h] && !presented_after_take[h]) begin
          hol_cycles++;
        end
      end
      if (cres_valid) begin
        take_class_response();
      end

      // Pair class write responses with their B beats in order
      if (axi_rsp.b_valid && axi_req.b_ready && 32'(axi_rsp.b.id) >= POOL) begin
        class_b_times.push_back(cycle);
      end
      if (cres_valid && cres.status != GX_CRES_DROPPED) begin
        if (cres.kind inside {GX_CLS_TABLE_READ, GX_CLS_LIST_READ, GX_CLS_COPY_READ}) begin
          class_read_responses++;
        end else begin
          class_write_responses++;
          if (class_b_times.size() != 0) begin
            void'(class_b_times.pop_front());
          end
        end
      end
      if (class_b_times.size() != 0 && cycle - class_b_times[0] > worst_write_wait) begin
        worst_write_wait = cycle - class_b_times[0];
        if (write_wait_bound != 0 && worst_write_wait == write_wait_bound + 1) begin
          fail($sformatf("a class write response waited more than %0d cycles", write_wait_bound));
        end
      end
      for (int e = 0; e < GX_EPOCHS; e++) begin
        epoch_seen[e] += int'(epoch_done[e]);
      end
      if (held_done_valid) begin
        held_seen[held_done_slot]++;
      end
      if (fault_valid) begin
        int found;
        found = -1;
        foreach (fault_expect[i]) begin
          if (found < 0 && fault_expect[i].host == fault.host && fault_expect[i].tag == fault.tag
              && fault_expect[i].info == fault.info) begin
            found = i;
          end
        end
        if (fault.code != GX_FAULT_HOST_MEM || found < 0) begin
          fail($sformatf(
               "unexpected fault code %0d host %0d tag %0d info %h",
               fault.code,
               fault.host,
               fault.tag,
               fault.info
               ));
        end else begin
          fault_expect.delete(found);
          faults_logged++;
        end
      end
      faults_lost += $countones(fault_lost);

      // Address channels
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        if (32'(axi_req.ar.id) < POOL) begin
          observe_host_access(axi_req.ar.id, axi_req.ar.addr[GX_AXI_ADDR_W-1:6], 1'b0);
        end else begin
          class_reads++;
          count_class(class_read_times, "read");
        end
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        if (32'(axi_req.aw.id) < POOL) begin
          observe_host_access(axi_req.aw.id, axi_req.aw.addr[GX_AXI_ADDR_W-1:6], 1'b1);
        end else begin
          class_writes++;
          count_class(class_write_times, "write");
        end
      end

      // Lines whose memory access finished
      if (axi_rsp.r_valid && axi_req.r_ready && 32'(axi_rsp.r.id) < POOL) begin
        finish_access(unfinished_read, id_line[axi_rsp.r.id]);
      end
      if (axi_rsp.b_valid && axi_req.b_ready && 32'(axi_rsp.b.id) < POOL) begin
        finish_access(unfinished_write, id_line[axi_rsp.b.id]);
      end

      // Pool keeps every host's reservation
      reserved = 0;
      for (int h = 0; h < HOSTS; h++) begin
        reserved += (outstanding_host[h] > int'(regs.host[h].tracker_min)) ?
            outstanding_host[h] : int'(regs.host[h].tracker_min);
        if (low_backlog[h] > backlog[h]) begin
          low_backlog[h] = backlog[h];
        end
      end
      if (reserved > POOL) begin
        fail($sformatf("trackers in use and reserved add up to %0d", reserved));
      end
    end
  end

  // End a phase that stops making progress
  always @(posedge clk) begin
    if (phase_name != "" && cycle - phase_start > PHASE_LIMIT) begin
      fail($sformatf("phase %s still running after %0d cycles", phase_name, PHASE_LIMIT));
      $display("%0t FAIL %s", $time, phase_name);
      $display("%0d passed, %0d failed", passed_phases, failed_phases + 1);
      $fatal(1, "channel testbench stopped by its watchdog");
    end
  end

  // Quiet in reset and in the first cycle after it
  logic reset_seen;
  always @(posedge clk) begin
    reset_seen <= rst_n;
    if (!rst_n || !reset_seen) begin
      if (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid || axi_req.r_ready
          || axi_req.b_ready || cpl_valid != '0 || cres_valid || held_done_valid || xq_release != '0
          || creq_ready != '0 || fault_valid) begin
        fail("output active in reset or in the first cycle after it");
      end
    end
  end

  // Handshake rules at the AXI port
  gx_axi_req_t last_req;
  logic last_ar_wait;
  logic last_aw_wait;
  logic last_w_wait;
  always @(posedge clk) begin
    if (rst_n) begin
      if (last_ar_wait && (!axi_req.ar_valid || axi_req.ar != last_req.ar)) begin
        fail("AR changed before it was accepted");
      end
      if (last_aw_wait && (!axi_req.aw_valid || axi_req.aw != last_req.aw)) begin
        fail("AW changed before it was accepted");
      end
      if (last_w_wait && (!axi_req.w_valid || axi_req.w != last_req.w)) begin
        fail("W changed before it was accepted");
      end
    end
    last_req <= axi_req;
    last_ar_wait <= rst_n && axi_req.ar_valid && !axi_rsp.ar_ready;
    last_aw_wait <= rst_n && axi_req.aw_valid && !axi_rsp.aw_ready;
    last_w_wait <= rst_n && axi_req.w_valid && !axi_rsp.w_ready;
  end

  // Stimulus generators

  function automatic int take_tag(int unsigned host);
    for (int tries = 0; tries < 8; tries++) begin
      int tag;
      tag = int'(draw(0, 255));
      if (!tag_busy[host*256+tag]) begin
        tag_busy[host*256+tag] = 1'b1;
        return tag;
      end
    end
    for (int tag = 0; tag < 256; tag++) begin
      if (!tag_busy[host*256+tag]) begin
        tag_busy[host*256+tag] = 1'b1;
        return tag;
      end
    end
    return -1;
  endfunction

  function automatic int take_wdb(int unsigned host);
    for (int i = 0; i < WDB_ENTRIES; i++) begin
      int index;
      index = (i + int'(draw(0, WDB_ENTRIES - 1))) % WDB_ENTRIES;
      if (!wdb_busy[host*WDB_ENTRIES+index]) begin
        wdb_busy[host*WDB_ENTRIES+index] = 1'b1;
        return index;
      end
    end
    return -1;
  endfunction

  // Queue one host request, waiting for a tag and write-data entry
  task automatic queue_request(
      int unsigned host, gx_xkind_e kind, caddr_t caddr, int unsigned epoch = 0, logic held = 1'b0,
      logic dest = 1'b0, logic pair = 1'b0, int unsigned slot = 0, int unsigned line = 0,
      logic drop = 1'b0, int tag_in = -1, int wdb_in = -1, output int tag_out, output int wdb_out);
    item_t item;
    int tag;
    int wdb;
    int queue;
    queue = int'(bank_of(caddr, BANKS)) * HOSTS + int'(host);
    while (pending[queue].size() >= 4) begin
      @(posedge clk);
    end
    tag = tag_in;
    while (tag < 0) begin
      tag = take_tag(host);
      if (tag < 0) begin
        @(posedge clk);
      end
    end
    wdb = wdb_in;
    if (kind == GX_XQ_WRITE) begin
      while (wdb < 0) begin
        wdb = take_wdb(host);
        if (wdb < 0) begin
          @(posedge clk);
        end
      end
    end
    item = '0;
    item.x.kind = kind;
    item.x.host = GX_HOST_W'(host);
    item.x.tag = GX_TAG_W'(tag);
    item.x.wdb_index = (wdb < 0) ? '0 : GX_WDB_W'(wdb);
    item.x.caddr = caddr;
    item.x.epoch = GX_EPOCH_W'(epoch);
    item.x.pair = pair;
    item.x.dest = dest;
    item.x.held = held;
    item.x.slot = GX_SLOT_W'(slot);
    item.x.line = GX_LINE_W'(line);
    item.drop = drop;
    if (kind == GX_XQ_WRITE) begin
      if (wdb_in < 0) begin
        wdb_data[host*WDB_ENTRIES+wdb] = random_line();
        wdb_strb[host*WDB_ENTRIES+wdb] = random_strobe();
      end
      item.data = wdb_data[host*WDB_ENTRIES+wdb];
      item.strb = wdb_strb[host*WDB_ENTRIES+wdb];
    end
    pending[queue].push_back(item);
    tag_out = tag;
    wdb_out = wdb;
  endtask

  task automatic queue_simple(int unsigned host, gx_xkind_e kind, caddr_t caddr);
    int tag;
    int wdb;
    queue_request(host, kind, caddr, draw(0, GX_EPOCHS - 1), 1'b0, 1'b0, 1'b0, 0, 0, 1'b0, -1, -1,
                  tag, wdb);
  endtask

  // Queue one class request on a port
  task automatic queue_class(int unsigned port, logic write, logic charge = 1'b0,
                             int unsigned charge_host = 0);
    gx_creq_t request;
    int index;
    int key;
    logic bad;
    while (class_pending[port].size() >= 4) begin
      @(posedge clk);
    end
    index = -1;
    while (index < 0) begin
      int probe;
      probe = int'(draw(0, CLASS_LINES - 1));
      if (!class_line_busy[probe]) begin
        index = probe;
      end else begin
        @(posedge clk);
      end
    end
    class_line_busy[index] = 1'b1;
    class_sequence++;
    request = '0;
    request.caddr = class_line(index);
    request.charge_valid = charge;
    request.charge_host = GX_HOST_W'(charge_host);
    if (port == MIGRATE_PORT) begin
      request.kind   = GX_CLS_COPY_WRITE;
      request.unit   = GX_SRC_MIGRATE;
      request.source = 10'(class_sequence) | 10'h200;
    end else if (port == EPOCH_PORT) begin
      request.kind   = write ? GX_CLS_LIST_WRITE : GX_CLS_LIST_READ;
      request.unit   = GX_SRC_EPOCH;
      request.source = 10'(class_sequence);
    end else begin
      request.kind   = write ? GX_CLS_TABLE_WRITE : GX_CLS_TABLE_READ;
      request.unit   = GX_SRC_WALKER;
      request.source = {2'(port), 8'(class_sequence)};
    end
    bad = poisoned(request.caddr);
    key = cres_key(request.kind, request.unit, request.source);
    if (cres_expect.exists(key)) begin
      class_line_busy[index] = 1'b0;
      return;
    end
    if (request.kind == GX_CLS_COPY_WRITE || write) begin
      request.data = random_line();
      cres_expect[key] = '{
          status: bad ? GX_CRES_ERROR : GX_CRES_OKAY,
          check: 1'b0,
          may_drop: 1'b0,
          must_drop: 1'b0,
          data: '0,
          class_index: 9'(index),
          class_busy: 1'b1
      };
      if (!bad) begin
        shadow[request.caddr] = request.data;
      end
    end else begin
      cres_expect[key] = '{
          status: bad ? GX_CRES_ERROR : GX_CRES_OKAY,
          check: !bad,
          may_drop: 1'b0,
          must_drop: 1'b0,
          data: shadow_load(request.caddr),
          class_index: 9'(index),
          class_busy: 1'b1
      };
    end
    class_pending[port].push_back(request);
  endtask

  // Random host traffic over a host's own lines
  task automatic host_traffic(int unsigned host, int count, int pages, int lines, int read_percent,
                              int base_page = 0);
    for (int i = 0; i < count; i++) begin
      caddr_t caddr;
      caddr = host_line(host, base_page + int'(draw(0, pages - 1)), draw(0, lines - 1));
      queue_simple(host, chance(read_percent) ? GX_XQ_READ : GX_XQ_WRITE, caddr);
    end
  endtask

  // Wait until every request has completed
  task automatic drain(string name);
    int waited;
    waited = 0;
    while (waited < DRAIN_LIMIT) begin
      logic idle;
      idle = (cpl_expect.size() == 0) && (cres_expect.size() == 0) && (memory_outstanding == 0);
      for (int q = 0; q < QUEUES; q++) begin
        idle &= (pending[q].size() == 0) && (credit[q] == DEPTH);
      end
      for (int p = 0; p < PORTS; p++) begin
        idle &= (class_pending[p].size() == 0);
      end
      if (idle) begin
        break;
      end
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    if (waited >= DRAIN_LIMIT) begin
      fail($sformatf(
           "%s did not drain: %0d completions, %0d class responses outstanding",
           name,
           cpl_expect.size(),
           cres_expect.size()
           ));
    end
    for (int q = 0; q < QUEUES; q++) begin
      if (credit[q] != DEPTH) begin
        fail($sformatf("sub-queue %0d holds %0d credits at the end", q, credit[q]));
      end
    end
    for (int e = 0; e < GX_EPOCHS; e++) begin
      if (epoch_seen[e] != epoch_expected[e]) begin
        fail($sformatf(
             "epoch %0d counted %0d completed halves, expected %0d",
             e,
             epoch_seen[e],
             epoch_expected[e]
             ));
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (held_seen[s] != held_expected[s]) begin
        fail($sformatf(
             "slot %0d resolved %0d held halves, expected %0d", s, held_seen[s], held_expected[s]));
      end
    end
    if (fault_expect.size() != faults_lost) begin
      fail($sformatf("%0d faults not logged, %0d reported lost", fault_expect.size(), faults_lost));
    end
    if (hol_cycles != 0) begin
      fail($sformatf(
           "a completion waited %0d cycles for a host that was not ready, other than right after a take",
           hol_cycles
           ));
    end
  endtask

  // Reset the block and the memory model together
  task automatic reset_block(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    clear_state();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic begin_phase(string name);
    $display("%0t phase %s", $time, name);
    phase_name = name;
    phase_start = cycle;
    phase_failures = failures;
    default_settings();
    reset_block(4);
    repeat (2) @(posedge clk);
  endtask

  task automatic end_phase(string name);
    if (memory_errors != 0) begin
      fail($sformatf("memory model reported %0d protocol errors", memory_errors));
    end
    if (failures == phase_failures) begin
      passed_phases++;
      $display("%0t PASS %s", $time, name);
    end else begin
      failed_phases++;
      $display("%0t FAIL %s (%0d errors)", $time, name, failures - phase_failures);
    end
  endtask

  // Phases

  // Mixed traffic from every host with class traffic on every port
  task automatic phase_basic();
    begin_phase("basic");
    for (int h = 0; h < HOSTS; h++) begin
      automatic int host = h;
      fork
        host_traffic(host, 250, 32, 64, 60);
      join_none
    end
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        for (int i = 0; i < 25; i++) begin
          queue_class(port, chance(40), chance(30), draw(0, HOSTS - 1));
        end
      join_none
    end
    wait fork;
    drain("basic");
    end_phase("basic");
  endtask

  // Dense traffic on a few lines per host
  task automatic phase_hazard();
    begin_phase("hazard");
    latency_min = 10;
    latency_max = 120;
    b_delay_max = 60;
    hazard_raw  = 0;
    hazard_war  = 0;
    hazard_waw  = 0;
    for (int h = 0; h < HOSTS; h++) begin
      automatic int host = h;
      fork
        host_traffic(host, 300, 2, 3, 50);
      join_none
    end
    wait fork;
    drain("hazard");
    $display(
        "%0t hazards appended: %0d read after write, %0d write after read, %0d write after write",
        $time, hazard_raw, hazard_war, hazard_waw);
    if (hazard_raw == 0 || hazard_war == 0 || hazard_waw == 0) begin
      fail("hazard phase did not cover all three directions");
    end
    end_phase("hazard");
  endtask

  // Delay from a sub-queue append to AR, and from an R beat to its completion
  // An append made at edge n is seen by the block in cycle n, and a signal
  // sampled at edge m was driven in cycle m - 1.
  task automatic phase_latency();
    begin_phase("latency");
    latency_min = 40;
    latency_max = 40;
    b_delay_max = 0;
    ready_percent = 100;
    append_percent = 100;
    for (int h = 0; h < HOSTS; h++) begin
      egress_keep_percent[h] = 100;
      egress_rise_percent[h] = 100;
    end
    repeat (20) @(posedge clk);
    measure_latency = 1'b1;
    for (int h = 0; h < HOSTS; h++) begin
      append_mark = -1;
      queue_simple(h, GX_XQ_READ, host_line(h, 3, h));
      while (append_mark < 0 || cpl_expect.size() != 0) begin
        @(posedge clk);
      end
      repeat (5) @(posedge clk);
      $display("%0t host %0d read: AR %0d cycles after the append, completion %0d cycles after R",
               $time, h, ar_mark - 1 - append_mark, cpl_mark - r_mark);
      if (ar_mark - 1 - append_mark > 3) begin
        fail($sformatf("AR came %0d cycles after the append, budget 3", ar_mark - 1 - append_mark));
      end
      if (cpl_mark - r_mark > 2) begin
        fail($sformatf("completion came %0d cycles after R, budget 2", cpl_mark - r_mark));
      end
    end
    measure_latency = 1'b0;
    drain("latency");
    end_phase("latency");
  endtask

  // Quantum of a host as the arbiter sees it
  function automatic int quantum(int unsigned host);
    return (regs.host[host].weight == '0) ? 1 : int'(regs.host[host].weight);
  endfunction

  // Longest wait between two read grants of a backlogged host, T(h) of Channel sharing
  function automatic int grant_bound(int unsigned host);
    int others;
    int total;
    int burst;
    int climb;
    others = 0;
    total  = 0;
    for (int i = 0; i < HOSTS; i++) begin
      total += quantum(i);
      if (i != int'(host)) begin
        others += quantum(i);
      end
    end
    burst = (regs.rate_burst == '0) ? 1 : int'(regs.rate_burst);
    climb = ((burst + 1) * total + quantum(host) - 1) / quantum(host);
    return (4096 * (climb + RATE_LAG + others) + 4095 + share) / (4096 - share);
  endfunction

  // Endless reads of fresh lines
  task automatic read_stream(int unsigned host, int unsigned first_page);
    int unsigned index;
    index = 0;
    while (!stop_traffic) begin
      queue_simple(host, GX_XQ_READ, host_line(host, first_page + index / 64, index % 64));
      index++;
    end
  endtask

  // Endless class requests on one port
  task automatic class_stream(int unsigned port, int write_percent, int charge_percent);
    while (!stop_traffic) begin
      queue_class(port, chance(write_percent), chance(charge_percent), draw(0, HOSTS - 1));
    end
  endtask

  // Bandwidth split by weight and the grant bound
  task automatic phase_weights();
    int weight[HOSTS];
    int total_weight;
    int total_grants;
    int largest;
    begin_phase("weights");
    weight = '{1, 2, 3, 4, 1, 1, 2, 4};
    total_weight = 0;
    largest = 0;
    for (int h = 0; h < HOSTS; h++) begin
      regs.host[h].weight = 8'(weight[h]);
      total_weight += weight[h];
      largest = (weight[h] > largest) ? weight[h] : largest;
    end
    latency_min = 30;
    latency_max = 50;
    b_delay_max = 0;
    ready_percent = 100;
    append_percent = 100;
    class_percent = 100;
    grant_percent = 100;
    for (int h = 0; h < HOSTS; h++) begin
      egress_keep_percent[h] = 100;
      egress_rise_percent[h] = 100;
      gap_bound[h] = grant_bound(h);
    end
    stop_traffic = 1'b0;
    for (int h = 0; h < HOSTS; h++) begin
      automatic int host = h;
      fork
        read_stream(host, 0);
      join_none
    end
    for (int p = 0; p < BANKS; p++) begin
      automatic int port = p;
      fork
        class_stream(port, 0, 0);
      join_none
    end
    repeat (1500) @(posedge clk);
    for (int h = 0; h < HOSTS; h++) begin
      last_grant[h]  = cycle;
      low_backlog[h] = 0;
    end
    count_grants = 1'b1;
    gap_check = 1'b1;
    repeat (6000) @(posedge clk);
    count_grants = 1'b0;
    gap_check = 1'b0;
    stop_traffic = 1'b1;
    wait fork;
    drain("weights");
    total_grants = 0;
    for (int h = 0; h < HOSTS; h++) begin
      total_grants += grants[h];
    end
    for (int h = 0; h < HOSTS; h++) begin
      real expected;
      expected = real'(total_grants) * real'(weight[h]) / real'(total_weight);
      $display("%0t host %0d weight %0d: %0d grants, %0.1f expected, worst gap %0d, bound %0d",
               $time, h, weight[h], grants[h], expected, worst_gap[h], gap_bound[h]);
      if (real'(grants[h]) < expected - real'(largest + 2)
          || real'(grants[h]) > expected + real'(largest + 2)) begin
        fail($sformatf("host %0d received %0d grants, expected %0.1f", h, grants[h], expected));
      end
      if (worst_gap[h] == 0) begin
        fail($sformatf("host %0d was never measured as backlogged", h));
      end
    end
    if (total_grants < 4500) begin
      fail($sformatf("only %0d host reads in 6000 cycles under full load", total_grants));
    end
    end_phase("weights");
  endtask

  // Tokens of one host, each (slot, line) outstanding once
  task automatic token_stream(int unsigned host, int unsigned slot);
    int unsigned line;
    line = 0;
    while (!stop_traffic) begin
      int key;
      int tag;
      int wdb;
      key = cres_key(GX_CLS_COPY_READ, GX_SRC_MIGRATE, {4'(slot), 6'(line)});
      while (token_busy.exists(
          key
      ) && !stop_traffic) begin
        @(posedge clk);
      end
      if (stop_traffic) begin
        break;
      end
      token_busy[key] = 1'b1;
      queue_request(host, GX_XQ_TOKEN, host_line(host, 900 + slot, line), 0, 1'b0, 1'b0, 1'b0, slot,
                    line, 1'b0, -1, -1, tag, wdb);
      tag_busy[host*256+tag] = 1'b0;
      line = (line + 1) % 64;
      repeat (draw(0, 20)) @(posedge clk);
    end
  endtask

  // Class share over sliding windows, with every class port busy
  task automatic phase_class(int unsigned share_value);
    string name;
    int read_start;
    int write_start;
    int start_cycle;
    int held_start;
    int held_cycles;
    int tag;
    int wdb;
    name = $sformatf("class share %0d", share_value);
    begin_phase(name);
    regs.class_share = 13'(share_value);
    share = int'(share_value);
    latency_min = 30;
    latency_max = 80;
    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        class_stream(port, 40, 30);
      join_none
    end
    for (int h = 0; h < 4; h++) begin
      automatic int host = h;
      fork
        token_stream(host, host);
        while (!stop_traffic) begin
          host_traffic(host, 1, 64, 64, 60);
          repeat (draw(0, 6)) @(posedge clk);
        end
      join_none
    end
    repeat (2 * WINDOW) @(posedge clk);

    // A held write behind its copy read while table reads fill the share
    slot_state[8].active = 1'b1;
    slot_state[8].host   = 3'd5;
    queue_request(5, GX_XQ_TOKEN, host_line(5, 700, 3), 0, 1'b0, 1'b0, 1'b0, 8, 3, 1'b0, -1, -1,
                  tag, wdb);
    tag_busy[5*256+tag] = 1'b0;
    queue_request(5, GX_XQ_WRITE, host_line(5, 700, 3), 1, 1'b1, 1'b0, 1'b1, 8, 3, 1'b0, -1, -1,
                  tag, wdb);
    queue_request(5, GX_XQ_WRITE, dest_line(5, 700, 3), 1, 1'b1, 1'b1, 1'b1, 8, 3, 1'b0, tag, wdb,
                  tag, wdb);
    held_start = cycle;
    while (cres_expect.exists(
        cres_key(GX_CLS_COPY_READ, GX_SRC_MIGRATE, {4'd8, 6'd3})
    ) || held_expected[8] == 0) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    slot_state[8].copied[3] = 1'b1;
    while (held_seen[8] < 2) begin
      @(posedge clk);
    end
    held_cycles = cycle - held_start;
    $display("%0t held write pair resolved %0d cycles after it was queued", $time, held_cycles);
    if (held_cycles > 2000) begin
      fail($sformatf("held write pair took %0d cycles under full table load", held_cycles));
    end

    read_start  = class_reads;
    write_start = class_writes;
    start_cycle = cycle;
    repeat (2 * WINDOW) @(posedge clk);
    $display("%0t class transfers in %0d cycles: %0d reads, %0d writes, share %0d per window",
             $time, cycle - start_cycle, class_reads - read_start, class_writes - write_start,
             share);
    if (class_reads - read_start < share * 2 * 9 / 10) begin
      fail($sformatf("class reads reached only %0d of %0d", class_reads - read_start, 2 * share));
    end
    if (class_writes - write_start < share * 2 * 9 / 10) begin
      fail($sformatf("class writes reached only %0d of %0d", class_writes - write_start, 2 * share
           ));
    end
    stop_traffic = 1'b1;
    wait fork;
    drain(name);
    end_phase(name);
  endtask

  // Class read data beside write responses at the full share
  task automatic phase_class_flow();
    int read_start;
    int write_start;
    int start_cycle;
    int read_count;
    int write_count;
    int flow_min;
    begin_phase("class flow");
    regs.class_share = 13'd4096;
    share = 4096;
    latency_min = 2;
    latency_max = 6;
    b_delay_max = 2;
    ready_percent = 100;
    class_percent = 100;

    // Bound the wait of a write response behind read data
    // Reads stop after the response has waited 15 cycles, and the reads
    // already issued can still return one beat per table tracker (16),
    // so 15 + 16 cycles plus a few pipeline stages is enough.
    write_wait_bound = 40;

    // Start table reads on every table port and copy writes
    stop_traffic = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        class_stream(port, (port == MIGRATE_PORT) ? 100 : 0, 0);
      join_none
    end
    repeat (500) @(posedge clk);

    // Measure one window
    read_start  = class_read_responses;
    write_start = class_write_responses;
    start_cycle = cycle;
    repeat (WINDOW) @(posedge clk);
    read_count  = class_read_responses - read_start;
    write_count = class_write_responses - write_start;
    $display("%0t class responses in %0d cycles: %0d reads, %0d writes, worst write wait %0d",
             $time, cycle - start_cycle, read_count, write_count, worst_write_wait);

    // Check the rates
    // The class issues one transfer every two cycles per direction and the
    // memory accepts every cycle, so each direction must deliver close to
    // half the window. The 5% margin covers what is in flight at either edge.
    flow_min = WINDOW / 2 * 95 / 100;
    if (read_count < flow_min) begin
      fail($sformatf("class read data reached only %0d of %0d", read_count, flow_min));
    end
    if (write_count < flow_min) begin
      fail($sformatf("class write responses reached only %0d of %0d", write_count, flow_min));
    end

    stop_traffic = 1'b1;
    wait fork;
    drain("class flow");
    write_wait_bound = 0;
    end_phase("class flow");
  endtask

  // Reservation kept while one host holds the whole shared pool
  task automatic phase_minima();
    begin_phase("minima");
    regs.host[1].tracker_min = 9'd16;
    regs.host[2].tracker_min = 9'd8;
    latency_min = 100;
    latency_max = 200;
    ready_percent = 100;
    egress_keep_percent[0] = 0;
    egress_rise_percent[0] = 0;
    stop_traffic = 1'b0;
    fork
      read_stream(0, 0);
    join_none
    repeat (1500) @(posedge clk);
    $display("%0t aggressor holds %0d trackers and takes no completions", $time,
             outstanding_host[0]);
    if (peak_outstanding[0] < POOL - 24 - 4) begin
      fail($sformatf("aggressor reached only %0d trackers", peak_outstanding[0]));
    end
    fork
      read_stream(1, 0);
      read_stream(2, 0);
    join_none
    repeat (800) @(posedge clk);
    $display("%0t victims hold %0d and %0d trackers at most", $time, peak_outstanding[1],
             peak_outstanding[2]);
    if (peak_outstanding[1] < 16 || peak_outstanding[2] < 8) begin
      fail("a victim did not get its reserved trackers");
    end
    if (completions[1] < 16 || completions[2] < 8) begin
      fail("a victim made no progress beside the aggressor");
    end
    stop_traffic = 1'b1;
    egress_rise_percent[0] = 100;
    wait fork;
    drain("minima");
    end_phase("minima");
  endtask

  // Per-host maxima under mixed load
  task automatic phase_maxima();
    int limit[HOSTS];
    begin_phase("maxima");
    limit = '{0, 0, 4, 12, 1, 0, 0, 0};
    for (int h = 0; h < HOSTS; h++) begin
      regs.host[h].tracker_max = 9'(limit[h]);
    end
    latency_min = 80;
    latency_max = 160;
    for (int h = 0; h < HOSTS; h++) begin
      automatic int host = h;
      fork
        host_traffic(host, (limit[host] != 0) ? 200 : 100, 64, 64, 50);
      join_none
    end
    wait fork;
    drain("maxima");
    for (int h = 0; h < HOSTS; h++) begin
      if (limit[h] != 0) begin
        $display("%0t host %0d peak %0d trackers, maximum %0d", $time, h, peak_outstanding[h],
                 limit[h]);
        if (peak_outstanding[h] != limit[h]) begin
          fail($sformatf(
               "host %0d peaked at %0d trackers, maximum %0d", h, peak_outstanding[h], limit[h]));
        end
      end
    end
    end_phase("maxima");
  endtask

  // Tokens and held pairs of a slot whose lines are being copied
  task automatic migrate_slot(int unsigned slot, int unsigned host, int lines, logic held_pairs,
                              logic early_write);
    int tag;
    int wdb;
    for (int line = 0; line < lines; line++) begin
      if (early_write) begin
        queue_request(host, GX_XQ_WRITE, host_line(host, 800 + slot, line), draw(0, 3), 1'b0, 1'b0,
                      1'b0, slot, line, 1'b0, -1, -1, tag, wdb);
      end
      if (held_pairs) begin
        token_busy[cres_key(GX_CLS_COPY_READ, GX_SRC_MIGRATE, {4'(slot), 6'(line)})] = 1'b1;
        queue_request(host, GX_XQ_TOKEN, host_line(host, 800 + slot, line), 0, 1'b0, 1'b0, 1'b0,
                      slot, line, 1'b0, -1, -1, tag, wdb);
        tag_busy[host*256+tag] = 1'b0;
      end
      queue_request(host, GX_XQ_WRITE, host_line(host, 800 + slot, line), draw(0, 3), held_pairs,
                    1'b0, 1'b1, slot, line, 1'b0, -1, -1, tag, wdb);
      queue_request(host, GX_XQ_WRITE, dest_line(host, 800 + slot, line), draw(0, 3), held_pairs,
                    1'b1, 1'b1, slot, line, held_pairs && slot_will_abort[slot], tag, wdb, tag,
                    wdb);
      queue_simple(host, GX_XQ_READ, host_line(host, 800 + slot, line));
    end
  endtask

  // Tokens with no held write behind them
  task automatic copy_lines(int unsigned slot, int unsigned host, int lines);
    int tag;
    int wdb;
    for (int line = 0; line < lines; line++) begin
      queue_simple(host, GX_XQ_WRITE, host_line(host, 850 + slot, line));
      token_busy[cres_key(GX_CLS_COPY_READ, GX_SRC_MIGRATE, {4'(slot), 6'(line)})] = 1'b1;
      queue_request(host, GX_XQ_TOKEN, host_line(host, 850 + slot, line), 0, 1'b0, 1'b0, 1'b0, slot,
                    line, 1'b0, -1, -1, tag, wdb);
      tag_busy[host*256+tag] = 1'b0;
    end
  endtask

  // Release each line once its copy read has returned
  task automatic release_lines(int unsigned slot, int lines);
    for (int line = 0; line < lines; line++) begin
      int key;
      key = cres_key(GX_CLS_COPY_READ, GX_SRC_MIGRATE, {4'(slot), 6'(line)});
      while (!token_done.exists(
          key
      )) begin
        @(posedge clk);
      end
      repeat (draw(0, 40)) @(posedge clk);
      slot_state[slot].copied[line] = 1'b1;
    end
  endtask

  task automatic phase_held();
    begin_phase("held");
    latency_min = 20;
    latency_max = 90;
    for (int s = 0; s < 6; s++) begin
      slot_state[s].active = (s != 5);
      slot_state[s].host   = 3'(s + 1);
      slot_will_abort[s]   = (s == 2 || s == 3);
    end
    slot_state[3].aborted = 1'b1;
    slot_state[4].copied  = '1;
    fork
      migrate_slot(0, 1, 12, 1'b1, 1'b1);
      migrate_slot(1, 2, 12, 1'b1, 1'b0);
      migrate_slot(2, 3, 12, 1'b1, 1'b1);
      migrate_slot(3, 4, 12, 1'b1, 1'b0);
      migrate_slot(4, 5, 12, 1'b0, 1'b1);
      release_lines(0, 12);
      release_lines(1, 12);
      begin
        repeat (draw(100, 300)) @(posedge clk);
        slot_state[2].aborted = 1'b1;
      end
      host_traffic(6, 200, 16, 64, 60);
      host_traffic(7, 200, 16, 64, 60);
    join
    drain("held");
    for (int s = 0; s < 6; s++) begin
      slot_will_abort[s] = 1'b0;
    end
    end_phase("held");
  endtask

  // Error responses on poisoned lines
  task automatic phase_errors();
    begin_phase("errors");
    poison_enable = 1'b1;
    poison_mask = caddr_t'(6'h3f);
    poison_match = caddr_t'(6'd13);
    slot_state[6].active = 1'b1;
    for (int h = 0; h < HOSTS; h++) begin
      automatic int host = h;
      fork
        host_traffic(host, 150, 8, 32, 50);
      join_none
    end
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        for (int i = 0; i < 40; i++) begin
          queue_class(port, chance(50));
        end
      join_none
    end
    fork
      migrate_slot(6, 2, 20, 1'b0, 1'b1);
      copy_lines(7, 3, 20);
    join_none
    wait fork;
    drain("errors");
    end_phase("errors");
  endtask

  // Every host access fails, under mixed traffic of every host
  // Read and write errors then often come in the same cycle, and each fault
  // must be logged or reported lost.
  task automatic phase_all_errors();
    begin_phase("all errors");
    // Poison every line in the host region
    poison_enable = 1'b1;
    poison_mask   = caddr_t'({3'b111, 27'd0});
    poison_match  = caddr_t'({REGION_HOST, 27'd0});
    for (int h = 0; h < HOSTS; h++) begin
      automatic int host = h;
      fork
        host_traffic(host, 200, 16, 64, 50);
      join_none
    end
    wait fork;
    drain("all errors");
    $display("%0t all errors: %0d faults logged, %0d reported lost", $time, faults_logged,
             faults_lost);
    end_phase("all errors");
  endtask

  // Reset with traffic in flight, then an access in the first cycle after it
  task automatic phase_reset();
    item_t item;
    gx_creq_t request;
    int in_flight;
    begin_phase("reset");
    latency_min = 40;
    latency_max = 120;
    stop_traffic = 1'b0;
    slot_state[9].active = 1'b1;
    for (int h = 0; h < HOSTS; h++) begin
      automatic int host = h;
      fork
        while (!stop_traffic) begin
          host_traffic(host, 1, 32, 64, 60);
        end
      join_none
    end
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        class_stream(port, 40, 30);
      join_none
    end
    fork
      token_stream(2, 9);
    join_none
    repeat (draw(1500, 2500)) @(posedge clk);
    stop_traffic = 1'b1;
    wait fork;
    in_flight = memory_outstanding;
    $display("%0t reset with %0d memory accesses and %0d completions outstanding", $time,
             in_flight, cpl_expect.size());
    if (in_flight < 20) begin
      fail("reset phase did not have traffic in flight");
    end

    @(negedge clk);
    rst_n = 1'b0;
    clear_state();
    repeat (3) @(negedge clk);
    item = '0;
    item.x.kind = GX_XQ_READ;
    item.x.host = 3'd1;
    item.x.tag = 8'd7;
    item.x.caddr = host_line(1, 5, 9);
    item.x.epoch = 2'd1;
    tag_busy[1*256+7] = 1'b1;
    request = '0;
    request.kind = GX_CLS_TABLE_READ;
    request.unit = GX_SRC_WALKER;
    request.source = 10'h3c1;
    request.caddr = class_line(17);
    class_line_busy[17] = 1'b1;
    cres_expect[cres_key(
        request.kind, request.unit, request.source
    )] =
    '{
        status: GX_CRES_OKAY,
        check: 1'b1,
        may_drop: 1'b0,
        must_drop: 1'b0,
        data: shadow_load(request.caddr),
        class_index: 9'd17,
        class_busy: 1'b1
    };
    first_item = item;
    first_append = 1'b1;
    first_creq = request;
    first_request = 1'b1;
    rst_n = 1'b1;

    stop_traffic = 1'b0;
    for (int h = 0; h < HOSTS; h++) begin
      automatic int host = h;
      fork
        host_traffic(host, 120, 32, 64, 60);
      join_none
    end
    wait fork;
    drain("reset");
    end_phase("reset");
  endtask

  // One host drains its completions slowly
  task automatic phase_slow_egress();
    int start_cycle;
    int others;
    begin_phase("slow egress");
    for (int h = 0; h < HOSTS; h++) begin
      regs.host[h].tracker_min = 9'd16;
      egress_keep_percent[h]   = 90;
      egress_rise_percent[h]   = 90;
    end
    egress_keep_percent[0] = 0;
    egress_rise_percent[0] = 3;
    start_cycle = cycle;
    fork
      host_traffic(0, 150, 64, 64, 70);
    join_none
    for (int h = 1; h < HOSTS; h++) begin
      automatic int host = h;
      fork
        host_traffic(host, 250, 64, 64, 70);
      join_none
    end
    repeat (2500) @(posedge clk);
    others = 0;
    for (int h = 1; h < HOSTS; h++) begin
      others += completions[h];
    end
    $display("%0t slow host completed %0d, the others %0d in %0d cycles", $time, completions[0],
             others, cycle - start_cycle);
    if (others < 7 * 250 * 9 / 10) begin
      fail($sformatf("other hosts completed only %0d requests beside a slow host", others));
    end
    wait fork;
    drain("slow egress");
    end_phase("slow egress");
  endtask

  initial begin
    logic [63:0] seed;
    string only;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 64'd1;
    end
    rng = mix64(seed);
    cycle = 0;
    phase_name = "";
    phase_start = 0;
    failures = 0;
    passed_phases = 0;
    failed_phases = 0;
    default_settings();
    clear_state();
    first_append  = 1'b0;
    first_request = 1'b0;

    if (!$value$plusargs("phase=%s", only)) begin
      only = "";
    end
    measure_latency = 1'b0;
    if (only == "" || only == "latency") phase_latency();
    if (only == "" || only == "basic") phase_basic();
    if (only == "" || only == "hazard") phase_hazard();
    if (only == "" || only == "weights") phase_weights();
    if (only == "" || only == "class") phase_class(512);
    if (only == "" || only == "class") phase_class(100);
    if (only == "" || only == "minima") phase_minima();
    if (only == "" || only == "maxima") phase_maxima();
    if (only == "" || only == "held") phase_held();
    if (only == "" || only == "errors") phase_errors();
    if (only == "" || only == "all_errors") phase_all_errors();
    if (only == "" || only == "reset") phase_reset();
    if (only == "" || only == "slow") phase_slow_egress();
    if (only == "" || only == "flow") phase_class_flow();

    $display("%0d passed, %0d failed", passed_phases, failed_phases);
    if (failed_phases != 0) begin
      $fatal(1, "channel testbench failed");
    end
    $finish;
  end

endmodule
