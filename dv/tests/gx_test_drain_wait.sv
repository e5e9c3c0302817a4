// Migration requests while every slot is held

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_drain_wait;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam int unsigned HOSTS = TB_HOSTS;
  localparam int unsigned CHANNELS = TB_CHANNELS;
  localparam int unsigned NEAR_CHANS = TB_NEAR_CHANS;
  localparam longint unsigned PAGES = 128;
  localparam logic [3:0] CLASS_QOS = 4'd1;
  localparam logic [3:0] HOST_QOS = 4'd0;
  localparam int unsigned SLOTS = 16;
  localparam int unsigned CMD_OVERFLOW_BIT = 31;

  // Nine promotions and seven pins fill the slots. The seven pins leave one room in the
  // completion queue after the first of them completes, so the two late pins are both taken
  // while the other slots still copy.
  localparam int unsigned PROMOTIONS = 9;
  localparam int unsigned PINS = SLOTS - PROMOTIONS;
  localparam int unsigned AUTO_HOST = 0;
  localparam longint unsigned FIRST_AUTO_PAGE = 16;
  localparam longint unsigned FIRST_PIN_PAGE = 48;

  // Page indices: promotions, pins (the first of them drains), the pin sent during the drain,
  // and the pin sent with every slot copying
  localparam int unsigned DRAIN_INDEX = PROMOTIONS;
  localparam int unsigned WAIT_INDEX = SLOTS;
  localparam int unsigned REFUSED_INDEX = SLOTS + 1;
  localparam int unsigned WATCHED = SLOTS + 2;

  // Copy reads of line 63 are held in memory, so that a page cannot commit before then. The
  // draining page gets the shorter hold. Its owner's writes to another page on the same far
  // channel wait at AW, which is held low, so the held write of line 63 stays queued behind
  // them after the copy.
  localparam int unsigned HELD_LINE = 63;
  localparam longint unsigned BLOCK_PAGE = FIRST_PIN_PAGE + 16;
  localparam int unsigned BLOCK_WRITES = 8;
  localparam int unsigned HOLD = 20_000;
  localparam int unsigned DRAIN_HOLD = 4_000;
  localparam int unsigned DRAIN_STALL = 1_500;
  localparam int unsigned BUSY_SHARE = 2048;
  localparam int unsigned EPOCH_LOG2 = 12;
  localparam int unsigned TOUCH_ROUND = 2048;
  localparam longint unsigned CYCLE_LIMIT = 300_000;

  setup_t setup;
  int unsigned page_owner[WATCHED];
  longint unsigned page_number[WATCHED];
  int unsigned page_channel[WATCHED];
  bit wait_ended_early;

  // Copy progress of the watched pages, by far frame, in cycles (0 until seen)
  int watched[longint unsigned];
  longint unsigned first_copy[WATCHED];
  longint unsigned held_issued[WATCHED];
  longint unsigned held_returned[WATCHED];
  int held_read_page[CHANNELS][256];

  // Host write of the draining page's held line on its source channel
  caddr_t drain_caddr;
  int unsigned drain_channel;
  bit drain_watch;
  int drain_write_id;
  longint unsigned drain_issued;
  longint unsigned drain_ended;

  // Follow the copy reads of the watched pages and the held host write
  always @(posedge tb.clk) begin
    if (tb.rst_n === 1'b1) begin
      for (int channel = NEAR_CHANS; channel < CHANNELS; channel++) begin
        if (tb.axi_req[channel].ar_valid === 1'b1 && tb.axi_rsp[channel].ar_ready === 1'b1 &&
            tb.axi_req[channel].ar.qos == CLASS_QOS) begin
          automatic caddr_t caddr = caddr_t'(tb.axi_req[channel].ar.addr >> GX_LINE_OFFSET_W);
          automatic longint unsigned frame = env.far_frame(channel, caddr);
          if (watched.exists(frame)) begin
            automatic int index = watched[frame];
            if (first_copy[index] == 0) first_copy[index] = cycle;
            if (int'(caddr[GX_LINE_W-1:0]) == HELD_LINE && held_issued[index] == 0) begin
              held_issued[index] = cycle;
              held_read_page[channel][tb.axi_req[channel].ar.id] = index;
            end
          end
        end
        if (tb.axi_rsp[channel].r_valid === 1'b1 && tb.axi_req[channel].r_ready === 1'b1 &&
            held_read_page[channel][tb.axi_rsp[channel].r.id] >= 0) begin
          held_returned[held_read_page[channel][tb.axi_rsp[channel].r.id]] = cycle;
          held_read_page[channel][tb.axi_rsp[channel].r.id] = -1;
        end
      end
      if (drain_watch) begin
        if (tb.axi_req[drain_channel].aw_valid === 1'b1 &&
            tb.axi_rsp[drain_channel].aw_ready === 1'b1 &&
            tb.axi_req[drain_channel].aw.qos == HOST_QOS &&
            caddr_t'(tb.axi_req[drain_channel].aw.addr >> GX_LINE_OFFSET_W) == drain_caddr &&
            drain_issued == 0) begin
          drain_issued   = cycle;
          drain_write_id = tb.axi_req[drain_channel].aw.id;
        end
        if (tb.axi_rsp[drain_channel].b_valid === 1'b1 &&
            tb.axi_req[drain_channel].b_ready === 1'b1 && drain_issued != 0 &&
            drain_ended == 0 && int'(tb.axi_rsp[drain_channel].b.id) == drain_write_id) begin
          drain_ended = cycle;
        end
      end
    end
  end

  function automatic bit running(int unsigned index);
    return first_copy[index] != 0 && held_returned[index] == 0;
  endfunction

  // Slots of the first sixteen pages whose copy is still running, leaving one page out
  function automatic int unsigned running_count(int skip);
    int unsigned count = 0;
    for (int index = 0; index < SLOTS; index++) begin
      if (index != skip && running(index)) count++;
    end
    return count;
  endfunction

  function automatic int unsigned started_count();
    int unsigned count = 0;
    for (int index = 0; index < SLOTS; index++) if (first_copy[index] != 0) count++;
    return count;
  endfunction

  // Poll the completion queue for one command for at most the given cycles
  task automatic poll_completion(int unsigned id, longint unsigned limit, output bit completed);
    longint unsigned start = cycle;
    logic [31:0] data;
    while (!env.completions.exists(id) && cycle - start < limit) begin
      env.reg_read(CPL, data);
      if (data[VALID_BIT]) begin
        cpl_t entry = cpl_t'(data);
        env.completions[32'(entry.id)] = entry;
      end else begin
        env.cycles(16);
      end
    end
    completed = env.completions.exists(id);
  endtask

  // Name the pages, watch their far frames and hold their copy reads of line 63
  task automatic plan_pages();
    for (int index = 0; index < WATCHED; index++) begin
      location_t held;
      if (index < PROMOTIONS) begin
        page_owner[index]  = AUTO_HOST;
        page_number[index] = FIRST_AUTO_PAGE + index;
      end else begin
        int unsigned pin = index - PROMOTIONS;
        page_owner[index] = (index >= SLOTS) ? page_owner[DRAIN_INDEX] :
            ((HOSTS > 2) ? 1 + pin % (HOSTS - 1) : 1);
        page_number[index] = FIRST_PIN_PAGE + pin;
      end
      first_copy[index] = 0;
      held_issued[index] = 0;
      held_returned[index] = 0;
      watched[env.pool_page(page_owner[index], page_number[index])] = index;
      held = model.frame_line('{GX_TIER_FAR, env.pool_page(page_owner[index], page_number[index])},
                              HELD_LINE);
      page_channel[index] = held.channel;
      void'(mem[held.channel].add_delay(held.caddr, held.caddr, 1'b1, 1'b0,
                                        index == DRAIN_INDEX ? DRAIN_HOLD : HOLD, 1));
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int id = 0; id < 256; id++) held_read_page[channel][id] = -1;
    end
  endtask

  // Let the policy engine promote the hot pages of host 0, touching again those not started
  task automatic start_promotions();
    longint unsigned start;
    int unsigned promoted;
    note($sformatf("promoting %0d hot pages of host %0d", PROMOTIONS, AUTO_HOST));
    env.start_promotion(BUSY_SHARE);

    // Touch every hot page that has not started copying, again each round
    start = cycle;
    promoted = 0;
    while (promoted < PROMOTIONS && cycle - start < (2 << EPOCH_LOG2)) begin
      for (int index = 0; index < PROMOTIONS; index++) begin
        if (first_copy[index] != 0) continue;
        host_ctl[AUTO_HOST].read(host_line(AUTO_HOST, page_number[index], index));
        host_ctl[AUTO_HOST].write(host_line(AUTO_HOST, page_number[index], index + 1),
                                  random_line());
      end
      for (int wait_cycles = 0; wait_cycles < TOUCH_ROUND && promoted < PROMOTIONS &&
           cycle - start < (2 << EPOCH_LOG2); wait_cycles++) begin
        env.cycles(1);
        promoted = 0;
        for (int index = 0; index < PROMOTIONS; index++) if (first_copy[index] != 0) promoted++;
      end
    end
    env.reg_write(POLICY_CTRL, 0);
    note($sformatf("%0d promotions copying after %0d cycles", promoted, cycle - start));
    void'(expect_true(promoted == PROMOTIONS, $sformatf(
                      "%0d of %0d hot pages started copying", promoted, PROMOTIONS)));
  endtask

  // Case 1: a pin sent while fifteen slots copy and one drains waits for the drain and runs
  task automatic pin_during_drain(int unsigned pin_ids[PINS], int unsigned wait_id);
    cpl_status_e status;
    longint unsigned start;
    longint unsigned drain_seen;
    longint unsigned released;
    int unsigned owner = page_owner[DRAIN_INDEX];
    bit completed;
    bit reached;
    note("pin while one slot drains");

    // Wait for every slot to copy, with the draining page's held line still in memory
    start = cycle;
    while ((started_count() < SLOTS || held_issued[DRAIN_INDEX] == 0) &&
           held_returned[DRAIN_INDEX] == 0 && cycle - start < DRAIN_HOLD) begin
      env.cycles(1);
    end
    note($sformatf("%0d pages copying at cycle %0d, held line of the draining page read at %0d",
                   started_count(), cycle, held_issued[DRAIN_INDEX]));
    if (!expect_true(started_count() == SLOTS && held_issued[DRAIN_INDEX] != 0 &&
                     held_returned[DRAIN_INDEX] == 0,
                     "every slot copying with the held line of the draining page in memory")) begin
      return;
    end

    // Stop the owner's writes on the source channel, then write the line being copied, which
    // the block must hold behind them
    drain_caddr = model.frame_line('{GX_TIER_FAR, env.pool_page(owner, page_number[DRAIN_INDEX])},
                                   HELD_LINE).caddr;
    drain_channel = page_channel[DRAIN_INDEX];
    drain_issued = 0;
    drain_ended = 0;
    drain_watch = 1'b1;
    mem[drain_channel].aw_ready_percent = 0;
    for (int line = 0; line < BLOCK_WRITES; line++) begin
      host_ctl[owner].write(host_line(owner, BLOCK_PAGE, line), random_line());
    end
    host_ctl[owner].write(host_line(owner, page_number[DRAIN_INDEX], HELD_LINE), random_line());
    env.cycles(64);
    void'(expect_true(held_returned[DRAIN_INDEX] == 0,
                      "the held line was copied before its write arrived"));

    // The pin reports its end while its held write is still queued
    env.wait_completion(pin_ids[0], DRAIN_HOLD + 4_000, status);
    drain_seen = cycle;
    env.expect_status(status, CPL_DONE, "PIN of the draining page");
    note($sformatf("cycle %0d: %0d other slots copying, held write issued at %0d", drain_seen,
                   running_count(DRAIN_INDEX), drain_issued));
    note($sformatf("%0d writes of host %0d outstanding", host_ctl[owner].outstanding, owner));
    reached = running_count(DRAIN_INDEX) == SLOTS - 1 && drain_issued == 0 &&
        held_returned[DRAIN_INDEX] != 0 && host_ctl[owner].outstanding > 0;
    if (!expect_true(reached, "fifteen slots copying and one draining was never reached")) return;
    cover_hit("migration.request_while_draining");

    // Pin another page while the slot drains
    env.push_command(OP_PIN, env.pool_page(owner, page_number[WAIT_INDEX]), 0, GX_TIER_NEAR, 0,
                     0, 0, wait_id);
    poll_completion(wait_id, DRAIN_STALL, completed);
    if (completed) begin
      wait_ended_early = 1'b1;
      fail($sformatf("PIN sent during the drain completed %s before the drain ended, %0d cycles %s",
                     env.completions[wait_id].status.name(), cycle - drain_seen,
                     "after it was sent"));
      env.completions.delete(wait_id);
    end
    void'(expect_true(first_copy[WAIT_INDEX] == 0,
                      "the late pin copied while every slot was held"));
    void'(expect_true(running_count(DRAIN_INDEX) == SLOTS - 1 && drain_issued == 0,
                      "the slots changed while the held write was kept from memory"));

    // Let the writes go, which ends the drain
    mem[drain_channel].aw_ready_percent = 100;
    released = cycle;
    start = cycle;
    while (drain_ended == 0 && cycle - start < 2_000) env.cycles(1);
    note($sformatf("drain seen from cycle %0d, writes let go at %0d", drain_seen, released));
    note($sformatf("held write issued at %0d and answered at %0d", drain_issued, drain_ended));
    void'(expect_true(drain_ended != 0, "the held write was not answered"));
    drain_watch = 1'b0;

    // The late pin starts copying after the drain, in the slot it freed
    if (wait_ended_early) return;
    start = cycle;
    while (first_copy[WAIT_INDEX] == 0 && !env.completions.exists(wait_id) &&
           cycle - start < 6_000) begin
      env.cycles(1);
    end
    note($sformatf("pin sent during the drain started copying at cycle %0d",
                   first_copy[WAIT_INDEX]));
    void'(expect_true(first_copy[WAIT_INDEX] != 0 && first_copy[WAIT_INDEX] > released,
                      "the pin sent during the drain did not start after it"));
  endtask

  // Case 2: a pin sent while all sixteen slots copy and none drains is not taken
  task automatic pin_with_slots_copying(int unsigned refused_id);
    cpl_status_e status;
    longint unsigned sent;
    logic [31:0] free_before;
    logic [31:0] free_after;
    note("pin while every slot copies");
    if (!expect_true(running_count(DRAIN_INDEX) == SLOTS - 1 && running(WAIT_INDEX),
                     $sformatf("sixteen slots copying was never reached (%0d)",
                               running_count(DRAIN_INDEX) + running(WAIT_INDEX)))) begin
      return;
    end
    sent = cycle;
    note($sformatf("cycle %0d: sixteen slots copying, none draining", sent));
    env.reg_read(FREE_NEAR, free_before);
    env.push_command(OP_PIN, env.pool_page(page_owner[REFUSED_INDEX], page_number[REFUSED_INDEX]),
                     0, GX_TIER_NEAR, 0, 0, 0, refused_id);
    env.wait_completion(refused_id, 4_000, status);

    // Sixteen migrations are requested and not ended, so the command checks give BUSY
    env.expect_status(status, CPL_BUSY, "PIN with every slot copying");
    void'(expect_true(running_count(DRAIN_INDEX) == SLOTS - 1 && running(WAIT_INDEX),
                      "a slot ended before the refused pin completed"));
    if (status == CPL_BUSY) cover_hit("migration.request_all_slots_copying");
    env.cycles(400);
    void'(expect_true(first_copy[REFUSED_INDEX] == 0, "the refused pin copied its page"));
    env.reg_read(FREE_NEAR, free_after);
    void'(expect_true(free_after == free_before, $sformatf(
                      "FREE_NEAR moved from %0d to %0d over the refused pin", free_before,
                      free_after)));
  endtask

  task automatic run();
    int unsigned pin_ids[PINS];
    int unsigned wait_id;
    int unsigned refused_id;
    cpl_status_e status;
    logic [31:0] data;
    bit matched;
    env.cycles(1);
    tb.cycle_limit = CYCLE_LIMIT;
    wait_ended_early = 1'b0;
    setup = slots_setup(HOSTS, PAGES, SLOTS, AUTO_HOST, PROMOTIONS, EPOCH_LOG2);
    tb.reset_block();
    env.configure(setup);
    plan_pages();
    start_promotions();

    // Seven pins on top of the promotions
    for (int pin = 0; pin < PINS; pin++) begin
      int unsigned index = PROMOTIONS + pin;
      pin_ids[pin] = env.take_command_id();
      env.push_command(OP_PIN, env.pool_page(page_owner[index], page_number[index]), 0,
                       GX_TIER_NEAR, 0, 0, 0, pin_ids[pin]);
    end
    wait_id = env.take_command_id();
    refused_id = env.take_command_id();

    pin_during_drain(pin_ids, wait_id);
    pin_with_slots_copying(refused_id);

    // Every other pin completes once its held line is read
    for (int pin = 1; pin < PINS; pin++) begin
      int unsigned index = PROMOTIONS + pin;
      env.wait_completion(pin_ids[pin], HOLD + 20_000, status);
      env.expect_status(status, CPL_DONE, $sformatf("PIN of host %0d page %0d", page_owner[index],
                                                    page_number[index]));
    end
    if (!wait_ended_early) begin
      env.wait_completion(wait_id, HOLD + 20_000, status);
      env.expect_status(status, CPL_DONE, "PIN sent during the drain");
    end
    env.reg_poll(host_status(AUTO_HOST, HOST_NEAR_OCCUPANCY), 32'hFFFF_FFFF, PROMOTIONS,
                 HOLD + 20_000, "promotions of the hot pages", matched);

    // The refused pin left no pin behind
    env.command(OP_UNPIN, env.pool_page(page_owner[REFUSED_INDEX], page_number[REFUSED_INDEX]), 0,
                GX_TIER_NEAR, 0, 0, 0, status, 4_000);
    env.expect_status(status, CPL_UNKNOWN_PAGE, "UNPIN of the refused page");
    env.reg_read(QUEUE_STATUS, data);
    void'(expect_true(!data[CMD_OVERFLOW_BIT], "command queue overflow"));

    // No fault is logged
    for (int channel = 0; channel < CHANNELS; channel++) mem[channel].clear_rules();
    env.faults.delete();
    env.drain_faults();
    void'(expect_true(env.faults.size() == 0, $sformatf("%0d faults logged", env.faults.size())));
    env.reg_read(FAULT_LOST, data);
    void'(expect_true(data == 0, $sformatf("%0d faults lost", data)));

    // Read back every moved page and the refused one from where the model puts them
    env.wait_idle(100_000, "writes");
    env.settle();
    for (int index = 0; index <= WAIT_INDEX; index++) begin
      if (index == WAIT_INDEX && wait_ended_early) continue;
      env.learn_frame(page_owner[index], page_number[index], GX_TIER_NEAR);
    end
    for (int index = 0; index < WATCHED; index++) begin
      env.read_page(page_owner[index], page_number[index]);
    end
    env.read_page(page_owner[DRAIN_INDEX], BLOCK_PAGE);
    env.check_quiescent("end of test", 1'b0);
    tb.finish_test();
  endtask

endmodule
