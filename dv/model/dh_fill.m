-- -----------------------------------------------------------------------------
-- dh_fill.m : read fills of one set against return slots
-- -----------------------------------------------------------------------------

-- =============================================================================
-- Sizes
-- =============================================================================
const
  -- fill of a read without a usable credit: tracker held, line kept pending
  -- without the tracker, line freed, or line kept and shared with hits while
  -- the oldest read may bypass the set
  FormHeld    : 0;
  FormKept    : 1;
  FormFree    : 2;
  FormShared  : 3;

  Form        : FormHeld;
  NumWays     : 1;
  NumSlots    : 2;
  MaxReads    : 3;
  Port0Reads  : 3;
  Port1Reads  : 2;
  WritePort   : 1;
  FarRead     : true;
  SnoopBudget : 1;
  SharedLine  : false;

  -- shared form: the oldest read also bypasses its line kept in I, and a read
  -- parked on the set is woken when it becomes the oldest
  CurrInvalid : true;
  WakeOldest  : true;

  -- write line last

  NumLines    : 2 * MaxReads + 1;
  WriteLine   : 2 * MaxReads;

type
  WayIdx  : 0..NumWays-1;
  PortIdx : 0..1;
  EntIdx  : 0..MaxReads;
  LineIdx : 0..NumLines-1;
  SlotUse : 0..NumSlots;

  Mesi    : enum { MI, MS, ME, MM };
  EntSt   : enum { EsWait, EsOwned, EsParkTrk, EsParkSet, EsReplay, EsKept, EsCurr, EsSlot,
                   EsDone };
  TrkSt   : enum { TkNone, TkWait, TkQueued, TkHeld, TkWoken, TkReplay, TkSettle };
  SnoopSt : enum { SnIdle, SnWait, SnParked };
  SnpKind : enum { SnpInv, SnpData };

  Way : record
    state   : Mesi;
    pending : boolean;
    tag     : LineIdx;
  end;

  -- a line has at most one live tracker, so a request also holds the state of
  -- its own tracker
  Entry : record
    st        : EntSt;
    trk       : TrkSt;
    way       : WayIdx;
    installed : boolean;
    snooped   : boolean;
  end;

  Port : record
    ent     : array [EntIdx] of Entry;
    reserve : boolean;
    named   : EntIdx;
    general : 0..1;
  end;

  Snoop : record
    st   : SnoopSt;
    kind : SnpKind;
    line : LineIdx;
    port : PortIdx;
    ent  : EntIdx;
  end;

var
  ways        : array [WayIdx] of Way;
  port        : array [PortIdx] of Port;
  snp         : Snoop;
  left_snoops : 0..SnoopBudget;

-- =============================================================================
-- Requests
-- =============================================================================
function Reads(p : PortIdx) : EntIdx;
begin
  if p = 0 then
    return Port0Reads;
  end;
  return Port1Reads;
end;

function IsRead(p : PortIdx; k : EntIdx) : boolean;
begin
  return k < Reads(p);
end;

function IsWrite(p : PortIdx; k : EntIdx) : boolean;
begin
  return p = WritePort & k = Reads(p);
end;

-- youngest read of port 0 in another set, always a hit
function IsFar(p : PortIdx; k : EntIdx) : boolean;
begin
  return FarRead & p = 0 & k + 1 = Port0Reads;
end;

-- shared line: port 0's second read and port 1's first read use the line of
-- port 0's first read
function LineOf(p : PortIdx; k : EntIdx) : LineIdx;
begin
  if IsWrite(p, k) then
    return WriteLine;
  end;
  if SharedLine & ((p = 0 & k = 1) | (p = 1 & k = 0)) then
    return 0;
  end;
  return p * MaxReads + k;
end;

function LineUsed(a : LineIdx) : boolean;
begin
  return exists p : PortIdx do exists k : EntIdx do
    (IsRead(p, k) | IsWrite(p, k)) & !IsFar(p, k) & LineOf(p, k) = a
  endexists endexists;
end;

-- =============================================================================
-- Return slots
-- =============================================================================
function HasSlot(p : PortIdx; k : EntIdx) : boolean;
begin
  return port[p].ent[k].st = EsSlot | port[p].ent[k].st = EsCurr |
         (port[p].ent[k].st = EsReplay & IsRead(p, k));
end;

-- Oldest read still owed on R
function HeadExists(p : PortIdx) : boolean;
begin
  return exists k : EntIdx do IsRead(p, k) & port[p].ent[k].st != EsDone endexists;
end;

function Head(p : PortIdx) : EntIdx;
var
  h     : EntIdx;
  found : boolean;
begin
  h     := 0;
  found := false;
  for k : EntIdx do
    if !found & IsRead(p, k) & port[p].ent[k].st != EsDone then
      found := true;
      h     := k;
    end;
  end;
  return h;
end;

function IsHead(p : PortIdx; k : EntIdx) : boolean;
begin
  return HeadExists(p) & Head(p) = k;
end;

function Free(p : PortIdx) : SlotUse;
var
  used : 0..NumSlots+MaxReads+2;
begin
  used := port[p].general;
  if port[p].reserve then
    used := used + 1;
  end;
  for k : EntIdx do
    if HasSlot(p, k) then
      used := used + 1;
    end;
  end;
  assert used <= NumSlots "more return slots in use than the port has";
  return NumSlots - used;
end;

function HeadNeeds(p : PortIdx) : boolean;
var
  h : EntIdx;
begin
  if !HeadExists(p) then
    return false;
  end;
  h := Head(p);
  return !HasSlot(p, h) & !(port[p].reserve & port[p].named = h);
end;

-- the oldest owed line may take the last slot, any other read only while
-- the reserve stays free
function MayTake(p : PortIdx; k : EntIdx) : boolean;
begin
  return Free(p) >= 1 & (IsHead(p, k) | Free(p) >= 2 | !HeadNeeds(p));
end;

-- owned read before its fill, so a completion credit can answer it
function Demands(p : PortIdx; k : EntIdx) : boolean;
begin
  return IsRead(p, k) & port[p].ent[k].st = EsOwned &
         (port[p].ent[k].trk = TkWait | port[p].ent[k].trk = TkQueued);
end;

function GeneralDemand(p : PortIdx) : boolean;
begin
  return exists k : EntIdx do
    Demands(p, k) & !IsHead(p, k) & !(port[p].reserve & port[p].named = k)
  endexists;
end;

function PickWaits(p : PortIdx) : boolean;
begin
  return exists k : EntIdx do
    IsRead(p, k) & (port[p].ent[k].st = EsWait | port[p].ent[k].st = EsKept)
  endexists;
end;

function PickStarved(p : PortIdx) : boolean;
begin
  return exists k : EntIdx do
    IsRead(p, k) & (port[p].ent[k].st = EsWait | port[p].ent[k].st = EsKept) &
    !MayTake(p, k)
  endexists;
end;

-- =============================================================================
-- Lines and trackers
-- =============================================================================
procedure ClearWay(w : WayIdx);
begin
  undefine ways[w];
  ways[w].state   := MI;
  ways[w].pending := false;
end;

function Present(w : WayIdx; a : LineIdx) : boolean;
begin
  if ways[w].state = MI & !ways[w].pending then
    return false;
  end;
  return ways[w].tag = a;
end;

-- pending way whose read was freed at F2
function KeptWay(w : WayIdx) : boolean;
begin
  return exists p : PortIdx do exists k : EntIdx do
    port[p].ent[k].st = EsKept & port[p].ent[k].way = w
  endexists endexists;
end;

-- read served from a valid kept line, which stays pending
function KeptHit(p : PortIdx; k : EntIdx) : boolean;
begin
  return Form = FormShared & IsRead(p, k) & !IsFar(p, k) & port[p].ent[k].trk = TkNone &
         exists w : WayIdx do
           Present(w, LineOf(p, k)) & ways[w].pending & ways[w].state != MI & KeptWay(w)
         endexists;
end;

-- RdCurr of another request still owed its data
function CurrLive(p : PortIdx; k : EntIdx) : boolean;
begin
  return exists q : PortIdx do exists j : EntIdx do
    port[q].ent[j].st = EsCurr & LineOf(q, j) = LineOf(p, k) & !(q = p & j = k)
  endexists endexists;
end;

-- oldest owed read that misses with every way pending, or finds its line
-- kept and left I by a snoop
function Bypasses(p : PortIdx; k : EntIdx) : boolean;
var
  a : LineIdx;
begin
  a := LineOf(p, k);
  return Form = FormShared & IsRead(p, k) & IsHead(p, k) & !IsFar(p, k) &
         port[p].ent[k].trk = TkNone &
         (!exists u : WayIdx do Present(u, a) | !ways[u].pending endexists |
          (CurrInvalid &
           exists u : WayIdx do
             Present(u, a) & ways[u].pending & ways[u].state = MI & KeptWay(u)
           endexists));
end;

procedure WakeSet();
begin
  for p : PortIdx do
    for k : EntIdx do
      if port[p].ent[k].st = EsParkSet then
        port[p].ent[k].st := EsWait;
      end;
    end;
  end;
end;

procedure ClearPending(w : WayIdx);
begin
  ways[w].pending := false;
  if ways[w].state = MI then
    ClearWay(w);
  end;
  WakeSet();
end;

-- Release broadcast of the tracker of request (p, k)
procedure Release(p : PortIdx; k : EntIdx);
begin
  port[p].ent[k].trk := TkNone;
  if port[p].ent[k].st = EsParkTrk then
    port[p].ent[k].st := EsWait;
  end;
  if port[p].ent[k].st = EsWait | port[p].ent[k].st = EsSlot |
     port[p].ent[k].st = EsDone then
    undefine port[p].ent[k].way;
  end;
  WakeSet();
  if snp.st = SnParked & snp.port = p & snp.ent = k then
    snp.st := SnWait;
    undefine snp.port;
    undefine snp.ent;
  end;
end;

procedure Serve(p : PortIdx; k : EntIdx);
begin
  assert port[p].ent[k].st != EsSlot & port[p].ent[k].st != EsDone "request answered twice";
  port[p].ent[k].installed := false;
  port[p].ent[k].snooped   := false;
  if IsRead(p, k) then
    port[p].ent[k].st := EsSlot;
  else
    port[p].ent[k].st := EsDone;
  end;
end;

procedure GoBack(p : PortIdx; k : EntIdx);
begin
  assert Form != FormShared | port[p].ent[k].snooped "read went back without a snoop";
  port[p].ent[k].st        := EsWait;
  port[p].ent[k].installed := false;
  port[p].ent[k].snooped   := false;
end;

-- A line installed for a read that has not been served may leave only by a
-- snoop or after the read went back for want of a slot
procedure TakeVictim(w : WayIdx);
begin
  if ways[w].state != MI then
    assert !exists p : PortIdx do exists k : EntIdx do
      port[p].ent[k].installed & LineOf(p, k) = ways[w].tag
    endexists endexists "kept line taken before its read is served";
  end;
  ClearWay(w);
end;

-- Replay of a read whose line is kept pending without a live tracker
procedure KeptReplay(p : PortIdx; k : EntIdx);
var
  w : WayIdx;
begin
  w := port[p].ent[k].way;
  assert ways[w].pending & ways[w].tag = LineOf(p, k) "replay finds its line gone";
  undefine port[p].ent[k].way;
  if ways[w].state != MI then
    Serve(p, k);
  else
    assert port[p].ent[k].snooped "kept line invalidated without a snoop";
    GoBack(p, k);
  end;
  ClearPending(w);
end;

-- =============================================================================
-- T2 decisions
-- =============================================================================
procedure NewT2(p : PortIdx; k : EntIdx; v : WayIdx);
var
  a      : LineIdx;
  hit    : boolean;
  pend   : boolean;
  usable : boolean;
  w      : WayIdx;
begin
  a      := LineOf(p, k);
  hit    := false;
  pend   := false;
  usable := false;
  for u : WayIdx do
    if Present(u, a) then
      w    := u;
      pend := ways[u].pending;
      hit  := !ways[u].pending;
      usable := hit & (IsRead(p, k) | ways[u].state = ME | ways[u].state = MM);
    end;
  end;

  if IsFar(p, k) then
    Serve(p, k);
  elsif port[p].ent[k].trk != TkNone then
    port[p].ent[k].st := EsParkTrk;
  elsif CurrLive(p, k) then
    port[p].ent[k].st := EsParkSet;
  elsif KeptHit(p, k) then
    Serve(p, k);
  elsif Bypasses(p, k) then
    -- RdCurr keeps the slot of the pick
    port[p].ent[k].st  := EsCurr;
    port[p].ent[k].trk := TkWait;
  elsif pend then
    port[p].ent[k].st := EsParkSet;
  elsif usable then
    if IsWrite(p, k) then
      ways[w].state := MM;
    end;
    Serve(p, k);
  elsif hit then
    -- upgrade from S
    ways[w].pending    := true;
    port[p].ent[k].st  := EsOwned;
    port[p].ent[k].trk := TkWait;
    port[p].ent[k].way := w;
  elsif ways[v].pending then
    port[p].ent[k].st := EsParkSet;
  else
    TakeVictim(v);
    ways[v].pending    := true;
    ways[v].tag        := a;
    port[p].ent[k].st  := EsOwned;
    port[p].ent[k].trk := TkWait;
    port[p].ent[k].way := v;
  end;
end;

procedure ReplayT2(p : PortIdx; k : EntIdx);
var
  w : WayIdx;
begin
  w := port[p].ent[k].way;
  if IsWrite(p, k) then
    assert port[p].ent[k].trk = TkReplay & ways[w].pending & ways[w].tag = LineOf(p, k)
      "write replay without its pending way";
    ways[w].state := MM;
    Serve(p, k);
    ClearPending(w);
    Release(p, k);
  elsif port[p].ent[k].trk = TkWoken then
    assert ways[w].pending & ways[w].tag = LineOf(p, k) & ways[w].state != MI
      "replay finds its line gone";
    Serve(p, k);
    port[p].ent[k].trk := TkSettle;
  else
    KeptReplay(p, k);
  end;
end;

procedure SnoopT2();
var
  a    : LineIdx;
  park : boolean;
begin
  a    := snp.line;
  park := false;
  for p : PortIdx do
    for k : EntIdx do
      if LineOf(p, k) = a & port[p].ent[k].trk != TkNone & port[p].ent[k].trk != TkWait &
         port[p].ent[k].st != EsCurr & (IsRead(p, k) | IsWrite(p, k)) then
        park     := true;
        snp.port := p;
        snp.ent  := k;
      end;
    end;
  end;

  -- a tracker with its GO holds the snoop until its release
  if park then
    snp.st := SnParked;
    return;
  end;

  for w : WayIdx do
    if Present(w, a) then
      if snp.kind = SnpInv | ways[w].state = MI then
        ways[w].state := MI;
        for p : PortIdx do
          for k : EntIdx do
            if port[p].ent[k].installed & LineOf(p, k) = a then
              port[p].ent[k].installed := false;
              port[p].ent[k].snooped   := true;
            end;
          end;
        end;
        if !ways[w].pending then
          ClearWay(w);
        end;
      else
        ways[w].state := MS;
      end;
    end;
  end;

  undefine snp;
  snp.st := SnIdle;
end;

-- =============================================================================
-- Fill lane
-- =============================================================================
procedure FillF2(p : PortIdx; k : EntIdx);
var
  w : WayIdx;
begin
  -- RdCurr data goes to its slot
  if port[p].ent[k].st = EsCurr then
    Serve(p, k);
    Release(p, k);
    return;
  end;

  w := port[p].ent[k].way;
  assert ways[w].pending & ways[w].tag = LineOf(p, k) "fill without its pending way";

  -- write keeps the pending bit until its replay
  if IsWrite(p, k) then
    ways[w].state      := ME;
    port[p].ent[k].trk := TkReplay;
    port[p].ent[k].st  := EsReplay;
    return;
  end;

  ways[w].state := MS;

  -- answered from the fill line against a completion credit
  if port[p].reserve & port[p].named = k then
    port[p].reserve := false;
    undefine port[p].named;
    Serve(p, k);
    ClearPending(w);
    Release(p, k);
    return;
  end;
  if port[p].general > 0 then
    port[p].general := port[p].general - 1;
    Serve(p, k);
    ClearPending(w);
    Release(p, k);
    return;
  end;

  -- no usable credit
  port[p].ent[k].installed := true;
  if Form = FormHeld then
    port[p].ent[k].trk := TkHeld;
  elsif Form = FormKept | Form = FormShared then
    port[p].ent[k].st := EsKept;
    Release(p, k);
  else
    port[p].ent[k].st := EsWait;
    ClearPending(w);
    Release(p, k);
  end;
end;

-- =============================================================================
-- Rules
-- =============================================================================
-- Victim choice of a miss: invalid first, never pending
function Misses(p : PortIdx; k : EntIdx) : boolean;
begin
  return !IsFar(p, k) & port[p].ent[k].trk = TkNone &
         !exists u : WayIdx do Present(u, LineOf(p, k)) endexists &
         exists u : WayIdx do !ways[u].pending endexists;
end;

function VictimOk(v : WayIdx) : boolean;
begin
  return !ways[v].pending &
         (ways[v].state = MI |
          !exists u : WayIdx do ways[u].state = MI & !ways[u].pending endexists);
end;

-- A new read takes its return slot at the pick
ruleset p : PortIdx; k : EntIdx; v : WayIdx do
  rule "port presents a new request"
    port[p].ent[k].st = EsWait & (IsWrite(p, k) | MayTake(p, k)) &
    (Misses(p, k) -> VictimOk(v)) & (!Misses(p, k) -> v = 0)
  ==>
  begin
    NewT2(p, k, v);
  end;
end;

ruleset p : PortIdx; k : EntIdx do
  rule "port presents a replay"
    port[p].ent[k].st = EsReplay | (port[p].ent[k].st = EsKept & MayTake(p, k))
  ==>
  begin
    if port[p].ent[k].st = EsReplay then
      ReplayT2(p, k);
    else
      KeptReplay(p, k);
    end;
  end;
end;

ruleset p : PortIdx; k : EntIdx do
  rule "host sends GO and data"
    port[p].ent[k].trk = TkWait
  ==>
  begin
    port[p].ent[k].trk := TkQueued;
  end;

  rule "fill reaches F2"
    port[p].ent[k].trk = TkQueued
  ==>
  begin
    FillF2(p, k);
  end;

  -- the woken read takes a slot or goes back and reports the back
  rule "primary wake leaves"
    port[p].ent[k].trk = TkHeld
  ==>
  begin
    assert port[p].ent[k].st = EsOwned "held tracker lost its primary";
    if MayTake(p, k) then
      port[p].ent[k].st  := EsReplay;
      port[p].ent[k].trk := TkWoken;
    else
      GoBack(p, k);
      port[p].ent[k].trk := TkSettle;
    end;
  end;

  rule "tracker settles"
    port[p].ent[k].trk = TkSettle
  ==>
  var
    w : WayIdx;
  begin
    w := port[p].ent[k].way;
    assert ways[w].pending & ways[w].tag = LineOf(p, k) "settle without its pending way";
    ClearPending(w);
    Release(p, k);
  end;

  -- a parked snoop releases the tracker of a woken read and leaves the
  -- pending bit to the read, which holds its slot
  rule "reserve settle"
    port[p].ent[k].trk = TkWoken & snp.st = SnParked & snp.port = p & snp.ent = k
  ==>
  begin
    Release(p, k);
  end;
end;

ruleset p : PortIdx do
  rule "R sends the oldest owed line"
    HeadExists(p) & port[p].ent[Head(p)].st = EsSlot
  ==>
  begin
    port[p].ent[Head(p)].st := EsDone;
    if Form = FormShared & WakeOldest & HeadExists(p) &
       port[p].ent[Head(p)].st = EsParkSet then
      port[p].ent[Head(p)].st := EsWait;
    end;
  end;

  rule "reserve credit to the oldest owed line"
    !port[p].reserve & HeadExists(p) & Demands(p, Head(p)) & Free(p) >= 1
  ==>
  begin
    port[p].reserve := true;
    port[p].named   := Head(p);
  end;

  rule "general credit granted"
    port[p].general = 0 & GeneralDemand(p) & !PickWaits(p) &
    (Free(p) >= 2 | (Free(p) >= 1 & !HeadNeeds(p)))
  ==>
  begin
    port[p].general := 1;
  end;

  rule "general credit recalled"
    port[p].general > 0 & (PickStarved(p) | !GeneralDemand(p))
  ==>
  begin
    port[p].general := 0;
  end;
end;

ruleset a : LineIdx; n : SnpKind do
  rule "host sends a snoop"
    snp.st = SnIdle & left_snoops > 0 & LineUsed(a)
  ==>
  begin
    left_snoops := left_snoops - 1;
    snp.st      := SnWait;
    snp.kind    := n;
    snp.line    := a;
  end;
end;

rule "snoop reaches T2"
  snp.st = SnWait
==>
begin
  SnoopT2();
end;

-- =============================================================================
-- Properties
-- =============================================================================
function AllDone() : boolean;
begin
  return snp.st = SnIdle &
         forall p : PortIdx do forall k : EntIdx do
           port[p].ent[k].st = EsDone & port[p].ent[k].trk = TkNone
         endforall endforall;
end;

rule "every request answered"
  AllDone()
==>
begin
end;

invariant "a pending way belongs to a live tracker or a woken read"
  forall w : WayIdx do
    ways[w].pending ->
      exists p : PortIdx do exists k : EntIdx do
        ((port[p].ent[k].trk != TkNone & port[p].ent[k].st != EsCurr) |
         port[p].ent[k].st = EsReplay | port[p].ent[k].st = EsKept) &
        port[p].ent[k].way = w & LineOf(p, k) = ways[w].tag
      endexists endexists
  endforall;

invariant "an owned or parked request has a live tracker"
  forall p : PortIdx do forall k : EntIdx do
    (port[p].ent[k].st = EsOwned | port[p].ent[k].st = EsParkTrk |
     port[p].ent[k].st = EsCurr) ->
      port[p].ent[k].trk != TkNone
  endforall endforall;

invariant "the reserve credit names the oldest owed line before its fill"
  forall p : PortIdx do
    port[p].reserve -> (IsHead(p, port[p].named) & Demands(p, port[p].named))
  endforall;

-- no back for want of a slot when the line is kept
invariant "a kept line leaves before its read is served only by a snoop"
  Form = FormShared ->
  forall p : PortIdx do forall k : EntIdx do
    port[p].ent[k].installed ->
      exists w : WayIdx do
        ways[w].pending & ways[w].tag = LineOf(p, k) & ways[w].state != MI
      endexists
  endforall endforall;

-- paths that every run must reach
cover "fill of a read holding the reserve credit"
  exists p : PortIdx do
    port[p].reserve & port[p].ent[port[p].named].trk = TkQueued
  endexists;

cover "fill of a read while a general credit is lent"
  exists p : PortIdx do exists k : EntIdx do
    port[p].general > 0 & Demands(p, k) & port[p].ent[k].trk = TkQueued &
    !(port[p].reserve & port[p].named = k)
  endexists endexists;

cover "line kept for a read without a slot"
  exists p : PortIdx do exists k : EntIdx do
    port[p].ent[k].installed & !HasSlot(p, k)
  endexists endexists;

cover "read gone back for want of a slot while its tracker settles"
  exists p : PortIdx do exists k : EntIdx do
    port[p].ent[k].trk = TkSettle & port[p].ent[k].st = EsWait
  endexists endexists;

cover "snoop parked on a held tracker"
  snp.st = SnParked & port[snp.port].ent[snp.ent].trk = TkHeld;

cover "kept line of a woken read left without its tracker"
  exists p : PortIdx do exists k : EntIdx do
    IsRead(p, k) & port[p].ent[k].st = EsReplay & port[p].ent[k].trk = TkNone
  endexists endexists;

cover "kept line invalidated by a snoop"
  exists p : PortIdx do exists k : EntIdx do port[p].ent[k].snooped endexists endexists;

cover "snoop parked on a write before its replay"
  snp.st = SnParked & port[snp.port].ent[snp.ent].trk = TkReplay;

cover "oldest read performed as RdCurr"
  exists p : PortIdx do exists k : EntIdx do port[p].ent[k].st = EsCurr endexists endexists;

cover "RdCurr past its line kept and left I"
  exists p : PortIdx do exists k : EntIdx do
    port[p].ent[k].st = EsCurr &
    exists w : WayIdx do Present(w, LineOf(p, k)) & KeptWay(w) endexists
  endexists endexists;

cover "write parked on a kept line"
  exists p : PortIdx do exists k : EntIdx do
    IsWrite(p, k) & port[p].ent[k].st = EsParkSet &
    exists w : WayIdx do Present(w, LineOf(p, k)) & KeptWay(w) endexists
  endexists endexists;

-- a hit that may be presented is explored, so the cover holds the event
cover "read served from another read's kept line"
  exists p : PortIdx do exists k : EntIdx do
    port[p].ent[k].st = EsWait & MayTake(p, k) & KeptHit(p, k)
  endexists endexists;

liveness "every request and the snoop can be answered"
  AllDone();

-- =============================================================================
-- Start state
-- =============================================================================
startstate "reset"
begin
  undefine ways;
  undefine port;
  undefine snp;
  for w : WayIdx do
    ClearWay(w);
  end;
  for p : PortIdx do
    for k : EntIdx do
      if IsRead(p, k) | IsWrite(p, k) then
        port[p].ent[k].st := EsWait;
      else
        port[p].ent[k].st := EsDone;
      end;
      port[p].ent[k].trk       := TkNone;
      port[p].ent[k].installed := false;
      port[p].ent[k].snooped   := false;
    end;
    port[p].reserve := false;
    port[p].general := 0;
  end;
  snp.st      := SnIdle;
  left_snoops := SnoopBudget;
end;
