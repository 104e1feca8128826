// =============================================================================
// rw_tb_socket.svh
// Socket fabric with agents, home and bridge ports
// =============================================================================

class rw_tb_socket;

  // A bridge broadcast being combined, under a tag of the fabric's own, as
  // the snoop IDs of two bridges can be equal
  typedef struct {
    int       port;
    rw_fid_t  id;
    rw_addr_t addr;
    int       pending;
    rw_cst_e  cst;
    bit       have_data;
    tb_msg_t  data;
    bit       dead;
  } comb_t;

  int sid;
  rw_tb_ref ref_m;

  // Bridge ports: global bridge index, node and peer socket of each
  int ports;
  int bridge[N_PORT];
  int peer[N_PORT];
  rw_node_t node[N_PORT];
  rw_tb_agent agents[N_AGENT];
  rw_tb_home home;

  // Knobs
  int fab_lat;
  int jitter;
  int starve_pct;
  int starve_len;
  int starve_mask;
  int service_max;
  int send_gap_pct;
  int hold_per_mille;
  int hold_len;
  int req_hold_per_mille;
  int req_hold_len;

  // Fabric-wide stall windows, in which no credit is returned and nothing is
  // sent to any bridge port, and long holds of request credits alone
  int hold_left;
  int req_hold_left[N_PORT];

  // Credit holds set by the environment for this cycle
  bit held[N_CH];

  // Messages inside the fabric, by delivery cycle
  tb_msg_t flight[longint][$];

  // Toward each bridge: queues, credits granted by the bridge
  tb_msg_t to_bridge[N_PORT][N_CH][$];
  int bridge_crd[N_PORT][N_CH];
  longint bridge_crd_total[N_PORT][N_CH];
  longint bridge_sent_total[N_PORT][N_CH];
  bit beat1_next[N_PORT];

  // From each bridge: credits it holds, entries being served
  int tb_crd_avail[N_PORT][N_CH];
  int tb_crd_pend[N_PORT][N_CH];
  longint tb_free_at[N_PORT][N_CH][$];
  int starve_left[N_PORT][N_CH];
  bit beat0_vld[N_PORT];
  tb_msg_t beat0_msg[N_PORT];

  // Broadcast snoops of the bridges being combined
  comb_t comb[rw_fid_t];
  int unsigned comb_next;

  // Requests and snoops that each bridge took and has not yet answered, by
  // requester node and ID or by snoop ID
  rw_addr_t taken_req[N_PORT][bit [25:0]];
  rw_addr_t taken_snp[N_PORT][rw_fid_t];

  // Reset of a bridge alone: the port is in reset, or the bridge is out of
  // reset and waits for its partner's reset to bring the link up again
  bit in_reset[N_PORT];
  bit parked[N_PORT];
  int dropped[N_PORT];

  // The bridge's link is down, from peer loss or a reset alone at either
  // end until it is up again
  bit link_down[N_PORT];

  // Data messages of which the bridge sent beat 0 only before its reset
  int half_sent[N_PORT];

  // Operations of each agent that would use its copy of a line homed across
  // a link that is down after a reset alone. They wait, in order, until the
  // copy is dropped as the link comes up.
  tb_op_t held_ops[N_AGENT][$];

  // Measurement stamps
  longint req_drive_at[rw_addr_t];
  longint fab_out_at[rw_addr_t];
  longint data_beats_out;

  function new(rw_tb_ref model, int socket);
    ref_m = model;
    sid   = socket;
    ports = 0;
    for (int index = 0; index < BRIDGES; index++) begin
      if (bridge_sock(index) == sid) begin
        bridge[ports] = index;
        peer[ports]   = bridge_peer(index);
        node[ports]   = bridge_node(index);
        ports++;
      end
    end
    for (int agent = 0; agent < N_AGENT; agent++) begin
      agents[agent] = new(this, ref_m, sid, agent);
    end
    home               = new(this, ref_m, sid);
    fab_lat            = 2;
    jitter             = 0;
    starve_pct         = 0;
    starve_len         = 0;
    starve_mask        = 'hF;
    service_max        = 0;
    send_gap_pct       = 0;
    hold_per_mille     = 0;
    hold_len           = 0;
    req_hold_per_mille = 0;
    req_hold_len       = 0;
    hold_left          = 0;
    data_beats_out     = 0;
    comb_next          = 0;
    for (int ch = 0; ch < N_CH; ch++) begin
      held[ch] = 1'b0;
    end
    for (int port = 0; port < N_PORT; port++) begin
      beat1_next[port]    = 1'b0;
      beat0_vld[port]     = 1'b0;
      req_hold_left[port] = 0;
      in_reset[port]      = 1'b0;
      parked[port]        = 1'b0;
      link_down[port]     = 1'b0;
      dropped[port]       = 0;
      half_sent[port]     = 0;
      for (int ch = 0; ch < N_CH; ch++) begin
        bridge_crd[port][ch]        = 0;
        bridge_crd_total[port][ch]  = 0;
        bridge_sent_total[port][ch] = 0;
        tb_crd_avail[port][ch]      = 0;
        tb_crd_pend[port][ch]       = TB_RX_DEPTH;
        starve_left[port][ch]       = 0;
      end
    end
  endfunction

  function int port_of(rw_node_t target);
    for (int port = 0; port < ports; port++) begin
      if (node[port] == target) begin
        return port;
      end
    end
    return -1;
  endfunction

  // Node that a request for a line homed in another socket is sent to
  function rw_node_t toward(int home_sock);
    for (int port = 0; port < ports; port++) begin
      if (peer[port] == home_sock) begin
        return node[port];
      end
    end
    return BRIDGE_NODE;
  endfunction

  function bit idle();
    bit quiet;
    quiet = home.idle() && (flight.num() == 0) && (comb.num() == 0);
    foreach (agents[agent]) begin
      quiet &= agents[agent].idle();
    end
    for (int agent = 0; agent < N_AGENT; agent++) begin
      quiet &= held_ops[agent].size() == 0;
    end
    for (int port = 0; port < ports; port++) begin
      quiet &= !beat0_vld[port];
      for (int ch = 0; ch < N_CH; ch++) begin
        quiet &= (to_bridge[port][ch].size() == 0) && (tb_free_at[port][ch].size() == 0);
      end
    end
    return quiet;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset of one bridge alone
  // ---------------------------------------------------------------------------

  // Called as the reset starts. Nothing more is offered to the bridge, and
  // what it sent in its last cycle before the reset is still taken.
  function void reset_port(int port);
    in_reset[port] = 1'b1;
    for (int ch = 0; ch < N_CH; ch++) begin
      bridge_crd[port][ch] = 0;
    end
  endfunction

  // Called as the reset ends. The bridge has kept none of its transactions
  // (interface specification, section 8), so the fabric settles each one
  // here. A request the bridge took and never answered gets an error
  // response of the fabric's own at once, and a snoop it took is ended with
  // poisoned data. The home withdraws the bridge's requests and ends those
  // it was serving. Messages the bridge sent before its reset are
  // delivered at once, except its requests, which nothing would answer.
  // Every answer to them is dropped, whether queued for the bridge, in
  // flight or still held by an agent, and so are its broadcasts being
  // combined. Requests and snoops queued for the bridge wait for its new
  // credits. With wait_link set, requests wait on until link_up, because
  // the bridge cannot serve them before its link is up. A data message of
  // which only beat 0 left the bridge is discarded, and its transaction is
  // ended below as one that the bridge never answered. The home then drops
  // its shared records of the bridge, before the bridge's first credits.
  function void restart_port(int port, bit wait_link);
    rw_node_t bridge_id;
    int       lost_req;
    int       lost_snp;
    int       closed;
    int       late;
    int       shared;
    bridge_id = node[port];
    late      = flush_from(bridge_id);
    dropped[port] += drop_answers(bridge_id);
    if (beat0_vld[port]) begin
      cut_message(port, beat0_msg[port]);
    end

    lost_req = 0;
    foreach (taken_req[port][key]) begin
      tb_msg_t msg;
      msg        = empty_msg();
      msg.ch     = CH_RSP;
      msg.op     = OP_ERR_RSP;
      msg.addr   = taken_req[port][key];
      msg.src    = bridge_id;
      msg.tgt    = key[25:20];
      msg.id     = key[19:0];
      msg.poison = 1'b1;
      deliver(msg);
      lost_req++;
    end
    taken_req[port].delete();

    closed   = home.drop_requester(bridge_id);
    lost_snp = 0;
    foreach (taken_snp[port][id]) begin
      home.snoop_lost(id, bridge_id);
      lost_snp++;
    end
    taken_snp[port].delete();
    shared = home.keep_poison ? home.drop_shared(bridge_id) : 0;

    foreach (comb[tag]) begin
      if (comb[tag].port == port) begin
        comb[tag].dead = 1'b1;
      end
    end
    dropped[port] += to_bridge[port][CH_RSP].size() + to_bridge[port][CH_DAT].size();
    to_bridge[port][CH_RSP].delete();
    to_bridge[port][CH_DAT].delete();

    for (int ch = 0; ch < N_CH; ch++) begin
      bridge_crd[port][ch]        = 0;
      bridge_crd_total[port][ch]  = 0;
      bridge_sent_total[port][ch] = 0;
      tb_crd_avail[port][ch]      = 0;
      tb_crd_pend[port][ch]       = TB_RX_DEPTH;
      starve_left[port][ch]       = 0;
      tb_free_at[port][ch].delete();
    end
    beat1_next[port] = 1'b0;
    beat0_vld[port]  = 1'b0;
    in_reset[port]   = 1'b0;
    parked[port]     = wait_link;
    $display("[%0d] s%0d fabric after the reset of bridge %0d: %0d requests, %0d snoops lost",
             ref_m.now, sid, bridge[port], lost_req, lost_snp);
    $display("[%0d] s%0d fabric: %0d home transactions ended, %0d messages delivered early",
             ref_m.now, sid, closed, late);
    $display("[%0d] s%0d home: %0d shared records of bridge %0d dropped without a snoop",
             ref_m.now, sid, shared, bridge[port]);
  endfunction

  // The transaction of a cut message must still be open for the fabric to
  // end: the agent's request for CompData, the snoop for SnpRspData and the
  // WriteBack at the home for WrData
  function void cut_message(int port, tb_msg_t msg);
    bit open;
    case (msg.op)
      OP_COMP_DATA:    open = taken_req[port].exists({msg.tgt, msg.id});
      OP_SNP_RSP_DATA: open = taken_snp[port].exists(msg.id);
      OP_WR_DATA:      open = home.waits_data(msg.id, node[port]);
      default:         open = 1'b0;
    endcase
    half_sent[port]++;
    $display(
        "[%0d] s%0d fabric: %s id %h to node %0d cut after beat 0 by the reset of bridge %0d, discarded",
        ref_m.now, sid, msg.op.name(), msg.id, msg.tgt, bridge[port]);
    if (!open) begin
      ref_m.error($sformatf(
                  "s%0d fabric: %s id %h cut by the reset of bridge %0d has no open transaction to end",
                  sid,
                  msg.op.name(),
                  msg.id,
                  bridge[port]
                  ));
    end
  endfunction

  // The link is up again after the resets of both its bridges. Their
  // filters are empty, so a copy of a line homed across the link that an
  // agent kept from before the loss would be held outside them, which the
  // protocol never allows (protocol specification, section 5, rule R5).
  // Such copies are dropped, and the requests held for the bridge go on. A
  // dropped dirty copy that held the newest value of its line leaves that
  // value lost, so its home must have poisoned the line by now. The copies
  // of both sockets stay outside coherence until the second end has dropped
  // its own, since the partner's copies would otherwise be checked against
  // grants that its home made while the link was down.
  function void link_up(int port, rw_tb_socket peer_sock);
    int count;
    int peer_port;
    count = 0;
    foreach (agents[agent]) begin
      rw_addr_t lines[$];
      foreach (agents[agent].st[addr]) begin
        if (home_of(addr) == peer[port] && cst_valid(agents[agent].st[addr])) begin
          lines.push_back(addr);
        end
      end
      foreach (lines[index]) begin
        rw_addr_t    addr;
        int unsigned kept;
        addr = lines[index];
        kept = agents[agent].ver.exists(addr) ? agents[agent].ver[addr] : 0;
        if (cst_dirty(
                agents[agent].state(addr)
            ) && kept == ref_m.version(
                addr
            ) && !peer_sock.home.poisoned_line(
                addr
            ) && peer_sock.home.memory(
                addr
            ) != kept) begin
          ref_m.error($sformatf(
                      "s%0d a%0d: newest version %0d of line %h dropped as bridge %0d came up, but its home holds version %0d without poison",
                      sid,
                      agent,
                      kept,
                      addr,
                      bridge[port],
                      peer_sock.home.memory(
                          addr
                      )
                      ));
        end
        agents[agent].set(addr, CST_I);
        count++;
      end
    end
    parked[port]    = 1'b0;
    link_down[port] = 1'b0;
    peer_port       = peer_sock.port_of(peer_sock.toward(sid));
    if (peer_port < 0 || !peer_sock.link_down[peer_port]) begin
      ref_m.cut_link(sid, peer[port], 1'b0);
    end
    release_ops(peer[port]);
    $display("[%0d] s%0d fabric: link of bridge %0d up, %0d copies dropped, %0d answers dropped",
             ref_m.now, sid, bridge[port], count, dropped[port]);
  endfunction

  // Responses and data in flight to a bridge at the end of its reset, and
  // CompAcks that agents hold for it, answer what it sent before the reset
  function int drop_answers(rw_node_t bridge_id);
    longint keys  [$];
    int     count;
    count = 0;
    foreach (agents[agent]) begin
      count += agents[agent].drop_acks(bridge_id);
    end
    foreach (flight[due]) begin
      keys.push_back(due);
    end
    foreach (keys[index]) begin
      tb_msg_t keep[$];
      foreach (flight[keys[index]][entry]) begin
        tb_msg_t msg;
        msg = flight[keys[index]][entry];
        if (msg.tgt == bridge_id && (msg.ch == CH_RSP || msg.ch == CH_DAT)) begin
          count++;
        end else begin
          keep.push_back(msg);
        end
      end
      if (keep.size() == 0) begin
        flight.delete(keys[index]);
      end else begin
        flight[keys[index]] = keep;
      end
    end
    return count;
  endfunction

  function int flush_from(rw_node_t bridge_id);
    tb_msg_t now_due[$];
    longint  keys   [$];
    foreach (flight[due]) begin
      keys.push_back(due);
    end
    foreach (keys[index]) begin
      tb_msg_t keep[$];
      foreach (flight[keys[index]][entry]) begin
        tb_msg_t msg;
        msg = flight[keys[index]][entry];
        if (msg.src != bridge_id) begin
          keep.push_back(msg);
        end else if (msg.ch != CH_REQ) begin
          now_due.push_back(msg);
        end
      end
      if (keep.size() == 0) begin
        flight.delete(keys[index]);
      end else begin
        flight[keys[index]] = keep;
      end
    end
    foreach (now_due[index]) begin
      deliver(now_due[index]);
    end
    return now_due.size();
  endfunction

  // A socket model built again while its bridge runs on takes over the
  // credits held on both sides of the bridge ports
  function void adopt_credits(rw_tb_socket old);
    for (int port = 0; port < ports; port++) begin
      for (int ch = 0; ch < N_CH; ch++) begin
        bridge_crd[port][ch]        = old.bridge_crd[port][ch];
        bridge_crd_total[port][ch]  = old.bridge_crd_total[port][ch];
        bridge_sent_total[port][ch] = old.bridge_sent_total[port][ch];
        tb_crd_avail[port][ch]      = old.tb_crd_avail[port][ch];
        tb_crd_pend[port][ch]       = old.tb_crd_pend[port][ch];
        tb_free_at[port][ch]        = old.tb_free_at[port][ch];
      end
      beat1_next[port] = old.beat1_next[port];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Fabric routing
  // ---------------------------------------------------------------------------

  function void send(tb_msg_t msg);
    longint due;
    due = ref_m.now + longint'(fab_lat) + longint'(urand_range(0, jitter));
    flight[due].push_back(msg);
  endfunction

  function void deliver(tb_msg_t msg);
    int port;
    if (ref_m.watch_vld && msg.addr == ref_m.watch) begin
      ref_m.note($sformatf(
                 "s%0d %s %0d->%0d id %h dbid %h cst %s dirty %0d fwded %0d ver %0d",
                 sid,
                 msg.op.name(),
                 msg.src,
                 msg.tgt,
                 msg.id,
                 msg.dbid,
                 cst_name(
                     msg.cst
                 ),
                 msg.dirty,
                 msg.fwded,
                 msg.ver
                 ));
    end
    port = port_of(msg.tgt);
    if (port >= 0 && (in_reset[port] || parked[port]) &&
        (msg.ch == CH_RSP || msg.ch == CH_DAT)) begin
      dropped[port]++;
    end else if (port >= 0) begin
      to_bridge[port][msg.ch].push_back(msg);
    end else if (msg.tgt == HOME_NODE) begin
      home.receive(msg);
    end else if (msg.tgt == COMBINER_NODE) begin
      combine(msg);
    end else if (int'(msg.tgt) < N_AGENT) begin
      check_clean(msg);
      ref_m.granting = 1'b1;
      agents[int'(msg.tgt)].receive(msg);
      ref_m.granting = 1'b0;
    end else begin
      ref_m.error($sformatf("s%0d fabric: %s to unknown node %0d", sid, msg.op.name(), msg.tgt));
    end
  endfunction

  // Poisoned data for a read of a line that the peer held shared only at
  // a reset alone. Bridge data carries no line, so it is found by the ID,
  // and an ID that names no open line of the reader fails the check.
  function void check_clean(tb_msg_t msg);
    rw_tb_agent reader;
    rw_addr_t   addr;
    if (msg.op != OP_COMP_DATA || !msg.poison) begin
      return;
    end
    reader = agents[int'(msg.tgt)];
    if (msg.src == HOME_NODE) begin
      addr = msg.addr;
    end else if (reader.id_line.exists(msg.id)) begin
      addr = reader.id_line[msg.id];
    end else begin
      ref_m.error($sformatf(
                  "s%0d a%0d: poisoned CompData from node %0d with id %h, which names no line of the reader",
                  sid,
                  reader.aid,
                  msg.src,
                  msg.id
                  ));
      return;
    end
    ref_m.poisoned_read(reader.gidx, addr, $sformatf("s%0d a%0d CompData", sid, reader.aid));
  endfunction

  // ---------------------------------------------------------------------------
  // Copies across a lost link
  // ---------------------------------------------------------------------------

  // Runs before the agents issue. An operation that would read or write a
  // copy held across a lost link waits, and so does every later one of the
  // same agent and line. Operations that give up the copy still run.
  function void hold_uses();
    foreach (agents[agent]) begin
      rw_tb_agent owner;
      tb_op_t     keep     [        $];
      bit         line_held[rw_addr_t];
      owner = agents[agent];
      foreach (held_ops[agent][index]) begin
        line_held[held_ops[agent][index].addr] = 1'b1;
      end
      foreach (owner.ops[index]) begin
        tb_op_t  entry;
        rw_cst_e cst;
        bit      use_copy;
        entry = owner.ops[index];
        cst = owner.state(entry.addr);
        use_copy = ref_m.held_across(entry.addr, owner.gidx) && cst_valid(cst) &&
            (entry.op == AOP_RDS || entry.op == AOP_RDU || entry.op == AOP_CLU ||
             entry.op == AOP_STORE);
        if (use_copy || line_held.exists(entry.addr)) begin
          line_held[entry.addr] = 1'b1;
          held_ops[agent].push_back(entry);
        end else begin
          keep.push_back(entry);
        end
      end
      owner.ops = keep;
    end
  endfunction

  // Once the copies are dropped the held operations go ahead of the
  // agent's newer ones, as misses over the working link
  function void release_ops(int home_sock);
    int count;
    count = 0;
    foreach (agents[agent]) begin
      tb_op_t keep[$];
      tb_op_t back[$];
      foreach (held_ops[agent][index]) begin
        if (home_of(held_ops[agent][index].addr) == home_sock) begin
          back.push_back(held_ops[agent][index]);
        end else begin
          keep.push_back(held_ops[agent][index]);
        end
      end
      held_ops[agent]   = keep;
      agents[agent].ops = {back, agents[agent].ops};
      count += back.size();
    end
    if (count > 0) begin
      $display("[%0d] s%0d fabric: %0d operations on copies across the link go ahead", ref_m.now,
               sid, count);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Snoop broadcast and combined response
  // ---------------------------------------------------------------------------

  // A bridge snoop reaches every caching agent of the socket but not the
  // other bridge, which holds no line homed outside the socket, and the
  // fabric answers it once
  function void broadcast(int port, tb_msg_t snp);
    comb_t   entry;
    rw_fid_t tag;
    if (snp.op != OP_SNP_SHARED && snp.op != OP_SNP_UNIQUE) begin
      ref_m.error($sformatf("s%0d bridge broadcast a %s", sid, snp.op.name()));
      return;
    end
    if (home_of(snp.addr) == sid) begin
      ref_m.error($sformatf("s%0d bridge snooped local line %h", sid, snp.addr));
    end
    foreach (comb[key]) begin
      if (comb[key].port == port && comb[key].id == snp.id && !comb[key].dead) begin
        ref_m.error($sformatf("s%0d bridge reused snoop id %h in flight", sid, snp.id));
        return;
      end
    end
    tag = rw_fid_t'(comb_next);
    comb_next++;
    entry.port      = port;
    entry.id        = snp.id;
    entry.addr      = snp.addr;
    entry.pending   = 0;
    entry.cst       = CST_I;
    entry.have_data = 1'b0;
    entry.data      = empty_msg();
    entry.dead      = 1'b0;
    for (int agent = 0; agent < N_AGENT; agent++) begin
      if (!(snp.req_vld && int'(snp.req_node) == agent)) begin
        tb_msg_t copy;
        copy         = snp;
        copy.src     = COMBINER_NODE;
        copy.tgt     = rw_node_t'(agent);
        copy.id      = tag;
        copy.req_vld = 1'b0;
        send(copy);
        entry.pending++;
      end
    end
    comb[tag] = entry;
    if (entry.pending == 0) begin
      combine_done(tag);
    end
  endfunction

  function void combine(tb_msg_t rsp);
    if (!comb.exists(rsp.id)) begin
      ref_m.error($sformatf("s%0d fabric: snoop answer with unknown id %h", sid, rsp.id));
      return;
    end
    if (rsp.cst > comb[rsp.id].cst) begin
      comb[rsp.id].cst = rsp.cst;
    end
    if (rsp.op == OP_SNP_RSP_DATA) begin
      if (comb[rsp.id].have_data) begin
        ref_m.error($sformatf("s%0d fabric: two dirty answers for line %h", sid, rsp.addr));
      end
      comb[rsp.id].have_data = 1'b1;
      comb[rsp.id].data      = rsp;
    end
    comb[rsp.id].pending--;
    if (comb[rsp.id].pending == 0) begin
      combine_done(rsp.id);
    end
  endfunction

  function void combine_done(rw_fid_t tag);
    tb_msg_t rsp;
    comb_t   entry;
    entry = comb[tag];
    if (entry.dead) begin
      comb.delete(tag);
      return;
    end
    rsp       = empty_msg();
    rsp.ch    = CH_RSP;
    rsp.op    = OP_SNP_RSP;
    rsp.addr  = entry.addr;
    rsp.src   = COMBINER_NODE;
    rsp.tgt   = node[entry.port];
    rsp.id    = entry.id;
    rsp.cst   = entry.cst;
    rsp.dirty = entry.have_data;
    send(rsp);
    if (entry.have_data) begin
      tb_msg_t data;
      data     = entry.data;
      data.src = COMBINER_NODE;
      data.tgt = node[entry.port];
      data.id  = entry.id;
      data.cst = entry.cst;
      send(data);
    end
    comb.delete(tag);
  endfunction

  // ---------------------------------------------------------------------------
  // Bridge transmit side, as the fabric receives it
  // ---------------------------------------------------------------------------

  function void take(int port, tb_ch_e ch, tb_msg_t msg);
    if (tb_crd_avail[port][ch] <= 0) begin
      ref_m.error($sformatf(
                  "s%0d bridge %0d sent %s on channel %0d without a credit",
                  sid,
                  bridge[port],
                  msg.op.name(),
                  ch
                  ));
    end else begin
      tb_crd_avail[port][ch]--;
    end
    tb_free_at[port][ch].push_back(ref_m.now + longint'(urand_range(0, service_max)));
  endfunction

  // An agent finds the line of a response by its own ID, which the bridge
  // echoes, so the stamp is taken only for agent targets
  function void stamp_out(tb_msg_t msg);
    rw_addr_t addr;
    if (int'(msg.tgt) < N_AGENT && agents[int'(msg.tgt)].id_line.exists(msg.id)) begin
      addr = agents[int'(msg.tgt)].id_line[msg.id];
      if (!fab_out_at.exists(addr)) begin
        fab_out_at[addr] = ref_m.now;
      end
    end
  endfunction

  // A request or snoop that the bridge has answered is no longer its own.
  // From the end of its reset until its link is up, the bridge answers
  // every snoop with poisoned data (interface specification, section 8).
  function void answered(int port, tb_msg_t msg);
    if (msg.tgt == HOME_NODE && parked[port] &&
        ((msg.op == OP_SNP_RSP && !msg.dirty) || (msg.op == OP_SNP_RSP_DATA && !msg.poison))) begin
      ref_m.error($sformatf(
                  "s%0d bridge %0d answered a snoop of line %h with %s in state %s before its link was up, expected poisoned data",
                  sid,
                  bridge[port],
                  taken_snp[port].exists(
                      msg.id
                  ) ? taken_snp[port][msg.id] : '0,
                  msg.op.name(),
                  cst_name(
                      msg.cst
                  )
                  ));
    end
    if (msg.tgt == HOME_NODE) begin
      if (msg.op == OP_SNP_RSP_DATA || (msg.op == OP_SNP_RSP && !msg.dirty)) begin
        taken_snp[port].delete(msg.id);
      end
    end else if (int'(msg.tgt) < N_AGENT) begin
      taken_req[port].delete({msg.tgt, msg.id});
    end
  endfunction

  function void from_bridge(int port, tb_bout_t out);
    tb_msg_t msg;

    if (out.fab_tx_req_vld) begin
      msg       = empty_msg();
      msg.ch    = CH_REQ;
      msg.op    = out.fab_tx_req.op;
      msg.addr  = out.fab_tx_req.addr;
      msg.src   = out.fab_tx_req.src;
      msg.id    = out.fab_tx_req.id;
      msg.owned = out.fab_tx_req.owned;
      msg.tgt   = HOME_NODE;
      take(port, CH_REQ, msg);
      if (msg.src != node[port]) begin
        ref_m.error($sformatf("s%0d bridge request with source node %0d", sid, msg.src));
      end
      if (home_of(msg.addr) != sid) begin
        ref_m.error(
            $sformatf(
            "s%0d bridge sent %s for peer line %h to the fabric", sid, msg.op.name(), msg.addr));
      end else begin
        send(msg);
      end
    end

    if (out.fab_tx_snp_vld) begin
      msg          = empty_msg();
      msg.ch       = CH_SNP;
      msg.op       = out.fab_tx_snp.op;
      msg.addr     = out.fab_tx_snp.addr;
      msg.src      = out.fab_tx_snp.src;
      msg.id       = out.fab_tx_snp.id;
      msg.req_vld  = out.fab_tx_snp.req_vld;
      msg.req_node = out.fab_tx_snp.req_node;
      msg.req_id   = out.fab_tx_snp.req_id;
      take(port, CH_SNP, msg);
      broadcast(port, msg);
    end

    if (out.fab_tx_rsp_vld) begin
      msg        = empty_msg();
      msg.ch     = CH_RSP;
      msg.op     = out.fab_tx_rsp.op;
      msg.tgt    = out.fab_tx_rsp.tgt;
      msg.src    = out.fab_tx_rsp.src;
      msg.id     = out.fab_tx_rsp.id;
      msg.dbid   = out.fab_tx_rsp.dbid;
      msg.cst    = out.fab_tx_rsp.cst;
      msg.dirty  = out.fab_tx_rsp.dirty;
      msg.poison = out.fab_tx_rsp.poison;
      msg.fwded  = out.fab_tx_rsp.fwded;
      take(port, CH_RSP, msg);
      stamp_out(msg);
      answered(port, msg);
      send(msg);
    end

    if (out.fab_tx_dat_vld) begin
      msg        = empty_msg();
      msg.ch     = CH_DAT;
      msg.op     = out.fab_tx_dat.op;
      msg.tgt    = out.fab_tx_dat.tgt;
      msg.src    = out.fab_tx_dat.src;
      msg.home   = out.fab_tx_dat.home;
      msg.id     = out.fab_tx_dat.id;
      msg.dbid   = out.fab_tx_dat.dbid;
      msg.cst    = out.fab_tx_dat.cst;
      msg.dirty  = out.fab_tx_dat.dirty;
      msg.poison = out.fab_tx_dat.poison;
      if (((msg.cst == CST_M) || (msg.cst == CST_O)) && !msg.dirty) begin
        ref_m.error($sformatf(
                    "s%0d bridge data: %s in state %s without dirty, id %h",
                    sid,
                    msg.op.name(),
                    cst_name(
                        msg.cst
                    ),
                    msg.id
                    ));
      end
      take(port, CH_DAT, msg);
      data_beats_out++;
      if (out.fab_tx_dat.beat == 1'b0) begin
        if (beat0_vld[port]) begin
          ref_m.error($sformatf(
                      "s%0d bridge data: beat 0 of id %h interleaved after beat 0 of %h",
                      sid,
                      msg.id,
                      beat0_msg[port].id
                      ));
        end
        stamp_out(msg);
        msg.raw         = 1'b1;
        msg.beat0       = out.fab_tx_dat.data;
        beat0_msg[port] = msg;
        beat0_vld[port] = 1'b1;
      end else if (!beat0_vld[port] || beat0_msg[port].id != msg.id ||
                   beat0_msg[port].tgt != msg.tgt) begin
        ref_m.error($sformatf("s%0d bridge data: beat 1 of id %h without its beat 0", sid, msg.id));
        beat0_vld[port] = 1'b0;
      end else begin
        msg             = beat0_msg[port];
        msg.beat1       = out.fab_tx_dat.data;
        beat0_vld[port] = 1'b0;
        answered(port, msg);
        send(msg);
      end
    end

    count_credits(port, out);
  endfunction

  // Credits granted by the bridge for its receive queues. They start in the
  // first cycle after reset, before the environment runs, so this is also
  // called while the table is loaded.
  function void count_credits(int port, tb_bout_t out);
    for (int ch = 0; ch < N_CH; ch++) begin
      if (out.fab_rx_crd[ch]) begin
        bridge_crd[port][ch]++;
        bridge_crd_total[port][ch]++;
        if (bridge_crd_total[port][ch] - bridge_sent_total[port][ch] > longint'(FAB_RX_CRD[ch])) begin
          ref_m.error(
              $sformatf(
              "s%0d bridge granted more than %0d credits on channel %0d", sid, FAB_RX_CRD[ch], ch));
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Bridge receive side, driven by the fabric
  // ---------------------------------------------------------------------------

  function void to_bridge_drive(int port, ref tb_bin_t in);
    tb_msg_t            msg;
    bit      [N_CH-1:0] go;

    in.fab_rx_req_vld = 1'b0;
    in.fab_rx_snp_vld = 1'b0;
    in.fab_rx_rsp_vld = 1'b0;
    in.fab_rx_dat_vld = 1'b0;
    for (int ch = 0; ch < N_CH; ch++) begin
      go[ch] = (to_bridge[port][ch].size() > 0) && (bridge_crd[port][ch] > 0) &&
          !chance(send_gap_pct) && hold_left == 0 && !in_reset[port] &&
          !(ch == int'(CH_REQ) && parked[port]);
      if (go[ch]) begin
        bridge_crd[port][ch]--;
        bridge_sent_total[port][ch]++;
      end
    end

    if (go[CH_REQ]) begin
      msg                                = to_bridge[port][CH_REQ].pop_front();
      in.fab_rx_req_vld                  = 1'b1;
      in.fab_rx_req.op                   = msg.op;
      in.fab_rx_req.addr                 = msg.addr;
      in.fab_rx_req.src                  = msg.src;
      in.fab_rx_req.id                   = msg.id;
      in.fab_rx_req.owned                = msg.owned;
      taken_req[port][{msg.src, msg.id}] = msg.addr;
      if (!req_drive_at.exists(msg.addr)) begin
        req_drive_at[msg.addr] = ref_m.now;
      end
    end

    if (go[CH_SNP]) begin
      msg                     = to_bridge[port][CH_SNP].pop_front();
      in.fab_rx_snp_vld       = 1'b1;
      in.fab_rx_snp.op        = msg.op;
      in.fab_rx_snp.addr      = msg.addr;
      in.fab_rx_snp.src       = msg.src;
      in.fab_rx_snp.id        = msg.id;
      in.fab_rx_snp.req_vld   = msg.req_vld;
      in.fab_rx_snp.req_node  = msg.req_node;
      in.fab_rx_snp.req_id    = msg.req_id;
      taken_snp[port][msg.id] = msg.addr;
      if (parked[port]) begin
        home.window_snoop(msg.id, int'(node[port]));
      end
    end

    if (go[CH_RSP]) begin
      msg                  = to_bridge[port][CH_RSP].pop_front();
      in.fab_rx_rsp_vld    = 1'b1;
      in.fab_rx_rsp.op     = msg.op;
      in.fab_rx_rsp.tgt    = msg.tgt;
      in.fab_rx_rsp.src    = msg.src;
      in.fab_rx_rsp.id     = msg.id;
      in.fab_rx_rsp.dbid   = msg.dbid;
      in.fab_rx_rsp.cst    = msg.cst;
      in.fab_rx_rsp.dirty  = msg.dirty;
      in.fab_rx_rsp.poison = msg.poison;
      in.fab_rx_rsp.fwded  = msg.fwded;
    end

    // Both beats of a message go out before the next message starts
    if (go[CH_DAT]) begin
      msg                  = to_bridge[port][CH_DAT][0];
      in.fab_rx_dat_vld    = 1'b1;
      in.fab_rx_dat.op     = msg.op;
      in.fab_rx_dat.tgt    = msg.tgt;
      in.fab_rx_dat.src    = msg.src;
      in.fab_rx_dat.home   = msg.home;
      in.fab_rx_dat.id     = msg.id;
      in.fab_rx_dat.dbid   = msg.dbid;
      in.fab_rx_dat.cst    = msg.cst;
      in.fab_rx_dat.dirty  = msg.dirty;
      in.fab_rx_dat.poison = msg.poison;
      in.fab_rx_dat.beat   = beat1_next[port];
      in.fab_rx_dat.data   = enc_beat(msg.addr, msg.ver, beat1_next[port]);
      if (beat1_next[port]) begin
        void'(to_bridge[port][CH_DAT].pop_front());
      end
      beat1_next[port] = !beat1_next[port];
    end
  endfunction

  // Credits for the bridge transmit channels: the initial ones one per
  // cycle, then one per entry served, except while held or starved
  function void credit_drive(int port, ref tb_bin_t in);
    for (int ch = 0; ch < N_CH; ch++) begin
      in.fab_tx_crd[ch] = 1'b0;
      while (tb_free_at[port][ch].size() > 0 && tb_free_at[port][ch][0] <= ref_m.now) begin
        void'(tb_free_at[port][ch].pop_front());
        tb_crd_pend[port][ch]++;
      end
      if (starve_left[port][ch] > 0) begin
        starve_left[port][ch]--;
      end else if (starve_pct > 0 && starve_mask[ch] && chance(starve_pct)) begin
        starve_left[port][ch] = int'(urand_range(1, starve_len));
      end
      if (tb_crd_pend[port][ch] > 0 && !held[ch] && starve_left[port][ch] == 0 &&
          !in_reset[port] && hold_left == 0 &&
          !(ch == int'(CH_REQ) && req_hold_left[port] > 0) &&
          !(ch == int'(CH_REQ) && home.req_credit_held(
              node[port]
          ))) begin
        in.fab_tx_crd[ch] = 1'b1;
        tb_crd_pend[port][ch]--;
        tb_crd_avail[port][ch]++;
      end
    end
  endfunction

  // Window lengths are drawn from the upper half of their range, so that a
  // hold outlasts the bridge's own queues
  function void update_holds();
    if (hold_left > 0) begin
      hold_left--;
    end else if (hold_per_mille > 0 && chance_per_mille(hold_per_mille)) begin
      hold_left = int'(urand_range(hold_len / 2, hold_len));
    end
    for (int port = 0; port < ports; port++) begin
      if (req_hold_left[port] > 0) begin
        req_hold_left[port]--;
      end else if (req_hold_per_mille > 0 && chance_per_mille(req_hold_per_mille)) begin
        req_hold_left[port] = int'(urand_range(req_hold_len / 2, req_hold_len));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------

  function void step(tb_bout_t out[BRIDGES], ref tb_bin_t in[BRIDGES]);
    for (int port = 0; port < ports; port++) begin
      from_bridge(port, out[bridge[port]]);
    end

    // Anything due earlier is delivered too, so no message is stranded by a
    // cycle in which the environment did not step
    forever begin
      longint  first;
      tb_msg_t due   [$];
      if (flight.first(first) == 0 || first > ref_m.now) begin
        break;
      end
      due = flight[first];
      flight.delete(first);
      foreach (due[index]) begin
        deliver(due[index]);
      end
    end

    home.step();
    hold_uses();
    foreach (agents[agent]) begin
      agents[agent].step();
    end

    update_holds();
    for (int port = 0; port < ports; port++) begin
      credit_drive(port, in[bridge[port]]);
      to_bridge_drive(port, in[bridge[port]]);
    end
  endfunction

endclass
