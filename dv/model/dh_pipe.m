-- -----------------------------------------------------------------------------
-- dh_pipe.m : one bank pipeline, cycle by cycle
-- -----------------------------------------------------------------------------

-- =============================================================================
-- Sizes
-- =============================================================================
const
  NumAddr  : 2;
  NumWays  : 3;
  NumTrk   : 2;
  NumPorts : 2;
  NumRmw   : 2;
  RmwDepth : 5;
  FillLag  : 3;
  -- requests per port and snoops per run
  PortBudget  : 2;
  SnoopBudget : 1;

type
  Addr    : 0..NumAddr-1;
  WayIdx  : 0..NumWays-1;
  GroupIdx : 0..1;
  TrkIdx  : 0..NumTrk-1;
  PortIdx : 0..NumPorts-1;
  RmwIdx  : 0..NumRmw-1;
  Count   : 0..RmwDepth;
  Bit     : 0..1;
  Budget  : 0..3;

  -- byte p of a line is written by port p
  Data : record
    b0 : Bit;
    b1 : Bit;
  end;

  Mesi    : enum { MI, MS, ME, MM };
  OpKind  : enum { OkRead, OkWritePart, OkWriteFull, OkSnpInv, OkSnpData };
  Source  : enum { SrcPort0, SrcPort1, SrcSnoop };
  PortSt  : enum { PsIdle, PsReady, PsPipe, PsOwned, PsParkTrk, PsParkEvict, PsParkSet };
  TrkKind : enum { TkRdShared, TkRdOwn, TkRdOwnNoData };

  -- way 0 is group 0, ways 1 and 2 are group 1
  Groups : record
    g0 : boolean;
    g1 : boolean;
  end;

  Op : record
    valid  : boolean;
    src    : Source;
    kind   : OpKind;
    addr   : Addr;
    groups : Groups;
    replay : boolean;
    trk    : TrkIdx;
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
    live    : boolean;
    kind    : TrkKind;
    addr    : Addr;
    way     : WayIdx;
    port    : PortIdx;
    go      : boolean;
    state   : Mesi;
    data    : Data;
    queued  : boolean;
    filled  : boolean;
  end;

  Fill : record
    valid : boolean;
    trk   : TrkIdx;
    left  : Count;
  end;

  Evict : record
    live  : boolean;
    addr  : Addr;
    state : Mesi;
    data  : Data;
    stale : boolean;
  end;

  Port : record
    st     : PortSt;
    kind   : OpKind;
    addr   : Addr;
    both   : boolean;
    replay : boolean;
    trk    : TrkIdx;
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
  opi    : Op;
  opt1   : Op;
  opt2   : Op;
  ways   : array [WayIdx] of Line;
  rmw    : array [RmwIdx] of Rmw;
  trk    : array [TrkIdx] of Tracker;
  fill   : Fill;
  ev     : Evict;
  port   : array [PortIdx] of Port;
  snp    : Snoop;
  ghost  : array [Addr] of Data;
  mem    : array [Addr] of Data;
  rr     : PortIdx;
  left_requests : array [PortIdx] of Budget;
  left_snoops   : Budget;

-- group accesses to the data RAM in the current cycle
  access : array [GroupIdx] of 0..3;

-- =============================================================================
-- Helpers
-- =============================================================================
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

function TrkHit(a : Addr) : boolean;
begin
  return exists t : TrkIdx do trk[t].live & trk[t].addr = a endexists;
end;

function EvHit(a : Addr) : boolean;
begin
  if !ev.live then
    return false;
  end;
  return ev.addr = a;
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

procedure PortIdleState(p : PortIdx);
begin
  undefine port[p];
  port[p].st := PsIdle;
end;

procedure FreeTrk(t : TrkIdx);
begin
  undefine trk[t];
  trk[t].live := false;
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

-- Release of an address: ports and the snoop parked on it are woken
procedure WakeTrk(t : TrkIdx);
begin
  for p : PortIdx do
    if port[p].st = PsParkTrk & port[p].trk = t then
      port[p].st := PsReady;
      undefine port[p].trk;
    end;
    if port[p].st = PsParkSet then
      port[p].st := PsReady;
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
    if port[p].st = PsParkEvict then
      port[p].st := PsReady;
    end;
  end;
end;

procedure WakeSet();
begin
  for p : PortIdx do
    if port[p].st = PsParkSet then
      port[p].st := PsReady;
    end;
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
  a     : Addr;
  prior : Mesi;
  final : Mesi;
  fwd   : boolean;
  done  : boolean;
begin
  a := op.addr;

  -- tracker with a cacheable GO: wait for its release
  for t : TrkIdx do
    if trk[t].live & trk[t].addr = a & trk[t].go then
      snp.inpipe := false;
      snp.parked := true;
      snp.trk    := t;
      return;
    end;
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
  r    : RmwIdx;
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

procedure AllocTrk(p : PortIdx; a : Addr; w : WayIdx; k : TrkKind);
var
  done : boolean;
begin
  done := false;
  for t : TrkIdx do
    if !done & !trk[t].live then
      done          := true;
      trk[t].live   := true;
      trk[t].kind   := k;
      trk[t].addr   := a;
      trk[t].way    := w;
      trk[t].port   := p;
      trk[t].go     := false;
      trk[t].queued := false;
      trk[t].filled := false;
      port[p].st    := PsOwned;
      port[p].trk   := t;
    end;
  end;
end;

procedure PortT2(p : PortIdx; op : Op);
var
  a      : Addr;
  hitway : WayIdx;
  hit    : boolean;
  victim : WayIdx;
  found  : boolean;
  blockd : boolean;
  kind   : TrkKind;
begin
  a          := op.addr;
  port[p].st := PsReady;

  -- write primary re-presented after its fill
  if op.replay then
    hitway := trk[op.trk].way;
    assert trk[op.trk].live & trk[op.trk].filled & ways[hitway].pending &
           ways[hitway].tag = a & (ways[hitway].state = ME | ways[hitway].state = MM)
      "replayed write finds its line gone";
    if !InGroups(op.groups, hitway) then
      port[p].both := true;
      return;
    end;
    ways[hitway].pending := false;
    PortWrite(p, hitway, op);
    FreeTrk(op.trk);
    WakeTrk(op.trk);
    PortIdleState(p);
    return;
  end;

  -- tracker and eviction CAM
  for t : TrkIdx do
    if trk[t].live & trk[t].addr = a then
      port[p].st  := PsParkTrk;
      port[p].trk := t;
      return;
    end;
  end;
  if EvHit(a) then
    port[p].st := PsParkEvict;
    return;
  end;

  -- hit
  hit := false;
  for w : WayIdx do
    if Holds(w, a) & ways[w].state != MI & !ways[w].pending then
      hit    := true;
      hitway := w;
    end;
  end;
  if hit then
    if !InGroups(op.groups, hitway) then
      port[p].both := true;
      return;
    end;
    if op.kind = OkRead then
      UseGroup(hitway);
      assert !RmwBusy(hitway) "read hits a line with a write in flight";
      assert ways[hitway].data = ghost[a] "read returns a value that is not the latest";
      PortIdleState(p);
    elsif ways[hitway].state = ME | ways[hitway].state = MM then
      PortWrite(p, hitway, op);
      PortIdleState(p);
    elsif exists t : TrkIdx do !trk[t].live endexists then
      -- upgrade from S
      ways[hitway].pending := true;
      if op.kind = OkWriteFull then
        AllocTrk(p, a, hitway, TkRdOwnNoData);
      else
        AllocTrk(p, a, hitway, TkRdOwn);
      end;
    end;
    return;
  end;

  -- miss: victim from the port's ways, invalid first, never pending or RMW-busy
  if !exists t : TrkIdx do !trk[t].live endexists then
    return;
  end;
  found  := false;
  blockd := false;
  for w : WayIdx do
    if PortMask(p, w) & !found then
      if ways[w].pending | RmwBusy(w) then
        blockd := true;
      elsif ways[w].state = MI then
        found  := true;
        victim := w;
      end;
    end;
  end;
  for w : WayIdx do
    if PortMask(p, w) & !found & !ways[w].pending & !RmwBusy(w) then
      found  := true;
      victim := w;
    end;
  end;
  if !found then
    if blockd then
      port[p].st := PsParkSet;
    end;
    return;
  end;
  if !InGroups(op.groups, victim) then
    port[p].both := true;
    return;
  end;
  if ways[victim].state = ME | ways[victim].state = MM then
    if ev.live then
      port[p].st := PsParkEvict;
      return;
    end;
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
  AllocTrk(p, a, victim, kind);
end;

-- =============================================================================
-- Arbiter pick
-- =============================================================================
-- Same-line interlock: a write between pick and D5, or a fill between grant
-- and F2, holds every younger op to that line.
function Interlocked(a : Addr) : boolean;
begin
  if opt1.valid & opt1.addr = a & IsWrite(opt1.kind) then return true; end;
  if opt2.valid & opt2.addr = a & IsWrite(opt2.kind) then return true; end;
  if exists r : RmwIdx do rmw[r].valid & rmw[r].addr = a endexists then
    return true;
  end;
  if fill.valid & trk[fill.trk].addr = a then
    return true;
  end;
  return false;
end;

-- Data port of group w three cycles from now: a D5 or the fill granted now
function GroupBusy(g : GroupIdx; fillway : WayIdx; filling : boolean) : boolean;
begin
  if filling & GroupOf(fillway) = g then
    return true;
  end;
  return exists r : RmwIdx do
    rmw[r].valid & GroupOf(rmw[r].way) = g & rmw[r].left = 2
  endexists;
end;

function GroupsFree(g : Groups; fillway : WayIdx; filling : boolean) : boolean;
begin
  return (!g.g0 | !GroupBusy(0, fillway, filling)) &
         (!g.g1 | !GroupBusy(1, fillway, filling));
end;

function PortGroups(p : PortIdx) : Groups;
var
  g : Groups;
begin
  g.g0 := p = 0 | port[p].both;
  g.g1 := p = 1 | port[p].both;
  return g;
end;

-- =============================================================================
-- Clock
-- =============================================================================
-- Host events, one per cycle: 0 none, 1..2 GO and data to a tracker,
-- 3 pull of the eviction entry, 4..7 a snoop (kind, line)
ruleset host : 0..7 do
  rule "clock"
    (host != 1 | (trk[0].live & !trk[0].go)) &
    (host != 2 | (trk[1].live & !trk[1].go)) &
    (host != 3 | ev.live) &
    (host < 4 | (!snp.valid & left_snoops > 0))
  ==>
  var
    op      : Op;
    ft      : TrkIdx;
    fw      : WayIdx;
    fillway : WayIdx;
    filling : boolean;
    picked  : boolean;
    p       : PortIdx;
  begin
    for g : GroupIdx do
      access[g] := 0;
    end;

    -- F2: install the line, release a read's address
    if fill.valid then
      if fill.left = 0 then
        ft := fill.trk;
        fw := trk[ft].way;
        UseGroup(fw);
        assert ways[fw].pending & ways[fw].tag = trk[ft].addr "fill without its pending way";
        ways[fw].state := trk[ft].state;
        if trk[ft].kind != TkRdOwnNoData then
          ways[fw].data := trk[ft].data;
        else
          undefine ways[fw].data;
        end;
        if trk[ft].kind = TkRdShared then
          ways[fw].pending      := false;
          port[trk[ft].port].st := PsReady;
          FreeTrk(ft);
          WakeTrk(ft);
        else
          -- write primary keeps the pending bit until its replay
          trk[ft].filled            := true;
          port[trk[ft].port].st     := PsReady;
          port[trk[ft].port].replay := true;
        end;
        undefine fill;
        fill.valid := false;
      else
        fill.left := fill.left - 1;
      end;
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

    -- T2
    if opt2.valid then
      op := opt2;
      if op.src = SrcSnoop then
        SnoopT2(op);
      elsif op.src = SrcPort0 then
        PortT2(0, op);
      else
        PortT2(1, op);
      end;
    end;

    -- host event
    if host = 1 | host = 2 then
      ft := host - 1;
      assert mem[trk[ft].addr] = ghost[trk[ft].addr] "host supplies stale data";
      trk[ft].go   := true;
      trk[ft].data := mem[trk[ft].addr];
      if trk[ft].kind = TkRdShared then
        trk[ft].state := MS;
      else
        trk[ft].state := ME;
      end;
      trk[ft].queued := true;
    elsif host = 3 then
      if !ev.stale & ev.state = MM then
        assert ev.data = ghost[ev.addr] "written-back data is not the latest";
        mem[ev.addr] := ev.data;
      end;
      undefine ev;
      ev.live := false;
      WakeEvict();
    elsif host >= 4 then
      left_snoops := left_snoops - 1;
      snp.valid  := true;
      snp.inpipe := false;
      snp.parked := false;
      if host <= 5 then
        snp.kind := OkSnpInv;
      else
        snp.kind := OkSnpData;
      end;
      snp.addr := (host - 4) % 2;
    end;

    -- fill grant, ahead of the lookup pick
    filling := false;
    if !fill.valid then
      for t : TrkIdx do
        if !filling & trk[t].live & trk[t].queued &
           !GroupBusy(GroupOf(trk[t].way), 0, false) then
          filling       := true;
          fillway       := trk[t].way;
          fill.valid    := true;
          fill.trk      := t;
          fill.left     := FillLag - 1;
          trk[t].queued := false;
        end;
      end;
    end;

    -- shift and pick: snoop, replay, then ports in round-robin order
    opt2 := opt1;
    opt1 := opi;
    ClearOp(opi);
    picked := false;

    if snp.valid & !snp.inpipe & !snp.parked & !Interlocked(snp.addr) then
      op.groups.g0 := true;
      op.groups.g1 := true;
      if GroupsFree(op.groups, fillway, filling) then
        picked      := true;
        opi.valid   := true;
        opi.src     := SrcSnoop;
        opi.kind    := snp.kind;
        opi.addr    := snp.addr;
        opi.groups  := op.groups;
        opi.replay  := false;
        snp.inpipe  := true;
      end;
    end;

    for k : PortIdx do
      p := (rr + k) % NumPorts;
      if !picked & port[p].st = PsReady & !Interlocked(port[p].addr) &
         GroupsFree(PortGroups(p), fillway, filling) then
        picked      := true;
        opi.valid   := true;
        if p = 0 then
          opi.src := SrcPort0;
        else
          opi.src := SrcPort1;
        end;
        opi.kind    := port[p].kind;
        opi.addr    := port[p].addr;
        opi.groups  := PortGroups(p);
        opi.replay  := port[p].replay;
        if port[p].replay then
          opi.trk := port[p].trk;
        end;
        port[p].st  := PsPipe;
        rr          := (p + 1) % NumPorts;
      end;
    end;

    undefine access;
  end;
end;

-- Engine requests arrive between clock edges, one per idle port
ruleset p : PortIdx; k : OpKind; a : Addr do
  rule "port presents a request"
    port[p].st = PsIdle & left_requests[p] > 0 &
    (k = OkRead | k = OkWritePart | k = OkWriteFull)
  ==>
  begin
    left_requests[p] := left_requests[p] - 1;
    port[p].st     := PsReady;
    port[p].kind   := k;
    port[p].addr   := a;
    port[p].both   := false;
    port[p].replay := false;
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

liveness "every request, snoop and eviction can complete"
  (forall p : PortIdx do port[p].st = PsIdle endforall) &
  (forall t : TrkIdx do !trk[t].live endforall) &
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
  undefine fill;
  undefine ev;
  undefine port;
  undefine snp;
  undefine access;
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
    trk[t].live := false;
  end;
  fill.valid := false;
  ev.live    := false;
  for p : PortIdx do
    port[p].st := PsIdle;
  end;
  snp.valid := false;
  for a : Addr do
    ghost[a].b0 := 0;
    ghost[a].b1 := 0;
    mem[a]      := ghost[a];
  end;
  rr := 0;
  for p : PortIdx do
    left_requests[p] := PortBudget;
  end;
  left_snoops := SnoopBudget;
end;
