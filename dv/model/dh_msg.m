-- -----------------------------------------------------------------------------
-- dh_msg.m : host and device coherence messages on unordered channels
-- -----------------------------------------------------------------------------

-- =============================================================================
-- Sizes
-- =============================================================================
const
  NumAddr     : 1;
  NumTrk      : 2;
  InjectError : true;
  -- a miss to a line outside the model takes the way
  OutsideMiss : true;

type
  Addr    : scalarset(NumAddr);
  Trk     : scalarset(NumTrk);
  Bit     : 0..1;
  Choice  : 0..4;

  -- byte 0 is written by the engines, byte 1 by the host CPU
  Data : record
    b0 : Bit;
    b1 : Bit;
  end;

  Mesi    : enum { MI, MS, ME, MM };
  GoSt    : enum { GoNone, GoI, GoS, GoE, GoM, GoErr };
  EngKind : enum { EkRead, EkReadNa, EkWrite, EkWriteFull, EkWriteNa, EkFlush };
  EngSt   : enum { EsIdle, EsReq, EsOwned, EsReplay };
  TrkKind : enum { TkRdShared, TkRdAny, TkRdCurr, TkRdOwn, TkRdOwnNoData,
                   TkItoMWr, TkWrInv, TkClFlush };
  SnpOp   : enum { SnpNone, SnpData, SnpInv, SnpCur };
  HostSt  : enum { HcI, HcS, HcM };
  SfSt    : enum { SfI, SfS, SfOwn };
  HaSt    : enum { HaIdle, HaSnoop, HaPull };
  HostOp  : enum { HoRead, HoWrite, HoReadCur };

  -- one engine request per line
  Engine : record
    st   : EngSt;
    kind : EngKind;
    x    : Bit;
    trk  : Trk;
  end;

  -- the single way shared by every address
  Way : record
    state   : Mesi;
    pending : boolean;
    tag     : Addr;
    data    : Data;
  end;

  -- tracker with the host messages that name it
  Tracker : record
    live     : boolean;
    kind     : TrkKind;
    addr     : Addr;
    upgrade  : boolean;
    go       : GoSt;
    has_data : boolean;
    data     : Data;
    err_data : boolean;
    pulled   : boolean;
    wdata    : Data;
    filled   : boolean;
    req      : boolean;
    h_go     : GoSt;
    h_gopull : boolean;
    h_pull   : boolean;
    h_data   : boolean;
    h_val    : Data;
    h_err    : boolean;
  end;

  -- eviction entry with the host messages that name it
  Evict : record
    live     : boolean;
    addr     : Addr;
    dirty    : boolean;
    state    : Mesi;
    data     : Data;
    stale    : boolean;
    go       : GoSt;
    pulled   : boolean;
    req      : boolean;
    h_go     : GoSt;
    h_gopull : boolean;
    h_pull   : boolean;
  end;

  -- host home agent, snoop filter, host cache and memory per line
  Host : record
    mem       : Data;
    ghost     : Data;
    hc        : HostSt;
    hdata     : Data;
    sf        : SfSt;
    ha        : HaSt;
    op        : HostOp;
    y         : Bit;
    pull_full : boolean;
    pull_ev   : boolean;
    pull_wr   : boolean;
    snp       : SnpOp;
    rsp       : boolean;
    rsp_prior : Mesi;
    rsp_final : Mesi;
    rsp_fwd   : boolean;
    got_rsp   : boolean;
    d_valid   : boolean;
    d_val     : Data;
    d_stale   : boolean;
  end;

var
  eng  : array [Addr] of Engine;
  way  : Way;
  trk  : array [Trk] of Tracker;
  ev   : Evict;
  snq  : array [Addr] of SnpOp;
  host : array [Addr] of Host;

-- =============================================================================
-- Helpers
-- =============================================================================
function WayHolds(a : Addr) : boolean;
begin
  if way.state = MI & !way.pending then
    return false;
  end;
  return way.tag = a;
end;

function TrkLive(a : Addr) : boolean;
begin
  return exists t : Trk do trk[t].live & trk[t].addr = a endexists;
end;

function EvLive(a : Addr) : boolean;
begin
  if !ev.live then
    return false;
  end;
  return ev.addr = a;
end;

function DevReadable(a : Addr) : boolean;
begin
  return WayHolds(a) & way.state != MI & !way.pending & !TrkLive(a);
end;

function GoInFlight(a : Addr) : boolean;
begin
  if exists t : Trk do
       trk[t].live & trk[t].addr = a & trk[t].h_go != GoNone
     endexists then
    return true;
  end;
  if EvLive(a) & ev.h_go != GoNone then
    return true;
  end;
  return false;
end;

function SnoopParks(a : Addr) : boolean;
begin
  return exists t : Trk do
    trk[t].live & trk[t].addr = a &
    (trk[t].go = GoS | trk[t].go = GoE | trk[t].go = GoM)
  endexists;
end;

function GoMesi(g : GoSt) : Mesi;
begin
  switch g
  case GoS: return MS;
  case GoE: return ME;
  case GoM: return MM;
  else return MI;
  endswitch;
end;

function IsWriteKind(k : TrkKind) : boolean;
begin
  return k = TkItoMWr | k = TkWrInv;
end;

function IsReadKind(k : TrkKind) : boolean;
begin
  return k = TkRdShared | k = TkRdAny | k = TkRdCurr;
end;

function HasData(k : TrkKind) : boolean;
begin
  return k = TkRdShared | k = TkRdAny | k = TkRdCurr | k = TkRdOwn;
end;

function Completes(t : Trk) : boolean;
begin
  if trk[t].kind = TkRdCurr then
    return trk[t].has_data;
  end;
  if trk[t].go != GoI & trk[t].go != GoErr then
    return false;
  end;
  if IsWriteKind(trk[t].kind) then
    return trk[t].go = GoErr | trk[t].pulled;
  end;
  return trk[t].has_data | !HasData(trk[t].kind);
end;

procedure ClearWay();
begin
  undefine way;
  way.state   := MI;
  way.pending := false;
end;

procedure EngineDone(a : Addr);
begin
  undefine eng[a];
  eng[a].st := EsIdle;
end;

procedure FreeTrk(t : Trk);
begin
  assert !trk[t].req & trk[t].h_go = GoNone & !trk[t].h_pull & !trk[t].h_data
    "tracker freed with a host message still naming it";
  undefine trk[t];
  trk[t].live     := false;
  trk[t].req      := false;
  trk[t].h_go     := GoNone;
  trk[t].h_gopull := false;
  trk[t].h_pull   := false;
  trk[t].h_data   := false;
end;

procedure FreeEv();
begin
  assert !ev.req & ev.h_go = GoNone & !ev.h_pull
    "eviction entry freed with a host message still naming it";
  undefine ev;
  ev.live     := false;
  ev.req      := false;
  ev.h_go     := GoNone;
  ev.h_gopull := false;
  ev.h_pull   := false;
end;

function FreeTrkExists() : boolean;
begin
  return exists t : Trk do !trk[t].live endexists;
end;

procedure AllocTrk(a : Addr; k : TrkKind; upgrade : boolean; wdata : Data);
var
  done : boolean;
begin
  done := false;
  for t : Trk do
    if !done & !trk[t].live then
      done            := true;
      trk[t].live     := true;
      trk[t].kind     := k;
      trk[t].addr     := a;
      trk[t].upgrade  := upgrade;
      trk[t].go       := GoNone;
      trk[t].has_data := false;
      trk[t].err_data := false;
      trk[t].pulled   := false;
      trk[t].filled   := false;
      trk[t].req      := true;
      if IsWriteKind(k) then
        trk[t].wdata := wdata;
      end;
      eng[a].st  := EsOwned;
      eng[a].trk := t;
    end;
  end;
  assert done "no free tracker";
end;

-- Victim for an allocation: S is dropped, E and M move to the eviction entry.
-- Returns false (op parks) when the way is pending or the entry is busy.
function TakeVictim() : boolean;
begin
  if way.pending then
    return false;
  end;
  if way.state = MI then
    return true;
  end;
  if way.state = MS then
    ClearWay();
    return true;
  end;
  if ev.live then
    return false;
  end;
  ev.live   := true;
  ev.addr   := way.tag;
  ev.dirty  := way.state = MM;
  ev.state  := way.state;
  ev.data   := way.data;
  ev.stale  := false;
  ev.go     := GoNone;
  ev.pulled := false;
  ev.req    := true;
  ClearWay();
  return true;
end;

procedure SnoopTable(op : SnpOp; prior : Mesi; var final : Mesi; var fwd : boolean);
begin
  fwd := false;
  switch op
  case SnpData:
    if prior = MI then
      final := MI;
    else
      final := MS;
    end;
    fwd := prior = MM;
  case SnpInv:
    final := MI;
    fwd   := prior = MM;
  case SnpCur:
    if prior = MM then
      final := MS;
      fwd   := true;
    else
      final := prior;
    end;
  else
    error "snoop table without a snoop";
  endswitch;
end;

procedure SendPullData(a : Addr; d : Data; stale : boolean);
begin
  assert !host[a].d_valid "second D2H Data message for one host transaction";
  host[a].d_valid := true;
  host[a].d_val   := d;
  host[a].d_stale := stale;
end;

-- =============================================================================
-- Engine requests
-- =============================================================================
function IsEngWrite(k : EngKind) : boolean;
begin
  return k = EkWrite | k = EkWriteFull | k = EkWriteNa;
end;

procedure WriteLine(a : Addr; k : EngKind; x : Bit);
begin
  way.data.b0 := x;
  if k = EkWriteFull then
    way.data.b1 := x;
  end;
  way.state     := MM;
  host[a].ghost := way.data;
end;

procedure Lookup(a : Addr);
var
  k     : EngKind;
  x     : Bit;
  wdata : Data;
begin
  k        := eng[a].kind;
  x        := 0;
  if IsEngWrite(k) then
    x := eng[a].x;
  end;
  wdata.b0 := 0;
  wdata.b1 := 0;

  -- tracker and eviction CAM hits park
  if TrkLive(a) | EvLive(a) then
    return;
  end;

  -- hit
  if DevReadable(a) then
    switch k
    case EkRead, EkReadNa:
      assert way.data = host[a].ghost "read hit returns a value that is not the latest";
      EngineDone(a);
    case EkWrite, EkWriteFull, EkWriteNa:
      if way.state = ME | way.state = MM then
        WriteLine(a, k, x);
        EngineDone(a);
      elsif !FreeTrkExists() then
        return;
      elsif k = EkWrite | k = EkWriteFull then
        way.pending := true;
        if k = EkWrite then
          AllocTrk(a, TkRdOwn, true, wdata);
        else
          AllocTrk(a, TkRdOwnNoData, true, wdata);
        end;
      else
        ClearWay();
        wdata.b0 := x;
        wdata.b1 := x;
        AllocTrk(a, TkWrInv, false, wdata);
      end;
    case EkFlush:
      if way.state = MS then
        ClearWay();
      elsif !ev.live then
        if TakeVictim() then
        end;
      end;
    endswitch;
    return;
  end;

  -- miss
  if !FreeTrkExists() then
    return;
  end;
  switch k
  case EkRead, EkWrite, EkWriteFull:
    if !TakeVictim() then
      return;
    end;
    way.state   := MI;
    way.pending := true;
    way.tag     := a;
    switch k
    case EkRead:      AllocTrk(a, TkRdAny, false, wdata);
    case EkWrite:     AllocTrk(a, TkRdOwn, false, wdata);
    case EkWriteFull: AllocTrk(a, TkRdOwnNoData, false, wdata);
    endswitch;
  case EkReadNa:
    AllocTrk(a, TkRdCurr, false, wdata);
  case EkWriteNa:
    wdata.b0 := x;
    wdata.b1 := x;
    AllocTrk(a, TkWrInv, false, wdata);
  case EkFlush:
    AllocTrk(a, TkClFlush, false, wdata);
  endswitch;
end;

-- A write stores the complement of the latest byte 0, so a lost or stale
-- write always shows as a wrong value.
ruleset a : Addr; k : EngKind do
  rule "engine issues"
    eng[a].st = EsIdle
  ==>
  begin
    eng[a].st   := EsReq;
    eng[a].kind := k;
    if IsEngWrite(k) then
      eng[a].x := 1 - host[a].ghost.b0;
    end;
  end;
end;

ruleset a : Addr do
  rule "engine request looked up"
    eng[a].st = EsReq
  ==>
  begin
    Lookup(a);
  end;

  -- a write primary re-presented after its fill, performed as a hit
  rule "write primary replayed"
    eng[a].st = EsReplay
  ==>
  var
    t : Trk;
  begin
    t := eng[a].trk;
    assert trk[t].live & trk[t].filled "replay without a filled tracker";
    assert WayHolds(a) & way.pending & (way.state = ME | way.state = MM)
      "write primary finds the line not owned";
    way.pending := false;
    WriteLine(a, eng[a].kind, eng[a].x);
    FreeTrk(t);
    EngineDone(a);
  end;
end;

rule "miss to another line takes the way"
  OutsideMiss & !way.pending & way.state != MI & !ev.live
==>
begin
  if TakeVictim() then
    ClearWay();
  end;
end;

-- =============================================================================
-- Device trackers
-- =============================================================================
ruleset t : Trk do
  rule "tracker receives GO"
    trk[t].h_go != GoNone
  ==>
  var
    g : GoSt;
  begin
    g := trk[t].h_go;
    assert trk[t].live "GO for an idle tracker";
    assert trk[t].go = GoNone "second GO for a tracker";
    switch trk[t].kind
    case TkRdShared:
      assert g = GoS | g = GoI | g = GoErr "GO state not allowed for RdShared";
    case TkRdAny:
      assert g != GoNone "GO state not allowed for RdAny";
    case TkRdCurr:
      error "GO for RdCurr";
    case TkRdOwn, TkRdOwnNoData:
      assert g = GoE | g = GoM | g = GoI | g = GoErr "GO state not allowed for RdOwn";
    case TkItoMWr, TkWrInv, TkClFlush:
      assert g = GoI | g = GoErr "GO state not allowed for a write";
    endswitch;
    trk[t].go := g;
    if trk[t].h_gopull then
      assert IsWriteKind(trk[t].kind) "GO_WritePull for a read";
      assert !trk[t].pulled "second pull";
      SendPullData(trk[t].addr, trk[t].wdata, false);
      trk[t].pulled := true;
    end;
    trk[t].h_go     := GoNone;
    trk[t].h_gopull := false;
  end;

  rule "tracker receives WritePull"
    trk[t].h_pull
  ==>
  begin
    assert trk[t].live "WritePull for an idle tracker";
    assert IsWriteKind(trk[t].kind) "WritePull for a read";
    assert !trk[t].pulled "second pull";
    SendPullData(trk[t].addr, trk[t].wdata, false);
    trk[t].pulled := true;
    trk[t].h_pull := false;
  end;

  rule "tracker receives data"
    trk[t].h_data
  ==>
  begin
    assert trk[t].live "data for an idle tracker";
    assert HasData(trk[t].kind) "data for a request without data";
    assert !trk[t].has_data "second data for a tracker";
    trk[t].has_data := true;
    trk[t].data     := trk[t].h_val;
    trk[t].err_data := trk[t].h_err;
    trk[t].h_data   := false;
    undefine trk[t].h_val;
    trk[t].h_err    := false;
  end;

  -- fill lane: cacheable GO and data (GO alone for RdOwnNoData)
  rule "tracker fills the line"
    trk[t].live & !trk[t].filled &
    (trk[t].go = GoS | trk[t].go = GoE | trk[t].go = GoM) &
    (trk[t].has_data | trk[t].kind = TkRdOwnNoData)
  ==>
  var
    a : Addr;
  begin
    a := trk[t].addr;
    assert !trk[t].err_data "cacheable GO with error data";
    assert way.pending & way.tag = a "fill without its pending way";
    -- a write primary keeps the pending bit until its replay, so the line
    -- cannot be taken as a victim in between
    way.state   := GoMesi(trk[t].go);
    way.pending := trk[t].kind = TkRdOwn | trk[t].kind = TkRdOwnNoData;
    if trk[t].has_data then
      way.data := trk[t].data;
    else
      undefine way.data;
    end;
    if trk[t].kind = TkRdShared | trk[t].kind = TkRdAny then
      -- read primary replays as a hit; a snoop may take the line first
      FreeTrk(t);
      eng[a].st := EsReq;
      undefine eng[a].trk;
    else
      trk[t].filled := true;
      eng[a].st     := EsReplay;
    end;
  end;

  -- non-cacheable completions, errors, writes to the host, CLFlush
  ruleset accept : boolean do
    rule "tracker completes without a fill"
      trk[t].live & (accept | IsReadKind(trk[t].kind)) & Completes(t)
    ==>
    var
      a : Addr;
    begin
      a := trk[t].addr;
      switch trk[t].kind
      case TkRdShared, TkRdAny, TkRdCurr:
        if trk[t].kind != TkRdCurr then
          assert way.pending & way.tag = a "GO-I read without its pending way";
          ClearWay();
        end;
        if accept then
          EngineDone(a);
        else
          -- no return slot: data discarded, request goes back as new
          eng[a].st := EsReq;
          undefine eng[a].trk;
        end;
        FreeTrk(t);
      case TkRdOwn, TkRdOwnNoData:
        -- SLVERR, no update; an S copy being upgraded is dropped
        assert way.pending & way.tag = a "GO-I write without its pending way";
        ClearWay();
        EngineDone(a);
        FreeTrk(t);
      case TkItoMWr, TkWrInv:
        if trk[t].go = GoErr | trk[t].pulled then
          EngineDone(a);
          FreeTrk(t);
        end;
      case TkClFlush:
        EngineDone(a);
        FreeTrk(t);
      endswitch;
    end;
  end;
end;

-- =============================================================================
-- Eviction entry
-- =============================================================================
rule "eviction entry receives GO"
  ev.h_go != GoNone
==>
begin
  assert ev.live "GO for an idle eviction entry";
  assert ev.go = GoNone "second GO for an eviction entry";
  assert ev.h_go = GoI | ev.h_go = GoErr "GO state not allowed for an eviction";
  ev.go := ev.h_go;
  if ev.h_gopull then
    assert !ev.pulled "second pull";
    SendPullData(ev.addr, ev.data, ev.stale);
    ev.pulled := true;
  end;
  ev.h_go     := GoNone;
  ev.h_gopull := false;
end;

rule "eviction entry receives WritePull"
  ev.h_pull
==>
begin
  assert ev.live "WritePull for an idle eviction entry";
  assert !ev.pulled "second pull";
  SendPullData(ev.addr, ev.data, ev.stale);
  ev.pulled := true;
  ev.h_pull := false;
end;

rule "eviction entry released"
  ev.live & (ev.go = GoErr | (ev.go = GoI & (ev.pulled | !ev.dirty)))
==>
begin
  FreeEv();
end;

-- =============================================================================
-- Device snoops
-- =============================================================================
ruleset a : Addr do
  -- GO before snoop: a snoop does not pass an earlier GO to its line
  rule "snoop arrives"
    host[a].snp != SnpNone & !GoInFlight(a)
  ==>
  begin
    assert snq[a] = SnpNone "second snoop to one line";
    snq[a]      := host[a].snp;
    host[a].snp := SnpNone;
  end;

  rule "snoop looked up"
    snq[a] != SnpNone & !SnoopParks(a)
  ==>
  var
    prior : Mesi;
    final : Mesi;
    fwd   : boolean;
  begin
    assert !host[a].rsp "second snoop response for one line";
    if EvLive(a) then
      if ev.go = GoNone then
        prior := ev.state;
        SnoopTable(snq[a], prior, final, fwd);
        if fwd then
          SendPullData(a, ev.data, false);
        end;
        if fwd | final = MI then
          ev.stale := true;
        end;
        ev.state := final;
      else
        prior := MI;
        final := MI;
        fwd   := false;
      end;
    elsif WayHolds(a) then
      prior := way.state;
      SnoopTable(snq[a], prior, final, fwd);
      if fwd then
        SendPullData(a, way.data, false);
      end;
      way.state := final;
      if final = MI & !way.pending then
        ClearWay();
      end;
    else
      prior := MI;
      final := MI;
      fwd   := false;
    end;
    host[a].rsp       := true;
    host[a].rsp_prior := prior;
    host[a].rsp_final := final;
    host[a].rsp_fwd   := fwd;
    snq[a]            := SnpNone;
  end;
end;

-- =============================================================================
-- Host home agent: device requests
-- =============================================================================
procedure HostDropCopy(a : Addr);
begin
  if host[a].hc = HcM then
    host[a].mem := host[a].hdata;
  end;
  host[a].hc := HcI;
  undefine host[a].hdata;
end;

function LatestValue(a : Addr) : Data;
begin
  if host[a].hc = HcM then
    return host[a].hdata;
  end;
  return host[a].mem;
end;

procedure SendGo(t : Trk; g : GoSt; gopull : boolean);
begin
  trk[t].h_go     := g;
  trk[t].h_gopull := gopull;
end;

procedure SendData(t : Trk; d : Data; err : boolean);
begin
  trk[t].h_data := true;
  trk[t].h_val  := d;
  trk[t].h_err  := err;
end;

function ChoiceOk(k : TrkKind; c : Choice; hc : HostSt) : boolean;
begin
  switch k
  case TkRdShared:    return c = 0 | (InjectError & (c = 1 | c = 2));
  case TkRdAny:       return c = 0 | c = 1 | (c = 2 & hc = HcM) | (InjectError & (c = 3 | c = 4));
  case TkRdCurr:      return c = 0;
  case TkRdOwn:       return c = 0 | (c = 1 & hc = HcM) | (InjectError & (c = 2 | c = 3));
  case TkRdOwnNoData: return c = 0 | (InjectError & (c = 2 | c = 3));
  case TkItoMWr:      return c = 0 | c = 1 | (InjectError & c = 3);
  case TkWrInv:       return c = 0 | c = 1 | (InjectError & c = 3);
  case TkClFlush:     return c = 0;
  endswitch;
  return false;
end;

ruleset t : Trk; c : Choice do
  rule "home agent takes a device request"
    trk[t].req & host[trk[t].addr].ha = HaIdle &
    ChoiceOk(trk[t].kind, c, host[trk[t].addr].hc)
  ==>
  var
    a    : Addr;
    v    : Data;
    ones : Data;
  begin
    a       := trk[t].addr;
    trk[t].req := false;
    ones.b0 := 1;
    ones.b1 := 1;

    switch trk[t].kind
    case TkRdShared, TkRdAny, TkRdCurr, TkRdOwn:
      assert host[a].sf != SfOwn "device reads a line the host believes it owns";
    endswitch;

    switch trk[t].kind
    case TkRdShared, TkRdAny:
      if c = 0 then
        if host[a].hc = HcM then
          host[a].mem := host[a].hdata;
          host[a].hc  := HcS;
        end;
        assert host[a].mem = host[a].ghost "host supplies stale data";
        host[a].sf := SfS;
        SendGo(t, GoS, false);
        SendData(t, host[a].mem, false);
      elsif trk[t].kind = TkRdAny & c = 1 then
        HostDropCopy(a);
        assert host[a].mem = host[a].ghost "host supplies stale data";
        host[a].sf := SfOwn;
        SendGo(t, GoE, false);
        SendData(t, host[a].mem, false);
      elsif trk[t].kind = TkRdAny & c = 2 then
        v          := host[a].hdata;
        host[a].hc := HcI;
        undefine host[a].hdata;
        host[a].sf := SfOwn;
        SendGo(t, GoM, false);
        SendData(t, v, false);
      elsif (trk[t].kind = TkRdShared & c = 1) | (trk[t].kind = TkRdAny & c = 4) then
        v := LatestValue(a);
        assert v = host[a].ghost "host supplies stale data";
        host[a].sf := SfI;
        SendGo(t, GoI, false);
        SendData(t, v, false);
      else
        host[a].sf := SfI;
        SendGo(t, GoErr, false);
        SendData(t, ones, true);
      end;
    case TkRdCurr:
      v := LatestValue(a);
      assert v = host[a].ghost "host supplies stale data";
      SendData(t, v, false);
    case TkRdOwn, TkRdOwnNoData:
      if c = 0 then
        HostDropCopy(a);
        host[a].sf := SfOwn;
        SendGo(t, GoE, false);
        if trk[t].kind = TkRdOwn then
          assert host[a].mem = host[a].ghost "host supplies stale data";
          SendData(t, host[a].mem, false);
        end;
      elsif c = 1 then
        v          := host[a].hdata;
        host[a].hc := HcI;
        undefine host[a].hdata;
        host[a].sf := SfOwn;
        SendGo(t, GoM, false);
        SendData(t, v, false);
      elsif c = 2 then
        host[a].sf := SfI;
        SendGo(t, GoI, false);
        if trk[t].kind = TkRdOwn then
          SendData(t, LatestValue(a), false);
        end;
      else
        host[a].sf := SfI;
        SendGo(t, GoErr, false);
        if trk[t].kind = TkRdOwn then
          SendData(t, ones, true);
        end;
      end;
    case TkItoMWr, TkWrInv:
      HostDropCopy(a);
      host[a].sf := SfI;
      if c = 3 then
        SendGo(t, GoErr, false);
      else
        host[a].ha        := HaPull;
        host[a].pull_full := trk[t].kind = TkItoMWr;
        host[a].pull_ev   := false;
        host[a].pull_wr   := true;
        if c = 0 then
          SendGo(t, GoI, true);
        else
          SendGo(t, GoI, false);
          trk[t].h_pull := true;
        end;
      end;
    case TkClFlush:
      assert host[a].sf != SfOwn "CLFlush while the device owns the line";
      HostDropCopy(a);
      host[a].sf := SfI;
      SendGo(t, GoI, false);
    endswitch;
  end;
end;

ruleset c : Choice do
  rule "home agent takes an eviction"
    ev.live & ev.req & host[ev.addr].ha = HaIdle &
    (c = 0 | c = 1 | (InjectError & c = 3))
  ==>
  var
    a : Addr;
  begin
    a      := ev.addr;
    ev.req := false;
    if c = 3 then
      -- GO-Err: the device drops the line; an owned line is lost by agreement
      if host[a].sf = SfOwn then
        host[a].ghost := host[a].mem;
      end;
      host[a].sf := SfI;
      ev.h_go    := GoErr;
    elsif !ev.dirty & c = 0 then
      host[a].sf := SfI;
      ev.h_go    := GoI;
    else
      host[a].sf        := SfI;
      host[a].ha        := HaPull;
      host[a].pull_full := true;
      host[a].pull_ev   := true;
      host[a].pull_wr   := ev.dirty;
      if c = 0 | !ev.dirty then
        ev.h_go     := GoI;
        ev.h_gopull := true;
      else
        ev.h_go   := GoI;
        ev.h_pull := true;
      end;
    end;
  end;
end;

-- =============================================================================
-- Host home agent: data, snoop responses, host CPU
-- =============================================================================
ruleset a : Addr do
  rule "home agent receives pulled data"
    host[a].ha = HaPull & host[a].d_valid
  ==>
  begin
    if !host[a].d_stale then
      if host[a].pull_ev then
        if host[a].pull_wr then
          assert host[a].d_val = host[a].ghost "written-back dirty data is not the latest";
        else
          assert host[a].d_val = host[a].mem "clean eviction data differs from memory";
        end;
        host[a].mem := host[a].d_val;
      else
        assert host[a].mem = host[a].ghost "memory stale under a device write";
        host[a].mem.b0 := host[a].d_val.b0;
        if host[a].pull_full then
          host[a].mem.b1 := host[a].d_val.b1;
        end;
        host[a].ghost := host[a].mem;
      end;
    end;
    host[a].d_valid := false;
    undefine host[a].d_val;
    host[a].d_stale := false;
    host[a].ha      := HaIdle;
    undefine host[a].pull_full;
    undefine host[a].pull_ev;
    undefine host[a].pull_wr;
  end;

  rule "home agent receives snoop response"
    host[a].rsp
  ==>
  begin
    assert host[a].ha = HaSnoop "snoop response without a snoop";
    assert !host[a].got_rsp "second snoop response";
    host[a].got_rsp := true;
    host[a].rsp     := false;
  end;

  rule "host transaction completes after snoop"
    host[a].ha = HaSnoop & host[a].got_rsp & (!host[a].rsp_fwd | host[a].d_valid)
  ==>
  var
    final : Mesi;
  begin
    final := host[a].rsp_final;
    if host[a].rsp_fwd then
      assert host[a].rsp_prior = MM "data forwarded from a clean line";
      assert host[a].d_val = host[a].ghost "forwarded data is not the latest";
      host[a].mem     := host[a].d_val;
      host[a].d_valid := false;
      undefine host[a].d_val;
      host[a].d_stale := false;
    else
      assert !host[a].d_valid "snoop data without a forwarding response";
    end;

    switch host[a].op
    case HoRead:
      assert final = MS | final = MI "SnpData leaves the line owned";
    case HoWrite:
      assert final = MI "SnpInv leaves a copy";
    case HoReadCur:
      assert final = host[a].rsp_prior | (host[a].rsp_prior = MM & final = MS)
        "SnpCur changes a clean line";
    endswitch;

    switch final
    case MI:     host[a].sf := SfI;
    case MS:     host[a].sf := SfS;
    case ME, MM: host[a].sf := SfOwn;
    endswitch;

    switch host[a].op
    case HoRead:
      host[a].hc    := HcS;
      host[a].hdata := host[a].mem;
    case HoWrite:
      host[a].hc       := HcM;
      host[a].hdata    := host[a].mem;
      host[a].hdata.b1 := host[a].y;
      host[a].ghost    := host[a].hdata;
    case HoReadCur:
      if host[a].sf != SfOwn then
        assert host[a].mem = host[a].ghost "SnpCur read returns a stale value";
      end;
    endswitch;

    host[a].ha      := HaIdle;
    host[a].got_rsp := false;
    undefine host[a].op;
    undefine host[a].y;
    undefine host[a].rsp_prior;
    undefine host[a].rsp_final;
    undefine host[a].rsp_fwd;
  end;

  rule "host CPU reads"
    host[a].ha = HaIdle & host[a].hc = HcI
  ==>
  begin
    if host[a].sf = SfOwn then
      host[a].snp := SnpData;
      host[a].ha  := HaSnoop;
      host[a].op  := HoRead;
    else
      host[a].hc    := HcS;
      host[a].hdata := host[a].mem;
    end;
  end;

  rule "host CPU reads current"
    host[a].ha = HaIdle & host[a].hc = HcI & host[a].sf = SfOwn
  ==>
  begin
    host[a].snp := SnpCur;
    host[a].ha  := HaSnoop;
    host[a].op  := HoReadCur;
  end;

  rule "host CPU writes"
    host[a].ha = HaIdle
  ==>
  var
    y : Bit;
  begin
    y := 1 - host[a].ghost.b1;
    if host[a].hc = HcM then
      host[a].hdata.b1 := y;
      host[a].ghost    := host[a].hdata;
    elsif host[a].sf = SfI then
      host[a].hc       := HcM;
      host[a].hdata    := host[a].mem;
      host[a].hdata.b1 := y;
      host[a].ghost    := host[a].hdata;
    else
      host[a].snp := SnpInv;
      host[a].ha  := HaSnoop;
      host[a].op  := HoWrite;
      host[a].y   := y;
    end;
  end;

  rule "host CPU evicts"
    host[a].ha = HaIdle & host[a].hc != HcI
  ==>
  begin
    HostDropCopy(a);
  end;
end;

-- =============================================================================
-- Properties
-- =============================================================================
invariant "single writer or many readers"
  forall a : Addr do
    (DevReadable(a) & (way.state = ME | way.state = MM) -> host[a].hc = HcI) &
    (host[a].hc = HcM -> !DevReadable(a))
  endforall;

invariant "device copy holds the latest value"
  forall a : Addr do
    DevReadable(a) -> way.data = host[a].ghost
  endforall;

invariant "host copy holds the latest value"
  forall a : Addr do
    host[a].hc != HcI -> host[a].hdata = host[a].ghost
  endforall;

invariant "memory holds the latest value when no cache owns the line"
  forall a : Addr do
    (host[a].ha = HaIdle & host[a].sf != SfOwn & host[a].hc != HcM) ->
      host[a].mem = host[a].ghost
  endforall;

invariant "device owns only lines the snoop filter records as owned"
  forall a : Addr do
    (DevReadable(a) & (way.state = ME | way.state = MM)) -> host[a].sf = SfOwn
  endforall;

invariant "eviction entry holds the latest value while the host records it as owner"
  ev.live & (ev.state = ME | ev.state = MM) & host[ev.addr].sf = SfOwn ->
    ev.data = host[ev.addr].ghost;

invariant "device data reaches a waiting host transaction"
  forall a : Addr do
    host[a].d_valid -> host[a].ha != HaIdle
  endforall;

liveness "every request and host transaction can complete"
  (forall a : Addr do
     eng[a].st = EsIdle & host[a].ha = HaIdle & snq[a] = SnpNone
   endforall) &
  (forall t : Trk do !trk[t].live endforall) &
  !ev.live;

-- =============================================================================
-- Start state
-- =============================================================================
startstate "reset"
begin
  undefine eng;
  undefine trk;
  undefine host;
  undefine ev;
  ClearWay();

  for a : Addr do
    eng[a].st             := EsIdle;
    snq[a]                := SnpNone;
    host[a].mem.b0        := 0;
    host[a].mem.b1        := 0;
    host[a].ghost         := host[a].mem;
    host[a].hc            := HcI;
    host[a].sf            := SfI;
    host[a].ha            := HaIdle;
    host[a].snp           := SnpNone;
    host[a].rsp           := false;
    host[a].got_rsp       := false;
    host[a].d_valid       := false;
    host[a].d_stale       := false;
  end;

  for t : Trk do
    trk[t].live     := false;
    trk[t].req      := false;
    trk[t].h_go     := GoNone;
    trk[t].h_gopull := false;
    trk[t].h_pull   := false;
    trk[t].h_data   := false;
  end;

  ev.live     := false;
  ev.req      := false;
  ev.h_go     := GoNone;
  ev.h_gopull := false;
  ev.h_pull   := false;
end;
