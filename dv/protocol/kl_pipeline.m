-- Slice pipeline, cycle by cycle

const
  NUM_CORES: 2;
  NUM_LINES: 2;
  NUM_WAYS: 2;
  NUM_TRK: 2;
  WQ_DEPTH: 3;
  MAX_VALUE: 1;
  -- Set one to false to drop the P4 wake-up check of that kind of wait
  CHAIN_WAKE: true;
  EVB_WAKE: true;
  NOWAY_WAKE: true;
  -- Set to false to sample busy ways at P3 only
  BUSY_FROM_P1: true;
  -- Set to false to let a lookup enter while the set is in P5
  INTERLOCK_P5: true;
  -- Set to true to keep line data in a data array of its own, written
  -- through a one-entry queue, with the final write, the DATA answer and
  -- the array write of a tracker in any order
  DATA_ARRAY: false;
  -- Set to false to let a tracker retire once its array write is queued
  RETIRE_AFTER_WRITE: true;
  -- Set to false to give every request both ways
  WAY0_MASKS: true;

type
  Core: scalarset(NUM_CORES);
  Line: scalarset(NUM_LINES);
  WayIdx: 0..NUM_WAYS-1;
  Trk: 0..NUM_TRK-1;
  Value: 0..MAX_VALUE;
  WqIdx: 0..WQ_DEPTH-1;
  WqCount: 0..WQ_DEPTH;
  Stage: 1..5;

  ReqOp: enum { RD, WB };
  Mask: enum { MASK_ALL, MASK_WAY0 };
  CoreState: enum { CI, CE, CM, CWB, CWB_GIVEN };
  WayState: enum { ST_INVALID, ST_VALID, ST_PENDING };
  Result: enum { R_NONE, R_HIT, R_MISS, R_CHAIN, R_EVBWAIT, R_NOWAY, R_NOALLOC };
  TrkState: enum { T_IDLE, T_QUEUED, T_PIPE, T_CHAIN, T_NOWAY, T_EVBWAIT, T_REENTER,
                   T_SNOOP, T_MEMRD, T_FINISH, T_RETIRE };

  Entry: record
    state: WayState;
    tag: Line;
    dirty: boolean;
    has_holder: boolean;
    holder: Core;
    value: Value;
  end;

  WqEntry: record
    way: WayIdx;
    entry: Entry;
  end;

  Lookup: record
    valid: boolean;
    trk: Trk;
    reentry: boolean;
    chain: boolean;
    pred: Trk;
    evb_wait: boolean;
    retired: boolean;
    evb_done: boolean;
    view: array [WayIdx] of Entry;
    stale: array [WayIdx] of boolean;
    busy: array [WayIdx] of boolean;
    lru: WayIdx;
    lru_stale: boolean;
  end;

  Tracker: record
    state: TrkState;
    op: ReqOp;
    core: Core;
    line: Line;
    mask: Mask;
    pred: Trk;
    owns_way: boolean;
    way: WayIdx;
    has_victim: boolean;
    victim: Line;
    snoop_pending: boolean;
    snoop_core: Core;
    data_value: Value;
    victim_to_evb: boolean;
    fill: boolean;
    final: Entry;
    buf_dirty: boolean;
    final_queued: boolean;
    data_sent: boolean;
    arr_pending: boolean;
    arr_queued: boolean;
  end;

  CoreLine: record
    state: CoreState;
    value: Value;
    outstanding: boolean;
  end;

var
  ram: array [WayIdx] of Entry;
  ram_lru: WayIdx;
  wq: array [WqIdx] of WqEntry;
  wq_count: WqCount;
  lru_pending: boolean;
  lru_pending_value: WayIdx;
  pipe: array [Stage] of Lookup;
  trk: array [Trk] of Tracker;
  after: array [Trk] of array [Trk] of boolean;
  cores: array [Core] of array [Line] of CoreLine;
  evb_valid: boolean;
  evb_line: Line;
  evb_value: Value;
  mem: array [Line] of Value;
  latest: array [Line] of Value;
  dram: array [WayIdx] of Value;
  dq_valid: boolean;
  dq_way: WayIdx;
  dq_value: Value;
  dq_trk: Trk;

procedure clear_entry(var e: Entry);
begin
  e.state := ST_INVALID;
  undefine e.tag;
  e.dirty := false;
  e.has_holder := false;
  undefine e.holder;
  e.value := 0;
end;

procedure clear_lookup(s: Stage);
begin
  pipe[s].valid := false;
  pipe[s].trk := 0;
  pipe[s].reentry := false;
  pipe[s].chain := false;
  pipe[s].pred := 0;
  pipe[s].evb_wait := false;
  pipe[s].retired := false;
  pipe[s].evb_done := false;
  pipe[s].lru_stale := false;
  for w: WayIdx do
    clear_entry(pipe[s].view[w]);
    pipe[s].stale[w] := false;
    pipe[s].busy[w] := false;
  endfor;
  pipe[s].lru := 0;
end;

procedure clear_tracker(t: Trk);
begin
  for u: Trk do
    after[t][u] := false;
    after[u][t] := false;
  endfor;
  trk[t].state := T_IDLE;
  undefine trk[t].op;
  undefine trk[t].core;
  undefine trk[t].line;
  undefine trk[t].mask;
  trk[t].pred := 0;
  trk[t].owns_way := false;
  trk[t].way := 0;
  trk[t].has_victim := false;
  undefine trk[t].victim;
  trk[t].snoop_pending := false;
  undefine trk[t].snoop_core;
  trk[t].data_value := 0;
  trk[t].victim_to_evb := false;
  trk[t].fill := false;
  clear_entry(trk[t].final);
  trk[t].buf_dirty := false;
  trk[t].final_queued := false;
  trk[t].data_sent := false;
  trk[t].arr_pending := false;
  trk[t].arr_queued := false;
end;

function active(t: Trk): boolean;
begin
  return trk[t].state != T_IDLE;
end;

function working(t: Trk): boolean;
begin
  return trk[t].state = T_SNOOP | trk[t].state = T_MEMRD | trk[t].state = T_FINISH |
         trk[t].state = T_RETIRE;
end;

function matches(u: Trk; t: Trk; l: Line): boolean;
begin
  if u = t | !active(u) | trk[u].state = T_QUEUED then
    return false;
  endif;
  if trk[u].line = l then
    return true;
  endif;
  if trk[u].has_victim then
    return trk[u].victim = l;
  endif;
  return false;
end;

function in_mask(m: Mask; w: WayIdx): boolean;
begin
  return m = MASK_ALL | w = 0;
end;

function pipe_busy(): boolean;
begin
  return pipe[1].valid | pipe[2].valid | pipe[3].valid | pipe[4].valid |
         (INTERLOCK_P5 & pipe[5].valid);
end;

function owned(w: WayIdx): boolean;
begin
  return exists u: Trk do active(u) & trk[u].owns_way & trk[u].way = w endexists;
end;

-- Queue a tag write. Only the tracker that owns a way may write it.
procedure queue_write(w: WayIdx; e: Entry; t: Trk);
begin
  assert wq_count < WQ_DEPTH "tag write queue overflow";
  assert !exists u: Trk do u != t & active(u) & trk[u].owns_way & trk[u].way = w endexists
    "a tracker wrote a way that another tracker owns";
  wq[wq_count].way := w;
  wq[wq_count].entry := e;
  wq_count := wq_count + 1;

  -- Lookups that have read the way do not see this write
  for s: Stage do
    if s <= 4 & pipe[s].valid then
      pipe[s].stale[w] := true;
    endif;
  endfor;
end;

procedure queue_lru(v: WayIdx);
begin
  lru_pending := true;
  lru_pending_value := v;
  for s: Stage do
    if s <= 4 & pipe[s].valid then
      pipe[s].lru_stale := true;
    endif;
  endfor;
end;

-- Retire a tracker and wake its waiters
procedure retire(t: Trk);
begin
  for u: Trk do
    if u != t & active(u) then
      if trk[u].state = T_CHAIN & trk[u].pred = t then
        trk[u].state := T_REENTER;
        trk[u].pred := 0;
      endif;
      if trk[u].state = T_NOWAY then
        trk[u].state := T_REENTER;
      endif;
    endif;
  endfor;

  -- Tell lookups in flight, which record their wait only at P4
  for s: Stage do
    if pipe[s].valid then
      pipe[s].retired := true;
    endif;
  endfor;
  clear_tracker(t);
end;

procedure clear_core_line(c: Core; l: Line);
begin
  cores[c][l].state := CI;
  cores[c][l].value := 0;
end;

-- Move a tracker past its snoop once the victim has left
procedure advance(t: Trk);
begin
  if trk[t].state != T_SNOOP | trk[t].op != RD | trk[t].snoop_pending then
    return;
  endif;
  if trk[t].has_victim & trk[t].victim_to_evb then
    if evb_valid then
      return;
    endif;
    evb_valid := true;
    evb_line := trk[t].victim;
    evb_value := trk[t].data_value;
  endif;
  trk[t].has_victim := false;
  undefine trk[t].victim;
  trk[t].victim_to_evb := false;
  if trk[t].fill then
    trk[t].state := T_MEMRD;
  else
    trk[t].state := T_FINISH;
  endif;
end;

-- Line data of a way, from the data array when it has one
function way_value(w: WayIdx; e: Entry): Value;
begin
  if DATA_ARRAY then
    return dram[w];
  endif;
  return e.value;
end;

-- Data that a tracker holds for the line, apart from the array
function held_value(t: Trk): Value;
begin
  if DATA_ARRAY then
    return trk[t].data_value;
  endif;
  return trk[t].final.value;
end;

-- Decide the lookup at P4
procedure decide(s: Stage);
var
  t: Trk;
  l: Line;
  hit: boolean;
  hw: WayIdx;
  victim: WayIdx;
  found: boolean;
  e: Entry;
begin
  t := pipe[s].trk;
  l := trk[t].line;

  -- Views of ways that no tracker owns must be current
  for w: WayIdx do
    if !pipe[s].busy[w] then
      assert !pipe[s].stale[w] "lookup used a stale directory entry";
    endif;
  endfor;

  if pipe[s].chain then
    trk[t].state := T_CHAIN;
    trk[t].pred := pipe[s].pred;
    if CHAIN_WAKE & pipe[s].retired then
      trk[t].state := T_REENTER;
    endif;
    return;
  endif;
  if pipe[s].evb_wait then
    trk[t].state := T_EVBWAIT;
    if EVB_WAKE & pipe[s].evb_done then
      trk[t].state := T_REENTER;
    endif;
    return;
  endif;

  hit := false;
  hw := 0;
  for w: WayIdx do
    if pipe[s].view[w].state != ST_INVALID then
      if pipe[s].view[w].tag = l then
        assert pipe[s].view[w].state = ST_VALID "lookup hit a pending way of its own line";
        assert !pipe[s].busy[w] "lookup hit a way that a tracker owns";
        hit := true;
        hw := w;
      endif;
    endif;
  endfor;

  if hit then
    trk[t].owns_way := true;
    trk[t].way := hw;
    e := pipe[s].view[hw];
    if trk[t].op = WB then
      if e.has_holder & e.holder = trk[t].core then
        -- WB_GO, the data arrives later
        trk[t].final := e;
        trk[t].state := T_SNOOP;
        trk[t].snoop_pending := false;
      else
        -- WB_STALE
        assert cores[trk[t].core][l].state = CWB_GIVEN "WB_STALE drops the only dirty copy";
        cores[trk[t].core][l].state := CI;
        cores[trk[t].core][l].outstanding := false;
        retire(t);
      endif;
    else
      trk[t].final := e;
      trk[t].data_value := way_value(hw, e);
      if e.has_holder & e.holder != trk[t].core then
        trk[t].snoop_pending := true;
        trk[t].snoop_core := e.holder;
      endif;
      trk[t].state := T_SNOOP;
      advance(t);
    endif;
    return;
  endif;

  -- Miss of a write-back
  if trk[t].op = WB then
    assert cores[trk[t].core][l].state = CWB_GIVEN "WB_STALE drops the only dirty copy";
    cores[trk[t].core][l].state := CI;
    cores[trk[t].core][l].outstanding := false;
    retire(t);
    return;
  endif;

  -- Victim choice: invalid candidate first, else the older way
  found := false;
  victim := 0;
  for w: WayIdx do
    if !found & in_mask(trk[t].mask, w) & !pipe[s].busy[w] & pipe[s].view[w].state = ST_INVALID then
      found := true;
      victim := w;
    endif;
  endfor;
  if !found then
    for w: WayIdx do
      if in_mask(trk[t].mask, w) & !pipe[s].busy[w] then
        if !found | w = pipe[s].lru then
          victim := w;
        endif;
        found := true;
      endif;
    endfor;
    if found then
      assert !pipe[s].lru_stale "victim chosen on stale replacement state";
    endif;
  endif;

  if !found then
    trk[t].state := T_NOWAY;
    -- A retirement after P3 would otherwise be missed
    if NOWAY_WAKE & pipe[s].retired then
      trk[t].state := T_REENTER;
    endif;
    return;
  endif;

  assert !exists u: Trk do active(u) & trk[u].owns_way & trk[u].way = victim endexists
    "victim is owned by a tracker";

  -- Allocate the victim as pending
  trk[t].owns_way := true;
  trk[t].way := victim;
  trk[t].fill := true;
  e := pipe[s].view[victim];
  if e.state = ST_VALID then
    trk[t].has_victim := true;
    trk[t].victim := e.tag;
    trk[t].victim_to_evb := e.dirty;
    trk[t].data_value := way_value(victim, e);
    if e.has_holder then
      trk[t].snoop_pending := true;
      trk[t].snoop_core := e.holder;
    endif;
  endif;
  clear_entry(e);
  e.state := ST_PENDING;
  e.tag := l;
  queue_write(victim, e, t);
  trk[t].state := T_SNOOP;
  advance(t);
end;

-- The directory as the RAM and its write queue hold it
function current(w: WayIdx): Entry;
var
  e: Entry;
begin
  e := ram[w];
  for i: WqIdx do
    if i < wq_count then
      if wq[i].way = w then
        e := wq[i].entry;
      endif;
    endif;
  endfor;
  return e;
end;

function same_line(v: WayIdx; w: WayIdx): boolean;
var
  a: Entry;
  b: Entry;
begin
  a := current(v);
  b := current(w);
  if a.state = ST_INVALID | b.state = ST_INVALID then
    return false;
  endif;
  return a.tag = b.tag;
end;

-- A way whose newest line has not reached the data array yet
function array_behind(w: WayIdx): boolean;
begin
  return (dq_valid & dq_way = w) |
         exists u: Trk do active(u) & trk[u].owns_way & trk[u].way = w & trk[u].arr_pending
         endexists;
end;

-- Dirty owners of the newest value of a line
function dirty_owners(l: Line): 0..10;
var
  n: 0..10;
  e: Entry;
begin
  n := 0;
  for w: WayIdx do
    e := current(w);
    if e.state = ST_VALID & e.tag = l & e.dirty & way_value(w, e) = latest[l] &
       !array_behind(w) then
      n := n + 1;
    endif;
  endfor;
  for t: Trk do
    if active(t) & trk[t].has_victim & trk[t].victim = l & trk[t].victim_to_evb &
       trk[t].data_value = latest[l] then
      n := n + 1;
    endif;
    if active(t) & trk[t].buf_dirty & trk[t].line = l & held_value(t) = latest[l] then
      n := n + 1;
    endif;
  endfor;

  -- A queued array write whose tracker has retired
  if dq_valid & !(active(dq_trk) & trk[dq_trk].arr_queued) then
    e := current(dq_way);
    if e.state = ST_VALID & e.tag = l & e.dirty & dq_value = latest[l] then
      n := n + 1;
    endif;
  endif;
  if evb_valid & evb_line = l & evb_value = latest[l] then
    n := n + 1;
  endif;
  for c: Core do
    if cores[c][l].state = CM | cores[c][l].state = CWB then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

startstate
begin
  for w: WayIdx do
    clear_entry(ram[w]);
  endfor;
  ram_lru := 0;
  for i: WqIdx do
    wq[i].way := 0;
    clear_entry(wq[i].entry);
  endfor;
  wq_count := 0;
  lru_pending := false;
  lru_pending_value := 0;
  for s: Stage do
    clear_lookup(s);
  endfor;
  for t: Trk do
    clear_tracker(t);
  endfor;
  for c: Core do
    for l: Line do
      cores[c][l].state := CI;
      cores[c][l].value := 0;
      cores[c][l].outstanding := false;
    endfor;
  endfor;
  evb_valid := false;
  undefine evb_line;
  evb_value := 0;
  for l: Line do
    mem[l] := 0;
    latest[l] := 0;
  endfor;
  for w: WayIdx do
    dram[w] := 0;
  endfor;
  dq_valid := false;
  dq_way := 0;
  dq_value := 0;
  dq_trk := 0;
end;

-- Cores
ruleset c: Core; l: Line; t: Trk; m: Mask do
  rule "core requests a line"
    cores[c][l].state = CI & !cores[c][l].outstanding & trk[t].state = T_IDLE &
    (WAY0_MASKS | m = MASK_ALL)
  ==>
  begin
    for u: Trk do
      after[t][u] := active(u);
    endfor;
    trk[t].state := T_QUEUED;
    trk[t].op := RD;
    trk[t].core := c;
    trk[t].line := l;
    trk[t].mask := m;
    cores[c][l].outstanding := true;
  end;
endruleset;

ruleset c: Core; l: Line; t: Trk do
  rule "core writes back"
    cores[c][l].state = CM & !cores[c][l].outstanding & trk[t].state = T_IDLE
  ==>
  begin
    for u: Trk do
      after[t][u] := active(u);
    endfor;
    trk[t].state := T_QUEUED;
    trk[t].op := WB;
    trk[t].core := c;
    trk[t].line := l;
    trk[t].mask := MASK_ALL;
    cores[c][l].outstanding := true;
    cores[c][l].state := CWB;
  end;
endruleset;

ruleset c: Core; l: Line do
  rule "core stores"
    (cores[c][l].state = CE | cores[c][l].state = CM) & latest[l] < MAX_VALUE
  ==>
  begin
    assert cores[c][l].value = latest[l] "store to a stale copy";
    cores[c][l].state := CM;
    cores[c][l].value := cores[c][l].value + 1;
    latest[l] := cores[c][l].value;
  end;
endruleset;

-- Clock: every stage moves one step
rule "clock"
  true
==>
var
  t: Trk;
  entered: boolean;
  read: boolean;
  e: Entry;
begin
  -- P5: queue the replacement update
  if pipe[5].valid then
    queue_lru(pipe[5].lru);
  endif;

  -- P4: decide
  if pipe[4].valid then
    decide(4);
  endif;

  -- P3: add the ways that trackers own now
  if pipe[3].valid then
    for w: WayIdx do
      pipe[3].busy[w] := pipe[3].busy[w] | owned(w);
    endfor;
  endif;

  -- Shift the window
  pipe[5] := pipe[4];
  pipe[4] := pipe[3];
  pipe[3] := pipe[2];
  pipe[2] := pipe[1];
  clear_lookup(1);
  if pipe[5].valid then
    -- Replacement: the way just used becomes the most recent
    pipe[5].lru := (trk[pipe[5].trk].way + 1) % NUM_WAYS;
    if !trk[pipe[5].trk].owns_way then
      pipe[5].valid := false;
    endif;
  endif;

  -- P0 to P1: admit one lookup, re-entries first, behind the set interlock
  entered := false;
  read := false;
  if !pipe_busy() then
    for u: Trk do
      if !entered & trk[u].state = T_REENTER then
        entered := true;
        t := u;
        pipe[1].reentry := true;
      endif;
    endfor;
    for u: Trk do
      if !entered & trk[u].state = T_QUEUED then
        entered := true;
        t := u;
        pipe[1].reentry := false;
      endif;
    endfor;
  endif;
  if entered then
    read := true;
    pipe[1].valid := true;
    pipe[1].trk := t;
    trk[t].state := T_PIPE;

    -- Compare against trackers and the eviction buffer
    pipe[1].chain := false;
    for u: Trk do
      if u != t & active(u) & trk[u].state != T_QUEUED then
        if pipe[1].reentry then
          if working(u) & matches(u, t, trk[t].line) then
            pipe[1].pred := u;
            pipe[1].chain := true;
          endif;
        elsif trk[u].line = trk[t].line then
          if !pipe[1].chain | after[u][pipe[1].pred] then
            pipe[1].pred := u;
          endif;
          pipe[1].chain := true;
        endif;
      endif;
    endfor;
    if !pipe[1].chain & !pipe[1].reentry then
      for u: Trk do
        if matches(u, t, trk[t].line) then
          pipe[1].pred := u;
          pipe[1].chain := true;
        endif;
      endfor;
    endif;
    pipe[1].evb_wait := evb_valid & evb_line = trk[t].line;

    -- Read the RAM and take what is queued, and keep owned ways busy
    for w: WayIdx do
      pipe[1].view[w] := current(w);
      pipe[1].busy[w] := BUSY_FROM_P1 & owned(w);
    endfor;
    if lru_pending then
      pipe[1].lru := lru_pending_value;
    else
      pipe[1].lru := ram_lru;
    endif;
  endif;

  -- Drain one queued write when the bank is not read
  if !read & wq_count > 0 then
    ram[wq[0].way] := wq[0].entry;
    for i: WqIdx do
      if i + 1 < wq_count then
        wq[i] := wq[i + 1];
      endif;
    endfor;
    wq[wq_count - 1].way := 0;
    clear_entry(wq[wq_count - 1].entry);
    wq_count := wq_count - 1;
  elsif !read & lru_pending then
    ram_lru := lru_pending_value;
    lru_pending := false;
    lru_pending_value := 0;
  endif;

end;

-- Tracker work outside the pipeline
ruleset t: Trk do

  rule "snoop answered"
    trk[t].state = T_SNOOP & trk[t].snoop_pending
  ==>
  var
    c: Core;
    l: Line;
  begin
    c := trk[t].snoop_core;
    if trk[t].has_victim then
      l := trk[t].victim;
    else
      l := trk[t].line;
    endif;
    if cores[c][l].state = CM | cores[c][l].state = CWB then
      trk[t].data_value := cores[c][l].value;
      if trk[t].has_victim then
        trk[t].victim_to_evb := true;
      else
        trk[t].final.dirty := true;
        trk[t].final.value := cores[c][l].value;
        trk[t].data_value := cores[c][l].value;
        trk[t].buf_dirty := true;
        if DATA_ARRAY then
          trk[t].final.value := 0;
          trk[t].arr_pending := true;
        endif;
      endif;
    endif;
    if cores[c][l].state = CWB then
      cores[c][l].state := CWB_GIVEN;
    elsif cores[c][l].state != CWB_GIVEN then
      clear_core_line(c, l);
    endif;
    trk[t].snoop_pending := false;
    undefine trk[t].snoop_core;
    advance(t);
  end;

  rule "write-back data arrives"
    trk[t].state = T_SNOOP & trk[t].op = WB
  ==>
  var
    c: Core;
    l: Line;
  begin
    c := trk[t].core;
    l := trk[t].line;
    assert cores[c][l].state = CWB "WB_GO without the data";
    trk[t].final.dirty := true;
    trk[t].final.value := cores[c][l].value;
    trk[t].buf_dirty := true;
    if DATA_ARRAY then
      trk[t].final.value := 0;
      trk[t].data_value := cores[c][l].value;
      trk[t].arr_pending := true;
    endif;
    trk[t].final.has_holder := false;
    undefine trk[t].final.holder;
    clear_core_line(c, l);
    cores[c][l].outstanding := false;
    trk[t].state := T_FINISH;
  end;

  rule "memory returns fill data"
    trk[t].state = T_MEMRD
  ==>
  begin
    clear_entry(trk[t].final);
    trk[t].final.state := ST_VALID;
    trk[t].final.tag := trk[t].line;
    trk[t].final.value := mem[trk[t].line];
    trk[t].data_value := mem[trk[t].line];
    if DATA_ARRAY then
      trk[t].final.value := 0;
      trk[t].arr_pending := true;
    endif;
    trk[t].state := T_FINISH;
  end;

  -- Finish: the directory write, then data to the requester
  rule "tracker queues its finish write"
    !DATA_ARRAY & trk[t].state = T_FINISH & wq_count < WQ_DEPTH
  ==>
  var
    c: Core;
    l: Line;
  begin
    c := trk[t].core;
    l := trk[t].line;
    if trk[t].op = RD then
      trk[t].final.has_holder := true;
      trk[t].final.holder := c;
      assert trk[t].data_value = latest[l] "requester got a stale value";
      cores[c][l].state := CE;
      cores[c][l].value := trk[t].data_value;
      cores[c][l].outstanding := false;
    endif;
    queue_write(trk[t].way, trk[t].final, t);
    trk[t].buf_dirty := false;
    trk[t].state := T_RETIRE;
  end;

  rule "tracker retires"
    trk[t].state = T_RETIRE
  ==>
  begin
    retire(t);
  end;

  -- With the data array, the final write, the DATA answer and the array
  -- write go in any order once the line is in the tracker
  rule "tracker queues its final write early"
    DATA_ARRAY & trk[t].state = T_FINISH & !trk[t].final_queued & wq_count < WQ_DEPTH
  ==>
  begin
    if trk[t].op = RD then
      trk[t].final.has_holder := true;
      trk[t].final.holder := trk[t].core;
    endif;
    queue_write(trk[t].way, trk[t].final, t);
    trk[t].final_queued := true;
    if !trk[t].arr_pending then
      trk[t].buf_dirty := false;
    endif;
  end;

  rule "tracker sends DATA"
    DATA_ARRAY & trk[t].state = T_FINISH & trk[t].op = RD & !trk[t].data_sent
  ==>
  var
    c: Core;
    l: Line;
  begin
    c := trk[t].core;
    l := trk[t].line;
    assert trk[t].data_value = latest[l] "requester got a stale value";
    cores[c][l].state := CE;
    cores[c][l].value := trk[t].data_value;
    cores[c][l].outstanding := false;
    trk[t].data_sent := true;
  end;

  rule "tracker queues its array write"
    DATA_ARRAY & trk[t].state = T_FINISH & trk[t].arr_pending & !trk[t].arr_queued & !dq_valid
  ==>
  begin
    dq_valid := true;
    dq_way := trk[t].way;
    dq_value := trk[t].data_value;
    dq_trk := t;
    trk[t].arr_queued := true;
  end;

  rule "tracker retires after its last step"
    DATA_ARRAY & trk[t].state = T_FINISH & trk[t].final_queued &
    (trk[t].op = WB | trk[t].data_sent) &
    (!trk[t].arr_pending | (!RETIRE_AFTER_WRITE & trk[t].arr_queued))
  ==>
  begin
    retire(t);
  end;

endruleset;

-- The data array takes the queued line in any cycle, because reads of other
-- sets can hold its bank for a while
rule "data array writes the queued line"
  dq_valid
==>
begin
  dram[dq_way] := dq_value;
  if trk[dq_trk].arr_queued & trk[dq_trk].way = dq_way then
    trk[dq_trk].arr_pending := false;
    trk[dq_trk].arr_queued := false;
    if trk[dq_trk].final_queued then
      trk[dq_trk].buf_dirty := false;
    endif;
  endif;
  dq_valid := false;
  dq_way := 0;
  dq_value := 0;
  dq_trk := 0;
end;

rule "memory acknowledges the eviction-buffer write"
  evb_valid
==>
begin
  mem[evb_line] := evb_value;
  evb_valid := false;
  undefine evb_line;
  evb_value := 0;
  for t: Trk do
    if trk[t].state = T_EVBWAIT then
      trk[t].state := T_REENTER;
    endif;
    advance(t);
  endfor;
  for s: Stage do
    if pipe[s].valid then
      pipe[s].evb_done := true;
    endif;
  endfor;
end;

invariant "no two ways hold one line"
  forall v: WayIdx do forall w: WayIdx do
    v != w -> !same_line(v, w)
  endforall endforall;

invariant "at most one core owns a line"
  forall l: Line do forall c: Core do forall o: Core do
    (c != o & (cores[c][l].state = CE | cores[c][l].state = CM)) ->
      (cores[o][l].state != CE & cores[o][l].state != CM)
  endforall endforall endforall;

invariant "every owned copy holds the newest value"
  forall l: Line do forall c: Core do
    (cores[c][l].state = CE | cores[c][l].state = CM) -> cores[c][l].value = latest[l]
  endforall endforall;

invariant "dirty data is in exactly one place until memory has it"
  forall l: Line do
    (latest[l] != mem[l] -> dirty_owners(l) = 1) &
    (latest[l] = mem[l] -> dirty_owners(l) = 0)
  endforall;

liveness "every tracker can retire"
  forall t: Trk do trk[t].state = T_IDLE endforall;
