-- =============================================================================
-- rw_pipe.m
-- Engine pipeline, interlocks, fast release and wakes
-- =============================================================================
--
-- The sizes N_REQ, N_TRK, N_LINE and N_SET come from a size file placed
-- ahead of this one. The last line has a filter set of its own when there
-- are two sets, and every other line shares set 0, whose one way is the
-- only one that a request can take. Requests arrive only on the lines of
-- set 0. Output queues, slots, the data path, escalation, quiesce,
-- timeouts, peer loss, the home-proxy side and link releases are left out,
-- except for a move of a tracker that waits for its resend, which stands
-- for the timeout that moves an outbound tracker on.
-- Table rows are reduced to their effect on the lock, the filter way and
-- the tracker state, and a new request that finds a holder always waits.
-- A held lookup entry takes the read port in every held cycle, and select
-- takes the sources of one class in any order.

-- -----------------------------------------------------------------------------
-- Options
-- -----------------------------------------------------------------------------

const
  STARVE_LIMIT : 1;
  REPLAY       : 2;
  N_JOB        : 2;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------

type
  trk_t   : 0..N_TRK-1;
  trko_t  : 0..N_TRK;
  line_t  : 0..N_LINE-1;
  set_t   : 0..N_SET-1;
  qcnt_t  : 0..N_REQ;
  qpos_t  : 0..N_REQ-1;
  stage_t : 0..4;
  cnt_t   : 0..STARVE_LIMIT;
  rep_t   : 0..REPLAY;
  flags_t : array[trk_t] of boolean;
  jpos_t  : 0..N_JOB;
  jcnt_t  : 0..N_JOB+1;

  tst_t : enum {
    T_IDLE,
    T_WAIT,
    T_RSV,
    T_PARK,
    T_PEND,
    T_PENDS,
    T_PENDV,
    T_GOT,
    T_GOTS,
    T_SNP,
    T_MVD
  };

  msg_t : enum { M_NONE, M_RSP, M_BIR, M_ACK, M_SRSP, M_MOVE };

  ev_t : enum { E_NREQ, E_NSNP, E_WREQ, E_WPRK, E_RSP, E_BIR, E_ACK, E_SRSP, E_MOVE };

  cls_t : enum { C_RSP, C_SNP, C_REQ };

  fst_t : enum { F_I, F_V };

  job_t : enum { J_WAIT, J_PASS, J_COPY, J_CLAIM };

  trk_r : record
    vld     : boolean;
    st      : tst_t;
    line    : line_t;
    hold    : boolean;
    arr     : boolean;
    armed   : boolean;
    on      : trko_t;
    on_line : boolean;
    on_run  : boolean;
    sent    : msg_t;
    inq     : msg_t;
    wk_park : boolean;
    wk_req  : boolean;
    resend  : boolean;
    moved   : boolean;
    owed    : boolean;
  end;

  way_r : record
    tag   : line_t;
    st    : fst_t;
    pin   : boolean;
    pend  : boolean;
    owner : trko_t;
  end;

  queue_r : record
    n : qcnt_t;
    e : array[qpos_t] of trko_t;
  end;

  src_r : record
    vld  : boolean;
    line : line_t;
  end;

  -- A pass hands the line of head to next
  job_r : record
    vld  : boolean;
    kind : job_t;
    line : line_t;
    head : trk_t;
    next : trk_t;
  end;

  offer_r : record
    trk    : trko_t;
    resend : boolean;
    moved  : boolean;
  end;

  -- Stage 0 is the skid entry and stage 1 the lookup entry. Values read in
  -- lookup travel with the event to commit.
  stg_r : record
    vld   : boolean;
    ev    : ev_t;
    wk    : boolean;
    trk   : trk_t;
    line  : line_t;
    rep   : rep_t;
    redo  : boolean;
    mv    : boolean;
    mv_lk : boolean;
    r_hld : trko_t;
    r_old : boolean;
    r_wk  : boolean;
    r_hst : tst_t;
    r_arr : boolean;
    r_own : tst_t;
    r_way : way_r;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------

var
  trk       : array[trk_t] of trk_r;
  way       : array[set_t] of way_r;
  rq        : array[line_t] of queue_r;
  req_src   : src_r;
  snp_src   : src_r;
  rel       : trko_t;
  pipe      : array[stage_t] of stg_r;
  starve    : array[cls_t] of cnt_t;
  off_park  : offer_r;
  off_req   : offer_r;
  took      : trko_t;
  jq        : array[jpos_t] of job_r;
  jn        : jcnt_t;
  jex       : job_r;

  -- Tracker moved by the commit of this clock, never set between clocks
  moved     : trko_t;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

function set_of(l : line_t) : set_t;
begin
  if N_SET > 1 & l = N_LINE-1 then return 1; else return 0; endif;
end;

function tag_is(w : way_r; l : line_t) : boolean;
begin
  return !isundefined(w.tag) & w.tag = l;
end;

function is_snp(t : trk_t) : boolean;
begin
  return t >= N_REQ;
end;

function is_wake(e : ev_t) : boolean;
begin
  return e = E_WREQ | e = E_WPRK;
end;

function is_new(e : ev_t) : boolean;
begin
  return e = E_NREQ | e = E_NSNP;
end;

-- Released holder whose lock is still on its way to a waiter
function handing(l : line_t) : trko_t;
begin
  if jex.vld & jex.kind = J_PASS & jex.line = l then return jex.head; endif;
  for j : jpos_t do
    if j < jn & jq[j].kind = J_PASS & jq[j].line = l then return jq[j].head; endif;
  endfor;
  return N_TRK;
end;

-- CAM holder of the line, which is the handing holder during a pass
function holder_of(l : line_t) : trko_t;
begin
  for t : trk_t do
    if trk[t].vld & trk[t].hold & trk[t].line = l then return t; endif;
  endfor;
  return handing(l);
end;

function in_pass(t : trk_t) : boolean;
begin
  if jex.vld & jex.kind = J_PASS & jex.next = t then return true; endif;
  return exists j : jpos_t do j < jn & jq[j].kind = J_PASS & jq[j].next = t endexists;
end;

-- A lock handoff or a parked wake not yet taken by select
function woken(t : trk_t) : boolean;
begin
  return trk[t].wk_park | trk[t].wk_req
         | off_park.trk = t | (off_req.trk = t & !off_req.resend);
end;

function ev_cls(e : ev_t) : cls_t;
begin
  switch e
  case E_NREQ, E_WREQ : return C_REQ;
  case E_NSNP, E_WPRK : return C_SNP;
  else return C_RSP;
  endswitch;
end;

function in_pipe(t : trk_t) : boolean;
begin
  for s : stage_t do
    if pipe[s].vld & pipe[s].trk = t then return true; endif;
  endfor;
  return false;
end;

function free_req() : trko_t;
begin
  for t : trk_t do
    if !is_snp(t) & !trk[t].vld then return t; endif;
  endfor;
  return N_TRK;
end;

-- A request holder that has not run, on a line that the filter shows
-- invalid and not pending, does not hold back a snoop
function past_woken(h : trko_t; hst : tst_t; w : way_r; l : line_t) : boolean;
begin
  return h != N_TRK & !is_snp(h)
         & (hst = T_PARK | hst = T_WAIT | hst = T_RSV)
         & !(tag_is(w, l) & (w.st = F_V | w.pend));
end;

-- A request holder that has been handed the lock and has not run gives
-- the lock to a snoop that would keep its tracker
function claims(h : trko_t; hst : tst_t; w : way_r; l : line_t) : boolean;
begin
  return h != N_TRK & !is_snp(h) & hst = T_WAIT
         & !past_woken(h, hst, w, l) & !(tag_is(w, l) & w.pend);
end;

-- A wake taken in the cycle its tracker was released is retired in lookup,
-- and so is a wake whose tracker select gave to a new event in the skid
-- entry while the wake was held, and a lock handoff whose lock a snoop has
-- claimed since
function dead(s : stg_r) : boolean;
begin
  return s.vld & is_wake(s.ev)
         & (!trk[s.trk].vld
            | (pipe[0].vld & is_new(pipe[0].ev) & pipe[0].trk = s.trk)
            | (s.ev = E_WREQ & s.wk & !trk[s.trk].hold));
end;

-- -----------------------------------------------------------------------------
-- Interlocks
-- -----------------------------------------------------------------------------

-- Held in lookup by a replay, a compare against the previous commit, a
-- stale compare, or an older event on the same tracker, filter set or line
function lookup_held() : boolean;
begin
  if !pipe[1].vld | dead(pipe[1]) then return false; endif;
  if pipe[1].rep > 0 | pipe[1].redo | pipe[1].r_old then return true; endif;
  for s : stage_t do
    if s > 1 & pipe[s].vld then
      if pipe[s].trk = pipe[1].trk then return true; endif;
      if set_of(pipe[s].line) = set_of(pipe[1].line) then return true; endif;
      if pipe[s].line = pipe[1].line then return true; endif;
    endif;
  endfor;
  return false;
end;

-- Fast release waits for any event that names the tracker, or the holder
-- it was keyed on from table read on. Lookup instead holds an event keyed on
-- the holder released in the same cycle.
function rel_blocked(t : trk_t) : boolean;
begin
  for s : stage_t do
    if pipe[s].vld & !dead(pipe[s]) then
      if pipe[s].trk = t then return true; endif;
      if s > 1 & pipe[s].r_hld = t then return true; endif;
    endif;
  endfor;
  return false;
end;

-- A wake that select has taken and that has not yet committed
function wake_behind(t : trk_t) : boolean;
begin
  for s : stage_t do
    if s < 4 & pipe[s].vld & pipe[s].wk & pipe[s].trk = t then return true; endif;
  endfor;
  return false;
end;

-- Fast release also waits for queued list jobs, and select takes nothing
-- while a release waits
function rel_waits() : boolean;
begin
  return rel != N_TRK & (jn > 0 | rel_blocked(rel));
end;

-- -----------------------------------------------------------------------------
-- Tracker and conflict unit
-- -----------------------------------------------------------------------------

procedure clear_trk(t : trk_t);
begin
  trk[t].vld     := false;
  trk[t].st      := T_IDLE;
  trk[t].hold    := false;
  trk[t].arr     := false;
  trk[t].armed   := false;
  trk[t].on      := N_TRK;
  trk[t].on_line := false;
  trk[t].on_run  := false;
  trk[t].sent    := M_NONE;
  trk[t].inq     := M_NONE;
  trk[t].wk_park := false;
  trk[t].wk_req  := false;
  trk[t].resend  := false;
  trk[t].moved   := false;
  trk[t].owed    := false;
  undefine trk[t].line;

  if off_park.trk = t then
    off_park.trk    := N_TRK;
    off_park.resend := false;
  endif;
  if off_req.trk = t then
    off_req.trk    := N_TRK;
    off_req.resend := false;
    off_req.moved  := false;
  endif;
end;

procedure clear_stage(s : stage_t);
begin
  pipe[s].vld   := false;
  pipe[s].rep   := 0;
  pipe[s].redo  := false;
  pipe[s].mv    := false;
  pipe[s].mv_lk := false;
  undefine pipe[s].ev;
  undefine pipe[s].wk;
  undefine pipe[s].trk;
  undefine pipe[s].line;
  undefine pipe[s].r_hld;
  undefine pipe[s].r_old;
  undefine pipe[s].r_wk;
  undefine pipe[s].r_hst;
  undefine pipe[s].r_arr;
  undefine pipe[s].r_own;
  undefine pipe[s].r_way;
end;

procedure enqueue(l : line_t; t : trk_t);
begin
  assert rq[l].n < N_REQ "retry queue overflow";
  rq[l].e[rq[l].n] := t;
  rq[l].n := rq[l].n + 1;
end;

function dequeue(l : line_t) : trk_t;
var
  w : trk_t;
begin
  w := rq[l].e[0];
  for i : qpos_t do
    if i + 1 < rq[l].n then rq[l].e[i] := rq[l].e[i + 1]; endif;
  endfor;
  rq[l].n := rq[l].n - 1;
  rq[l].e[rq[l].n] := N_TRK;
  return w;
end;

procedure push_job(kind : job_t; l : line_t; head : trk_t; next : trko_t);
begin
  assert jn < N_JOB + 1 "list job queue overflow";
  jq[jn].vld  := true;
  jq[jn].kind := kind;
  jq[jn].line := l;
  jq[jn].head := head;
  if next != N_TRK then jq[jn].next := next; endif;
  jn := jn + 1;
end;

procedure clear_job(var j : job_r);
begin
  undefine j;
  j.vld := false;
end;

procedure park(t : trk_t; on : trk_t; on_line : boolean; on_run : boolean);
begin
  trk[t].st      := T_PARK;
  trk[t].on      := on;
  trk[t].on_line := on_line;
  trk[t].on_run  := on_run;
end;

procedure wake(p : trk_t);
begin
  trk[p].on      := N_TRK;
  trk[p].on_line := false;
  trk[p].on_run  := false;
  trk[p].wk_park := true;
end;

-- Wake entries parked on the tracker without releasing its line
procedure wake_parked(t : trk_t);
begin
  for p : trk_t do
    if trk[p].vld & trk[p].on = t then wake(p); endif;
  endfor;
end;

-- Run parks on the tracker end when select takes its wake
procedure end_run_parks(t : trk_t);
begin
  for p : trk_t do
    if trk[p].vld & trk[p].on = t & trk[p].on_run then wake(p); endif;
  endfor;
end;

-- The lowest line-parked snoop takes the lock before any waiter (rule R1)
procedure release(t : trk_t);
var
  l    : line_t;
  lock : boolean;
  next : trko_t;
begin
  l    := trk[t].line;
  lock := trk[t].hold;
  next := N_TRK;
  if lock then
    for p : trk_t do
      if next = N_TRK & is_snp(p) & trk[p].vld & trk[p].on = t & trk[p].on_line then
        next := p;
      endif;
    endfor;
  endif;

  -- Line-parked snoops are owed their turn ahead of the line's waiters
  for p : trk_t do
    if lock & is_snp(p) & trk[p].vld & trk[p].on = t & trk[p].on_line then
      trk[p].owed := true;
    endif;
  endfor;
  wake_parked(t);
  clear_trk(t);

  -- The waiter takes the lock when its list job has read the list
  if next != N_TRK then
    trk[next].hold := true;
    if rq[l].n > 0 then push_job(J_COPY, l, t, next); endif;
  elsif lock & rq[l].n > 0 then
    next := dequeue(l);
    push_job(J_PASS, l, t, next);
  endif;
end;

-- The snoop takes the lock, and the request goes back to the head of the
-- line's waiters without its handoff
procedure claim(t : trk_t; h : trk_t; l : line_t);
begin
  assert trk[h].hold & trk[h].st = T_WAIT "claim of a request that has run";
  trk[h].hold   := false;
  trk[h].wk_req := false;
  if off_req.trk = h then
    off_req.trk    := N_TRK;
    off_req.resend := false;
  endif;
  assert rq[l].n < N_REQ "retry queue overflow";
  for i := N_REQ - 1 to 1 by -1 do
    if i <= rq[l].n then rq[l].e[i] := rq[l].e[i - 1]; endif;
  endfor;
  rq[l].e[0] := h;
  rq[l].n := rq[l].n + 1;
  push_job(J_CLAIM, l, h, t);
  trk[t].hold := true;
end;

-- A snoop that is not kept gives back the lock it was handed
procedure free_snp(t : trk_t);
begin
  if trk[t].hold then
    release(t);
  else
    clear_trk(t);
  endif;
end;

-- -----------------------------------------------------------------------------
-- Reads
-- -----------------------------------------------------------------------------

-- CAM compare and filter read, issued the cycle before lookup
procedure read_ram(var s : stg_r);
begin
  s.r_hld := holder_of(s.line);
  s.r_old := s.r_hld != N_TRK & handing(s.line) = s.r_hld;
  if s.r_hld != N_TRK & !s.r_old then
    s.r_wk := woken(s.r_hld);
  else
    s.r_wk := false;
  endif;
  s.r_way := way[set_of(s.line)];
end;

-- Tracker flops, taken in lookup
procedure read_flops(var s : stg_r);
begin
  if s.r_hld != N_TRK then
    s.r_hst := trk[s.r_hld].st;
    s.r_arr := trk[s.r_hld].arr;
  else
    undefine s.r_hst;
    undefine s.r_arr;
  endif;
  if is_new(s.ev) then
    undefine s.r_own;
  else
    s.r_own := trk[s.trk].st;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Commit
-- -----------------------------------------------------------------------------

-- Every value read in lookup must still hold when the event commits
procedure check_reads(s : stg_r);
begin
  assert s.r_hld = holder_of(s.line) "stale read: line holder";
  assert s.r_way = way[set_of(s.line)] "stale read: filter way";
  if s.r_hld != N_TRK then
    assert s.r_hst = trk[s.r_hld].st "stale read: holder state";
  endif;
  if !is_new(s.ev) then
    assert s.r_own = trk[s.trk].st "stale read: own state";
  endif;
end;

procedure commit_req(s : stg_r);
var
  t : trk_t;
  l : line_t;
  w : way_r;
  h : trko_t;
begin
  t := s.trk;
  l := s.line;
  w := s.r_way;
  h := s.r_hld;

  -- A resend runs in the state that raised it, or is keyed in state 0 once
  -- its tracker was moved, and that row gives the tracker back
  if s.ev = E_WREQ & !s.wk then
    if s.mv then
      assert s.r_own = T_MVD "moved resend of a tracker that was not moved";
      release(t);
      return;
    endif;
    assert s.r_own = T_RSV "resend runs in a state other than the one that raised it";
  endif;

  -- Wait on the holder
  if s.ev = E_NREQ & h != N_TRK then
    trk[t].st := T_WAIT;
    enqueue(l, t);
    push_job(J_WAIT, l, h, N_TRK);
    return;
  endif;
  assert h = N_TRK | h = t "woken request is not the line holder";
  assert !(s.ev = E_WREQ & s.r_own = T_WAIT
           & exists p : trk_t do trk[p].owed & trk[p].line = l endexists)
    "waiter ran ahead of a snoop parked on the same release";

  trk[t].hold := true;

  if w.pend & tag_is(w, l) then
    -- Hardware: pending victim, park on its owner
    park(t, w.owner, false, false);
  elsif tag_is(w, l) & w.st = F_V then
    -- Filter hit
    way[set_of(l)].pin := true;
    trk[t].st   := T_PEND;
    trk[t].sent := M_RSP;
  elsif !w.pin & !w.pend then
    if isundefined(w.tag) | w.st = F_I then
      way[set_of(l)].tag := l;
      way[set_of(l)].st  := F_I;
      way[set_of(l)].pin := true;
      trk[t].st   := T_PEND;
      trk[t].sent := M_RSP;
    else
      -- Victim keeps its tag and state until the back-invalidation ends
      way[set_of(l)].pin   := true;
      way[set_of(l)].pend  := true;
      way[set_of(l)].owner := t;
      trk[t].st   := T_PENDV;
      trk[t].sent := M_BIR;
    endif;
  else
    -- Hardware: no unpinned way, keep the lock idle and resend
    trk[t].st     := T_RSV;
    trk[t].resend := true;
  endif;
end;

procedure commit_snp(s : stg_r);
var
  t : trk_t;
  l : line_t;
  w : way_r;
  h : trko_t;
begin
  t := s.trk;
  l := s.line;
  w := s.r_way;
  h := s.r_hld;
  if h = t then h := N_TRK; endif;
  if trk[t].hold then trk[t].owed := false; endif;

  if h != N_TRK & s.r_wk & claims(h, s.r_hst, w, l) then
    -- Hardware: keyed as on a free line, and the kept snoop claims the lock
    assert tag_is(w, l) & w.st = F_V "claim of a line the row does not keep";
    claim(t, h, l);
    trk[t].st   := T_SNP;
    trk[t].sent := M_SRSP;
  elsif h != N_TRK & s.r_wk & !past_woken(h, s.r_hst, w, l) then
    -- Hardware: holder has a wake pending, run park
    park(t, h, true, true);
    if !woken(h) then wake(t); endif;
  elsif h != N_TRK & s.ev = E_NSNP & s.r_arr then
    -- Hardware: response already arrived for the holder
    park(t, h, true, false);
  elsif w.pend & tag_is(w, l) then
    -- Owner of the pending way as holder, which the row parks on
    park(t, w.owner, false, false);
  elsif h = N_TRK then
    if tag_is(w, l) & w.st = F_V then
      trk[t].hold := true;
      trk[t].st   := T_SNP;
      trk[t].sent := M_SRSP;
    else
      free_snp(t);
    endif;
  else
    assert (!woken(h) & !wake_behind(h)) | past_woken(h, s.r_hst, w, l)
      "snoop keyed on a holder with a wake pending";
    switch s.r_hst
    case T_PEND, T_PENDS :
      trk[h].st := T_PENDS;
      free_snp(t);
    case T_PENDV :
      free_snp(t);
    case T_GOT, T_GOTS, T_SNP :
      park(t, h, true, false);
    case T_RSV, T_MVD, T_PARK :
      free_snp(t);
    case T_WAIT :
      -- Hardware: keyed past a woken waiter of an invalid line
      assert past_woken(h, s.r_hst, w, l) "snoop keyed on a waiting holder";
      free_snp(t);
    else
      error "snoop keyed on an idle or waiting holder";
    endswitch;
  endif;
end;

procedure commit(s : stg_r);
var
  t : trk_t;
  l : line_t;
begin
  check_reads(s);
  t := s.trk;
  l := s.line;

  switch s.ev
  case E_NREQ, E_NSNP, E_WREQ, E_WPRK :
    if is_snp(t) then
      commit_snp(s);
    else
      commit_req(s);
    endif;

  case E_RSP :
    assert tag_is(way[set_of(l)], l) & way[set_of(l)].pin "response without its pinned way";
    way[set_of(l)].st  := F_V;
    way[set_of(l)].pin := false;
    trk[t].arr  := false;
    trk[t].sent := M_ACK;
    if s.r_own = T_PEND then
      trk[t].st    := T_GOT;
      trk[t].armed := true;
    elsif s.r_own = T_PENDS then
      trk[t].st := T_GOTS;
    else
      error "response in an unexpected state";
    endif;

  case E_BIR :
    assert s.r_own = T_PENDV "back-invalidation response in an unexpected state";
    assert way[set_of(l)].pend & way[set_of(l)].owner = t "victim way lost";
    way[set_of(l)].tag  := l;
    way[set_of(l)].st   := F_I;
    way[set_of(l)].pin  := true;
    way[set_of(l)].pend := false;
    undefine way[set_of(l)].owner;
    trk[t].st   := T_PEND;
    trk[t].sent := M_RSP;
    wake_parked(t);

  case E_ACK :
    assert s.r_own = T_GOTS "CompAck in an unexpected state";
    release(t);

  case E_SRSP :
    assert s.r_own = T_SNP "snoop response in an unexpected state";
    if tag_is(way[set_of(l)], l) & !way[set_of(l)].pend then
      way[set_of(l)].st  := F_I;
      way[set_of(l)].pin := false;
    endif;
    release(t);

  -- The tracker's own row moves it on. A resend still pending or on offer
  -- is marked there, and one already taken by lookup in the next cycle. A
  -- move that finds its resend run already is stale and does nothing.
  case E_MOVE :
    if s.r_own = T_RSV then
      trk[t].st := T_MVD;
      if trk[t].resend then trk[t].moved := true; endif;
      if off_req.trk = t & off_req.resend then off_req.moved := true; endif;
      moved := t;
    endif;
  endswitch;
end;

-- -----------------------------------------------------------------------------
-- Select
-- -----------------------------------------------------------------------------

function admissible(e : ev_t; t : trk_t) : boolean;
begin
  switch e
  case E_NREQ :
    return req_src.vld & t = free_req();
  case E_NSNP :
    return snp_src.vld & is_snp(t) & !trk[t].vld;
  case E_WREQ :
    return off_req.trk = t;
  case E_WPRK :
    return off_park.trk = t;
  case E_RSP :
    return trk[t].inq = M_RSP;
  case E_BIR :
    return trk[t].inq = M_BIR;
  case E_ACK :
    return trk[t].inq = M_ACK;
  case E_SRSP :
    return trk[t].inq = M_SRSP;
  case E_MOVE :
    return trk[t].inq = M_MOVE;
  endswitch;
end;

-- Same as some admissible event of the class, written out per class
-- because this runs for every rule guard
function cls_ready(c : cls_t) : boolean;
begin
  switch c
  case C_RSP :
    return exists t : trk_t do trk[t].inq != M_NONE endexists;
  case C_SNP :
    if off_park.trk != N_TRK then return true; endif;
    return snp_src.vld & exists t : trk_t do is_snp(t) & !trk[t].vld endexists;
  case C_REQ :
    return off_req.trk != N_TRK | (req_src.vld & free_req() != N_TRK);
  endswitch;
end;

-- Priority by class, unless a class has lost STARVE_LIMIT times running
function may_select(c : cls_t) : boolean;
var
  starved : boolean;
begin
  starved := false;
  for k : cls_t do
    if starve[k] = STARVE_LIMIT & cls_ready(k) then starved := true; endif;
  endfor;
  if starved then return starve[c] = STARVE_LIMIT; endif;
  switch c
  case C_RSP : return true;
  case C_SNP : return !cls_ready(C_RSP);
  case C_REQ : return !cls_ready(C_RSP) & !cls_ready(C_SNP);
  endswitch;
end;

procedure count_losses(won : cls_t; took : boolean);
begin
  for k : cls_t do
    if took & k = won then
      starve[k] := 0;
    elsif cls_ready(k) & k != C_RSP then
      if starve[k] < STARVE_LIMIT then starve[k] := starve[k] + 1; endif;
    else
      starve[k] := 0;
    endif;
  endfor;
end;

-- Take the event into a stage record and consume its source
procedure take(e : ev_t; t : trk_t; var s : stg_r);
begin
  s.vld  := true;
  s.ev   := e;
  s.wk   := false;
  s.trk  := t;
  s.rep  := 0;
  s.redo := false;
  switch e
  case E_NREQ :
    s.line := req_src.line;
    clear_trk(t);
    trk[t].vld  := true;
    trk[t].line := req_src.line;
    req_src.vld := false;
    undefine req_src.line;
  case E_NSNP :
    s.line := snp_src.line;
    clear_trk(t);
    trk[t].vld  := true;
    trk[t].line := snp_src.line;
    snp_src.vld := false;
    undefine snp_src.line;
  case E_WREQ :
    s.line := trk[t].line;
    s.rep  := REPLAY;
    s.wk   := !off_req.resend;
    s.mv   := off_req.moved;
    if !off_req.resend then took := t; endif;
    off_req.trk    := N_TRK;
    off_req.resend := false;
    off_req.moved  := false;
  case E_WPRK :
    s.line := trk[t].line;
    s.rep  := REPLAY;
    s.wk   := true;
    took := t;
    off_park.trk    := N_TRK;
    off_park.resend := false;
  else
    s.line := trk[t].line;
    trk[t].inq := M_NONE;
  endswitch;
end;

-- -----------------------------------------------------------------------------
-- Wake offers
-- -----------------------------------------------------------------------------

-- An empty offer register loads the lowest pending entry, from the pending
-- bits of the start of the cycle
procedure load_offers(park_bits : flags_t; req_bits : flags_t);
begin
  if off_park.trk = N_TRK then
    for t : trk_t do
      if off_park.trk = N_TRK & park_bits[t] & trk[t].wk_park then
        off_park.trk    := t;
        off_park.resend := false;
        trk[t].wk_park  := false;
      endif;
    endfor;
  endif;

  if off_req.trk = N_TRK then
    for t : trk_t do
      if off_req.trk = N_TRK & req_bits[t] & (trk[t].wk_req | trk[t].resend) then
        off_req.trk    := t;
        off_req.resend := !trk[t].wk_req;
        off_req.moved  := !trk[t].wk_req & trk[t].moved;
        trk[t].wk_req  := false;
        trk[t].resend  := false;
        trk[t].moved   := false;
      endif;
    endfor;
  endif;
end;

-- -----------------------------------------------------------------------------
-- One clock
-- -----------------------------------------------------------------------------

procedure clock(sel : boolean; e : ev_t; t : trk_t);
var
  held      : boolean;
  early     : stg_r;
  fired     : trko_t;
  cm        : stg_r;
  park_bits : flags_t;
  req_bits  : flags_t;
  took_last : trko_t;
  pop       : boolean;
  done      : job_r;
begin
  took_last := took;
  took      := N_TRK;
  pop       := jn > 0;

  -- Fast release, decided on the stages of this cycle
  fired := N_TRK;
  if rel != N_TRK & jn = 0 & !rel_blocked(rel) then
    fired := rel;
  endif;

  held := lookup_held();
  if pipe[1].vld & !dead(pipe[1]) & fired != N_TRK & pipe[1].r_hld = fired then
    held := true;
  endif;

  -- Compare and filter read issued this cycle, before this cycle's writes.
  -- A held lookup entry takes the port, then the skid entry, then select.
  early.vld := false;
  if held then
    early := pipe[1];
  elsif pipe[0].vld then
    early := pipe[0];
  elsif sel then
    early.vld := true;
    switch e
    case E_NREQ : early.line := req_src.line;
    case E_NSNP : early.line := snp_src.line;
    else early.line := trk[t].line;
    endswitch;
  endif;
  if early.vld then
    read_ram(early);
  endif;

  -- Tracker flops seen in lookup
  if pipe[1].vld & !dead(pipe[1]) then
    read_flops(pipe[1]);
  endif;

  for p : trk_t do
    park_bits[p] := trk[p].wk_park;
    req_bits[p]  := trk[p].wk_req | trk[p].resend;
  endfor;

  -- Commit, then the release of the same cycle
  cm := pipe[4];
  if cm.vld then
    commit(cm);
  endif;
  if fired != N_TRK then
    assert trk[fired].st = T_GOT & trk[fired].armed "release of an unarmed tracker";
    release(fired);
    rel := N_TRK;
  endif;

  -- Run parks end one cycle after the take, from a registered copy
  if took_last != N_TRK then
    end_run_parks(took_last);
  endif;

  -- List jobs: the head job reads the list, the job read last cycle writes
  done := jex;
  clear_job(jex);
  if pop then
    jex := jq[0];
    for j : jpos_t do
      if j + 1 < jn then jq[j] := jq[j + 1]; endif;
    endfor;
    jn := jn - 1;
    clear_job(jq[jn]);
  endif;
  assert jn <= N_JOB "list job queue overflow";
  if done.vld & done.kind = J_PASS then
    assert trk[done.next].vld & trk[done.next].st = T_WAIT "pass to a lost waiter";
    trk[done.next].hold   := true;
    trk[done.next].wk_req := true;
  endif;

  -- Advance
  pipe[4] := pipe[3];
  pipe[3] := pipe[2];
  if held then
    clear_stage(2);
    if sel then
      take(e, t, pipe[0]);
    endif;
  else
    pipe[2] := pipe[1];
    if dead(pipe[2]) then clear_stage(2); endif;
    clear_stage(1);
    if pipe[0].vld then
      pipe[1] := pipe[0];
      clear_stage(0);
    elsif sel then
      take(e, t, pipe[1]);
    endif;
  endif;

  load_offers(park_bits, req_bits);

  -- Lookup sees the move one cycle after its commit, in both entries
  if moved != N_TRK then
    for k : stage_t do
      if k < 2 & pipe[k].vld & pipe[k].ev = E_WREQ & !pipe[k].wk & pipe[k].trk = moved then
        if !pipe[k].mv then pipe[k].mv_lk := true; endif;
        pipe[k].mv := true;
      endif;
    endfor;
    moved := N_TRK;
  endif;

  -- Lookup of the next cycle, with the compare against this cycle's writes
  if pipe[1].vld then
    pipe[1].r_hld := early.r_hld;
    pipe[1].r_old := early.r_old;
    pipe[1].r_wk  := early.r_wk;
    pipe[1].r_way := early.r_way;
    -- A wake in the skid entry has left its offer but not yet run
    if pipe[1].r_hld != N_TRK & !pipe[1].r_old & pipe[0].vld & pipe[0].wk
       & pipe[0].trk = pipe[1].r_hld then
      pipe[1].r_wk := true;
    endif;
    if held & pipe[1].rep > 0 then
      pipe[1].rep := pipe[1].rep - 1;
    endif;
    pipe[1].redo := false;
    if cm.vld then
      if cm.trk = pipe[1].trk | cm.line = pipe[1].line
         | set_of(cm.line) = set_of(pipe[1].line) then
        pipe[1].redo := true;
      endif;
    endif;
    if fired != N_TRK then
      if fired = pipe[1].trk | fired = pipe[1].r_hld then
        pipe[1].redo := true;
      endif;
    endif;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Rules
-- -----------------------------------------------------------------------------

ruleset e : ev_t; t : trk_t do
  rule "select and clock"
    admissible(e, t) & !pipe[0].vld & !rel_waits() & may_select(ev_cls(e))
  ==>
  begin
    count_losses(ev_cls(e), true);
    clock(true, e, t);
  end;
end;

-- Some event is selectable exactly when some class is ready, because the
-- starved or highest-priority ready class may always select
rule "clock without select"
  pipe[0].vld | rel_waits()
  | !(cls_ready(C_RSP) | cls_ready(C_SNP) | cls_ready(C_REQ))
==>
begin
  if !pipe[0].vld & !rel_waits() then count_losses(C_RSP, false); endif;
  clock(false, E_NREQ, 0);
end;

-- Environment: new requests and snoops
ruleset l : line_t do
  rule "request arrives"
    !req_src.vld & set_of(l) = 0
  ==>
  begin
    req_src.vld  := true;
    req_src.line := l;
  end;

  rule "snoop arrives"
    !snp_src.vld
  ==>
  begin
    snp_src.vld  := true;
    snp_src.line := l;
  end;
end;

-- Environment: answers to messages the engine sent
ruleset t : trk_t do
  rule "answer arrives"
    trk[t].vld & trk[t].sent != M_NONE & trk[t].inq = M_NONE
    & !(trk[t].sent = M_ACK & trk[t].armed)
  ==>
  begin
    trk[t].inq := trk[t].sent;
    if trk[t].sent = M_RSP then trk[t].arr := true; endif;
    trk[t].sent := M_NONE;
  end;

  rule "tracker moved while its resend waits"
    trk[t].vld & trk[t].st = T_RSV & trk[t].inq = M_NONE
  ==>
  begin
    trk[t].inq := M_MOVE;
  end;

  rule "CompAck for fast release"
    trk[t].vld & trk[t].sent = M_ACK & trk[t].armed & rel = N_TRK
  ==>
  begin
    trk[t].sent := M_NONE;
    rel := t;
  end;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------

startstate
begin
  off_park.trk    := N_TRK;
  off_park.resend := false;
  off_req.trk     := N_TRK;
  off_req.resend  := false;
  off_req.moved   := false;
  took            := N_TRK;
  moved           := N_TRK;
  for j : jpos_t do clear_job(jq[j]); endfor;
  jn := 0;
  clear_job(jex);
  for t : trk_t do clear_trk(t); endfor;
  for s : set_t do
    undefine way[s];
    way[s].st   := F_I;
    way[s].pin  := false;
    way[s].pend := false;
  endfor;
  for l : line_t do
    rq[l].n := 0;
    for i : qpos_t do rq[l].e[i] := N_TRK; endfor;
  endfor;
  req_src.vld := false;
  undefine req_src.line;
  snp_src.vld := false;
  undefine snp_src.line;
  rel := N_TRK;
  for s : stage_t do clear_stage(s); endfor;
  for k : cls_t do starve[k] := 0; endfor;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "one holder per line"
  forall a : trk_t do forall b : trk_t do
    (a != b & trk[a].vld & trk[b].vld & trk[a].hold & trk[b].hold)
    -> trk[a].line != trk[b].line
  endforall endforall;

invariant "active transactions hold their line"
  forall t : trk_t do
    (trk[t].vld & (trk[t].st = T_PEND | trk[t].st = T_PENDS | trk[t].st = T_PENDV
                   | trk[t].st = T_GOT | trk[t].st = T_GOTS | trk[t].st = T_SNP
                   | trk[t].st = T_RSV | trk[t].st = T_MVD))
    -> trk[t].hold
  endforall;

-- A moved tracker ends with its resend, which is marked wherever it waits
invariant "no moved tracker lost"
  forall t : trk_t do
    (trk[t].vld & trk[t].st = T_MVD)
    -> ((trk[t].resend & trk[t].moved) | (off_req.trk = t & off_req.moved)
        | exists k : stage_t do pipe[k].vld & pipe[k].trk = t & pipe[k].ev = E_WREQ
                                & pipe[k].mv endexists)
  endforall;

invariant "no waiter lost"
  forall t : trk_t do
    (trk[t].vld & trk[t].st = T_WAIT)
    -> ((!trk[t].hold & exists i : qpos_t do i < rq[trk[t].line].n
                                            & rq[trk[t].line].e[i] = t endexists)
        | (!trk[t].hold & in_pass(t))
        | (trk[t].hold & (trk[t].wk_req | off_req.trk = t | in_pipe(t))))
  endforall;

invariant "no parked entry lost"
  forall t : trk_t do
    (trk[t].vld & trk[t].st = T_PARK)
    -> ((trk[t].on != N_TRK & trk[trk[t].on].vld)
        | trk[t].wk_park | off_park.trk = t | in_pipe(t))
  endforall;

-- A snoop never waits for a holder's transaction to end (rule R1)
invariant "a run park ends with its target's wake"
  forall t : trk_t do
    (trk[t].vld & trk[t].on != N_TRK & trk[t].on_run)
    -> (woken(trk[t].on) | took = trk[t].on)
  endforall;

-- The back-invalidation that wakes a parked request takes its line out of
-- the filter, and no other request of the line runs ahead of it
invariant "a woken parked request's line is out of the filter"
  forall t : trk_t do
    (trk[t].vld & !is_snp(t) & trk[t].st = T_PARK & trk[t].on = N_TRK)
    -> !tag_is(way[set_of(trk[t].line)], trk[t].line)
  endforall;

-- A request whose lock a snoop has claimed keeps no handoff, and no snoop
-- waits for the handoff of a request on a line that the filter shows valid
invariant "a claimed request has no handoff"
  forall t : trk_t do
    (trk[t].vld & !is_snp(t) & trk[t].st = T_WAIT & !trk[t].hold)
    -> (!trk[t].wk_req & off_req.trk != t)
  endforall;

invariant "no run park on a handoff of a valid line"
  forall t : trk_t do
    (trk[t].vld & trk[t].on != N_TRK & trk[t].on_run & !is_snp(trk[t].on)
     & trk[trk[t].on].st = T_WAIT)
    -> !(tag_is(way[set_of(trk[t].line)], trk[t].line)
         & way[set_of(trk[t].line)].st = F_V & !way[set_of(trk[t].line)].pend)
  endforall;

invariant "offers name live trackers"
  (off_park.trk != N_TRK -> trk[off_park.trk].vld)
  & (off_req.trk != N_TRK -> trk[off_req.trk].vld);

invariant "retry queues name waiting trackers"
  forall l : line_t do forall i : qpos_t do
    i < rq[l].n
    -> (rq[l].e[i] != N_TRK & trk[rq[l].e[i]].vld
        & trk[rq[l].e[i]].st = T_WAIT & trk[rq[l].e[i]].line = l)
  endforall endforall;

invariant "a pending way names its owner"
  forall s : set_t do
    way[s].pend -> (way[s].owner != N_TRK & trk[way[s].owner].vld
                    & trk[way[s].owner].st = T_PENDV)
  endforall;

-- -----------------------------------------------------------------------------
-- Cover points
-- -----------------------------------------------------------------------------

cover "held in lookup" lookup_held();

cover "event waits in the skid entry" pipe[0].vld;

cover "fast release waits" rel_waits();

cover "lock passed to a waiter"
  exists t : trk_t do trk[t].st = T_WAIT & trk[t].hold endexists;

cover "lock passed to a parked snoop with waiters behind"
  exists t : trk_t do
    is_snp(t) & trk[t].st = T_PARK & trk[t].hold & rq[trk[t].line].n > 0
  endexists;

cover "snoop line parked on a holder"
  exists t : trk_t do is_snp(t) & trk[t].on != N_TRK & trk[t].on_line endexists;

cover "two snoops line parked on one holder"
  exists a : trk_t do exists b : trk_t do
    a < b & is_snp(a) & is_snp(b) & trk[a].on != N_TRK & trk[a].on_line
    & trk[b].on = trk[a].on & trk[b].on_line
  endexists endexists;

-- A run park that outlasts its commit needs a woken snoop holder whose
-- offer select leaves for four cycles, or a waiter on a pending line, and
-- neither size builds one. The decision on its way to commit is covered.
cover "snoop run park on a woken holder decided"
  exists s : stage_t do
    s > 1 & pipe[s].vld & is_snp(pipe[s].trk) & pipe[s].r_wk
    & pipe[s].r_hld != N_TRK & pipe[s].r_hld != pipe[s].trk
    & !claims(pipe[s].r_hld, pipe[s].r_hst, pipe[s].r_way, pipe[s].line)
    & !past_woken(pipe[s].r_hld, pipe[s].r_hst, pipe[s].r_way, pipe[s].line)
  endexists;

cover "snoop keyed past a woken request"
  exists s : stage_t do
    s > 1 & pipe[s].vld & is_snp(pipe[s].trk) & pipe[s].r_wk
    & past_woken(pipe[s].r_hld, pipe[s].r_hst, pipe[s].r_way, pipe[s].line)
  endexists;

cover "snoop keyed past a woken parked request"
  exists s : stage_t do
    s > 1 & pipe[s].vld & is_snp(pipe[s].trk) & pipe[s].r_wk
    & past_woken(pipe[s].r_hld, pipe[s].r_hst, pipe[s].r_way, pipe[s].line)
    & pipe[s].r_hst = T_PARK
  endexists;

cover "lock claim on its way"
  jex.vld & jex.kind = J_CLAIM;

cover "lock handoff retired after a claim"
  pipe[1].vld & pipe[1].ev = E_WREQ & pipe[1].wk & trk[pipe[1].trk].vld
  & !trk[pipe[1].trk].hold;

cover "request parked on a victim owner"
  exists t : trk_t do !is_snp(t) & trk[t].st = T_PARK & trk[t].on != N_TRK endexists;

cover "lock handoff to a waiter on its way"
  jex.vld & jex.kind = J_PASS;

cover "stale compare in lookup" pipe[1].vld & pipe[1].r_old;

cover "resend offered"
  off_req.trk != N_TRK & off_req.resend;

cover "moved resend offered"
  off_req.trk != N_TRK & off_req.moved;

cover "resend taken before its move"
  exists k : stage_t do pipe[k].vld & pipe[k].mv_lk endexists;

cover "holder state written by a snoop"
  exists t : trk_t do trk[t].st = T_PENDS endexists;
