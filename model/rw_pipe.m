-- =============================================================================
-- rw_pipe.m
-- Engine pipeline, interlocks, fast release and wakes
-- =============================================================================
--
-- The model is cut down to two request trackers, one snoop entry, three lines
-- in two filter sets of one way each, and one-entry request, snoop and
-- release queues. It leaves out the following, which are covered by the unit
-- and top-level tests instead:
--
--   * output queues and their almost-full admission, slots and the data path
--   * escalation, quiesce, timeouts, peer loss and invalid rows
--   * message contents, the home-proxy side and the link snoop VC
--   * a data response that overtakes its own back-invalidation response
--   * a starvation limit above 2 (the product uses 8), and with two request
--     trackers no request can starve at a release, so a waiter overtaking a
--     parked snoop through the starvation counter is not reached here
--   * liveness as a reachable drained state, which takes hours to prove at
--     this size; deadlock is checked instead as a state whose only move is an
--     idle clock (rumur's stuttering check), with the loss invariants below
--
-- A request whose line has another holder waits on it, and the pending-way
-- and no-unpinned-way checks are made only for a request that holds or takes
-- the lock, so a woken request is always the holder of its line.
--
-- Reads of the CAM and of the tracker and filter RAMs are issued the cycle
-- before lookup. WRITE_FIRST set means that such a read sees the commit and
-- the fast release of the same cycle. Cleared, the model finds a stale read
-- in a few cycles, because the interlock ends as the older event commits.

-- -----------------------------------------------------------------------------
-- Sizes and options
-- -----------------------------------------------------------------------------

const
  N_REQ        : 2;
  N_TRK        : 3;
  N_LINE       : 3;
  N_SET        : 2;
  STARVE_LIMIT : 2;
  WRITE_FIRST  : true;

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
  stage_t : 1..4;
  cnt_t   : 0..STARVE_LIMIT;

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
    T_SNP
  };

  msg_t : enum { M_NONE, M_RSP, M_BIR, M_ACK, M_SRSP };

  ev_t : enum { E_NREQ, E_NSNP, E_WREQ, E_WSNP, E_RSP, E_BIR, E_ACK, E_SRSP };

  cls_t : enum { C_RSP, C_SNP, C_REQ };

  fst_t : enum { F_I, F_V };

  trk_r : record
    vld    : boolean;
    st     : tst_t;
    line   : line_t;
    hold   : boolean;
    arr    : boolean;
    armed  : boolean;
    on     : trko_t;
    sent   : msg_t;
    inq    : msg_t;
    wk_snp : boolean;
    wk_req : boolean;
    resend : boolean;
    first  : boolean;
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

  -- Values read in lookup travel with the event to commit
  stg_r : record
    vld   : boolean;
    ev    : ev_t;
    trk   : trk_t;
    line  : line_t;
    r_hld : trko_t;
    r_hst : tst_t;
    r_arr : boolean;
    r_own : tst_t;
    r_way : way_r;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------

var
  trk     : array[trk_t] of trk_r;
  way     : array[set_t] of way_r;
  rq      : array[line_t] of queue_r;
  req_src : src_r;
  snp_src : src_r;
  rel     : trko_t;
  pipe    : array[stage_t] of stg_r;
  starve  : array[cls_t] of cnt_t;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

function set_of(l : line_t) : set_t;
begin
  if l = N_LINE-1 then return 1; else return 0; endif;
end;

function tag_is(w : way_r; l : line_t) : boolean;
begin
  return !isundefined(w.tag) & w.tag = l;
end;

function is_snp(t : trk_t) : boolean;
begin
  return t >= N_REQ;
end;

function holder_of(l : line_t) : trko_t;
begin
  for t : trk_t do
    if trk[t].vld & trk[t].hold & trk[t].line = l then return t; endif;
  endfor;
  return N_TRK;
end;

function ev_cls(e : ev_t) : cls_t;
begin
  switch e
  case E_NREQ, E_WREQ : return C_REQ;
  case E_NSNP, E_WSNP : return C_SNP;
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

function rel_line_blocked(l : line_t) : boolean;
begin
  return rel != N_TRK & trk[rel].line = l;
end;

-- Held in lookup on the same tracker, the same filter set or the same line
function lookup_held() : boolean;
begin
  if !pipe[1].vld then return false; endif;
  for s : stage_t do
    if s > 1 & pipe[s].vld then
      if pipe[s].trk = pipe[1].trk then return true; endif;
      if set_of(pipe[s].line) = set_of(pipe[1].line) then return true; endif;
      if pipe[s].line = pipe[1].line then return true; endif;
    endif;
  endfor;
  return false;
end;

-- Fast release waits for any event that names the tracker or holds its line
function rel_blocked(t : trk_t) : boolean;
begin
  for s : stage_t do
    if pipe[s].vld then
      if pipe[s].trk = t then return true; endif;
      if isundefined(pipe[s].r_hld) then
        if holder_of(pipe[s].line) = t then return true; endif;
      elsif pipe[s].r_hld = t then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

procedure clear_trk(t : trk_t);
begin
  trk[t].vld    := false;
  trk[t].st     := T_IDLE;
  trk[t].hold   := false;
  trk[t].arr    := false;
  trk[t].armed  := false;
  trk[t].on     := N_TRK;
  trk[t].sent   := M_NONE;
  trk[t].inq    := M_NONE;
  trk[t].wk_snp := false;
  trk[t].wk_req := false;
  trk[t].resend := false;
  trk[t].first  := false;
  undefine trk[t].line;
end;

procedure clear_stage(s : stage_t);
begin
  pipe[s].vld := false;
  undefine pipe[s].ev;
  undefine pipe[s].trk;
  undefine pipe[s].line;
  undefine pipe[s].r_hld;
  undefine pipe[s].r_hst;
  undefine pipe[s].r_arr;
  undefine pipe[s].r_own;
  undefine pipe[s].r_way;
end;

-- -----------------------------------------------------------------------------
-- Conflict unit
-- -----------------------------------------------------------------------------

procedure enqueue(l : line_t; t : trk_t);
begin
  assert rq[l].n < N_REQ "retry queue overflow";
  rq[l].e[rq[l].n] := t;
  rq[l].n := rq[l].n + 1;
end;

procedure wake(p : trk_t);
begin
  trk[p].on := N_TRK;
  if is_snp(p) then
    trk[p].wk_snp := true;
  else
    trk[p].wk_req := true;
  endif;
end;

-- Wake entries parked on the tracker without releasing its line
procedure wake_parked(t : trk_t);
begin
  for p : trk_t do
    if trk[p].vld & trk[p].on = t then wake(p); endif;
  endfor;
end;

-- Parked entries first, then the lock passes to the oldest waiter
procedure release(t : trk_t);
var
  l      : line_t;
  w      : trk_t;
  snoops : boolean;
begin
  l := trk[t].line;
  snoops := false;
  for p : trk_t do
    if trk[p].vld & trk[p].on = t then
      wake(p);
      if is_snp(p) then snoops := true; endif;
    endif;
  endfor;

  if trk[t].hold & rq[l].n > 0 then
    w := rq[l].e[0];
    for i : qpos_t do
      if i + 1 < rq[l].n then rq[l].e[i] := rq[l].e[i + 1]; endif;
    endfor;
    rq[l].n := rq[l].n - 1;
    rq[l].e[rq[l].n] := N_TRK;
    trk[w].hold   := true;
    trk[w].wk_req := true;
    trk[w].first  := snoops;
  endif;

  clear_trk(t);
end;

-- -----------------------------------------------------------------------------
-- Lookup reads
-- -----------------------------------------------------------------------------

-- CAM and RAM part of the read, issued the cycle before lookup
procedure read_ram(var s : stg_r);
begin
  s.r_hld := holder_of(s.line);
  s.r_way := way[set_of(s.line)];
end;

-- Flop part of the read, taken in lookup
procedure read_flops(var s : stg_r);
begin
  if s.r_hld != N_TRK then
    s.r_hst := trk[s.r_hld].st;
    s.r_arr := trk[s.r_hld].arr;
  else
    undefine s.r_hst;
    undefine s.r_arr;
  endif;
  if s.ev = E_NREQ | s.ev = E_NSNP then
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
  if s.ev != E_NREQ & s.ev != E_NSNP then
    assert s.r_own = trk[s.trk].st "stale read: own state";
  endif;
end;

procedure park(t : trk_t; on : trk_t);
begin
  trk[t].st := T_PARK;
  trk[t].on := on;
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

  if h != N_TRK & h != t then
    -- Table row: wait on the holder
    assert s.ev = E_NREQ "woken request is not the line holder";
    trk[t].st := T_WAIT;
    enqueue(l, t);
    return;
  endif;

  trk[t].hold := true;

  if w.pend & tag_is(w, l) then
    -- Hardware: pending victim, park on its owner
    park(t, w.owner);
  elsif tag_is(w, l) & w.st = F_V then
    -- Table row: filter hit, pin the way and issue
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
    -- Hardware: no unpinned way, take the lock and resend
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

  if h != N_TRK & s.r_arr then
    -- Hardware: response already arrived for the holder
    park(t, h);
  elsif w.pend & tag_is(w, l) then
    park(t, w.owner);
  elsif h = N_TRK then
    if tag_is(w, l) & w.st = F_V then
      trk[t].hold := true;
      trk[t].st   := T_SNP;
      trk[t].sent := M_SRSP;
    else
      clear_trk(t);
    endif;
  else
    switch s.r_hst
    case T_PEND, T_PENDS :
      trk[h].st := T_PENDS;
      clear_trk(t);
    case T_PENDV :
      trk[h].st := T_PENDV;
      clear_trk(t);
    case T_GOT, T_GOTS, T_SNP :
      park(t, h);
    case T_WAIT, T_RSV, T_PARK :
      clear_trk(t);
    else
      error "snoop found an idle holder";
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
  case E_NREQ, E_WREQ :
    commit_req(s);

  case E_NSNP, E_WSNP :
    commit_snp(s);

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
  endswitch;
end;

-- -----------------------------------------------------------------------------
-- Select
-- -----------------------------------------------------------------------------

function admissible(e : ev_t; t : trk_t) : boolean;
begin
  switch e
  case E_NREQ :
    return req_src.vld & t = free_req() & !rel_line_blocked(req_src.line);
  case E_NSNP :
    return snp_src.vld & is_snp(t) & !trk[t].vld
           & !rel_line_blocked(snp_src.line);
  case E_WREQ :
    return (trk[t].wk_req | trk[t].resend) & !rel_line_blocked(trk[t].line);
  case E_WSNP :
    return trk[t].wk_snp & !rel_line_blocked(trk[t].line);
  case E_RSP :
    return trk[t].inq = M_RSP & !rel_line_blocked(trk[t].line);
  case E_BIR :
    return trk[t].inq = M_BIR & !rel_line_blocked(trk[t].line);
  case E_ACK :
    return trk[t].inq = M_ACK & !rel_line_blocked(trk[t].line);
  case E_SRSP :
    return trk[t].inq = M_SRSP & !rel_line_blocked(trk[t].line);
  endswitch;
end;

-- Same as some admissible event of the class, written out per class
-- because this runs for every rule guard
function cls_ready(c : cls_t) : boolean;
begin
  switch c
  case C_RSP :
    return exists t : trk_t do
      trk[t].inq != M_NONE & !rel_line_blocked(trk[t].line) endexists;
  case C_SNP :
    if snp_src.vld & !rel_line_blocked(snp_src.line) then
      if exists t : trk_t do is_snp(t) & !trk[t].vld endexists then
        return true;
      endif;
    endif;
    return exists t : trk_t do
      trk[t].wk_snp & !rel_line_blocked(trk[t].line) endexists;
  case C_REQ :
    if req_src.vld & free_req() != N_TRK & !rel_line_blocked(req_src.line) then
      return true;
    endif;
    return exists t : trk_t do
      (trk[t].wk_req | trk[t].resend) & !rel_line_blocked(trk[t].line) endexists;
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
  s.vld := true;
  s.ev  := e;
  s.trk := t;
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
    assert !(trk[t].first & exists p : trk_t do trk[p].wk_snp endexists)
      "waiter passed a snoop parked on the same release";
    trk[t].first  := false;
    trk[t].wk_req := false;
    trk[t].resend := false;
  case E_WSNP :
    s.line := trk[t].line;
    trk[t].wk_snp := false;
  else
    s.line := trk[t].line;
    trk[t].inq := M_NONE;
  endswitch;
end;

-- -----------------------------------------------------------------------------
-- One clock
-- -----------------------------------------------------------------------------

procedure clock(sel : boolean; e : ev_t; t : trk_t);
var
  held  : boolean;
  early : stg_r;
  fired : trko_t;
begin
  held := lookup_held();

  -- Reads issued this cycle for the next lookup, before this cycle's writes
  early.vld := false;
  if held then
    early := pipe[1];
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

  -- Reads seen in lookup this cycle
  if pipe[1].vld & WRITE_FIRST then
    read_ram(pipe[1]);
  endif;
  if pipe[1].vld then
    read_flops(pipe[1]);
  endif;

  -- Fast release, decided on the stages of this cycle
  fired := N_TRK;
  if rel != N_TRK then
    if !rel_blocked(rel) then fired := rel; endif;
  endif;

  -- Commit
  if pipe[4].vld then
    commit(pipe[4]);
  endif;
  if fired != N_TRK then
    assert trk[fired].st = T_GOT & trk[fired].armed "release of an unarmed tracker";
    release(fired);
    rel := N_TRK;
  endif;

  -- Advance
  pipe[4] := pipe[3];
  pipe[3] := pipe[2];
  if held then
    clear_stage(2);
  else
    pipe[2] := pipe[1];
    clear_stage(1);
    if sel then
      take(e, t, pipe[1]);
    endif;
  endif;

  -- Without write-first RAMs the next lookup sees the early read
  if pipe[1].vld & !WRITE_FIRST then
    pipe[1].r_hld := early.r_hld;
    pipe[1].r_way := early.r_way;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Rules
-- -----------------------------------------------------------------------------

ruleset e : ev_t; t : trk_t do
  rule "select and clock"
    admissible(e, t) & !lookup_held() & may_select(ev_cls(e))
  ==>
  begin
    count_losses(ev_cls(e), true);
    clock(true, e, t);
  end;
end;

-- Some event is selectable exactly when some class is ready, because the
-- starved or highest-priority ready class may always select
rule "clock without select"
  lookup_held() | !(cls_ready(C_RSP) | cls_ready(C_SNP) | cls_ready(C_REQ))
==>
begin
  if !lookup_held() then count_losses(C_RSP, false); endif;
  clock(false, E_NREQ, 0);
end;

-- Environment: new requests and snoops
ruleset l : line_t do
  rule "request arrives"
    !req_src.vld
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
                   | trk[t].st = T_RSV))
    -> trk[t].hold
  endforall;

invariant "no waiter lost"
  forall t : trk_t do
    (trk[t].vld & trk[t].st = T_WAIT)
    -> ((!trk[t].hold & exists i : qpos_t do i < rq[trk[t].line].n
                                            & rq[trk[t].line].e[i] = t endexists)
        | (trk[t].hold & (trk[t].wk_req | in_pipe(t))))
  endforall;

invariant "no parked entry lost"
  forall t : trk_t do
    (trk[t].vld & trk[t].st = T_PARK)
    -> ((trk[t].on != N_TRK & trk[trk[t].on].vld)
        | trk[t].wk_req | trk[t].wk_snp | in_pipe(t))
  endforall;

invariant "retry queues name waiting trackers"
  forall l : line_t do forall i : qpos_t do
    i < rq[l].n
    -> (rq[l].e[i] != N_TRK & trk[rq[l].e[i]].vld
        & trk[rq[l].e[i]].st = T_WAIT & trk[rq[l].e[i]].line = l)
  endforall endforall;

invariant "a pinned way is never a victim owner's line"
  forall s : set_t do
    way[s].pend -> (way[s].owner != N_TRK & trk[way[s].owner].vld
                    & trk[way[s].owner].st = T_PENDV)
  endforall;

-- -----------------------------------------------------------------------------
-- Cover points
-- -----------------------------------------------------------------------------

cover "held in lookup" lookup_held();

cover "fast release waits" rel != N_TRK & rel_blocked(rel);

cover "lock passed to a waiter"
  exists t : trk_t do trk[t].st = T_WAIT & trk[t].hold & trk[t].wk_req endexists;

cover "snoop and waiter woken together"
  exists t : trk_t do trk[t].first endexists;

cover "snoop parked on a holder"
  exists t : trk_t do is_snp(t) & trk[t].st = T_PARK & trk[t].on != N_TRK
                      & trk[trk[t].on].hold & trk[trk[t].on].line = trk[t].line
  endexists;

cover "request parked on a victim owner"
  exists t : trk_t do !is_snp(t) & trk[t].st = T_PARK & trk[t].on != N_TRK endexists;

cover "resend pending"
  exists t : trk_t do trk[t].resend endexists;

cover "holder state written by a snoop"
  exists t : trk_t do trk[t].st = T_PENDS endexists;
