-- Remap bank pipeline

-- One set of two ways, three table lines that all map to it, two MSHRs and a
-- two-entry write-back buffer. The rule "cycle" advances arbitration, RAM
-- read, way select and the translation stage together. Table reads and
-- write-backs complete between cycles, in any order.
const
  LINES: 3;
  WAYS: 2;
  MSHRS: 2;
  PARKED: 2;
  BUFFERS: 2;

type
  line_t: scalarset(LINES);
  way_t: scalarset(WAYS);
  mshr_t: scalarset(MSHRS);
  parked_t: 0..PARKED;
  buffer_t: 0..BUFFERS;

  -- One table line reduced to one entry
  content_t: record
    frame: 0..1;
    migrating: boolean;
    access: boolean;
  end;

  way_rec_t: record
    valid: boolean;
    tag: line_t;
    data: content_t;
    dirty: boolean;
  end;

  ways_t: array [way_t] of way_rec_t;

  op_kind_t: enum { OP_LOOKUP, OP_SCAN, OP_INSTALL, OP_COMMIT, OP_ABORT,
                    OP_FILL };

  op_t: record
    valid: boolean;
    kind: op_kind_t;
    line: line_t;
    replay: boolean;
    mshr: mshr_t;
  end;

  -- Way select holds both ways as read, with forwarding applied
  select_stage_t: record
    op: op_t;
    way: ways_t;
  end;

  translate_stage_t: record
    op: op_t;
    hit: boolean;
    way: way_t;
    data: content_t;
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
  ram: ways_t;
  read_stage: op_t;
  select_stage: select_stage_t;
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
  return exists w: way_t do ram[w].valid & ram[w].tag = x endexists;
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
  return ram[w].valid &
    exists m: mshr_t do
      mshr[m].state = MSHR_REPLAY & mshr[m].line = ram[w].tag
    endexists;
end;

function fills_in_flight(): 0..3;
var
  n: 0..3;
begin
  n := 0;
  if read_stage.valid & read_stage.kind = OP_FILL then
    n := n + 1;
  end;
  if select_stage.op.valid & select_stage.op.kind = OP_FILL then
    n := n + 1;
  end;
  if translate_stage.op.valid & translate_stage.op.kind = OP_FILL then
    n := n + 1;
  end;
  return n;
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

-- Record a line change and age every copy outside the cache
procedure change_line(x: line_t; w: way_t; d: content_t; var line: way_rec_t);
begin
  line := ram[w];
  line.data := d;
  line.dirty := true;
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
    if d.frame = 0 & !d.access then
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
    if d.migrating then
      engine := ENGINE_IDLE;
      undefine engine_line;
    else
      d.migrating := true;
      changed := true;
      engine := ENGINE_MIGRATING;
    end;
  case OP_COMMIT:
    if engine != ENGINE_BUSY then
      error "commit the engine does not expect";
    end;
    if !d.migrating then
      error "commit of an entry that is not migrating";
    end;
    d.frame := 1 - d.frame;
    d.migrating := false;
    changed := true;
    engine := ENGINE_IDLE;
    undefine engine_line;
  case OP_ABORT:
    if engine != ENGINE_BUSY then
      error "abort the engine does not expect";
    end;
    if !d.migrating then
      error "abort of an entry that is not migrating";
    end;
    d.migrating := false;
    changed := true;
    engine := ENGINE_IDLE;
    undefine engine_line;
  else
    error "unexpected op applied";
  end;
end;

-- Translate one op and report the way it writes, if any
procedure translate(victim: way_t; var write: boolean; var w: way_t;
                    var line: way_rec_t);
var
  op: op_t;
  x: line_t;
  d: content_t;
  changed: boolean;
  found: boolean;
  m: mshr_t;
begin
  write := false;
  op := translate_stage.op;
  x := op.line;

  -- Fill the victim way
  if op.kind = OP_FILL then
    m := op.mshr;
    if mshr[m].state != MSHR_FILL | mshr[m].line != x then
      error "fill for an MSHR that is not filling";
    end;
    if cached(x) then
      error "fill of a line already cached";
    end;
    if !mshr[m].current then
      error "table read returned data older than a write-back in flight";
    end;
    if ram[victim].valid & ram[victim].dirty then
      push_buffer(ram[victim].tag, ram[victim].data = table[ram[victim].tag]);
    end;
    line.valid := true;
    line.tag := x;
    line.data := table[x];
    line.dirty := false;
    w := victim;
    write := true;
    undefine mshr[m].current;
    mshr[m].state := MSHR_REPLAY;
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

  -- Apply a hit
  if translate_stage.hit then
    if !ram[translate_stage.way].valid | ram[translate_stage.way].tag != x then
      error "hit on a way that no longer holds the line";
    end;
    if translate_stage.data != table[x] then
      error "translation used a stale entry";
    end;
    d := translate_stage.data;
    apply(op, d, changed);
    if changed then
      w := translate_stage.way;
      write := true;
      change_line(x, w, d, line);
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

-- Select the way from a copy of both ways
procedure select(var stage: translate_stage_t; ways: ways_t);
begin
  stage.hit := false;
  for w: way_t do
    if ways[w].valid & ways[w].tag = stage.op.line then
      stage.hit := true;
      stage.way := w;
      stage.data := ways[w].data;
    end;
  end;
end;

-- Advance one clock edge
procedure cycle(incoming: op_t; victim: way_t);
var
  write: boolean;
  w: way_t;
  line: way_rec_t;
  ways: ways_t;
begin
  -- Run the translation stage
  write := false;
  if translate_stage.op.valid then
    translate(victim, write, w, line);
  end;

  -- Redo way select with the change forwarded
  undefine translate_stage;
  translate_stage.op.valid := false;
  if select_stage.op.valid then
    ways := select_stage.way;
    if write then
      ways[w] := line;
    end;
    translate_stage.op := select_stage.op;
    select(translate_stage, ways);
  end;

  -- Read the old RAM line, then take the forward
  undefine select_stage;
  select_stage.op.valid := false;
  if read_stage.valid then
    select_stage.op := read_stage;
    select_stage.way := ram;
    if write then
      select_stage.way[w] := line;
    end;
  end;

  -- Write the RAM and accept the granted op
  if write then
    ram[w] := line;
  end;
  read_stage := incoming;
end;

-- Start with the table in memory

startstate "table in memory, cache empty"
begin
  for w: way_t do
    undefine ram[w];
    ram[w].valid := false;
  end;
  clear_op(read_stage);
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
    table[x].frame := 1;
    table[x].migrating := false;
    table[x].access := false;
    memory_current[x] := true;
  end;
  requester_busy := false;
  engine := ENGINE_IDLE;
  undefine engine_line;
end;

-- Grant one source per cycle

function victim_allowed(v: way_t): boolean;
begin
  return !(translate_stage.op.valid & translate_stage.op.kind = OP_FILL &
           pinned(v));
end;

ruleset v: way_t do
  rule "cycle with a bubble"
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
      victim_allowed(v) & engine = ENGINE_IDLE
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
      victim_allowed(v) & engine = ENGINE_MIGRATING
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
      victim_allowed(v) & mshr[m].state = MSHR_DATA &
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
      victim_allowed(v) & mshr[m].state = MSHR_REPLAY & mshr[m].count > 0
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

-- Check the cache against the table

invariant "cached lines match the table"
  forall w: way_t do
    !ram[w].valid | ram[w].data = table[ram[w].tag]
  endforall;

invariant "no line cached twice"
  forall v: way_t do forall w: way_t do
    v = w | !ram[v].valid | !ram[w].valid | ram[v].tag != ram[w].tag
  endforall endforall;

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
  translate_stage.op.valid & translate_stage.op.kind = OP_FILL &
  select_stage.op.valid & select_stage.op.kind != OP_FILL &
  select_stage.op.line = translate_stage.op.line;

cover "commit forwarded to a younger lookup of its line"
  translate_stage.op.valid & translate_stage.op.kind = OP_COMMIT &
  select_stage.op.valid & select_stage.op.kind = OP_LOOKUP &
  select_stage.op.line = translate_stage.op.line;

cover "table read served from the write-back buffer"
  exists m: mshr_t do
    mshr[m].state = MSHR_DATA & buffered(mshr[m].line)
  endexists;

cover "newer write-back of a line waits in the buffer"
  buffer_count = 2 & buffer[0].line = buffer[1].line;

cover "ops parked behind an MSHR after its fill"
  exists m: mshr_t do mshr[m].state = MSHR_REPLAY & mshr[m].count = 2 endexists;

cover "fill evicts a dirty line"
  translate_stage.op.valid & translate_stage.op.kind = OP_FILL &
  forall w: way_t do ram[w].valid & ram[w].dirty endforall;

-- Check progress

liveness "every op completes"
  !requester_busy & engine != ENGINE_BUSY &
  forall m: mshr_t do mshr[m].state = MSHR_FREE endforall;
