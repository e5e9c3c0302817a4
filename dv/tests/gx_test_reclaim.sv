// Frame reclamation across epochs

// Page and line numbers mix 32- and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module gx_test_reclaim;
  import gx_pkg::*;
  import gx_check_pkg::*;
  import gx_ref_pkg::*;
  import gx_tb_pkg::*;
  import gx_tb_env_pkg::*;
  import gx_tb_regs_pkg::*;

  localparam longint unsigned PAGES = 64;
  localparam longint unsigned NEAR_FRAMES = 16;
  localparam longint unsigned FAR_FRAMES = 72;
  localparam longint unsigned SPARE_FAR = FAR_FRAMES - PAGES;
  localparam longint unsigned FREE_TOTAL = NEAR_FRAMES + FAR_FRAMES - PAGES;
  localparam int unsigned PACED_PINS = 10;
  localparam int unsigned EPOCH_LOG2 = 12;
  localparam int unsigned RECLAIM_ADVANCES = 2;
  localparam int unsigned MAX_ROUNDS = 8;

  typedef struct {
    cmd_op_e op;
    longint unsigned page;
    gx_tier_e tier;
  } step_t;

  setup_t setup;
  gx_tb_command_book book;
  logic [31:0] epoch_seen;
  int unsigned advances;
  int unsigned promotions;
  int unsigned demotions;

  // Advance count read right after each paced PIN completed, by page
  int unsigned freed_at[longint unsigned];

  // Count the epoch advances since the last read of EPOCH
  task automatic read_epoch();
    logic [31:0] epoch;
    env.reg_read(EPOCH, epoch);
    advances += (epoch - epoch_seen) & 32'h3;
    epoch_seen = epoch;
  endtask

  task automatic wait_advance(string what);
    int unsigned target = advances + 1;
    longint unsigned start = cycle;
    longint unsigned limit = 4 << EPOCH_LOG2;
    while (advances < target && cycle - start < limit) begin
      env.cycles(64);
      read_epoch();
    end
    void'(expect_true(
        advances >= target,
        $sformatf(
            "%s: no epoch advance in %0d cycles, although nothing is in flight", what, limit)
    ));
  endtask

  // Read the three frame counts until two passes agree, since a release can fall between reads
  task automatic read_counts(output logic [31:0] free_near, output logic [31:0] free_far,
                             output logic [31:0] queued);
    logic [31:0] near_again;
    logic [31:0] far_again;
    logic [31:0] queued_again;
    for (int attempt = 0; attempt < 8; attempt++) begin
      env.reg_read(FREE_NEAR, free_near);
      env.reg_read(FREE_FAR, free_far);
      env.reg_read(DFQ_COUNT, queued);
      env.reg_read(FREE_NEAR, near_again);
      env.reg_read(FREE_FAR, far_again);
      env.reg_read(DFQ_COUNT, queued_again);
      if (near_again == free_near && far_again == free_far && queued_again == queued) return;
      env.cycles(8);
    end
  endtask

  function automatic int unsigned near_pages();
    int unsigned count = 0;
    for (longint unsigned page = 0; page < PAGES; page++) begin
      if (model.place_of(env.pool_page(0, page)).tier == GX_TIER_NEAR) count++;
    end
    return count;
  endfunction

  // Check the counts after an advance of the paced phase
  task automatic check_paced(int unsigned pins, string when);
    logic [31:0] free_near;
    logic [31:0] free_far;
    logic [31:0] queued;
    int unsigned due = 0;
    foreach (freed_at[page]) if (freed_at[page] + RECLAIM_ADVANCES <= advances) due++;
    read_counts(free_near, free_far, queued);
    note($sformatf(
         "%s: FREE_NEAR %0d, FREE_FAR %0d, DFQ_COUNT %0d, %0d of %0d freed far frames due",
         when,
         free_near,
         free_far,
         queued,
         due,
         pins
         ));
    void'(expect_true(
        free_near == NEAR_FRAMES - pins,
        $sformatf(
            "%s: FREE_NEAR %0d, expected %0d after %0d pins to near",
            when,
            free_near,
            NEAR_FRAMES - pins,
            pins)
    ));
    void'(expect_true(
        free_far + queued == SPARE_FAR + pins,
        $sformatf(
            "%s: FREE_FAR %0d plus DFQ_COUNT %0d, expected %0d spare far frames plus %0d freed",
            when,
            free_far,
            queued,
            SPARE_FAR,
            pins)
    ));
    void'(expect_true(
        free_far >= SPARE_FAR + due,
        $sformatf(
            "%s: FREE_FAR %0d, expected at least %0d, as %0d freed frames are %0d advances old",
            when,
            free_far,
            SPARE_FAR + due,
            due,
            RECLAIM_ADVANCES)
    ));
  endtask

  // Check that every free or queued frame is counted once, at quiescence
  task automatic check_totals(string when);
    logic [31:0] free_near;
    logic [31:0] free_far;
    logic [31:0] queued;
    int unsigned near = near_pages();
    env.cycles(100);
    read_counts(free_near, free_far, queued);
    note($sformatf(
         "%s: FREE_NEAR %0d, FREE_FAR %0d, DFQ_COUNT %0d, %0d near pages",
         when,
         free_near,
         free_far,
         queued,
         near
         ));
    void'(expect_true(
        free_near + free_far + queued == FREE_TOTAL,
        $sformatf(
            "%s: FREE_NEAR %0d, FREE_FAR %0d and DFQ_COUNT %0d sum to %0d, expected %0d",
            when,
            free_near,
            free_far,
            queued,
            free_near + free_far + queued,
            FREE_TOTAL)
    ));
    void'(expect_true(
        free_near <= NEAR_FRAMES - near && free_far <= SPARE_FAR + near,
        $sformatf(
            "%s: FREE_NEAR %0d or FREE_FAR %0d counts a frame that a page holds",
            when,
            free_near,
            free_far)
    ));
  endtask

  // Check that nothing went wrong with the lists, since no memory access got an error
  task automatic check_no_fault(string when);
    logic [31:0] data;
    int unsigned list_faults;
    longint unsigned errors = 0;
    for (int channel = 0; channel < TB_CHANNELS; channel++) errors += mem[channel].error_responses;
    void'(expect_true(errors == 0, $sformatf("%s: %0d AXI error responses", when, errors)));
    env.drain_faults();
    list_faults = env.take_faults(FAULT_LIST);
    void'(expect_true(
        list_faults == 0,
        $sformatf(
            "%s: %0d LIST faults, although no list line got an AXI error", when, list_faults)
    ));
    void'(expect_true(
        env.faults.size() == 0, $sformatf("%s: %0d other faults logged", when, env.faults.size())
    ));
    env.faults.delete();
    env.reg_read(FAULT_LOST, data);
    void'(expect_true(data == 0, $sformatf("%s: FAULT_LOST reads %0d", when, data)));
    env.reg_read(STATUS, data);
    void'(expect_true(
        !data[STATUS_FATAL],
        $sformatf(
            "%s: STATUS.FATAL set, although no table or list line got an AXI error", when)
    ));
    env.reg_read(INT_STATUS, data);
    void'(expect_true(!data[INT_FATAL], $sformatf("%s: INT_STATUS.FATAL set", when)));
  endtask

  // One PIN to near per epoch, each unpinned at once, with the counts read after every advance
  task automatic paced_pins();
    note($sformatf("%0d pins to near, one per epoch", PACED_PINS));
    check_paced(0, "before the first pin");
    for (int unsigned page = 0; page < PACED_PINS; page++) begin
      wait_advance($sformatf("before pin %0d", page));
      check_paced(page, $sformatf("advance %0d", advances));
      book.run(OP_PIN, 0, page, GX_TIER_NEAR, setup);
      read_epoch();
      freed_at[page] = advances;
      book.run(OP_UNPIN, 0, page, GX_TIER_NEAR, setup);
      promotions++;
    end
    for (int unsigned round = 0; round < RECLAIM_ADVANCES; round++) begin
      wait_advance("after the last pin");
      check_paced(PACED_PINS, $sformatf("advance %0d", advances));
    end
    check_totals("after the paced pins");
    check_no_fault("after the paced pins");
  endtask

  // Commands with up to the queue depth in flight, each PIN followed by its UNPIN
  task automatic run_commands(cmd_op_e op, longint unsigned first, longint unsigned count,
                              gx_tier_e tier, string what);
    step_t in_flight[int unsigned];
    longint unsigned unpins[$];
    longint unsigned next = first;
    longint unsigned start = cycle;
    longint unsigned limit = count * 40_000;
    logic [31:0] data;
    note($sformatf("%s: %0d commands back to back", what, count));
    while ((next < first + count || unpins.size() > 0 || in_flight.num() > 0) &&
           cycle - start < limit) begin

      // Push while the queues have room for the completions
      while (in_flight.num() < TB_CFG.cmd_depth && (unpins.size() > 0 || next < first + count))
      begin
        int unsigned id = env.take_command_id();
        step_t step;
        if (unpins.size() > 0) step = '{OP_UNPIN, unpins.pop_front(), tier};
        else step = '{op, next++, tier};
        env.push_command(step.op, env.pool_page(0, step.page), 0, step.tier, 0, 0, 0, id);
        in_flight[id] = step;
      end

      // Take one completion
      env.reg_read(CPL, data);
      if (data[VALID_BIT]) begin
        cpl_t entry = cpl_t'(data);
        int unsigned id = 32'(entry.id);
        step_t step;
        bit known = in_flight.exists(id);
        void'(expect_true(
            known, $sformatf("%s: completion for command %0d, which is not in flight", what, id)
        ));
        if (!known) continue;
        step = in_flight[id];
        in_flight.delete(id);
        void'(expect_true(
            entry.status == CPL_DONE,
            $sformatf(
                "%s: %s of page %0d completed %s, expected DONE within the cap",
                what,
                step.op.name(),
                step.page,
                entry.status.name())
        ));
        if (entry.status != CPL_DONE) continue;
        book.apply(step.op, 0, step.page, step.tier);
        if (step.op == OP_PIN) begin
          unpins.push_back(step.page);
          if (step.tier == GX_TIER_NEAR) promotions++;
        end
        if (step.op == OP_DEMOTE) demotions++;
      end else begin
        env.cycles(16);
      end
    end
    void'(expect_true(
        in_flight.num() == 0 && next == first + count,
        $sformatf(
            "%s: %0d commands still without a completion after %0d cycles",
            what,
            in_flight.num() + (first + count - next),
            limit)
    ));
  endtask

  // Wait until the near frames freed by demotions are free again
  task automatic wait_near_frames(string what);
    logic [31:0] free_near;
    longint unsigned expected = NEAR_FRAMES - near_pages();
    longint unsigned start = cycle;
    longint unsigned limit = (RECLAIM_ADVANCES + 2) << EPOCH_LOG2;
    do begin
      env.reg_read(FREE_NEAR, free_near);
      if (free_near != expected) env.cycles(64);
    end while (free_near != expected && cycle - start < limit);
    void'(expect_true(
        free_near == expected,
        $sformatf(
            "%s: FREE_NEAR %0d after %0d cycles, expected %0d once the demotions drained",
            what,
            free_near,
            limit,
            expected)
    ));
  endtask

  // Promotions and demotions back to back, through far more frames than the lists keep on chip
  task automatic back_to_back();
    longint unsigned first = PACED_PINS;
    int unsigned rounds = PAGES / NEAR_FRAMES;

    // Add rounds until the promotions outnumber the list entries kept on chip
    while (rounds < MAX_ROUNDS && (rounds + 1) * NEAR_FRAMES <= TB_CFG.stack_top + TB_CFG.dfq_top)
    begin
      rounds++;
    end
    note("promotions and demotions back to back");
    run_commands(OP_PIN, first, NEAR_FRAMES - first, GX_TIER_NEAR, "filling the near tier");
    check_no_fault("after filling the near tier");
    for (int unsigned round = 0; round < rounds; round++) begin
      longint unsigned near_first = (round * NEAR_FRAMES) % PAGES;
      longint unsigned far_first = ((round + 1) * NEAR_FRAMES) % PAGES;
      run_commands(OP_DEMOTE, near_first, NEAR_FRAMES, GX_TIER_FAR, $sformatf(
                   "round %0d demotions", round));
      check_totals($sformatf("after the demotions of round %0d", round));
      wait_near_frames($sformatf("round %0d", round));
      run_commands(OP_PIN, far_first, NEAR_FRAMES, GX_TIER_NEAR, $sformatf(
                   "round %0d promotions", round));
      check_totals($sformatf("after the promotions of round %0d", round));
      check_no_fault($sformatf("round %0d", round));
    end
    note($sformatf("%0d promotions and %0d demotions in all", promotions, demotions));
    void'(expect_true(
        promotions > TB_CFG.stack_top + TB_CFG.dfq_top,
        $sformatf(
            "only %0d promotions, not more than the lists keep on chip", promotions)
    ));
  endtask

  // Every frame is back once the last epochs have drained
  task automatic check_drained();
    logic [31:0] free_near;
    logic [31:0] free_far;
    logic [31:0] queued;
    int unsigned near = near_pages();
    for (int unsigned round = 0; round <= RECLAIM_ADVANCES; round++) begin
      wait_advance("after the last command");
    end
    read_counts(free_near, free_far, queued);
    note($sformatf(
         "drained: FREE_NEAR %0d, FREE_FAR %0d, DFQ_COUNT %0d, %0d near pages",
         free_near,
         free_far,
         queued,
         near
         ));
    void'(expect_true(
        queued == 0,
        $sformatf(
            "DFQ_COUNT %0d, expected 0 once every epoch of a freed frame has drained", queued)
    ));
    void'(expect_true(
        free_near == NEAR_FRAMES - near,
        $sformatf(
            "FREE_NEAR %0d, expected %0d with %0d near pages", free_near, NEAR_FRAMES - near, near)
    ));
    void'(expect_true(
        free_far == SPARE_FAR + near,
        $sformatf(
            "FREE_FAR %0d, expected %0d with %0d pages near", free_far, SPARE_FAR + near, near)
    ));
    env.reg_read(QUEUE_STATUS, free_near);
    void'(expect_true(!free_near[QUEUE_CMD_OVERFLOW], "a command was dropped on a full queue"));
    check_no_fault("at the end");
  endtask

  task automatic run();
    env.cycles(1);
    setup = default_setup(1, PAGES);
    setup.near_frames = NEAR_FRAMES;
    setup.far_frames = FAR_FRAMES;
    setup.epoch_log2 = EPOCH_LOG2;
    setup.cap[0] = NEAR_FRAMES;
    book = new(PAGES);
    tb.reset_block();
    env.configure(setup);
    epoch_seen = 0;
    advances   = 0;
    read_epoch();

    // Give every page content of its own, so that a frame handed out twice shows
    for (longint unsigned page = 0; page < PAGES; page++) env.write_page(0, page);
    env.wait_idle(100_000, "writes to every page");

    paced_pins();
    back_to_back();
    check_drained();

    // Find each moved page in exactly one frame, and read every page back
    book.learn_moved_pages();
    env.check_quiescent("after the moves", 1'b0);
    for (longint unsigned page = 0; page < PAGES; page++) env.read_page(0, page);
    env.wait_idle(100_000, "reads of every page");
    tb.finish_test();
  endtask

endmodule
