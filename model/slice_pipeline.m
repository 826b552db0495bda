const
  NT: 2;
  NW: 2;
  NL: 3;
  NM: 3;
  NTG: 2;
  NWT: 2;
  K: 3;
  K1: 2;
  MAXV: 5;
  QUOTA: 2;

  -- 0 runs the rules as specified, each other value undoes one rule or brings
  -- back an earlier one
  --   1 no request is squashed for a tag read older than a same-set commit
  --   2 the in-flight check compares the line instead of the set
  --   3 a fill install does not squash younger requests of its set
  --   4 a probe waits only for the line's mshr and blocks every request of the line
  BUG: 0;

type
  ten_t: 0..NT-1;
  way_t: 0..NW-1;
  wayx_t: 0..NW;
  line_t: 0..NL-1;
  m_t: 0..NM-1;
  mx_t: 0..NM;
  tg_t: 0..NTG-1;
  wt_t: 0..NWT-1;
  ri_t: 0..K-1;
  rn_t: 0..K;
  ver_t: 0..MAXV;

  op_t: enum {LD, ST};
  req_t: record
    op: op_t;
    line: line_t;
  end;

  why_t: enum {W_OWN, W_PROBE};
  chan_rec: record
    n: rn_t;
    q: array [ri_t] of req_t;
    nxt: rn_t;
    head: rn_t;
    sleep: boolean;
    why: why_t;
    ans: array [ri_t] of boolean;
  end;

  way_rec: record
    v: boolean;
    pend: boolean;
    line: line_t;
    dirty: boolean;
    d: ver_t;
  end;

  rd_t: enum {RD_WAIT, RD_OUT, RD_DONE, RD_FILL};
  tgt_rec: record
    idx: ri_t;
    floor: ver_t;
  end;
  mshr_rec: record
    line: line_t;
    ten: ten_t;
    way: wayx_t;
    rd: rd_t;
    d: ver_t;
    nt: 0..NTG;
    tgt: array [tg_t] of tgt_rec;
  end;

  wt_rec: record
    line: line_t;
    ten: ten_t;
    d: ver_t;
  end;

  pk_t: enum {P_REQ, P_FILL, P_PROBE};
  pst_t: enum {PR_ISSUE, PR_FLIGHT, PR_WAIT, PR_DRAIN};
  stage_rec: record
    kind: pk_t;
    ten: ten_t;
    idx: ri_t;
    m: m_t;
    hit: wayx_t;
    mm: mx_t;
    victim: wayx_t;
    stale: boolean;
  end;

var
  lim0: rn_t;
  ch: array [ten_t] of chan_rec;
  way: array [way_t] of way_rec;
  mv: array [m_t] of boolean;
  mshr: array [m_t] of mshr_rec;
  wn: 0..NWT;
  wt: array [wt_t] of wt_rec;
  memd: array [line_t] of ver_t;
  lastv: array [line_t] of ver_t;
  gv: ver_t;
  chgline: line_t;
  chgfill: boolean;
  s1v: boolean;
  s1: stage_rec;
  s2v: boolean;
  s2: stage_rec;
  s3v: boolean;
  s3: stage_rec;
  pleft: 0..1;
  pv: boolean;
  pst: pst_t;
  pline: line_t;
  ahead: array [ten_t] of rn_t;
  pn: array [ten_t] of rn_t;

function Owner(l: line_t): ten_t;
begin
  if l < 2 then return 0; else return 1; end;
end;

-- active way masks: tenant 0 owns both ways, tenant 1 only way 1
function InMask(t: ten_t; w: way_t): boolean;
begin
  return t = 0 | w = 1;
end;

function Limit(t: ten_t): rn_t;
begin
  if t = 0 then return lim0; else return K1; end;
end;

function MshrCount(t: ten_t): 0..NM;
var c: 0..NM;
begin
  c := 0;
  for m: m_t do
    if mv[m] then
      if mshr[m].ten = t then c := c + 1; end;
    end;
  end;
  return c;
end;

-- reserved entry first, then the shared one (index 2)
function MshrPick(t: ten_t): mx_t;
begin
  if MshrCount(t) >= QUOTA then return NM; end;
  if !mv[t] then return t; end;
  if !mv[2] then return 2; end;
  return NM;
end;

function WtCount(t: ten_t): 0..NWT;
var c: 0..NWT;
begin
  c := 0;
  for i: wt_t do
    if i < wn then
      if wt[i].ten = t then c := c + 1; end;
    end;
  end;
  return c;
end;

-- one write-tracking entry is reserved for each tenant
function WtRoom(t: ten_t): boolean;
begin
  return WtCount(t) = 0;
end;

function WtBusy(l: line_t): boolean;
begin
  return exists i: wt_t do i < wn & wt[i].line = l end;
end;

procedure WtPush(l: line_t; t: ten_t; d: ver_t);
begin
  assert wn < NWT "write tracking overflow";
  assert WtRoom(t) "tenant took a second write-tracking entry";
  wt[wn].line := l;
  wt[wn].ten := t;
  wt[wn].d := d;
  wn := wn + 1;
end;

procedure Answer(t: ten_t; i: ri_t; d: ver_t; floor: ver_t);
begin
  assert !ch[t].ans[i] "second response to one request";
  assert d = floor "load did not return the line's last earlier store";
  ch[t].ans[i] := true;
end;

procedure Wake(t: ten_t);
begin
  ch[t].sleep := false;
  undefine ch[t].why;
end;

-- a channel blocked by the probe also wakes on every mshr free
procedure WakeBlocked();
begin
  for t: ten_t do
    if ch[t].sleep then
      if ch[t].why = W_PROBE then Wake(t); end;
    end;
  end;
end;

-- the request at commit is the oldest of its tenant, so a tenant with
-- requests counted ahead of the probe commits one of those
procedure Committed(t: ten_t);
begin
  ch[t].head := ch[t].head + 1;
  if pv then
    if ahead[t] > 0 then ahead[t] := ahead[t] - 1; end;
  end;
end;

function MshrLive(l: line_t): boolean;
begin
  return exists m: m_t do mv[m] & mshr[m].line = l end;
end;

function DirtyWay(l: line_t): boolean;
begin
  return exists w: way_t do way[w].v & way[w].line = l & way[w].dirty end;
end;

function ProbeBlocks(t: ten_t; l: line_t): boolean;
begin
  if !pv then return false; end;
  if pline != l then return false; end;
  return BUG = 4 | ahead[t] = 0;
end;

function ProbeReady(): boolean;
begin
  if !pv then return false; end;
  if pst != PR_ISSUE then return false; end;
  return BUG = 4 | forall t: ten_t do ahead[t] = 0 end;
end;

-- tag read: the tag ram, the mshr match and the victim choice all come from
-- the state before this cycle's commit
procedure TagRead(var e: stage_rec);
var l: line_t; t: ten_t; found: boolean;
begin
  e.stale := false;
  if e.kind = P_FILL then
    undefine e.hit; undefine e.mm; undefine e.victim;
    return;
  end;
  if e.kind = P_PROBE then
    e.hit := NW;
    for w: way_t do
      if way[w].v & way[w].line = pline then e.hit := w; end;
    end;
    undefine e.mm; undefine e.victim;
    return;
  end;
  t := e.ten;
  l := ch[t].q[e.idx].line;
  e.hit := NW;
  e.mm := NM;
  e.victim := NW;
  for w: way_t do
    if way[w].v & way[w].line = l then e.hit := w; end;
  end;
  for m: m_t do
    if mv[m] then
      if mshr[m].line = l then e.mm := m; end;
    end;
  end;
  found := false;
  for w: way_t do
    if !found & InMask(t, w) & !way[w].v & !way[w].pend then
      found := true;
      e.victim := w;
    end;
  end;
  for w: way_t do
    if !found & InMask(t, w) & way[w].v then
      if Owner(way[w].line) = t | !InMask(Owner(way[w].line), w) then
        found := true;
        e.victim := w;
      end;
    end;
  end;
end;

-- squash a tenant's requests still in the pipeline behind the one at commit
procedure SquashYounger(t: ten_t);
begin
  if s2v then
    if s2.kind = P_REQ & s2.ten = t then s2v := false; undefine s2; end;
  end;
  if s1v then
    if s1.kind = P_REQ & s1.ten = t then s1v := false; undefine s1; end;
  end;
end;

procedure Squash(t: ten_t; i: ri_t; sleep: boolean);
begin
  ch[t].nxt := i;
  ch[t].sleep := sleep;
  if sleep then ch[t].why := W_OWN; else undefine ch[t].why; end;
  SquashYounger(t);
end;

procedure Block(t: ten_t; i: ri_t);
begin
  ch[t].nxt := i;
  ch[t].sleep := true;
  ch[t].why := W_PROBE;
  SquashYounger(t);
end;

procedure Evict(w: way_t; t: ten_t);
begin
  if way[w].v then
    assert Owner(way[w].line) = t | !InMask(Owner(way[w].line), w)
      "fill evicted another tenant's line from a way that tenant owns";
    if way[w].dirty then WtPush(way[w].line, t, way[w].d); end;
  end;
  undefine way[w];
  way[w].v := false;
  way[w].pend := false;
end;

-- commit returns true when it changed the tag ram or the mshr table
function Commit(): boolean;
var t: ten_t; i: ri_t; r: req_t; m: mx_t; w: wayx_t; needwt: boolean;
begin
  if s3.kind = P_FILL then
    m := s3.m;
    assert mv[m] & mshr[m].rd = RD_FILL "fill for an idle mshr";
    t := mshr[m].ten;
    w := mshr[m].way;
    if w != NW then
      assert way[w].pend & !way[w].v "fill into a way it does not own";
      way[w].v := true;
      way[w].pend := false;
      way[w].line := mshr[m].line;
      way[w].dirty := false;
      way[w].d := mshr[m].d;
    end;
    for k: tg_t do
      if k < mshr[m].nt then
        Answer(t, mshr[m].tgt[k].idx, mshr[m].d, mshr[m].tgt[k].floor);
      end;
    end;
    chgline := mshr[m].line;
    chgfill := true;
    mv[m] := false;
    undefine mshr[m];
    Wake(t);
    WakeBlocked();
    return true;
  end;

  if s3.kind = P_PROBE then
    assert pv & pst = PR_FLIGHT "probe slot without a probe";
    chgline := pline;
    chgfill := false;
    if s3.stale | MshrLive(pline) then
      pst := PR_WAIT;
      return false;
    end;
    if DirtyWay(pline) & !WtRoom(Owner(pline)) then
      pst := PR_WAIT;
      return false;
    end;
    pst := PR_DRAIN;
    if s3.hit = NW then return false; end;
    w := s3.hit;
    assert way[w].v & way[w].line = pline "probe acted on a way that no longer holds its line";
    if way[w].dirty then WtPush(pline, Owner(pline), way[w].d); end;
    undefine way[w];
    way[w].v := false;
    way[w].pend := false;
    return true;
  end;

  t := s3.ten;
  i := s3.idx;
  r := ch[t].q[i];
  chgline := r.line;
  chgfill := false;
  assert i = ch[t].head "commit out of channel order";

  if s3.stale & BUG != 1 then
    Squash(t, i, false);
    return false;
  end;

  if ProbeBlocks(t, r.line) then
    Block(t, i);
    return false;
  end;

  if r.op = LD then
    if s3.hit != NW then
      assert way[s3.hit].v & way[s3.hit].line = r.line "hit on a way that no longer holds the line";
      Answer(t, i, way[s3.hit].d, lastv[r.line]);
      Committed(t);
      return false;
    end;
    if s3.mm != NM then
      if !mv[s3.mm] then error "load parked on an idle mshr"; end;
      if mshr[s3.mm].line != r.line then error "load parked on another line's mshr"; end;
      if mshr[s3.mm].nt = NTG then
        Squash(t, i, true);
        return false;
      end;
      mshr[s3.mm].tgt[mshr[s3.mm].nt].idx := i;
      mshr[s3.mm].tgt[mshr[s3.mm].nt].floor := lastv[r.line];
      mshr[s3.mm].nt := mshr[s3.mm].nt + 1;
      Committed(t);
      return false;
    end;
    m := MshrPick(t);
    if m = NM then
      assert MshrCount(t) > 0 "tenant with no mshr found none free";
      Squash(t, i, true);
      return false;
    end;
    w := s3.victim;
    needwt := false;
    if w != NW then
      needwt := way[w].v & way[w].dirty;
    end;
    if needwt & !WtRoom(t) then
      Squash(t, i, true);
      return false;
    end;
    if w != NW then
      Evict(w, t);
      way[w].pend := true;
    end;
    mv[m] := true;
    mshr[m].line := r.line;
    mshr[m].ten := t;
    mshr[m].way := w;
    mshr[m].rd := RD_WAIT;
    mshr[m].nt := 1;
    mshr[m].tgt[0].idx := i;
    mshr[m].tgt[0].floor := lastv[r.line];
    Committed(t);
    return true;
  end;

  -- full-line store
  if s3.hit != NW then
    assert way[s3.hit].v & way[s3.hit].line = r.line "store hit on a way that no longer holds the line";
    gv := gv + 1;
    way[s3.hit].d := gv;
    way[s3.hit].dirty := true;
    lastv[r.line] := gv;
    assert !ch[t].ans[i] "second response to one request";
    ch[t].ans[i] := true;
    Committed(t);
    return true;
  end;
  if s3.mm != NM then
    Squash(t, i, true);
    return false;
  end;
  w := s3.victim;
  if w = NW then
    if !WtRoom(t) then
      Squash(t, i, true);
      return false;
    end;
    gv := gv + 1;
    WtPush(r.line, t, gv);
  else
    if way[w].v & way[w].dirty & !WtRoom(t) then
      Squash(t, i, true);
      return false;
    end;
    Evict(w, t);
    gv := gv + 1;
    way[w].v := true;
    way[w].line := r.line;
    way[w].dirty := true;
    way[w].d := gv;
  end;
  lastv[r.line] := gv;
  assert !ch[t].ans[i] "second response to one request";
  ch[t].ans[i] := true;
  Committed(t);
  return true;
end;

-- every line of the model shares one set, so a set match is always true
function Conflicts(e: stage_rec): boolean;
begin
  if e.kind = P_PROBE then return true; end;
  if BUG = 2 then return ch[e.ten].q[e.idx].line = chgline; end;
  if BUG = 3 then return !chgfill; end;
  return true;
end;

function FillReady(): mx_t;
begin
  for m: m_t do
    if mv[m] then
      if mshr[m].rd = RD_DONE then return m; end;
    end;
  end;
  return NM;
end;

function ChReady(t: ten_t): boolean;
begin
  return !ch[t].sleep & ch[t].nxt < ch[t].n;
end;

function PipeBusy(): boolean;
begin
  return s1v | s2v | s3v | FillReady() != NM | ProbeReady() | ChReady(0) | ChReady(1);
end;

function Done(): boolean;
begin
  for t: ten_t do
    if ch[t].n != Limit(t) then return false; end;
    for i: ri_t do
      if i < ch[t].n & !ch[t].ans[i] then return false; end;
    end;
  end;
  return !PipeBusy() & !pv & wn = 0 & forall m: m_t do !mv[m] end;
end;

procedure Reset(probe: boolean);
begin
  for t: ten_t do
    ch[t].n := 0; undefine ch[t].q; ch[t].nxt := 0; ch[t].head := 0;
    ch[t].sleep := false;
    undefine ch[t].why;
    for i: ri_t do ch[t].ans[i] := false; end;
  end;
  for w: way_t do
    undefine way[w];
    way[w].v := false;
    way[w].pend := false;
  end;
  for m: m_t do mv[m] := false; end;
  undefine mshr;
  wn := 0; undefine wt;
  for l: line_t do memd[l] := 0; lastv[l] := 0; end;
  gv := 0;
  undefine chgline;
  undefine chgfill;
  s1v := false; undefine s1;
  s2v := false; undefine s2;
  s3v := false; undefine s3;
  pv := false;
  undefine pst;
  undefine pline;
  undefine ahead;
  undefine pn;
  if probe then
    lim0 := K - 1;
    pleft := 1;
  else
    lim0 := K;
    pleft := 0;
  end;
end;

startstate "no probe"
  Reset(false);
end;

-- tenant 0 sends one request fewer beside the probe
startstate "one probe"
  Reset(true);
end;

-- requests arrive on a tenant's channel
ruleset t: ten_t; op: op_t; l: line_t do
  rule "arrive"
    ch[t].n < Limit(t) & Owner(l) = t
  ==>
  begin
    ch[t].q[ch[t].n].op := op;
    ch[t].q[ch[t].n].line := l;
    ch[t].n := ch[t].n + 1;
  end;
end;

-- one clock of the pipeline; pick chooses between two ready channels
ruleset pick: ten_t do
  rule "cycle"
    PipeBusy()
    & (pick = 0 | (FillReady() = NM & ChReady(0) & ChReady(1)))
  ==>
  var e: stage_rec; ev: boolean; chg: boolean; m: mx_t; t: ten_t;
  begin
    -- tag read of the request entering s2, before this cycle's commit
    if s1v then TagRead(s1); end;

    -- commit
    chg := false;
    if s3v then
      chg := Commit();
      s3v := false;
      undefine s3;
    end;


    -- compare, tag read and select move up one stage
    if s2v then
      s3 := s2;
      s3v := true;
      s2v := false;
      undefine s2;
      if chg & s3.kind != P_FILL then
        if Conflicts(s3) then s3.stale := true; end;
      end;
    end;
    if s1v then
      s2 := s1;
      s2v := true;
      s1v := false;
      undefine s1;
      if chg & s2.kind != P_FILL then
        if Conflicts(s2) then s2.stale := true; end;
      end;
    end;

    ev := false;
    m := FillReady();
    if m != NM then
      mshr[m].rd := RD_FILL;
      undefine e;
      e.kind := P_FILL;
      e.m := m;
      ev := true;
    elsif ProbeReady() then
      undefine e;
      e.kind := P_PROBE;
      pst := PR_FLIGHT;
      ev := true;
    else
      t := pick;
      if !ChReady(t) then t := 1 - pick; end;
      if ChReady(t) then
        undefine e;
        e.kind := P_REQ;
        e.ten := t;
        e.idx := ch[t].nxt;
        ch[t].nxt := ch[t].nxt + 1;
        ev := true;
      end;
    end;
    if ev then
      s1 := e;
      s1v := true;
    end;
    undefine chgline;
    undefine chgfill;
  end;
end;

-- memory side, asynchronous to the pipeline
ruleset m: m_t do
  rule "read issue"
    mv[m] & mshr[m].rd = RD_WAIT & !WtBusy(mshr[m].line)
  ==>
  begin
    mshr[m].rd := RD_OUT;
    mshr[m].d := memd[mshr[m].line];
  end;

  rule "read return"
    mv[m] & mshr[m].rd = RD_OUT
  ==>
  begin
    mshr[m].rd := RD_DONE;
  end;
end;

ruleset i: wt_t do
  rule "write response"
    i < wn & !exists j: wt_t do j < i & wt[j].line = wt[i].line end
  ==>
  var t: ten_t;
  begin
    memd[wt[i].line] := wt[i].d;
    t := wt[i].ten;
    for j: wt_t do
      if j >= i & j + 1 < wn then wt[j] := wt[j + 1]; end;
    end;
    wn := wn - 1;
    undefine wt[wn];
    Wake(t);
  end;
end;

-- host probe

-- the probe is of line A, so it waits for tenant 1's requests of other lines
rule "probe arrives"
  pleft > 0
==>
begin
  pleft := 0;
  pv := true;
  pst := PR_ISSUE;
  pline := 0;
  for t: ten_t do
    ahead[t] := ch[t].n - ch[t].head;
    pn[t] := ch[t].n;
  end;
end;

-- a stale slot retries after four cycles and a line with an mshr when it is
-- freed, so only the retries that can act are modelled
rule "probe retry"
  pv & pst = PR_WAIT & !MshrLive(pline)
  & (!DirtyWay(pline) | WtRoom(Owner(pline)))
==>
begin
  pst := PR_ISSUE;
end;

rule "probe answer"
  pv & pst = PR_DRAIN & !WtBusy(pline)
==>
begin
  for t: ten_t do
    assert ch[t].head >= pn[t] "probe answered before a request that reached the slice before it";
  end;
  assert memd[pline] = lastv[pline] "probe answered before the line's last write reached memory";
  assert !exists w: way_t do way[w].v & way[w].line = pline end "probe answered with its line valid";
  assert !MshrLive(pline) "probe answered with an mshr of its line";
  pv := false;
  undefine pst;
  undefine pline;
  undefine ahead;
  undefine pn;
  WakeBlocked();
end;

rule "idle"
  Done()
==>
begin
end;

invariant "one way holds a line at most once"
  forall w: way_t do forall x: way_t do
    (w != x & way[w].v & way[x].v) -> way[w].line != way[x].line
  end end;

invariant "one way has one owner"
  forall m: m_t do forall n: m_t do
    (m != n & mv[m] & mv[n]) -> (mshr[m].line != mshr[n].line
      & (mshr[m].way = NW | mshr[m].way != mshr[n].way))
  end end;

invariant "an mshr's way is pending"
  forall m: m_t do
    (mv[m] & mshr[m].rd != RD_FILL) -> (mshr[m].way = NW | way[mshr[m].way].pend)
  end;

invariant "a pending way belongs to one mshr"
  forall w: way_t do
    way[w].pend -> exists m: m_t do mv[m] & mshr[m].way = w end
  end;

invariant "a line with an mshr is not also valid"
  forall m: m_t do forall w: way_t do
    (mv[m] & way[w].v) -> way[w].line != mshr[m].line
  end end;

invariant "a reserved mshr is never held by another tenant"
  forall t: ten_t do mv[t] -> mshr[t].ten = t end;

-- each cover must be reached, or the run fails

cover "a stale request reaches commit"
  s3v & s3.kind = P_REQ & s3.stale;

cover "a fill commits with a younger request of its line in flight"
  s3v & s3.kind = P_FILL & s2v & s2.kind = P_REQ
  & ch[s2.ten].q[s2.idx].line = mshr[s3.m].line;

cover "a channel sleeps"
  exists t: ten_t do ch[t].sleep end;

cover "an mshr's target slots are full"
  exists m: m_t do mv[m] & mshr[m].nt = NTG end;

cover "a miss is served without a way"
  exists m: m_t do mv[m] & mshr[m].way = NW end;

cover "a read waits for write tracking"
  exists m: m_t do mv[m] & mshr[m].rd = RD_WAIT & WtBusy(mshr[m].line) end;

cover "a tenant is at its quota"
  MshrCount(0) = QUOTA;

cover "every mshr is busy"
  forall m: m_t do mv[m] end;

cover "tenant 0 has a write tracked"
  exists i: wt_t do i < wn & wt[i].ten = 0 end;

cover "tenant 1 has a write tracked"
  exists i: wt_t do i < wn & wt[i].ten = 1 end;

cover "a probe waits for requests that reached the slice before it"
  pv & pst = PR_ISSUE & exists t: ten_t do ahead[t] > 0 end;

cover "a probe waits for a store of its line that reached the slice before it"
  pv & exists t: ten_t do ahead[t] > 0 & ch[t].sleep & ch[t].head < ch[t].n
    & ch[t].q[ch[t].head].line = pline & ch[t].q[ch[t].head].op = ST end;

cover "a probe waits for an mshr of its line"
  pv & pst = PR_WAIT & MshrLive(pline);

cover "a request is blocked by a probe"
  exists t: ten_t do ch[t].sleep & ch[t].why = W_PROBE end;

cover "a probe writes back a dirty line"
  pv & pst = PR_DRAIN & WtBusy(pline);

cover "a probe slot is stale at commit"
  s3v & s3.kind = P_PROBE & s3.stale;
