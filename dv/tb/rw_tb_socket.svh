// =============================================================================
// rw_tb_socket.svh
// Socket fabric with agents, home and bridge port
// =============================================================================

class rw_tb_socket;

  typedef struct {
    int      pending;
    rw_cst_e cst;
    bit      have_data;
    tb_msg_t data;
  } comb_t;

  int sid;
  rw_tb_ref ref_m;
  rw_tb_agent agents[N_AGENT];
  rw_tb_home home;

  // Knobs
  int fab_lat;
  int jitter;
  int starve_pct;
  int starve_len;
  int service_max;
  int send_gap_pct;

  // Credit holds set by the environment for this cycle
  bit held[N_CH];

  // Messages inside the fabric, by delivery cycle
  tb_msg_t flight[longint][$];

  // Toward the bridge: queues, credits granted by the bridge
  tb_msg_t to_bridge[N_CH][$];
  int bridge_crd[N_CH];
  longint bridge_crd_total[N_CH];
  longint bridge_sent_total[N_CH];
  bit beat1_next;

  // From the bridge: credits it holds, entries being served
  int tb_crd_avail[N_CH];
  int tb_crd_pend[N_CH];
  longint tb_free_at[N_CH][$];
  int starve_left[N_CH];
  bit beat0_vld;
  tb_msg_t beat0_msg;

  // Broadcast snoops of the bridge being combined
  comb_t comb[rw_fid_t];

  // Measurement stamps
  longint req_drive_at[rw_addr_t];
  longint fab_out_at[rw_addr_t];
  longint data_beats_out;

  function new(rw_tb_ref model, int socket);
    ref_m = model;
    sid   = socket;
    for (int agent = 0; agent < N_AGENT; agent++) begin
      agents[agent] = new(this, ref_m, sid, agent);
    end
    home = new(this, ref_m, sid);
    fab_lat = 2;
    jitter = 0;
    starve_pct = 0;
    starve_len = 0;
    service_max = 0;
    send_gap_pct = 0;
    beat1_next = 1'b0;
    beat0_vld = 1'b0;
    data_beats_out = 0;
    for (int ch = 0; ch < N_CH; ch++) begin
      held[ch] = 1'b0;
      bridge_crd[ch] = 0;
      bridge_crd_total[ch] = 0;
      bridge_sent_total[ch] = 0;
      tb_crd_avail[ch] = 0;
      tb_crd_pend[ch] = TB_RX_DEPTH;
      starve_left[ch] = 0;
    end
  endfunction

  function bit idle();
    bit quiet;
    quiet = home.idle() && (flight.num() == 0) && (comb.num() == 0) && !beat0_vld;
    foreach (agents[agent]) begin
      quiet &= agents[agent].idle();
    end
    for (int ch = 0; ch < N_CH; ch++) begin
      quiet &= (to_bridge[ch].size() == 0) && (tb_free_at[ch].size() == 0);
    end
    return quiet;
  endfunction

  // A socket model built again while its bridge runs on takes over the
  // credits held on both sides of the bridge ports
  function void adopt_credits(rw_tb_socket old);
    for (int ch = 0; ch < N_CH; ch++) begin
      bridge_crd[ch] = old.bridge_crd[ch];
      bridge_crd_total[ch] = old.bridge_crd_total[ch];
      bridge_sent_total[ch] = old.bridge_sent_total[ch];
      tb_crd_avail[ch] = old.tb_crd_avail[ch];
      tb_crd_pend[ch] = old.tb_crd_pend[ch];
      tb_free_at[ch] = old.tb_free_at[ch];
    end
    beat1_next = old.beat1_next;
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
    if (msg.tgt == BRIDGE_NODE) begin
      to_bridge[msg.ch].push_back(msg);
    end else if (msg.tgt == HOME_NODE) begin
      home.receive(msg);
    end else if (msg.tgt == COMBINER_NODE) begin
      combine(msg);
    end else if (int'(msg.tgt) < N_AGENT) begin
      agents[int'(msg.tgt)].receive(msg);
    end else begin
      ref_m.error($sformatf("s%0d fabric: %s to unknown node %0d", sid, msg.op.name(), msg.tgt));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Snoop broadcast and combined response
  // ---------------------------------------------------------------------------

  function void broadcast(tb_msg_t snp);
    comb_t entry;
    if (snp.op != OP_SNP_SHARED && snp.op != OP_SNP_UNIQUE) begin
      ref_m.error($sformatf("s%0d bridge broadcast a %s", sid, snp.op.name()));
      return;
    end
    if (home_of(snp.addr) == sid) begin
      ref_m.error($sformatf("s%0d bridge snooped local line %h", sid, snp.addr));
    end
    if (comb.exists(snp.id)) begin
      ref_m.error($sformatf("s%0d bridge reused snoop id %h in flight", sid, snp.id));
      return;
    end
    entry.pending = 0;
    entry.cst = CST_I;
    entry.have_data = 1'b0;
    entry.data = empty_msg();
    for (int agent = 0; agent < N_AGENT; agent++) begin
      if (!(snp.req_vld && int'(snp.req_node) == agent)) begin
        tb_msg_t copy;
        copy = snp;
        copy.src = COMBINER_NODE;
        copy.tgt = rw_node_t'(agent);
        copy.req_vld = 1'b0;
        send(copy);
        entry.pending++;
      end
    end
    comb[snp.id] = entry;
    if (entry.pending == 0) begin
      combine_done(snp.id, snp.addr);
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
      comb[rsp.id].data = rsp;
    end
    comb[rsp.id].pending--;
    if (comb[rsp.id].pending == 0) begin
      combine_done(rsp.id, rsp.addr);
    end
  endfunction

  function void combine_done(rw_fid_t id, rw_addr_t addr);
    tb_msg_t rsp;
    rsp = empty_msg();
    rsp.ch = CH_RSP;
    rsp.op = OP_SNP_RSP;
    rsp.addr = addr;
    rsp.src = COMBINER_NODE;
    rsp.tgt = BRIDGE_NODE;
    rsp.id = id;
    rsp.cst = comb[id].cst;
    rsp.dirty = comb[id].have_data;
    send(rsp);
    if (comb[id].have_data) begin
      tb_msg_t data;
      data = comb[id].data;
      data.src = COMBINER_NODE;
      data.tgt = BRIDGE_NODE;
      data.cst = comb[id].cst;
      send(data);
    end
    comb.delete(id);
  endfunction

  // ---------------------------------------------------------------------------
  // Bridge transmit side, as the fabric receives it
  // ---------------------------------------------------------------------------

  function void take(tb_ch_e ch, tb_msg_t msg);
    if (tb_crd_avail[ch] <= 0) begin
      ref_m.error($sformatf(
                  "s%0d bridge sent %s on channel %0d without a credit", sid, msg.op.name(), ch));
    end else begin
      tb_crd_avail[ch]--;
    end
    tb_free_at[ch].push_back(ref_m.now + longint'(urand_range(0, service_max)));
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

  function void from_bridge(tb_bout_t out);
    tb_msg_t msg;

    if (out.fab_tx_req_vld) begin
      msg = empty_msg();
      msg.ch = CH_REQ;
      msg.op = out.fab_tx_req.op;
      msg.addr = out.fab_tx_req.addr;
      msg.src = out.fab_tx_req.src;
      msg.id = out.fab_tx_req.id;
      msg.owned = out.fab_tx_req.owned;
      msg.tgt = HOME_NODE;
      take(CH_REQ, msg);
      if (msg.src != BRIDGE_NODE) begin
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
      msg = empty_msg();
      msg.ch = CH_SNP;
      msg.op = out.fab_tx_snp.op;
      msg.addr = out.fab_tx_snp.addr;
      msg.src = out.fab_tx_snp.src;
      msg.id = out.fab_tx_snp.id;
      msg.req_vld = out.fab_tx_snp.req_vld;
      msg.req_node = out.fab_tx_snp.req_node;
      msg.req_id = out.fab_tx_snp.req_id;
      take(CH_SNP, msg);
      broadcast(msg);
    end

    if (out.fab_tx_rsp_vld) begin
      msg = empty_msg();
      msg.ch = CH_RSP;
      msg.op = out.fab_tx_rsp.op;
      msg.tgt = out.fab_tx_rsp.tgt;
      msg.src = out.fab_tx_rsp.src;
      msg.id = out.fab_tx_rsp.id;
      msg.dbid = out.fab_tx_rsp.dbid;
      msg.cst = out.fab_tx_rsp.cst;
      msg.dirty = out.fab_tx_rsp.dirty;
      msg.poison = out.fab_tx_rsp.poison;
      msg.fwded = out.fab_tx_rsp.fwded;
      take(CH_RSP, msg);
      stamp_out(msg);
      send(msg);
    end

    if (out.fab_tx_dat_vld) begin
      msg = empty_msg();
      msg.ch = CH_DAT;
      msg.op = out.fab_tx_dat.op;
      msg.tgt = out.fab_tx_dat.tgt;
      msg.src = out.fab_tx_dat.src;
      msg.home = out.fab_tx_dat.home;
      msg.id = out.fab_tx_dat.id;
      msg.dbid = out.fab_tx_dat.dbid;
      msg.cst = out.fab_tx_dat.cst;
      msg.dirty = out.fab_tx_dat.dirty;
      msg.poison = out.fab_tx_dat.poison;
      take(CH_DAT, msg);
      data_beats_out++;
      if (out.fab_tx_dat.beat == 1'b0) begin
        if (beat0_vld) begin
          ref_m.error($sformatf(
                      "s%0d bridge data: beat 0 of id %h interleaved after beat 0 of %h",
                      sid,
                      msg.id,
                      beat0_msg.id
                      ));
        end
        stamp_out(msg);
        msg.raw   = 1'b1;
        msg.beat0 = out.fab_tx_dat.data;
        beat0_msg = msg;
        beat0_vld = 1'b1;
      end else if (!beat0_vld || beat0_msg.id != msg.id || beat0_msg.tgt != msg.tgt) begin
        ref_m.error($sformatf("s%0d bridge data: beat 1 of id %h without its beat 0", sid, msg.id));
        beat0_vld = 1'b0;
      end else begin
        msg = beat0_msg;
        msg.beat1 = out.fab_tx_dat.data;
        beat0_vld = 1'b0;
        send(msg);
      end
    end

    count_credits(out);
  endfunction

  // Credits granted by the bridge for its receive queues. They start in the
  // first cycle after reset, before the environment runs, so this is also
  // called while the table is loaded.
  function void count_credits(tb_bout_t out);
    for (int ch = 0; ch < N_CH; ch++) begin
      if (out.fab_rx_crd[ch]) begin
        bridge_crd[ch]++;
        bridge_crd_total[ch]++;
        if (bridge_crd_total[ch] - bridge_sent_total[ch] > longint'(FAB_RX_CRD[ch])) begin
          ref_m.error($sformatf(
                      "s%0d bridge granted more than %0d credits on channel %0d", sid, FAB_RX_CRD[ch], ch
                      ));
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Bridge receive side, driven by the fabric
  // ---------------------------------------------------------------------------

  function void to_bridge_drive(ref tb_bin_t in);
    tb_msg_t msg;
    bit [N_CH-1:0] go;

    in.fab_rx_req_vld = 1'b0;
    in.fab_rx_snp_vld = 1'b0;
    in.fab_rx_rsp_vld = 1'b0;
    in.fab_rx_dat_vld = 1'b0;
    for (int ch = 0; ch < N_CH; ch++) begin
      go[ch] = (to_bridge[ch].size() > 0) && (bridge_crd[ch] > 0) && !chance(send_gap_pct);
      if (go[ch]) begin
        bridge_crd[ch]--;
        bridge_sent_total[ch]++;
      end
    end

    if (go[CH_REQ]) begin
      msg = to_bridge[CH_REQ].pop_front();
      in.fab_rx_req_vld = 1'b1;
      in.fab_rx_req.op = msg.op;
      in.fab_rx_req.addr = msg.addr;
      in.fab_rx_req.src = msg.src;
      in.fab_rx_req.id = msg.id;
      in.fab_rx_req.owned = msg.owned;
      if (!req_drive_at.exists(msg.addr)) begin
        req_drive_at[msg.addr] = ref_m.now;
      end
    end

    if (go[CH_SNP]) begin
      msg = to_bridge[CH_SNP].pop_front();
      in.fab_rx_snp_vld = 1'b1;
      in.fab_rx_snp.op = msg.op;
      in.fab_rx_snp.addr = msg.addr;
      in.fab_rx_snp.src = msg.src;
      in.fab_rx_snp.id = msg.id;
      in.fab_rx_snp.req_vld = msg.req_vld;
      in.fab_rx_snp.req_node = msg.req_node;
      in.fab_rx_snp.req_id = msg.req_id;
    end

    if (go[CH_RSP]) begin
      msg = to_bridge[CH_RSP].pop_front();
      in.fab_rx_rsp_vld = 1'b1;
      in.fab_rx_rsp.op = msg.op;
      in.fab_rx_rsp.tgt = msg.tgt;
      in.fab_rx_rsp.src = msg.src;
      in.fab_rx_rsp.id = msg.id;
      in.fab_rx_rsp.dbid = msg.dbid;
      in.fab_rx_rsp.cst = msg.cst;
      in.fab_rx_rsp.dirty = msg.dirty;
      in.fab_rx_rsp.poison = msg.poison;
      in.fab_rx_rsp.fwded = msg.fwded;
    end

    // Both beats of a message go out before the next message starts
    if (go[CH_DAT]) begin
      msg = to_bridge[CH_DAT][0];
      in.fab_rx_dat_vld = 1'b1;
      in.fab_rx_dat.op = msg.op;
      in.fab_rx_dat.tgt = msg.tgt;
      in.fab_rx_dat.src = msg.src;
      in.fab_rx_dat.home = msg.home;
      in.fab_rx_dat.id = msg.id;
      in.fab_rx_dat.dbid = msg.dbid;
      in.fab_rx_dat.cst = msg.cst;
      in.fab_rx_dat.dirty = msg.dirty;
      in.fab_rx_dat.poison = msg.poison;
      in.fab_rx_dat.beat = beat1_next;
      in.fab_rx_dat.data = enc_beat(msg.addr, msg.ver, beat1_next);
      if (beat1_next) begin
        void'(to_bridge[CH_DAT].pop_front());
      end
      beat1_next = !beat1_next;
    end
  endfunction

  // Credits for the bridge transmit channels: the initial ones one per
  // cycle, then one per entry served, except while held or starved
  function void credit_drive(ref tb_bin_t in);
    for (int ch = 0; ch < N_CH; ch++) begin
      in.fab_tx_crd[ch] = 1'b0;
      while (tb_free_at[ch].size() > 0 && tb_free_at[ch][0] <= ref_m.now) begin
        void'(tb_free_at[ch].pop_front());
        tb_crd_pend[ch]++;
      end
      if (starve_left[ch] > 0) begin
        starve_left[ch]--;
      end else if (starve_pct > 0 && chance(starve_pct)) begin
        starve_left[ch] = int'(urand_range(1, starve_len));
      end
      if (tb_crd_pend[ch] > 0 && !held[ch] && starve_left[ch] == 0) begin
        in.fab_tx_crd[ch] = 1'b1;
        tb_crd_pend[ch]--;
        tb_crd_avail[ch]++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------

  function void step(tb_bout_t out, ref tb_bin_t in);
    from_bridge(out);

    // Anything due earlier is delivered too, so no message is stranded by a
    // cycle in which the environment did not step
    forever begin
      longint first;
      tb_msg_t due[$];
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
    foreach (agents[agent]) begin
      agents[agent].step();
    end

    credit_drive(in);
    to_bridge_drive(in);
  endfunction

endclass
