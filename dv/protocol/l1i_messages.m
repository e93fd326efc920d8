-- L1 I-cache fill and invalidation protocol, one atomic rule per message.
--
-- Data is a version number per line. The ghost floor is the oldest version a
-- fetch starting now may be given. It rises when an invalidation is
-- acknowledged and when fence.i is taken. The ghost acked is the version of
-- the last acknowledged invalidation.

const
  NumLine: 1;
  NumAlias: 2;
  NumMshr: 2;
  MaxVer: 1;
  InvDepth: 1;

  -- Design review finding R10: a late miss never attaches to a marked MSHR.
  -- The planted run sets this to true and must fail.
  AttachToMarked: false;

type
  LineId: scalarset(NumLine);
  AliasId: scalarset(NumAlias);
  MshrId: 0..NumMshr - 1;
  Ver: 0..MaxVer;
  InvCount: 0..InvDepth;

  Copy: record
    valid: boolean;
    ver: Ver;
  end;

  UcLine: record
    valid: boolean;
    key: AliasId;
    ver: Ver;
  end;

  Build: record
    busy: boolean;
    line: LineId;
    key: AliasId;
    ver: Ver;
  end;

  MshrState: enum { MshrFree, MshrRequest, MshrSent, MshrHalf };

  Mshr: record
    state: MshrState;
    line: LineId;
    set: AliasId;
    marked: boolean;
    waiter: boolean;
    ver: Ver;
    poison: boolean;
  end;

  -- L2 view of one MSHR number. A beat is read from memory when it is
  -- sent and reaches the I-cache some time later.
  L2State: enum { L2Idle, L2Accepted, L2Beat0, L2Between, L2Beat1 };

  L2Slot: record
    state: L2State;
    line: LineId;
    ver: Ver;
    poison: boolean;
  end;

  InvMessage: record
    line: LineId;
    ver: Ver;
  end;

  InvEngine: record
    busy: boolean;
    line: LineId;
    ver: Ver;
    probed: array[AliasId] of boolean;
  end;

  FetchState: enum { FetchIdle, FetchMiss, FetchWait };

  Fetch: record
    state: FetchState;
    line: LineId;
    set: AliasId;
    mshr: MshrId;
    floor: Ver;
  end;

var
  memory: array[LineId] of Ver;
  floor: array[LineId] of Ver;
  acked: array[LineId] of Ver;
  icache: array[LineId] of array[AliasId] of Copy;
  uop_cache: array[LineId] of UcLine;
  build: Build;
  mshr: array[MshrId] of Mshr;
  l2: array[MshrId] of L2Slot;
  inv_queue: array[0..InvDepth - 1] of InvMessage;
  inv_count: InvCount;
  inv_engine: InvEngine;
  fetch: Fetch;

-- Helpers

procedure FreeMshr(m: MshrId);
begin
  mshr[m].state := MshrFree;
  undefine mshr[m].line;
  undefine mshr[m].set;
  mshr[m].marked := false;
  mshr[m].waiter := false;
  undefine mshr[m].ver;
  mshr[m].poison := false;
end;

procedure ClearCopy(l: LineId; a: AliasId);
begin
  icache[l][a].valid := false;
  undefine icache[l][a].ver;
end;

procedure ClearUc(l: LineId);
begin
  uop_cache[l].valid := false;
  undefine uop_cache[l].key;
  undefine uop_cache[l].ver;
end;

procedure DropBuild();
begin
  build.busy := false;
  undefine build.line;
  undefine build.key;
  undefine build.ver;
end;

procedure IdleFetch();
begin
  fetch.state := FetchIdle;
  undefine fetch.line;
  undefine fetch.set;
  undefine fetch.mshr;
  undefine fetch.floor;
end;

-- An eviction or an invalidation probe of (line, alias set) removes the copy,
-- the UC line built from it and a build in progress that read it.
procedure RemoveCopy(l: LineId; a: AliasId);
begin
  ClearCopy(l, a);
  if uop_cache[l].valid & uop_cache[l].key = a then
    ClearUc(l);
  end;
  if build.busy & build.line = l & build.key = a then
    DropBuild();
  end;
end;

procedure ClearWaiters();
begin
  for m: MshrId do
    mshr[m].waiter := false;
  end;
end;

function Min(x: Ver; y: Ver): Ver;
begin
  if x < y then
    return x;
  else
    return y;
  end;
end;

-- MSHR that a miss to line l may attach to, or NumMshr when there is none
function AttachTarget(l: LineId): 0..NumMshr;
begin
  for m: MshrId do
    if mshr[m].state != MshrFree & mshr[m].line = l
       & (AttachToMarked | !mshr[m].marked) then
      return m;
    end;
  end;
  return NumMshr;
end;

-- Free MSHR for a demand miss (any) or a prefetch (not MSHR 0), or NumMshr
function FreeTarget(demand: boolean): 0..NumMshr;
begin
  for m: MshrId do
    if mshr[m].state = MshrFree & (demand | m != 0) then
      return m;
    end;
  end;
  return NumMshr;
end;

function HasUnmarkedFill(l: LineId): boolean;
begin
  return exists m: MshrId do
    mshr[m].state != MshrFree & mshr[m].line = l & !mshr[m].marked
  endexists;
end;

procedure Deliver(v: Ver; poison: boolean);
begin
  -- poisoned bytes become faults, so their version does not matter
  if !poison then
    assert v >= fetch.floor "stale data delivered to a fetch";
  end;
end;

-- Reset

startstate "reset"
begin
  for l: LineId do
    memory[l] := 0;
    floor[l] := 0;
    acked[l] := 0;
    for a: AliasId do
      ClearCopy(l, a);
    end;
    ClearUc(l);
  end;
  DropBuild();
  for m: MshrId do
    FreeMshr(m);
    l2[m].state := L2Idle;
    undefine l2[m].line;
    undefine l2[m].ver;
    undefine l2[m].poison;
  end;
  for i: 0..InvDepth - 1 do
    undefine inv_queue[i];
  end;
  inv_count := 0;
  inv_engine.busy := false;
  undefine inv_engine.line;
  undefine inv_engine.ver;
  for a: AliasId do
    inv_engine.probed[a] := false;
  end;
  IdleFetch();
end;

-- Core: fetch, redirect, fence.i, stores

ruleset l: LineId; a: AliasId do
  rule "fetch lookup"
    fetch.state = FetchIdle
  ==>
  begin
    if uop_cache[l].valid then
      assert uop_cache[l].ver >= floor[l] "stale UC line delivered";
    elsif icache[l][a].valid then
      assert icache[l][a].ver >= floor[l] "stale I-cache line delivered";
    else
      fetch.state := FetchMiss;
      fetch.line := l;
      fetch.set := a;
      fetch.floor := floor[l];
    end;
  end;
end;

rule "fetch miss takes an MSHR"
  fetch.state = FetchMiss
  & (AttachTarget(fetch.line) != NumMshr | FreeTarget(true) != NumMshr)
==>
var
  m: 0..NumMshr;
begin
  m := AttachTarget(fetch.line);
  if m != NumMshr then
    mshr[m].waiter := true;
  else
    cover exists i: MshrId do
      mshr[i].state != MshrFree & mshr[i].line = fetch.line & mshr[i].marked
    endexists "a miss takes a fresh MSHR beside a marked one";
    m := FreeTarget(true);
    mshr[m].state := MshrRequest;
    mshr[m].line := fetch.line;
    mshr[m].set := fetch.set;
    mshr[m].marked := false;
    mshr[m].waiter := true;
    mshr[m].poison := false;
  end;
  fetch.state := FetchWait;
  fetch.mshr := m;
end;

rule "redirect"
  fetch.state != FetchIdle
==>
begin
  ClearWaiters();
  IdleFetch();
end;

-- fence.i reaches the front end after every older store has been made at the
-- L2, so every version written so far is the floor from now on.
rule "fence.i"
  true
==>
begin
  for l: LineId do
    for a: AliasId do
      ClearCopy(l, a);
    end;
    ClearUc(l);
    floor[l] := memory[l];
  end;
  cover build.busy "fence.i drops a build in progress";
  DropBuild();
  for m: MshrId do
    if mshr[m].state != MshrFree then
      mshr[m].marked := true;
    end;
  end;
  ClearWaiters();
  IdleFetch();
end;

ruleset l: LineId do
  rule "store made at the L2"
    memory[l] < MaxVer & inv_count < InvDepth
  ==>
  begin
    memory[l] := memory[l] + 1;
    inv_queue[inv_count].line := l;
    inv_queue[inv_count].ver := memory[l];
    inv_count := inv_count + 1;
  end;
end;

-- I-cache: prefetch, eviction, UC build

ruleset l: LineId; a: AliasId do
  rule "prefetch"
    !icache[l][a].valid & !HasUnmarkedFill(l) & FreeTarget(false) != NumMshr
  ==>
  var
    m: 0..NumMshr;
  begin
    m := FreeTarget(false);
    mshr[m].state := MshrRequest;
    mshr[m].line := l;
    mshr[m].set := a;
    mshr[m].marked := false;
    mshr[m].waiter := false;
    mshr[m].poison := false;
  end;

  rule "evict"
    icache[l][a].valid
  ==>
  begin
    RemoveCopy(l, a);
  end;

  rule "build starts"
    !build.busy & icache[l][a].valid
  ==>
  begin
    build.busy := true;
    build.line := l;
    build.key := a;
    build.ver := icache[l][a].ver;
  end;
end;

rule "build writes the UC line"
  build.busy
==>
begin
  uop_cache[build.line].valid := true;
  uop_cache[build.line].key := build.key;
  uop_cache[build.line].ver := build.ver;
  DropBuild();
end;

-- L2

ruleset m: MshrId do
  rule "L2 accepts a request"
    mshr[m].state = MshrRequest
  ==>
  begin
    if l2[m].state != L2Idle then
      error "request for an MSHR number the L2 still serves";
    end;
    mshr[m].state := MshrSent;
    l2[m].state := L2Accepted;
    l2[m].line := mshr[m].line;
  end;
end;

ruleset m: MshrId; p: boolean do
  rule "L2 sends beat 0"
    l2[m].state = L2Accepted
  ==>
  begin
    l2[m].state := L2Beat0;
    l2[m].ver := memory[l2[m].line];
    l2[m].poison := p;
  end;

  rule "L2 sends beat 1"
    l2[m].state = L2Between
  ==>
  begin
    l2[m].state := L2Beat1;
    l2[m].ver := memory[l2[m].line];
    l2[m].poison := p;
  end;
end;

-- I-cache: response channel, always ready

ruleset m: MshrId do
  rule "beat 0 arrives"
    l2[m].state = L2Beat0
  ==>
  begin
    if mshr[m].state != MshrSent then
      error "beat 0 for an MSHR that does not expect it";
    end;
    mshr[m].state := MshrHalf;
    mshr[m].ver := l2[m].ver;
    mshr[m].poison := l2[m].poison;
    l2[m].state := L2Between;
    undefine l2[m].ver;
    undefine l2[m].poison;
  end;

  rule "beat 1 arrives, fill completes"
    l2[m].state = L2Beat1
  ==>
  var
    v: Ver;
    bad: boolean;
  begin
    if mshr[m].state != MshrHalf then
      error "beat 1 for an MSHR that does not expect it";
    end;
    v := Min(mshr[m].ver, l2[m].ver);
    bad := mshr[m].poison | l2[m].poison;

    -- install
    -- A second fill of a line that its set already holds is legal (a miss
    -- that waited for an MSHR while a prefetch filled the line). The install
    -- rewrites the way that holds the line, so the set never has two copies.
    cover !mshr[m].marked & !bad & icache[mshr[m].line][mshr[m].set].valid
      "a fill rewrites a line that its set holds";
    if !mshr[m].marked & !bad then
      icache[mshr[m].line][mshr[m].set].valid := true;
      icache[mshr[m].line][mshr[m].set].ver := v;
    end;

    -- waiting fetch reads the line buffer
    if mshr[m].waiter then
      if fetch.state != FetchWait | fetch.mshr != m then
        error "MSHR waiter does not match the fetch";
      end;
      cover mshr[m].marked & !bad & v < floor[mshr[m].line]
        "a marked fill serves an old line to a fetch that waited before the mark";
      cover bad "a poisoned fill serves its waiting fetch";
      Deliver(v, bad);
      IdleFetch();
    end;

    FreeMshr(m);
    l2[m].state := L2Idle;
    undefine l2[m].line;
    undefine l2[m].ver;
    undefine l2[m].poison;
  end;
end;

-- I-cache: invalidation channel

rule "invalidation accepted"
  !inv_engine.busy & inv_count > 0
==>
begin
  inv_engine.busy := true;
  inv_engine.line := inv_queue[0].line;
  inv_engine.ver := inv_queue[0].ver;
  for a: AliasId do
    inv_engine.probed[a] := false;
  end;
  for i: 0..InvDepth - 1 do
    if i < inv_count - 1 then
      inv_queue[i] := inv_queue[i + 1];
    else
      undefine inv_queue[i];
    end;
  end;
  inv_count := inv_count - 1;

  -- in-flight fills of the line are marked when the request is accepted
  cover exists m: MshrId do
    mshr[m].state != MshrFree & mshr[m].line = inv_engine.line
  endexists "an invalidation marks a fill in flight";
  for m: MshrId do
    if mshr[m].state != MshrFree & mshr[m].line = inv_engine.line then
      mshr[m].marked := true;
    end;
  end;
end;

ruleset a: AliasId do
  rule "invalidation probes an alias set"
    inv_engine.busy & !inv_engine.probed[a]
  ==>
  begin
    cover build.busy & build.line = inv_engine.line & build.key = a
      "an invalidation drops a build in progress";
    RemoveCopy(inv_engine.line, a);
    inv_engine.probed[a] := true;
  end;
end;

rule "invalidation acknowledged"
  inv_engine.busy & forall a: AliasId do inv_engine.probed[a] endforall
==>
begin
  assert inv_engine.ver > acked[inv_engine.line]
    "invalidations acknowledged out of order";
  acked[inv_engine.line] := inv_engine.ver;
  if inv_engine.ver > floor[inv_engine.line] then
    floor[inv_engine.line] := inv_engine.ver;
  end;
  inv_engine.busy := false;
  undefine inv_engine.line;
  undefine inv_engine.ver;
  for a: AliasId do
    inv_engine.probed[a] := false;
  end;
end;

-- Properties

invariant "installed lines are fresh"
  forall l: LineId do
    forall a: AliasId do
      !icache[l][a].valid | icache[l][a].ver >= floor[l]
    endforall
  endforall;

invariant "UC lines are fresh"
  forall l: LineId do
    !uop_cache[l].valid | uop_cache[l].ver >= floor[l]
  endforall;

invariant "a waiting fetch owns its MSHR"
  fetch.state != FetchWait
  | (mshr[fetch.mshr].state != MshrFree & mshr[fetch.mshr].waiter
     & mshr[fetch.mshr].line = fetch.line);

invariant "at most one waiter"
  forall m: MshrId do
    !mshr[m].waiter | (fetch.state = FetchWait & fetch.mshr = m)
  endforall;

liveness "every request is answered"
  forall m: MshrId do
    mshr[m].state = MshrFree
  endforall;

liveness "every invalidation is acknowledged"
  !inv_engine.busy & inv_count = 0;

liveness "every waiting fetch is served"
  fetch.state = FetchIdle;
