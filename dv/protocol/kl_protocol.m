-- Core port message protocol

const
  NUM_CORES: 2;
  NUM_LINES: 2;
  NUM_GEN: 2;
  NUM_TRK: 3;
  NUM_EVB: 1;
  REQ_DEPTH: 1;
  MAX_VALUE: 1;
  -- Requests each core may send in one run
  BUDGET: 3;
  -- Further requests each core may send as atomics
  AT_EXTRA: 0;
  -- Set to true to also answer hits with error-flagged data, which takes
  -- the run past five minutes
  HIT_DATA_ERRORS: false;
  -- Set to true to let write-backs and evicts take a general tracker when
  -- the write-back trackers are in use, as the slice does
  WB_FALLBACK: false;
  -- Set to true to let cores send far atomics
  ATOMICS: false;
  -- Set to true to let an atomic be refused at its read-modify-write, or meet
  -- an uncorrectable word in a clean line, which is then read from memory
  -- again
  AT_DATA_ERRORS: false;
  -- Set to false to send an error-flagged DATA_AT before the operand has
  -- arrived, which the core does not expect
  AT_ANSWER_WAITS: true;
  -- Set to false to keep an atomic's way owned while it runs again as a miss,
  -- which then waits for itself
  AT_REFETCH_FREES_WAY: true;
  -- Set to false to leave out memory write errors
  MEM_WRITE_ERRORS: true;

type
  Core: scalarset(NUM_CORES);
  Line: scalarset(NUM_LINES);
  Trk: 0..NUM_TRK-1;
  Evb: 0..NUM_EVB-1;
  Value: 0..MAX_VALUE;
  ReqIndex: 0..REQ_DEPTH-1;
  ReqCount: 0..REQ_DEPTH;
  Budget: 0..BUDGET + AT_EXTRA;
  Count: 0..20;

  ReqOp: enum { RD_SHARED, RD_UNIQUE, UPGRADE, WRITEBACK, EVICT, ATOMIC };
  CoreState: enum { CI, CS, CE, CM };
  Outstanding: enum { OUT_NONE, OUT_RDS, OUT_RDU, OUT_UPG, OUT_WB };
  WbState: enum { WB_EMPTY, WB_HELD, WB_GIVEN };
  -- Atomic at a core: sent, or operand sent after AT_GO
  AtState: enum { AT_IDLE, AT_SENT, AT_OPERAND };
  SnpOp: enum { SNP_SHARED, SNP_INV };
  DrspOp: enum { COMP, WB_GO, WB_STALE };
  DdatOp: enum { DATA_S, DATA_E, DATA_AT };
  WayState: enum { ST_INVALID, ST_VALID, ST_PENDING };
  TrkState: enum { T_IDLE, T_CHAIN, T_NOWAY, T_EVBWAIT, T_REENTER, T_SNOOP, T_SEND, T_ACK, T_WBDATA, T_RMW, T_OPWAIT };
  EvbState: enum { E_FREE, E_COLLECT, E_WRITE };

  CoreLine: record
    state: CoreState;
    value: Value;
    outstanding: Outstanding;
    wb: WbState;
    wb_value: Value;
    at: AtState;
  end;

  ReqMsg: record
    op: ReqOp;
    line: Line;
  end;

  SnpMsg: record
    valid: boolean;
    op: SnpOp;
    trk: Trk;
  end;

  DrspMsg: record
    valid: boolean;
    op: DrspOp;
    trk: Trk;
  end;

  DdatMsg: record
    valid: boolean;
    op: DdatOp;
    err: boolean;
    value: Value;
    trk: Trk;
  end;

  UrspMsg: record
    valid: boolean;
    shared: boolean;
    data: boolean;
    trk: Trk;
  end;

  AckMsg: record
    valid: boolean;
    trk: Trk;
  end;

  UdatMsg: record
    valid: boolean;
    value: Value;
    trk: Trk;
  end;

  AtMsg: record
    valid: boolean;
    trk: Trk;
  end;

  SnoopTrack: record
    pending: boolean;
    resp: boolean;
    kept: boolean;
    data_expected: boolean;
    data: boolean;
  end;

  Tracker: record
    state: TrkState;
    op: ReqOp;
    core: Core;
    line: Line;
    pred: Trk;
    has_pred: boolean;
    owns_way: boolean;
    is_fill: boolean;
    snp_op: SnpOp;
    snoop: array [Core] of SnoopTrack;
    answer: DdatOp;
    answer_comp: boolean;
    array_data: boolean;
    read_err: boolean;
    read_value: Value;
    has_victim: boolean;
    victim: Line;
    victim_dirty: boolean;
    victim_value: Value;
    victim_needs_evb: boolean;
    evb: Evb;
    has_evb: boolean;
    at_operand: boolean;
    at_err: boolean;
    at_old: Value;
  end;

  EvbEntry: record
    state: EvbState;
    line: Line;
    has_data: boolean;
    value: Value;
  end;

  Way: record
    state: WayState;
    tag: Line;
    dirty: boolean;
    excl: boolean;
    cv: array [Core] of boolean;
    value: Value;
  end;

var
  cores: array [Core] of array [Line] of CoreLine;
  req: array [Core] of array [ReqIndex] of ReqMsg;
  req_count: array [Core] of ReqCount;
  sent: array [Core] of Budget;
  snp: array [Core] of array [Line] of SnpMsg;
  drsp: array [Core] of array [Line] of DrspMsg;
  ddat: array [Core] of array [Line] of DdatMsg;
  ursp: array [Core] of array [Line] of UrspMsg;
  ack: array [Core] of array [Line] of AckMsg;
  udat: array [Core] of array [Line] of UdatMsg;
  atgo: array [Core] of array [Line] of AtMsg;
  atdat: array [Core] of array [Line] of AtMsg;
  trk: array [Trk] of Tracker;
  after: array [Trk] of array [Trk] of boolean;
  evb: array [Evb] of EvbEntry;
  way: Way;
  mem: array [Line] of Value;
  latest: array [Line] of Value;
  updates: array [Line] of Value;
  stored: array [Line] of boolean;

-- Clear a tracker so idle ones compare equal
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
  trk[t].pred := 0;
  trk[t].has_pred := false;
  trk[t].owns_way := false;
  trk[t].is_fill := false;
  trk[t].snp_op := SNP_SHARED;
  for c: Core do
    trk[t].snoop[c].pending := false;
    trk[t].snoop[c].resp := false;
    trk[t].snoop[c].kept := false;
    trk[t].snoop[c].data_expected := false;
    trk[t].snoop[c].data := false;
  endfor;
  trk[t].answer := DATA_S;
  trk[t].answer_comp := false;
  trk[t].array_data := false;
  trk[t].read_err := false;
  trk[t].read_value := 0;
  trk[t].has_victim := false;
  undefine trk[t].victim;
  trk[t].victim_dirty := false;
  trk[t].victim_value := 0;
  trk[t].victim_needs_evb := false;
  trk[t].evb := 0;
  trk[t].has_evb := false;
  trk[t].at_operand := false;
  trk[t].at_err := false;
  trk[t].at_old := 0;
end;

procedure clear_evb(e: Evb);
begin
  evb[e].state := E_FREE;
  undefine evb[e].line;
  evb[e].has_data := false;
  evb[e].value := 0;
end;

function is_general(t: Trk): boolean;
begin
  return t < NUM_GEN;
end;

function active(t: Trk): boolean;
begin
  return trk[t].state != T_IDLE;
end;

-- Whether a tracker other than t works on line l, as request or victim
function matches(u: Trk; t: Trk; l: Line): boolean;
begin
  if u = t | !active(u) then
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

-- Whether a tracker has passed its lookup and works on its lines
function working(u: Trk): boolean;
begin
  return trk[u].state = T_SNOOP | trk[u].state = T_SEND | trk[u].state = T_ACK | trk[u].state = T_WBDATA |
         trk[u].state = T_RMW | trk[u].state = T_OPWAIT;
end;

function evb_holds(l: Line): boolean;
begin
  for e: Evb do
    if evb[e].state != E_FREE then
      if evb[e].line = l then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function way_owned(): boolean;
begin
  return exists u: Trk do active(u) & trk[u].owns_way endexists;
end;

function snoops_done(t: Trk): boolean;
begin
  return forall c: Core do
    !trk[t].snoop[c].pending
  endforall;
end;

-- Send one snoop and record it
procedure send_snoop(t: Trk; c: Core; l: Line; op: SnpOp);
begin
  assert !snp[c][l].valid "second snoop of a line at one core";
  snp[c][l].valid := true;
  snp[c][l].op := op;
  snp[c][l].trk := t;
  trk[t].snoop[c].pending := true;
  trk[t].snoop[c].resp := false;
  trk[t].snoop[c].data := false;
  trk[t].snoop[c].data_expected := false;
  trk[t].snoop[c].kept := false;
  trk[t].snp_op := op;
end;

function free_evb(var found: boolean): Evb;
begin
  found := false;
  for e: Evb do
    if evb[e].state = E_FREE then
      found := true;
      return e;
    endif;
  endfor;
  return 0;
end;

-- Reserve an eviction-buffer entry for the victim when one is free
procedure reserve_evb(t: Trk);
var
  found: boolean;
  e: Evb;
begin
  e := free_evb(found);
  if found then
    evb[e].state := E_COLLECT;
    evb[e].line := trk[t].victim;
    evb[e].has_data := trk[t].victim_dirty;
    if trk[t].victim_dirty then
      evb[e].value := trk[t].victim_value;
    else
      evb[e].value := 0;
    endif;
    trk[t].evb := e;
    trk[t].has_evb := true;
    trk[t].victim_needs_evb := false;
    trk[t].victim_dirty := false;
    trk[t].victim_value := 0;
  else
    trk[t].victim_needs_evb := true;
  endif;
end;

-- Retire a tracker and wake whoever waits on it
procedure retire(t: Trk);
begin
  for u: Trk do
    if active(u) & u != t then
      if trk[u].state = T_CHAIN & trk[u].pred = t then
        trk[u].state := T_REENTER;
        trk[u].has_pred := false;
        trk[u].pred := 0;
      endif;
      if trk[u].state = T_NOWAY then
        trk[u].state := T_REENTER;
      endif;
    endif;
  endfor;
  clear_tracker(t);
end;

-- Look a tracker's line up, as the pipeline does at P1 to P4
procedure lookup(t: Trk; reentry: boolean);
var
  found: boolean;
  tail: Trk;
  l: Line;
  c: Core;
  others: boolean;
  holder_other: boolean;
begin
  l := trk[t].line;
  c := trk[t].core;

  -- Chain behind the youngest tracker that requested the line, else behind
  -- the tracker evicting it. A re-entry only looks at trackers working on
  -- the line, because the line may have become a victim while it waited.
  found := false;
  tail := 0;
  for u: Trk do
    if u != t & active(u) then
      if reentry then
        if working(u) & matches(u, t, l) then
          tail := u;
          found := true;
        endif;
      elsif trk[u].line = l then
        if !found | after[u][tail] then
          tail := u;
        endif;
        found := true;
      endif;
    endif;
  endfor;
  if !found & !reentry then
    for u: Trk do
      if matches(u, t, l) then
        tail := u;
        found := true;
      endif;
    endfor;
  endif;
  if found then
    trk[t].state := T_CHAIN;
    trk[t].pred := tail;
    trk[t].has_pred := true;
    return;
  endif;
  trk[t].has_pred := false;
  trk[t].pred := 0;

  -- Wait for a write of the line still in the eviction buffer
  if evb_holds(l) then
    trk[t].state := T_EVBWAIT;
    return;
  endif;

  assert !(way.state = ST_PENDING & way.tag = l) "lookup found its own line pending";

  if way.state = ST_VALID & way.tag = l then
    -- Hit
    assert !way_owned() "hit on a way that another tracker owns";
    others := exists o: Core do o != c & way.cv[o] endexists;
    switch trk[t].op
    case RD_SHARED:
      holder_other := way.excl & others;
      trk[t].owns_way := true;
      if holder_other then
        for o: Core do
          if o != c & way.cv[o] then
            send_snoop(t, o, l, SNP_SHARED);
          endif;
        endfor;
        trk[t].state := T_SNOOP;
      else
        trk[t].array_data := true;
        if others then
          trk[t].answer := DATA_S;
        else
          trk[t].answer := DATA_E;
        endif;
        trk[t].state := T_SEND;
      endif;
    case RD_UNIQUE, UPGRADE:
      trk[t].owns_way := true;
      trk[t].answer := DATA_E;
      trk[t].answer_comp := (trk[t].op = UPGRADE) & way.cv[c];
      for o: Core do
        if o != c & way.cv[o] then
          send_snoop(t, o, l, SNP_INV);
        endif;
      endfor;
      if snoops_done(t) then
        trk[t].array_data := !trk[t].answer_comp;
        trk[t].state := T_SEND;
      else
        trk[t].state := T_SNOOP;
      endif;
    case WRITEBACK:
      trk[t].owns_way := true;
      trk[t].state := T_SEND;
    case EVICT:
      way.cv[c] := false;
      if !exists o: Core do way.cv[o] endexists then
        way.excl := false;
      endif;
      retire(t);
    case ATOMIC:
      -- Invalidate every holder, the requester included
      trk[t].owns_way := true;
      for o: Core do
        if way.cv[o] then
          send_snoop(t, o, l, SNP_INV);
        endif;
      endfor;
      if snoops_done(t) then
        trk[t].state := T_RMW;
      else
        trk[t].state := T_SNOOP;
      endif;
    endswitch;
    return;
  endif;

  -- Miss
  switch trk[t].op
  case WRITEBACK:
    trk[t].state := T_SEND;
    return;
  case EVICT:
    retire(t);
    return;
  else
  endswitch;

  if way_owned() then
    trk[t].state := T_NOWAY;
    return;
  endif;

  -- Allocate the way and back-invalidate its line
  trk[t].owns_way := true;
  trk[t].is_fill := true;
  trk[t].answer := DATA_E;
  trk[t].answer_comp := false;
  if way.state = ST_VALID then
    trk[t].has_victim := true;
    trk[t].victim := way.tag;
    trk[t].victim_dirty := way.dirty;
    if way.dirty then
      trk[t].victim_value := way.value;
    else
      trk[t].victim_value := 0;
    endif;
    if way.dirty | way.excl then
      reserve_evb(t);
    endif;
    for o: Core do
      if way.cv[o] then
        send_snoop(t, o, way.tag, SNP_INV);
      endif;
    endfor;
  endif;
  way.state := ST_PENDING;
  way.tag := l;
  way.dirty := false;
  way.excl := false;
  for o: Core do
    way.cv[o] := false;
  endfor;
  way.value := 0;
  trk[t].state := T_SNOOP;
end;

-- Number of places that hold the newest dirty value of a line
function dirty_owners(l: Line): Count;
var
  n: Count;
begin
  n := 0;
  if way.state = ST_VALID & way.tag = l & way.dirty & way.value = latest[l] then
    n := n + 1;
  endif;
  for e: Evb do
    if evb[e].state != E_FREE & evb[e].line = l & evb[e].has_data & evb[e].value = latest[l] then
      n := n + 1;
    endif;
  endfor;
  for t: Trk do
    if active(t) & trk[t].has_victim & trk[t].victim = l & trk[t].victim_dirty & trk[t].victim_value = latest[l] then
      n := n + 1;
    endif;
  endfor;
  for c: Core do
    if cores[c][l].state = CM then
      n := n + 1;
    endif;
    if cores[c][l].wb = WB_HELD then
      n := n + 1;
    endif;
    if udat[c][l].valid & udat[c][l].value = latest[l] then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function snoop_in_flight(c: Core; l: Line): boolean;
begin
  return exists t: Trk do
    active(t) & trk[t].snoop[c].pending & !trk[t].snoop[c].resp &
    snp[c][l].valid & snp[c][l].trk = t
  endexists;
end;

function recorded(c: Core; l: Line): boolean;
begin
  return way.state = ST_VALID & way.tag = l & way.cv[c];
end;

function all_served(): boolean;
begin
  return (forall t: Trk do trk[t].state = T_IDLE endforall) &
    (forall e: Evb do evb[e].state = E_FREE endforall) &
    (forall c: Core do req_count[c] = 0 & forall l: Line do
       cores[c][l].outstanding = OUT_NONE & cores[c][l].at = AT_IDLE &
       !snp[c][l].valid & !drsp[c][l].valid & !ddat[c][l].valid & !ursp[c][l].valid &
       !ack[c][l].valid & !udat[c][l].valid & !atgo[c][l].valid & !atdat[c][l].valid
     endforall endforall);
end;

-- Find the newest value of a served line
function final_value(l: Line): Value;
begin
  for c: Core do
    if cores[c][l].state = CM then
      return cores[c][l].value;
    endif;
  endfor;
  if way.state = ST_VALID & way.tag = l then
    return way.value;
  endif;
  return mem[l];
end;

function next_value(v: Value): Value;
begin
  if v = MAX_VALUE then
    return 0;
  endif;
  return v + 1;
end;

startstate
begin
  for c: Core do
    for l: Line do
      cores[c][l].state := CI;
      cores[c][l].value := 0;
      cores[c][l].outstanding := OUT_NONE;
      cores[c][l].wb := WB_EMPTY;
      cores[c][l].wb_value := 0;
      cores[c][l].at := AT_IDLE;
      snp[c][l].valid := false;
      snp[c][l].op := SNP_SHARED;
      snp[c][l].trk := 0;
      drsp[c][l].valid := false;
      drsp[c][l].op := COMP;
      drsp[c][l].trk := 0;
      ddat[c][l].valid := false;
      ddat[c][l].op := DATA_S;
      ddat[c][l].err := false;
      ddat[c][l].value := 0;
      ddat[c][l].trk := 0;
      ursp[c][l].valid := false;
      ursp[c][l].shared := false;
      ursp[c][l].data := false;
      ursp[c][l].trk := 0;
      ack[c][l].valid := false;
      ack[c][l].trk := 0;
      udat[c][l].valid := false;
      udat[c][l].value := 0;
      udat[c][l].trk := 0;
      atgo[c][l].valid := false;
      atgo[c][l].trk := 0;
      atdat[c][l].valid := false;
      atdat[c][l].trk := 0;
    endfor;
    for i: ReqIndex do
      undefine req[c][i];
    endfor;
    req_count[c] := 0;
    sent[c] := 0;
  endfor;
  for t: Trk do
    clear_tracker(t);
  endfor;
  for e: Evb do
    clear_evb(e);
  endfor;
  way.state := ST_INVALID;
  undefine way.tag;
  way.dirty := false;
  way.excl := false;
  for c: Core do
    way.cv[c] := false;
  endfor;
  way.value := 0;
  for l: Line do
    mem[l] := 0;
    latest[l] := 0;
    updates[l] := 0;
    stored[l] := false;
  endfor;
end;

-- Core behaviour
ruleset c: Core; l: Line do

  rule "core sends a read or upgrade"
    cores[c][l].outstanding = OUT_NONE & cores[c][l].wb = WB_EMPTY & cores[c][l].at = AT_IDLE &
    (cores[c][l].state = CI | cores[c][l].state = CS) & req_count[c] < REQ_DEPTH
  & sent[c] < BUDGET
  ==>
  begin
    req[c][req_count[c]].line := l;
    if cores[c][l].state = CS then
      req[c][req_count[c]].op := UPGRADE;
      cores[c][l].outstanding := OUT_UPG;
    else
      req[c][req_count[c]].op := RD_SHARED;
      cores[c][l].outstanding := OUT_RDS;
    endif;
    sent[c] := sent[c] + 1;
    req_count[c] := req_count[c] + 1;
  end;

  rule "core sends a unique read"
    cores[c][l].outstanding = OUT_NONE & cores[c][l].wb = WB_EMPTY & cores[c][l].at = AT_IDLE &
    cores[c][l].state = CI & req_count[c] < REQ_DEPTH
  & sent[c] < BUDGET
  ==>
  begin
    req[c][req_count[c]].line := l;
    req[c][req_count[c]].op := RD_UNIQUE;
    cores[c][l].outstanding := OUT_RDU;
    sent[c] := sent[c] + 1;
    req_count[c] := req_count[c] + 1;
  end;

  rule "core writes back a modified line"
    cores[c][l].outstanding = OUT_NONE & cores[c][l].at = AT_IDLE & cores[c][l].state = CM & req_count[c] < REQ_DEPTH
  & sent[c] < BUDGET
  ==>
  begin
    req[c][req_count[c]].line := l;
    req[c][req_count[c]].op := WRITEBACK;
    cores[c][l].outstanding := OUT_WB;
    cores[c][l].wb := WB_HELD;
    cores[c][l].wb_value := cores[c][l].value;
    cores[c][l].state := CI;
    cores[c][l].value := 0;
    sent[c] := sent[c] + 1;
    req_count[c] := req_count[c] + 1;
  end;

  rule "core sends an atomic"
    ATOMICS & cores[c][l].at = AT_IDLE & cores[c][l].outstanding = OUT_NONE & req_count[c] < REQ_DEPTH
  & sent[c] < BUDGET + AT_EXTRA
  ==>
  begin
    req[c][req_count[c]].line := l;
    req[c][req_count[c]].op := ATOMIC;
    cores[c][l].at := AT_SENT;
    sent[c] := sent[c] + 1;
    req_count[c] := req_count[c] + 1;
  end;

  rule "core evicts a clean line"
    cores[c][l].outstanding = OUT_NONE & cores[c][l].at = AT_IDLE &
    (cores[c][l].state = CE | cores[c][l].state = CS) & req_count[c] < REQ_DEPTH
  & sent[c] < BUDGET
  ==>
  begin
    req[c][req_count[c]].line := l;
    req[c][req_count[c]].op := EVICT;
    cores[c][l].state := CI;
    cores[c][l].value := 0;
    sent[c] := sent[c] + 1;
    req_count[c] := req_count[c] + 1;
  end;

  rule "core drops a clean line silently"
    cores[c][l].outstanding = OUT_NONE & (cores[c][l].state = CE | cores[c][l].state = CS)
  ==>
  begin
    cores[c][l].state := CI;
    cores[c][l].value := 0;
  end;

  -- With atomics, a line is stored to once, so that its value never wraps
  rule "core stores"
    (cores[c][l].state = CE | cores[c][l].state = CM) & latest[l] < MAX_VALUE & !stored[l]
  ==>
  begin
    assert cores[c][l].value = latest[l] "store to a stale copy";
    cores[c][l].state := CM;
    cores[c][l].value := cores[c][l].value + 1;
    latest[l] := cores[c][l].value;
    updates[l] := next_value(updates[l]);
    stored[l] := ATOMICS;
  end;

  rule "core answers a snoop"
    snp[c][l].valid & !ursp[c][l].valid & !udat[c][l].valid
  ==>
  var
    shared: boolean;
    data: boolean;
  begin
    shared := false;
    data := false;
    if cores[c][l].wb = WB_HELD then
      data := true;
      udat[c][l].value := cores[c][l].wb_value;
      cores[c][l].wb := WB_GIVEN;
      cores[c][l].wb_value := 0;
    else
      switch cores[c][l].state
      case CM:
        data := true;
        udat[c][l].value := cores[c][l].value;
        if snp[c][l].op = SNP_SHARED then
          shared := true;
          cores[c][l].state := CS;
        else
          cores[c][l].state := CI;
          cores[c][l].value := 0;
        endif;
      case CE, CS:
        if snp[c][l].op = SNP_SHARED then
          shared := true;
          cores[c][l].state := CS;
        else
          cores[c][l].state := CI;
          cores[c][l].value := 0;
        endif;
      case CI:
      endswitch;
    endif;
    ursp[c][l].valid := true;
    ursp[c][l].shared := shared;
    ursp[c][l].data := data;
    ursp[c][l].trk := snp[c][l].trk;
    if data then
      udat[c][l].valid := true;
      udat[c][l].trk := snp[c][l].trk;
    endif;
    snp[c][l].valid := false;
    snp[c][l].op := SNP_SHARED;
    snp[c][l].trk := 0;
  end;

  rule "core takes a response"
    drsp[c][l].valid & !ack[c][l].valid & !udat[c][l].valid
  ==>
  begin
    switch drsp[c][l].op
    case COMP:
      assert cores[c][l].outstanding = OUT_UPG "COMP without an upgrade";
      assert cores[c][l].state = CS "COMP to a core that lost its copy";
      cores[c][l].state := CE;
      cores[c][l].outstanding := OUT_NONE;
      ack[c][l].valid := true;
      ack[c][l].trk := drsp[c][l].trk;
    case WB_GO:
      assert cores[c][l].outstanding = OUT_WB "WB_GO without a write-back";
      assert cores[c][l].wb = WB_HELD "WB_GO after the data was given to a snoop";
      udat[c][l].valid := true;
      udat[c][l].value := cores[c][l].wb_value;
      udat[c][l].trk := drsp[c][l].trk;
      cores[c][l].wb := WB_EMPTY;
      cores[c][l].wb_value := 0;
      cores[c][l].outstanding := OUT_NONE;
    case WB_STALE:
      assert cores[c][l].outstanding = OUT_WB "WB_STALE without a write-back";
      assert cores[c][l].wb = WB_GIVEN "WB_STALE drops the only dirty copy";
      cores[c][l].wb := WB_EMPTY;
      cores[c][l].wb_value := 0;
      cores[c][l].outstanding := OUT_NONE;
    endswitch;
    drsp[c][l].valid := false;
    drsp[c][l].op := COMP;
    drsp[c][l].trk := 0;
  end;

  rule "core takes AT_GO and sends its operand"
    atgo[c][l].valid & !atdat[c][l].valid
  ==>
  begin
    assert cores[c][l].at = AT_SENT "AT_GO without an atomic";
    atdat[c][l].valid := true;
    atdat[c][l].trk := atgo[c][l].trk;
    cores[c][l].at := AT_OPERAND;
    atgo[c][l].valid := false;
    atgo[c][l].trk := 0;
  end;

  rule "core takes DATA_AT"
    ddat[c][l].valid & ddat[c][l].op = DATA_AT
  ==>
  begin
    assert cores[c][l].at != AT_IDLE "DATA_AT without an atomic";
    assert cores[c][l].at = AT_OPERAND "DATA_AT before the core sent its operand";
    cores[c][l].at := AT_IDLE;
    ddat[c][l].valid := false;
    ddat[c][l].op := DATA_S;
    ddat[c][l].err := false;
    ddat[c][l].value := 0;
    ddat[c][l].trk := 0;
  end;

  rule "core takes data"
    ddat[c][l].valid & ddat[c][l].op != DATA_AT & !ack[c][l].valid
  ==>
  begin
    assert cores[c][l].outstanding = OUT_RDS | cores[c][l].outstanding = OUT_RDU |
           cores[c][l].outstanding = OUT_UPG "data without a read";
    assert !(cores[c][l].outstanding = OUT_RDU & ddat[c][l].op = DATA_S) "DATA_S for a unique read";
    assert !(cores[c][l].outstanding = OUT_UPG & ddat[c][l].op = DATA_S) "DATA_S for an upgrade";
    if ddat[c][l].err then
      cores[c][l].state := CI;
      cores[c][l].value := 0;
    else
      assert ddat[c][l].value = latest[l] "core read a stale value";
      cores[c][l].value := ddat[c][l].value;
      if ddat[c][l].op = DATA_S then
        cores[c][l].state := CS;
      else
        cores[c][l].state := CE;
      endif;
    endif;
    cores[c][l].outstanding := OUT_NONE;
    ack[c][l].valid := true;
    ack[c][l].trk := ddat[c][l].trk;
    ddat[c][l].valid := false;
    ddat[c][l].op := DATA_S;
    ddat[c][l].err := false;
    ddat[c][l].value := 0;
    ddat[c][l].trk := 0;
  end;

endruleset;

-- Admission of the head request of a core
ruleset c: Core; t: Trk do
  rule "slice admits a request"
    req_count[c] > 0 & trk[t].state = T_IDLE &
    (((req[c][0].op = WRITEBACK | req[c][0].op = EVICT) & (!is_general(t) | WB_FALLBACK)) |
     (req[c][0].op != WRITEBACK & req[c][0].op != EVICT & is_general(t)))
  ==>
  begin
    for u: Trk do
      after[t][u] := active(u);
    endfor;
    trk[t].op := req[c][0].op;
    trk[t].core := c;
    trk[t].line := req[c][0].line;
    for i: ReqIndex do
      if i + 1 < req_count[c] then
        req[c][i] := req[c][i + 1];
      endif;
    endfor;
    undefine req[c][REQ_DEPTH - 1];
    req_count[c] := req_count[c] - 1;

    -- Ask for the operand at allocation, also when the lookup chains
    if trk[t].op = ATOMIC then
      assert !atgo[c][trk[t].line].valid "second AT_GO of a line at one core";
      atgo[c][trk[t].line].valid := true;
      atgo[c][trk[t].line].trk := t;
    endif;
    lookup(t, false);
  end;
endruleset;

-- Tracker progress
ruleset t: Trk do

  rule "tracker re-enters"
    trk[t].state = T_REENTER
  ==>
  begin
    lookup(t, true);
  end;

  rule "eviction buffer write done, waiter re-enters"
    trk[t].state = T_EVBWAIT & !evb_holds(trk[t].line)
  ==>
  begin
    lookup(t, true);
  end;

  rule "victim gets an eviction-buffer entry"
    active(t) & trk[t].victim_needs_evb & exists e: Evb do evb[e].state = E_FREE endexists
  ==>
  begin
    reserve_evb(t);
  end;

  -- Finish the snoop phase once every answer is in. The memory read of a
  -- fill is taken here too, with or without an error response.
  ruleset err: boolean do
  rule "tracker finishes its snoops"
    trk[t].state = T_SNOOP & snoops_done(t) & !trk[t].victim_needs_evb &
    (trk[t].is_fill | !err)
  ==>
  var
    l: Line;
    c: Core;
    kept: boolean;
  begin
    l := trk[t].line;
    c := trk[t].core;
    if trk[t].is_fill then
      trk[t].read_err := err;
      if err then
        trk[t].read_value := 0;
      else
        trk[t].read_value := mem[l];
      endif;
      -- Hand the victim to memory and fill the way
      if trk[t].has_evb then
        if evb[trk[t].evb].has_data then
          evb[trk[t].evb].state := E_WRITE;
        else
          clear_evb(trk[t].evb);
        endif;
        trk[t].has_evb := false;
        trk[t].evb := 0;
      endif;
      trk[t].has_victim := false;
      undefine trk[t].victim;
      if trk[t].read_err then
        way.state := ST_INVALID;
        undefine way.tag;
        way.value := 0;
      else
        way.value := trk[t].read_value;
      endif;
      trk[t].answer := DATA_E;
      trk[t].array_data := false;
      trk[t].state := T_SEND;

      -- Write an atomic's fill to the array before its read-modify-write
      if trk[t].op = ATOMIC then
        if trk[t].read_err then
          trk[t].at_err := true;
        else
          way.state := ST_VALID;
          trk[t].state := T_RMW;
        endif;
      endif;
    elsif trk[t].op = ATOMIC then
      trk[t].state := T_RMW;
    else
      kept := exists o: Core do trk[t].snoop[o].kept endexists;
      if trk[t].op = RD_SHARED then
        if kept then
          trk[t].answer := DATA_S;
        else
          trk[t].answer := DATA_E;
        endif;
      endif;
      trk[t].array_data := !trk[t].answer_comp;
      trk[t].state := T_SEND;
    endif;
  end;
  endruleset;

  -- Send the answer and update the directory
  rule "tracker sends its answer"
    trk[t].state = T_SEND & !ddat[trk[t].core][trk[t].line].valid &
    (trk[t].op = ATOMIC | !drsp[trk[t].core][trk[t].line].valid) &
    (trk[t].op != ATOMIC | trk[t].at_operand | !AT_ANSWER_WAITS)
  ==>
  var
    l: Line;
    c: Core;
    others: boolean;
  begin
    l := trk[t].line;
    c := trk[t].core;
    switch trk[t].op
    case ATOMIC:
      ddat[c][l].valid := true;
      ddat[c][l].op := DATA_AT;
      ddat[c][l].err := trk[t].at_err;
      ddat[c][l].value := trk[t].at_old;
      ddat[c][l].trk := t;
      if trk[t].at_operand then
        retire(t);
      else
        trk[t].state := T_OPWAIT;
      endif;
    case WRITEBACK:
      drsp[c][l].valid := true;
      drsp[c][l].trk := t;
      if trk[t].owns_way & way.excl & way.cv[c] &
         !exists o: Core do o != c & way.cv[o] endexists then
        drsp[c][l].op := WB_GO;
        trk[t].state := T_WBDATA;
      else
        drsp[c][l].op := WB_STALE;
        retire(t);
      endif;
    else
      if trk[t].answer_comp then
        drsp[c][l].valid := true;
        drsp[c][l].op := COMP;
        drsp[c][l].trk := t;
        for o: Core do
          way.cv[o] := (o = c);
        endfor;
        way.excl := true;
      else
        ddat[c][l].valid := true;
        ddat[c][l].op := trk[t].answer;
        ddat[c][l].trk := t;
        if trk[t].is_fill then
          ddat[c][l].err := trk[t].read_err;
          if trk[t].read_err then
            ddat[c][l].value := 0;
          else
            ddat[c][l].value := trk[t].read_value;
            way.state := ST_VALID;
            for o: Core do
              way.cv[o] := (o = c);
            endfor;
            way.excl := true;
          endif;
        else
          ddat[c][l].err := false;
          ddat[c][l].value := way.value;
          if trk[t].answer = DATA_E then
            for o: Core do
              way.cv[o] := (o = c);
            endfor;
            way.excl := true;
          else
            way.cv[c] := true;
            way.excl := false;
          endif;
        endif;
      endif;
      trk[t].state := T_ACK;
    endswitch;
  end;

  -- Perform an atomic once its operand is in and the line is current
  rule "tracker performs its atomic"
    trk[t].state = T_RMW & trk[t].at_operand
  ==>
  var
    l: Line;
  begin
    l := trk[t].line;
    assert way.state = ST_VALID & way.tag = l "atomic on a line that is not in the array";
    assert !exists o: Core do way.cv[o] endexists "atomic while a core holds the line";
    trk[t].at_old := way.value;
    way.value := next_value(way.value);
    way.dirty := true;
    way.excl := false;
    latest[l] := way.value;
    updates[l] := next_value(updates[l]);
    trk[t].state := T_SEND;
  end;

  -- An undefined operation, a misaligned operand or an uncorrectable target
  -- word in a dirty line writes nothing and leaves the dirty bit as it was
  rule "atomic is refused"
    AT_DATA_ERRORS & trk[t].state = T_RMW & trk[t].at_operand
  ==>
  begin
    way.excl := false;
    trk[t].at_err := true;
    trk[t].state := T_SEND;
  end;

  -- Memory holds a good copy of a clean line, so the way is dropped without a
  -- write-back and the atomic runs again as a miss
  rule "atomic meets an uncorrectable word in a clean line"
    AT_DATA_ERRORS & trk[t].state = T_RMW & trk[t].at_operand & !way.dirty
  ==>
  begin
    assert mem[trk[t].line] = latest[trk[t].line] "clean line differs from memory";
    way.state := ST_INVALID;
    undefine way.tag;
    way.excl := false;
    way.value := 0;
    trk[t].owns_way := !AT_REFETCH_FREES_WAY;
    trk[t].is_fill := false;
    trk[t].state := T_REENTER;
  end;

  -- Hit data with an uncorrectable error
  rule "tracker sends hit data with the error flag"
    HIT_DATA_ERRORS & trk[t].state = T_SEND & !trk[t].is_fill & trk[t].array_data & trk[t].op != WRITEBACK &
    !ddat[trk[t].core][trk[t].line].valid
  ==>
  var
    l: Line;
    c: Core;
  begin
    l := trk[t].line;
    c := trk[t].core;
    ddat[c][l].valid := true;
    ddat[c][l].op := trk[t].answer;
    ddat[c][l].err := true;
    ddat[c][l].value := 0;
    ddat[c][l].trk := t;
    way.cv[c] := false;
    if trk[t].answer = DATA_E then
      way.excl := false;
    endif;
    trk[t].state := T_ACK;
  end;

endruleset;

-- Messages into the slice, always sunk
ruleset c: Core; l: Line do

  rule "slice takes a snoop response"
    ursp[c][l].valid
  ==>
  var
    t: Trk;
  begin
    t := ursp[c][l].trk;
    assert active(t) & trk[t].snoop[c].pending & !trk[t].snoop[c].resp "unexpected SNP_RESP";
    assert !(trk[t].snoop[c].data & !ursp[c][l].data) "snoop data without data in the response";
    assert !(trk[t].snp_op = SNP_INV & ursp[c][l].shared) "core kept a line after SNP_INV";
    trk[t].snoop[c].resp := true;
    trk[t].snoop[c].kept := ursp[c][l].shared;
    trk[t].snoop[c].data_expected := ursp[c][l].data;
    if !ursp[c][l].data | trk[t].snoop[c].data then
      trk[t].snoop[c].pending := false;
    endif;
    if !ursp[c][l].shared & !trk[t].is_fill then
      way.cv[c] := false;
    endif;
    ursp[c][l].valid := false;
    ursp[c][l].shared := false;
    ursp[c][l].data := false;
    ursp[c][l].trk := 0;
  end;

  rule "slice takes a COMP_ACK"
    ack[c][l].valid
  ==>
  var
    t: Trk;
  begin
    t := ack[c][l].trk;
    assert active(t) & trk[t].state = T_ACK & trk[t].core = c & trk[t].line = l "unexpected COMP_ACK";
    ack[c][l].valid := false;
    ack[c][l].trk := 0;
    retire(t);
  end;

  rule "slice takes AT_DATA"
    atdat[c][l].valid
  ==>
  var
    t: Trk;
  begin
    t := atdat[c][l].trk;
    assert active(t) & trk[t].op = ATOMIC & trk[t].core = c & trk[t].line = l & !trk[t].at_operand
      "unexpected AT_DATA";
    atdat[c][l].valid := false;
    atdat[c][l].trk := 0;
    trk[t].at_operand := true;
    if trk[t].state = T_OPWAIT then
      retire(t);
    endif;
  end;

  rule "slice takes a data line"
    udat[c][l].valid
  ==>
  var
    t: Trk;
  begin
    t := udat[c][l].trk;
    assert active(t) "data for an idle tracker";
    if trk[t].state = T_WBDATA then
      assert trk[t].core = c & trk[t].line = l "write-back data from the wrong core";
      way.value := udat[c][l].value;
      way.dirty := true;
      way.cv[c] := false;
      way.excl := false;
      retire(t);
    else
      assert trk[t].snoop[c].pending & !trk[t].snoop[c].data "unexpected snoop data";
      assert !(trk[t].snoop[c].resp & !trk[t].snoop[c].data_expected) "snoop data after a response without data";
      trk[t].snoop[c].data := true;
      if trk[t].snoop[c].resp then
        trk[t].snoop[c].pending := false;
      endif;
      if trk[t].is_fill then
        if trk[t].has_evb then
          evb[trk[t].evb].has_data := true;
          evb[trk[t].evb].value := udat[c][l].value;
        else
          trk[t].victim_dirty := true;
          trk[t].victim_value := udat[c][l].value;
        endif;
      else
        way.value := udat[c][l].value;
        way.dirty := true;
      endif;
    endif;
    udat[c][l].valid := false;
    udat[c][l].value := 0;
    udat[c][l].trk := 0;
  end;

endruleset;

-- Keep a finished run from counting as a deadlock. Every request is bounded
-- by the budget, so a state with no enabled rule other than this one is a
-- deadlock of the protocol.
rule "everything is served"
  all_served()
==>
begin
end;

-- Memory writes of the eviction buffer
ruleset e: Evb do
  rule "memory acknowledges a write"
    evb[e].state = E_WRITE
  ==>
  begin
    mem[evb[e].line] := evb[e].value;
    clear_evb(e);
  end;

  rule "memory answers a write with an error"
    MEM_WRITE_ERRORS & evb[e].state = E_WRITE
  ==>
  begin
    -- The line is lost, so the newest value and the count fall back to memory
    latest[evb[e].line] := mem[evb[e].line];
    updates[evb[e].line] := mem[evb[e].line];
    clear_evb(e);
  end;
endruleset;

-- Ownership
invariant "at most one core holds a line in E or M"
  forall l: Line do forall c: Core do forall o: Core do
    (c != o & (cores[c][l].state = CE | cores[c][l].state = CM)) ->
      cores[o][l].state = CI
  endforall endforall endforall;

invariant "the core-valid vector covers every copy"
  forall l: Line do forall c: Core do
    (cores[c][l].state != CI | cores[c][l].wb = WB_HELD) ->
      (recorded(c, l) | snoop_in_flight(c, l))
  endforall endforall;

invariant "an exclusive copy is recorded as exclusive"
  forall l: Line do forall c: Core do
    ((cores[c][l].state = CE | cores[c][l].state = CM | cores[c][l].wb = WB_HELD) &
     !snoop_in_flight(c, l)) ->
      (recorded(c, l) & way.excl)
  endforall endforall;

-- Data
invariant "every core copy holds the newest value"
  forall l: Line do forall c: Core do
    cores[c][l].state != CI -> cores[c][l].value = latest[l]
  endforall endforall;

invariant "dirty data is in exactly one place until memory has it"
  forall l: Line do
    (latest[l] != mem[l] -> dirty_owners(l) = 1) &
    (latest[l] = mem[l] -> dirty_owners(l) = 0)
  endforall;

invariant "the final value of every line counts its updates"
  all_served() ->
    forall l: Line do final_value(l) = updates[l] endforall;

-- Reach every atomic case
cover "atomic invalidates its requester in S"
  !ATOMICS | exists t: Trk do active(t) & trk[t].op = ATOMIC &
    snp[trk[t].core][trk[t].line].valid & snp[trk[t].core][trk[t].line].trk = t &
    cores[trk[t].core][trk[t].line].state = CS endexists;

cover "atomic invalidates its requester in E"
  !ATOMICS | exists t: Trk do active(t) & trk[t].op = ATOMIC &
    snp[trk[t].core][trk[t].line].valid & snp[trk[t].core][trk[t].line].trk = t &
    cores[trk[t].core][trk[t].line].state = CE endexists;

cover "atomic invalidates its requester in M"
  !ATOMICS | exists t: Trk do active(t) & trk[t].op = ATOMIC &
    snp[trk[t].core][trk[t].line].valid & snp[trk[t].core][trk[t].line].trk = t &
    cores[trk[t].core][trk[t].line].state = CM endexists;

cover "atomic invalidates another core in M"
  !ATOMICS | exists t: Trk do exists c: Core do active(t) & trk[t].op = ATOMIC & c != trk[t].core &
    snp[c][trk[t].line].valid & snp[c][trk[t].line].trk = t & cores[c][trk[t].line].state = CM
  endexists endexists;

cover "atomic takes data from a write-back buffer"
  !ATOMICS | exists t: Trk do exists c: Core do active(t) & trk[t].op = ATOMIC &
    snp[c][trk[t].line].valid & snp[c][trk[t].line].trk = t & cores[c][trk[t].line].wb = WB_HELD
  endexists endexists;

cover "atomic chained behind a write-back"
  !ATOMICS | exists t: Trk do trk[t].state = T_CHAIN & trk[t].op = ATOMIC &
    trk[trk[t].pred].op = WRITEBACK endexists;

cover "atomic chained behind an atomic with its operand in"
  !ATOMICS | exists t: Trk do trk[t].state = T_CHAIN & trk[t].op = ATOMIC & trk[t].at_operand &
    trk[trk[t].pred].op = ATOMIC endexists;

cover "atomic misses and evicts a dirty victim"
  !ATOMICS | exists t: Trk do active(t) & trk[t].op = ATOMIC & trk[t].has_evb endexists;

cover "atomic waits for the eviction buffer"
  !ATOMICS | exists t: Trk do trk[t].state = T_EVBWAIT & trk[t].op = ATOMIC endexists;

cover "atomic waits for a way"
  !ATOMICS | exists t: Trk do trk[t].state = T_NOWAY & trk[t].op = ATOMIC endexists;

cover "fill error waits for the operand"
  !ATOMICS | exists t: Trk do trk[t].state = T_SEND & trk[t].op = ATOMIC & trk[t].at_err &
    !trk[t].at_operand & atgo[trk[t].core][trk[t].line].valid endexists;

cover "everything served after three updates of a line"
  !ATOMICS | (all_served() & exists l: Line do updates[l] = 3 endexists);

cover "atomic runs again as a miss after an uncorrectable word"
  !AT_DATA_ERRORS | exists t: Trk do trk[t].state = T_REENTER & trk[t].op = ATOMIC & trk[t].at_operand endexists;

cover "atomic is refused"
  !AT_DATA_ERRORS | exists t: Trk do trk[t].state = T_SEND & trk[t].op = ATOMIC & trk[t].at_err & trk[t].at_operand endexists;
