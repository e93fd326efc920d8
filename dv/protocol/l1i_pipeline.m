-- L1 I-cache miss, fill and install pipeline, one rule firing per cycle.
--
-- The cycle rule builds the next state n from the registered state s and the
-- inputs that its ruleset picks. Data is a version number, and the ghost floor
-- is the oldest version a fetch entering f0 now may be given.

const
  NumSet: 2;
  NumMshr: 2;
  MaxVer: 1;
  InvDepth: 1;

  -- Design review finding R10: a late miss never attaches to a marked MSHR.
  -- The planted run sets this to true and must fail.
  AttachToMarked: false;

type
  SetId: 0..NumSet - 1;
  MshrId: 0..NumMshr - 1;
  Ver: 0..MaxVer;

  Copy: record
    valid: boolean;
    ver: Ver;
  end;

  MshrState: enum { MshrFree, MshrRequest, MshrSent, MshrHalf, MshrFull };

  Mshr: record
    state: MshrState;
    set: SetId;
    marked: boolean;
    ver: Ver;
  end;

  L2State: enum { L2Idle, L2Pending, L2Half };

  F1: record
    busy: boolean;
    set: SetId;
    floor: Ver;
  end;

  F2State: enum { F2Empty, F2Compare, F2Retry, F2Wait };

  F2: record
    state: F2State;
    set: SetId;
    floor: Ver;
    hit: boolean;
    ver: Ver;
    mshr: MshrId;
  end;

  Prefetch: record
    busy: boolean;
    set: SetId;
    present: boolean;
  end;

  InvEngine: record
    busy: boolean;
    ver: Ver;
    read_next: 0..NumSet;
    compare_busy: boolean;
    compare_set: SetId;
    compare_hit: boolean;
  end;

  State: record
    memory: Ver;
    floor: Ver;
    acked: Ver;
    tags: array[SetId] of Copy;
    mshr: array[MshrId] of Mshr;
    l2: array[MshrId] of L2State;
    inv_queue: array[0..InvDepth - 1] of Ver;
    inv_count: 0..InvDepth;
    inv: InvEngine;
    f1: F1;
    f2: F2;
    prefetch: Prefetch;
  end;

  -- Cycle inputs, packed into small ranges so that few rule instances are
  -- tried per state. Front: 0 none, 1 + set a fetch, 1 + NumSet + set a
  -- prefetch. L2: 0 none, 1 accept the presented request, 2 + mshr a beat.
  FrontInput: 0..2 * NumSet;
  L2Input: 0..1 + NumMshr;
  EnvInput: enum { EnvNone, EnvStore, EnvInvalidate };
  BackInput: enum { BackNone, BackRedirect, BackFence };

var
  s: State;

-- Helpers

function Min(x: Ver; y: Ver): Ver;
begin
  if x < y then
    return x;
  else
    return y;
  end;
end;

procedure FreeMshr(var m: Mshr);
begin
  m.state := MshrFree;
  undefine m.set;
  m.marked := false;
  undefine m.ver;
end;

procedure ClearF1(var f: F1);
begin
  f.busy := false;
  undefine f.set;
  undefine f.floor;
end;

procedure ClearF2(var f: F2);
begin
  f.state := F2Empty;
  undefine f.set;
  undefine f.floor;
  undefine f.hit;
  undefine f.ver;
  undefine f.mshr;
end;

procedure ClearPrefetch(var p: Prefetch);
begin
  p.busy := false;
  undefine p.set;
  undefine p.present;
end;

procedure ClearInv(var e: InvEngine);
begin
  e.busy := false;
  undefine e.ver;
  e.read_next := NumSet;
  e.compare_busy := false;
  undefine e.compare_set;
  undefine e.compare_hit;
end;

-- Request channel arbitration: lowest MSHR with a request, or NumMshr
function Presented(): 0..NumMshr;
begin
  for m: MshrId do
    if s.mshr[m].state = MshrRequest then
      return m;
    end;
  end;
  return NumMshr;
end;

-- MSHR CAM for a demand miss. An MSHR in its install cycle frees at the end
-- of it, so it takes no new waiter and the miss sends a fresh reques.
function AttachTarget(): 0..NumMshr;
begin
  for m: MshrId do
    if s.mshr[m].state != MshrFree & s.mshr[m].state != MshrFull
       & (AttachToMarked | !s.mshr[m].marked) then
      return m;
    end;
  end;
  return NumMshr;
end;

function F2Frees(): boolean;
begin
  switch s.f2.state
  case F2Empty:
    return true;
  case F2Compare:
    return s.f2.hit;
  case F2Wait:
    return s.mshr[s.f2.mshr].state = MshrFull;
  else
    return false;
  end;
end;

function FreeTarget(demand: boolean; taken: 0..NumMshr): 0..NumMshr;
begin
  for m: MshrId do
    if s.mshr[m].state = MshrFree & m != taken & (demand | m != 0) then
      return m;
    end;
  end;
  return NumMshr;
end;

procedure Allocate(var m: Mshr; set: SetId);
begin
  m.state := MshrRequest;
  m.set := set;
  m.marked := false;
  undefine m.ver;
end;

procedure Deliver(v: Ver; floor: Ver);
begin
  assert v >= floor "stale data delivered to a fetch";
end;

-- One clock cycle

procedure Cycle(front: FrontInput; l2_in: L2Input; env: EnvInput;
                back: BackInput);
var
  n: State;
  fetch: boolean;
  prefetch: boolean;
  front_set: SetId;
  l2_accept: boolean;
  l2_beat: boolean;
  l2_mshr: MshrId;
  store: boolean;
  inv_valid: boolean;
  flush: boolean;
  inv_accept: boolean;
  f2_free: boolean;
  f1_moves: boolean;
  taken: 0..NumMshr;
  m: 0..NumMshr;
begin
  n := s;
  fetch := front >= 1 & front <= NumSet;
  prefetch := front > NumSet;
  if fetch then
    front_set := front - 1;
  elsif prefetch then
    front_set := front - 1 - NumSet;
  end;
  l2_accept := l2_in = 1;
  l2_beat := l2_in >= 2;
  if l2_beat then
    l2_mshr := l2_in - 2;
  end;
  store := env = EnvStore;
  inv_valid := env = EnvInvalidate;
  flush := back != BackNone;
  inv_accept := inv_valid & !s.inv.busy & s.inv_count > 0;
  taken := NumMshr;

  -- L2 side
  if l2_accept then
    m := Presented();
    if s.l2[m] != L2Idle then
      error "request for an MSHR number the L2 still serves";
    end;
    n.l2[m] := L2Pending;
    n.mshr[m].state := MshrSent;
  end;

  if l2_beat then
    switch s.mshr[l2_mshr].state
    case MshrSent:
      if s.l2[l2_mshr] != L2Pending then
        error "beat 0 out of turn";
      end;
      n.mshr[l2_mshr].state := MshrHalf;
      n.mshr[l2_mshr].ver := s.memory;
      n.l2[l2_mshr] := L2Half;
    case MshrHalf:
      if s.l2[l2_mshr] != L2Half then
        error "beat 1 out of turn";
      end;
      n.mshr[l2_mshr].state := MshrFull;
      n.mshr[l2_mshr].ver := Min(s.mshr[l2_mshr].ver, s.memory);
      n.l2[l2_mshr] := L2Idle;
    else
      error "beat for an MSHR that does not expect one";
    end;
  end;

  -- Invalidation probe: read one alias set a cycle, compare the next
  if s.inv.compare_busy & s.inv.compare_hit then
    n.tags[s.inv.compare_set].valid := false;
    undefine n.tags[s.inv.compare_set].ver;
  end;
  if s.inv.busy & s.inv.read_next < NumSet then
    n.inv.compare_busy := true;
    n.inv.compare_set := s.inv.read_next;
    n.inv.compare_hit := s.tags[s.inv.read_next].valid;
    n.inv.read_next := s.inv.read_next + 1;
  else
    n.inv.compare_busy := false;
    undefine n.inv.compare_set;
    undefine n.inv.compare_hit;
  end;
  if s.inv.busy & s.inv.read_next = NumSet & s.inv.compare_busy
     & s.inv.compare_set = NumSet - 1 then
    -- acknowledge pulse
    assert s.inv.ver > s.acked "invalidations acknowledged out of order";
    n.acked := s.inv.ver;
    if s.inv.ver > s.floor then
      n.floor := s.inv.ver;
    end;
    ClearInv(n.inv);
  end;

  if inv_accept then
    n.inv.busy := true;
    n.inv.ver := s.inv_queue[0];
    n.inv.read_next := 0;
    for i: 0..InvDepth - 1 do
      if i < s.inv_count - 1 then
        n.inv_queue[i] := n.inv_queue[i + 1];
      else
        undefine n.inv_queue[i];
      end;
    end;
    n.inv_count := n.inv_count - 1;
  end;

  -- a store is followed by an invalidation, valid from the next cycle
  if store then
    n.memory := s.memory + 1;
    n.inv_queue[n.inv_count] := n.memory;
    n.inv_count := n.inv_count + 1;
  end;

  -- Fill completion frees the MSHR. The install is written last, below.
  for i: MshrId do
    if s.mshr[i].state = MshrFull then
      FreeMshr(n.mshr[i]);
    end;
  end;

  -- f2: compare, MSHR CAM, wait
  f2_free := F2Frees();
  switch s.f2.state
  case F2Compare, F2Retry:
    if s.f2.state = F2Compare & s.f2.hit then
      Deliver(s.f2.ver, s.f2.floor);
    else
      m := AttachTarget();
      if m != NumMshr then
        n.f2.state := F2Wait;
        n.f2.mshr := m;
      else
        m := FreeTarget(true, NumMshr);
        cover m != NumMshr & exists i: MshrId do s.mshr[i].marked endexists
          "a miss sends a fresh request beside a marked MSHR";
        cover exists i: MshrId do s.mshr[i].state = MshrFull endexists
          "a miss meets an MSHR in its install cycle";
        if m != NumMshr then
          Allocate(n.mshr[m], s.f2.set);
          taken := m;
          n.f2.state := F2Wait;
          n.f2.mshr := m;
        else
          cover true "a miss waits for an MSHR to free";
          n.f2.state := F2Retry;
        end;
      end;
      undefine n.f2.hit;
      undefine n.f2.ver;
    end;
  case F2Wait:
    if s.mshr[s.f2.mshr].state = MshrFull then
      cover s.mshr[s.f2.mshr].marked & s.mshr[s.f2.mshr].ver < s.floor
        "a marked fill serves an old line to a fetch that waited before the mark";
      Deliver(s.mshr[s.f2.mshr].ver, s.f2.floor);
    elsif s.mshr[s.f2.mshr].state = MshrFree then
      error "fetch waits on a free MSHR";
    end;
  end;
  if f2_free then
    ClearF2(n.f2);
  end;

  -- f1: array read, moves on when f2 frees
  f1_moves := s.f1.busy & f2_free;
  if f1_moves then
    n.f2.state := F2Compare;
    n.f2.set := s.f1.set;
    n.f2.floor := s.f1.floor;
    n.f2.hit := s.tags[s.f1.set].valid;
    if s.tags[s.f1.set].valid then
      n.f2.ver := s.tags[s.f1.set].ver;
    end;
    undefine n.f2.mshr;
    ClearF1(n.f1);
  end;

  -- f0
  if fetch then
    n.f1.busy := true;
    n.f1.set := front_set;
    n.f1.floor := s.floor;
  end;

  -- Prefetch probe: tags read in the start cycle, MSHR taken the next
  if s.prefetch.busy then
    if !s.prefetch.present
       & !exists i: MshrId do
            s.mshr[i].state != MshrFree & !s.mshr[i].marked
          endexists then
      m := FreeTarget(false, taken);
      if m != NumMshr then
        Allocate(n.mshr[m], s.prefetch.set);
      end;
    end;
    ClearPrefetch(n.prefetch);
  end;
  if prefetch then
    n.prefetch.busy := true;
    n.prefetch.set := front_set;
    n.prefetch.present := s.tags[front_set].valid;
  end;

  -- Marks: an accepted invalidation marks every in-flight fill of the line
  if inv_accept then
    for i: MshrId do
      if s.mshr[i].state != MshrFree & s.mshr[i].state != MshrFull then
        n.mshr[i].marked := true;
      end;
    end;
  end;

  -- Back-end redirect; fence.i also clears the valid bits and marks fills.
  -- A miss squashed in its allocation cycle keeps its MSHR as a prefetch.
  if flush then
    ClearF1(n.f1);
    ClearF2(n.f2);
  end;
  if back = BackFence then
    for a: SetId do
      n.tags[a].valid := false;
      undefine n.tags[a].ver;
    end;
    for i: MshrId do
      if s.mshr[i].state != MshrFree & s.mshr[i].state != MshrFull then
        n.mshr[i].marked := true;
      end;
    end;
    n.floor := s.memory;
  end;

  -- Install, written after the probe clear and the fence.i clear. A fence.i
  -- in the install cycle cancels the install, because the fill was
  -- outstanding when the fence.i arrived and its data may be older.
  for i: MshrId do
    cover s.mshr[i].state = MshrFull & !s.mshr[i].marked & back = BackFence
      "a fence.i cancels an install";
    cover s.mshr[i].state = MshrFull & !s.mshr[i].marked & inv_accept
      "an invalidation is accepted in an install cycle";
    cover s.mshr[i].state = MshrFull & !s.mshr[i].marked & back != BackFence
          & s.tags[s.mshr[i].set].valid
      "a fill rewrites a line that its set holds";
    if s.mshr[i].state = MshrFull & !s.mshr[i].marked & back != BackFence then
      n.tags[s.mshr[i].set].valid := true;
      n.tags[s.mshr[i].set].ver := s.mshr[i].ver;
    end;
  end;

  s := n;
end;

-- Reset

startstate "reset"
begin
  s.memory := 0;
  s.floor := 0;
  s.acked := 0;
  for a: SetId do
    s.tags[a].valid := false;
    undefine s.tags[a].ver;
  end;
  for m: MshrId do
    FreeMshr(s.mshr[m]);
    s.l2[m] := L2Idle;
  end;
  for i: 0..InvDepth - 1 do
    undefine s.inv_queue[i];
  end;
  s.inv_count := 0;
  ClearInv(s.inv);
  ClearF1(s.f1);
  ClearF2(s.f2);
  ClearPrefetch(s.prefetch);
end;

-- Inputs of one cycle. Each guard admits only inputs that can take effect, so
-- no two firings differ in name alone.

-- With one store in the model a store and a valid invalidation never meet in
-- a cycle, so they share one input.
ruleset back: BackInput; env: EnvInput; l2_in: L2Input; front: FrontInput do
  rule "cycle"
    (env != EnvStore | (s.memory < MaxVer & s.inv_count < InvDepth))
    & (env != EnvInvalidate | (!s.inv.busy & s.inv_count > 0))
    & (l2_in != 1 | Presented() != NumMshr)
    & (l2_in < 2 | s.l2[l2_in - 2] != L2Idle)
    & (front = 0 | back = BackNone)
    & (front = 0 | front > NumSet | !s.f1.busy | F2Frees())
    & (front <= NumSet | !s.prefetch.busy)
  ==>
  begin
    Cycle(front, l2_in, env, back);
  end;
end;

-- Properties

invariant "installed lines are fresh"
  forall a: SetId do
    !s.tags[a].valid | s.tags[a].ver >= s.floor
  endforall;

invariant "a waiting fetch owns a busy MSHR"
  s.f2.state != F2Wait | s.mshr[s.f2.mshr].state != MshrFree;

-- One property instead of three, because the final liveness pass re-expands
-- every state once per unproved property.
liveness "every request answered, invalidation acknowledged and fetch served"
  (forall m: MshrId do
     s.mshr[m].state = MshrFree
   endforall)
  & !s.inv.busy & s.inv_count = 0
  & !s.f1.busy & s.f2.state = F2Empty;
