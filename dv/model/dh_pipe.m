-- -----------------------------------------------------------------------------
-- dh_pipe.m : one bank pipeline, cycle by cycle
-- -----------------------------------------------------------------------------

-- =============================================================================
-- Sizes
-- =============================================================================
const
  NumAddr     : 2;
  NumWays     : 3;
  NumTrk      : 2;
  NumPorts    : 2;
  NumEntries  : 1;
  NumRmw      : 2;
  RmwDepth    : 5;
  FillLag     : 3;
  CreditCap   : 2;
  -- requests of each port, snoops, and GO-I or GO-Err answers per run
  Port0Budget : 2;
  Port1Budget : 1;
  SnoopBudget : 1;
  FailBudget  : 0;

type
  Addr      : 0..NumAddr-1;
  WayIdx    : 0..NumWays-1;
  GroupIdx  : 0..1;
  TrkIdx    : 0..NumTrk-1;
  PortIdx   : 0..NumPorts-1;
  EntIdx    : 0..NumEntries-1;
  RmwIdx    : 0..NumRmw-1;
  LaneIdx   : 0..FillLag-1;
  Count     : 0..RmwDepth;
  Credits   : 0..NumTrk;
  WakeCount : 0..NumTrk;
  Bit       : 0..1;
  Budget    : 0..3;
  Serial    : 0..2;

  -- byte p of a line is written by port p
  Data : record
    b0 : Bit;
    b1 : Bit;
  end;

  Mesi    : enum { MI, MS, ME, MM };
  OpKind  : enum { OkRead, OkWritePart, OkWriteFull, OkSnpInv, OkSnpData };
  Source  : enum { SrcPort, SrcSnoop };
  EntSt   : enum { EsIdle, EsWait, EsStage, EsPipe, EsOwned, EsParkTrk, EsParkEvict,
                   EsParkSet };
  TrkKind : enum { TkRdShared, TkRdOwn, TkRdOwnNoData, TkWrInv };
  TrkSt   : enum { TsIdle, TsWait, TsQueued, TsReplay, TsSettle };
  GoState : enum { GoS, GoE, GoI, GoErr };
  Outcome : enum { OcRetry, OcRetryBoth, OcDone, OcOwned, OcParkTrk, OcParkEvict, OcParkSet };

  -- way 0 is group 0, ways 1 and 2 are group 1
  Groups : record
    g0 : boolean;
    g1 : boolean;
  end;

  PortSet : array [PortIdx] of boolean;

  Op : record
    valid  : boolean;
    src    : Source;
    port   : PortIdx;
    ent    : EntIdx;
    kind   : OpKind;
    addr   : Addr;
    groups : Groups;
    replay : boolean;
    trk    : TrkIdx;
    credit : boolean;
  end;

  Line : record
    state   : Mesi;
    pending : boolean;
    tag     : Addr;
    data    : Data;
  end;

  Rmw : record
    valid : boolean;
    way   : WayIdx;
    addr  : Addr;
    left  : Count;
    value : Data;
  end;

  Tracker : record
    st      : TrkSt;
    fresh   : boolean;
    kind    : TrkKind;
    addr    : Addr;
    way     : WayIdx;
    port    : PortIdx;
    ent     : EntIdx;
    go      : boolean;
    gostate : GoState;
    data    : Data;
    early   : boolean;
    merged  : PortSet;
    woken   : boolean;
    served  : boolean;
    snoop   : boolean;
  end;

  LaneSlot : record
    valid : boolean;
    trk   : TrkIdx;
  end;

  Wake : record
    valid   : boolean;
    trk     : TrkIdx;
    ports   : PortSet;
    retry   : boolean;
    primary : boolean;
  end;

  Evict : record
    live  : boolean;
    addr  : Addr;
    state : Mesi;
    data  : Data;
    stale : boolean;
  end;

  Entry : record
    st     : EntSt;
    kind   : OpKind;
    addr   : Addr;
    both   : boolean;
    replay : boolean;
    trk    : TrkIdx;
    serial : Serial;
  end;

  StageSlot : record
    valid  : boolean;
    ent    : EntIdx;
    credit : boolean;
  end;

  Port : record
    ent    : array [EntIdx] of Entry;
    older  : EntIdx;
    head   : StageSlot;
    spare  : StageSlot;
    permit : boolean;
  end;

  Snoop : record
    valid  : boolean;
    kind   : OpKind;
    addr   : Addr;
    inpipe : boolean;
    parked : boolean;
    trk    : TrkIdx;
  end;

var
  opi           : Op;
  opt1          : Op;
  opt2          : Op;
  ways          : array [WayIdx] of Line;
  rmw           : array [RmwIdx] of Rmw;
  trk           : array [TrkIdx] of Tracker;
  lane          : array [LaneIdx] of LaneSlot;
  wakes         : array [TrkIdx] of Wake;
  wake_count    : WakeCount;
  broadcast     : Wake;
  ev            : Evict;
  port          : array [PortIdx] of Port;
  snp           : Snoop;
  ghost         : array [Addr] of Data;
  mem           : array [Addr] of Data;
  rr            : PortIdx;
  held          : Credits;
  returning     : Credits;
  served        : array [PortIdx] of array [Serial] of boolean;
  left_requests : array [PortIdx] of Budget;
  left_snoops   : Budget;
  left_fails    : Budget;

  -- scratch of the current cycle, undefined between cycles
  access        : array [GroupIdx] of 0..3;
  returned      : 0..4;
  go_now        : boolean;
  go_trk        : TrkIdx;

-- =============================================================================
-- Helpers
-- =============================================================================
function PortBudget(p : PortIdx) : Budget;
begin
  if p = 0 then
    return Port0Budget;
  end;
  return Port1Budget;
end;

function GroupOf(w : WayIdx) : GroupIdx;
begin
  if w = 0 then
    return 0;
  end;
  return 1;
end;

function PortMask(p : PortIdx; w : WayIdx) : boolean;
begin
  -- port 0 allocates in way 0 (group 0), port 1 in ways 1 and 2 (group 1)
  if p = 0 then
    return w = 0;
  end;
  return w != 0;
end;

function InGroups(g : Groups; w : WayIdx) : boolean;
begin
  if GroupOf(w) = 0 then
    return g.g0;
  end;
  return g.g1;
end;

function IsWrite(k : OpKind) : boolean;
begin
  return k = OkWritePart | k = OkWriteFull;
end;

function Holds(w : WayIdx; a : Addr) : boolean;
begin
  if ways[w].state = MI & !ways[w].pending then
    return false;
  end;
  return ways[w].tag = a;
end;

function RmwBusy(w : WayIdx) : boolean;
begin
  return exists r : RmwIdx do rmw[r].valid & rmw[r].way = w endexists;
end;

function EvHit(a : Addr) : boolean;
begin
  if !ev.live then
    return false;
  end;
  return ev.addr = a;
end;

function AnyMerged(t : TrkIdx) : boolean;
begin
  return exists p : PortIdx do trk[t].merged[p] endexists;
end;

function Cacheable(t : TrkIdx) : boolean;
begin
  return trk[t].gostate = GoS | trk[t].gostate = GoE;
end;

function InLane(t : TrkIdx) : boolean;
begin
  return exists k : LaneIdx do lane[k].valid & lane[k].trk = t endexists;
end;

function FreeTrkExists() : boolean;
begin
  return exists t : TrkIdx do trk[t].st = TsIdle endexists;
end;

procedure UseGroup(w : WayIdx);
begin
  access[GroupOf(w)] := access[GroupOf(w)] + 1;
  assert access[GroupOf(w)] <= 1 "two data RAM accesses to one way group in one cycle";
end;

procedure ClearLine(w : WayIdx);
begin
  undefine ways[w];
  ways[w].state   := MI;
  ways[w].pending := false;
end;

procedure ClearOp(var op : Op);
begin
  undefine op;
  op.valid := false;
end;

procedure ClearEntry(p : PortIdx; e : EntIdx);
begin
  undefine port[p].ent[e];
  port[p].ent[e].st := EsIdle;
end;

procedure ClearSlot(var s : StageSlot);
begin
  undefine s;
  s.valid := false;
end;

procedure FreeTrk(t : TrkIdx);
begin
  undefine trk[t];
  trk[t].st := TsIdle;
end;

procedure ReturnCredit();
begin
  returned := returned + 1;
end;

-- Request answered: exactly once per request
procedure Serve(p : PortIdx; e : EntIdx);
begin
  assert !served[p][port[p].ent[e].serial] "request served twice";
  served[p][port[p].ent[e].serial] := true;
  ClearEntry(p, e);
end;

-- Written value: the complement of the latest value of the writer's byte
procedure Merge(var d : Data; p : PortIdx; full : boolean; a : Addr);
begin
  if p = 0 | full then
    d.b0 := 1 - ghost[a].b0;
  end;
  if p = 1 | full then
    d.b1 := 1 - ghost[a].b1;
  end;
end;

-- =============================================================================
-- Releases and wakes
-- =============================================================================
-- Release broadcast of tracker t on line a. Ports parked on the tracker or
-- the set are woken, and merged requests still owned go back as new.
procedure Release(t : TrkIdx; credit : boolean);
var
  a : Addr;
begin
  a := trk[t].addr;
  if credit then
    ReturnCredit();
  end;
  FreeTrk(t);
  for p : PortIdx do
    for e : EntIdx do
      if port[p].ent[e].st = EsParkTrk & port[p].ent[e].trk = t then
        port[p].ent[e].st := EsWait;
        if !port[p].ent[e].replay then
          undefine port[p].ent[e].trk;
        end;
      end;
      if port[p].ent[e].st = EsParkSet then
        port[p].ent[e].st := EsWait;
      end;
      if port[p].ent[e].st = EsOwned & port[p].ent[e].trk = t & port[p].ent[e].addr = a then
        port[p].ent[e].st     := EsWait;
        port[p].ent[e].replay := false;
        undefine port[p].ent[e].trk;
      end;
    end;
  end;
  if snp.valid & snp.parked & snp.trk = t then
    snp.parked := false;
    undefine snp.trk;
  end;
end;

procedure WakeEvict();
begin
  for p : PortIdx do
    for e : EntIdx do
      if port[p].ent[e].st = EsParkEvict then
        port[p].ent[e].st := EsWait;
      end;
    end;
  end;
end;

procedure WakeSet();
begin
  for p : PortIdx do
    for e : EntIdx do
      if port[p].ent[e].st = EsParkSet then
        port[p].ent[e].st := EsWait;
      end;
    end;
  end;
end;

-- Primary completed by the fill lane
procedure ServePrimary(t : TrkIdx);
var
  p : PortIdx;
  e : EntIdx;
begin
  p := trk[t].port;
  e := trk[t].ent;
  assert port[p].ent[e].st = EsOwned & port[p].ent[e].trk = t "primary lost its tracker";
  Serve(p, e);
end;

-- Primary woken by the fill lane to perform its op on its own tracker
procedure WakePrimary(t : TrkIdx);
var
  p : PortIdx;
  e : EntIdx;
begin
  p := trk[t].port;
  e := trk[t].ent;
  assert port[p].ent[e].st = EsOwned & port[p].ent[e].trk = t "primary lost its tracker";
  port[p].ent[e].st     := EsWait;
  port[p].ent[e].replay := true;
end;

procedure PushWake(t : TrkIdx; ports : PortSet; retry : boolean; primary : boolean);
begin
  assert wake_count < NumTrk "merge wake queue overflow";
  assert !exists k : TrkIdx do k < wake_count & wakes[k].trk = t endexists
    "second merge wake queued for one tracker";
  wakes[wake_count].valid   := true;
  wakes[wake_count].trk     := t;
  wakes[wake_count].ports   := ports;
  wakes[wake_count].retry   := retry;
  wakes[wake_count].primary := primary;
  wake_count := wake_count + 1;
end;

-- Tracker with its merged requests settled, on its way to the completion queue
procedure Settle(t : TrkIdx);
begin
  trk[t].st := TsSettle;
  for p : PortIdx do
    trk[t].merged[p] := false;
  end;
end;

-- =============================================================================
-- T2 decisions
-- =============================================================================
procedure SnoopTable(k : OpKind; prior : Mesi; var final : Mesi; var fwd : boolean);
begin
  fwd := prior = MM;
  if k = OkSnpInv | prior = MI then
    final := MI;
  else
    final := MS;
  end;
end;

procedure SnoopT2(op : Op);
var
  a      : Addr;
  prior  : Mesi;
  final  : Mesi;
  fwd    : boolean;
  done   : boolean;
  lookup : boolean;
  t      : TrkIdx;
begin
  a := op.addr;
  lookup := false;
  for u : TrkIdx do
    if trk[u].st != TsIdle & trk[u].addr = a then
      lookup := true;
      t      := u;
    end;
  end;

  -- tracker with a cacheable GO holds the snoop until its release
  if lookup & trk[t].go & Cacheable(t) then
    snp.inpipe   := false;
    snp.parked   := true;
    snp.trk      := t;
    trk[t].snoop := true;
    return;
  end;

  -- after GO-I or GO-Err the host counts the line gone, so the S copy goes now
  if lookup & trk[t].go then
    for w : WayIdx do
      if ways[w].pending & ways[w].tag = a then
        ways[w].state := MI;
      end;
    end;
    undefine snp;
    snp.valid := false;
    return;
  end;

  done := false;
  if EvHit(a) then
    prior := ev.state;
    SnoopTable(op.kind, prior, final, fwd);
    if fwd then
      assert ev.data = ghost[a] "snoop forwards stale data from the eviction entry";
      mem[a] := ev.data;
    end;
    if fwd | final = MI then
      ev.stale := true;
    end;
    ev.state := final;
    done     := true;
  end;

  for w : WayIdx do
    if !done & Holds(w, a) then
      prior := ways[w].state;
      SnoopTable(op.kind, prior, final, fwd);
      if fwd then
        UseGroup(w);
        assert !RmwBusy(w) "snoop reads a line with a write still in flight";
        assert ways[w].data = ghost[a] "snoop forwards stale data";
        mem[a] := ways[w].data;
      end;
      ways[w].state := final;
      if final = MI & !ways[w].pending then
        ClearLine(w);
      end;
      done := true;
    end;
  end;

  undefine snp;
  snp.valid := false;
end;

procedure PortWrite(p : PortIdx; w : WayIdx; op : Op);
var
  done : boolean;
  a    : Addr;
begin
  a := op.addr;
  UseGroup(w);
  assert !RmwBusy(w) "write hits a line with an older write in flight";
  if op.kind = OkWriteFull then
    Merge(ways[w].data, p, true, a);
    ghost[a] := ways[w].data;
  else
    -- read-modify-write: the merged line reaches the RAM at D5
    done := false;
    for r : RmwIdx do
      if !done & !rmw[r].valid then
        done         := true;
        rmw[r].valid := true;
        rmw[r].way   := w;
        rmw[r].addr  := a;
        rmw[r].left  := RmwDepth - 1;
        rmw[r].value := ways[w].data;
        Merge(rmw[r].value, p, false, a);
        ghost[a]     := rmw[r].value;
      end;
    end;
    assert done "read-modify-write queue overflow";
  end;
  ways[w].state := MM;
end;

procedure AllocTrk(op : Op; w : WayIdx; k : TrkKind; var t : TrkIdx);
var
  done : boolean;
begin
  done := false;
  for u : TrkIdx do
    if !done & trk[u].st = TsIdle then
      done := true;
      t    := u;
    end;
  end;
  undefine trk[t];
  trk[t].st     := TsWait;
  trk[t].fresh  := true;
  trk[t].kind   := k;
  trk[t].addr   := op.addr;
  trk[t].way    := w;
  trk[t].port   := op.port;
  trk[t].ent    := op.ent;
  trk[t].go     := false;
  trk[t].early  := false;
  trk[t].woken  := false;
  trk[t].served := false;
  trk[t].snoop  := false;
  for p : PortIdx do
    trk[t].merged[p] := false;
  end;
end;

-- Merge acceptance of the tracker found. A GO of this cycle does not close
-- the tracker yet, because the table still shows it waiting.
function AcceptsMerge(t : TrkIdx; k : OpKind) : boolean;
var
  waiting : boolean;
begin
  waiting := trk[t].st = TsWait | (go_now & go_trk = t);
  if !waiting | trk[t].snoop | trk[t].kind = TkWrInv then
    return false;
  end;
  if k = OkRead then
    return true;
  end;
  return trk[t].kind = TkRdOwn | trk[t].kind = TkRdOwnNoData;
end;

procedure PortT2(op : Op);
var
  p       : PortIdx;
  e       : EntIdx;
  a       : Addr;
  w       : WayIdx;
  hit     : boolean;
  usable  : boolean;
  victim  : WayIdx;
  found   : boolean;
  pend    : boolean;
  lookup  : boolean;
  t       : TrkIdx;
  own     : boolean;
  primary : boolean;
  alloc   : boolean;
  outcome : Outcome;
  kind    : TrkKind;
begin
  p := op.port;
  e := op.ent;
  a := op.addr;
  assert port[p].ent[e].st = EsPipe "port op at T2 without its entry";
  outcome := OcRetry;
  alloc   := false;

  -- tracker search, with the allocations and releases ahead of the op
  lookup := false;
  for u : TrkIdx do
    if trk[u].st != TsIdle & trk[u].addr = a then
      lookup := true;
      t      := u;
    end;
  end;
  own     := false;
  primary := false;
  if op.replay & lookup then
    if t = op.trk then
      primary := trk[t].st = TsReplay & trk[t].port = p;
      own     := primary | (trk[t].woken & trk[t].merged[p]);
    end;
  end;

  pend   := exists v : WayIdx do ways[v].pending & ways[v].tag = a endexists;
  hit    := false;
  usable := false;
  for v : WayIdx do
    if Holds(v, a) & ways[v].state != MI & !ways[v].pending then
      hit    := true;
      usable := op.kind = OkRead | ways[v].state = ME | ways[v].state = MM;
      w      := v;
    end;
  end;

  if own & primary & IsWrite(op.kind) & trk[t].go & trk[t].gostate = GoI &
     trk[t].kind != TkWrInv then
    -- GO-I took the line, so the write goes out uncached on the same tracker
    trk[t].st    := TsWait;
    trk[t].fresh := true;
    trk[t].kind  := TkWrInv;
    trk[t].go    := false;
    trk[t].data  := ghost[a];
    Merge(trk[t].data, p, op.kind = OkWriteFull, a);
    outcome := OcOwned;
    alloc   := true;

  elsif own then
    -- own replay of the primary or of a woken merged request
    w := trk[t].way;
    assert ways[w].pending & ways[w].tag = a &
           (op.kind = OkRead | ways[w].state = ME | ways[w].state = MM)
      "replay finds its line gone";
    if !InGroups(op.groups, w) then
      outcome := OcRetryBoth;
    else
      outcome := OcDone;
      if op.kind = OkRead then
        UseGroup(w);
        assert !RmwBusy(w) "replayed read hits a line with a write in flight";
        assert ways[w].data = ghost[a] "replayed read returns a value that is not the latest";
      else
        PortWrite(p, w, op);
      end;
      if primary then
        trk[t].served := true;
        if !AnyMerged(t) then
          ways[w].pending := false;
          Release(t, true);
        elsif !trk[t].snoop then
          PushWake(t, trk[t].merged, false, false);
        else
          -- a waiting snoop goes first, and the merged requests go back at the release
          Settle(t);
        end;
      else
        assert trk[t].served "merged request served before its primary";
        trk[t].merged[p] := false;
        if !AnyMerged(t) then
          Settle(t);
        end;
      end;
    end;

  elsif lookup & !op.replay & AcceptsMerge(t, op.kind) then
    trk[t].merged[p] := true;
    outcome := OcOwned;

  elsif lookup then
    outcome := OcParkTrk;

  elsif EvHit(a) then
    outcome := OcParkEvict;

  elsif pend then
    outcome := OcParkSet;

  elsif usable then
    if !InGroups(op.groups, w) then
      outcome := OcRetryBoth;
    else
      outcome := OcDone;
      if op.kind = OkRead then
        UseGroup(w);
        assert !RmwBusy(w) "read hits a line with a write in flight";
        assert ways[w].data = ghost[a] "read returns a value that is not the latest";
      else
        PortWrite(p, w, op);
      end;
    end;

  elsif hit then
    -- upgrade from S
    if FreeTrkExists() & op.credit then
      ways[w].pending := true;
      if op.kind = OkWriteFull then
        AllocTrk(op, w, TkRdOwnNoData, t);
      else
        AllocTrk(op, w, TkRdOwn, t);
      end;
      outcome := OcOwned;
      alloc   := true;
    end;

  else
    -- miss: victim from the port's ways, invalid first, never pending or RMW-busy
    found := false;
    for v : WayIdx do
      if PortMask(p, v) & !found & ways[v].state = MI & !ways[v].pending & !RmwBusy(v) then
        found  := true;
        victim := v;
      end;
    end;
    for v : WayIdx do
      if PortMask(p, v) & !found & !ways[v].pending & !RmwBusy(v) then
        found  := true;
        victim := v;
      end;
    end;
    if !found then
      outcome := OcParkSet;
    elsif !InGroups(op.groups, victim) then
      outcome := OcRetryBoth;
    elsif (ways[victim].state = ME | ways[victim].state = MM) & ev.live then
      outcome := OcParkEvict;
    elsif FreeTrkExists() & op.credit then
      if ways[victim].state = ME | ways[victim].state = MM then
        UseGroup(victim);
        if ways[victim].state = MM then
          assert ways[victim].data = ghost[ways[victim].tag] "victim data is not the latest";
        end;
        ev.live  := true;
        ev.addr  := ways[victim].tag;
        ev.state := ways[victim].state;
        ev.data  := ways[victim].data;
        ev.stale := false;
      end;
      ClearLine(victim);
      ways[victim].pending := true;
      ways[victim].tag     := a;
      switch op.kind
      case OkRead:      kind := TkRdShared;
      case OkWritePart: kind := TkRdOwn;
      else              kind := TkRdOwnNoData;
      endswitch;
      AllocTrk(op, victim, kind, t);
      outcome := OcOwned;
      alloc   := true;
    end;
  end;

  -- outcome at the port
  if op.credit & !alloc then
    ReturnCredit();
  end;
  switch outcome
  case OcDone:
    Serve(p, e);
  case OcOwned:
    port[p].ent[e].st  := EsOwned;
    port[p].ent[e].trk := t;
  case OcParkTrk:
    port[p].ent[e].st  := EsParkTrk;
    port[p].ent[e].trk := t;
  case OcParkEvict:
    port[p].ent[e].st  := EsParkEvict;
  case OcParkSet:
    port[p].ent[e].st  := EsParkSet;
  case OcRetryBoth:
    port[p].ent[e].st   := EsWait;
    port[p].ent[e].both := true;
  else
    port[p].ent[e].st  := EsWait;
  endswitch;

  -- a read replay that is not served goes back as a new request
  if outcome != OcDone & outcome != OcOwned & outcome != OcRetryBoth &
     op.kind = OkRead then
    port[p].ent[e].replay := false;
  end;
  if port[p].ent[e].st != EsIdle & port[p].ent[e].st != EsOwned &
     port[p].ent[e].st != EsParkTrk & !port[p].ent[e].replay then
    undefine port[p].ent[e].trk;
  end;
end;

-- =============================================================================
-- Fill lane F2
-- =============================================================================
procedure FillF2(t : TrkIdx);
var
  w     : WayIdx;
  a     : Addr;
  ports : PortSet;
begin
  w := trk[t].way;
  a := trk[t].addr;

  -- settle clears the pending bit of an installed line and releases
  if trk[t].st = TsSettle then
    if trk[t].kind != TkWrInv & Cacheable(t) then
      assert ways[w].pending & ways[w].tag = a "settle without its pending way";
      ways[w].pending := false;
    end;
    Release(t, true);
    return;
  end;

  -- re-issued write done after its GO and pull
  if trk[t].kind = TkWrInv then
    ServePrimary(t);
    Release(t, true);
    return;
  end;

  -- cacheable GO: install the line
  if Cacheable(t) then
    UseGroup(w);
    assert ways[w].pending & ways[w].tag = a "fill without its pending way";
    if trk[t].gostate = GoS then
      ways[w].state := MS;
    else
      ways[w].state := ME;
    end;
    if trk[t].kind != TkRdOwnNoData then
      ways[w].data := trk[t].data;
    else
      undefine ways[w].data;
    end;
    if trk[t].kind = TkRdShared & !AnyMerged(t) then
      ways[w].pending := false;
      WakePrimary(t);
      Release(t, !trk[t].early);
    elsif trk[t].kind = TkRdShared then
      -- read with merged requests keeps its address and pending bit
      trk[t].st := TsReplay;
      for p : PortIdx do
        ports[p] := p = trk[t].port;
      end;
      PushWake(t, ports, false, true);
    else
      -- write keeps the pending bit until its replay
      trk[t].st := TsReplay;
      WakePrimary(t);
    end;
    return;
  end;

  -- pending way invalidated after GO-I or GO-Err
  assert ways[w].pending & ways[w].tag = a "failed fill without its pending way";
  ClearLine(w);
  if trk[t].kind != TkRdShared & trk[t].gostate = GoI then
    -- write re-issued uncached, merged requests sent back
    trk[t].st := TsReplay;
    WakePrimary(t);
    if AnyMerged(t) then
      PushWake(t, trk[t].merged, true, false);
    end;
    return;
  end;

  -- read answered from the host data, or the request completed with an error
  if trk[t].kind = TkRdShared & trk[t].gostate = GoI then
    assert trk[t].data = ghost[a] "uncached read returns stale data";
  end;
  ServePrimary(t);
  if AnyMerged(t) then
    trk[t].st     := TsReplay;
    trk[t].served := true;
    PushWake(t, trk[t].merged, true, false);
  else
    Release(t, true);
  end;
end;

-- =============================================================================
-- Arbiter
-- =============================================================================
-- Same-line interlock: a write between its pick and D5 holds every younger op
-- to that line
function Interlocked(a : Addr) : boolean;
begin
  if opt1.valid & opt1.addr = a & IsWrite(opt1.kind) then return true; end;
  if opt2.valid & opt2.addr = a & IsWrite(opt2.kind) then return true; end;
  return exists r : RmwIdx do rmw[r].valid & rmw[r].addr = a endexists;
end;

-- Data port of group g three cycles from now: a D5 or the fill granted now
function GroupBusy(g : GroupIdx; fill_way : WayIdx; filling : boolean) : boolean;
begin
  if filling & GroupOf(fill_way) = g then
    return true;
  end;
  return exists r : RmwIdx do
    rmw[r].valid & GroupOf(rmw[r].way) = g & rmw[r].left = 2
  endexists;
end;

function GroupsFree(g : Groups; fill_way : WayIdx; filling : boolean) : boolean;
begin
  return (!g.g0 | !GroupBusy(0, fill_way, filling)) &
         (!g.g1 | !GroupBusy(1, fill_way, filling));
end;

function EntGroups(p : PortIdx; e : EntIdx) : Groups;
var
  g : Groups;
begin
  g.g0 := p = 0 | port[p].ent[e].both;
  g.g1 := p = 1 | port[p].ent[e].both;
  return g;
end;

-- Entry a port offers to its request stage: a replay first, then the oldest.
-- An entry waits while an older entry of the port holds its line.
function Offered(p : PortIdx; e : EntIdx) : boolean;
begin
  if port[p].ent[e].st != EsWait then
    return false;
  end;
  return !exists o : EntIdx do
    o != e & port[p].ent[o].st != EsIdle & port[p].older = o &
    port[p].ent[o].addr = port[p].ent[e].addr
  endexists;
end;

function PickOffer(p : PortIdx; var e : EntIdx) : boolean;
var
  found : boolean;
begin
  found := false;
  for k : EntIdx do
    if !found & Offered(p, (port[p].older + k) % NumEntries) &
       port[p].ent[(port[p].older + k) % NumEntries].replay then
      found := true;
      e     := (port[p].older + k) % NumEntries;
    end;
  end;
  for k : EntIdx do
    if !found & Offered(p, (port[p].older + k) % NumEntries) then
      found := true;
      e     := (port[p].older + k) % NumEntries;
    end;
  end;
  return found;
end;

-- Two-entry request stage of port p after this cycle's pick
procedure StageStep(p : PortIdx; take : boolean);
var
  offer     : boolean;
  credit    : boolean;
  e         : EntIdx;
  incoming  : StageSlot;
  head      : StageSlot;
  spare     : StageSlot;
  waits     : boolean;
  ready     : boolean;
  accept    : boolean;
  from_head : boolean;
  swap      : boolean;
  head_load : boolean;
  spare_load : boolean;
begin
  head  := port[p].head;
  spare := port[p].spare;
  offer := PickOffer(p, e);
  undefine incoming;
  incoming.valid := offer;
  credit := false;
  if offer then
    credit          := !port[p].ent[e].replay;
    incoming.ent    := e;
    incoming.credit := credit;
  end;

  waits      := head.valid & head.credit;
  ready      := !spare.valid & !(waits & credit & !port[p].permit);
  accept     := offer & ready;
  from_head  := spare.valid & waits & !spare.credit;
  swap       := from_head & !take;
  head_load  := take | swap | (!head.valid & accept);
  spare_load := swap | (head.valid & !take & accept);

  if head_load then
    if spare.valid then
      port[p].head := spare;
    elsif accept then
      port[p].head := incoming;
    else
      ClearSlot(port[p].head);
    end;
  end;
  if spare_load then
    if from_head then
      port[p].spare := head;
    else
      port[p].spare := incoming;
    end;
  elsif take then
    ClearSlot(port[p].spare);
  end;
  if accept then
    port[p].ent[e].st := EsStage;
  end;
end;

-- =============================================================================
-- Clock
-- =============================================================================
-- Host events, one per cycle: 0 none, 1..2 GO with data (or GO-I with the
-- pull of a re-issued write), 3..4 GO-I, 5..6 GO-Err, 7 GO of the eviction
-- entry with its pull, 8..11 a snoop (kind, line)
ruleset host : 0..11 do
  rule "clock"
    (host < 1 | host > 6 |
     (trk[(host - 1) % NumTrk].st = TsWait & !trk[(host - 1) % NumTrk].fresh &
      !trk[(host - 1) % NumTrk].go)) &
    (host < 3 | host > 6 |
     (left_fails > 0 & trk[(host - 1) % NumTrk].kind != TkWrInv)) &
    (host != 7 | ev.live) &
    (host < 8 | (!snp.valid & left_snoops > 0))
  ==>
  var
    t        : TrkIdx;
    fill_way : WayIdx;
    filling  : boolean;
    fillable : boolean;
    fill_trk : TrkIdx;
    snoop_go : boolean;
    picked   : boolean;
    p        : PortIdx;
    e        : EntIdx;
    take_i   : 0..1;
    waits    : array [PortIdx] of boolean;
    takes    : array [PortIdx] of boolean;
    flight   : 0..NumPorts;
    ahead    : -4..4;
    first    : boolean;
  begin
    for g : GroupIdx do
      access[g] := 0;
    end;
    returned := 0;
    go_now   := false;
    for u : TrkIdx do
      if trk[u].st != TsIdle then
        trk[u].fresh := false;
      end;
    end;

    -- credit take at I and waiting ports, from this cycle's registers
    take_i := 0;
    if opi.valid & opi.credit then
      take_i := 1;
    end;
    flight := 0;
    for q : PortIdx do
      waits[q] := port[q].head.valid & port[q].head.credit;
      if waits[q] & port[q].permit then
        flight := flight + 1;
      end;
    end;

    -- merge wake broadcast registered last cycle
    if broadcast.valid then
      for q : PortIdx do
        for k : EntIdx do
          if broadcast.ports[q] & port[q].ent[k].st = EsOwned &
             port[q].ent[k].trk = broadcast.trk then
            port[q].ent[k].st     := EsWait;
            port[q].ent[k].replay := !broadcast.retry;
            if broadcast.retry then
              undefine port[q].ent[k].trk;
            end;
          end;
        end;
      end;
    end;

    -- merge wake queue pop
    undefine broadcast;
    broadcast.valid := false;
    if wake_count > 0 then
      broadcast := wakes[0];
      t      := wakes[0].trk;
      for k : TrkIdx do
        if k + 1 < wake_count then
          wakes[k] := wakes[k + 1];
        end;
      end;
      wake_count := wake_count - 1;
      undefine wakes[wake_count];
      wakes[wake_count].valid := false;
      assert trk[t].st != TsIdle "merge wake for a free tracker";
      if !broadcast.retry & !broadcast.primary then
        trk[t].woken := true;
      end;
      if broadcast.retry then
        for q : PortIdx do
          if broadcast.ports[q] then
            trk[t].merged[q] := false;
          end;
        end;
        if trk[t].st = TsReplay then
          if trk[t].served then
            Settle(t);
          end;
        end;
      end;
    end;

    -- F2
    if lane[FillLag - 1].valid then
      t := lane[FillLag - 1].trk;
      undefine lane[FillLag - 1];
      lane[FillLag - 1].valid := false;
      FillF2(t);
    end;

    -- D5 writes
    for r : RmwIdx do
      if rmw[r].valid then
        if rmw[r].left = 0 then
          UseGroup(rmw[r].way);
          assert ways[rmw[r].way].tag = rmw[r].addr & ways[rmw[r].way].state = MM
            "read-modify-write lands in a line that has left";
          ways[rmw[r].way].data := rmw[r].value;
          undefine rmw[r];
          rmw[r].valid := false;
          WakeSet();
        else
          rmw[r].left := rmw[r].left - 1;
        end;
      end;
    end;

    -- host event, seen by this cycle's T2
    if host >= 1 & host <= 6 then
      t     := (host - 1) % NumTrk;
      go_now := true;
      go_trk := t;
      trk[t].go := true;
      trk[t].st := TsQueued;
      if host >= 3 then
        left_fails := left_fails - 1;
      end;
      if trk[t].kind = TkWrInv then
        -- GO-I with the pull of the re-issued write
        trk[t].gostate := GoI;
        mem[trk[t].addr]   := trk[t].data;
        ghost[trk[t].addr] := trk[t].data;
      elsif host <= 2 then
        assert mem[trk[t].addr] = ghost[trk[t].addr] "host supplies stale data";
        trk[t].data := mem[trk[t].addr];
        if trk[t].kind = TkRdShared then
          trk[t].gostate := GoS;
        else
          trk[t].gostate := GoE;
        end;
      elsif host <= 4 then
        trk[t].gostate := GoI;
        trk[t].data    := mem[trk[t].addr];
      else
        trk[t].gostate := GoErr;
        undefine trk[t].data;
      end;
    elsif host = 7 then
      if !ev.stale & ev.state = MM then
        assert ev.data = ghost[ev.addr] "written-back data is not the latest";
        mem[ev.addr] := ev.data;
      end;
      undefine ev;
      ev.live := false;
      WakeEvict();
    elsif host >= 8 then
      left_snoops := left_snoops - 1;
      snp.valid  := true;
      snp.inpipe := false;
      snp.parked := false;
      if host <= 9 then
        snp.kind := OkSnpInv;
      else
        snp.kind := OkSnpData;
      end;
      snp.addr := (host - 8) % 2;
    end;

    -- T2
    if opt2.valid then
      if opt2.src = SrcSnoop then
        SnoopT2(opt2);
      else
        PortT2(opt2);
      end;
    end;

    opt2 := opt1;
    opt1 := opi;
    ClearOp(opi);

    -- snoop ahead of the fill, which is ahead of the ports
    snoop_go := snp.valid & !snp.inpipe & !snp.parked & !Interlocked(snp.addr) &
                !GroupBusy(0, 0, false) & !GroupBusy(1, 0, false);

    -- lane shift, then S0 takes a granted fill or else a completion or settle
    for k : LaneIdx do
      if k < FillLag - 1 then
        lane[FillLag - 1 - k] := lane[FillLag - 2 - k];
      end;
    end;
    undefine lane[0];
    lane[0].valid := false;

    fillable := false;
    for u : TrkIdx do
      if !fillable & trk[u].st = TsQueued & !InLane(u) & Cacheable(u) &
         !(go_now & go_trk = u) then
        fillable := true;
        fill_trk    := u;
      end;
    end;
    filling := fillable & !snoop_go & !GroupBusy(GroupOf(trk[fill_trk].way), 0, false);
    if filling then
      fill_way := trk[fill_trk].way;
      lane[0].valid := true;
      lane[0].trk   := fill_trk;
      if trk[fill_trk].kind = TkRdShared & !AnyMerged(fill_trk) then
        -- a read without merged requests frees its tracker at F2
        trk[fill_trk].early := true;
        ReturnCredit();
      end;
    else
      for u : TrkIdx do
        if !lane[0].valid & !InLane(u) & !(go_now & go_trk = u) &
           (trk[u].st = TsSettle | (trk[u].st = TsQueued & !Cacheable(u))) then
          lane[0].valid := true;
          lane[0].trk   := u;
        end;
      end;
    end;

    -- pick of the snoop, then of the port heads in round-robin order
    picked := false;

    if snoop_go then
      picked      := true;
      opi.valid   := true;
      opi.src     := SrcSnoop;
      opi.kind    := snp.kind;
      opi.addr    := snp.addr;
      opi.groups.g0 := true;
      opi.groups.g1 := true;
      opi.replay  := false;
      opi.credit  := false;
      snp.inpipe  := true;
    end;

    for q : PortIdx do
      takes[q] := false;
    end;
    for k : PortIdx do
      p := (rr + k) % NumPorts;
      if !picked & port[p].head.valid then
        e := port[p].head.ent;
        if !Interlocked(port[p].ent[e].addr) &
           GroupsFree(EntGroups(p, e), fill_way, filling) &
           (!port[p].head.credit | port[p].permit) then
          picked      := true;
          takes[p]    := true;
          opi.valid   := true;
          opi.src     := SrcPort;
          opi.port    := p;
          opi.ent     := e;
          opi.kind    := port[p].ent[e].kind;
          opi.addr    := port[p].ent[e].addr;
          opi.groups  := EntGroups(p, e);
          opi.replay  := port[p].ent[e].replay;
          opi.credit  := port[p].head.credit;
          if port[p].ent[e].replay then
            opi.trk := port[p].ent[e].trk;
          end;
          port[p].ent[e].st := EsPipe;
          rr := (p + 1) % NumPorts;
        end;
      end;
    end;

    -- request stages
    for q : PortIdx do
      StageStep(q, takes[q]);
    end;

    -- permits for the next cycle, with the credits the partition will have
    ahead := CreditCap - held - take_i - flight;
    first := true;
    for q : PortIdx do
      port[q].permit := (ahead - NumPorts >= 0) |
                        (first & waits[q] & ahead >= 1) |
                        (port[q].permit & waits[q] & !takes[q]);
      if waits[q] then
        first := false;
      end;
    end;

    -- credits taken at I, returns counted one cycle later
    assert held + take_i >= returning "credit returned that was not taken";
    held      := held + take_i - returning;
    returning := returned;

    -- port age order
    for q : PortIdx do
      if port[q].ent[port[q].older].st = EsIdle then
        port[q].older := 0;
        for k : EntIdx do
          if port[q].ent[k].st != EsIdle then
            port[q].older := k;
          end;
        end;
      end;
    end;

    undefine access;
    undefine returned;
    undefine go_now;
    undefine go_trk;
  end;
end;

-- Engine requests arrive between clock edges, one per idle entry
ruleset p : PortIdx; e : EntIdx; k : OpKind; a : Addr do
  rule "port takes a request"
    port[p].ent[e].st = EsIdle & left_requests[p] > 0 &
    (k = OkRead | k = OkWritePart | k = OkWriteFull) &
    (forall o : EntIdx do o >= e | port[p].ent[o].st != EsIdle endforall)
  ==>
  begin
    port[p].ent[e].st     := EsWait;
    port[p].ent[e].kind   := k;
    port[p].ent[e].addr   := a;
    port[p].ent[e].both   := false;
    port[p].ent[e].replay := false;
    port[p].ent[e].serial := PortBudget(p) - left_requests[p];
    if port[p].ent[port[p].older].st = EsIdle then
      port[p].older := e;
    end;
    left_requests[p] := left_requests[p] - 1;
  end;
end;

-- =============================================================================
-- Properties
-- =============================================================================
invariant "installed line holds the latest value once its writes have landed"
  forall w : WayIdx do
    (ways[w].state != MI & !ways[w].pending & !RmwBusy(w)) ->
      ways[w].data = ghost[ways[w].tag]
  endforall;

invariant "one valid copy per line"
  forall a : Addr do
    forall v : WayIdx do
      forall w : WayIdx do
        v = w | !(Holds(v, a) & Holds(w, a))
      endforall
    endforall
  endforall;

invariant "one tracker per line"
  forall t : TrkIdx do
    forall u : TrkIdx do
      t = u | trk[t].st = TsIdle | trk[u].st = TsIdle | trk[t].addr != trk[u].addr
    endforall
  endforall;

invariant "an owned request is held by its tracker"
  forall p : PortIdx do
    forall e : EntIdx do
      port[p].ent[e].st = EsOwned ->
        (trk[port[p].ent[e].trk].st != TsIdle &
         trk[port[p].ent[e].trk].addr = port[p].ent[e].addr &
         ((trk[port[p].ent[e].trk].port = p & trk[port[p].ent[e].trk].ent = e) |
          trk[port[p].ent[e].trk].merged[p] |
          trk[port[p].ent[e].trk].st = TsSettle |
          (broadcast.valid & broadcast.trk = port[p].ent[e].trk & broadcast.ports[p])))
    endforall
  endforall;

liveness "every request, snoop and eviction can complete"
  (forall p : PortIdx do
     forall e : EntIdx do port[p].ent[e].st = EsIdle endforall
   endforall) &
  (forall t : TrkIdx do trk[t].st = TsIdle endforall) &
  !snp.valid & !ev.live;

-- =============================================================================
-- Start state
-- =============================================================================
startstate "reset"
begin
  undefine opi;
  undefine opt1;
  undefine opt2;
  undefine ways;
  undefine rmw;
  undefine trk;
  undefine lane;
  undefine wakes;
  undefine broadcast;
  undefine ev;
  undefine port;
  undefine snp;
  undefine access;
  undefine returned;
  undefine go_now;
  undefine go_trk;
  opi.valid  := false;
  opt1.valid := false;
  opt2.valid := false;
  for w : WayIdx do
    ClearLine(w);
  end;
  for r : RmwIdx do
    rmw[r].valid := false;
  end;
  for t : TrkIdx do
    trk[t].st := TsIdle;
    wakes[t].valid := false;
  end;
  for k : LaneIdx do
    lane[k].valid := false;
  end;
  wake_count       := 0;
  broadcast.valid := false;
  ev.live      := false;
  for p : PortIdx do
    for e : EntIdx do
      port[p].ent[e].st := EsIdle;
    end;
    port[p].older        := 0;
    port[p].head.valid   := false;
    port[p].spare.valid  := false;
    port[p].permit       := false;
    for s : Serial do
      served[p][s] := false;
    end;
    left_requests[p] := PortBudget(p);
  end;
  snp.valid := false;
  for a : Addr do
    ghost[a].b0 := 0;
    ghost[a].b1 := 0;
    mem[a]      := ghost[a];
  end;
  rr          := 0;
  held        := 0;
  returning   := 0;
  left_snoops := SnoopBudget;
  left_fails  := FailBudget;
end;
