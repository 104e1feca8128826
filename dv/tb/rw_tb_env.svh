// =============================================================================
// rw_tb_env.svh
// System environment, stimulus and end checks
// =============================================================================

class rw_tb_env;

  rw_tb_ref ref_m;
  rw_tb_socket sock[SOCKETS];
  rw_tb_link link[LINKS];
  rw_tb_trace trc[BRIDGES];
  rw_tb_case cs;

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------

  string test;
  int ops_target;
  int pool;
  int rate_pct;
  bit init_random;
  bit both_ways;
  bit local_only;
  int stream_lines;
  int stream_store_pct;
  int stream_wb_pct;
  int probes;
  int probe_gap;
  longint stall_limit;
  bit trace_on;
  bit trace_print;

  int home_lat;
  int fab_lat;
  int jitter;
  int ack_delay;
  int fab_starve_pct;
  int fab_starve_len;
  int fab_starve_mask;
  int service_max;
  int send_gap_pct;
  int link_delay;
  int link_bp_pct;
  int link_starve_pct;
  int link_starve_len;
  int link_starve_mask;
  int link_stall_per_mille;
  int link_stall_len;
  int fab_hold_per_mille;
  int fab_hold_len;
  int req_hold_per_mille;
  int req_hold_len;
  bit snoop_all;
  bit allow_poison;
  int pass_owned_pct;

  // Weights of the random operations, in the order of tb_aop_e up to
  // AOP_DROP, used in place of the default mix when set
  int mix[AOP_COUNT];
  bit mix_vld;

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------

  typedef enum int {
    PH_WARM_EXCL,
    PH_WARM_SHARED,
    PH_RUN,
    PH_DRAIN,
    PH_DONE
  } phase_e;

  phase_e phase;
  longint t0;
  longint issued;
  int case_next;
  int state_next;
  int fault_next;
  int stream_next;

  // Probe reads of the loaded latency test, and when the last one closed
  int probe_uid[$];
  longint probe_free_at;
  bit stream_short;

  // Headers of the faulty peer sent to a link tracker number beyond the
  // last tracker, with the line of the first, by bridge
  int raw_sent[BRIDGES];
  rw_addr_t raw_first[BRIDGES];
  bit finished;
  bit failed_stall;

  // A bridge in reset is not stepped (off), nor is the socket that holds it,
  // and a socket cut off from the system by a reset of its bridge alone gets
  // no stimulus (cut)
  bit off[BRIDGES];
  bit cut[SOCKETS];

  // A test sequence can keep the run from finishing while it works
  bit hold_finish;

  // A reset of one bridge alone whose sockets stay in the system: every home
  // keeps lost data as poison, and poison may reach any requester
  bit poison_kept;

  // Operation of each timeline step, for the deadlines of the case
  int step_uid[int];
  longint drain_since;

  // The models must stay quiet this long before the run finishes, because a
  // message just delivered by a link is still inside its bridge. A remote
  // writeback already complete at its writer is such a message.
  localparam int DRAIN_SETTLE = 64;
  int     quiet_cycles;

  // Fabric snoops that entered a bridge while their line was a pending
  // back-invalidation victim in its filter
  int     victim_snoops     [BRIDGES];

  // Reset of one bridge alone placed after beat 0 of a data message
  // (+cut_beat=comp_data, wr_data or snp_rsp_data): the opcode, the bridge
  // armed by the test sequence and the cycle at which the reset was taken
  bit     cut_vld;
  rw_op_e cut_op;
  int     cut_bridge;
  longint cut_at;

  // Cycles in which a bridge moves data on each of its data ports (link and
  // fabric beats in, fabric and link beats out) and on all four at once
  longint data_port_use     [BRIDGES] [4];
  longint data_ports_busy   [BRIDGES];
  int     expect_ports_busy;

  function new();
    ref_m                = new();
    test                 = "random";
    ops_target           = 1000;
    pool                 = 16;
    rate_pct             = 20;
    init_random          = 1'b0;
    both_ways            = 1'b1;
    local_only           = 1'b0;
    stream_lines         = 1000;
    stream_store_pct     = 0;
    stream_wb_pct        = 0;
    probes               = 40;
    probe_gap            = 37;
    stall_limit          = 8000;
    trace_on             = 1'b0;
    trace_print          = 1'b0;
    home_lat             = 20;
    fab_lat              = 2;
    jitter               = 0;
    ack_delay            = 0;
    fab_starve_pct       = 0;
    fab_starve_len       = 0;
    fab_starve_mask      = 'hF;
    service_max          = 0;
    send_gap_pct         = 0;
    link_delay           = 100;
    link_bp_pct          = 0;
    link_starve_pct      = 0;
    link_starve_len      = 0;
    link_starve_mask     = 'hF;
    link_stall_per_mille = 0;
    link_stall_len       = 0;
    fab_hold_per_mille   = 0;
    fab_hold_len         = 0;
    req_hold_per_mille   = 0;
    req_hold_len         = 0;
    mix_vld              = 1'b0;
    poison_kept          = 1'b0;
    snoop_all            = 1'b0;
    allow_poison         = 1'b0;
    pass_owned_pct       = 0;
    cut_bridge           = -1;
    cut_at               = -1;
    cut_vld              = cut_beat_arg(cut_op);
    expect_ports_busy    = 0;
    build();
  endfunction

  static function bit cut_beat_arg(output rw_op_e op);
    string name;
    op = OP_COMP_DATA;
    if (!$value$plusargs("cut_beat=%s", name)) begin
      return 1'b0;
    end
    case (name)
      "comp_data":    op = OP_COMP_DATA;
      "wr_data":      op = OP_WR_DATA;
      "snp_rsp_data": op = OP_SNP_RSP_DATA;
      default: begin
        $display("ERROR +cut_beat=%s names no data message", name);
        $fatal(1);
      end
    endcase
    return 1'b1;
  endfunction

  // Models are built again after a reset, keeping the error count
  function void build();
    int errors;
    errors       = ref_m.errors;
    ref_m        = new();
    ref_m.errors = errors;
    for (int s = 0; s < SOCKETS; s++) begin
      sock[s] = new(ref_m, s);
    end
    for (int b = 0; b < BRIDGES; b++) begin
      trc[b]       = new(ref_m, b);
      trc[b].print = trace_print;
    end
    for (int k = 0; k < LINKS; k++) begin
      link[k] = new(ref_m);
    end
    if (cs == null) begin
      cs = new(ref_m);
    end else begin
      cs.ref_m = ref_m;
    end
    phase         = PH_WARM_EXCL;
    issued        = 0;
    case_next     = 0;
    state_next    = 0;
    fault_next    = 0;
    stream_next   = 0;
    raw_sent      = '{default: 0};
    raw_first     = '{default: '0};
    finished      = 1'b0;
    failed_stall  = 1'b0;
    hold_finish   = 1'b0;
    drain_since   = 0;
    quiet_cycles  = 0;
    probe_free_at = 0;
    stream_short  = 1'b0;
    step_uid.delete();
    probe_uid.delete();
    for (int s = 0; s < SOCKETS; s++) begin
      cut[s] = 1'b0;
    end
    for (int b = 0; b < BRIDGES; b++) begin
      off[b]             = 1'b0;
      victim_snoops[b]   = 0;
      data_ports_busy[b] = 0;
      data_port_use[b]   = '{default: 0};
    end
  endfunction

  // A message sent after the models went quiet can meet a fabric hold, a
  // request hold and a link stall on its way out and again on its answer
  function int hold_slack();
    int slack;
    slack = 0;
    if (fab_hold_per_mille > 0) slack += fab_hold_len;
    if (req_hold_per_mille > 0) slack += req_hold_len;
    if (link_stall_per_mille > 0) slack += link_stall_len;
    return 2 * slack;
  endfunction

  // Every trace record is printed, for debug
  function void set_trace_print(bit on);
    trace_print = on;
    for (int b = 0; b < BRIDGES; b++) begin
      trc[b].print = on;
    end
  endfunction

  function void apply_knobs();
    for (int s = 0; s < SOCKETS; s++) begin
      sock[s].fab_lat            = (fab_lat < 1) ? 1 : fab_lat;
      sock[s].jitter             = jitter;
      sock[s].starve_pct         = fab_starve_pct;
      sock[s].starve_len         = fab_starve_len;
      sock[s].starve_mask        = fab_starve_mask;
      sock[s].service_max        = service_max;
      sock[s].send_gap_pct       = send_gap_pct;
      sock[s].hold_per_mille     = fab_hold_per_mille;
      sock[s].hold_len           = fab_hold_len;
      sock[s].req_hold_per_mille = req_hold_per_mille;
      sock[s].req_hold_len       = req_hold_len;
      sock[s].home.latency       = home_lat;
      sock[s].home.snoop_all     = snoop_all;
      sock[s].home.allow_poison  = allow_poison || cs.poison[s] || poison_kept;
      sock[s].home.keep_poison   = poison_kept;
      foreach (sock[s].agents[a]) begin
        sock[s].agents[a].ack_delay_max  = ack_delay;
        sock[s].agents[a].allow_poison   = allow_poison || cs.poison[s] || poison_kept;
        sock[s].agents[a].pass_owned_pct = pass_owned_pct;
      end
    end
    foreach (cs.delays[index]) begin
      sock[home_of(cs.delays[index].addr)].home.extra[cs.delays[index].addr] =
          cs.delays[index].cycles;
    end
    foreach (cs.unchecked[index]) begin
      ref_m.unchecked[cs.unchecked[index]] = 1'b1;
    end
    for (int k = 0; k < LINKS; k++) begin
      link[k].delay            = (cs.link_delay > 0) ? cs.link_delay : link_delay;
      link[k].backpressure_pct = link_bp_pct;
      link[k].starve_pct       = link_starve_pct;
      link[k].starve_len       = link_starve_len;
      link[k].starve_mask      = link_starve_mask;
      link[k].stall_per_mille  = link_stall_per_mille;
      link[k].stall_len        = link_stall_len;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Initial state
  // ---------------------------------------------------------------------------

  // A line starts in a legal MOESI pattern among the agents of its home
  // socket. The filters start empty, so the peer holds nothing yet.
  function void init_home_line(rw_addr_t addr, int pattern);
    int s;
    int first;
    s     = home_of(addr);
    first = int'(urand_range(0, N_AGENT - 1));
    case (pattern)
      1:       set_line(s, first, addr, CST_M);
      2:       set_line(s, first, addr, CST_E);
      3: begin
        set_line(s, first, addr, CST_O);
        set_line(s, (first + 1) % N_AGENT, addr, CST_S);
      end
      4: begin
        set_line(s, first, addr, CST_S);
        set_line(s, (first + 2) % N_AGENT, addr, CST_S);
      end
      default: ;
    endcase
  endfunction

  function void set_line(int s, int agent, rw_addr_t addr, rw_cst_e cst);
    int unsigned version;
    if (cst_dirty(cst) && ref_m.version(addr) == 0) begin
      ref_m.latest[addr] = 1;
    end
    version = ref_m.version(addr);
    sock[s].agents[agent].init_line(addr, cst, version);
    sock[s].home.init_line(addr, agent, cst);
    if (!cst_dirty(cst) && !ref_m.latest.exists(addr)) begin
      ref_m.latest[addr] = 0;
    end
  endfunction

  function int push(int s, int agent, tb_aop_e op, rw_addr_t addr);
    int uid;
    uid = ref_m.op_open(s, agent, op, addr);
    sock[s].agents[agent].push_op(uid, op, addr);
    issued++;
    return uid;
  endfunction

  // ---------------------------------------------------------------------------
  // Start
  // ---------------------------------------------------------------------------

  function void start(longint now);
    ref_m.now          = now;
    ref_m.last_done_at = now;
    t0                 = now;
    apply_knobs();
    if (init_random) begin
      for (int index = 0; index < pool; index++) begin
        rw_addr_t addr;
        addr = RAND_BASE + rw_addr_t'(index);
        init_home_line(addr, int'(urand_range(0, 4)));
      end
    end

    // Case lines homed in the agent's own socket are set directly. Lines
    // homed in the peer are brought in by traffic before the timeline starts.
    foreach (cs.inits[index]) begin
      rw_addr_t addr;
      addr = cs.inits[index].addr;
      if (home_of(addr) == cs.inits[index].sock) begin
        set_line(cs.inits[index].sock, cs.inits[index].agent, addr, cs.inits[index].cst);
      end
    end
    foreach (cs.home_poison[index]) begin
      sock[home_of(cs.home_poison[index])].home.hold_poisoned(cs.home_poison[index]);
    end
    phase = PH_WARM_EXCL;
    warm(1'b1);
  endfunction

  function void warm(bit exclusive);
    foreach (cs.inits[index]) begin
      rw_addr_t addr;
      rw_cst_e  cst;
      addr = cs.inits[index].addr;
      cst  = cs.inits[index].cst;
      if (home_of(addr) != cs.inits[index].sock && cst != CST_I) begin
        if (exclusive && cst != CST_S) begin
          tb_aop_e op;
          op = cst_dirty(cst) ? AOP_STORE : AOP_RDU;
          void'(push(cs.inits[index].sock, cs.inits[index].agent, op, addr));
        end else if (!exclusive && cst == CST_S) begin
          void'(push(cs.inits[index].sock, cs.inits[index].agent, AOP_RDS, addr));
        end
      end
    end
  endfunction

  function void report_warm();
    foreach (cs.inits[index]) begin
      rw_addr_t addr;
      rw_cst_e  got;
      addr = cs.inits[index].addr;
      got  = sock[cs.inits[index].sock].agents[cs.inits[index].agent].state(addr);
      if (got != cs.inits[index].cst) begin
        ref_m.note($sformatf(
                   "init s%0d a%0d %s: asked %s, reached %s",
                   cs.inits[index].sock,
                   cs.inits[index].agent,
                   cs.inits[index].name,
                   cst_name(
                       cs.inits[index].cst
                   ),
                   cst_name(
                       got
                   )
                   ));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function void stim_case();
    while (case_next < cs.steps.size() && cs.steps[case_next].at <= ref_m.now - t0) begin
      step_uid[case_next] = push(
          cs.steps[case_next].sock,
          cs.steps[case_next].agent,
          cs.steps[case_next].op,
          cs.steps[case_next].addr
      );
      case_next++;
    end
    while (fault_next < cs.faults.size() && cs.faults[fault_next].at <= ref_m.now - t0 &&
           send_fault(
        cs.faults[fault_next]
    )) begin
      fault_next++;
    end
    while (state_next < cs.states.size() && cs.states[state_next].at <= ref_m.now - t0) begin
      rw_tb_case::state_t want;
      rw_cst_e            got;
      want = cs.states[state_next];
      got  = sock[want.sock].agents[want.agent].state(want.addr);
      if (got != want.cst) begin
        ref_m.error($sformatf(
                    "s%0d a%0d line %h in %s at %0d, expected %s",
                    want.sock,
                    want.agent,
                    want.addr,
                    cst_name(
                        got
                    ),
                    want.at,
                    cst_name(
                        want.cst
                    )
                    ));
      end
      state_next++;
    end
  endfunction

  // The faulty peer names the highest free tracker of the kind that no
  // earlier header of its own still waits on. Every record of every bridge
  // is checked for its side from then on. A data message waits until no
  // flit is in flight toward the bridge, and then writes the slot of an
  // outbound tracker that still waits for its link data, which overwrites
  // it later. The case keeps such trackers waiting for a read only, so no
  // fabric data reaches the slot in between.
  function bit send_fault(rw_tb_case::fault_t fault);
    int       base [4];
    int       size [4];
    int       trk;
    int       slot;
    int       b;
    rw_kind_e kind;
    rw_op_e   op;
    rw_lhdr_t hdr;
    base[KIND_OTRK]    = OTRK_BASE;
    base[KIND_ITRK]    = ITRK_BASE;
    base[KIND_SNP_OUT] = SNP_OUT_BASE;
    base[KIND_SNP_IN]  = SNP_IN_BASE;
    size[KIND_OTRK]    = N_OTRK;
    size[KIND_ITRK]    = N_ITRK;
    size[KIND_SNP_OUT] = N_SNP_OUT;
    size[KIND_SNP_IN]  = N_SNP_IN;
    b                  = fault.bridge;
    trk                = -1;
    slot               = -1;
    kind               = fault.kind;
    op                 = fault.op;
    if (fault.fresh) begin
      return send_ask(fault);
    end
    if (fault.active) begin
      return send_to_active(fault);
    end
    if (fault.raw) begin
      return send_raw(fault);
    end
    for (int index = size[kind] - 1; index >= 0 && trk < 0; index--) begin
      int id;
      id = base[kind] + index;
      if (!trc[b].trk_active.exists(
              id
          ) && !trc[b].fault_op.exists(
              id
          ) && !trc[b].timed_out.exists(
              id
          )) begin
        trk = id;
      end
    end
    if (trk < 0) begin
      ref_m.error($sformatf("s%0d: no free tracker of kind %s for the faulty peer", b, kind.name()
                  ));
      return 1'b1;
    end
    if (op >= OP_COMP_DATA) begin
      if (link[b/2].pipe[(b%2==0)?1 : 0].size() > 0 || !link[b/2].idle_toward(b % 2)) begin
        return 1'b0;
      end
      foreach (trc[b].slot_trk[index]) begin
        if (!trc[b].slot_victim[index] && !trc[b].sunk.exists(
                index
            ) && trk_kind(
                rw_trk_t'(trc[b].slot_trk[index])
            ) == KIND_OTRK) begin
          slot = index;
        end
      end
      if (slot < 0) begin
        ref_m.error($sformatf("s%0d: no slot waits for link data to take the faulty peer's data", b
                    ));
        return 1'b1;
      end
    end

    hdr         = '0;
    hdr.vld     = 1'b1;
    hdr.vc      = (op >= OP_COMP_DATA) ? VC_DAT : VC_RSP;
    hdr.op      = op;
    hdr.addr    = fault.addr;
    hdr.dst_trk = LTRK_W'(trk);
    hdr.slot    = (slot < 0) ? '1 : LSLOT_W'(slot);
    hdr.cst     = CST_I;
    $display("[%0d] s%0d link: the peer sends %s to free tracker %0d (%s), slot %0d", ref_m.now, b,
             op.name(), trk, kind.name(), slot);
    for (int each = 0; each < BRIDGES; each++) begin
      trc[each].side_check = 1'b1;
    end
    trc[b].expect_fault(trk, op);
    link[b/2].inject(b % 2, ref_m.now, hdr);
    return 1'b1;
  endfunction

  // A new request or snoop of the faulty peer names its own top tracker of
  // the kind that would send it, and for the returned data the top slot
  // that the other bridge does not hold, since the data flits are taken off
  // the link by that slot. It waits until no flit is in flight toward the
  // bridge. The link model takes the answer off the link, so the other
  // bridge never sees it. The row of the new event may be one that is not
  // valid, so the trace allows those rows from then on.
  function bit send_ask(rw_tb_case::fault_t fault);
    int       b;
    int       partner;
    int       slot;
    rw_lhdr_t hdr;
    b       = fault.bridge;
    partner = (b % 2 == 0) ? b + 1 : b - 1;
    slot    = -1;
    if (link[b/2].pipe[(b%2==0)?1 : 0].size() > 0 || !link[b/2].idle_toward(b % 2)) begin
      return 1'b0;
    end
    for (int index = N_SLOT - 1; index >= 0 && slot < 0; index--) begin
      if (!trc[partner].slot_trk.exists(index)) begin
        slot = index;
      end
    end
    hdr = '0;
    hdr.vld = 1'b1;
    hdr.vc = fault.vc;
    hdr.op = fault.op;
    hdr.addr = fault.addr;
    hdr.src_trk = LTRK_W'((fault.vc == VC_REQ) ? OTRK_BASE + N_OTRK - 1 : SNP_OUT_BASE + N_SNP_OUT - 1);
    hdr.slot = LSLOT_W'(slot);
    hdr.cst = CST_I;
    $display("[%0d] s%0d link: the peer sends %s opcode %0d for line %h, slot %0d", ref_m.now, b,
             (fault.vc == VC_REQ) ? "request" : "snoop", fault.op, fault.addr, slot);
    trc[b].allow_bad_row = 1'b1;
    link[b/2].inject_ask(b % 2, ref_m.now, hdr);
    return 1'b1;
  endfunction

  // A response header to the active tracker of the kind that holds the line.
  // Its row may be one that is not valid, so the trace allows those rows
  // from then on.
  function bit send_to_active(rw_tb_case::fault_t fault);
    int       b;
    int       trk;
    rw_lhdr_t hdr;
    b   = fault.bridge;
    trk = -1;
    foreach (trc[b].trk_active[id]) begin
      if (trk_kind(
              rw_trk_t'(id)
          ) == fault.kind && trc[b].trk_addr.exists(
              id
          ) && trc[b].trk_addr[id] == fault.addr) begin
        trk = id;
      end
    end
    if (trk < 0 || fault.op >= OP_COMP_DATA) begin
      ref_m.error($sformatf(
                  "s%0d: no active tracker of kind %s holds line %h for a %s header",
                  b,
                  fault.kind.name(),
                  fault.addr,
                  fault.op.name()
                  ));
      return 1'b1;
    end
    hdr         = '0;
    hdr.vld     = 1'b1;
    hdr.vc      = VC_RSP;
    hdr.op      = fault.op;
    hdr.addr    = fault.addr;
    hdr.dst_trk = LTRK_W'(trk);
    hdr.slot    = '1;
    hdr.cst     = CST_I;
    $display("[%0d] s%0d link: the peer sends %s to active tracker %0d (%s)", ref_m.now, b,
             fault.op.name(), trk, fault.kind.name());
    for (int each = 0; each < BRIDGES; each++) begin
      trc[each].side_check = 1'b1;
    end
    trc[b].allow_bad_row = 1'b1;
    link[b/2].inject(b % 2, ref_m.now, hdr);
    return 1'b1;
  endfunction

  // A response or data header to a link tracker number beyond the last
  // tracker. The number cut to TRK_IDX_W bits must name a tracker that is
  // active on the header's line, or no tracker at all, so that the case
  // tests what it claims. Data goes to a slot of that tracker that link data
  // has not yet reached, or else to such a slot of any outbound tracker, and
  // the tracker's own data overwrites it later. The row is executed as not
  // valid, so the trace allows those rows from then on.
  function bit send_raw(rw_tb_case::fault_t fault);
    int       b;
    int       named;
    int       slot;
    rw_lhdr_t hdr;
    b     = fault.bridge;
    named = fault.trk % (2 ** TRK_IDX_W);
    slot  = -1;
    if (fault.trk < N_TRK) begin
      ref_m.error($sformatf(
                  "s%0d: link tracker %0d of the faulty peer is not beyond the last", b, fault.trk
                  ));
      return 1'b1;
    end
    if (named < N_TRK && (!trc[b].trk_active.exists(
            named
        ) || !trc[b].trk_addr.exists(
            named
        ) || trc[b].trk_addr[named] != fault.addr)) begin
      ref_m.error($sformatf(
                  "s%0d: link tracker %0d cuts to tracker %0d, not active on line %h",
                  b,
                  fault.trk,
                  named,
                  fault.addr
                  ));
      return 1'b1;
    end
    if (fault.op >= OP_COMP_DATA) begin
      if (link[b/2].pipe[(b%2==0)?1 : 0].size() > 0 || !link[b/2].idle_toward(b % 2)) begin
        return 1'b0;
      end
      foreach (trc[b].slot_trk[index]) begin
        if (slot < 0 && !trc[b].sunk.exists(
                index
            ) && trk_kind(
                rw_trk_t'(trc[b].slot_trk[index])
            ) == KIND_OTRK) begin
          slot = index;
        end
      end
      foreach (trc[b].slot_trk[index]) begin
        if (!trc[b].sunk.exists(index) && trc[b].slot_trk[index] == named) begin
          slot = index;
        end
      end
      if (slot < 0) begin
        ref_m.error($sformatf("s%0d: no slot waits for link data to take the faulty peer's data", b
                    ));
        return 1'b1;
      end
    end

    hdr         = '0;
    hdr.vld     = 1'b1;
    hdr.vc      = (fault.op >= OP_COMP_DATA) ? VC_DAT : VC_RSP;
    hdr.op      = fault.op;
    hdr.addr    = fault.addr;
    hdr.dst_trk = LTRK_W'(fault.trk);
    hdr.slot    = (slot < 0) ? '1 : LSLOT_W'(slot);
    hdr.cst     = CST_I;
    $display("[%0d] s%0d link: the peer sends %s to link tracker %0d, cut to %0d, slot %0d",
             ref_m.now, b, fault.op.name(), fault.trk, named, slot);
    if (raw_sent[b] == 0) begin
      raw_first[b] = fault.addr;
    end
    raw_sent[b]++;
    trc[b].allow_bad_row = 1'b1;
    link[b/2].inject(b % 2, ref_m.now, hdr);
    return 1'b1;
  endfunction

  function tb_aop_e random_op();
    int unsigned pick;
    if (mix_vld) begin
      return mixed_op();
    end
    pick = $urandom % 100;
    if (pick < 28) return AOP_RDS;
    if (pick < 40) return AOP_RDU;
    if (pick < 50) return AOP_CLU;
    if (pick < 75) return AOP_STORE;
    if (pick < 84) return AOP_WB;
    if (pick < 93) return AOP_EVICT;
    return AOP_DROP;
  endfunction

  function tb_aop_e mixed_op();
    int unsigned total;
    int unsigned pick;
    total = 0;
    foreach (mix[op]) begin
      total += int'(mix[op]);
    end
    pick = $urandom % total;
    foreach (mix[op]) begin
      if (pick < int'(mix[op])) begin
        return tb_aop_e'(op);
      end
      pick -= int'(mix[op]);
    end
    return AOP_RDS;
  endfunction

  function void stim_random();
    for (int s = 0; s < SOCKETS; s++) begin
      if ((s == 1 && !both_ways) || cut[s]) begin
        continue;
      end
      for (int agent = 0; agent < N_AGENT; agent++) begin
        if (issued < longint'(ops_target) && sock[s].agents[agent].ops.size() < 4 && chance(
                rate_pct
            )) begin
          int line;
          line = int'($urandom % 32'(pool));
          if (local_only && SOCKETS == N_SOCK) begin
            line = (line & ~1) | s;
          end else if (local_only) begin
            line = line - home_of(RAND_BASE + rw_addr_t'(line)) + s;
            line = (line < 0) ? line + SOCKETS : line;
          end
          void'(push(s, agent, random_op(), RAND_BASE + rw_addr_t'(line)));
        end
      end
    end
  endfunction

  // Streaming reads of socket-1 lines from socket 0, and in the other
  // direction too when both_ways is set. stream_store_pct of the lines are
  // written instead, and stream_wb_pct of those are written back at once.
  function void stim_stream();
    for (int agent = 0; agent < N_AGENT; agent++) begin
      for (int s = 0; s < N_SOCK; s++) begin
        if ((s == 1 && !both_ways) || stream_next >= stream_lines) begin
          continue;
        end
        if (sock[s].agents[agent].ops.size() < 2) begin
          rw_addr_t addr;
          addr = STREAM_BASE + rw_addr_t'(2 * stream_next + ((s == 0) ? 1 : 0));
          if (stream_store_pct > 0 && chance(stream_store_pct)) begin
            void'(push(s, agent, AOP_STORE, addr));
            if (chance(stream_wb_pct)) begin
              void'(push(s, agent, AOP_WB, addr));
            end
          end else begin
            void'(push(s, agent, AOP_RDS, addr));
          end
          if (s == 0 || !both_ways) begin
            stream_next++;
          end
        end
      end
    end
  endfunction

  // The loaded latency test reads probe lines of socket 1 from socket 0,
  // one at a time. The first probe runs alone. The others follow, probe_gap
  // cycles after the previous one completed, while every agent of socket 1
  // streams reads of socket-0 lines, whose CompData is written into bridge
  // 0's data buffer from the fabric and read out to the link. The probes'
  // own data meets no other message on the fabric data channel of bridge 0.
  localparam int LOAD_WARM = 32;

  function rw_addr_t probe_line(int index);
    return STREAM_BASE + rw_addr_t'(2 * index + 1);
  endfunction

  function bit probe_closed(int index);
    return index < probe_uid.size() && ref_m.closed_at.exists(probe_uid[index]);
  endfunction

  function void stim_latency_load();
    int count;
    count = probe_uid.size();
    if (count == 0) begin
      probe_uid.push_back(push(0, 0, AOP_RDS, probe_line(0)));
      return;
    end
    if (!probe_closed(0) || (count == 1 && (ref_m.ops_open() > 0 || !link[0].idle()))) begin
      return;
    end

    // Competing stream, until the last probe has completed
    if (!probe_closed(probes)) begin
      for (int agent = 0; agent < N_AGENT; agent++) begin
        if (sock[1].agents[agent].ops.size() < 2 && stream_next < stream_lines) begin
          void'(push(1, agent, AOP_RDS, STREAM_BASE + rw_addr_t'(2 * stream_next)));
          stream_next++;
        end
      end
    end

    if (count <= probes && stream_next >= LOAD_WARM && probe_closed(count - 1)) begin
      if (stream_next >= stream_lines && !stream_short) begin
        ref_m.error($sformatf("stream of %0d lines ended before probe %0d", stream_lines, count));
        stream_short = 1'b1;
      end
      if (probe_free_at == 0) begin
        probe_free_at = ref_m.now;
      end else if (ref_m.now - probe_free_at >= longint'(probe_gap)) begin
        probe_uid.push_back(push(0, 0, AOP_RDS, probe_line(count)));
        probe_free_at = 0;
      end
    end
  endfunction

  function bit stim_done();
    case (test)
      "case":
      return case_next >= cs.steps.size() && state_next >= cs.states.size() &&
          fault_next >= cs.faults.size() &&
          (cs.link_down_at < 0 || link[0].down) && ref_m.now - t0 >= cs.holds_end();
      "stream": return stream_next >= stream_lines;
      "latency": return issued >= 2;
      "latency_load": return probe_uid.size() > probes && probe_closed(probes);
      default: return issued >= longint'(ops_target);
    endcase
  endfunction

  function void stim_latency();
    // One uncontended read in each direction, far apart
    if (issued == 0) begin
      void'(push(0, 0, AOP_RDS, STREAM_BASE + 1));
    end else if (issued == 1 && ref_m.ops_open() == 0 && link[0].idle()) begin
      void'(push(1, 0, AOP_RDS, STREAM_BASE + 2));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------

  function bit quiet();
    bit idle;
    idle = ref_m.ops_open() == 0;
    for (int s = 0; s < SOCKETS; s++) begin
      idle &= sock[s].idle();
    end
    for (int k = 0; k < LINKS; k++) begin
      idle &= link[k].idle();
    end
    return idle;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset of one bridge alone
  // ---------------------------------------------------------------------------

  // The link goes down at both ends, the socket of the reset bridge leaves
  // the system, and its partner may complete requests with errors from now
  // on. This is built for the two-socket system, where bridge k is socket k.
  function void cut_socket(int k);
    off[k] = 1'b1;
    cut[k] = 1'b1;
    link[0].go_down();
    mark_link(0);
    ref_m.drop_socket(k);
    for (int s = 0; s < SOCKETS; s++) begin
      sock[s].home.allow_poison = 1'b1;
      foreach (sock[s].agents[a]) begin
        sock[s].agents[a].allow_poison = 1'b1;
      end
    end
  endfunction

  // The fabric ports of both bridges of link k see the link down until
  // their socket models bring it up again
  function void mark_link(int k);
    for (int side = 0; side < N_SOCK; side++) begin
      rw_tb_socket fabric;
      fabric                                                  = sock[bridge_sock(2*k+side)];
      fabric.link_down[fabric.port_of(bridge_node(2*k+side))] = 1'b1;
    end
  endfunction

  // Peer loss of link 0 without a reset. The sockets stay, but copies and
  // transactions that crossed the lost link have lost their order. Other
  // links go on and stay fully checked.
  function bit across_lost(int home, int other);
    for (int k = 0; k < LINKS; k++) begin
      if (link[k].down && ((home == link_sock(
              k, 0
          ) && other == link_sock(
              k, 1
          )) || (home == link_sock(
              k, 1
          ) && other == link_sock(
              k, 0
          )))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Reset of bridge k alone with both sockets kept. The link goes down at
  // both ends, and from now on the homes keep lost data as poison, so every
  // line stays checked (interface specification, section 8).
  function void lose_link_alone(int k);
    $display("[%0d] link %0d down for the reset of bridge %0d alone", ref_m.now, k / 2, k);
    link[k/2].go_down();
    mark_link(k / 2);
    poison_kept      = 1'b1;
    ref_m.order_kept = 1'b1;
    ref_m.cut_link(bridge_sock(k), bridge_peer(k), 1'b1);
    for (int s = 0; s < SOCKETS; s++) begin
      sock[s].home.keep_poison  = 1'b1;
      sock[s].home.allow_poison = 1'b1;
      foreach (sock[s].agents[a]) begin
        sock[s].agents[a].allow_poison = 1'b1;
      end
    end
  endfunction

  function void lose_link();
    $display("[%0d] link down", ref_m.now);
    link[0].go_down();
    mark_link(0);

    // A case with keep_order holds the homes to the poison rule of a reset
    // alone, so a read of a line that the loss affected gives its newest
    // value or poison. Its timeline must not write a copy across the link.
    if (cs.keep_order) begin
      poison_kept      = 1'b1;
      ref_m.order_kept = 1'b1;
      ref_m.cut_link(link_sock(0, 0), link_sock(0, 1), 1'b1);
      for (int s = 0; s < SOCKETS; s++) begin
        sock[s].home.keep_poison = 1'b1;
      end
    end
    foreach (ref_m.holder[addr]) begin
      foreach (ref_m.holder[addr][gidx]) begin
        if (cst_valid(ref_m.holder[addr][gidx]) && across_lost(home_of(addr), gidx / N_AGENT)) begin
          ref_m.mark_unchecked(addr, "held across the link at peer loss");
        end
      end
    end
    foreach (ref_m.open_ops[uid]) begin
      if (across_lost(home_of(ref_m.open_ops[uid].addr), ref_m.open_ops[uid].sock)) begin
        ref_m.mark_unchecked(ref_m.open_ops[uid].addr, "open across the link at peer loss");
      end
    end
    for (int side = 0; side < 2; side++) begin
      int s;
      s                         = link_sock(0, side);
      sock[s].home.allow_poison = 1'b1;
      foreach (sock[s].agents[a]) begin
        sock[s].agents[a].allow_poison = 1'b1;
      end
    end
  endfunction

  // Asked with the outputs of bridge b just before the clock edge. Once the
  // sequence has armed the bridge, beat 0 of the chosen message there
  // starts its reset at this edge, so beat 1 can never follow.
  function bit cut_now(int b, tb_bout_t out);
    if (!cut_vld || cut_bridge != b || cut_at >= 0 || off[b] || !out.fab_tx_dat_vld ||
        out.fab_tx_dat.beat || out.fab_tx_dat.op != cut_op) begin
      return 1'b0;
    end
    cut_at = ref_m.now;
    $display("[%0d] reset of bridge %0d taken with beat 0 of %s", ref_m.now, b, cut_op.name());
    return 1'b1;
  endfunction

  // The reset fell between the beats only if the fabric kept a beat 0 to
  // discard at its end
  function void check_cut();
    int count;
    if (!cut_vld) begin
      return;
    end
    count = 0;
    if (cut_bridge >= 0) begin
      rw_tb_socket fabric;
      fabric = sock[bridge_sock(cut_bridge)];
      count  = fabric.half_sent[fabric.port_of(bridge_node(cut_bridge))];
    end
    if (cut_at < 0) begin
      ref_m.error(
          $sformatf(
          "no beat 0 of %s left bridge %0d to place its reset after", cut_op.name(), cut_bridge));
    end else if (count != 1) begin
      ref_m.error($sformatf(
                  "%0d half-sent messages discarded after the reset of bridge %0d, expected one %s",
                  count,
                  cut_bridge,
                  cut_op.name()
                  ));
    end
  endfunction

  // The run goes on for more random operations
  function void extend(int more);
    ops_target = int'(issued) + more;
    phase      = PH_RUN;
    finished   = 1'b0;
  endfunction

  // The socket comes back empty, with no credit on either side
  function void revive_socket(int k);
    sock[k]      = new(ref_m, k);
    trc[k]       = new(ref_m, k);
    trc[k].print = trace_print;
    apply_knobs();
    mark_link(0);
    for (int s = 0; s < SOCKETS; s++) begin
      sock[s].home.allow_poison = 1'b1;
      foreach (sock[s].agents[a]) begin
        sock[s].agents[a].allow_poison = 1'b1;
      end
    end
    off[k] = 1'b0;
  endfunction

  // A link hold of a socket holds the credits of every bridge in it
  function void holds();
    for (int s = 0; s < SOCKETS; s++) begin
      for (int ch = 0; ch < N_CH; ch++) begin
        sock[s].held[ch] = (phase == PH_RUN) && cs.held(1'b0, ch, s, ref_m.now - t0);
      end
    end
    for (int b = 0; b < BRIDGES; b++) begin
      for (int vc = 0; vc < N_VC; vc++) begin
        link[b/2].held[b%2][vc] = (phase == PH_RUN) &&
            cs.held(1'b1, vc, bridge_sock(b), ref_m.now - t0);
      end
      link[b/2].dat_stall[b%2] = (phase == PH_RUN) && cs.stalled(bridge_sock(b), ref_m.now - t0);
    end
  endfunction

  // Each link model sees its two bridges as its sides 0 and 1
  function void step_links(tb_bout_t out[BRIDGES], ref tb_bin_t in[BRIDGES]);
    for (int k = 0; k < LINKS; k++) begin
      tb_bout_t side_out[N_SOCK];
      tb_bin_t  side_in [N_SOCK];
      for (int side = 0; side < N_SOCK; side++) begin
        side_out[side] = out[2*k+side];
        side_in[side]  = in[2*k+side];
      end
      link[k].step(side_out, side_in);
      for (int side = 0; side < N_SOCK; side++) begin
        in[2*k+side] = side_in[side];
      end
    end
  endfunction

  function void count_credits(int b, tb_bout_t out);
    rw_tb_socket fabric;
    fabric = sock[bridge_sock(b)];
    fabric.count_credits(fabric.port_of(bridge_node(b)), out);
  endfunction

  // Link writebacks for the trace check: headers that the link layer takes
  // from each bridge, and in the same cycle the ready it was given
  function void writebacks_sent(tb_bout_t out[BRIDGES]);
    for (int b = 0; b < BRIDGES; b++) begin
      if (off[b] || link[b/2].down || !out[b].lnk_tx_hdr_vld || !link[b/2].hdr_rdy[b%2]) begin
        continue;
      end
      for (int slot = 0; slot < LHDR_SLOTS; slot++) begin
        if (out[b].lnk_tx_hdr.hdr[slot].vld) begin
          trc[b].link_sent(out[b].lnk_tx_hdr.hdr[slot]);
        end
      end
    end
  endfunction

  // WrData of a back-invalidation victim is poisoned only when the victim's
  // data never reached the bridge intact (microarchitecture specification,
  // section 4.2). Fabric data carries no line, so the line is found from the
  // home's transaction that the WrData answers.
  function void victim_wrdata(tb_bout_t out[BRIDGES]);
    for (int b = 0; b < BRIDGES; b++) begin
      rw_tb_home home;
      rw_addr_t  addr;
      if (off[b] || !out[b].fab_tx_dat_vld || out[b].fab_tx_dat.op != OP_WR_DATA) begin
        continue;
      end
      home = sock[bridge_sock(b)].home;
      if (!home.tid_line.exists(out[b].fab_tx_dat.id)) begin
        continue;
      end
      addr = home.tid_line[out[b].fab_tx_dat.id];
      if (!trc[b].victim_data.exists(addr)) begin
        continue;
      end
      if (out[b].fab_tx_dat.poison && !trc[b].victim_data[addr]) begin
        ref_m.error($sformatf(
                    "s%0d: WrData of victim line %h in state %s is poisoned, but the victim's SnpRspData reached the bridge without poison",
                    b,
                    addr,
                    cst_name(
                        out[b].fab_tx_dat.cst
                    )
                    ));
        trc[b].victim_data.delete(addr);
      end else if (out[b].fab_tx_dat.beat) begin
        trc[b].victim_data.delete(addr);
      end
    end
  endfunction

  // WrGo and Stale received, and dirty WrData of a local writer. Fabric
  // data carries no line, so it is read from the message whose beat 0 is
  // being driven, which the socket keeps queued until beat 1.
  function void writebacks_received(int b, tb_bin_t in);
    rw_tb_socket fabric;
    int          port;
    if (in.lnk_rx_hdr_vld) begin
      for (int slot = 0; slot < LHDR_SLOTS; slot++) begin
        if (in.lnk_rx_hdr.hdr[slot].vld) begin
          trc[b].link_received(in.lnk_rx_hdr.hdr[slot]);
        end
      end
    end
    fabric = sock[bridge_sock(b)];
    port   = fabric.port_of(bridge_node(b));
    if (in.fab_rx_dat_vld && in.fab_rx_dat.op == OP_WR_DATA && !in.fab_rx_dat.beat &&
        in.fab_rx_dat.dirty && fabric.to_bridge[port][CH_DAT].size() > 0) begin
      trc[b].local_wrdata(fabric.to_bridge[port][CH_DAT][0].addr);
    end
  endfunction

  // Time on the case timeline, which starts once the warm-up is done
  function bit timeline_at(longint at);
    return phase >= PH_RUN && ref_m.now - t0 >= at;
  endfunction

  // A socket model pauses only while every bridge of its socket is in reset,
  // so on three sockets the other bridge's link keeps working
  function bit sock_off(int s);
    for (int b = 0; b < BRIDGES; b++) begin
      if (bridge_sock(b) == s && !off[b]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // The inputs still hold what was driven in the cycle of the outputs, and
  // the link model still holds the ready of that cycle
  function void count_data_ports(tb_bout_t out[BRIDGES], tb_bin_t in[BRIDGES]);
    for (int b = 0; b < BRIDGES; b++) begin
      bit moving[4];
      if (off[b]) begin
        continue;
      end
      moving[0] = in[b].lnk_rx_dat_vld;
      moving[1] = in[b].fab_rx_dat_vld;
      moving[2] = out[b].fab_tx_dat_vld;
      moving[3] = out[b].lnk_tx_dat_vld && link[b/2].dat_rdy[b%2];
      foreach (moving[port]) begin
        data_port_use[b][port] += longint'(moving[port]);
      end
      if (moving[0] && moving[1] && moving[2] && moving[3]) begin
        data_ports_busy[b]++;
      end
    end
  endfunction

  function void report_data_ports();
    longint total;
    total = 0;
    for (int b = 0; b < BRIDGES; b++) begin
      $display(
          "s%0d data cycles: link in %0d, fabric in %0d, fabric out %0d, link out %0d, all four %0d",
          b, data_port_use[b][0], data_port_use[b][1], data_port_use[b][2], data_port_use[b][3],
          data_ports_busy[b]);
      total += data_ports_busy[b];
    end
    if (total < longint'(expect_ports_busy)) begin
      ref_m.error($sformatf(
                  "%0d cycles with data on all four data ports of a bridge, expected %0d or more",
                  total,
                  expect_ports_busy
                  ));
    end
  endfunction

  function void step(longint now, tb_bout_t out[BRIDGES], ref tb_bin_t in[BRIDGES]);
    ref_m.now = now;
    count_data_ports(out, in);

    // Phases
    case (phase)
      PH_WARM_EXCL: begin
        if (quiet()) begin
          phase = PH_WARM_SHARED;
          warm(1'b0);
        end
      end
      PH_WARM_SHARED: begin
        if (quiet()) begin
          report_warm();
          phase = PH_RUN;
          t0    = now;
          foreach (cs.home_err[index]) begin
            sock[home_of(cs.home_err[index])].home.fail_read(cs.home_err[index]);
          end
        end
      end
      PH_RUN: begin
        case (test)
          "case":         stim_case();
          "stream":       stim_stream();
          "latency":      stim_latency();
          "latency_load": stim_latency_load();
          default:        stim_random();
        endcase
        if (stim_done()) begin
          phase        = PH_DRAIN;
          quiet_cycles = 0;
        end
      end
      PH_DRAIN: begin
        quiet_cycles = (quiet() && !hold_finish) ? quiet_cycles + 1 : 0;
        if (quiet_cycles >= DRAIN_SETTLE) begin
          phase    = PH_DONE;
          finished = 1'b1;
        end
      end
      default: ;
    endcase

    if (cs.link_down_at >= 0 && !link[0].down && phase >= PH_RUN && now - t0 >= cs.link_down_at) begin
      lose_link();
    end

    holds();
    if (trace_on) begin
      writebacks_sent(out);
      victim_wrdata(out);
    end
    step_links(out, in);
    for (int s = 0; s < SOCKETS; s++) begin
      if (!sock_off(s)) begin
        sock[s].step(out, in);
      end
    end
    for (int b = 0; b < BRIDGES; b++) begin
      if (off[b]) begin
        in[b].fab_rx_req_vld = 1'b0;
        in[b].fab_rx_snp_vld = 1'b0;
        in[b].fab_rx_rsp_vld = 1'b0;
        in[b].fab_rx_dat_vld = 1'b0;
        for (int ch = 0; ch < N_CH; ch++) begin
          in[b].fab_tx_crd[ch] = 1'b0;
        end
      end
    end

    // Trace-side checks
    if (trace_on) begin
      for (int b = 0; b < BRIDGES; b++) begin
        rw_tb_link side;
        side = link[b/2];
        while (side.victim_slot[b%2].size() > 0) begin
          trc[b].check_victim(side.victim_slot[b%2].pop_front(), side.victim_trk[b%2].pop_front());
        end
        while (side.flit_slot[b%2].size() > 0) begin
          trc[b].check_sink(side.flit_slot[b%2].pop_front());
        end
        if (in[b].fab_rx_snp_vld && trc[b].victim_pending(in[b].fab_rx_snp.addr)) begin
          victim_snoops[b]++;
        end
        writebacks_received(b, in[b]);
      end
      // A reset of one bridge alone voids inclusion until both are reset
      if (now % 1024 == 0 && !cut[0] && !cut[1]) begin
        sweep_inclusion();
      end
    end

    // Progress. Every operation can be done while a home still waits for a
    // message, so a drain that does not go quiet is a stall too.
    if (phase != PH_DRAIN || ref_m.ops_open() > 0 || quiet()) begin
      drain_since = now;
    end else if (now - drain_since > stall_limit && !failed_stall) begin
      failed_stall = 1'b1;
      ref_m.error($sformatf(
                  "watchdog: models not idle %0d cycles after the last operation", stall_limit));
      for (int s = 0; s < SOCKETS; s++) begin
        $display("  s%0d home transactions open %0d, snoops combining %0d", s,
                 sock[s].home.active.num(), sock[s].comb.num());
      end
      dump_ports();
    end
    if (ref_m.ops_open() > 0 && now - ref_m.last_done_at > stall_limit &&
        now - t0 > stall_limit && !failed_stall) begin
      failed_stall = 1'b1;
      ref_m.error(
          $sformatf(
          "watchdog: no operation completed for %0d cycles, %0d open", stall_limit, ref_m.ops_open()
          ));
      ref_m.dump_open(8);
      dump_ports();
    end
  endfunction

  function void dump_ports();
    for (int s = 0; s < SOCKETS; s++) begin
      sock[s].home.dump(8);
    end
    for (int b = 0; b < BRIDGES; b++) begin
      rw_tb_socket fabric;
      rw_tb_link   side;
      int          port;
      fabric = sock[bridge_sock(b)];
      port   = fabric.port_of(bridge_node(b));
      side   = link[b/2];
      $display("  s%0d fabric to bridge: queued %0d/%0d/%0d/%0d credits %0d/%0d/%0d/%0d", b,
               fabric.to_bridge[port][CH_REQ].size(), fabric.to_bridge[port][CH_SNP].size(),
               fabric.to_bridge[port][CH_RSP].size(), fabric.to_bridge[port][CH_DAT].size(),
               fabric.bridge_crd[port][CH_REQ], fabric.bridge_crd[port][CH_SNP],
               fabric.bridge_crd[port][CH_RSP], fabric.bridge_crd[port][CH_DAT]);
      $display("  s%0d link headers sent %0d/%0d/%0d/%0d, data flits %0d, trace records %0d", b,
               side.hdr_count[b%2][0], side.hdr_count[b%2][1], side.hdr_count[b%2][2],
               side.hdr_count[b%2][3], side.dat_flits[b%2], trc[b].records);
    end
  endfunction

  // Every copy outside the home socket is covered by the filter of the
  // home's bridge facing the holder's socket, except across a lost link
  function void sweep_inclusion();
    foreach (ref_m.holder[addr]) begin
      bit seen[SOCKETS];
      foreach (ref_m.holder[addr][gidx]) begin
        int s;
        s = gidx / N_AGENT;
        if (cst_valid(
                ref_m.holder[addr][gidx]
            ) && s != home_of(
                addr
            ) && !seen[s] && !across_lost(
                home_of(addr), s
            )) begin
          seen[s] = 1'b1;
          trc[bridge_of(home_of(addr), s)].check_inclusion(addr, $sformatf("agent %0d", gidx));
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------

  function void check_case_deadline();
    if (test == "case" && cs.expect_done >= 0 && finished &&
        ref_m.last_done_at - t0 > cs.expect_done) begin
      ref_m.error($sformatf(
                  "case finished at %0d, expected by %0d", ref_m.last_done_at - t0, cs.expect_done
                  ));
    end
    for (int b = 0; b < BRIDGES; b++) begin
      $display("s%0d peak trackers busy: outbound %0d, inbound %0d, snoop %0d/%0d", b,
               trc[b].peak[KIND_OTRK], trc[b].peak[KIND_ITRK], trc[b].peak[KIND_SNP_OUT],
               trc[b].peak[KIND_SNP_IN]);
      $display("s%0d link WriteBacks checked %0d, late grants %0d", b, trc[b].wb_sent,
               trc[b].wb_late_grants);
    end
    for (int s = 0; s < SOCKETS; s++) begin
      if (sock[s].home.hold_req_credit) begin
        $display("s%0d home held back %0d request credits for unanswered snoops", s,
                 sock[s].home.held_credits);
      end
    end
    if (test != "case") begin
      return;
    end

    // Every request and snoop of the faulty peer was answered
    for (int k = 0; k < LINKS; k++) begin
      if (link[k].answers_open() != 0) begin
        ref_m.error($sformatf(
                    "link %0d: %0d requests or snoops of the faulty peer not answered",
                    k,
                    link[k].answers_open()
                    ));
      end
    end

    // Every header of the faulty peer raised one transition
    for (int b = 0; b < BRIDGES; b++) begin
      if (link[b/2].faults_sent[b%2] == 0 && trc[b].fault_records == 0) begin
        continue;
      end
      $display("s%0d headers from the faulty peer: %0d sent, %0d transitions", b,
               link[b/2].faults_sent[b%2], trc[b].fault_records);
      if (trc[b].faults_open() != 0) begin
        ref_m.error(
            $sformatf(
            "s%0d: %0d headers from the faulty peer raised no transition", b, trc[b].faults_open()
            ));
      end
    end

    // Each header to a tracker number beyond the last logs one protocol
    // error with code 15, the first of them on its own line. Cases that send
    // them send no other header that logs.
    for (int b = 0; b < BRIDGES; b++) begin
      rw_trc_t first;
      if (raw_sent[b] == 0) begin
        continue;
      end
      first = trc[b].err_first;
      $display("s%0d headers beyond the last tracker: %0d sent, %0d records that logged", b,
               raw_sent[b], trc[b].err_records);
      if (!trace_on || trc[b].err_records != raw_sent[b] || !first.bad_row ||
          first.addr != raw_first[b]) begin
        ref_m.error($sformatf(
                    "s%0d: %0d records logged for %0d headers beyond the last tracker, first on line %h%s, expected one each, the first on line %h with a row not valid",
                    b,
                    trc[b].err_records,
                    raw_sent[b],
                    first.addr,
                    first.bad_row ? "" : " with a valid row",
                    raw_first[b]
                    ));
      end
    end

    // WrGo owed by both ends of one link at once
    if (cs.expect_owed > 0) begin
      longint owed;
      owed = 0;
      for (int k = 0; k < LINKS; k++) begin
        if (link[k].owed_both_max > owed) begin
          owed = link[k].owed_both_max;
        end
      end
      $display("WriteBacks owed WrGo by both ends of a link at once: %0d", owed);
      if (owed < cs.expect_owed) begin
        ref_m.error($sformatf(
                    "at most %0d WrGo owed both ways at once, expected %0d", owed, cs.expect_owed));
      end
    end

    // The first timeline step that matches a deadline is the one checked
    foreach (cs.deadlines[entry]) begin
      int uid;
      uid = -1;
      foreach (cs.steps[index]) begin
        if (uid < 0 && step_uid.exists(
                index
            ) && cs.steps[index].sock == cs.deadlines[entry].sock && cs.steps[index].agent ==
                cs.deadlines[entry].agent && cs.steps[index].addr == cs.deadlines[entry].addr) begin
          uid = step_uid[index];
        end
      end
      if (uid < 0) begin
        ref_m.error($sformatf("deadline %0d names no step of the timeline", entry));
      end else if (!ref_m.closed_at.exists(uid)) begin
        ref_m.error($sformatf("deadline %0d: operation never completed", entry));
      end else if (ref_m.closed_at[uid] - t0 > cs.deadlines[entry].by) begin
        ref_m.error($sformatf(
                    "s%0d a%0d line %h completed at %0d, expected by %0d",
                    cs.deadlines[entry].sock,
                    cs.deadlines[entry].agent,
                    cs.deadlines[entry].addr,
                    ref_m.closed_at[uid] - t0,
                    cs.deadlines[entry].by
                    ));
      end
    end

    for (int b = 0; b < BRIDGES; b++) begin
      int size[4];
      int s;
      s                  = bridge_sock(b);
      size[KIND_OTRK]    = N_OTRK;
      size[KIND_ITRK]    = N_ITRK;
      size[KIND_SNP_OUT] = N_SNP_OUT;
      size[KIND_SNP_IN]  = N_SNP_IN;
      for (int kind = 0; kind < 2; kind++) begin
        if (cs.expect_full[s][kind] && trace_on && trc[b].peak[kind] < size[kind]) begin
          ref_m.error($sformatf(
                      "s%0d: at most %0d of %0d trackers of kind %0d were busy at once",
                      b,
                      trc[b].peak[kind],
                      size[kind],
                      kind
                      ));
        end
      end
    end

    for (int s = 0; s < SOCKETS; s++) begin
      int count;
      count = 0;
      for (int b = 0; b < BRIDGES; b++) begin
        if (bridge_sock(b) == s) begin
          count += victim_snoops[b];
        end
      end
      if (cs.expect_victim_snoop[s]) begin
        $display("s%0d fabric snoops of pending victims: %0d", s, count);
        if (!trace_on || count == 0) begin
          ref_m.error($sformatf("s%0d: no fabric snoop met a pending back-invalidation victim", s));
        end
      end
    end

    for (int s = 0; s < SOCKETS; s++) begin
      int count;
      count = 0;
      foreach (sock[s].agents[agent]) begin
        count += sock[s].agents[agent].poisoned;
      end
      if (cs.poison_expected[s] && count == 0) begin
        ref_m.error($sformatf("s%0d: no requester was completed with an error", s));
      end
      if (cs.poison_count[s] >= 0 && count != cs.poison_count[s]) begin
        ref_m.error($sformatf(
                    "s%0d: %0d requesters completed with an error, expected %0d",
                    s,
                    count,
                    cs.poison_count[s]
                    ));
      end
    end
  endfunction

  // Outbound request latency is taken from the request at the fabric port
  // to its first link flit, and inbound response latency from the response
  // header at the link port to the first fabric beat of the same line
  function void report_latency();
    for (int s = 0; s < N_SOCK; s++) begin
      rw_addr_t addr;
      addr = STREAM_BASE + ((s == 0) ? 40'd1 : 40'd2);
      if (sock[s].req_drive_at.exists(addr) && link[0].req_out_at[s].exists(addr)) begin
        ref_m.measure($sformatf("outbound_request_latency_s%0d", s),
                      real'(link[0].req_out_at[s][addr] - sock[s].req_drive_at[addr]), "cycles",
                      "<=", 10.0, 1'b1);
      end else begin
        ref_m.error($sformatf("s%0d outbound request latency not measured", s));
      end
      if (link[0].rsp_in_at[s].exists(addr) && sock[s].fab_out_at.exists(addr)) begin
        ref_m.measure($sformatf("inbound_response_latency_s%0d", s),
                      real'(sock[s].fab_out_at[addr] - link[0].rsp_in_at[s][addr]), "cycles", "<=",
                      8.0, 1'b1);
      end else begin
        ref_m.error($sformatf("s%0d inbound response latency not measured", s));
      end
    end
  endfunction

  // The first probe is checked against the targets, which hold without
  // contention. The interface specification gives no figure for the loaded
  // probes, so their worst and mean latencies are reported.
  function void report_latency_load();
    real    inbound_sum;
    real    outbound_sum;
    longint inbound_max;
    longint outbound_max;
    int     count;
    inbound_sum  = 0.0;
    outbound_sum = 0.0;
    inbound_max  = 0;
    outbound_max = 0;
    count        = 0;
    foreach (probe_uid[index]) begin
      rw_addr_t addr;
      longint   inbound;
      longint   outbound;
      bit       seen;
      addr = probe_line(index);
      seen = sock[0].req_drive_at.exists(addr) && link[0].req_out_at[0].exists(addr);
      seen &= link[0].rsp_in_at[0].exists(addr) && sock[0].fab_out_at.exists(addr);
      if (!seen) begin
        ref_m.error($sformatf("probe %0d on line %h not measured", index, addr));
        continue;
      end
      outbound = link[0].req_out_at[0][addr] - sock[0].req_drive_at[addr];
      inbound  = sock[0].fab_out_at[addr] - link[0].rsp_in_at[0][addr];
      if (index == 0) begin
        ref_m.measure("outbound_request_latency_alone", real'(outbound), "cycles", "<=", 10.0,
                      1'b1);
        ref_m.measure("inbound_response_latency_alone", real'(inbound), "cycles", "<=", 8.0, 1'b1);
        continue;
      end
      $display("probe %0d line %h: outbound %0d, inbound %0d cycles from %0d", index, addr,
               outbound, inbound, link[0].rsp_in_at[0][addr]);
      outbound_sum += real'(outbound);
      inbound_sum += real'(inbound);
      outbound_max = (outbound > outbound_max) ? outbound : outbound_max;
      inbound_max  = (inbound > inbound_max) ? inbound : inbound_max;
      count++;
    end
    if (count < probes) begin
      ref_m.error($sformatf("%0d of %0d loaded probes measured", count, probes));
      return;
    end
    $display("loaded probes: %0d, stream lines read by socket 1: %0d", count, stream_next);
    ref_m.measure_info("inbound_response_latency_loaded_max", real'(inbound_max), "cycles", "none");
    ref_m.measure_info("inbound_response_latency_loaded_mean", inbound_sum / real'(count), "cycles",
                       "none");
    ref_m.measure_info("outbound_request_latency_loaded_max", real'(outbound_max), "cycles",
                       "none");
    ref_m.measure_info("outbound_request_latency_loaded_mean", outbound_sum / real'(count),
                       "cycles", "none");
  endfunction

  // Data-lane use from the home socket toward the reader, between the 10th
  // and 90th percentile flits so that the ramp and the tail are left out
  // Beyond filter capacity the window starts once the lines streamed so far
  // fill every way the stream can use
  // Worst request completion under hammering, from the request leaving the
  // agent to its completion, against the bound given for the test
  function void report_hammer(int bound);
    $display("hammer: %0d requests, worst on line %h", ref_m.req_done, ref_m.req_worst_addr);
    if (ref_m.req_done == 0) begin
      ref_m.error("hammer: no request completed");
    end else if (bound <= 0) begin
      $display("MEASURE hammer_worst_completion %0d cycles target none FAIL", ref_m.req_worst);
      ref_m.error("hammer: no completion bound given (+hammer_bound)");
    end else begin
      ref_m.measure("hammer_worst_completion", real'(ref_m.req_worst), "cycles", "<=", real'(bound),
                    1'b1);
    end
  endfunction

  function void report_stream(bit has_target, bit beyond, string name);
    int     count;
    int     from;
    int     to;
    longint first;
    longint last;
    real    share;
    count = link[0].dat_flit_at[1].size();
    from  = beyond ? SF_SETS * SF_WAYS : count / 10;
    to    = count - count / 10 - 1;
    if (count < 20 || to - from < 20) begin
      ref_m.error($sformatf("%s: only %0d data flits seen", name, count));
      return;
    end
    first = link[0].dat_flit_at[1][from];
    last  = link[0].dat_flit_at[1][to];
    share = 100.0 * real'(to - from) / real'(last - first);
    $display("%s: %0d lines, flits %0d to %0d of %0d, link round trip %0d cycles", name,
             stream_lines, from, to, count, 2 * link[0].delay);
    ref_m.measure_info({name, "_home_latency"}, real'(home_lat), "cycles", "none");
    if (beyond) begin
      ref_m.measure_info(name, share, "%", "90.00");
    end else begin
      ref_m.measure(name, share, "%", ">=", 90.0, has_target);
    end
  endfunction

endclass
