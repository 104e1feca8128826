// =============================================================================
// rw_tb_agent.svh
// Caching agent model with MOESI state
// =============================================================================

class rw_tb_agent;

  typedef struct {
    int       uid;
    tb_aop_e  aop;
    rw_op_e   req;
    rw_fid_t  id;
    rw_node_t tgt;
    bit       lost;
    bit       store_after;
    bit       ack_wait;
    longint   t_start;
  } txn_t;

  // A CompAck held for a bridge whose reset has ended since is lost in the
  // fabric, so the agent finishes when it is due without sending it
  typedef struct {
    longint   due;
    rw_addr_t addr;
    tb_msg_t  msg;
    bit       lost;
  } ack_t;

  int sid;
  int aid;
  int gidx;
  rw_tb_socket sock;
  rw_tb_ref ref_m;

  // Knobs
  int ack_delay_max;
  int max_outstanding;
  int pass_owned_pct;
  bit allow_poison;
  int poisoned;

  // Random lines folded onto fold_sets filter sets of each home (+fold_sets),
  // so that the peer's copies overflow those sets
  int fold_sets;

  rw_cst_e st[rw_addr_t];
  int unsigned ver[rw_addr_t];
  txn_t txn[rw_addr_t];
  rw_addr_t id_line[rw_fid_t];
  tb_op_t ops[$];
  ack_t acks[$];
  int unsigned id_next;

  function new(rw_tb_socket parent, rw_tb_ref model, int socket, int agent);
    int sets;
    sock            = parent;
    ref_m           = model;
    sid             = socket;
    aid             = agent;
    gidx            = sid * N_AGENT + aid;
    ack_delay_max   = 0;
    max_outstanding = 64;
    pass_owned_pct  = 0;
    allow_poison    = 1'b0;
    poisoned        = 0;
    id_next         = 0;
    fold_sets       = 0;
    if ($value$plusargs("fold_sets=%d", sets) && sets > 0) begin
      fold_sets = sets;
      if (sets * SOCKETS > SF_SETS) begin
        ref_m.error($sformatf("+fold_sets=%0d: more sets than the filter has", sets));
      end
    end
  endfunction

  function rw_cst_e state(rw_addr_t addr);
    return st.exists(addr) ? st[addr] : CST_I;
  endfunction

  function void set(rw_addr_t addr, rw_cst_e cst);
    st[addr] = cst;
    ref_m.set_state(gidx, addr, cst);
  endfunction

  function void init_line(rw_addr_t addr, rw_cst_e cst, int unsigned version);
    st[addr]  = cst;
    ver[addr] = version;
    ref_m.set_state(gidx, addr, cst);
  endfunction

  function bit idle();
    return (ops.size() == 0) && (txn.num() == 0) && (acks.size() == 0);
  endfunction

  // Line n of the random pool keeps its home and goes to set n mod W of the
  // first W = fold_sets x SOCKETS sets, with a tag of its own above them
  function rw_addr_t fold(rw_addr_t addr);
    rw_addr_t index;
    rw_addr_t width;
    if (fold_sets == 0 || addr < RAND_BASE || addr >= STREAM_BASE) begin
      return addr;
    end
    index = addr - RAND_BASE;
    width = rw_addr_t'(fold_sets * SOCKETS);
    return RAND_BASE + index % width + (index / width) * rw_addr_t'(SF_SETS * SOCKETS);
  endfunction

  function void push_op(int uid, tb_aop_e op, rw_addr_t addr);
    tb_op_t entry;
    entry.uid     = uid;
    entry.sock    = sid;
    entry.agent   = aid;
    entry.op      = op;
    entry.addr    = fold(addr);
    entry.t_issue = ref_m.now;
    if (entry.addr != addr && ref_m.open_ops.exists(uid)) begin
      ref_m.open_ops[uid].addr = entry.addr;
    end
    ops.push_back(entry);
  endfunction

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  function void step();
    while (acks.size() > 0 && acks[0].due <= ref_m.now) begin
      ack_t ack;
      ack = acks.pop_front();
      if (!ack.lost) begin
        sock.send(ack.msg);
      end
      finish(ack.addr);
    end

    if (txn.num() >= max_outstanding) begin
      return;
    end
    for (int index = 0; index < ops.size() && index < 16; index++) begin
      if (!txn.exists(ops[index].addr)) begin
        tb_op_t entry;
        entry = ops[index];
        ops.delete(index);
        start(entry);
        break;
      end
    end
  endfunction

  function void start(tb_op_t entry);
    rw_addr_t addr;
    rw_cst_e  cst;
    addr = entry.addr;
    cst  = state(addr);
    case (entry.op)
      AOP_RDS: begin
        if (cst_valid(cst)) begin
          ref_m.op_close(entry.uid);
        end else begin
          request(entry, OP_RD_SHARED, 1'b0, 1'b0);
        end
      end
      AOP_RDU, AOP_CLU, AOP_STORE: begin
        if ((cst == CST_M) || (cst == CST_E)) begin
          if (entry.op == AOP_STORE) begin
            do_store(addr);
          end
          ref_m.op_close(entry.uid);
        end else if (cst == CST_O || (cst == CST_S && entry.op != AOP_RDU)) begin
          request(entry, OP_CLEAN_UNIQUE, 1'b0, entry.op == AOP_STORE);
        end else begin
          if (cst == CST_S) begin
            set(addr, CST_I);
          end
          request(entry, OP_RD_UNIQUE, 1'b0, entry.op == AOP_STORE);
        end
      end
      AOP_WB, AOP_EVICT: begin
        if (cst_dirty(cst)) begin
          request(entry, OP_WRITE_BACK, cst == CST_O, 1'b0);
        end else if (cst == CST_E) begin
          set(addr, CST_I);
          request(entry, OP_EVICT, 1'b0, 1'b0);
        end else begin
          if (cst == CST_S) begin
            set(addr, CST_I);
          end
          ref_m.op_close(entry.uid);
        end
      end
      default: begin
        if (cst == CST_S || cst == CST_E) begin
          set(addr, CST_I);
        end
        ref_m.op_close(entry.uid);
      end
    endcase
  endfunction

  function void request(tb_op_t entry, rw_op_e op, bit owned, bit store_after);
    tb_msg_t msg;
    txn_t    t;
    msg       = empty_msg();
    msg.ch    = CH_REQ;
    msg.op    = op;
    msg.addr  = entry.addr;
    msg.src   = rw_node_t'(aid);
    msg.tgt   = (home_of(entry.addr) == sid) ? HOME_NODE : sock.toward(home_of(entry.addr));
    msg.id    = rw_fid_t'({4'(aid), 16'(id_next)});
    msg.owned = owned;
    id_next++;

    t.uid           = entry.uid;
    t.aop           = entry.op;
    t.req           = op;
    t.id            = msg.id;
    t.tgt           = msg.tgt;
    t.lost          = 1'b0;
    t.store_after   = store_after;
    t.ack_wait      = 1'b0;
    t.t_start       = ref_m.now;
    txn[entry.addr] = t;
    id_line[msg.id] = entry.addr;
    sock.send(msg);
  endfunction

  function void do_store(rw_addr_t addr);
    st[addr]  = CST_M;
    ver[addr] = ref_m.store(gidx, addr);
  endfunction

  function void finish(rw_addr_t addr);
    txn_t t;
    t = txn[addr];
    id_line.delete(t.id);
    txn.delete(addr);
    ref_m.request_done(addr, ref_m.now - t.t_start);
    ref_m.op_close(t.uid);
  endfunction

  function void complete_ack(rw_addr_t addr, rw_fid_t dbid);
    tb_msg_t ack;
    ack      = empty_msg();
    ack.ch   = CH_RSP;
    ack.op   = OP_COMP_ACK;
    ack.src  = rw_node_t'(aid);
    ack.tgt  = txn[addr].tgt;
    ack.id   = dbid;
    ack.addr = addr;
    if (ack_delay_max > 0) begin
      ack_t entry;
      txn[addr].ack_wait = 1'b1;
      entry.due          = ref_m.now + longint'(urand_range(0, ack_delay_max));
      entry.addr         = addr;
      entry.msg          = ack;
      entry.lost         = 1'b0;
      acks.push_back(entry);
    end else begin
      sock.send(ack);
      finish(addr);
    end
  endfunction

  // Reset of a bridge alone: every CompAck still held for it answers data
  // it sent before the reset
  function int drop_acks(rw_node_t target);
    int count;
    count = 0;
    foreach (acks[index]) begin
      if (acks[index].msg.tgt == target && !acks[index].lost) begin
        acks[index].lost = 1'b1;
        count++;
      end
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Receive
  // ---------------------------------------------------------------------------

  function void receive(tb_msg_t msg);
    case (msg.op)
      OP_SNP_SHARED, OP_SNP_UNIQUE, OP_SNP_FWD_SHARED, OP_SNP_FWD_UNIQUE: snoop(msg);
      OP_COMP_DATA:                                                       comp_data(msg);
      OP_COMP:                                                            comp(msg);
      OP_WR_GO:                                                           wr_go(msg);
      OP_ERR_RSP:                                                         err_rsp(msg);
      default: begin
        ref_m.error(
            $sformatf(
            "s%0d a%0d: unexpected %s from node %0d id %h", sid, aid, msg.op.name(), msg.src, msg.id
            ));
      end
    endcase
  endfunction

  function bit lookup(tb_msg_t msg, output rw_addr_t addr);
    if (!id_line.exists(msg.id)) begin
      ref_m.error(
          $sformatf(
          "s%0d a%0d: %s with unknown id %h from node %0d", sid, aid, msg.op.name(), msg.id, msg.src
          ));
      return 1'b0;
    end
    addr = id_line[msg.id];
    if (txn[addr].ack_wait) begin
      ref_m.error($sformatf("s%0d a%0d: second %s for line %h", sid, aid, msg.op.name(), addr));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function void comp_data(tb_msg_t msg);
    rw_addr_t addr;
    txn_t     t;
    bit       legal;
    if (!lookup(msg, addr)) begin
      return;
    end
    t = txn[addr];
    decode_data(msg, addr);
    if (t.req == OP_WRITE_BACK || t.req == OP_EVICT) begin
      ref_m.error($sformatf("s%0d a%0d: CompData for %s line %h", sid, aid, t.req.name(), addr));
      return;
    end
    if (msg.poison) begin
      if (!allow_poison) begin
        ref_m.error($sformatf("s%0d a%0d: poisoned CompData line %h", sid, aid, addr));
      end
      poisoned++;
      set(addr, CST_I);
      complete_ack(addr, msg.dbid);
      return;
    end
    ref_m.check_read(gidx, addr, msg.ver, msg.ver_ok, $sformatf(
                     "s%0d a%0d %s", sid, aid, t.req.name()));
    if (t.req == OP_RD_SHARED) begin
      legal = (msg.cst == CST_S) || (msg.cst == CST_E) || (msg.cst == CST_O);
    end else begin
      legal = (msg.cst == CST_E) || (msg.cst == CST_M);
    end
    if (!legal) begin
      ref_m.error(
          $sformatf(
          "s%0d a%0d: %s granted %s on line %h", sid, aid, t.req.name(), cst_name(msg.cst), addr));
    end
    ver[addr] = msg.ver;
    set(addr, msg.cst);
    if (t.store_after) begin
      do_store(addr);
    end
    complete_ack(addr, msg.dbid);
  endfunction

  function void comp(tb_msg_t msg);
    rw_addr_t addr;
    txn_t     t;
    if (!lookup(msg, addr)) begin
      return;
    end
    t = txn[addr];
    if (msg.poison) begin
      if (!allow_poison) begin
        ref_m.error($sformatf("s%0d a%0d: poisoned Comp line %h", sid, aid, addr));
      end
      poisoned++;
      if (t.req == OP_CLEAN_UNIQUE) begin
        set(addr, CST_I);
        complete_ack(addr, msg.dbid);
      end else begin
        finish(addr);
      end
    end else if (t.req == OP_EVICT) begin
      finish(addr);
    end else if (t.req == OP_CLEAN_UNIQUE) begin
      if (t.lost || !cst_valid(state(addr))) begin
        ref_m.error(
            $sformatf(
            "s%0d a%0d: Comp for an upgrade whose copy of %h was invalidated", sid, aid, addr));
      end
      set(addr, (state(addr) == CST_O) ? CST_M : CST_E);
      if (t.store_after) begin
        do_store(addr);
      end
      complete_ack(addr, msg.dbid);
    end else begin
      ref_m.error($sformatf("s%0d a%0d: Comp for %s line %h", sid, aid, t.req.name(), addr));
    end
  endfunction

  // An error completion ends the request without a copy and without CompAck
  function void err_rsp(tb_msg_t msg);
    rw_addr_t addr;
    if (!lookup(msg, addr)) begin
      return;
    end
    if (!allow_poison) begin
      ref_m.error($sformatf("s%0d a%0d: ErrRsp for %s line %h", sid, aid, txn[addr].req.name(), addr
                  ));
    end
    poisoned++;
    if (cst_dirty(state(addr))) begin
      ref_m.mark_unchecked(addr, "dirty copy dropped on an error completion");
    end
    set(addr, CST_I);
    finish(addr);
  endfunction

  function void wr_go(tb_msg_t msg);
    rw_addr_t addr;
    tb_msg_t  data;
    rw_cst_e  cst;
    if (!lookup(msg, addr)) begin
      return;
    end
    if (txn[addr].req != OP_WRITE_BACK) begin
      ref_m.error($sformatf("s%0d a%0d: WrGo for %s line %h", sid, aid, txn[addr].req.name(), addr
                  ));
      return;
    end
    cst         = state(addr);
    data        = empty_msg();
    data.ch     = CH_DAT;
    data.op     = OP_WR_DATA;
    data.addr   = addr;
    data.src    = rw_node_t'(aid);
    data.tgt    = msg.src;
    data.id     = msg.dbid;
    data.cst    = cst;
    data.dirty  = cst_dirty(cst);
    data.ver    = ver.exists(addr) ? ver[addr] : 0;
    data.ver_ok = 1'b1;
    sock.send(data);
    set(addr, CST_I);
    finish(addr);
  endfunction

  // A line with a writeback in flight still answers from its data until WrGo,
  // so the writeback then carries clean data when a snoop took the dirt away.
  function void snoop(tb_msg_t msg);
    rw_addr_t addr;
    rw_cst_e  cst;
    rw_cst_e  final_cst;
    bit       fwd;
    bit       uniq;
    tb_msg_t  rsp;
    addr = msg.addr;
    cst  = state(addr);
    fwd  = (msg.op == OP_SNP_FWD_SHARED) || (msg.op == OP_SNP_FWD_UNIQUE);
    uniq = (msg.op == OP_SNP_UNIQUE) || (msg.op == OP_SNP_FWD_UNIQUE);

    if (txn.exists(addr) && txn[addr].ack_wait) begin
      ref_m.error(
          $sformatf(
          "s%0d a%0d: %s of line %h between its data and CompAck", sid, aid, msg.op.name(), addr));
    end

    rsp      = empty_msg();
    rsp.ch   = CH_RSP;
    rsp.op   = OP_SNP_RSP;
    rsp.addr = addr;
    rsp.src  = rw_node_t'(aid);
    rsp.tgt  = msg.src;
    rsp.id   = msg.id;

    if (fwd && cst_owner(cst)) begin
      tb_msg_t data;
      data        = empty_msg();
      data.ch     = CH_DAT;
      data.op     = OP_COMP_DATA;
      data.addr   = addr;
      data.src    = rw_node_t'(aid);
      data.tgt    = msg.req_node;
      data.home   = msg.src;
      data.id     = msg.req_id;
      data.dbid   = msg.id;
      data.ver    = ver[addr];
      data.ver_ok = 1'b1;
      if (uniq) begin
        data.cst  = cst_dirty(cst) ? CST_M : CST_E;
        final_cst = CST_I;
      end else if (cst == CST_O && pass_owned_pct > 0 && chance(pass_owned_pct)) begin
        // An O copy may hand its ownership to the reader and keep S. The
        // answer tells the home, as a fabric model's own mark (owned).
        data.cst   = CST_O;
        data.dirty = 1'b1;
        final_cst  = CST_S;
        rsp.owned  = 1'b1;
      end else begin
        data.cst  = CST_S;
        final_cst = cst_dirty(cst) ? CST_O : CST_S;
      end
      sock.send(data);
      rsp.fwded = 1'b1;
    end else if (fwd) begin
      final_cst = uniq ? CST_I : cst;
    end else begin
      final_cst = (uniq || !cst_valid(cst)) ? CST_I : CST_S;
      if (cst_dirty(cst)) begin
        rsp.ch     = CH_DAT;
        rsp.op     = OP_SNP_RSP_DATA;
        rsp.dirty  = 1'b1;
        rsp.ver    = ver[addr];
        rsp.ver_ok = 1'b1;
      end
    end
    rsp.cst = final_cst;

    if (txn.exists(addr) && uniq && cst_valid(cst)) begin
      txn[addr].lost = 1'b1;
    end
    if (final_cst != cst) begin
      set(addr, final_cst);
    end
    sock.send(rsp);
  endfunction

endclass
