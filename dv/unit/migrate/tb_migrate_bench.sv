// Migration engine unit bench

module tb_migrate_bench
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) ();

  localparam int SLOTS = CFG.slots;
  localparam int HOSTS = CFG.hosts;
  localparam int BANKS = CFG.banks;
  localparam int NN = CFG.near_chans;
  localparam int NF = CFG.far_chans;
  localparam int NC = NN + NF;
  localparam int LINES = GX_LINES_PER_PAGE;
  localparam int PAGES = 64;
  localparam int NEAR_FRAMES = 96;
  localparam int FAR_FRAMES = 160;
  localparam int BANK_QUEUE_LIMIT = 4;
  localparam longint NEAR_BASE = 'h4_0000;
  localparam longint FAR_BASE = 'h80_0000;
  localparam longint CYCLE_LIMIT = 200_000;
  localparam longint COMMIT_WAIT = 12;

  typedef enum int {
    FRAME_FREE,
    FRAME_POPPED,
    FRAME_MAPPED,
    FRAME_DEFERRED
  } frame_state_e;

  typedef enum int {
    RESPONSE_READ,
    RESPONSE_WRITE,
    RESPONSE_DROP,
    RESPONSE_FOREIGN
  } response_kind_e;

  // Migration of one slot as the bench sees it
  typedef struct {
    bit valid;
    int page;
    int host;
    gx_mreq_reason_e reason;
    int dst_tier;
    int dst_frame;
    int src_tier;
    int src_frame;
    bit installed;
    bit error_seen;
    longint error_cycle;
    bit commit_done;
    bit abort_done;
    bit expect_valid;
    gx_mdone_status_e expect_status;
    bit mdone_seen;
    bit frame_released;
    logic [LINES-1:0] tokened;
    logic [LINES-1:0] translated;
    logic [LINES-1:0] read_ok;
    logic [LINES-1:0] written;
    logic [LINES-1:0] copied_ok;
    int tokens_live;
    int writes_live;
    int held_pending;
    int retries;
    int ready_wait;
    longint drained_cycle;
  } slot_record_t;

  typedef struct {
    gx_mop_t op;
    longint  due;
  } bank_item_t;

  typedef struct {
    int slot;
    int line;
    int bank;
    int host;
    longint due;
  } token_item_t;

  typedef struct {
    response_kind_e kind;
    gx_cres_t cres;
    int slot;
    int line;
    longint due;
  } response_item_t;

  typedef struct {
    int slot;
    int line;
    longint due;
  } held_item_t;

  typedef struct {
    bit valid;
    int host;
    int tier;
    gx_mreq_reason_e reason;
  } live_t;

  typedef struct {
    int tier;
    int frame;
    longint due;
  } deferred_t;

  // Design ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  gx_regs_t regs;
  logic fatal;
  logic mreq_valid;
  logic mreq_ready;
  gx_mreq_t mreq;
  logic mdone_valid;
  gx_mdone_t mdone;
  logic [BANKS-1:0] mop_valid;
  gx_mop_t [BANKS-1:0] mop;
  logic [BANKS-1:0][HOSTS-1:0] mop_ready;
  logic [BANKS-1:0] mev_valid;
  gx_mev_t [BANKS-1:0] mev;
  gx_slot_view_t [SLOTS-1:0] slot_view;
  logic [NC-1:0] creq_valid;
  logic [NC-1:0] creq_ready;
  gx_creq_t [NC-1:0] creq;
  logic [NC-1:0] cres_valid;
  gx_cres_t [NC-1:0] cres;
  logic [NC-1:0] held_done_valid;
  logic [NC-1:0][GX_SLOT_W-1:0] held_done_slot;
  logic [1:0] frame_pop_valid;
  logic [1:0] frame_pop_ready;
  logic [1:0][GX_FRAME_W-1:0] frame_pop;
  logic frame_return_valid;
  gx_frame_t frame_return;
  logic dfree_valid;
  gx_frame_t dfree;
  logic fault_valid;
  gx_fault_t fault;

  // Knobs set by the tests
  int mop_ready_percent = 80;
  int creq_ready_percent = 70;
  bit frame_enable[2] = '{1'b1, 1'b1};
  int read_error_permille = 0;
  int write_error_permille = 0;
  int install_fetch_error_percent = 0;
  int op_fetch_error_percent = 0;
  int held_percent = 0;
  int held_delay = 20;
  bit held_freeze = 1'b0;
  int bank_latency = 6;
  int queue_latency = 6;
  int read_latency = 40;
  int write_latency = 40;
  int foreign_percent = 5;
  int deferred_latency = 100;
  bit fail_next_read = 1'b0;
  int fetch_error_budget = 0;

  // Model state
  longint cycle = 0;
  int checks = 0;
  int failures = 0;
  gx_entry_t table_entry[PAGES];
  bit table_blocked[PAGES];
  logic [GX_DATA_W-1:0] memory[longint];
  frame_state_e near_state[NEAR_FRAMES];
  frame_state_e far_state[FAR_FRAMES];
  int free_stack[2][$];
  deferred_t deferred[$];
  slot_record_t record[SLOTS];
  bank_item_t bank_queue[BANKS][$];
  longint bank_due[BANKS];
  int token_credit[BANKS][HOSTS];
  token_item_t subqueue[NC][$];
  response_item_t responses[NC][$];
  held_item_t held_queue[NC][$];
  gx_mreq_t send_queue[$];
  live_t live[PAGES];
  int duplicate_pending[PAGES];
  longint fatal_cycle = -100;
  logic [NC-1:0] creq_stalled;
  logic [SLOTS-1:0][1:0] active_history;
  logic [SLOTS-1:0][1:0][LINES-1:0] copying_history;
  logic [SLOTS-1:0][1:0][LINES-1:0] copied_history;
  logic [SLOTS-1:0][1:0] exact_history;
  gx_creq_t [NC-1:0] creq_last;

  // Outcome counts
  int count_committed = 0;
  int count_aborted = 0;
  int count_in_place = 0;
  int count_refused = 0;
  int count_retries = 0;
  int count_dropped = 0;
  int count_held = 0;
  int count_faults = 0;
  int count_abort_busy = 0;
  int count_drain_wait = 0;

  // Copy buffer model, per source channel
  int buffer_held[NC];
  int buffer_held_max[NC];
  int buffer_flight_max[NC];
  int buffer_both_run[NC];
  int buffer_both_run_max[NC];
  int buffer_discards = 0;
  bit buffer_full_seen[NC];
  int busy_all_cycles = 0;
  int count_commit_timed = 0;
  int commit_wait_max = 0;

  gx_migrate #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .fatal(fatal),
      .mreq_valid(mreq_valid),
      .mreq_ready(mreq_ready),
      .mreq(mreq),
      .mdone_valid(mdone_valid),
      .mdone(mdone),
      .mop_valid(mop_valid),
      .mop(mop),
      .mop_ready(mop_ready),
      .mev_valid(mev_valid),
      .mev(mev),
      .slot_view(slot_view),
      .creq_valid(creq_valid),
      .creq_ready(creq_ready),
      .creq(creq),
      .cres_valid(cres_valid),
      .cres(cres),
      .held_done_valid(held_done_valid),
      .held_done_slot(held_done_slot),
      .frame_pop_valid(frame_pop_valid),
      .frame_pop_ready(frame_pop_ready),
      .frame_pop(frame_pop),
      .frame_return_valid(frame_return_valid),
      .frame_return(frame_return),
      .dfree_valid(dfree_valid),
      .dfree(dfree),
      .fault_valid(fault_valid),
      .fault(fault)
  );

  always #1 clk = ~clk;

  // Helpers

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic longint later(int latency);
    return cycle + longint'($urandom_range(latency > 1 ? latency : 1, 1));
  endfunction

  function automatic int page_number(int index);
    return (index << 4) | (index & 15);
  endfunction

  function automatic int page_index(int number);
    return number >> 4;
  endfunction

  function automatic int bank_of_page(int number);
    int tline = number >> 4;
    if (BANKS == 1) return 0;
    return (tline & 3) ^ ((tline >> 2) & 3) ^ ((tline >> 4) & 3);
  endfunction

  function automatic int part_lines(int chan);
    return (chan < NN) ? CFG.copy_lines_near : CFG.copy_lines_far;
  endfunction

  function automatic int chan_of(int tier, int frame);
    if (tier == 0) return (NN == 2) ? (frame & 1) : 0;
    return NN + ((NF == 2) ? (frame & 1) : 0);
  endfunction

  function automatic longint caddr_of(int tier, int frame, int line);
    longint base = (tier == 0) ? NEAR_BASE : FAR_BASE;
    int shift = ((tier == 0) ? NN : NF) == 2 ? 1 : 0;
    return ((base + (longint'(frame) >> shift)) << 6) + longint'(line);
  endfunction

  function automatic longint memory_key(int tier, int frame, int line);
    return (longint'(tier) << 40) | (longint'(frame) << 6) | longint'(line);
  endfunction

  // Give every line distinct contents until it is first written
  function automatic logic [GX_DATA_W-1:0] line_data(int tier, int frame, int line);
    longint key = memory_key(tier, frame, line);
    logic [GX_DATA_W-1:0] data;
    logic [63:0] mix;
    if (memory.exists(key)) return memory[key];
    mix = 64'(key) * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;
    for (int word = 0; word < GX_DATA_W / 64; word++) begin
      mix = (mix ^ (mix >> 29)) * 64'hBF58_476D_1CE4_E5B9 + 64'(word);
      data[word*64+:64] = mix;
    end
    return data;
  endfunction

  function automatic frame_state_e frame_state(int tier, int frame);
    return (tier == 0) ? near_state[frame] : far_state[frame];
  endfunction

  function automatic void set_frame_state(int tier, int frame, frame_state_e value);
    if (tier == 0) near_state[frame] = value;
    else far_state[frame] = value;
  endfunction

  function automatic bit frame_in_range(int tier, int frame);
    return frame >= 0 && frame < ((tier == 0) ? NEAR_FRAMES : FAR_FRAMES);
  endfunction

  // Migrations that have not reported, for a refusal at request time
  // Slots that have reported and still drain make a request wait, so they
  // never count towards a refusal.
  function automatic int migrations_running(int host, int except_page);
    int count = 0;
    for (int index = 0; index < PAGES; index++) begin
      if (live[index].valid && index != except_page && (host < 0 || live[index].host == host)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit models_idle();
    for (int bank = 0; bank < BANKS; bank++) if (bank_queue[bank].size() != 0) return 0;
    for (int chan = 0; chan < NC; chan++) begin
      if (subqueue[chan].size() != 0 || held_queue[chan].size() != 0) return 0;
      for (int index = 0; index < responses[chan].size(); index++) begin
        if (responses[chan][index].kind != RESPONSE_FOREIGN) return 0;
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) if (record[slot].valid) return 0;
    for (int index = 0; index < PAGES; index++) if (live[index].valid) return 0;
    return send_queue.size() == 0;
  endfunction

  function automatic slot_record_t empty_record();
    slot_record_t item;
    item.valid = 1'b0;
    item.page = 0;
    item.host = 0;
    item.reason = GX_MREQ_PROMOTE;
    item.dst_tier = 0;
    item.dst_frame = 0;
    item.src_tier = 0;
    item.src_frame = 0;
    item.installed = 1'b0;
    item.error_seen = 1'b0;
    item.error_cycle = 0;
    item.commit_done = 1'b0;
    item.abort_done = 1'b0;
    item.expect_valid = 1'b0;
    item.expect_status = GX_MDONE_REFUSED;
    item.mdone_seen = 1'b0;
    item.frame_released = 1'b0;
    item.tokened = '0;
    item.translated = '0;
    item.read_ok = '0;
    item.written = '0;
    item.copied_ok = '0;
    item.tokens_live = 0;
    item.writes_live = 0;
    item.held_pending = 0;
    item.retries = 0;
    item.ready_wait = 0;
    item.drained_cycle = -100;
    return item;
  endfunction

  function automatic void queue_token(int chan, int slot, int line, int bank, int host);
    token_item_t item;
    item.slot = slot;
    item.line = line;
    item.bank = bank;
    item.host = host;
    item.due  = later(queue_latency);
    subqueue[chan].push_back(item);
  endfunction

  function automatic void queue_held(int chan, int slot, int line);
    held_item_t item;
    item.slot = slot;
    item.line = line;
    item.due  = later(held_delay);
    held_queue[chan].push_back(item);
  endfunction

  // Start state, as after table-init
  function automatic void reset_models();
    for (int chan = 0; chan < NC; chan++) buffer_held[chan] = 0;
    for (int index = 0; index < PAGES; index++) begin
      table_entry[index] = '0;
      table_entry[index].tier = GX_TIER_FAR;
      table_entry[index].frame = GX_FRAME_W'(index);
      table_blocked[index] = 1'b0;
      live[index] = '{valid: 1'b0, host: 0, tier: 0, reason: GX_MREQ_PROMOTE};
      duplicate_pending[index] = 0;
    end
    free_stack[0].delete();
    free_stack[1].delete();
    for (int frame = NEAR_FRAMES - 1; frame >= 0; frame--) begin
      near_state[frame] = FRAME_FREE;
      free_stack[0].push_back(frame);
    end
    for (int frame = FAR_FRAMES - 1; frame >= 0; frame--) begin
      if (frame < PAGES) begin
        far_state[frame] = FRAME_MAPPED;
      end else begin
        far_state[frame] = FRAME_FREE;
        free_stack[1].push_back(frame);
      end
    end
    deferred.delete();
    for (int slot = 0; slot < SLOTS; slot++) begin
      record[slot] = empty_record();
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_queue[bank].delete();
      bank_due[bank] = 0;
      for (int host = 0; host < HOSTS; host++) token_credit[bank][host] = CFG.xq_depth;
    end
    for (int chan = 0; chan < NC; chan++) begin
      subqueue[chan].delete();
      responses[chan].delete();
      held_queue[chan].delete();
    end
    creq_stalled = '0;
    active_history = '0;
    copying_history = '0;
    copied_history = '0;
    exact_history = '0;
  endfunction

  // Observe the design outputs of this cycle

  function automatic void observe_request();
    int index;
    if (!(mreq_valid && mreq_ready)) return;
    index = page_index(int'(mreq.page));
    void'(send_queue.pop_front());
    if (live[index].valid) begin
      duplicate_pending[index]++;
    end else begin
      live[index] = '{
          valid: 1'b1,
          host: int'(mreq.host),
          tier: int'(mreq.dst_tier),
          reason: mreq.reason
      };
    end
  endfunction

  function automatic void finish_record(int slot);
    if (record[slot].valid && record[slot].mdone_seen && record[slot].frame_released
        && record[slot].held_pending == 0) begin
      record[slot].valid = 1'b0;
      record[slot].drained_cycle = cycle;
    end
  endfunction

  function automatic void observe_done();
    int index;
    int owner = -1;
    bit legal;
    if (fault_valid) begin
      count_faults++;
      check(mdone_valid && mdone.status == GX_MDONE_ABORTED,
            "COPY fault without an aborted migration");
      check(
          fault.code == GX_FAULT_COPY && int'(fault.info) == int'(mdone.page)
            && fault.host == mdone.host,
          "COPY fault names the wrong page");
    end
    if (!mdone_valid) return;
    index = page_index(int'(mdone.page));
    check(page_number(index) == int'(mdone.page) && live[index].valid, $sformatf(
          "done for page %0h that has no request", mdone.page));
    if (!live[index].valid) return;
    check((mdone.status == GX_MDONE_ABORTED) == fault_valid,
          "COPY fault and aborted done not together");

    // Refusal of a second request for a page already migrating
    if (duplicate_pending[index] != 0 && mdone.status == GX_MDONE_REFUSED) begin
      check(int'(mdone.host) == live[index].host, "refusal names another host");
      duplicate_pending[index]--;
      count_refused++;
      return;
    end
    check(
        int'(mdone.host) == live[index].host && int'(mdone.dst_tier) == live[index].tier
          && mdone.reason == live[index].reason,
        "done fields differ from the request");

    for (int slot = 0; slot < SLOTS; slot++) begin
      if (record[slot].valid && record[slot].page == index && !record[slot].mdone_seen) begin
        owner = slot;
      end
    end
    if (owner >= 0) begin
      check(record[owner].expect_valid, $sformatf(
            "slot %0d reported %s before its outcome", owner, mdone.status.name()));
      check(mdone.status == record[owner].expect_status, $sformatf(
            "slot %0d reported %s, expected %s",
            owner,
            mdone.status.name(),
            record[owner].expect_status.name()
            ));
      record[owner].mdone_seen = 1'b1;
      finish_record(owner);
    end else begin
      // A refusal at request time must have a reason the bench can see
      legal = (cycle - fatal_cycle < 8) || migrations_running(-1, index) >= SLOTS;
      if (regs.host[mdone.host].slot_limit != 0) begin
        legal |= migrations_running(int'(mdone.host), index) >=
            int'(regs.host[mdone.host].slot_limit);
      end
      check(mdone.status == GX_MDONE_REFUSED, "request ended without a slot but not refused");
      check(legal, $sformatf("page %0h refused without a reason", mdone.page));
    end
    case (mdone.status)
      GX_MDONE_COMMITTED: count_committed++;
      GX_MDONE_ABORTED: count_aborted++;
      GX_MDONE_IN_PLACE: count_in_place++;
      default: count_refused++;
    endcase
    live[index].valid = 1'b0;
  endfunction

  function automatic void observe_frames();
    int tier;
    int frame;
    bit found;
    for (int t = 0; t < 2; t++) begin
      check(!frame_pop_ready[t] || frame_pop_valid[t], "frame taken while none offered");
      if (frame_pop_ready[t] && frame_pop_valid[t]) begin
        frame = free_stack[t].pop_back();
        check(int'(frame_pop[t]) == frame && frame_state(t, frame) == FRAME_FREE,
              "frame pop differs from the stack top");
        set_frame_state(t, frame, FRAME_POPPED);
      end
    end

    if (frame_return_valid) begin
      tier  = int'(frame_return.tier);
      frame = int'(frame_return.frame);
      found = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (record[slot].valid && !record[slot].installed && !record[slot].frame_released
            && record[slot].expect_valid && record[slot].dst_tier == tier
            && record[slot].dst_frame == frame) begin
          found = 1'b1;
          record[slot].frame_released = 1'b1;
          finish_record(slot);
        end
      end
      check(found, $sformatf("frame %0d.%0d returned by no failed install", tier, frame));
      check(frame_in_range(tier, frame) && frame_state(tier, frame) == FRAME_POPPED,
            "returned frame was not taken");
      if (frame_in_range(tier, frame)) begin
        set_frame_state(tier, frame, FRAME_FREE);
        free_stack[tier].push_back(frame);
      end
    end

    if (dfree_valid) begin
      tier  = int'(dfree.tier);
      frame = int'(dfree.frame);
      found = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!record[slot].valid || record[slot].frame_released) continue;
        if (record[slot].commit_done && record[slot].src_tier == tier
            && record[slot].src_frame == frame) begin
          found = 1'b1;
        end else if (record[slot].abort_done && record[slot].dst_tier == tier
            && record[slot].dst_frame == frame) begin
          found = 1'b1;
          check(record[slot].tokens_live == 0 && record[slot].writes_live == 0,
                "destination freed with copies still in flight");
        end
        if (found) begin
          record[slot].frame_released = 1'b1;
          finish_record(slot);
          break;
        end
      end
      check(found, $sformatf("frame %0d.%0d freed by no committed or aborted slot", tier, frame));
      if (frame_in_range(tier, frame)) begin
        check(frame_state(tier, frame) == FRAME_MAPPED || frame_state(tier, frame) == FRAME_POPPED,
              "freed frame was neither mapped nor taken");
        set_frame_state(tier, frame, FRAME_DEFERRED);
        deferred.push_back('{tier: tier, frame: frame, due: later(deferred_latency)});
      end
    end
  endfunction

  // Take the operations offered to the banks
  function automatic void observe_operations();
    int slot;
    int index;
    gx_mop_t op;

    // Count the ready cycles of every copied slot
    for (int other = 0; other < SLOTS; other++) begin
      if (record[other].valid && record[other].copied_ok == '1 && !record[other].commit_done
          && mop_ready[bank_of_page(
              page_number(record[other].page)
          )][record[other].host]) begin
        record[other].ready_wait++;
      end
    end

    for (int bank = 0; bank < BANKS; bank++) begin
      if (!mop_valid[bank]) continue;
      op = mop[bank];
      check(mop_ready[bank][int'(op.host)], "operation offered to a host that is not ready");
      slot  = int'(op.slot);
      index = page_index(int'(op.page));
      check(bank_of_page(int'(op.page)) == bank, "operation sent to the wrong bank");
      case (op.kind)
        GX_MOP_INSTALL: begin
          check(!record[slot].valid, $sformatf("slot %0d reused before it drained", slot));
          check(
              live[index].valid && live[index].host == int'(op.host)
                && live[index].tier == int'(op.dst_tier),
              "install for a page not requested");
          check(
              slot_view[slot].page == op.page && int'(slot_view[slot].dst_tier)
                == int'(op.dst_tier) && !slot_view[slot].active,
              "slot view differs from install");
          if (regs.host[op.host].slot_limit != 0) begin
            int owned = 1;
            for (int other = 0; other < SLOTS; other++) begin
              if (record[other].valid && record[other].host == int'(op.host)) owned++;
            end
            check(owned <= int'(regs.host[op.host].slot_limit), "slot limit exceeded");
          end
          record[slot] = empty_record();
          record[slot].valid = 1'b1;
          record[slot].page = index;
          record[slot].host = int'(op.host);
          record[slot].reason = live[index].reason;
          record[slot].dst_tier = int'(slot_view[slot].dst_tier);
          record[slot].dst_frame = int'(slot_view[slot].dst_frame);
          check(frame_in_range(record[slot].dst_tier, record[slot].dst_frame) && frame_state(
                record[slot].dst_tier, record[slot].dst_frame) == FRAME_POPPED,
                "install names a frame that was not taken");
          for (int other = 0; other < SLOTS; other++) begin
            if (other != slot && record[other].valid && !record[other].frame_released
                && record[other].dst_tier == record[slot].dst_tier
                && record[other].dst_frame == record[slot].dst_frame) begin
              check(0, "two slots hold one destination frame");
            end
          end
        end
        GX_MOP_TOKEN: begin
          check(record[slot].valid && record[slot].installed && !record[slot].tokened[op.line],
                $sformatf("token for slot %0d line %0d not expected", slot, op.line));
          check(!record[slot].error_seen || cycle - record[slot].error_cycle < 4,
                "token sent after the slot aborted");
          record[slot].tokened[op.line] = 1'b1;
          record[slot].tokens_live++;
          check(token_credit[bank][int'(op.host)] > 0, "token without a sub-queue credit");
          token_credit[bank][int'(op.host)]--;
        end
        GX_MOP_COMMIT: begin
          check(record[slot].valid && !record[slot].error_seen && record[slot].copied_ok == '1,
                $sformatf("commit of slot %0d before every line was copied", slot));
          check(record[slot].tokens_live == 0 && record[slot].writes_live == 0,
                "commit with copies in flight");
          // Time the first commit in cycles its port was ready
          // Only a failed table fetch may hold a commit for the retry tick.
          if (record[slot].retries == 0) begin
            int waited = record[slot].ready_wait;
            count_commit_timed++;
            if (waited > commit_wait_max) commit_wait_max = waited;
            check(longint'(waited) <= COMMIT_WAIT, $sformatf(
                  "commit of slot %0d offered after %0d ready cycles", slot, waited));
          end
        end
        default: begin
          check(record[slot].valid && record[slot].error_seen, "abort without a copy error");
          check(record[slot].tokens_live == 0 && record[slot].writes_live == 0, $sformatf(
                "abort of slot %0d with %0d tokens and %0d writes in flight",
                slot,
                record[slot].tokens_live,
                record[slot].writes_live
                ));
        end
      endcase
      bank_due[bank] = (bank_due[bank] > cycle ? bank_due[bank] : cycle) +
          longint'($urandom_range(bank_latency, 1));
      bank_queue[bank].push_back('{op: op, due: bank_due[bank]});
    end
  endfunction

  // Follow the lines each copy buffer part holds
  // A part holds a line from its read result until its copy write is taken or
  // the line is dropped for an aborted slot. Two lines more can sit in the
  // output stage once their reservations are returned.
  function automatic void observe_buffer();
    int stored[NC];
    int handed[NC];
    int flight[NC];
    int slot;
    bit all_busy = 1'b1;
    for (int chan = 0; chan < NC; chan++) begin
      stored[chan] = 0;
      handed[chan] = 0;
      flight[chan] = 0;
    end
    for (int chan = 0; chan < NC; chan++) begin
      slot = int'(cres[chan].source[GX_LINE_W+:GX_SLOT_W]);
      if (cres_valid[chan] && cres[chan].unit == GX_SRC_MIGRATE && cres[chan].kind == GX_CLS_COPY_READ
          && cres[chan].status == GX_CRES_OKAY && slot_view[slot].active
          && !slot_view[slot].aborted) begin
        stored[chan]++;
      end
      if (creq_valid[chan] && creq_ready[chan]) begin
        slot = int'(creq[chan].source[GX_LINE_W+:GX_SLOT_W]);
        handed[chan_of(record[slot].src_tier, record[slot].src_frame)]++;
      end
      if (dut.discard_valid[chan]) begin
        handed[chan]++;
        buffer_discards++;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (record[s].valid && record[s].installed) begin
        flight[chan_of(record[s].src_tier, record[s].src_frame)] += record[s].tokens_live;
      end
      all_busy &= slot_view[s].active && !slot_view[s].aborted;
    end
    if (all_busy) busy_all_cycles++;
    for (int chan = 0; chan < NC; chan++) begin
      buffer_held[chan] += stored[chan] - handed[chan];
      check(buffer_held[chan] >= 0 && buffer_held[chan] <= part_lines(chan) + 2, $sformatf(
            "copy buffer part %0d holds %0d lines", chan, buffer_held[chan]));
      check(
          buffer_held[chan] + flight[chan] <= part_lines(chan) + 2, $sformatf(
          "part %0d: %0d lines held and %0d reads in flight", chan, buffer_held[chan], flight[chan]
          ));
      if (buffer_held[chan] > buffer_held_max[chan]) buffer_held_max[chan] = buffer_held[chan];
      if (buffer_held[chan] + flight[chan] > buffer_flight_max[chan]) begin
        buffer_flight_max[chan] = buffer_held[chan] + flight[chan];
      end
      if (buffer_held[chan] >= part_lines(chan)) buffer_full_seen[chan] = 1'b1;
      buffer_both_run[chan] = (stored[chan] != 0 && handed[chan] != 0) ?
          buffer_both_run[chan] + 1 : 0;
      if (buffer_both_run[chan] > buffer_both_run_max[chan]) begin
        buffer_both_run_max[chan] = buffer_both_run[chan];
      end
    end
  endfunction

  function automatic void clear_buffer_stats();
    for (int chan = 0; chan < NC; chan++) begin
      buffer_held_max[chan] = 0;
      buffer_flight_max[chan] = 0;
      buffer_both_run[chan] = 0;
      buffer_both_run_max[chan] = 0;
      buffer_full_seen[chan] = 1'b0;
    end
    busy_all_cycles = 0;
  endfunction

  task automatic check_buffer_empty(string phase);
    for (int chan = 0; chan < NC; chan++) begin
      check(buffer_held[chan] == 0, $sformatf(
            "%s: copy buffer part %0d still holds %0d lines", phase, chan, buffer_held[chan]));
    end
  endtask

  // Check and answer copy writes
  function automatic void observe_writes();
    int slot;
    int line;
    response_item_t item;
    for (int chan = 0; chan < NC; chan++) begin
      if (creq_stalled[chan]) begin
        check(creq_valid[chan] && creq[chan] == creq_last[chan],
              "copy write changed while stalled");
      end
      creq_stalled[chan] = creq_valid[chan] && !creq_ready[chan];
      creq_last[chan] = creq[chan];
      if (!(creq_valid[chan] && creq_ready[chan])) continue;
      slot = int'(creq[chan].source[GX_LINE_W+:GX_SLOT_W]);
      line = int'(creq[chan].source[GX_LINE_W-1:0]);
      check(creq[chan].kind == GX_CLS_COPY_WRITE && creq[chan].unit == GX_SRC_MIGRATE,
            "copy write with a wrong kind or unit");
      check(
          slot < SLOTS && record[slot].valid && record[slot].installed
            && !record[slot].abort_done && !record[slot].commit_done,
          $sformatf("copy write for slot %0d that is not copying", slot));
      if (!(slot < SLOTS && record[slot].valid && record[slot].installed)) continue;
      check(chan_of(record[slot].dst_tier, record[slot].dst_frame) == chan,
            "copy write on the wrong channel");
      check(longint'(creq[chan].caddr) == caddr_of(
            record[slot].dst_tier, record[slot].dst_frame, line), $sformatf(
            "copy write address %0h for slot %0d line %0d", creq[chan].caddr, slot, line));
      check(record[slot].read_ok[line] && !record[slot].written[line],
            "copy write of a line not read or written twice");
      check(creq[chan].data == line_data(record[slot].src_tier, record[slot].src_frame, line),
            $sformatf("copy data of slot %0d line %0d differs from the source", slot, line));
      record[slot].written[line] = 1'b1;
      record[slot].writes_live++;
      item = '{
          kind: RESPONSE_WRITE,
          cres: '0,
          slot: slot,
          line: line,
          due: later(write_latency)
      };
      item.cres.kind = GX_CLS_COPY_WRITE;
      item.cres.unit = GX_SRC_MIGRATE;
      item.cres.source = creq[chan].source;
      item.cres.data = creq[chan].data;
      item.cres.status = ($urandom_range(999) < write_error_permille) ? GX_CRES_ERROR :
          GX_CRES_OKAY;
      responses[chan].push_back(item);
    end
  endfunction

  // Compare the slot view with the bench records
  function automatic void observe_view();
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_view[slot].active) begin
        check(record[slot].valid && record[slot].installed && page_number(record[slot].page
              ) == int'(slot_view[slot].page) &&
                  record[slot].src_tier == int'(slot_view[slot].src_tier) &&
                  record[slot].src_frame == int'(slot_view[slot].src_frame) &&
                  record[slot].dst_frame == int'(slot_view[slot].dst_frame),
              $sformatf("slot %0d view active without a matching migration", slot));
      end
      // An event driven two edges ago shows in the view sampled now
      if (exact_history[slot][1]) begin
        check(
            slot_view[slot].active == active_history[slot][1]
              && slot_view[slot].copying == copying_history[slot][1]
              && slot_view[slot].copied == copied_history[slot][1],
            $sformatf("slot %0d view is not the registered state of its events", slot));
      end
      if (record[slot].valid) begin
        check((slot_view[slot].copied & ~record[slot].copied_ok) == '0, $sformatf(
              "slot %0d shows a line copied before its write response", slot));
        check((slot_view[slot].copying & ~record[slot].tokened) == '0, $sformatf(
              "slot %0d shows a line copying that has no token", slot));
        check((slot_view[slot].copying & slot_view[slot].copied) == '0,
              "line both copying and copied");
        // Held halves of a finished slot are released by its view alone
        if (record[slot].held_pending != 0 && record[slot].commit_done) begin
          check(slot_view[slot].copied == '1, $sformatf(
                "slot %0d lost its copied lines with held halves left", slot));
        end
        if (record[slot].held_pending != 0 && record[slot].abort_done) begin
          check(slot_view[slot].aborted, $sformatf(
                "slot %0d lost its aborted state with held halves left", slot));
        end
      end else if (cycle - record[slot].drained_cycle > 4) begin
        check(!slot_view[slot].active && !slot_view[slot].aborted, $sformatf(
              "slot %0d view live after the slot drained", slot));
      end
    end
  endfunction

  // Keep the view each slot should show, for the exact timing check
  function automatic void record_history();
    for (int slot = 0; slot < SLOTS; slot++) begin
      active_history[slot][1] = active_history[slot][0];
      copying_history[slot][1] = copying_history[slot][0];
      copied_history[slot][1] = copied_history[slot][0];
      exact_history[slot][1] = exact_history[slot][0];
      active_history[slot][0] = record[slot].installed && !record[slot].commit_done
          && !record[slot].abort_done;
      copying_history[slot][0] = record[slot].translated & ~record[slot].copied_ok;
      copied_history[slot][0] = record[slot].copied_ok;
      exact_history[slot][0] = record[slot].valid && record[slot].installed
          && !record[slot].error_seen;
    end
  endfunction

  // Advance the models and drive the next inputs

  task automatic step_banks();
    bank_item_t item;
    gx_mev_t event_out;
    int slot;
    int index;
    int candidates[$];
    for (int bank = 0; bank < BANKS; bank++) begin
      mev_valid[bank] <= 1'b0;
      mev[bank] <= '0;
      event_out = '0;

      if (bank_queue[bank].size() != 0 && bank_queue[bank][0].due <= cycle) begin
        item = bank_queue[bank].pop_front();
        slot = int'(item.op.slot);
        index = page_index(int'(item.op.page));
        event_out.slot = item.op.slot;
        event_out.line = item.op.line;
        event_out.entry = table_entry[index];
        case (item.op.kind)
          GX_MOP_INSTALL: begin
            if (chance(install_fetch_error_percent)) begin
              event_out.kind = GX_MEV_FETCH_ERROR;
              record[slot].expect_status = GX_MDONE_REFUSED;
              record[slot].expect_valid = 1'b1;
            end else if (int'(table_entry[index].tier) == record[slot].dst_tier
                || table_entry[index].migrating || table_blocked[index]) begin
              event_out.kind = GX_MEV_INSTALL_FAIL;
              event_out.entry.migrating = table_blocked[index] || table_entry[index].migrating;
              record[slot].expect_status = (int'(table_entry[index].tier) == record[slot].dst_tier)
                  ? GX_MDONE_IN_PLACE : GX_MDONE_REFUSED;
              record[slot].expect_valid = 1'b1;
            end else begin
              event_out.kind = GX_MEV_INSTALLED;
              record[slot].installed = 1'b1;
              record[slot].src_tier = int'(table_entry[index].tier);
              record[slot].src_frame = int'(table_entry[index].frame);
              table_entry[index].migrating = 1'b1;
            end
          end
          GX_MOP_TOKEN: begin
            event_out.kind = GX_MEV_TOKEN;
            record[slot].translated[item.op.line] = 1'b1;
            queue_token(chan_of(record[slot].src_tier, record[slot].src_frame), slot,
                        int'(item.op.line), bank, int'(item.op.host));
          end
          GX_MOP_COMMIT: begin
            if (fetch_error_budget > 0 || chance(op_fetch_error_percent)) begin
              if (fetch_error_budget > 0) fetch_error_budget--;
              event_out.kind = GX_MEV_FETCH_ERROR;
              record[slot].retries++;
              count_retries++;
            end else begin
              event_out.kind = GX_MEV_COMMITTED;
              for (int line = 0; line < LINES; line++) begin
                check(line_data(record[slot].dst_tier, record[slot].dst_frame, line) == line_data(
                      record[slot].src_tier, record[slot].src_frame, line), $sformatf(
                      "destination line %0d differs from the source at commit", line));
              end
              table_entry[index].tier = gx_tier_e'(record[slot].dst_tier);
              table_entry[index].frame = GX_FRAME_W'(record[slot].dst_frame);
              table_entry[index].migrating = 1'b0;
              set_frame_state(record[slot].dst_tier, record[slot].dst_frame, FRAME_MAPPED);
              event_out.entry = table_entry[index];
              record[slot].commit_done = 1'b1;
              record[slot].expect_status = GX_MDONE_COMMITTED;
              record[slot].expect_valid = 1'b1;
            end
          end
          default: begin
            if (fetch_error_budget > 0 || chance(op_fetch_error_percent)) begin
              if (fetch_error_budget > 0) fetch_error_budget--;
              event_out.kind = GX_MEV_FETCH_ERROR;
              record[slot].retries++;
              count_retries++;
            end else begin
              event_out.kind = GX_MEV_ABORTED;
              table_entry[index].migrating = 1'b0;
              event_out.entry = table_entry[index];
              record[slot].abort_done = 1'b1;
              record[slot].expect_status = GX_MDONE_ABORTED;
              record[slot].expect_valid = 1'b1;
            end
          end
        endcase
        mev_valid[bank] <= 1'b1;
        mev[bank] <= event_out;

      end else if (chance(held_percent)) begin
        // A host write to a line under copy appends two held halves
        candidates.delete();
        for (int other = 0; other < SLOTS; other++) begin
          if (record[other].valid && record[other].installed && !record[other].commit_done
              && !record[other].abort_done && bank_of_page(
                  page_number(record[other].page)
              ) == bank && slot_view[other].active &&
                  record[other].held_pending + 2 <= CFG.xq_depth) begin
            candidates.push_back(other);
          end
        end
        if (candidates.size() != 0) begin
          int line;
          slot = candidates[$urandom_range(candidates.size()-1)];
          line = $urandom_range(LINES - 1);
          for (int probe = 0; probe < LINES; probe++) begin
            if (record[slot].tokened[probe] && !record[slot].copied_ok[probe]) line = probe;
          end
          event_out.kind = GX_MEV_HELD;
          event_out.slot = GX_SLOT_W'(slot);
          event_out.line = GX_LINE_W'(line);
          mev_valid[bank] <= 1'b1;
          mev[bank] <= event_out;
          record[slot].held_pending += 2;
          count_held++;
          queue_held(chan_of(record[slot].src_tier, record[slot].src_frame), slot, line);
          queue_held(chan_of(record[slot].dst_tier, record[slot].dst_frame), slot, line);
        end
      end
    end
  endtask

  task automatic step_channels();
    response_item_t item;
    token_item_t token;
    int pick;
    int slot;
    for (int chan = 0; chan < NC; chan++) begin
      // Move the token at the head of the sub-queue into a copy read
      if (subqueue[chan].size() != 0 && subqueue[chan][0].due <= cycle) begin
        token = subqueue[chan].pop_front();
        token_credit[token.bank][token.host]++;
        item = '{kind: RESPONSE_READ, cres: '0, slot: token.slot, line: token.line, due: 0};
        item.cres.kind = GX_CLS_COPY_READ;
        item.cres.unit = GX_SRC_MIGRATE;
        item.cres.source = {GX_SLOT_W'(token.slot), GX_LINE_W'(token.line)};
        if (slot_view[token.slot].aborted) begin
          item.kind = RESPONSE_DROP;
          item.cres.status = GX_CRES_DROPPED;
          item.due = cycle + 1;
        end else begin
          item.due = later(read_latency);
          item.cres.status = ($urandom_range(999) < read_error_permille || fail_next_read) ?
              GX_CRES_ERROR : GX_CRES_OKAY;
          fail_next_read = 1'b0;
          item.cres.data =
              line_data(record[token.slot].src_tier, record[token.slot].src_frame, token.line);
        end
        responses[chan].push_back(item);
        if (subqueue[chan].size() != 0 && subqueue[chan][0].due < cycle) begin
          subqueue[chan][0].due = later(queue_latency);
        end
      end

      // Traffic of other units shares the response port
      if (chance(foreign_percent)) begin
        item = '{kind: RESPONSE_FOREIGN, cres: '0, slot: 0, line: 0, due: cycle};
        item.cres.kind = gx_ckind_e'($urandom_range(5));
        item.cres.unit = chance(50) ? GX_SRC_WALKER : GX_SRC_EPOCH;
        item.cres.source = (GX_SOURCE_W - 2)'($urandom);
        item.cres.status = gx_cstatus_e'($urandom_range(2));
        item.cres.data = {16{$urandom}};
        responses[chan].push_back(item);
      end

      // Send one response whose time has come
      cres_valid[chan] <= 1'b0;
      cres[chan] <= '0;
      pick = -1;
      for (int index = 0; index < responses[chan].size(); index++) begin
        if (pick < 0 && responses[chan][index].due <= cycle) pick = index;
      end
      if (pick >= 0) begin
        item = responses[chan][pick];
        responses[chan].delete(pick);
        cres_valid[chan] <= 1'b1;
        cres[chan] <= item.cres;
        slot = item.slot;
        case (item.kind)
          RESPONSE_READ: begin
            record[slot].tokens_live--;
            if (item.cres.status == GX_CRES_OKAY) begin
              record[slot].read_ok[item.line] = 1'b1;
            end else if (!record[slot].error_seen) begin
              record[slot].error_seen  = 1'b1;
              record[slot].error_cycle = cycle;
              if (record[slot].tokens_live + record[slot].writes_live > 0) count_abort_busy++;
            end
          end
          RESPONSE_DROP: begin
            record[slot].tokens_live--;
            count_dropped++;
          end
          RESPONSE_WRITE: begin
            record[slot].writes_live--;
            if (item.cres.status == GX_CRES_OKAY) begin
              memory[memory_key(record[slot].dst_tier, record[slot].dst_frame, item.line)] =
                  item.cres.data;
              // The design still counts a line whose write response meets
              // the copy error in one cycle.
              if (!record[slot].error_seen || record[slot].error_cycle == cycle) begin
                record[slot].copied_ok[item.line] = 1'b1;
              end
            end else begin
              memory[memory_key(record[slot].dst_tier, record[slot].dst_frame, item.line)] = '0;
              if (!record[slot].error_seen) begin
                record[slot].error_seen  = 1'b1;
                record[slot].error_cycle = cycle;
                if (record[slot].tokens_live + record[slot].writes_live > 0) count_abort_busy++;
              end
            end
          end
          default: ;
        endcase
      end

      // Resolve one held half whose line is copied or whose slot aborted
      held_done_valid[chan] <= 1'b0;
      held_done_slot[chan]  <= '0;
      pick = -1;
      if (!held_freeze) begin
        for (int index = 0; index < held_queue[chan].size(); index++) begin
          slot = held_queue[chan][index].slot;
          if (pick < 0 && held_queue[chan][index].due <= cycle
              && (slot_view[slot].copied[held_queue[chan][index].line] || slot_view[slot].aborted))
          begin
            pick = index;
          end
        end
      end
      if (pick >= 0) begin
        slot = held_queue[chan][pick].slot;
        held_queue[chan].delete(pick);
        held_done_valid[chan] <= 1'b1;
        held_done_slot[chan]  <= GX_SLOT_W'(slot);
        record[slot].held_pending--;
        finish_record(slot);
      end
    end
  endtask

  task automatic step_inputs();
    deferred_t item;
    // Release deferred frames in order
    if (deferred.size() != 0 && deferred[0].due <= cycle) begin
      item = deferred.pop_front();
      set_frame_state(item.tier, item.frame, FRAME_FREE);
      free_stack[item.tier].push_back(item.frame);
    end

    for (int t = 0; t < 2; t++) begin
      frame_pop_valid[t] <= frame_enable[t] && free_stack[t].size() != 0;
      frame_pop[t] <= (free_stack[t].size() != 0) ? GX_FRAME_W'(free_stack[t][$]) : '0;
    end

    for (int bank = 0; bank < BANKS; bank++) begin
      for (int host = 0; host < HOSTS; host++) begin
        mop_ready[bank][host] <= chance(mop_ready_percent) && token_credit[bank][host] > 0 &&
            bank_queue[bank].size() < BANK_QUEUE_LIMIT;
      end
    end
    for (int chan = 0; chan < NC; chan++) begin
      creq_ready[chan] <= chance(creq_ready_percent);
    end

    mreq_valid <= send_queue.size() != 0;
    mreq <= (send_queue.size() != 0) ? send_queue[0] : '0;
  endtask

  task automatic drive_idle();
    mreq_valid <= 1'b0;
    mreq <= '0;
    mop_ready <= '0;
    mev_valid <= '0;
    mev <= '0;
    creq_ready <= '0;
    cres_valid <= '0;
    cres <= '0;
    held_done_valid <= '0;
    held_done_slot <= '0;
    frame_pop_valid <= '0;
    frame_pop <= '0;
  endtask

  // Run the models every cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      check(
          !mreq_ready && mop_valid == '0 && creq_valid == '0 && frame_pop_ready == '0
            && !mdone_valid && !dfree_valid && !frame_return_valid,
          "design accepts or offers a transfer in reset");
      reset_models();
      drive_idle();
      // The policy model may offer a request for the first cycle after reset
      mreq_valid <= send_queue.size() != 0;
      mreq <= (send_queue.size() != 0) ? send_queue[0] : '0;
    end else begin
      observe_buffer();
      observe_request();
      observe_done();
      observe_frames();
      observe_operations();
      observe_writes();
      observe_view();
      step_banks();
      step_channels();
      step_inputs();
    end
    record_history();
    if (fatal) fatal_cycle <= cycle;
    // Count cycles of a request that waits for a drain with no slot free
    if (rst_n && dut.request_valid && !dut.refuse && dut.slot_free == '0) count_drain_wait++;
  end

  // Test steps

  task automatic request(int index, int tier, int host = -1,
                         gx_mreq_reason_e reason = GX_MREQ_PROMOTE);
    gx_mreq_t item;
    item = '0;
    item.reason = reason;
    item.host = GX_HOST_W'((host < 0) ? (index % HOSTS) : host);
    item.page = GX_POOL_PAGE_W'(page_number(index));
    item.dst_tier = gx_tier_e'(tier);
    send_queue.push_back(item);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_idle(string phase, int limit = 20_000);
    int waited = 0;
    while (!models_idle() && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(models_idle(), $sformatf("%s: migrations still running after %0d cycles", phase, limit));
    // Let the design free its last slots
    wait_cycles(8);
  endtask

  function automatic bit request_open(int index);
    foreach (send_queue[position]) begin
      if (page_index(int'(send_queue[position].page)) == index) return 1'b1;
    end
    return live[index].valid;
  endfunction

  task automatic wait_done(int index, string phase, int limit = 20_000);
    int waited = 0;
    while (request_open(
        index
    ) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(!request_open(index), $sformatf(
          "%s: page %0d has no done after %0d cycles", phase, index, limit));
  endtask

  function automatic int tier_of(int index);
    return int'(table_entry[index].tier);
  endfunction

  task automatic report_phase(string phase);
    $display(
        "[%0d] %s: %0d checks, %0d failures, committed %0d aborted %0d in place %0d refused %0d",
        cycle, phase, checks, failures, count_committed, count_aborted, count_in_place,
        count_refused);
  endtask

  task automatic set_limits(int limit);
    for (int host = 0; host < GX_MAX_HOSTS; host++) regs.host[host].slot_limit = 5'(limit);
  endtask

  task automatic quiet_knobs();
    read_error_permille = 0;
    write_error_permille = 0;
    install_fetch_error_percent = 0;
    op_fetch_error_percent = 0;
    held_percent = 0;
    held_freeze = 1'b0;
    frame_enable = '{1'b1, 1'b1};
    mop_ready_percent = 80;
    creq_ready_percent = 70;
  endtask

  // Check that every frame has exactly one owner once the models are idle
  task automatic check_frames(string phase);
    int mapped_near = 0;
    int mapped_far = 0;
    int pages_near = 0;
    int pages_far = 0;
    for (int index = 0; index < PAGES; index++) begin
      check(frame_state(int'(table_entry[index].tier), int'(table_entry[index].frame)
            ) == FRAME_MAPPED && !table_entry[index].migrating, $sformatf(
            "%s: page %0d maps a frame that is not mapped", phase, index));
      if (table_entry[index].tier == GX_TIER_NEAR) pages_near++;
      else pages_far++;
    end
    foreach (near_state[frame]) begin
      check(near_state[frame] != FRAME_POPPED, $sformatf("%s: near frame %0d lost", phase, frame));
      if (near_state[frame] == FRAME_MAPPED) mapped_near++;
    end
    foreach (far_state[frame]) begin
      check(far_state[frame] != FRAME_POPPED, $sformatf("%s: far frame %0d lost", phase, frame));
      if (far_state[frame] == FRAME_MAPPED) mapped_far++;
    end
    check(mapped_near == pages_near && mapped_far == pages_far, $sformatf(
          "%s: mapped frames %0d+%0d for pages %0d+%0d",
          phase,
          mapped_near,
          mapped_far,
          pages_near,
          pages_far
          ));
  endtask

  // Directed and random tests
  initial begin
    int index;
    int base;
    int refused;
    regs = '0;
    regs.near_base = GX_CPAGE_W'(NEAR_BASE);
    regs.far_base = GX_CPAGE_W'(FAR_BASE);
    fatal = 1'b0;
    #0.1 rst_n = 1'b0;
    reset_models();
    $display(
        "tb_migrate: %0d hosts, %0d banks, %0d+%0d channels, %0d slots, copy lines %0d near and %0d far",
        HOSTS, BANKS, NN, NF, SLOTS, CFG.copy_lines_near, CFG.copy_lines_far);
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(2);

    // One promotion and one demotion of the same page
    request(3, 0);
    wait_done(3, "promote");
    check(tier_of(3) == 0, "promoted page is not near");
    request(3, 1);
    wait_done(3, "demote");
    check(tier_of(3) == 1, "demoted page is not far");
    wait_idle("single");
    check(count_committed == 2, "single migrations did not both commit");
    report_phase("near to far and far to near");

    // In place, and a refusal by the bank
    base = count_in_place;
    request(5, 1);
    wait_done(5, "in place");
    check(count_in_place == base + 1, "request for the current tier not answered in place");
    table_blocked[6] = 1'b1;
    base = count_refused;
    request(6, 0);
    wait_done(6, "install refused");
    check(count_refused == base + 1, "install of a migrating entry not refused");
    table_blocked[6] = 1'b0;
    install_fetch_error_percent = 100;
    base = count_refused;
    request(7, 0);
    wait_done(7, "install fetch error");
    check(count_refused == base + 1, "install with an unreadable table line not refused");
    install_fetch_error_percent = 0;
    wait_idle("install failures");
    check_frames("install failures");
    report_phase("in place and install failures");

    // Requests wait for a frame, duplicates and requests with every slot running are refused
    frame_enable = '{1'b0, 1'b0};
    request(8, 0);
    wait_cycles(10);
    base = count_refused;
    request(8, 0);
    wait_cycles(10);
    check(count_refused == base + 1 && live[8].valid, "second request for a page not refused");
    for (int page = 9; page < 9 + SLOTS - 1; page++) request(page, 0);
    wait_cycles(SLOTS + 10);
    check(count_refused == base + 1, "request refused while slots were free");
    request(40, 0);
    wait_cycles(10);
    check(count_refused == base + 2 && !live[40].valid,
          "request with every slot running not refused");
    frame_enable = '{1'b1, 1'b1};
    wait_idle("waiting for frames");
    check_frames("waiting for frames");
    report_phase("frame wait and refusal");

    // Slot limit per host
    set_limits(2);
    frame_enable = '{1'b0, 1'b0};
    base = count_refused;
    for (int page = 0; page < 3 * HOSTS; page++) request(page, 1 - tier_of(page));
    wait_cycles(6 * HOSTS + 10);
    check(count_refused == base + HOSTS, $sformatf(
          "limit 2 refused %0d of %0d requests", count_refused - base, 3 * HOSTS));
    frame_enable = '{1'b1, 1'b1};
    wait_idle("slot limit");
    set_limits(0);
    report_phase("slot limit");

    // Fatal refuses new requests and those still waiting for a frame
    frame_enable = '{1'b0, 1'b0};
    request(20, 1 - tier_of(20));
    request(21, 1 - tier_of(21));
    wait_cycles(10);
    base  = count_refused;
    fatal = 1'b1;
    request(22, 1 - tier_of(22));
    wait_cycles(20);
    check(count_refused == base + 3, "fatal did not refuse waiting and new requests");
    fatal = 1'b0;
    frame_enable = '{1'b1, 1'b1};
    wait_idle("fatal");
    report_phase("fatal");

    // Every slot busy at once, with held writes and backpressure
    held_percent = 20;
    mop_ready_percent = 60;
    creq_ready_percent = 50;
    base = count_committed;
    for (int page = 24; page < 24 + SLOTS; page++) request(page, 1 - tier_of(page));
    wait_idle("concurrent");
    check(count_committed == base + SLOTS, "not every concurrent migration committed");
    check_frames("concurrent");
    check_buffer_empty("concurrent");
    quiet_knobs();
    report_phase("concurrent slots");

    // Every slot copying with open ports: reads in flight up to a part's lines, and parts
    // that take one line in and give one out in the same cycles
    clear_buffer_stats();
    mop_ready_percent = 100;
    creq_ready_percent = 100;
    queue_latency = 1;
    bank_latency = 2;
    foreign_percent = 0;
    base = count_committed;
    index = 0;
    for (int page = 0; page < PAGES && index < SLOTS; page++) begin
      if (tier_of(page) == 1) begin
        request(page, 0);
        index++;
      end
    end
    wait_idle("open ports");
    check(count_committed == base + SLOTS, "not every migration with open ports committed");
    check_buffer_empty("open ports");
    index = 0;
    for (int chan = 0; chan < NC; chan++) begin
      $display(
          "part %0d: %0d lines, %0d held at most, %0d reads and lines at most, %0d cycles in and out in a row",
          chan, part_lines(chan), buffer_held_max[chan], buffer_flight_max[chan],
          buffer_both_run_max[chan]);
      if (buffer_both_run_max[chan] > index) index = buffer_both_run_max[chan];
    end
    $display("all %0d slots copying in %0d cycles", SLOTS, busy_all_cycles);
    check(busy_all_cycles > 0, "the slots were never all copying at once");
    check(index >= 16, $sformatf(
          "no part took a line in and gave one out for 16 cycles in a row (%0d)", index));
    index = 0;
    for (int chan = 0; chan < NC; chan++) begin
      if (buffer_flight_max[chan] > index) index = buffer_flight_max[chan];
    end
    check(index > 16 || CFG.copy_lines_far <= 16, $sformatf(
          "no part had more than 16 reads and lines at once (%0d)", index));
    queue_latency = 6;
    bank_latency = 6;
    foreign_percent = 5;
    quiet_knobs();
    report_phase("open ports");

    // Stalled copy writes fill the parts, which then drain to empty
    clear_buffer_stats();
    mop_ready_percent  = 100;
    creq_ready_percent = 0;
    for (int page = 0; page < SLOTS; page++) request(page, 1 - tier_of(page));
    for (int wait_count = 0; wait_count < 4000; wait_count += 50) begin
      wait_cycles(50);
    end
    index = 0;
    for (int chan = 0; chan < NC; chan++) index += buffer_full_seen[chan];
    check(index > 0, "no copy buffer part filled while its writes were stalled");
    for (int chan = 0; chan < NC; chan++) begin
      $display("part %0d: %0d of %0d lines held with writes stalled", chan, buffer_held_max[chan],
               part_lines(chan));
    end

    // Refuse a request while every slot copies
    index = 0;
    for (int slot = 0; slot < SLOTS; slot++) index += slot_view[slot].active;
    check(index == SLOTS, $sformatf("%0d of %0d slots copying with writes stalled", index, SLOTS));
    base = count_refused;
    request(40, 1 - tier_of(40));
    wait_cycles(10);
    check(count_refused == base + 1 && !live[40].valid,
          "request with every slot copying not refused");

    creq_ready_percent = 70;
    base = count_committed;
    wait_idle("buffer full");
    check_buffer_empty("buffer full");
    check_frames("buffer full");
    quiet_knobs();
    report_phase("copy buffer full and empty");

    // Copy errors abort with tokens in flight
    read_error_permille = 20;
    write_error_permille = 20;
    held_percent = 10;
    creq_ready_percent = 20;
    base = count_aborted;
    index = count_abort_busy;
    for (int page = 40; page < 48; page++) request(page, 1 - tier_of(page));
    wait_idle("abort");
    check(count_aborted > base, "no migration aborted under copy errors");
    check(count_abort_busy > index, "no copy error met other copies in flight");
    check(buffer_discards > 0, "no line of an aborted slot was dropped from the copy buffer");
    check_buffer_empty("abort");
    check_frames("abort");
    quiet_knobs();
    report_phase("abort");

    // Abort while later tokens of the slot still wait in the sub-queue
    queue_latency = 150;
    fail_next_read = 1'b1;
    base = count_aborted;
    index = count_dropped;
    request(52, 1 - tier_of(52));
    wait_done(52, "abort behind queued tokens");
    check(count_aborted == base + 1 && count_dropped > index,
          "abort did not wait for its queued tokens to be dropped");
    queue_latency = 6;
    wait_idle("abort behind queued tokens");
    check_frames("abort behind queued tokens");
    report_phase("abort behind queued tokens");

    // Commit and abort retried after table read errors
    op_fetch_error_percent = 30;
    fetch_error_budget = 3;
    write_error_permille = 10;
    base = count_retries;
    for (int page = 48; page < 52; page++) request(page, 1 - tier_of(page));
    wait_idle("retry");
    check(count_retries >= base + 3, "commit or abort not retried after a fetch error");
    check_frames("retry");
    quiet_knobs();
    report_phase("retry after fetch error");

    // Held halves keep the slot until they resolve
    set_limits(1);
    held_percent = 100;
    held_delay = 4;
    index = 52;
    request(index, 1 - tier_of(index));
    wait_cycles(200);
    held_freeze = 1'b1;
    wait_cycles(20);
    held_percent = 0;
    wait_done(index, "held drain");
    base = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (record[slot].valid && record[slot].page == index) base = record[slot].held_pending;
    end
    check(base > 0, "held drain: no held half left when the migration committed");
    // The host's next request waits for the draining slot, and the install
    // check counts that slot until it drains
    base = count_refused;
    request(index + HOSTS, 1 - tier_of(index + HOSTS));
    wait_cycles(20);
    check(count_refused == base && live[index + HOSTS].valid,
          "request of a host whose slot still drains was refused");
    held_freeze = 1'b0;
    wait_idle("held drain");
    check(!live[index + HOSTS].valid, "waiting request of a drained host never ran");
    base = count_committed;
    request(index + HOSTS, 1 - tier_of(index + HOSTS));
    wait_idle("held drain reuse");
    check(count_committed == base + 1, "slot not reused after its held halves resolved");
    set_limits(0);
    held_delay = 20;
    quiet_knobs();
    report_phase("held drain");

    // Every slot held, one of them draining: the request waits, then takes the drained slot
    held_percent = 100;
    held_delay = 4;
    base = count_committed;
    refused = count_refused;
    request(44, 1 - tier_of(44));
    wait_cycles(200);
    held_freeze = 1'b1;
    wait_cycles(20);
    held_percent = 0;
    wait_done(44, "no slot free");
    index = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (record[slot].valid && record[slot].page == 44) index = record[slot].held_pending;
    end
    check(index > 0, "no slot free: no held half left when the migration committed");
    frame_enable = '{1'b0, 1'b0};
    for (int page = 0; page < SLOTS - 1; page++) request(page, 1 - tier_of(page));
    wait_cycles(SLOTS + 10);
    check(count_refused == refused, "request refused while a slot was free");
    index = count_drain_wait;
    request(40, 1 - tier_of(40));
    wait_cycles(50);
    check(live[40].valid && dut.request_valid && count_refused == refused,
          "request with every slot held and one draining was refused");
    check(count_drain_wait > index, "request never waited for a drain with no slot free");
    held_freeze = 1'b0;
    for (int waited = 0; waited < 200 && dut.request_valid; waited++) wait_cycles(1);
    check(!dut.request_valid && live[40].valid && count_refused == refused,
          "waiting request did not take the drained slot");
    frame_enable = '{1'b1, 1'b1};
    wait_idle("no slot free");
    check(count_committed == base + SLOTS + 1, $sformatf(
          "no slot free: %0d of %0d migrations committed", count_committed - base, SLOTS + 1));
    check_frames("no slot free");
    held_delay = 20;
    quiet_knobs();
    report_phase("no slot free, one draining");

    // Random mix on fixed seeds
    for (int round = 0; round < 6; round++) begin
      read_error_permille = (round % 3 == 0) ? 0 : 8;
      write_error_permille = (round % 3 == 2) ? 8 : 0;
      op_fetch_error_percent = (round % 2) * 20;
      install_fetch_error_percent = (round % 2) * 10;
      held_percent = 15;
      mop_ready_percent = 40 + 10 * round;
      creq_ready_percent = 30 + 10 * round;
      set_limits(round % 4);
      for (int count = 0; count < 24; count++) begin
        index = $urandom_range(PAGES - 1);
        if (!live[index].valid)
          request(index, $urandom_range(3) == 0 ? tier_of(index) : 1 - tier_of(index));
        wait_cycles($urandom_range(60));
      end
      wait_idle($sformatf("random round %0d", round));
      check_frames($sformatf("random round %0d", round));
      report_phase($sformatf("random round %0d", round));
    end
    quiet_knobs();
    set_limits(0);

    // Reset in mid-run, then a request in the first cycle after reset
    held_percent = 20;
    for (int page = 0; page < SLOTS; page++) request(page, 1 - tier_of(page));
    wait_cycles(700);
    rst_n = 1'b0;
    wait_cycles(3);
    send_queue.delete();
    request(2, 0);
    wait_cycles(1);
    rst_n = 1'b1;
    wait_done(2, "after reset");
    check(tier_of(2) == 0, "migration after reset did not commit");
    for (int page = 0; page < SLOTS; page++) begin
      if (!live[page].valid && page != 2) request(page, 1 - tier_of(page));
    end
    wait_idle("after reset");
    check_frames("after reset");
    quiet_knobs();
    report_phase("reset in mid-run");

    $display("held pairs %0d, dropped tokens %0d, retries %0d, faults %0d, busy aborts %0d",
             count_held, count_dropped, count_retries, count_faults, count_abort_busy);
    $display("commits timed %0d, longest wait %0d cycles", count_commit_timed, commit_wait_max);
    check(count_commit_timed >= 20, "too few commits timed");
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) $error("tb_migrate: FAIL");
    else $display("tb_migrate: PASS");
    $finish;
  end

  // Stop a run that hangs
  initial begin
    wait (cycle >= CYCLE_LIMIT);
    check(0, "cycle limit reached");
    $display("%0d passed, %0d failed", checks - failures, failures);
    $fatal(1, "tb_migrate: FAIL (cycle limit)");
  end

endmodule
