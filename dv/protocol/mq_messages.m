-- Miss queue messages

const
  EntryCount: 3;
  LineCount: 2;
  DemandReserve: 1;
  SkidDepth: 2;
  ProbeLatency: 2;

type
  entry_t: 0..EntryCount-1;
  line_t: 0..LineCount-1;
  state_t: enum {FREE, WAIT, ISSUED, FILL1, FILLED, RETIRING};

  entry_rec: record
    state: state_t;
    line: line_t;
    demand: boolean;
    stale: boolean;
    fault: boolean;
    probes_due: 0..ProbeLatency;
  end;

  probe_rec: record
    missing: boolean;
    line: line_t;
  end;

  beat_rec: record
    id: entry_t;
    last: boolean;
    fault: boolean;
    old: boolean;
  end;

  l2_state_t: enum {L2_IDLE, L2_TAKEN, L2_BEAT0};
  l2_rec: record
    state: l2_state_t;
    old: boolean;
  end;

var
  queue: array [entry_t] of entry_rec;
  request_valid: boolean;
  request_entry: entry_t;
  skid: array [0..SkidDepth-1] of beat_rec;
  skid_count: 0..SkidDepth;

  -- probe answers in order, each holding the tags of the cycle it was taken
  probes: array [0..ProbeLatency-1] of probe_rec;
  probe_count: 0..ProbeLatency;

  tags: array [line_t] of boolean;
  miss_valid: boolean;
  miss_line: line_t;
  outstanding: array [line_t] of boolean;
  inval_pending: boolean;
  midway: boolean;
  midway_line: line_t;
  midway_fault: boolean;
  midway_old: boolean;

  l2: array [entry_t] of l2_rec;

function free_count(): 0..EntryCount;
var n: 0..EntryCount;
begin
  n := 0;
  for e: entry_t do
    if queue[e].state = FREE then n := n + 1; endif;
  endfor;
  return n;
end;

function live(e: entry_t): boolean;
begin
  return queue[e].state != FREE;
end;

function l2_busy(): boolean;
begin
  return exists e: entry_t do l2[e].state = L2_BEAT0 endexists;
end;

function head_presented(): boolean;
begin
  return skid_count > 0 & !queue[skid[0].id].stale & !(!skid[0].last & inval_pending);
end;

procedure clear_entry(e: entry_t);
begin
  undefine queue[e];
  queue[e].state := FREE;
end;

-- Open an entry for a new line
procedure open_entry(l: line_t; demand: boolean);
var found: boolean;
begin
  found := false;
  for e: entry_t do
    if !found & queue[e].state = FREE then
      found := true;
      queue[e].state := WAIT;
      queue[e].line := l;
      queue[e].demand := demand;
      queue[e].stale := false;
      queue[e].fault := false;
    endif;
  endfor;
  assert found "new line finds no free entry";
end;

procedure pop_skid();
begin
  for s: 0..SkidDepth-2 do skid[s] := skid[s+1]; endfor;
  undefine skid[SkidDepth-1];
  skid_count := skid_count - 1;
end;

-- Last beat of an entry leaves the skid buffer
procedure last_leaves(e: entry_t; taken: boolean);
begin
  if taken & !queue[e].fault then
    queue[e].state := RETIRING;
    queue[e].probes_due := probe_count;
  elsif !taken & queue[e].demand then
    -- Clear the error flag too, or the clean refetch frees the entry
    -- without a retiring window.
    queue[e].state := WAIT;
    queue[e].stale := false;
    queue[e].fault := false;
  else
    clear_entry(e);
  endif;
end;

-- Prefetcher and cache
ruleset l: line_t do
  rule "cache takes a probe"
    probe_count < ProbeLatency
    & free_count() - probe_count >= 1 + DemandReserve
  ==>
  begin
    probes[probe_count].missing := !tags[l];
    if !tags[l] then probes[probe_count].line := l; endif;
    probe_count := probe_count + 1;
  end;

  rule "cache presents a demand miss"
    !miss_valid & !tags[l] & !outstanding[l]
  ==>
  begin
    miss_valid := true;
    miss_line := l;
  end;

  rule "cache evicts a line"
    tags[l]
  ==>
  begin
    tags[l] := false;
  end;
endruleset;

rule "cache raises an invalidation"
  !inval_pending
==>
begin
  inval_pending := true;
end;

-- Miss queue
rule "probe answer"
  probe_count > 0
==>
var answer: probe_rec;
begin
  answer := probes[0];
  for s: 0..ProbeLatency-2 do probes[s] := probes[s+1]; endfor;
  undefine probes[ProbeLatency-1];
  probe_count := probe_count - 1;

  -- Count down retiring windows
  for e: entry_t do
    if queue[e].state = RETIRING & queue[e].probes_due > 0 then
      queue[e].probes_due := queue[e].probes_due - 1;
    endif;
  endfor;

  if answer.missing
     & !exists e: entry_t do
          live(e) & queue[e].line = answer.line & !(queue[e].stale & !queue[e].demand)
        endexists then
    open_entry(answer.line, false);
  endif;
end;

rule "retiring entry frees"
  exists e: entry_t do queue[e].state = RETIRING & queue[e].probes_due = 0 endexists
==>
begin
  for e: entry_t do
    if queue[e].state = RETIRING & queue[e].probes_due = 0 then clear_entry(e); endif;
  endfor;
end;

rule "demand miss taken"
  miss_valid & free_count() - probe_count >= 1
==>
var merged: boolean;
begin
  merged := false;
  for e: entry_t do
    if live(e) & queue[e].line = miss_line & !queue[e].stale
       & queue[e].state != RETIRING then
      assert !merged "demand miss matches two entries";
      merged := true;
      queue[e].demand := true;
    endif;
  endfor;
  if !merged then open_entry(miss_line, true); endif;
  outstanding[miss_line] := true;
  miss_valid := false;
  undefine miss_line;
end;

ruleset e: entry_t do
  rule "request register loads"
    !request_valid & queue[e].state = WAIT
    & (queue[e].demand
       | !exists o: entry_t do queue[o].state = WAIT & queue[o].demand endexists)
  ==>
  begin
    queue[e].state := ISSUED;
    request_valid := true;
    request_entry := e;
  end;

  rule "redirect frees a waiting prefetch"
    queue[e].state = WAIT & !queue[e].demand
  ==>
  begin
    clear_entry(e);
  end;
endruleset;

rule "L2 takes the request"
  request_valid
==>
begin
  if l2[request_entry].state != L2_IDLE then
    error "request for an ID the L2 still holds";
  endif;
  l2[request_entry].state := L2_TAKEN;
  l2[request_entry].old := false;
  request_valid := false;
  undefine request_entry;
end;

ruleset e: entry_t; fault: boolean do
  rule "L2 sends a fill beat"
    skid_count < SkidDepth
    & (l2_busy() ? l2[e].state = L2_BEAT0 : l2[e].state = L2_TAKEN)
  ==>
  var last: boolean;
  begin
    last := l2[e].state = L2_BEAT0;
    if !last & queue[e].state != ISSUED then
      error "first fill beat for an entry that is not issued";
    endif;
    if last & queue[e].state != FILL1 then
      error "last fill beat for an entry without its first beat";
    endif;
    queue[e].state := last ? FILLED : FILL1;
    queue[e].fault := queue[e].fault | fault;
    skid[skid_count].id := e;
    skid[skid_count].last := last;
    skid[skid_count].fault := fault;
    skid[skid_count].old := l2[e].old;
    skid_count := skid_count + 1;
    if last then
      undefine l2[e];
      l2[e].state := L2_IDLE;
    else
      l2[e].state := L2_BEAT0;
    endif;
  end;
endruleset;

rule "stale beat dropped"
  skid_count > 0 & queue[skid[0].id].stale
==>
var e: entry_t;
    last: boolean;
begin
  e := skid[0].id;
  last := skid[0].last;
  pop_skid();
  if last then last_leaves(e, false); endif;
end;

rule "cache takes a refill beat"
  head_presented()
==>
var e: entry_t;
    line: line_t;
    beat: beat_rec;
begin
  beat := skid[0];
  e := beat.id;
  line := queue[e].line;
  if !beat.last then
    if midway then error "first refill beat while a line is mid-way"; endif;
    midway := true;
    midway_line := line;
    midway_fault := beat.fault;
    midway_old := beat.old;
  else
    if !midway | midway_line != line then
      error "last refill beat without its first beat";
    endif;
    if tags[line] then error "refill of a line the cache holds"; endif;
    if queue[e].demand then
      if !outstanding[line] then error "demand refill without a demand miss"; endif;
      outstanding[line] := false;
    endif;
    if !(midway_fault | beat.fault) then
      if midway_old | beat.old then
        error "line fetched before an invalidation installed after it";
      endif;
      tags[line] := true;
    endif;

    -- Withdraw a waiting miss for the line just installed
    if miss_valid then
      if miss_line = line then
        miss_valid := false;
        undefine miss_line;
      endif;
    endif;

    midway := false;
    undefine midway_line;
    undefine midway_fault;
    undefine midway_old;
  endif;
  pop_skid();
  if beat.last then last_leaves(e, true); endif;
end;

rule "invalidation taken"
  inval_pending & !midway
==>
begin
  for e: entry_t do
    switch queue[e].state
      case WAIT:
        if !queue[e].demand then clear_entry(e); endif;
      case ISSUED, FILL1, FILLED:
        queue[e].stale := true;
      case RETIRING:
        clear_entry(e);
    endswitch;
    if l2[e].state != L2_IDLE then l2[e].old := true; endif;
  endfor;
  for s: 0..SkidDepth-1 do
    if s < skid_count then skid[s].old := true; endif;
  endfor;
  for l: line_t do tags[l] := false; endfor;
  inval_pending := false;
end;

startstate
begin
  for e: entry_t do
    clear_entry(e);
    undefine l2[e];
    l2[e].state := L2_IDLE;
  endfor;
  request_valid := false;
  undefine request_entry;
  undefine skid;
  skid_count := 0;
  undefine probes;
  probe_count := 0;
  for l: line_t do
    tags[l] := false;
    outstanding[l] := false;
  endfor;
  miss_valid := false;
  undefine miss_line;
  inval_pending := false;
  midway := false;
  undefine midway_line;
  undefine midway_fault;
  undefine midway_old;
end;

-- Properties
invariant "one live L2 request per line"
  forall e: entry_t do
    forall o: entry_t do
      e = o
      | !(queue[e].state = ISSUED | queue[e].state = FILL1 | queue[e].state = FILLED)
      | !(queue[o].state = ISSUED | queue[o].state = FILL1 | queue[o].state = FILLED)
      | queue[e].stale | queue[o].stale
      | queue[e].line != queue[o].line
    endforall
  endforall;

invariant "accepted demand miss never lost"
  forall l: line_t do
    !outstanding[l]
    | exists e: entry_t do
        queue[e].state != FREE & queue[e].state != RETIRING
        & queue[e].line = l & queue[e].demand
      endexists
  endforall;

liveness "queue drains"
  skid_count = 0 & !miss_valid & !inval_pending & !request_valid & probe_count = 0
  & (forall e: entry_t do queue[e].state = FREE endforall)
  & (forall l: line_t do !outstanding[l] endforall);
