-- =============================================================================
-- rw_msg.m
-- Message-level protocol model running the transition table
-- =============================================================================
--
-- make model places the generated table image (model/rw_table.m) ahead of
-- this file, so every bridge transition is read from the image that ships.
-- The agents, the home of socket 0 and the link are the model's own.
--
-- Socket 0 homes both lines and holds one agent. Sockets 1 and 2 reach the
-- lines through their bridges to socket 0, socket 1 with two agents and
-- socket 2 with one. Each link therefore has its home-proxy side in socket 1
-- or 2 and its agent-proxy side in socket 0. Every side has two request
-- trackers and one snoop entry, and the agent-proxy filter has a single way,
-- so the second line always evicts the first. In a second start state the
-- peer of each bridge of socket 0 holds one line dirty, so that each bridge
-- can take the other's read line as its victim.

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

const
  N_AGENT : 4;
  N_LINE  : 2;
  N_VER   : 2;
  N_TRK   : 3;
  SNP_TRK : 2;
  NO_TRK  : 3;
  FAB_Q   : 8;
  LNK_Q   : 2;
  RQ      : 2;
  OPS     : 1;
  STORES  : 1;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------

type
  agent_t  : 0..N_AGENT-1;
  line_t   : scalarset(N_LINE);
  pair_t   : 1..2;
  sock_t   : 0..2;
  trk_t    : 0..N_TRK-1;
  trko_t   : 0..N_TRK;
  rtrk_t   : 0..1;
  ver_t    : 0..N_VER-1;
  fidx_t   : 0..FAB_Q-1;
  fcnt_t   : 0..FAB_Q;
  rqidx_t  : 0..RQ-1;
  rqcnt_t  : 0..RQ;
  lidx_t   : 0..LNK_Q-1;
  lcnt_t   : 0..LNK_Q;
  hn_t     : 0..2;
  cnt_t    : 0..3;
  ops_t    : 0..OPS;
  stores_t : 0..STORES;
  state_t  : 0..15;
  code_t   : 0..63;
  tidx_t   : 0..TBL_DEPTH-1;
  ent_t    : 0..4*N_TRK-1;
  opnum_t  : 0..31;
  word_t   : 0..TBL_WORD_MAX;

  cst_t  : enum { CI, CS, CE, CO, CM };
  fst_t  : enum { FI, FS, FO, FE };
  vc_t   : enum { V_REQ, V_SNP, V_RSP, V_DAT };
  side_t : enum { HS, AS };
  node_t : enum { N_A0, N_A1, N_A2, N_A3, N_HOME, N_HB1, N_HB2, N_AB1, N_AB2,
                  N_CB1, N_CB2, N_NONE };
  op_t   : enum { O_RDS, O_RDU, O_CLU, O_WB, O_EVICT, O_SNPS, O_SNPU, O_SNPFS,
                  O_SNPFU, O_BINV, O_COMPDATA, O_COMP, O_WRGO, O_SNPRSP,
                  O_SNPRSPDATA, O_COMPACK, O_OWNED, O_STALE, O_WRDATA };

  -- Source of an engine event
  kind_t : enum { K_FREQ, K_LREQ, K_FSNP, K_LSNP, K_FRSP, K_LRSP, K_INT };
  src_t  : enum { E_NEW, E_RSP, E_WAKE, E_RESEND };

  fmsg_t : record
    op    : op_t;
    line  : line_t;
    src   : node_t;
    dst   : node_t;
    id    : trk_t;
    cst   : cst_t;
    dirty : boolean;
    fwded : boolean;
    owned : boolean;
    rnode : node_t;
    rid   : trk_t;
    ver   : ver_t;
  end;

  fab_t : record
    cnt : fcnt_t;
    m   : array [fidx_t] of fmsg_t;
  end;

  -- Requests of one agent-proxy side to the home, in the order sent
  rq_t : record
    cnt : rqcnt_t;
    m   : array [rqidx_t] of fmsg_t;
  end;

  -- A link data message names the victim slot of its tracker with vic
  lmsg_t : record
    op   : op_t;
    line : line_t;
    strk : trk_t;
    dtrk : trk_t;
    cst  : cst_t;
    ver  : ver_t;
    nh   : boolean;
    vic  : boolean;
  end;

  -- Link queues of every pair: requests, responses and data toward the
  -- agent proxy (up), snoops, responses and data toward the home proxy (dn)
  lqvc_t : enum { Q_UP_REQ, Q_UP_RSP, Q_UP_DAT, Q_DN_SNP, Q_DN_RSP, Q_DN_DAT };
  lqid_t : 0..11;

  agline_t : record
    cst  : cst_t;
    ver  : ver_t;
    busy : boolean;
    op   : op_t;
    lost : boolean;
  end;

  hreq_t : record
    n  : hn_t;
    op : op_t;
    id : trk_t;
  end;

  home_t : record
    dir   : array [hn_t] of cst_t;
    mem   : ver_t;
    act   : boolean;
    aop   : op_t;
    areq  : hn_t;
    aid   : trk_t;
    pend  : cnt_t;
    fwded : boolean;
    wack  : boolean;
    acked : boolean;
    qcnt  : cnt_t;
    q     : array [hn_t] of hreq_t;
    wbw   : array [hn_t] of boolean;
    wbok  : array [hn_t] of boolean;
  end;

  -- Tracker entry of either side. Fields the entry does not hold are left
  -- undefined, so that they do not split states.
  trk_r : record
    vld    : boolean;
    st     : state_t;
    line   : line_t;
    holder : boolean;
    wait   : boolean;
    late   : boolean;
    park   : boolean;
    run    : boolean;
    pon    : trk_t;
    wake   : boolean;
    resend : boolean;
    arr    : boolean;
    frel   : boolean;
    op     : op_t;
    nh     : boolean;
    owned  : boolean;
    req    : agent_t;
    peer   : trk_t;
    pvic   : boolean;
    cst    : cst_t;
    dty    : boolean;
    sl     : boolean;
    sd     : ver_t;
    vs     : boolean;
    vd     : ver_t;
    vline  : line_t;
  end;

  sfway_t : record
    tag   : line_t;
    st    : fst_t;
    pin   : boolean;
    pend  : boolean;
    owner : rtrk_t;
  end;

  comb_t : record
    act  : boolean;
    pend : cnt_t;
    cst  : cst_t;
    dv   : boolean;
    ver  : ver_t;
  end;

  -- One event at the engine
  ev_r : record
    kind  : kind_t;
    code  : code_t;
    op    : op_t;
    cst   : cst_t;
    dty   : boolean;
    req   : agent_t;
    peer  : trk_t;
    pvic  : boolean;
    nh    : boolean;
    owned : boolean;
  end;

  -- Decoded table entry
  tmsg_r : record
    dst : 0..15;
    op  : opnum_t;
    st  : 0..7;
    vnt : 0..3;
  end;

  row_r : record
    vld     : boolean;
    nxt     : state_t;
    nxt_vic : state_t;
    m       : array [0..1] of tmsg_r;
    sf_op   : 0..15;
    sf_pin  : boolean;
    t_alloc : boolean;
    t_free  : boolean;
    t_wait  : boolean;
    t_park  : boolean;
    t_hold  : boolean;
    slot_op : 0..3;
    frel    : 0..3;
    resend  : boolean;
    wake    : boolean;
    save    : boolean;
    err     : 0..15;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------

var
  ag     : array [agent_t] of array [line_t] of agline_t;
  ops    : array [agent_t] of ops_t;
  stores : array [line_t] of stores_t;
  latest : array [line_t] of ver_t;
  fab    : array [sock_t] of fab_t;
  home   : array [line_t] of home_t;
  rq     : array [pair_t] of rq_t;
  lq     : array [lqid_t] of array [lidx_t] of lmsg_t;
  ln     : array [lqid_t] of lcnt_t;
  tk     : array [ent_t] of trk_r;
  sf     : array [pair_t] of sfway_t;
  cb     : array [pair_t] of array [trk_t] of comb_t;

-- -----------------------------------------------------------------------------
-- Names and places
-- -----------------------------------------------------------------------------

function sock_of(a : agent_t) : sock_t;
begin
  if a = 0 then return 0; elsif a = 3 then return 2; else return 1; end;
end;

function anode(a : agent_t) : node_t;
begin
  switch a
    case 0: return N_A0;
    case 1: return N_A1;
    case 2: return N_A2;
    else return N_A3;
  end;
end;

function hbnode(p : pair_t) : node_t;
begin
  if p = 1 then return N_HB1; else return N_HB2; end;
end;

function abnode(p : pair_t) : node_t;
begin
  if p = 1 then return N_AB1; else return N_AB2; end;
end;

function cbnode(p : pair_t) : node_t;
begin
  if p = 1 then return N_CB1; else return N_CB2; end;
end;

-- Home of the agent's requests: the home itself in socket 0, the bridge
-- elsewhere
function home_of(a : agent_t) : node_t;
begin
  switch sock_of(a)
    case 0: return N_HOME;
    case 1: return N_HB1;
    else return N_HB2;
  end;
end;

-- Directory index at the home
function hn_of(n : node_t) : hn_t;
begin
  switch n
    case N_A0: return 0;
    case N_AB1: return 1;
    else return 2;
  end;
end;

function hn_node(n : hn_t) : node_t;
begin
  switch n
    case 0: return N_A0;
    case 1: return N_AB1;
    else return N_AB2;
  end;
end;

function valid(c : cst_t) : boolean;
begin
  return c != CI;
end;

function dirty(c : cst_t) : boolean;
begin
  return c = CM | c = CO;
end;

function owner(c : cst_t) : boolean;
begin
  return c = CM | c = CO | c = CE;
end;

function fst_of(c : cst_t) : fst_t;
begin
  switch c
    case CI: return FI;
    case CS: return FS;
    case CO: return FO;
    else return FE;
  end;
end;

function shared_form(c : cst_t) : cst_t;
begin
  if c = CE then return CS; end;
  if c = CM then return CO; end;
  return c;
end;

function cmax(a : cst_t; b : cst_t) : cst_t;
begin
  if a = CM | b = CM then return CM;
  elsif a = CO | b = CO then return CO;
  elsif a = CE | b = CE then return CE;
  elsif a = CS | b = CS then return CS;
  else return CI;
  end;
end;

-- -----------------------------------------------------------------------------
-- Fabric channels
-- -----------------------------------------------------------------------------

function fab_room(s : sock_t; n : fcnt_t) : boolean;
begin
  return fab[s].cnt + n <= FAB_Q;
end;

-- Sort keys. The fabric delivers in any order, so a channel is kept sorted
-- to give every set of messages in flight a single state.
function op_ord(op : op_t) : 0..18;
begin
  switch op
    case O_RDS: return 0;
    case O_RDU: return 1;
    case O_CLU: return 2;
    case O_WB: return 3;
    case O_EVICT: return 4;
    case O_SNPS: return 5;
    case O_SNPU: return 6;
    case O_SNPFS: return 7;
    case O_SNPFU: return 8;
    case O_BINV: return 9;
    case O_COMPDATA: return 10;
    case O_COMP: return 11;
    case O_WRGO: return 12;
    case O_SNPRSP: return 13;
    case O_SNPRSPDATA: return 14;
    case O_COMPACK: return 15;
    case O_OWNED: return 16;
    case O_STALE: return 17;
    else return 18;
  end;
end;

function node_ord(n : node_t) : 0..11;
begin
  switch n
    case N_A0: return 0;
    case N_A1: return 1;
    case N_A2: return 2;
    case N_A3: return 3;
    case N_HOME: return 4;
    case N_HB1: return 5;
    case N_HB2: return 6;
    case N_AB1: return 7;
    case N_AB2: return 8;
    case N_CB1: return 9;
    case N_CB2: return 10;
    else return 11;
  end;
end;

function cst_ord(c : cst_t) : 0..4;
begin
  switch c
    case CI: return 0;
    case CS: return 1;
    case CE: return 2;
    case CO: return 3;
    else return 4;
  end;
end;

-- Lines are a scalarset and cannot be ordered, so two messages that differ
-- only in their line keep the order they were sent in
function fmsg_before(x : fmsg_t; y : fmsg_t) : boolean;
begin
  if node_ord(x.dst) != node_ord(y.dst) then
    return node_ord(x.dst) < node_ord(y.dst);
  end;
  if op_ord(x.op) != op_ord(y.op) then
    return op_ord(x.op) < op_ord(y.op);
  end;
  if node_ord(x.src) != node_ord(y.src) then
    return node_ord(x.src) < node_ord(y.src);
  end;
  if x.id != y.id then return x.id < y.id; end;
  if cst_ord(x.cst) != cst_ord(y.cst) then
    return cst_ord(x.cst) < cst_ord(y.cst);
  end;
  if x.ver != y.ver then return x.ver < y.ver; end;
  if x.dirty != y.dirty then return !x.dirty; end;
  if x.fwded != y.fwded then return !x.fwded; end;
  if x.owned != y.owned then return !x.owned; end;
  if node_ord(x.rnode) != node_ord(y.rnode) then
    return node_ord(x.rnode) < node_ord(y.rnode);
  end;
  return x.rid < y.rid;
end;

function fmsg(op : op_t; l : line_t; src : node_t; dst : node_t; id : trk_t;
              c : cst_t; d : boolean; fw : boolean; v : ver_t) : fmsg_t;
var m : fmsg_t;
begin
  m.op := op;
  m.line := l;
  m.src := src;
  m.dst := dst;
  m.id := id;
  m.cst := c;
  m.dirty := d;
  m.fwded := fw;
  m.owned := false;
  m.rnode := N_NONE;
  m.rid := 0;
  m.ver := v;
  return m;
end;

-- Sorted insertion
procedure fput(s : sock_t; m : fmsg_t);
var tmp : fmsg_t;
begin
  assert fab[s].cnt < FAB_Q "fabric queue overflow";
  fab[s].m[fab[s].cnt] := m;
  fab[s].cnt := fab[s].cnt + 1;
  for j := FAB_Q - 1 to 1 by -1 do
    if j < fab[s].cnt then
      if fmsg_before(fab[s].m[j], fab[s].m[j - 1]) then
        tmp := fab[s].m[j - 1];
        fab[s].m[j - 1] := fab[s].m[j];
        fab[s].m[j] := tmp;
      end;
    end;
  end;
end;

procedure fsend(s : sock_t; op : op_t; l : line_t; src : node_t; dst : node_t;
                id : trk_t; c : cst_t; d : boolean; fw : boolean; v : ver_t);
begin
  fput(s, fmsg(op, l, src, dst, id, c, d, fw, v));
end;

-- A bridge's request tracker has at most one request at the home, so the
-- channel of a side holds one per tracker
procedure rq_put(p : pair_t; m : fmsg_t);
begin
  assert rq[p].cnt < RQ "request channel overflow";
  rq[p].m[rq[p].cnt] := m;
  rq[p].cnt := rq[p].cnt + 1;
end;

procedure rq_pop(p : pair_t);
begin
  for j : rqidx_t do
    if j + 1 < rq[p].cnt then
      rq[p].m[j] := rq[p].m[j + 1];
    end;
  end;
  rq[p].cnt := rq[p].cnt - 1;
  undefine rq[p].m[rq[p].cnt];
end;

procedure fdel(s : sock_t; i : fidx_t);
begin
  for j : fidx_t do
    if j >= i & j + 1 < fab[s].cnt then
      fab[s].m[j] := fab[s].m[j + 1];
    end;
  end;
  fab[s].cnt := fab[s].cnt - 1;
  undefine fab[s].m[fab[s].cnt];
end;


-- -----------------------------------------------------------------------------
-- Tracker entries
-- -----------------------------------------------------------------------------

-- The entries of every side are kept in one flat array, because rumur's
-- verifier grows steeply with the nesting depth of state arrays
function en(p : pair_t; s : side_t; t : trk_t) : ent_t;
begin
  if s = HS then
    return (p - 1) * 2 * N_TRK + t;
  else
    return (p - 1) * 2 * N_TRK + N_TRK + t;
  end;
end;

-- -----------------------------------------------------------------------------
-- Data slots
-- -----------------------------------------------------------------------------

procedure slot_write(p : pair_t; s : side_t; t : trk_t; vic : boolean; v : ver_t);
begin
  assert tk[en(p, s, t)].vld "data for a free tracker";
  if vic then
    assert tk[en(p, s, t)].vs "data into a victim slot that is not held";
    tk[en(p, s, t)].vd := v;
  else
    assert tk[en(p, s, t)].sl "data into a slot that is not held";
    tk[en(p, s, t)].sd := v;
  end;
end;

function slot_read(p : pair_t; s : side_t; t : trk_t; vic : boolean) : ver_t;
begin
  if vic then
    assert tk[en(p, s, t)].vs "data read from a victim slot that is not held";
    assert !isundefined(tk[en(p, s, t)].vd) "data read from an unwritten victim slot";
    return tk[en(p, s, t)].vd;
  else
    assert tk[en(p, s, t)].sl "data read from a slot that is not held";
    assert !isundefined(tk[en(p, s, t)].sd) "data read from an unwritten slot";
    return tk[en(p, s, t)].sd;
  end;
end;

procedure slot_free(p : pair_t; s : side_t; t : trk_t);
begin
  tk[en(p, s, t)].sl := false;
  undefine tk[en(p, s, t)].sd;
end;

procedure vslot_free(p : pair_t; s : side_t; t : trk_t);
begin
  tk[en(p, s, t)].vs := false;
  undefine tk[en(p, s, t)].vd;
end;

-- -----------------------------------------------------------------------------
-- Link queues, one per VC and direction, received in commit order
-- -----------------------------------------------------------------------------

-- The queues are kept in one flat array, for the reason given at en()
function qi(p : pair_t; vc : lqvc_t) : lqid_t;
var n : 0..5;
begin
  switch vc
    case Q_UP_REQ: n := 0;
    case Q_UP_RSP: n := 1;
    case Q_UP_DAT: n := 2;
    case Q_DN_SNP: n := 3;
    case Q_DN_RSP: n := 4;
  else
    n := 5;
  end;
  return (p - 1) * 6 + n;
end;

procedure lpush(q : lqid_t; op : op_t; l : line_t; s : trk_t; d : trk_t;
                c : cst_t; v : ver_t; nh : boolean; vic : boolean);
var i : lidx_t;
begin
  assert ln[q] < LNK_Q "link queue overflow";
  i := ln[q];
  lq[q][i].op := op;
  lq[q][i].line := l;
  lq[q][i].strk := s;
  lq[q][i].dtrk := d;
  lq[q][i].cst := c;
  lq[q][i].ver := v;
  lq[q][i].nh := nh;
  lq[q][i].vic := vic;
  ln[q] := ln[q] + 1;
end;

procedure lpop(q : lqid_t);
begin
  for j : lidx_t do
    if j + 1 < ln[q] then
      lq[q][j] := lq[q][j + 1];
    end;
  end;
  ln[q] := ln[q] - 1;
  undefine lq[q][ln[q]];
end;

function lq_room(n : lcnt_t) : boolean;
begin
  return n < LNK_Q;
end;

-- The link has no flight time. A response or data header sets the
-- response-arrived flag of its tracker as it is sent, and link data is
-- written into the named slot at the same time.
procedure dn_send(p : pair_t; vc : vc_t; op : op_t; l : line_t; s : trk_t;
                  d : trk_t; c : cst_t; v : ver_t);
begin
  switch vc
    case V_SNP: lpush(qi(p, Q_DN_SNP), op, l, s, d, c, v, false, false);
    case V_RSP: lpush(qi(p, Q_DN_RSP), op, l, s, d, c, v, false, false);
  else
    lpush(qi(p, Q_DN_DAT), op, l, s, d, c, v, false, false);
  end;
  if vc != V_SNP then
    assert tk[en(p, HS, d)].vld "link answer to a free home-proxy tracker";
    tk[en(p, HS, d)].arr := true;
    if vc = V_DAT then
      slot_write(p, HS, d, false, v);
    end;
  end;
end;

procedure up_send(p : pair_t; vc : vc_t; op : op_t; l : line_t; s : trk_t;
                  d : trk_t; c : cst_t; v : ver_t; nh : boolean; vic : boolean);
begin
  switch vc
    case V_REQ: lpush(qi(p, Q_UP_REQ), op, l, s, d, c, v, nh, false);
    case V_RSP: lpush(qi(p, Q_UP_RSP), op, l, s, d, c, v, nh, false);
  else
    lpush(qi(p, Q_UP_DAT), op, l, s, d, c, v, nh, vic);
  end;
  if vc != V_REQ then
    assert tk[en(p, AS, d)].vld "link answer to a free agent-proxy tracker";
    tk[en(p, AS, d)].arr := true;
    if vc = V_DAT then
      slot_write(p, AS, d, vic, v);
    end;
  end;
end;

-- A header still queued for the tracker keeps its flag set
function hdr_queued(p : pair_t; s : side_t; t : trk_t) : boolean;
begin
  if s = HS then
    return exists i : lidx_t do
      (i < ln[qi(p, Q_DN_RSP)] & lq[qi(p, Q_DN_RSP)][i].dtrk = t)
      | (i < ln[qi(p, Q_DN_DAT)] & lq[qi(p, Q_DN_DAT)][i].dtrk = t)
    end;
  else
    return exists i : lidx_t do
      (i < ln[qi(p, Q_UP_RSP)] & lq[qi(p, Q_UP_RSP)][i].dtrk = t)
      | (i < ln[qi(p, Q_UP_DAT)] & lq[qi(p, Q_UP_DAT)][i].dtrk = t)
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Broadcast snoop of a home proxy, combined by the fabric
-- -----------------------------------------------------------------------------

procedure bcast(p : pair_t; e : trk_t; op : op_t; l : line_t; named : node_t);
var n : cnt_t;
begin
  assert !cb[p][e].act "second broadcast from one entry";
  n := 0;
  for a : agent_t do
    if sock_of(a) = p & anode(a) != named then
      fsend(p, op, l, cbnode(p), anode(a), e, CI, false, false, 0);
      n := n + 1;
    end;
  end;
  cb[p][e].act := true;
  cb[p][e].pend := n;
  cb[p][e].cst := CI;
  cb[p][e].dv := false;
  cb[p][e].ver := 0;
  if n = 0 then
    fsend(p, O_SNPRSP, l, cbnode(p), hbnode(p), e, CI, false, false, 0);
    undefine cb[p][e];
    cb[p][e].act := false;
  end;
end;

-- -----------------------------------------------------------------------------
-- Table entry
-- -----------------------------------------------------------------------------

function field(w : word_t; lsb : 0..63; width : 0..8) : 0..255;
begin
  return (w >> lsb) & ((1 << width) - 1);
end;

function flag(w : word_t; lsb : 0..63) : boolean;
begin
  return field(w, lsb, 1) = 1;
end;

function row_of(index : tidx_t) : row_r;
var w : word_t; r : row_r;
begin
  w := tbl_word(index);
  r.vld := flag(w, TE_VLD_LSB);
  r.nxt := field(w, TE_NXT_LSB, TE_NXT_W);
  r.nxt_vic := field(w, TE_NXT_VIC_LSB, TE_NXT_VIC_W);
  r.m[0].dst := field(w, TE_MSG0_DST_LSB, TE_MSG0_DST_W);
  r.m[0].op := field(w, TE_MSG0_OP_LSB, TE_MSG0_OP_W);
  r.m[0].st := field(w, TE_MSG0_ST_LSB, TE_MSG0_ST_W);
  r.m[0].vnt := field(w, TE_MSG0_VAR_LSB, TE_MSG0_VAR_W);
  r.m[1].dst := field(w, TE_MSG1_DST_LSB, TE_MSG1_DST_W);
  r.m[1].op := field(w, TE_MSG1_OP_LSB, TE_MSG1_OP_W);
  r.m[1].st := field(w, TE_MSG1_ST_LSB, TE_MSG1_ST_W);
  r.m[1].vnt := field(w, TE_MSG1_VAR_LSB, TE_MSG1_VAR_W);
  r.sf_op := field(w, TE_SF_OP_LSB, TE_SF_OP_W);
  r.sf_pin := flag(w, TE_SF_PIN_LSB);
  r.t_alloc := flag(w, TE_T_ALLOC_LSB);
  r.t_free := flag(w, TE_T_FREE_LSB);
  r.t_wait := flag(w, TE_T_WAIT_LSB);
  r.t_park := flag(w, TE_T_PARK_LSB);
  r.t_hold := flag(w, TE_T_HOLD_LSB);
  r.slot_op := field(w, TE_SLOT_OP_LSB, TE_SLOT_OP_W);
  r.frel := field(w, TE_FREL_LSB, TE_FREL_W);
  r.resend := flag(w, TE_RESEND_LSB);
  r.wake := flag(w, TE_WAKE_LSB);
  r.save := flag(w, TE_SAVE_LSB);
  r.err := field(w, TE_ERR_LSB, TE_ERR_W);
  return r;
end;

-- Opcodes of the table as the model's messages
function op_of(n : opnum_t) : op_t;
begin
  switch n
    case OP_RD_SHARED: return O_RDS;
    case OP_RD_UNIQUE: return O_RDU;
    case OP_CLEAN_UNIQUE: return O_CLU;
    case OP_WRITE_BACK: return O_WB;
    case OP_EVICT: return O_EVICT;
    case OP_SNP_SHARED: return O_SNPS;
    case OP_SNP_UNIQUE: return O_SNPU;
    case OP_COMP: return O_COMP;
    case OP_WR_GO: return O_WRGO;
    case OP_SNP_RSP: return O_SNPRSP;
    case OP_COMP_ACK: return O_COMPACK;
    case OP_OWNED_LOCAL: return O_OWNED;
    case OP_STALE: return O_STALE;
    case OP_COMP_DATA: return O_COMPDATA;
    case OP_SNP_RSP_DATA: return O_SNPRSPDATA;
    case OP_WR_DATA: return O_WRDATA;
  else
    error "row sends an opcode that no fault-free flow uses";
  end;
end;

-- -----------------------------------------------------------------------------
-- Event codes
-- -----------------------------------------------------------------------------

function h_code(op : op_t; owned : boolean) : code_t;
begin
  switch op
    case O_RDS: return EV_H_F_RDS;
    case O_RDU: return EV_H_F_RDU;
    case O_CLU: return EV_H_F_CLU;
    case O_WB:
      if owned then return EV_H_F_WB_O; else return EV_H_F_WB_M; end;
    case O_EVICT: return EV_H_F_EVICT;
    case O_SNPS: return EV_H_L_SNPS;
    case O_SNPU: return EV_H_L_SNPU;
    case O_BINV: return EV_H_L_BINV;
    case O_COMPDATA: return EV_H_L_COMPDATA;
    case O_COMP: return EV_H_L_COMP;
    case O_WRGO: return EV_H_L_WRGO;
    case O_OWNED: return EV_H_L_OWNED;
    case O_STALE: return EV_H_L_STALE;
    case O_SNPRSP: return EV_H_F_SNPRSP;
    case O_SNPRSPDATA: return EV_H_F_SNPRSPDATA;
    case O_COMPACK: return EV_H_F_COMPACK;
  else
    error "home proxy: message without an event code";
  end;
end;

-- WrData is split by its state
function h_wrdata_code(c : cst_t; d : boolean) : code_t;
begin
  if !d then
    return EV_H_F_WRDATA_C;
  elsif c = CO then
    return EV_H_F_WRDATA_O;
  else
    return EV_H_F_WRDATA;
  end;
end;

-- Forwarding snoops take the codes of their plain forms
function a_code(op : op_t; nh : boolean) : code_t;
begin
  switch op
    case O_RDS:
      if nh then return EV_A_L_RDS_NH; else return EV_A_L_RDS; end;
    case O_RDU:
      if nh then return EV_A_L_RDU_NH; else return EV_A_L_RDU; end;
    case O_CLU: return EV_A_L_CLU;
    case O_WB: return EV_A_L_WB;
    case O_EVICT: return EV_A_L_EVICT;
    case O_SNPS, O_SNPFS: return EV_A_F_SNPS;
    case O_SNPU, O_SNPFU: return EV_A_F_SNPU;
    case O_COMPDATA: return EV_A_F_COMPDATA;
    case O_COMP: return EV_A_F_COMP;
    case O_WRGO: return EV_A_F_WRGO;
    case O_WRDATA: return EV_A_L_WRDATA;
    case O_SNPRSP: return EV_A_L_SNPRSP;
    case O_SNPRSPDATA: return EV_A_L_SNPRSPDATA;
  else
    error "agent proxy: message without an event code";
  end;
end;

-- Bases that the filter state of the line is added to
function folds(c : code_t) : boolean;
begin
  return c = EV_A_L_RDS | c = EV_A_L_RDU | c = EV_A_L_CLU | c = EV_A_L_WB
         | c = EV_A_L_EVICT | c = EV_A_F_SNPS | c = EV_A_F_SNPU;
end;

function allocates(c : code_t) : boolean;
begin
  return c = EV_A_L_RDS | c = EV_A_L_RDU | c = EV_A_L_CLU | c = EV_A_L_RDS_NH
         | c = EV_A_L_RDU_NH;
end;

function fst_num(f : fst_t) : 0..3;
begin
  switch f
    case FI: return 0;
    case FS: return 1;
    case FO: return 2;
  else
    return 3;
  end;
end;

function snoop_kind(k : kind_t) : boolean;
begin
  return k = K_FSNP | k = K_LSNP;
end;

-- Link destinations and fabric requesters come from the event for these
function carries_ids(k : kind_t) : boolean;
begin
  return k = K_FREQ | k = K_LREQ | k = K_FSNP | k = K_LSNP;
end;

function ev_blank(k : kind_t) : ev_r;
var e : ev_r;
begin
  undefine e;
  e.kind := k;
  e.cst := CI;
  e.dty := false;
  e.pvic := false;
  e.nh := false;
  e.owned := false;
  return e;
end;

-- Replay of the request or snoop stored in an entry
function ev_stored(p : pair_t; s : side_t; t : trk_t) : ev_r;
var e : ev_r;
begin
  if s = HS then
    if t = SNP_TRK then e := ev_blank(K_LSNP); else e := ev_blank(K_FREQ); end;
  else
    if t = SNP_TRK then e := ev_blank(K_FSNP); else e := ev_blank(K_LREQ); end;
  end;
  e.op := tk[en(p, s, t)].op;
  e.nh := tk[en(p, s, t)].nh;
  e.owned := tk[en(p, s, t)].owned;
  e.pvic := tk[en(p, s, t)].pvic;
  if !isundefined(tk[en(p, s, t)].req) then e.req := tk[en(p, s, t)].req; end;
  if !isundefined(tk[en(p, s, t)].peer) then e.peer := tk[en(p, s, t)].peer; end;
  if s = HS then
    e.code := h_code(e.op, e.owned);
  else
    e.code := a_code(e.op, e.nh);
  end;
  return e;
end;

-- -----------------------------------------------------------------------------
-- Filter
-- -----------------------------------------------------------------------------

-- The tag of an invalid, unpinned way is left undefined, so it does not
-- split states
function sf_tag_is(p : pair_t; l : line_t) : boolean;
begin
  return !isundefined(sf[p].tag) & sf[p].tag = l;
end;

function sf_hit(p : pair_t; l : line_t) : boolean;
begin
  return sf_tag_is(p, l) & !sf[p].pend;
end;

function sf_pending(p : pair_t; l : line_t) : boolean;
begin
  return sf_tag_is(p, l) & sf[p].pend;
end;

-- A pending victim way keeps its state until the victim is finished
function a_fst(p : pair_t; l : line_t) : fst_t;
begin
  if sf_tag_is(p, l) then return sf[p].st; else return FI; end;
end;

procedure sf_write(p : pair_t; l : line_t; f : fst_t; pin : boolean);
begin
  sf[p].tag := l;
  sf[p].st := f;
  sf[p].pin := pin;
  sf[p].pend := false;
  undefine sf[p].owner;
  if f = FI & !pin then
    undefine sf[p].tag;
  end;
end;

-- SF_SET_*: the line's way, or the pending way of the tracker's victim
procedure sf_set(p : pair_t; t : trk_t; f : fst_t; pin : boolean);
var l : line_t;
begin
  l := tk[en(p, AS, t)].line;
  assert sf_hit(p, l) | (sf[p].pend & t = sf[p].owner)
    "filter write for a line that holds no way";
  if sf[p].pend then
    undefine tk[en(p, AS, t)].vline;
  end;
  sf_write(p, l, f, pin);
end;

-- SF_ALLOC. Returns true when a victim was taken, whose back-invalidation
-- the hardware sends on the link snoop VC with the tracker's victim slot.
function sf_alloc(p : pair_t; t : trk_t) : boolean;
var l : line_t;
begin
  l := tk[en(p, AS, t)].line;
  if sf_hit(p, l) then
    sf[p].pin := true;
    return false;
  end;
  assert !sf_pending(p, l) "allocation of a pending line";
  assert !sf[p].pin "allocation into a pinned way";
  if isundefined(sf[p].tag) | sf[p].st = FI then
    sf_write(p, l, FI, true);
    return false;
  end;
  assert t != SNP_TRK & tk[en(p, AS, t)].vs "victim taken without a victim slot";
  tk[en(p, AS, t)].vline := sf[p].tag;
  sf[p].pend := true;
  sf[p].pin := true;
  sf[p].owner := t;
  dn_send(p, V_SNP, O_BINV, sf[p].tag, t, 0, CI, 0);
  return true;
end;

-- -----------------------------------------------------------------------------
-- Trackers and the line lock
-- -----------------------------------------------------------------------------

function holder_of(p : pair_t; s : side_t; l : line_t; self : trk_t) : trko_t;
begin
  for t : trk_t do
    if tk[en(p, s, t)].vld & t != self then
      if tk[en(p, s, t)].holder & tk[en(p, s, t)].line = l then
        return t;
      end;
    end;
  end;
  return NO_TRK;
end;

function free_trk(p : pair_t; s : side_t; snoop : boolean) : trko_t;
begin
  if snoop then
    if tk[en(p, s, SNP_TRK)].vld then return NO_TRK; else return SNP_TRK; end;
  end;
  for t : rtrk_t do
    if !tk[en(p, s, t)].vld then return t; end;
  end;
  return NO_TRK;
end;

-- Preallocated entry of a new event, holding its message and a fresh slot
procedure trk_new(p : pair_t; s : side_t; t : trk_t; l : line_t; e : ev_r);
begin
  undefine tk[en(p, s, t)];
  tk[en(p, s, t)].vld := true;
  tk[en(p, s, t)].st := 0;
  tk[en(p, s, t)].line := l;
  tk[en(p, s, t)].holder := false;
  tk[en(p, s, t)].wait := false;
  tk[en(p, s, t)].late := false;
  tk[en(p, s, t)].park := false;
  tk[en(p, s, t)].wake := false;
  tk[en(p, s, t)].resend := false;
  tk[en(p, s, t)].arr := false;
  tk[en(p, s, t)].frel := false;
  tk[en(p, s, t)].op := e.op;
  tk[en(p, s, t)].nh := e.nh;
  tk[en(p, s, t)].owned := e.owned;
  tk[en(p, s, t)].pvic := e.pvic;
  if !isundefined(e.req) then tk[en(p, s, t)].req := e.req; end;
  if !isundefined(e.peer) then tk[en(p, s, t)].peer := e.peer; end;
  tk[en(p, s, t)].sl := true;
  tk[en(p, s, t)].vs := s = AS & t != SNP_TRK;
end;

procedure wake_parked(p : pair_t; s : side_t; t : trk_t);
begin
  for u : trk_t do
    if tk[en(p, s, u)].vld then
      if tk[en(p, s, u)].park & tk[en(p, s, u)].pon = t then
        tk[en(p, s, u)].wake := true;
      end;
    end;
  end;
end;

-- Release of t. Everything parked on t is woken. The line lock passes to a
-- snoop parked on t if there is one, otherwise to the oldest waiter.
procedure release(p : pair_t; s : side_t; t : trk_t);
var l : line_t; passed : boolean;
begin
  assert !tk[en(p, s, t)].wait "release of a waiting entry";
  assert !tk[en(p, s, t)].sl "tracker freed while it holds its slot";
  l := tk[en(p, s, t)].line;
  wake_parked(p, s, t);
  passed := false;
  if tk[en(p, s, t)].holder then
    for u : trk_t do
      if tk[en(p, s, u)].vld & u != t & !passed then
        if tk[en(p, s, u)].park & tk[en(p, s, u)].pon = t
           & tk[en(p, s, u)].line = l then
          tk[en(p, s, u)].holder := true;
          passed := true;
        end;
      end;
    end;
    for u : trk_t do
      if tk[en(p, s, u)].vld & u != t & !passed then
        if tk[en(p, s, u)].wait & !tk[en(p, s, u)].late & tk[en(p, s, u)].line = l then
          tk[en(p, s, u)].wait := false;
          tk[en(p, s, u)].holder := true;
          tk[en(p, s, u)].wake := true;
          passed := true;
        end;
      end;
    end;
    for u : trk_t do
      if tk[en(p, s, u)].vld & u != t then
        if tk[en(p, s, u)].wait & tk[en(p, s, u)].line = l then
          tk[en(p, s, u)].late := false;
        end;
      end;
    end;
  end;
  undefine tk[en(p, s, t)];
  tk[en(p, s, t)].vld := false;
end;

-- Entry of a new event that no row or hardware case keeps
procedure trk_return(p : pair_t; s : side_t; t : trk_t);
begin
  undefine tk[en(p, s, t)];
  tk[en(p, s, t)].vld := false;
end;

procedure enqueue(p : pair_t; s : side_t; t : trk_t);
var l : line_t;
begin
  l := tk[en(p, s, t)].line;
  assert t != SNP_TRK "a snoop entry waits for the line";
  tk[en(p, s, t)].wait := true;
  tk[en(p, s, t)].late := exists u : trk_t do
    u != t & tk[en(p, s, u)].vld & tk[en(p, s, u)].wait & tk[en(p, s, u)].line = l
  end;
end;

procedure park_on(p : pair_t; s : side_t; t : trk_t; on : trk_t);
begin
  tk[en(p, s, t)].park := true;
  tk[en(p, s, t)].run := false;
  tk[en(p, s, t)].pon := on;
end;

-- Select takes the wake of t, which ends the parks that waited for it
procedure wake_taken(p : pair_t; s : side_t; t : trk_t);
begin
  tk[en(p, s, t)].wake := false;
  for u : trk_t do
    if tk[en(p, s, u)].vld then
      if tk[en(p, s, u)].park & tk[en(p, s, u)].run & tk[en(p, s, u)].pon = t then
        tk[en(p, s, u)].wake := true;
      end;
    end;
  end;
  if tk[en(p, s, t)].park then
    tk[en(p, s, t)].park := false;
    undefine tk[en(p, s, t)].run;
    undefine tk[en(p, s, t)].pon;
  end;
end;

-- -----------------------------------------------------------------------------
-- Message builder
-- -----------------------------------------------------------------------------

function home_room(p : pair_t) : boolean;
begin
  return fab_room(p, 3) & lq_room(ln[qi(p, Q_UP_REQ)]) & lq_room(ln[qi(p, Q_UP_RSP)])
         & lq_room(ln[qi(p, Q_UP_DAT)]);
end;

function agent_room(p : pair_t) : boolean;
begin
  return fab_room(0, 3) & lq_room(ln[qi(p, Q_DN_SNP)]) & lq_room(ln[qi(p, Q_DN_RSP)])
         & lq_room(ln[qi(p, Q_DN_DAT)]);
end;

function room(p : pair_t; s : side_t) : boolean;
begin
  if s = HS then return home_room(p); else return agent_room(p); end;
end;

function msg_cst(k : tmsg_r; e : ev_r; p : pair_t; s : side_t; w : trk_t) : cst_t;
begin
  switch k.st
    case MST_EVT: return e.cst;
    case MST_I: return CI;
    case MST_S: return CS;
    case MST_E: return CE;
    case MST_O: return CO;
    case MST_M: return CM;
    case MST_TRK:
      assert !isundefined(tk[en(p, s, w)].cst)
        "message state from an entry that saved none";
      return tk[en(p, s, w)].cst;
  else
    error "poisoned message";
  end;
end;

-- Data is dirty when its source says so, when its state is M or O, and
-- always for snoop data and for WrData that is not stale (state I)
function msg_dirty(k : tmsg_r; e : ev_r; p : pair_t; s : side_t; w : trk_t;
                   c : cst_t) : boolean;
var d : boolean;
begin
  d := c = CM | c = CO | k.op = OP_SNP_RSP_DATA | (k.op = OP_WR_DATA & c != CI);
  if k.st = MST_EVT then d := d | e.dty; end;
  if k.st = MST_TRK then d := d | tk[en(p, s, w)].dty; end;
  return d;
end;

-- One message of a row. w is the entry the message is built from (the
-- holder under t_hold), dpeer and dvic its link destination, and req its
-- fabric requester.
procedure send_home(p : pair_t; w : trk_t; e : ev_r; k : tmsg_r; dpeer : trko_t;
                    dvic : boolean; req : 0..N_AGENT);
var op : op_t; l : line_t; c : cst_t; d : boolean; v : ver_t;
begin
  op := op_of(k.op);
  l := tk[en(p, HS, w)].line;
  switch k.dst
    case OQ_FAB_SNP:
      if k.vnt = 1 then
        assert req != N_AGENT "snoop names a requester the entry does not hold";
        bcast(p, w, op, l, anode(req));
      else
        bcast(p, w, op, l, N_NONE);
      end;
    case OQ_FAB_RSP:
      assert (k.vnt = 0 | k.vnt = 3) & req != N_AGENT
        "home proxy: response without a requester";
      c := msg_cst(k, e, p, HS, w);
      fsend(p, op, l, hbnode(p), anode(req), w, c, false, false, 0);
    case OQ_FAB_DAT:
      assert k.vnt = 0 & req != N_AGENT "home proxy: data without a requester";
      c := msg_cst(k, e, p, HS, w);
      d := msg_dirty(k, e, p, HS, w, c);
      v := slot_read(p, HS, w, false);
      fsend(p, op, l, hbnode(p), anode(req), w, c, d, false, v);
    case OQ_LNK_REQ:
      up_send(p, V_REQ, op, l, w, 0, CI, 0, k.vnt = 1, false);
    case OQ_LNK_RSP:
      assert dpeer != NO_TRK "link response without a destination";
      c := msg_cst(k, e, p, HS, w);
      up_send(p, V_RSP, op, l, w, dpeer, c, 0, false, false);
    case OQ_LNK_DAT:
      assert dpeer != NO_TRK "link data without a destination";
      c := msg_cst(k, e, p, HS, w);
      v := slot_read(p, HS, w, false);
      up_send(p, V_DAT, op, l, w, dpeer, c, v, false, dvic);
  else
    error "home proxy: row sends to a queue of the other side";
  end;
end;

procedure send_agent(p : pair_t; w : trk_t; e : ev_r; k : tmsg_r; dpeer : trko_t);
var op : op_t; l : line_t; c : cst_t; d : boolean; v : ver_t; m : fmsg_t;
begin
  op := op_of(k.op);
  l := tk[en(p, AS, w)].line;
  switch k.dst
    case OQ_FAB_REQ:
      if k.vnt = 1 then
        assert !isundefined(tk[en(p, AS, w)].vline) "victim request without a victim";
        m := fmsg(op, tk[en(p, AS, w)].vline, abnode(p), N_HOME, w, CI, false,
                  false, 0);
      else
        m := fmsg(op, l, abnode(p), N_HOME, w, CI, false, false, 0);
      end;
      m.owned := op = O_WB & k.st = MST_O;
      rq_put(p, m);
    case OQ_FAB_RSP:
      assert k.vnt = 1 | k.vnt = 2 | w = SNP_TRK
        "agent proxy: fabric response to the link";
      c := msg_cst(k, e, p, AS, w);
      fsend(0, op, l, abnode(p), N_HOME, w, c, false, false, 0);
    case OQ_FAB_DAT:
      assert k.vnt != 2 "data forwarded by the bridge";
      c := msg_cst(k, e, p, AS, w);
      d := msg_dirty(k, e, p, AS, w, c);
      if k.vnt = 3 & op = O_WRDATA & c = CI then
        -- A snoop took the victim data and freed the slot, so stale WrData
        -- carries none
        assert !isundefined(tk[en(p, AS, w)].vline) "victim data without a victim";
        fsend(0, op, tk[en(p, AS, w)].vline, abnode(p), N_HOME, w, c, d, false, 0);
      elsif k.vnt = 3 then
        assert !isundefined(tk[en(p, AS, w)].vline) "victim data without a victim";
        fsend(0, op, tk[en(p, AS, w)].vline, abnode(p), N_HOME, w, c, d, false,
              slot_read(p, AS, w, true));
      else
        fsend(0, op, l, abnode(p), N_HOME, w, c, d, false, slot_read(p, AS, w, false));
      end;
    case OQ_LNK_SNP:
      dn_send(p, V_SNP, op, l, w, 0, CI, 0);
    case OQ_LNK_RSP:
      assert dpeer != NO_TRK "link response without a destination";
      c := msg_cst(k, e, p, AS, w);
      dn_send(p, V_RSP, op, l, w, dpeer, c, 0);
    case OQ_LNK_DAT:
      assert dpeer != NO_TRK "link data without a destination";
      c := msg_cst(k, e, p, AS, w);
      assert op != O_COMPDATA | c != CI "grant of a saved ErrRsp in a fault-free run";
      if k.vnt = 2 then c := shared_form(c); end;
      v := slot_read(p, AS, w, false);
      dn_send(p, V_DAT, op, l, w, dpeer, c, v);
  else
    error "agent proxy: row sends to a queue of the other side";
  end;
end;

-- -----------------------------------------------------------------------------
-- Row execution
-- -----------------------------------------------------------------------------

-- Stores what the event's source carries into an existing entry
procedure save(p : pair_t; s : side_t; w : trk_t; e : ev_r);
begin
  switch e.kind
    case K_FRSP, K_LRSP:
      tk[en(p, s, w)].cst := e.cst;
      tk[en(p, s, w)].dty := e.dty;
      if e.kind = K_LRSP then
        tk[en(p, s, w)].peer := e.peer;
        tk[en(p, s, w)].pvic := false;
      end;
    case K_LSNP, K_LREQ:
      tk[en(p, s, w)].peer := e.peer;
      tk[en(p, s, w)].pvic := e.pvic;
    case K_FREQ:
      tk[en(p, s, w)].req := e.req;
  else
  end;
end;

-- Executes a valid row for the event of entry t. h is the line's holder
-- other than t (NO_TRK for none).
procedure run_row(p : pair_t; s : side_t; t : trk_t; h : trko_t; e : ev_r;
                  src : src_t; r : row_r);
var w : trk_t; vic : boolean; keep : boolean; nxt : state_t; dpeer : trko_t;
    dvic : boolean; req : 0..N_AGENT; free_sl : boolean; free_vs : boolean;
    replay : boolean; saved_err : boolean; vline : line_t;
begin
  assert r.err = 0 "row logs an error in a fault-free run";

  -- Entry the row acts on
  w := t;
  if r.t_hold then
    assert h != NO_TRK "t_hold without a holder";
    w := h;
  end;

  -- Destinations
  dpeer := NO_TRK;
  dvic := false;
  req := N_AGENT;
  -- A local snoop under t_hold sends its link messages for the holder
  if (carries_ids(e.kind) | (e.kind = K_LRSP & e.op = O_WRGO))
     & !(r.t_hold & s = AS) then
    if !isundefined(e.peer) then dpeer := e.peer; end;
    dvic := e.pvic;
  else
    if !isundefined(tk[en(p, s, w)].peer) then dpeer := tk[en(p, s, w)].peer; end;
    if !isundefined(tk[en(p, s, w)].pvic) then dvic := tk[en(p, s, w)].pvic; end;
  end;
  if e.kind = K_FREQ then
    req := e.req;
  elsif !isundefined(tk[en(p, s, w)].req) then
    req := tk[en(p, s, w)].req;
  end;

  -- A grant of a saved home ErrRsp (state I) sends no CompAck, explicit or
  -- implicit, and every other message of its row (convention 24)
  saved_err := false;
  for k : 0..1 do
    if s = AS & r.m[k].dst = OQ_LNK_DAT & r.m[k].op = OP_COMP_DATA
       & r.m[k].st = MST_TRK then
      if !isundefined(tk[en(p, s, w)].cst) then
        saved_err := saved_err | tk[en(p, s, w)].cst = CI;
      end;
    end;
  end;

  -- Messages
  for k : 0..1 do
    if r.m[k].dst != OQ_NONE
       & !(saved_err & r.m[k].dst = OQ_FAB_RSP & r.m[k].op = OP_COMP_ACK) then
      if s = HS then
        send_home(p, w, e, r.m[k], dpeer, dvic, req);
      else
        send_agent(p, w, e, r.m[k], dpeer);
      end;
    end;
  end;

  -- FREL_ACK_TX sends the CompAck of the holder's read once the link data
  -- is out, which in the model is this commit. The tracker stays.
  if r.frel = FREL_ACK_TX & !saved_err then
    assert s = AS & w != SNP_TRK "CompAck on transmission from a non-request entry";
    fsend(0, O_COMPACK, tk[en(p, s, w)].line, abnode(p), N_HOME, w, CI, false,
          false, 0);
  end;

  -- Filter
  vic := false;
  if r.sf_op != SF_NONE then
    assert s = AS "filter operation on the home-proxy side";
    switch r.sf_op
      case SF_ALLOC: vic := sf_alloc(p, t);
      case SF_SET_I: sf_set(p, t, FI, r.sf_pin);
      case SF_SET_S: sf_set(p, t, FS, r.sf_pin);
      case SF_SET_O: sf_set(p, t, FO, r.sf_pin);
      case SF_SET_E: sf_set(p, t, FE, r.sf_pin);
      case SF_SET_EV:
        if (r.m[0].dst = OQ_LNK_DAT & r.m[0].vnt = 2) |
           (r.m[1].dst = OQ_LNK_DAT & r.m[1].vnt = 2) then
          sf_set(p, t, fst_of(shared_form(e.cst)), r.sf_pin);
        else
          sf_set(p, t, fst_of(e.cst), r.sf_pin);
        end;
      -- Under t_hold the holder's line is written at its own pending way,
      -- which the snoop of its victim hit
      case SF_SET_TRK:
        assert (src != E_NEW | r.t_hold) & w != SNP_TRK
               & !isundefined(tk[en(p, AS, w)].cst)
          "filter set from a tracker without a saved grant";
        if r.t_hold then
          vline := tk[en(p, AS, w)].vline;
        end;
        if (r.m[0].dst = OQ_LNK_DAT & r.m[0].vnt = 2) |
           (r.m[1].dst = OQ_LNK_DAT & r.m[1].vnt = 2) then
          sf_set(p, w, fst_of(shared_form(tk[en(p, AS, w)].cst)), r.sf_pin);
        else
          sf_set(p, w, fst_of(tk[en(p, AS, w)].cst), r.sf_pin);
        end;
        -- The holder's stale WrData still names the victim line at the home
        if r.t_hold then
          tk[en(p, AS, w)].vline := vline;
        end;
      case SF_VICDONE:
        assert sf[p].pend & sf[p].owner = t "victim finished without a pending way";
        sf_write(p, tk[en(p, AS, t)].line, FI, true);
        undefine tk[en(p, AS, t)].vline;
        wake_parked(p, s, t);
    end;
  end;

  -- Save into an existing entry; a kept new event already holds its message
  if r.save & (src != E_NEW | r.t_hold) then
    save(p, s, w, e);
  end;

  -- Slots, freed after the reads of this row
  replay := src = E_WAKE | (src = E_RESEND & carries_ids(e.kind));
  free_sl := r.slot_op = SLOT_FREE;
  free_vs := r.slot_op = SLOT_VFREE;
  for k : 0..1 do
    if r.m[k].dst = OQ_LNK_DAT & r.m[k].vnt = 0 then free_sl := true; end;
  end;
  keep := true;
  if src = E_NEW then
    keep := (r.t_alloc | r.t_wait | r.t_park) & !r.t_free;
    if keep then
      if r.slot_op != SLOT_KEEP & !r.t_wait & !r.t_park then
        slot_free(p, s, t);
      end;
      if tk[en(p, s, t)].vs & !vic & !r.t_wait & !r.t_park then
        vslot_free(p, s, t);
      end;
    end;
  elsif replay then
    -- A replay that the row does not keep returns its own slots
    if (r.slot_op = SLOT_NONE | (r.t_hold & r.slot_op = SLOT_VFREE)) & !r.t_wait & !r.t_park &
       tk[en(p, s, t)].sl then
      if w = t then free_sl := true; else slot_free(p, s, t); end;
    end;
    if !vic & !r.t_wait & !r.t_park & tk[en(p, s, t)].vs then
      vslot_free(p, s, t);
    end;
  end;
  if free_sl then
    assert tk[en(p, s, w)].sl "row frees a slot that is not held";
    slot_free(p, s, w);
  end;
  if free_vs | r.frel = FREL_ON_ACK | r.frel = FREL_ON_TX then
    vslot_free(p, s, w);
  end;

  -- Next state
  if vic then nxt := r.nxt_vic; else nxt := r.nxt; end;
  if r.t_hold then
    tk[en(p, s, h)].st := nxt;
  elsif keep & !r.t_free then
    tk[en(p, s, t)].st := nxt;
  end;

  -- Tracker actions
  if src = E_NEW & !keep then
    tk[en(p, s, t)].sl := false;
    trk_return(p, s, t);
  else
    if r.t_alloc & h = NO_TRK & !tk[en(p, s, t)].holder then
      tk[en(p, s, t)].holder := true;
    end;
    if r.t_wait then
      assert h != NO_TRK "t_wait without a holder";
      enqueue(p, s, t);
    end;
    if r.t_park then
      assert h != NO_TRK "t_park without a holder";
      park_on(p, s, t, h);
    end;
    if r.t_free then
      if !r.t_hold then
        assert !tk[en(p, s, t)].sl "tracker freed while it holds its slot";
      end;
      vslot_free(p, s, t);
      release(p, s, t);
    end;
  end;

  -- Row flags and fast release, on the entry written
  if tk[en(p, s, w)].vld then
    if r.resend then tk[en(p, s, w)].resend := true; end;
    if r.wake then wake_parked(p, s, w); end;
    switch r.frel
      case FREL_ON_ACK:
        tk[en(p, s, w)].frel := true;
      case FREL_ON_TX:
        release(p, s, w);
    else
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Engine
-- -----------------------------------------------------------------------------

-- A replayed request that the hardware would only put back again
function put_back(p : pair_t; s : side_t; t : trk_t) : boolean;
var l : line_t;
begin
  if s = HS | t = SNP_TRK | tk[en(p, s, t)].st != 0 then return false; end;
  l := tk[en(p, s, t)].line;
  return (allocates(a_code(tk[en(p, s, t)].op, tk[en(p, s, t)].nh)) & !sf_tag_is(p, l)
          & sf[p].pin)
         | (sf_hit(p, l) & sf[p].pin);
end;

-- One event of entry t: hardware cases, then the row at the table index
procedure engine(p : pair_t; s : side_t; t : trk_t; e : ev_r; src : src_t);
var l : line_t; h : trko_t; key : state_t; code : code_t; snoop : boolean;
    index : tidx_t; r : row_r;
begin
  l := tk[en(p, s, t)].line;
  h := holder_of(p, s, l, t);
  snoop := snoop_kind(e.kind);

  -- A snoop of a back-invalidation victim takes the way's owner as holder
  if carries_ids(e.kind) & snoop & s = AS & sf_pending(p, l) then
    h := sf[p].owner;
  end;

  -- Hardware cases, for a request or snoop
  if carries_ids(e.kind) then
    if src = E_NEW & !snoop & h != NO_TRK then
      if tk[en(p, s, h)].st = 0 | tk[en(p, s, h)].wake then
        enqueue(p, s, t);
        return;
      end;
    end;
    if snoop & h != NO_TRK then
      if tk[en(p, s, h)].wake then
        park_on(p, s, t, h);
        tk[en(p, s, t)].run := true;
        return;
      end;
      if tk[en(p, s, h)].arr then
        park_on(p, s, t, h);
        return;
      end;
    end;
    if s = AS & !snoop & sf_pending(p, l) & (src != E_NEW | h = NO_TRK) then
      park_on(p, s, t, sf[p].owner);
      if h = NO_TRK then tk[en(p, s, t)].holder := true; end;
      return;
    end;
    -- No unpinned way, or the line's way pinned by a snoop that does not
    -- hold the lock. That snoop's answer clears the one pin bit, so the
    -- request waits for it as for a free way.
    if s = AS & !snoop & (src != E_NEW | h = NO_TRK)
       & ((allocates(e.code) & !sf_hit(p, l) & sf[p].pin)
          | (sf_hit(p, l) & sf[p].pin)) then
      tk[en(p, s, t)].resend := true;
      if h = NO_TRK then tk[en(p, s, t)].holder := true; end;
      return;
    end;
  end;

  -- Table index
  if src = E_NEW | (src = E_WAKE & snoop) then
    if h != NO_TRK then key := tk[en(p, s, h)].st; else key := 0; end;
  else
    key := tk[en(p, s, t)].st;
  end;
  code := e.code;
  if s = AS & folds(code) then
    code := code + fst_num(a_fst(p, l));
  end;
  index := key * 64 + code;
  r := row_of(index);
  tbl_visit(index, r.vld);
  run_row(p, s, t, h, e, src, r);
end;

-- -----------------------------------------------------------------------------
-- Home node of socket 0
-- -----------------------------------------------------------------------------

procedure home_send(l : line_t; op : op_t; n : hn_t; id : trk_t; c : cst_t;
                    v : ver_t);
begin
  fsend(0, op, l, N_HOME, hn_node(n), id, c, false, false, v);
end;

procedure home_done(l : line_t);
begin
  home[l].act := false;
  undefine home[l].aop;
  undefine home[l].areq;
  undefine home[l].aid;
  undefine home[l].pend;
  undefine home[l].fwded;
  undefine home[l].wack;
  undefine home[l].acked;
end;

procedure home_grant(l : line_t);
var others : boolean; r : hn_t;
begin
  r := home[l].areq;
  others := false;
  for n : hn_t do
    if n != r & valid(home[l].dir[n]) then
      others := true;
    end;
  end;
  switch home[l].aop
    case O_RDS:
      if !home[l].fwded then
        if others then
          home_send(l, O_COMPDATA, r, home[l].aid, CS, home[l].mem);
          home[l].dir[r] := CS;
        else
          home_send(l, O_COMPDATA, r, home[l].aid, CE, home[l].mem);
          home[l].dir[r] := CE;
        end;
      else
        home[l].dir[r] := CS;
      end;
    case O_RDU:
      if !home[l].fwded then
        home_send(l, O_COMPDATA, r, home[l].aid, CE, home[l].mem);
      end;
      home[l].dir[r] := CM;
  else
    home_send(l, O_COMP, r, home[l].aid, CE, 0);
    home[l].dir[r] := CM;
  end;
  home[l].wack := true;
end;

procedure home_snoop(l : line_t; n : hn_t; op : op_t);
var m : fmsg_t;
begin
  m := fmsg(op, l, N_HOME, hn_node(n), 0, CI, false, false, 0);
  m.rnode := hn_node(home[l].areq);
  m.rid := home[l].aid;
  fput(0, m);
end;

-- Requests of a line are served one at a time in the order they arrive
procedure home_queue(m : fmsg_t);
var l : line_t;
begin
  l := m.line;
  assert home[l].qcnt < 3 "home: request queue overflow";
  home[l].q[home[l].qcnt].n := hn_of(m.src);
  home[l].q[home[l].qcnt].op := m.op;
  home[l].q[home[l].qcnt].id := m.id;
  home[l].qcnt := home[l].qcnt + 1;
end;

procedure home_begin(l : line_t);
var r : hn_t; own : hn_t; has_own : boolean; n : cnt_t;
begin
  r := home[l].q[0].n;
  home[l].aop := home[l].q[0].op;
  home[l].aid := home[l].q[0].id;
  home[l].areq := r;
  for j : hn_t do
    if j + 1 < home[l].qcnt then
      home[l].q[j] := home[l].q[j + 1];
    end;
  end;
  home[l].qcnt := home[l].qcnt - 1;
  undefine home[l].q[home[l].qcnt];
  home[l].act := true;
  home[l].fwded := false;
  home[l].wack := false;
  home[l].acked := false;
  -- A WriteBack is served in its turn and judged by the writer's recorded
  -- state
  if home[l].aop = O_WB then
    home_send(l, O_WRGO, r, home[l].aid, CI, 0);
    home[l].wbw[r] := true;
    home[l].wbok[r] := owner(home[l].dir[r]);
    home[l].pend := 0;
    home[l].wack := true;
    return;
  end;
  if home[l].aop = O_CLU & !valid(home[l].dir[r]) then
    home[l].aop := O_RDU;
  end;
  has_own := false;
  own := 0;
  for j : hn_t do
    if j != r & owner(home[l].dir[j]) then
      has_own := true;
      own := j;
    end;
  end;
  n := 0;
  switch home[l].aop
    case O_RDS:
      if has_own then
        home_snoop(l, own, O_SNPFS);
        n := 1;
      end;
  else
    for j : hn_t do
      if j != r & valid(home[l].dir[j]) then
        if has_own & j = own & home[l].aop = O_RDU then
          home_snoop(l, j, O_SNPFU);
        else
          home_snoop(l, j, O_SNPU);
        end;
        n := n + 1;
      end;
    end;
  end;
  home[l].pend := n;
end;

-- -----------------------------------------------------------------------------
-- Caching agents
-- -----------------------------------------------------------------------------

procedure ag_req(a : agent_t; l : line_t; op : op_t; owned : boolean);
var m : fmsg_t;
begin
  m := fmsg(op, l, anode(a), home_of(a), 0, CI, false, false, 0);
  m.owned := owned;
  fput(sock_of(a), m);
  ops[a] := ops[a] - 1;
  ag[a][l].busy := true;
  ag[a][l].op := op;
  ag[a][l].lost := false;
end;

procedure ag_done(a : agent_t; l : line_t);
begin
  ag[a][l].busy := false;
  undefine ag[a][l].op;
  undefine ag[a][l].lost;
end;

-- Snoop answer; a line under writeback still answers from its data
procedure ag_snoop(a : agent_t; m : fmsg_t);
var s : sock_t; l : line_t; c : cst_t; fin : cst_t; fwd : boolean; uniq : boolean;
    rop : op_t; rdirty : boolean; fwded : boolean; v : ver_t;
begin
  s := sock_of(a);
  l := m.line;
  c := ag[a][l].cst;
  if valid(c) then v := ag[a][l].ver; else v := 0; end;
  fwd := m.op = O_SNPFS | m.op = O_SNPFU;
  uniq := m.op = O_SNPU | m.op = O_SNPFU | m.op = O_BINV;
  rop := O_SNPRSP;
  rdirty := false;
  fwded := false;
  if fwd & owner(c) then
    if uniq then
      if dirty(c) then
        fsend(s, O_COMPDATA, l, anode(a), m.rnode, m.rid, CM, false, false, v);
      else
        fsend(s, O_COMPDATA, l, anode(a), m.rnode, m.rid, CE, false, false, v);
      end;
      fin := CI;
    else
      fsend(s, O_COMPDATA, l, anode(a), m.rnode, m.rid, CS, false, false, v);
      if dirty(c) then fin := CO; else fin := CS; end;
    end;
    fwded := true;
  elsif fwd then
    if uniq then fin := CI; else fin := c; end;
  else
    if uniq | !valid(c) then fin := CI; else fin := CS; end;
    if dirty(c) then
      rop := O_SNPRSPDATA;
      rdirty := true;
    end;
  end;
  if ag[a][l].busy & uniq & valid(c) then
    ag[a][l].lost := true;
  end;
  ag[a][l].cst := fin;
  if fin = CI then
    undefine ag[a][l].ver;
  end;
  fsend(s, rop, l, anode(a), m.src, m.id, fin, rdirty, fwded, v);
end;

-- Request budget of each agent
function ops_init(a : agent_t) : ops_t;
begin
  if a = 3 then return 0; else return OPS; end;
end;


-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------

-- Every pair is covered once from each start state. A pair that the run
-- never reaches then keeps the census count instead of failing the run, and
-- make model lists the pairs hit more often than the census.
procedure census();
begin
  cover "census" true;
  for i : tidx_t do
    tbl_visit(i, true);
  end;
end;

procedure start_empty();
begin
  undefine ag;
  for a : agent_t do
    for l : line_t do
      ag[a][l].cst := CI;
      ag[a][l].busy := false;
    end;
  end;
  for l : line_t do
    latest[l] := 0;
  end;
  for a : agent_t do
    ops[a] := ops_init(a);
  end;
  for l : line_t do
    stores[l] := STORES;
  end;
  undefine fab;
  for s : sock_t do
    fab[s].cnt := 0;
  end;
  undefine home;
  for l : line_t do
    for n : hn_t do
      home[l].dir[n] := CI;
      home[l].wbw[n] := false;
      home[l].wbok[n] := false;
    end;
    home[l].mem := 0;
    home[l].act := false;
    home[l].qcnt := 0;
  end;
  undefine rq;
  for p : pair_t do
    rq[p].cnt := 0;
  end;
  undefine lq;
  for q : lqid_t do
    ln[q] := 0;
  end;
  undefine tk;
  undefine cb;
  for e : ent_t do
    tk[e].vld := false;
  end;
  for p : pair_t do
    for t : trk_t do
      cb[p][t].act := false;
    end;
    undefine sf[p];
    sf[p].st := FI;
    sf[p].pin := false;
    sf[p].pend := false;
  end;
end;

-- Agent a holds line l modified after its one store, and the filter of its
-- socket's bridge shows the line exclusive in its only way
procedure start_dirty(a : agent_t; l : line_t);
var p : pair_t;
begin
  p := sock_of(a);
  stores[l] := 0;
  latest[l] := 1;
  ag[a][l].cst := CM;
  ag[a][l].ver := 1;
  home[l].dir[hn_of(abnode(p))] := CM;
  sf[p].tag := l;
  sf[p].st := FE;
end;

startstate "empty"
begin
  census();
  start_empty();
end;

-- Each bridge of socket 0 then reads the line that the other one holds, so
-- each takes the other's line as a dirty victim
startstate "crossed victims"
var placed : boolean;
begin
  census();
  start_empty();
  placed := false;
  for x : line_t do
    for y : line_t do
      if x != y & !placed then
        start_dirty(1, x);
        start_dirty(3, y);
        placed := true;
      end;
    end;
  end;
  for a : agent_t do
    ops[a] := 0;
  end;
  ops[2] := 1;
  ops[3] := 1;
end;

-- -----------------------------------------------------------------------------
-- Rules: caching agents
-- -----------------------------------------------------------------------------

ruleset a : agent_t; l : line_t do

  rule "agent read shared"
    !ag[a][l].busy & ag[a][l].cst = CI & fab_room(sock_of(a), 1) & ops[a] > 0
  ==>
  begin
    ag_req(a, l, O_RDS, false);
  end;

  rule "agent read unique"
    !ag[a][l].busy & ag[a][l].cst = CI & fab_room(sock_of(a), 1) & ops[a] > 0
  ==>
  begin
    ag_req(a, l, O_RDU, false);
  end;

  rule "agent clean unique"
    !ag[a][l].busy & (ag[a][l].cst = CS | ag[a][l].cst = CO) & fab_room(sock_of(a), 1) & ops[a] > 0
  ==>
  begin
    ag_req(a, l, O_CLU, false);
  end;

  rule "agent drop clean line"
    !ag[a][l].busy & (ag[a][l].cst = CS | ag[a][l].cst = CE)
  ==>
  begin
    ag[a][l].cst := CI;
    undefine ag[a][l].ver;
  end;

  rule "agent store"
    !ag[a][l].busy & (ag[a][l].cst = CE | ag[a][l].cst = CM) & stores[l] > 0
  ==>
  begin
    stores[l] := stores[l] - 1;
    latest[l] := (latest[l] + 1) % N_VER;
    ag[a][l].cst := CM;
    ag[a][l].ver := latest[l];
  end;

  rule "agent writeback"
    !ag[a][l].busy & dirty(ag[a][l].cst) & fab_room(sock_of(a), 1) & ops[a] > 0
  ==>
  begin
    ag_req(a, l, O_WB, ag[a][l].cst = CO);
  end;

  rule "agent evict"
    !ag[a][l].busy & ag[a][l].cst = CE & fab_room(sock_of(a), 1) & ops[a] > 0
  ==>
  begin
    ag_req(a, l, O_EVICT, false);
    ag[a][l].cst := CI;
    undefine ag[a][l].ver;
  end;

endruleset;

ruleset s : sock_t; i : fidx_t do
  rule "agent message"
    i < fab[s].cnt & fab_room(s, 2)
    & (fab[s].m[i].dst = N_A0 | fab[s].m[i].dst = N_A1
       | fab[s].m[i].dst = N_A2 | fab[s].m[i].dst = N_A3)
  ==>
  var m : fmsg_t; a : agent_t; l : line_t; v : ver_t;
  begin
    m := fab[s].m[i];
    fdel(s, i);
    switch m.dst
      case N_A0: a := 0;
      case N_A1: a := 1;
      case N_A2: a := 2;
    else a := 3;
    end;
    l := m.line;
    switch m.op
      case O_COMPDATA:
        assert ag[a][l].busy & ag[a][l].op != O_WB & ag[a][l].op != O_EVICT
          "agent: unexpected CompData";
        ag[a][l].cst := m.cst;
        ag[a][l].ver := m.ver;
        ag_done(a, l);
        fsend(s, O_COMPACK, l, anode(a), home_of(a), m.id, CI, false, false, 0);
      case O_COMP:
        assert ag[a][l].busy "agent: unexpected Comp";
        if ag[a][l].op = O_CLU then
          assert !ag[a][l].lost & valid(ag[a][l].cst)
            "agent: Comp for an upgrade whose copy was invalidated";
          if ag[a][l].cst = CO | m.cst = CM then
            ag[a][l].cst := CM;
          else
            ag[a][l].cst := CE;
          end;
          fsend(s, O_COMPACK, l, anode(a), home_of(a), m.id, CI, false, false, 0);
        else
          assert ag[a][l].op = O_EVICT "agent: Comp for a read";
        end;
        ag_done(a, l);
      case O_WRGO:
        assert ag[a][l].busy & ag[a][l].op = O_WB "agent: unexpected WrGo";
        -- a snoop may have taken the line while the writeback was pending
        if valid(ag[a][l].cst) then v := ag[a][l].ver; else v := 0; end;
        fsend(s, O_WRDATA, l, anode(a), m.src, m.id, ag[a][l].cst,
              dirty(ag[a][l].cst), false, v);
        ag[a][l].cst := CI;
        undefine ag[a][l].ver;
        ag_done(a, l);
      case O_SNPS, O_SNPU, O_SNPFS, O_SNPFU, O_BINV:
        ag_snoop(a, m);
    else
      error "agent: unexpected message";
    end;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Rules: snoop combining in sockets 1 and 2
-- -----------------------------------------------------------------------------

ruleset p : pair_t; i : fidx_t do
  rule "combine snoop answers"
    i < fab[p].cnt & fab[p].m[i].dst = cbnode(p)
  ==>
  var m : fmsg_t; e : trk_t;
  begin
    m := fab[p].m[i];
    fdel(p, i);
    e := m.id;
    assert cb[p][e].act & cb[p][e].pend > 0 "combine: answer without a snoop";
    cb[p][e].pend := cb[p][e].pend - 1;
    cb[p][e].cst := cmax(cb[p][e].cst, m.cst);
    if m.op = O_SNPRSPDATA then
      cb[p][e].dv := true;
      cb[p][e].ver := m.ver;
    end;
    if cb[p][e].pend = 0 then
      if cb[p][e].dv then
        fsend(p, O_SNPRSPDATA, m.line, cbnode(p), hbnode(p), e, cb[p][e].cst, true,
              false, cb[p][e].ver);
      else
        fsend(p, O_SNPRSP, m.line, cbnode(p), hbnode(p), e, cb[p][e].cst, false,
              false, 0);
      end;
      undefine cb[p][e];
      cb[p][e].act := false;
    end;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Rules: home node
-- -----------------------------------------------------------------------------

ruleset i : fidx_t do
  rule "home message"
    i < fab[0].cnt & fab[0].m[i].dst = N_HOME & fab_room(0, 3)
  ==>
  var m : fmsg_t; l : line_t; n : hn_t;
  begin
    m := fab[0].m[i];
    fdel(0, i);
    l := m.line;
    n := hn_of(m.src);
    switch m.op
      case O_RDS, O_RDU, O_CLU, O_WB:
        home_queue(m);
      case O_EVICT:
        home_send(l, O_COMP, n, m.id, CI, 0);
        home[l].dir[n] := CI;
      case O_SNPRSP, O_SNPRSPDATA:
        assert home[l].act & home[l].pend > 0 "home: unexpected snoop answer";
        if m.op = O_SNPRSPDATA & m.dirty then
          home[l].mem := m.ver;
        end;
        home[l].dir[n] := m.cst;
        home[l].fwded := home[l].fwded | m.fwded;
        home[l].pend := home[l].pend - 1;
      case O_COMPACK:
        -- after forwarding, the requester's CompAck can overtake the answer
        -- of the agent that forwarded
        assert home[l].act & n = home[l].areq & !home[l].acked "home: unexpected CompAck";
        home[l].acked := true;
      case O_WRDATA:
        -- WrData in state I is a stale writeback and leaves memory alone
        assert home[l].act & home[l].aop = O_WB & home[l].areq = n & home[l].wbw[n]
          "home: unexpected WrData";
        if m.cst != CI & m.dirty then
          assert home[l].wbok[n] "home: dirty WrData from a non-owner";
          home[l].mem := m.ver;
        end;
        home[l].dir[n] := CI;
        home[l].wbw[n] := false;
        home[l].wbok[n] := false;
        home_done(l);
    else
      error "home: unexpected message";
    end;
    if home[l].act then
      if home[l].wack & home[l].acked then
        home_done(l);
      end;
    end;
  end;
endruleset;

-- A bridge's requests reach the home in the order they were sent
ruleset p : pair_t do
  rule "home request from a bridge"
    rq[p].cnt > 0
  ==>
  var m : fmsg_t;
  begin
    m := rq[p].m[0];
    rq_pop(p);
    assert m.op = O_RDS | m.op = O_RDU | m.op = O_CLU | m.op = O_WB
      "home: bridge request of another kind";
    home_queue(m);
  end;
endruleset;

ruleset l : line_t do
  -- Memory is not read while WrData it has asked for is still on its way
  rule "home grant"
    home[l].act & home[l].pend = 0 & !home[l].wack & fab_room(0, 1)
    & forall n : hn_t do !home[l].wbw[n] end
  ==>
  begin
    home_grant(l);
    if home[l].acked then
      home_done(l);
    end;
  end;

  rule "home begin request"
    !home[l].act & home[l].qcnt > 0 & fab_room(0, 3)
  ==>
  begin
    home_begin(l);
  end;
endruleset;


-- -----------------------------------------------------------------------------
-- Rules: bridges
-- -----------------------------------------------------------------------------

function agent_at(n : node_t) : agent_t;
begin
  switch n
    case N_A0: return 0;
    case N_A1: return 1;
    case N_A2: return 2;
  else
    return 3;
  end;
end;

function is_request(op : op_t) : boolean;
begin
  return op = O_RDS | op = O_RDU | op = O_CLU | op = O_WB | op = O_EVICT;
end;

function is_snoop(op : op_t) : boolean;
begin
  return op = O_SNPS | op = O_SNPU | op = O_SNPFS | op = O_SNPFU;
end;

-- Event sources of one side, tried in a single ruleset so that the engine
-- has one caller
--
--   0 to FAB_Q-1   fabric message at that channel position
--   SRC_LREQ       link request (agent proxy) or snoop (home proxy) VC head
--   SRC_LRSP       link response VC head
--   SRC_LDAT       link data VC head
--   SRC_WAKE + t   wake of tracker t
--   SRC_RSND + t   resend of tracker t
const
  SRC_LREQ : FAB_Q;
  SRC_LRSP : FAB_Q + 1;
  SRC_LDAT : FAB_Q + 2;
  SRC_WAKE : FAB_Q + 3;
  SRC_RSND : FAB_Q + 3 + N_TRK;

type
  esrc_t : 0..FAB_Q+2+2*N_TRK;

function fab_sock(p : pair_t; s : side_t) : sock_t;
begin
  if s = HS then return p; else return 0; end;
end;

function side_node(p : pair_t; s : side_t) : node_t;
begin
  if s = HS then return hbnode(p); else return abnode(p); end;
end;

-- A new request needs a free request tracker, a new snoop the snoop entry
function fab_new(s : side_t; op : op_t) : boolean;
begin
  if s = HS then return is_request(op); else return is_snoop(op); end;
end;

function link_cnt(p : pair_t; s : side_t; k : esrc_t) : lcnt_t;
begin
  if s = HS then
    switch k
      case SRC_LREQ: return ln[qi(p, Q_DN_SNP)];
      case SRC_LRSP: return ln[qi(p, Q_DN_RSP)];
    else
      return ln[qi(p, Q_DN_DAT)];
    end;
  else
    switch k
      case SRC_LREQ: return ln[qi(p, Q_UP_REQ)];
      case SRC_LRSP: return ln[qi(p, Q_UP_RSP)];
    else
      return ln[qi(p, Q_UP_DAT)];
    end;
  end;
end;

function link_head(p : pair_t; s : side_t; k : esrc_t) : lmsg_t;
begin
  if s = HS then
    switch k
      case SRC_LREQ: return lq[qi(p, Q_DN_SNP)][0];
      case SRC_LRSP: return lq[qi(p, Q_DN_RSP)][0];
    else
      return lq[qi(p, Q_DN_DAT)][0];
    end;
  else
    switch k
      case SRC_LREQ: return lq[qi(p, Q_UP_REQ)][0];
      case SRC_LRSP: return lq[qi(p, Q_UP_RSP)][0];
    else
      return lq[qi(p, Q_UP_DAT)][0];
    end;
  end;
end;

procedure link_pop(p : pair_t; s : side_t; k : esrc_t);
begin
  if s = HS then
    switch k
      case SRC_LREQ: lpop(qi(p, Q_DN_SNP));
      case SRC_LRSP: lpop(qi(p, Q_DN_RSP));
    else
      lpop(qi(p, Q_DN_DAT));
    end;
  else
    switch k
      case SRC_LREQ: lpop(qi(p, Q_UP_REQ));
      case SRC_LRSP: lpop(qi(p, Q_UP_RSP));
    else
      lpop(qi(p, Q_UP_DAT));
    end;
  end;
end;

function ready(p : pair_t; s : side_t; k : esrc_t) : boolean;
var f : sock_t; t : trk_t;
begin
  if k < FAB_Q then
    f := fab_sock(p, s);
    if k >= fab[f].cnt then return false; end;
    if fab[f].m[k].dst != side_node(p, s) then return false; end;
    if fab_new(s, fab[f].m[k].op) & free_trk(p, s, s = AS) = NO_TRK then
      return false;
    end;
  elsif k < SRC_WAKE then
    if link_cnt(p, s, k) = 0 then return false; end;
    if k = SRC_LREQ & free_trk(p, s, s = HS) = NO_TRK then return false; end;
  elsif k < SRC_RSND then
    t := k - SRC_WAKE;
    if !tk[en(p, s, t)].vld then return false; end;
    if !tk[en(p, s, t)].wake then return false; end;
  else
    t := k - SRC_RSND;
    if !tk[en(p, s, t)].vld then return false; end;
    if !tk[en(p, s, t)].resend | put_back(p, s, t) then return false; end;
  end;
  return room(p, s);
end;

-- Takes the event of source k. A fast release on CompAck needs no engine
-- event, so go is cleared for it.
procedure take(p : pair_t; s : side_t; k : esrc_t; var e : ev_r; var t : trk_t;
               var src : src_t; var go : boolean);
var f : sock_t; m : fmsg_t; lm : lmsg_t;
begin
  go := true;
  if k < FAB_Q then
    f := fab_sock(p, s);
    m := fab[f].m[k];
    fdel(f, k);
    if fab_new(s, m.op) then
      if s = HS then
        e := ev_blank(K_FREQ);
        e.op := m.op;
        e.owned := m.owned;
        e.req := agent_at(m.src);
        e.code := h_code(m.op, m.owned);
        t := free_trk(p, s, false);
      else
        e := ev_blank(K_FSNP);
        if m.op = O_SNPS | m.op = O_SNPFS then e.op := O_SNPS; else e.op := O_SNPU; end;
        e.code := a_code(e.op, false);
        t := SNP_TRK;
      end;
      trk_new(p, s, t, m.line, e);
      src := E_NEW;
      return;
    end;
    t := m.id;
    assert tk[en(p, s, t)].vld "fabric answer for a free tracker";
    if m.op = O_COMPACK & tk[en(p, s, t)].frel then
      release(p, s, t);
      go := false;
      return;
    end;
    if m.op = O_WRDATA | m.op = O_SNPRSPDATA | m.op = O_COMPDATA then
      slot_write(p, s, t, false, m.ver);
    end;
    e := ev_blank(K_FRSP);
    e.op := m.op;
    e.cst := m.cst;
    e.dty := m.dirty;
    if s = AS then
      e.code := a_code(m.op, false);
    elsif m.op = O_WRDATA then
      e.code := h_wrdata_code(m.cst, m.dirty);
    else
      e.code := h_code(m.op, false);
    end;
    src := E_RSP;
  elsif k < SRC_WAKE then
    lm := link_head(p, s, k);
    link_pop(p, s, k);
    if k = SRC_LREQ then
      if s = HS then
        e := ev_blank(K_LSNP);
        e.pvic := lm.op = O_BINV;
        e.code := h_code(lm.op, false);
        t := SNP_TRK;
      else
        e := ev_blank(K_LREQ);
        e.nh := lm.nh;
        e.code := a_code(lm.op, lm.nh);
        t := free_trk(p, s, false);
      end;
      e.op := lm.op;
      e.peer := lm.strk;
      trk_new(p, s, t, lm.line, e);
      src := E_NEW;
      return;
    end;
    t := lm.dtrk;
    assert tk[en(p, s, t)].vld "link answer for a free tracker";
    tk[en(p, s, t)].arr := hdr_queued(p, s, t);
    e := ev_blank(K_LRSP);
    e.op := lm.op;
    e.cst := lm.cst;
    e.peer := lm.strk;
    if k = SRC_LDAT then
      e.dty := dirty(lm.cst) | lm.op = O_SNPRSPDATA | (lm.op = O_WRDATA & lm.cst != CI);
    end;
    if s = HS then
      e.code := h_code(lm.op, false);
    else
      e.code := a_code(lm.op, false);
    end;
    src := E_RSP;
  elsif k < SRC_RSND then
    t := k - SRC_WAKE;
    wake_taken(p, s, t);
    e := ev_stored(p, s, t);
    src := E_WAKE;
  else
    t := k - SRC_RSND;
    tk[en(p, s, t)].resend := false;
    if tk[en(p, s, t)].st = 0 then
      e := ev_stored(p, s, t);
    else
      e := ev_blank(K_INT);
      if s = HS then e.code := EV_H_RESEND; else e.code := EV_A_RESEND; end;
    end;
    src := E_RESEND;
  end;
end;

ruleset p : pair_t; s : side_t; k : esrc_t do
  rule "bridge event"
    ready(p, s, k)
  ==>
  var e : ev_r; t : trk_t; src : src_t; go : boolean;
  begin
    take(p, s, k, e, t, src, go);
    if go then
      engine(p, s, t, e, src);
    end;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Drained end
-- -----------------------------------------------------------------------------

function drained() : boolean;
begin
  return (forall a : agent_t do forall l : line_t do !ag[a][l].busy end end)
    & (forall s : sock_t do fab[s].cnt = 0 end)
    & (forall p : pair_t do
         rq[p].cnt = 0
         & ln[qi(p, Q_UP_REQ)] = 0 & ln[qi(p, Q_UP_RSP)] = 0 & ln[qi(p, Q_UP_DAT)] = 0
         & ln[qi(p, Q_DN_SNP)] = 0 & ln[qi(p, Q_DN_RSP)] = 0 & ln[qi(p, Q_DN_DAT)] = 0
         & (forall s : side_t do forall t : trk_t do !tk[en(p, s, t)].vld end end)
       end)
    & (forall l : line_t do !home[l].act & home[l].qcnt = 0 end);
end;

-- Every rule fires only when it changes the state, and the request budget
-- ends every run, so a state with no enabled rule is a deadlock unless it
-- has drained. This rule keeps drained states out of the deadlock check.
rule "drained"
  drained()
==>
begin
end;

-- -----------------------------------------------------------------------------
-- Invariants
-- -----------------------------------------------------------------------------

function single_writer(l : line_t) : boolean;
var c : cst_t; excl : 0..N_AGENT; own : 0..N_AGENT; shr : 0..N_AGENT;
begin
  excl := 0;
  own := 0;
  shr := 0;
  for a : agent_t do
    c := ag[a][l].cst;
    switch c
      case CM, CE: excl := excl + 1;
      case CO: own := own + 1;
      case CS: shr := shr + 1;
    else
    end;
  end;
  return excl + own <= 1 & (excl = 0 | shr = 0);
end;

function copies_current(l : line_t) : boolean;
begin
  for a : agent_t do
    if ag[a][l].cst != CI then
      if ag[a][l].ver != latest[l] then return false; end;
    end;
  end;
  return true;
end;

function filter_covers(p : pair_t; l : line_t) : boolean;
var held : boolean;
begin
  held := false;
  for a : agent_t do
    if sock_of(a) = p then
      if ag[a][l].cst != CI then held := true; end;
    end;
  end;
  if !held then return true; end;
  if sf_tag_is(p, l) then
    if sf[p].st != FI | sf[p].pend then return true; end;
  end;
  for t : trk_t do
    if tk[en(p, AS, t)].vld then
      if tk[en(p, AS, t)].line = l & tk[en(p, AS, t)].holder then return true; end;
    end;
  end;
  return false;
end;

invariant "single writer"
  forall l : line_t do single_writer(l) end;

invariant "every copy holds the last write"
  forall l : line_t do copies_current(l) end;

invariant "filter inclusion"
  forall p : pair_t do forall l : line_t do filter_covers(p, l) end end;
