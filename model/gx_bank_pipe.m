-- Remap bank pipeline

const
  LINES: 3;
  WAYS: 2;
  MSHRS: 2;
  PARKED: 2;
  BUFFERS: 2;
  QUEUE: 4;
  VALUES: 2;
  ABORTS: true;

type
  line_t: scalarset(LINES);
  way_t: scalarset(WAYS);
  mshr_t: scalarset(MSHRS);
  parked_t: 0..PARKED;
  buffer_t: 0..BUFFERS;
  queue_t: 0..QUEUE;
  stages_t: 0..4;

  -- One table line reduced to one entry. The accessed bit sits in a RAM of
  -- its own, the rest in the tag and entry RAM.
  entry_t: record
    frame: 0..VALUES-1;
    migrating: boolean;
  end;

  content_t: record
    entry: entry_t;
    access: boolean;
  end;

  -- Reference copy of one way, with the valid and dirty flops
  way_rec_t: record
    valid: boolean;
    tag: line_t;
    data: content_t;
    dirty: boolean;
  end;

  -- Tag and entry RAM word
  word_t: record
    tag: line_t;
    entry: entry_t;
  end;

  queued_t: record
    way: way_t;
    word: word_t;
  end;

  -- One way as an op in the pipeline sees it
  view_t: record
    valid: boolean;
    word: word_t;
    access: boolean;
  end;

  views_t: array [way_t] of view_t;

  op_kind_t: enum { OP_LOOKUP, OP_SCAN, OP_INSTALL, OP_COMMIT, OP_ABORT,
                    OP_FILL };

  op_t: record
    valid: boolean;
    kind: op_kind_t;
    line: line_t;
    replay: boolean;
    mshr: mshr_t;
  end;

  view_stage_t: record
    op: op_t;
    view: views_t;
  end;

  translate_stage_t: record
    op: op_t;
    view: views_t;
    hit: boolean;
    way: way_t;
    victim: way_t;
  end;

  -- Line changes made by the translation stage in one cycle
  writes_t: record
    line: boolean;
    line_way: way_t;
    word: word_t;
    access: boolean;
    access_way: way_t;
    access_value: boolean;
  end;

  -- Copies outside the cache only record whether they are current
  mshr_state_t: enum { MSHR_FREE, MSHR_READ, MSHR_DATA, MSHR_FILL,
                       MSHR_REPLAY };

  mshr_rec_t: record
    state: mshr_state_t;
    line: line_t;
    current: boolean;
    count: parked_t;
    parked: array [0..PARKED-1] of op_t;
    replaying: parked_t;
  end;

  buffer_rec_t: record
    line: line_t;
    current: boolean;
    issued: boolean;
  end;

  engine_state_t: enum { ENGINE_IDLE, ENGINE_BUSY, ENGINE_MIGRATING };

var
  cache: array [way_t] of way_rec_t;
  ram: array [way_t] of word_t;
  accessed: array [way_t] of boolean;
  queue_count: queue_t;
  queue: array [0..QUEUE-1] of queued_t;
  pending: writes_t;
  read_stage: op_t;
  compare_stage: view_stage_t;
  select_stage: view_stage_t;
  translate_stage: translate_stage_t;
  mshr: array [mshr_t] of mshr_rec_t;
  buffer_count: buffer_t;
  buffer: array [0..BUFFERS-1] of buffer_rec_t;
  memory_current: array [line_t] of boolean;
  table: array [line_t] of content_t;
  requester_busy: boolean;
  engine: engine_state_t;
  engine_line: line_t;

-- Cache, MSHR and buffer helpers

function open_mshr(x: line_t): boolean;
begin
  return exists m: mshr_t do
    mshr[m].state != MSHR_FREE & mshr[m].line = x
  endexists;
end;

function cached(x: line_t): boolean;
begin
  return exists w: way_t do cache[w].valid & cache[w].tag = x endexists;
end;

function buffered(x: line_t): boolean;
begin
  return exists i: 0..BUFFERS-1 do
    i < buffer_count & buffer[i].line = x
  endexists;
end;

-- A filled line stays in its way until its parked ops have replayed
function pinned(w: way_t): boolean;
begin
  return cache[w].valid &
    exists m: mshr_t do
      mshr[m].state = MSHR_REPLAY & mshr[m].line = cache[w].tag
    endexists;
end;

function is_fill(op: op_t): boolean;
begin
  return op.valid & op.kind = OP_FILL;
end;

-- Ops that can change a line other than its accessed bit
function is_writer(op: op_t): boolean;
begin
  return op.valid &
    (op.kind = OP_FILL | op.kind = OP_INSTALL | op.kind = OP_COMMIT |
     op.kind = OP_ABORT);
end;

function fills_in_flight(): stages_t;
var
  n: stages_t;
begin
  n := 0;
  if is_fill(read_stage) then n := n + 1; end;
  if is_fill(compare_stage.op) then n := n + 1; end;
  if is_fill(select_stage.op) then n := n + 1; end;
  if is_fill(translate_stage.op) then n := n + 1; end;
  return n;
end;

function writers_in_flight(): stages_t;
var
  n: stages_t;
begin
  n := 0;
  if is_writer(read_stage) then n := n + 1; end;
  if is_writer(compare_stage.op) then n := n + 1; end;
  if is_writer(select_stage.op) then n := n + 1; end;
  if is_writer(translate_stage.op) then n := n + 1; end;
  return n;
end;

-- The RAM port writes the queue head in every cycle in which no op reads it,
-- or the change register's line when the queue is empty
function head_written(): boolean;
begin
  return !read_stage.valid & (queue_count > 0 | pending.line);
end;

-- Grant a line writer only while the queue, less the line written in this
-- cycle, has room for it, for the line in the change register and for every
-- writer ahead of it
function room(): boolean;
begin
  return queue_count + (pending.line ? 1 : 0) - (head_written() ? 1 : 0) +
         writers_in_flight() + 1 <= QUEUE;
end;

procedure clear_op(var op: op_t);
begin
  undefine op;
  op.valid := false;
end;

procedure free_mshr(m: mshr_t);
begin
  undefine mshr[m];
  mshr[m].state := MSHR_FREE;
end;

procedure park(m: mshr_t; op: op_t);
begin
  if mshr[m].count = PARKED then
    error "MSHR parked list overflow";
  end;
  mshr[m].parked[mshr[m].count] := op;
  mshr[m].parked[mshr[m].count].replay := true;
  mshr[m].parked[mshr[m].count].mshr := m;
  mshr[m].count := mshr[m].count + 1;
end;

-- Buffer a victim. Its write issues at once unless an older one of the
-- same line is still in flight.
procedure push_buffer(x: line_t; current: boolean);
begin
  if buffer_count = BUFFERS then
    error "write-back buffer overflow";
  end;
  buffer[buffer_count].line := x;
  buffer[buffer_count].current := current;
  buffer[buffer_count].issued := !buffered(x);
  buffer_count := buffer_count + 1;
end;

function newest_buffered(x: line_t): buffer_t;
var
  n: buffer_t;
begin
  n := BUFFERS;
  for i := 0 to BUFFERS - 1 do
    if i < buffer_count & buffer[i].line = x then
      n := i;
    end;
  end;
  return n;
end;

-- A read that matches the write-back buffer is served from its newest entry
procedure issue_read(m: mshr_t);
var
  i: buffer_t;
begin
  i := newest_buffered(mshr[m].line);
  if i < BUFFERS then
    mshr[m].current := buffer[i].current;
    mshr[m].state := MSHR_DATA;
  else
    mshr[m].state := MSHR_READ;
  end;
end;

-- Record a line change in the reference and age every copy outside the cache
procedure change_line(x: line_t; w: way_t; d: content_t);
begin
  cache[w].data := d;
  cache[w].dirty := true;
  table[x] := d;
  memory_current[x] := false;
  for i := 0 to BUFFERS - 1 do
    if i < buffer_count & buffer[i].line = x then
      buffer[i].current := false;
    end;
  end;
end;

-- Finish an op that reached the translation stage
procedure retire(op: op_t);
begin
  if op.kind = OP_LOOKUP | op.kind = OP_SCAN then
    requester_busy := false;
  end;
  if op.replay then
    mshr[op.mshr].replaying := mshr[op.mshr].replaying - 1;
    if mshr[op.mshr].count = 0 & mshr[op.mshr].replaying = 0 then
      free_mshr(op.mshr);
    end;
  end;
end;

-- Apply an op to its entry and report whether the line changed
procedure apply(op: op_t; var d: content_t; var changed: boolean);
begin
  changed := false;
  switch op.kind
  case OP_LOOKUP:
    if d.entry.frame = 0 & !d.access then
      d.access := true;
      changed := true;
    end;
  case OP_SCAN:
    if d.access then
      d.access := false;
      changed := true;
    end;
  case OP_INSTALL:
    if engine != ENGINE_BUSY then
      error "install the engine does not expect";
    end;
    if d.entry.migrating then
      engine := ENGINE_IDLE;
      undefine engine_line;
    else
      d.entry.migrating := true;
      changed := true;
      engine := ENGINE_MIGRATING;
    end;
  case OP_COMMIT:
    if engine != ENGINE_BUSY then
      error "commit the engine does not expect";
    end;
    if !d.entry.migrating then
      error "commit of an entry that is not migrating";
    end;
    d.entry.frame := (d.entry.frame + 1) % VALUES;
    d.entry.migrating := false;
    changed := true;
    engine := ENGINE_IDLE;
    undefine engine_line;
  case OP_ABORT:
    if engine != ENGINE_BUSY then
      error "abort the engine does not expect";
    end;
    if !d.entry.migrating then
      error "abort of an entry that is not migrating";
    end;
    d.entry.migrating := false;
    changed := true;
    engine := ENGINE_IDLE;
    undefine engine_line;
  else
    error "unexpected op applied";
  end;
end;

-- Translate one op and report the line changes it makes
procedure translate(var writes: writes_t);
var
  op: op_t;
  x: line_t;
  y: line_t;
  v: way_t;
  d: content_t;
  changed: boolean;
  found: boolean;
  m: mshr_t;
begin
  op := translate_stage.op;
  x := op.line;

  -- Compare the op's view with the reference set
  for w: way_t do
    if translate_stage.view[w].valid != cache[w].valid then
      error "translation saw a stale valid bit";
    end;
    if cache[w].valid &
       (translate_stage.view[w].word.tag != cache[w].tag |
        translate_stage.view[w].word.entry != cache[w].data.entry) then
      error "translation saw a stale tag or entry";
    end;
    if cache[w].valid &
       translate_stage.view[w].access != cache[w].data.access then
      error "translation saw a stale accessed bit";
    end;
  end;

  -- Fill the victim way
  if op.kind = OP_FILL then
    m := op.mshr;
    v := translate_stage.victim;
    if mshr[m].state != MSHR_FILL | mshr[m].line != x then
      error "fill for an MSHR that is not filling";
    end;
    if cached(x) then
      error "fill of a line already cached";
    end;
    if !mshr[m].current then
      error "table read returned data older than a write-back in flight";
    end;
    if pinned(v) then
      error "fill evicts a line whose replays are pending";
    end;
    if cache[v].valid & cache[v].dirty then
      y := translate_stage.view[v].word.tag;
      push_buffer(y, translate_stage.view[v].word.entry = table[y].entry &
                     translate_stage.view[v].access = table[y].access);
    end;
    cache[v].valid := true;
    cache[v].tag := x;
    cache[v].data := table[x];
    cache[v].dirty := false;
    writes.line := true;
    writes.line_way := v;
    writes.word.tag := x;
    writes.word.entry := table[x].entry;
    writes.access := true;
    writes.access_way := v;
    writes.access_value := table[x].access;
    undefine mshr[m].current;
    mshr[m].state := MSHR_REPLAY;

    -- Translate the lookup at the head of the MSHR on the installed line.
    -- With nothing else parked the MSHR closes and the way is not pinned.
    if mshr[m].count > 0 & mshr[m].parked[0].kind = OP_LOOKUP then
      d := table[x];
      apply(mshr[m].parked[0], d, changed);
      if changed then
        change_line(x, v, d);
        writes.word.entry := d.entry;
        writes.access_value := d.access;
      end;
      requester_busy := false;
      for i := 0 to PARKED - 2 do
        mshr[m].parked[i] := mshr[m].parked[i + 1];
      end;
      mshr[m].count := mshr[m].count - 1;
      undefine mshr[m].parked[mshr[m].count];
      if mshr[m].count = 0 then
        free_mshr(m);
      end;
    end;
    return;
  end;

  -- New lookups behind an open MSHR wait for its replays. Scans skip a
  -- line that is not cached.
  if op.kind != OP_SCAN & !op.replay & open_mshr(x) then
    for i: mshr_t do
      if mshr[i].state != MSHR_FREE & mshr[i].line = x then
        park(i, op);
      end;
    end;
    return;
  end;

  -- Apply a hit. Accessed bits are written in place, every other change
  -- joins the write queue as a whole line.
  if translate_stage.hit then
    v := translate_stage.way;
    d.entry := translate_stage.view[v].word.entry;
    d.access := translate_stage.view[v].access;
    apply(op, d, changed);
    if changed then
      change_line(x, v, d);
      writes.access := d.access != translate_stage.view[v].access;
      writes.line := d.entry != translate_stage.view[v].word.entry;
      if writes.access then
        writes.access_way := v;
        writes.access_value := d.access;
      end;
      if writes.line then
        writes.line_way := v;
        writes.word.tag := x;
        writes.word.entry := d.entry;
      end;
    end;
    retire(op);
    return;
  end;

  -- Allocate an MSHR on a miss
  if cached(x) then
    error "miss on a cached line";
  end;
  if op.kind = OP_SCAN then
    retire(op);
    return;
  end;
  if op.replay then
    error "replay missed after its fill";
  end;
  found := false;
  for i: mshr_t do
    if !found & mshr[i].state = MSHR_FREE then
      found := true;
      m := i;
    end;
  end;
  if !found then
    error "miss with no free MSHR";
  end;
  undefine mshr[m];
  mshr[m].line := x;
  mshr[m].count := 0;
  mshr[m].replaying := 0;
  park(m, op);
  issue_read(m);
end;

-- Replace each way by the translation stage's write of the same cycle, and in
-- tag compare first by the newest queued line and the change register
procedure forward(var view: views_t; writes: writes_t; compare: boolean);
begin
  if compare then
    for i := 0 to QUEUE - 1 do
      if i < queue_count then
        view[queue[i].way].valid := true;
        view[queue[i].way].word := queue[i].word;
      end;
    end;
    if pending.line then
      view[pending.line_way].valid := true;
      view[pending.line_way].word := pending.word;
    end;
    if pending.access then
      view[pending.access_way].access := pending.access_value;
    end;
  end;
  if writes.line then
    view[writes.line_way].valid := true;
    view[writes.line_way].word := writes.word;
  end;
  if writes.access then
    view[writes.access_way].access := writes.access_value;
  end;
end;

-- Forget what an op holds for an invalid way
procedure tidy(var view: views_t);
begin
  for w: way_t do
    if !view[w].valid then
      undefine view[w];
      view[w].valid := false;
    end;
  end;
end;

-- Forget the fields of a change register that writes nothing
procedure tidy_writes(var w: writes_t);
begin
  if !w.line then
    undefine w.line_way;
    undefine w.word;
  end;
  if !w.access then
    undefine w.access_way;
    undefine w.access_value;
  end;
end;

-- Advance one clock edge
procedure cycle(incoming: op_t; victim: way_t);
var
  writes: writes_t;
  valid: array [way_t] of boolean;
  view: views_t;
  ram_write: boolean;
  direct: boolean;
begin
  -- Sample the flops and the port before the edge
  for w: way_t do
    valid[w] := cache[w].valid;
  end;
  ram_write := head_written();

  -- Run the translation stage
  undefine writes;
  writes.line := false;
  writes.access := false;
  if translate_stage.op.valid then
    translate(writes);
  end;

  -- The port writes the queue head only in a cycle without a read
  if ram_write & read_stage.valid then
    error "tag and entry RAM read and written in one cycle";
  end;

  -- Select the way, and take the victim of a fill
  undefine translate_stage;
  translate_stage.op.valid := false;
  if select_stage.op.valid then
    view := select_stage.view;
    forward(view, writes, false);
    tidy(view);
    translate_stage.op := select_stage.op;
    translate_stage.view := view;
    translate_stage.hit := false;
    for w: way_t do
      if view[w].valid & view[w].word.tag = select_stage.op.line then
        translate_stage.hit := true;
        translate_stage.way := w;
      end;
    end;
    if select_stage.op.kind = OP_FILL then
      translate_stage.victim := victim;
    end;
  end;

  -- Tag compare with the valid flops and the forward
  undefine select_stage;
  select_stage.op.valid := false;
  if compare_stage.op.valid then
    view := compare_stage.view;
    for w: way_t do
      view[w].valid := valid[w];
    end;
    forward(view, writes, true);
    tidy(view);
    select_stage.op := compare_stage.op;
    select_stage.view := view;
  end;

  -- Read the RAMs as they are before the edge. The accessed bits that the
  -- change register writes in the same cycle replace the read of their way,
  -- because the accessed-bit RAM returns the old bits.
  undefine compare_stage;
  compare_stage.op.valid := false;
  if read_stage.valid then
    compare_stage.op := read_stage;
    for w: way_t do
      compare_stage.view[w].word := ram[w];
      compare_stage.view[w].access := accessed[w];
    end;
    if pending.access then
      compare_stage.view[pending.access_way].access := pending.access_value;
    end;
  end;

  -- Write the queue head, queue the registered line, write the registered
  -- accessed bit and register the new change
  direct := ram_write & queue_count = 0;
  if direct then
    ram[pending.line_way] := pending.word;
  elsif ram_write then
    ram[queue[0].way] := queue[0].word;
    for i := 0 to QUEUE - 2 do
      if i + 1 < queue_count then
        queue[i] := queue[i + 1];
      end;
    end;
    queue_count := queue_count - 1;
    undefine queue[queue_count];
  end;
  if pending.line & !direct then
    if queue_count = QUEUE then
      error "write queue overflow";
    end;
    queue[queue_count].way := pending.line_way;
    queue[queue_count].word := pending.word;
    queue_count := queue_count + 1;
  end;
  if pending.access then
    accessed[pending.access_way] := pending.access_value;
  end;
  pending := writes;
  tidy_writes(pending);

  read_stage := incoming;
end;

-- Start with the table in memory

startstate "table in memory, cache empty"
begin
  for w: way_t do
    undefine cache[w];
    cache[w].valid := false;
  end;
  undefine ram;
  for w: way_t do
    accessed[w] := false;
  end;
  undefine queue;
  queue_count := 0;
  undefine pending;
  pending.line := false;
  pending.access := false;
  clear_op(read_stage);
  undefine compare_stage;
  compare_stage.op.valid := false;
  undefine select_stage;
  select_stage.op.valid := false;
  undefine translate_stage;
  translate_stage.op.valid := false;
  for m: mshr_t do
    free_mshr(m);
  end;
  undefine buffer;
  buffer_count := 0;
  for x: line_t do
    table[x].entry.frame := VALUES - 1;
    table[x].entry.migrating := false;
    table[x].access := false;
    memory_current[x] := true;
  end;
  requester_busy := false;
  engine := ENGINE_IDLE;
  undefine engine_line;
end;

-- Grant one source per cycle, or nothing. A cycle without a grant can be a
-- write bubble or a cycle that no source takes, so the queued lines may wait
-- behind any number of lookups.

-- A fill picks its victim in way select. The way that a fill in the
-- translation stage takes in the same cycle counts as pinned.
function victim_allowed(v: way_t): boolean;
begin
  return !(is_fill(select_stage.op) &
           (pinned(v) |
            is_fill(translate_stage.op) & translate_stage.victim = v));
end;

ruleset v: way_t do
  rule "cycle with nothing granted"
    victim_allowed(v)
  ==>
  var
    op: op_t;
  begin
    clear_op(op);
    cycle(op, v);
  end;

  -- Host lookups and scanner clears share one source
  ruleset x: line_t; scan: boolean do
    rule "cycle granting a lookup or scan"
      victim_allowed(v) & !requester_busy
    ==>
    var
      op: op_t;
    begin
      clear_op(op);
      op.valid := true;
      op.kind := scan ? OP_SCAN : OP_LOOKUP;
      op.line := x;
      op.replay := false;
      requester_busy := true;
      cycle(op, v);
    end;
  end;

  ruleset x: line_t do
    rule "cycle granting an install"
      victim_allowed(v) & room() & engine = ENGINE_IDLE
    ==>
    var
      op: op_t;
    begin
      clear_op(op);
      op.valid := true;
      op.kind := OP_INSTALL;
      op.line := x;
      op.replay := false;
      engine := ENGINE_BUSY;
      engine_line := x;
      cycle(op, v);
    end;
  end;

  ruleset commit: boolean do
    rule "cycle granting a commit or abort"
      victim_allowed(v) & room() & engine = ENGINE_MIGRATING &
      (commit | ABORTS)
    ==>
    var
      op: op_t;
    begin
      clear_op(op);
      op.valid := true;
      op.kind := commit ? OP_COMMIT : OP_ABORT;
      op.line := engine_line;
      op.replay := false;
      engine := ENGINE_BUSY;
      cycle(op, v);
    end;
  end;

  ruleset m: mshr_t do
    -- Grant a fill only while the buffer has room for every fill's victim
    rule "cycle granting a fill"
      victim_allowed(v) & room() & mshr[m].state = MSHR_DATA &
      buffer_count + fills_in_flight() < BUFFERS
    ==>
    var
      op: op_t;
    begin
      clear_op(op);
      op.valid := true;
      op.kind := OP_FILL;
      op.line := mshr[m].line;
      op.replay := false;
      op.mshr := m;
      mshr[m].state := MSHR_FILL;
      cycle(op, v);
    end;

    rule "cycle granting a replay"
      victim_allowed(v) & mshr[m].state = MSHR_REPLAY &
      mshr[m].count > 0 &
      (!is_writer(mshr[m].parked[0]) | room())
    ==>
    var
      op: op_t;
    begin
      op := mshr[m].parked[0];
      for i := 0 to PARKED - 2 do
        mshr[m].parked[i] := mshr[m].parked[i + 1];
      end;
      mshr[m].count := mshr[m].count - 1;
      undefine mshr[m].parked[mshr[m].count];
      mshr[m].replaying := mshr[m].replaying + 1;
      cycle(op, v);
    end;
  end;
end;

-- Return table reads in any order

ruleset m: mshr_t do
  rule "table read data returned"
    mshr[m].state = MSHR_READ
  ==>
  begin
    mshr[m].current := memory_current[mshr[m].line];
    mshr[m].state := MSHR_DATA;
  end;
end;

-- Complete a write-back and issue the next one of its line
ruleset i: 0..BUFFERS-1 do
  rule "write-back response"
    i < buffer_count & buffer[i].issued
  ==>
  var
    x: line_t;
    issued: boolean;
  begin
    x := buffer[i].line;
    memory_current[x] := buffer[i].current;
    for j := 0 to BUFFERS - 2 do
      if j >= i & j + 1 < buffer_count then
        buffer[j] := buffer[j + 1];
      end;
    end;
    buffer_count := buffer_count - 1;
    undefine buffer[buffer_count];

    issued := false;
    for j := 0 to BUFFERS - 1 do
      if j < buffer_count & buffer[j].line = x & !issued then
        buffer[j].issued := true;
        issued := true;
      end;
    end;
  end;
end;

-- Check the cache, the RAMs and the table

-- Compare a way of the reference with its newest queued line or the RAM
function holds_cached(w: way_t): boolean;
var
  word: word_t;
  access: boolean;
begin
  word := ram[w];
  for i := 0 to QUEUE - 1 do
    if i < queue_count & queue[i].way = w then
      word := queue[i].word;
    end;
  end;
  if pending.line & pending.line_way = w then
    word := pending.word;
  end;
  access := accessed[w];
  if pending.access & pending.access_way = w then
    access := pending.access_value;
  end;
  return word.tag = cache[w].tag & word.entry = cache[w].data.entry &
         access = cache[w].data.access;
end;

invariant "cached lines match the table"
  forall w: way_t do
    !cache[w].valid | cache[w].data = table[cache[w].tag]
  endforall;

invariant "no line cached twice"
  forall v: way_t do forall w: way_t do
    v = w | !cache[v].valid | !cache[w].valid | cache[v].tag != cache[w].tag
  endforall endforall;

invariant "RAM, write queue and change register hold the cached set"
  forall w: way_t do
    !cache[w].valid | holds_cached(w)
  endforall;

invariant "one write-back of a table line in flight"
  forall i: 0..BUFFERS-1 do forall j: 0..BUFFERS-1 do
    i = j | i >= buffer_count | j >= buffer_count |
    !buffer[i].issued | !buffer[j].issued | buffer[i].line != buffer[j].line
  endforall endforall;

invariant "memory holds every line neither cached nor buffered"
  forall x: line_t do
    cached(x) | buffered(x) | memory_current[x]
  endforall;

-- Cover the colliding cases

cover "fill forwarded to a younger op on its line"
  is_fill(translate_stage.op) &
  select_stage.op.valid & select_stage.op.kind != OP_FILL &
  select_stage.op.line = translate_stage.op.line;

cover "commit forwarded to a younger lookup of its line"
  translate_stage.op.valid & translate_stage.op.kind = OP_COMMIT &
  select_stage.op.valid & select_stage.op.kind = OP_LOOKUP &
  select_stage.op.line = translate_stage.op.line;

cover "queued line forwarded in tag compare"
  compare_stage.op.valid & queue_count > 0;

cover "queue head written while an op is in way select"
  select_stage.op.valid & queue_count > 0 & !read_stage.valid;

cover "fills of one set in adjacent cycles"
  is_fill(translate_stage.op) & is_fill(select_stage.op);

cover "commit and fill of one set in adjacent cycles"
  translate_stage.op.valid & select_stage.op.valid &
  (translate_stage.op.kind = OP_COMMIT & select_stage.op.kind = OP_FILL |
   translate_stage.op.kind = OP_FILL & select_stage.op.kind = OP_COMMIT);

cover "registered line forwarded in tag compare"
  compare_stage.op.valid & pending.line;

cover "registered accessed bit meets a read of its way"
  read_stage.valid & pending.access;

cover "queued line waits for a read to leave the port"
  queue_count > 0 & read_stage.valid;

cover "table read served from the write-back buffer"
  exists m: mshr_t do
    mshr[m].state = MSHR_DATA & buffered(mshr[m].line)
  endexists;

cover "newer write-back of a line waits in the buffer"
  buffer_count = 2 & buffer[0].line = buffer[1].line;

cover "fill translates its lookup and closes its MSHR"
  is_fill(translate_stage.op) & mshr[translate_stage.op.mshr].count = 1 &
  mshr[translate_stage.op.mshr].parked[0].kind = OP_LOOKUP;

cover "fill translates its lookup ahead of another parked op"
  is_fill(translate_stage.op) & mshr[translate_stage.op.mshr].count = 2 &
  mshr[translate_stage.op.mshr].parked[0].kind = OP_LOOKUP;

cover "ops parked behind an MSHR after its fill"
  exists m: mshr_t do mshr[m].state = MSHR_REPLAY & mshr[m].count = 2 endexists;

cover "fill evicts a dirty line"
  is_fill(translate_stage.op) &
  forall w: way_t do cache[w].valid & cache[w].dirty endforall;

-- Check progress

liveness "every op completes and the write queue drains"
  !requester_busy & engine != ENGINE_BUSY & queue_count = 0 &
  !pending.line & !pending.access &
  forall m: mshr_t do mshr[m].state = MSHR_FREE endforall;
