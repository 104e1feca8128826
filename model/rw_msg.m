-- =============================================================================
-- rw_msg.m
-- Message-level protocol of the bridge
-- =============================================================================
--
-- Socket 0 homes both lines and holds one agent. Sockets 1 and 2 reach the
-- lines through their bridges to socket 0, socket 1 with two agents and
-- socket 2 with one. Each link therefore has its home-proxy side in socket 1
-- or 2 and its agent-proxy side in socket 0. Every bridge has two request
-- trackers and one snoop entry, and the agent-proxy filter has a single way,
-- so the second line always evicts the first.
--
-- The two lines form a scalarset, so rumur explores one of each pair of
-- states that differ only by swapping them.
--
-- Left out: timeouts, peer loss, quiesce, escalation, error responses, credit
-- counts (queues are bounded instead), output-queue reordering between link
-- VCs (a header is received in the order the engine committed it) and the
-- bridges between sockets 1 and 2, which carry no line here. The home sends
-- a forwarding SnpUnique together with the invalidations of other sharers,
-- which is only correct while at most two nodes can hold the line, so a
-- budget that lets all three sockets hold a line needs a stricter home.

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

const
  N_AGENT : 4;
  N_LINE  : 2;
  N_VER   : 2;
  FAB_Q   : 8;
  LNK_Q   : 2;
  OPS     : 1;
  STORES  : 1;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------

type
  agent_t : 0..N_AGENT-1;
  line_t  : scalarset(N_LINE);
  pair_t  : 1..2;
  sock_t  : 0..2;
  trk_t   : 0..2;
  rtrk_t  : 0..1;
  ver_t   : 0..N_VER-1;
  fidx_t  : 0..FAB_Q-1;
  fcnt_t  : 0..FAB_Q;
  lidx_t  : 0..LNK_Q-1;
  lcnt_t  : 0..LNK_Q;
  hn_t    : 0..2;
  cnt_t   : 0..3;
  ops_t   : 0..OPS;
  stores_t : 0..STORES;

  cst_t  : enum { CI, CS, CE, CO, CM };
  fst_t  : enum { FI, FS, FO, FE };
  vc_t   : enum { V_REQ, V_SNP, V_RSP, V_DAT };
  node_t : enum { N_A0, N_A1, N_A2, N_A3, N_HOME, N_HB1, N_HB2, N_AB1, N_AB2,
                  N_CB1, N_CB2, N_NONE };
  op_t   : enum { O_RDS, O_RDU, O_CLU, O_WB, O_EVICT, O_SNPS, O_SNPU, O_SNPFS,
                  O_SNPFU, O_BINV, O_COMPDATA, O_COMP, O_WRGO, O_SNPRSP,
                  O_SNPRSPDATA, O_COMPACK, O_OWNED, O_STALE, O_WRDATA };

  -- Tracker states, named as in the transition table
  hst_t : enum { H_IDLE, H_RD, H_RU, H_RU_LD, H_RU_LC, H_RU_LO, H_RU_S, H_RU_D,
                 H_RU_DX, H_OL, H_ACK, H_WB, H_WBO, H_WBL, H_DONE, SI_SNP };
  ast_t : enum { A_IDLE, A_RD, A_RDS, A_CU, A_CUO, A_RD_V, A_RD_VR, A_RD_VG,
                 A_DV, A_DV_R, A_DV_G, A_DV2, A_WB, A_WBD, SO_SNP, SO_SNPP };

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

  lmsg_t : record
    op   : op_t;
    line : line_t;
    strk : trk_t;
    dtrk : trk_t;
    cst  : cst_t;
    ver  : ver_t;
    nh   : boolean;
  end;

  lq_t : record
    cnt : lcnt_t;
    m   : array [lidx_t] of lmsg_t;
  end;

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

  -- Home-proxy tracker; the record is undefined while the entry is free
  htrk_t : record
    st     : hst_t;
    line   : line_t;
    holder : boolean;
    wait   : boolean;
    park   : boolean;
    pon    : trk_t;
    wake   : boolean;
    resend : boolean;
    arr    : boolean;
    frel   : boolean;
    op     : op_t;
    owned  : boolean;
    req    : agent_t;
    peer   : trk_t;
    dat    : ver_t;
    cst    : cst_t;
  end;

  -- Agent-proxy tracker
  atrk_t : record
    st      : ast_t;
    line    : line_t;
    holder  : boolean;
    wait    : boolean;
    park    : boolean;
    pon     : trk_t;
    wake    : boolean;
    resend  : boolean;
    retry   : boolean;
    arr     : boolean;
    op      : op_t;
    nh      : boolean;
    peer    : trk_t;
    dat     : ver_t;
    cst     : cst_t;
    vline   : line_t;
    vdat    : ver_t;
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
  up_req : array [pair_t] of lq_t;
  up_rsp : array [pair_t] of lq_t;
  up_dat : array [pair_t] of lq_t;
  dn_snp : array [pair_t] of lq_t;
  dn_rsp : array [pair_t] of lq_t;
  dn_dat : array [pair_t] of lq_t;
  hvld   : array [pair_t] of array [trk_t] of boolean;
  ht     : array [pair_t] of array [trk_t] of htrk_t;
  avld   : array [pair_t] of array [trk_t] of boolean;
  at     : array [pair_t] of array [trk_t] of atrk_t;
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
-- Link queues, one per VC and direction, received in commit order
-- -----------------------------------------------------------------------------

procedure lpush(var q : lq_t; op : op_t; l : line_t; s : trk_t; d : trk_t;
                c : cst_t; v : ver_t; nh : boolean);
begin
  assert q.cnt < LNK_Q "link queue overflow";
  q.m[q.cnt].op := op;
  q.m[q.cnt].line := l;
  q.m[q.cnt].strk := s;
  q.m[q.cnt].dtrk := d;
  q.m[q.cnt].cst := c;
  q.m[q.cnt].ver := v;
  q.m[q.cnt].nh := nh;
  q.cnt := q.cnt + 1;
end;

procedure lpop(var q : lq_t);
begin
  for j : lidx_t do
    if j + 1 < q.cnt then
      q.m[j] := q.m[j + 1];
    end;
  end;
  q.cnt := q.cnt - 1;
  undefine q.m[q.cnt];
end;

function lq_room(q : lq_t) : boolean;
begin
  return q.cnt < LNK_Q;
end;

-- Link messages from the agent proxy set the response-arrived flag of the
-- home-proxy tracker they are addressed to as they are unpacked
procedure dn_send(p : pair_t; vc : vc_t; op : op_t; l : line_t; s : trk_t;
                  d : trk_t; c : cst_t; v : ver_t);
begin
  switch vc
    case V_SNP: lpush(dn_snp[p], op, l, s, d, c, v, false);
    case V_RSP: lpush(dn_rsp[p], op, l, s, d, c, v, false);
  else
    lpush(dn_dat[p], op, l, s, d, c, v, false);
  end;
  if (vc = V_RSP | vc = V_DAT) & hvld[p][d] then
    ht[p][d].arr := true;
  end;
end;

procedure up_send(p : pair_t; vc : vc_t; op : op_t; l : line_t; s : trk_t;
                  d : trk_t; c : cst_t; v : ver_t; nh : boolean);
begin
  switch vc
    case V_REQ: lpush(up_req[p], op, l, s, d, c, v, nh);
    case V_RSP: lpush(up_rsp[p], op, l, s, d, c, v, nh);
  else
    lpush(up_dat[p], op, l, s, d, c, v, nh);
  end;
  if (vc = V_RSP | vc = V_DAT) & avld[p][d] then
    at[p][d].arr := true;
  end;
end;

-- -----------------------------------------------------------------------------
-- Broadcast snoop of a home proxy, combined by the fabric
-- -----------------------------------------------------------------------------

procedure bcast(p : pair_t; e : trk_t; op : op_t; l : line_t; named : node_t);
var n : cnt_t;
begin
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
-- Cover names, one per table key
-- -----------------------------------------------------------------------------

-- Peer snoop at the home proxy, keyed by the holder's state
procedure cov_hsnp(key : hst_t; op : op_t);
begin
  switch key
    case H_IDLE:
      if op = O_SNPS then cover "H_IDLE EV_H_L_SNPS" true;
      elsif op = O_SNPU then cover "H_IDLE EV_H_L_SNPU" true;
      else cover "H_IDLE EV_H_L_BINV" true; end;
    case H_RD:
      if op = O_SNPS then cover "H_RD EV_H_L_SNPS" true;
      elsif op = O_SNPU then cover "H_RD EV_H_L_SNPU" true;
      else cover "H_RD EV_H_L_BINV" true; end;
    case H_RU:
      if op = O_SNPS then cover "H_RU EV_H_L_SNPS" true;
      elsif op = O_SNPU then cover "H_RU EV_H_L_SNPU" true;
      else cover "H_RU EV_H_L_BINV" true; end;
    case H_RU_LD:
      if op = O_SNPS then cover "H_RU_LD EV_H_L_SNPS" true;
      elsif op = O_SNPU then cover "H_RU_LD EV_H_L_SNPU" true;
      else cover "H_RU_LD EV_H_L_BINV" true; end;
    case H_RU_LC:
      if op = O_SNPS then cover "H_RU_LC EV_H_L_SNPS" true;
      elsif op = O_SNPU then cover "H_RU_LC EV_H_L_SNPU" true;
      else cover "H_RU_LC EV_H_L_BINV" true; end;
    case H_RU_LO:
      if op = O_SNPS then cover "H_RU_LO EV_H_L_SNPS" true;
      elsif op = O_SNPU then cover "H_RU_LO EV_H_L_SNPU" true;
      else cover "H_RU_LO EV_H_L_BINV" true; end;
    case H_RU_S:
      if op = O_SNPS then cover "H_RU_S EV_H_L_SNPS" true;
      elsif op = O_SNPU then cover "H_RU_S EV_H_L_SNPU" true;
      else cover "H_RU_S EV_H_L_BINV" true; end;
    case H_RU_D:
      if op = O_SNPS then cover "H_RU_D EV_H_L_SNPS" true;
      elsif op = O_SNPU then cover "H_RU_D EV_H_L_SNPU" true;
      else cover "H_RU_D EV_H_L_BINV" true; end;
    case H_RU_DX:
      if op = O_SNPS then cover "H_RU_DX EV_H_L_SNPS" true;
      elsif op = O_SNPU then cover "H_RU_DX EV_H_L_SNPU" true;
      else cover "H_RU_DX EV_H_L_BINV" true; end;
    case H_OL:
      if op = O_SNPS then cover "H_OL EV_H_L_SNPS" true;
      elsif op = O_SNPU then cover "H_OL EV_H_L_SNPU" true;
      else cover "H_OL EV_H_L_BINV" true; end;
    case H_ACK:
      if op = O_SNPS then cover "H_ACK EV_H_L_SNPS" true;
      elsif op = O_SNPU then cover "H_ACK EV_H_L_SNPU" true;
      else cover "H_ACK EV_H_L_BINV" true; end;
    case H_WB:
      if op = O_SNPS then cover "H_WB EV_H_L_SNPS" true;
      elsif op = O_SNPU then cover "H_WB EV_H_L_SNPU" true;
      else cover "H_WB EV_H_L_BINV" true; end;
    case H_WBO:
      if op = O_SNPS then cover "H_WBO EV_H_L_SNPS" true;
      elsif op = O_SNPU then cover "H_WBO EV_H_L_SNPU" true;
      else cover "H_WBO EV_H_L_BINV" true; end;
    case H_WBL:
      if op = O_SNPS then cover "H_WBL EV_H_L_SNPS" true;
      elsif op = O_SNPU then cover "H_WBL EV_H_L_SNPU" true;
      else cover "H_WBL EV_H_L_BINV" true; end;
    case H_DONE:
      if op = O_SNPS then cover "H_DONE EV_H_L_SNPS" true;
      elsif op = O_SNPU then cover "H_DONE EV_H_L_SNPU" true;
      else cover "H_DONE EV_H_L_BINV" true; end;
    case SI_SNP:
      if op = O_SNPS then cover "SI_SNP EV_H_L_SNPS" true;
      elsif op = O_SNPU then cover "SI_SNP EV_H_L_SNPU" true;
      else cover "SI_SNP EV_H_L_BINV" true; end;
  end;
end;

-- Local snoop at the agent proxy, keyed by the holder's state and the
-- line's filter state
procedure cov_asnp(key : ast_t; op : op_t; f : fst_t);
begin
  switch key
    case A_IDLE:
      if op = O_SNPS then
        switch f
          case FI: cover "A_IDLE EV_A_F_SNPS+I" true;
          case FS: cover "A_IDLE EV_A_F_SNPS+S" true;
          case FO: cover "A_IDLE EV_A_F_SNPS+O" true;
          case FE: cover "A_IDLE EV_A_F_SNPS+E" true;
        end;
      else
        switch f
          case FI: cover "A_IDLE EV_A_F_SNPU+I" true;
          case FS: cover "A_IDLE EV_A_F_SNPU+S" true;
          case FO: cover "A_IDLE EV_A_F_SNPU+O" true;
          case FE: cover "A_IDLE EV_A_F_SNPU+E" true;
        end;
      end;
    case A_RD:
      if op = O_SNPS then
        switch f
          case FI: cover "A_RD EV_A_F_SNPS+I" true;
          case FS: cover "A_RD EV_A_F_SNPS+S" true;
          case FO: cover "A_RD EV_A_F_SNPS+O" true;
          case FE: cover "A_RD EV_A_F_SNPS+E" true;
        end;
      else
        switch f
          case FI: cover "A_RD EV_A_F_SNPU+I" true;
          case FS: cover "A_RD EV_A_F_SNPU+S" true;
          case FO: cover "A_RD EV_A_F_SNPU+O" true;
          case FE: cover "A_RD EV_A_F_SNPU+E" true;
        end;
      end;
    case A_RDS:
      if op = O_SNPS then
        switch f
          case FI: cover "A_RDS EV_A_F_SNPS+I" true;
          case FS: cover "A_RDS EV_A_F_SNPS+S" true;
          case FO: cover "A_RDS EV_A_F_SNPS+O" true;
          case FE: cover "A_RDS EV_A_F_SNPS+E" true;
        end;
      else
        switch f
          case FI: cover "A_RDS EV_A_F_SNPU+I" true;
          case FS: cover "A_RDS EV_A_F_SNPU+S" true;
          case FO: cover "A_RDS EV_A_F_SNPU+O" true;
          case FE: cover "A_RDS EV_A_F_SNPU+E" true;
        end;
      end;
    case A_CU:
      if op = O_SNPS then
        switch f
          case FI: cover "A_CU EV_A_F_SNPS+I" true;
          case FS: cover "A_CU EV_A_F_SNPS+S" true;
          case FO: cover "A_CU EV_A_F_SNPS+O" true;
          case FE: cover "A_CU EV_A_F_SNPS+E" true;
        end;
      else
        switch f
          case FI: cover "A_CU EV_A_F_SNPU+I" true;
          case FS: cover "A_CU EV_A_F_SNPU+S" true;
          case FO: cover "A_CU EV_A_F_SNPU+O" true;
          case FE: cover "A_CU EV_A_F_SNPU+E" true;
        end;
      end;
    case A_CUO:
      if op = O_SNPS then
        switch f
          case FI: cover "A_CUO EV_A_F_SNPS+I" true;
          case FS: cover "A_CUO EV_A_F_SNPS+S" true;
          case FO: cover "A_CUO EV_A_F_SNPS+O" true;
          case FE: cover "A_CUO EV_A_F_SNPS+E" true;
        end;
      else
        switch f
          case FI: cover "A_CUO EV_A_F_SNPU+I" true;
          case FS: cover "A_CUO EV_A_F_SNPU+S" true;
          case FO: cover "A_CUO EV_A_F_SNPU+O" true;
          case FE: cover "A_CUO EV_A_F_SNPU+E" true;
        end;
      end;
    case A_RD_V:
      if op = O_SNPS then
        switch f
          case FI: cover "A_RD_V EV_A_F_SNPS+I" true;
          case FS: cover "A_RD_V EV_A_F_SNPS+S" true;
          case FO: cover "A_RD_V EV_A_F_SNPS+O" true;
          case FE: cover "A_RD_V EV_A_F_SNPS+E" true;
        end;
      else
        switch f
          case FI: cover "A_RD_V EV_A_F_SNPU+I" true;
          case FS: cover "A_RD_V EV_A_F_SNPU+S" true;
          case FO: cover "A_RD_V EV_A_F_SNPU+O" true;
          case FE: cover "A_RD_V EV_A_F_SNPU+E" true;
        end;
      end;
    case A_RD_VR:
      if op = O_SNPS then
        switch f
          case FI: cover "A_RD_VR EV_A_F_SNPS+I" true;
          case FS: cover "A_RD_VR EV_A_F_SNPS+S" true;
          case FO: cover "A_RD_VR EV_A_F_SNPS+O" true;
          case FE: cover "A_RD_VR EV_A_F_SNPS+E" true;
        end;
      else
        switch f
          case FI: cover "A_RD_VR EV_A_F_SNPU+I" true;
          case FS: cover "A_RD_VR EV_A_F_SNPU+S" true;
          case FO: cover "A_RD_VR EV_A_F_SNPU+O" true;
          case FE: cover "A_RD_VR EV_A_F_SNPU+E" true;
        end;
      end;
    case A_RD_VG:
      if op = O_SNPS then
        switch f
          case FI: cover "A_RD_VG EV_A_F_SNPS+I" true;
          case FS: cover "A_RD_VG EV_A_F_SNPS+S" true;
          case FO: cover "A_RD_VG EV_A_F_SNPS+O" true;
          case FE: cover "A_RD_VG EV_A_F_SNPS+E" true;
        end;
      else
        switch f
          case FI: cover "A_RD_VG EV_A_F_SNPU+I" true;
          case FS: cover "A_RD_VG EV_A_F_SNPU+S" true;
          case FO: cover "A_RD_VG EV_A_F_SNPU+O" true;
          case FE: cover "A_RD_VG EV_A_F_SNPU+E" true;
        end;
      end;
    case A_DV:
      if op = O_SNPS then
        switch f
          case FI: cover "A_DV EV_A_F_SNPS+I" true;
          case FS: cover "A_DV EV_A_F_SNPS+S" true;
          case FO: cover "A_DV EV_A_F_SNPS+O" true;
          case FE: cover "A_DV EV_A_F_SNPS+E" true;
        end;
      else
        switch f
          case FI: cover "A_DV EV_A_F_SNPU+I" true;
          case FS: cover "A_DV EV_A_F_SNPU+S" true;
          case FO: cover "A_DV EV_A_F_SNPU+O" true;
          case FE: cover "A_DV EV_A_F_SNPU+E" true;
        end;
      end;
    case A_DV_R:
      if op = O_SNPS then
        switch f
          case FI: cover "A_DV_R EV_A_F_SNPS+I" true;
          case FS: cover "A_DV_R EV_A_F_SNPS+S" true;
          case FO: cover "A_DV_R EV_A_F_SNPS+O" true;
          case FE: cover "A_DV_R EV_A_F_SNPS+E" true;
        end;
      else
        switch f
          case FI: cover "A_DV_R EV_A_F_SNPU+I" true;
          case FS: cover "A_DV_R EV_A_F_SNPU+S" true;
          case FO: cover "A_DV_R EV_A_F_SNPU+O" true;
          case FE: cover "A_DV_R EV_A_F_SNPU+E" true;
        end;
      end;
    case A_DV_G:
      if op = O_SNPS then
        switch f
          case FI: cover "A_DV_G EV_A_F_SNPS+I" true;
          case FS: cover "A_DV_G EV_A_F_SNPS+S" true;
          case FO: cover "A_DV_G EV_A_F_SNPS+O" true;
          case FE: cover "A_DV_G EV_A_F_SNPS+E" true;
        end;
      else
        switch f
          case FI: cover "A_DV_G EV_A_F_SNPU+I" true;
          case FS: cover "A_DV_G EV_A_F_SNPU+S" true;
          case FO: cover "A_DV_G EV_A_F_SNPU+O" true;
          case FE: cover "A_DV_G EV_A_F_SNPU+E" true;
        end;
      end;
    case A_DV2:
      if op = O_SNPS then
        switch f
          case FI: cover "A_DV2 EV_A_F_SNPS+I" true;
          case FS: cover "A_DV2 EV_A_F_SNPS+S" true;
          case FO: cover "A_DV2 EV_A_F_SNPS+O" true;
          case FE: cover "A_DV2 EV_A_F_SNPS+E" true;
        end;
      else
        switch f
          case FI: cover "A_DV2 EV_A_F_SNPU+I" true;
          case FS: cover "A_DV2 EV_A_F_SNPU+S" true;
          case FO: cover "A_DV2 EV_A_F_SNPU+O" true;
          case FE: cover "A_DV2 EV_A_F_SNPU+E" true;
        end;
      end;
    case A_WB:
      if op = O_SNPS then
        switch f
          case FI: cover "A_WB EV_A_F_SNPS+I" true;
          case FS: cover "A_WB EV_A_F_SNPS+S" true;
          case FO: cover "A_WB EV_A_F_SNPS+O" true;
          case FE: cover "A_WB EV_A_F_SNPS+E" true;
        end;
      else
        switch f
          case FI: cover "A_WB EV_A_F_SNPU+I" true;
          case FS: cover "A_WB EV_A_F_SNPU+S" true;
          case FO: cover "A_WB EV_A_F_SNPU+O" true;
          case FE: cover "A_WB EV_A_F_SNPU+E" true;
        end;
      end;
    case A_WBD:
      if op = O_SNPS then
        switch f
          case FI: cover "A_WBD EV_A_F_SNPS+I" true;
          case FS: cover "A_WBD EV_A_F_SNPS+S" true;
          case FO: cover "A_WBD EV_A_F_SNPS+O" true;
          case FE: cover "A_WBD EV_A_F_SNPS+E" true;
        end;
      else
        switch f
          case FI: cover "A_WBD EV_A_F_SNPU+I" true;
          case FS: cover "A_WBD EV_A_F_SNPU+S" true;
          case FO: cover "A_WBD EV_A_F_SNPU+O" true;
          case FE: cover "A_WBD EV_A_F_SNPU+E" true;
        end;
      end;
    case SO_SNP:
      if op = O_SNPS then
        switch f
          case FI: cover "SO_SNP EV_A_F_SNPS+I" true;
          case FS: cover "SO_SNP EV_A_F_SNPS+S" true;
          case FO: cover "SO_SNP EV_A_F_SNPS+O" true;
          case FE: cover "SO_SNP EV_A_F_SNPS+E" true;
        end;
      else
        switch f
          case FI: cover "SO_SNP EV_A_F_SNPU+I" true;
          case FS: cover "SO_SNP EV_A_F_SNPU+S" true;
          case FO: cover "SO_SNP EV_A_F_SNPU+O" true;
          case FE: cover "SO_SNP EV_A_F_SNPU+E" true;
        end;
      end;
    case SO_SNPP:
      if op = O_SNPS then
        switch f
          case FI: cover "SO_SNPP EV_A_F_SNPS+I" true;
          case FS: cover "SO_SNPP EV_A_F_SNPS+S" true;
          case FO: cover "SO_SNPP EV_A_F_SNPS+O" true;
          case FE: cover "SO_SNPP EV_A_F_SNPS+E" true;
        end;
      else
        switch f
          case FI: cover "SO_SNPP EV_A_F_SNPU+I" true;
          case FS: cover "SO_SNPP EV_A_F_SNPU+S" true;
          case FO: cover "SO_SNPP EV_A_F_SNPU+O" true;
          case FE: cover "SO_SNPP EV_A_F_SNPU+E" true;
        end;
      end;
  end;
end;

-- Request that finds the line held; every state has the waiting row
procedure cov_hwait(op : op_t; owned : boolean);
begin
  switch op
    case O_RDS: cover "* EV_H_F_RDS" true;
    case O_RDU: cover "* EV_H_F_RDU" true;
    case O_CLU: cover "* EV_H_F_CLU" true;
    case O_WB:
      if owned then cover "* EV_H_F_WB_O" true; else cover "* EV_H_F_WB_M" true; end;
  else
    cover "* EV_H_F_EVICT" true;
  end;
end;

procedure cov_await(op : op_t; nh : boolean; f : fst_t);
begin
  if nh then
    if op = O_RDS then cover "* EV_A_L_RDS_NH" true; else cover "* EV_A_L_RDU_NH" true; end;
    return;
  end;
  switch op
    case O_RDS:
      switch f
        case FI: cover "* EV_A_L_RDS+I" true;
        case FS: cover "* EV_A_L_RDS+S" true;
        case FO: cover "* EV_A_L_RDS+O" true;
        case FE: cover "* EV_A_L_RDS+E" true;
      end;
    case O_RDU:
      switch f
        case FI: cover "* EV_A_L_RDU+I" true;
        case FS: cover "* EV_A_L_RDU+S" true;
        case FO: cover "* EV_A_L_RDU+O" true;
        case FE: cover "* EV_A_L_RDU+E" true;
      end;
    case O_CLU:
      switch f
        case FI: cover "* EV_A_L_CLU+I" true;
        case FS: cover "* EV_A_L_CLU+S" true;
        case FO: cover "* EV_A_L_CLU+O" true;
        case FE: cover "* EV_A_L_CLU+E" true;
      end;
    case O_WB:
      switch f
        case FI: cover "* EV_A_L_WB+I" true;
        case FS: cover "* EV_A_L_WB+S" true;
        case FO: cover "* EV_A_L_WB+O" true;
        case FE: cover "* EV_A_L_WB+E" true;
      end;
    case O_EVICT:
      switch f
        case FI: cover "* EV_A_L_EVICT+I" true;
        case FS: cover "* EV_A_L_EVICT+S" true;
        case FO: cover "* EV_A_L_EVICT+O" true;
        case FE: cover "* EV_A_L_EVICT+E" true;
      end;
  end;
end;

procedure cov_hidle(op : op_t; owned : boolean);
begin
  switch op
    case O_RDS: cover "H_IDLE EV_H_F_RDS" true;
    case O_RDU: cover "H_IDLE EV_H_F_RDU" true;
    case O_CLU: cover "H_IDLE EV_H_F_CLU" true;
    case O_WB:
      if owned then cover "H_IDLE EV_H_F_WB_O" true; else cover "H_IDLE EV_H_F_WB_M" true; end;
    case O_EVICT: cover "H_IDLE EV_H_F_EVICT" true;
  end;
end;

procedure cov_hrsp(st : hst_t; op : op_t);
begin
  switch st
    case H_RD:
      switch op
        case O_COMPDATA: cover "H_RD EV_H_L_COMPDATA" true;
        case O_OWNED: cover "H_RD EV_H_L_OWNED" true;
      end;
    case H_RU:
      switch op
        case O_COMPDATA: cover "H_RU EV_H_L_COMPDATA" true;
        case O_COMP: cover "H_RU EV_H_L_COMP" true;
        case O_OWNED: cover "H_RU EV_H_L_OWNED" true;
        case O_SNPRSP: cover "H_RU EV_H_F_SNPRSP" true;
        case O_SNPRSPDATA: cover "H_RU EV_H_F_SNPRSPDATA" true;
      end;
    case H_RU_LD:
      switch op
        case O_SNPRSP: cover "H_RU_LD EV_H_F_SNPRSP" true;
      end;
    case H_RU_LC:
      switch op
        case O_SNPRSP: cover "H_RU_LC EV_H_F_SNPRSP" true;
        case O_SNPRSPDATA: cover "H_RU_LC EV_H_F_SNPRSPDATA" true;
      end;
    case H_RU_LO:
      switch op
        case O_SNPRSP: cover "H_RU_LO EV_H_F_SNPRSP" true;
        case O_SNPRSPDATA: cover "H_RU_LO EV_H_F_SNPRSPDATA" true;
      end;
    case H_RU_S:
      switch op
        case O_COMPDATA: cover "H_RU_S EV_H_L_COMPDATA" true;
        case O_COMP: cover "H_RU_S EV_H_L_COMP" true;
        case O_OWNED: cover "H_RU_S EV_H_L_OWNED" true;
      end;
    case H_RU_D:
      switch op
        case O_OWNED: cover "H_RU_D EV_H_L_OWNED" true;
        case O_COMP: cover "H_RU_D EV_H_L_COMP" true;
      end;
    case H_RU_DX:
      switch op
        case O_SNPRSP: cover "H_RU_DX EV_H_F_SNPRSP" true;
      end;
    case H_OL:
      switch op
        case O_SNPRSPDATA: cover "H_OL EV_H_F_SNPRSPDATA" true;
        case O_SNPRSP: cover "H_OL EV_H_F_SNPRSP" true;
      end;
    case H_WBO:
      switch op
        case O_SNPRSP: cover "H_WBO EV_H_F_SNPRSP" true;
      end;
    case H_WB:
      switch op
        case O_WRDATA: cover "H_WB EV_H_F_WRDATA" true;
      end;
    case H_WBL:
      switch op
        case O_WRGO: cover "H_WBL EV_H_L_WRGO" true;
        case O_STALE: cover "H_WBL EV_H_L_STALE" true;
      end;
    case H_DONE:
      switch op
        case O_STALE: cover "H_DONE EV_H_L_STALE" true;
      end;
    case SI_SNP:
      switch op
        case O_SNPRSP: cover "SI_SNP EV_H_F_SNPRSP" true;
        case O_SNPRSPDATA: cover "SI_SNP EV_H_F_SNPRSPDATA" true;
      end;
  end;
end;

procedure cov_hresend(st : hst_t);
begin
  switch st
    case H_RD: cover "H_RD EV_H_RESEND" true;
    case H_RU_S: cover "H_RU_S EV_H_RESEND" true;
    case H_WBL: cover "H_WBL EV_H_RESEND" true;
    case H_DONE: cover "H_DONE EV_H_RESEND" true;
  end;
end;

procedure cov_aidle(op : op_t; nh : boolean; f : fst_t);
begin
  if nh then
    if op = O_RDS then cover "A_IDLE EV_A_L_RDS_NH" true; else cover "A_IDLE EV_A_L_RDU_NH" true; end;
    return;
  end;
  switch op
    case O_RDS:
      switch f
        case FI: cover "A_IDLE EV_A_L_RDS+I" true;
        case FS: cover "A_IDLE EV_A_L_RDS+S" true;
        case FO: cover "A_IDLE EV_A_L_RDS+O" true;
        case FE: cover "A_IDLE EV_A_L_RDS+E" true;
      end;
    case O_RDU:
      switch f
        case FI: cover "A_IDLE EV_A_L_RDU+I" true;
        case FS: cover "A_IDLE EV_A_L_RDU+S" true;
        case FO: cover "A_IDLE EV_A_L_RDU+O" true;
        case FE: cover "A_IDLE EV_A_L_RDU+E" true;
      end;
    case O_CLU:
      switch f
        case FI: cover "A_IDLE EV_A_L_CLU+I" true;
        case FS: cover "A_IDLE EV_A_L_CLU+S" true;
        case FO: cover "A_IDLE EV_A_L_CLU+O" true;
        case FE: cover "A_IDLE EV_A_L_CLU+E" true;
      end;
    case O_WB:
      switch f
        case FI: cover "A_IDLE EV_A_L_WB+I" true;
        case FS: cover "A_IDLE EV_A_L_WB+S" true;
        case FO: cover "A_IDLE EV_A_L_WB+O" true;
        case FE: cover "A_IDLE EV_A_L_WB+E" true;
      end;
    case O_EVICT:
      switch f
        case FI: cover "A_IDLE EV_A_L_EVICT+I" true;
        case FS: cover "A_IDLE EV_A_L_EVICT+S" true;
        case FO: cover "A_IDLE EV_A_L_EVICT+O" true;
        case FE: cover "A_IDLE EV_A_L_EVICT+E" true;
      end;
  end;
end;

procedure cov_arsp(st : ast_t; op : op_t);
begin
  switch st
    case A_RD:
      switch op
        case O_COMPDATA: cover "A_RD EV_A_F_COMPDATA" true;
      end;
    case A_RDS:
      switch op
        case O_COMPDATA: cover "A_RDS EV_A_F_COMPDATA" true;
      end;
    case A_CU:
      switch op
        case O_COMP: cover "A_CU EV_A_F_COMP" true;
        case O_COMPDATA: cover "A_CU EV_A_F_COMPDATA" true;
      end;
    case A_CUO:
      switch op
        case O_COMP: cover "A_CUO EV_A_F_COMP" true;
        case O_COMPDATA: cover "A_CUO EV_A_F_COMPDATA" true;
      end;
    case A_RD_V:
      switch op
        case O_SNPRSP: cover "A_RD_V EV_A_L_SNPRSP" true;
        case O_SNPRSPDATA: cover "A_RD_V EV_A_L_SNPRSPDATA" true;
        case O_COMPDATA: cover "A_RD_V EV_A_F_COMPDATA" true;
      end;
    case A_RD_VR:
      switch op
        case O_COMPDATA: cover "A_RD_VR EV_A_F_COMPDATA" true;
      end;
    case A_RD_VG:
      switch op
        case O_WRGO: cover "A_RD_VG EV_A_F_WRGO" true;
        case O_COMPDATA: cover "A_RD_VG EV_A_F_COMPDATA" true;
      end;
    case A_DV:
      switch op
        case O_SNPRSP: cover "A_DV EV_A_L_SNPRSP" true;
        case O_SNPRSPDATA: cover "A_DV EV_A_L_SNPRSPDATA" true;
      end;
    case A_DV_G:
      switch op
        case O_WRGO: cover "A_DV_G EV_A_F_WRGO" true;
      end;
    case A_WB:
      switch op
        case O_WRGO: cover "A_WB EV_A_F_WRGO" true;
      end;
    case A_WBD:
      switch op
        case O_WRDATA: cover "A_WBD EV_A_L_WRDATA" true;
      end;
    case SO_SNP:
      switch op
        case O_SNPRSP: cover "SO_SNP EV_A_L_SNPRSP" true;
        case O_SNPRSPDATA: cover "SO_SNP EV_A_L_SNPRSPDATA" true;
      end;
    case SO_SNPP:
      switch op
        case O_SNPRSP: cover "SO_SNPP EV_A_L_SNPRSP" true;
        case O_SNPRSPDATA: cover "SO_SNPP EV_A_L_SNPRSPDATA" true;
      end;
  end;
end;

procedure cov_aresend(st : ast_t);
begin
  switch st
    case A_RD_VR: cover "A_RD_VR EV_A_RESEND" true;
    case A_DV_R: cover "A_DV_R EV_A_RESEND" true;
    case A_DV2: cover "A_DV2 EV_A_RESEND" true;
  end;
end;

-- Every cover is hit once from the start state. A pair that the run never
-- reaches then keeps the census count instead of failing the run, which
-- would also skip the liveness check. make model lists the pairs hit more
-- often than the census.
procedure census();
begin
  cover "census" true;
  for k : hst_t do
    cov_hsnp(k, O_SNPS);
    cov_hsnp(k, O_SNPU);
    cov_hsnp(k, O_BINV);
    cov_hresend(k);
    for op : op_t do
      cov_hrsp(k, op);
    end;
  end;
  for k : ast_t do
    for f : fst_t do
      cov_asnp(k, O_SNPS, f);
      cov_asnp(k, O_SNPU, f);
    end;
    cov_aresend(k);
    for op : op_t do
      cov_arsp(k, op);
    end;
  end;
  for op : op_t do
    switch op
      case O_RDS, O_RDU, O_CLU, O_EVICT:
        cov_hwait(op, false);
        cov_hidle(op, false);
      case O_WB:
        for b : boolean do
          cov_hwait(op, b);
          cov_hidle(op, b);
        end;
    end;
    switch op
      case O_RDS, O_RDU, O_CLU, O_WB, O_EVICT:
        for f : fst_t do
          cov_await(op, false, f);
          cov_aidle(op, false, f);
        end;
    end;
  end;
  cov_await(O_RDS, true, FI);
  cov_await(O_RDU, true, FI);
  cov_aidle(O_RDS, true, FI);
  cov_aidle(O_RDU, true, FI);
end;

-- -----------------------------------------------------------------------------
-- Home-proxy tracker helpers
-- -----------------------------------------------------------------------------

function h_holder(p : pair_t; l : line_t; self : trk_t) : trk_t;
begin
  for t : trk_t do
    if hvld[p][t] & t != self then
      if ht[p][t].holder & ht[p][t].line = l then
        return t;
      end;
    end;
  end;
  return self;
end;

function h_free_req(p : pair_t) : trk_t;
begin
  for t : rtrk_t do
    if !hvld[p][t] then
      return t;
    end;
  end;
  return 2;
end;

procedure h_new(p : pair_t; t : trk_t; l : line_t);
begin
  undefine ht[p][t];
  hvld[p][t] := true;
  ht[p][t].st := H_IDLE;
  ht[p][t].line := l;
  ht[p][t].holder := false;
  ht[p][t].wait := false;
  ht[p][t].park := false;
  ht[p][t].wake := false;
  ht[p][t].resend := false;
  ht[p][t].arr := false;
  ht[p][t].frel := false;
end;

-- Wake entries parked on t without releasing the line
procedure h_wake(p : pair_t; t : trk_t);
begin
  for u : trk_t do
    if hvld[p][u] then
      if ht[p][u].park & ht[p][u].pon = t then
        ht[p][u].wake := true;
      end;
    end;
  end;
end;

-- Free t. The line lock passes to a snoop parked on t if there is one,
-- otherwise to the oldest waiter, and everything parked on t is woken.
procedure h_free(p : pair_t; t : trk_t);
var l : line_t; passed : boolean;
begin
  l := ht[p][t].line;
  h_wake(p, t);
  passed := false;
  if ht[p][t].holder then
    for u : trk_t do
      if hvld[p][u] & u != t & !passed then
        if ht[p][u].park & ht[p][u].pon = t & ht[p][u].line = l then
          ht[p][u].holder := true;
          passed := true;
        end;
      end;
    end;
    for u : trk_t do
      if hvld[p][u] & u != t & !passed then
        if ht[p][u].wait & ht[p][u].line = l then
          ht[p][u].wait := false;
          ht[p][u].holder := true;
          ht[p][u].wake := true;
          passed := true;
        end;
      end;
    end;
  end;
  hvld[p][t] := false;
  undefine ht[p][t];
end;

-- No new event is taken for a line whose holder has a wake pending
function h_hold_wake(p : pair_t; l : line_t) : boolean;
begin
  return exists u : trk_t do
    hvld[p][u] & ht[p][u].holder & ht[p][u].wake & ht[p][u].line = l
  end;
end;

-- A woken waiter goes after the woken parked entries of its line
function h_snp_woken(p : pair_t; l : line_t) : boolean;
begin
  return exists u : trk_t do
    hvld[p][u] & ht[p][u].park & ht[p][u].wake & ht[p][u].line = l
  end;
end;

procedure h_lreq(p : pair_t; op : op_t; t : trk_t; nh : boolean);
begin
  up_send(p, V_REQ, op, ht[p][t].line, t, 0, CI, 0, nh);
end;

procedure h_to_req(p : pair_t; t : trk_t; op : op_t; c : cst_t; v : ver_t);
begin
  fsend(p, op, ht[p][t].line, hbnode(p), anode(ht[p][t].req), t, c, false, false, v);
end;

-- Grant and arm fast release on CompAck
procedure h_grant(p : pair_t; t : trk_t; op : op_t; c : cst_t; v : ver_t);
begin
  h_to_req(p, t, op, c, v);
  ht[p][t].st := H_ACK;
  ht[p][t].frel := true;
  undefine ht[p][t].dat;
  undefine ht[p][t].cst;
end;

-- -----------------------------------------------------------------------------
-- Home proxy: local requests on a free line (H_IDLE rows)
-- -----------------------------------------------------------------------------

procedure h_req_idle(p : pair_t; t : trk_t);
var l : line_t; a : agent_t;
begin
  l := ht[p][t].line;
  a := ht[p][t].req;
  ht[p][t].holder := true;
  cov_hidle(ht[p][t].op, ht[p][t].owned);
  switch ht[p][t].op
    case O_RDS:
      h_lreq(p, O_RDS, t, false);
      ht[p][t].st := H_RD;
    case O_RDU:
      h_lreq(p, O_RDU, t, false);
      bcast(p, t, O_SNPU, l, anode(a));
      ht[p][t].st := H_RU;
    case O_CLU:
      h_lreq(p, O_CLU, t, false);
      bcast(p, t, O_SNPU, l, anode(a));
      ht[p][t].st := H_RU;
    case O_WB:
      if ht[p][t].owned then
        bcast(p, t, O_SNPU, l, anode(a));
        ht[p][t].st := H_WBO;
      else
        h_to_req(p, t, O_WRGO, CI, 0);
        ht[p][t].st := H_WB;
      end;
    case O_EVICT:
      h_to_req(p, t, O_COMP, CI, 0);
      h_lreq(p, O_EVICT, t, false);
      h_free(p, t);
  end;
end;

-- -----------------------------------------------------------------------------
-- Home proxy: peer snoops, keyed by the holder's state
-- -----------------------------------------------------------------------------

procedure h_snp(p : pair_t; key : hst_t; h : trk_t; e : trk_t);
var l : line_t; op : op_t; bop : op_t;
begin
  l := ht[p][e].line;
  op := ht[p][e].op;
  if op = O_SNPS then bop := O_SNPS; else bop := O_SNPU; end;
  cov_hsnp(key, op);
  switch key
    case H_IDLE, H_RD, H_RU_S, H_DONE:
      if h = e then
        ht[p][e].holder := true;
      end;
      ht[p][e].st := SI_SNP;
      ht[p][e].park := false;
      undefine ht[p][e].pon;
      bcast(p, e, bop, l, N_NONE);
    case H_RU, H_RU_LD, H_RU_LC, H_RU_LO, H_OL, H_ACK, H_WB, H_WBO:
      ht[p][e].st := H_IDLE;
      ht[p][e].park := true;
      ht[p][e].pon := h;
    case H_RU_D:
      ht[p][h].st := H_RU_DX;
      ht[p][h].peer := ht[p][e].peer;
      bcast(p, h, O_SNPU, l, N_NONE);
      h_free(p, e);
    case H_WBL:
      up_send(p, V_DAT, O_SNPRSPDATA, l, h, ht[p][e].peer, CI, ht[p][h].dat, false);
      undefine ht[p][h].dat;
      ht[p][h].st := H_DONE;
      h_free(p, e);
  else
    error "home proxy: snoop without a row";
  end;
end;

-- -----------------------------------------------------------------------------
-- Home proxy: responses and resends
-- -----------------------------------------------------------------------------

procedure h_rsp(p : pair_t; t : trk_t; op : op_t; c : cst_t; v : ver_t; strk : trk_t);
var st : hst_t;
begin
  st := ht[p][t].st;
  cov_hrsp(st, op);
  switch st
    case H_RD:
      switch op
        case O_COMPDATA:
          h_grant(p, t, O_COMPDATA, c, v);
        case O_OWNED:
          bcast(p, t, O_SNPS, ht[p][t].line, anode(ht[p][t].req));
          ht[p][t].st := H_OL;
      else error "H_RD: unexpected message";
      end;
    case H_RU:
      switch op
        case O_COMPDATA:
          ht[p][t].dat := v;
          ht[p][t].cst := c;
          ht[p][t].st := H_RU_LD;
        case O_COMP:
          ht[p][t].cst := c;
          ht[p][t].st := H_RU_LC;
        case O_OWNED:
          ht[p][t].st := H_RU_LO;
        case O_SNPRSP:
          ht[p][t].st := H_RU_S;
          h_wake(p, t);
        case O_SNPRSPDATA:
          ht[p][t].dat := v;
          ht[p][t].st := H_RU_D;
          h_wake(p, t);
      else error "H_RU: unexpected message";
      end;
    case H_RU_LD:
      switch op
        case O_SNPRSP:
          h_grant(p, t, O_COMPDATA, ht[p][t].cst, ht[p][t].dat);
      else error "H_RU_LD: unexpected message";
      end;
    case H_RU_LC:
      switch op
        case O_SNPRSP:
          h_grant(p, t, O_COMP, ht[p][t].cst, 0);
        case O_SNPRSPDATA:
          h_grant(p, t, O_COMPDATA, CM, v);
      else error "H_RU_LC: unexpected message";
      end;
    case H_RU_LO:
      switch op
        case O_SNPRSP:
          ht[p][t].resend := true;
          ht[p][t].st := H_RU_S;
          h_wake(p, t);
        case O_SNPRSPDATA:
          h_grant(p, t, O_COMPDATA, CM, v);
      else error "H_RU_LO: unexpected message";
      end;
    case H_RU_S:
      switch op
        case O_COMPDATA:
          h_grant(p, t, O_COMPDATA, c, v);
        case O_COMP:
          h_grant(p, t, O_COMP, c, 0);
        case O_OWNED:
          ht[p][t].resend := true;
      else error "H_RU_S: unexpected message";
      end;
    case H_RU_D:
      switch op
        case O_OWNED:
          h_grant(p, t, O_COMPDATA, CM, ht[p][t].dat);
        case O_COMP:
          h_grant(p, t, O_COMPDATA, CM, ht[p][t].dat);
      else error "H_RU_D: unexpected message";
      end;
    case H_RU_DX:
      switch op
        case O_SNPRSP:
          up_send(p, V_DAT, O_SNPRSPDATA, ht[p][t].line, t, ht[p][t].peer, CI,
                  ht[p][t].dat, false);
          undefine ht[p][t].dat;
          ht[p][t].st := H_RU_S;
      else error "H_RU_DX: unexpected message";
      end;
    case H_OL:
      switch op
        case O_SNPRSPDATA:
          h_grant(p, t, O_COMPDATA, CO, v);
        case O_SNPRSP:
          ht[p][t].resend := true;
          ht[p][t].st := H_RD;
          h_wake(p, t);
      else error "H_OL: unexpected message";
      end;
    case H_WBO:
      switch op
        case O_SNPRSP:
          h_to_req(p, t, O_WRGO, CI, 0);
          ht[p][t].st := H_WB;
      else error "H_WBO: unexpected message";
      end;
    case H_WB:
      switch op
        case O_WRDATA:
          ht[p][t].dat := v;
          ht[p][t].resend := true;
          ht[p][t].st := H_WBL;
      else error "H_WB: unexpected message";
      end;
    case H_WBL:
      switch op
        case O_WRGO:
          up_send(p, V_DAT, O_WRDATA, ht[p][t].line, t, strk, CM, ht[p][t].dat, false);
          h_free(p, t);
        case O_STALE:
          h_free(p, t);
      else error "H_WBL: unexpected message";
      end;
    case H_DONE:
      switch op
        case O_STALE:
          h_free(p, t);
      else error "H_DONE: unexpected message";
      end;
    case SI_SNP:
      switch op
        case O_SNPRSP:
          up_send(p, V_RSP, O_SNPRSP, ht[p][t].line, t, ht[p][t].peer, c, 0, false);
          h_free(p, t);
        case O_SNPRSPDATA:
          up_send(p, V_DAT, O_SNPRSPDATA, ht[p][t].line, t, ht[p][t].peer, c, v, false);
          h_free(p, t);
      else error "SI_SNP: unexpected message";
      end;
  else
    error "home proxy: message in a state without rows";
  end;
end;

procedure h_resend(p : pair_t; t : trk_t);
begin
  ht[p][t].resend := false;
  cov_hresend(ht[p][t].st);
  switch ht[p][t].st
    case H_RD:
      h_lreq(p, O_RDS, t, true);
    case H_RU_S:
      h_lreq(p, O_RDU, t, true);
    case H_WBL:
      h_lreq(p, O_WB, t, false);
    case H_DONE:
      h_lreq(p, O_WB, t, false);
  else
    error "home proxy: resend without a row";
  end;
end;

-- -----------------------------------------------------------------------------
-- Agent-proxy tracker helpers
-- -----------------------------------------------------------------------------

function a_holder(p : pair_t; l : line_t; self : trk_t) : trk_t;
begin
  for t : trk_t do
    if avld[p][t] & t != self then
      if at[p][t].holder & at[p][t].line = l then
        return t;
      end;
    end;
  end;
  return self;
end;

function a_free_req(p : pair_t) : trk_t;
begin
  for t : rtrk_t do
    if !avld[p][t] then
      return t;
    end;
  end;
  return 2;
end;

procedure a_new(p : pair_t; t : trk_t; l : line_t);
begin
  undefine at[p][t];
  avld[p][t] := true;
  at[p][t].st := A_IDLE;
  at[p][t].line := l;
  at[p][t].holder := false;
  at[p][t].wait := false;
  at[p][t].park := false;
  at[p][t].wake := false;
  at[p][t].resend := false;
  at[p][t].retry := false;
  at[p][t].arr := false;
  at[p][t].nh := false;
end;

procedure a_wake(p : pair_t; t : trk_t);
begin
  for u : trk_t do
    if avld[p][u] then
      if at[p][u].park & at[p][u].pon = t then
        at[p][u].wake := true;
      end;
    end;
  end;
end;

procedure a_free(p : pair_t; t : trk_t);
var l : line_t; passed : boolean;
begin
  l := at[p][t].line;
  a_wake(p, t);
  passed := false;
  if at[p][t].holder then
    for u : trk_t do
      if avld[p][u] & u != t & !passed then
        if at[p][u].park & at[p][u].pon = t & at[p][u].line = l then
          at[p][u].holder := true;
          passed := true;
        end;
      end;
    end;
    for u : trk_t do
      if avld[p][u] & u != t & !passed then
        if at[p][u].wait & at[p][u].line = l then
          at[p][u].wait := false;
          at[p][u].holder := true;
          at[p][u].wake := true;
          passed := true;
        end;
      end;
    end;
  end;
  avld[p][t] := false;
  undefine at[p][t];
end;

function a_hold_wake(p : pair_t; l : line_t) : boolean;
begin
  return exists u : trk_t do
    avld[p][u] & at[p][u].holder & at[p][u].wake & at[p][u].line = l
  end;
end;

function a_snp_woken(p : pair_t; l : line_t) : boolean;
begin
  return exists u : trk_t do
    avld[p][u] & at[p][u].park & at[p][u].wake & at[p][u].line = l
  end;
end;

-- The tag of an invalid, unpinned way is left undefined, so it does not
-- split states
function sf_tag_is(p : pair_t; l : line_t) : boolean;
begin
  return !isundefined(sf[p].tag) & sf[p].tag = l;
end;

-- Filter state of a line; a pending victim reads as not held here because
-- hardware parks anything that finds it
function a_fst(p : pair_t; l : line_t) : fst_t;
begin
  if sf_tag_is(p, l) & !sf[p].pend then
    return sf[p].st;
  else
    return FI;
  end;
end;

function a_pending(p : pair_t; l : line_t) : boolean;
begin
  return sf[p].pend & sf_tag_is(p, l);
end;

-- A request that must allocate finds the only way pinned by another line
function a_no_way(p : pair_t; l : line_t) : boolean;
begin
  return sf[p].pin & !sf_tag_is(p, l);
end;

procedure sf_set(p : pair_t; l : line_t; f : fst_t; pin : boolean);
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

-- SF_ALLOC: an invalid way or the line's own way is taken, otherwise the
-- valid unpinned way becomes a pending victim and is back-invalidated.
-- Returns true when a victim was taken.
function sf_alloc(p : pair_t; t : rtrk_t) : boolean;
var l : line_t;
begin
  l := at[p][t].line;
  assert !sf[p].pin | sf_tag_is(p, l) "allocation into a pinned way";
  if sf_tag_is(p, l) | sf[p].st = FI then
    if !sf_tag_is(p, l) then
      sf_set(p, l, FI, true);
    else
      sf[p].pin := true;
    end;
    return false;
  else
    at[p][t].vline := sf[p].tag;
    sf[p].pend := true;
    sf[p].pin := true;
    sf[p].owner := t;
    dn_send(p, V_SNP, O_BINV, sf[p].tag, t, 0, CI, 0);
    return true;
  end;
end;

procedure sf_vicdone(p : pair_t; t : rtrk_t);
begin
  sf_set(p, at[p][t].line, FI, true);
  a_wake(p, t);
  undefine at[p][t].vline;
  undefine at[p][t].vdat;
end;

procedure a_to_home(p : pair_t; t : trk_t; op : op_t; l : line_t; c : cst_t;
                    d : boolean; v : ver_t);
begin
  fsend(0, op, l, abnode(p), N_HOME, t, c, d, false, v);
end;

-- Link answer to the peer tracker, then the parked CompAck once it is sent
procedure a_grant_dat(p : pair_t; t : trk_t; c : cst_t; v : ver_t);
begin
  dn_send(p, V_DAT, O_COMPDATA, at[p][t].line, t, at[p][t].peer, c, v);
  a_to_home(p, t, O_COMPACK, at[p][t].line, CI, false, 0);
  a_free(p, t);
end;

procedure a_grant_rsp(p : pair_t; t : trk_t; op : op_t; c : cst_t);
begin
  dn_send(p, V_RSP, op, at[p][t].line, t, at[p][t].peer, c, 0);
  a_to_home(p, t, O_COMPACK, at[p][t].line, CI, false, 0);
  a_free(p, t);
end;

procedure a_lrsp(p : pair_t; t : trk_t; op : op_t; c : cst_t);
begin
  dn_send(p, V_RSP, op, at[p][t].line, t, at[p][t].peer, c, 0);
end;

-- -----------------------------------------------------------------------------
-- Agent proxy: peer requests on a free line (A_IDLE rows)
-- -----------------------------------------------------------------------------

procedure a_req_idle(p : pair_t; t : rtrk_t);
var l : line_t; f : fst_t; op : op_t; vic : boolean;
begin
  l := at[p][t].line;
  op := at[p][t].op;
  f := a_fst(p, l);
  at[p][t].holder := true;
  vic := false;
  cov_aidle(op, at[p][t].nh, f);
  if at[p][t].nh then
    if op = O_RDS then
      vic := sf_alloc(p, t);
      a_to_home(p, t, O_RDS, l, CI, false, 0);
      if vic then at[p][t].st := A_RD_V; else at[p][t].st := A_RDS; end;
    else
      vic := sf_alloc(p, t);
      a_to_home(p, t, O_RDU, l, CI, false, 0);
      if vic then at[p][t].st := A_RD_V; else at[p][t].st := A_RD; end;
    end;
    return;
  end;
  switch op
    case O_RDS:
      switch f
        case FI:
          vic := sf_alloc(p, t);
          a_to_home(p, t, O_RDS, l, CI, false, 0);
          if vic then at[p][t].st := A_RD_V; else at[p][t].st := A_RD; end;
        case FS:
          sf_set(p, l, FS, true);
          a_to_home(p, t, O_RDS, l, CI, false, 0);
          at[p][t].st := A_RDS;
        case FO:
          a_lrsp(p, t, O_OWNED, CI);
          a_free(p, t);
        case FE:
          a_lrsp(p, t, O_OWNED, CI);
          a_free(p, t);
      end;
    case O_RDU:
      switch f
        case FI:
          vic := sf_alloc(p, t);
          a_to_home(p, t, O_RDU, l, CI, false, 0);
          if vic then at[p][t].st := A_RD_V; else at[p][t].st := A_RD; end;
        case FS:
          sf_set(p, l, FS, true);
          a_to_home(p, t, O_RDU, l, CI, false, 0);
          at[p][t].st := A_RD;
        case FO:
          sf_set(p, l, FO, true);
          a_to_home(p, t, O_CLU, l, CI, false, 0);
          at[p][t].st := A_CUO;
        case FE:
          a_lrsp(p, t, O_OWNED, CI);
          a_free(p, t);
      end;
    case O_CLU:
      switch f
        case FI:
          vic := sf_alloc(p, t);
          a_to_home(p, t, O_RDU, l, CI, false, 0);
          if vic then at[p][t].st := A_RD_V; else at[p][t].st := A_RD; end;
        case FS:
          sf_set(p, l, FS, true);
          a_to_home(p, t, O_CLU, l, CI, false, 0);
          at[p][t].st := A_CU;
        case FO:
          sf_set(p, l, FO, true);
          a_to_home(p, t, O_CLU, l, CI, false, 0);
          at[p][t].st := A_CU;
        case FE:
          a_lrsp(p, t, O_COMP, CM);
          a_free(p, t);
      end;
    case O_WB:
      switch f
        case FI:
          a_lrsp(p, t, O_STALE, CI);
          a_free(p, t);
        case FS:
          a_lrsp(p, t, O_STALE, CI);
          a_free(p, t);
        case FO:
          sf_set(p, l, FO, true);
          a_to_home(p, t, O_WB, l, CI, false, 0);
          at[p][t].st := A_WB;
        case FE:
          sf_set(p, l, FE, true);
          a_to_home(p, t, O_WB, l, CI, false, 0);
          at[p][t].st := A_WB;
      end;
    case O_EVICT:
      if f = FE then
        sf_set(p, l, FI, false);
      end;
      a_free(p, t);
  else
    error "agent proxy: request without a row";
  end;
end;

-- -----------------------------------------------------------------------------
-- Agent proxy: local snoops, keyed by the holder's state
-- -----------------------------------------------------------------------------

procedure a_snp(p : pair_t; key : ast_t; h : trk_t; e : trk_t);
var l : line_t; f : fst_t; op : op_t; lop : op_t; nxt : ast_t; pin : boolean;
begin
  l := at[p][e].line;
  op := at[p][e].op;
  f := a_fst(p, l);
  cov_asnp(key, op, f);
  switch key
    case A_IDLE, A_RD, A_RDS, A_CU, A_CUO, A_RD_V, A_RD_VR, A_RD_VG:
      if key = A_IDLE then
        nxt := SO_SNP;
        pin := false;
      else
        nxt := SO_SNPP;
        pin := true;
      end;
      if (key = A_RD_V | key = A_RD_VR | key = A_RD_VG) & f != FI then
        error "agent proxy: snoop hit for a line that is not in the filter yet";
      end;
      if f = FI | (op = O_SNPS & f = FS) then
        if f = FI then
          fsend(0, O_SNPRSP, l, abnode(p), N_HOME, 0, CI, false, false, 0);
        else
          fsend(0, O_SNPRSP, l, abnode(p), N_HOME, 0, CS, false, false, 0);
        end;
        a_free(p, e);
      else
        if op = O_SNPS then lop := O_SNPS; else lop := O_SNPU; end;
        sf_set(p, l, f, true);
        if h = e then
          at[p][e].holder := true;
        end;
        at[p][e].park := false;
        at[p][e].st := nxt;
        dn_send(p, V_SNP, lop, l, e, 0, CI, 0);
      end;
    case A_WB, A_WBD:
      at[p][e].st := A_IDLE;
      at[p][e].park := true;
      at[p][e].pon := h;
  else
    error "agent proxy: snoop without a row";
  end;
end;

-- -----------------------------------------------------------------------------
-- Agent proxy: responses and resends
-- -----------------------------------------------------------------------------

procedure a_rsp(p : pair_t; t : trk_t; op : op_t; c : cst_t; v : ver_t);
var st : ast_t; l : line_t;
begin
  st := at[p][t].st;
  l := at[p][t].line;
  cov_arsp(st, op);
  switch st
    case A_RD:
      switch op
        case O_COMPDATA:
          sf_set(p, l, fst_of(c), false);
          a_grant_dat(p, t, c, v);
      else error "A_RD: unexpected message";
      end;
    case A_RDS:
      switch op
        case O_COMPDATA:
          sf_set(p, l, FS, false);
          a_grant_dat(p, t, CS, v);
      else error "A_RDS: unexpected message";
      end;
    case A_CU:
      switch op
        case O_COMP:
          sf_set(p, l, FE, false);
          a_grant_rsp(p, t, O_COMP, CM);
        case O_COMPDATA:
          sf_set(p, l, FE, false);
          a_grant_dat(p, t, c, v);
      else error "A_CU: unexpected message";
      end;
    case A_CUO:
      switch op
        case O_COMP:
          sf_set(p, l, FE, false);
          a_grant_rsp(p, t, O_OWNED, CI);
        case O_COMPDATA:
          sf_set(p, l, FE, false);
          a_grant_dat(p, t, c, v);
      else error "A_CUO: unexpected message";
      end;
    case A_RD_V:
      switch op
        case O_SNPRSP:
          sf_vicdone(p, t);
          at[p][t].st := A_RD;
        case O_SNPRSPDATA:
          at[p][t].vdat := v;
          at[p][t].resend := true;
          at[p][t].st := A_RD_VR;
        case O_COMPDATA:
          at[p][t].dat := v;
          at[p][t].cst := c;
          at[p][t].st := A_DV;
      else error "A_RD_V: unexpected message";
      end;
    case A_RD_VR:
      switch op
        case O_COMPDATA:
          at[p][t].dat := v;
          at[p][t].cst := c;
          at[p][t].st := A_DV_R;
      else error "A_RD_VR: unexpected message";
      end;
    case A_RD_VG:
      switch op
        case O_WRGO:
          a_to_home(p, t, O_WRDATA, at[p][t].vline, CM, true, at[p][t].vdat);
          sf_vicdone(p, t);
          at[p][t].st := A_RD;
        case O_COMPDATA:
          at[p][t].dat := v;
          at[p][t].cst := c;
          at[p][t].st := A_DV_G;
      else error "A_RD_VG: unexpected message";
      end;
    case A_DV:
      switch op
        case O_SNPRSP:
          sf_set(p, l, FE, false);
          a_wake(p, t);
          a_grant_dat(p, t, at[p][t].cst, at[p][t].dat);
        case O_SNPRSPDATA:
          at[p][t].vdat := v;
          at[p][t].resend := true;
          at[p][t].st := A_DV_R;
      else error "A_DV: unexpected message";
      end;
    case A_DV_G:
      switch op
        case O_WRGO:
          a_to_home(p, t, O_WRDATA, at[p][t].vline, CM, true, at[p][t].vdat);
          sf_vicdone(p, t);
          at[p][t].resend := true;
          at[p][t].st := A_DV2;
      else error "A_DV_G: unexpected message";
      end;
    case A_WB:
      switch op
        case O_WRGO:
          a_lrsp(p, t, O_WRGO, CI);
          at[p][t].st := A_WBD;
      else error "A_WB: unexpected message";
      end;
    case A_WBD:
      switch op
        case O_WRDATA:
          a_to_home(p, t, O_WRDATA, l, c, dirty(c), v);
          sf_set(p, l, FI, false);
          a_free(p, t);
      else error "A_WBD: unexpected message";
      end;
    case SO_SNP, SO_SNPP:
      switch op
        case O_SNPRSP:
          fsend(0, O_SNPRSP, l, abnode(p), N_HOME, 0, c, false, false, 0);
          sf_set(p, l, fst_of(c), st = SO_SNPP);
          a_free(p, t);
        case O_SNPRSPDATA:
          fsend(0, O_SNPRSPDATA, l, abnode(p), N_HOME, 0, c, true, false, v);
          sf_set(p, l, fst_of(c), st = SO_SNPP);
          a_free(p, t);
      else error "SO_SNP: unexpected message";
      end;
  else
    error "agent proxy: message in a state without rows";
  end;
end;

procedure a_resend(p : pair_t; t : trk_t);
begin
  at[p][t].resend := false;
  cov_aresend(at[p][t].st);
  switch at[p][t].st
    case A_RD_VR:
      a_to_home(p, t, O_WB, at[p][t].vline, CI, false, 0);
      at[p][t].st := A_RD_VG;
    case A_DV_R:
      a_to_home(p, t, O_WB, at[p][t].vline, CI, false, 0);
      at[p][t].st := A_DV_G;
    case A_DV2:
      sf_set(p, at[p][t].line, FE, false);
      a_grant_dat(p, t, at[p][t].cst, at[p][t].dat);
  else
    error "agent proxy: resend without a row";
  end;
end;

-- A new or retried peer request: hardware checks, then the rows
procedure a_req_enter(p : pair_t; t : rtrk_t);
var l : line_t; h : trk_t;
begin
  l := at[p][t].line;
  h := a_holder(p, l, t);
  at[p][t].retry := false;
  if h != t then
    cov_await(at[p][t].op, at[p][t].nh, a_fst(p, l));
    at[p][t].wait := true;
  elsif a_pending(p, l) then
    at[p][t].park := true;
    at[p][t].pon := sf[p].owner;
  elsif a_fst(p, l) = FI & at[p][t].op != O_WB & at[p][t].op != O_EVICT
        & a_no_way(p, l) then
    at[p][t].retry := true;
  else
    a_req_idle(p, t);
  end;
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

startstate
begin
  census();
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
  undefine up_req;
  undefine up_rsp;
  undefine up_dat;
  undefine dn_snp;
  undefine dn_rsp;
  undefine dn_dat;
  for p : pair_t do
    up_req[p].cnt := 0;
    up_rsp[p].cnt := 0;
    up_dat[p].cnt := 0;
    dn_snp[p].cnt := 0;
    dn_rsp[p].cnt := 0;
    dn_dat[p].cnt := 0;
  end;
  undefine ht;
  undefine at;
  undefine cb;
  for p : pair_t do
    for t : trk_t do
      hvld[p][t] := false;
      avld[p][t] := false;
      cb[p][t].act := false;
    end;
    undefine sf[p];
    sf[p].st := FI;
    sf[p].pin := false;
    sf[p].pend := false;
  end;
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
      case O_RDS, O_RDU, O_CLU:
        assert home[l].qcnt < 3 "home: request queue overflow";
        home[l].q[home[l].qcnt].n := n;
        home[l].q[home[l].qcnt].op := m.op;
        home[l].q[home[l].qcnt].id := m.id;
        home[l].qcnt := home[l].qcnt + 1;
      case O_WB:
        -- a writeback is answered at once, also while the line is busy
        assert !home[l].wbw[n] "home: second writeback";
        home_send(l, O_WRGO, n, m.id, CI, 0);
        home[l].wbw[n] := true;
        home[l].wbok[n] := owner(home[l].dir[n]) | (home[l].act & home[l].areq = n);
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
        assert home[l].wbw[n] "home: unexpected WrData";
        if m.dirty then
          -- ownership is judged when the writeback is accepted, because a
          -- snoop answer can overtake the data; the requester of the open
          -- transaction may already hold a line forwarded to it
          assert home[l].wbok[n] "home: dirty WrData from a non-owner";
          home[l].mem := m.ver;
        end;
        home[l].dir[n] := CI;
        home[l].wbw[n] := false;
        home[l].wbok[n] := false;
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
-- Rules: home proxy (sockets 1 and 2)
-- -----------------------------------------------------------------------------

function h_room(p : pair_t) : boolean;
begin
  return fab_room(p, 3) & lq_room(up_req[p]) & lq_room(up_rsp[p])
         & lq_room(up_dat[p]);
end;

function agent_at(n : node_t) : agent_t;
begin
  switch n
    case N_A0: return 0;
    case N_A1: return 1;
    case N_A2: return 2;
  else return 3;
  end;
end;

ruleset p : pair_t; i : fidx_t do
  rule "home proxy fabric message"
    i < fab[p].cnt & fab[p].m[i].dst = hbnode(p) & h_room(p)
    & !h_hold_wake(p, fab[p].m[i].line)
    & (h_free_req(p) != 2
       | !(fab[p].m[i].op = O_RDS | fab[p].m[i].op = O_RDU | fab[p].m[i].op = O_CLU
           | fab[p].m[i].op = O_WB | fab[p].m[i].op = O_EVICT))
  ==>
  var m : fmsg_t; t : trk_t; h : trk_t;
  begin
    m := fab[p].m[i];
    fdel(p, i);
    switch m.op
      case O_RDS, O_RDU, O_CLU, O_WB, O_EVICT:
        t := h_free_req(p);
        h_new(p, t, m.line);
        ht[p][t].op := m.op;
        ht[p][t].owned := m.owned;
        ht[p][t].req := agent_at(m.src);
        h := h_holder(p, m.line, t);
        if h != t then
          cov_hwait(m.op, m.owned);
          ht[p][t].wait := true;
        else
          h_req_idle(p, t);
        end;
      case O_COMPACK:
        -- fast release armed by the grant
        assert hvld[p][m.id] & ht[p][m.id].frel "home proxy: CompAck without a grant";
        h_free(p, m.id);
      case O_WRDATA, O_SNPRSP, O_SNPRSPDATA:
        assert hvld[p][m.id] "home proxy: answer for a free tracker";
        h_rsp(p, m.id, m.op, m.cst, m.ver, 0);
    else
      error "home proxy: unexpected fabric message";
    end;
  end;
endruleset;

ruleset p : pair_t do

  rule "home proxy link snoop"
    dn_snp[p].cnt > 0 & !hvld[p][2] & h_room(p)
    & !h_hold_wake(p, dn_snp[p].m[0].line)
  ==>
  var m : lmsg_t; h : trk_t; key : hst_t;
  begin
    m := dn_snp[p].m[0];
    lpop(dn_snp[p]);
    h_new(p, 2, m.line);
    ht[p][2].op := m.op;
    ht[p][2].peer := m.strk;
    h := h_holder(p, m.line, 2);
    if h != 2 & ht[p][h].arr then
      -- hardware: a response for the holder is already in
      ht[p][2].park := true;
      ht[p][2].pon := h;
    else
      if h != 2 then key := ht[p][h].st; else key := H_IDLE; end;
      h_snp(p, key, h, 2);
    end;
  end;

  rule "home proxy link response"
    dn_rsp[p].cnt > 0 & h_room(p)
  ==>
  var m : lmsg_t;
  begin
    m := dn_rsp[p].m[0];
    lpop(dn_rsp[p]);
    assert hvld[p][m.dtrk] "home proxy: link response for a free tracker";
    ht[p][m.dtrk].arr := false;
    h_rsp(p, m.dtrk, m.op, m.cst, m.ver, m.strk);
  end;

  rule "home proxy link data"
    dn_dat[p].cnt > 0 & h_room(p)
  ==>
  var m : lmsg_t;
  begin
    m := dn_dat[p].m[0];
    lpop(dn_dat[p]);
    assert hvld[p][m.dtrk] "home proxy: link data for a free tracker";
    ht[p][m.dtrk].arr := false;
    h_rsp(p, m.dtrk, m.op, m.cst, m.ver, m.strk);
  end;

endruleset;

ruleset p : pair_t; t : trk_t do

  rule "home proxy wake"
    hvld[p][t] & h_room(p) & ht[p][t].wake
    & (ht[p][t].park | !h_snp_woken(p, ht[p][t].line))
  ==>
  var h : trk_t; key : hst_t;
  begin
    ht[p][t].wake := false;
    if ht[p][t].park then
      ht[p][t].park := false;
      undefine ht[p][t].pon;
      h := h_holder(p, ht[p][t].line, t);
      if h != t & ht[p][h].arr then
        ht[p][t].park := true;
        ht[p][t].pon := h;
      else
        if h != t then key := ht[p][h].st; else key := H_IDLE; end;
        h_snp(p, key, h, t);
      end;
    else
      h_req_idle(p, t);
    end;
  end;

  rule "home proxy resend"
    hvld[p][t] & h_room(p) & ht[p][t].resend
  ==>
  begin
    h_resend(p, t);
  end;

endruleset;

-- -----------------------------------------------------------------------------
-- Rules: agent proxy (socket 0)
-- -----------------------------------------------------------------------------

function a_room(p : pair_t) : boolean;
begin
  return fab_room(0, 3) & lq_room(dn_snp[p]) & lq_room(dn_rsp[p])
         & lq_room(dn_dat[p]);
end;

-- A retried request that would only be put back again
function a_blocked(p : pair_t; t : rtrk_t) : boolean;
var l : line_t;
begin
  l := at[p][t].line;
  return a_holder(p, l, t) = t & !a_pending(p, l) & a_fst(p, l) = FI
         & a_no_way(p, l);
end;

ruleset p : pair_t do

  rule "agent proxy link request"
    up_req[p].cnt > 0 & a_free_req(p) != 2 & a_room(p)
    & !a_hold_wake(p, up_req[p].m[0].line)
  ==>
  var m : lmsg_t; t : trk_t;
  begin
    m := up_req[p].m[0];
    lpop(up_req[p]);
    t := a_free_req(p);
    a_new(p, t, m.line);
    at[p][t].op := m.op;
    at[p][t].nh := m.nh;
    at[p][t].peer := m.strk;
    a_req_enter(p, t);
  end;

  rule "agent proxy link response"
    up_rsp[p].cnt > 0 & a_room(p)
  ==>
  var m : lmsg_t;
  begin
    m := up_rsp[p].m[0];
    lpop(up_rsp[p]);
    assert avld[p][m.dtrk] "agent proxy: link response for a free tracker";
    at[p][m.dtrk].arr := false;
    a_rsp(p, m.dtrk, m.op, m.cst, m.ver);
  end;

  rule "agent proxy link data"
    up_dat[p].cnt > 0 & a_room(p)
  ==>
  var m : lmsg_t;
  begin
    m := up_dat[p].m[0];
    lpop(up_dat[p]);
    assert avld[p][m.dtrk] "agent proxy: link data for a free tracker";
    at[p][m.dtrk].arr := false;
    a_rsp(p, m.dtrk, m.op, m.cst, m.ver);
  end;

endruleset;

ruleset p : pair_t; i : fidx_t do
  rule "agent proxy fabric message"
    i < fab[0].cnt & fab[0].m[i].dst = abnode(p) & a_room(p)
    & !a_hold_wake(p, fab[0].m[i].line)
    & (!avld[p][2]
       | !(fab[0].m[i].op = O_SNPS | fab[0].m[i].op = O_SNPU
           | fab[0].m[i].op = O_SNPFS | fab[0].m[i].op = O_SNPFU))
  ==>
  var m : fmsg_t; h : trk_t; key : ast_t;
  begin
    m := fab[0].m[i];
    fdel(0, i);
    switch m.op
      case O_SNPS, O_SNPU, O_SNPFS, O_SNPFU:
        a_new(p, 2, m.line);
        if m.op = O_SNPS | m.op = O_SNPFS then
          at[p][2].op := O_SNPS;
        else
          at[p][2].op := O_SNPU;
        end;
        h := a_holder(p, m.line, 2);
        if h != 2 & at[p][h].arr then
          at[p][2].park := true;
          at[p][2].pon := h;
        elsif a_pending(p, m.line) then
          at[p][2].park := true;
          at[p][2].pon := sf[p].owner;
        else
          if h != 2 then key := at[p][h].st; else key := A_IDLE; end;
          a_snp(p, key, h, 2);
        end;
      case O_COMPDATA, O_COMP, O_WRGO:
        assert avld[p][m.id] "agent proxy: home answer for a free tracker";
        a_rsp(p, m.id, m.op, m.cst, m.ver);
    else
      error "agent proxy: unexpected fabric message";
    end;
  end;
endruleset;

ruleset p : pair_t; t : trk_t do

  rule "agent proxy wake"
    avld[p][t] & a_room(p) & at[p][t].wake
    & (at[p][t].park | !a_snp_woken(p, at[p][t].line))
  ==>
  var h : trk_t; key : ast_t; l : line_t;
  begin
    at[p][t].wake := false;
    l := at[p][t].line;
    if at[p][t].park & t = 2 then
      at[p][t].park := false;
      undefine at[p][t].pon;
      h := a_holder(p, l, t);
      if h != t & at[p][h].arr then
        at[p][t].park := true;
        at[p][t].pon := h;
      elsif a_pending(p, l) then
        at[p][t].park := true;
        at[p][t].pon := sf[p].owner;
      else
        if h != t then key := at[p][h].st; else key := A_IDLE; end;
        a_snp(p, key, h, t);
      end;
    else
      at[p][t].park := false;
      undefine at[p][t].pon;
      a_req_enter(p, t);
    end;
  end;

  rule "agent proxy retry"
    t != 2 & avld[p][t] & a_room(p) & at[p][t].retry & !a_blocked(p, t)
  ==>
  begin
    a_req_enter(p, t);
  end;

  rule "agent proxy resend"
    avld[p][t] & a_room(p) & at[p][t].resend
  ==>
  begin
    a_resend(p, t);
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
         up_req[p].cnt = 0 & up_rsp[p].cnt = 0 & up_dat[p].cnt = 0
         & dn_snp[p].cnt = 0 & dn_rsp[p].cnt = 0 & dn_dat[p].cnt = 0
         & (forall t : trk_t do !hvld[p][t] & !avld[p][t] end)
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
    if avld[p][t] then
      if at[p][t].line = l & at[p][t].holder then return true; end;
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
