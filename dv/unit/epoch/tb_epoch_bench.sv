// Epoch manager unit bench

module tb_epoch_bench
  import gx_pkg::*;
#(
    parameter gx_cfg_t CFG = GX_CFG_LARGE
) ();

  localparam int NN = CFG.near_chans;
  localparam int NC = CFG.near_chans + CFG.far_chans;
  localparam int BANKS = CFG.banks;
  localparam int NEAR_FRAMES = 400;
  localparam int POOL_PAGES = 48;
  localparam int FAR_FRAMES = 900;
  // Keep the halves in flight within what the build can hold, with room for
  // the appends of one cycle and a held request
  localparam int IN_FLIGHT_BUILD = BANKS * CFG.hosts * (CFG.xq_depth + 1) + NC * CFG.trackers;
  localparam int IN_FLIGHT_LIMIT =
      (IN_FLIGHT_BUILD - 2 * BANKS - 1 < 300) ? IN_FLIGHT_BUILD - 2 * BANKS - 1 : 300;
  localparam longint NEAR_STACK_BASE = 'h1000;
  localparam longint FAR_STACK_BASE = 'h2000;
  localparam longint DFQ_BASE = 'h3000;
  localparam longint CYCLE_LIMIT = 2_000_000;

  typedef enum int {
    FRAME_FREE,
    FRAME_ALLOCATED,
    FRAME_DEFERRED
  } frame_state_e;

  typedef struct {
    int epoch;
    longint due;
  } request_t;

  typedef struct {
    int tier;
    int frame;
    int epoch;
  } deferred_t;

  // Design ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  gx_regs_t regs;
  logic [GX_EPOCH_W-1:0] epoch_current;
  logic [BANKS-1:0][1:0] epoch_add;
  logic [NC-1:0][GX_EPOCHS-1:0][1:0] epoch_done;
  logic epoch_advance;
  logic [1:0] frame_pop_valid;
  logic [1:0] frame_pop_ready;
  logic [1:0][GX_FRAME_W-1:0] frame_pop;
  logic frame_return_valid;
  gx_frame_t frame_return;
  logic dfree_valid;
  gx_frame_t dfree;
  logic [NN-1:0] creq_valid;
  logic [NN-1:0] creq_ready;
  gx_creq_t [NN-1:0] creq;
  logic [NN-1:0] cres_valid;
  gx_cres_t [NN-1:0] cres;
  logic init_start;
  logic [GX_COUNT_W-1:0] free_near;
  logic [GX_COUNT_W-1:0] free_far;
  logic [GX_COUNT_W-1:0] dfq_count;
  logic fatal_set;
  logic fault_valid;
  gx_fault_t fault;
  logic [NN:0] fault_lost;

  // Results
  int checks = 0;
  int failures = 0;

  // Epoch model
  longint cycle = 0;
  int epoch_real = 0;
  longint period = 4096;
  longint last_advance = 0;
  bit gap_checked = 1'b1;
  bit stall_seen = 1'b0;
  bit overdue_reported = 1'b0;
  request_t requests[$];
  request_t held[$];
  int outstanding[int];
  longint last_done[int];
  int in_flight = 0;
  int pending_done[$];
  int pending_hold = 0;

  // Frame model
  frame_state_e frame_state[2][int];
  int allocated[2][$];
  deferred_t deferred[$];
  int free_model[2];
  bit frame_checks = 1'b1;
  bit errors_expected = 1'b0;

  // Stimulus knobs
  bit random_adds = 1'b0;
  int add_percent = 25;
  int add_latency_max = 80;
  bit random_frames = 1'b0;
  int pop_percent = 20;
  int return_percent = 3;
  int dfree_percent = 10;
  int allocation_limit = 120;
  longint dfree_gap = 1;
  int pop_want[2];
  int return_want[2];
  int dfree_want[2];
  bit hold_request = 1'b0;
  bit release_request = 1'b0;
  bit init_request = 1'b0;
  bit first_access = 1'b0;

  // Coverage
  int advances = 0;
  int exact_gaps = 0;
  int stall_cycles = 0;
  int pops = 0;
  int releases = 0;
  int spills[3];
  int fills[3];
  int buffer_hits[3];
  int write_waits = 0;
  int read_waits = 0;
  int ring_wraps = 0;
  int bubble_pops = 0;
  int fatal_count = 0;
  int lost_count = 0;
  int overflow_count = 0;
  gx_fault_t faults[$];

  gx_epoch #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .epoch_current(epoch_current),
      .epoch_add(epoch_add),
      .epoch_done(epoch_done),
      .epoch_advance(epoch_advance),
      .frame_pop_valid(frame_pop_valid),
      .frame_pop_ready(frame_pop_ready),
      .frame_pop(frame_pop),
      .frame_return_valid(frame_return_valid),
      .frame_return(frame_return),
      .dfree_valid(dfree_valid),
      .dfree(dfree),
      .creq_valid(creq_valid),
      .creq_ready(creq_ready),
      .creq(creq),
      .cres_valid(cres_valid),
      .cres(cres),
      .init_start(init_start),
      .free_near(free_near),
      .free_far(free_far),
      .dfq_count(dfq_count),
      .fatal_set(fatal_set),
      .fault_valid(fault_valid),
      .fault(fault),
      .fault_lost(fault_lost)
  );

  tb_epoch_memory #(
      .CFG(CFG)
  ) memory (
      .clk(clk),
      .rst_n(rst_n),
      .creq_valid(creq_valid),
      .creq_ready(creq_ready),
      .creq(creq),
      .cres_valid(cres_valid),
      .cres(cres)
  );

  always #1 clk = ~clk;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic int outstanding_of(int epoch);
    return outstanding.exists(epoch) ? outstanding[epoch] : 0;
  endfunction

  function automatic longint last_done_of(int epoch);
    return last_done.exists(epoch) ? last_done[epoch] : -1000;
  endfunction

  function automatic int take_allocated(int tier);
    int index = $urandom_range(allocated[tier].size() - 1);
    int frame = allocated[tier][index];
    allocated[tier][index] = allocated[tier][allocated[tier].size()-1];
    void'(allocated[tier].pop_back());
    return frame;
  endfunction

  function automatic bit lines_idle();
    return memory.idle() && dut.u_list_port.write_busy == '0 && dut.u_list_port.read_busy == '0;
  endfunction

  // Forget everything the design lost in reset
  function automatic void reset_model();
    requests.delete();
    held.delete();
    outstanding.delete();
    last_done.delete();
    pending_done.delete();
    pending_hold = 0;
    in_flight = 0;
    epoch_real = 0;
    last_advance = cycle + 1;
    gap_checked = 1'b1;
    stall_seen = 1'b0;
    overdue_reported = 1'b0;
    for (int t = 0; t < 2; t++) begin
      frame_state[t].delete();
      allocated[t].delete();
      free_model[t] = 0;
      pop_want[t] = 0;
      return_want[t] = 0;
      dfree_want[t] = 0;
    end
    deferred.delete();
    hold_request = 1'b0;
    release_request = 1'b0;
    init_request = 1'b0;
  endfunction

  // Start a fresh frame universe at init
  function automatic void init_model();
    for (int t = 0; t < 2; t++) begin
      frame_state[t].delete();
      allocated[t].delete();
    end
    deferred.delete();
    for (int f = 0; f < NEAR_FRAMES; f++) frame_state[0][f] = FRAME_FREE;
    for (int f = POOL_PAGES; f < FAR_FRAMES; f++) frame_state[1][f] = FRAME_FREE;
    free_model[0] = NEAR_FRAMES;
    free_model[1] = FAR_FRAMES - POOL_PAGES;
  endfunction

  // Check what happened in the cycle that just ended
  function automatic void observe();
    int oldest;

    // Epoch advance
    if (epoch_advance) begin
      longint gap = cycle - last_advance;
      check(outstanding_of(epoch_real - 3) == 0, $sformatf(
            "advance to epoch %0d while epoch %0d has %0d requests in flight",
            epoch_real + 1,
            epoch_real - 3,
            outstanding_of(
                epoch_real - 3
            )
            ));
      if (gap_checked) begin
        check(gap >= period, $sformatf("advance after %0d cycles, period %0d", gap, period));
        check(gap == period || stall_seen, $sformatf(
              "advance after %0d cycles, period %0d, with nothing in flight", gap, period));
        if (gap == period) exact_gaps++;
      end
      epoch_real++;
      advances++;
      last_advance = cycle;
      gap_checked = 1'b1;
      stall_seen = 1'b0;
      overdue_reported = 1'b0;
    end
    check(epoch_current == GX_EPOCH_W'(epoch_real), $sformatf(
          "epoch_current %0d, expected %0d", epoch_current, epoch_real % GX_EPOCHS));

    // Stall and overdue advance
    oldest = epoch_real - 3;
    if (cycle - last_advance >= period - 4) begin
      if (outstanding_of(oldest) > 0 || last_done_of(oldest) >= cycle - 4) begin
        stall_seen = 1'b1;
        stall_cycles++;
      end
    end
    if (!overdue_reported && cycle - last_advance > period + 8 && outstanding_of(
            oldest
        ) == 0 && last_done_of(
            oldest
        ) < cycle - 8) begin
      check(1'b0, $sformatf("advance overdue in epoch %0d", epoch_real));
      overdue_reported = 1'b1;
    end

    // Release from the deferred-free queue, checked before this cycle's completions
    if (dut.release_head) begin
      releases++;
      if (frame_checks) begin
        deferred_t entry;
        int older = 0;
        check(deferred.size() != 0, "release from an empty queue");
        if (deferred.size() != 0) begin
          entry = deferred.pop_front();
          check(
              entry.tier == int'(dut.dfq_head_frame.tier) &&
                entry.frame == int'(dut.dfq_head_frame.frame),
              $sformatf(
              "released tier %0d frame %0d, expected tier %0d frame %0d",
              dut.dfq_head_frame.tier,
              dut.dfq_head_frame.frame,
              entry.tier,
              entry.frame
              ));
          check(int'(dut.dfq_head_epoch) == entry.epoch % GX_EPOCHS, "released entry epoch tag");
          check(epoch_real > entry.epoch, $sformatf(
                "frame %0d released in its own epoch %0d", entry.frame, entry.epoch));
          foreach (outstanding[e]) begin
            if (e <= entry.epoch) older += outstanding[e];
          end
          check(older == 0, $sformatf(
                "frame %0d of epoch %0d released with %0d older requests in flight",
                entry.frame,
                entry.epoch,
                older
                ));
          frame_state[entry.tier][entry.frame] = FRAME_FREE;
          free_model[entry.tier]++;
        end
      end
    end

    // Appended halves
    for (int b = 0; b < BANKS; b++) begin
      for (int k = 0; k < int'(epoch_add[b]); k++) begin
        request_t request;
        request.epoch = epoch_real;
        request.due   = cycle + longint'($urandom_range(add_latency_max, 2));
        if (pending_hold > 0) begin
          held.push_back(request);
          pending_hold--;
        end else begin
          requests.push_back(request);
        end
        outstanding[epoch_real] = outstanding_of(epoch_real) + 1;
        in_flight++;
      end
    end

    // Completed halves
    begin
      int reported = 0;
      for (int c = 0; c < NC; c++) begin
        for (int e = 0; e < GX_EPOCHS; e++) reported += int'(epoch_done[c][e]);
      end
      check(reported == pending_done.size(), "completion count driven");
    end
    foreach (pending_done[i]) begin
      outstanding[pending_done[i]]--;
      last_done[pending_done[i]] = cycle;
      in_flight--;
    end
    pending_done.delete();

    // Init
    if (init_start) begin
      init_model();
    end

    // Frames handed out
    for (int t = 0; t < 2; t++) begin
      if (frame_pop_valid[t] && frame_pop_ready[t]) begin
        int frame = int'(frame_pop[t]);
        pops++;
        if (frame_checks) begin
          check(frame_state[t].exists(frame) && frame_state[t][frame] == FRAME_FREE, $sformatf(
                "tier %0d frame %0d handed out while %s",
                t,
                frame,
                frame_state[t].exists(
                    frame
                ) ? frame_state[t][frame].name() : "outside the pool"
                ));
          free_model[t]--;
        end
        frame_state[t][frame] = FRAME_ALLOCATED;
        allocated[t].push_back(frame);
        if (pop_want[t] > 0) pop_want[t]--;
      end
    end

    // Frames coming back
    if (frame_return_valid) begin
      frame_state[frame_return.tier][int'(frame_return.frame)] = FRAME_FREE;
      free_model[frame_return.tier]++;
    end
    if (dfree_valid) begin
      deferred_t entry;
      entry.tier = int'(dfree.tier);
      entry.frame = int'(dfree.frame);
      entry.epoch = epoch_real;
      frame_state[entry.tier][entry.frame] = FRAME_DEFERRED;
      deferred.push_back(entry);
    end

    // Faults
    if (fatal_set) fatal_count++;
    lost_count += $countones(fault_lost);
    if (dut.dfq_overflow) overflow_count++;
    if (fault_valid) begin
      faults.push_back(fault);
      check(errors_expected, $sformatf("unexpected fault, info %h", fault.info));
      check(fault.code == GX_FAULT_LIST, "fault code");
    end

    // Coverage of the line port
    if (dut.u_list_port.spill_fire) spills[dut.u_list_port.spill_list]++;
    if (dut.u_list_port.fill_fire) fills[dut.u_list_port.fill_list]++;
    if (dut.u_list_port.buffer_serve) buffer_hits[dut.u_list_port.fill_list]++;
    for (int w = 0; w < 4; w++) begin
      if (dut.u_list_port.write_busy[w] && !dut.u_list_port.write_sent[w] &&
          (dut.u_list_port.write_older[w] & dut.u_list_port.write_busy) != '0) begin
        write_waits++;
      end
    end
    for (int w = 0; w < 4; w++) begin
      if (dut.u_list_port.write_busy[w] && !dut.u_list_port.write_sent[w] &&
          dut.u_list_port.write_read_conflict[w] != '0) begin
        read_waits++;
      end
    end
    if (dut.u_dfq.spill_fire && dut.u_dfq.write_line + 1 == dut.u_dfq.ring_lines) ring_wraps++;
    if (dut.u_dfq.bubble_pop) bubble_pops++;
  endfunction

  // Drive the inputs of the next cycle
  function automatic void drive();
    logic [BANKS-1:0][1:0] add;
    logic [NC-1:0][GX_EPOCHS-1:0][1:0] done;
    logic [1:0] ready;
    add   = '0;
    done  = '0;
    ready = '0;

    init_start <= init_request;
    if (init_request) begin
      init_request = 1'b0;
      epoch_add <= '0;
      epoch_done <= '0;
      frame_pop_ready <= '0;
      frame_return_valid <= 1'b0;
      dfree_valid <= 1'b0;
      return;
    end

    // Appends
    if (hold_request) begin
      add[0] = 2'd1;
      pending_hold = 1;
      hold_request = 1'b0;
    end else if (random_adds && in_flight < IN_FLIGHT_LIMIT) begin
      for (int b = 0; b < BANKS; b++) begin
        if ($urandom_range(99) < add_percent) add[b] = 2'($urandom_range(2, 1));
      end
    end

    // Completions, up to three per channel and epoch
    if (release_request) begin
      foreach (held[i]) begin
        held[i].due = cycle;
        requests.push_front(held[i]);
      end
      held.delete();
      release_request = 1'b0;
    end
    for (int i = 0; i < requests.size() && i < 48; i++) begin
      if (requests[i].due <= cycle) begin
        int slot = requests[i].epoch % GX_EPOCHS;
        int channel = $urandom_range(NC - 1);
        bit placed = 1'b0;
        for (int k = 0; k < NC && !placed; k++) begin
          int c = (channel + k) % NC;
          if (done[c][slot] != 2'd3) begin
            done[c][slot] = done[c][slot] + 2'd1;
            placed = 1'b1;
          end
        end
        if (placed) begin
          pending_done.push_back(requests[i].epoch);
          requests.delete(i);
          i--;
        end
      end
    end

    // Pops
    for (int t = 0; t < 2; t++) begin
      ready[t] = pop_want[t] > 0 ||
          (random_frames && allocated[t].size() < allocation_limit &&
           $urandom_range(99) < pop_percent);
    end

    // Returns and frees, one of each per cycle
    frame_return_valid <= 1'b0;
    dfree_valid <= 1'b0;
    for (int k = 0; k < 2; k++) begin
      int t = (int'(cycle) + k) % 2;
      if (allocated[t].size() != 0 && (return_want[t] > 0 || (random_frames && $urandom_range(
              99
          ) < return_percent))) begin
        frame_return_valid <= 1'b1;
        frame_return <= '{tier: gx_tier_e'(t), frame: GX_FRAME_W'(take_allocated(t))};
        if (return_want[t] > 0) return_want[t]--;
        break;
      end
    end
    for (int k = 0; k < 2; k++) begin
      int t = (int'(cycle) + k + 1) % 2;
      if (allocated[t].size() != 0 &&
          ((dfree_want[t] > 0 && cycle % dfree_gap == 0) ||
           (random_frames && $urandom_range(
              99
          ) < dfree_percent))) begin
        dfree_valid <= 1'b1;
        dfree <= '{tier: gx_tier_e'(t), frame: GX_FRAME_W'(take_allocated(t))};
        if (dfree_want[t] > 0) dfree_want[t]--;
        break;
      end
    end

    epoch_add <= add;
    epoch_done <= done;
    frame_pop_ready <= ready;
  endfunction

  // Drive the access of the first cycle after reset
  function automatic void drive_first_access();
    logic [BANKS-1:0][1:0] add;
    add = '0;
    add[0] = 2'd1;
    pending_hold = 1;
    epoch_add <= add;
    dfree_valid <= 1'b1;
    dfree <= '{tier: GX_TIER_NEAR, frame: GX_FRAME_W'(5)};
    frame_return_valid <= 1'b1;
    frame_return <= '{tier: GX_TIER_FAR, frame: GX_FRAME_W'(7)};
  endfunction

  function automatic void drive_idle();
    init_start <= 1'b0;
    epoch_add <= '0;
    epoch_done <= '0;
    frame_pop_ready <= '0;
    frame_return_valid <= 1'b0;
    dfree_valid <= 1'b0;
  endfunction

  // Run the model and the stimulus
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reset_model();
      drive_idle();
      if (first_access) begin
        drive_first_access();
        first_access = 1'b0;
      end
    end else begin
      observe();
      drive();
    end
    if (cycle > CYCLE_LIMIT) begin
      check(1'b0, "cycle limit reached");
      $finish;
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic check_reset_outputs();
    check(creq_valid == '0 && frame_pop_valid == '0 && !epoch_advance && !fatal_set && !fault_valid,
          "outputs quiet in reset");
  endtask

  task automatic reset_and_first_access(string label);
    $display("[%0d] %s: reset, then an access in the first cycle after it", cycle, label);
    repeat (5) begin
      @(negedge clk);
      check_reset_outputs();
    end
    first_access = 1'b1;
    @(negedge clk);
    check_reset_outputs();
    rst_n = 1'b1;
    wait_cycles(4);
    check(epoch_current == '0, "epoch after reset");
    check(dfq_count == GX_COUNT_W'(1), $sformatf(
          "dfq_count %0d after a free in the first cycle", dfq_count));
    check(free_far == GX_COUNT_W'(1) && free_near == '0, "free counts after a return");
    check(frame_pop_valid == 2'b10 && frame_pop[1] == GX_FRAME_W'(7), "returned frame offered");
    pop_want[1] = 1;
    wait_cycles(3);
    check(pop_want[1] == 0 && free_far == '0, "returned frame taken");
  endtask

  task automatic init_frames();
    @(negedge clk);
    init_request = 1'b1;
    wait_cycles(4);
    check(
        free_near == GX_COUNT_W'(NEAR_FRAMES) &&
              free_far == GX_COUNT_W'(FAR_FRAMES - POOL_PAGES) && dfq_count == '0,
        $sformatf("counts after init: near %0d far %0d queue %0d", free_near, free_far, dfq_count));
    check(frame_pop_valid == 2'b11, "frames offered after init");
  endtask

  // Let every request finish and the queue drain, then compare the counts
  task automatic quiesce(string label);
    bit done;
    longint waited = 0;
    $display("[%0d] %s: draining", cycle, label);
    random_adds   = 1'b0;
    random_frames = 1'b0;
    @(negedge clk);
    release_request = 1'b1;
    do begin
      @(negedge clk);
      waited++;
      done = requests.size() == 0 && held.size() == 0 && deferred.size() == 0 &&
          dfq_count == '0 && lines_idle() && dut.u_near_stack.fill_pending == 1'b0 &&
          dut.u_far_stack.fill_pending == 1'b0;
    end while (!done && waited < 8 * period);
    check(done, $sformatf("%s: drained within %0d cycles", label, 8 * period));
    wait_cycles(20);
    check(free_near == GX_COUNT_W'(free_model[0]) && free_far == GX_COUNT_W'(free_model[1]),
          $sformatf(
          "%s: free counts near %0d far %0d, model %0d %0d",
          label,
          free_near,
          free_far,
          free_model[0],
          free_model[1]
          ));
    check(dfq_count == '0, "queue empty");
  endtask

  // Take every frame once, which shows none was lost or handed out twice
  task automatic take_all(string label);
    int waited = 0;
    $display("[%0d] %s: taking every free frame", cycle, label);
    pop_want[0] = 1 << 30;
    pop_want[1] = 1 << 30;
    while ((free_model[0] != 0 || free_model[1] != 0) && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    wait_cycles(100);
    check(free_model[0] == 0 && free_model[1] == 0, $sformatf(
          "%s: frames left in the model, near %0d far %0d", label, free_model[0], free_model[1]));
    check(frame_pop_valid == '0 && free_near == '0 && free_far == '0, $sformatf(
          "%s: design still offers frames, near %0d far %0d", label, free_near, free_far));
    check(allocated[0].size() == NEAR_FRAMES && allocated[1].size() == FAR_FRAMES - POOL_PAGES,
          $sformatf(
          "%s: %0d near and %0d far frames handed out",
          label,
          allocated[0].size(),
          allocated[1].size()
          ));
    pop_want[0] = 0;
    pop_want[1] = 0;
  endtask

  task automatic run_wrap();
    int start;
    $display("[%0d] wrap: a request of epoch 0 held through three advances", cycle);
    random_adds = 1'b1;
    add_percent = 30;
    while (epoch_real < 3) @(negedge clk);
    wait_cycles(int'(period + period / 2));
    check(epoch_real == 3, $sformatf("epoch %0d while epoch 0 holds a request", epoch_real));
    check(deferred.size() == 1 && dfq_count == GX_COUNT_W'(1),
          "frame of epoch 0 held in the queue");
    @(negedge clk);
    release_request = 1'b1;
    wait_cycles(12);
    check(epoch_real == 4, $sformatf("epoch %0d after the old request completed", epoch_real));
    check(deferred.size() == 0 && dfq_count == '0, "frame of epoch 0 released");

    // A younger entry waits for an older epoch even once its own epoch drained
    $display("[%0d] wrap: a frame of epoch %0d behind a request of epoch %0d", cycle,
             epoch_real + 1, epoch_real);
    start = epoch_real;
    hold_request = 1'b1;
    while (epoch_real == start) @(negedge clk);
    dfree_want[1] = 1;
    while (dfree_want[1] != 0) @(negedge clk);
    while (epoch_real < start + 3) @(negedge clk);
    wait_cycles(int'(period));
    check(epoch_real == start + 3 && deferred.size() == 1 && dfq_count == GX_COUNT_W'(1),
          "younger frame held behind the older epoch");
    @(negedge clk);
    release_request = 1'b1;
    wait_cycles(12);
    check(deferred.size() == 0 && dfq_count == '0, "younger frame released");
    random_adds = 1'b0;
  endtask

  task automatic run_period();
    int start;
    $display("[%0d] period: exact advances, clamped and changed periods", cycle);
    wait_cycles(200);
    start = exact_gaps;
    while (exact_gaps < start + 2) @(negedge clk);
    regs.epoch_period_log2 = 5'd3;
    while (exact_gaps < start + 4) @(negedge clk);
    regs.epoch_period_log2 = 5'd13;
    period = 8192;
    gap_checked = 1'b0;
    while (exact_gaps < start + 6) @(negedge clk);
    regs.epoch_period_log2 = 5'd12;
    period = 4096;
    gap_checked = 1'b0;
    while (exact_gaps < start + 7) @(negedge clk);
  endtask

  // Wait for the next epoch advance, then for the release that follows it
  task automatic wait_advance();
    int start = epoch_real;
    while (epoch_real == start) @(negedge clk);
    wait_cycles(20);
  endtask

  // Free the far frame of a page in each of ten epochs, then a burst
  // The pages hold far frames below the pool size, so the frames go onto a far
  // stack that nothing pops, past its room limit and its spill mark.
  task automatic run_reclaim();
    int free_start;
    int burst;
    $display("[%0d] reclaim: far frames of pages freed one per epoch, then back to back", cycle);
    while (!lines_idle()) @(negedge clk);
    for (int f = 0; f < POOL_PAGES; f++) begin
      frame_state[1][f] = FRAME_ALLOCATED;
      allocated[1].push_back(f);
    end
    free_start = FAR_FRAMES - POOL_PAGES;
    check(free_far == GX_COUNT_W'(free_start) && dfq_count == '0, "reclaim: counts at the start");
    wait_advance();
    for (int k = 1; k <= 10; k++) begin
      pop_want[0]   = 1;
      dfree_want[1] = 1;
      while (dfree_want[1] != 0 || pop_want[0] != 0) @(negedge clk);
      wait_cycles(4);
      check(dfq_count == GX_COUNT_W'(1), $sformatf(
            "reclaim: dfq_count %0d after free %0d, expected 1", dfq_count, k));
      wait_advance();
      $display("[%0d] reclaim: epoch %0d, free far %0d, queue %0d", cycle, epoch_real, free_far,
               dfq_count);
      check(free_far == GX_COUNT_W'(free_start + k) && dfq_count == '0, $sformatf(
            "reclaim: free far %0d and queue %0d after free %0d, expected %0d and 0",
            free_far,
            dfq_count,
            k,
            free_start + k
            ));
    end

    // Free the other frames back to back
    burst = allocated[1].size();
    dfree_want[1] = burst;
    while (dfree_want[1] != 0) @(negedge clk);
    wait_cycles(4);
    check(dfq_count == GX_COUNT_W'(burst), $sformatf(
          "reclaim: dfq_count %0d after a burst of %0d frees", dfq_count, burst));
    wait_advance();
    for (int i = 0; i < 2000 && dfq_count != '0; i++) @(negedge clk);
    check(free_far == GX_COUNT_W'(free_start + 10 + burst) && dfq_count == '0, $sformatf(
          "reclaim: free far %0d and queue %0d after the burst, expected %0d and 0",
          free_far,
          dfq_count,
          free_start + 10 + burst
          ));
    check(faults.size() == 0 && fatal_count == 0, "reclaim: no list fault");
    while (!lines_idle()) @(negedge clk);
  endtask

  task automatic run_stack(int tier);
    int spilled;
    int filled;
    int hits;
    int waits;
    $display("[%0d] stack %0d: spill, fill of the same line with its write response delayed",
             cycle, tier);
    memory.slow_ack_percent = 100;
    memory.slow_ack_cycles = 600;
    spilled = spills[tier];
    filled = fills[tier];
    hits = buffer_hits[tier];
    waits = write_waits;
    pop_want[tier] = 45;
    while (pop_want[tier] != 0) @(negedge clk);
    return_want[tier] = 45;
    while (return_want[tier] != 0) @(negedge clk);
    wait_cycles(10);
    check(spills[tier] == spilled + 1, $sformatf("stack %0d spilled once", tier));
    pop_want[tier] = 16;
    while (pop_want[tier] != 0) @(negedge clk);
    wait_cycles(10);
    check(fills[tier] == filled + 1 && buffer_hits[tier] == hits + 1, $sformatf(
          "stack %0d filled from the write buffer", tier));
    return_want[tier] = allocated[tier].size();
    while (return_want[tier] != 0) @(negedge clk);
    wait_cycles(10);
    check(spills[tier] == spilled + 2 && write_waits > waits, $sformatf(
          "stack %0d spilled the same line again behind the open write", tier));
    pop_want[tier] = 16;
    while (pop_want[tier] != 0) @(negedge clk);
    wait_cycles(10);
    check(fills[tier] == filled + 2 && buffer_hits[tier] == hits + 2, $sformatf(
          "stack %0d filled from the newer of two buffered writes", tier));
    memory.slow_ack_percent = 0;
    while (!lines_idle()) @(negedge clk);
  endtask

  task automatic run_init_midway();
    int waits;
    $display("[%0d] init while a stack fill is outstanding", cycle);
    init_frames();
    pop_want[0] = 45;
    while (pop_want[0] != 0) @(negedge clk);
    return_want[0] = 45;
    while (return_want[0] != 0) @(negedge clk);
    while (!lines_idle()) @(negedge clk);
    memory.slow_read_percent = 100;
    memory.slow_read_cycles = 1500;
    pop_want[0] = 16;
    while (pop_want[0] != 0) @(negedge clk);
    wait_cycles(20);
    check(dut.u_near_stack.fill_pending, "stack fill outstanding");
    init_frames();

    // The same line is written again while the old read is open
    waits = read_waits;
    pop_want[0] = 45;
    while (pop_want[0] != 0) @(negedge clk);
    return_want[0] = 45;
    while (return_want[0] != 0) @(negedge clk);
    wait_cycles(20);
    check(read_waits > waits, "write held behind the read of the same line");
    memory.slow_read_percent = 0;
    while (!lines_idle()) @(negedge clk);
    wait_cycles(20);
    check(free_near == GX_COUNT_W'(free_model[0]), $sformatf(
          "read from before init dropped, near %0d model %0d", free_near, free_model[0]));
  endtask

  task automatic run_queue();
    int spilled;
    // Frees come in a burst of one per slot, then at about twice the rate
    // that copies at the full class share allow.
    $display("[%0d] queue: 300 frees while an old request holds the epoch", cycle);
    memory.slow_ack_percent = 10;
    memory.slow_ack_cycles = 300;
    spilled = spills[2];
    @(negedge clk);
    hold_request = 1'b1;
    pop_want[0]  = 150;
    pop_want[1]  = 150;
    while (pop_want[0] != 0 || pop_want[1] != 0) @(negedge clk);
    dfree_want[0] = 16;
    dfree_want[1] = 16;
    while (dfree_want[0] != 0 || dfree_want[1] != 0) @(negedge clk);
    dfree_gap = 8;
    dfree_want[0] = 134;
    dfree_want[1] = 134;
    while (dfree_want[0] != 0 || dfree_want[1] != 0) @(negedge clk);
    dfree_gap = 1;
    wait_cycles(50);
    check(dfq_count == GX_COUNT_W'(300), $sformatf("dfq_count %0d", dfq_count));
    check(spills[2] >= spilled + 10, $sformatf("queue spilled %0d lines", spills[2] - spilled));
    quiesce("queue");
    check(fills[2] == spills[2], "every queue line read back");
  endtask

  task automatic run_random(string label, int rounds);
    $display("[%0d] %s: random traffic, %0d rounds", cycle, label, rounds);
    memory.slow_ack_percent = 10;
    memory.slow_ack_cycles = 300;
    random_adds = 1'b1;
    random_frames = 1'b1;
    add_percent = 25;
    for (int round = 0; round < rounds; round++) begin
      pop_percent = $urandom_range(40, 5);
      dfree_percent = $urandom_range(6, 1);
      return_percent = $urandom_range(3, 0);
      memory.ready_percent = $urandom_range(90, 30);
      memory.latency_max = $urandom_range(120, 10);
      wait_cycles($urandom_range(9000, 3000));
      hold_request = 1'b1;
      wait_cycles($urandom_range(12000, 4000));
      release_request = 1'b1;
      $display("[%0d] %s: round %0d, epoch %0d, queue %0d, free %0d %0d", cycle, label, round,
               epoch_real, dfq_count, free_near, free_far);
    end
    memory.slow_ack_percent = 0;
  endtask

  task automatic run_reset_midway();
    $display("[%0d] reset in mid-traffic", cycle);
    memory.slow_ack_percent = 20;
    random_adds = 1'b1;
    random_frames = 1'b1;
    hold_request = 1'b1;
    wait_cycles(3000);
    while (memory.idle()) @(negedge clk);
    #0.5 rst_n = 1'b0;
    random_adds = 1'b0;
    random_frames = 1'b0;
    memory.slow_ack_percent = 0;
    reset_and_first_access("reset in mid-traffic");
  endtask

  task automatic run_errors();
    int pops_before;
    int dropped;
    $display("[%0d] errors: queue overflow, a failed stack write, a failed queue read", cycle);
    errors_expected = 1'b1;
    pop_want[0] = 45;
    pop_want[1] = 150;
    while (pop_want[0] != 0 || pop_want[1] != 0) @(negedge clk);

    // Overflow the queue while its line writes hang
    memory.slow_ack_percent = 100;
    memory.slow_ack_cycles  = 2000;
    @(negedge clk);
    hold_request  = 1'b1;
    dfree_want[1] = 150;
    while (dfree_want[1] != 0) @(negedge clk);
    wait_cycles(4);
    dropped = faults.size();
    check(dropped > 0 && fatal_count == dropped, $sformatf("%0d frees dropped on overflow", dropped
          ));
    foreach (faults[i]) begin
      check(faults[i].tag == GX_TAG_W'('b1010) && faults[i].info == '0, $sformatf(
            "overflow fault tag %0d", faults[i].tag));
    end
    check(dfq_count == GX_COUNT_W'(150 - dropped), $sformatf(
          "dfq_count %0d after %0d dropped frees", dfq_count, dropped));

    // No frame comes out after the error but the ones already offered
    frame_checks = 1'b0;
    pops_before  = pops;
    pop_want[0]  = 100;
    pop_want[1]  = 100;
    wait_cycles(300);
    check(pops - pops_before <= 2 && frame_pop_valid == '0, $sformatf(
          "%0d frames handed out after a list error", pops - pops_before));
    pop_want[0] = 0;
    pop_want[1] = 0;
    memory.slow_ack_percent = 0;
    while (!lines_idle()) @(negedge clk);

    // Fail the next stack write
    memory.inject_region = 0;
    memory.inject_write_errors = 1;
    return_want[0] = allocated[0].size();
    while (return_want[0] != 0) @(negedge clk);
    for (int i = 0; i < 2000 && faults.size() == dropped; i++) @(negedge clk);
    check(faults.size() == dropped + 1 && fatal_count == dropped + 1,
          "fatal and fault after a write error");
    if (faults.size() > dropped) begin
      check(
          faults[dropped].tag == GX_TAG_W'(4) &&
                faults[dropped].info == GX_AXI_ADDR_W'(NEAR_STACK_BASE << GX_PAGE_OFFSET_W),
          $sformatf("write fault tag %0d info %h", faults[dropped].tag, faults[dropped].info));
    end

    // Fail the first queue line read back
    memory.inject_region = 2;
    memory.inject_read_errors = 1;
    @(negedge clk);
    release_request = 1'b1;
    for (longint i = 0; i < 8 * period && dfq_count != '0; i++) @(negedge clk);
    check(faults.size() == dropped + 2 && fatal_count == dropped + 2,
          "fatal and fault after a read error");
    if (faults.size() > dropped + 1) begin
      check(
          faults[dropped+1].tag == GX_TAG_W'(2) &&
                faults[dropped+1].info[GX_AXI_ADDR_W-1:GX_PAGE_OFFSET_W] ==
                GX_CPAGE_W'(DFQ_BASE),
          $sformatf("read fault tag %0d info %h", faults[dropped+1].tag, faults[dropped+1].info));
    end
    check(dfq_count == '0, "queue drains after the failed read");
  endtask

  initial begin
    regs = '0;
    regs.near_frames = GX_COUNT_W'(NEAR_FRAMES);
    regs.far_frames = GX_COUNT_W'(FAR_FRAMES);
    regs.pool_pages = (GX_POOL_PAGE_W + 1)'(POOL_PAGES);
    regs.near_stack_base = GX_CPAGE_W'(NEAR_STACK_BASE);
    regs.far_stack_base = GX_CPAGE_W'(FAR_STACK_BASE);
    regs.dfq_base = GX_CPAGE_W'(DFQ_BASE);
    regs.epoch_period_log2 = 5'd12;
    memory.region_base[0] = NEAR_STACK_BASE;
    memory.region_base[1] = FAR_STACK_BASE;
    memory.region_base[2] = DFQ_BASE;
    memory.region_lines[0] = (NEAR_FRAMES + 15) / 16;
    memory.region_lines[1] = (FAR_FRAMES + 15) / 16;
    memory.region_lines[2] = (NEAR_FRAMES + FAR_FRAMES + 15) / 16;
    $display("tb_epoch: %0d near and %0d far channels, %0d banks", NN, CFG.far_chans, BANKS);

    reset_and_first_access("start");
    run_wrap();
    init_frames();
    run_period();
    run_reclaim();
    init_frames();
    run_stack(0);
    run_stack(1);
    run_init_midway();
    run_queue();
    run_random("random", 8);
    quiesce("random");
    take_all("random");

    run_reset_midway();
    init_frames();
    run_random("after reset", 2);
    quiesce("after reset");
    take_all("after reset");

    init_frames();
    run_errors();

    // Show that every scenario was reached
    $display("coverage: advances %0d, exact periods %0d, stall cycles %0d, releases %0d", advances,
             exact_gaps, stall_cycles, releases);
    $display("coverage: spills %0d %0d %0d, fills %0d %0d %0d, buffered fills %0d %0d %0d",
             spills[0], spills[1], spills[2], fills[0], fills[1], fills[2], buffer_hits[0],
             buffer_hits[1], buffer_hits[2]);
    $display(
        "coverage: write waits %0d %0d, ring wraps %0d, bubbles %0d, overtakes %0d, slow acks %0d",
        write_waits, read_waits, ring_wraps, bubble_pops, memory.overtakes, memory.slow_acks);
    $display("coverage: faults %0d, fatal pulses %0d, memory errors %0d", faults.size(),
             fatal_count, memory.errors_sent);
    check(faults.size() + lost_count == memory.errors_sent + overflow_count,
          $sformatf("%0d faults and %0d lost for %0d failed lines and %0d overflows",
                    faults.size(), lost_count, memory.errors_sent, overflow_count));
    check(stall_cycles > 0 && exact_gaps >= 7, "epoch scenarios reached");
    check(spills[0] > 2 && spills[1] > 2 && spills[2] > 20, "every list spilled");
    check(fills[0] > 1 && fills[1] > 1 && fills[2] > 20, "every list filled");
    check(buffer_hits[0] > 0 && buffer_hits[1] > 0, "fills served from the write buffer");
    check(write_waits > 0 && read_waits > 0 && ring_wraps > 0 && memory.overtakes > 0,
          "ordering scenarios reached");

    failures += memory.failures;
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) $error("tb_epoch: FAIL");
    $finish;
  end

endmodule
