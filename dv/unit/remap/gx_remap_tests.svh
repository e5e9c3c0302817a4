// Directed tests of the remap bank testbench

bit touched[TLINES];

// A line of the host that no test has used since the table init
function automatic int fresh_line(int host, int avoid_set = -1);
  int count;
  for (int index = 0; index < owned_lines[host].size(); index++) begin
    int tline;
    tline = owned_lines[host][index];
    if (!touched[tline] && !locked_line[tline] && line_set(tline) != avoid_set) begin
      touched[tline] = 1;
      return tline;
    end
  end
  // Every line was used, so take one whose set differs
  count = owned_lines[host].size();
  for (int index = 0; index < count; index++) begin
    int tline;
    int position;
    position = (index + int'(cycle % 64)) % count;
    tline = owned_lines[host][position];
    if (line_set(tline) != avoid_set && !locked_line[tline]) begin
      return tline;
    end
  end
  return owned_lines[host][0];
endfunction

function automatic int locked_in_set(int set);
  int count;
  count = 0;
  for (int index = 0; index < set_lines[set].size(); index++) begin
    count += int'(locked_line[set_lines[set][index]]);
  end
  return count;
endfunction

task automatic issue_tag(input int host, input bit write, input int page, input int line,
                         output int tag);
  int position;
  position = send_queue[host].size();
  issue(host, write, page, line);
  tag = send_queue[host][position].tag;
  touched[page/16] = 1;
endtask

// Fill the set of a line with other lines until it is evicted
task automatic crowd_set(input int tline, input int rounds);
  int set;
  int used;
  set = line_set(tline);
  for (int round = 0; round < rounds; round++) begin
    used = 0;
    for (int index = 0; index < set_lines[set].size(); index++) begin
      int other;
      other = set_lines[set][index];
      if (other != tline && used < WAYS + 2) begin
        issue(line_owner(other), 0, page_of(other, 15), 0);
        touched[other] = 1;
        used++;
      end
    end
    wait_requests("crowd set");
  end
endtask

function automatic logic [511:0] reference_line(int tline);
  logic [511:0] line;
  for (int slot = 0; slot < 16; slot++) begin
    line[32*slot+:32] = 32'(ref_table[page_of(tline, slot)]);
  end
  return line;
endfunction

// An access and a visit in the first cycle after reset ends
task automatic test_first_cycle_after_reset();
  int tag;
  int tline;
  int visits_before;
  apply_reset();
  tline = fresh_line(1 % HOSTS);
  @(negedge clk);
  rst_n = 1'b0;
  issue_tag(1 % HOSTS, 1'b0, page_of(tline, 3), 7, tag);
  visits_before = visits_done;
  visit_line = fresh_line(0);
  visit_accepted = 0;
  repeat (3) @(posedge clk);
  check(!tag_accepted[1%HOSTS][tag], "no request accepted while in reset");
  check(!visit_accepted, "no visit accepted while in reset");
  @(negedge clk);
  rst_n = 1'b1;
  wait_idle("first cycle after reset");
  check(last_translate_cycle[1%HOSTS][tag] > 0, "request presented at reset release translated");
  check(visits_done == visits_before + 1, "visit presented at reset release completed");
  $display("[%0d] first cycle after reset: done", cycle);
endtask

// A hit takes six cycles from the bank queue write to the sub-queue write
task automatic test_hit_latency();
  int tag;
  int tline;
  int page;
  longint latency;
  tline = fresh_line(0);
  page  = page_of(tline, 5);
  issue_tag(0, 1'b0, page, 1, tag);
  wait_idle("latency warm-up");
  wait_cycles(10);
  issue_tag(0, 1'b0, page, 2, tag);
  wait_idle("latency");
  latency = last_translate_cycle[0][tag] - outstanding[0][tag].accepted;
  check(latency == 6, $sformatf("hit latency %0d cycles, expected 6", latency));
  hit_latency = int'(latency);
  $display("[%0d] hit latency: %0d cycles from bank queue write to sub-queue write", cycle,
           latency);
endtask

// Misses on one line coalesce and replay in arrival order, and another
// host's hit passes them
task automatic test_coalescing();
  int tline;
  int warm_line;
  int tags[$];
  int other_tag;
  int order[$];
  int first_index;
  int reads_before;
  int host;
  int other;
  int log_start;
  host = 0;
  other = 1 % HOSTS;
  tline = fresh_line(host);
  warm_line = fresh_line(other);
  issue(other, 1'b0, page_of(warm_line, 0), 0);
  wait_idle("coalescing warm-up");

  extra_read_delay[tline] = 150;
  log_start = translate_log.size();
  reads_before = memory_reads.exists(tline) ? memory_reads[tline] : 0;
  for (int index = 0; index < 12; index++) begin
    int tag;
    issue_tag(host, ($urandom % 2) == 1, page_of(tline, $urandom % 16), $urandom % 4, tag);
    tags.push_back(tag);
  end
  wait_cycles(30);
  issue_tag(other, 1'b0, page_of(warm_line, 1), 3, other_tag);
  wait_idle("coalescing");
  extra_read_delay.delete(tline);

  check(
      memory_reads[tline] - reads_before == 1, $sformatf(
      "twelve misses on one line read it once (read %0d times)", memory_reads[tline] - reads_before
      ));
  check(last_translate_cycle[other][other_tag] < last_translate_cycle[host][tags[0]],
        "another host's hit passes the outstanding miss");
  foreach (translate_log[index]) begin
    if (index < log_start) begin
      continue;
    end
    foreach (tags[position]) begin
      if (translate_log[index] == host * MAX_TAGS + tags[position]) begin
        order.push_back(position);
      end
    end
  end
  first_index = 0;
  foreach (order[index]) begin
    if (index > 0 && order[index] < order[index-1]) begin
      first_index = 1;
    end
  end
  check(order.size() >= 12 && first_index == 0, "coalesced requests translated in arrival order");
  $display("[%0d] coalescing: 12 misses, %0d table read", cycle,
           memory_reads[tline] - reads_before);
endtask

// A parked miss over quota is never passed by a later hit of its host
task automatic test_park_behind_parked_miss();
  int host;
  int line_a;
  int line_x;
  int tag_a;
  int tag_write;
  int tag_read;
  int slot;
  int waited;
  host = 2 % HOSTS;
  line_a = fresh_line(host);
  line_x = fresh_line(host);
  regs.host[host].mshr_quota = 6'd1;
  extra_read_delay[line_a] = 300;

  issue_tag(host, 1'b0, page_of(line_a, 0), 0, tag_a);
  wait_cycles(20);
  issue_tag(host, 1'b1, page_of(line_x, 4), 5, tag_write);
  wait_cycles(20);
  check(tag_accepted[host][tag_write] && last_translate_cycle[host][tag_write] == 0,
        "write over the MSHR quota waits");

  // A migration operation fetches the line, since it has MSHRs of its own
  start_migration(page_of(line_x, 9), slot);
  waited = 0;
  while (!slots[slot].installed && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  check(slots[slot].installed, "install of a page of the parked line");
  check(last_translate_cycle[host][tag_write] == 0, "parked write still waiting");

  issue_tag(host, 1'b0, page_of(line_x, 4), 5, tag_read);
  wait_idle("parked miss", 5000);
  check(last_translate_cycle[host][tag_a] < last_translate_cycle[host][tag_write],
        "parked write waits for the MSHR quota");
  check(last_translate_cycle[host][tag_write] < last_translate_cycle[host][tag_read],
        "later read of the line stays behind the parked write");

  slots[slot].abort_wanted = 1;
  while (slots[slot].allocated && waited < 10000) begin
    advance_migrations(0);
    @(posedge clk);
    waited++;
  end
  regs.host[host].mshr_quota = '0;
  extra_read_delay.delete(line_a);
  wait_idle("parked miss cleanup");
  $display("[%0d] parked miss: write at %0d, later read at %0d", cycle,
           last_translate_cycle[host][tag_write], last_translate_cycle[host][tag_read]);
endtask

// An aggressor at its line quota evicts its own lines
task automatic test_line_quota();
  int victim;
  int aggressor;
  int victim_lines[$];
  int per_set[SETS];
  int reads_without;
  int reads_with;
  victim = 1 % HOSTS;
  aggressor = 3 % HOSTS;
  for (int index = 0; index < owned_lines[victim].size(); index++) begin
    int tline;
    tline = owned_lines[victim][index];
    if (!touched[tline] && per_set[line_set(tline)] < 1 && victim_lines.size() < 6) begin
      victim_lines.push_back(tline);
      per_set[line_set(tline)]++;
      touched[tline] = 1;
    end
  end

  for (int pass = 0; pass < 2; pass++) begin
    int reads_before;
    regs.host[aggressor].line_quota = (pass == 0) ? 16'd0 : 16'd4;
    foreach (victim_lines[index]) begin
      issue(victim, 1'b0, page_of(victim_lines[index], 1), 0);
    end
    wait_idle("victim warm-up");
    for (int round = 0; round < 2; round++) begin
      for (int index = 0; index < owned_lines[aggressor].size(); index++) begin
        issue(aggressor, 1'b0, page_of(owned_lines[aggressor][index], 2), 0);
        touched[owned_lines[aggressor][index]] = 1;
      end
      wait_idle("aggressor sweep");
    end
    reads_before = 0;
    foreach (victim_lines[index]) begin
      reads_before += memory_reads[victim_lines[index]];
    end
    foreach (victim_lines[index]) begin
      issue(victim, 1'b0, page_of(victim_lines[index], 1), 1);
    end
    wait_idle("victim again");
    foreach (victim_lines[index]) begin
      reads_before -= memory_reads[victim_lines[index]];
    end
    if (pass == 0) begin
      reads_without = -reads_before;
    end else begin
      reads_with = -reads_before;
    end
  end
  regs.host[aggressor].line_quota = '0;
  check(reads_without > 0, "without a quota the sweep evicts the victim's lines");
  check(reads_with == 0, $sformatf(
        "with a quota the victim keeps its lines (%0d refetched)", reads_with));
  $display("[%0d] line quota: victim refetched %0d lines without a quota, %0d with one", cycle,
           reads_without, reads_with);
endtask

// A table read of a line whose write-back waits for its response gets the
// buffered copy, and a second write-back of the line waits for the first
task automatic test_write_back_buffer();
  int host;
  int tline;
  int page;
  int tag;
  int reads_before;
  int writes_before;
  int waited;
  host  = 0;
  tline = fresh_line(host);
  page  = page_of(tline, 6);
  run_migration(page, 1);
  check(ref_table[page].tier == GX_TIER_NEAR, "page promoted");

  extra_write_delay[tline] = 700;
  writes_before = memory_writes.exists(tline) ? memory_writes[tline] : 0;
  fork
    crowd_set(tline, 2);
  join_none
  waited = 0;
  while ((memory_writes.exists(
      tline
  ) ? memory_writes[tline] : 0) == writes_before && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  check(memory_writes[tline] == writes_before + 1, "dirty line written back");
  wait fork;

  reads_before = memory_reads.exists(tline) ? memory_reads[tline] : 0;
  issue_tag(host, 1'b0, page, 9, tag);
  wait_requests("read behind a write-back");
  check(memory_pending.size() != 0, "first write-back still waits for its response");
  check(last_translate_cycle[host][tag] > 0, "read behind a delayed write-back translated");
  check((memory_reads.exists(tline) ? memory_reads[tline] : 0) == reads_before,
        "line served from the write-back buffer, not from memory");

  // The read set the access bit, so the line is dirty again
  crowd_set(tline, 2);
  extra_write_delay.delete(tline);
  wait_idle("second write-back", 4000);
  wait_cycles(800);
  check(memory_writes[tline] == writes_before + 2, $sformatf(
        "second write-back of the line issued after the first (%0d writes)",
        memory_writes[tline] - writes_before
        ));
  check(memory[tline] === reference_line(tline), "newest copy of the line in memory");
  $display("[%0d] write-back buffer: %0d writes of table line %0d", cycle,
           memory_writes[tline] - writes_before, tline);
endtask

// Writes right behind a commit of their page use the committed entry
task automatic test_forwarding();
  int host;
  for (int trial = 0; trial < 6; trial++) begin
    int tline;
    int page;
    int slot;
    int waited;
    host  = trial % HOSTS;
    tline = fresh_line(host);
    page  = page_of(tline, trial);
    start_migration(page, slot);
    slots[slot].hold_commit = 1;
    waited = 0;
    while (!slots[slot].installed && waited < 4000) begin
      @(posedge clk);
      waited++;
    end

    // Writes right behind the token of their line become held pairs
    for (int line = 0; line < 8; line++) begin
      send_mop(slot, GX_MOP_TOKEN, line);
      wait_cycles((line + trial) % 3);
      issue(host, 1'b1, page, line);
      issue(host, 1'b1, page, line);
      wait_cycles(6);
    end
    while (waited < 8000) begin
      bit all_copied;
      all_copied = slots[slot].installed && slots[slot].tokens_sent == 64
            && slots[slot].token_pending == 0;
      for (int line = 0; line < 64; line++) begin
        all_copied &= slots[slot].copied_at[line] < cycle;
      end
      if (all_copied) begin
        break;
      end
      if (mop_queue.size() < 2) begin
        advance_migrations(0);
      end
      @(posedge clk);
      waited++;
    end
    // Writes just before the commit are mirrored, those after go to the
    // new frame only
    for (int line = 0; line < 2; line++) begin
      issue(host, 1'b1, page, line);
    end
    wait_cycles(trial % 3);
    slots[slot].hold_commit = 0;
    send_mop(slot, GX_MOP_COMMIT, 0);
    wait_cycles(trial % 4);
    for (int line = 2; line < 8; line++) begin
      issue(host, (line % 3) != 0, page, line);
    end
    wait_idle("forwarding", 8000);
    check(!slots[slot].allocated && ref_table[page].migrating == 0, "commit done");
  end
  $display("[%0d] forwarding: 6 commits raced by writes", cycle);
endtask

// Dense traffic on two sets with migrations
task automatic test_dense_set();
  int lines[$];
  for (int index = 0; index < set_lines[0].size(); index++) begin
    lines.push_back(set_lines[0][index]);
    touched[set_lines[0][index]] = 1;
  end
  for (int index = 0; index < set_lines[1].size(); index++) begin
    lines.push_back(set_lines[1][index]);
    touched[set_lines[1][index]] = 1;
  end
  random_traffic("dense sets", 8000, lines, 60, 10, 0);
endtask

// A failed table read fails every request that waits on the line
task automatic test_table_read_error();
  int host;
  int tline;
  int slot;
  int terr_before;
  int faults_before;
  int fetch_errors_before;
  int reads_before;
  int tag;
  int waited;
  host = 1 % HOSTS;
  tline = fresh_line(host);
  read_error_armed[tline] = 1;
  extra_read_delay[tline] = 60;
  terr_before = terr_count;
  faults_before = fault_read_count;
  fetch_errors_before = mev_fetch_errors;
  for (int index = 0; index < 3; index++) begin
    issue(host, index == 1, page_of(tline, index), index);
  end
  start_migration(page_of(tline, 7), slot);
  waited = 0;
  while (mev_fetch_errors == fetch_errors_before && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  wait_idle("table read error");
  check(terr_count - terr_before == 3, $sformatf(
        "three error completions (%0d)", terr_count - terr_before));
  check(mev_fetch_errors - fetch_errors_before == 1, "install failed by the fetch error");
  check(fault_read_count - faults_before == 1, "one table read fault");

  // Nothing was cached, so the line is read again
  extra_read_delay.delete(tline);
  reads_before = memory_reads[tline];
  issue_tag(host, 1'b0, page_of(tline, 4), 0, tag);
  waited = 0;
  while (slots[slot].allocated && waited < 20000) begin
    slots[slot].abort_wanted = slots[slot].installed;
    if (mop_queue.size() < 2) begin
      advance_migrations(0);
    end
    @(posedge clk);
    waited++;
  end
  wait_idle("after table read error");
  check(memory_reads[tline] > reads_before, "line fetched again after the error");
  check(last_translate_cycle[host][tag] > 0, "request after the error translated");
  read_errors_fired.delete(tline);
  $display("[%0d] table read error: %0d error completions", cycle, terr_count - terr_before);
endtask

// Read errors on both near channels in one cycle give two faults
// Each pair is run once after an even and once after an odd number of faults,
// because the fault queues alternate and a pair can meet either turn.
task automatic fault_pair_round(input int round);
  int host[2];
  int tline[2];
  int faults_before;
  int terr_before;
  int waited;
  int seen[2];
  // Take an untouched line of some host on each channel
  for (int chan = 0; chan < 2; chan++) begin
    tline[chan] = -1;
    for (int probe = 0; probe < HOSTS && tline[chan] < 0; probe++) begin
      host[chan] = (2 * round + chan + probe) % HOSTS;
      foreach (owned_lines[host[chan]][index]) begin
        int candidate = owned_lines[host[chan]][index];
        if (tline[chan] < 0 && candidate % NN == chan && !touched[candidate]
            && !locked_line[candidate]) begin
          tline[chan] = candidate;
        end
      end
    end
    check(tline[chan] >= 0, "an untouched table line on each channel");
    if (tline[chan] < 0) return;
    touched[tline[chan]] = 1;
    read_error_armed[tline[chan]] = 1;
    hold_read[tline[chan]] = 1;
  end
  faults_before = fault_read_count;
  terr_before   = terr_count;
  fault_hosts.delete();

  // Queue both table reads, then answer them together
  for (int chan = 0; chan < 2; chan++) begin
    issue(host[chan], 1'b0, page_of(tline[chan], 2), 0);
  end
  waited = 0;
  while ((!memory_reads.exists(
      tline[0]
  ) || !memory_reads.exists(
      tline[1]
  ) || memory_pending.size() != 2) && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  check(memory_pending.size() == 2, "both table reads wait in memory");

  // Wait until both are due so they answer in one cycle
  waited = 0;
  while (memory_pending.size() == 2 && (memory_pending[0].due > cycle || memory_pending[1].due > cycle)
      && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  @(negedge clk);
  hold_read.delete();
  wait_idle("fault pair");

  check(fault_read_count - faults_before == 2, $sformatf(
        "two table read faults (%0d)", fault_read_count - faults_before));
  check(terr_count - terr_before == 2, "two error completions");
  seen = '{0, 0};
  foreach (fault_hosts[index]) begin
    for (int chan = 0; chan < 2; chan++) begin
      if (fault_hosts[index] == host[chan]) seen[chan]++;
    end
  end
  check(seen[0] > 0 && seen[1] > 0, "a fault names each owner");
  for (int chan = 0; chan < 2; chan++) begin
    read_errors_fired.delete(tline[chan]);
  end
endtask

task automatic test_fault_pair();
  int host;
  int tline;
  int faults_before;
  fault_pair_round(0);

  // Shift the fault turn with one single fault
  host = 5 % HOSTS;
  tline = fresh_line(host);
  read_error_armed[tline] = 1;
  faults_before = fault_read_count;
  issue(host, 1'b0, page_of(tline, 1), 0);
  wait_idle("single fault");
  check(fault_read_count - faults_before == 1, "one table read fault");
  read_errors_fired.delete(tline);

  fault_pair_round(1);
  $display("[%0d] fault pairs: %0d table read faults", cycle, fault_read_count);
endtask

// A failed write-back keeps the line in the cache for good
task automatic test_write_back_error();
  int host;
  int tline;
  int page;
  int tag;
  int reads_before;
  int fatal_before;
  int faults_before;
  int errors_before;
  host  = 3 % HOSTS;
  tline = fresh_line(host);
  page  = page_of(tline, 11);
  run_migration(page, 1);
  write_error_armed[tline] = 1;
  fatal_before = fatal_count;
  faults_before = fault_write_count;
  errors_before = write_errors_fired;
  crowd_set(tline, 2);
  wait_cycles(200);
  check(write_errors_fired == errors_before + 1, "write-back failed");
  check(fault_write_count == faults_before + 1, "table write fault");
  check(fatal_count == fatal_before + 1, "fatal status set");
  check(memory[tline] !== reference_line(tline), "memory holds a stale copy of the line");

  crowd_set(tline, 3);
  reads_before = memory_reads[tline];
  issue_tag(host, 1'b0, page, 2, tag);
  issue(host, 1'b1, page_of(tline, 3), 3);
  wait_idle("read after a failed write-back");
  check(last_translate_cycle[host][tag] > 0, "read after a failed write-back translated");
  check(memory_reads[tline] == reads_before, "locked line never read back from memory");
  $display("[%0d] write-back error: line %0d locked", cycle, tline);
endtask

// Reset with requests, fetches and write-backs in flight
task automatic test_reset_in_traffic();
  for (int step = 0; step < 1500 + int'($urandom % 500); step++) begin
    for (int host = 0; host < HOSTS; host++) begin
      if (send_queue[host].size() < 4) begin
        int tline;
        tline = bank_lines[$urandom%bank_lines.size()];
        issue(line_owner(tline), ($urandom % 2) == 1, page_of(tline, $urandom % 16), 0);
      end
    end
    if (visit_line < 0 && ($urandom % 50) == 0) begin
      visit_line = bank_lines[$urandom%bank_lines.size()];
    end
    @(posedge clk);
  end
  check(outstanding_count() != 0 || memory_pending.size() != 0, "traffic in flight at reset");
  apply_reset();
  table_init();
  $display("[%0d] reset in traffic: table initialized again", cycle);
endtask

// Three locked lines leave one way of a set, so fills wait for it
task automatic test_locked_set();
  int set;
  int locked[$];
  int others[$];
  int reads_before[$];
  int bounces_before;
  set = 0;
  while (locked_in_set(
      set
  ) != 0) begin
    set++;
  end
  for (int index = 0; index < set_lines[set].size(); index++) begin
    int tline;
    tline = set_lines[set][index];
    if (locked.size() < WAYS - 1) begin
      locked.push_back(tline);
    end else begin
      others.push_back(tline);
    end
  end
  foreach (locked[index]) begin
    int page;
    touched[locked[index]] = 1;
    page = page_of(locked[index], 1);
    if (ref_table[page].migrating) begin
      continue;
    end
    run_migration(page, 1);
    write_error_armed[locked[index]] = 1;
    for (int round = 0; round < 2; round++) begin
      foreach (others[position]) begin
        issue(line_owner(others[position]), 0, page_of(others[position], 0), 0);
      end
      wait_requests("lock a line");
    end
    wait_idle("lock a line");
  end
  foreach (locked[index]) begin
    check(locked_line[locked[index]], "write-back of the line failed");
    reads_before.push_back(memory_reads[locked[index]]);
  end

  bounces_before = cover_bounce;
  for (int round = 0; round < 6; round++) begin
    foreach (others[position]) begin
      issue(line_owner(others[position]), ($urandom % 2) == 1, page_of(
            others[position], $urandom % 16), $urandom % 4);
    end
  end
  foreach (locked[index]) begin
    issue(line_owner(locked[index]), 1'b0, page_of(locked[index], 1), 0);
  end
  wait_idle("locked set");
  foreach (locked[index]) begin
    check(memory_reads[locked[index]] == reads_before[index], "locked line stays cached");
  end
  check(cover_bounce > bounces_before, "fills waited for the one free way");
  $display("[%0d] locked set: %0d lines locked, %0d fills bounced", cycle, locked.size(),
           cover_bounce - bounces_before);
endtask

// Promote, use and demote a page, then promote it again
// The commit of the demotion clears the access bit, so the second install
// reports a clear bit. An install of a page that is migrating, or to its
// own tier, fails.
task automatic test_round_trip();
  for (int trial = 0; trial < 2; trial++) begin
    int host;
    int tline;
    int page;
    int slot;
    int second;
    int waited;
    host  = (trial + 1) % HOSTS;
    tline = fresh_line(host);
    page  = page_of(tline, 2 + trial);
    run_migration(page, 1);
    check(ref_table[page].tier == GX_TIER_NEAR, "round trip: promoted");
    issue(host, 1'b0, page, 0);
    wait_idle("round trip use");
    check(ref_table[page].accessed, "round trip: access bit set by a read");
    run_migration(page, 1);
    check(ref_table[page].tier == GX_TIER_FAR && !ref_table[page].accessed, "round trip: demoted");

    // Install while another slot migrates the page, and to the same tier
    start_migration(page, slot);
    waited = 0;
    while (!slots[slot].installed && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    second = free_slot();
    slots[second] = empty_slot();
    slots[second].allocated = 1;
    slots[second].page = page;
    slots[second].host = host;
    slots[second].dst_tier = (trial == 0) ? GX_TIER_NEAR : GX_TIER_FAR;
    slots[second].dst_frame = next_near_frame++;
    for (int line = 0; line < 64; line++) begin
      slots[second].copied_at[line] = 64'h7fff_ffff_ffff_ffff;
    end
    send_mop(second, GX_MOP_INSTALL, 0);
    wait_requests("second install");
    check(!slots[second].allocated, "install of a migrating page fails");
    slots[slot].abort_wanted = 1;
    while (slots[slot].allocated && waited < 20000) begin
      if (mop_queue.size() < 2) begin
        advance_migrations(0);
      end
      @(posedge clk);
      waited++;
    end
    page_migrating[page] = 0;

    // Install to the tier the page is already in
    second = free_slot();
    slots[second] = empty_slot();
    slots[second].allocated = 1;
    slots[second].page = page;
    slots[second].host = host;
    slots[second].dst_tier = ref_table[page].tier;
    slots[second].dst_frame = next_far_frame++;
    send_mop(second, GX_MOP_INSTALL, 0);
    wait_requests("install to the same tier");
    check(!slots[second].allocated, "install to the page's own tier fails");
  end
  $display("[%0d] round trip: access bit cleared by commits, failed installs checked", cycle);
endtask

// Replacement choices in one set
// With the aggressor exactly at its quota, its fill takes its own line even
// when a victim line is older. With the aggressor over its quota, a victim's
// fill takes an aggressor line.
task automatic test_replacement_rules();
  int set;
  int victim;
  int aggressor;
  int victim_lines[$];
  int aggressor_lines[$];
  int reads_before;
  int aggressor_reads;
  set = 3 % SETS;
  victim = 0;
  aggressor = 2 % HOSTS;
  for (int index = 0; index < set_lines[set].size(); index++) begin
    int tline;
    tline = set_lines[set][index];
    if (line_owner(tline) == victim && victim_lines.size() < 3) begin
      victim_lines.push_back(tline);
    end else if (line_owner(tline) == aggressor && aggressor_lines.size() < 3) begin
      aggressor_lines.push_back(tline);
    end
  end
  check(victim_lines.size() == 3 && aggressor_lines.size() == 3, "lines for replacement rules");

  // Aggressor at quota
  apply_reset();
  table_init();
  regs.host[aggressor].line_quota = 16'd1;
  issue(aggressor, 1'b0, page_of(aggressor_lines[0], 0), 0);
  wait_idle("replacement fill");
  foreach (victim_lines[index]) begin
    issue(victim, 1'b0, page_of(victim_lines[index], 0), 0);
    wait_idle("replacement fill");
  end
  issue(aggressor, 1'b0, page_of(aggressor_lines[0], 1), 0);
  wait_idle("replacement touch");
  issue(aggressor, 1'b0, page_of(aggressor_lines[1], 0), 0);
  wait_idle("replacement aggressor miss");
  reads_before = 0;
  foreach (victim_lines[index]) begin
    reads_before += memory_reads[victim_lines[index]];
    issue(victim, 1'b0, page_of(victim_lines[index], 1), 0);
  end
  wait_idle("replacement victim again");
  foreach (victim_lines[index]) begin
    reads_before -= memory_reads[victim_lines[index]];
  end
  check(reads_before == 0, "aggressor at quota replaced its own line");

  // Aggressor over quota
  apply_reset();
  table_init();
  regs.host[aggressor].line_quota = 16'd1;
  issue(aggressor, 1'b0, page_of(aggressor_lines[0], 0), 0);
  issue(aggressor, 1'b0, page_of(aggressor_lines[1], 0), 0);
  wait_idle("replacement fill");
  for (int index = 0; index < 2; index++) begin
    issue(victim, 1'b0, page_of(victim_lines[index], 0), 0);
    wait_idle("replacement fill");
  end
  issue(aggressor, 1'b0, page_of(aggressor_lines[0], 1), 0);
  issue(aggressor, 1'b0, page_of(aggressor_lines[1], 1), 0);
  wait_idle("replacement touch");
  issue(victim, 1'b0, page_of(victim_lines[2], 0), 0);
  wait_idle("replacement victim miss");
  reads_before = 0;
  aggressor_reads = 0;
  for (int index = 0; index < 2; index++) begin
    reads_before += memory_reads[victim_lines[index]];
    aggressor_reads += memory_reads[aggressor_lines[index]];
    issue(victim, 1'b0, page_of(victim_lines[index], 1), 0);
    issue(aggressor, 1'b0, page_of(aggressor_lines[index], 2), 0);
  end
  wait_idle("replacement check");
  for (int index = 0; index < 2; index++) begin
    reads_before -= memory_reads[victim_lines[index]];
    aggressor_reads -= memory_reads[aggressor_lines[index]];
  end
  check(reads_before == 0 && aggressor_reads == -1,
        "victim fill replaced a line of the host over its quota");
  regs.host[aggressor].line_quota = '0;
  $display("[%0d] replacement rules: own line at quota, over-quota host's line otherwise", cycle);
endtask


// A fetch served from a write-back that then fails locks the line
task automatic test_fetch_from_failed_write_back();
  int lines[$];
  int host;
  int target;
  int tag;
  int writes_before;
  int reads_before;
  int waited;
  host = 0;
  for (int index = 0; index < 4; index++) begin
    lines.push_back(fresh_line(host, (index == 0) ? -1 : line_set(lines[0])));
    run_migration(page_of(lines[index], 4), 1);
  end
  target = lines[0];
  extra_write_delay[target] = 300;
  write_error_armed[target] = 1;
  for (int index = 1; index < 4; index++) begin
    extra_write_delay[lines[index]] = 1200;
  end

  // Evict the lines one request at a time, the target last
  for (int index = 3; index >= 0; index--) begin
    int set;
    int tline;
    tline = lines[index];
    set = line_set(tline);
    writes_before = memory_writes.exists(tline) ? memory_writes[tline] : 0;
    waited = 0;
    for (int position = 0; position < set_lines[set].size() && waited < 40; position++) begin
      int other;
      other = set_lines[set][position];
      if (other == tline || (memory_writes.exists(
              tline
          ) && memory_writes[tline] > writes_before)) begin
        continue;
      end
      issue(line_owner(other), 1'b0, page_of(other, 14), 0);
      touched[other] = 1;
      wait_requests("evict one line");
      waited++;
    end
    check(memory_writes[tline] > writes_before, $sformatf(
          "dirty line %0d of set %0d written back (locked lines there: %0d)",
          tline,
          set,
          locked_in_set(
              set
          )
          ));
  end

  // The buffer is full, so the fill from it waits until the write fails
  reads_before = memory_reads.exists(target) ? memory_reads[target] : 0;
  issue_tag(host, 1'b0, page_of(target, 4), 1, tag);
  wait_idle("fetch from a failing write-back", 6000);
  check(last_translate_cycle[host][tag] > 0, "read served from the failing write-back");
  check(memory_reads[target] == reads_before, "line not read from memory");
  extra_write_delay.delete();
  crowd_set(target, 3);
  issue_tag(host, 1'b0, page_of(target, 4), 2, tag);
  wait_idle("read the locked line");
  check(memory_reads[target] == reads_before, "line served by the buffer stays locked");
  $display("[%0d] fetch from a failing write-back: line %0d locked", cycle, target);
endtask

// A write response that comes back as a fetch of its line is served
// from the buffer entry, at every offset around the lookup
task automatic test_response_at_fetch();
  int host;
  cover_response_at_lookup = 0;
  host = 1 % HOSTS;
  for (int offset = 0; offset < 14; offset++) begin
    int tline;
    int page;
    int slot;
    int tag;
    int writes_before;
    int reads_before;
    int waited;
    tline = fresh_line(host);
    page  = page_of(tline, offset % 16);

    // Install and abort leave the line dirty
    start_migration(page, slot);
    waited = 0;
    while (!slots[slot].installed && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    slots[slot].abort_wanted = 1;
    while (slots[slot].allocated && waited < 4000) begin
      advance_migrations(0);
      @(posedge clk);
      waited++;
    end

    // Evict it and hold its write response
    extra_write_delay[tline] = 100000;
    writes_before = memory_writes.exists(tline) ? memory_writes[tline] : 0;
    crowd_set(tline, 2);
    check(memory_writes[tline] == writes_before + 1, "dirty line written back");

    // Read the line and let the response come back some cycles later
    reads_before = memory_reads.exists(tline) ? memory_reads[tline] : 0;
    issue_tag(host, 1'b0, page, 1, tag);
    while (!tag_accepted[host][tag]) begin
      @(posedge clk);
    end
    wait_cycles(offset);
    release_write[tline] = 1;
    wait_idle("response at fetch");
    release_write.delete(tline);
    extra_write_delay.delete(tline);
    check(last_translate_cycle[host][tag] > 0, "read around a write response translated");
    check(memory[tline] === reference_line(tline), "line written back");
  end
  check(cover_response_at_lookup > 0, "write response in the cycle of the fetch lookup covered");
  $display("[%0d] response at fetch: 14 offsets, %0d with the response at the lookup", cycle,
           cover_response_at_lookup);
endtask

// Migration operations take at most one grant in four while hosts wait
task automatic test_migration_share();
  int slot;
  int page;
  int waited;
  int tokens_before;
  int translated_before;
  int tokens;
  int translated;
  int warm[HOSTS];
  page = page_of(fresh_line(0), 3);
  for (int host = 0; host < HOSTS; host++) begin
    warm[host] = fresh_line(host);
    issue(host, 1'b0, page_of(warm[host], 0), 0);
  end
  start_migration(page, slot);
  slots[slot].hold_commit = 1;
  wait_idle("share warm-up");

  // Queue every token at once and keep every host busy with hits
  for (int line = 0; line < 64; line++) begin
    send_mop(slot, GX_MOP_TOKEN, line);
  end
  tokens_before = token_count;
  translated_before = translated_count;
  release_percent = 100;
  waited = 0;
  while (mop_queue.size() > 8 && waited < 4000) begin
    for (int host = 0; host < HOSTS; host++) begin
      if (send_queue[host].size() < 6) begin
        issue(host, 1'b0, page_of(warm[host], 1), $urandom % 64);
      end
    end
    @(posedge clk);
    waited++;
  end
  tokens = token_count - tokens_before;
  translated = translated_count - translated_before;
  release_percent = 50;
  // The arbiter gives a free slot to a migration operation when no host is
  // eligible, so the check allows a third of the grants, not a quarter.
  check(tokens > 10 && 2 * tokens <= translated, $sformatf(
        "migration operations kept to a bounded share of the grants (%0d tokens, %0d requests)",
        tokens,
        translated
        ));
  slots[slot].abort_wanted = 1;
  while (slots[slot].allocated && waited < 20000) begin
    if (mop_queue.size() < 2) begin
      advance_migrations(0);
    end
    @(posedge clk);
    waited++;
  end
  wait_idle("share cleanup");
  $display("[%0d] migration share: %0d tokens against %0d requests", cycle, tokens, translated);
endtask

// Visit one line and wait for its result
task automatic run_visit(input int tline);
  int waited;
  waited = 0;
  while (visit_line >= 0 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  visit_line = tline;
  visit_accepted = 0;
  touched[tline] = 1;
  waited = 0;
  while (visit_line >= 0 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (visit_line >= 0) begin
    check(0, $sformatf("visit of line %0d still open after %0d cycles", tline, waited));
    dump_state();
    stop_on_hang();
  end
endtask

// Run a migration to its end, or abort it once it is installed
task automatic finish_migration(input int slot, input bit do_abort);
  int waited;
  waited = 0;
  while (slots[slot].allocated && waited < 20000) begin
    if (do_abort && slots[slot].installed) begin
      slots[slot].abort_wanted = 1;
    end
    if (mop_queue.size() < 2) begin
      advance_migrations(0);
    end
    @(posedge clk);
    waited++;
  end
  check(!slots[slot].allocated, "migration finished");
endtask

// Cold masks of one line across accesses, visits and a migration
// Pages 2, 5 and 9 are promoted, so the commit leaves their access bits clear.
task automatic test_visit_cold();
  int host;
  int tline;
  int slot;
  int waited;
  host  = 2 % HOSTS;
  tline = fresh_line(host);
  run_migration(page_of(tline, 2), 1);
  run_migration(page_of(tline, 5), 1);
  run_migration(page_of(tline, 9), 1);
  issue(host, 1'b0, page_of(tline, 5), 0);
  issue(host, 1'b1, page_of(tline, 0), 1);
  wait_idle("visit setup");

  run_visit(tline);
  check(!last_visit_error && last_cold == 16'h0204, $sformatf(
        "first visit: untouched near pages 2 and 9 cold (%h)", last_cold));
  run_visit(tline);
  check(last_cold == 16'h0224, $sformatf(
        "second visit: page 5 cold once its access bit was cleared (%h)", last_cold));
  issue(host, 1'b1, page_of(tline, 9), 2);
  wait_idle("write between visits");
  run_visit(tline);
  check(last_cold == 16'h0024, $sformatf(
        "third visit: page 9 written since the last visit (%h)", last_cold));

  // A page under migration is never cold
  start_migration(page_of(tline, 2), slot);
  waited = 0;
  while (!slots[slot].installed && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  run_visit(tline);
  check(last_cold == 16'h0220, $sformatf("visit during a migration of page 2 (%h)", last_cold));
  finish_migration(slot, 1);
  run_visit(tline);
  check(last_cold == 16'h0224, $sformatf("visit after the abort (%h)", last_cold));
  $display("[%0d] visit cold masks: line %0d checked over 5 visits", cycle, tline);
endtask

// A visit of a line that is not cached fetches it as a miss of its owner
// would, alone or together with host misses of the line
task automatic test_visit_miss();
  int host;
  int tline;
  int tag;
  int reads_before;
  host = 1 % HOSTS;

  // Alone, then hit by a host read
  tline = fresh_line(host);
  reads_before = memory_reads.exists(tline) ? memory_reads[tline] : 0;
  run_visit(tline);
  check(!last_visit_error && last_cold == '0, "visit of a far line reports no cold entry");
  check(memory_reads[tline] == reads_before + 1, "visit miss reads the line once");
  issue_tag(host, 1'b0, page_of(tline, 7), 0, tag);
  wait_idle("read after a visit miss");
  check(memory_reads[tline] == reads_before + 1, "line cached by the visit");

  // Behind a host miss of the line
  tline = fresh_line(host);
  reads_before = memory_reads.exists(tline) ? memory_reads[tline] : 0;
  extra_read_delay[tline] = 120;
  issue(host, 1'b0, page_of(tline, 1), 0);
  issue(host, 1'b1, page_of(tline, 2), 0);
  wait_cycles(20);
  run_visit(tline);
  wait_idle("visit behind a host miss");
  check(memory_reads[tline] == reads_before + 1, $sformatf(
        "visit joins the host miss (%0d reads)", memory_reads[tline] - reads_before));
  extra_read_delay.delete(tline);

  // Ahead of host misses of the line
  tline = fresh_line(host);
  reads_before = memory_reads.exists(tline) ? memory_reads[tline] : 0;
  extra_read_delay[tline] = 120;
  fork
    run_visit(tline);
  join_none
  wait_cycles(12);
  for (int index = 0; index < 4; index++) begin
    issue(host, index[0], page_of(tline, index), index);
  end
  wait fork;
  wait_idle("host misses behind a visit");
  check(memory_reads[tline] == reads_before + 1, $sformatf(
        "host misses join the visit (%0d reads)", memory_reads[tline] - reads_before));
  extra_read_delay.delete(tline);
  $display("[%0d] visit misses: fetched once alone, behind and ahead of host misses", cycle);
endtask

// The access bits cleared by a visit reach memory, and a visit that clears
// none leaves the line clean
task automatic test_visit_write_back();
  int host;
  int tline;
  int writes_before;
  host  = 3 % HOSTS;
  tline = fresh_line(host);
  run_migration(page_of(tline, 4), 1);
  issue(host, 1'b0, page_of(tline, 4), 0);
  wait_idle("visit write-back setup");
  crowd_set(tline, 2);
  wait_idle("visit write-back eviction");
  check(memory[tline][32*4+30] === 1'b1, "access bit of page 4 set in memory");

  // The fetched line is clean until the visit clears the bit
  run_visit(tline);
  check(last_cold == '0, "accessed page is not cold");
  writes_before = memory_writes[tline];
  crowd_set(tline, 2);
  wait_idle("evict the visited line");
  check(memory_writes[tline] == writes_before + 1, "line with a cleared bit written back");
  check(memory[tline] === reference_line(tline) && memory[tline][32*4+30] === 1'b0,
        "cleared access bit in memory");

  // Nothing to clear, so nothing to write
  run_visit(tline);
  check(last_cold == 16'h0010, $sformatf("page 4 cold on the next visit (%h)", last_cold));
  writes_before = memory_writes[tline];
  crowd_set(tline, 2);
  wait_idle("evict the clean line");
  check(memory_writes[tline] == writes_before, "visit that clears nothing leaves the line clean");
  $display("[%0d] visit write-back: cleared bits written, clean line dropped", cycle);
endtask

// A failed table read completes the visit with an error
task automatic test_visit_error();
  int host;
  int tline;
  int faults_before;
  int terr_before;
  int reads_before;
  host = 3 % HOSTS;

  tline = fresh_line(host);
  read_error_armed[tline] = 1;
  faults_before = fault_read_count;
  run_visit(tline);
  check(last_visit_error && last_cold == '0, "visit of a line whose read fails");
  check(fault_read_count == faults_before + 1, "one table read fault");
  reads_before = memory_reads[tline];
  run_visit(tline);
  check(!last_visit_error && memory_reads[tline] == reads_before + 1,
        "next visit reads the line again");
  read_errors_fired.delete(tline);

  // Visit and host read waiting on one failed read
  tline = fresh_line(host);
  read_error_armed[tline] = 1;
  extra_read_delay[tline] = 80;
  terr_before = terr_count;
  issue(host, 1'b0, page_of(tline, 3), 0);
  wait_cycles(15);
  run_visit(tline);
  wait_idle("visit and request on a failed read");
  check(last_visit_error, "visit joined to a failed read reports the error");
  check(terr_count == terr_before + 1, "request on the failed read completes with an error");
  extra_read_delay.delete(tline);
  read_errors_fired.delete(tline);
  $display("[%0d] visit errors: %0d visits failed so far", cycle, visit_errors);
endtask

// Visits and host requests on one line right behind each other
// The cold mask of every visit is checked against the reference, so a change
// that is not forwarded between them shows as a wrong mask.
task automatic test_visit_forwarding();
  int host;
  int tline;
  int other;
  host  = 0;
  tline = fresh_line(host);
  other = -1;
  foreach (set_lines[line_set(
      tline
  )][index]) begin
    int candidate = set_lines[line_set(tline)][index];
    if (other < 0 && candidate != tline && !locked_line[candidate]) begin
      other = candidate;
    end
  end
  check(other >= 0, "second line in the set of the visited line");
  touched[other] = 1;
  for (int slot = 0; slot < 4; slot++) begin
    run_migration(page_of(tline, slot), 1);
  end
  issue(line_owner(other), 1'b0, page_of(other, 0), 0);
  wait_idle("visit forwarding setup");
  for (int trial = 0; trial < 60; trial++) begin
    fork
      run_visit(tline);
    join_none
    wait_cycles(trial % 7);
    for (int index = 0; index < 1 + trial % 3; index++) begin
      int slot;
      slot = $urandom % 6;
      issue(host, ($urandom % 2) == 1, page_of(tline, slot), $urandom % 8);
      if ((trial % 4) == 0) begin
        issue(line_owner(other), 1'b0, page_of(other, slot), 0);
      end
    end
    wait fork;
    wait_idle("visit forwarding");
  end
  run_visit(tline);
  $display("[%0d] visit forwarding: %0d visit changes to requests, %0d request changes to visits",
           cycle, cover_visit_to_younger, cover_change_to_visit);
endtask

// Far accesses: plain reads and writes, and writes mirrored to a far frame
task automatic test_touches();
  int host;
  int tline;
  int page;
  int slot;
  int waited;
  int touches_before;
  int dest_before;
  host  = 1 % HOSTS;
  tline = fresh_line(host);
  run_migration(page_of(tline, 3), 1);
  touches_before = touch_count;
  for (int index = 0; index < 12; index++) begin
    issue(host, index[0], page_of(tline, index % 4), index);
  end
  wait_idle("touches");
  check(touch_count - touches_before == 9, $sformatf(
        "nine of twelve requests go to far frames (%0d touches)", touch_count - touches_before));

  // Demote page 3 and write the lines whose copy has started
  page = page_of(tline, 3);
  start_migration(page, slot);
  slots[slot].hold_commit = 1;
  waited = 0;
  while (!slots[slot].installed && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  for (int line = 0; line < 4; line++) begin
    send_mop(slot, GX_MOP_TOKEN, line);
  end
  wait_cycles(200);
  touches_before = touch_count;
  dest_before = touch_pair_dest;
  for (int line = 0; line < 4; line++) begin
    issue(host, 1'b1, page, line);
  end
  wait_idle("mirrored writes");
  check(touch_count - touches_before == 4 && touch_pair_dest - dest_before == 4,
        "each mirrored write to a far destination touches once");
  slots[slot].hold_commit = 0;
  finish_migration(slot, 0);
  check(ref_table[page].tier == GX_TIER_FAR, "page demoted");
  $display("[%0d] touches: %0d so far, %0d from mirrored writes", cycle, touch_count,
           touch_pair_source + touch_pair_dest);
endtask

// Failed table-init writes on both channels at once
// Each failed write is logged as a TABLE_WRITE fault with its AXI address, or
// counted as lost when the walker's fault queues are full. The errors are held
// back until every other init write has completed, so that both channels then
// answer with an error in every cycle.
task automatic test_init_write_faults();
  localparam int PER_CHANNEL = 12;
  int armed[$];
  int counts[NN];
  longint unsigned expected[longint unsigned];
  bit seen[longint unsigned];
  int faults_before;
  int lost_before;
  int fired_before;
  int fatal_before;
  int waited;
  bit all_pending;
  int logged;
  int lost;

  // Take the last lines of the bank on each channel
  foreach (counts[chan]) counts[chan] = 0;
  for (int tline = TLINES - 1; tline >= 0 && armed.size() < NN * PER_CHANNEL; tline--) begin
    if (line_bank(tline) == BANK && counts[tline%NN] < PER_CHANNEL) begin
      counts[tline%NN]++;
      armed.push_back(tline);
    end
  end
  foreach (armed[index]) begin
    longint unsigned address;
    address = longint'(TABLE_BASE) * 4096 + longint'(armed[index] / NN) * 64;
    expected[address] = armed[index];
    init_error_armed[armed[index]] = 1;
    hold_write[armed[index]] = 1;
  end
  faults_before = fault_write_count;
  lost_before   = fault_lost_count;
  fired_before  = init_errors_fired;
  fatal_before  = fatal_count;
  fault_write_info.delete();
  fault_hosts.delete();

  // Start the init and wait until only the held writes are pending
  memory.delete();
  memory_writes.delete();
  @(posedge clk);
  init_start <= 1'b1;
  @(posedge clk);
  init_start <= 1'b0;
  waited = 0;
  all_pending = 0;
  while (!all_pending && waited < 100000) begin
    @(posedge clk);
    waited++;
    all_pending = (memory_pending.size() == armed.size());
    foreach (memory_pending[index]) begin
      if (!hold_write.exists(memory_pending[index].tline)) all_pending = 0;
    end
  end
  check(
      all_pending, $sformatf(
      "only the %0d failing init writes pending (%0d pending)", armed.size(), memory_pending.size()
      ));
  @(negedge clk);
  hold_write.delete();

  waited = 0;
  while (!init_done && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  check(init_done, "table init done after failed writes");
  wait_cycles(20);

  // Every failure is logged with its address or counted as lost
  logged = fault_write_count - faults_before;
  lost   = fault_lost_count - lost_before;
  check(init_errors_fired - fired_before == armed.size(), $sformatf(
        "%0d init writes failed", init_errors_fired - fired_before));
  check(logged + lost == armed.size(), $sformatf(
        "failed init writes: %0d logged and %0d lost, %0d expected", logged, lost, armed.size()));
  check(lost > 0, "faults lost while both channels fail in every cycle");
  check(fatal_count > fatal_before, "failed init write sets the fatal status");
  foreach (fault_write_info[index]) begin
    longint unsigned address;
    address = longint'(fault_write_info[index]);
    check(expected.exists(address) && !seen.exists(address), $sformatf(
          "TABLE_WRITE fault of an init write carries its address (%0h)", address));
    seen[address] = 1;
  end
  foreach (fault_hosts[index]) begin
    check(fault_hosts[index] == 0, "TABLE_WRITE fault of an init write has host 0");
  end
  init_error_armed.delete();
  $display("[%0d] init write faults: %0d failed, %0d logged, %0d lost", cycle, armed.size(),
           logged, lost);
endtask
