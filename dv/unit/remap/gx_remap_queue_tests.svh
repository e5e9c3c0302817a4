// Directed tests of the remap bank write queue

// Another unlocked line of the set of a line
function automatic int set_neighbour(int tline, int skip = 0);
  int found;
  found = 0;
  foreach (set_lines[line_set(
      tline
  )][index]) begin
    int candidate;
    candidate = set_lines[line_set(tline)][index];
    if (candidate != tline && !locked_line[candidate]) begin
      if (found == skip) begin
        return candidate;
      end
      found++;
    end
  end
  return -1;
endfunction

// Take migrations to the point where only their commits are left
task automatic copy_until_commit(input int slot_list[$], input string label);
  int waited;
  waited = 0;
  while (waited < 20000) begin
    bit ready;
    ready = 1;
    foreach (slot_list[index]) begin
      int slot;
      slot = slot_list[index];
      ready &= slots[slot].installed && slots[slot].tokens_sent == 64
          && slots[slot].token_pending == 0;
      for (int line = 0; line < 64; line++) begin
        ready &= slots[slot].copied_at[line] < cycle;
      end
    end
    if (ready) begin
      return;
    end
    if (mop_queue.size() < 2) begin
      advance_migrations(0);
    end
    @(posedge clk);
    waited++;
  end
  check(0, $sformatf("%s: copies not done after %0d cycles", label, waited));
  dump_state();
  stop_on_hang();
endtask

// Line writes of one line queued right ahead of lookups of its set
// Back-to-back installs and then back-to-back commits of pages of one table
// line meet reads and writes of that line and of another line of its set in
// the RAM-read and way-select stages. Each commit writes the whole line, so a
// commit that missed an earlier one would undo it, and the reads that follow
// check every committed page.
task automatic test_queue_lookups();
  int pages_per_line;
  pages_per_line = (SLOTS < 4) ? SLOTS : 4;
  for (int trial = 0; trial < 4; trial++) begin
    int host;
    int tline;
    int other;
    int slot_list[$];
    int page_list[$];
    host  = trial % HOSTS;
    tline = fresh_line(host);
    other = set_neighbour(tline);
    check(other >= 0, "second line in the set");
    issue(host, 1'b0, page_of(tline, 0), 0);
    issue(line_owner(other), 1'b0, page_of(other, 0), 0);
    wait_idle("queue lookups warm-up");
    send_percent = 100;

    // Installs back to back, each followed by lookups of the set
    for (int index = 0; index < pages_per_line; index++) begin
      int slot;
      int page;
      page = page_of(tline, 4 * index + trial);
      start_migration(page, slot);
      check(slot >= 0, "slot for an install");
      if (slot >= 0) begin
        slot_list.push_back(slot);
        page_list.push_back(page);
        slots[slot].hold_commit = 1;
      end
      wait_cycles((trial + index) % 3);
      issue(host, index[0], page_of(tline, (4 * index + trial + 1) % 16), index);
      issue(line_owner(other), 1'b0, page_of(other, index), index);
    end
    copy_until_commit(slot_list, "queue lookups");

    // Commits back to back with lookups right behind each
    foreach (slot_list[index]) begin
      slots[slot_list[index]].hold_commit = 0;
      send_mop(slot_list[index], GX_MOP_COMMIT, 0);
    end
    for (int step = 0; step < 16; step++) begin
      issue(host, step[0], page_of(tline, step), step % 8);
      if (step % 3 == 0) begin
        issue(line_owner(other), 1'b0, page_of(other, step), 0);
      end
      wait_cycles(step % 2);
    end
    wait_idle("queue lookups", 8000);
    foreach (slot_list[index]) begin
      check(!slots[slot_list[index]].allocated, "commit done");
    end

    // Every committed page keeps its new entry
    foreach (page_list[index]) begin
      issue(host, 1'b0, page_list[index], 0);
    end
    wait_idle("queue lookups read back");
    send_percent = 85;
  end
  $display("[%0d] queue lookups: %0d queued lines met the read stage, %0d the way-select stage",
           cycle, cover_queue_to_read, cover_queue_to_select);
endtask

// Fills of one set right behind each other
// The lines' table reads return together, so each fill is granted as soon as
// the fill ahead of it has left the way-select stage, and it must choose its
// victim from the line that the fill ahead has only queued.
task automatic test_fills_one_set();
  int fills_before;
  int latency_saved;
  int ready_saved;
  fills_before = cover_fill_behind_fill;
  latency_saved = read_latency_max;
  ready_saved = memory_ready_percent;
  read_latency_max = 0;
  memory_ready_percent = 100;
  send_percent = 100;
  for (int trial = 0; trial < 6; trial++) begin
    int set;
    int lines[$];
    set = (3 * trial + 1) % SETS;
    foreach (set_lines[set][index]) begin
      int tline;
      tline = set_lines[set][index];
      if (!locked_line[tline] && lines.size() < WAYS + 2) begin
        lines.push_back(tline);
      end
    end
    // Evict the set first where it holds fewer lines than ways
    if (lines.size() <= WAYS) begin
      int first;
      first = lines[0];
      lines.delete();
      lines.push_back(first);
      for (int skip = 0; set_neighbour(first, skip) >= 0 && lines.size() < WAYS; skip++) begin
        lines.push_back(set_neighbour(first, skip));
      end
      for (int index = 0; index < 20; index++) begin
        issue(line_owner(lines[index%lines.size()]), 1'b0, page_of(
              lines[index%lines.size()], index % 16), 0);
      end
    end
    foreach (lines[index]) begin
      touched[lines[index]] = 1;
      issue(line_owner(lines[index]), trial[0], page_of(lines[index], (trial + index) % 16), 0);
    end
    wait_idle("fills of one set");
  end
  read_latency_max = latency_saved;
  memory_ready_percent = ready_saved;
  send_percent = 85;
  check(cover_fill_behind_fill > fills_before, "fills of one set granted back to back");
  $display("[%0d] fills of one set: %0d fills behind a fill of their set", cycle,
           cover_fill_behind_fill - fills_before);
endtask

// A commit and a fill of one set in adjacent cycles
// Misses on other lines of the set are sent a little before each commit, at
// a spread of distances, so the commit is granted between fills of its set.
task automatic test_commit_beside_fill();
  int adjacent_before;
  int latency_saved;
  int ready_saved;
  adjacent_before = cover_commit_by_fill;
  latency_saved = read_latency_max;
  ready_saved = memory_ready_percent;
  for (int trial = 0; trial < 8; trial++) begin
    int host;
    int tline;
    int page;
    int slot;
    int slot_list[$];
    host  = (trial + 1) % HOSTS;
    tline = fresh_line(host);
    page  = page_of(tline, (5 * trial) % 16);
    start_migration(page, slot);
    check(slot >= 0, "slot for a commit");
    if (slot < 0) begin
      continue;
    end
    slots[slot].hold_commit = 1;
    slot_list.push_back(slot);
    copy_until_commit(slot_list, "commit beside fill");

    // Evict the set's other lines, then miss on them and commit among the fills
    read_latency_max = 0;
    memory_ready_percent = 100;
    send_percent = 100;
    for (int skip = 0; skip < 4; skip++) begin
      int other;
      other = set_neighbour(tline, skip + WAYS * (trial % 2));
      if (other < 0) begin
        other = set_neighbour(tline, skip);
      end
      if (other >= 0) begin
        touched[other] = 1;
        issue(line_owner(other), 1'b0, page_of(other, trial % 16), 0);
        wait_cycles(1);
      end
    end
    wait_cycles(4 + trial);
    slots[slot].hold_commit = 0;
    send_mop(slot, GX_MOP_COMMIT, 0);
    issue(host, 1'b1, page, trial);
    wait_idle("commit beside fill", 8000);
    check(!slots[slot].allocated, "commit beside fill done");
    issue(host, 1'b0, page, 0);
    wait_idle("committed page read back");
    read_latency_max = latency_saved;
    memory_ready_percent = ready_saved;
    send_percent = 85;
  end
  $display("[%0d] commit beside fill: %0d commits granted next to a fill of their set", cycle,
           cover_commit_by_fill - adjacent_before);
endtask

// Hits from every host alone, then with line writes that fill the queue
// Alone, hits never hold the arbiter. With installs, aborts and fills in the
// pipeline, the queue runs out of room while every host keeps sending hits,
// and every request and operation still completes.
task automatic test_queue_under_hits();
  int warm[HOSTS][$];
  int cold_lines[$];
  int idle_grants;
  int translated_before;
  int full_before;
  longint start;
  for (int host = 0; host < HOSTS; host++) begin
    for (int index = 0; index < 2; index++) begin
      int tline;
      tline = fresh_line(host);
      warm[host].push_back(tline);
      issue(host, 1'b0, page_of(tline, 0), 0);
    end
  end
  wait_idle("hits warm-up");

  // Hits alone: a grant in every cycle in which a host can be granted
  send_percent = 100;
  release_percent = 100;
  idle_grants = 0;
  translated_before = translated_count;
  start = cycle;
  for (int step = 0; step < 600; step++) begin
    for (int host = 0; host < HOSTS; host++) begin
      if (send_queue[host].size() < 3) begin
        int tline;
        tline = warm[host][step%2];
        issue(host, step[1], page_of(tline, step % 16), step % 8);
      end
    end
    @(posedge clk);
    if (step > 20) begin
      idle_grants += int'(dut.u_queue.host_request != '0 && !dut.u_queue.grant_valid);
    end
  end
  wait_idle("hits alone");
  check(idle_grants == 0, $sformatf("hits alone leave %0d cycles without a grant", idle_grants));
  $display("[%0d] hits alone: %0d translations in %0d cycles", cycle,
           translated_count - translated_before, cycle - start);

  // Hits with installs, aborts and fills
  // Misses of every host are answered together, so their fills are granted
  // back to back.
  full_before = cover_queue_full;
  translated_before = translated_count;
  start = cycle;
  for (int step = 0; step < 3000; step++) begin
    for (int host = 0; host < HOSTS; host++) begin
      if (send_queue[host].size() < 3) begin
        int tline;
        tline = warm[host][step%2];
        issue(host, step[2], page_of(tline, step % 16), step % 8);
      end
    end
    if (step % 150 == 0) begin
      for (int host = 0; host < HOSTS; host++) begin
        int tline;
        tline = fresh_line(host);
        cold_lines.push_back(tline);
        hold_read[tline] = 1;
        issue(host, 1'b0, page_of(tline, step % 16), 0);
      end
    end
    if (step % 150 == 60) begin
      foreach (cold_lines[index]) begin
        hold_read.delete(cold_lines[index]);
      end
      cold_lines.delete();
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slots[slot].allocated && slots[slot].installed) begin
        slots[slot].abort_wanted = 1;
      end
    end
    if (free_slot() >= 0 && mop_queue.size() < 3) begin
      int tline;
      int slot;
      tline = warm[step%HOSTS][(step/HOSTS)%2];
      start_migration(page_of(tline, 1 + step % 15), slot);
    end
    if (mop_queue.size() < 3) begin
      advance_migrations(0);
    end
    @(posedge clk);
  end
  foreach (cold_lines[index]) begin
    hold_read.delete(cold_lines[index]);
  end
  for (int step = 0; step < 20000; step++) begin
    bit any;
    any = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      any |= slots[slot].allocated;
      if (slots[slot].allocated && slots[slot].installed) begin
        slots[slot].abort_wanted = 1;
      end
    end
    if (!any) begin
      break;
    end
    if (mop_queue.size() < 3) begin
      advance_migrations(0);
    end
    @(posedge clk);
  end
  wait_idle("hits with line writes");
  send_percent = 85;
  release_percent = 50;
  check(cover_queue_full > full_before, "write queue out of room while hosts wait");
  $display("[%0d] hits with line writes: %0d translations in %0d cycles, %0d cycles out of room",
           cycle, translated_count - translated_before, cycle - start,
           cover_queue_full - full_before);
endtask

// A fill never evicts a line whose MSHR still has replays pending
// More lines than ways of one set, owned by several hosts, miss together with
// several waiting requests each. Their table reads return in one burst, so a
// fill of one host chooses its victim while the replays of another host's
// fill still wait. A replay that missed would join its own MSHR and never
// finish, and a line evicted before its replays would be read a second time.
task automatic test_replays_pinned();
  int set;
  int lines[$];
  int reads_before[$];
  int owners[HOSTS];
  int reads;
  set = -1;
  for (int candidate = 0; candidate < SETS && set < 0; candidate++) begin
    if (locked_in_set(candidate) == 0 && set_lines[candidate].size() >= WAYS + 2) begin
      set = candidate;
    end
  end
  check(set >= 0, "set with more lines than ways");
  if (set < 0) begin
    return;
  end
  // Take at most two lines of a host and send reads only, so that every
  // request fits in the miss buffer and the sub-queue credits and none arrives
  // after its line's replays
  for (int index = 0; index < set_lines[set].size() && lines.size() < WAYS + 2; index++) begin
    int tline;
    tline = set_lines[set][index];
    if (owners[line_owner(tline)] < 2) begin
      lines.push_back(tline);
      owners[line_owner(tline)]++;
    end
  end
  check(lines.size() == WAYS + 2, "lines of several hosts");

  // Evict the lines first with the set's other lines
  for (int round = 0; round < 2; round++) begin
    foreach (set_lines[set][index]) begin
      int other;
      other = set_lines[set][index];
      if (!(other inside {lines})) begin
        issue(line_owner(other), 1'b0, page_of(other, 0), 0);
      end
    end
    wait_idle("evict before pinned replays");
  end

  foreach (lines[index]) begin
    touched[lines[index]]   = 1;
    hold_read[lines[index]] = 1;
    reads_before.push_back(memory_reads.exists(lines[index]) ? memory_reads[lines[index]] : 0);
  end
  for (int round = 0; round < MISS_PER_HOST / 2; round++) begin
    foreach (lines[index]) begin
      issue(line_owner(lines[index]), 1'b0, page_of(lines[index], round + index), round);
    end
  end
  wait_cycles(200);
  foreach (lines[index]) begin
    hold_read.delete(lines[index]);
  end
  wait_idle("pinned replays");
  reads = 0;
  foreach (lines[index]) begin
    reads += memory_reads[lines[index]] - reads_before[index];
  end
  check(reads == lines.size(), $sformatf(
        "each of %0d lines read once while its requests replay (%0d reads)", lines.size(), reads));
  $display("[%0d] pinned replays: %0d lines of set %0d filled in one burst", cycle, lines.size(),
           set);
endtask

// A fill waits for room in the write-back buffer
// Lines are made dirty and then evicted, one after another, with their write
// responses held, until the buffer is full. Every later fill must wait at
// the arbiter until a response frees an entry, and every line lands in
// memory.
task automatic test_buffer_room();
  int held [$];
  int host;
  bit full;
  host = 2 % HOSTS;
  full = 0;
  for (int step = 0; step < 3 * CFG.writebacks && !full; step++) begin
    int tline;
    int slot;
    int writes_before;
    int waited;
    tline = fresh_line(host);
    start_migration(page_of(tline, 7), slot);
    check(slot >= 0, "slot for a dirty line");
    if (slot < 0) begin
      break;
    end
    finish_migration(slot, 1);
    extra_write_delay[tline] = 100000;
    held.push_back(tline);
    writes_before = memory_writes.exists(tline) ? memory_writes[tline] : 0;
    foreach (set_lines[line_set(
        tline
    )][index]) begin
      int other;
      other = set_lines[line_set(tline)][index];
      if (other != tline && index < WAYS + 3) begin
        issue(line_owner(other), 1'b0, page_of(other, step % 16), 0);
      end
    end
    waited = 0;
    while ((memory_writes.exists(
        tline
    ) ? memory_writes[tline] : 0) == writes_before && dut.u_walker.u_buffer.valid != '1 &&
        waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(100);
    full = (dut.u_walker.u_buffer.valid == '1);
  end
  check(full, "write-back buffer full of held write-backs");
  wait_cycles(300);
  check(outstanding_count() != 0, "misses wait while the write-back buffer is full");
  foreach (held[index]) begin
    release_write[held[index]] = 1;
  end
  wait_idle("write-back buffer drained", 8000);
  foreach (held[index]) begin
    release_write.delete(held[index]);
    extra_write_delay.delete(held[index]);
    check(memory[held[index]] === reference_line(held[index]), "held line in memory");
  end
  $display("[%0d] write-back buffer room: %0d write-backs held, fills waited for room", cycle,
           held.size());
endtask

// Access bits written in the cycle in which a lookup of the set reads them
// A host read of a near page and a visit of its line follow each other in
// both orders at distances of 0 to 7 cycles, so the translation stage of one
// writes the bits as the other reads them. Each visit's cold mask shows
// whether it saw the read's bit, and whether the read set its bit again after
// a visit cleared it.
task automatic test_visit_behind_read();
  int host;
  int tline;
  int near_pages[$];
  int read_to_visit;
  int visit_to_read;
  host  = 3 % HOSTS;
  tline = fresh_line(host);
  for (int slot = 1; slot < 16; slot += 5) begin
    run_migration(page_of(tline, slot), 1);
    near_pages.push_back(page_of(tline, slot));
  end
  read_to_visit = cover_access_to_visit;
  visit_to_read = cover_clear_to_read;
  send_percent  = 100;
  for (int trial = 0; trial < 48; trial++) begin
    int page;
    int gap;
    page = near_pages[trial%near_pages.size()];
    gap  = (trial / 2) % 8;
    run_visit(tline);
    if (trial % 2 == 0) begin
      issue(host, 1'b0, page, trial % 8);
      wait_cycles(gap);
      run_visit(tline);
    end else begin
      fork
        run_visit(tline);
        begin
          wait_cycles(gap);
          issue(host, 1'b0, page, trial % 8);
        end
      join
    end
    wait_idle("visit beside a read");
    run_visit(tline);
  end
  send_percent = 85;
  check(cover_access_to_visit > read_to_visit,
        "access bit set by a read as a visit of the line reads the bits");
  check(cover_clear_to_read > visit_to_read,
        "access bits cleared by a visit as a read of the line reads them");
  $display("[%0d] visit beside read: %0d visits met a read's write, %0d reads met a visit's clear",
           cycle, cover_access_to_visit - read_to_visit, cover_clear_to_read - visit_to_read);
endtask

// At most one bubble for each queued line
// Every host keeps the bank busy with hits while single installs and aborts
// pass. The queued lines may wait behind the hits, but in the window around
// each, the bank must miss a grant in at most as many cycles as lines were
// queued, and the queue must drain once the hits stop.
task automatic test_one_bubble();
  int warm[HOSTS];
  int idle_total;
  int writes_total;
  int waited_total;
  for (int host = 0; host < HOSTS; host++) begin
    warm[host] = fresh_line(host);
    issue(host, 1'b0, page_of(warm[host], 0), 0);
  end
  wait_idle("one bubble warm-up");
  send_percent = 100;
  release_percent = 100;
  mop_percent = 100;
  idle_total = 0;
  writes_total = 0;
  waited_total = 0;
  for (int trial = 0; trial < 6; trial++) begin
    int slot;
    int idle;
    int writes;
    int waited;
    int page;
    page   = page_of(warm[trial%HOSTS], 1 + trial);
    idle   = 0;
    writes = 0;
    waited = 0;
    start_migration(page, slot);
    check(slot >= 0, "slot for an install");
    for (int step = 0; step < 200; step++) begin
      for (int host = 0; host < HOSTS; host++) begin
        if (send_queue[host].size() < 3) begin
          issue(host, 1'b0, page_of(warm[host], 8 + step % 8), step % 8);
        end
      end
      if (slot >= 0 && slots[slot].installed && !slots[slot].abort_wanted) begin
        slots[slot].abort_wanted = 1;
      end
      if (mop_queue.size() == 0) begin
        advance_migrations(0);
      end
      @(posedge clk);
      if (step == 10) begin
        writes += $countones(dut.queue_valid);
      end
      if (step > 10) begin
        idle += int'(dut.u_queue.host_request != '0 && !dut.u_queue.grant_valid);
        writes += int'(dut.u_xlate.change.valid && (dut.u_xlate.change.install
                       || dut.u_xlate.change.lock || dut.u_xlate.change.entry_write));
        waited += int'(dut.u_queue.grant_valid && dut.queue_valid != '0);
      end
    end
    finish_migration(slot, 1);
    check(idle <= writes && writes >= 1, $sformatf(
          "%0d cycles without a grant for %0d queued lines", idle, writes));
    idle_total += idle;
    writes_total += writes;
    waited_total += waited;
    wait_idle("one bubble");
    wait_cycles(4);
    check(dut.queue_valid == '0, "write queue drained once the hits stop");
  end
  check(waited_total > 0, "queued lines waited behind grants");
  send_percent = 85;
  release_percent = 50;
  mop_percent = 90;
  $display(
      "[%0d] one bubble: %0d queued lines, %0d cycles without a grant, %0d grants past queued lines",
      cycle, writes_total, idle_total, waited_total);
endtask

// A line written by the RAM while the next lookup of it is in cycle 6
// A fill of a line is followed by lookups of the same line from its owner at
// distances of 1 to 6 cycles from the table read's return, so that the RAM
// writes the filled line from the queue while a lookup that read the RAM
// before the write is in cycle 6. Every lookup must hit the filled way, so
// the line is never read from the table a second time.
task automatic test_head_write_in_read_stage();
  int covered_before;
  covered_before = cover_head_to_read;
  send_percent   = 100;
  for (int trial = 0; trial < 12; trial++) begin
    int host;
    int tline;
    int reads_before;
    host = trial % HOSTS;
    tline = fresh_line(host);
    reads_before = memory_reads.exists(tline) ? memory_reads[tline] : 0;
    hold_read[tline] = 1;
    issue(host, 1'b0, page_of(tline, 0), 0);
    wait_cycles(60);
    hold_read.delete(tline);
    wait_cycles(trial % 6);
    for (int index = 0; index < 4; index++) begin
      issue(host, index[0], page_of(tline, 1 + index), index);
    end
    wait_idle("head write beside a lookup");
    check((memory_reads.exists(tline) ? memory_reads[tline] : 0) <= reads_before + 1, $sformatf(
          "line read at most once around its fill (%0d reads)", memory_reads[tline] - reads_before
          ));
  end
  send_percent = 85;
  check(cover_head_to_read > covered_before, "queued line written beside a lookup in cycle 6");
  $display("[%0d] head write in the read stage: %0d lookups took the line being written", cycle,
           cover_head_to_read - covered_before);
endtask

// Two queued writes of one way ahead of a lookup of the set
// Commits of two pages of one line are granted back to back, and reads of
// both pages, the second page first, follow at every distance up to 11
// cycles. A read whose RAM read comes before both writes takes the newer
// queued line, which holds both commits.
task automatic test_two_writes_one_way();
  int covered_before;
  covered_before = cover_two_writes_one_way;
  for (int trial = 0; trial < 12; trial++) begin
    int host;
    int tline;
    int slot_list[$];
    int page_list[$];
    host  = trial % HOSTS;
    tline = fresh_line(host);
    issue(host, 1'b0, page_of(tline, 0), 0);
    wait_idle("two writes warm-up");
    for (int index = 0; index < 2; index++) begin
      int slot;
      int page;
      page = page_of(tline, 1 + 7 * index + trial % 7);
      start_migration(page, slot);
      check(slot >= 0, "slot for a commit");
      if (slot >= 0) begin
        slots[slot].hold_commit = 1;
        slot_list.push_back(slot);
        page_list.push_back(page);
      end
    end
    copy_until_commit(slot_list, "two writes of one way");
    wait_idle("two writes copies");
    send_percent = 100;
    mop_percent  = 100;
    foreach (slot_list[index]) begin
      slots[slot_list[index]].hold_commit = 0;
      send_mop(slot_list[index], GX_MOP_COMMIT, 0);
    end
    // Keep the RAM port busy from two hosts, so that the first line is still
    // queued when the second leaves the change register
    wait_cycles(trial);
    for (int index = 0; index < 8; index++) begin
      issue((host + index % 2) % HOSTS, 1'b0, page_list[(index+1)%page_list.size()], index % 4);
    end
    wait_idle("two writes of one way");
    send_percent = 85;
    mop_percent  = 90;
  end
  check(cover_two_writes_one_way > covered_before, "two queued writes of one way met a lookup");
  $display("[%0d] two writes of one way: %0d lookups met both", cycle,
           cover_two_writes_one_way - covered_before);
endtask

// Misses in a set whose every way holds a locked line
// The lines of one set are locked one by one with failed write-backs. A fill
// of the set can then never install, so every request waiting on it gets an
// error completion and a TABLE_READ fault is logged, and the bank goes on.
task automatic test_locked_set_misses();
  int set;
  int lines[$];
  int terr_before;
  int faults_before;
  set = -1;
  for (int candidate = SETS - 1; candidate >= 0; candidate--) begin
    if (set < 0 && locked_in_set(candidate) == 0 && set_lines[candidate].size() >= WAYS + 4) begin
      set = candidate;
    end
  end
  check(set >= 0, "set without locked lines");
  if (set < 0) begin
    return;
  end
  foreach (set_lines[set][index]) begin
    lines.push_back(set_lines[set][index]);
    touched[set_lines[set][index]] = 1;
  end

  // Lock the ways one by one
  for (int way = 0; way < WAYS; way++) begin
    run_migration(page_of(lines[way], 1), 1);
    write_error_armed[lines[way]] = 1;
    for (int index = WAYS; index < WAYS + 4; index++) begin
      issue(line_owner(lines[index]), 1'b0, page_of(lines[index], way), 0);
    end
    wait_idle("lock a way");
  end
  check(locked_in_set(set) == WAYS && locked_sets != 0, "every way of the set locked");

  // Misses of the set fail
  terr_before   = terr_count;
  faults_before = fault_read_count;
  for (int index = WAYS; index < WAYS + 3; index++) begin
    issue(line_owner(lines[index]), 1'b0, page_of(lines[index], 9), 0);
    issue(line_owner(lines[index]), 1'b1, page_of(lines[index], 10), 1);
  end
  wait_idle("misses in a locked set");
  check(terr_count - terr_before == 6, $sformatf(
        "misses in a locked set complete with errors (%0d of 6)", terr_count - terr_before));
  check(fault_read_count - faults_before >= 1, $sformatf(
        "table read faults for the failed fills (%0d)", fault_read_count - faults_before));
  $display("[%0d] locked set misses: set %0d, %0d error completions, %0d faults", cycle, set,
           terr_count - terr_before, fault_read_count - faults_before);
endtask

// Relocks that write their victim back through their own entry, and relocks
// dropped because every way of their set is locked
int cover_relock_reuse;
int cover_relock_drop;

always @(posedge clk) begin
  if (rst_n && dut.u_xlate.xlate_valid
      && dut.u_xlate.xlate_op.kind == gx_remap_pkg::GX_ROP_RELOCK) begin
    cover_relock_reuse += int'(dut.u_xlate.action == gx_remap_pkg::GX_ACT_INSTALL
                               && dut.push_valid);
    cover_relock_drop += int'(dut.u_xlate.action == gx_remap_pkg::GX_ACT_SKIP
                              && !dut.u_xlate.xlate_hit && !dut.u_xlate.xlate_victim_found
                              && dut.u_xlate.xlate_set_locked);
  end
end

// A write-back buffer full of failed write-backs
// Every write of one set is held and then fails. Reads of promoted pages of
// the set evict its dirty lines until the buffer is full, and each line they
// fill becomes dirty, because the read sets the access bit of a near page.
// The relocks must run while the buffer is full, the misses queued behind it
// must complete, and once every way holds a locked line, each failed line
// left over is dropped and its misses fail.
task automatic test_failed_buffer();
  int set;
  int lines[$];
  int extra[$];
  int failed_lines[$];
  int reads_before[int];
  int errors_before;
  int write_faults_before;
  int terr_before;
  int lost_before;
  int reuse_before;
  int drop_before;
  int failures;
  int drops;
  int fetched;
  set = -1;
  for (int candidate = 0; candidate < SETS && set < 0; candidate++) begin
    if (locked_in_set(candidate) == 0 && set_lines[candidate].size() >= 2 * WAYS + 2) begin
      set = candidate;
    end
  end
  check(set >= 0, "set for a buffer of failed write-backs");
  if (set < 0) begin
    return;
  end
  foreach (set_lines[set][index]) begin
    touched[set_lines[set][index]] = 1;
    if (index < 2) begin
      extra.push_back(set_lines[set][index]);
    end else begin
      lines.push_back(set_lines[set][index]);
    end
  end

  // Promote one page of every line, which leaves the lines dirty
  foreach (lines[index]) begin
    run_migration(page_of(lines[index], 3), 1);
  end
  wait_idle("promoted pages of the set");

  // Evict dirty lines with held, failing writes until the buffer is full
  errors_before = write_errors_fired;
  write_faults_before = fault_write_count;
  lost_before = fault_lost_count;
  reuse_before = cover_relock_reuse;
  drop_before = cover_relock_drop;
  foreach (set_lines[set][index]) begin
    hold_write[set_lines[set][index]] = 1;
    write_error_armed[set_lines[set][index]] = 1;
  end
  for (int round = 0; round < 2 && dut.u_walker.u_buffer.valid != '1; round++) begin
    foreach (lines[index]) begin
      if (dut.u_walker.u_buffer.valid != '1) begin
        issue(line_owner(lines[index]), 1'b0, page_of(lines[index], 3), 0);
        wait_requests("read a promoted page");
        wait_cycles(20);
      end
    end
  end
  check(dut.u_walker.u_buffer.valid == '1, "write-back buffer full of held write-backs");

  // Queue misses behind the full buffer
  terr_before = terr_count;
  foreach (extra[index]) begin
    issue(line_owner(extra[index]), 1'b0, page_of(extra[index], 0), 0);
    issue(line_owner(extra[index]), 1'b1, page_of(extra[index], 1), 1);
  end
  wait_cycles(300);
  check(outstanding_count() != 0, "misses wait while the buffer is full");

  // Fail the held writes
  foreach (set_lines[set][index]) begin
    hold_write.delete(set_lines[set][index]);
  end
  wait_idle("buffer of failed write-backs", 20000);
  failures = write_errors_fired - errors_before;
  drops = cover_relock_drop - drop_before;
  check(dut.u_walker.u_buffer.valid == '0, "write-back buffer drained");
  check(failures > WAYS, $sformatf("more failed lines than ways (%0d)", failures));
  check(fault_write_count - write_faults_before == failures, "table write fault per failure");
  check(drops == failures - WAYS, $sformatf(
        "failed lines beyond the ways dropped (%0d of %0d)", drops, failures - WAYS));
  check(cover_relock_reuse > reuse_before, "relocks wrote dirty victims through their entries");
  check(terr_count - terr_before == 2 * extra.size(), $sformatf(
        "misses behind the buffer fail in the locked set (%0d of %0d)",
        terr_count - terr_before,
        2 * extra.size()
        ));
  check(fault_lost_count == lost_before, "no fault lost");

  // Read every failed line: locked ones hit, dropped ones fail after a fetch
  foreach (set_lines[set][index]) begin
    int tline;
    tline = set_lines[set][index];
    write_error_armed.delete(tline);
    if (locked_line[tline] && !(tline inside {extra})) begin
      failed_lines.push_back(tline);
      reads_before[tline] = memory_reads.exists(tline) ? memory_reads[tline] : 0;
    end
  end
  check(failed_lines.size() == failures, "failed lines known");
  terr_before = terr_count;
  foreach (failed_lines[index]) begin
    issue(line_owner(failed_lines[index]), 1'b0, page_of(failed_lines[index], 2), 0);
  end
  wait_idle("reads of the failed lines");
  fetched = 0;
  foreach (reads_before[tline]) begin
    fetched += int'((memory_reads.exists(tline) ? memory_reads[tline] : 0) != reads_before[tline]);
  end
  check(terr_count - terr_before == drops && fetched == drops, $sformatf(
        "%0d failed lines locked, %0d dropped (%0d errors, %0d fetched)",
        failures - drops,
        drops,
        terr_count - terr_before,
        fetched
        ));
  $display(
      "[%0d] failed buffer: set %0d, %0d failed lines, %0d relocks through their entry, %0d dropped",
      cycle, set, failures, cover_relock_reuse - reuse_before, drops);
endtask

// A fill that reads the access bits of its set as a read of a near page sets one
// Line A holds a near page with its access bit clear and is the oldest line of
// its set. A read of that page and the fill of another line of the set follow
// each other at a spread of distances, so the fill may read the bits in the
// cycle in which the read writes them and then evict A. The line in memory,
// once A has left the cache, must carry the bit.
task automatic test_fill_beside_access();
  int covered_before;
  int evictions;
  covered_before = cover_access_to_fill;
  evictions = 0;
  for (int trial = 0; trial < 24; trial++) begin
    int host;
    int tline;
    int page;
    int newer[$];
    int fill_line;
    int writes_before;
    int distance;
    host  = trial % HOSTS;
    tline = fresh_line(host);
    page  = page_of(tline, 5);
    for (int skip = 0; skip < WAYS; skip++) begin
      newer.push_back(set_neighbour(tline, skip + 4 * (trial % 2)));
    end
    fill_line = newer.pop_back();
    if (ref_table[page].tier != GX_TIER_NEAR) begin
      run_migration(page, 1);
    end

    // Make A the oldest line of its set, then miss on another line
    // The newer lines are touched once before the visit of A, so that a miss
    // among them cannot evict A after the visit has put it back.
    for (int round = 0; round < 2; round++) begin
      foreach (newer[index]) begin
        issue(line_owner(newer[index]), 1'b0, page_of(newer[index], 0), 0);
        wait_requests("touch the newer lines");
      end
      if (round == 0) begin
        run_visit(tline);
      end
    end
    // Let a write-back of the filled line complete, so that its table read
    // goes to memory and waits there
    while (written_back(
        fill_line
    )) begin
      @(posedge clk);
    end
    hold_read[fill_line] = 1;
    issue(line_owner(fill_line), 1'b0, page_of(fill_line, 1), 0);
    wait_cycles(40);
    writes_before = memory_writes.exists(tline) ? memory_writes[tline] : 0;
    send_percent = 100;
    distance = trial % 8;
    if (trial < 16) begin
      issue(host, 1'b0, page, 0);
      wait_cycles(distance);
      hold_read.delete(fill_line);
    end else begin
      hold_read.delete(fill_line);
      wait_cycles(distance);
      issue(host, 1'b0, page, 0);
    end
    wait_idle("fill beside an access");
    send_percent = 85;
    evictions += int'((memory_writes.exists(tline) ? memory_writes[tline] : 0) != writes_before);

    // A line still cached is written back by evicting it
    crowd_set(tline, 2);
    wait_idle("evict the line");
    check(memory[tline] === reference_line(tline), "written-back line carries its access bits");
  end
  check(evictions > 0 && cover_access_to_fill > covered_before,
        "fill read the access bits of its set as a read wrote one");
  $display("[%0d] fill beside access: %0d write-backs, %0d fills met the write", cycle, evictions,
           cover_access_to_fill - covered_before);
endtask

// A write-back of the line waits in the buffer or in memory
function automatic bit written_back(int tline);
  foreach (memory_pending[index]) begin
    if (memory_pending[index].write && memory_pending[index].tline == tline) begin
      return 1'b1;
    end
  end
  for (int entry = 0; entry < CFG.writebacks; entry++) begin
    if (dut.u_walker.u_buffer.valid[entry]
        && int'(dut.u_walker.u_buffer.entry_tline[entry]) == tline) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Counts before the requests of issue_misses
int replays_before;
int fills_before;
int log_start;

// Requests to one line that must miss, on a line that no other request
// uses. A line found in the cache is given up and the next one is tried.
task automatic issue_misses(input int host, input int count, output int tline, output int tags[$],
                            output bit missed);
  missed = 0;
  for (int attempt = 0; attempt < 8 && !missed; attempt++) begin
    int reads_before;
    int tag;
    tline = fresh_line(host);
    crowd_set(tline, 2);
    wait_idle("push the line out");
    extra_read_delay[tline] = 80;
    reads_before = memory_reads.exists(tline) ? memory_reads[tline] : 0;
    replays_before = replay_grant_count;
    fills_before = fill_request_count;
    log_start = translate_log.size();
    tags.delete();
    for (int index = 0; index < count; index++) begin
      issue_tag(host, index == 1, page_of(tline, index), index, tag);
      tags.push_back(tag);
    end
    wait_idle("misses on one line");
    extra_read_delay.delete(tline);
    missed = memory_reads.exists(tline) && memory_reads[tline] == reads_before + 1;
  end
endtask

// A fill translates the request at the head of its miss
// A lone read or write miss is translated in the cycle of its fill and never
// replays. Of three requests that miss on one line, the first is translated
// with the fill and the other two replay behind it in order. A miss whose
// table read fails is not translated by its fill.
task automatic test_fill_with_request();
  int host;
  int tline;
  int tags[$];
  int order[$];
  bit missed;
  host = 2 % HOSTS;

  // Lone read and write misses, then three requests on one line
  for (int count = 1; count <= 3; count++) begin
    issue_misses(host, count, tline, tags, missed);
    check(missed, $sformatf("%0d requests missed on a line and read it once", count));
    check(fill_request_count - fills_before == 1, $sformatf(
          "first of %0d misses translated by the fill", count));
    check(replay_grant_count - replays_before == count - 1, $sformatf(
          "%0d of %0d misses replay (%0d replays)",
          count - 1,
          count,
          replay_grant_count - replays_before
          ));
    check(last_translate_cycle[host][tags[0]] == last_fill_request_cycle + 1,
          "first miss sent on in the cycle after the fill");
    order.delete();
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
    check(order.size() == count, "every miss on the line translated once");
    foreach (order[index]) begin
      check(order[index] == index, "misses on one line translated in arrival order");
    end
    if (count == 1) begin
      for (int index = 0; index < CFG.mshrs; index++) begin
        check(!(dut.mshr_valid[index] && int'(dut.mshr_tline[index]) == tline),
              "MSHR of a lone miss freed with its fill");
      end
    end
  end

  // Failed table read
  missed = 0;
  for (int attempt = 0; attempt < 8 && !missed; attempt++) begin
    tline = fresh_line(host);
    crowd_set(tline, 2);
    wait_idle("push the line out");
    read_error_armed[tline] = 1;
    fills_before = fill_request_count;
    issue(host, 1'b0, page_of(tline, 7), 1);
    wait_idle("miss with a failed table read");
    missed = read_errors_fired.exists(tline);
    read_error_armed.delete(tline);
  end
  check(missed, "a miss whose table read failed");
  check(fill_request_count == fills_before, "fill of a failed table read translates nothing");
  read_errors_fired.delete(tline);
  $display("[%0d] fill with request: %0d fills translated a request, %0d replays", cycle,
           fill_request_count, replay_grant_count);
endtask

// A write that misses on a line being copied rides its fill as a held pair
// The page migrates, its table line is pushed out of the cache, and the owner
// writes line 9 of the page while the table read is held. The token of line 9
// is sent at a spread of distances before the read is released, until the
// fill translates the write after the token and in the cycle after it.
task automatic test_fill_request_in_copy();
  localparam int LINE = 9;
  int pairs_before;
  int bypass_before;
  pairs_before  = cover_fill_pair;
  bypass_before = cover_fill_bypass;
  for (int trial = 0; trial < 16; trial++) begin
    int host;
    int tline;
    int page;
    int slot;
    int waited;
    host  = trial % HOSTS;
    tline = -1;
    for (int index = 0; index < owned_lines[host].size() && tline < 0; index++) begin
      int candidate;
      candidate = owned_lines[host][(index+7*trial)%owned_lines[host].size()];
      if (!locked_set_of(candidate) && !page_migrating[page_of(candidate, 5)]) begin
        tline = candidate;
      end
    end
    check(tline >= 0, "a line outside locked sets");
    if (tline < 0) begin
      continue;
    end
    touched[tline] = 1;
    page = page_of(tline, 5);
    start_migration(page, slot);
    check(slot >= 0, "slot for a migration under a fill");
    if (slot < 0) begin
      continue;
    end
    waited = 0;
    while (!slots[slot].installed && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(slots[slot].installed, "page installed for its copy");
    crowd_set(tline, 2);
    wait_idle("push the migrating line out");
    while (written_back(
        tline
    )) begin
      @(posedge clk);
    end
    hold_read[tline] = 1;
    issue(host, 1'b1, page, LINE);
    wait_cycles(30);
    send_mop(slot, GX_MOP_TOKEN, LINE);
    wait_cycles(trial % 12);
    hold_read.delete(tline);
    wait_idle("write under a copy");
    finish_migration(slot, 1);
    wait_idle("migration under a fill aborted");
  end
  check(cover_fill_pair > pairs_before, "fill carried a write to a copying line as a pair");
  check(cover_fill_bypass > bypass_before,
        "fill carried such a write in the cycle after its token");
  $display("[%0d] fill under a copy: %0d pairs, %0d through the token bypass", cycle,
           cover_fill_pair - pairs_before, cover_fill_bypass - bypass_before);
endtask

// A burst below 2 acts as 2 at the bank
task automatic test_bank_burst_floor();
  int total;
  int saved;
  total = 0;
  for (int host = 0; host < HOSTS; host++) begin
    total += (regs.host[host].weight == 0) ? 1 : int'(regs.host[host].weight);
  end
  saved = int'(regs.rate_burst);
  for (int burst = 0; burst < 4; burst++) begin
    int expected;
    regs.rate_burst = GX_RATE_BURST_W'(burst);
    wait_cycles(4);
    expected = ((burst < 2) ? 2 : burst) * total;
    check(int'(dut.u_queue.u_rate.limit) == expected, $sformatf(
          "bank rate counter limit %0d at burst %0d, expected %0d",
          int'(dut.u_queue.u_rate.limit),
          burst,
          expected
          ));
  end
  regs.rate_burst = GX_RATE_BURST_W'(saved);
  wait_cycles(4);
endtask

// Table reads of one host while another host's class queue stays full
// The blocked host misses first, so its reads reach the walker ahead of the
// others. Every read of the other host must still be accepted while the
// blocked host is refused.
task automatic test_walker_host_blocked();
  int blocked_host;
  int free_host;
  int blocked_lines[$];
  int free_lines[$];
  int ready_saved;
  int host_saved;
  blocked_host = 0;
  free_host = 1;
  ready_saved = memory_ready_percent;
  host_saved = host_ready_percent;
  memory_ready_percent = 100;
  host_ready_percent = 100;
  host_ready_force_low[blocked_host] = 1'b1;

  // Pick lines of channel 0 that were never read, so each one misses there
  for (int tries = 0; tries < 64 && blocked_lines.size() < 4; tries++) begin
    int tline;
    tline = fresh_line(blocked_host);
    if (!memory_reads.exists(tline) && tline % NN == 0) begin
      blocked_lines.push_back(tline);
    end
  end
  for (int tries = 0; tries < 64 && free_lines.size() < 4; tries++) begin
    int tline;
    tline = fresh_line(free_host);
    if (!memory_reads.exists(tline) && tline % NN == 0) begin
      free_lines.push_back(tline);
    end
  end
  check(blocked_lines.size() == 4 && free_lines.size() == 4, "unread lines for the blocked test");

  // Miss on the blocked host first, then on the free one
  foreach (blocked_lines[index]) begin
    issue(blocked_host, 1'b0, page_of(blocked_lines[index], index), 0);
  end
  wait_cycles(20);
  foreach (free_lines[index]) begin
    issue(free_host, 1'b0, page_of(free_lines[index], index), 0);
  end
  wait_cycles(200);

  foreach (free_lines[index]) begin
    check(memory_reads.exists(free_lines[index]), $sformatf(
          "table read of line %0d passed the blocked host", free_lines[index]));
  end
  foreach (blocked_lines[index]) begin
    check(!memory_reads.exists(blocked_lines[index]), $sformatf(
          "table read of line %0d held while its host is refused", blocked_lines[index]));
  end

  // Release the blocked host and let its misses finish
  host_ready_force_low[blocked_host] = 1'b0;
  wait_idle("blocked host released");
  foreach (blocked_lines[index]) begin
    check(memory_reads.exists(blocked_lines[index]), $sformatf(
          "table read of line %0d after release", blocked_lines[index]));
  end
  memory_ready_percent = ready_saved;
  host_ready_percent   = host_saved;
  $display("[%0d] walker host blocked: %0d reads passed %0d refused ones", cycle,
           free_lines.size(), blocked_lines.size());
endtask
