// Remap bank unit testbench

`timescale 1ns / 1ps

module gx_remap_tb #(
    parameter bit LARGE = 1'b0
);
  import gx_pkg::*;

  // Configuration under test
  localparam gx_cfg_t STRESS_CFG = '{
      hosts: 4,
      near_chans: 2,
      far_chans: 2,
      banks: 4,
      sets: 8,
      ways: 4,
      mshrs: 8,
      writebacks: 4,
      slots: 4,
      trackers: 256,
      table_trackers: 16,
      copy_trackers: 16,
      extents: 8,
      candidates: 64,
      ingress_depth: 16,
      wdb_entries: 64,
      rsp_entries: 128,
      bank_queue_depth: 4,
      xq_depth: 4,
      class_depth: 4,
      copy_lines_near: 24,
      copy_lines_far: 64,
      write_queue_depth: 2,
      stack_top: 64,
      dfq_top: 32,
      pin_entries: 64,
      cmd_depth: 8,
      fault_depth: 32,
      sketch_rows: 4,
      sketch_cols: 1024,
      cold_candidates: 16
  };
  localparam gx_cfg_t CFG = LARGE ? GX_CFG_LARGE : STRESS_CFG;
  localparam int BANK = LARGE ? 1 : 2;
  localparam int MISS_PER_HOST = LARGE ? 8 : 4;
  localparam int HOSTS = CFG.hosts;
  localparam int NN = CFG.near_chans;
  localparam int NF = CFG.far_chans;
  localparam int NC = NN + NF;
  localparam int SLOTS = CFG.slots;
  localparam int SETS = CFG.sets;
  localparam int WAYS = CFG.ways;
  localparam int POOL_PAGES = LARGE ? 65536 : 16384;
  localparam int TLINES = POOL_PAGES / 16;
  localparam int NORMAL_LINES = LARGE ? TLINES : TLINES / 2;
  localparam int TABLE_BASE = 'h100;
  localparam int NEAR_BASE = 'h1_0000;
  localparam int FAR_BASE = 'h10_0000;
  localparam int MAX_TAGS = 256;

  // Clock, reset and cycle count
  logic clk;
  logic rst_n;
  longint cycle;
  int passed;
  int failed;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  gx_regs_t regs;
  logic [HOSTS-1:0] dreq_valid;
  logic [HOSTS-1:0] dreq_ready;
  gx_dreq_t [HOSTS-1:0] dreq;
  logic mop_valid;
  gx_mop_t mop;
  logic [HOSTS-1:0] mop_ready;
  gx_slot_view_t [SLOTS-1:0] slot_view;
  logic mev_valid;
  gx_mev_t mev;
  logic scan_valid;
  logic scan_ready;
  gx_scan_t scan;
  logic scan_done_valid;
  gx_scan_result_t scan_done;
  logic touch_valid;
  gx_touch_t touch;
  logic [NC-1:0] xq_valid;
  gx_xreq_t [NC-1:0] xq;
  logic [NC-1:0][HOSTS-1:0] xq_release;
  logic [GX_EPOCH_W-1:0] epoch_current;
  logic [1:0] epoch_add;
  logic [NN-1:0] creq_valid;
  logic [NN-1:0] creq_ready;
  logic [NN-1:0] memory_ready;
  logic [NN-1:0][HOSTS-1:0] creq_host_ready;
  gx_creq_t [NN-1:0] creq;
  logic [NN-1:0] cres_valid;
  gx_cres_t [NN-1:0] cres;
  logic [HOSTS-1:0] terr_valid;
  logic [HOSTS-1:0] terr_ready;
  gx_derr_t [HOSTS-1:0] terr;
  logic fault_valid;
  gx_fault_t fault;
  logic [NN:0] fault_lost;
  logic fatal_set;
  logic init_start;
  logic init_done;

  gx_remap_bank #(
      .CFG(CFG),
      .BANK(BANK),
      .MISS_PER_HOST(MISS_PER_HOST)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .dreq_valid(dreq_valid),
      .dreq_ready(dreq_ready),
      .dreq(dreq),
      .mop_valid(mop_valid),
      .mop(mop),
      .mop_ready(mop_ready),
      .slot_view(slot_view),
      .mev_valid(mev_valid),
      .mev(mev),
      .scan_valid(scan_valid),
      .scan_ready(scan_ready),
      .scan(scan),
      .scan_done_valid(scan_done_valid),
      .scan_done(scan_done),
      .touch_valid(touch_valid),
      .touch(touch),
      .xq_valid(xq_valid),
      .xq(xq),
      .xq_release(xq_release),
      .epoch_current(epoch_current),
      .epoch_add(epoch_add),
      .creq_valid(creq_valid),
      .creq_ready(creq_ready),
      .creq_host_ready(creq_host_ready),
      .creq(creq),
      .cres_valid(cres_valid),
      .cres(cres),
      .terr_valid(terr_valid),
      .terr_ready(terr_ready),
      .terr(terr),
      .fault_valid(fault_valid),
      .fault(fault),
      .fault_lost(fault_lost),
      .fatal_set(fatal_set),
      .init_start(init_start),
      .init_done(init_done)
  );

  // Host number as an index
  function automatic int host_of(logic [GX_HOST_W-1:0] host);
    return int'(host);
  endfunction

  // Checks
  task automatic check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("check failed at cycle %0d: %s", cycle, message);
    end
  endtask

  // Table geometry, written from the specification
  function automatic int line_bank(int tline);
    return (tline ^ (tline >> 2) ^ (tline >> 4)) & 3;
  endfunction

  function automatic int line_set(int tline);
    return (tline >> 2) % SETS;
  endfunction

  function automatic int line_owner(int tline);
    return (tline >> 5) % HOSTS;
  endfunction

  function automatic logic [31:0] init_entry(int page);
    return {1'b0, 1'b0, 1'b1, 29'(page)};
  endfunction

  // A set whose every way holds a locked line, where misses fail
  function automatic bit locked_set_of(int tline);
    int count;
    count = 0;
    for (int other = 0; other < TLINES; other++) begin
      if (line_bank(
              other
          ) == BANK && line_set(
              other
          ) == line_set(
              tline
          ) && locked_line[other]) begin
        count++;
      end
    end
    return count >= WAYS;
  endfunction

  // Channel and channel line address of a frame line
  function automatic void frame_place(input logic far, input int frame, input int line,
                                      output int chan, output longint caddr);
    if (!far) begin
      chan  = frame % NN;
      caddr = ((longint'(NEAR_BASE) + longint'(frame) / longint'(NN)) * 64) + longint'(line);
    end else begin
      chan  = NN + frame % NF;
      caddr = ((longint'(FAR_BASE) + longint'(frame) / longint'(NF)) * 64) + longint'(line);
    end
  endfunction

  // Reference state
  gx_entry_t ref_table[POOL_PAGES];
  bit locked_line[TLINES];
  int locked_sets;

  // Requests in flight, by host and tag
  typedef struct {
    bit write;
    int page;
    int line;
    int wdb;
    longint accepted;
  } request_t;

  request_t outstanding[HOSTS][MAX_TAGS];
  bit tag_busy[HOSTS][MAX_TAGS];
  bit tag_accepted[HOSTS][MAX_TAGS];
  int accepted_order[HOSTS][$];
  int translate_log[$];
  int terr_count;
  int translated_count;
  int token_count;
  int hit_latency;
  longint last_translate_cycle[HOSTS][MAX_TAGS];

  typedef struct {
    int host;
    int tag;
    bit write;
    int page;
    int line;
    int wdb;
  } send_t;

  send_t send_queue[HOSTS][$];

  // Cold scanner model, one visit at a time
  int visit_line;
  bit visit_accepted;
  int visit_rate;
  int visits_done;
  int visit_errors;
  logic [15:0] last_cold;
  bit last_visit_error;

  // Far accesses seen
  int touch_count;
  int touch_pair_source;
  int touch_pair_dest;

  // Migration engine model
  typedef struct {
    bit allocated;
    bit installed;
    bit active;
    int page;
    int host;
    gx_tier_e src_tier;
    int src_frame;
    gx_tier_e dst_tier;
    int dst_frame;
    bit copying[64];
    longint copied_at[64];
    int tokens_sent;
    int copied_count;
    bit hold_commit;
    bit abort_wanted;
    bit op_pending;
    gx_mop_kind_e pending_kind;
    int pending_line;
    int token_pending;
  } slot_t;

  slot_t slots[SLOTS];

  function automatic slot_t empty_slot();
    slot_t slot;
    slot.allocated = 0;
    slot.installed = 0;
    slot.active = 0;
    slot.page = 0;
    slot.host = 0;
    slot.src_tier = GX_TIER_NEAR;
    slot.src_frame = 0;
    slot.dst_tier = GX_TIER_NEAR;
    slot.dst_frame = 0;
    for (int line = 0; line < 64; line++) begin
      slot.copying[line]   = 0;
      slot.copied_at[line] = 64'h7fff_ffff_ffff_ffff;
    end
    slot.tokens_sent = 0;
    slot.copied_count = 0;
    slot.hold_commit = 0;
    slot.abort_wanted = 0;
    slot.op_pending = 0;
    slot.pending_kind = GX_MOP_INSTALL;
    slot.pending_line = 0;
    slot.token_pending = 0;
    return slot;
  endfunction
  gx_mop_t mop_queue[$];
  int next_near_frame;
  int next_far_frame;
  int migrations_done;
  int aborts_done;
  bit page_migrating[POOL_PAGES];
  int mev_fetch_errors;

  // Table memory model state
  typedef struct {
    int chan;
    bit write;
    int tline;
    logic [511:0] data;
    logic [GX_SOURCE_W-3:0] source;
    longint due;
  } memory_request_t;

  logic [511:0] memory[int];
  memory_request_t memory_pending[$];
  int memory_reads[int];
  int memory_writes[int];
  bit read_error_armed[int];
  bit write_error_armed[int];
  int read_errors_fired[int];
  int write_errors_fired;
  int extra_read_delay[int];
  int extra_write_delay[int];
  bit release_write[int];
  bit hold_write[int];
  bit init_error_armed[int];
  int init_errors_fired;
  bit hold_read[int];
  int read_latency_max;
  int write_latency_max;
  int memory_ready_percent;
  int host_ready_percent;
  logic [HOSTS-1:0] host_ready_force_low;
  bit foreign_responses;

  // Stimulus knobs
  int send_percent;
  int mop_percent;
  int release_percent;
  int terr_ready_percent;
  bit release_stall;
  bit stall_enable;
  int stall_left;
  int fault_read_count;
  int fault_write_count;
  int fatal_count;
  int fault_hosts[$];
  logic [GX_AXI_ADDR_W-1:0] fault_write_info[$];
  int fault_lost_count;

  // Host drivers
  always @(posedge clk) begin
    if (!rst_n) begin
      dreq_valid <= '0;
      dreq <= '0;
    end else begin
      for (int host = 0; host < HOSTS; host++) begin
        if (dreq_valid[host] && dreq_ready[host]) begin
          request_t request;
          request.write = (dreq[host].op == GX_OP_WRITE);
          request.page = int'(dreq[host].page);
          request.line = int'(dreq[host].line);
          request.wdb = int'(dreq[host].wdb_index);
          request.accepted = cycle;
          outstanding[host][dreq[host].tag] = request;
          tag_accepted[host][dreq[host].tag] = 1'b1;
          accepted_order[host].push_back(int'(dreq[host].tag));
          void'(send_queue[host].pop_front());
        end
        if (!(dreq_valid[host] && !dreq_ready[host])) begin
          if (send_queue[host].size() != 0 && ($urandom % 100) < send_percent) begin
            send_t item;
            item = send_queue[host][0];
            dreq_valid[host] <= 1'b1;
            dreq[host].op <= item.write ? GX_OP_WRITE : GX_OP_READ;
            dreq[host].tag <= GX_TAG_W'(item.tag);
            dreq[host].page <= GX_POOL_PAGE_W'(item.page);
            dreq[host].line <= GX_LINE_W'(item.line);
            dreq[host].wdb_index <= GX_WDB_W'(item.wdb);
          end else begin
            dreq_valid[host] <= 1'b0;
          end
        end
      end
    end
  end

  // Migration operation driver
  always @(posedge clk) begin
    if (!rst_n) begin
      mop_valid <= 1'b0;
      mop <= '0;
    end else begin
      if (mop_valid && mop_ready[host_of(mop.host)]) begin
        void'(mop_queue.pop_front());
      end
      if (!(mop_valid && !mop_ready[host_of(mop.host)])) begin
        if (mop_queue.size() != 0 && ($urandom % 100) < mop_percent) begin
          mop_valid <= 1'b1;
          mop <= mop_queue[0];
        end else begin
          mop_valid <= 1'b0;
        end
      end
    end
  end

  // Sub-queue entries drained by the channels, and error completions taken
  int queued[NC][HOSTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      xq_release <= '0;
      terr_ready <= '0;
      for (int chan = 0; chan < NC; chan++) begin
        for (int host = 0; host < HOSTS; host++) begin
          queued[chan][host] = 0;
        end
      end
    end else begin
      // Channels that stop draining for a while
      if (stall_left > 0) begin
        stall_left--;
      end else if (stall_enable && ($urandom % 1000) < 3) begin
        stall_left = 20 + $urandom % 300;
      end
      release_stall = (stall_left > 0);
      for (int chan = 0; chan < NC; chan++) begin
        for (int host = 0; host < HOSTS; host++) begin
          queued[chan][host] -= int'(xq_release[chan][host]);
          xq_release[chan][host] <= !release_stall && queued[chan][host] > 0
              && ($urandom % 100) < release_percent;
        end
      end
      for (int chan = 0; chan < NC; chan++) begin
        if (xq_valid[chan]) begin
          queued[chan][host_of(xq[chan].host)]++;
        end
      end
      for (int host = 0; host < HOSTS; host++) begin
        terr_ready[host] <= ($urandom % 100) < terr_ready_percent;
      end
    end
  end

  // Epoch changes now and then
  always @(posedge clk) begin
    if (($urandom % 500) == 0) begin
      epoch_current <= epoch_current + 2'd1;
    end
  end

  // Expected translation of one host request
  task automatic check_translation(input int host, input int tag, input gx_xreq_t halves[$],
                                   input int channels[$]);
    request_t request;
    gx_entry_t entry;
    int slot_index;
    bit pair;
    bit held;
    int source_chan;
    longint source_caddr;
    int dest_chan;
    longint dest_caddr;
    int seen_source;
    int seen_dest;
    int tline;

    if (!tag_accepted[host][tag]) begin
      check(0, $sformatf("translation of host %0d tag %0d that is not outstanding", host, tag));
      return;
    end
    request = outstanding[host][tag];
    tline   = request.page / 16;
    entry   = ref_table[request.page];
    frame_place(entry.tier, int'(entry.frame), request.line, source_chan, source_caddr);

    // A write to a line under copy goes to both frames
    pair = 0;
    held = 0;
    slot_index = -1;
    if (request.write && entry.migrating) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slots[slot].active && slots[slot].page == request.page) begin
          slot_index = slot;
        end
      end
      if (slot_index >= 0) begin
        bit copied;
        copied = slots[slot_index].copied_at[request.line] <= cycle - 2;
        pair   = slots[slot_index].copying[request.line] || copied;
        held   = pair && !copied;
        frame_place(slots[slot_index].dst_tier, slots[slot_index].dst_frame, request.line,
                    dest_chan, dest_caddr);
      end
    end

    // One far access per request, on the source frame when it is far
    begin
      bit expect_touch;
      int touch_frame;
      expect_touch = 0;
      touch_frame  = 0;
      if (entry.tier == GX_TIER_FAR) begin
        expect_touch = 1;
        touch_frame  = int'(entry.frame);
        touch_pair_source += int'(pair);
      end else if (pair && slots[slot_index].dst_tier == GX_TIER_FAR) begin
        expect_touch = 1;
        touch_frame  = slots[slot_index].dst_frame;
        touch_pair_dest++;
      end
      check(touch_valid == expect_touch, $sformatf(
            "host %0d tag %0d page %0d touch %0d, expected %0d",
            host,
            tag,
            request.page,
            touch_valid,
            expect_touch
            ));
      if (expect_touch && touch_valid) begin
        check(
            int'(touch.host) == host && int'(touch.page) == request.page
                && int'(touch.far_chan) == touch_frame % NF,
            $sformatf(
            "touch host %0d page %0d channel %0d, expected %0d %0d %0d",
            touch.host,
            touch.page,
            touch.far_chan,
            host,
            request.page,
            touch_frame % NF
            ));
        touch_count++;
      end
    end

    seen_source = 0;
    seen_dest   = 0;
    foreach (halves[index]) begin
      gx_xreq_t half;
      half = halves[index];
      check(half.kind == (request.write ? GX_XQ_WRITE : GX_XQ_READ), $sformatf(
            "host %0d tag %0d kind", host, tag));
      check(int'(half.wdb_index) == request.wdb, "write-data index");
      check(int'(half.line) == request.line, "line in page");
      check(half.epoch == epoch_current, "epoch tag");
      check(half.pair == pair, $sformatf(
            "host %0d tag %0d page %0d pair flag %0d, expected %0d",
            host,
            tag,
            request.page,
            half.pair,
            pair
            ));
      check(half.held == held, $sformatf(
            "host %0d tag %0d held flag %0d, expected %0d", host, tag, half.held, held));
      if (pair) begin
        check(int'(half.slot) == slot_index, "slot of a paired write");
      end
      if (!half.dest) begin
        seen_source++;
        check(channels[index] == source_chan, "channel of the source half");
        check(longint'(half.caddr) == source_caddr, $sformatf(
              "host %0d tag %0d page %0d caddr %h, expected %h (entry %h)",
              host,
              tag,
              request.page,
              half.caddr,
              source_caddr,
              entry
              ));
      end else begin
        seen_dest++;
        check(pair, "destination half of an unpaired request");
        check(channels[index] == dest_chan, "channel of the destination half");
        check(longint'(half.caddr) == dest_caddr, "destination caddr");
      end
    end
    check(seen_source == 1 && seen_dest == (pair ? 1 : 0), $sformatf(
          "host %0d tag %0d halves %0d+%0d", host, tag, seen_source, seen_dest));

    // Same-line order of one host
    for (int index = 0; index < accepted_order[host].size(); index++) begin
      int other;
      other = accepted_order[host][index];
      if (other == tag) begin
        accepted_order[host].delete(index);
        break;
      end
      if (outstanding[host][other].page == request.page
          && outstanding[host][other].line == request.line) begin
        check(0, $sformatf(
              "host %0d tag %0d passed tag %0d on page %0d line %0d",
              host,
              tag,
              other,
              request.page,
              request.line
              ));
        break;
      end
    end

    // Set the access bit of a near entry
    if (entry.tier == GX_TIER_NEAR) begin
      ref_table[request.page].accessed = 1'b1;
    end
    tag_accepted[host][tag] = 1'b0;
    tag_busy[host][tag] = 1'b0;
    translated_count++;
    translate_log.push_back(host * MAX_TAGS + tag);
    last_translate_cycle[host][tag] = cycle;
  endtask

  // Migration events
  task automatic check_event(input gx_mev_t event_value, input bit held_seen);
    int slot;
    slot = int'(event_value.slot);
    unique case (event_value.kind)
      GX_MEV_HELD: check(held_seen, "HELD event without a held pair");
      GX_MEV_INSTALLED, GX_MEV_INSTALL_FAIL: begin
        gx_entry_t entry;
        bit ok;
        check(slots[slot].op_pending && slots[slot].pending_kind == GX_MOP_INSTALL,
              "install event without an install");
        entry = ref_table[slots[slot].page];
        ok = entry.tier != slots[slot].dst_tier && !entry.migrating;
        check(event_value.entry == entry, $sformatf(
              "install event entry %h, expected %h", event_value.entry, entry));
        check((event_value.kind == GX_MEV_INSTALLED) == ok, "install outcome");
        slots[slot].op_pending = 0;
        if (event_value.kind == GX_MEV_INSTALLED) begin
          ref_table[slots[slot].page].migrating = 1'b1;
          slots[slot].installed = 1;
          slots[slot].active = 1;
          slots[slot].src_tier = entry.tier;
          slots[slot].src_frame = int'(entry.frame);
        end else begin
          page_migrating[slots[slot].page] = 0;
          slots[slot].allocated = 0;
        end
      end
      GX_MEV_TOKEN: begin
        int line;
        int delay;
        line = int'(event_value.line);
        check(slots[slot].token_pending > 0 && slots[slot].active, "token event without a token");
        check(!slots[slot].copying[line], "second token for a line");
        slots[slot].token_pending--;
        slots[slot].copying[line] = 1;
        delay = 2 + int'($urandom % 150);
        slots[slot].copied_at[line] = cycle + longint'(delay);
      end
      GX_MEV_COMMITTED: begin
        gx_entry_t entry;
        check(slots[slot].op_pending && slots[slot].pending_kind == GX_MOP_COMMIT,
              "commit event without a commit");
        entry = '0;
        entry.tier = slots[slot].dst_tier;
        entry.frame = GX_FRAME_W'(slots[slot].dst_frame);
        check(event_value.entry == entry, "committed entry");
        ref_table[slots[slot].page] = entry;
        page_migrating[slots[slot].page] = 0;
        slots[slot] = empty_slot();
        migrations_done++;
      end
      GX_MEV_ABORTED: begin
        gx_entry_t entry;
        check(slots[slot].op_pending && slots[slot].pending_kind == GX_MOP_ABORT,
              "abort event without an abort");
        entry = ref_table[slots[slot].page];
        entry.migrating = 1'b0;
        check(event_value.entry == entry, "aborted entry");
        ref_table[slots[slot].page] = entry;
        page_migrating[slots[slot].page] = 0;
        slots[slot] = empty_slot();
        aborts_done++;
      end
      GX_MEV_FETCH_ERROR: begin
        check(slots[slot].op_pending, "fetch error without an operation");
        check(read_errors_fired.exists(slots[slot].page / 16) || locked_set_of(slots[slot].page / 16
              ), "fetch error without a read error or a locked set");
        slots[slot].op_pending = 0;
        mev_fetch_errors++;
      end
      default: check(0, "unknown migration event");
    endcase
  endtask

  // Result of a visit
  // An entry is cold when it is near, not migrating and its access bit is
  // clear. The visit then clears every access bit of the line.
  task automatic check_visit();
    logic [15:0] expected;
    if (visit_line < 0 || !visit_accepted) begin
      check(0, "visit result without a visit");
      return;
    end
    check(int'(scan_done.tline) == visit_line && int'(scan_done.host) == line_owner(visit_line),
          $sformatf(
          "visit result for line %0d host %0d, expected %0d",
          scan_done.tline,
          scan_done.host,
          visit_line
          ));
    if (scan_done.error) begin
      check(read_errors_fired.exists(visit_line) || locked_set_of(visit_line),
            "visit error without a table read error or a locked set");
      check(scan_done.cold == '0, "failed visit reports no cold entry");
      visit_errors++;
    end else begin
      for (int slot = 0; slot < 16; slot++) begin
        gx_entry_t entry;
        entry = ref_table[page_of(visit_line, slot)];
        expected[slot] = entry.tier == GX_TIER_NEAR && !entry.migrating && !entry.accessed;
        ref_table[page_of(visit_line, slot)].accessed = 1'b0;
      end
      check(scan_done.cold == expected, $sformatf(
            "visit of line %0d: cold %h, expected %h", visit_line, scan_done.cold, expected));
    end
    last_cold = scan_done.cold;
    last_visit_error = scan_done.error;
    visits_done++;
    visit_line = -1;
    visit_accepted = 0;
  endtask

  // Cold scanner driver
  always @(posedge clk) begin
    if (!rst_n) begin
      scan_valid <= 1'b0;
      scan <= '0;
    end else if (scan_valid && scan_ready) begin
      visit_accepted = 1;
      scan_valid <= 1'b0;
    end else if (!scan_valid && visit_line >= 0 && !visit_accepted && ($urandom % 100) < 80) begin
      scan_valid <= 1'b1;
      scan.host  <= GX_HOST_W'(line_owner(visit_line));
      scan.tline <= GX_TLINE_W'(visit_line);
    end
  end

  // Observe the translation stage outputs
  // The slot view is driven from here, after the events of this cycle, as
  // the migration engine registers it.
  always @(posedge clk) begin
    if (rst_n) begin
      gx_xreq_t halves[$];
      int channels[$];
      int host;
      int tag;
      int host_halves;
      bit held_seen;
      halves.delete();
      channels.delete();
      host = -1;
      tag = -1;
      host_halves = 0;
      held_seen = 0;
      for (int chan = 0; chan < NC; chan++) begin
        if (xq_valid[chan]) begin
          if (xq[chan].kind == GX_XQ_TOKEN) begin
            int slot;
            int channel;
            longint caddr;
            slot = int'(xq[chan].slot);
            frame_place(slots[slot].src_tier, slots[slot].src_frame, int'(xq[chan].line), channel,
                        caddr);
            check(slots[slot].active, "token of an inactive slot");
            token_count++;
            check(channel == chan && longint'(xq[chan].caddr) == caddr, "token place");
            check(int'(xq[chan].host) == slots[slot].host, "token host");
          end else begin
            halves.push_back(xq[chan]);
            channels.push_back(chan);
            host_halves++;
            if (host >= 0) begin
              check(host == int'(xq[chan].host) && tag == int'(xq[chan].tag),
                    "two requests translated in one cycle");
            end
            host = int'(xq[chan].host);
            tag  = int'(xq[chan].tag);
            held_seen |= xq[chan].held;
          end
        end
      end
      check(int'(epoch_add) == host_halves, "epoch_add counts the halves");
      if (mev_valid) begin
        check_event(mev, held_seen);
        if (mev.kind == GX_MEV_HELD) begin
          check(host_halves == 2, "HELD event with a held pair");
        end
      end else begin
        check(!held_seen, "held pair without a HELD event");
      end
      if (host >= 0) begin
        check_translation(host, tag, halves, channels);
      end else begin
        check(!touch_valid, "touch without a host request");
      end
      if (scan_done_valid) begin
        check_visit();
      end

      // Error completions
      for (int index = 0; index < HOSTS; index++) begin
        if (terr_valid[index] && terr_ready[index]) begin
          int error_tag;
          error_tag = int'(terr[index].tag);
          if (!tag_accepted[index][error_tag]) begin
            check(0, "error completion of a request that is not outstanding");
          end else begin
            check(read_errors_fired.exists(outstanding[index][error_tag].page / 16
                  ) || locked_set_of(outstanding[index][error_tag].page / 16),
                  "error completion without a table read error or a locked set");
            check((terr[index].op == GX_OP_WRITE) == outstanding[index][error_tag].write,
                  "error completion op");
            for (int position = 0; position < accepted_order[index].size(); position++) begin
              if (accepted_order[index][position] == error_tag) begin
                accepted_order[index].delete(position);
                break;
              end
            end
            tag_accepted[index][error_tag] = 1'b0;
            tag_busy[index][error_tag] = 1'b0;
            terr_count++;
          end
        end
      end

      // Faults
      if (fault_valid) begin
        fault_hosts.push_back(int'(fault.host));
        if (fault.code == GX_FAULT_TABLE_READ) begin
          fault_read_count++;
          check(read_errors_fired.size() != 0 || locked_sets != 0,
                "table read fault without a read error or a locked set");
        end else if (fault.code == GX_FAULT_TABLE_WRITE) begin
          fault_write_count++;
          fault_write_info.push_back(fault.info);
        end else begin
          check(0, "unexpected fault code");
        end
      end
      if (fatal_set) begin
        fatal_count++;
      end
      fault_lost_count += $countones(fault_lost);
    end else begin
      check(
          dreq_ready == '0 && mop_ready == '0 && creq_valid == '0 && xq_valid == '0
            && !mev_valid && terr_valid == '0 && !scan_ready && !scan_done_valid && !touch_valid,
          "no transfer while in reset");
    end

    // Slot view
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_view[slot] <= '0;
      slot_view[slot].active <= slots[slot].active;
      slot_view[slot].host <= GX_HOST_W'(slots[slot].host);
      slot_view[slot].page <= GX_POOL_PAGE_W'(slots[slot].page);
      slot_view[slot].src_tier <= slots[slot].src_tier;
      slot_view[slot].src_frame <= GX_FRAME_W'(slots[slot].src_frame);
      slot_view[slot].dst_tier <= slots[slot].dst_tier;
      slot_view[slot].dst_frame <= GX_FRAME_W'(slots[slot].dst_frame);
      for (int line = 0; line < 64; line++) begin
        slot_view[slot].copying[line] <= slots[slot].copying[line];
        slot_view[slot].copied[line]  <= slots[slot].copied_at[line] <= cycle;
      end
    end
  end

  // Refuse a table read whose host has no class queue room
  always_comb begin
    for (int chan = 0; chan < NN; chan++) begin
      creq_ready[chan] = memory_ready[chan] && !(creq[chan].kind == GX_CLS_TABLE_READ
          && !creq_host_ready[chan][int'(creq[chan].charge_host)%HOSTS]);
    end
  end

  // Table memory on the near channels
  // Requests complete in any order. A write takes effect when its response
  // is sent, so a read sent after it can still see the old line.
  always @(posedge clk) begin
    if (!rst_n) begin
      memory_ready <= '0;
      creq_host_ready <= '0;
      cres_valid <= '0;
      cres <= '0;
      memory_pending.delete();
    end else begin
      // Accept requests
      for (int chan = 0; chan < NN; chan++) begin
        if (creq_valid[chan] && creq_ready[chan]) begin
          memory_request_t request;
          longint offset;
          offset = longint'(creq[chan].caddr) - longint'(TABLE_BASE) * 64;
          request.chan = chan;
          request.write = (creq[chan].kind == GX_CLS_TABLE_WRITE);
          request.tline = int'(offset) * NN + chan;
          request.data = creq[chan].data;
          request.source = creq[chan].source;
          check(creq[chan].unit == GX_SRC_WALKER, "class request unit");
          check(creq[chan].kind inside {GX_CLS_TABLE_READ, GX_CLS_TABLE_WRITE},
                "class request kind");
          check(offset >= 0 && request.tline < TLINES, "table address in range");
          check(line_bank(request.tline) == BANK, $sformatf(
                "table line %0d of another bank", request.tline));
          check(int'(creq[chan].source[GX_SOURCE_W-3-:2]) == BANK, "source bank");
          foreach (memory_pending[index]) begin
            if (memory_pending[index].write && memory_pending[index].tline == request.tline) begin
              check(0, $sformatf(
                    "%s of table line %0d while a write of it is outstanding",
                    request.write ? "write" : "read",
                    request.tline
                    ));
            end
          end
          if (request.write) begin
            int delay;
            delay = 2 + int'($urandom % (write_latency_max + 1));
            if (extra_write_delay.exists(request.tline)) begin
              delay += extra_write_delay[request.tline];
            end
            request.due = cycle + longint'(delay);
            memory_writes[request.tline] = memory_writes.exists(request.tline) ?
                memory_writes[request.tline] + 1 : 1;
          end else begin
            int delay;
            delay = 2 + int'($urandom % (read_latency_max + 1));
            if (extra_read_delay.exists(request.tline)) begin
              delay += extra_read_delay[request.tline];
            end
            request.due = cycle + longint'(delay);
            check(creq[chan].charge_valid && int'(creq[chan].charge_host) == line_owner(
                  request.tline), "table read charged to the owner");
            memory_reads[request.tline] = memory_reads.exists(request.tline) ?
                memory_reads[request.tline] + 1 : 1;
          end
          memory_pending.push_back(request);
        end
        memory_ready[chan] <= ($urandom % 100) < memory_ready_percent;
        for (int host = 0; host < HOSTS; host++) begin
          creq_host_ready[chan][host] <= !host_ready_force_low[host]
              && ($urandom % 100) < host_ready_percent;
        end
      end

      // Respond, one per channel per cycle, in any order
      for (int chan = 0; chan < NN; chan++) begin
        int choice;
        int eligible;
        eligible = 0;
        choice   = -1;
        foreach (memory_pending[index]) begin
          if (memory_pending[index].chan == chan && !(!memory_pending[index].write
              && hold_read.exists(
                  memory_pending[index].tline
              )) && !(memory_pending[index].write && hold_write.exists(
                  memory_pending[index].tline
              )) && (memory_pending[index].due <= cycle ||
                     (memory_pending[index].write && release_write.exists(
                  memory_pending[index].tline
              )))) begin
            eligible++;
            if (($urandom % eligible) == 0) begin
              choice = index;
            end
          end
        end
        cres_valid[chan] <= 1'b0;
        if (choice >= 0) begin
          memory_request_t request;
          gx_cres_t response;
          request = memory_pending[choice];
          memory_pending.delete(choice);
          response = '0;
          response.unit = GX_SRC_WALKER;
          response.source = request.source;
          response.status = GX_CRES_OKAY;
          if (request.write) begin
            response.kind = GX_CLS_TABLE_WRITE;
            if (init_error_armed.exists(request.tline)) begin
              init_error_armed.delete(request.tline);
              init_errors_fired++;
              response.status = GX_CRES_ERROR;
            end else if (write_error_armed.exists(
                    request.tline
                ) && write_error_armed[request.tline]) begin
              write_error_armed[request.tline] = 0;
              write_errors_fired++;
              locked_line[request.tline] = 1;
              locked_sets += int'(locked_set_of(request.tline));
              response.status = GX_CRES_ERROR;
            end else begin
              memory[request.tline] = request.data;
            end
          end else begin
            response.kind = GX_CLS_TABLE_READ;
            if (read_error_armed.exists(request.tline) && read_error_armed[request.tline]) begin
              read_error_armed[request.tline] = 0;
              read_errors_fired[request.tline] = 1;
              response.status = GX_CRES_ERROR;
              response.data = {16{32'hdead_beef}};
            end else if (memory.exists(request.tline)) begin
              response.data = memory[request.tline];
            end else begin
              response.data = {16{32'hbad0_0bad}};
            end
          end
          cres_valid[chan] <= 1'b1;
          cres[chan] <= response;
        end else if (foreign_responses && ($urandom % 8) == 0) begin
          // Traffic of other banks and units that the walker must ignore
          gx_cres_t response;
          response = '0;
          response.kind = (($urandom % 2) != 0) ? GX_CLS_TABLE_READ : GX_CLS_TABLE_WRITE;
          response.unit = (($urandom % 2) != 0) ? GX_SRC_EPOCH : GX_SRC_WALKER;
          response.source = {2'((BANK + 1 + $urandom % 3) % 4), 8'($urandom % 4)};
          if (response.unit != GX_SRC_WALKER) begin
            response.source[GX_SOURCE_W-3-:2] = 2'(BANK);
          end
          response.status = (($urandom % 2) != 0) ? GX_CRES_OKAY : GX_CRES_ERROR;
          response.data   = {16{$urandom}};
          cres_valid[chan] <= 1'b1;
          cres[chan] <= response;
        end
      end
    end
  end

  // Stimulus helpers
  function automatic int page_of(int tline, int slot);
    return tline * 16 + slot;
  endfunction

  task automatic issue(input int host, input bit write, input int page, input int line);
    send_t item;
    int tag;
    int tries;
    tag   = $urandom % MAX_TAGS;
    tries = 0;
    while (tag_busy[host][tag]) begin
      tag = (tag + 1) % MAX_TAGS;
      tries++;
      if (tries > MAX_TAGS) begin
        @(posedge clk);
        tries = 0;
      end
    end
    tag_busy[host][tag] = 1'b1;
    last_translate_cycle[host][tag] = 0;
    item.host = host;
    item.tag = tag;
    item.write = write;
    item.page = page;
    item.line = line;
    item.wdb = $urandom % 64;
    send_queue[host].push_back(item);
  endtask

  function automatic int outstanding_count();
    int count;
    count = int'(visit_line >= 0);
    for (int host = 0; host < HOSTS; host++) begin
      count += send_queue[host].size();
      for (int tag = 0; tag < MAX_TAGS; tag++) begin
        count += int'(tag_busy[host][tag]);
      end
    end
    return count;
  endfunction

  function automatic bit slots_busy();
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slots[slot].op_pending) begin
        return 1;
      end
    end
    return mop_queue.size() != 0;
  endfunction

  // Print the state of a stuck run
  task automatic dump_state();
    for (int host = 0; host < HOSTS; host++) begin
      int busy;
      busy = 0;
      for (int tag = 0; tag < MAX_TAGS; tag++) begin
        busy += int'(tag_accepted[host][tag]);
      end
      $display("  host %0d: %0d to send, %0d accepted, xq credits %0d, miss credits %0d", host,
               send_queue[host].size(), busy, dut.u_queue.xq_avail[host],
               dut.u_queue.miss_avail[host]);
      $display("    replay list %0d park list %0d inflight %0d, free entries %b, mshrs %0d",
               dut.u_mshr.replay_nonempty[host], dut.u_mshr.park_valid[host],
               dut.u_mshr.park_inflight[host], dut.u_mshr.entry_free[host],
               dut.u_mshr.host_count[host]);
    end
    for (int index = 0; index < CFG.mshrs; index++) begin
      $display("  mshr %0d: valid %0d state %0d owner %0d line %0d count %0d pending %0d", index,
               dut.u_mshr.mshr_valid[index], dut.u_mshr.state[index], dut.u_mshr.mshr_owner[index],
               dut.u_mshr.mshr_tline[index], dut.u_mshr.list_count[index],
               dut.u_mshr.pending[index]);
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      $display("  slot %0d: allocated %0d installed %0d page %0d pending %0d kind %0d tokens %0d",
               slot, slots[slot].allocated, slots[slot].installed, slots[slot].page,
               slots[slot].op_pending, slots[slot].pending_kind, slots[slot].tokens_sent);
    end
    $display("  mops queued %0d, mop pending %0d, memory pending %0d, buffer %b", mop_queue.size(),
             dut.u_queue.mop_pending, memory_pending.size(), dut.u_walker.u_buffer.valid);
    $display("  visit of line %0d, accepted %0d", visit_line, visit_accepted);
  endtask

  // Stop at the first hang
  // Every later phase would wait out its own limit behind the stuck request, so
  // the test ends here instead of running on for minutes.
  task automatic stop_on_hang();
    $display("%0d passed, %0d failed", passed, failed);
    $fatal(1, "remap bank testbench hung");
  endtask

  // Wait until nothing is outstanding anywhere
  task automatic wait_idle(input string label, input int limit = 20000);
    int waited;
    int quiet;
    waited = 0;
    quiet  = 0;
    while (quiet < 40) begin
      @(posedge clk);
      waited++;
      if (outstanding_count() == 0 && !slots_busy() && memory_pending.size() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
      if (waited > limit) begin
        check(0, $sformatf(
              "%s: still busy after %0d cycles (%0d requests, %0d memory)",
              label,
              limit,
              outstanding_count(),
              memory_pending.size()
              ));
        dump_state();
        stop_on_hang();
      end
    end
  endtask

  // Wait until every request and migration operation is done
  task automatic wait_requests(input string label, input int limit = 20000);
    int waited;
    int quiet;
    waited = 0;
    quiet  = 0;
    while (quiet < 10) begin
      @(posedge clk);
      waited++;
      quiet = (outstanding_count() == 0 && !slots_busy()) ? quiet + 1 : 0;
      if (waited > limit) begin
        check(0, $sformatf("%s: requests still outstanding after %0d cycles", label, limit));
        dump_state();
        stop_on_hang();
      end
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Lines of this bank, by owner and set
  int bank_lines[$];
  int owned_lines[HOSTS][$];
  int set_lines[SETS][$];
  int sweep_lines[$];

  task automatic build_line_lists();
    bank_lines.delete();
    sweep_lines.delete();
    for (int host = 0; host < HOSTS; host++) begin
      owned_lines[host].delete();
    end
    for (int set = 0; set < SETS; set++) begin
      set_lines[set].delete();
    end
    for (int tline = 0; tline < TLINES; tline++) begin
      if (line_bank(tline) == BANK) begin
        if (tline < NORMAL_LINES) begin
          bank_lines.push_back(tline);
          owned_lines[line_owner(tline)].push_back(tline);
          set_lines[line_set(tline)].push_back(tline);
        end else begin
          sweep_lines.push_back(tline);
        end
      end
    end
  endtask

  // Migrations
  function automatic int free_slot();
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!slots[slot].allocated) begin
        return slot;
      end
    end
    return -1;
  endfunction

  task automatic start_migration(input int page, output int slot);
    gx_mop_t   operation;
    gx_entry_t entry;
    slot = free_slot();
    if (slot < 0 || page_migrating[page]) begin
      slot = -1;
      return;
    end
    entry = ref_table[page];
    slots[slot] = empty_slot();
    slots[slot].allocated = 1;
    slots[slot].page = page;
    slots[slot].host = line_owner(page / 16);
    slots[slot].dst_tier = (entry.tier == GX_TIER_NEAR) ? GX_TIER_FAR : GX_TIER_NEAR;
    if (slots[slot].dst_tier == GX_TIER_NEAR) begin
      slots[slot].dst_frame = next_near_frame++;
    end else begin
      slots[slot].dst_frame = next_far_frame++;
    end
    for (int line = 0; line < 64; line++) begin
      slots[slot].copied_at[line] = 64'h7fff_ffff_ffff_ffff;
    end
    page_migrating[page] = 1;
    send_mop(slot, GX_MOP_INSTALL, 0);
  endtask

  task automatic send_mop(input int slot, input gx_mop_kind_e kind, input int line);
    gx_mop_t operation;
    operation = '0;
    operation.kind = kind;
    operation.slot = GX_SLOT_W'(slot);
    operation.host = GX_HOST_W'(slots[slot].host);
    operation.page = GX_POOL_PAGE_W'(slots[slot].page);
    operation.line = GX_LINE_W'(line);
    operation.dst_tier = slots[slot].dst_tier;
    if (kind == GX_MOP_TOKEN) begin
      slots[slot].token_pending++;
      slots[slot].tokens_sent++;
    end else begin
      slots[slot].op_pending   = 1;
      slots[slot].pending_kind = kind;
    end
    mop_queue.push_back(operation);
  endtask

  // Move every slot one step on: tokens, commit or abort
  task automatic advance_migrations(input int abort_percent);
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slots[slot].allocated && !slots[slot].op_pending) begin
        if (!slots[slot].installed) begin
          // A failed fetch of the install is sent again
          send_mop(slot, GX_MOP_INSTALL, 0);
        end else if (slots[slot].abort_wanted || (($urandom % 1000) < abort_percent)) begin
          if (slots[slot].token_pending == 0) begin
            slots[slot].abort_wanted = 1;
            send_mop(slot, GX_MOP_ABORT, 0);
          end
        end else if (slots[slot].tokens_sent < 64) begin
          send_mop(slot, GX_MOP_TOKEN, slots[slot].tokens_sent);
        end else if (slots[slot].token_pending == 0 && !slots[slot].hold_commit) begin
          bit all_copied;
          all_copied = 1;
          for (int line = 0; line < 64; line++) begin
            all_copied &= slots[slot].copied_at[line] < cycle;
          end
          if (all_copied) begin
            send_mop(slot, GX_MOP_COMMIT, 0);
          end
        end
      end
    end
  endtask

  task automatic run_migration(input int page, input bit do_commit);
    int slot;
    int waited;
    start_migration(page, slot);
    check(slot >= 0, "slot for a directed migration");
    if (slot < 0) begin
      return;
    end
    waited = 0;
    while (slots[slot].allocated && waited < 20000) begin
      if (!do_commit && slots[slot].installed && slots[slot].tokens_sent == 64) begin
        slots[slot].abort_wanted = 1;
      end
      if (mop_queue.size() < 2) begin
        advance_migrations(0);
      end
      @(posedge clk);
      waited++;
    end
    check(!slots[slot].allocated, "directed migration finished");
  endtask

  // Reset the block and every model
  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    for (int host = 0; host < HOSTS; host++) begin
      send_queue[host].delete();
      accepted_order[host].delete();
      for (int tag = 0; tag < MAX_TAGS; tag++) begin
        tag_busy[host][tag] = 0;
        tag_accepted[host][tag] = 0;
      end
    end
    mop_queue.delete();
    visit_line = -1;
    visit_accepted = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slots[slot] = empty_slot();
      for (int line = 0; line < 64; line++) begin
        slots[slot].copied_at[line] = 64'h7fff_ffff_ffff_ffff;
      end
    end
    for (int page = 0; page < POOL_PAGES; page++) begin
      page_migrating[page] = 0;
    end
    for (int tline = 0; tline < TLINES; tline++) begin
      locked_line[tline] = 0;
    end
    locked_sets = 0;
    read_error_armed.delete();
    write_error_armed.delete();
    extra_read_delay.delete();
    extra_write_delay.delete();
    release_write.delete();
    hold_read.delete();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Write the table and check every line of the bank
  task automatic table_init();
    int waited;
    int lines_checked;
    bit bad;
    memory.delete();
    memory_writes.delete();
    @(posedge clk);
    init_start <= 1'b1;
    @(posedge clk);
    init_start <= 1'b0;

    // Let the done flag of an earlier init clear
    @(posedge clk);
    waited = 0;
    while (!init_done && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    check(init_done, "table init done");
    wait_cycles(4);
    lines_checked = 0;
    bad = 0;
    for (int tline = 0; tline < TLINES; tline++) begin
      if (line_bank(tline) == BANK) begin
        logic [511:0] expected;
        for (int slot = 0; slot < 16; slot++) begin
          expected[32*slot+:32] = init_entry(page_of(tline, slot));
        end
        if (!memory.exists(tline) || memory[tline] !== expected || memory_writes[tline] != 1) begin
          bad = 1;
        end
        lines_checked++;
      end else if (memory.exists(tline)) begin
        bad = 1;
      end
    end
    check(!bad, "table init wrote exactly the lines of this bank once with far frame p");
    check(lines_checked == TLINES / 4, "table init line count");
    for (int page = 0; page < POOL_PAGES; page++) begin
      ref_table[page] = gx_entry_t'(init_entry(page));
    end
    $display("[%0d] table init: %0d lines in %0d cycles", cycle, lines_checked, waited);
  endtask

  // Random traffic over a list of lines
  task automatic random_traffic(input string label, input int cycles, input int lines[$],
                                input int migrate_percent, input int abort_percent,
                                input int error_rate);
    int started;
    int host_lines[HOSTS][$];
    started = 0;
    foreach (lines[index]) begin
      host_lines[line_owner(lines[index])].push_back(lines[index]);
    end
    stall_enable = 1;
    for (int step = 0; step < cycles; step++) begin
      for (int host = 0; host < HOSTS; host++) begin
        if (host_lines[host].size() != 0 && send_queue[host].size() < 4
            && ($urandom % 100) < 60) begin
          int tline;
          int page;
          int slot;
          tline = host_lines[host][$urandom%host_lines[host].size()];
          page  = page_of(tline, $urandom % 16);
          // Aim a third of the requests at pages under migration
          slot  = $urandom % SLOTS;
          if (slots[slot].active && slots[slot].host == host && ($urandom % 3) == 0) begin
            page  = slots[slot].page;
            tline = page / 16;
          end
          issue(line_owner(tline), ($urandom % 2) == 1, page, $urandom % 8);
        end
      end
      if (($urandom % 1000) < migrate_percent) begin
        int tline;
        int slot;
        tline = lines[$urandom%lines.size()];
        start_migration(page_of(tline, $urandom % 16), slot);
        if (slot >= 0) begin
          started++;
        end
      end
      if (visit_line < 0 && ($urandom % 1000) < visit_rate) begin
        visit_line = lines[$urandom%lines.size()];
      end
      if (($urandom % 10000) < error_rate) begin
        read_error_armed[lines[$urandom%lines.size()]] = 1;
      end
      // Keep two ways of every set free of locked lines
      if (($urandom % 10000) < error_rate) begin
        int tline;
        tline = lines[$urandom%lines.size()];
        if (locked_in_set(line_set(tline)) < WAYS - 2) begin
          write_error_armed[tline] = 1;
        end
      end
      if (mop_queue.size() < 3) begin
        advance_migrations(abort_percent);
      end
      @(posedge clk);
    end
    stall_enable = 0;
    // Finish the migrations in flight
    for (int step = 0; step < 40000; step++) begin
      bit any;
      any = 0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        any |= slots[slot].allocated;
      end
      if (!any) begin
        break;
      end
      if (mop_queue.size() < 3) begin
        advance_migrations(abort_percent);
      end
      @(posedge clk);
    end
    read_error_armed.delete();
    write_error_armed.delete();
    wait_idle(label, 40000);
    $display("[%0d] %s: %0d migrations started, %0d committed, %0d aborted so far", cycle, label,
             started, migrations_done, aborts_done);
  endtask

  // Evict every unlocked line and compare the table in memory
  task automatic sweep_and_compare();
    int mismatches;
    int compared;
    for (int host = 0; host < HOSTS; host++) begin
      regs.host[host].line_quota = '0;
    end
    for (int round = 0; round < 3; round++) begin
      foreach (sweep_lines[index]) begin
        issue(line_owner(sweep_lines[index]), 0, page_of(sweep_lines[index], 0), 0);
      end
      wait_idle("sweep", 40000);
    end
    wait_cycles(200);
    mismatches = 0;
    compared   = 0;
    for (int tline = 0; tline < TLINES; tline++) begin
      if (line_bank(tline) == BANK && !locked_line[tline]) begin
        for (int slot = 0; slot < 16; slot++) begin
          if (memory[tline][32*slot+:32] !== 32'(ref_table[page_of(tline, slot)])) begin
            if (mismatches < 8) begin
              $display("  table line %0d slot %0d: memory %h, reference %h", tline, slot,
                       memory[tline][32*slot+:32], ref_table[page_of(tline, slot)]);
            end
            mismatches++;
          end
        end
        compared++;
      end
    end
    check(mismatches == 0, $sformatf(
          "table in memory matches the reference (%0d entries differ)", mismatches));
    $display("[%0d] sweep: %0d table lines compared", cycle, compared);
  endtask

  // Coverage of internal events, counted for the report and for cover checks
  int cover_token_bypass;
  int cover_pair;
  int cover_held;
  int cover_join;
  int cover_park;
  int cover_stay;
  int cover_alloc_bypass;
  int cover_bounce;
  int cover_relock;
  int cover_replay;
  int cover_install;
  int cover_fill_locked;
  int cover_response_at_lookup;
  int cover_visit_hit;
  int cover_visit_miss;
  int cover_visit_join;
  int cover_visit_to_younger;
  int cover_change_to_visit;

  always @(posedge clk) begin
    if (rst_n && dut.u_xlate.xlate_valid) begin
      unique case (dut.u_xlate.action)
        gx_remap_pkg::GX_ACT_EXECUTE: begin
          cover_pair += int'(dut.u_xlate.pair);
          cover_held += int'(dut.u_xlate.held);
          cover_token_bypass += int'(dut.u_xlate.pair && dut.u_xlate.u_place.token_bypass
                                     && !dut.slot_view[dut.u_xlate.xlate_slot].copying[dut.u_xlate.xlate_op.line]);
          cover_replay += int'(dut.u_xlate.replay);
        end
        gx_remap_pkg::GX_ACT_JOIN: cover_join++;
        gx_remap_pkg::GX_ACT_PARK: cover_park++;
        gx_remap_pkg::GX_ACT_STAY: cover_stay++;
        gx_remap_pkg::GX_ACT_BOUNCE: cover_bounce++;
        gx_remap_pkg::GX_ACT_LOCK, gx_remap_pkg::GX_ACT_SKIP: cover_relock++;
        gx_remap_pkg::GX_ACT_INSTALL: begin
          cover_install++;
          cover_relock += int'(dut.u_xlate.xlate_op.kind == gx_remap_pkg::GX_ROP_RELOCK);
          cover_fill_locked += int'(dut.u_xlate.xlate_op.kind == gx_remap_pkg::GX_ROP_FILL
                                    && dut.u_xlate.change.locked);
        end
        default: begin
        end
      endcase
      cover_alloc_bypass += int'(dut.u_xlate.u_action.previous_match);
      if (dut.u_xlate.xlate_op.kind == gx_remap_pkg::GX_ROP_VISIT) begin
        cover_visit_hit += int'(dut.u_xlate.action == gx_remap_pkg::GX_ACT_EXECUTE
                                && !dut.u_xlate.replay);
        cover_visit_miss += int'(dut.u_xlate.action == gx_remap_pkg::GX_ACT_ALLOC);
        cover_visit_join += int'(dut.u_xlate.action == gx_remap_pkg::GX_ACT_JOIN);
      end
    end

    // Line changes passed between a visit and the operations on its line
    // right behind it, in the way-select and the RAM-read stage
    if (rst_n && dut.u_xlate.change.valid && !dut.u_xlate.change.install) begin
      bit visit_change;
      visit_change = dut.u_xlate.change.access_clear;
      if (dut.u_lookup.select_stage_valid
          && dut.u_lookup.select_tline == dut.u_xlate.change.tline) begin
        cover_visit_to_younger += int'(visit_change && dut.u_lookup.select_stage_op.kind inside {
            gx_remap_pkg::GX_ROP_READ, gx_remap_pkg::GX_ROP_WRITE});
        cover_change_to_visit += int'(!visit_change
                                      && dut.u_lookup.select_stage_op.kind == gx_remap_pkg::GX_ROP_VISIT);
      end
      if (dut.u_lookup.read_stage_valid && dut.u_lookup.read_tline == dut.u_xlate.change.tline) begin
        cover_visit_to_younger += int'(visit_change && dut.u_lookup.read_op.kind inside {
            gx_remap_pkg::GX_ROP_READ, gx_remap_pkg::GX_ROP_WRITE});
        cover_change_to_visit += int'(!visit_change
                                      && dut.u_lookup.read_op.kind == gx_remap_pkg::GX_ROP_VISIT);
      end
    end
    if (rst_n && dut.u_walker.u_buffer.lookup_hit) begin
      for (int chan = 0; chan < NN; chan++) begin
        cover_response_at_lookup += int'(dut.u_walker.u_buffer.response_valid[chan]
            && dut.u_walker.u_buffer.response_entry[chan] == dut.u_walker.u_buffer.lookup_entry);
      end
      cover_response_at_lookup +=
          int'(dut.u_walker.u_buffer.responded[dut.u_walker.u_buffer.lookup_entry]);
    end
  end

  // Coverage of the write queue
  localparam int QUEUE_DEPTH = CFG.write_queue_depth;
  int cover_queue_to_read;
  int cover_queue_to_select;
  int cover_write_to_read;
  int cover_fill_behind_fill;
  int cover_commit_by_fill;
  int cover_queue_full;
  int cover_access_to_visit;
  int cover_two_writes_one_way;
  int cover_held_line_to_read;
  int cover_held_access_to_read;
  int cover_held_access_to_address;
  int cover_clear_to_read;
  int cover_head_to_read;
  int cover_access_to_fill;
  int cover_fill_pair;
  int cover_fill_bypass;
  int cover_fill_refund;
  int cover_spare_grant;
  bit spare_last;
  int pointer_last;
  int used_last;
  int queue_peak;
  int bubble_count;
  int replay_grant_count;
  int fill_request_count;
  longint last_fill_request_cycle;
  longint last_fill_grant[SETS];
  longint last_commit_grant[SETS];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int set = 0; set < SETS; set++) begin
        last_fill_grant[set]   = -100;
        last_commit_grant[set] = -100;
      end
      // Forget a spare grant made just before a reset, which clears the turn
      spare_last = 1'b0;
    end else begin
      int occupancy;
      occupancy  = $countones(dut.queue_valid);
      queue_peak = (occupancy > queue_peak) ? occupancy : queue_peak;
      cover_queue_full += int'(dut.grant_hold.no_room && dut.u_queue.host_request != '0);
      bubble_count += int'(dut.u_queue.bubble);
      replay_grant_count += int'(dut.u_queue.grant_valid
                                 && dut.u_queue.grant_op.source == gx_remap_pkg::GX_RSRC_REPLAY);
      if (dut.u_xlate.miss_cmd.fill_request) begin
        fill_request_count++;
        last_fill_request_cycle = cycle;
        cover_fill_pair += int'(dut.u_xlate.pair);
        cover_fill_bypass += int'(dut.u_xlate.pair && dut.u_xlate.u_place.token_bypass);
      end

      // A fill that carries its request is charged three grants, and one is
      // returned when it installs nothing
      if (dut.u_queue.grant_valid && dut.u_queue.grant_op.kind == gx_remap_pkg::GX_ROP_FILL
          && dut.u_queue.grant_op.with_request) begin
        check(dut.u_queue.rate_charge[host_of(dut.u_queue.grant_op.host)] == 2'd3,
              "fill with its request charged three grants");
      end
      if (dut.u_xlate.xlate_valid && dut.u_xlate.xlate_op.kind == gx_remap_pkg::GX_ROP_FILL
          && dut.u_xlate.xlate_op.with_request) begin
        check(dut.fill_refund[host_of(dut.u_xlate.xlate_op.host)] == !dut.u_xlate.change.install,
              "one grant returned exactly when a fill with its request installs nothing");
        cover_fill_refund += int'(!dut.u_xlate.change.install);
      end

      // A host held for room keeps its weighted turn while another is granted
      if (spare_last) begin
        check(
            int'(dut.u_queue.u_host_arb.pointer) == pointer_last
              && int'(dut.u_queue.u_host_arb.used) == used_last,
            "weighted turn kept over a grant in place of a held host");
      end
      spare_last = dut.u_queue.grant_host && !dut.u_queue.weighted_ok;
      pointer_last = int'(dut.u_queue.u_host_arb.pointer);
      used_last = int'(dut.u_queue.u_host_arb.used);
      cover_spare_grant += int'(spare_last);
      for (int older = 0; older < QUEUE_DEPTH; older++) begin
        for (int newer = older + 1; newer < QUEUE_DEPTH; newer++) begin
          cover_two_writes_one_way += int'(dut.u_lookup.read_stage_valid
              && dut.queue_valid[older] && dut.queue_valid[newer]
              && dut.queue_line[older].set == dut.u_lookup.read_set
              && dut.queue_line[newer].set == dut.u_lookup.read_set
              && dut.queue_line[older].way == dut.queue_line[newer].way);
        end
      end
      for (int index = 0; index < QUEUE_DEPTH; index++) begin
        if (dut.queue_valid[index]) begin
          cover_queue_to_read += int'(dut.u_lookup.read_stage_valid
                                      && dut.queue_line[index].set == dut.u_lookup.read_set);
          cover_queue_to_select += int'(dut.u_lookup.select_stage_valid
                                        && dut.queue_line[index].set == dut.u_lookup.select_set);
        end
      end
      if (dut.u_xlate.change.valid && (dut.u_xlate.change.install || dut.u_xlate.change.lock
          || dut.u_xlate.change.entry_write)) begin
        cover_write_to_read += int'(dut.u_lookup.read_stage_valid
                                    && dut.u_lookup.read_set == dut.u_xlate.change.set);
      end
      cover_clear_to_read += int'(dut.u_xlate.change.valid && dut.u_xlate.change.access_clear
          && dut.u_lookup.address_valid
          && dut.u_lookup.address_op.kind inside {gx_remap_pkg::GX_ROP_READ, gx_remap_pkg::GX_ROP_WRITE}
          && int'(dut.u_lookup.address_op.page) / 16 == int'(dut.u_xlate.change.tline));
      cover_access_to_fill += int'(dut.u_xlate.change.valid && dut.u_xlate.change.access_write
          && dut.u_lookup.address_valid
          && dut.u_lookup.address_op.kind == gx_remap_pkg::GX_ROP_FILL
          && dut.u_lookup.address_set == dut.u_xlate.change.set);

      // Change register met by a read of its set
      cover_held_line_to_read += int'(dut.u_lookup.read_stage_valid
                                      && dut.u_lookup.held_line != '0);
      cover_held_access_to_read += int'(dut.u_lookup.read_stage_valid
                                        && dut.u_lookup.held_access != '0);
      cover_held_access_to_address += int'(dut.u_lookup.address_valid
          && gx_remap_pkg::change_access_mask(
          dut.u_store.write_change
      ) != '0 && dut.u_store.write_change.set == dut.u_lookup.address_set);
      cover_head_to_read += int'(dut.queue_valid[0] && !dut.u_lookup.address_valid
          && dut.u_lookup.read_stage_valid && dut.queue_line[0].set == dut.u_lookup.read_set);
      cover_access_to_visit += int'(dut.u_xlate.change.valid && dut.u_xlate.change.access_write
          && dut.u_lookup.address_valid
          && dut.u_lookup.address_op.kind == gx_remap_pkg::GX_ROP_VISIT
          && int'(dut.u_lookup.address_op.page) / 16 == int'(dut.u_xlate.change.tline));
      if (dut.u_queue.grant_valid && !dut.u_queue.grant_op.error) begin
        int set;
        set = line_set(int'(dut.u_queue.grant_op.page) / 16);
        if (dut.u_queue.grant_op.kind == gx_remap_pkg::GX_ROP_FILL) begin
          cover_fill_behind_fill += int'(cycle - last_fill_grant[set] <= 5);
          cover_commit_by_fill += int'(cycle - last_commit_grant[set] == 1);
          last_fill_grant[set] = cycle;
        end
        if (dut.u_queue.grant_op.kind == gx_remap_pkg::GX_ROP_COMMIT) begin
          cover_commit_by_fill += int'(cycle - last_fill_grant[set] == 1);
          last_commit_grant[set] = cycle;
        end
      end
    end
  end

  task automatic report_coverage();
    $display("cover: %0d pairs, %0d held, %0d through the token bypass, %0d replays, %0d joins",
             cover_pair, cover_held, cover_token_bypass, cover_replay, cover_join);
    $display("cover: %0d parks, %0d parked retries, %0d joins of the miss made just before",
             cover_park, cover_stay, cover_alloc_bypass);
    $display("cover: %0d installs, %0d bounced fills, %0d relocks, %0d fills locked",
             cover_install, cover_bounce, cover_relock, cover_fill_locked);
    check(cover_held > 0 && cover_pair > cover_held, "held and mirrored writes covered");
    check(cover_token_bypass > 0, "write right behind its token covered");
    check((LARGE || cover_park > 0) && cover_join > 0 && cover_replay > 0,
          "parks, joins and replays covered");
    check(LARGE || cover_relock > 0, "relock covered");
    check(LARGE || cover_fill_locked > 0, "fill from a failed write-back covered");
    $display("cover: %0d visit hits, %0d visit misses, %0d visits joining a miss, %0d errors",
             cover_visit_hit, cover_visit_miss, cover_visit_join, visit_errors);
    $display("cover: %0d visit changes to younger requests, %0d request changes to a visit",
             cover_visit_to_younger, cover_change_to_visit);
    $display("cover: %0d touches, %0d of mirrored writes from the source, %0d from the destination",
             touch_count, touch_pair_source, touch_pair_dest);
    check(cover_visit_hit > 0 && cover_visit_miss > 0 && cover_visit_join > 0,
          "visit hits, misses and joins covered");
    check(cover_visit_to_younger > 0 && cover_change_to_visit > 0,
          "line changes forwarded between visits and requests covered");
    check(touch_count > 0 && touch_pair_source > 0 && touch_pair_dest > 0,
          "touches of plain and mirrored requests covered");
    $display("cover: queued lines met %0d lookups in the read stage, %0d in the way-select stage",
             cover_queue_to_read, cover_queue_to_select);
    $display("cover: %0d line writes beside a lookup of their set, %0d fills behind a fill",
             cover_write_to_read, cover_fill_behind_fill);
    $display("cover: %0d commits and fills adjacent, queue peak %0d of %0d lines",
             cover_commit_by_fill, queue_peak, QUEUE_DEPTH);
    $display("cover: %0d write bubbles, %0d cycles without room while hosts wait", bubble_count,
             cover_queue_full);
    $display("cover: %0d lookups met two queued writes of one way", cover_two_writes_one_way);
    $display("cover: the change register met %0d reads of its line, %0d of its access bits",
             cover_held_line_to_read, cover_held_access_to_read);
    $display("cover: %0d access bit writes of the change register met a read of their set",
             cover_held_access_to_address);
    check(
        cover_held_line_to_read > 0 && cover_held_access_to_read > 0
          && cover_held_access_to_address > 0,
        "change register forwarded to lookups in the read and address stages covered");
    check(cover_queue_to_read > 0 && cover_queue_to_select > 0 && cover_write_to_read > 0,
          "queued and same-cycle line writes forwarded to lookups covered");
    check(cover_fill_behind_fill > 0 && cover_commit_by_fill > 0,
          "fills behind fills and commits beside fills covered");
    check(queue_peak == QUEUE_DEPTH, $sformatf(
          "write queue filled to its %0d lines (peak %0d)", QUEUE_DEPTH, queue_peak));
    $display("cover: %0d fills carried a write as a pair, %0d through the token bypass",
             cover_fill_pair, cover_fill_bypass);
    $display(
        "cover: %0d fills with their request installed nothing, %0d grants in place of a held host",
        cover_fill_refund, cover_spare_grant);
    check(LARGE || cover_fill_refund > 0, "fill with its request that installed nothing covered");
    check(LARGE || cover_spare_grant > 0, "grant in place of a host held for room covered");
  endtask

  // Directed tests
  `include "gx_remap_tests.svh"
  `include "gx_remap_queue_tests.svh"

  // Sequence of the run
  initial begin
    rst_n = 1'b0;
    cycle = 0;
    passed = 0;
    failed = 0;
    regs = '0;
    init_start = 1'b0;
    epoch_current = '0;
    send_percent = 85;
    mop_percent = 90;
    release_percent = 50;
    terr_ready_percent = 70;
    read_latency_max = 30;
    write_latency_max = 60;
    memory_ready_percent = 80;
    host_ready_percent = 85;
    host_ready_force_low = '0;
    foreign_responses = 1;
    release_stall = 0;
    stall_enable = 0;
    visit_line = -1;
    visit_accepted = 0;
    visit_rate = 20;
    stall_left = 0;
    next_near_frame = 'h40;
    next_far_frame = POOL_PAGES + 'h40;
    regs.table_base = GX_CPAGE_W'(TABLE_BASE);
    regs.near_base = GX_CPAGE_W'(NEAR_BASE);
    regs.far_base = GX_CPAGE_W'(FAR_BASE);
    regs.pool_pages = (GX_POOL_PAGE_W + 1)'(POOL_PAGES);
    for (int host = 0; host < HOSTS; host++) begin
      regs.host[host].weight = 8'(1 + host % 3);
    end
    build_line_lists();
    $display("remap bank testbench: %s configuration, bank %0d, %0d lines in the bank",
             LARGE ? "large" : "stress", BANK, bank_lines.size() + sweep_lines.size());

    apply_reset();
    table_init();
    test_init_write_faults();
    table_init();
    test_first_cycle_after_reset();
    test_hit_latency();
    test_walker_host_blocked();
    test_coalescing();
    test_forwarding();
    test_visit_cold();
    test_visit_miss();
    test_visit_error();
    test_visit_forwarding();
    test_touches();
    if (!LARGE) begin
      test_visit_write_back();
      test_park_behind_parked_miss();
      test_line_quota();
      test_write_back_buffer();
      test_dense_set();
      test_table_read_error();
      test_fault_pair();
      test_write_back_error();
      test_locked_set();
      test_round_trip();
      test_fetch_from_failed_write_back();
      test_replacement_rules();
      test_response_at_fetch();
      test_migration_share();
    end
    test_queue_lookups();
    test_fills_one_set();
    test_commit_beside_fill();
    test_queue_under_hits();
    test_visit_behind_read();
    test_one_bubble();
    test_head_write_in_read_stage();
    test_two_writes_one_way();
    test_fill_with_request();
    test_bank_burst_floor();
    if (!LARGE) begin
      test_replays_pinned();
      test_buffer_room();
      test_fill_beside_access();
      test_locked_set_misses();
      test_failed_buffer();
      test_fill_request_in_copy();
    end
    random_traffic("random", LARGE ? 20000 : 30000, bank_lines, 20, 3, 0);
    test_reset_in_traffic();
    if (!LARGE) begin
      random_traffic("random after reset", 10000, bank_lines, 20, 3, 5);
      sweep_and_compare();
    end

    report_coverage();
    check(translated_count > 1000, "enough requests translated");
    $display("translated %0d requests, %0d error completions, %0d migrations, %0d aborts",
             translated_count, terr_count, migrations_done, aborts_done);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "remap bank testbench failed");
    end
    $finish;
  end

  // Time limit
  initial begin
    #(2 * 64'd3_000_000);
    $display("time limit reached");
    dump_state();
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "time limit");
  end

endmodule
