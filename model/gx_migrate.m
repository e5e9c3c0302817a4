-- Page migration protocol

-- One host and one remap bank. Frame 0 is near (channel 0), frames 1 and 2
-- are far (channel 1), and the compressed runs add frame 3, a compressed frame
-- on the far channel. Every translation-stage operation is one atomic rule.
const
  -- Migration kinds the run may start
  KIND_PLAIN: 0;
  KIND_COMPRESS: 1;
  KIND_EXPAND: 2;
  KIND: KIND_PLAIN;

  PAGES: (KIND = KIND_PLAIN ? 2 : 1);
  LINES: 2;
  NEAR_FRAMES: 1;
  FAR_FRAMES: (KIND = KIND_PLAIN ? 2 : 1);
  COMPRESSED_FRAMES: (KIND = KIND_PLAIN ? 0 : 1);
  FRAMES: NEAR_FRAMES + FAR_FRAMES + COMPRESSED_FRAMES;
  SLOTS: 1;
  TAGS: 2;
  CREDITS: 3;
  EPOCHS: (KIND = KIND_PLAIN ? 4 : 2);
  VALUES: (KIND = KIND_PLAIN ? 3 : 2);
  RETURN_LIMIT: 2;
  ATTEMPTS: 2;
  RESTART_ABORTS: true;

type
  page_t: 0..PAGES-1;
  line_t: 0..LINES-1;
  frame_t: 0..FRAMES-1;
  channel_t: 0..1;
  slot_t: scalarset(SLOTS);
  tag_t: scalarset(TAGS);
  half_t: 0..1;
  age_t: 0..EPOCHS-1;
  value_t: 0..VALUES-1;
  credit_t: 0..CREDITS;
  position_t: 0..CREDITS-1;
  count_t: 0..2*TAGS;
  deferred_t: 0..FRAMES;
  attempt_t: 0..ATTEMPTS-1;
  return_t: 0..RETURN_LIMIT;

  -- Table entry
  entry_t: record
    frame: frame_t;
    migrating: boolean;
  end;

  -- Host request halves (half 0 is the whole access or the source half)
  half_status_t: enum { HALF_NONE, HALF_QUEUED, HALF_OUTSTANDING };
  half_rec_t: record
    status: half_status_t;
    frame: frame_t;
    held: boolean;
    age: age_t;
  end;

  host_rec_t: record
    busy: boolean;
    write: boolean;
    page: page_t;
    line: line_t;
    value: value_t;
    slot: slot_t;
    half: array [half_t] of half_rec_t;

    -- Write parked on a compressed page, and its replay after an install
    parked: boolean;
    replay: boolean;
  end;

  -- Translated sub-queue of one channel
  queue_entry_t: record
    token: boolean;
    tag: tag_t;
    half: half_t;
    slot: slot_t;
    line: line_t;
    attempt: attempt_t;
  end;

  queue_t: record
    count: credit_t;
    entry: array [position_t] of queue_entry_t;
  end;

  -- Migration slot
  slot_state_t: enum { SLOT_FREE, SLOT_INSTALL, SLOT_ACTIVE, SLOT_DRAIN };
  line_state_t: enum { NOT_COPIED, COPYING, COPIED };
  copy_phase_t: enum { COPY_IDLE, TOKEN_BANK, TOKEN_QUEUED, READ_WAIT,
                       READ_OUT, WRITE_OUT };

  slot_rec_t: record
    state: slot_state_t;
    page: page_t;
    source: frame_t;
    destination: frame_t;
    aborted: boolean;
    held: count_t;
    line: array [line_t] of line_state_t;
    phase: array [line_t] of copy_phase_t;
    data: array [line_t] of value_t;

    -- Compressed destination
    compress: boolean;
    attempt: attempt_t;
    ending: boolean;
    returns: return_t;
    frameless: boolean;
    commit_sent: boolean;
    token_attempt: array [line_t] of attempt_t;
    return_pending: array [line_t] of boolean;

    -- Compressed source
    expand: boolean;
    bound: boolean;
    bank_token: array [line_t] of boolean;
    retried: array [line_t] of boolean;
    lost: array [line_t] of boolean;
  end;

  deferred_queue_t: record
    count: deferred_t;
    frame: array [0..FRAMES-1] of frame_t;
    age: array [0..FRAMES-1] of age_t;
  end;

var
  table: array [page_t] of entry_t;
  shadow: array [page_t] of array [line_t] of value_t;
  memory: array [frame_t] of array [line_t] of value_t;
  host: array [tag_t] of host_rec_t;
  queue: array [channel_t] of queue_t;
  credits: credit_t;
  slot: array [slot_t] of slot_rec_t;
  free: array [frame_t] of boolean;
  deferred: deferred_queue_t;
  inflight: array [age_t] of count_t;
  asked: array [page_t] of boolean;

-- Queue and slot helpers

function channel(f: frame_t): channel_t;
begin
  if f < NEAR_FRAMES then
    return 0;
  else
    return 1;
  end;
end;

function compressed(f: frame_t): boolean;
begin
  return f >= NEAR_FRAMES + FAR_FRAMES;
end;

-- Only one host line carries data. The protocol treats every page and line
-- alike, so a fault on any line has a twin on the tracked one.
function next_value(p: page_t; l: line_t): value_t;
begin
  if p = 0 & l = 0 then
    return (shadow[p][l] + 1) % VALUES;
  else
    return 0;
  end;
end;

procedure push(c: channel_t; e: queue_entry_t);
begin
  if queue[c].count = CREDITS then
    error "sub-queue overflow";
  end;
  queue[c].entry[queue[c].count] := e;
  queue[c].count := queue[c].count + 1;
end;

-- Remove the head and return its entry credit
procedure pop(c: channel_t);
begin
  for i := 0 to CREDITS - 2 do
    if i + 1 < queue[c].count then
      queue[c].entry[i] := queue[c].entry[i + 1];
    end;
  end;
  queue[c].count := queue[c].count - 1;
  undefine queue[c].entry[queue[c].count];
  credits := credits + 1;
end;

procedure release_slot(s: slot_t);
begin
  undefine slot[s];
  slot[s].state := SLOT_FREE;
end;

procedure resolve_held(s: slot_t);
begin
  if slot[s].state = SLOT_FREE | slot[s].held = 0 then
    error "held half names a slot that does not expect it";
  end;
  slot[s].held := slot[s].held - 1;
  if slot[s].state = SLOT_DRAIN & slot[s].held = 0 then
    release_slot(s);
  end;
end;

procedure append_half(t: tag_t; k: half_t; f: frame_t; held: boolean);
var
  e: queue_entry_t;
begin
  host[t].half[k].status := HALF_QUEUED;
  host[t].half[k].frame := f;
  host[t].half[k].held := held;
  host[t].half[k].age := 0;
  inflight[0] := inflight[0] + 1;
  undefine e;
  e.token := false;
  e.tag := t;
  e.half := k;
  push(channel(f), e);
end;

procedure forget_slot(t: tag_t);
begin
  if !(host[t].half[0].status = HALF_QUEUED & host[t].half[0].held) &
     !(host[t].half[1].status = HALF_QUEUED & host[t].half[1].held) then
    undefine host[t].slot;
  end;
end;

procedure clear_host(t: tag_t);
begin
  undefine host[t];
  host[t].busy := false;
  host[t].half[0].status := HALF_NONE;
  host[t].half[1].status := HALF_NONE;
end;

procedure accept_request(t: tag_t; p: page_t; l: line_t; w: boolean;
                         parked: boolean);
begin
  host[t].busy := true;
  host[t].write := w;
  host[t].page := p;
  host[t].line := l;
  host[t].parked := parked;
  host[t].replay := false;
end;

procedure finish_half(t: tag_t; k: half_t);
begin
  inflight[host[t].half[k].age] := inflight[host[t].half[k].age] - 1;
  undefine host[t].half[k];
  host[t].half[k].status := HALF_NONE;

  -- Send the response once every half is done
  if host[t].half[0].status = HALF_NONE & host[t].half[1].status = HALF_NONE then
    clear_host(t);
  end;
end;

-- Resolve a held half at the head of its sub-queue
procedure release_hold(t: tag_t; k: half_t);
begin
  host[t].half[k].held := false;
  resolve_held(host[t].slot);
  forget_slot(t);
end;

-- Drop copy reads not yet issued
procedure cancel_read_waits(s: slot_t);
begin
  for l: line_t do
    if slot[s].phase[l] = READ_WAIT then
      slot[s].phase[l] := COPY_IDLE;
    end;
  end;
end;

procedure abort_slot(s: slot_t);
begin
  slot[s].aborted := true;
  cancel_read_waits(s);
end;

procedure defer(f: frame_t);
begin
  deferred.frame[deferred.count] := f;
  deferred.age[deferred.count] := 0;
  deferred.count := deferred.count + 1;
end;

procedure push_token(s: slot_t; l: line_t);
var
  e: queue_entry_t;
begin
  undefine e;
  e.token := true;
  e.slot := s;
  e.line := l;
  e.attempt := slot[s].attempt;
  push(channel(slot[s].source), e);
end;

procedure start_copy(s: slot_t; l: line_t);
begin
  if slot[s].phase[l] != COPY_IDLE then
    error "copy started while another copy of the line is in flight";
  end;
  slot[s].line[l] := COPYING;
  slot[s].phase[l] := TOKEN_QUEUED;
  push_token(s, l);
end;

-- A compressed source keeps the engine's token apart from the copy, which a
-- write may start while the token is still in the bank
function token_in_bank(s: slot_t; l: line_t): boolean;
begin
  if slot[s].expand then
    return slot[s].bank_token[l];
  else
    return slot[s].phase[l] = TOKEN_BANK;
  end;
end;

-- Reset the line states for a new attempt
procedure start_attempt(s: slot_t);
begin
  slot[s].ending := false;
  slot[s].returns := 0;
  slot[s].frameless := false;
  for l: line_t do
    slot[s].line[l] := NOT_COPIED;
    slot[s].return_pending[l] := false;
  end;
end;

-- A running migration of page p out of its compressed frame
function compressed_source(s: slot_t; p: page_t): boolean;
begin
  return slot[s].state = SLOT_ACTIVE & slot[s].page = p & slot[s].expand &
    !slot[s].aborted;
end;

-- After a request has reached its destination, a compressed source keeps
-- the destination and retries a failed copy instead of aborting
function keeps_destination(s: slot_t): boolean;
begin
  return slot[s].expand & slot[s].bound & !slot[s].aborted;
end;

-- End a compressing attempt. Its tokens and copies drain before the restart.
procedure end_attempt(s: slot_t);
begin
  slot[s].ending := true;
  slot[s].attempt := (slot[s].attempt + 1) % ATTEMPTS;
  cancel_read_waits(s);
end;

procedure return_line(s: slot_t; l: line_t);
begin
  cover "compressing line returned to NOT_COPIED" true;
  slot[s].line[l] := NOT_COPIED;
  slot[s].returns := slot[s].returns + 1;
  if slot[s].returns = RETURN_LIMIT then
    cover "compressing attempt ends at the return limit" true;
    end_attempt(s);
  end;
end;

-- Retry a failed copy of a compressed source once, then write a zero line
procedure copy_failed(s: slot_t; l: line_t);
begin
  if !slot[s].retried[l] then
    cover "compressed source copy retried after an error" true;
    slot[s].retried[l] := true;
    slot[s].phase[l] := READ_WAIT;
  else
    cover "compressed source line lost" true;
    slot[s].lost[l] := true;
    slot[s].data[l] := 0;
    slot[s].phase[l] := WRITE_OUT;
    shadow[slot[s].page][l] := 0;
  end;
end;

procedure copy_error(s: slot_t; l: line_t);
begin
  if keeps_destination(s) then
    copy_failed(s, l);
  else
    slot[s].phase[l] := COPY_IDLE;
    if !slot[s].ending then
      abort_slot(s);
    end;
  end;
end;

-- Leave a line whose copy write failed unknown
procedure discard_copy_write(s: slot_t; l: line_t);
begin
  undefine memory[slot[s].destination][l];
  undefine slot[s].data[l];
end;

procedure drain_slot(s: slot_t);
begin
  slot[s].state := SLOT_DRAIN;
  if slot[s].held = 0 then
    release_slot(s);
  end;
end;

procedure commit_slot(s: slot_t);
begin
  alias entry: table[slot[s].page] do
    if !entry.migrating | entry.frame != slot[s].source then
      error "commit for an entry that is not migrating";
    end;
    entry.frame := slot[s].destination;
    entry.migrating := false;
  end;
  defer(slot[s].source);
  drain_slot(s);
end;

function write_outstanding(f: frame_t; l: line_t): boolean;
begin
  return exists t: tag_t do exists k: half_t do
    host[t].half[k].status = HALF_OUTSTANDING & host[t].write &
    host[t].half[k].frame = f & host[t].line = l
  endexists endexists;
end;

-- Block behind an older access to the frame line unless both read
function hazard(t: tag_t; k: half_t): boolean;
begin
  return exists u: tag_t do exists j: half_t do
    host[u].half[j].status = HALF_OUTSTANDING &
    host[u].half[j].frame = host[t].half[k].frame &
    host[u].line = host[t].line &
    (host[u].write | host[t].write)
  endexists endexists;
end;

function head_tag(c: channel_t): tag_t;
begin
  return queue[c].entry[0].tag;
end;

function head_half(c: channel_t): half_t;
begin
  return queue[c].entry[0].half;
end;

function head_is_host(c: channel_t): boolean;
begin
  return queue[c].count > 0 & !queue[c].entry[0].token;
end;

-- Release a held half once copied, or a source half on abort. A held
-- request of a lost line is answered with an error instead.
function held_released(t: tag_t; k: half_t): boolean;
begin
  if !host[t].half[k].held then
    return true;
  end;
  if slot[host[t].slot].aborted then
    return k = 0;
  end;
  if slot[host[t].slot].lost[host[t].line] then
    return false;
  end;
  return slot[host[t].slot].line[host[t].line] = COPIED;
end;

-- A compressed frame takes host writes only through a migration out of it
function writable(p: page_t): boolean;
begin
  return !compressed(table[p].frame) |
    exists s: slot_t do compressed_source(s, p) endexists;
end;

-- The compressed runs hold one page, near for a compressing demotion and
-- compressed for a compressed source
function start_frame(p: page_t): frame_t;
begin
  if KIND = KIND_PLAIN then
    return p + NEAR_FRAMES;
  elsif KIND = KIND_COMPRESS then
    return 0;
  else
    return FRAMES - 1;
  end;
end;

-- Initialize the table

startstate "table initialized"
begin
  for p: page_t do
    table[p].frame := start_frame(p);
    table[p].migrating := false;
    asked[p] := false;
    for l: line_t do
      shadow[p][l] := 0;
    end;
  end;

  for f: frame_t do
    free[f] := !exists p: page_t do table[p].frame = f endexists;
    for l: line_t do
      if free[f] then
        undefine memory[f][l];
      else
        memory[f][l] := 0;
      end;
    end;
  end;

  for t: tag_t do
    clear_host(t);
  end;

  for c: channel_t do
    undefine queue[c];
    queue[c].count := 0;
  end;
  credits := CREDITS;

  for s: slot_t do
    release_slot(s);
  end;

  undefine deferred;
  deferred.count := 0;
  for a: age_t do
    inflight[a] := 0;
  end;
end;

-- Translate host requests

procedure hold_request(t: tag_t; s: slot_t; halves: count_t);
begin
  host[t].slot := s;
  slot[s].held := slot[s].held + halves;
end;

-- Queue a request at the destination of a compressed source, held while
-- its line copies
procedure send_to_destination(t: tag_t; s: slot_t; l: line_t);
var
  held: boolean;
begin
  held := slot[s].line[l] = COPYING;
  if held then
    hold_request(t, s, 1);
  end;
  slot[s].bound := true;
  append_half(t, 0, slot[s].destination, held);
end;

procedure translate(t: tag_t; p: page_t; l: line_t; w: boolean);
var
  hit: boolean;
  s: slot_t;
  held: boolean;
begin
  hit := false;
  for i: slot_t do
    if slot[i].state = SLOT_ACTIVE & slot[i].page = p then
      if hit then
        error "two slots in the lookup table for one page";
      end;
      hit := true;
      s := i;
    end;
  end;

  accept_request(t, p, l, w, false);

  -- Serve a compressed source's line at the destination once it copies
  if !w & hit & slot[s].expand & !slot[s].aborted &
     slot[s].line[l] != NOT_COPIED then
    credits := credits - 1;
    send_to_destination(t, s, l);

  -- Send a read to the mapped frame
  elsif !w then
    credits := credits - 1;
    append_half(t, 0, table[p].frame, false);

  -- Hold a write to a compressed source at the destination. A write to a
  -- line not yet copied starts its copy with its second credit.
  elsif hit & slot[s].expand then
    -- Count no write that a lost line answers with an error
    if !(slot[s].lost[l] & slot[s].line[l] = COPYING) then
      shadow[p][l] := next_value(p, l);
    end;
    if slot[s].line[l] = NOT_COPIED then
      cover "compressed source write starts its line's copy" true;
      credits := credits - 2;
      start_copy(s, l);
    else
      credits := credits - 1;
    end;
    send_to_destination(t, s, l);

  -- Send a write to a compressing page to the source only. A copied line
  -- returns to NOT_COPIED, and a copying one when its copy ends.
  elsif hit & slot[s].compress then
    credits := credits - 1;
    shadow[p][l] := next_value(p, l);
    if !slot[s].aborted & !slot[s].ending then
      if slot[s].line[l] = COPIED then
        return_line(s, l);
      elsif slot[s].line[l] = COPYING then
        cover "compressing write to a copying line" true;
        slot[s].return_pending[l] := true;
      end;
    end;
    append_half(t, 0, table[p].frame, false);

  -- Split a write while its line copies or is copied
  elsif hit & slot[s].line[l] != NOT_COPIED then
    credits := credits - 2;
    shadow[p][l] := next_value(p, l);
    held := slot[s].line[l] = COPYING;
    if held then
      hold_request(t, s, 2);
    end;
    append_half(t, 0, slot[s].source, held);
    append_half(t, 1, slot[s].destination, held);

  else
    credits := credits - 1;
    shadow[p][l] := next_value(p, l);
    append_half(t, 0, table[p].frame, false);
  end;

  host[t].value := shadow[p][l];
end;

function parked_write(): boolean;
begin
  return exists u: tag_t do host[u].busy & host[u].parked endexists;
end;

-- Every later request of the host waits behind a parked write
ruleset t: tag_t; p: page_t; l: line_t; w: boolean do
  rule "host request translated"
    !host[t].busy & credits >= (w ? 2 : 1) & (!w | writable(p)) &
    !parked_write()
  ==>
  begin
    translate(t, p, l, w);
  end;
end;

-- Park writes to a compressed page

function install_requested(p: page_t): boolean;
begin
  return exists s: slot_t do
    slot[s].state = SLOT_INSTALL & slot[s].page = p
  endexists;
end;

-- Ask for an expansion unless a migration of the page is already requested
procedure ask_expansion(p: page_t);
begin
  if !install_requested(p) & !asked[p] then
    asked[p] := true;
  end;
end;

ruleset t: tag_t; p: page_t; l: line_t do
  rule "write to a compressed page parked"
    KIND = KIND_EXPAND & !host[t].busy & !writable(p) & !parked_write()
  ==>
  begin
    accept_request(t, p, l, true, true);
    ask_expansion(p);
  end;
end;

ruleset t: tag_t do
  rule "parked write replayed"
    host[t].busy & host[t].parked & host[t].replay &
    writable(host[t].page) & credits >= 2
  ==>
  begin
    translate(t, host[t].page, host[t].line, true);
  end;

  -- The migration aborted before the write replayed
  rule "replayed write parked again"
    host[t].busy & host[t].parked & host[t].replay & !writable(host[t].page)
  ==>
  begin
    cover "compressed source replayed write parks again" true;
    host[t].replay := false;
    ask_expansion(host[t].page);
  end;

  rule "parked write answered with a capacity error"
    host[t].busy & host[t].parked & !host[t].replay & asked[host[t].page]
  ==>
  begin
    cover "compressed source parked write answered with a capacity error" true;
    asked[host[t].page] := false;
    clear_host(t);
  end;
end;

-- Request and install a migration

function far_frame(f: frame_t): boolean;
begin
  return channel(f) = 1 & !compressed(f);
end;

function claiming(s: slot_t): boolean;
begin
  return (slot[s].state = SLOT_INSTALL |
          (slot[s].state = SLOT_ACTIVE & !slot[s].aborted)) &
    slot[s].frameless;
end;

-- Far frames in the deferred-free queue that no claim holds
function coming_far_frames(): deferred_t;
var
  n: deferred_t;
begin
  n := 0;
  for i := 0 to FRAMES - 1 do
    if i < deferred.count then
      if far_frame(deferred.frame[i]) then
        n := n + 1;
      end;
    end;
  end;
  for s: slot_t do
    if claiming(s) then
      n := n - 1;
    end;
  end;
  return n;
end;

function free_far_frame(): boolean;
begin
  return exists f: frame_t do free[f] & far_frame(f) endexists;
end;

-- Take the expansion request of a parked write
procedure request_migration(s: slot_t; p: page_t; frameless: boolean);
begin
  slot[s].state := SLOT_INSTALL;
  slot[s].page := p;
  slot[s].frameless := frameless;
  asked[p] := false;
end;

ruleset s: slot_t; p: page_t; f: frame_t do
  rule "migration requested"
    slot[s].state = SLOT_FREE & free[f] &
    compressed(f) = (KIND = KIND_COMPRESS)
  ==>
  begin
    free[f] := false;
    slot[s].destination := f;
    request_migration(s, p, false);
  end;
end;

-- An expansion to far that finds no free far frame claims a coming one and
-- waits for it before its install
ruleset s: slot_t; p: page_t do
  rule "expansion claims a coming far frame"
    KIND = KIND_EXPAND & slot[s].state = SLOT_FREE &
    coming_far_frames() > 0 & !free_far_frame()
  ==>
  begin
    cover "compressed source expansion claims a coming far frame" true;
    request_migration(s, p, true);
  end;
end;

-- A write that waited for this install asks for its own expansion
procedure refuse_install(s: slot_t);
var
  p: page_t;
begin
  p := slot[s].page;
  if !slot[s].frameless then
    free[slot[s].destination] := true;
  end;
  release_slot(s);
  for t: tag_t do
    if host[t].busy & host[t].parked & !host[t].replay & host[t].page = p then
      cover "compressed source write asks again after a migration ends without an install" true;
      ask_expansion(p);
    end;
  end;
end;

ruleset s: slot_t do
  rule "install op translated"
    slot[s].state = SLOT_INSTALL & !slot[s].frameless
  ==>
  begin
    alias entry: table[slot[s].page] do
      -- Refuse a page already in the tier or migrating. An expansion stays
      -- on the far channel.
      if entry.migrating |
         (compressed(entry.frame) ? compressed(slot[s].destination)
                                  : channel(entry.frame) =
                                    channel(slot[s].destination)) |
         (KIND = KIND_EXPAND & !compressed(entry.frame)) then
        refuse_install(s);
      else
        entry.migrating := true;
        slot[s].source := entry.frame;
        slot[s].state := SLOT_ACTIVE;
        slot[s].aborted := false;
        slot[s].held := 0;
        slot[s].compress := compressed(slot[s].destination);
        slot[s].attempt := 0;
        slot[s].commit_sent := false;
        slot[s].expand := compressed(slot[s].source);
        slot[s].bound := false;
        start_attempt(s);
        for l: line_t do
          slot[s].phase[l] := COPY_IDLE;
          slot[s].token_attempt[l] := 0;
          slot[s].bank_token[l] := false;
          slot[s].retried[l] := false;
          slot[s].lost[l] := false;
        end;

        -- Replay a write parked on the page
        for t: tag_t do
          if host[t].busy & host[t].parked & host[t].page = slot[s].page then
            host[t].replay := true;
          end;
        end;
      end;
    end;
  end;

  -- A requested migration out of a compressed frame can end without an
  -- install, refused or kept from starting by the fatal status
  rule "install op refused"
    KIND = KIND_EXPAND & slot[s].state = SLOT_INSTALL
  ==>
  begin
    refuse_install(s);
  end;
end;

-- Send copy tokens

ruleset s: slot_t; l: line_t do
  rule "copy token sent"
    slot[s].state = SLOT_ACTIVE & !slot[s].aborted &
    slot[s].line[l] = NOT_COPIED & !token_in_bank(s, l) & credits > 0 &
    (slot[s].expand | (!slot[s].ending & slot[s].phase[l] = COPY_IDLE))
  ==>
  begin
    credits := credits - 1;
    if slot[s].expand then
      slot[s].bank_token[l] := true;
    else
      slot[s].phase[l] := TOKEN_BANK;
      slot[s].token_attempt[l] := slot[s].attempt;
    end;
  end;

  -- Drop a token that reaches translation after an abort, after its
  -- attempt ended, or after a write started the copy of its compressed
  -- source line. The engine takes a dropped token as done.
  rule "copy token translated"
    slot[s].state = SLOT_ACTIVE & token_in_bank(s, l)
  ==>
  var
    current: boolean;
  begin
    -- Take the token out of the bank
    if slot[s].expand then
      current := slot[s].line[l] = NOT_COPIED;
      slot[s].bank_token[l] := false;
    else
      current := slot[s].token_attempt[l] = slot[s].attempt;
      slot[s].token_attempt[l] := 0;
      slot[s].phase[l] := COPY_IDLE;
    end;

    if slot[s].aborted then
      credits := credits + 1;
    elsif !current then
      if slot[s].expand then
        cover "compressed source token dropped, its line not NOT_COPIED" true;
      else
        cover "compressing token of an old attempt dropped at translation" true;
      end;
      credits := credits + 1;
    else
      start_copy(s, l);
    end;
  end;
end;

-- Serve sub-queue heads

procedure pop_host_half(c: channel_t; var t: tag_t; var k: half_t);
begin
  t := head_tag(c);
  k := head_half(c);
  pop(c);
end;

-- Pop a held half and answer it without a memory access
procedure drop_held_head(c: channel_t);
var
  t: tag_t;
  k: half_t;
begin
  pop_host_half(c, t, k);
  release_hold(t, k);
  finish_half(t, k);
end;

ruleset c: channel_t do
  rule "copy token leaves sub-queue"
    queue[c].count > 0 & queue[c].entry[0].token
  ==>
  var
    s: slot_t;
    l: line_t;
    a: attempt_t;
  begin
    s := queue[c].entry[0].slot;
    l := queue[c].entry[0].line;
    a := queue[c].entry[0].attempt;
    pop(c);
    if slot[s].state = SLOT_FREE | slot[s].state = SLOT_INSTALL then
      error "copy token for a slot that is not migrating";
    elsif slot[s].aborted then
      if slot[s].state = SLOT_ACTIVE then
        slot[s].phase[l] := COPY_IDLE;
      end;
    elsif slot[s].state = SLOT_ACTIVE & a != slot[s].attempt then
      cover "compressing token of an old attempt dropped at its head" true;
      if slot[s].phase[l] != TOKEN_QUEUED then
        error "old token the slot does not expect";
      end;
      slot[s].phase[l] := COPY_IDLE;
    elsif slot[s].state != SLOT_ACTIVE | slot[s].phase[l] != TOKEN_QUEUED then
      error "copy token the slot does not expect";
    else
      slot[s].phase[l] := READ_WAIT;
    end;
  end;

  rule "host access issued"
    head_is_host(c) &
    held_released(head_tag(c), head_half(c)) &
    !hazard(head_tag(c), head_half(c))
  ==>
  var
    t: tag_t;
    k: half_t;
  begin
    pop_host_half(c, t, k);
    if host[t].half[k].status != HALF_QUEUED then
      error "queued half in an unexpected state";
    end;
    if host[t].half[k].held then
      release_hold(t, k);
    end;
    host[t].half[k].status := HALF_OUTSTANDING;
  end;

  -- Answer at once, before the zero line is written
  rule "held request of a lost line answered with an error"
    head_is_host(c) &
    host[head_tag(c)].half[head_half(c)].held &
    !slot[host[head_tag(c)].slot].aborted &
    slot[host[head_tag(c)].slot].lost[host[head_tag(c)].line]
  ==>
  begin
    cover "compressed source held request of a lost line answered with an error" true;
    drop_held_head(c);
  end;

  rule "held destination half dropped"
    head_is_host(c) & head_half(c) = 1 &
    host[head_tag(c)].half[1].held & slot[host[head_tag(c)].slot].aborted
  ==>
  begin
    drop_held_head(c);
  end;
end;

-- Copy lines

ruleset s: slot_t; l: line_t do
  rule "copy read issued"
    slot[s].state = SLOT_ACTIVE & slot[s].phase[l] = READ_WAIT &
    !write_outstanding(slot[s].source, l)
  ==>
  begin
    slot[s].phase[l] := READ_OUT;
  end;

  -- Discard the data of an aborted slot or an ended attempt. For a
  -- compressed destination this is the case where the line fits.
  rule "copy read data returned"
    slot[s].state = SLOT_ACTIVE & slot[s].phase[l] = READ_OUT
  ==>
  begin
    if slot[s].aborted | slot[s].ending then
      slot[s].phase[l] := COPY_IDLE;
    else
      if isundefined(memory[slot[s].source][l]) then
        error "copy read a freed frame";
      end;
      slot[s].data[l] := memory[slot[s].source][l];
      slot[s].phase[l] := WRITE_OUT;
    end;
  end;

  rule "line does not fit"
    slot[s].state = SLOT_ACTIVE & slot[s].phase[l] = READ_OUT &
    slot[s].compress & !slot[s].aborted & !slot[s].ending
  ==>
  begin
    cover "compressing attempt ends on a line that does not fit" true;
    slot[s].phase[l] := COPY_IDLE;
    end_attempt(s);
  end;
end;

-- Take the end of the attempt first when a copy error of another line
-- reaches the engine in the same cycle. The error is then one of the ended
-- attempt and is discarded.
ruleset s: slot_t; l: line_t; m: line_t do
  rule "copy error in the cycle that ends the attempt"
    l != m & slot[s].state = SLOT_ACTIVE & slot[s].compress &
    !slot[s].aborted & !slot[s].ending & slot[s].phase[m] = READ_OUT &
    (slot[s].phase[l] = READ_OUT | slot[s].phase[l] = WRITE_OUT)
  ==>
  begin
    cover "compressing copy error and end of attempt in one cycle" true;
    if slot[s].phase[l] = WRITE_OUT then
      discard_copy_write(s, l);
    end;
    slot[s].phase[l] := COPY_IDLE;
    slot[s].phase[m] := COPY_IDLE;
    end_attempt(s);
  end;
end;

-- A copy error aborts the slot, and a compressed source aborts only while
-- no request has reached its destination. An error of an ended attempt is
-- discarded with its data.
ruleset s: slot_t; l: line_t do
  rule "copy read error"
    slot[s].state = SLOT_ACTIVE & slot[s].phase[l] = READ_OUT &
    (!slot[s].ending | keeps_destination(s))
  ==>
  begin
    if slot[s].expand & !slot[s].aborted & !slot[s].bound then
      cover "compressed source aborts before any request reached its destination on a read error" true;
    end;
    copy_error(s, l);
  end;

  rule "copy write response"
    slot[s].state = SLOT_ACTIVE & slot[s].phase[l] = WRITE_OUT
  ==>
  begin
    memory[slot[s].destination][l] := slot[s].data[l];
    undefine slot[s].data[l];
    slot[s].phase[l] := COPY_IDLE;
    if !slot[s].aborted & !slot[s].ending then
      if slot[s].line[l] != COPYING then
        error "copy done for a line that is not copying";
      end;
      if slot[s].return_pending[l] then
        slot[s].return_pending[l] := false;
        return_line(s, l);
      else
        slot[s].line[l] := COPIED;
      end;
    end;
  end;

  rule "copy write error"
    slot[s].state = SLOT_ACTIVE & slot[s].phase[l] = WRITE_OUT &
    !slot[s].lost[l]
  ==>
  begin
    if slot[s].expand & !slot[s].aborted & !slot[s].bound & !slot[s].ending then
      cover "compressed source aborts before any request reached its destination on a write error" true;
    end;
    discard_copy_write(s, l);
    copy_error(s, l);
  end;

  -- Write the zero line again after every error. Repeated errors lead back
  -- to this state, so the state space stays finite without a bound.
  rule "zero line write error"
    slot[s].state = SLOT_ACTIVE & slot[s].phase[l] = WRITE_OUT &
    slot[s].lost[l]
  ==>
  begin
    cover "compressed source zero line written again after an error" true;
    undefine memory[slot[s].destination][l];
  end;
end;

-- Restart an ended attempt as a plain demotion into a far frame

procedure restart_slot(s: slot_t; f: frame_t);
begin
  cover "compressing slot restarts as a plain demotion" true;
  slot[s].destination := f;
  slot[s].compress := false;
  start_attempt(s);
end;

function restart_ready(s: slot_t): boolean;
begin
  return slot[s].state = SLOT_ACTIVE & slot[s].ending & !slot[s].aborted &
    !slot[s].frameless & !slot[s].commit_sent &
    forall l: line_t do
      slot[s].phase[l] = COPY_IDLE | slot[s].phase[l] = TOKEN_BANK
    endforall;
end;

-- The compressed frame enters the deferred-free queue in every case
ruleset s: slot_t; f: frame_t do
  rule "slot restarted"
    restart_ready(s) & free[f] & far_frame(f)
  ==>
  begin
    defer(slot[s].destination);
    free[f] := false;
    restart_slot(s, f);
  end;
end;

-- Leave the compressed frame without a far frame to go to
procedure leave_compressed_frame(s: slot_t);
begin
  defer(slot[s].destination);
  slot[s].frameless := true;
end;

ruleset s: slot_t do
  rule "slot restart claims a coming far frame"
    restart_ready(s) & coming_far_frames() > 0 & !free_far_frame()
  ==>
  begin
    cover "compressing restart claims a coming far frame" true;
    leave_compressed_frame(s);
  end;

  -- The far reservations of other hosts are not modeled. The rule may then
  -- refuse a restart whenever no far frame is free.
  rule "slot restart aborts without a far frame"
    RESTART_ABORTS & restart_ready(s) & !free_far_frame()
  ==>
  begin
    cover "compressing restart aborts without a far frame" true;
    leave_compressed_frame(s);
    slot[s].aborted := true;
    slot[s].ending := false;
  end;
end;

-- Commit or abort

ruleset s: slot_t do
  -- The engine's ops reach translation in order, so a commit passes every
  -- token sent before it
  rule "commit op translated"
    slot[s].state = SLOT_ACTIVE & !slot[s].aborted & !slot[s].compress &
    forall l: line_t do
      slot[s].line[l] = COPIED & !slot[s].bank_token[l]
    endforall
  ==>
  begin
    if exists l: line_t do slot[s].lost[l] endexists then
      cover "compressed source commits with a lost line" true;
    end;
    commit_slot(s);
  end;

  -- A compressing commit is checked again when it applies, because a write
  -- may return a line while the op is in the bank
  rule "compressing commit op sent"
    slot[s].state = SLOT_ACTIVE & slot[s].compress & !slot[s].aborted &
    !slot[s].ending & !slot[s].commit_sent &
    forall l: line_t do slot[s].line[l] = COPIED endforall
  ==>
  begin
    slot[s].commit_sent := true;
  end;

  rule "compressing commit op translated"
    slot[s].state = SLOT_ACTIVE & slot[s].commit_sent
  ==>
  begin
    slot[s].commit_sent := false;
    if forall l: line_t do
         slot[s].line[l] = COPIED & !slot[s].return_pending[l]
       endforall then
      if slot[s].aborted | slot[s].ending | !slot[s].compress then
        error "commit applies to an ended attempt";
      end;
      commit_slot(s);
    else
      cover "compressing commit cancelled" true;
    end;
  end;

  -- Wait for issued copies and for every token still in a sub-queue
  rule "abort op translated"
    slot[s].state = SLOT_ACTIVE & slot[s].aborted & !slot[s].commit_sent &
    forall l: line_t do
      slot[s].phase[l] = COPY_IDLE & !slot[s].bank_token[l]
    endforall
  ==>
  begin
    table[slot[s].page].migrating := false;
    if !slot[s].frameless then
      defer(slot[s].destination);
    end;
    drain_slot(s);
  end;
end;

-- Find accesses that still name a frame
function frame_referenced(f: frame_t): boolean;
begin
  return
    (exists t: tag_t do exists k: half_t do
       host[t].half[k].status != HALF_NONE & host[t].half[k].frame = f
     endexists endexists) |
    (exists s: slot_t do exists l: line_t do
       slot[s].state = SLOT_ACTIVE &
       (((slot[s].phase[l] = TOKEN_QUEUED | slot[s].phase[l] = READ_WAIT |
          slot[s].phase[l] = READ_OUT) & slot[s].source = f) |
        (slot[s].phase[l] = WRITE_OUT & slot[s].destination = f))
     endexists endexists);
end;

-- Advance epochs and release frames

-- Epochs are kept as ages from the current one. A deferred entry four
-- epochs old aliases to the current epoch as the 2-bit ring index does.
rule "epoch advanced"
  inflight[EPOCHS - 1] = 0
==>
begin
  for a := EPOCHS - 1 to 1 by -1 do
    inflight[a] := inflight[a - 1];
  end;
  inflight[0] := 0;

  for t: tag_t do
    for k: half_t do
      if host[t].half[k].status != HALF_NONE then
        host[t].half[k].age := host[t].half[k].age + 1;
      end;
    end;
  end;

  for i := 0 to FRAMES - 1 do
    if i < deferred.count then
      deferred.age[i] := (deferred.age[i] + 1) % EPOCHS;
    end;
  end;
end;

rule "deferred frame released"
  deferred.count > 0 &
  deferred.age[0] != 0 &
  forall a: age_t do
    a < deferred.age[0] | inflight[a] = 0
  endforall
==>
var
  f: frame_t;
  handed: boolean;
begin
  f := deferred.frame[0];
  for i := 0 to FRAMES - 2 do
    if i + 1 < deferred.count then
      deferred.frame[i] := deferred.frame[i + 1];
      deferred.age[i] := deferred.age[i + 1];
    end;
  end;
  deferred.count := deferred.count - 1;
  undefine deferred.frame[deferred.count];
  undefine deferred.age[deferred.count];
  undefine memory[f];

  -- Hand a far frame to a claim before the free frames
  handed := false;
  if far_frame(f) then
    for s: slot_t do
      if !handed & claiming(s) then
        if frame_referenced(f) then
          error "claimed frame handed over while an access to it is in flight";
        end;
        if slot[s].state = SLOT_INSTALL then
          cover "compressed source expansion takes its claimed frame" true;
          slot[s].destination := f;
          slot[s].frameless := false;
        else
          cover "compressing restart takes its claimed frame" true;
          restart_slot(s, f);
        end;
        handed := true;
      end;
    end;
  end;
  if !handed then
    free[f] := true;
  end;
end;

-- Complete host accesses in any order. An access is performed and answered
-- in one step, because nothing waits on a performed access before its
-- response.

ruleset t: tag_t; k: half_t do
  rule "memory completes host access"
    host[t].half[k].status = HALF_OUTSTANDING
  ==>
  var
    f: frame_t;
  begin
    f := host[t].half[k].frame;
    if host[t].write then
      memory[f][host[t].line] := host[t].value;
    elsif isundefined(memory[f][host[t].line]) then
      error "host read returned data of a freed frame";
    elsif memory[f][host[t].line] != host[t].value then
      error "host read did not return the last write";
    end;
    finish_half(t, k);
  end;
end;

-- Check ownership

function mapped(f: frame_t): boolean;
begin
  return exists p: page_t do table[p].frame = f endexists;
end;

function deferred_holds(f: frame_t): boolean;
begin
  return exists i: 0..FRAMES-1 do
    i < deferred.count & deferred.frame[i] = f
  endexists;
end;

function pending_destination(f: frame_t): boolean;
begin
  return exists s: slot_t do
    (slot[s].state = SLOT_INSTALL | slot[s].state = SLOT_ACTIVE) &
    !slot[s].frameless & slot[s].destination = f
  endexists;
end;

function owner_records(): 0..FRAMES + PAGES + SLOTS + FRAMES;
var
  n: 0..FRAMES + PAGES + SLOTS + FRAMES;
begin
  n := PAGES + deferred.count;
  for f: frame_t do
    if free[f] then
      n := n + 1;
    end;
  end;
  for s: slot_t do
    if (slot[s].state = SLOT_INSTALL | slot[s].state = SLOT_ACTIVE) &
       !slot[s].frameless then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Every frame is mapped, free, deferred or a pending destination. With as
-- many owner records as frames, each frame has exactly one.
invariant "every frame has exactly one owner"
  owner_records() = FRAMES &
  forall f: frame_t do
    free[f] | mapped(f) | deferred_holds(f) | pending_destination(f)
  endforall;

invariant "no frame reused while an access to it is queued or outstanding"
  forall f: frame_t do
    (free[f] |
     exists s: slot_t do
       slot[s].state = SLOT_INSTALL & !slot[s].frameless &
       slot[s].destination = f
     endexists) -> !frame_referenced(f)
  endforall;

invariant "lookup table matches migrating bits"
  forall p: page_t do
    table[p].migrating =
      exists s: slot_t do
        slot[s].state = SLOT_ACTIVE & slot[s].page = p
      endexists
  endforall;

-- Check data

-- A copied line of a compressed source lives at the destination
function home(p: page_t; l: line_t): frame_t;
begin
  for s: slot_t do
    if compressed_source(s, p) & slot[s].line[l] = COPIED then
      return slot[s].destination;
    end;
  end;
  return table[p].frame;
end;

-- A lost line reads zero once its zero line is written
function zero_pending(p: page_t; l: line_t): boolean;
begin
  return exists s: slot_t do
    compressed_source(s, p) & slot[s].lost[l] & slot[s].line[l] != COPIED
  endexists;
end;

invariant "memory holds the last write of every idle line"
  forall p: page_t do forall l: line_t do
    zero_pending(p, l) ? shadow[p][l] = 0 :
    ((exists t: tag_t do
        host[t].busy & host[t].write & !host[t].parked &
        host[t].page = p & host[t].line = l
      endexists) |
     (!isundefined(memory[home(p, l)][l]) &
      memory[home(p, l)][l] = shadow[p][l]))
  endforall endforall;

invariant "no host write to a compressed frame"
  forall t: tag_t do forall k: half_t do
    host[t].half[k].status = HALF_NONE | !host[t].write |
    !compressed(host[t].half[k].frame)
  endforall endforall;

-- Check copies

invariant "no request waits on a line that will not be copied"
  forall s: slot_t do forall l: line_t do
    slot[s].state != SLOT_ACTIVE | slot[s].aborted | slot[s].ending |
    slot[s].line[l] != COPYING |
    slot[s].phase[l] = TOKEN_QUEUED | slot[s].phase[l] = READ_WAIT |
    slot[s].phase[l] = READ_OUT | slot[s].phase[l] = WRITE_OUT
  endforall endforall;

invariant "a compressed source aborts only with no request at its destination"
  forall s: slot_t do
    slot[s].state != SLOT_ACTIVE | !slot[s].expand | !slot[s].aborted |
    !slot[s].bound
  endforall;

invariant "an aborted slot never restarts"
  forall s: slot_t do
    slot[s].state != SLOT_ACTIVE | !slot[s].aborted | !slot[s].ending
  endforall;

invariant "a parked write always has a migration of its page coming"
  forall t: tag_t do
    !host[t].busy | !host[t].parked | host[t].replay |
    asked[host[t].page] | install_requested(host[t].page)
  endforall;

invariant "a line return is pending only while the line copies"
  forall s: slot_t do forall l: line_t do
    slot[s].state != SLOT_ACTIVE | slot[s].ending | !slot[s].return_pending[l] |
    slot[s].line[l] = COPYING
  endforall endforall;

-- Check order

invariant "no conflicting accesses to one frame line outstanding"
  forall t: tag_t do forall u: tag_t do forall k: half_t do forall j: half_t do
    t = u |
    host[t].half[k].status != HALF_OUTSTANDING |
    host[u].half[j].status != HALF_OUTSTANDING |
    host[t].half[k].frame != host[u].half[j].frame |
    host[t].line != host[u].line |
    !host[t].write & !host[u].write
  endforall endforall endforall endforall;

-- Check bookkeeping

function tokens_in_bank(): credit_t;
var
  n: credit_t;
begin
  n := 0;
  for s: slot_t do
    for l: line_t do
      if slot[s].state = SLOT_ACTIVE & slot[s].phase[l] = TOKEN_BANK then
        n := n + 1;
      end;
      if slot[s].state = SLOT_ACTIVE & slot[s].bank_token[l] then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

invariant "entry credits conserved"
  credits + queue[0].count + queue[1].count + tokens_in_bank() = CREDITS;

function held_halves(s: slot_t): count_t;
var
  n: count_t;
begin
  n := 0;
  for t: tag_t do
    for k: half_t do
      if host[t].half[k].status = HALF_QUEUED & host[t].half[k].held &
         host[t].slot = s then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

invariant "held count matches held halves"
  forall s: slot_t do
    slot[s].state = SLOT_FREE | slot[s].state = SLOT_INSTALL |
    slot[s].held = held_halves(s)
  endforall;

invariant "held halves name a live slot"
  forall t: tag_t do forall k: half_t do
    host[t].half[k].status != HALF_QUEUED | !host[t].half[k].held |
    slot[host[t].slot].state = SLOT_ACTIVE |
    slot[host[t].slot].state = SLOT_DRAIN
  endforall endforall;

invariant "every half in flight is counted in its epoch"
  forall t: tag_t do forall k: half_t do
    host[t].half[k].status = HALF_NONE | inflight[host[t].half[k].age] > 0
  endforall endforall;

-- Cover the colliding cases

cover "committed slot drains held halves"
  exists s: slot_t do slot[s].state = SLOT_DRAIN & !slot[s].aborted endexists;

cover "copy token queued behind an abort"
  exists s: slot_t do exists l: line_t do
    slot[s].state = SLOT_ACTIVE & slot[s].aborted & slot[s].phase[l] = TOKEN_QUEUED
  endexists endexists;

cover "source access outstanding after commit"
  exists t: tag_t do exists k: half_t do
    host[t].half[k].status = HALF_OUTSTANDING & !mapped(host[t].half[k].frame)
  endexists endexists;

cover "reused far frame is a destination"
  exists s: slot_t do
    slot[s].state = SLOT_ACTIVE & slot[s].destination >= NEAR_FRAMES
  endexists;

cover "oldest epoch has a request in flight"
  inflight[EPOCHS - 1] > 0;

cover "deferred frame waits for an older epoch"
  deferred.count > 0 & deferred.age[0] > 0 & inflight[deferred.age[0]] > 0;

-- Cover plain migrations

cover "write split and held while its line copies"
  exists t: tag_t do host[t].half[1].status = HALF_QUEUED & host[t].half[1].held endexists;

cover "copy read waits for an earlier host write"
  exists s: slot_t do exists l: line_t do
    slot[s].state = SLOT_ACTIVE & slot[s].phase[l] = READ_WAIT &
    write_outstanding(slot[s].source, l)
  endexists endexists;

cover "held destination half queued in an aborted slot"
  exists t: tag_t do
    host[t].half[1].status = HALF_QUEUED & host[t].half[1].held &
    slot[host[t].slot].aborted
  endexists;

cover "aborted slot drains held halves"
  exists s: slot_t do slot[s].state = SLOT_DRAIN & slot[s].aborted endexists;

-- Cover end

-- Check progress

liveness "every request and migration completes"
  (forall t: tag_t do !host[t].busy endforall) &
  (forall s: slot_t do slot[s].state = SLOT_FREE endforall);
