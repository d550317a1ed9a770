-- Miss queue pipeline

const
  EntryCount: 3;
  LineCount: 2;
  DemandReserve: 1;
  SkidDepth: 2;
  RetireCycles: 2;

type
  entry_t: 0..EntryCount-1;
  line_t: 0..LineCount-1;
  age_t: 0..EntryCount;
  state_t: enum {FREE, WAIT, ISSUED, FILL1, FILLED, RETIRING};

  entry_rec: record
    state: state_t;
    line: line_t;
    demand: boolean;
    stale: boolean;
    fault: boolean;
    age: age_t;
    retire: 1..RetireCycles;
  end;

  probe_kind_t: enum {PROBE_NONE, PROBE_PRESENT, PROBE_MISSING};
  probe_rec: record
    kind: probe_kind_t;
    line: line_t;
  end;

  write_op_t: enum {WRITE_NONE, WRITE_OPEN, WRITE_MERGE};
  write_rec: record
    op: write_op_t;
    entry: entry_t;
    line: line_t;
    demand: boolean;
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
  -- miss queue
  queue: array [entry_t] of entry_rec;
  write: write_rec;
  demand_wait: boolean;
  request_valid: boolean;
  request_entry: entry_t;
  skid: array [0..SkidDepth-1] of beat_rec;
  skid_count: 0..SkidDepth;
  inval_prev: boolean;

  -- prefetcher probes in flight, stage 2 answers this cycle
  probes: array [1..2] of probe_rec;

  -- instruction cache
  tags: array [line_t] of boolean;
  miss_valid: boolean;
  miss_line: line_t;
  outstanding: array [line_t] of boolean;
  inval_pending: boolean;
  midway: boolean;
  midway_line: line_t;
  midway_error: boolean;
  midway_old: boolean;

  -- L2
  l2: array [entry_t] of l2_rec;

  -- inputs of the cycle being built
  step: 0..3;
  chosen_probe: 0..LineCount;
  chosen_miss: 0..LineCount;
  chosen_refill_ready: boolean;
  chosen_event: 0..LineCount+1;
  chosen_l2_ready: boolean;
  chosen_fill: 0..EntryCount;
  chosen_fill_error: boolean;

-- Budget terms
function free_count(): 0..EntryCount;
var n: 0..EntryCount;
begin
  n := 0;
  for e: entry_t do
    if queue[e].state = FREE then n := n + 1; endif;
  endfor;
  return n;
end;

function inflight(): 0..2;
var n: 0..2;
begin
  n := 0;
  for s: 1..2 do
    if probes[s].kind != PROBE_NONE then n := n + 1; endif;
  endfor;
  return n;
end;

function due(): boolean;
begin
  return probes[2].kind != PROBE_NONE;
end;

function margin(): -3..EntryCount;
begin
  return free_count() - (write.op = WRITE_OPEN ? 1 : 0) - inflight();
end;

function miss_ready(): boolean;
begin
  return !due() & margin() >= 1;
end;

function probe_room(): boolean;
begin
  return margin() >= 1 + DemandReserve & !demand_wait;
end;

-- Skid buffer output
function head_stall(): boolean;
begin
  return skid_count > 0 & write.op = WRITE_MERGE & write.entry = skid[0].id;
end;

function head_stale(): boolean;
begin
  return skid_count > 0 & queue[skid[0].id].stale;
end;

function head_presented(): boolean;
begin
  return skid_count > 0 & !head_stall() & !head_stale()
         & !(!skid[0].last & inval_prev);
end;

function inval_ready(): boolean;
begin
  return !midway & !(head_presented() & !skid[0].last);
end;

function head_line(): line_t;
begin
  return queue[skid[0].id].line;
end;

function l2_busy(): boolean;
begin
  return exists e: entry_t do l2[e].state = L2_BEAT0 endexists;
end;

function live(e: entry_t): boolean;
begin
  return queue[e].state != FREE;
end;

-- Drop fields an idle entry does not use
procedure clear_entry(e: entry_t);
begin
  undefine queue[e];
  queue[e].state := FREE;
end;

procedure renumber_ages();
var rank: array [entry_t] of age_t;
begin
  for e: entry_t do
    if live(e) then
      rank[e] := 0;
      for o: entry_t do
        if o != e & live(o) then
          if queue[o].age < queue[e].age | (queue[o].age = queue[e].age & o < e) then
            rank[e] := rank[e] + 1;
          endif;
        endif;
      endfor;
    endif;
  endfor;
  for e: entry_t do
    if live(e) then queue[e].age := rank[e]; endif;
  endfor;
end;

-- One clock cycle with every input chosen
procedure cycle(probe: 0..LineCount; miss_start: 0..LineCount; l2_ready: boolean;
                fill: 0..EntryCount; fill_error: boolean; refill_ready: boolean;
                event: 0..LineCount+1; redirect: 0..EntryCount);
var
  now: array [entry_t] of entry_rec;
  miss_on: boolean;
  miss_at: line_t;
  miss_taken: boolean;
  inval_on: boolean;
  inval_taken: boolean;
  presented: boolean;
  refill_taken: boolean;
  leaves: boolean;
  leaving: entry_t;
  left_entry: boolean;
  compare_valid: boolean;
  compare_demand: boolean;
  compare_line: line_t;
  next_write: write_rec;
  match_entry: entry_t;
  matched: boolean;
  found: boolean;
  freed: array [entry_t] of boolean;
  issue_found: boolean;
  issue_entry: entry_t;
  fill_id: entry_t;
  fill_last: boolean;
  pushed: beat_rec;
  push: boolean;
  install_error: boolean;
  probe_present: boolean;
  ready: boolean;
  line: line_t;
begin
  for e: entry_t do now[e] := queue[e]; endfor;

  -- Present the refill head
  presented := head_presented();
  refill_taken := presented & refill_ready;
  leaves := skid_count > 0 & !head_stall() & (head_stale() | refill_taken);
  if skid_count > 0 then leaving := skid[0].id; endif;
  left_entry := leaves & skid[0].last;

  -- Present the demand miss
  miss_on := miss_valid | miss_start != 0;
  if miss_valid then
    miss_at := miss_line;
  elsif miss_start != 0 then
    miss_at := miss_start - 1;
  endif;
  if miss_on & refill_taken & skid[0].last & head_line() = miss_at then
    -- The cache withdraws a miss whose line it installs this cycle.
    miss_on := false;
  endif;
  ready := miss_ready();
  miss_taken := miss_on & ready;

  -- Read the tags for a new probe
  probe_present := probe != 0 & tags[probe - 1];

  -- Present the invalidation
  inval_on := inval_pending | event = 1;
  inval_taken := inval_on & inval_ready();

  -- Pick the line for stage C
  compare_valid := false;
  if miss_taken then
    assert !due() "demand miss taken beside a probe response";
    compare_valid := true;
    compare_demand := true;
    compare_line := miss_at;
  elsif due() & probes[2].kind = PROBE_MISSING then
    compare_valid := true;
    compare_demand := false;
    compare_line := probes[2].line;
  endif;

  -- Compare with live entries and the write stage
  undefine next_write;
  next_write.op := WRITE_NONE;
  matched := false;
  if compare_valid then
    if compare_demand then
      if write.op = WRITE_OPEN & write.line = compare_line then
        next_write.op := WRITE_MERGE;
        next_write.entry := write.entry;
        next_write.line := compare_line;
      else
        for e: entry_t do
          if live(e) & queue[e].line = compare_line & !queue[e].stale
             & queue[e].state != RETIRING then
            assert !matched "demand miss matches two entries";
            matched := true;
            match_entry := e;
          endif;
        endfor;
        if matched then
          next_write.op := WRITE_MERGE;
          next_write.entry := match_entry;
          next_write.line := compare_line;
        else
          next_write.op := WRITE_OPEN;
        endif;
      endif;
    -- Check a prefetch line against W even when W merges, because the merge
    -- target may be stale and still lack its demand flag.
    elsif !((write.op != WRITE_NONE & write.line = compare_line)
            | exists e: entry_t do
                live(e) & queue[e].line = compare_line
                & !(queue[e].stale & !queue[e].demand)
              endexists) then
      next_write.op := WRITE_OPEN;
    endif;
    if next_write.op = WRITE_OPEN then
      found := false;
      for e: entry_t do
        if !found & queue[e].state = FREE
           & !(write.op = WRITE_OPEN & write.entry = e) then
          found := true;
          next_write.entry := e;
        endif;
      endfor;
      assert found "new line finds no free entry";
      next_write.line := compare_line;
      next_write.demand := compare_demand;
    endif;
  endif;

  -- Free waiting prefetch entries on a redirect or an invalidation
  for e: entry_t do
    freed[e] := queue[e].state = WAIT & !queue[e].demand
                & !(write.op = WRITE_MERGE & write.entry = e)
                & !(matched & match_entry = e)
                & (redirect = e + 1 | inval_taken);
  endfor;

  -- Choose the next L2 request
  issue_found := false;
  if !request_valid | l2_ready then
    for e: entry_t do
      if queue[e].state = WAIT & !freed[e] then
        if !issue_found then
          issue_found := true;
          issue_entry := e;
        elsif (queue[e].demand & !queue[issue_entry].demand)
              | (queue[e].demand = queue[issue_entry].demand
                 & queue[e].age < queue[issue_entry].age) then
          issue_entry := e;
        endif;
      endif;
    endfor;
  endif;

  -- Take a fill beat
  push := false;
  if fill != 0 then
    fill_id := fill - 1;
    fill_last := l2[fill_id].state = L2_BEAT0;
    if !fill_last & queue[fill_id].state != ISSUED then
      error "first fill beat for an entry that is not issued";
    endif;
    if fill_last & queue[fill_id].state != FILL1 then
      error "last fill beat for an entry without its first beat";
    endif;
    push := true;
    pushed.id := fill_id;
    pushed.last := fill_last;
    pushed.fault := fill_error;
    pushed.old := l2[fill_id].old | inval_taken;
  endif;

  -- Check the refill at the cache
  if refill_taken then
    line := head_line();
    if !skid[0].last then
      assert !midway "first refill beat while a line is mid-way";
    else
      assert midway & midway_line = line "last refill beat without its first beat";
      assert !tags[line] "refill of a line the cache holds";
      if queue[leaving].demand then
        assert outstanding[line] "demand refill without a demand miss";
      endif;
      install_error := midway_error | skid[0].fault;
      if !install_error then
        assert !(midway_old | skid[0].old) "line fetched before an invalidation installed after it";
      endif;
    endif;
  endif;

  -- Update the cache
  if refill_taken then
    if !skid[0].last then
      midway := true;
      midway_line := line;
      midway_error := skid[0].fault;
      midway_old := skid[0].old;
    else
      midway := false;
      undefine midway_line;
      undefine midway_error;
      undefine midway_old;
      if !install_error then tags[line] := true; endif;
      if queue[leaving].demand then outstanding[line] := false; endif;
    endif;
  endif;
  if miss_taken then
    outstanding[miss_at] := true;
  endif;
  if miss_on & !miss_taken then
    miss_valid := true;
    miss_line := miss_at;
  else
    miss_valid := false;
    undefine miss_line;
  endif;
  inval_pending := inval_on & !inval_taken;
  if inval_taken then
    for l: line_t do tags[l] := false; endfor;
  endif;
  if event >= 2 then
    tags[event - 2] := false;
  endif;

  -- Update entries
  for e: entry_t do
    if now[e].state = RETIRING then
      if now[e].retire = 1 then
        clear_entry(e);
      else
        queue[e].retire := now[e].retire - 1;
      endif;
    endif;
  endfor;

  if left_entry then
    if refill_taken then
      if now[leaving].fault then
        clear_entry(leaving);
      else
        queue[leaving].state := RETIRING;
        queue[leaving].retire := RetireCycles;
      endif;
    elsif now[leaving].demand then
      -- Clear the error flag too, or the clean refetch frees the entry
      -- without a retiring window.
      queue[leaving].state := WAIT;
      queue[leaving].stale := false;
      queue[leaving].fault := false;
    else
      clear_entry(leaving);
    endif;
  endif;

  if push then
    queue[fill_id].state := fill_last ? FILLED : FILL1;
    queue[fill_id].fault := now[fill_id].fault | fill_error;
  endif;

  if issue_found then
    queue[issue_entry].state := ISSUED;
  endif;

  for e: entry_t do
    if freed[e] then clear_entry(e); endif;
    if inval_taken then
      if now[e].state = RETIRING then clear_entry(e); endif;
      if (now[e].state = ISSUED | now[e].state = FILL1 | now[e].state = FILLED)
         & !(left_entry & leaving = e) then
        queue[e].stale := true;
      endif;
    endif;
  endfor;

  if write.op = WRITE_OPEN then
    queue[write.entry].state := WAIT;
    queue[write.entry].line := write.line;
    queue[write.entry].demand := write.demand;
    queue[write.entry].stale := false;
    queue[write.entry].fault := false;
    queue[write.entry].age := EntryCount;
  elsif write.op = WRITE_MERGE & queue[write.entry].state != FREE then
    queue[write.entry].demand := true;
  endif;
  renumber_ages();

  -- Move the skid buffer
  if leaves then
    for s: 0..SkidDepth-2 do skid[s] := skid[s+1]; endfor;
    undefine skid[SkidDepth-1];
    skid_count := skid_count - 1;
  endif;
  if push then
    skid[skid_count] := pushed;
    skid_count := skid_count + 1;
  endif;
  if inval_taken then
    for s: 0..SkidDepth-1 do
      if s < skid_count then skid[s].old := true; endif;
    endfor;
  endif;

  -- Move the request register and the L2
  if request_valid & l2_ready then
    l2[request_entry].state := L2_TAKEN;
    l2[request_entry].old := inval_taken;
  endif;
  if fill != 0 then
    if fill_last then
      undefine l2[fill_id];
      l2[fill_id].state := L2_IDLE;
    else
      l2[fill_id].state := L2_BEAT0;
    endif;
  endif;
  if inval_taken then
    for e: entry_t do
      if l2[e].state != L2_IDLE then l2[e].old := true; endif;
    endfor;
  endif;
  if issue_found then
    request_valid := true;
    request_entry := issue_entry;
  elsif request_valid & l2_ready then
    request_valid := false;
    undefine request_entry;
  endif;

  -- Move the probe pipeline
  probes[2] := probes[1];
  undefine probes[1];
  probes[1].kind := PROBE_NONE;
  if probe != 0 then
    if probe_present then
      probes[1].kind := PROBE_PRESENT;
    else
      probes[1].kind := PROBE_MISSING;
      probes[1].line := probe - 1;
    endif;
  endif;

  write := next_write;
  demand_wait := miss_on & !ready;
  inval_prev := inval_on;

end;

startstate
begin
  step := 0;
  undefine chosen_probe;
  undefine chosen_miss;
  undefine chosen_refill_ready;
  undefine chosen_event;
  undefine chosen_l2_ready;
  undefine chosen_fill;
  undefine chosen_fill_error;
  for e: entry_t do
    clear_entry(e);
    undefine l2[e];
    l2[e].state := L2_IDLE;
  endfor;
  undefine write;
  write.op := WRITE_NONE;
  demand_wait := false;
  request_valid := false;
  undefine request_entry;
  undefine skid;
  skid_count := 0;
  inval_prev := false;
  for s: 1..2 do
    undefine probes[s];
    probes[s].kind := PROBE_NONE;
  endfor;
  for l: line_t do
    tags[l] := false;
    outstanding[l] := false;
  endfor;
  miss_valid := false;
  undefine miss_line;
  inval_pending := false;
  midway := false;
  undefine midway_line;
  undefine midway_error;
  undefine midway_old;
end;

-- Choose the inputs of a cycle in three steps, then clock
-- The cache may refuse to start a line while its invalidation waits, which
-- the liveness check needs to see the queue wait for it.
ruleset probe: 0..LineCount do
  rule "probe"
    step = 0 & (probe = 0 | probe_room())
  ==>
  begin
    chosen_probe := probe;
    step := 1;
  end;
endruleset;

ruleset miss_start: 0..LineCount; refill_ready: boolean; event: 0..LineCount+1 do
  rule "cache"
    step = 1
    & (!refill_ready | head_presented())
    & !(refill_ready & !skid[0].last & inval_pending)
    & (miss_start = 0
       | (!miss_valid & !tags[miss_start - 1] & !outstanding[miss_start - 1]
          & !(refill_ready & skid[0].last & head_line() = miss_start - 1)))
    & (event = 0 | (event = 1 ? !inval_pending : tags[event - 2]))
  ==>
  begin
    chosen_miss := miss_start;
    chosen_refill_ready := refill_ready;
    chosen_event := event;
    step := 2;
  end;
endruleset;

ruleset l2_ready: boolean; fill: 0..EntryCount; fill_error: boolean do
  rule "l2"
    step = 2
    & (!l2_ready | request_valid)
    & (fill = 0
       | (skid_count < SkidDepth
          & (l2_busy() ? l2[fill - 1].state = L2_BEAT0 : l2[fill - 1].state = L2_TAKEN)))
    & (!fill_error | fill != 0)
  ==>
  begin
    chosen_l2_ready := l2_ready;
    chosen_fill := fill;
    chosen_fill_error := fill_error;
    step := 3;
  end;
endruleset;

ruleset redirect: 0..EntryCount do
  rule "redirect and clock"
    step = 3
    & (redirect = 0 | (queue[redirect - 1].state = WAIT & !queue[redirect - 1].demand))
  ==>
  begin
    cycle(chosen_probe, chosen_miss, chosen_l2_ready, chosen_fill, chosen_fill_error,
          chosen_refill_ready, chosen_event, redirect);
    undefine chosen_probe;
    undefine chosen_miss;
    undefine chosen_refill_ready;
    undefine chosen_event;
    undefine chosen_l2_ready;
    undefine chosen_fill;
    undefine chosen_fill_error;
    step := 0;
  end;
endruleset;

-- Properties
invariant "one live L2 request per line"
  forall l: line_t do
    forall e: entry_t do
      forall o: entry_t do
        e = o
        | !(queue[e].state = ISSUED | queue[e].state = FILL1 | queue[e].state = FILLED)
        | !(queue[o].state = ISSUED | queue[o].state = FILL1 | queue[o].state = FILLED)
        | queue[e].stale | queue[o].stale
        | queue[e].line != l | queue[o].line != l
      endforall
    endforall
  endforall;

invariant "accepted demand miss never lost"
  forall l: line_t do
    !outstanding[l]
    | (write.op = WRITE_OPEN & write.demand & write.line = l)
    | (write.op = WRITE_MERGE & write.line = l)
    | exists e: entry_t do
        queue[e].state != FREE & queue[e].state != RETIRING
        & queue[e].line = l & queue[e].demand
      endexists
  endforall;

liveness "queue drains"
  step = 0 & skid_count = 0 & !miss_valid & !inval_pending & write.op = WRITE_NONE
  & !request_valid
  & (forall e: entry_t do queue[e].state = FREE endforall)
  & (forall l: line_t do !outstanding[l] endforall);
