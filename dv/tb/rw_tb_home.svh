// =============================================================================
// rw_tb_home.svh
// Home node model with memory and directory
// =============================================================================

class rw_tb_home;

  typedef struct {
    rw_op_e   op;
    rw_node_t req;
    rw_fid_t  req_id;
    rw_fid_t  tid;
    int       pending;
    int       owner;
    bit       fwded;
    bit       fwd_owned;
    bit       ack_seen;
    bit       wait_ack;
    bit       wait_data;
    bit       orphan;
  } txn_t;

  int sid;
  rw_tb_socket sock;
  rw_tb_ref ref_m;

  // Knobs
  int latency;
  bit snoop_all;
  bit allow_poison;
  int extra[rw_addr_t];

  // Request credit toward a bridge is held while a snoop that the home sent
  // it is unanswered (interface specification, section 3.1), with the
  // snoops open at each bridge node and the credits so held back
  bit hold_req_credit;
  int snoops_open[int];
  longint held_credits;

  int unsigned mem[rw_addr_t];

  // Reset of one bridge alone: memory keeps poison until a whole dirty line
  // is written (keep_poison), and the lines of each bridge node still to be
  // resolved by a snoop before its link comes up
  bit keep_poison;
  bit mem_poison[rw_addr_t];
  int resolving[int];

  // State in which each bridge node was recorded when a snoop was sent to
  // it, by snoop ID. Only an E, M or O record can stand for data that the
  // home lacks.
  rw_cst_e snooped[rw_fid_t][int];

  // Snoops of a reset bridge whose poisoned answer leaves memory as it is
  // under any other record, by snoop ID and node: one that the bridge took
  // before its own reset and the fabric ended, and one that reached it
  // after its reset while its link was down. Any other poisoned answer is
  // kept as poison, and a dirty one needs an E, M or O record.
  bit in_window[rw_fid_t][int];

  // Reads still to be answered with ErrRsp, by line, as a case asks
  int err_reads[rw_addr_t];

  rw_cst_e dir[rw_addr_t][int];
  tb_msg_t queue[rw_addr_t][$];
  txn_t active[rw_addr_t];
  rw_addr_t tid_line[rw_fid_t];
  rw_addr_t starts[longint][$];
  int unsigned tid_next;

  function new(rw_tb_socket parent, rw_tb_ref model, int socket);
    int hold;
    sock            = parent;
    ref_m           = model;
    sid             = socket;
    latency         = 20;
    snoop_all       = 1'b0;
    allow_poison    = 1'b0;
    tid_next        = 1;
    held_credits    = 0;
    keep_poison     = 1'b0;
    hold_req_credit = $value$plusargs("hold_req_credit=%d", hold) && (hold != 0);
  endfunction

  function bit idle();
    return (active.num() == 0) && (starts.num() == 0);
  endfunction

  // Asked once a cycle for each bridge port whose request credit is due
  function bit req_credit_held(rw_node_t bridge_id);
    if (!hold_req_credit || !snoops_open.exists(
            int'(bridge_id)
        ) || snoops_open[int'(bridge_id)] == 0) begin
      return 1'b0;
    end
    held_credits++;
    return 1'b1;
  endfunction

  function rw_cst_e dir_state(rw_addr_t addr, int node);
    if (dir.exists(addr) && dir[addr].exists(node)) begin
      return dir[addr][node];
    end
    return CST_I;
  endfunction

  function void init_line(rw_addr_t addr, int node, rw_cst_e cst);
    dir[addr][node] = cst;
  endfunction

  function int unsigned memory(rw_addr_t addr);
    return mem.exists(addr) ? mem[addr] : 0;
  endfunction

  function bit poisoned_line(rw_addr_t addr);
    return mem_poison.exists(addr);
  endfunction

  function void write_memory(rw_addr_t addr, int unsigned ver);
    mem[addr] = ver;
    mem_poison.delete(addr);
  endfunction

  // Open transactions and snoops, for the watchdog
  function void dump(int limit);
    int shown;
    shown = 0;
    foreach (snoops_open[node]) begin
      if (snoops_open[node] > 0) begin
        $display("  s%0d home: %0d snoops open at node %0d", sid, snoops_open[node], node);
      end
    end
    foreach (active[addr]) begin
      string due;
      due = $sformatf("%0d answers", active[addr].pending);
      if (active[addr].wait_ack) due = {due, ", CompAck"};
      if (active[addr].wait_data) due = {due, ", WrData"};
      if (shown < limit) begin
        $display("  s%0d home: %s from %0d line %h, due %s", sid, active[addr].op.name(),
                 active[addr].req, addr, due);
      end
      shown++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Per-line serialization
  // ---------------------------------------------------------------------------

  function void receive(tb_msg_t msg);
    case (msg.ch)
      CH_REQ: begin
        if (home_of(msg.addr) != sid) begin
          ref_m.error($sformatf(
                      "s%0d home: %s for line %h homed elsewhere", sid, msg.op.name(), msg.addr));
          return;
        end
        queue[msg.addr].push_back(msg);
        if (!active.exists(msg.addr) && queue[msg.addr].size() == 1) begin
          schedule(msg.addr);
        end
      end
      default: response(msg);
    endcase
  endfunction

  function void schedule(rw_addr_t addr);
    txn_t t;
    int   delay;
    t.op         = OP_NOP;
    t.req        = '0;
    t.req_id     = '0;
    t.tid        = '0;
    t.pending    = 0;
    t.owner      = -1;
    t.fwded      = 1'b0;
    t.fwd_owned  = 1'b0;
    t.ack_seen   = 1'b0;
    t.wait_ack   = 1'b0;
    t.wait_data  = 1'b0;
    t.orphan     = 1'b0;
    active[addr] = t;
    delay        = latency + (extra.exists(addr) ? extra[addr] : 0);
    starts[ref_m.now+longint'(delay)].push_back(addr);
  endfunction

  function void step();
    forever begin
      longint   first;
      rw_addr_t due   [$];
      if (starts.first(first) == 0 || first > ref_m.now) begin
        break;
      end
      due = starts[first];
      starts.delete(first);
      foreach (due[index]) begin
        begin_txn(due[index]);
      end
    end
  endfunction

  function void finish(rw_addr_t addr);
    if (active[addr].op == OP_SNP_UNIQUE) begin
      resolving[int'(active[addr].req)]--;
    end
    tid_line.delete(active[addr].tid);
    active.delete(addr);
    if (queue.exists(addr) && queue[addr].size() > 0) begin
      schedule(addr);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Request start
  // ---------------------------------------------------------------------------

  function void begin_txn(rw_addr_t addr);
    tb_msg_t req;
    txn_t    t;
    int      owner;
    int      targets[$];
    if (queue[addr].size() == 0) begin
      active.delete(addr);
      return;
    end
    req             = queue[addr].pop_front();
    t               = active[addr];
    t.op            = req.op;
    t.req           = req.src;
    t.req_id        = req.id;
    t.tid           = rw_fid_t'(tid_next);
    tid_next        = (tid_next % 32'hFFFFF) + 1;
    tid_line[t.tid] = addr;

    // Snoop targets: every recorded holder but the requester, or with
    // snoop_all every node that could hold a copy
    owner           = -1;
    for (int node = 0; node < 64; node++) begin
      rw_cst_e cst;
      bit      candidate;
      cst       = dir_state(addr, node);
      candidate = (node < N_AGENT) || (sock.port_of(rw_node_t'(node)) >= 0);
      if (node != int'(req.src) && candidate && (cst_valid(cst) || snoop_all)) begin
        targets.push_back(node);
        if (cst_owner(cst)) begin
          owner = node;
        end
      end
    end

    if (ref_m.watch_vld && addr == ref_m.watch) begin
      string list;
      list = "";
      foreach (dir[addr][node]) begin
        list = {list, $sformatf(" %0d:%s", node, cst_name(dir[addr][node]))};
      end
      ref_m.note($sformatf(
                 "s%0d home starts %s from %0d, directory%s, %0d snooped",
                 sid,
                 t.op.name(),
                 req.src,
                 list,
                 targets.size()
                 ));
    end

    if (read_failed(addr, t)) begin
      return;
    end

    if (t.op == OP_CLEAN_UNIQUE && !cst_valid(dir_state(addr, int'(req.src)))) begin
      t.op = OP_RD_UNIQUE;
    end

    case (t.op)
      OP_RD_SHARED: begin
        if (owner >= 0) begin
          snoop(addr, t, owner, OP_SNP_FWD_SHARED);
          t.pending = 1;
        end
      end
      // The owner forwards only after every other copy is gone, because the
      // requester may write as soon as the forwarded data arrives
      OP_RD_UNIQUE, OP_CLEAN_UNIQUE: begin
        foreach (targets[index]) begin
          if (targets[index] == owner && t.op == OP_RD_UNIQUE) begin
            t.owner = owner;
          end else begin
            snoop(addr, t, targets[index], OP_SNP_UNIQUE);
            t.pending++;
          end
        end
        if (t.pending == 0 && t.owner >= 0) begin
          snoop(addr, t, t.owner, OP_SNP_FWD_UNIQUE);
          t.owner   = -1;
          t.pending = 1;
        end
      end
      OP_WRITE_BACK: begin
        reply(addr, t, CH_RSP, OP_WR_GO, CST_I);
        t.wait_data = 1'b1;
      end
      // Resolution of a line that the home shows a reset bridge holding
      OP_SNP_UNIQUE: begin
        t.orphan = 1'b1;
        if (cst_owner(dir_state(addr, int'(t.req)))) begin
          snoop(addr, t, int'(t.req), OP_SNP_UNIQUE);
          t.pending = 1;
        end
      end
      OP_EVICT: begin
        reply(addr, t, CH_RSP, OP_COMP, CST_I);
        dir[addr][int'(t.req)] = CST_I;
        active[addr]           = t;
        finish(addr);
        return;
      end
      default: begin
        ref_m.error($sformatf("s%0d home: request %s on line %h", sid, t.op.name(), addr));
        active[addr] = t;
        finish(addr);
        return;
      end
    endcase
    active[addr] = t;
    if ((t.op != OP_WRITE_BACK) && (t.pending == 0)) begin
      grant(addr);
    end
  endfunction

  function void snoop(rw_addr_t addr, txn_t t, int node, rw_op_e op);
    tb_msg_t msg;
    msg      = empty_msg();
    msg.ch   = CH_SNP;
    msg.op   = op;
    msg.addr = addr;
    msg.src  = HOME_NODE;
    msg.tgt  = rw_node_t'(node);
    msg.id   = t.tid;

    // A bridge out of reset whose link is not yet up holds nothing it could
    // forward, so it is snooped in the plain form
    if (sock.port_of(rw_node_t'(node)) >= 0 && sock.parked[sock.port_of(rw_node_t'(node))]) begin
      if (op == OP_SNP_FWD_SHARED) begin
        msg.op = OP_SNP_SHARED;
      end else if (op == OP_SNP_FWD_UNIQUE) begin
        msg.op = OP_SNP_UNIQUE;
      end
    end
    if (msg.op == OP_SNP_FWD_SHARED || msg.op == OP_SNP_FWD_UNIQUE) begin
      msg.req_vld  = 1'b1;
      msg.req_node = t.req;
      msg.req_id   = t.req_id;
    end
    if (sock.port_of(rw_node_t'(node)) >= 0) begin
      snoops_open[node]    = snoops_open.exists(node) ? snoops_open[node] + 1 : 1;
      snooped[t.tid][node] = dir_state(addr, node);
      window_clean(addr, node);
    end
    sock.send(msg);
  endfunction

  function void reply(rw_addr_t addr, txn_t t, tb_ch_e ch, rw_op_e op, rw_cst_e cst);
    tb_msg_t msg;
    msg      = empty_msg();
    msg.ch   = ch;
    msg.op   = op;
    msg.addr = addr;
    msg.src  = HOME_NODE;
    msg.home = HOME_NODE;
    msg.tgt  = t.req;
    msg.id   = t.req_id;
    msg.dbid = t.tid;
    msg.cst  = cst;
    if (ch == CH_DAT) begin
      msg.ver    = memory(addr);
      msg.ver_ok = 1'b1;
      msg.poison = poisoned_line(addr);
    end
    sock.send(msg);
  endfunction

  // Every snoop is answered, so the grant follows the last answer
  function void grant(rw_addr_t addr);
    txn_t t;
    bit   others;
    t = active[addr];
    // A requester that already held the line exclusive or owned stays
    // recorded under the reset-alone duties, so that the line is resolved
    // before the link is up. Its shared records were dropped at its reset.
    if (t.orphan && !(keep_poison && t.fwded)) begin
      if (!(keep_poison && cst_owner(dir_state(addr, int'(t.req))))) begin
        dir[addr][int'(t.req)] = CST_I;
      end
      finish(addr);
      return;
    end
    others = 1'b0;
    foreach (dir[addr][node]) begin
      if (node != int'(t.req) && cst_valid(dir[addr][node])) begin
        others = 1'b1;
      end
    end
    case (t.op)
      OP_RD_SHARED: begin
        if (!t.fwded) begin
          reply(addr, t, CH_DAT, OP_COMP_DATA, others ? CST_S : CST_E);
          dir[addr][int'(t.req)] = others ? CST_S : CST_E;
        end else begin
          dir[addr][int'(t.req)] = t.fwd_owned ? CST_O : CST_S;
        end
      end
      OP_RD_UNIQUE: begin
        if (!t.fwded) begin
          reply(addr, t, CH_DAT, OP_COMP_DATA, CST_E);
        end
        dir[addr][int'(t.req)] = CST_M;
      end
      default: begin
        reply(addr, t, CH_RSP, OP_COMP, CST_E);
        dir[addr][int'(t.req)] = CST_M;
      end
    endcase
    if (t.orphan && dir[addr][int'(t.req)] == CST_S) begin
      dir[addr][int'(t.req)] = CST_I;
    end
    t.wait_ack   = 1'b1;
    active[addr] = t;
    if (t.ack_seen || t.orphan) begin
      finish(addr);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reset of a bridge alone
  // ---------------------------------------------------------------------------

  // The bridge's requests that wait here are withdrawn. A transaction that
  // it requested ends at once when it waits only for the bridge: a granted
  // read as if its CompAck had come, and a WriteBack whose WrData never came
  // with memory left as it was and poisoned. One whose snoops are still
  // open ends once they are answered, without a grant. An owner that would
  // forward to the bridge is then snooped plainly, so its data reaches
  // memory, but a forward already sent leaves the bridge recorded as holder.
  function int drop_requester(rw_node_t bridge_id);
    rw_addr_t lines  [$];
    int       closed;
    closed = 0;
    foreach (queue[addr]) begin
      for (int index = queue[addr].size() - 1; index >= 0; index--) begin
        if (queue[addr][index].src == bridge_id) begin
          if (queue[addr][index].op == OP_WRITE_BACK) begin
            lose_data(addr, "WriteBack withdrawn at the reset of its bridge");
            dir[addr][int'(bridge_id)] = CST_I;
          end
          queue[addr].delete(index);
          if (!keep_poison) begin
            ref_m.mark_unchecked(addr, "request withdrawn at the reset of its bridge");
          end
          closed++;
        end
      end
    end
    foreach (active[addr]) begin
      if (active[addr].op != OP_NOP && active[addr].req == bridge_id) begin
        lines.push_back(addr);
      end
    end
    foreach (lines[index]) begin
      txn_t t;
      t                    = active[lines[index]];
      t.orphan             = 1'b1;
      active[lines[index]] = t;
      if (!keep_poison) begin
        ref_m.mark_unchecked(lines[index], "transaction ended at the reset of its bridge");
      end
      closed++;
      if (keep_poison && t.wait_data) begin
        lose_data(lines[index], "WrData lost in the reset of its bridge");
        dir[lines[index]][int'(bridge_id)] = CST_I;
        finish(lines[index]);
      end else if (keep_poison && t.wait_ack) begin
        finish(lines[index]);
      end else if (t.pending == 0) begin
        if (!(keep_poison && cst_owner(dir_state(lines[index], int'(bridge_id))))) begin
          dir[lines[index]][int'(bridge_id)] = CST_I;
        end
        finish(lines[index]);
      end
    end
    return closed;
  endfunction

  // A snoop that the bridge took is never answered. The fabric ends it as
  // answered invalid without data, or with poisoned data when lost data is
  // kept as poison, since the bridge may have held the line modified.
  function void snoop_lost(rw_fid_t id, rw_node_t bridge_id);
    tb_msg_t rsp;
    if (!tid_line.exists(id)) begin
      ref_m.error($sformatf(
                  "s%0d home: snoop %h of node %0d lost at its reset is unknown", sid, id, bridge_id
                  ));
      return;
    end
    rsp      = empty_msg();
    rsp.ch   = CH_RSP;
    rsp.op   = OP_SNP_RSP;
    rsp.addr = tid_line[id];
    rsp.src  = bridge_id;
    rsp.tgt  = HOME_NODE;
    rsp.id   = id;
    rsp.cst  = CST_I;
    if (keep_poison) begin
      window_snoop(id, int'(bridge_id));
      rsp.ch     = CH_DAT;
      rsp.op     = OP_SNP_RSP_DATA;
      rsp.poison = 1'b1;
      if (clean_record(id, int'(bridge_id)) && !poisoned_line(rsp.addr)) begin
        ref_m.keep_clean(rsp.addr, "the home did not record the bridge holding it E, M or O");
      end
      ref_m.note($sformatf(
                 "s%0d home: snoop of line %h lost in the reset of node %0d, ended poisoned",
                 sid,
                 rsp.addr,
                 bridge_id
                 ));
    end else begin
      ref_m.mark_unchecked(rsp.addr, "snoop answer lost in the reset of its bridge");
    end
    response(rsp);
  endfunction

  // Shared records of a reset bridge are dropped without a snoop before it
  // grants its first snoop credit. A line with a transaction of the bridge
  // still open may yet be recorded exclusive or owned, so it is not taken
  // as clean.
  function int drop_shared(rw_node_t bridge_id);
    int node;
    int count;
    node  = int'(bridge_id);
    count = 0;
    foreach (dir[addr]) begin
      if (dir_state(addr, node) == CST_S) begin
        dir[addr][node] = CST_I;
        count++;
        if (!mem_poison.exists(
                addr
            ) && !(active.exists(
                addr
            ) && active[addr].req == bridge_id && active[addr].op != OP_NOP)) begin
          ref_m.keep_clean(addr, "the peer held it shared only at the reset");
        end
      end
    end
    return count;
  endfunction

  function bit link_lost(int node);
    int port;
    port = sock.port_of(rw_node_t'(node));
    return port >= 0 && sock.link_down[port];
  endfunction

  // Called by the fabric as a snoop reaches a reset bridge whose link is
  // not up yet, and for a snoop that the fabric ends at the bridge's reset
  function void window_snoop(rw_fid_t id, int node);
    in_window[id][node] = 1'b1;
  endfunction

  // Bridge node snooped by this ID without an E, M or O record
  function bit clean_record(rw_fid_t id, int node);
    if (!snooped.exists(id) || !snooped[id].exists(node)) begin
      return 1'b0;
    end
    return !cst_owner(snooped[id][node]);
  endfunction

  function void forget_snoop(rw_fid_t id, int node);
    if (snooped.exists(id)) begin
      snooped[id].delete(node);
      if (snooped[id].num() == 0) begin
        snooped.delete(id);
      end
    end
    if (in_window.exists(id)) begin
      in_window[id].delete(node);
      if (in_window[id].num() == 0) begin
        in_window.delete(id);
      end
    end
  endfunction

  // A snoop that reaches a reset bridge in its window is answered with
  // poison whatever the line. Without an E, M or O record of the bridge
  // memory is current, so the reference model is told to expect the newest
  // value here, ahead of the answer.
  function void window_clean(rw_addr_t addr, int node);
    int port;
    bit clean;
    port  = sock.port_of(rw_node_t'(node));
    clean = keep_poison && !cst_owner(dir_state(addr, node)) && !poisoned_line(addr);
    if (clean && (sock.in_reset[port] || sock.parked[port])) begin
      ref_m.keep_clean(addr, "the home did not record the bridge holding it E, M or O");
    end
  endfunction

  // Before the link of a reset bridge comes up again, every line that the
  // home shows it holding exclusive or owned is resolved by a snoop, queued
  // behind the line's open transactions. A transaction of the bridge still
  // open may record it so when it ends, so its line is resolved too.
  function int resolve(rw_node_t bridge_id);
    rw_addr_t lines[$];
    int       node;
    node = int'(bridge_id);
    foreach (dir[addr]) begin
      if (cst_owner(dir_state(addr, node))) begin
        lines.push_back(addr);
      end
    end
    foreach (active[addr]) begin
      if (active[addr].op != OP_NOP && active[addr].req == bridge_id && !cst_owner(
              dir_state(addr, node)
          )) begin
        lines.push_back(addr);
      end
    end
    foreach (lines[index]) begin
      tb_msg_t msg;
      msg             = empty_msg();
      msg.ch          = CH_REQ;
      msg.op          = OP_SNP_UNIQUE;
      msg.addr        = lines[index];
      msg.src         = bridge_id;
      msg.tgt         = HOME_NODE;
      resolving[node] = resolving.exists(node) ? resolving[node] + 1 : 1;
      queue[lines[index]].push_back(msg);
      if (!active.exists(lines[index]) && queue[lines[index]].size() == 1) begin
        schedule(lines[index]);
      end
    end
    return lines.size();
  endfunction

  // A WrData that the bridge cut at its reset names a WriteBack of its own
  // that waits for the data
  function bit waits_data(rw_fid_t id, rw_node_t bridge_id);
    if (!tid_line.exists(id) || !active.exists(tid_line[id])) begin
      return 1'b0;
    end
    return active[tid_line[id]].wait_data && active[tid_line[id]].req == bridge_id;
  endfunction

  function bit resolved(rw_node_t bridge_id);
    return !resolving.exists(int'(bridge_id)) || resolving[int'(bridge_id)] == 0;
  endfunction

  // Data of the line is gone. Memory keeps its value and is poisoned.
  function void lose_data(rw_addr_t addr, string what);
    if (keep_poison) begin
      if (ref_m.watch_vld && addr == ref_m.watch) begin
        ref_m.note($sformatf("s%0d home: line %h poisoned, %s", sid, addr, what));
      end
      mem_poison[addr] = 1'b1;
    end else begin
      ref_m.mark_unchecked(addr, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Faults of a case
  // ---------------------------------------------------------------------------

  // Memory of the line is poisoned, so every read is answered with poisoned
  // CompData until a dirty write without poison (interface specification,
  // section 8)
  function void hold_poisoned(rw_addr_t addr);
    mem_poison[addr] = 1'b1;
  endfunction

  function void fail_read(rw_addr_t addr);
    err_reads[addr] = err_reads.exists(addr) ? err_reads[addr] + 1 : 1;
  endfunction

  // A read armed to fail is answered with a poisoned ErrRsp before any
  // snoop. The requester gets no copy and sends no CompAck, so the
  // transaction ends here with the directory and memory as they were.
  function bit read_failed(rw_addr_t addr, txn_t t);
    tb_msg_t msg;
    if (!(t.op inside {OP_RD_SHARED, OP_RD_UNIQUE, OP_CLEAN_UNIQUE}) || !err_reads.exists(
            addr
        ) || err_reads[addr] == 0) begin
      return 1'b0;
    end
    err_reads[addr]--;
    msg        = empty_msg();
    msg.ch     = CH_RSP;
    msg.op     = OP_ERR_RSP;
    msg.addr   = addr;
    msg.src    = HOME_NODE;
    msg.home   = HOME_NODE;
    msg.tgt    = t.req;
    msg.id     = t.req_id;
    msg.dbid   = t.tid;
    msg.cst    = CST_I;
    msg.poison = 1'b1;
    ref_m.note($sformatf("s%0d home: %s from node %0d line %h answered with ErrRsp", sid,
                         t.op.name(), t.req, addr));
    sock.send(msg);
    active[addr] = t;
    finish(addr);
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  // Poisoned data keeps the old memory value, so the line's order is lost
  // unless the poison is kept
  function void poisoned(tb_msg_t msg, rw_addr_t addr, string what);
    if (!allow_poison) begin
      ref_m.error(
          $sformatf(
          "s%0d home: poisoned %s %s from node %0d line %h", sid, what, msg.op.name(), msg.src, addr
          ));
    end
    lose_data(addr, $sformatf("poisoned %s", msg.op.name()));
  endfunction

  function void response(tb_msg_t msg);
    rw_addr_t addr;
    txn_t     t;
    bit       clean;
    rw_cst_e  recorded;
    string    marked;
    if (!tid_line.exists(msg.id)) begin
      ref_m.error(
          $sformatf(
          "s%0d home: %s from node %0d with unknown id %h", sid, msg.op.name(), msg.src, msg.id));
      return;
    end
    addr = tid_line[msg.id];
    t    = active[addr];
    decode_data(msg, addr);
    clean    = 1'b0;
    recorded = dir_state(addr, int'(msg.src));
    marked   = "";
    if (msg.poison) begin
      marked = " poisoned";
    end
    if (msg.op == OP_SNP_RSP || msg.op == OP_SNP_RSP_DATA) begin
      if (snooped.exists(msg.id) && snooped[msg.id].exists(int'(msg.src))) begin
        recorded = snooped[msg.id][int'(msg.src)];
      end
      clean = keep_poison && in_window.exists(msg.id) && in_window[msg.id].exists(int'(msg.src)) &&
          clean_record(msg.id, int'(msg.src));
      if (msg.op == OP_SNP_RSP_DATA || !msg.dirty) begin
        forget_snoop(msg.id, int'(msg.src));
      end
    end

    // A dirty SnpRsp is completed by the SnpRspData behind it
    if ((msg.op == OP_SNP_RSP_DATA || (msg.op == OP_SNP_RSP && !msg.dirty)) && snoops_open.exists(
            int'(msg.src)
        ) && snoops_open[int'(msg.src)] > 0) begin
      snoops_open[int'(msg.src)]--;
    end
    case (msg.op)
      OP_SNP_RSP, OP_SNP_RSP_DATA: begin
        if (t.pending == 0) begin
          ref_m.error($sformatf(
                      "s%0d home: extra %s from node %0d line %h", sid, msg.op.name(), msg.src, addr
                      ));
          return;
        end
        if (msg.poison && clean) begin
          ref_m.note($sformatf(
                     "s%0d home: poisoned %s from node %0d line %h, recorded %s, taken as clean",
                     sid,
                     msg.op.name(),
                     msg.src,
                     addr,
                     cst_name(
                         recorded
                     )
                     ));
          msg.cst = CST_I;
        end else begin
          // With its link down a bridge answers a forwarded snoop with
          // poison whatever the line's state (protocol specification,
          // section 7.2), and every snoop in its reset window. Only such
          // an answer is exempt from the owner check.
          if (msg.op == OP_SNP_RSP_DATA && msg.dirty && !cst_owner(
                  recorded
              ) && !(msg.poison && link_lost(
                  int'(msg.src)
              ))) begin
            ref_m.error($sformatf(
                        "s%0d home: dirty%s SnpRspData from node %0d line %h, recorded %s when snooped",
                        sid,
                        marked,
                        msg.src,
                        addr,
                        cst_name(
                            recorded
                        )
                        ));
          end
          if (msg.poison) begin
            poisoned(msg, addr, "snoop answer");
          end else if (msg.op == OP_SNP_RSP_DATA) begin
            if (!msg.ver_ok) begin
              ref_m.error($sformatf(
                          "s%0d home: bad snoop data from node %0d line %h", sid, msg.src, addr));
            end else if (msg.dirty) begin
              write_memory(addr, msg.ver);
            end
          end
        end
        // The forwarder marks a forward that passed its ownership on
        if (msg.fwded && msg.owned) begin
          t.fwd_owned = 1'b1;
        end
        dir[addr][int'(msg.src)] = msg.cst;
        t.fwded |= msg.fwded;
        t.pending--;
        if (t.pending == 0 && t.owner >= 0) begin
          snoop(addr, t, t.owner, t.orphan ? OP_SNP_UNIQUE : OP_SNP_FWD_UNIQUE);
          t.owner   = -1;
          t.pending = 1;
        end
        active[addr] = t;
        if (t.pending == 0) begin
          grant(addr);
        end
      end
      // Forwarded data can be acknowledged before the owner's answer is in
      OP_COMP_ACK: begin
        if (msg.src == t.req && !t.wait_ack && t.pending > 0 && !t.ack_seen) begin
          t.ack_seen   = 1'b1;
          active[addr] = t;
          return;
        end
        if (!t.wait_ack || msg.src != t.req) begin
          ref_m.error($sformatf(
                      "s%0d home: unexpected CompAck from node %0d line %h", sid, msg.src, addr));
          return;
        end
        finish(addr);
      end
      OP_WR_DATA: begin
        if (!t.wait_data || msg.src != t.req) begin
          ref_m.error($sformatf(
                      "s%0d home: unexpected WrData from node %0d line %h", sid, msg.src, addr));
          return;
        end
        // Poisoned data is checked too, because a dirty copy leaves only
        // from the node recorded as its owner
        if ((msg.dirty || cst_dirty(msg.cst)) && !cst_owner(recorded)) begin
          ref_m.error($sformatf(
                      "s%0d home: dirty WrData from non-owner %0d line %h, state %s%s, recorded %s",
                      sid,
                      msg.src,
                      addr,
                      cst_name(
                          msg.cst
                      ),
                      marked,
                      cst_name(
                          recorded
                      )
                      ));
        end
        if (msg.poison) begin
          poisoned(msg, addr, "WrData");
        end else if (msg.dirty) begin
          if (!msg.ver_ok) begin
            ref_m.error($sformatf("s%0d home: bad WrData from node %0d line %h", sid, msg.src, addr
                        ));
          end else begin
            write_memory(addr, msg.ver);
          end
        end
        dir[addr][int'(msg.src)] = CST_I;
        finish(addr);
      end
      default: begin
        ref_m.error($sformatf("s%0d home: unexpected %s from node %0d", sid, msg.op.name(), msg.src
                    ));
      end
    endcase
  endfunction

endclass
