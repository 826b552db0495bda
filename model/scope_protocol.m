const
  NSM: 2;
  NSL: 2;
  NENT: 2;
  NLD: 2;
  CHQ: 2;
  NTGT: 2;
  WBQ: 2;
  WOPS: 3;
  ROPS: 2;
  MAXV: 3;
  MAXTV: 1;
  ENV: 1;
  WRITER: 0;
  READER: 1;

  -- 0 runs the rules as specified, each other value undoes one rule or brings
  -- back an earlier one
  --   1 a write does not mark the live l1 miss entry stale
  --   2 a stale mshr takes new targets
  --   3 no system-acquire acknowledgment and no wait for the walk
  --   4 a further system-acquire marker does not wait for the walk
  --   5 a tag store or store parks on the mshr of another line that fetches its tag line
  --   6 a probe does not wait for earlier writes of its line to reach memory
  --   7 no system-acquire acknowledgment
  --   8 a probe waits only for the line's mshr and blocks every request of the line
  --   9 a system release marker waits for every parked system atomic
  --  10 a system release marker does not wait for parked system atomics
  --  11 a parked system-acquire marker is answered after the walk without a flip
  BUG: 0;

type
  sm_t: 0..NSM-1;
  ver_t: 0..MAXV;
  tv_t: 0..MAXTV;
  ent_t: 0..NENT-1;
  tgi_t: 0..NTGT-1;
  wbi_t: 0..WBQ-1;
  chi_t: 0..CHQ-1;

  scope_t: enum {GPU, SYS};
  kind_t: enum {K_FILL, K_ACQLD, K_STORE, K_TSTORE, K_ATOMIC, K_RELMK, K_ACQMK};

  req_t: record
    kind: kind_t;
    ent: ent_t;
    scope: scope_t;
    bp: boolean;
  end;

  chan_t: record
    n: 0..CHQ;
    q: array [chi_t] of req_t;
  end;

  -- l1 miss entry; floors are the oldest versions its loads may see
  est_t: enum {E_LIVE, E_STALE};
  ent_rec: record
    st: est_t;
    nld: 1..NLD;
    fd: ver_t;
    ft: tv_t;
    aw: boolean;
    atw: boolean;
  end;

  rsp_t: record
    d: ver_t;
    t: tv_t;
  end;

  sync_t: enum {S_NONE, S_REL_WAIT, S_REL_ACKS, S_ACQ_LOAD, S_ACQ_MK, S_ACQ_ACKS};

  sm_rec: record
    ops: 0..WOPS;
    wleft: 0..1;
    wiss: boolean;
    tiss: boolean;
    l1v: boolean;
    l1d: ver_t;
    l1t: tv_t;
    ent: array [ent_t] of ent_rec;
    wcnt: 0..2;
    sync: sync_t;
    sscope: scope_t;
    acks: 0..NSL;
    afd: ver_t;
    aft: tv_t;
    aaw: boolean;
    atw: boolean;
    amfd: ver_t;
    fd: ver_t;
    ft: tv_t;
  end;

  -- responses in the response crossbar, per sm
  net_rec: record
    ent: array [ent_t] of rsp_t;
    acq: rsp_t;
  end;

  tkind_t: enum {T_FILL, T_ACQ, T_ATOMIC, T_STORE, T_TSTORE};
  tgt_t: record
    kind: tkind_t;
    sm: sm_t;
    ent: ent_t;
    bp: boolean;
    rb: array [sm_t] of boolean;
  end;

  mkind_t: enum {MK_DATA, MK_TAG};
  rd_t: enum {RD_WAIT, RD_OUT, RD_DONE};
  mshr_rec: record
    kind: mkind_t;
    stale: boolean;
    noalloc: boolean;
    rd: rd_t;
    rdv: ver_t;
    nt: 0..NTGT;
    tgt: array [tgi_t] of tgt_t;
  end;

  tc_t: enum {TC_ABS, TC_PEND, TC_PRES};
  tcby_t: enum {BY_OWN, BY_OTHER};
  trd_t: enum {TR_WAIT, TR_OUT};

  wb_rec: record
    v: ver_t;
    sys: boolean;
    rb: array [sm_t] of boolean;
    pb: boolean;
  end;

  pst_t: enum {P_QUEUED, P_WAIT};

  act_t: enum {A_WAIT, A_HIT, A_PARK, A_MISS, A_TAGMSHR, A_PARK_OTHER, A_WRITE,
               A_TSTORE, A_MARKER_ACK, A_SYSREL, A_ACQMK, A_PARKMK};

var
  sysline: boolean;
  gver: ver_t;
  gtv: tv_t;
  relD: ver_t;
  relT: tv_t;
  sysD: ver_t;
  wv: array [sm_t] of ver_t;
  tvv: array [sm_t] of tv_t;

  sm: array [sm_t] of sm_rec;
  net: array [sm_t] of net_rec;
  ch: array [sm_t] of chan_t;

  -- slice 0
  l2v: boolean;
  l2d: ver_t;
  l2t: tv_t;
  l2dirty: boolean;
  l2ep: boolean;
  ep: boolean;
  walk: boolean;
  mv: boolean;
  mshr: mshr_rec;
  tc: tc_t;
  tct: tv_t;
  tcdirty: boolean;
  tcby: tcby_t;
  tcrd: trd_t;
  tcrv: tv_t;
  onum: 0..1;
  other: tgt_t;
  dn: 0..WBQ;
  dwq: array [wbi_t] of wb_rec;
  twv: boolean;
  twt: tv_t;
  memv: ver_t;
  memt: tv_t;
  srm: array [sm_t] of boolean;
  pm: array [sm_t] of boolean;
  pr: array [sm_t] of boolean;
  sfloor: array [sm_t] of ver_t;
  envleft: 0..ENV;
  tleft: 0..1;
  hwleft: 0..1;
  pleft: 0..1;
  pv: boolean;
  pst: pst_t;
  pfloor: ver_t;

function vmax(a: ver_t; b: ver_t): ver_t;
begin
  if a > b then return a; else return b; end;
end;

function tmax(a: tv_t; b: tv_t): tv_t;
begin
  if a > b then return a; else return b; end;
end;

function NewVer(): ver_t;
begin
  assert gver < MAXV "version budget";
  gver := gver + 1;
  return gver;
end;

function NewTag(): tv_t;
begin
  assert gtv < MAXTV "tag version budget";
  gtv := gtv + 1;
  return gtv;
end;

-- channels

function ChRoom(s: sm_t): boolean;
begin
  return ch[s].n < CHQ;
end;

procedure Push(s: sm_t; r: req_t);
begin
  assert ch[s].n < CHQ "channel overflow";
  ch[s].q[ch[s].n] := r;
  ch[s].q[ch[s].n].bp := false;
  ch[s].n := ch[s].n + 1;
end;

procedure Pop(s: sm_t);
begin
  for i: chi_t do
    if i + 1 < ch[s].n then
      ch[s].q[i] := ch[s].q[i + 1];
    end;
  end;
  ch[s].n := ch[s].n - 1;
  undefine ch[s].q[ch[s].n];
end;

-- load checks at the sm: program order against the sm's own writes, and
-- acquire floors

procedure CheckLoad(s: sm_t; d: ver_t; t: tv_t; fd: ver_t; ft: tv_t;
                    aw: boolean; bw: boolean; atw: boolean; btw: boolean);
begin
  assert d >= fd "load misses a write released before its acquire";
  assert t >= ft "load misses a tag store released before its acquire";
  if aw then
    assert !isundefined(wv[s]) "load overtook its own write";
    assert d >= wv[s] "load returned data older than its own write";
  end;
  if bw & !isundefined(wv[s]) then
    assert d < wv[s] "load returned its own later write";
  end;
  if atw then
    assert !isundefined(tvv[s]) "load overtook its own tag store";
    assert t >= tvv[s] "load returned tags older than its own tag store";
  end;
  if btw & !isundefined(tvv[s]) then
    assert t < tvv[s] "load returned its own later tag store";
  end;
end;

procedure FlashInvalidate(s: sm_t);
begin
  sm[s].l1v := false;
  undefine sm[s].l1d;
  undefine sm[s].l1t;
  for e: ent_t do
    if !isundefined(sm[s].ent[e].st) then
      sm[s].ent[e].st := E_STALE;
    end;
  end;
end;

procedure WriteInL1(s: sm_t);
begin
  sm[s].l1v := false;
  undefine sm[s].l1d;
  undefine sm[s].l1t;
  if BUG != 1 then
    for e: ent_t do
      if !isundefined(sm[s].ent[e].st) then
        sm[s].ent[e].st := E_STALE;
      end;
    end;
  end;
end;

procedure EndSync(s: sm_t);
begin
  sm[s].sync := S_NONE;
  undefine sm[s].sscope;
  sm[s].acks := 0;
  undefine sm[s].afd;
  undefine sm[s].aft;
  undefine sm[s].aaw;
  undefine sm[s].atw;
end;

procedure CompleteAcquire(s: sm_t);
begin
  FlashInvalidate(s);
  sm[s].fd := vmax(sm[s].fd, sm[s].afd);
  sm[s].ft := tmax(sm[s].ft, sm[s].aft);
  EndSync(s);
end;

procedure CompleteRelease(s: sm_t);
begin
  if !isundefined(wv[s]) then
    relD := vmax(relD, wv[s]);
    if sm[s].sscope = SYS then
      sysD := vmax(sysD, wv[s]);
      if sysline then
        assert memv >= wv[s] "system release completed before its write reached memory";
      end;
    end;
  end;
  if !isundefined(tvv[s]) then
    relT := tmax(relT, tvv[s]);
  end;
  EndSync(s);
end;

-- slice 0 helpers

function L2Hit(): boolean;
begin
  return l2v & (!sysline | l2ep = ep);
end;

procedure DropLine();
begin
  l2v := false;
  undefine l2d;
  undefine l2t;
  undefine l2dirty;
  undefine l2ep;
end;

procedure Install(d: ver_t; t: tv_t; dirty: boolean);
begin
  l2v := true;
  l2d := d;
  l2t := t;
  l2ep := ep;
  l2dirty := dirty & !sysline;
end;

procedure WbPush(v: ver_t; probe: boolean);
begin
  assert dn < WBQ "write-back buffer overflow";
  dwq[dn].v := v;
  dwq[dn].sys := sysline;
  for s: sm_t do dwq[dn].rb[s] := false; end;
  dwq[dn].pb := probe;
  dn := dn + 1;
end;

-- a parked atomic's write keeps the release markers it was ordered before
procedure WbPushAtomic(v: ver_t; t: tgt_t);
begin
  WbPush(v, false);
  for s: sm_t do
    if t.rb[s] then
      dwq[dn - 1].rb[s] := true;
      sfloor[s] := vmax(sfloor[s], v);
    end;
  end;
end;

procedure StartTagFetch(who: tcby_t);
begin
  tc := TC_PEND;
  tcby := who;
  if twv then
    tcrd := TR_WAIT;
  else
    tcrd := TR_OUT;
    tcrv := memt;
  end;
end;

procedure AllocMshr(k: mkind_t; na: boolean);
begin
  assert !mv "second mshr for the line";
  mv := true;
  mshr.kind := k;
  mshr.stale := false;
  mshr.nt := 0;
  if k = MK_DATA then
    mshr.noalloc := na;
    if dn > 0 then
      mshr.rd := RD_WAIT;
    else
      mshr.rd := RD_OUT;
      mshr.rdv := memv;
    end;
  end;
  if tc = TC_ABS then
    StartTagFetch(BY_OWN);
  end;
end;

procedure Park(r: req_t; s: sm_t);
var t: tgt_t;
begin
  assert mshr.nt < NTGT "target overflow";
  switch r.kind
  case K_FILL:   t.kind := T_FILL; t.ent := r.ent;
  case K_ACQLD:  t.kind := T_ACQ;
  case K_ATOMIC: t.kind := T_ATOMIC;
  case K_STORE:  t.kind := T_STORE;
  case K_TSTORE: t.kind := T_TSTORE;
  else error "request kind cannot park";
  end;
  t.sm := s;
  if r.kind = K_STORE | r.kind = K_TSTORE then
    t.bp := r.bp;
  end;
  if r.kind = K_ATOMIC then
    for x: sm_t do t.rb[x] := false; end;
  end;
  mshr.tgt[mshr.nt] := t;
  mshr.nt := mshr.nt + 1;
end;

procedure FreeMshr();
begin
  mv := false;
  undefine mshr;
end;

procedure SendFill(s: sm_t; e: ent_t; d: ver_t; t: tv_t);
begin
  assert isundefined(net[s].ent[e].d) "second response to an l1 miss entry";
  net[s].ent[e].d := d;
  net[s].ent[e].t := t;
end;

procedure SendAcq(s: sm_t; d: ver_t; t: tv_t);
begin
  assert isundefined(net[s].acq.d) "second response to an acquire load";
  net[s].acq.d := d;
  net[s].acq.t := t;
end;

-- acknowledgments are delivered as they are sent, because a later arrival
-- only holds the sm back longer
procedure SendWack(s: sm_t);
begin
  if sm[s].wcnt = 0 then error "write acknowledgment with no write outstanding"; end;
  sm[s].wcnt := sm[s].wcnt - 1;
end;

procedure SendAack(s: sm_t; old: ver_t);
begin
  if sm[s].wcnt = 0 | isundefined(sm[s].amfd) then error "atomic response with no atomic outstanding"; end;
  assert old >= sm[s].amfd "atomic read a value older than its acquire";
  undefine sm[s].amfd;
  sm[s].wcnt := sm[s].wcnt - 1;
end;

procedure SendMack(s: sm_t);
begin
  if sm[s].sync = S_REL_ACKS | sm[s].sync = S_ACQ_ACKS then
    sm[s].acks := sm[s].acks + 1;
    if sm[s].acks = NSL then
      if sm[s].sync = S_REL_ACKS then
        CompleteRelease(s);
      else
        CompleteAcquire(s);
      end;
    end;
  else
    error "marker acknowledgment with no marker outstanding";
  end;
end;

-- slice 1 holds no copy of the line, so it answers a marker as it arrives;
-- only the acknowledgment's trip back is modelled
procedure MarkerToSlice1(s: sm_t; r: req_t);
begin
  switch r.kind
  case K_RELMK, K_ACQMK:
    if !(r.kind = K_ACQMK & (BUG = 3 | BUG = 7)) then SendMack(s); end;
  else
    error "slice 1 got a request for a line it does not own";
  end;
end;

-- a data write performed at the slice; the line is present or is being
-- allocated by the caller
procedure PerformOnLine(s: sm_t; d: ver_t);
begin
  wv[s] := d;
  l2d := d;
  if sysline then
    WbPush(d, false);
  else
    l2dirty := true;
  end;
end;

-- a probe blocks the line from its acceptance until its answer, except for
-- requests that reached the slice before it
function ProbeBlocks(r: req_t): boolean;
begin
  if !pv then return false; end;
  if r.kind = K_RELMK | r.kind = K_ACQMK then return false; end;
  if BUG = 8 then return true; end;
  return !r.bp;
end;

-- what commit does with the request at the head of channel (s, 0)
function Decide0(s: sm_t): act_t;
var r: req_t;
begin
  if ch[s].n = 0 then return A_WAIT; end;
  r := ch[s].q[0];
  if ProbeBlocks(r) then return A_WAIT; end;
  switch r.kind
  case K_FILL, K_ACQLD:
    if mv then
      if mshr.kind = MK_TAG then return A_WAIT; end;
      if r.kind = K_ACQLD & r.scope = SYS & sysline then return A_WAIT; end;
      if mshr.stale & BUG != 2 then return A_WAIT; end;
      if mshr.nt < NTGT then return A_PARK; else return A_WAIT; end;
    end;
    if L2Hit() & !(r.kind = K_ACQLD & r.scope = SYS & sysline) then return A_HIT; end;
    return A_MISS;
  case K_ATOMIC:
    if mv then
      if mshr.kind = MK_DATA & !mshr.stale & mshr.nt < NTGT then return A_PARK; end;
      return A_WAIT;
    end;
    if L2Hit() then
      if sysline & dn = WBQ then return A_WAIT; end;
      return A_WRITE;
    end;
    return A_MISS;
  case K_STORE:
    if mv then return A_WAIT; end;
    if L2Hit() | tc = TC_PRES then
      if (sysline | !L2Hit()) & dn = WBQ then return A_WAIT; end;
      return A_WRITE;
    end;
    if tc = TC_ABS then return A_TAGMSHR; end;
    if BUG = 5 then
      if onum = 0 then return A_PARK_OTHER; else return A_WAIT; end;
    end;
    return A_TAGMSHR;
  case K_TSTORE:
    if mv then return A_WAIT; end;
    if tc = TC_PRES then return A_TSTORE; end;
    if tc = TC_ABS then return A_TAGMSHR; end;
    if BUG = 5 then
      if onum = 0 then return A_PARK_OTHER; else return A_WAIT; end;
    end;
    return A_TAGMSHR;
  case K_RELMK:
    if r.scope = GPU then return A_MARKER_ACK; end;
    return A_SYSREL;
  case K_ACQMK:
    if walk & BUG != 3 & BUG != 4 then return A_PARKMK; end;
    return A_ACQMK;
  end;
  return A_WAIT;
end;

-- whether the choice of a way can change what commit does
function NoWayMatters(s: sm_t): boolean;
var a: act_t;
begin
  a := Decide0(s);
  if a = A_MISS then return true; end;
  if a = A_WRITE & ch[s].q[0].kind = K_STORE then
    return !L2Hit();
  end;
  return false;
end;

-- a store to the line with its tags in hand (line present or tag line cached);
-- at an absent line it allocates a way when every written sector is whole and
-- a way qualifies, which na decides, and is written around otherwise
procedure DoStore(s: sm_t; na: boolean);
var d: ver_t;
begin
  d := NewVer();
  if L2Hit() then
    PerformOnLine(s, d);
  elsif !na then
    if l2v then DropLine(); end;
    Install(d, tct, true);
    wv[s] := d;
    if sysline then WbPush(d, false); end;
  else
    wv[s] := d;
    WbPush(d, false);
  end;
end;

procedure DoTagStore(s: sm_t);
var t: tv_t;
begin
  t := NewTag();
  tvv[s] := t;
  tct := t;
  tcdirty := true;
  if l2v then l2t := t; end;
end;

-- a flip covers every system-acquire marker parked before it
procedure Flip();
begin
  ep := !ep;
  if mv then
    if mshr.kind = MK_DATA & sysline then mshr.stale := true; end;
  end;
  walk := true;
  for p: sm_t do
    if pm[p] then pr[p] := true; end;
  end;
end;

procedure Commit0(s: sm_t; na: boolean);
var r: req_t; a: act_t; old: ver_t;
begin
  a := Decide0(s);
  r := ch[s].q[0];
  switch a
  case A_HIT:
    if r.kind = K_FILL then
      SendFill(s, r.ent, l2d, l2t);
    else
      SendAcq(s, l2d, l2t);
    end;
  case A_PARK:
    Park(r, s);
  case A_MISS:
    if l2v then DropLine(); end;
    AllocMshr(MK_DATA, na);
    Park(r, s);
  case A_TAGMSHR:
    AllocMshr(MK_TAG, false);
    Park(r, s);
  case A_PARK_OTHER:
    other.sm := s;
    if r.kind = K_STORE then
      other.kind := T_STORE;
    else
      other.kind := T_TSTORE;
    end;
    onum := 1;
  case A_WRITE:
    if r.kind = K_ATOMIC then
      old := l2d;
      PerformOnLine(s, NewVer());
      SendAack(s, old);
    else
      DoStore(s, na);
      SendWack(s);
    end;
  case A_TSTORE:
    DoTagStore(s);
    SendWack(s);
  case A_MARKER_ACK:
    SendMack(s);
  case A_SYSREL:
    for i: wbi_t do
      if i < dn then
        if dwq[i].sys then dwq[i].rb[s] := true; end;
      end;
    end;
    if mv then
      for i: tgi_t do
        if i < mshr.nt then
          if mshr.tgt[i].kind = T_ATOMIC then mshr.tgt[i].rb[s] := true; end;
        end;
      end;
    end;
    sfloor[s] := gver;
    srm[s] := true;
  case A_ACQMK:
    Flip();
    if BUG != 3 & BUG != 7 then SendMack(s); end;
  case A_PARKMK:
    assert !pm[s] "second parked system-acquire marker of an sm";
    pm[s] := true;
    pr[s] := false;
  else
    error "commit without an action";
  end;
  Pop(s);
end;

-- room the mshr's completion needs in the write-back buffer
function MshrWbNeed(): 0..NTGT;
var n: 0..NTGT; inst: boolean;
begin
  n := 0;
  inst := mshr.kind = MK_DATA & !mshr.stale & !mshr.noalloc;
  for i: tgi_t do
    if i < mshr.nt then
      if mshr.tgt[i].kind = T_ATOMIC & (sysline | !inst) then n := n + 1; end;
      if mshr.tgt[i].kind = T_STORE then n := n + 1; end;
    end;
  end;
  return n;
end;

function MshrReady(): boolean;
begin
  if !mv then return false; end;
  if tc != TC_PRES then return false; end;
  if mshr.kind = MK_DATA & mshr.rd != RD_DONE then return false; end;
  return dn + MshrWbNeed() <= WBQ;
end;

procedure CompleteMshr(na: boolean);
var d: ver_t; old: ver_t; inst: boolean; wrote: boolean; t: tgt_t;
begin
  if mshr.kind = MK_DATA then
    inst := !mshr.stale & !mshr.noalloc;
    d := mshr.rdv;
    wrote := false;
    for i: tgi_t do
      if i < mshr.nt then
        t := mshr.tgt[i];
        switch t.kind
        case T_FILL:
          SendFill(t.sm, t.ent, d, tct);
        case T_ACQ:
          SendAcq(t.sm, d, tct);
        case T_ATOMIC:
          old := d;
          d := NewVer();
          wv[t.sm] := d;
          wrote := true;
          if sysline | !inst then WbPushAtomic(d, t); end;
          SendAack(t.sm, old);
        else
          error "unexpected target on a data mshr";
        end;
      end;
    end;
    if inst then Install(d, tct, wrote); end;
  else
    for i: tgi_t do
      if i < mshr.nt then
        t := mshr.tgt[i];
        switch t.kind
        case T_STORE:
          DoStore(t.sm, na);
          SendWack(t.sm);
        case T_TSTORE:
          DoTagStore(t.sm);
          SendWack(t.sm);
        else
          error "unexpected target on a tag-only mshr";
        end;
      end;
    end;
  end;
  FreeMshr();
end;

-- a parked atomic ordered before system release s
function ParkedBefore(s: sm_t): boolean;
begin
  if !mv then return false; end;
  return exists i: tgi_t do
    i < mshr.nt & mshr.tgt[i].kind = T_ATOMIC & mshr.tgt[i].rb[s] end;
end;

function ParkedAtomic(): boolean;
begin
  if !mv then return false; end;
  return exists i: tgi_t do i < mshr.nt & mshr.tgt[i].kind = T_ATOMIC end;
end;

function ReleaseReady(s: sm_t): boolean;
begin
  if exists i: wbi_t do i < dn & dwq[i].rb[s] end then return false; end;
  if BUG = 9 then return !ParkedAtomic(); end;
  if BUG = 10 then return true; end;
  return !ParkedBefore(s);
end;

function SmQuiet(s: sm_t): boolean;
begin
  for e: ent_t do
    if !isundefined(sm[s].ent[e].st) then return false; end;
    if !isundefined(net[s].ent[e].d) then return false; end;
  end;
  if ch[s].n != 0 then return false; end;
  return sm[s].wcnt = 0 & sm[s].sync = S_NONE
         & isundefined(net[s].acq.d) & !srm[s];
end;

function Quiet(): boolean;
begin
  for s: sm_t do
    if !SmQuiet(s) then return false; end;
  end;
  return !mv & !pv & onum = 0;
end;

startstate "line outside the system window"
  sysline := false;
  gver := 0; gtv := 0; relD := 0; relT := 0; sysD := 0;
  undefine wv; undefine tvv;
  for s: sm_t do
    if s = WRITER then sm[s].ops := WOPS; else sm[s].ops := ROPS; end; sm[s].wleft := 1;
    sm[s].wiss := false; sm[s].tiss := false;
    sm[s].l1v := false; undefine sm[s].l1d; undefine sm[s].l1t;
    undefine sm[s].ent;
    sm[s].wcnt := 0; sm[s].sync := S_NONE; undefine sm[s].sscope;
    sm[s].acks := 0;
    undefine sm[s].afd; undefine sm[s].aft; undefine sm[s].aaw; undefine sm[s].atw; undefine sm[s].amfd;
    sm[s].fd := 0; sm[s].ft := 0;
    undefine net[s].ent; undefine net[s].acq;
    ch[s].n := 0; undefine ch[s].q;
    srm[s] := false;
    undefine sfloor[s];
    pm[s] := false;
    pr[s] := false;
  end;
  l2v := false; undefine l2d; undefine l2t; undefine l2dirty; undefine l2ep;
  ep := false; walk := false;
  mv := false; undefine mshr;
  tc := TC_ABS; undefine tct; undefine tcdirty; undefine tcby; undefine tcrd; undefine tcrv;
  onum := 0; undefine other;
  dn := 0; undefine dwq;
  twv := false; undefine twt;
  memv := 0; memt := 0;
  envleft := ENV; tleft := 1; hwleft := 0; pleft := 1; pv := false; undefine pst; undefine pfloor;
end;

startstate "line inside the system window"
  sysline := true;
  gver := 0; gtv := 0; relD := 0; relT := 0; sysD := 0;
  undefine wv; undefine tvv;
  for s: sm_t do
    if s = WRITER then sm[s].ops := WOPS; else sm[s].ops := ROPS; end; sm[s].wleft := 1;
    sm[s].wiss := false; sm[s].tiss := false;
    sm[s].l1v := false; undefine sm[s].l1d; undefine sm[s].l1t;
    undefine sm[s].ent;
    sm[s].wcnt := 0; sm[s].sync := S_NONE; undefine sm[s].sscope;
    sm[s].acks := 0;
    undefine sm[s].afd; undefine sm[s].aft; undefine sm[s].aaw; undefine sm[s].atw; undefine sm[s].amfd;
    sm[s].fd := 0; sm[s].ft := 0;
    undefine net[s].ent; undefine net[s].acq;
    ch[s].n := 0; undefine ch[s].q;
    srm[s] := false;
    undefine sfloor[s];
    pm[s] := false;
    pr[s] := false;
  end;
  l2v := false; undefine l2d; undefine l2t; undefine l2dirty; undefine l2ep;
  ep := false; walk := false;
  mv := false; undefine mshr;
  tc := TC_ABS; undefine tct; undefine tcdirty; undefine tcby; undefine tcrd; undefine tcrv;
  onum := 0; undefine other;
  dn := 0; undefine dwq;
  twv := false; undefine twt;
  memv := 0; memt := 0;
  envleft := ENV; tleft := 1; hwleft := 1; pleft := 0; pv := false; undefine pst; undefine pfloor;
end;

-- sm side

ruleset s: sm_t do

  rule "load"
    sm[s].ops > 0 & sm[s].sync = S_NONE
  ==>
  var e: ent_t; found: boolean; r: req_t;
  begin
    if sm[s].l1v then
      CheckLoad(s, sm[s].l1d, sm[s].l1t, sm[s].fd, sm[s].ft,
                sm[s].wiss, !sm[s].wiss, sm[s].tiss, !sm[s].tiss);
      sm[s].ops := sm[s].ops - 1;
    else
      found := false;
      for i: ent_t do
        if !found & !isundefined(sm[s].ent[i].st) then
          if sm[s].ent[i].st = E_LIVE & sm[s].ent[i].nld < NLD then
            found := true;
            e := i;
          end;
        end;
      end;
      if found then
        sm[s].ent[e].nld := sm[s].ent[e].nld + 1;
        sm[s].ent[e].fd := vmax(sm[s].ent[e].fd, sm[s].fd);
        sm[s].ent[e].ft := tmax(sm[s].ent[e].ft, sm[s].ft);
        sm[s].ent[e].aw := sm[s].ent[e].aw | sm[s].wiss;
        sm[s].ent[e].atw := sm[s].ent[e].atw | sm[s].tiss;
        sm[s].ops := sm[s].ops - 1;
      else
        for i: ent_t do
          if !found & isundefined(sm[s].ent[i].st) & isundefined(net[s].ent[i].d) then
            found := true;
            e := i;
          end;
        end;
        -- no live entry with room and no free entry: the sm request port stalls
        if found & ChRoom(s) then
          for i: ent_t do
            if !isundefined(sm[s].ent[i].st) then
              assert sm[s].ent[i].st = E_STALE | sm[s].ent[i].nld = NLD "second live entry";
            end;
          end;
          sm[s].ent[e].st := E_LIVE;
          sm[s].ent[e].nld := 1;
          sm[s].ent[e].fd := sm[s].fd;
          sm[s].ent[e].ft := sm[s].ft;
          sm[s].ent[e].aw := sm[s].wiss;
          sm[s].ent[e].atw := sm[s].tiss;
          r.kind := K_FILL;
          r.ent := e;
          Push(s, r);
          sm[s].ops := sm[s].ops - 1;
        end;
      end;
    end;
  end;

  rule "store"
      s = WRITER & sm[s].ops > 0 & sm[s].sync = S_NONE & sm[s].wleft > 0 & ChRoom(s)
    ==>
    var r: req_t;
    begin
      WriteInL1(s);
      sm[s].wcnt := sm[s].wcnt + 1;
      sm[s].wleft := 0;
      sm[s].wiss := true;
      r.kind := K_STORE;
      Push(s, r);
      sm[s].ops := sm[s].ops - 1;
    end;

  rule "atomic"
    s = READER & sm[s].ops > 0 & sm[s].sync = S_NONE & sm[s].wleft > 0 & ChRoom(s)
  ==>
  var r: req_t;
  begin
    WriteInL1(s);
    sm[s].wcnt := sm[s].wcnt + 1;
    sm[s].wleft := 0;
    sm[s].wiss := true;
    r.kind := K_ATOMIC;
    sm[s].amfd := sm[s].fd;
    Push(s, r);
    sm[s].ops := sm[s].ops - 1;
  end;

  rule "tag store"
    s = WRITER & !sysline & sm[s].ops > 0 & sm[s].sync = S_NONE & tleft > 0 & ChRoom(s)
  ==>
  var r: req_t;
  begin
    WriteInL1(s);
    sm[s].wcnt := sm[s].wcnt + 1;
    tleft := 0;
    sm[s].tiss := true;
    r.kind := K_TSTORE;
    Push(s, r);
    sm[s].ops := sm[s].ops - 1;
  end;

  ruleset sc: scope_t do
    rule "acquire load"
      s = READER & (sc = GPU | sysline) & sm[s].ops > 0 & sm[s].sync = S_NONE & ChRoom(s)
    ==>
    var r: req_t;
    begin
      sm[s].sync := S_ACQ_LOAD;
      sm[s].sscope := sc;
      sm[s].afd := relD;
      if sc = SYS then sm[s].afd := vmax(relD, sysD); end;
      sm[s].aft := relT;
      sm[s].aaw := sm[s].wiss;
      sm[s].atw := sm[s].tiss;
      r.kind := K_ACQLD;
      r.scope := sc;
      Push(s, r);
      sm[s].ops := sm[s].ops - 1;
    end;

    rule "release fence"
      s = WRITER & (sc = GPU | sysline) & sm[s].ops > 0 & sm[s].sync = S_NONE
    ==>
    begin
      sm[s].sync := S_REL_WAIT;
      sm[s].sscope := sc;
      sm[s].ops := sm[s].ops - 1;
    end;

    rule "acquire fence"
      sc = SYS & sysline & sm[s].ops > 0 & sm[s].sync = S_NONE
    ==>
    begin
      sm[s].sscope := sc;
      sm[s].afd := vmax(relD, sysD);
      sm[s].aft := relT;
      sm[s].ops := sm[s].ops - 1;
      sm[s].sync := S_ACQ_MK;
    end;
  end;

  rule "release markers"
    sm[s].sync = S_REL_WAIT & sm[s].wcnt = 0 & ChRoom(s)
  ==>
  var r: req_t;
  begin
    r.kind := K_RELMK;
    r.scope := sm[s].sscope;
    sm[s].sync := S_REL_ACKS;
    sm[s].acks := 0;
    Push(s, r);
    MarkerToSlice1(s, r);
  end;

  rule "system acquire markers"
    sm[s].sync = S_ACQ_MK & ChRoom(s)
  ==>
  var r: req_t;
  begin
    r.kind := K_ACQMK;
    r.scope := SYS;
    Push(s, r);
    if BUG = 3 | BUG = 7 then
      CompleteAcquire(s);
    else
      sm[s].sync := S_ACQ_ACKS;
      sm[s].acks := 0;
      MarkerToSlice1(s, r);
    end;
  end;

  -- responses arrive in any order

  ruleset e: ent_t do
    rule "fill response"
      !isundefined(net[s].ent[e].d)
    ==>
    var d: ver_t; t: tv_t;
    begin
      d := net[s].ent[e].d;
      t := net[s].ent[e].t;
      undefine net[s].ent[e];
      if isundefined(sm[s].ent[e].st) then error "fill response for a free miss entry"; end;
      CheckLoad(s, d, t, sm[s].ent[e].fd, sm[s].ent[e].ft,
                sm[s].ent[e].aw, !sm[s].ent[e].aw, sm[s].ent[e].atw, !sm[s].ent[e].atw);
      if sm[s].ent[e].st = E_LIVE then
        sm[s].l1v := true;
        sm[s].l1d := d;
        sm[s].l1t := t;
      end;
      undefine sm[s].ent[e];
    end;
  end;

  rule "acquire load response"
    !isundefined(net[s].acq.d)
  ==>
  var d: ver_t; t: tv_t;
  begin
    d := net[s].acq.d;
    t := net[s].acq.t;
    undefine net[s].acq;
    if sm[s].sync != S_ACQ_LOAD then error "acquire response without an acquire"; end;
    CheckLoad(s, d, t, vmax(sm[s].afd, sm[s].fd), tmax(sm[s].aft, sm[s].ft),
              sm[s].aaw, !sm[s].aaw, sm[s].atw, !sm[s].atw);
    if sm[s].sscope = GPU then
      CompleteAcquire(s);
    else
      sm[s].sync := S_ACQ_MK;
    end;
  end;

  -- slice 0 commit of this sm's channel head
  ruleset na: boolean do
    rule "slice 0 commit"
      Decide0(s) != A_WAIT & (!na | NoWayMatters(s))
    ==>
    begin
      Commit0(s, na);
    end;
  end;

  rule "system release acknowledgment"
    srm[s] & ReleaseReady(s)
  ==>
  begin
    assert !ParkedBefore(s) "system release answered before an atomic ordered before it";
    assert memv >= sfloor[s] "system release answered before an earlier system write reached memory";
    srm[s] := false;
    undefine sfloor[s];
    SendMack(s);
  end;

  -- the first answer after the walk flips the epoch, and the flip covers the
  -- other parked markers
  rule "parked system-acquire marker answered"
    pm[s] & (pr[s] | !walk)
  ==>
  begin
    if !pr[s] & BUG != 11 then Flip(); end;
    pm[s] := false;
    pr[s] := false;
    SendMack(s);
  end;

end;

-- slice 0 memory side

rule "data read issue"
  mv & mshr.kind = MK_DATA & mshr.rd = RD_WAIT & dn = 0
==>
begin
  mshr.rd := RD_OUT;
  mshr.rdv := memv;
end;

ruleset late: boolean do
  rule "data read return"
    mv & mshr.kind = MK_DATA & mshr.rd = RD_OUT & (!late | mshr.rdv != memv)
  ==>
  begin
    if late then mshr.rdv := memv; end;
    mshr.rd := RD_DONE;
  end;
end;

rule "tag line read issue"
  tc = TC_PEND & tcrd = TR_WAIT & !twv
==>
begin
  tcrd := TR_OUT;
  tcrv := memt;
end;

ruleset na: boolean do
  rule "tag line read return"
    tc = TC_PEND & tcrd = TR_OUT & (onum = 0 | other.kind = T_TSTORE | dn < WBQ)
    & (!na | (onum = 1 & other.kind = T_STORE))
  ==>
  var t: tgt_t;
  begin
    tc := TC_PRES;
    tct := tcrv;
    tcdirty := false;
    undefine tcby;
    undefine tcrd;
    undefine tcrv;
    if onum = 1 then
      t := other;
      if t.kind = T_STORE then
        DoStore(t.sm, na);
      else
        DoTagStore(t.sm);
      end;
      SendWack(t.sm);
      onum := 0;
      undefine other;
    end;
  end;

  rule "mshr complete"
    MshrReady() & (!na | mshr.kind = MK_TAG)
  ==>
  begin
    CompleteMshr(na);
  end;
end;

rule "another line fetches the tag line"
  tc = TC_ABS & envleft > 0
==>
begin
  envleft := envleft - 1;
  StartTagFetch(BY_OTHER);
end;

rule "write completes at memory"
  dn > 0
==>
begin
  memv := dwq[0].v;
  for i: wbi_t do
    if i + 1 < dn then dwq[i] := dwq[i + 1]; end;
  end;
  dn := dn - 1;
  undefine dwq[dn];
end;

rule "tag line write completes at memory"
  twv
==>
begin
  memt := twt;
  twv := false;
  undefine twt;
end;

rule "evict line"
  l2v & !mv & (!l2dirty | dn < WBQ) & envleft > 0
==>
begin
  envleft := envleft - 1;
  if l2dirty then WbPush(l2d, false); end;
  DropLine();
end;

rule "evict tag line"
  tc = TC_PRES & !mv & (!tcdirty | !twv) & envleft > 0
==>
begin
  envleft := envleft - 1;
  if tcdirty then
    twv := true;
    twt := tct;
  end;
  tc := TC_ABS;
  undefine tct;
  undefine tcdirty;
end;

rule "epoch walk"
  walk
==>
begin
  if l2v & sysline then
    if l2ep != ep then DropLine(); end;
  end;
  walk := false;
end;

-- host

-- the host writes only while no gpu write of the line is in flight, as a
-- race-free program would
rule "host writes memory"
  hwleft > 0 & dn = 0
  & forall s: sm_t do sm[s].wcnt = 0 end
==>
begin
  memv := NewVer();
  sysD := memv;
  hwleft := 0;
end;

-- a request that reached the slice before the probe, and has not been
-- performed
function AheadOfProbe(): boolean;
begin
  if exists s: sm_t do exists i: chi_t do i < ch[s].n & ch[s].q[i].bp end end then
    return true;
  end;
  if mv then
    if mshr.kind = MK_TAG then
      return exists i: tgi_t do i < mshr.nt & mshr.tgt[i].bp end;
    end;
  end;
  return false;
end;

-- the probe marks what has reached the slice. A store parked on a tag-only
-- mshr counts as not committed, because the slice replays it from its channel
-- when the tag line comes.
rule "host probe"
  pleft > 0
==>
begin
  pleft := 0;
  pv := true;
  pst := P_QUEUED;
  for s: sm_t do
    for i: chi_t do
      if i < ch[s].n then ch[s].q[i].bp := true; end;
    end;
  end;
  if mv then
    if mshr.kind = MK_TAG then
      for i: tgi_t do
        if i < mshr.nt then mshr.tgt[i].bp := true; end;
      end;
    end;
  end;
end;

rule "probe commit"
  pv & pst = P_QUEUED & (BUG = 8 | !AheadOfProbe()) & !mv
  & (!l2v | !l2dirty | dn < WBQ)
==>
begin
  pfloor := gver;
  if BUG != 6 then
    for i: wbi_t do
      if i < dn then dwq[i].pb := true; end;
    end;
  end;
  if l2v then
    if l2dirty then WbPush(l2d, true); end;
    DropLine();
  end;
  pst := P_WAIT;
end;

rule "probe response"
  pv & pst = P_WAIT & !exists i: wbi_t do i < dn & dwq[i].pb end
==>
begin
  assert !AheadOfProbe() "probe answered before a request that reached the slice before it";
  assert memv >= pfloor "probe answered before the line's writes reached memory";
  assert !l2v "probe answered while the line is valid";
  pv := false;
  undefine pst;
  undefine pfloor;
end;

rule "idle"
  Quiet()
==>
begin
end;

invariant "a system line is never dirty"
  (l2v & sysline) -> !l2dirty;

invariant "no read of a line with a write outstanding"
  (mv & mshr.kind = MK_DATA & mshr.rd = RD_OUT) -> dn = 0;

invariant "a system release waits only for writes ordered before it"
  forall s: sm_t do
    (srm[s] & !ParkedBefore(s) & !exists i: wbi_t do i < dn & dwq[i].rb[s] end)
    -> ReleaseReady(s)
  end;

-- each cover must be reached, or the run fails

cover "a write or acquire leaves a miss entry stale"
  exists s: sm_t do exists e: ent_t do
    !isundefined(sm[s].ent[e].st) & sm[s].ent[e].st = E_STALE end end;

cover "a miss entry holds two loads"
  exists s: sm_t do exists e: ent_t do
    !isundefined(sm[s].ent[e].st) & sm[s].ent[e].nld = NLD end end;

cover "a fill response travels to a stale entry"
  exists s: sm_t do exists e: ent_t do
    !isundefined(net[s].ent[e].d) & sm[s].ent[e].st = E_STALE end end;

cover "a stale mshr holds parked requests"
  mv & mshr.stale & mshr.nt > 0;

cover "a request waits on a stale mshr"
  mv & mshr.stale & exists s: sm_t do ch[s].n > 0 & Decide0(s) = A_WAIT end;

cover "an old-epoch line waits for the walk"
  l2v & sysline & l2ep != ep;

cover "a system-acquire marker reaches the slice during the walk"
  walk & exists s: sm_t do ch[s].n > 0 & ch[s].q[0].kind = K_ACQMK end;

cover "a system-acquire marker is parked behind the walk"
  walk & exists s: sm_t do pm[s] & !pr[s] end;

cover "a flip covers a parked system-acquire marker"
  exists s: sm_t do pm[s] & pr[s] end;

cover "a system release waits for write responses"
  exists s: sm_t do srm[s] & exists i: wbi_t do i < dn & dwq[i].rb[s] end end;

cover "a system release waits for an atomic parked before it"
  exists s: sm_t do srm[s] & ParkedBefore(s) end;

cover "an atomic parks after a waiting system release"
  exists s: sm_t do srm[s] & ParkedAtomic() & !ParkedBefore(s) end;

cover "a tag-only mshr waits for another line's tag-line fetch"
  mv & mshr.kind = MK_TAG & tc = TC_PEND & tcby = BY_OTHER;

cover "a tag-line read waits for the tag line's write-back"
  tc = TC_PEND & tcrd = TR_WAIT & twv;

cover "a data read waits for write tracking"
  mv & mshr.kind = MK_DATA & mshr.rd = RD_WAIT;

cover "a miss is served without a way"
  mv & mshr.kind = MK_DATA & mshr.noalloc;

cover "an atomic is parked behind a load"
  mv & mshr.nt = 2 & mshr.tgt[0].kind = T_FILL & mshr.tgt[1].kind = T_ATOMIC;

cover "a probe waits on an mshr"
  pv & pst = P_QUEUED & mv;

cover "a probe waits for a write response"
  pv & pst = P_WAIT & exists i: wbi_t do i < dn & dwq[i].pb end;

cover "a probe waits for a store that waits on the line's mshr"
  pv & pst = P_QUEUED & mv
  & exists s: sm_t do ch[s].n > 0 & ch[s].q[0].bp & ch[s].q[0].kind = K_STORE end;

cover "a request waits behind a probe"
  pv & exists s: sm_t do ch[s].n > 0 & !ch[s].q[0].bp & ProbeBlocks(ch[s].q[0]) end;
