// =============================================================================
// rw_tb_env.svh
// Two-socket environment, stimulus and end checks
// =============================================================================

class rw_tb_env;

  rw_tb_ref ref_m;
  rw_tb_socket sock[N_SOCK];
  rw_tb_link link;
  rw_tb_trace trc[N_SOCK];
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
  longint stall_limit;
  bit trace_on;

  int home_lat;
  int fab_lat;
  int jitter;
  int ack_delay;
  int fab_starve_pct;
  int fab_starve_len;
  int service_max;
  int send_gap_pct;
  int link_delay;
  int link_bp_pct;
  int link_starve_pct;
  int link_starve_len;
  bit snoop_all;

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
  int stream_next;
  bit finished;
  bit failed_stall;

  function new();
    ref_m = new();
    test = "random";
    ops_target = 1000;
    pool = 16;
    rate_pct = 20;
    init_random = 1'b0;
    both_ways = 1'b1;
    local_only = 1'b0;
    stream_lines = 1000;
    stall_limit = 8000;
    trace_on = 1'b0;
    home_lat = 20;
    fab_lat = 2;
    jitter = 0;
    ack_delay = 0;
    fab_starve_pct = 0;
    fab_starve_len = 0;
    service_max = 0;
    send_gap_pct = 0;
    link_delay = 100;
    link_bp_pct = 0;
    link_starve_pct = 0;
    link_starve_len = 0;
    snoop_all = 1'b0;
    build();
  endfunction

  // Models are built again after a reset, keeping the error count
  function void build();
    int errors;
    errors = ref_m.errors;
    ref_m = new();
    ref_m.errors = errors;
    for (int s = 0; s < N_SOCK; s++) begin
      sock[s] = new(ref_m, s);
      trc[s]  = new(ref_m, s);
    end
    link = new(ref_m);
    if (cs == null) begin
      cs = new(ref_m);
    end else begin
      cs.ref_m = ref_m;
    end
    phase = PH_WARM_EXCL;
    issued = 0;
    case_next = 0;
    stream_next = 0;
    finished = 1'b0;
    failed_stall = 1'b0;
  endfunction

  function void apply_knobs();
    for (int s = 0; s < N_SOCK; s++) begin
      sock[s].fab_lat = (fab_lat < 1) ? 1 : fab_lat;
      sock[s].jitter = jitter;
      sock[s].starve_pct = fab_starve_pct;
      sock[s].starve_len = fab_starve_len;
      sock[s].service_max = service_max;
      sock[s].send_gap_pct = send_gap_pct;
      sock[s].home.latency = home_lat;
      sock[s].home.snoop_all = snoop_all;
      foreach (sock[s].agents[a]) begin
        sock[s].agents[a].ack_delay_max = ack_delay;
      end
    end
    link.delay = (cs.link_delay > 0) ? cs.link_delay : link_delay;
    link.backpressure_pct = link_bp_pct;
    link.starve_pct = link_starve_pct;
    link.starve_len = link_starve_len;
  endfunction

  // ---------------------------------------------------------------------------
  // Initial state
  // ---------------------------------------------------------------------------

  // A line starts in a legal MOESI pattern among the agents of its home
  // socket. The filters start empty, so the peer holds nothing yet.
  function void init_home_line(rw_addr_t addr, int pattern);
    int s;
    int first;
    s = home_of(addr);
    first = int'(urand_range(0, N_AGENT - 1));
    case (pattern)
      1: set_line(s, first, addr, CST_M);
      2: set_line(s, first, addr, CST_E);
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

  function void push(int s, int agent, tb_aop_e op, rw_addr_t addr);
    int uid;
    uid = ref_m.op_open(s, agent, op, addr);
    sock[s].agents[agent].push_op(uid, op, addr);
    issued++;
  endfunction

  // ---------------------------------------------------------------------------
  // Start
  // ---------------------------------------------------------------------------

  function void start(longint now);
    ref_m.now = now;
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
      addr = xline(cs.inits[index].line);
      if (home_of(addr) == cs.inits[index].sock) begin
        set_line(cs.inits[index].sock, cs.inits[index].agent, addr, cs.inits[index].cst);
      end
    end
    phase = PH_WARM_EXCL;
    warm(1'b1);
  endfunction

  function void warm(bit exclusive);
    foreach (cs.inits[index]) begin
      rw_addr_t addr;
      rw_cst_e  cst;
      addr = xline(cs.inits[index].line);
      cst  = cs.inits[index].cst;
      if (home_of(addr) != cs.inits[index].sock && cst != CST_I) begin
        if (exclusive && cst != CST_S) begin
          push(cs.inits[index].sock, cs.inits[index].agent, cst_dirty(cst) ? AOP_STORE : AOP_RDU,
               addr);
        end else if (!exclusive && cst == CST_S) begin
          push(cs.inits[index].sock, cs.inits[index].agent, AOP_RDS, addr);
        end
      end
    end
  endfunction

  function void report_warm();
    foreach (cs.inits[index]) begin
      rw_addr_t addr;
      rw_cst_e  got;
      addr = xline(cs.inits[index].line);
      got  = sock[cs.inits[index].sock].agents[cs.inits[index].agent].state(addr);
      if (got != cs.inits[index].cst) begin
        ref_m.note($sformatf(
                   "init s%0d a%0d x%0d: asked %s, reached %s",
                   cs.inits[index].sock,
                   cs.inits[index].agent,
                   cs.inits[index].line,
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
      push(cs.steps[case_next].sock, cs.steps[case_next].agent, cs.steps[case_next].op, xline(
           cs.steps[case_next].line));
      case_next++;
    end
  endfunction

  function tb_aop_e random_op();
    int unsigned pick;
    pick = $urandom % 100;
    if (pick < 28) return AOP_RDS;
    if (pick < 40) return AOP_RDU;
    if (pick < 50) return AOP_CLU;
    if (pick < 75) return AOP_STORE;
    if (pick < 84) return AOP_WB;
    if (pick < 93) return AOP_EVICT;
    return AOP_DROP;
  endfunction

  function void stim_random();
    for (int s = 0; s < N_SOCK; s++) begin
      if (s == 1 && !both_ways) begin
        continue;
      end
      for (int agent = 0; agent < N_AGENT; agent++) begin
        if (issued < longint'(ops_target) && sock[s].agents[agent].ops.size() < 4 && chance(
                rate_pct
            )) begin
          int line;
          line = int'($urandom % 32'(pool));
          if (local_only) begin
            line = (line & ~1) | s;
          end
          push(s, agent, random_op(), RAND_BASE + rw_addr_t'(line));
        end
      end
    end
  endfunction

  // Streaming reads of socket-1 lines from socket 0, and in the other
  // direction too when both_ways is set
  function void stim_stream();
    for (int agent = 0; agent < N_AGENT; agent++) begin
      for (int s = 0; s < N_SOCK; s++) begin
        if ((s == 1 && !both_ways) || stream_next >= stream_lines) begin
          continue;
        end
        if (sock[s].agents[agent].ops.size() < 2) begin
          rw_addr_t addr;
          addr = STREAM_BASE + rw_addr_t'(2 * stream_next + ((s == 0) ? 1 : 0));
          push(s, agent, AOP_RDS, addr);
          if (s == 0 || !both_ways) begin
            stream_next++;
          end
        end
      end
    end
  endfunction

  function bit stim_done();
    case (test)
      "case":    return case_next >= cs.steps.size();
      "stream":  return stream_next >= stream_lines;
      "latency": return issued >= 2;
      default:   return issued >= longint'(ops_target);
    endcase
  endfunction

  function void stim_latency();
    // One uncontended read in each direction, far apart
    if (issued == 0) begin
      push(0, 0, AOP_RDS, STREAM_BASE + 1);
    end else if (issued == 1 && ref_m.ops_open() == 0 && link.idle()) begin
      push(1, 0, AOP_RDS, STREAM_BASE + 2);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------

  function bit quiet();
    return (ref_m.ops_open() == 0) && sock[0].idle() && sock[1].idle() && link.idle();
  endfunction

  function void holds();
    for (int s = 0; s < N_SOCK; s++) begin
      for (int ch = 0; ch < N_CH; ch++) begin
        sock[s].held[ch] = (phase == PH_RUN) && cs.held(1'b0, ch, s, ref_m.now - t0);
      end
      for (int vc = 0; vc < N_VC; vc++) begin
        link.held[s][vc] = (phase == PH_RUN) && cs.held(1'b1, vc, s, ref_m.now - t0);
      end
    end
  endfunction

  function void step(longint now, tb_bout_t out[N_SOCK], ref tb_bin_t in[N_SOCK]);
    ref_m.now = now;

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
          t0 = now;
        end
      end
      PH_RUN: begin
        case (test)
          "case":    stim_case();
          "stream":  stim_stream();
          "latency": stim_latency();
          default:   stim_random();
        endcase
        if (stim_done()) begin
          phase = PH_DRAIN;
        end
      end
      PH_DRAIN: begin
        if (quiet()) begin
          phase = PH_DONE;
          finished = 1'b1;
        end
      end
      default: ;
    endcase

    holds();
    link.step(out, in);
    for (int s = 0; s < N_SOCK; s++) begin
      sock[s].step(out[s], in[s]);
    end

    // Trace-side checks
    if (trace_on) begin
      for (int s = 0; s < N_SOCK; s++) begin
        while (link.flit_slot[s].size() > 0) begin
          trc[s].check_sink(link.flit_slot[s].pop_front());
        end
      end
      if (now % 1024 == 0) begin
        sweep_inclusion();
      end
    end

    // Progress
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
    for (int s = 0; s < N_SOCK; s++) begin
      $display("  s%0d fabric to bridge: queued %0d/%0d/%0d/%0d credits %0d/%0d/%0d/%0d", s,
               sock[s].to_bridge[CH_REQ].size(), sock[s].to_bridge[CH_SNP].size(),
               sock[s].to_bridge[CH_RSP].size(), sock[s].to_bridge[CH_DAT].size(),
               sock[s].bridge_crd[CH_REQ], sock[s].bridge_crd[CH_SNP], sock[s].bridge_crd[CH_RSP],
               sock[s].bridge_crd[CH_DAT]);
      $display("  s%0d link headers sent %0d/%0d/%0d/%0d, data flits %0d, trace records %0d", s,
               link.hdr_count[s][0], link.hdr_count[s][1], link.hdr_count[s][2],
               link.hdr_count[s][3], link.dat_flits[s], trc[s].records);
    end
  endfunction

  function void sweep_inclusion();
    foreach (ref_m.holder[addr]) begin
      foreach (ref_m.holder[addr][gidx]) begin
        if (cst_valid(ref_m.holder[addr][gidx]) && gidx / N_AGENT != home_of(addr)) begin
          trc[home_of(addr)].check_inclusion(addr, $sformatf("agent %0d", gidx));
          break;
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
  endfunction

  // Outbound request latency is taken from the request at the fabric port
  // to its first link flit, and inbound response latency from the response
  // header at the link port to the first fabric beat of the same line
  function void report_latency();
    for (int s = 0; s < N_SOCK; s++) begin
      rw_addr_t addr;
      addr = STREAM_BASE + ((s == 0) ? 40'd1 : 40'd2);
      if (sock[s].req_drive_at.exists(addr) && link.req_out_at[s].exists(addr)) begin
        ref_m.measure($sformatf("s%0d outbound request", s),
                      real'(link.req_out_at[s][addr] - sock[s].req_drive_at[addr]), "cycles", "<=",
                      10.0, 1'b1);
      end else begin
        ref_m.error($sformatf("s%0d outbound request latency not measured", s));
      end
      if (link.rsp_in_at[s].exists(addr) && sock[s].fab_out_at.exists(addr)) begin
        ref_m.measure($sformatf("s%0d inbound response", s),
                      real'(sock[s].fab_out_at[addr] - link.rsp_in_at[s][addr]), "cycles", "<=",
                      8.0, 1'b1);
      end else begin
        ref_m.error($sformatf("s%0d inbound response latency not measured", s));
      end
    end
  endfunction

  // Data-lane use from the home socket toward the reader, between the 10th
  // and 90th percentile flits so that the ramp and the tail are left out
  // Beyond filter capacity the window starts once the lines streamed so far
  // fill every way the stream can use
  function void report_stream(bit has_target, bit beyond, string name);
    int count;
    int from;
    int to;
    longint first;
    longint last;
    real share;
    count = link.dat_flit_at[1].size();
    from = beyond ? SF_SETS * SF_WAYS : count / 10;
    to = count - count / 10 - 1;
    if (count < 20 || to - from < 20) begin
      ref_m.error($sformatf("%s: only %0d data flits seen", name, count));
      return;
    end
    first = link.dat_flit_at[1][from];
    last  = link.dat_flit_at[1][to];
    share = 100.0 * real'(to - from) / real'(last - first);
    $display("MEASURE %s: %0d lines, home latency %0d cycles, link delay %0d cycles each way",
             name, stream_lines, home_lat, link.delay);
    ref_m.measure(name, share, "%", ">=", 90.0, has_target);
  endfunction

endclass
